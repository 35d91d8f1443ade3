// idscp_top_wb_excl_ord_test: LR.W right behind a store of the same hart to its word, in a
// write-back exclusive-capable segment (firmware wb_cc_1, compute program wb_excl_ord_1:
// wb_excl_ord.c; D-cache chapter, Write-back segments, Interplay: the line invalidation before
// the exclusive read is a flush and completes when the eviction buffer no longer holds the line,
// so the exclusive read sees the hart's earlier stores in memory; Exclusive accesses: each
// exclusive read issues only after every earlier store of the hart is acknowledged). The store
// misses (its line is not cached). This class lists the AXI writes of the line and the exclusive
// read and checks on the AXI bus (check excl_read_order) that every write of the line that
// carries the store's bytes was acknowledged (B) before the exclusive read's AR. Records against
// the model only.
class idscp_top_wb_excl_ord_test extends idscp_top_wb_test;

  localparam word_t Cnt = WbExclBase + 32'h300;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (!env.cfg.axi_exclusive) idscp_report::fatal(name, "needs AXI exclusives");
    wb_setup("wb_cc_1", "wb_excl_ord_1", 32'h2);
    use_spike = 1'b0;
  endfunction

  virtual task serve();
    bit ok;
    longint unsigned ar = 0;
    int unsigned n_st = 0;
    wait_mark(1, 1, ok);
    if (!ok) return;
    env.wait_cycles(30);
    foreach (env.axi_sb.excl_reads[i]) begin
      if (env.axi_sb.excl_reads[i].addr[31:0] == Cnt) begin
        ar = env.axi_sb.excl_reads[i].accept_cycle;
        break;
      end
    end
    if (ar == 0) begin
      idscp_report::error(name, "check excl_read_order: no exclusive read of the word");
      return;
    end
    idscp_report::info(name, $sformatf("exclusive read of 0x%08h: AR at cycle %0d", Cnt, ar));
    foreach (env.axi_sb.writes[i]) begin
      idscp_axim_txn t = env.axi_sb.writes[i];
      int unsigned k = (Cnt - (Cnt & ~(WbLine - 1))) / 8;
      bit carries;
      if (t.lock || t.addr[31:0] != (Cnt & ~(WbLine - 1))) continue;
      carries = (t.strb.size() > k) && (t.strb[k][3:0] != 4'h0);
      idscp_report::info(name, {
                         $sformatf(
                             "write of the line: AW at cycle %0d, B at %0d, ",
                             t.accept_cycle,
                             t.b_cycle
                         ),
                         $sformatf("%s, carries the store: %0d", t.convert2string(), carries)
                         });
      if (!carries) continue;
      n_st++;
      void'(idscp_report::check(
          t.b_cycle != 0 && t.b_cycle < ar,
          name,
          $sformatf(
              "check excl_read_order: the write of the store (B at %0d) %s",
              t.b_cycle,
              "is acknowledged after the exclusive read's AR")
      ));
    end
    void'(idscp_report::check(
        n_st != 0, name, "check excl_read_order: no write of the store before the run's end"
    ));
  endtask

endclass
