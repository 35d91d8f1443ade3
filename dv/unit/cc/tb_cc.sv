// tb_cc: control-core unit testbench harness. Instantiates idscp_cc_core with the configuration
// of the build, the interfaces of its ports, the clock, the cycle counter and mtime, and the
// upset injector (hierarchical force of one bit of one copy of a TMR register for one cycle,
// from the path table idscp_cc_upset_paths.svh). TestKind selects the test class:
// "directed", "random", "upset", "redirect", "replay", or one compared with Spike:
// "replay_random", "replay_poison", "replay_redirect". A cycle watchdog ends a hung simulation
// as a failure.
`include "idscp_tb_cfg.svh"

module tb_cc #(
    parameter string TestKind = "directed"
);

  import idscp_cc_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam longint unsigned WatchdogCycles = 4_000_000;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  idscp_cc_ctrl_if u_ctrl_if (.clk_i(clk));
  idscp_cc_tcm_if u_itcm_if (.clk_i(clk));
  idscp_cc_tcm_if u_dtcm_if (.clk_i(clk));
  idscp_cc_mem_if u_imem_if (.clk_i(clk));
  idscp_cc_mem_if u_dmem_if (.clk_i(clk));
  idscp_cc_rb_if u_rbs_if (.clk_i(clk));
  idscp_cc_rb_if u_rbp_if (.clk_i(clk));

  initial u_ctrl_if.cycle = 0;
  always @(posedge clk) begin
    u_ctrl_if.cycle <= u_ctrl_if.cycle + 1;
    u_ctrl_if.mtime <= u_ctrl_if.cycle + 1;
  end

  idscp_cc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (u_ctrl_if.rst_n),
      .boot_addr_i     (u_ctrl_if.boot_addr),
      .fetch_enable_i  (u_ctrl_if.fetch_enable),
      .itcm_req_valid_o(u_itcm_if.req_valid),
      .itcm_req_ready_i(u_itcm_if.req_ready),
      .itcm_req_o      (u_itcm_if.req),
      .itcm_rsp_valid_i(u_itcm_if.rsp_valid),
      .itcm_rsp_i      (u_itcm_if.rsp),
      .itcm_raw_valid_i(u_itcm_if.raw_valid),
      .itcm_raw_rdata_i(u_itcm_if.raw_rdata),
      .itcm_raw_syn_i  (u_itcm_if.raw_syn),
      .imem_req_valid_o(u_imem_if.req_valid),
      .imem_req_ready_i(u_imem_if.req_ready),
      .imem_req_o      (u_imem_if.req),
      .imem_rsp_valid_i(u_imem_if.rsp_valid),
      .imem_rsp_i      (u_imem_if.rsp),
      .dtcm_req_valid_o(u_dtcm_if.req_valid),
      .dtcm_req_ready_i(u_dtcm_if.req_ready),
      .dtcm_req_o      (u_dtcm_if.req),
      .dtcm_rsp_valid_i(u_dtcm_if.rsp_valid),
      .dtcm_rsp_i      (u_dtcm_if.rsp),
      .dtcm_raw_valid_i(u_dtcm_if.raw_valid),
      .dtcm_raw_rdata_i(u_dtcm_if.raw_rdata),
      .dtcm_raw_syn_i  (u_dtcm_if.raw_syn),
      .dmem_req_valid_o(u_dmem_if.req_valid),
      .dmem_req_ready_i(u_dmem_if.req_ready),
      .dmem_req_o      (u_dmem_if.req),
      .dmem_rsp_valid_i(u_dmem_if.rsp_valid),
      .dmem_rsp_i      (u_dmem_if.rsp),
      .rbs_req_valid_o (u_rbs_if.req_valid),
      .rbs_req_ready_i (u_rbs_if.req_ready),
      .rbs_req_o       (u_rbs_if.req),
      .rbs_rsp_valid_i (u_rbs_if.rsp_valid),
      .rbs_rsp_i       (u_rbs_if.rsp),
      .rbp_req_valid_o (u_rbp_if.req_valid),
      .rbp_req_ready_i (u_rbp_if.req_ready),
      .rbp_req_o       (u_rbp_if.req),
      .rbp_rsp_valid_i (u_rbp_if.rsp_valid),
      .rbp_rsp_i       (u_rbp_if.rsp),
      .irq_i           (u_ctrl_if.irq),
      .mtime_i         (u_ctrl_if.mtime),
      .dbg_req_i       (u_ctrl_if.dbg_req),
      .dbg_rsp_o       (u_ctrl_if.dbg_rsp),
      .dbg_trig_i      (u_ctrl_if.dbg_trig),
      .retire_o        (u_ctrl_if.retire),
      .bus_err_o       (u_ctrl_if.bus_err),
      .err_o           (u_ctrl_if.err),
      .voter_count_o   (u_ctrl_if.voter_count)
  );

  // ------------------------------------------------------------------------------ upsets
  // One injection: at a falling edge, force copy (0 a, 1 b, 2 c) of register idx to its value
  // with one bit inverted; release at the next rising edge, after which the copy is rewritten
  // with the voted value. The disagreement is thus seen at exactly one rising edge.
  logic [1023:0] upset_val;

  `define IDSCP_CC_UPSET_COPY(PATH, COPY) \
  begin \
    upset_val = '0; \
    upset_val[$bits(u_dut.PATH.COPY)-1:0] = u_dut.PATH.COPY; \
    upset_val[bit_idx % $bits(u_dut.PATH.COPY)] = ~upset_val[bit_idx % $bits(u_dut.PATH.COPY)]; \
    force u_dut.PATH.COPY = upset_val[$bits(u_dut.PATH.COPY)-1:0]; \
    @(posedge clk); \
    release u_dut.PATH.COPY; \
  end

  `define IDSCP_CC_UPSET_REG(IDX, PATH) \
  IDX: begin \
    case (copy) \
      0: `IDSCP_CC_UPSET_COPY(PATH, copy_a_q) \
      1: `IDSCP_CC_UPSET_COPY(PATH, copy_b_q) \
      default: `IDSCP_CC_UPSET_COPY(PATH, copy_c_q) \
    endcase \
  end

  task automatic inject(int unsigned idx, int unsigned copy, int unsigned bit_idx);
    case (idx)
      `include "idscp_cc_upset_paths.svh"
      default: ;
    endcase
  endtask

  initial begin
    u_ctrl_if.upset_enable = 1'b0;
    u_ctrl_if.upset_count = 0;
    u_ctrl_if.upset_interval = 8;
    u_ctrl_if.upset_regs = `IDSCP_CC_UPSET_NUM;
    forever begin
      @(negedge clk);
      if (u_ctrl_if.upset_enable && u_ctrl_if.rst_n === 1'b1 && `IDSCP_CC_UPSET_NUM != 0 &&
          $urandom_range(
              u_ctrl_if.upset_interval - 1
          ) == 0) begin
        inject($urandom_range(`IDSCP_CC_UPSET_NUM - 1), $urandom_range(2), $urandom());
        u_ctrl_if.upset_count++;
        // At least two cycles between injections, so that each is counted on its own.
        @(negedge clk);
      end
    end
  end

  // ------------------------------------------------------------------------------ test
  idscp_cc_env env;

  initial begin
    idscp_dv_pkg::idscp_test test;
    idscp_cc_directed_test t_dir;
    idscp_cc_random_test t_rnd;
    idscp_cc_upset_test t_ups;
    idscp_cc_redirect_test t_red;
    idscp_cc_replay_test t_rep;
    idscp_cc_replay_random_test t_rrn;
    idscp_cc_replay_poison_test t_rps;
    idscp_cc_replay_redirect_test t_rrd;
    string kind = TestKind;
    void'($value$plusargs("cc_test=%s", kind));
    env = new("cc_env", Cfg, u_ctrl_if, u_itcm_if, u_dtcm_if, u_imem_if, u_dmem_if, u_rbs_if,
              u_rbp_if);
    case (kind)
      "random": begin
        t_rnd = new(env);
        test  = t_rnd;
      end
      "upset": begin
        t_ups = new(env);
        test  = t_ups;
      end
      "redirect": begin
        t_red = new(env);
        test  = t_red;
      end
      "replay": begin
        t_rep = new(env);
        test  = t_rep;
      end
      "replay_random": begin
        t_rrn = new(env);
        test  = t_rrn;
      end
      "replay_poison": begin
        t_rps = new(env);
        test  = t_rps;
      end
      "replay_redirect": begin
        t_rrd = new(env);
        test  = t_rrd;
      end
      default: begin
        t_dir = new(env);
        test  = t_dir;
      end
    endcase
    env.run();
    test.run();
    idscp_dv_pkg::idscp_report::info(
        "tb_cc", $sformatf(
        "%0d programs, %0d failed, %0d cycles", env.num_programs, env.num_failed, u_ctrl_if.cycle));
    test.finish();
    $finish;
  end

  initial begin
    wait (u_ctrl_if.cycle >= WatchdogCycles);
    idscp_dv_pkg::idscp_report::fatal("tb_cc", "cycle watchdog expired");
  end

endmodule
