// idscp_cp_cpl: completions of parked requests and divides, injected into the pipeline at D.
// Function: keeps one parked record per hart (PC, instruction, destination, access) written when
// the instruction parks at W, and the divide's record written when the divider starts in X. A
// finished divide whose instruction has committed at W is injected first; otherwise an lsu_cpl
// for a parked hart is accepted (lsu_cpl_ready_o) and injected. The injected completion flows
// through X, M and W like an instruction: it writes rd and retires at W, or traps on a fault.
// A completion of a hart in drop_i (restarting, presented and not accepted in its restart cycle,
// or of an older epoch) is accepted and dropped; a finished divide of a restarting hart is taken
// and not injected.
// Latency: lsu_cpl accepted in cycle t is in X at t + 1 and in W at t + 3.
`include "idscp_assert.svh"

module idscp_cp_cpl
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter int unsigned NumHarts = 4
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Park at W
    input  logic                    park_i,
    input  ex_t                     w_i,
    input  logic     [NumHarts-1:0] parked_i,
    // Divider
    input  logic                    div_start_i,
    input  dx_t                     x_i,
    input  logic                    div_commit_i,
    input  logic                    div_busy_i,
    input  logic                    div_done_i,
    input  word_t                   div_result_i,
    output logic                    div_take_o,
    // Load-store unit completion
    input  logic                    lsu_cpl_valid_i,
    output logic                    lsu_cpl_ready_o,
    input  lsu_cpl_t                lsu_cpl_i,
    // Per hart: drop its completions; an lsu_cpl of the hart is presented, accepted
    input  logic     [NumHarts-1:0] drop_i,
    // The slot behind a TCM load is kept empty: nothing is injected in this cycle
    input  logic                    hold_i,
    output logic     [NumHarts-1:0] cpl_here_o,
    output logic     [NumHarts-1:0] cpl_take_o,
    // Injection into the D/X register
    output logic                    inject_o,
    output dx_t                     inject_dx_o,
    output logic     [NumHarts-1:0] unpark_o
);

  localparam int unsigned IdxW = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  // Byte enables of an access at bit 0 (as the X stage builds them): byte 1 is enabled for a
  // halfword or a word, byte 3 for a word.
  localparam int unsigned HalfTopByte = 1;
  localparam int unsigned WordTopByte = 3;

  `IDSCP_STATIC_ASSERT(g_harts_check, (NumHarts >= 1) && (NumHarts <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_cp_cpl: NumHarts must be 1 to MaxCmpHarts")

  typedef struct packed {
    addr_t pc;
    word_t insn;
    logic compressed;
    reg_idx_t rd;
    logic rd_we;
    lsu_op_e lsu_op;
    amo_op_e amo;
    logic [1:0] size;
    addr_t addr;
    word_t wdata;
  } park_rec_t;

  typedef struct packed {
    hart_idx_t hidx;
    addr_t pc;
    word_t insn;
    logic compressed;
    reg_idx_t rd;
    logic rd_we;
  } div_rec_t;

  park_rec_t [NumHarts-1:0] park_q;
  div_rec_t div_q;
  logic div_committed_q;
  logic div_inject;
  logic div_live;
  logic cpl_inject;

  hart_idx_t cpl_hidx;
  logic [IdxW-1:0] cpl_h;
  logic [IdxW-1:0] div_h;
  park_rec_t rec;

  // ------------------------------------------------------------------ records (datapath)
  for (genvar h = 0; h < NumHarts; h++) begin : g_park
    always_ff @(posedge clk_i) begin
      if (park_i && (w_i.hidx == hart_idx_t'(h))) begin
        park_q[h].pc <= w_i.pc;
        park_q[h].insn <= w_i.insn;
        park_q[h].compressed <= w_i.compressed;
        park_q[h].rd <= w_i.rd;
        park_q[h].rd_we <= w_i.rd_we;
        park_q[h].lsu_op <= w_i.lsu_op;
        park_q[h].amo <= w_i.amo;
        park_q[h].size <= w_i.mem_be[WordTopByte] ? SizeWord :
                          (w_i.mem_be[HalfTopByte] ? SizeHalf : SizeByte);
        park_q[h].addr <= w_i.mem_addr;
        park_q[h].wdata <= w_i.mem_wdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_start_i) begin
      div_q.hidx <= x_i.hidx;
      div_q.pc <= x_i.pc;
      div_q.insn <= x_i.insn;
      div_q.compressed <= x_i.compressed;
      div_q.rd <= x_i.dec.rd;
      div_q.rd_we <= x_i.dec.rd_we;
    end
  end

  // The divide may be injected only once its instruction has committed at W.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_committed_q <= 1'b0;
    end else if (div_take_o || !div_busy_i) begin
      div_committed_q <= 1'b0;
    end else if (div_commit_i) begin
      div_committed_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------ injection select
  assign div_inject = div_done_i && div_committed_q && !hold_i;
  assign div_take_o = div_inject;
  assign lsu_cpl_ready_o = !div_inject && !hold_i;
  assign cpl_hidx = hart_idx_t'(lsu_cpl_i.hart - hart_id_t'(1));
  assign cpl_h = cpl_hidx[IdxW-1:0];
  assign cpl_inject = lsu_cpl_valid_i && !div_inject && !hold_i && parked_i[cpl_h]
                      && !drop_i[cpl_h];
  assign div_h = div_q.hidx[IdxW-1:0];
  // A divide of a restarting hart is taken (the unit frees) but injects an invalid slot.
  assign div_live = div_inject && !drop_i[div_h];
  assign inject_o = div_inject || cpl_inject;
  assign rec = park_q[cpl_h];

  always_comb begin
    unpark_o   = '0;
    cpl_here_o = '0;
    cpl_take_o = '0;
    if (cpl_inject) begin
      unpark_o[cpl_h] = 1'b1;
    end
    if (lsu_cpl_valid_i) begin
      cpl_here_o[cpl_h] = 1'b1;
      cpl_take_o[cpl_h] = lsu_cpl_ready_o;
    end
  end

  always_comb begin
    inject_dx_o = '0;
    inject_dx_o.valid = div_live || cpl_inject;
    inject_dx_o.cpl = 1'b1;
    inject_dx_o.dec.res_sel = RES_OPA;
    inject_dx_o.dec.alu_op = ALU_ADD;
    inject_dx_o.dec.opa_sel = OPA_RS1;
    inject_dx_o.dec.cf_kind = CF_NONE;
    inject_dx_o.dec.amo = AMO_ADD;
    inject_dx_o.dec.mul_op = MUL_MUL;
    inject_dx_o.dec.div_op = DIV_DIV;
    inject_dx_o.dec.csr_op = CSR_OP_WRITE;
    if (div_inject) begin
      inject_dx_o.hidx = div_q.hidx;
      inject_dx_o.pc = div_q.pc;
      inject_dx_o.insn = div_q.insn;
      inject_dx_o.compressed = div_q.compressed;
      inject_dx_o.dec.rd = div_q.rd;
      inject_dx_o.dec.rd_we = div_q.rd_we;
      inject_dx_o.dec.lsu_op = LSU_LOAD;
      inject_dx_o.rs1_val = div_result_i;
    end else begin
      inject_dx_o.cpl_fault = lsu_cpl_i.fault;
      inject_dx_o.cpl_cause = lsu_cpl_i.cause;
      inject_dx_o.hidx = cpl_hidx;
      inject_dx_o.pc = rec.pc;
      inject_dx_o.insn = rec.insn;
      inject_dx_o.compressed = rec.compressed;
      inject_dx_o.dec.rd = rec.rd;
      inject_dx_o.dec.rd_we = rec.rd_we && !lsu_cpl_i.fault;
      inject_dx_o.dec.is_mem = 1'b1;
      inject_dx_o.dec.lsu_op = rec.lsu_op;
      inject_dx_o.dec.amo = rec.amo;
      inject_dx_o.dec.mem_size = rec.size;
      inject_dx_o.dec.imm = rec.addr;
      inject_dx_o.rs1_val = lsu_cpl_i.rdata;
      inject_dx_o.rs2_val = rec.wdata;
    end
  end

  // A completion belongs to a parked hart, or is one that drop_i discards (restart, or a
  // completion presented and not accepted in the restart cycle).
  `IDSCP_ASSERT(CplForParkedHart, lsu_cpl_valid_i |-> parked_i[cpl_h] || drop_i[cpl_h], clk_i,
                rst_ni)
  `IDSCP_ASSERT(CplHartInRange,
                lsu_cpl_valid_i |-> (lsu_cpl_i.hart != '0) && (32'(lsu_cpl_i.hart) <= NumHarts),
                clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(CplHandshake, lsu_cpl_valid_i, lsu_cpl_ready_o, lsu_cpl_i, clk_i, rst_ni)
  `IDSCP_ASSERT(DivCommitOwner, div_commit_i |-> div_busy_i, clk_i, rst_ni)

endmodule
