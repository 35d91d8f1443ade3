// idscp_tmr_reg: triplicated register with bitwise majority vote and scrubbing.
// Function: three copies (copy_a_q, copy_b_q, copy_c_q) hold the same value; q_o is their bitwise
// majority. Every copy loads the same next state each cycle: d_i when en_i is high, else the
// voted q_o. The voted value is written back on every edge, so an upset in one copy is masked at
// once and scrubbed on the next rising edge. err_o is high in every cycle in which any copy
// differs from the others (combinational).
// The copies carry keep attributes and sit in separate processes so that synthesis keeps three
// distinct flops per bit. Asynchronous active-low reset to ResetValue; with HasReset = 0 the
// copies have no reset (a datapath register: its value is undefined until the first load, the
// write-back makes the copies agree at the first edge, err_o may be high before it; rst_ni only
// qualifies the assertions).
// Latency: one cycle from d_i (with en_i) to q_o; no handshake.
`include "idscp_assert.svh"

module idscp_tmr_reg #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0,
    parameter bit                      HasReset   = 1'b1
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Data: load enable, next value, voted value
    input  logic             en_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    // Copy disagreement in this cycle
    output logic             err_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_tmr_reg: Width must be at least 1")

  (* keep = "true" *)
  logic [Width-1:0] copy_a_q;
  (* keep = "true" *)
  logic [Width-1:0] copy_b_q;
  (* keep = "true" *)
  logic [Width-1:0] copy_c_q;
  logic [Width-1:0] copy_d;

  // The keep attribute on each process makes synthesis keep its flops as separate cells (the
  // attribute on the declarations alone does not stop identical flops from being merged).

  // Single next-state logic shared by the three copies: load or write back the voted value.
  assign copy_d = en_i ? d_i : q_o;

  if (HasReset) begin : g_reset
    (* keep = "true" *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_a_q <= ResetValue;
      end else begin
        copy_a_q <= copy_d;
      end
    end

    (* keep = "true" *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_b_q <= ResetValue;
      end else begin
        copy_b_q <= copy_d;
      end
    end

    (* keep = "true" *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_c_q <= ResetValue;
      end else begin
        copy_c_q <= copy_d;
      end
    end
  end else begin : g_no_reset
    (* keep = "true" *)
    always_ff @(posedge clk_i) begin
      copy_a_q <= copy_d;
    end

    (* keep = "true" *)
    always_ff @(posedge clk_i) begin
      copy_b_q <= copy_d;
    end

    (* keep = "true" *)
    always_ff @(posedge clk_i) begin
      copy_c_q <= copy_d;
    end

    // ResetValue is not used without a reset.
    logic [Width-1:0] unused_reset_value;
    assign unused_reset_value = ResetValue;
  end

  idscp_tmr_vote #(
      .Width(Width)
  ) u_vote (
      .a_i  (copy_a_q),
      .b_i  (copy_b_q),
      .c_i  (copy_c_q),
      .q_o  (q_o),
      .err_o(err_o)
  );

  // A register without reset is unknown until its first load; its users check what they use.
  if (HasReset) begin : g_q_known
    `IDSCP_ASSERT_KNOWN(QKnown, q_o, clk_i, rst_ni)
  end
  `IDSCP_ASSERT_KNOWN(ErrKnown, err_o, clk_i, rst_ni)
  // The copies agree except in cycles where the disagreement is reported.
  `IDSCP_ASSERT(CopiesAgreeOrErr, err_o || ((copy_a_q == copy_b_q) && (copy_b_q == copy_c_q)),
                clk_i, rst_ni)
  // With at most one upset copy the voted value is the state loaded on the previous edge.
  `IDSCP_ASSERT(QFollowsNextState, $past(rst_ni) |-> (q_o == $past(copy_d)), clk_i, rst_ni)

endmodule
