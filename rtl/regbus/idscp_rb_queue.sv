// idscp_rb_queue: first-in first-out queue of triplicated registers (private register segment).
// Function: Depth entries of Width bits in a circular buffer, with the ports and timing of
// idscp_fifo (without flush). Every entry, both pointers and the count are idscp_tmr_reg
// instances; err_o is high in any cycle in which a copy of one of them differs.
// One push (in_valid_i && in_ready_o) and one pop (out_valid_o && out_ready_i) per cycle; both
// in the same cycle are allowed unless the queue is full (in_ready_o is low when full,
// independent of out_ready_i).
// Latency: no fall-through; a word pushed into an empty queue is visible on out_* in the next
// cycle. out_valid_o, out_data_o, in_ready_o and count_o come from voted flops only (no
// combinational path from any input to any output except err_o, which depends on no input).
`include "idscp_assert.svh"

module idscp_rb_queue #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 2
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Write port
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          Width-1:0] in_data_i,
    // Read port
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          Width-1:0] out_data_o,
    // Occupancy
    output logic [$clog2(Depth+1)-1:0] count_o,
    // Voter disagreement of any register of the queue in this cycle
    output logic                       err_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_rb_queue: Width must be at least 1")
  `IDSCP_STATIC_ASSERT(g_depth_check, Depth >= 2, "idscp_rb_queue: Depth must be at least 2")

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CntWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CntWidth-1:0] FullCount = CntWidth'(Depth);

  logic [   Depth-1:0][Width-1:0] entry_q;
  logic [   Depth-1:0]            entry_en;
  logic [   Depth-1:0]            entry_err;
  logic [PtrWidth-1:0]            wr_ptr_q;
  logic [PtrWidth-1:0]            wr_ptr_d;
  logic [PtrWidth-1:0]            rd_ptr_q;
  logic [PtrWidth-1:0]            rd_ptr_d;
  logic [CntWidth-1:0]            count_q;
  logic [CntWidth-1:0]            count_d;
  logic                           push;
  logic                           pop;
  logic                           out_stall;
  logic [         2:0]            ctrl_err;

  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = entry_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  // Head entry offered but not taken (used by the output stability check).
  assign out_stall   = out_valid_o && !out_ready_i;

  // ------------------------------- next state ----------------------------------------------
  // Pointers wrap at Depth (Depth need not be a power of two).
  always_comb begin : p_wr_ptr
    wr_ptr_d = wr_ptr_q;
    if (push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin : p_rd_ptr
    rd_ptr_d = rd_ptr_q;
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin : p_count
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // ------------------------------- registers -----------------------------------------------
  idscp_tmr_reg #(
      .Width(PtrWidth)
  ) u_wr_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wr_ptr_d),
      .q_o   (wr_ptr_q),
      .err_o (ctrl_err[0])
  );

  idscp_tmr_reg #(
      .Width(PtrWidth)
  ) u_rd_ptr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rd_ptr_d),
      .q_o   (rd_ptr_q),
      .err_o (ctrl_err[1])
  );

  idscp_tmr_reg #(
      .Width(CntWidth)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_d),
      .q_o   (count_q),
      .err_o (ctrl_err[2])
  );

  // Entries: datapath registers, loaded only by the push that writes them.
  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    assign entry_en[i] = push && (wr_ptr_q == PtrWidth'(i));

    idscp_tmr_reg #(
        .Width(Width)
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (entry_en[i]),
        .d_i   (in_data_i),
        .q_o   (entry_q[i]),
        .err_o (entry_err[i])
    );
  end

  assign err_o = (|ctrl_err) || (|entry_err);

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT(CountBounded, count_q <= FullCount, clk_i, rst_ni)
  `IDSCP_ASSERT(NoOverflow, (count_q == FullCount) |-> !push, clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnderflow, (count_q == '0) |-> !pop, clk_i, rst_ni)
  `IDSCP_ASSERT(OutHeld, out_stall |=> (out_valid_o && $stable(out_data_o)), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ControlKnown, {in_ready_o, out_valid_o, count_o}, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(EntryEnOneHot0, entry_en, clk_i, rst_ni)
  // Pointers of a depth that is not a power of two never pass the last entry.
  if ((2 ** PtrWidth) != Depth) begin : g_ptr_check
    `IDSCP_ASSERT(PtrsInRange, (wr_ptr_q <= LastPtr) && (rd_ptr_q <= LastPtr), clk_i, rst_ni)
  end
  `IDSCP_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(OutReadyKnown, out_ready_i, clk_i, rst_ni)

endmodule
