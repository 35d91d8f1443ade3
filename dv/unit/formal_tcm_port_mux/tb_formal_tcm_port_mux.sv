// tb_formal_tcm_port_mux: simulation of the formal wrapper idscp_fv_tcm_port_mux (dv/formal) at
// the parameter sets of the proof (NumPorts = 2, 3, 4). The wrapper's properties run as
// concurrent assertions. Requesters keep the valid/ready rule (a request not taken stays valid
// and unchanged, sometimes for long), the TCM side takes requests at random and answers each
// taken request exactly TcmRspLatency cycles later. Every phase starts with a reset and a new
// watched requester. The bench checks that every instance reached the fairness bound, stalled
// the merged port and routed responses. Fixed seed (make test).
module tb_formal_tcm_port_mux;

  localparam int unsigned Phases = 12;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;
  localparam int unsigned Lat = idscp_pkg::TcmRspLatency;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned req_pct;
  int unsigned ready_pct;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_tcm_port_mux: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  function automatic idscp_pkg::tcm_req_t rand_req();
    logic [$bits(idscp_pkg::tcm_req_t)-1:0] v;
    for (int unsigned i = 0; i < $bits(v); i += 32) v = {v, $urandom};
    return idscp_pkg::tcm_req_t'(v);
  endfunction

  function automatic idscp_pkg::tcm_rsp_t rand_rsp();
    logic [$bits(idscp_pkg::tcm_rsp_t)-1:0] v;
    for (int unsigned i = 0; i < $bits(v); i += 32) v = {v, $urandom};
    return idscp_pkg::tcm_rsp_t'(v);
  endfunction

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetPorts[NumSets] = '{2, 3, 4};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned NumPorts = SetPorts[s];
    localparam int unsigned IdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
    logic                [NumPorts-1:0] req_valid;
    idscp_pkg::tcm_req_t [NumPorts-1:0] req;
    logic                               out_ready;
    logic                [     Lat-1:0] rsp_sr_q;
    idscp_pkg::tcm_rsp_t                out_rsp;
    logic                [    IdxW-1:0] watch;
    logic                [NumPorts-1:0] taken_q;
    int unsigned                        at_bound;
    int unsigned                        stalls;
    int unsigned                        rsps;

    idscp_fv_tcm_port_mux #(
        .NumPorts(NumPorts)
    ) u_fv (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .req_valid_i    (req_valid),
        .req_i          (req),
        .out_req_ready_i(out_ready),
        .out_rsp_valid_i(rsp_sr_q[Lat-1]),
        .out_rsp_i      (out_rsp),
        .watch_i        (watch)
    );

    // Requests taken at the last edge; the TCM answers each Lat cycles after it was taken.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q  <= '0;
        rsp_sr_q <= '0;
      end else begin
        taken_q  <= u_fv.in_taken;
        rsp_sr_q <= {rsp_sr_q[Lat-2:0], u_fv.out_taken};
      end
    end

    // Requester and TCM inputs change at the falling edge (the initial block sets the watched
    // requester while it holds the reset, between the rising and the falling edge).
    always @(negedge clk) begin
      if (!rst_n) begin
        req_valid <= '0;
        out_ready <= 1'b0;
      end else begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (!req_valid[p] || taken_q[p]) begin
            req_valid[p] <= ($urandom % 100) < req_pct;
            req[p]       <= rand_req();
          end
        end
        out_ready <= ($urandom % 100) < ready_pct;
      end
      out_rsp <= rand_rsp();
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_fv.watch_valid && (32'(u_fv.fair_cnt_q) == NumPorts - 1)) at_bound <= at_bound + 1;
        if (u_fv.out_req_valid && !out_ready) stalls <= stalls + 1;
        if (u_fv.rsp_valid != '0) rsps <= rsps + 1;
      end
    end
  end

  initial begin
    cycle     = 0;
    req_pct   = 50;
    ready_pct = 50;
    for (int unsigned s = 0; s < NumSets; s++) begin
      case (s)
        0: begin
          g_set[0].at_bound = 0;
          g_set[0].stalls   = 0;
          g_set[0].rsps     = 0;
        end
        1: begin
          g_set[1].at_bound = 0;
          g_set[1].stalls   = 0;
          g_set[1].rsps     = 0;
        end
        default: begin
          g_set[2].at_bound = 0;
          g_set[2].stalls   = 0;
          g_set[2].rsps     = 0;
        end
      endcase
    end
    rst_n = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n = 1'b0;
      g_set[0].watch = 1'($urandom % SetPorts[0]);
      g_set[1].watch = 2'($urandom % SetPorts[1]);
      g_set[2].watch = 2'($urandom % SetPorts[2]);
      repeat (2) @(posedge clk);
      #0.3;
      rst_n     = 1'b1;
      req_pct   = 20 + $urandom % 81;
      ready_pct = (p % 3 == 0) ? 100 : 20 + $urandom % 81;
      repeat (PhaseCycles) @(posedge clk);
      #0.3;
    end
    for (int unsigned s = 0; s < NumSets; s++) begin
      int unsigned b;
      int unsigned st;
      int unsigned r;
      case (s)
        0: begin
          b  = g_set[0].at_bound;
          st = g_set[0].stalls;
          r  = g_set[0].rsps;
        end
        1: begin
          b  = g_set[1].at_bound;
          st = g_set[1].stalls;
          r  = g_set[1].rsps;
        end
        default: begin
          b  = g_set[2].at_bound;
          st = g_set[2].stalls;
          r  = g_set[2].rsps;
        end
      endcase
      $display("NumPorts=%0d: fairness bound reached in %0d cycles, %0d stalls, %0d responses",
               SetPorts[s], b, st, r);
      if ((b == 0) || (st == 0) || (r == 0)) begin
        fail($sformatf("NumPorts=%0d: a case was not reached", SetPorts[s]));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
