// idscp_cp_csr: machine-mode CSRs of one compute hart, with interrupt pending logic.
// Function: one read port (the X stage's CSR read, or the debug access port on a halted hart),
// one write port (CSR instructions at W, or the debug access port), trap entry and MRET from W,
// counters (mcycle every cycle, minstret per retired instruction), time from mtime. mip holds the
// interrupt lines registered once; irq_pending_o/irq_cause_o are the highest-priority enabled
// interrupt (MEI, MSI, MTI, then local 16..31) from the flops, wake_o = (mip & mie) != 0.
// clear_i (restart) returns every register to its reset value. misa reports B with ZbEn.
// load_i (redundant-thread rollback of a leading hart) loads the writable CSRs from load_csr_i,
// the other hart's ckpt_o; it never meets a trap, MRET or write of this hart (the hart is killed).
// rs_we_i (rollback restore) writes them from rs_csr_i, the recovery unit's checkpoint copy, under
// the same condition; ckpt_chg_o[w] is set in the cycle after a write of the CSR of checkpoint CSR
// word w (idscp_rcv_pkg order; all seven after reset).
// With HpmEn the counters, mcountinhibit and mhpmevent are in idscp_cp_hpm: its read data
// replaces this module's for its addresses, and mip bit 13 is its overflow interrupt.
// Latency: read combinational; writes, trap and MRET take effect at the edge.
`include "idscp_assert.svh"

module idscp_cp_csr
  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter hart_id_t HartId = hart_id_t'(1),
    // Zba, Zbb, Zbc and Zbs are implemented: misa reports B
    parameter bit       ZbEn   = 1'b0,
    // Performance monitors (idscp_cp_hpm) serve the counter CSRs
    parameter bit       HpmEn  = 1'b0
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    // CSR load of a redundant-thread rollback, and this hart's writable CSRs
    input  logic                                        load_i,
    input  csr_ckpt_t                                   load_csr_i,
    output csr_ckpt_t                                   ckpt_o,
    // Restore write of a rollback (recovery unit), and a write of the writable CSRs
    input  logic                                        rs_we_i,
    input  csr_ckpt_t                                   rs_csr_i,
    output logic      [idscp_rcv_pkg::CkptCsrWords-1:0] ckpt_chg_o,
    // Inputs
    input  hart_irq_t                                   irq_i,
    input  logic      [                           63:0] mtime_i,
    // Read port
    input  logic      [                           11:0] raddr_i,
    output word_t                                       rdata_o,
    output logic                                        known_o,
    // Write port
    input  logic                                        we_i,
    input  logic      [                           11:0] waddr_i,
    input  word_t                                       wdata_i,
    // Trap entry and return (W)
    input  logic                                        trap_i,
    input  logic                                        trap_irq_i,
    input  logic      [                            4:0] trap_cause_i,
    input  addr_t                                       trap_epc_i,
    input  word_t                                       trap_tval_i,
    input  logic                                        mret_i,
    input  logic                                        instret_i,
    // State for W and the hart control
    output addr_t                                       mtvec_o,
    output addr_t                                       mepc_o,
    output logic                                        irq_pending_o,
    output logic      [                            4:0] irq_cause_o,
    output logic                                        wake_o,
    // Performance monitors: read data of their CSRs, overflow interrupt level
    input  word_t                                       hpm_rdata_i,
    input  logic                                        hpm_hit_i,
    input  logic                                        hpm_lcofi_i
);

  // Compute hart ids are 1 .. MaxCmpHarts (0 is the control core).
  `IDSCP_STATIC_ASSERT(g_hart_id_check,
                       (HartId != CtrlHartId) && (int'(HartId) <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_cp_csr: HartId must be a compute hart id")

  localparam int unsigned NumLocal = 16;
  // misa: RV32 I, M, A, C, and B with the bit-manipulation extensions (read-only).
  localparam word_t Misa = ZbEn ? (MISA_CMP | MisaBitB) : MISA_CMP;
  // Writable mie bits: MSI, MTI, MEI and the local interrupts.
  localparam word_t MieMask = (word_t'(1) << IRQ_MSI) | (word_t'(1) << IRQ_MTI) |
                              (word_t'(1) << IRQ_MEI) |
                              (word_t'({NumLocal{1'b1}}) << IRQ_LOCAL_BASE) |
                              (word_t'(HpmEn) << IRQ_LCOF);

  logic mie_bit_q;
  logic mpie_q;
  word_t mie_q;
  word_t mip_q;
  word_t mip_d;
  addr_t mtvec_q;
  addr_t mepc_q;
  word_t mcause_q;
  word_t mtval_q;
  word_t mscratch_q;
  logic [63:0] mcycle_val;
  logic [63:0] minstret_val;
  word_t mstatus;
  word_t pending;

  // mstatus: MIE and MPIE are writable, MPP reads M.
  always_comb begin
    mstatus = '0;
    mstatus[MSTATUS_MIE] = mie_bit_q;
    mstatus[MSTATUS_MPIE] = mpie_q;
    mstatus[MSTATUS_MPP_HI:MSTATUS_MPP_LO] = PRIV_M;
  end

  // ------------------------------------------------------------------ read
  always_comb begin
    rdata_o = '0;
    known_o = 1'b1;
    unique case (raddr_i)
      CSR_MSTATUS: rdata_o = mstatus;
      CSR_MSTATUSH: rdata_o = '0;
      CSR_MISA: rdata_o = Misa;
      CSR_MIE: rdata_o = mie_q;
      CSR_MTVEC: rdata_o = mtvec_q;
      CSR_MSCRATCH: rdata_o = mscratch_q;
      CSR_MEPC: rdata_o = mepc_q;
      CSR_MCAUSE: rdata_o = mcause_q;
      CSR_MTVAL: rdata_o = mtval_q;
      CSR_MIP: rdata_o = mip_q;
      CSR_MCYCLE, CSR_CYCLE: rdata_o = mcycle_val[XLen-1:0];
      CSR_MCYCLEH, CSR_CYCLEH: rdata_o = mcycle_val[2*XLen-1:XLen];
      CSR_MINSTRET, CSR_INSTRET: rdata_o = minstret_val[XLen-1:0];
      CSR_MINSTRETH, CSR_INSTRETH: rdata_o = minstret_val[2*XLen-1:XLen];
      CSR_TIME: rdata_o = mtime_i[XLen-1:0];
      CSR_TIMEH: rdata_o = mtime_i[2*XLen-1:XLen];
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID: rdata_o = '0;
      CSR_MHARTID: rdata_o = word_t'(HartId);
      default: known_o = 1'b0;
    endcase
    if (HpmEn && hpm_hit_i) begin
      rdata_o = hpm_rdata_i;
      known_o = 1'b1;
    end
  end

  // ------------------------------------------------------------------ interrupts
  always_comb begin
    mip_d = '0;
    mip_d[IRQ_MSI] = irq_i.msip;
    mip_d[IRQ_MTI] = irq_i.mtip;
    mip_d[IRQ_MEI] = irq_i.meip;
    mip_d[IRQ_LOCAL_BASE+:NumLocal] = irq_i.local_irq;
    mip_d[IRQ_LCOF] = HpmEn && hpm_lcofi_i;
  end
  assign pending = mip_q & mie_q;
  assign wake_o = (pending != '0);
  assign irq_pending_o = mie_bit_q && (pending != '0);

  always_comb begin
    irq_cause_o = 5'(IRQ_MEI);
    if (pending[IRQ_MEI]) begin
      irq_cause_o = 5'(IRQ_MEI);
    end else if (pending[IRQ_MSI]) begin
      irq_cause_o = 5'(IRQ_MSI);
    end else if (pending[IRQ_MTI]) begin
      irq_cause_o = 5'(IRQ_MTI);
    end else if (HpmEn && pending[IRQ_LCOF]) begin
      irq_cause_o = 5'(IRQ_LCOF);
    end else begin
      for (int i = XLen - 1; i >= int'(IRQ_LOCAL_BASE); i--) begin
        if (pending[i]) begin
          irq_cause_o = 5'(i);
        end
      end
    end
  end

  // ------------------------------------------------------------------ registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mip_q <= '0;
    end else begin
      mip_q <= mip_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      mie_q <= '0;
      mtvec_q <= '0;
      mepc_q <= '0;
      mcause_q <= '0;
      mtval_q <= '0;
      mscratch_q <= '0;
    end else if (clear_i) begin
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      mie_q <= '0;
      mtvec_q <= '0;
      mepc_q <= '0;
      mcause_q <= '0;
      mtval_q <= '0;
      mscratch_q <= '0;
    end else if (load_i) begin
      mie_bit_q <= load_csr_i.mie_bit;
      mpie_q <= load_csr_i.mpie;
      mie_q <= load_csr_i.mie;
      mtvec_q <= load_csr_i.mtvec;
      mepc_q <= load_csr_i.mepc;
      mcause_q <= load_csr_i.mcause;
      mtval_q <= load_csr_i.mtval;
      mscratch_q <= load_csr_i.mscratch;
    end else if (trap_i) begin
      mpie_q <= mie_bit_q;
      mie_bit_q <= 1'b0;
      mepc_q <= {trap_epc_i[XLen-1:1], 1'b0};
      mcause_q <= {trap_irq_i, (XLen - 1)'(trap_cause_i)};
      mtval_q <= trap_tval_i;
    end else if (mret_i) begin
      mie_bit_q <= mpie_q;
      mpie_q <= 1'b1;
    end else if (we_i) begin
      unique case (waddr_i)
        CSR_MSTATUS: begin
          mie_bit_q <= wdata_i[MSTATUS_MIE];
          mpie_q <= wdata_i[MSTATUS_MPIE];
        end
        CSR_MIE: mie_q <= wdata_i & MieMask;
        // Vectored mode: BASE is aligned to 128 bytes so that BASE + 4 * cause is a bit merge.
        CSR_MTVEC:
        mtvec_q <= wdata_i[MtvecModeBit] ?
            {wdata_i[XLen-1:MtvecVecBaseLsb], (MtvecVecBaseLsb - 1)'(0), 1'b1} :
            {wdata_i[XLen-1:MtvecBaseLsb], MtvecBaseLsb'(0)};
        CSR_MSCRATCH: mscratch_q <= wdata_i;
        CSR_MEPC: mepc_q <= {wdata_i[XLen-1:1], 1'b0};
        CSR_MCAUSE: mcause_q <= wdata_i;
        CSR_MTVAL: mtval_q <= wdata_i;
        default: ;
      endcase
    end else if (rs_we_i) begin
      mie_bit_q <= rs_csr_i.mie_bit;
      mpie_q <= rs_csr_i.mpie;
      mie_q <= rs_csr_i.mie;
      mtvec_q <= rs_csr_i.mtvec;
      mepc_q <= rs_csr_i.mepc;
      mcause_q <= rs_csr_i.mcause;
      mtval_q <= rs_csr_i.mtval;
      mscratch_q <= rs_csr_i.mscratch;
    end
  end

  // A write of the writable CSRs, per checkpoint CSR word (the recovery unit copies them at the
  // next commit point; its error injection flips the lowest word written). Set after reset, so
  // that the copy takes the reset values at the start.
  localparam int unsigned CkW = idscp_rcv_pkg::CkptCsrWords;
  logic [CkW-1:0] ckpt_we;
  logic [CkW-1:0] ckpt_trap;
  logic           ckpt_all;
  logic [CkW-1:0] ckpt_chg_q;

  always_comb begin
    ckpt_we = '0;
    if (we_i) begin
      unique case (waddr_i)
        CSR_MSTATUS:  ckpt_we[idscp_rcv_pkg::CkptCsrMstatus] = 1'b1;
        CSR_MIE:      ckpt_we[idscp_rcv_pkg::CkptCsrMie] = 1'b1;
        CSR_MTVEC:    ckpt_we[idscp_rcv_pkg::CkptCsrMtvec] = 1'b1;
        CSR_MEPC:     ckpt_we[idscp_rcv_pkg::CkptCsrMepc] = 1'b1;
        CSR_MCAUSE:   ckpt_we[idscp_rcv_pkg::CkptCsrMcause] = 1'b1;
        CSR_MTVAL:    ckpt_we[idscp_rcv_pkg::CkptCsrMtval] = 1'b1;
        CSR_MSCRATCH: ckpt_we[idscp_rcv_pkg::CkptCsrMscratch] = 1'b1;
        default:      ;
      endcase
    end
    // A trap writes mstatus, mepc, mcause and mtval; an MRET mstatus.
    ckpt_trap = '0;
    ckpt_trap[idscp_rcv_pkg::CkptCsrMstatus] = trap_i || mret_i;
    ckpt_trap[idscp_rcv_pkg::CkptCsrMepc] = trap_i;
    ckpt_trap[idscp_rcv_pkg::CkptCsrMcause] = trap_i;
    ckpt_trap[idscp_rcv_pkg::CkptCsrMtval] = trap_i;
    ckpt_all = clear_i || load_i || rs_we_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_chg_q <= '1;
    end else begin
      ckpt_chg_q <= {CkW{ckpt_all}} | ckpt_trap | ckpt_we;
    end
  end

  assign ckpt_chg_o = ckpt_chg_q;

  // Counters: a CSR write of a half replaces it and drops the increment of its cycle (the other
  // half keeps the counter's value). With HpmEn they are in idscp_cp_hpm. The retirement at W
  // (instret_i) arrives late in the cycle, after the load-store unit's response, so the count of
  // a cycle is held in a pending bit and added at the next edge: a counter's value (reads, the
  // half a write keeps) is its register plus its pending bit, an increment of flops selected by
  // a flop.
  if (!HpmEn) begin : g_counters
    logic [63:0] mcycle_q;
    logic [63:0] minstret_q;
    logic cy_pend_q;
    logic ir_pend_q;
    logic wr_mcycle;
    logic wr_mcycleh;
    logic wr_minstret;
    logic wr_minstreth;

    assign wr_mcycle    = we_i && (waddr_i == CSR_MCYCLE);
    assign wr_mcycleh   = we_i && (waddr_i == CSR_MCYCLEH);
    assign wr_minstret  = we_i && (waddr_i == CSR_MINSTRET);
    assign wr_minstreth = we_i && (waddr_i == CSR_MINSTRETH);
    assign mcycle_val   = cy_pend_q ? mcycle_q + 64'd1 : mcycle_q;
    assign minstret_val = ir_pend_q ? minstret_q + 64'd1 : minstret_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mcycle_q   <= '0;
        minstret_q <= '0;
        cy_pend_q  <= 1'b0;
        ir_pend_q  <= 1'b0;
      end else if (clear_i) begin
        mcycle_q   <= '0;
        minstret_q <= '0;
        cy_pend_q  <= 1'b0;
        ir_pend_q  <= 1'b0;
      end else begin
        mcycle_q   <= mcycle_val;
        minstret_q <= minstret_val;
        cy_pend_q  <= !wr_mcycle && !wr_mcycleh;
        ir_pend_q  <= instret_i && !wr_minstret && !wr_minstreth;
        if (wr_mcycle) mcycle_q[XLen-1:0] <= wdata_i;
        if (wr_mcycleh) mcycle_q[2*XLen-1:XLen] <= wdata_i;
        if (wr_minstret) minstret_q[XLen-1:0] <= wdata_i;
        if (wr_minstreth) minstret_q[2*XLen-1:XLen] <= wdata_i;
      end
    end
  end else begin : g_no_counters
    assign mcycle_val   = '0;
    assign minstret_val = '0;
    logic unused_instret;
    assign unused_instret = instret_i;
  end

  assign mtvec_o = mtvec_q;
  assign mepc_o  = mepc_q;

  always_comb begin
    ckpt_o = '0;
    ckpt_o.mie_bit = mie_bit_q;
    ckpt_o.mpie = mpie_q;
    ckpt_o.mie = mie_q;
    ckpt_o.mtvec = mtvec_q;
    ckpt_o.mepc = mepc_q;
    ckpt_o.mcause = mcause_q;
    ckpt_o.mtval = mtval_q;
    ckpt_o.mscratch = mscratch_q;
  end

  `IDSCP_ASSERT(TrapNotMret, !(trap_i && mret_i), clk_i, rst_ni)
  `IDSCP_ASSERT(LoadAlone, load_i |-> !(trap_i || mret_i || we_i), clk_i, rst_ni)
  `IDSCP_ASSERT(RestoreAlone, rs_we_i |-> !(load_i || trap_i || mret_i || we_i), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(IrqKnown, irq_pending_o, clk_i, rst_ni)
  `IDSCP_ASSERT(VectorBaseAligned,
                mtvec_q[MtvecModeBit] |-> (mtvec_q[MtvecVecBaseLsb-1:MtvecBaseLsb] == '0), clk_i,
                rst_ni)

endmodule
