// idscp_fe_fetch_buf: fetch buffer and RVC aligner of one compute hart.
// Function: two 64-bit block entries in fetch order (entry 0 is the head block). The aligner
// presents the instruction at the lowest halfword still valid in entry 0: a compressed one, a
// 32-bit one inside entry 0, or a 32-bit one straddling into entry 1 (presented only once
// entry 1 is present). pop_i consumes the head; the next head is presented in the next cycle.
// A block emptied by a pop leaves the buffer in the same edge, and a block written in that
// cycle enters behind the remaining ones. flush_i empties the buffer and wins over a write.
// misfetch_o flags a head 32-bit instruction whose second half was cut off by a predicted-taken
// BTB entry (a BTB alias): the head is not presented and the owner refetches from its pc.
// Latency: head_o is combinational from the registers; writes and pops act at the clock edge.
`include "idscp_assert.svh"

module idscp_fe_fetch_buf
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_fe_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Control
    input  logic                        flush_i,
    // Write (end of F2)
    input  logic                        wr_valid_i,
    input  fe_buf_entry_t               wr_entry_i,
    // Head instruction (D) and pop
    output logic                        head_valid_o,
    output fe_insn_t                    head_o,
    input  logic                        pop_i,
    // Occupancy in blocks
    output logic          [        1:0] count_o,
    // Misaligned prediction at the head: refetch address and state before that block
    output logic                        misfetch_o,
    output addr_t                       misfetch_pc_o,
    output logic          [   GhrW-1:0] misfetch_ghr_o,
    output logic          [RasPtrW-1:0] misfetch_ras_ptr_o
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg),
                       "idscp_fe_fetch_buf: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_depth_check, Cfg.fetch_buf_entries == 2,
                       "idscp_fe_fetch_buf: the buffer holds exactly two blocks")

  localparam int unsigned HwW = 16;
  localparam hw_idx_t LastHw = hw_idx_t'(HwPerBlock - 1);

  logic          [           1:0] valid_q;
  logic          [           1:0] valid_d;
  fe_buf_entry_t                  entry_q      [2];
  fe_buf_entry_t                  entry_d      [2];
  logic          [           1:0] entry_we;

  // Head decode.
  hw_idx_t                        first;
  hw_idx_t                        second;
  logic          [       HwW-1:0] lo_half;
  logic          [       HwW-1:0] hi_half;
  logic                           head_is32;
  logic                           second_in_e0;
  logic                           straddle;
  logic                           end_in_e1;
  hw_idx_t                        end_hw;
  fe_pred_t                       end_pred;

  // Next state after the pop.
  logic          [HwPerBlock-1:0] consume0;
  logic          [HwPerBlock-1:0] consume1;
  fe_buf_entry_t                  rem0;
  fe_buf_entry_t                  rem1;
  logic                           keep0;
  logic                           keep1;

  // ------------------------------------------------------------------ head decode
  always_comb begin
    first = LastHw;
    for (int i = HwPerBlock - 1; i >= 0; i--) begin
      if (entry_q[0].hw_valid[i]) begin
        first = hw_idx_t'(i);
      end
    end
  end

  assign second       = first + 1'b1;
  assign lo_half      = entry_q[0].data[first*HwW+:HwW];
  assign head_is32    = entry_q[0].is32[first] && !entry_q[0].error;
  assign second_in_e0 = (first != LastHw) && entry_q[0].hw_valid[second];
  // Second half in the next block: only when entry 0 runs to its last halfword uncut.
  assign straddle     = head_is32 && !second_in_e0 && !entry_q[0].pred.taken;
  assign misfetch_o   = valid_q[0] && head_is32 && !second_in_e0 && entry_q[0].pred.taken;
  assign hi_half      = straddle ? entry_q[1].data[0+:HwW] : entry_q[0].data[second*HwW+:HwW];
  assign end_in_e1    = straddle;
  assign end_hw       = straddle ? '0 : (head_is32 ? second : first);
  assign end_pred     = end_in_e1 ? entry_q[1].pred : entry_q[0].pred;

  assign head_valid_o = valid_q[0] && !misfetch_o && (!straddle || valid_q[1]);

  // Instruction fields. Prediction, history and return-stack pointer come from the block that
  // holds the instruction's last halfword (the BTB is keyed by that block).
  always_comb begin
    logic pred_here;
    pred_here          = end_pred.taken && (end_pred.off == end_hw);
    head_o             = '0;
    head_o.pc          = {entry_q[0].block, first, 1'b0};
    head_o.compressed  = !head_is32;
    head_o.insn        = head_is32 ? {hi_half, lo_half} : {16'd0, lo_half};
    head_o.pred_taken  = pred_here;
    head_o.pred_target = pred_here ? end_pred.target : '0;
    head_o.ghr         = end_pred.ghr;
    // After a predicted-not-taken branch in the same block the history holds its 0.
    if (end_pred.hit && !end_pred.taken && (end_hw > end_pred.off)) begin
      head_o.ghr = {end_pred.ghr[GhrW-2:0], 1'b0};
    end
    head_o.ras_ptr     = end_pred.ras_ptr;
    head_o.fetch_error = entry_q[0].error || (straddle && entry_q[1].error);
    if (entry_q[0].error) begin
      head_o.insn = '0;
    end else if (straddle && entry_q[1].error) begin
      head_o.insn = {16'd0, lo_half};
    end
  end

  assign misfetch_pc_o      = {entry_q[0].block, first, 1'b0};
  assign misfetch_ghr_o     = entry_q[0].pred.ghr;
  assign misfetch_ras_ptr_o = entry_q[0].pred.ras_ptr;

  // ------------------------------------------------------------------ pop and write
  always_comb begin
    consume0 = '0;
    consume1 = '0;
    if (pop_i) begin
      consume0[first] = 1'b1;
      if (head_is32 && second_in_e0) begin
        consume0[second] = 1'b1;
      end
      if (straddle) begin
        consume1[0] = 1'b1;
      end
    end
  end

  always_comb begin
    rem0          = entry_q[0];
    rem0.hw_valid = entry_q[0].hw_valid & ~consume0;
    rem1          = entry_q[1];
    rem1.hw_valid = entry_q[1].hw_valid & ~consume1;
    keep0         = valid_q[0] && (rem0.hw_valid != '0);
    keep1         = valid_q[1] && (rem1.hw_valid != '0);
  end

  // Compact the remaining blocks towards the head and append the written block.
  always_comb begin
    valid_d    = '0;
    entry_d[0] = rem0;
    entry_d[1] = rem1;
    entry_we   = 2'b11;
    if (flush_i) begin
      valid_d  = '0;
      entry_we = '0;
    end else if (keep0) begin
      valid_d[0] = 1'b1;
      valid_d[1] = keep1 || wr_valid_i;
      entry_d[1] = keep1 ? rem1 : wr_entry_i;
    end else if (keep1) begin
      valid_d[0] = 1'b1;
      valid_d[1] = wr_valid_i;
      entry_d[0] = rem1;
      entry_d[1] = wr_entry_i;
    end else begin
      valid_d[0] = wr_valid_i;
      entry_d[0] = wr_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (entry_we[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  assign count_o = {1'b0, valid_q[0]} + {1'b0, valid_q[1]};

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(PopWhenValid, pop_i |-> head_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(NoOverflow, (wr_valid_i && !flush_i) |-> !(keep0 && keep1), clk_i, rst_ni)
  `IDSCP_ASSERT(InOrder, valid_q[1] |-> valid_q[0], clk_i, rst_ni)
  `IDSCP_ASSERT(EntryNotEmpty, valid_q[0] |-> (entry_q[0].hw_valid != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(WriteNotEmpty, wr_valid_i |-> (wr_entry_i.hw_valid != '0), clk_i, rst_ni)
  logic next_block_seq;
  // A straddling instruction continues at halfword 0 of the sequentially next block.
  assign next_block_seq = entry_q[1].hw_valid[0] && (entry_q[1].block == entry_q[0].block + 1'b1);
  `IDSCP_ASSERT(StraddleSequential, (valid_q[1] && straddle) |-> next_block_seq, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(HeadValidKnown, head_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(HeadKnown, head_valid_o, !$isunknown(head_o), clk_i, rst_ni)

endmodule
