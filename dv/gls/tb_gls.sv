// tb_gls: gate-level bench of the synthesized bring-up netlist (idscp_top_bringup_min) in Icarus
// Verilog, with the ASAP7 cell models and the bench's SRAM macro models; every flop and RAM
// starts unknown (X). Two checks in one run:
// - X check: from XCheckStart clk_core cycles after the reset release to the end of the run,
//   every control output (AXI valids and readies, APB pready and pslverr, the error outputs, the
//   watchdog reset request, the valid bits of the retire records) is 0 or 1 at every falling
//   clk_core edge (and the reset request also at every falling clk_aon edge).
// - CRC32 run: the host loads the control-core firmware and the compute program into the TCMs
//   through the AXI subordinate (INCR bursts), releases the boot (BOOT_CTRL.release), polls the
//   control core's verdict word and reads back the mailbox: both compute harts' CRC32 of
//   "123456789" must equal the bench's own CRC32 (itself checked against the published check
//   value 0xCBF43926), with their done and exit words, tohost and the control-core verdict.
// Handshakes: the bench drives inputs at falling clk_core edges and samples outputs shortly after
// them (outputs are stable from there to the next rising edge); the AXI manager port is not
// used by the program (readies low, no responses) and a request on it fails the run; APB and
// interrupts are tied off. Plus arguments: +cc_hex=<file> +cmp_hex=<file> [+max_cycles=<n>].
// The last line is GLS PASSED or GLS FAILED.
`timescale 1ns / 1ps

module tb_gls;

  // ------------------------------------------------------------------------------ constants
  // Control outputs must be known from this many clk_core cycles after the reset release.
  localparam int unsigned XCheckStart = 32;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned HandshakeTimeout = 20000;
  localparam int unsigned PollInterval = 256;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned MaxBurst = 64;
  // Address map (doc/registers.rst, doc/integration.rst) and the mailbox of the test programs.
  localparam logic [31:0] ItcmBase = 32'h0000_0000;
  localparam logic [31:0] DtcmBase = 32'h0010_0000;
  localparam logic [31:0] TcmBytes = 32'h0000_1000;  // 4 KB ITCM and DTCM in bringup-min
  localparam logic [31:0] BootCtrl = 32'h0022_0000;  // AXI subordinate BOOT_CTRL
  localparam logic [31:0] StatusTcm = 32'h0020_3000;  // status block TCM, [0] init done
  localparam logic [31:0] MboxBase = 32'h0010_0800;
  localparam logic [31:0] MboxBytes = 32'h0000_0100;
  localparam logic [31:0] MboxResult = MboxBase + 32'h00;  // + 4 * hart
  localparam logic [31:0] MboxDone = MboxBase + 32'h20;  // + 4 * hart
  localparam logic [31:0] CcStatus = MboxBase + 32'h40;
  localparam logic [31:0] ToHost = MboxBase + 32'h80;
  localparam logic [31:0] ExitBase = MboxBase + 32'hA0;  // + 4 * hart
  localparam logic [31:0] DoneMagic = 32'hD0E5_D0E5;
  localparam logic [31:0] Crc32Check = 32'hCBF4_3926;  // published CRC32 of "123456789"
  localparam int unsigned NumHarts = 2;  // compute harts 1 and 2
  // AXI response codes and burst type.
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size4 = 3'd2;
  // Port widths of the netlist (the packed structs of idscp_axi_pkg and idscp_pkg).
  localparam int unsigned AxisAxW = 52;  // id 4, addr 32, len 8, size 3, burst 2, prot 3
  localparam int unsigned AxisWW = 37;  // data 32, strb 4, last 1
  localparam int unsigned AxisBW = 6;  // id 4, resp 2
  localparam int unsigned AxisRW = 39;  // id 4, data 32, resp 2, last 1
  localparam int unsigned AximAxW = 75;
  localparam int unsigned AximWW = 74;  // data 64, strb 8, last 1, user 1
  localparam int unsigned AximBW = 12;
  localparam int unsigned AximRW = 78;
  localparam int unsigned RetireW = 244;
  localparam int unsigned RetValid = RetireW - 1;  // retire_t.valid, the top bit
  localparam int unsigned NumIrq = 16;
  // Control outputs checked for unknown values.
  localparam int unsigned NumCtrl = 17;

  // ------------------------------------------------------------------------------ clocks, resets
  logic clk_core = 1'b0;
  logic clk_aon = 1'b0;
  always #1.25 clk_core = ~clk_core;
  initial begin
    #3.717;
    forever #5 clk_aon = ~clk_aon;
  end

  // The resets are high at time 0 and asserted before the first rising clock edge, so that the
  // bench sees the unknown state of the flops before the reset (see pre_reset_x).
  logic rst_core_n = 1'b1;
  logic rst_aon_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned release_cycle = 0;
  logic released = 1'b0;
  always @(posedge clk_core) cycle <= cycle + 1;

  // ------------------------------------------------------------------------------ DUT
  logic               s_aw_valid = 1'b0;
  logic [AxisAxW-1:0] s_aw = '0;
  logic               s_w_valid = 1'b0;
  logic [ AxisWW-1:0] s_w = '0;
  logic               s_b_ready = 1'b0;
  logic               s_ar_valid = 1'b0;
  logic [AxisAxW-1:0] s_ar = '0;
  logic               s_r_ready = 1'b0;
  wire                s_aw_ready;
  wire                s_w_ready;
  wire                s_b_valid;
  wire  [ AxisBW-1:0] s_b;
  wire                s_ar_ready;
  wire                s_r_valid;
  wire  [ AxisRW-1:0] s_r;
  wire                m_aw_valid;
  wire  [AximAxW-1:0] m_aw;
  wire                m_w_valid;
  wire  [ AximWW-1:0] m_w;
  wire                m_b_ready;
  wire                m_ar_valid;
  wire  [AximAxW-1:0] m_ar;
  wire                m_r_ready;
  wire                apb_pready;
  wire  [       31:0] apb_prdata;
  wire                apb_pslverr;
  wire                err_uncorrected;
  wire                err_fatal;
  wire                wdt_reset_req;
  wire  [RetireW-1:0] cc_retire;
  wire  [RetireW-1:0] cmp_retire;

  idscp_top_bringup_min u_dut (
      // Clocks, resets, test
      .clk_core_i       (clk_core),
      .rst_core_ni      (rst_core_n),
      .clk_aon_i        (clk_aon),
      .rst_aon_ni       (rst_aon_n),
      .test_en_i        (1'b0),
      // Straps: boot from the ITCM after BOOT_CTRL.release
      .boot_addr_i      (ItcmBase),
      .boot_hold_i      (1'b1),
      .mbist_strap_i    (1'b0),
      // AXI manager: unused by the program
      .m_aw_valid_o     (m_aw_valid),
      .m_aw_ready_i     (1'b0),
      .m_aw_o           (m_aw),
      .m_w_valid_o      (m_w_valid),
      .m_w_ready_i      (1'b0),
      .m_w_o            (m_w),
      .m_b_valid_i      (1'b0),
      .m_b_ready_o      (m_b_ready),
      .m_b_i            ({AximBW{1'b0}}),
      .m_ar_valid_o     (m_ar_valid),
      .m_ar_ready_i     (1'b0),
      .m_ar_o           (m_ar),
      .m_r_valid_i      (1'b0),
      .m_r_ready_o      (m_r_ready),
      .m_r_i            ({AximRW{1'b0}}),
      // AXI subordinate: the host
      .s_aw_valid_i     (s_aw_valid),
      .s_aw_ready_o     (s_aw_ready),
      .s_aw_i           (s_aw),
      .s_w_valid_i      (s_w_valid),
      .s_w_ready_o      (s_w_ready),
      .s_w_i            (s_w),
      .s_b_valid_o      (s_b_valid),
      .s_b_ready_i      (s_b_ready),
      .s_b_o            (s_b),
      .s_ar_valid_i     (s_ar_valid),
      .s_ar_ready_o     (s_ar_ready),
      .s_ar_i           (s_ar),
      .s_r_valid_o      (s_r_valid),
      .s_r_ready_i      (s_r_ready),
      .s_r_o            (s_r),
      // APB debug port: idle
      .apb_psel_i       (1'b0),
      .apb_penable_i    (1'b0),
      .apb_pwrite_i     (1'b0),
      .apb_paddr_i      (12'h000),
      .apb_pwdata_i     (32'h0000_0000),
      .apb_pstrb_i      (4'h0),
      .apb_pready_o     (apb_pready),
      .apb_prdata_o     (apb_prdata),
      .apb_pslverr_o    (apb_pslverr),
      // Interrupts: none
      .irq_i            ({NumIrq{1'b0}}),
      // Error and reset-request outputs
      .err_uncorrected_o(err_uncorrected),
      .err_fatal_o      (err_fatal),
      .wdt_reset_req_o  (wdt_reset_req),
      // Retire records (not checked here)
      .cc_retire_o      (cc_retire),
      .cmp_retire_o     (cmp_retire)
  );

  // ------------------------------------------------------------------------------ X check
  wire [NumCtrl-1:0] ctrl = {
    cc_retire[RetValid],
    cmp_retire[RetValid],
    m_aw_valid,
    m_w_valid,
    m_b_ready,
    m_ar_valid,
    m_r_ready,
    s_aw_ready,
    s_w_ready,
    s_b_valid,
    s_ar_ready,
    s_r_valid,
    apb_pready,
    apb_pslverr,
    err_uncorrected,
    err_fatal,
    wdt_reset_req
  };

  function automatic string ctrl_name(int unsigned i);
    case (i)
      16: return "cc_retire_o.valid";
      15: return "cmp_retire_o.valid";
      14: return "m_aw_valid_o";
      13: return "m_w_valid_o";
      12: return "m_b_ready_o";
      11: return "m_ar_valid_o";
      10: return "m_r_ready_o";
      9: return "s_aw_ready_o";
      8: return "s_w_ready_o";
      7: return "s_b_valid_o";
      6: return "s_ar_ready_o";
      5: return "s_r_valid_o";
      4: return "apb_pready_o";
      3: return "apb_pslverr_o";
      2: return "err_uncorrected_o";
      1: return "err_fatal_o";
      default: return "wdt_reset_req_o";
    endcase
  endfunction

  logic x_armed = 1'b0;
  int unsigned x_errors = 0;
  longint unsigned x_checks = 0;
  // Per output: last cycle after the reset release at which it was sampled unknown (-1: never).
  longint last_x[NumCtrl];
  initial for (int i = 0; i < NumCtrl; i++) last_x[i] = -1;

  always @(negedge clk_core) begin
    if (released) begin
      for (int i = 0; i < NumCtrl; i++) begin
        if (ctrl[i] !== 1'b0 && ctrl[i] !== 1'b1) begin
          last_x[i] = longint'(cycle - release_cycle);
          if (x_armed) begin
            x_errors++;
            if (x_errors <= 20)
              $display(
                  "ERROR x-check: %s = %b at cycle %0d (%0d after the reset release)",
                  ctrl_name(
                      i
                  ),
                  ctrl[i],
                  cycle,
                  cycle - release_cycle
              );
          end
        end
      end
      if (x_armed) x_checks++;
    end
  end

  always @(negedge clk_aon) begin
    if (x_armed && wdt_reset_req !== 1'b0 && wdt_reset_req !== 1'b1) begin
      x_errors++;
      if (x_errors <= 20)
        $display(
            "ERROR x-check: wdt_reset_req_o = %b at a clk_aon edge, cycle %0d", wdt_reset_req, cycle
        );
    end
  end

  // The program never uses the AXI manager; a request there would wait forever.
  int unsigned axim_errors = 0;
  always @(negedge clk_core) begin
    if (x_armed && (m_aw_valid === 1'b1 || m_ar_valid === 1'b1 || m_w_valid === 1'b1)) begin
      axim_errors++;
      if (axim_errors <= 5)
        $display(
            "ERROR unexpected AXI manager request at cycle %0d (AW %b AR %b W %b)",
            cycle,
            m_aw_valid,
            m_ar_valid,
            m_w_valid
        );
    end
  end

  // ------------------------------------------------------------------------------ retire records
  // Fields of idscp_pkg::retire_t: valid (bit 243), hart, pc, ..., trap (bit 67), cause (bits
  // 66:35), priv, tval, rollback (bit 0).
  localparam int unsigned RetHartLo = 240;
  localparam int unsigned RetPcLo = 208;
  localparam int unsigned RetTrap = 67;
  localparam int unsigned RetCauseLo = 35;
  localparam int unsigned MaxHarts = 8;
  logic trace = 1'b0;
  initial trace = $test$plusargs("trace");
  int unsigned retired[MaxHarts];
  int unsigned traps = 0;
  logic [31:0] last_pc[MaxHarts];
  initial for (int i = 0; i < MaxHarts; i++) retired[i] = 0;

  task automatic retire_sample(input logic [RetireW-1:0] r, input string core);
    int unsigned h;
    if (r[RetValid] !== 1'b1) return;
    h = r[RetHartLo+:3];
    retired[h]++;
    last_pc[h] = r[RetPcLo+:32];
    if (r[RetTrap] === 1'b1) begin
      traps++;
      $display("trap: %s hart %0d pc 0x%08h cause 0x%08h at cycle %0d", core, h, r[RetPcLo+:32],
               r[RetCauseLo+:32], cycle);
    end else if (trace) begin
      $display("retire: %s hart %0d pc 0x%08h at cycle %0d", core, h, r[RetPcLo+:32], cycle);
    end
  endtask

  always @(negedge clk_core) begin
    if (released) begin
      retire_sample(cc_retire, "control core");
      retire_sample(cmp_retire, "compute core");
    end
  end

  // ------------------------------------------------------------------------------ host
  int unsigned errors = 0;
  logic [31:0] wbuf[MaxBurst];
  logic [3:0] next_id = 4'h0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %s (cycle %0d)", msg, cycle);
  endtask

  // After a falling edge: the value the next rising edge samples (inputs driven, state stable).
  task automatic settle();
    #0.1;
  endtask

  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk_core);
  endtask

  // Write burst of n words wbuf[0..n-1] from addr (INCR, 4-byte beats); returns the B response.
  task automatic write_burst(input logic [31:0] addr, input int unsigned n,
                             output logic [1:0] resp);
    int unsigned waited;
    logic hs;
    logic [3:0] id;
    id = next_id;
    next_id = next_id + 4'h1;
    @(negedge clk_core);
    s_aw = {id, addr, 8'(n - 1), Size4, BurstIncr, 3'b000};
    s_aw_valid = 1'b1;
    waited = 0;
    do begin
      settle();
      hs = (s_aw_ready === 1'b1);
      @(negedge clk_core);
      if (++waited > HandshakeTimeout) begin
        fail($sformatf("no AWREADY for the write at 0x%08h", addr));
        hs = 1'b1;
      end
    end while (!hs);
    s_aw_valid = 1'b0;
    for (int unsigned i = 0; i < n; i++) begin
      s_w = {wbuf[i], 4'hF, (i == n - 1)};
      s_w_valid = 1'b1;
      waited = 0;
      do begin
        settle();
        hs = (s_w_ready === 1'b1);
        @(negedge clk_core);
        if (++waited > HandshakeTimeout) begin
          fail($sformatf("no WREADY for beat %0d of the write at 0x%08h", i, addr));
          hs = 1'b1;
        end
      end while (!hs);
    end
    s_w_valid = 1'b0;
    s_b_ready = 1'b1;
    waited = 0;
    resp = 2'bxx;
    do begin
      settle();
      hs = (s_b_valid === 1'b1);
      if (hs) begin
        resp = s_b[1:0];
        if (s_b[5:2] !== id) fail($sformatf("B id %h, expected %h", s_b[5:2], id));
      end
      @(negedge clk_core);
      if (++waited > HandshakeTimeout) begin
        fail($sformatf("no B response for the write at 0x%08h", addr));
        hs = 1'b1;
      end
    end while (!hs);
    s_b_ready = 1'b0;
  endtask

  task automatic read32(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited;
    logic hs;
    logic [3:0] id;
    id = next_id;
    next_id = next_id + 4'h1;
    @(negedge clk_core);
    s_ar = {id, addr, 8'd0, Size4, BurstIncr, 3'b000};
    s_ar_valid = 1'b1;
    waited = 0;
    do begin
      settle();
      hs = (s_ar_ready === 1'b1);
      @(negedge clk_core);
      if (++waited > HandshakeTimeout) begin
        fail($sformatf("no ARREADY for the read at 0x%08h", addr));
        hs = 1'b1;
      end
    end while (!hs);
    s_ar_valid = 1'b0;
    s_r_ready = 1'b1;
    waited = 0;
    data = 'x;
    resp = 2'bxx;
    do begin
      settle();
      hs = (s_r_valid === 1'b1);
      if (hs) begin
        data = s_r[34:3];
        resp = s_r[2:1];
        if (s_r[38:35] !== id) fail($sformatf("R id %h, expected %h", s_r[38:35], id));
        if (s_r[0] !== 1'b1) fail($sformatf("RLAST not set on the read at 0x%08h", addr));
      end
      @(negedge clk_core);
      if (++waited > HandshakeTimeout) begin
        fail($sformatf("no R beat for the read at 0x%08h", addr));
        hs = 1'b1;
      end
    end while (!hs);
    s_r_ready = 1'b0;
  endtask

  task automatic write32(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    wbuf[0] = data;
    write_burst(addr, 1, resp);
    if (resp !== RespOkay) fail($sformatf("write of 0x%08h answered %b", addr, resp));
  endtask

  task automatic expect32(input logic [31:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] v;
    logic [ 1:0] resp;
    read32(addr, v, resp);
    if (resp !== RespOkay || v !== exp)
      fail($sformatf("%s: 0x%08h (response %b), expected 0x%08h", what, v, resp, exp));
    else $display("check %s: 0x%08h", what, v);
  endtask

  // ------------------------------------------------------------------------------ images
  // Byte images of the two programs (objcopy Verilog hex, byte addresses), unknown where the
  // image holds no byte.
  localparam logic [31:0] ImgTop = DtcmBase + TcmBytes;
  logic [7:0] img_cc [ImgTop];
  logic [7:0] img_cmp[ImgTop];

  function automatic logic [7:0] img_byte(input logic [31:0] a);
    if (img_cc[a] !== 8'hxx) return img_cc[a];
    if (img_cmp[a] !== 8'hxx) return img_cmp[a];
    return 8'hxx;
  endfunction

  // A word is loaded when an image holds one of its bytes or it lies in the mailbox page (which
  // the host clears); absent bytes of a loaded word are 0.
  function automatic logic word_loaded(input logic [31:0] a);
    if (a >= MboxBase && a < MboxBase + MboxBytes) return 1'b1;
    for (int b = 0; b < 4; b++) if (img_byte(a + b) !== 8'hxx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] word_value(input logic [31:0] a);
    logic [31:0] v;
    for (int b = 0; b < 4; b++) begin
      v[8*b+:8] = (img_byte(a + b) === 8'hxx) ? 8'h00 : img_byte(a + b);
    end
    return v;
  endfunction

  int unsigned loaded_words = 0;

  // Loads the words of [lo, lo + TcmBytes) that word_loaded selects, in INCR bursts of up to
  // MaxBurst beats (the window is one 4 KB page).
  task automatic load_window(input logic [31:0] lo);
    logic [31:0] a;
    logic [31:0] start;
    logic [1:0] resp;
    int unsigned n;
    a = lo;
    while (a < lo + TcmBytes) begin
      if (!word_loaded(a)) begin
        a += 4;
      end else begin
        start = a;
        n = 0;
        while (a < lo + TcmBytes && n < MaxBurst && word_loaded(
            a
        )) begin
          wbuf[n] = word_value(a);
          n++;
          a += 4;
        end
        write_burst(start, n, resp);
        loaded_words += n;
        if (resp !== RespOkay) fail($sformatf("image load at 0x%08h answered %b", start, resp));
      end
    end
  endtask

  task automatic load_images();
    string cc_hex;
    string cmp_hex;
    int unsigned overlap;
    if (!$value$plusargs("cc_hex=%s", cc_hex) || !$value$plusargs("cmp_hex=%s", cmp_hex)) begin
      fail("+cc_hex and +cmp_hex are required");
      finish_run();
    end
    $readmemh(cc_hex, img_cc);
    $readmemh(cmp_hex, img_cmp);
    overlap = 0;
    for (logic [31:0] a = ItcmBase; a < ItcmBase + TcmBytes; a++)
      if (img_cc[a] !== 8'hxx && img_cmp[a] !== 8'hxx) overlap++;
    for (logic [31:0] a = DtcmBase; a < DtcmBase + TcmBytes; a++)
      if (img_cc[a] !== 8'hxx && img_cmp[a] !== 8'hxx) overlap++;
    if (overlap != 0) fail($sformatf("the two images overlap in %0d bytes", overlap));
    if (img_cc[ItcmBase] === 8'hxx) fail($sformatf("%s holds no code at the boot address", cc_hex));
    if (img_cmp[32'hC00] === 8'hxx) fail($sformatf("%s holds no code at 0xC00", cmp_hex));
    if (errors != 0) finish_run();
  endtask

  // ------------------------------------------------------------------------------ reference
  // Bitwise CRC32 (IEEE 802.3, reflected polynomial 0xEDB88320) of "123456789".
  function automatic logic [31:0] crc32_check_string();
    logic [31:0] crc;
    string s;
    s   = "123456789";
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < s.len(); i++) begin
      crc ^= {24'h0, s[i]};
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (32'hEDB8_8320 & {32{crc[0]}});
    end
    return ~crc;
  endfunction

  // ------------------------------------------------------------------------------ test
  longint unsigned max_cycles = 8000;
  int unsigned pre_reset_x;
  logic [31:0] crc_expected;

  task automatic finish_run();
    int unsigned never_known;
    $display("x-check: armed from cycle %0d after the reset release, %0d samples, %0d unknown",
             XCheckStart, x_checks, x_errors);
    never_known = 0;
    for (int i = NumCtrl - 1; i >= 0; i--) begin
      if (last_x[i] < 0) $display("x-check: %s known from the reset release", ctrl_name(i));
      else
        $display(
            "x-check: %s last unknown %0d cycles after the reset release", ctrl_name(i), last_x[i]
        );
    end
    if (!x_armed) fail("the run ended before the X check was armed");
    for (int unsigned h = 0; h <= NumHarts; h++) begin
      $display("retired: hart %0d %0d records, last pc 0x%08h", h, retired[h], last_pc[h]);
    end
    if (traps != 0) fail($sformatf("%0d traps taken (the programs take none)", traps));
    $display("cycles %0d (from the reset release %0d)", cycle, cycle - release_cycle);
    if (errors == 0 && x_errors == 0 && axim_errors == 0) $display("GLS PASSED");
    else
      $display(
          "GLS FAILED (%0d errors, %0d unknown outputs, %0d AXI manager requests)",
          errors,
          x_errors,
          axim_errors
      );
    $finish(0);
  endtask

  // Cycle watchdog.
  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog: not finished after %0d cycles", max_cycles));
    finish_run();
  end

  // Progress, for reading the simulation speed.
  always @(posedge clk_core) begin
    if (cycle % 1000 == 0) begin
      $display("progress: cycle %0d", cycle);
      $fflush();
    end
  end

  initial begin
    logic [31:0] v;
    logic [1:0] resp;
    longint unsigned boot_cycle;
    crc_expected = crc32_check_string();
    if (crc_expected !== Crc32Check)
      fail($sformatf("bench CRC32 0x%08h is not the check value 0x%08h", crc_expected, Crc32Check));
    load_images();
    // Before the reset: the flops start unknown, so some control outputs are unknown too (a run
    // in which none is would not start from X).
    #0.5;
    pre_reset_x = 0;
    for (int i = 0; i < NumCtrl; i++) if (ctrl[i] !== 1'b0 && ctrl[i] !== 1'b1) pre_reset_x++;
    $display("x-check: %0d of %0d control outputs unknown before the reset", pre_reset_x, NumCtrl);
    if (pre_reset_x == 0)
      fail("no control output unknown before the reset: the run does not start from X");
    rst_aon_n  = 1'b0;
    rst_core_n = 1'b0;
    // Reset: both resets low for ResetCycles clk_core cycles (several clk_aon cycles), released
    // at a falling clk_core edge.
    idle(ResetCycles);
    rst_aon_n = 1'b1;
    rst_core_n = 1'b1;
    release_cycle = cycle;
    released = 1'b1;
    $display("reset release at cycle %0d", cycle);
    fork
      begin
        idle(XCheckStart);
        x_armed = 1'b1;
      end
    join_none
    idle(XCheckStart);
    // TCM initialisation done (status block TCM[0]).
    do begin
      read32(StatusTcm, v, resp);
      if (resp !== RespOkay) fail($sformatf("status TCM read answered %b", resp));
      if (v[0] !== 1'b1) idle(PollInterval);
    end while (v[0] !== 1'b1 && errors == 0);
    $display("TCM initialisation done at cycle %0d", cycle);
    load_window(ItcmBase);
    load_window(DtcmBase);
    $display("images loaded: %0d words, cycle %0d", loaded_words, cycle);
    write32(BootCtrl, 32'h1);
    boot_cycle = cycle;
    $display("boot release at cycle %0d", boot_cycle);
    // The control core writes its verdict when every started hart is done; hart 1 writes tohost
    // after the exit words of both harts.
    do begin
      idle(PollInterval);
      read32(CcStatus, v, resp);
      if (v !== 32'h0 && resp === RespOkay) read32(ToHost, v, resp);
    end while (v === 32'h0 && resp === RespOkay);
    $display("control-core verdict seen at cycle %0d (%0d cycles after the boot release)", cycle,
             cycle - boot_cycle);
    expect32(CcStatus, 32'h1, "control-core verdict");
    for (int unsigned h = 1; h <= NumHarts; h++) begin
      expect32(MboxResult + 4 * h, crc_expected, $sformatf("hart %0d CRC32", h));
      expect32(MboxDone + 4 * h, DoneMagic, $sformatf("hart %0d done word", h));
      expect32(ExitBase + 4 * h, 32'h1, $sformatf("hart %0d exit word", h));
    end
    expect32(ToHost, 32'h1, "tohost");
    idle(DrainCycles);
    finish_run();
  end

endmodule
