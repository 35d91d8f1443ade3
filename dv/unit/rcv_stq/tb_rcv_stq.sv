// tb_rcv_stq: unit test of idscp_rcv_stq, the held-store queue of one hart (recovery chapter,
// Held stores and the store buffer; Redundant-thread mode, Commit points, held stores and the
// common checkpoint). Rules checked every cycle against the bench's model of the queue (entries
// in program order, each open and not compared, open and compared, or closed):
//   - the oldest entry is presented for release only when it is closed, with its data, and
//     leaves when taken; occupancy, open count and the closed flag follow the model;
//   - own commit point (bnd_i): every open entry closes, the one pushed in its cycle included;
//   - leading hart of a pair: a compare marks the oldest open entry that is not compared; the
//     pair's registered commit point (lead_bnd_i) closes the entries compared before its cycle,
//     not one compared in its cycle;
//   - a discard drops the open entries, but keeps those that a lead_bnd_i of its cycle closes;
//   - the M-stage lookup reports an overlap exactly when an entry has the load's doubleword and
//     a common byte.
// Stimulus: random pushes, compares, commit points, discards and release back-pressure in
// phases of the two kinds of commit point (they never meet in one queue). The test counts the
// cases of each rule and fails when one was never made.
`include "idscp_tb_cfg.svh"

module tb_rcv_stq;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam int unsigned Entries = 16;
  localparam int unsigned CntW = $clog2(Entries + 1);
  localparam int unsigned Cycles = 40000;

  typedef enum int {
    OPEN,
    COMPARED,
    CLOSED
  } ent_state_e;

  typedef struct {
    rcv_st_t    st;
    ent_state_e state;
  } ent_t;

  logic                    clk;
  logic                    rst_n;
  int unsigned             cycle;
  int unsigned             errors;

  logic                    push;
  rcv_st_t                 push_st;
  logic                    bnd;
  logic                    discard;
  logic                    cmp;
  logic                    lead_bnd;
  logic                    rel_valid;
  rcv_st_t                 rel_st;
  logic                    rel_ready;
  logic        [AddrW-1:3] ld_dword;
  logic        [      7:0] ld_be;
  logic                    ld_overlap;
  logic        [ CntW-1:0] used;
  logic        [ CntW-1:0] open_cnt;
  logic                    closed;

  idscp_rcv_stq #(
      .Entries(Entries)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push),
      .push_st_i   (push_st),
      .bnd_i       (bnd),
      .discard_i   (discard),
      .cmp_i       (cmp),
      .lead_bnd_i  (lead_bnd),
      .rel_valid_o (rel_valid),
      .rel_st_o    (rel_st),
      .rel_ready_i (rel_ready),
      .ld_dword_i  (ld_dword),
      .ld_be_i     (ld_be),
      .ld_overlap_o(ld_overlap),
      .used_o      (used),
      .open_o      (open_cnt),
      .closed_o    (closed)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  ent_t q[$];

  // Rule counters.
  int unsigned n_release;
  int unsigned n_own_close_push;
  int unsigned n_lead_close;
  int unsigned n_cmp_at_close;
  int unsigned n_discard_drop;
  int unsigned n_discard_keep;
  int unsigned n_ld_hit;
  int unsigned n_ld_miss;

  function automatic logic [7:0] lane_be(logic [2:0] off, logic [1:0] size);
    logic [7:0] mask;
    case (size)
      2'd0:    mask = 8'h01;
      2'd1:    mask = 8'h03;
      2'd2:    mask = 8'h0F;
      default: mask = 8'hFF;
    endcase
    return mask << off;
  endfunction

  function automatic int unsigned count(ent_state_e s);
    int unsigned n = 0;
    foreach (q[i]) if (q[i].state == s) n++;
    return n;
  endfunction

  task automatic fail(input string what);
    $display("[%0d] ERROR %s", cycle, what);
    errors++;
  endtask

  // Outputs of the cycle, from the model's state at its start.
  task automatic check_outputs();
    logic exp_overlap;
    if (rel_valid !== ((q.size() != 0) && (q[0].state == CLOSED))) begin
      fail($sformatf(
           "rel_valid %b, expected %b", rel_valid, (q.size() != 0) && (q[0].state == CLOSED)));
    end else if (rel_valid && (rel_st !== q[0].st)) begin
      fail($sformatf(
           "released store addr 0x%08h, expected the oldest, 0x%08h", rel_st.addr, q[0].st.addr));
    end
    if (used !== CntW'(q.size())) begin
      fail($sformatf("used %0d, expected %0d", used, q.size()));
    end
    if (open_cnt !== CntW'(count(OPEN) + count(COMPARED))) begin
      fail($sformatf("open %0d, expected %0d", open_cnt, count(OPEN) + count(COMPARED)));
    end
    if (closed !== (count(CLOSED) != 0)) begin
      fail($sformatf("closed %b, expected %b", closed, count(CLOSED) != 0));
    end
    exp_overlap = 1'b0;
    foreach (q[i]) begin
      if ((q[i].st.addr[AddrW-1:3] == ld_dword) && ((lane_be(
              q[i].st.addr[2:0], q[i].st.size
          ) & ld_be) != 8'h00)) begin
        exp_overlap = 1'b1;
      end
    end
    if (ld_overlap !== exp_overlap) begin
      fail($sformatf("load overlap %b, expected %b", ld_overlap, exp_overlap));
    end
    if (exp_overlap) n_ld_hit++;
    else n_ld_miss++;
  endtask

  // The model's next state from this cycle's inputs.
  task automatic step_model();
    int unsigned closed_now;
    ent_t e;
    ent_t kept[$];
    if (rel_valid && rel_ready) begin
      void'(q.pop_front());
      n_release++;
    end
    closed_now = 0;
    if (lead_bnd) begin
      foreach (q[i]) begin
        if (q[i].state == COMPARED) begin
          q[i].state = CLOSED;
          closed_now++;
        end
      end
      if (closed_now != 0) n_lead_close++;
    end
    if (discard) begin
      foreach (q[i]) if (q[i].state == CLOSED) kept.push_back(q[i]);
      if (kept.size() != q.size()) n_discard_drop++;
      if (closed_now != 0) n_discard_keep++;
      q = kept;
      return;
    end
    if (cmp) begin
      if (lead_bnd) n_cmp_at_close++;
      foreach (q[i]) begin
        if (q[i].state == OPEN) begin
          q[i].state = COMPARED;
          break;
        end
      end
    end
    if (bnd) begin
      foreach (q[i]) if (q[i].state != CLOSED) q[i].state = CLOSED;
    end
    if (push) begin
      e.st = push_st;
      e.state = bnd ? CLOSED : OPEN;
      if (bnd) n_own_close_push++;
      q.push_back(e);
    end
  endtask

  bit lead_mode;
  int unsigned density;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    {push, bnd, discard, cmp, lead_bnd, rel_ready} = '0;
    push_st = '0;
    ld_dword = '0;
    ld_be = '0;
    lead_mode = 1'b1;
    density = 50;
    {n_release, n_own_close_push, n_lead_close, n_cmp_at_close} = '0;
    {n_discard_drop, n_discard_keep, n_ld_hit, n_ld_miss} = '0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      // Phases of 1000 cycles; the kind of commit point changes only with an empty queue.
      if ((cycle % 1000 == 0) || ((cycle % 1000 > 900) && (q.size() == 0))) begin
        if (q.size() == 0) lead_mode = $urandom_range(0, 3) != 0;
        density = $urandom_range(20, 80);
      end
      discard = ($urandom_range(0, 99) < 3);
      push = !discard && (q.size() < Entries) && ($urandom_range(0, 99) < density);
      push_st = rcv_st_t'({$urandom, $urandom, $urandom});
      // Addresses in a small window, so that loads find the held stores.
      push_st.addr = {20'h0004_0, 7'($urandom), 5'($urandom)};
      // A compare finds an open entry that is not compared (one pushed in an earlier cycle);
      // never with a discard (the pair's reset of that cycle drops it).
      cmp = lead_mode && !discard && (count(OPEN) != 0) && ($urandom_range(0, 99) < 40);
      lead_bnd = lead_mode && ($urandom_range(0, 99) < 20);
      // An own commit point never meets a discard (a rollback discards only after its commits).
      bnd = !lead_mode && !discard && ($urandom_range(0, 99) < 15);
      rel_ready = ($urandom_range(0, 99) < 60);
      ld_dword = {20'h0004_0, 7'($urandom), 2'($urandom)};
      ld_be = 8'($urandom);
      #0.5;
      check_outputs();
      @(posedge clk);
      step_model();
      #0.3;
    end
    $display("cases: releases %0d, own points with the push of their cycle %0d,", n_release,
             n_own_close_push);
    $display("       leading points closing compared entries %0d, compares in their cycle %0d,",
             n_lead_close, n_cmp_at_close);
    $display("       discards dropping entries %0d, discards keeping the entries closed in",
             n_discard_drop);
    $display("       their cycle %0d, load overlaps %0d, no overlap %0d", n_discard_keep, n_ld_hit,
             n_ld_miss);
    if ((n_release == 0) || (n_own_close_push == 0) || (n_lead_close == 0) ||
        (n_cmp_at_close == 0) || (n_discard_drop == 0) || (n_discard_keep == 0) ||
        (n_ld_hit == 0) || (n_ld_miss == 0)) begin
      $display("[%0d] ERROR coverage: a rule's case was never made", cycle);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d error(s)", errors);
    end
    $finish;
  end

endmodule
