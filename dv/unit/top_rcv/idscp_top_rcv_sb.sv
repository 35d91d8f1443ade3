// idscp_top_rcv_sb: retire-stream scoreboard of the recovery tests (top_rcv_*). It is the
// scoreboard of the system-unit tests (idscp_top_sys_sb: interrupts, unit access faults and
// run-controller restarts applied to the reference model) with the Spike comparison kept on:
// rollbacks are followed by the base class (idscp_top_retire_sb: the model, the model memory
// and the Spike position return to the checkpoint). A run-controller restart ends the Spike
// comparison of its hart (Spike knows no restart; the model goes on) and empties the hart's
// rollback journal (nothing before a restart can be rolled back to). A restart before the hart's
// first record, to the PC at which its model starts (the start of a redundant-thread pair: a
// restart of both harts, then RUN), changes nothing that Spike's log does not start from: the
// Spike comparison goes on.
class idscp_top_rcv_sb extends idscp_top_sys_sb;

  function new(string name, idscp_ref_pkg::idscp_ref_mem mem, idscp_top_cov cov);
    super.new(name, mem, cov);
  endfunction

  virtual function void check(idscp_top_retire_item it);
    int unsigned h = it.r.hart;
    if (model[h] != null && restart_pending[h]) begin
      if (spike[h] != null && !spike_done[h] && !(retired[h] == 0 && restart_pc[h] == model[h].pc))
        spike_ended[h] = 1'b1;
      journal[h].clear();
    end
    super.check(it);
  endfunction

endclass
