// idscp_cc_regfile: RV32E register file of the control core, x1..x15 as triplicated registers.
// Function: fifteen 32-bit idscp_tmr_reg instances gen_rf[i].u_rf_q (i = 1..15); x0 reads zero
// and ignores writes. Two read ports for decode and one for the debug access port, one write
// port (writeback or debug write). Reads return the voted value of the current cycle; a write
// is visible from the next cycle (decode bypasses same-cycle writebacks itself).
// Latency: combinational read, write at the clock edge; no handshake.
`include "idscp_assert.svh"

module idscp_cc_regfile #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Decode read ports
    input  idscp_cc_pkg::reg_idx_t raddr_a_i,
    output idscp_pkg::word_t       rdata_a_o,
    input  idscp_cc_pkg::reg_idx_t raddr_b_i,
    output idscp_pkg::word_t       rdata_b_o,
    // Debug read port
    input  idscp_cc_pkg::reg_idx_t raddr_d_i,
    output idscp_pkg::word_t       rdata_d_o,
    // Write port
    input  logic                   we_i,
    input  idscp_cc_pkg::reg_idx_t waddr_i,
    input  idscp_pkg::word_t       wdata_i,
    // Voter disagreement
    output logic                   tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_regfile: illegal Cfg")

  word_t [NumRegs-1:0] rf_q;
  logic  [NumRegs-1:0] rf_en;
  logic  [NumRegs-1:0] err;

  assign rf_q[0]  = '0;
  assign rf_en[0] = 1'b0;
  assign err[0]   = 1'b0;

  for (genvar i = 1; i < NumRegs; i++) begin : gen_rf
    assign rf_en[i] = we_i && (waddr_i == reg_idx_t'(i));
    idscp_tmr_reg #(
        .Width(XLen)
    ) u_rf_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (rf_en[i]),
        .d_i   (wdata_i),
        .q_o   (rf_q[i]),
        .err_o (err[i])
    );
  end

  assign rdata_a_o = rf_q[raddr_a_i];
  assign rdata_b_o = rf_q[raddr_b_i];
  assign rdata_d_o = rf_q[raddr_d_i];
  assign tmr_err_o = |err;

  `IDSCP_ASSERT_ONEHOT0(WriteOneHot, rf_en, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(WriteDataKnown, we_i ? wdata_i : '0, clk_i, rst_ni)

endmodule
