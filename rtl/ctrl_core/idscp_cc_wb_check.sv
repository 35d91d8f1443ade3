// idscp_cc_wb_check: trap and debug decision of the control core's writeback stage.
// Function: for the instruction in the execute/writeback register, the checks of its first
// writeback cycle in priority order: debug halt request (held while execute holds a started
// multiply/divide, deferred behind a multiply/divide in writeback), interrupt, execute trigger,
// fetch fault, illegal instruction (decoder, CSR check, MRET in U mode), ECALL/EBREAK,
// load/store trigger (matched in execute), misaligned address, access fault (region decode or
// PMP). Also the data port of the access and whether a store is posted (full-word TCM store,
// any register-segment store).
// Latency: combinational (from the execute/writeback register, CSR state and the halt request).
// Handshakes: none.
`include "idscp_assert.svh"

module idscp_cc_wb_check #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Instruction in writeback
    input  idscp_cc_pkg::exwb_t                                exwb_i,
    // CSR state and checks
    input  idscp_riscv_pkg::priv_e                             priv_i,
    input  logic                                               data_priv_m_i,
    input  logic                                               dcsr_ebreakm_i,
    input  logic                                               dcsr_ebreaku_i,
    input  logic                   [Cfg.pmp_regions-1:0][ 7:0] pmp_cfg_i,
    input  logic                   [Cfg.pmp_regions-1:0][31:0] pmp_addr_i,
    input  logic                                               csr_illegal_i,
    input  logic                                               irq_take_i,
    input  idscp_pkg::word_t                                   irq_cause_i,
    // Debug: halt request, single step, a started multiply/divide in execute (from flops)
    input  logic                                               halt_req_i,
    input  logic                                               step_i,
    input  logic                                               ex_md_busy_i,
    // Access classification
    output logic                                               is_mem_o,
    output logic                                               is_csr_o,
    output idscp_cc_pkg::dport_e                               port_sel_o,
    output logic                                               post_cand_o,
    output logic                                               post_rb_cand_o,
    // Debug halt around a multiply/divide
    output logic                                               halt_wait_o,
    output logic                                               halt_after_o,
    // Decision of the first cycle
    output logic                                               pre_halt_o,
    output logic                   [                2:0]       pre_halt_cause_o,
    output logic                                               pre_trap_o,
    output idscp_pkg::word_t                                   pre_cause_o,
    output idscp_pkg::word_t                                   pre_tval_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_wb_check: illegal Cfg")

  localparam logic [TcmWindowBits:0] ItcmLimit = (TcmWindowBits + 1)'(Cfg.itcm_bytes);
  localparam logic [TcmWindowBits:0] DtcmLimit = (TcmWindowBits + 1)'(Cfg.dtcm_bytes);

  logic is_mem;
  addr_t addr;
  region_e region;
  logic misaligned;
  logic region_fault;
  dport_e port_sel;
  logic pmp_deny;
  logic trig_ls;
  logic trig_ls_halt;
  logic ebreak_dbg;
  logic is_csr;
  logic illegal;

  assign is_mem = exwb_i.load || exwb_i.store;
  assign addr   = exwb_i.result;
  assign region = decode_region(addr);
  assign is_csr = (exwb_i.csr_op != CSR_OP_NONE);

  always_comb begin
    unique case (exwb_i.mem_size)
      MEM_SIZE_B: misaligned = 1'b0;
      MEM_SIZE_H: misaligned = addr[0];
      default:    misaligned = (addr[1:0] != 2'b00);
    endcase
  end

  always_comb begin
    port_sel = DPORT_MEM;
    region_fault = 1'b0;
    unique case (region)
      REGION_ITCM: begin
        port_sel = DPORT_TCM;
        region_fault = ({1'b0, addr[TcmWindowBits-1:0]} >= ItcmLimit);
      end
      REGION_DTCM: begin
        port_sel = DPORT_TCM;
        region_fault = ({1'b0, addr[TcmWindowBits-1:0]} >= DtcmLimit);
      end
      REGION_SHARED:   port_sel = DPORT_RBS;
      REGION_PRIVATE:  port_sel = DPORT_RBP;
      REGION_EXTERNAL: port_sel = DPORT_MEM;
      default:         region_fault = 1'b1;  // AXI subordinate registers, fast page, hole
    endcase
  end

  idscp_cc_pmp #(
      .Cfg(Cfg)
  ) u_pmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (pmp_cfg_i),
      .addr_i       (pmp_addr_i),
      .access_addr_i(addr),
      .priv_m_i     (data_priv_m_i),
      .read_i       (exwb_i.load),
      .write_i      (exwb_i.store),
      .exec_i       (1'b0),
      .deny_o       (pmp_deny)
  );

  // Load/store triggers are matched in execute on the data address (exwb_i.trig_ls).
  assign trig_ls = exwb_i.trig_ls;
  assign trig_ls_halt = exwb_i.trig_ls_halt;

  // A full-word TCM store is posted to the store buffer and retires in its first cycle: the TCM
  // cannot answer a full-lane write with an error, so nothing is lost by not waiting. Sub-word
  // TCM stores (read-modify-write in the TCM, which answers an uncorrectable word with an error),
  // loads and external stores wait for their response and stay precise. A store of any size to
  // a register segment is posted to the register-bus store buffer and retires in its first
  // cycle; its error response can no longer fault precisely and pulses bus_err_o instead.
  logic post_cand;
  logic post_rb_cand;

  assign post_cand = exwb_i.store && (port_sel == DPORT_TCM) && (exwb_i.mem_size == MEM_SIZE_W);
  assign post_rb_cand = exwb_i.store && ((port_sel == DPORT_RBS) || (port_sel == DPORT_RBP));
  assign ebreak_dbg = exwb_i.ebreak && ((priv_i == PRIV_M) ? dcsr_ebreakm_i : dcsr_ebreaku_i);
  assign illegal = exwb_i.illegal || (is_csr && csr_illegal_i) ||
                   (exwb_i.mret && (priv_i == PRIV_U));

  // Debug halt request and a multiply/divide: one that has started in execute is never abandoned
  // (a debugger halting more often than every 35 cycles would otherwise restart it for ever), so
  // the request waits while execute holds a busy one (halt_wait), and a multiply/divide in
  // writeback (its 35 cycles spent) completes or traps and the core halts after it (halt_after),
  // as after a single step. All terms come from flops; they only gate the request at the head of
  // the decision below.
  logic md_wb;  // writeback holds a multiply/divide
  logic halt_wait;
  logic halt_before;  // halt before the instruction in writeback
  logic halt_after;  // halt after the instruction in writeback

  assign md_wb = (exwb_i.res_sel == RES_MULDIV);
  assign halt_wait = ex_md_busy_i;
  assign halt_before = halt_req_i && !md_wb && !halt_wait;
  assign halt_after = halt_req_i && md_wb;

  // Decision of the first cycle, highest priority first.
  logic        pre_halt;  // enter debug before the instruction
  logic  [2:0] pre_halt_cause;
  logic        pre_trap;  // take a trap instead of the instruction
  word_t       pre_cause;
  word_t       pre_tval;

  always_comb begin
    pre_halt = 1'b0;
    pre_halt_cause = DBG_CAUSE_HALTREQ;
    pre_trap = 1'b0;
    pre_cause = '0;
    pre_tval = '0;
    if (halt_before) begin
      pre_halt = 1'b1;
    end else if (irq_take_i && !step_i && !halt_req_i && !md_wb) begin
      // Not on a multiply/divide: its finished result is kept, the next instruction takes it.
      pre_trap  = 1'b1;
      pre_cause = irq_cause_i;
    end else if (exwb_i.trig_exec) begin
      pre_halt = exwb_i.trig_exec_halt;
      pre_halt_cause = DBG_CAUSE_TRIGGER;
      pre_trap = !exwb_i.trig_exec_halt;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = exwb_i.pc;
    end else if (exwb_i.fetch_fault) begin
      pre_trap  = 1'b1;
      pre_cause = word_t'(EXC_INSN_ACCESS);
      pre_tval  = exwb_i.fault_addr;
    end else if (illegal) begin
      pre_trap  = 1'b1;
      pre_cause = word_t'(EXC_ILLEGAL_INSN);
      pre_tval  = exwb_i.raw;
    end else if (exwb_i.ecall) begin
      pre_trap  = 1'b1;
      pre_cause = (priv_i == PRIV_M) ? word_t'(EXC_ECALL_M) : word_t'(EXC_ECALL_U);
    end else if (exwb_i.ebreak) begin
      pre_halt = ebreak_dbg;
      pre_halt_cause = DBG_CAUSE_EBREAK;
      pre_trap = !ebreak_dbg;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = exwb_i.pc;
    end else if (is_mem && trig_ls) begin
      pre_halt = trig_ls_halt;
      pre_halt_cause = DBG_CAUSE_TRIGGER;
      pre_trap = !trig_ls_halt;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = addr;
    end else if (is_mem && misaligned) begin
      pre_trap  = 1'b1;
      pre_cause = exwb_i.store ? word_t'(EXC_STORE_MISALIGNED) : word_t'(EXC_LOAD_MISALIGNED);
      pre_tval  = addr;
    end else if (is_mem && (region_fault || pmp_deny)) begin
      pre_trap  = 1'b1;
      pre_cause = exwb_i.store ? word_t'(EXC_STORE_ACCESS) : word_t'(EXC_LOAD_ACCESS);
      pre_tval  = addr;
    end
  end

  // The checks read a part of the execute/writeback register; the rest is the caller's.
  logic unused_check;
  assign unused_check = ^exwb_i;

  assign is_mem_o = is_mem;
  assign is_csr_o = is_csr;
  assign port_sel_o = port_sel;
  assign post_cand_o = post_cand;
  assign post_rb_cand_o = post_rb_cand;
  assign halt_wait_o = halt_wait;
  assign halt_after_o = halt_after;
  assign pre_halt_o = pre_halt;
  assign pre_halt_cause_o = pre_halt_cause;
  assign pre_trap_o = pre_trap;
  assign pre_cause_o = pre_cause;
  assign pre_tval_o = pre_tval;

  `IDSCP_ASSERT(HaltOrTrap, !(pre_halt && pre_trap), clk_i, rst_ni)
  `IDSCP_ASSERT(PostOnlyStores, (post_cand || post_rb_cand) |-> exwb_i.store, clk_i, rst_ni)

endmodule
