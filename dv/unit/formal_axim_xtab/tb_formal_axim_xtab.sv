// tb_formal_axim_xtab: simulation of the formal wrapper idscp_fv_axim_xtab (dv/formal) at the
// parameter sets of the proof (NumEntries = 1, 3, 8). The wrapper's properties run as
// concurrent assertions. IDs come from a small pool so that pushes, lookups and responses meet
// often. The bench keeps the table's contract: it pushes only with room and never an ID already
// in the table. Every phase starts with a reset and a new watched ID. The retire command comes in
// about one cycle in 60, sometimes with a push in its cycle. The bench checks that every instance
// was full, was retired while full and with a push, and that R and B responses hit the watched
// ID. Fixed seed (make test).
module tb_formal_axim_xtab;

  localparam int unsigned Phases = 12;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;
  localparam int unsigned NumSrcs = idscp_pkg::NumMemSrcs;
  localparam int unsigned IdW = idscp_pkg::AxiIdW;
  localparam int unsigned PoolSize = 12;

  typedef logic [IdW-1:0] axi_id_t;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned push_pct;
  int unsigned rsp_pct;
  axi_id_t     pool     [PoolSize];

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_axim_xtab: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  function automatic axi_id_t pool_id();
    return pool[$urandom%PoolSize];
  endfunction

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetEntries[NumSets] = '{1, 3, 8};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned NumEntries = SetEntries[s];
    axi_id_t     [NumSrcs-1:0] src_id;
    logic                      push;
    axi_id_t                   push_id;
    logic                      push_write;
    logic                      r_valid;
    axi_id_t                   r_id;
    logic                      r_last;
    logic                      b_valid;
    axi_id_t                   b_id;
    logic                      retire;
    axi_id_t                   watch;
    int unsigned               full;
    int unsigned               retires_full;
    int unsigned               retires_push;
    int unsigned               r_hits;
    int unsigned               b_hits;

    idscp_fv_axim_xtab #(
        .NumEntries(NumEntries)
    ) u_fv (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .src_id_i    (src_id),
        .push_i      (push),
        .push_id_i   (push_id),
        .push_write_i(push_write),
        .r_valid_i   (r_valid),
        .r_id_i      (r_id),
        .r_last_i    (r_last),
        .b_valid_i   (b_valid),
        .b_id_i      (b_id),
        .retire_i    (retire),
        .watch_id_i  (watch)
    );

    // Inputs change at the falling edge; the push waits for the lookup of its ID (the initial
    // block sets the watched ID while it holds the reset, between the rising and falling edge).
    always @(negedge clk) begin
      for (int unsigned i = 0; i < NumSrcs; i++) src_id[i] = pool_id();
      push       = 1'b0;
      push_id    = (($urandom % 4) == 0) ? watch : pool_id();
      push_write = $urandom % 2;
      r_valid    = ($urandom % 100) < rsp_pct;
      r_id       = (($urandom % 4) == 0) ? watch : pool_id();
      r_last     = $urandom % 2;
      b_valid    = ($urandom % 100) < rsp_pct;
      b_id       = (($urandom % 4) == 0) ? watch : pool_id();
      retire     = rst_n && (($urandom % 60) == 0);
      #0.1;
      push = rst_n && (($urandom % 100) < push_pct) && u_fv.room && !u_fv.push_dup;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (!u_fv.room) full <= full + 1;
        if (retire && !u_fv.room) retires_full <= retires_full + 1;
        if (retire && push) retires_push <= retires_push + 1;
        if (r_valid && (r_id == watch) && u_fv.r_hit) r_hits <= r_hits + 1;
        if (b_valid && (b_id == watch) && u_fv.b_hit) b_hits <= b_hits + 1;
      end
    end
  end

  initial begin
    cycle    = 0;
    push_pct = 50;
    rsp_pct  = 30;
    for (int unsigned i = 0; i < PoolSize; i++) pool[i] = axi_id_t'($urandom);
    g_set[0].full         = 0;
    g_set[1].full         = 0;
    g_set[2].full         = 0;
    g_set[0].r_hits       = 0;
    g_set[1].r_hits       = 0;
    g_set[2].r_hits       = 0;
    g_set[0].b_hits       = 0;
    g_set[1].b_hits       = 0;
    g_set[2].b_hits       = 0;
    g_set[0].retires_full = 0;
    g_set[1].retires_full = 0;
    g_set[2].retires_full = 0;
    g_set[0].retires_push = 0;
    g_set[1].retires_push = 0;
    g_set[2].retires_push = 0;
    rst_n                 = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n          = 1'b0;
      g_set[0].watch = pool_id();
      g_set[1].watch = pool_id();
      g_set[2].watch = pool_id();
      repeat (2) @(posedge clk);
      #0.3;
      rst_n    = 1'b1;
      push_pct = 20 + $urandom % 81;
      rsp_pct  = 10 + $urandom % 50;
      repeat (PhaseCycles) @(posedge clk);
      #0.3;
    end
    for (int unsigned s = 0; s < NumSets; s++) begin
      int unsigned f;
      int unsigned r;
      int unsigned b;
      int unsigned rf;
      int unsigned rp;
      case (s)
        0: begin
          f  = g_set[0].full;
          r  = g_set[0].r_hits;
          b  = g_set[0].b_hits;
          rf = g_set[0].retires_full;
          rp = g_set[0].retires_push;
        end
        1: begin
          f  = g_set[1].full;
          r  = g_set[1].r_hits;
          b  = g_set[1].b_hits;
          rf = g_set[1].retires_full;
          rp = g_set[1].retires_push;
        end
        default: begin
          f  = g_set[2].full;
          r  = g_set[2].r_hits;
          b  = g_set[2].b_hits;
          rf = g_set[2].retires_full;
          rp = g_set[2].retires_push;
        end
      endcase
      $display("NumEntries=%0d: %0d full cycles, %0d R hits and %0d B hits of the watched ID",
               SetEntries[s], f, r, b);
      $display("NumEntries=%0d: %0d retires of a full table, %0d retires with a push",
               SetEntries[s], rf, rp);
      if ((f == 0) || (r == 0) || (b == 0) || (rf == 0) || (rp == 0)) begin
        fail($sformatf("NumEntries=%0d: a case was not reached", SetEntries[s]));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
