// idscp_axis_top: AXI4 subordinate (32-bit data, 32-bit address) of the complex.
// The SoC reaches the TCMs (boot loading) and the register segments through it. Reads and writes
// run in two independent engines (idscp_axis_rd, idscp_axis_wr), each with its own TCM and
// register-bus requester port, so that they proceed concurrently. Every beat of an INCR, WRAP or
// FIXED burst (sizes 1, 2, 4 bytes, any strobes, unaligned start) becomes one access; a burst
// decodes once to the TCM, the register bus, the own block (BOOT_CTRL) or a decode error.
// Responses: SLVERR for an error or poison from the TCM, an error from the register bus, or an
// unassigned own-block offset; DECERR outside the reachable regions.
// BOOT_CTRL: bit 0 boot release (set by a write of 1, cleared by reset), bit 1 boot-hold strap.
// Latency: AR/AW accepted at t, first access request at t+2; one beat per cycle on TCM bursts.
// Handshakes: AXI4 valid/ready on all channels; TCM and register-bus requests valid/ready,
// their responses valid-only (buffer space is reserved before a request issues).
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
    output logic boot_release_o  // BOOT_CTRL[0]
);

  import idscp_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  localparam int unsigned BootReleaseBit = 0;
  localparam int unsigned BootHoldBit = 1;

  logic  boot_set;
  logic  boot_release_q;
  word_t own_rdata;

  idscp_axis_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_aw_valid_i   (s_aw_valid_i),
      .s_aw_ready_o   (s_aw_ready_o),
      .s_aw_i         (s_aw_i),
      .s_w_valid_i    (s_w_valid_i),
      .s_w_ready_o    (s_w_ready_o),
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
      .boot_set_o     (boot_set)
  );

  idscp_axis_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_ar_valid_i   (s_ar_valid_i),
      .s_ar_ready_o   (s_ar_ready_o),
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
      .own_rdata_i    (own_rdata)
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

  `IDSCP_ASSERT_KNOWN(a_boot_release_known, boot_release_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_boot_sticky, $past(boot_release_q), boot_release_q, clk_i, rst_ni)

endmodule
