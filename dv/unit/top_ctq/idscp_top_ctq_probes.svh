// idscp_top_ctq_probes: probes of the top-level test top_ctq (context transfer queue:
// broadcast of a 32-word context to every compute hart with the hand-over interrupt and its
// latency, abort mid-broadcast, restart of each hart from a context; idscp_top_ctq_test).
// Included in the module tb_top_tests, whose harness instance is u_tb. The probes observe, from
// hierarchical signals of the design, the CONFIG writes accepted by the queue's register block
// (behind the register fabric of the peripheral block), the compute harts' granted ITCM fetches
// of the resume PC and the run controller's restart pulses (passed to the scoreboard). They
// only watch, and only while top_ctq runs (ctq_test is set by make_test()). Cycles count
// clk_core edges after the reset release.

localparam idscp_cfg_pkg::cfg_t CtqCfg = `IDSCP_TB_CFG;
// ctq_test.h: entry, harts, resume PC; the programs built with CTQ_BRINGUP_MIN (cc_ctq_2,
// ctq_cmp_2) for the bring-up configuration (two compute harts, 4 KB ITCM).
localparam bit CtqBringup = CtqCfg.num_cmp_harts == 2;
localparam word_t CtqEntryPc = CtqBringup ? 32'h8000_0000 : 32'h0000_2000;
localparam int unsigned CtqHarts = ((1 << CtqCfg.num_cmp_harts) - 1) << 1;
localparam word_t CtqResumePc = CtqBringup ? 32'h0000_0D00 : 32'h0000_7000;
localparam int unsigned CtqFetchBlockBits = 3;

idscp_top_sys_test ctq_test = null;
longint unsigned ctq_probe_cycle = 0;
longint unsigned ctq_cfg_cycles[$];
bit ctq_resume_fetch_seen[MaxHarts];
longint unsigned ctq_resume_fetch_cycle[MaxHarts];
// Breakdown of the first transfer: PUSH writes accepted, STATUS reads accepted, hand-over
// interrupt rise per hart, pops per hart (hit-path commits and fast-page CTQ_POP responses
// without error).
longint unsigned ctq_push_cycles[$];
longint unsigned ctq_status_cycles[$];
bit ctq_handover_seen[MaxHarts];
longint unsigned ctq_handover_cycle[MaxHarts];
int unsigned ctq_pops[MaxHarts];
longint unsigned ctq_first_pop_cycle[MaxHarts];
longint unsigned ctq_last_pop_cycle[MaxHarts];
// Responses of the CTQ block in the first transfer: the block answers every request in the next
// cycle, in order, so each response belongs to the oldest request not answered yet (1: a PUSH).
bit ctq_rsp_is_push[$];
// Kind of each hart's fast-page request not answered yet (a hart has at most one): 1 a CTQ_POP.
bit ctq_fp_is_pop[MaxHarts];
// +ctq_trace: print a cycle trace of the first transfer (diagnosis of where the cycles of the
// broadcast go; no check depends on it): the retired instructions of the control core and of the
// compute harts, the control core's ITCM fetch grants and decode, the compute front end's ITCM
// fetch grants and requests not granted, each hart's issue, and the queue's pushes, STATUS reads
// and pops (ctq_trace_cycle).
bit ctq_trace = 1'b0;
localparam longint unsigned CtqTraceCycles = 1000;
int unsigned ctq_push_refused = 0;
int unsigned ctq_push_answered = 0;

// Empties the records for the next run (called before its reset).
function automatic void ctq_probe_clear();
  ctq_cfg_cycles.delete();
  ctq_push_cycles.delete();
  ctq_status_cycles.delete();
  ctq_rsp_is_push.delete();
  ctq_push_refused  = 0;
  ctq_push_answered = 0;
  foreach (ctq_resume_fetch_seen[h]) begin
    ctq_resume_fetch_seen[h] = 1'b0;
    ctq_resume_fetch_cycle[h] = 0;
    ctq_handover_seen[h] = 1'b0;
    ctq_handover_cycle[h] = 0;
    ctq_pops[h] = 0;
    ctq_first_pop_cycle[h] = 0;
    ctq_last_pop_cycle[h] = 0;
    ctq_fp_is_pop[h] = 1'b0;
  end
endfunction

function automatic void ctq_note_pop(int unsigned h);
  if (h >= MaxHarts) return;
  if (ctq_pops[h] == 0) ctq_first_pop_cycle[h] = ctq_probe_cycle;
  ctq_pops[h]++;
  ctq_last_pop_cycle[h] = ctq_probe_cycle;
endfunction

// One line of the cycle trace: fetch, decode and issue of both cores and the queue's accesses in
// the cycle that ends at this edge (+ctq_trace).
function automatic void ctq_trace_cycle(longint unsigned c);
  string line = "";
  if (u_tb.u_dut.cci_req_valid)
    line = {
      line,
      $sformatf(" ccif %08h%s", u_tb.u_dut.cci_req.addr, u_tb.u_dut.cci_req_ready ? "" : " wait")
    };
  if (u_tb.u_dut.u_cc.u_fetch.ir_taken_i)
    line = {line, $sformatf(" ccid %08h", u_tb.u_dut.u_cc.u_fetch.ir_o.pc)};
  if (u_tb.u_dut.cmpi_req_valid)
    line = {
      line,
      $sformatf(
          " fe h%0d %08h%s",
          u_tb.u_dut.cmpi_req.hart,
          u_tb.u_dut.cmpi_req.addr,
          u_tb.u_dut.cmpi_req_ready ? "" : " wait"
      )
    };
  for (int unsigned i = 0; i < CtqCfg.num_cmp_harts; i++) begin
    if (u_tb.u_dut.u_cmp.insn_pop[i])
      line = {line, $sformatf(" is h%0d %08h", i + 1, u_tb.u_dut.u_cmp.insn[i].pc)};
  end
  if (u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
      u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ])
    line = {
      line,
      $sformatf(
          " ctq %s %03h",
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write ? "wr" : "rd",
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0]
      )
    };
  if (u_tb.u_dut.u_periph.ctq_pop_valid_i)
    line = {line, $sformatf(" pop h%0d", u_tb.u_dut.u_periph.ctq_pop_hart_i)};
  if (u_tb.u_dut.u_periph.fp_req_valid_i)
    line = {
      line,
      $sformatf(
          " fp h%0d %03h%s",
          u_tb.u_dut.u_periph.fp_req_i.hart,
          u_tb.u_dut.u_periph.fp_req_i.addr[10:0],
          u_tb.u_dut.u_periph.fp_req_ready_o ? "" : " wait"
      )
    };
  if (u_tb.u_dut.u_periph.fp_rsp_valid_o)
    line = {
      line,
      $sformatf(
          " fprsp h%0d%s",
          u_tb.u_dut.u_periph.fp_rsp_o.hart,
          u_tb.u_dut.u_periph.fp_rsp_o.error ? " err" : ""
      )
    };
  if (line != "") $display("ctq_trace +%0d cyc%s", c, line);
endfunction

// Sampled at the rising edge: the values of the cycle that ends there.
always @(posedge u_tb.clk_core) begin
  if (ctq_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      ctq_probe_cycle = 0;
    end else begin
      ctq_probe_cycle++;
      if (u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
          idscp_regmap_pkg::CTQ_CONFIG)
        ctq_cfg_cycles.push_back(ctq_probe_cycle);
      // The response of cycle t answers a request accepted before t: taken before this
      // cycle's request is queued.
      if (ctq_cfg_cycles.size() == 1 &&
          u_tb.u_dut.u_periph.blk_rsp_valid[idscp_regmap_pkg::BLK_CTQ] &&
          ctq_rsp_is_push.size() != 0) begin
        if (ctq_rsp_is_push.pop_front()) begin
          ctq_push_answered++;
          if (u_tb.u_dut.u_periph.blk_rsp[idscp_regmap_pkg::BLK_CTQ].error) ctq_push_refused++;
        end
      end
      if (ctq_cfg_cycles.size() == 1 &&
          u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ]) begin
        bit is_push;
        is_push = u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
            u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
            idscp_regmap_pkg::CTQ_PUSH;
        ctq_rsp_is_push.push_back(is_push);
        if (is_push) ctq_push_cycles.push_back(ctq_probe_cycle);
        if (!u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
            u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
            idscp_regmap_pkg::CTQ_STATUS)
          ctq_status_cycles.push_back(ctq_probe_cycle);
      end
      if (ctq_cfg_cycles.size() == 1 && u_tb.u_dut.u_periph.ctq_pop_valid_i)
        ctq_note_pop(u_tb.u_dut.u_periph.ctq_pop_hart_i);
      if (ctq_cfg_cycles.size() == 1 && u_tb.u_dut.u_periph.fp_rsp_valid_o &&
          !u_tb.u_dut.u_periph.fp_rsp_o.error &&
          ctq_fp_is_pop[u_tb.u_dut.u_periph.fp_rsp_o.hart])
        ctq_note_pop(u_tb.u_dut.u_periph.fp_rsp_o.hart);
      if (u_tb.u_dut.u_periph.fp_req_valid_i && u_tb.u_dut.u_periph.fp_req_ready_o)
        ctq_fp_is_pop[u_tb.u_dut.u_periph.fp_req_i.hart] = !u_tb.u_dut.u_periph.fp_req_i.write &&
            u_tb.u_dut.u_periph.fp_req_i.addr[10:0] == idscp_regmap_pkg::FP_CTQ_POP;
      if (ctq_trace && ctq_cfg_cycles.size() == 1 &&
          ctq_probe_cycle - ctq_cfg_cycles[0] < CtqTraceCycles)
        ctq_trace_cycle(ctq_probe_cycle - ctq_cfg_cycles[0]);
      if (ctq_trace && ctq_cfg_cycles.size() == 1 &&
          ctq_probe_cycle - ctq_cfg_cycles[0] < CtqTraceCycles && u_tb.retire_if.cc.valid)
        $display(
            "ctq_trace +%0d cc pc %08h insn %08h%s",
            ctq_probe_cycle - ctq_cfg_cycles[0],
            u_tb.retire_if.cc.pc,
            u_tb.retire_if.cc.insn,
            u_tb.retire_if.cc.mem_valid ? $sformatf(
                " %s %08h", u_tb.retire_if.cc.mem_write ? "st" : "ld", u_tb.retire_if.cc.mem_addr
            ) : ""
        );
      if (ctq_trace && ctq_cfg_cycles.size() == 1 &&
          ctq_probe_cycle - ctq_cfg_cycles[0] < CtqTraceCycles && u_tb.retire_if.cmp.valid)
        $display(
            "ctq_trace +%0d h%0d pc %08h insn %08h%s",
            ctq_probe_cycle - ctq_cfg_cycles[0],
            u_tb.retire_if.cmp.hart,
            u_tb.retire_if.cmp.pc,
            u_tb.retire_if.cmp.insn,
            u_tb.retire_if.cmp.mem_valid ? $sformatf(
                " %s %08h", u_tb.retire_if.cmp.mem_write ? "st" : "ld", u_tb.retire_if.cmp.mem_addr
            ) : ""
        );
      for (int unsigned i = 0; i < CtqCfg.num_cmp_harts; i++) begin
        if (ctq_cfg_cycles.size() == 1 && !ctq_handover_seen[i+1] &&
            u_tb.u_dut.cmp_irq[i].local_irq[idscp_pkg::CmpLocalCtq]) begin
          ctq_handover_seen[i+1]  = 1'b1;
          ctq_handover_cycle[i+1] = ctq_probe_cycle;
        end
      end
      if (u_tb.u_dut.cmpi_req_valid && u_tb.u_dut.cmpi_req_ready &&
          u_tb.u_dut.cmpi_req.addr[31:CtqFetchBlockBits] == CtqResumePc[31:CtqFetchBlockBits] &&
          ctq_cfg_cycles.size() != 0 && !ctq_resume_fetch_seen[u_tb.u_dut.cmpi_req.hart]) begin
        ctq_resume_fetch_seen[u_tb.u_dut.cmpi_req.hart]  = 1'b1;
        ctq_resume_fetch_cycle[u_tb.u_dut.cmpi_req.hart] = ctq_probe_cycle;
      end
      for (int unsigned i = 0; i < CtqCfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart)
          ctq_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end
end

initial begin
  ctq_trace = $test$plusargs("ctq_trace");
  ctq_probe_clear();
end
