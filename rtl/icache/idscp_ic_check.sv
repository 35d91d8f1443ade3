// idscp_ic_check: check walk of the instruction cache, the walk's position and timing.
// Function: check_i (one-cycle command) starts a walk over every index {set, doubleword} of the
// data arrays, index 0 first. While the walk runs (active_o, from a flop) the cache refuses
// lookups; in every walk cycle without a refill beat write (arr_busy_i) the walk reads index
// rd_idx_o (rd_o): the tag of the set and the doubleword from every way. In the next cycle
// (chk_valid_o, chk_idx_o) the cache checks the words read with the parity checks of a lookup.
// A command while a walk runs is ignored; the walk ends after its last read.
// Latency: the first read in the cycle after check_i (later while refill beats are written);
// Depth reads. busy_o is high from the command cycle to the cycle of the last read's check (its
// error event, if any, is on the cache's err_o in the next cycle).
// Handshakes: none (command pulse in, busy level out); a refill write always has the arrays.
`include "idscp_assert.svh"

module idscp_ic_check #(
    parameter int unsigned Depth = 1024,  // indices of the walk: sets * doublewords per line
    localparam int unsigned IdxW = $clog2(Depth)
) (
    // Clock and reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Command and status
    input  logic            check_i,
    output logic            busy_o,
    // Arrays: a refill beat is written in this cycle (the walk waits)
    input  logic            arr_busy_i,
    // Walk: lookups refused, read of this cycle, check of the previous cycle's read
    output logic            active_o,
    output logic            rd_o,
    output logic [IdxW-1:0] rd_idx_o,
    output logic            chk_valid_o,
    output logic [IdxW-1:0] chk_idx_o
);

  `IDSCP_STATIC_ASSERT(g_depth_check, (Depth >= 2) && ((1 << IdxW) == Depth),
                       "idscp_ic_check: Depth must be a power of two")

  logic            active_q;
  logic            active_d;
  logic [IdxW-1:0] idx_q;
  logic [IdxW-1:0] idx_d;
  logic            chk_valid_q;
  logic [IdxW-1:0] chk_idx_q;
  logic            rd;
  logic            last;

  assign rd   = active_q && !arr_busy_i;
  assign last = (idx_q == IdxW'(Depth - 1));

  // Walk state: started by the command, ended by the last read. The index wraps to 0 at the last
  // read, so every walk starts at index 0.
  always_comb begin
    active_d = active_q;
    idx_d    = idx_q;
    if (!active_q) begin
      active_d = check_i;
    end else if (rd) begin
      active_d = !last;
      idx_d    = idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      idx_q       <= '0;
      chk_valid_q <= 1'b0;
    end else begin
      active_q    <= active_d;
      idx_q       <= idx_d;
      chk_valid_q <= rd;
    end
  end

  // Index of the words being checked (datapath register, loaded with each read).
  always_ff @(posedge clk_i) begin
    if (rd) begin
      chk_idx_q <= idx_q;
    end
  end

  assign active_o    = active_q;
  assign rd_o        = rd;
  assign rd_idx_o    = idx_q;
  assign chk_valid_o = chk_valid_q;
  assign chk_idx_o   = chk_idx_q;
  assign busy_o      = check_i || active_q || chk_valid_q;

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(ReadOnlyActive, rd |-> active_q, clk_i, rst_ni)
  `IDSCP_ASSERT(NoReadDuringWrite, rd |-> !arr_busy_i, clk_i, rst_ni)
  `IDSCP_ASSERT(StartAtZero, (!active_q && check_i) |=> (active_q && (idx_q == '0)), clk_i, rst_ni)
  `IDSCP_ASSERT(IdleAtZero, !active_q |-> (idx_q == '0), clk_i, rst_ni)
  `IDSCP_ASSERT(BusyWhileWalking, (active_q || chk_valid_q) |-> busy_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ActiveKnown, active_o, clk_i, rst_ni)

endmodule
