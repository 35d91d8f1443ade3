// idscp_cc_csr: CSR file, privilege state, counters, interrupt pending logic and debug CSRs of
// the control core.
// Function: one access port used by CSR instructions in writeback and by the debug access port
// while halted (dcsr and dpc only there). The access is checked combinationally (existence,
// privilege, counter enable, write to a read-only CSR); the write happens when commit_i is
// high. Trap entry, MRET, debug halt entry and resume update the machine state. mip reflects
// the interrupt lines registered once (one cycle of latency); interrupts are ranked MEI, MSI,
// MTI, then local 16..31, lowest index first. With Cfg.zihpm the performance-monitor CSRs are
// idscp_cc_hpm's (read data and decode in, the write of the cycle out); mcountinhibit CY and IR
// stop mcycle and minstret here, and mip bit 13 (ranked after MTI) is its overflow interrupt.
// mcycle and minstret hold the count of the last cycle and of the instruction retired in it in a
// pending bit each, added at the next edge; their values (reads) are register plus pending bit.
// Latency: read and check combinational from flops; writes and state updates at the next edge.
`include "idscp_assert.svh"

module idscp_cc_csr #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Access port
    input logic [11:0] addr_i,
    input idscp_cc_pkg::csr_op_e op_i,
    input logic we_i,  // the access writes
    input idscp_pkg::word_t wdata_i,  // operand (rs1 or uimm)
    input logic dbg_i,  // debug access port
    input logic commit_i,  // perform the write now
    output idscp_pkg::word_t rdata_o,
    output logic illegal_o,
    // Legality of the CSR access of the instruction in writeback (its own address, never the
    // debug port's, so the check starts from the execute/writeback register)
    input logic [11:0] insn_addr_i,
    input logic insn_we_i,
    output logic insn_illegal_o,
    // Trap entry and return
    input logic trap_i,
    input idscp_pkg::word_t trap_cause_i,
    input idscp_pkg::word_t trap_tval_i,
    input idscp_pkg::addr_t trap_epc_i,
    input logic mret_i,
    // Retirement (minstret); unretire: a load that retired with its raw TCM word takes an access
    // fault in its replay (one cycle later), so its count is taken back
    input logic retire_i,
    input logic unretire_i,
    // Debug mode entry and exit
    input logic dbg_halt_i,
    input idscp_pkg::addr_t dbg_dpc_i,
    input logic [2:0] dbg_cause_i,
    input logic dbg_resume_i,
    // Interrupt lines, timer, disagreement count
    input idscp_pkg::hart_irq_t irq_i,
    input logic [63:0] mtime_i,
    input idscp_pkg::word_t voter_count_i,
    // State to the pipeline
    output idscp_riscv_pkg::priv_e priv_o,
    output logic data_priv_m_o,  // effective data privilege
    output idscp_pkg::addr_t mtvec_o,
    output idscp_pkg::addr_t mepc_o,
    output idscp_pkg::addr_t dpc_o,
    output logic dcsr_step_o,
    output logic dcsr_ebreakm_o,
    output logic dcsr_ebreaku_o,
    output logic [2:0] dcsr_cause_o,
    output logic [Cfg.pmp_regions-1:0][7:0] pmp_cfg_o,
    output logic [Cfg.pmp_regions-1:0][31:0] pmp_addr_o,
    output logic irq_pending_o,  // mip & mie != 0
    output logic irq_enabled_o,  // mie != 0: some interrupt could end a WFI
    output logic irq_take_o,  // pending and enabled
    output idscp_pkg::word_t irq_cause_o,
    // Performance monitors (Cfg.zihpm): read data and decode of addr_i and insn_addr_i, the
    // write of this cycle, the overflow interrupt and the counter inhibits
    input idscp_pkg::word_t hpm_rdata_i,
    input logic hpm_hit_i,
    input logic hpm_view_i,
    input logic hpm_insn_hit_i,
    input logic hpm_insn_view_i,
    output logic hpm_we_o,
    output idscp_pkg::word_t hpm_wdata_o,
    input logic hpm_lcofi_i,
    input logic hpm_cy_inhibit_i,
    input logic hpm_ir_inhibit_i,
    // Voter disagreement
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_csr: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_pmp_check, Cfg.pmp_regions == 4, "idscp_cc_csr: four PMP regions")

  localparam int unsigned NumPmp = Cfg.pmp_regions;
  localparam int unsigned IrqW = 3 + 16;
  localparam word_t MieMask = 32'hFFFF_0888 | (word_t'(Cfg.zihpm) << IRQ_LCOF);
  localparam logic [3:0] XDebugVer = 4'd4;
  localparam int unsigned DcsrXdebugverHi = 31;
  localparam int unsigned DcsrXdebugverLo = 28;
  localparam int unsigned DcsrCauseHi = 8;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrPrvHi = 1;
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrEbreakM = 15;
  localparam int unsigned DcsrEbreakU = 12;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned CntCy = 0;
  localparam int unsigned CntTm = 1;
  localparam int unsigned CntIr = 2;
  localparam int unsigned NumErr = 16 + Cfg.pmp_regions;

  typedef struct packed {
    logic mprv;
    logic [1:0] mpp;
    logic mpie;
    logic mie;
  } mstatus_t;

  typedef struct packed {
    logic ebreakm;
    logic ebreaku;
    logic step;
    logic [2:0] cause;
    logic [1:0] prv;
  } dcsr_t;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic [1:0] priv_d;
  logic [1:0] priv_q;
  mstatus_t mstatus_d;
  mstatus_t mstatus_q;
  word_t mtvec_d;
  word_t mtvec_q;
  word_t mepc_d;
  word_t mepc_q;
  word_t mcause_d;
  word_t mcause_q;
  word_t mtval_d;
  word_t mtval_q;
  word_t mscratch_d;
  word_t mscratch_q;
  word_t mie_d;
  word_t mie_q;
  logic [2:0] mcounteren_d;
  logic [2:0] mcounteren_q;
  logic [NumPmp-1:0][7:0] pmpcfg_d;
  logic [NumPmp-1:0][7:0] pmpcfg_q;
  logic [NumPmp-1:0][31:0] pmpaddr_d;
  logic [NumPmp-1:0][31:0] pmpaddr_q;
  logic [63:0] mcycle_d;
  logic [63:0] mcycle_q;
  logic [63:0] minstret_d;
  logic [63:0] minstret_q;
  logic cy_pend_d;  // this cycle counts in mcycle: added at the next edge
  logic cy_pend_q;
  logic ir_pend_d;  // an instruction retires in this cycle and counts: added at the next edge
  logic ir_pend_q;
  dcsr_t dcsr_d;
  dcsr_t dcsr_q;
  word_t dpc_d;
  word_t dpc_q;
  logic [IrqW-1:0] irq_d;
  logic [IrqW-1:0] irq_q;
  logic [NumErr-1:0] err;

  idscp_tmr_reg #(
      .Width(2),
      .ResetValue(PRIV_M)
  ) u_priv_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(priv_d),
      .q_o(priv_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width($bits(mstatus_t))
  ) u_mstatus_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mstatus_d),
      .q_o(mstatus_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mtvec_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mtvec_d),
      .q_o(mtvec_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mepc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mepc_d),
      .q_o(mepc_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mcause_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mcause_d),
      .q_o(mcause_q),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mtval_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mtval_d),
      .q_o(mtval_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mscratch_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mscratch_d),
      .q_o(mscratch_q),
      .err_o(err[6])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_mie_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mie_d),
      .q_o(mie_q),
      .err_o(err[7])
  );
  idscp_tmr_reg #(
      .Width(3)
  ) u_mcounteren_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mcounteren_d),
      .q_o(mcounteren_q),
      .err_o(err[8])
  );
  idscp_tmr_reg #(
      .Width(8 * NumPmp)
  ) u_pmpcfg_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(pmpcfg_d),
      .q_o(pmpcfg_q),
      .err_o(err[9])
  );
  idscp_tmr_reg #(
      .Width(64)
  ) u_mcycle_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(mcycle_d),
      .q_o(mcycle_q),
      .err_o(err[10])
  );
  idscp_tmr_reg #(
      .Width(64)
  ) u_minstret_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(minstret_d),
      .q_o(minstret_q),
      .err_o(err[11])
  );
  idscp_tmr_reg #(
      .Width(2)
  ) u_cnt_pend_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({ir_pend_d, cy_pend_d}),
      .q_o({ir_pend_q, cy_pend_q}),
      .err_o(err[15+NumPmp])
  );
  idscp_tmr_reg #(
      .Width($bits(dcsr_t)),
      .ResetValue(8'(PRIV_M))
  ) u_dcsr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(dcsr_d),
      .q_o(dcsr_q),
      .err_o(err[12])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_dpc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(dpc_d),
      .q_o(dpc_q),
      .err_o(err[13])
  );
  idscp_tmr_reg #(
      .Width(IrqW)
  ) u_irq_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(irq_d),
      .q_o(irq_q),
      .err_o(err[14])
  );

  for (genvar i = 0; i < NumPmp; i++) begin : gen_pmp
    idscp_tmr_reg #(
        .Width(32)
    ) u_pmpaddr_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .d_i(pmpaddr_d[i]),
        .q_o(pmpaddr_q[i]),
        .err_o(err[15+i])
    );
  end
  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // Interrupts
  // ------------------------------------------------------------------------------------------
  word_t mip;
  word_t pending;

  assign irq_d = {irq_i.meip, irq_i.mtip, irq_i.msip, irq_i.local_irq};

  always_comb begin
    mip = '0;
    mip[IRQ_MEI] = irq_q[18];
    mip[IRQ_MTI] = irq_q[17];
    mip[IRQ_MSI] = irq_q[16];
    mip[31:IRQ_LOCAL_BASE] = irq_q[15:0];
    mip[IRQ_LCOF] = Cfg.zihpm && hpm_lcofi_i;
  end

  assign pending = mip & mie_q;
  assign irq_pending_o = (pending != '0);
  assign irq_enabled_o = (mie_q != '0);
  assign irq_take_o = irq_pending_o && ((priv_q == PRIV_U) || mstatus_q.mie);

  always_comb begin
    irq_cause_o = '0;
    irq_cause_o[XLen-1] = 1'b1;
    if (pending[IRQ_MEI]) begin
      irq_cause_o[4:0] = 5'(IRQ_MEI);
    end else if (pending[IRQ_MSI]) begin
      irq_cause_o[4:0] = 5'(IRQ_MSI);
    end else if (pending[IRQ_MTI]) begin
      irq_cause_o[4:0] = 5'(IRQ_MTI);
    end else if (Cfg.zihpm && pending[IRQ_LCOF]) begin
      irq_cause_o[4:0] = 5'(IRQ_LCOF);
    end else begin
      for (int i = 31; i >= int'(IRQ_LOCAL_BASE); i--) begin
        if (pending[i]) begin
          irq_cause_o[4:0] = 5'(i);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counter values
  // ------------------------------------------------------------------------------------------
  // The count of a cycle (mcycle) and of the instruction retired in it (minstret) is held in
  // cnt_pend_q and added in the next cycle, so the value of a counter is its register plus its
  // pending bit: an increment of flops selected by a flop. Reads and the half that a write keeps
  // take this value. A raw-word load that takes its access fault in its replay retired in the
  // cycle before: its pending count is dropped (the replay cycle retires nothing).
  logic [63:0] mcycle_inc;
  logic [63:0] minstret_inc;
  logic [63:0] mcycle_val;
  logic [63:0] minstret_val;

  assign mcycle_inc   = mcycle_q + 64'd1;
  assign minstret_inc = minstret_q + 64'd1;
  assign mcycle_val   = cy_pend_q ? mcycle_inc : mcycle_q;
  assign minstret_val = (ir_pend_q && !unretire_i) ? minstret_inc : minstret_q;

  // ------------------------------------------------------------------------------------------
  // Access check and read
  // ------------------------------------------------------------------------------------------
  logic  exists;
  logic  counter_ok;
  word_t rdata;
  logic  priv_ok;
  logic  read_only;

  always_comb begin
    exists = 1'b1;
    counter_ok = 1'b1;
    rdata = '0;
    unique case (addr_i)
      CSR_MSTATUS: begin
        rdata[MSTATUS_MIE] = mstatus_q.mie;
        rdata[MSTATUS_MPIE] = mstatus_q.mpie;
        rdata[MSTATUS_MPP_HI:MSTATUS_MPP_LO] = mstatus_q.mpp;
        rdata[MSTATUS_MPRV] = mstatus_q.mprv;
      end
      CSR_MISA:                                            rdata = MISA_CTRL;
      CSR_MIE:                                             rdata = mie_q;
      CSR_MTVEC:                                           rdata = mtvec_q;
      CSR_MCOUNTEREN:                                      rdata = {29'b0, mcounteren_q};
      CSR_MSTATUSH:                                        rdata = '0;
      CSR_MSCRATCH:                                        rdata = mscratch_q;
      CSR_MEPC:                                            rdata = mepc_q;
      CSR_MCAUSE:                                          rdata = mcause_q;
      CSR_MTVAL:                                           rdata = mtval_q;
      CSR_MIP:                                             rdata = mip;
      CSR_PMPCFG0:                                         rdata = pmpcfg_q;
      CSR_PMPADDR0:                                        rdata = pmpaddr_q[0];
      CSR_PMPADDR1:                                        rdata = pmpaddr_q[1];
      CSR_PMPADDR2:                                        rdata = pmpaddr_q[2];
      CSR_PMPADDR3:                                        rdata = pmpaddr_q[3];
      CSR_MCYCLE:                                          rdata = mcycle_val[31:0];
      CSR_MCYCLEH:                                         rdata = mcycle_val[63:32];
      CSR_MINSTRET:                                        rdata = minstret_val[31:0];
      CSR_MINSTRETH:                                       rdata = minstret_val[63:32];
      CSR_CYCLE: begin
        rdata = mcycle_val[31:0];
        counter_ok = mcounteren_q[CntCy];
      end
      CSR_CYCLEH: begin
        rdata = mcycle_val[63:32];
        counter_ok = mcounteren_q[CntCy];
      end
      CSR_TIME: begin
        rdata = mtime_i[31:0];
        counter_ok = mcounteren_q[CntTm];
      end
      CSR_TIMEH: begin
        rdata = mtime_i[63:32];
        counter_ok = mcounteren_q[CntTm];
      end
      CSR_INSTRET: begin
        rdata = minstret_val[31:0];
        counter_ok = mcounteren_q[CntIr];
      end
      CSR_INSTRETH: begin
        rdata = minstret_val[63:32];
        counter_ok = mcounteren_q[CntIr];
      end
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID: rdata = '0;
      CSR_MVOTERR:                                         rdata = voter_count_i;
      CSR_DCSR: begin
        rdata[DcsrXdebugverHi:DcsrXdebugverLo] = XDebugVer;
        rdata[DcsrEbreakM] = dcsr_q.ebreakm;
        rdata[DcsrEbreakU] = dcsr_q.ebreaku;
        rdata[DcsrCauseHi:DcsrCauseLo] = dcsr_q.cause;
        rdata[DcsrStep] = dcsr_q.step;
        rdata[DcsrPrvHi:DcsrPrvLo] = dcsr_q.prv;
        exists = dbg_i;
      end
      CSR_DPC: begin
        rdata  = dpc_q;
        exists = dbg_i;
      end
      // Performance monitors: U mode reaches no hpmcounter view (mcounteren bits 3..10 are 0).
      default: begin
        exists = Cfg.zihpm && hpm_hit_i;
        counter_ok = !(Cfg.zihpm && hpm_view_i);
        rdata = Cfg.zihpm ? hpm_rdata_i : '0;
      end
    endcase
  end

  // The debug port has machine privilege; counter enables gate user mode only.
  assign priv_ok   = dbg_i || ((priv_q == PRIV_M) || ((addr_i[9:8] == 2'b00) && counter_ok));
  assign read_only = (addr_i[11:10] == 2'b11);
  assign illegal_o = !exists || !priv_ok || (we_i && read_only);
  assign rdata_o   = rdata;

  // The same check for the instruction in writeback alone (no debug access: dcsr and dpc do not
  // exist for it). It does not pass the address multiplexer of the debug port, which is
  // selected by the halted flop: that check feeds the completion chain into execute and decode.
  logic insn_exists;
  logic insn_counter_ok;

  always_comb begin
    insn_exists = 1'b1;
    insn_counter_ok = 1'b1;
    unique case (insn_addr_i)
      CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MSTATUSH, CSR_MSCRATCH,
      CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP, CSR_PMPCFG0, CSR_PMPADDR0, CSR_PMPADDR1,
      CSR_PMPADDR2, CSR_PMPADDR3, CSR_MCYCLE, CSR_MCYCLEH, CSR_MINSTRET, CSR_MINSTRETH,
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID, CSR_MVOTERR:
      insn_exists = 1'b1;
      CSR_CYCLE, CSR_CYCLEH: insn_counter_ok = mcounteren_q[CntCy];
      CSR_TIME, CSR_TIMEH: insn_counter_ok = mcounteren_q[CntTm];
      CSR_INSTRET, CSR_INSTRETH: insn_counter_ok = mcounteren_q[CntIr];
      default: begin
        insn_exists = Cfg.zihpm && hpm_insn_hit_i;
        insn_counter_ok = !(Cfg.zihpm && hpm_insn_view_i);
      end
    endcase
  end

  logic insn_priv_ok;

  assign insn_priv_ok = (priv_q == PRIV_M) || ((insn_addr_i[9:8] == 2'b00) && insn_counter_ok);
  assign insn_illegal_o = !insn_exists || !insn_priv_ok ||
                          (insn_we_i && (insn_addr_i[11:10] == 2'b11));

  // Value to write: the operation applied to the current value.
  word_t wval;

  always_comb begin
    unique case (op_i)
      CSR_OP_RS: wval = rdata | wdata_i;
      CSR_OP_RC: wval = rdata & ~wdata_i;
      default:   wval = wdata_i;
    endcase
  end

  logic wr;

  assign wr = commit_i && we_i && !illegal_o;
  assign hpm_we_o = Cfg.zihpm && wr;
  assign hpm_wdata_o = wval;

  // ------------------------------------------------------------------------------------------
  // Next state: machine status, trap and privilege
  // ------------------------------------------------------------------------------------------
  always_comb begin
    priv_d = priv_q;
    mstatus_d = mstatus_q;
    mepc_d = mepc_q;
    mcause_d = mcause_q;
    mtval_d = mtval_q;
    if (wr && (addr_i == CSR_MSTATUS)) begin
      mstatus_d.mie  = wval[MSTATUS_MIE];
      mstatus_d.mpie = wval[MSTATUS_MPIE];
      mstatus_d.mpp  = (wval[MSTATUS_MPP_HI:MSTATUS_MPP_LO] == PRIV_M) ? PRIV_M : PRIV_U;
      mstatus_d.mprv = wval[MSTATUS_MPRV];
    end
    if (wr && (addr_i == CSR_MEPC)) mepc_d = {wval[XLen-1:1], 1'b0};
    if (wr && (addr_i == CSR_MCAUSE)) mcause_d = wval;
    if (wr && (addr_i == CSR_MTVAL)) mtval_d = wval;
    if (trap_i) begin
      priv_d = PRIV_M;
      mstatus_d.mpie = mstatus_q.mie;
      mstatus_d.mie = 1'b0;
      mstatus_d.mpp = priv_q;
      mepc_d = trap_epc_i;
      mcause_d = trap_cause_i;
      mtval_d = trap_tval_i;
    end else if (mret_i) begin
      priv_d = mstatus_q.mpp;
      mstatus_d.mie = mstatus_q.mpie;
      mstatus_d.mpie = 1'b1;
      mstatus_d.mpp = PRIV_U;
      if (mstatus_q.mpp != PRIV_M) begin
        mstatus_d.mprv = 1'b0;
      end
    end else if (dbg_resume_i) begin
      priv_d = dcsr_q.prv;
    end
  end

  // Plain read/write registers.
  always_comb begin
    mtvec_d = mtvec_q;
    mscratch_d = mscratch_q;
    mie_d = mie_q;
    mcounteren_d = mcounteren_q;
    if (wr && (addr_i == CSR_MTVEC)) mtvec_d = {wval[XLen-1:2], 1'b0, wval[0]};
    if (wr && (addr_i == CSR_MSCRATCH)) mscratch_d = wval;
    if (wr && (addr_i == CSR_MIE)) mie_d = wval & MieMask;
    if (wr && (addr_i == CSR_MCOUNTEREN)) mcounteren_d = wval[2:0];
  end

  // PMP: locked entries ignore writes; a locked TOR entry also locks its predecessor's address.
  always_comb begin
    pmpcfg_d  = pmpcfg_q;
    pmpaddr_d = pmpaddr_q;
    for (int unsigned i = 0; i < NumPmp; i++) begin
      if (wr && (addr_i == CSR_PMPCFG0) && !pmpcfg_q[i][PMPCFG_L]) begin
        pmpcfg_d[i] = wval[8*i+:8] & 8'b1001_1111;
        if (!wval[8*i+PMPCFG_R]) begin
          pmpcfg_d[i][PMPCFG_W] = 1'b0;
        end
      end
      if (wr && (addr_i == (CSR_PMPADDR0 + 12'(i))) && !pmpcfg_q[i][PMPCFG_L] &&
          !((i + 1 < NumPmp) && pmpcfg_q[(i+1)%NumPmp][PMPCFG_L] &&
            (pmpcfg_q[(i+1)%NumPmp][PMPCFG_A_HI:PMPCFG_A_LO] == PMP_TOR))) begin
        pmpaddr_d[i] = wval;
      end
    end
  end

  // Counters: a write replaces the half it names (the other half keeps the counter's value) and
  // the written cycle or the writing instruction does not count. The completion of the
  // instruction in writeback (retire_i; a posted store's comes from the same-cycle TCM grant)
  // and the mcountinhibit value being written arrive late in the cycle, so they load only the
  // pending bits: a late select between a counter and its increment is the function of an add
  // of the select, which synthesis may build into the carry chain. The write (from flops and
  // the first-cycle decision) selects the written half last.
  logic wr_mcycle;
  logic wr_mcycleh;
  logic wr_minstret;
  logic wr_minstreth;

  assign wr_mcycle    = wr && (addr_i == CSR_MCYCLE);
  assign wr_mcycleh   = wr && (addr_i == CSR_MCYCLEH);
  assign wr_minstret  = wr && (addr_i == CSR_MINSTRET);
  assign wr_minstreth = wr && (addr_i == CSR_MINSTRETH);

  always_comb begin
    mcycle_d = mcycle_val;
    if (wr_mcycle) mcycle_d = {mcycle_val[63:32], wval};
    if (wr_mcycleh) mcycle_d = {wval, mcycle_val[31:0]};
  end

  always_comb begin
    minstret_d = minstret_val;
    if (wr_minstret) minstret_d = {minstret_val[63:32], wval};
    if (wr_minstreth) minstret_d = {wval, minstret_val[31:0]};
  end

  assign cy_pend_d = !(Cfg.zihpm && hpm_cy_inhibit_i) && !wr_mcycle && !wr_mcycleh;
  assign ir_pend_d = retire_i && !(Cfg.zihpm && hpm_ir_inhibit_i) && !wr_minstret && !wr_minstreth;

  // Debug CSRs.
  always_comb begin
    dcsr_d = dcsr_q;
    dpc_d  = dpc_q;
    if (wr && (addr_i == CSR_DCSR)) begin
      dcsr_d.ebreakm = wval[DcsrEbreakM];
      dcsr_d.ebreaku = wval[DcsrEbreakU];
      dcsr_d.step = wval[DcsrStep];
      dcsr_d.prv = (wval[DcsrPrvHi:DcsrPrvLo] == PRIV_M) ? PRIV_M : PRIV_U;
    end
    if (wr && (addr_i == CSR_DPC)) dpc_d = {wval[XLen-1:1], 1'b0};
    if (dbg_halt_i) begin
      dpc_d = dbg_dpc_i;
      dcsr_d.cause = dbg_cause_i;
      dcsr_d.prv = priv_d;  // privilege after a trap or MRET of the halting cycle
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign priv_o = priv_e'(priv_q);
  assign data_priv_m_o = (priv_q == PRIV_M) && !(mstatus_q.mprv && (mstatus_q.mpp == PRIV_U));
  assign mtvec_o = mtvec_q;
  assign mepc_o = mepc_q;
  assign dpc_o = dpc_q;
  assign dcsr_step_o = dcsr_q.step;
  assign dcsr_ebreakm_o = dcsr_q.ebreakm;
  assign dcsr_ebreaku_o = dcsr_q.ebreaku;
  assign dcsr_cause_o = dcsr_q.cause;
  assign pmp_cfg_o = pmpcfg_q;
  assign pmp_addr_o = pmpaddr_q;

  `IDSCP_ASSERT(PrivLegal, (priv_q == PRIV_M) || (priv_q == PRIV_U), clk_i, rst_ni)
  `IDSCP_ASSERT(MppLegal, (mstatus_q.mpp == PRIV_M) || (mstatus_q.mpp == PRIV_U), clk_i, rst_ni)
  `IDSCP_ASSERT(OneStateEvent, $onehot0({trap_i, mret_i, dbg_resume_i, wr}), clk_i, rst_ni)
  `IDSCP_ASSERT(MepcAligned, !mepc_q[0], clk_i, rst_ni)
  // Outside the debug port both checks see the same access.
  `IDSCP_ASSERT(
      InsnCheckSame,
      (!dbg_i && (addr_i == insn_addr_i) && (we_i == insn_we_i)) |-> (illegal_o == insn_illegal_o),
      clk_i, rst_ni)
  `IDSCP_ASSERT(UnretireAlone, unretire_i |-> (!retire_i && !wr), clk_i, rst_ni)
  // The load whose count an unretire drops retired in the cycle before.
  `IDSCP_ASSERT(UnretireAfterRetire, unretire_i |-> $past(retire_i), clk_i, rst_ni)
  // A counter advances by its pending bit of the last cycle unless written then.
  `IDSCP_ASSERT(McycleAdvance, $past(!wr_mcycle && !wr_mcycleh) |-> (mcycle_q == $past(mcycle_val)),
                clk_i, rst_ni)
  `IDSCP_ASSERT(MinstretPendOnRetire, ir_pend_q |-> $past(retire_i), clk_i, rst_ni)

endmodule
