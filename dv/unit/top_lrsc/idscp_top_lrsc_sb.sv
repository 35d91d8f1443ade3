// idscp_top_lrsc_sb: retire-stream scoreboard of the LR/SC test. It extends the reference-model
// comparison of idscp_top_retire_sb with the rule of the TCM chapter that a write to a word
// clears the reservation of every hart that holds one for it, from any port: the model keeps
// one reservation per hart model and clears it only on that hart's own stores, AMOs, SCs and
// traps. After every record of a write (store, AMO, successful SC) of any core that matches the
// model, the reservation of every other hart model on the written word is cleared, so that the
// hart's later SC is expected to fail. This holds for programs that order such a write before
// the other hart's SC (the writer's FENCE, then a flag that the other hart waits for): the
// write's record then precedes the SC's record. Interrupt records are applied to the model by
// the base class (the model takes the interrupt at that boundary and clears the hart's
// reservation there, as it does for every trap). The clears applied are counted and reported.
// The base class's check() is not virtual: the test feeds the records to this class's check()
// itself (idscp_top_lrsc_test).
class idscp_top_lrsc_sb extends idscp_top_retire_sb;

  int unsigned cross_clears[MaxHarts];

  function new(string name, idscp_ref_pkg::idscp_ref_mem mem, idscp_top_cov cov);
    super.new(name, mem, cov);
    foreach (cross_clears[h]) cross_clears[h] = 0;
  endfunction

  function void check(idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    int unsigned h = d.hart;
    bit write;
    super.check(it);
    if (h >= MaxHarts || model[h] == null || diverged[h]) return;
    write = !d.trap && d.mem_valid && d.mem_write;
    if (!write) return;
    foreach (model[k]) begin
      if (k == h || model[k] == null) continue;
      if (model[k].resv_valid && model[k].resv_addr[31:2] == d.mem_addr[31:2]) begin
        model[k].resv_valid = 1'b0;
        cross_clears[k]++;
      end
    end
  endfunction

  virtual function void report();
    super.report();
    foreach (model[h]) begin
      if (model[h] == null || h == 0) continue;
      idscp_report::info(name, $sformatf(
                         "hart %0d: %0d reservations cleared by writes of other cores (all runs)",
                         h,
                         cross_clears[h]
                         ));
    end
  endfunction

endclass
