// tb_common_ram: unit test of the RAM wrappers idscp_ram_1p and idscp_ram_1r1w.
// Random reads and writes against a reference array (only written words are compared; the
// model powers up with random contents). Checked: read data in the cycle after a read request,
// held unchanged through later writes and idle cycles until the next read; on the one-read
// one-write RAM a read of the address written in the same cycle returns the old data (the test
// forces such collisions often). A one-port RAM of 2048 x 39 bits (a TCM bank size) and a small
// non-power-of-two depth are both covered.
`include "idscp_tb_cfg.svh"

module tb_common_ram;

  localparam int unsigned Cycles = 6000;

  localparam int unsigned W1 = 39;
  localparam int unsigned D1 = 2048;
  localparam int unsigned A1 = $clog2(D1);
  localparam int unsigned W2 = 17;
  localparam int unsigned D2 = 24;
  localparam int unsigned A2 = $clog2(D2);

  logic                 clk;
  logic                 rst_ni;
  int unsigned          cycle;

  // One-port RAM
  logic                 p_req;
  logic                 p_we;
  logic        [A1-1:0] p_addr;
  logic        [W1-1:0] p_wdata;
  logic        [W1-1:0] p_rdata;
  logic        [W1-1:0] p_model        [D1];
  bit                   p_written      [D1];
  logic        [W1-1:0] p_expect;
  bit                   p_expect_known;
  int unsigned          p_reads;

  // One-read one-write RAM
  logic                 t_re;
  logic        [A2-1:0] t_raddr;
  logic        [W2-1:0] t_rdata;
  logic                 t_we;
  logic        [A2-1:0] t_waddr;
  logic        [W2-1:0] t_wdata;
  logic        [W2-1:0] t_model        [D2];
  bit                   t_written      [D2];
  logic        [W2-1:0] t_expect;
  bit                   t_expect_known;
  int unsigned          t_collisions;

  idscp_ram_1p #(
      .Width(W1),
      .Depth(D1)
  ) u_ram_1p (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .req_i  (p_req),
      .we_i   (p_we),
      .addr_i (p_addr),
      .wdata_i(p_wdata),
      .rdata_o(p_rdata)
  );

  idscp_ram_1r1w #(
      .Width(W2),
      .Depth(D2)
  ) u_ram_1r1w (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .re_i   (t_re),
      .raddr_i(t_raddr),
      .rdata_o(t_rdata),
      .we_i   (t_we),
      .waddr_i(t_waddr),
      .wdata_i(t_wdata)
  );

  initial clk = 1'b0;
  // The wrappers' read tracking is reset once at the start (the test's requests start later).
  initial begin
    rst_ni = 1'b0;
    #3 rst_ni = 1'b1;
  end
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_common_ram: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 100) fail("watchdog: cycle limit reached");
  end

  // Addresses from a small window most of the time, so that reads hit written words.
  function automatic logic [A1-1:0] p_pick_addr();
    return (($urandom % 4) == 0) ? A1'($urandom) : A1'($urandom % 16);
  endfunction

  initial begin
    cycle          = 0;
    p_req          = 1'b0;
    p_we           = 1'b0;
    p_addr         = '0;
    p_wdata        = '0;
    p_expect_known = 1'b0;
    p_reads        = 0;
    t_re           = 1'b0;
    t_we           = 1'b0;
    t_raddr        = '0;
    t_waddr        = '0;
    t_wdata        = '0;
    t_expect_known = 1'b0;
    t_collisions   = 0;
    for (int unsigned i = 0; i < D1; i++) p_written[i] = 1'b0;
    for (int unsigned i = 0; i < D2; i++) t_written[i] = 1'b0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(negedge clk);
      // Compare the read data of the last read (held across later cycles).
      if (p_expect_known && (p_rdata !== p_expect)) begin
        fail($sformatf("1p: rdata %h, expected %h", p_rdata, p_expect));
      end
      if (t_expect_known && (t_rdata !== t_expect)) begin
        fail($sformatf("1r1w: rdata %h, expected %h", t_rdata, t_expect));
      end
      // One-port: idle, write or read.
      p_req   = ($urandom % 100) < 70;
      p_we    = 1'($urandom);
      p_addr  = p_pick_addr();
      p_wdata = {7'($urandom), 32'($urandom)};
      if (p_req && p_we) begin
        p_model[p_addr]   = p_wdata;
        p_written[p_addr] = 1'b1;
      end else if (p_req) begin
        p_expect_known = p_written[p_addr];
        p_expect       = p_model[p_addr];
        p_reads++;
      end
      // One-read one-write: frequent same-address collisions.
      t_re    = ($urandom % 100) < 60;
      t_we    = ($urandom % 100) < 60;
      t_raddr = A2'($urandom % D2);
      t_waddr = (($urandom % 3) == 0) ? t_raddr : A2'($urandom % D2);
      t_wdata = W2'($urandom);
      if (t_re) begin
        // Old data: the model is read before this cycle's write.
        t_expect_known = t_written[t_raddr];
        t_expect       = t_model[t_raddr];
        if (t_we && (t_waddr == t_raddr) && t_written[t_raddr]) t_collisions++;
      end
      if (t_we) begin
        t_model[t_waddr]   = t_wdata;
        t_written[t_waddr] = 1'b1;
      end
    end
    if (t_collisions < 100) fail("too few read/write collisions");
    $display("ram: %0d one-port reads, %0d same-address collisions", p_reads, t_collisions);
    $display("TEST PASSED");
    $finish;
  end

endmodule
