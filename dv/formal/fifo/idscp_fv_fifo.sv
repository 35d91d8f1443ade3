// idscp_fv_fifo: formal wrapper of idscp_fifo. Free inputs: reset, flush, both handshakes, the
// pushed data and track_i, which picks the pushed word to watch (the symbolic watched slot: the
// proof covers every choice, so every word of every trace). A reference count follows the
// handshakes: a push is in_valid_i && in_ready_o, a pop out_valid_o && out_ready_i, flush_i
// empties the queue and drops a push of the same cycle. Assumed: the trace starts in reset.
//   CountMatchesRef  count_o equals the reference count (pushes minus pops since the last
//                    reset or flush), which stays within 0..Depth
//   NoOverflow       in_ready_o is low exactly when the count is Depth (no push into a full
//                    queue, whatever out_ready_i is)
//   NoUnderflow      out_valid_o is low exactly when the count is zero (no pop from an empty one)
//   PushPopHolds     a push and a pop in the same cycle leave the count unchanged
//   FlushEmpties     after a flush the queue is empty
//   OutHeld          a word offered and not taken is offered again, unchanged
//   OrderAhead       the watched word stays behind exactly the words that were in the queue when
//                    it was pushed, minus those popped since (it is inside the queue)
//   OrderData        when those words are gone, out_valid_o is high and out_data_o is the
//                    watched word: it comes out after exactly the words pushed before it
//   PtrsInRange, CountPtrs, WatchedInMem   lemmas for the induction: pointers below Depth,
//                    write pointer = read pointer + count (mod Depth), the watched word is in
//                    its storage entry
`include "idscp_fv.svh"

module idscp_fv_fifo #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i
);

  localparam int unsigned CntWidth = $clog2(Depth + 1);
  localparam logic [CntWidth-1:0] FullCount = CntWidth'(Depth);

  logic                in_ready;
  logic                out_valid;
  logic [   Width-1:0] out_data;
  logic [CntWidth-1:0] count;

  idscp_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  `FV_RESET_FIRST

  logic push;
  logic pop;
  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i && !flush_i;

  // Reference count and the values of the previous cycle.
  logic [CntWidth-1:0] ref_cnt_q;
  logic                push_pop_q;
  logic                flush_q;
  logic                stall_q;
  logic [CntWidth-1:0] count_q;
  logic [   Width-1:0] out_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q  <= '0;
      push_pop_q <= 1'b0;
      flush_q    <= 1'b0;
      stall_q    <= 1'b0;
      count_q    <= '0;
      out_data_q <= '0;
    end else begin
      if (flush_i) begin
        ref_cnt_q <= '0;
      end else if (push && !pop) begin
        ref_cnt_q <= ref_cnt_q + 1'b1;
      end else if (pop && !push) begin
        ref_cnt_q <= ref_cnt_q - 1'b1;
      end
      push_pop_q <= push && pop;
      flush_q    <= flush_i;
      stall_q    <= out_valid && !out_ready_i && !flush_i;
      count_q    <= count;
      out_data_q <= out_data;
    end
  end

  // Watched word: its data and the number of words ahead of it.
  logic                trk_q;
  logic [CntWidth-1:0] ahead_q;
  logic [   Width-1:0] trk_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q      <= 1'b0;
      ahead_q    <= '0;
      trk_data_q <= '0;
    end else if (!trk_q) begin
      if (track_i && push) begin
        trk_q      <= 1'b1;
        ahead_q    <= count - CntWidth'(pop);
        trk_data_q <= in_data_i;
      end
    end else if (flush_i) begin
      trk_q <= 1'b0;
    end else if (pop) begin
      if (ahead_q == '0) trk_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Storage entry of the watched word (read pointer plus the words ahead, modulo Depth).
  logic [31:0] trk_slot_sum;
  logic [31:0] trk_slot;
  assign trk_slot_sum = 32'(u_dut.rd_ptr_q) + 32'(ahead_q);
  assign trk_slot     = (trk_slot_sum >= Depth) ? trk_slot_sum - Depth : trk_slot_sum;

  logic [31:0] wr_exp_sum;
  assign wr_exp_sum = 32'(u_dut.rd_ptr_q) + 32'(count);

  `FV_ASSERT(CountMatchesRef, (count == ref_cnt_q) && (ref_cnt_q <= FullCount))
  `FV_ASSERT(NoOverflow, in_ready == (count != FullCount))
  `FV_ASSERT(NoUnderflow, out_valid == (count != '0))
  `FV_ASSERT(PushPopHolds, !push_pop_q || (count == count_q))
  `FV_ASSERT(FlushEmpties, !flush_q || ((count == '0) && !out_valid))
  `FV_ASSERT(OutHeld, !stall_q || (out_valid && (out_data == out_data_q)))
  `FV_ASSERT(OrderAhead, !trk_q || (ahead_q < count))
  `FV_ASSERT(OrderData, !(trk_q && (ahead_q == '0)) || (out_valid && (out_data == trk_data_q)))
  `FV_ASSERT(PtrsInRange, (32'(u_dut.wr_ptr_q) < Depth) && (32'(u_dut.rd_ptr_q) < Depth))
  `FV_ASSERT(CountPtrs,
             32'(u_dut.wr_ptr_q) == ((wr_exp_sum >= Depth) ? wr_exp_sum - Depth : wr_exp_sum))
  `FV_ASSERT(WatchedInMem, !trk_q || (u_dut.mem_q[trk_slot] == trk_data_q))

`ifndef FORMAL
  // The two-cycle properties once more in temporal form (simulation only).
  `IDSCP_ASSERT(OutHeldSva, (out_valid && !out_ready_i && !flush_i) |=> (out_valid && $stable
                            (out_data)), clk_i, rst_ni)
  `IDSCP_ASSERT(PushPopHoldsSva, (push && pop) |=> $stable(count), clk_i, rst_ni)
  `IDSCP_ASSERT(FlushEmptiesSva, flush_i |=> ((count == '0) && !out_valid), clk_i, rst_ni)
`endif

endmodule
