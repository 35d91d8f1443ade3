// idscp_top_sup_upset_probes: probes of the top-level test top_sup_upset (single-event upsets of
// the triplicated supervision units; idscp_top_sup_upset_test). Included in the module
// tb_top_tests, whose harness instance is u_tb. The probes perform the upsets (one copy of one
// register of a unit inverted in one bit for one cycle of the unit's clock: forced 0.1 ns after a
// rising edge, released 0.1 ns before the next; the copy's next load, the voted value at every
// edge, scrubs it), count the events at the EMU's event ports (each voter port apart, with the
// source and severity of its last event and the cycle of its first), pass the run
// controller's restart pulses to the scoreboard and note the cycle of the context queue's CONFIG
// write and of the run controller's first RC_RUN write that starts a compute hart. They only
// watch, and only while top_sup_upset runs (sup_test is set by make_test()). Cycles count
// clk_core edges after the reset release. With +sup_trace they print the voters' bank's record
// changes, the EMU block's register requests and responses and every EMU event (lines SUPTR).
//
// Units whose triplication has landed: the copies named below exist only then, so each unit's
// upset is compiled in by its define (the test reports the others as waiting). Define one at the
// landing of its unit, with the copy path its unit chapter gives:
//   SUP_UPSET_WDT   watchdog count (clk_aon)
//   SUP_UPSET_EMU   EMU record field (the record address of bank 0)
//   SUP_UPSET_INTC  interrupt-controller pending bit
//   SUP_UPSET_RC    run-controller run bit
`define SUP_UPSET_WDT
`define SUP_UPSET_EMU
`define SUP_UPSET_INTC
`define SUP_UPSET_RC
`define SUP_UPSET_WDT_COPY u_tb.u_dut.u_periph.u_wdt.u_aon.u_count_q.copy_a_q
`define SUP_UPSET_EMU_COPY u_tb.u_dut.u_periph.u_emu.gen_bank[0].u_bank.u_rec_addr_q.copy_b_q
`define SUP_UPSET_INTC_COPY u_tb.u_dut.u_periph.u_intc.u_gateway.u_pending_q.copy_c_q
`define SUP_UPSET_RC_COPY u_tb.u_dut.u_periph.u_rc.u_run_q.copy_a_q

localparam idscp_cfg_pkg::cfg_t SupCfg = `IDSCP_TB_CFG;
localparam int unsigned SupNumUpsets = 4;
// The upsets in the order of each run: watchdog, EMU, interrupt controller, run controller.
localparam int unsigned SupUpWdt = 0;
localparam int unsigned SupUpEmu = 1;
localparam int unsigned SupUpIntc = 2;
localparam int unsigned SupUpRc = 3;
// The upset bit of each copy: count bit 3, record address bit 5, pending bit of source 5 (no
// source is pending in the workloads), run bit of hart 1 (the run register holds the compute
// harts' bits, hart 1 at bit 0).
localparam int unsigned SupUpBit[SupNumUpsets] = '{3, 5, 5, 0};
// Voters' bank of the EMU (register chapter): server-main bank 5, bring-up bank 1.
localparam int unsigned SupVoterBank = (SupCfg.num_cmp_harts == 2) ? 1 : 5;
localparam realtime SupEdgeDelay = 0.1ns;
localparam realtime SupCoreHold = 2.3ns;  // clk_core period 2.5 ns
localparam realtime SupAonHold = 9.8ns;  // clk_aon period 10 ns
// Voter ports of the EMU (the supervision units and, for completeness, the control core and the
// context queue).
localparam int unsigned SupNumVoterPorts = 7;
localparam int unsigned SupVoterPort[SupNumVoterPorts] = '{
    idscp_pkg::ERR_PORT_CC_VOTER,
    idscp_pkg::ERR_PORT_CTQ_VOTER,
    idscp_pkg::ERR_PORT_WDT_VOTER,
    idscp_pkg::ERR_PORT_RC_VOTER,
    idscp_pkg::ERR_PORT_EMU_VOTER,
    idscp_pkg::ERR_PORT_INTC_VOTER,
    idscp_pkg::ERR_PORT_RB_VOTER
};

idscp_top_sys_test sup_test = null;
longint unsigned sup_probe_cycle = 0;
int unsigned sup_port_events[idscp_pkg::NumErrPorts];
idscp_pkg::err_event_t sup_port_last[idscp_pkg::NumErrPorts];
longint unsigned sup_port_first[idscp_pkg::NumErrPorts];  // cycle of the port's first event
longint unsigned sup_cfg_cycle = 0;
bit sup_cfg_seen = 1'b0;
longint unsigned sup_run_cycle = 0;  // cycle of the RC_RUN write that starts the compute harts
bit sup_run_seen = 1'b0;
logic [63:0] sup_v;

function automatic void sup_probe_clear();
  foreach (sup_port_events[p]) begin
    sup_port_events[p] = 0;
    sup_port_last[p]   = '0;
    sup_port_first[p]  = 0;
  end
  sup_cfg_seen  = 1'b0;
  sup_cfg_cycle = 0;
  sup_run_seen  = 1'b0;
  sup_run_cycle = 0;
endfunction

// Whether the unit of upset u has landed (its copy exists and its upset is compiled in).
function automatic bit sup_landed(int unsigned u);
  case (u)
`ifdef SUP_UPSET_WDT
    SupUpWdt:  return 1'b1;
