// tb_mut_dm: unit test of the system bus access block of the debug module (idscp_dm_top),
// written from the register map and the system bus section of the debug chapter.
// * Reset values: SB_CTRL 0x2, SB_ADDR 0, SB_DATA 0.
// * Size 3 is illegal: a read started by an SB_ADDR write and a write started by an SB_DATA
//   write both set error 2 and send no request on any port; writing the error field clears it.
// * A word write and a read of the DTCM through the TCM port (responder: ready in every cycle,
//   response 3 cycles after the request) reach the memory and return its data.
// The debug access ports answer nothing (no hart is halted). A cycle watchdog ends a hung
// simulation as a failure.
`include "idscp_tb_cfg.svh"

module tb_mut_dm;

  import idscp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned TcmLatency = 3;

  // Register map of the debug chapter.
  localparam logic [11:0] SbCtrl = 12'h040;
  localparam logic [11:0] SbAddr = 12'h044;
  localparam logic [11:0] SbData = 12'h048;
  localparam logic [31:0] SbCtrlReset = 32'h2;
  localparam logic [31:0] SbSize32 = 32'h2;
  localparam logic [31:0] SbSizeIllegal = 32'h3;
  localparam logic [31:0] SbReadOnAddr = 32'h8;
  localparam logic [31:0] SbBusy = 32'h100;
  localparam int unsigned SbErrLo = 9;
  localparam logic [31:0] SbErrClear = 32'h3 << SbErrLo;
  localparam int unsigned SbErrAlign = 2;
  localparam logic [31:0] DtcmWord = 32'h0010_0008;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  // Requester ports of the module
  dbg_req_t cc_dbg_req;
  dbg_req_t [N-1:0] cmp_dbg_req;
  dbg_trigger_t [NumTriggers-1:0] cc_trig;
  dbg_trigger_t [NumTriggers-1:0][N-1:0] cmp_trig;
  logic rb_req_valid;
  rb_req_t rb_req;
  logic tcm_req_valid;
  tcm_req_t tcm_req;
  logic tcm_rsp_valid;
  tcm_rsp_t tcm_rsp;
  logic mem_req_valid;
  mem_req_t mem_req;

  idscp_dm_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .cc_dbg_req_o   (cc_dbg_req),
      .cc_dbg_rsp_i   ('0),
      .cmp_dbg_req_o  (cmp_dbg_req),
      .cmp_dbg_rsp_i  ('0),
      .cc_trig_o      (cc_trig),
      .cmp_trig_o     (cmp_trig),
      .hart_restart_i ('0),
      .rb_req_valid_o (rb_req_valid),
      .rb_req_ready_i (1'b1),
      .rb_req_o       (rb_req),
      .rb_rsp_valid_i (1'b0),
      .rb_rsp_i       ('0),
      .tcm_req_valid_o(tcm_req_valid),
      .tcm_req_ready_i(1'b1),
      .tcm_req_o      (tcm_req),
      .tcm_rsp_valid_i(tcm_rsp_valid),
      .tcm_rsp_i      (tcm_rsp),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_ready_i(1'b1),
      .mem_req_o      (mem_req),
      .mem_rsp_valid_i(1'b0),
      .mem_rsp_i      ('0)
  );

  // ------------------------------------------------------------------ TCM responder
  // One doubleword memory; every request is accepted and answered TcmLatency cycles later.
  logic [63:0] mem[logic [28:0]];
  int unsigned num_tcm_req;
  int unsigned num_other_req;
  logic [TcmLatency-1:0] rsp_pipe;
  tcm_rsp_t rsp_data[TcmLatency];

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe <= '0;
    end else begin
      tcm_rsp_t r;
      r = '0;
      if (tcm_req_valid) begin
        logic [63:0] d;
        d = mem.exists(tcm_req.addr[31:3]) ? mem[tcm_req.addr[31:3]] : '0;
        r.tag = tcm_req.tag;
        r.rdata = d;
        if (tcm_req.op == TCM_OP_WRITE) begin
          for (int unsigned b = 0; b < 8; b++) begin
            if (tcm_req.be[b]) d[8*b+:8] = tcm_req.wdata[8*b+:8];
          end
          mem[tcm_req.addr[31:3]] = d;
        end
        num_tcm_req++;
      end
      if (rb_req_valid || mem_req_valid) num_other_req++;
      rsp_pipe <= {rsp_pipe[TcmLatency-2:0], tcm_req_valid};
      for (int i = TcmLatency - 1; i > 0; i--) rsp_data[i] <= rsp_data[i-1];
      rsp_data[0] <= r;
    end
  end

  assign tcm_rsp_valid = rsp_pipe[TcmLatency-1];
  assign tcm_rsp = rsp_data[TcmLatency-1];

  // ------------------------------------------------------------------ APB driver
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    if (pslverr !== 1'b0) begin
      idscp_dv_pkg::idscp_report::error("apb", $sformatf("pslverr at 0x%03h", addr));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    apb(1'b1, addr, wdata, unused);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] rdata);
    apb(1'b0, addr, '0, rdata);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] v;
    rd(addr, v);
    void'(idscp_dv_pkg::idscp_report::check(
        v === exp, "sba", $sformatf("%s: 0x%08h, expected 0x%08h", what, v, exp)
    ));
  endtask

  // Waits until SB_CTRL shows no access busy; returns SB_CTRL.
  task automatic wait_idle(output logic [31:0] v);
    int unsigned n = 0;
    do begin
      rd(SbCtrl, v);
      n++;
    end while ((v & SbBusy) != 0 && n < 100);
    if ((v & SbBusy) != 0) idscp_dv_pkg::idscp_report::error("sba", "access busy for ever");
  endtask

  task automatic expect_illegal(input string what);
    logic [31:0] v;
    int unsigned n_before = num_tcm_req + num_other_req;
    repeat (10) @(negedge clk);
    wait_idle(v);
    void'(idscp_dv_pkg::idscp_report::check(
        v[SbErrLo+:2] == SbErrAlign,
        "sba",
        $sformatf(
            "%s: error %0d, expected %0d", what, v[SbErrLo+:2], SbErrAlign)
    ));
    void'(idscp_dv_pkg::idscp_report::check(
        num_tcm_req + num_other_req == n_before, "sba", {what, ": a request was sent"}
    ));
    wr(SbCtrl, SbErrClear | SbSize32);
    expect_reg(SbCtrl, SbSize32, {what, ": SB_CTRL after the error clear"});
  endtask

  initial begin
    logic [31:0] v;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    cycle = 0;
    num_tcm_req = 0;
    num_other_req = 0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    expect_reg(SbCtrl, SbCtrlReset, "SB_CTRL at reset");
    expect_reg(SbAddr, '0, "SB_ADDR at reset");
    expect_reg(SbData, '0, "SB_DATA at reset");

    // Size 3: a read started by the address write, then a write started by the data write.
    wr(SbCtrl, SbSizeIllegal | SbReadOnAddr);
    wr(SbAddr, DtcmWord);
    expect_illegal("size-3 read");
    wr(SbCtrl, SbSizeIllegal);
    wr(SbAddr, DtcmWord);
    wr(SbData, 32'h1234_5678);
    expect_illegal("size-3 write");
    void'(idscp_dv_pkg::idscp_report::check(
        num_tcm_req + num_other_req == 0, "sba", "requests before the first legal access"
    ));

    // A word write and a read through the TCM port.
    wr(SbCtrl, SbSize32);
    wr(SbAddr, DtcmWord);
    wr(SbData, 32'hCAFE_F00D);
    wait_idle(v);
    void'(idscp_dv_pkg::idscp_report::check(
        v[SbErrLo+:2] == 0, "sba", $sformatf("word write: error %0d", v[SbErrLo+:2])
    ));
    void'(idscp_dv_pkg::idscp_report::check(
        mem.exists(
            DtcmWord[31:3]
        ) && mem[DtcmWord[31:3]][31:0] == 32'hCAFE_F00D,
        "sba",
        "word write: DTCM not written"
    ));
    wr(SbCtrl, SbSize32 | SbReadOnAddr);
    wr(SbAddr, DtcmWord);
    wait_idle(v);
    expect_reg(SbData, 32'hCAFE_F00D, "SB_DATA after the word read");
    void'(idscp_dv_pkg::idscp_report::check(
        num_tcm_req == 2 && num_other_req == 0,
        "sba",
        $sformatf(
            "%0d TCM and %0d other requests, expected 2 and 0", num_tcm_req, num_other_req)
    ));
    idscp_dv_pkg::idscp_report::info("tb_mut_dm", $sformatf("%0d cycles", cycle));
    idscp_dv_pkg::idscp_report::final_verdict();
    $finish;
  end

  initial begin
    wait (cycle >= WatchdogCycles);
    idscp_dv_pkg::idscp_report::fatal("tb_mut_dm", "cycle watchdog expired");
  end

endmodule
