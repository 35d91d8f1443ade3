// tb_common_tmr: unit test of idscp_tmr_reg and idscp_tmr_vote.
// The register is checked against a one-line reference model (q = en ? d : q) under random
// enables and data, an asynchronous reset in the middle of traffic, and a one-cycle forced upset
// of every bit of every copy (hierarchical force/release, with random enables around it): the
// voted output never deviates from the model, the disagreement flag is reported while a copy
// differs, and the copy is scrubbed on the first edge after the release. The voter is checked
// on random triples against a per-bit count of ones.
`include "idscp_tb_cfg.svh"

module tb_common_tmr;

  localparam int unsigned Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'hA5;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned RandomCycles = 2000;
  localparam int unsigned VoteTrials = 2000;

  logic                    clk;
  logic                    rst_n;
  logic                    en;
  logic        [Width-1:0] d;
  logic        [Width-1:0] q;
  logic                    err;
  logic        [Width-1:0] model_q;
  int unsigned             cycle;
  int unsigned             upsets_seen;

  // Upset injection request (driven by the main process, applied by the generate blocks).
  int unsigned             inj_copy;
  int unsigned             inj_bit;
  logic                    inj_val;
  event                    force_ev;
  event                    release_ev;

  // Voter under test
  logic        [Width-1:0] va;
  logic        [Width-1:0] vb;
  logic        [Width-1:0] vc;
  logic        [Width-1:0] vq;
  logic                    verr;

  idscp_tmr_reg #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .en_i  (en),
      .d_i   (d),
      .q_o   (q),
      .err_o (err)
  );

  idscp_tmr_vote #(
      .Width(Width)
  ) u_vote (
      .a_i  (va),
      .b_i  (vb),
      .c_i  (vc),
      .q_o  (vq),
      .err_o(verr)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_common_tmr: %s", msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // Force and release one constant bit of one copy (force needs a constant select).
  for (genvar i = 0; i < Width; i++) begin : g_inject
    always begin
      @(force_ev);
      if (inj_bit == i) begin
        case (inj_copy)
          0: force dut.copy_a_q[i] = inj_val;
          1: force dut.copy_b_q[i] = inj_val;
          default: force dut.copy_c_q[i] = inj_val;
        endcase
      end
    end
    always begin
      @(release_ev);
      if (inj_bit == i) begin
        case (inj_copy)
          0: release dut.copy_a_q[i];
          1: release dut.copy_b_q[i];
          default: release dut.copy_c_q[i];
        endcase
      end
    end
  end

  function automatic logic [Width-1:0] copy_value(input int unsigned c);
    case (c)
      0: return dut.copy_a_q;
      1: return dut.copy_b_q;
      default: return dut.copy_c_q;
    endcase
  endfunction

  task automatic check_q(input string where);
    if (q !== model_q) begin
      fail($sformatf("%s: q_o %h, expected %h", where, q, model_q));
    end
  endtask

  // Drive random inputs after a falling edge, update the model at the rising edge.
  task automatic step(input bit random_en);
    @(negedge clk);
    en = random_en ? 1'($urandom) : 1'b0;
    d  = Width'($urandom);
    @(posedge clk);
    if (en) model_q = d;
    #0.1;
    check_q("after edge");
  endtask

  task automatic check_all_copies_scrubbed(input string where);
    for (int unsigned c = 0; c < 3; c++) begin
      if (copy_value(c) !== model_q) begin
        fail($sformatf("%s: copy %0d = %h not scrubbed to %h", where, c, copy_value(c), model_q));
      end
    end
    if (err !== 1'b0) fail($sformatf("%s: err_o still set", where));
  endtask

  task automatic upset(input int unsigned c, input int unsigned b);
    logic expect_err;
    @(negedge clk);
    en       = 1'($urandom);
    d        = Width'($urandom);
    inj_copy = c;
    inj_bit  = b;
    inj_val  = ~copy_value(c) [b];
    ->force_ev;
    #0.1;
    check_q("while forced");
    if (err !== 1'b1) fail($sformatf("copy %0d bit %0d: err_o not reported", c, b));
    upsets_seen++;
    // The forced cycle: the edge loads the other copies, the forced copy keeps its value.
    @(posedge clk);
    if (en) model_q = d;
    #0.1;
    check_q("forced edge");
    expect_err = (inj_val != model_q[b]);
    if (err !== expect_err) fail($sformatf("copy %0d bit %0d: err_o %b during force", c, b, err));
    // Release one cycle after the force; the copy keeps the upset value until the next edge.
    @(negedge clk);
    en = 1'($urandom);
    d  = Width'($urandom);
    ->release_ev;
    #0.1;
    check_q("after release");
    if (err !== expect_err) fail($sformatf("copy %0d bit %0d: err_o %b after release", c, b, err));
    @(posedge clk);
    if (en) model_q = d;
    #0.1;
    check_q("scrub edge");
    check_all_copies_scrubbed($sformatf("copy %0d bit %0d", c, b));
  endtask

  task automatic test_voter();
    logic        [Width-1:0] exp_q;
    logic                    exp_err;
    int unsigned             ones;
    for (int unsigned t = 0; t < VoteTrials; t++) begin
      va = Width'($urandom);
      // Mostly one or two disagreeing copies, sometimes all equal.
      vb = (t % 3 == 0) ? va : Width'($urandom);
      vc = (t % 5 == 0) ? va : Width'($urandom);
      #0.1;
      exp_err = 1'b0;
      for (int unsigned i = 0; i < Width; i++) begin
        ones = 32'(va[i]) + 32'(vb[i]) + 32'(vc[i]);
        exp_q[i] = (ones >= 2);
        if ((ones != 0) && (ones != 3)) exp_err = 1'b1;
      end
      if (vq !== exp_q) fail($sformatf("voter q %h, expected %h", vq, exp_q));
      if (verr !== exp_err) fail($sformatf("voter err %b, expected %b", verr, exp_err));
    end
  endtask

  initial begin
    cycle       = 0;
    upsets_seen = 0;
    inj_copy    = 0;
    inj_bit     = 0;
    inj_val     = 1'b0;
    rst_n       = 1'b0;
    en          = 1'b0;
    d           = '0;
    va          = '0;
    vb          = '0;
    vc          = '0;
    repeat (3) @(posedge clk);
    #0.1;
    model_q = ResetValue;
    check_q("in reset");
    check_all_copies_scrubbed("in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // Random traffic.
    for (int unsigned n = 0; n < RandomCycles; n++) step(1'b1);

    // Asynchronous reset in the middle of traffic (between edges).
    @(negedge clk);
    en = 1'b1;
    d  = ~ResetValue;
    #0.3;
    rst_n = 1'b0;
    #0.1;
    model_q = ResetValue;
    check_q("asynchronous reset");
    @(posedge clk);
    #0.1;
    check_q("held in reset");
    @(negedge clk);
    en    = 1'b0;
    rst_n = 1'b1;

    // One-cycle upset of every bit of every copy, random enables around it.
    for (int unsigned c = 0; c < 3; c++) begin
      for (int unsigned b = 0; b < Width; b++) begin
        upset(c, b);
        step(1'b1);
      end
    end
    // And with the enable held low (the voted value is written back).
    for (int unsigned c = 0; c < 3; c++) begin
      @(negedge clk);
      en = 1'b0;
      upset(c, (c * 3) % Width);
    end
    for (int unsigned n = 0; n < 50; n++) step(1'b1);
    if (upsets_seen != 3 * Width + 3) fail("not every upset was applied");

    test_voter();

    $display("tmr: %0d upsets masked and scrubbed, %0d voter trials", upsets_seen, VoteTrials);
    $display("TEST PASSED");
    $finish;
  end

endmodule