`endif
`ifdef SUP_UPSET_EMU
    SupUpEmu:  return 1'b1;
`endif
`ifdef SUP_UPSET_INTC
    SupUpIntc: return 1'b1;
`endif
`ifdef SUP_UPSET_RC
    SupUpRc:   return 1'b1;
`endif
    default:   return 1'b0;
  endcase
endfunction

// Whether the voters' bank holds a valid record (one that the firmware has not cleared).
function automatic bit sup_voter_valid();
  return u_tb.u_dut.u_periph.u_emu.view[SupVoterBank].rec.valid;
endfunction

// Inverts bit b of the copy of upset u for one cycle of the unit's clock (nothing for a unit
// that has not landed).
task automatic sup_upset(int unsigned u, int unsigned b);
  case (u)
`ifdef SUP_UPSET_WDT
    SupUpWdt: begin
      @(posedge u_tb.clk_aon);
      #(SupEdgeDelay);
      sup_v = 64'(`SUP_UPSET_WDT_COPY);
      sup_v[b] = ~sup_v[b];
      force `SUP_UPSET_WDT_COPY = sup_v[$bits(`SUP_UPSET_WDT_COPY)-1:0];
      #(SupAonHold);
      release `SUP_UPSET_WDT_COPY;
    end
`endif
`ifdef SUP_UPSET_EMU
    SupUpEmu: begin
      @(posedge u_tb.clk_core);
      #(SupEdgeDelay);
      sup_v = 64'(`SUP_UPSET_EMU_COPY);
      sup_v[b] = ~sup_v[b];
      force `SUP_UPSET_EMU_COPY = sup_v[$bits(`SUP_UPSET_EMU_COPY)-1:0];
      #(SupCoreHold);
      release `SUP_UPSET_EMU_COPY;
    end
`endif
`ifdef SUP_UPSET_INTC
    SupUpIntc: begin
      @(posedge u_tb.clk_core);
      #(SupEdgeDelay);
      sup_v = 64'(`SUP_UPSET_INTC_COPY);
      sup_v[b] = ~sup_v[b];
      force `SUP_UPSET_INTC_COPY = sup_v[$bits(`SUP_UPSET_INTC_COPY)-1:0];
      #(SupCoreHold);
      release `SUP_UPSET_INTC_COPY;
    end
`endif
`ifdef SUP_UPSET_RC
    SupUpRc: begin
      @(posedge u_tb.clk_core);
      #(SupEdgeDelay);
      sup_v = 64'(`SUP_UPSET_RC_COPY);
      sup_v[b] = ~sup_v[b];
      force `SUP_UPSET_RC_COPY = sup_v[$bits(`SUP_UPSET_RC_COPY)-1:0];
      #(SupCoreHold);
      release `SUP_UPSET_RC_COPY;
    end
`endif
    default: ;
  endcase
