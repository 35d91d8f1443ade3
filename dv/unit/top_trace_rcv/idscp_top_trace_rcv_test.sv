// idscp_top_trace_rcv_test: the instruction trace through rollbacks of the recovery unit (trace
// chapter, "Items and classes": a rollback record is a trap item). The stimulus of
// top_rcv_rc4 (ROLLBACK commands of the run controller at random points of harts 1..4 running
// rcv_crc_long, each hart's records compared with the model and Spike through every
// rollback), traced on every hart from the boot release to the end in windows of the trace
// RAM (stop mode, TR_WPTR polled). Each window's reconstruction is compared with the retire
// records: a rollback record must come out of the trace as a trap item with its pc (the
// checkpoint PC), cause (trigger code 4) and tval (the number of records undone), and the
// records after it from the checkpoint PC on; with a complete window every record of the
// interval traced. Each compute hart must have traced rollback records (the program takes no
// other trap).
class idscp_top_trace_rcv_test extends idscp_top_rcv_rc4_test;

  idscp_top_trace_ctl ctl;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    ctl = new("trace", env);
  endfunction

  virtual function void configure();
    super.configure();
    ctl.expect_harts = 32'h1F;
    ctl.expect_traps = 32'h1E;
  endfunction

  virtual task before_release();
    super.before_release();
    ctl.start_run(cc_img, cmp_img, hart_mask);
  endtask

  virtual task check_end();
    super.check_end();
    ctl.finish_run();
  endtask

  virtual task run();
    ctl.start();
    super.run();
    ctl.final_checks();
  endtask

endclass
