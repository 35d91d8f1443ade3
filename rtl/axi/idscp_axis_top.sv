// idscp_axis_top: AXI4 subordinate (32-bit data, 32-bit address) of the complex.
// The SoC reaches the TCMs (boot loading) and the register segments through it. Reads and writes
// run in two independent engines (idscp_axis_rd, idscp_axis_wr), each with its own TCM and
// register-bus requester port, so that they proceed concurrently. Every beat of an INCR, WRAP or
// FIXED burst (sizes 1, 2, 4 bytes, any strobes, unaligned start) becomes one access; a burst
// decodes once to the TCM, the register bus, the own block (BOOT_CTRL) or a decode error.
// Responses: SLVERR for an error or poison from the TCM, an error from the register bus, or an
// unassigned own-block offset; DECERR outside the reachable regions.
// BOOT_CTRL: bit 0 boot release (set by a write of 1, cleared by reset), bit 1 boot-hold strap.
// Error events (err_o, ERR_SRC_AXIS): the first SLVERR beat of each burst, with its address;
// one pending event per engine, taken alternately; a further event of an engine whose pending
// one waits is dropped and flagged in the waiting one (syndrome[8]). DECERR is not logged.
// Latency: AR/AW accepted at t, first access request at t+2; one beat per cycle on TCM bursts;
// event at t+2 after the SLVERR beat's response (later when the other engine's event waits).
// Handshakes: AXI4 valid/ready on all channels; TCM and register-bus requests valid/ready,
// their responses valid-only (buffer space is reserved before a request issues). AWREADY,
// WREADY and ARREADY are low until the first edge after the reset is released (port gate), and
// the valids reach the register slices only then, so no beat is taken while a slice is in reset.
`include "idscp_assert.svh"

module idscp_axis_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 subordinate port
    input  logic                    s_aw_valid_i,
    output logic                    s_aw_ready_o,
    input  idscp_axi_pkg::axis_ax_t s_aw_i,
    input  logic                    s_w_valid_i,
    output logic                    s_w_ready_o,
    input  idscp_axi_pkg::axis_w_t  s_w_i,
    output logic                    s_b_valid_o,
    input  logic                    s_b_ready_i,
    output idscp_axi_pkg::axis_b_t  s_b_o,
    input  logic                    s_ar_valid_i,
    output logic                    s_ar_ready_o,
    input  idscp_axi_pkg::axis_ax_t s_ar_i,
    output logic                    s_r_valid_o,
    input  logic                    s_r_ready_i,
    output idscp_axi_pkg::axis_r_t  s_r_o,

    // TCM requester, write channel
    output logic                tcmw_req_valid_o,
    input  logic                tcmw_req_ready_i,
    output idscp_pkg::tcm_req_t tcmw_req_o,
    input  logic                tcmw_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t tcmw_rsp_i,
    // TCM requester, read channel
    output logic                tcmr_req_valid_o,
    input  logic                tcmr_req_ready_i,
    output idscp_pkg::tcm_req_t tcmr_req_o,
    input  logic                tcmr_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t tcmr_rsp_i,

    // Register-bus requester, write channel
    output logic               rbw_req_valid_o,
    input  logic               rbw_req_ready_i,
    output idscp_pkg::rb_req_t rbw_req_o,
    input  logic               rbw_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t rbw_rsp_i,
    // Register-bus requester, read channel
    output logic               rbr_req_valid_o,
    input  logic               rbr_req_ready_i,
    output idscp_pkg::rb_req_t rbr_req_o,
    input  logic               rbr_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t rbr_rsp_i,

    // Boot control
    input  logic boot_hold_i,    // strap, read back in BOOT_CTRL[1]
    output logic boot_release_o, // BOOT_CTRL[0]

    // Error events: denied and poisoned accesses (ERR_SRC_AXIS)
    output idscp_pkg::err_event_t err_o
);

  import idscp_pkg::*;
  import idscp_axis_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  localparam int unsigned BootReleaseBit = 0;
  localparam int unsigned BootHoldBit = 1;

  logic       boot_set;
  logic       boot_release_q;
  logic       port_open_q;  // the AXI request channels take beats
  logic       aw_valid;
  logic       aw_ready;
  logic       w_valid;
  logic       w_ready;
  logic       ar_valid;
  logic       ar_ready;
  word_t      own_rdata;
  err_event_t wr_ev;
  err_event_t rd_ev;

  // Port gate: set at the first edge after the reset is released, when the register slices of
  // both engines have left reset. Before it no ready is high and no valid enters a slice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  assign aw_valid     = s_aw_valid_i && port_open_q;
  assign w_valid      = s_w_valid_i && port_open_q;
  assign ar_valid     = s_ar_valid_i && port_open_q;
  assign s_aw_ready_o = aw_ready && port_open_q;
  assign s_w_ready_o  = w_ready && port_open_q;
  assign s_ar_ready_o = ar_ready && port_open_q;

  idscp_axis_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_aw_valid_i   (aw_valid),
      .s_aw_ready_o   (aw_ready),
      .s_aw_i         (s_aw_i),
      .s_w_valid_i    (w_valid),
      .s_w_ready_o    (w_ready),
      .s_w_i          (s_w_i),
      .s_b_valid_o    (s_b_valid_o),
      .s_b_ready_i    (s_b_ready_i),
      .s_b_o          (s_b_o),
      .tcm_req_valid_o(tcmw_req_valid_o),
      .tcm_req_ready_i(tcmw_req_ready_i),
      .tcm_req_o      (tcmw_req_o),
      .tcm_rsp_valid_i(tcmw_rsp_valid_i),
      .tcm_rsp_i      (tcmw_rsp_i),
      .rb_req_valid_o (rbw_req_valid_o),
      .rb_req_ready_i (rbw_req_ready_i),
      .rb_req_o       (rbw_req_o),
      .rb_rsp_valid_i (rbw_rsp_valid_i),
      .rb_rsp_i       (rbw_rsp_i),
      .boot_set_o     (boot_set),
      .ev_o           (wr_ev)
  );

  idscp_axis_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_ar_valid_i   (ar_valid),
      .s_ar_ready_o   (ar_ready),
      .s_ar_i         (s_ar_i),
      .s_r_valid_o    (s_r_valid_o),
      .s_r_ready_i    (s_r_ready_i),
      .s_r_o          (s_r_o),
      .tcm_req_valid_o(tcmr_req_valid_o),
      .tcm_req_ready_i(tcmr_req_ready_i),
      .tcm_req_o      (tcmr_req_o),
      .tcm_rsp_valid_i(tcmr_rsp_valid_i),
      .tcm_rsp_i      (tcmr_rsp_i),
      .rb_req_valid_o (rbr_req_valid_o),
      .rb_req_ready_i (rbr_req_ready_i),
      .rb_req_o       (rbr_req_o),
      .rb_rsp_valid_i (rbr_rsp_valid_i),
      .rb_rsp_i       (rbr_rsp_i),
      .own_rdata_i    (own_rdata),
      .ev_o           (rd_ev)
  );

  // BOOT_CTRL: the release bit is set only; reset clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_release_q <= 1'b0;
    end else if (boot_set) begin
      boot_release_q <= 1'b1;
    end
  end

  always_comb begin
    own_rdata = '0;
    own_rdata[BootReleaseBit] = boot_release_q;
    own_rdata[BootHoldBit] = boot_hold_i;
  end

  assign boot_release_o = boot_release_q;

  // ---------------------------------------------------------------------------------------------
  // Error events: one pending register per engine, one event per cycle to err_o
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EvWr = 0;
  localparam int unsigned EvRd = 1;
  localparam int unsigned NumEv = 2;

  err_event_t [NumEv-1:0] ev_in;
  err_event_t [NumEv-1:0] ev_pend_q;
  logic       [NumEv-1:0] ev_lost_q;  // an event of the engine was dropped while one waits
  logic       [NumEv-1:0] ev_take;
  logic                   ev_prio_q;  // engine preferred when both events wait
  err_event_t             err_q;
  err_event_t             err_d;

  assign ev_in[EvWr] = wr_ev;
  assign ev_in[EvRd] = rd_ev;

  always_comb begin
    ev_take = '0;
    if (ev_pend_q[EvWr].valid && ev_pend_q[EvRd].valid) begin
      ev_take[ev_prio_q] = 1'b1;
    end else begin
      ev_take[EvWr] = ev_pend_q[EvWr].valid;
      ev_take[EvRd] = ev_pend_q[EvRd].valid;
    end
  end

  always_comb begin
    err_d = '0;
    for (int unsigned e = 0; e < NumEv; e++) begin
      if (ev_take[e]) begin
        err_d = ev_pend_q[e];
        err_d.syndrome[AxisSynLost] = ev_lost_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_pend_q <= '0;
      ev_lost_q <= '0;
      ev_prio_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_q <= err_d;
      if (ev_take != '0) begin
        ev_prio_q <= ev_take[EvWr];  // the other engine goes first next time
      end
      for (int unsigned e = 0; e < NumEv; e++) begin
        if (ev_in[e].valid && (!ev_pend_q[e].valid || ev_take[e])) begin
          ev_pend_q[e] <= ev_in[e];
        end else if (ev_take[e]) begin
          ev_pend_q[e].valid <= 1'b0;
        end
        // Events are dropped only while one waits; the flag goes out with the waiting one.
        if (ev_take[e]) begin
          ev_lost_q[e] <= 1'b0;
        end else if (ev_in[e].valid && ev_pend_q[e].valid) begin
          ev_lost_q[e] <= 1'b1;
        end
      end
    end
  end

  assign err_o = err_q;

  `IDSCP_ASSERT_KNOWN(a_boot_release_known, boot_release_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_valid_known, err_o.valid, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_ev_take_onehot, ev_take, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_err_src, err_o.valid, err_o.src == ERR_SRC_AXIS, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_boot_sticky, $past(boot_release_q), boot_release_q, clk_i, rst_ni)
  // No ready before the port gate opens; checked in reset as well.
  `IDSCP_ASSERT(a_aw_ready_gated, !port_open_q |-> !s_aw_ready_o, clk_i, 1'b1)
  `IDSCP_ASSERT(a_w_ready_gated, !port_open_q |-> !s_w_ready_o, clk_i, 1'b1)
  `IDSCP_ASSERT(a_ar_ready_gated, !port_open_q |-> !s_ar_ready_o, clk_i, 1'b1)
  // No response before the gate opens: nothing can have been accepted.
  `IDSCP_ASSERT(a_b_gated, !port_open_q |-> !s_b_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_r_gated, !port_open_q |-> !s_r_valid_o, clk_i, rst_ni)

endmodule