endtask

// The upsets run in this module's process, at the test's request (a force from a class task
// would make the forced variable a target of blocking assignments for Verilator).
int sup_req = -1;
initial begin
  forever begin
    wait (sup_req >= 0);
    sup_upset(sup_req, SupUpBit[sup_req]);
    sup_req = -1;
  end
end

always @(posedge u_tb.clk_core) begin
  if (sup_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      sup_probe_cycle = 0;
    end else begin
      sup_probe_cycle++;
      for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid === 1'b1) begin
          if (sup_port_events[p] == 0) sup_port_first[p] = sup_probe_cycle;
          sup_port_events[p]++;
          sup_port_last[p] = u_tb.u_dut.u_periph.u_emu.events_i[p];
        end
      end
      if (!sup_cfg_seen && u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_CTQ] &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].write &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_CTQ].addr[11:0] ==
          idscp_regmap_pkg::CTQ_CONFIG) begin
        sup_cfg_seen  = 1'b1;
        sup_cfg_cycle = sup_probe_cycle;
      end
      if (!sup_run_seen && u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_RUNCTL] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_RUNCTL] &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_RUNCTL].write &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_RUNCTL].addr[11:0] ==
          idscp_regmap_pkg::RC_RUN &&
          u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_RUNCTL].wdata != '0) begin
        sup_run_seen  = 1'b1;
        sup_run_cycle = sup_probe_cycle;
      end
      for (int unsigned i = 0; i < SupCfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart)
          sup_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end
end

// Trace (+sup_trace): the voters' bank's record, sequence number and count when they change, the
// EMU block's register requests and responses, and the events at every EMU port.
bit sup_trace = 1'b0;
initial sup_trace = $test$plusargs("sup_trace");
idscp_emu_pkg::emu_bank_view_t sup_tr_last;
always @(posedge u_tb.clk_core) begin
  if (sup_test != null && sup_trace && u_tb.sys_if.rst_core_n) begin
    idscp_emu_pkg::emu_bank_view_t v;
    v = u_tb.u_dut.u_periph.u_emu.view[SupVoterBank];
    if (v.rec != sup_tr_last.rec || v.seq != sup_tr_last.seq || v.count != sup_tr_last.count)
      $display(
          "SUPTR %0d voter bank valid %0d ovf %0d src %0d seq %0d count %0d",
          sup_probe_cycle,
          v.rec.valid,
          v.rec.overflow,
          v.rec.src,
          v.seq,
          v.count
      );
    sup_tr_last = v;
    if (u_tb.u_dut.u_periph.u_emu.rb_req_valid_i)
      $display(
          "SUPTR %0d req mst %0d addr %08h wr %0d strb %h wdata %08h",
          sup_probe_cycle,
          u_tb.u_dut.u_periph.u_emu.rb_req_i.master,
          u_tb.u_dut.u_periph.u_emu.rb_req_i.addr,
          u_tb.u_dut.u_periph.u_emu.rb_req_i.write,
          u_tb.u_dut.u_periph.u_emu.rb_req_i.strb,
          u_tb.u_dut.u_periph.u_emu.rb_req_i.wdata
      );
    if (u_tb.u_dut.u_periph.u_emu.rb_rsp_valid_o)
      $display(
          "SUPTR %0d rsp rdata %08h", sup_probe_cycle, u_tb.u_dut.u_periph.u_emu.rb_rsp_o.rdata
      );
    for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++)
    if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid === 1'b1)
      $display(
          "SUPTR %0d event port %0d src %0d sev %0d",
          sup_probe_cycle,
          p,
          u_tb.u_dut.u_periph.u_emu.events_i[p].src,
          u_tb.u_dut.u_periph.u_emu.events_i[p].sev
      );
  end
end
