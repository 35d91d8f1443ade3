// tb_top_ctq: context transfer queue at the top level: broadcast of a 32-word context to
// compute harts 1..4 with the hand-over interrupt and its latency, abort mid-broadcast, restart
// of each hart from a context (idscp_top_ctq_test). The probes below observe, from hierarchical
// signals of the design, the CONFIG writes accepted by the queue's register block (behind the
// register fabric of the peripheral block), the compute harts' granted ITCM fetches of the
// resume PC and the run controller's restart pulses (passed to the scoreboard). Cycles count
// clk_core edges after the reset release.
module tb_top_ctq;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  // ctq_test.h: entry, harts, resume PC.
  localparam word_t CtqEntryPc = 32'h0000_2000;
  localparam int unsigned CtqHarts = 32'h1E;
  localparam word_t CtqResumePc = 32'h0000_7000;
  localparam int unsigned FetchBlockBits = 3;

  longint unsigned probe_cycle = 0;
  longint unsigned cfg_cycles[$];
  bit resume_fetch_seen[MaxHarts];
  longint unsigned resume_fetch_cycle[MaxHarts];
  // Breakdown of the first transfer: PUSH writes accepted, hand-over interrupt rise per hart.
  longint unsigned push_cycles[$];
  bit handover_seen[MaxHarts];
  longint unsigned handover_cycle[MaxHarts];

  `include "idscp_top_sys_sb.sv"
  `include "idscp_top_sys_test.sv"
  `include "idscp_top_ctq_test.sv"

idscp_top_ctq_test test;

  tb_top u_tb ();

  // Sampled at the rising edge: the values of the cycle that ends there.
  always @(posedge u_tb.clk_core) begin
    if (!u_tb.sys_if.rst_core_n) begin
      probe_cycle = 0;
    end else begin
      probe_cycle++;
      if (u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
          idscp_regmap_pkg::CTQ_CONFIG)
        cfg_cycles.push_back(probe_cycle);
      if (cfg_cycles.size() == 1 &&
          u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
          idscp_regmap_pkg::CTQ_PUSH)
        push_cycles.push_back(probe_cycle);
      for (int unsigned i = 0; i < Cfg.num_cmp_harts; i++) begin
        if (cfg_cycles.size() == 1 && !handover_seen[i+1] &&
            u_tb.u_dut.cmp_irq[i].local_irq[idscp_pkg::CmpLocalCtq]) begin
          handover_seen[i+1]  = 1'b1;
          handover_cycle[i+1] = probe_cycle;
        end
      end
      if (u_tb.u_dut.cmpi_req_valid && u_tb.u_dut.cmpi_req_ready &&
          u_tb.u_dut.cmpi_req.addr[31:FetchBlockBits] == CtqResumePc[31:FetchBlockBits] &&
          cfg_cycles.size() != 0 && !resume_fetch_seen[u_tb.u_dut.cmpi_req.hart]) begin
        resume_fetch_seen[u_tb.u_dut.cmpi_req.hart]  = 1'b1;
        resume_fetch_cycle[u_tb.u_dut.cmpi_req.hart] = probe_cycle;
      end
      for (int unsigned i = 0; i < Cfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart && test != null)
          test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end

  initial begin
    foreach (resume_fetch_seen[h]) begin
      resume_fetch_seen[h] = 1'b0;
      handover_seen[h] = 1'b0;
    end
    wait (g_env != null);
    test = new("top_ctq", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
