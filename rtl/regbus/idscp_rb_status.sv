// idscp_rb_status: status and control register block (shared segment, BLK_STATUS).
// TCM (RO): [0] TCM initialisation done. IC_CTRL: [0] I-cache enable (reset 1), [1] invalidate
// all (command: a write of 1 pulses ic_invalidate_o, reads 0), [2] check walk (command: a write
// of 1 pulses ic_check_o, reads 0), [3] check walk busy (RO: ic_check_busy_i). DC_CTRL: [0]
// D-cache enable and [1] prefetch enable (reset 1 each), [2] invalidate all (command, pulses
// dc_invalidate_o, reads 0). VOTER (RO): the control core's voter disagreement count. All
// fields sit in byte 0 and are written only with strobe 0; a compute-hart write is ignored (the
// block is read-only for it); writes to read-only registers are ignored; any other offset answers
// with error.
// Every flop is a triplicated register (idscp_tmr_reg). voter_err_o reports, one cycle later, the
// disagreements of this block's registers and those of the fabric's private segment.
// Latency: ready is constantly high; the response and the command pulses come from flops in the
// cycle after acceptance; an enable write shows on its output in the cycle after acceptance.
// Handshakes: valid/ready request, valid-only response (one per accepted request, in order).
`include "idscp_assert.svh"

module idscp_rb_status #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus: status block (shared segment)
    input  logic               rb_req_valid_i,
    output logic               rb_req_ready_o,
    input  idscp_pkg::rb_req_t rb_req_i,
    output logic               rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t rb_rsp_o,

    // Status inputs
    input logic        tcm_init_done_i,
    input logic [31:0] voter_count_i,

    // Cache controls (invalidate: one-cycle command pulses)
    output logic ic_enable_o,
    output logic ic_invalidate_o,
    output logic ic_check_o,
    input logic ic_check_busy_i,
    output logic dc_enable_o,
    output logic prefetch_enable_o,
    output logic dc_invalidate_o,
    // Voter disagreement of the fabric's private segment in this cycle
    input logic fabric_voter_flag_i,
    // Voter disagreements of the status block and the private segment as corrected error
    // events (ERR_SRC_RB_VOTER), from a flop
    output idscp_pkg::err_event_t voter_err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  // Field positions.
  localparam int unsigned TcmInitDoneBit = 0;
  localparam int unsigned IcEnableBit = 0;
  localparam int unsigned IcInvalidateBit = 1;
  localparam int unsigned IcCheckBit = 2;
  localparam int unsigned IcCheckBusyBit = 3;
  localparam int unsigned DcEnableBit = 0;
  localparam int unsigned DcPrefetchBit = 1;
  localparam int unsigned DcInvalidateBit = 2;
  localparam int unsigned FieldByte = 0;  // every writable field is in byte 0
  localparam int unsigned OffW = RegBlockBits - 2;

  // Reset values.
  localparam logic IcEnableReset = 1'b1;
  localparam logic DcEnableReset = 1'b1;
  localparam logic PrefetchReset = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic [OffW-1:0] offset;  // word offset inside the block
  logic            sel_tcm;
  logic            sel_ic;
  logic            sel_dc;
  logic            sel_voter;
  logic            wr_en;  // write that may change a field

  assign offset = rb_req_i.addr[RegBlockBits-1:2];
  assign sel_tcm = (offset == STATUS_TCM[RegBlockBits-1:2]);
  assign sel_ic = (offset == STATUS_IC_CTRL[RegBlockBits-1:2]);
  assign sel_dc = (offset == STATUS_DC_CTRL[RegBlockBits-1:2]);
  assign sel_voter = (offset == STATUS_VOTER[RegBlockBits-1:2]);
  assign rb_req_ready_o = 1'b1;
  assign wr_en = rb_req_valid_i && rb_req_i.write && rb_req_i.strb[FieldByte] &&
      (rb_req_i.master != RB_MST_CMP);

  // ---------------------------------------------------------------------------------------------
  // Control registers and command pulses
  // ---------------------------------------------------------------------------------------------
  logic ic_enable_q;
  logic dc_enable_q;
  logic prefetch_q;
  logic ic_inv_q;
  logic ic_chk_q;
  logic dc_inv_q;
  logic ic_wr;  // accepted write of IC_CTRL that changes fields
  logic dc_wr;  // accepted write of DC_CTRL that changes fields

  // Voter flags, one per register instance.
  typedef enum int unsigned {
    ErrIcEnable = 0,
    ErrDcEnable = 1,
    ErrPrefetch = 2,
    ErrIcInv    = 3,
    ErrIcChk    = 4,
    ErrDcInv    = 5,
    ErrRspValid = 6,
    ErrRsp      = 7,
    NumErr      = 8
  } err_idx_e;

  logic [NumErr-1:0] err_reg;

  assign ic_wr = wr_en && sel_ic;
  assign dc_wr = wr_en && sel_dc;

  // Enables: control registers, loaded by a write of their register.
  idscp_tmr_reg #(
      .Width(1),
      .ResetValue(IcEnableReset)
  ) u_ic_enable_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (ic_wr),
      .d_i   (rb_req_i.wdata[IcEnableBit]),
      .q_o   (ic_enable_q),
      .err_o (err_reg[ErrIcEnable])
  );

  idscp_tmr_reg #(
      .Width(1),
      .ResetValue(DcEnableReset)
  ) u_dc_enable_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (dc_wr),
      .d_i   (rb_req_i.wdata[DcEnableBit]),
      .q_o   (dc_enable_q),
      .err_o (err_reg[ErrDcEnable])
  );

  idscp_tmr_reg #(
      .Width(1),
      .ResetValue(PrefetchReset)
  ) u_prefetch_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (dc_wr),
      .d_i   (rb_req_i.wdata[DcPrefetchBit]),
      .q_o   (prefetch_q),
      .err_o (err_reg[ErrPrefetch])
  );

  // Command pulses: high for the one cycle after the write that sets the command bit.
  idscp_tmr_reg #(
      .Width(1)
  ) u_ic_inv_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ic_wr && rb_req_i.wdata[IcInvalidateBit]),
      .q_o   (ic_inv_q),
      .err_o (err_reg[ErrIcInv])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_ic_chk_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ic_wr && rb_req_i.wdata[IcCheckBit]),
      .q_o   (ic_chk_q),
      .err_o (err_reg[ErrIcChk])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_dc_inv_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (dc_wr && rb_req_i.wdata[DcInvalidateBit]),
      .q_o   (dc_inv_q),
      .err_o (err_reg[ErrDcInv])
  );

  assign ic_enable_o = ic_enable_q;
  assign dc_enable_o = dc_enable_q;
  assign prefetch_enable_o = prefetch_q;
  assign ic_invalidate_o = ic_inv_q;
  assign ic_check_o = ic_chk_q;
  assign dc_invalidate_o = dc_inv_q;

  // ---------------------------------------------------------------------------------------------
  // Response: read data and error registered for the next cycle
  // ---------------------------------------------------------------------------------------------
  logic    rsp_valid_q;
  rb_rsp_t rsp_q;
  rb_rsp_t rsp_d;

  always_comb begin
    rsp_d = '{rdata: '0, error: 1'b0};
    if (sel_tcm) begin
      rsp_d.rdata[TcmInitDoneBit] = tcm_init_done_i;
    end else if (sel_ic) begin
      rsp_d.rdata[IcEnableBit]    = ic_enable_q;
      rsp_d.rdata[IcCheckBusyBit] = ic_check_busy_i;
    end else if (sel_dc) begin
      rsp_d.rdata[DcEnableBit]   = dc_enable_q;
      rsp_d.rdata[DcPrefetchBit] = prefetch_q;
    end else if (sel_voter) begin
      rsp_d.rdata = voter_count_i;
    end else begin
      rsp_d.error = 1'b1;
    end
    if (rb_req_i.write) begin
      rsp_d.rdata = '0;
    end
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rb_req_valid_i),
      .q_o   (rsp_valid_q),
      .err_o (err_reg[ErrRspValid])
  );

  // Response: datapath register, loaded by every accepted request.
  idscp_tmr_reg #(
      .Width($bits(rb_rsp_t))
  ) u_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rb_req_valid_i),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err_reg[ErrRsp])
  );

  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  // Only the block offset is decoded (the fabric decoded the block); fields are in byte 0.
  logic unused_req;
  assign unused_req = ^{rb_req_i.addr[AddrW-1:RegBlockBits], rb_req_i.addr[1:0],
                        rb_req_i.strb[3:1], rb_req_i.hart, rb_req_i.wdata[31:DcInvalidateBit+1]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_rb_req_hs, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rb_rsp_valid_known, rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ctrl_known, {ic_enable_q, dc_enable_q, prefetch_q, ic_inv_q, dc_inv_q},
                      clk_i, rst_ni)
  // A command pulse lasts one cycle unless the next accepted request repeats it.
  `IDSCP_ASSERT_IMPLY(a_ic_inv_cause, ic_inv_q, $past(rb_req_valid_i && rb_req_i.write), clk_i,
                      rst_ni)
  `IDSCP_ASSERT_IMPLY(a_dc_inv_cause, dc_inv_q, $past(rb_req_valid_i && rb_req_i.write), clk_i,
                      rst_ni)

  // Voter disagreements of the private segment and of this block's registers, one event per
  // cycle from a flop. The event register's own disagreement is folded into the next cycle's
  // event.
  logic voter_valid_q;
  logic voter_self;

  idscp_tmr_reg #(
      .Width(1)
  ) u_voter_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fabric_voter_flag_i || (|err_reg) || voter_self),
      .q_o   (voter_valid_q),
      .err_o (voter_self)
  );

  always_comb begin : p_voter_err
    voter_err_o       = '0;
    voter_err_o.valid = voter_valid_q;
    voter_err_o.src   = idscp_pkg::ERR_SRC_RB_VOTER;
    voter_err_o.sev   = idscp_pkg::SEV_CORRECTED;
  end

endmodule
