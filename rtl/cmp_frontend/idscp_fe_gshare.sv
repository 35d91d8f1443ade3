// idscp_fe_gshare: gshare direction predictor of the compute front end.
// Function: Cfg.gshare_entries two-bit saturating counters in flops, shared by all harts. The
// read (F1) is combinational from the index; taken_o is counter bit 1. The update writes one
// counter per cycle (increment when taken, decrement otherwise, saturating); a read of the
// counter being updated in the same cycle returns the old value. Counters reset to weakly
// not-taken (2'b01).
`include "idscp_assert.svh"

module idscp_fe_gshare #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned IdxW = $clog2(Cfg.gshare_entries)
) (
    // Clock and reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Read (F1)
    input  logic [IdxW-1:0] rd_idx_i,
    output logic            rd_taken_o,
    // Update
    input  logic            upd_valid_i,
    input  logic [IdxW-1:0] upd_idx_i,
    input  logic            upd_taken_i
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_fe_gshare: illegal Cfg")

  localparam int unsigned Entries = Cfg.gshare_entries;
  localparam logic [1:0] CtrReset = 2'b01;
  localparam logic [1:0] CtrMax = 2'b11;
  localparam logic [1:0] CtrMin = 2'b00;

  logic [1:0] ctr_q[Entries];
  logic [1:0] upd_old;
  logic [1:0] upd_new;

  assign rd_taken_o = ctr_q[rd_idx_i][1];

  assign upd_old = ctr_q[upd_idx_i];

  always_comb begin
    upd_new = upd_old;
    if (upd_taken_i && (upd_old != CtrMax)) begin
      upd_new = upd_old + 2'd1;
    end else if (!upd_taken_i && (upd_old != CtrMin)) begin
      upd_new = upd_old - 2'd1;
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_ctr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_q[i] <= CtrReset;
      end else if (upd_valid_i && (upd_idx_i == IdxW'(i))) begin
        ctr_q[i] <= upd_new;
      end
    end
  end

  `IDSCP_ASSERT_KNOWN(RdKnown, rd_taken_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(UpdKnown, upd_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(UpdIdxKnown, upd_valid_i, !$isunknown({upd_idx_i, upd_taken_i}), clk_i,
                      rst_ni)

endmodule
