// idscp_top_wb_excl_st_test: a store to the reserved line between LR.W and SC.W in a write-back
// exclusive-capable segment (firmware wb_cc_1, compute program wb_excl_st_1: wb_excl_st.c;
// D-cache chapter, sections Exclusive accesses and Write-back segments, Interplay: the line
// invalidation before the exclusive read and after an EXOKAY exclusive write is a flush). Hart 1
// stores the counter and a second word of one line and waits for them with a FENCE, runs LR.W of
// the counter, stores to the second word (a write-back miss of the reserved line, which is not
// allocated: the store goes to memory as a partial line write) and runs SC.W of the counter.
// When the SC succeeds (mark 1) the exclusive write has put the SC's value into memory, and no
// store of any hart to the counter follows until the hart's next store of it. This class lists
// the AXI writes of the line and reads the counter in the AXI memory: check excl_sc_kept, the
// word is the SC's value (the flush after the SC must not write an older copy of the line's
// counter over it). The program then stores the counter again, so that the image after the
// flush-all is the model's (compare_image) whatever the SC left in memory. Records against the
// model only.
class idscp_top_wb_excl_st_test extends idscp_top_wb_test;

  localparam word_t Cnt = WbExclBase + 32'h200;
  localparam word_t W1 = WbExclBase + 32'h208;
  localparam word_t CntSc = 32'h5C00_0101;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (!env.cfg.axi_exclusive) idscp_report::fatal(name, "needs AXI exclusives");
    wb_setup("wb_cc_1", "wb_excl_st_1", 32'h2);
    use_spike = 1'b0;
  endfunction

  function word_t axi_word(word_t a);
    word_t v;
    for (int b = 0; b < 4; b++) v[8*b+:8] = env.axi_mem.read_byte({8'h00, a + b});
    return v;
  endfunction

  virtual task serve();
    while (env.cycle() <= max_cycles && !all_done() && !env.sb.mark_cycle[1].exists(
        1
    ) && !env.sb.mark_cycle[1].exists(
        3
    ))
      env.wait_cycles(1);
    // The SC completes after its line's write-back is acknowledged; a few cycles for the records
    env.wait_cycles(30);
    foreach (env.axi_sb.writes[i]) begin
      idscp_axim_txn t = env.axi_sb.writes[i];
      if (t.addr[31:0] != (Cnt & ~(WbLine - 1))) continue;
      idscp_report::info(name, {
                         $sformatf(
                             "write of the line: AW at cycle %0d, B at %0d, ",
                             t.accept_cycle,
                             t.b_cycle
                         ),
                         $sformatf(
                             "%s, strobes %02h, word 0 %08h",
                             t.convert2string(),
                             t.strb[0],
                             t.data[0][31:0]
                         )
                         });
    end
    if (!env.sb.mark_cycle[1].exists(1)) begin
      idscp_report::error(name, "check excl_sc_kept: the SC did not succeed (mark 1 not written)");
      return;
    end
    void'(idscp_report::check(
        axi_word(
            Cnt
        ) == CntSc,
        name,
        {
          "check excl_sc_kept: after the successful SC the counter in memory is ",
          $sformatf(
              "0x%08h, expected the SC's value 0x%08h (second word 0x%08h)",
              axi_word(
                  Cnt
              ),
              CntSc,
              axi_word(
                  W1
              )
          )
        }
    ));
  endtask

  virtual task run_finished();
    compare_image("line", Cnt & ~(WbLine - 1), WbLine);
  endtask

endclass
