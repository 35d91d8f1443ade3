// idscp_emu_inject: error injection register block (private segment).
// One register per protected array k at offset 4 * k (idscp_pkg::InjItcm .. InjCmpRfBase +
// hart - 1, then with the recovery unit the logs, the checkpoint files and the checkpoint CSR
// words, inj_rcv_log_base(), inj_rcv_ckpt_base() and inj_rcv_csr_base() + hart - 1): [0]
// armed, [1] two, [8:2] bit_a, [15:9] bit_b (7-bit codeword bit indices). inj_o[k] is the
// register, from flops. Writes honour the strobes byte by byte.
// inj_done_i[k] (the array's write that took the flip: in that write's cycle, or in the next
// cycle from a flop for the compute register files) clears armed at the next edge; a
// control-core write of byte 0 of the register in the same cycle wins.
// Handshake: request always accepted (ready = 1); response exactly one cycle after each accepted
// request, from flops. Offsets past the last array, and writes by a master other than the
// control core, answer an error; a write accepted in cycle w is visible from cycle w + 1.
// Every register is an idscp_tmr_reg; err_o reports a copy disagreement in the same cycle.
`include "idscp_assert.svh"

module idscp_emu_inject #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumInj = idscp_pkg::num_inj_arrays(Cfg)
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register bus: error injection block
    input  logic                              rb_req_valid_i,
    output logic                              rb_req_ready_o,
    input  idscp_pkg::rb_req_t                rb_req_i,
    output logic                              rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                rb_rsp_o,
    // Injection controls to the protected arrays
    output idscp_pkg::inj_ctrl_t [NumInj-1:0] inj_o,
    input  logic                 [NumInj-1:0] inj_done_i,
    // A copy of a register of this block disagrees in this cycle (combinational)
    output logic                              err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  localparam int unsigned BitIdxW = InjBitW;
  localparam int unsigned FieldsW = INJ_BIT_B_LO + BitIdxW;  // register bits [FieldsW-1:0]
  localparam int unsigned RegIdxW = RegBlockBits - 2;
  // The compute register files: done one cycle after the flipped write.
  localparam int unsigned RfLast = InjCmpRfBase + Cfg.num_cmp_harts - 1;
  localparam int unsigned RcvLogBase = inj_rcv_log_base(Cfg);
  localparam int unsigned RcvCkptBase = inj_rcv_ckpt_base(Cfg);
  localparam int unsigned RcvCsrBase = inj_rcv_csr_base(Cfg);
  localparam bit RcvInOrder = (RcvLogBase == RfLast + 1) &&
      (RcvCkptBase == RcvLogBase + Cfg.num_cmp_harts) &&
      (RcvCsrBase == RcvCkptBase + Cfg.num_cmp_harts);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_entry_base, INJ_ENTRY == 12'h000, "injection registers start at 0")
  `IDSCP_STATIC_ASSERT(gen_num_inj, NumInj == num_inj_arrays(Cfg), "injection array count")
  `IDSCP_STATIC_ASSERT(gen_rcv_base, RcvInOrder,
                       "recovery injection indices follow the register files")
  `IDSCP_STATIC_ASSERT(gen_fields, (INJ_BIT_A_LO + BitIdxW == INJ_BIT_B_LO) && (FieldsW <= 16),
                       "injection fields fill bytes 0 and 1")

  // ------------------------------- decode --------------------------------------------------
  logic [RegIdxW-1:0] reg_idx;
  logic offset_valid;
  logic wr_req;
  logic cc_write;
  logic rd_en;

  assign rb_req_ready_o = 1'b1;
  // Word index from INJ_ENTRY (offset 0): addr[1:0] of a byte or halfword access only positions
  // the strobes.
  assign reg_idx = rb_req_i.addr[RegBlockBits-1:2];
  assign offset_valid = int'(reg_idx) < int'(NumInj);
  assign wr_req = rb_req_valid_i && rb_req_i.write;
  assign cc_write = wr_req && (rb_req_i.master == RB_MST_CC);
  assign rd_en = rb_req_valid_i && !rb_req_i.write;

  logic unused_req_fields;
  assign unused_req_fields = ^{rb_req_i.hart, rb_req_i.addr[AddrW-1:RegBlockBits],
                               rb_req_i.addr[1:0], rb_req_i.wdata[31:16], rb_req_i.strb[3:2]};

  // Register word of an injection control.
  function automatic word_t inj_word(inj_ctrl_t ctrl);
    word_t w;
    w = '0;
    w[INJ_ARMED] = ctrl.armed;
    w[INJ_TWO] = ctrl.two;
    w[INJ_BIT_A_LO+:BitIdxW] = ctrl.bit_a;
    w[INJ_BIT_B_LO+:BitIdxW] = ctrl.bit_b;
    return w;
  endfunction

  // ------------------------------- registers -----------------------------------------------
  inj_ctrl_t [NumInj-1:0] inj_d;
  inj_ctrl_t [NumInj-1:0] inj_q;
  logic [NumInj-1:0] err_inj;

  for (genvar k = 0; k < NumInj; k++) begin : gen_inj
    logic we;
    logic we_byte0;
    logic we_byte1;
    logic [FieldsW-1:0] merged;  // register bits after a write, byte by byte

    assign we = cc_write && (int'(reg_idx) == k);
    assign we_byte0 = we && rb_req_i.strb[0];
    assign we_byte1 = we && rb_req_i.strb[1];

    // Byte 0: armed, two, bit_a[5:0]; byte 1: bit_a[6], bit_b.
    always_comb begin : p_merge
      merged = FieldsW'(inj_word(inj_q[k]));
      if (we_byte0) begin
        merged[7:0] = rb_req_i.wdata[7:0];
      end
      if (we_byte1) begin
        merged[FieldsW-1:8] = rb_req_i.wdata[FieldsW-1:8];
      end
    end

    // A write of byte 0 wins over the array's done pulse; otherwise done clears armed.
    always_comb begin : p_inj_d
      inj_d[k].armed = we_byte0 ? merged[INJ_ARMED] : (inj_q[k].armed && !inj_done_i[k]);
      inj_d[k].two   = merged[INJ_TWO];
      inj_d[k].bit_a = merged[INJ_BIT_A_LO+:BitIdxW];
      inj_d[k].bit_b = merged[INJ_BIT_B_LO+:BitIdxW];
    end

    // Loaded by a write of the register or by the done pulse; otherwise the voted value is
    // written back.
    idscp_tmr_reg #(
        .Width($bits(inj_ctrl_t))
    ) u_inj_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (we || inj_done_i[k]),
        .d_i   (inj_d[k]),
        .q_o   (inj_q[k]),
        .err_o (err_inj[k])
    );

    // The arrays pulse done in the write that took the flip, while armed; the compute register
    // files one cycle later, from a flop (a write of the register may have cleared armed then).
    if ((k >= InjCmpRfBase) && (k <= RfLast)) begin : gen_done_late
      `IDSCP_ASSERT(a_done_after_armed, inj_done_i[k] |-> (inj_q[k].armed || $past(inj_q[k].armed)),
                    clk_i, rst_ni)
    end else begin : gen_done_now
      `IDSCP_ASSERT_IMPLY(a_done_while_armed, inj_done_i[k], inj_q[k].armed, clk_i, rst_ni)
    end
    // The write terms are spelled out from module-level signals: Verilator 5.052 was seen to
    // sample the continuous assignments of this generate block late in assertions.
    `IDSCP_ASSERT(a_done_clears,
                  (inj_done_i[k] && !(cc_write && (int'(reg_idx) == k) && rb_req_i.strb[0])) |=>
                  !inj_q[k].armed,
                  clk_i, rst_ni)
    `IDSCP_ASSERT(a_bit_a_hi_byte1,
                  !(cc_write && (int'(reg_idx) == k) && rb_req_i.strb[1]) |=> $stable(
                      inj_q[k].bit_a[BitIdxW-1]
                  ),
                  clk_i, rst_ni)
  end

  assign inj_o = inj_q;

  // ------------------------------- read data and response ----------------------------------
  word_t rdata_d;

  always_comb begin : p_rdata
    rdata_d = '0;
    for (int k = 0; k < NumInj; k++) begin
      if (rd_en && (int'(reg_idx) == k)) begin
        rdata_d = inj_word(inj_q[k]);
      end
    end
  end

  // Loaded every cycle: without a request the response reads valid 0, rdata 0, error 0. Only
  // the register bits [FieldsW-1:0] of the read data are held; the others read 0.
  logic rsp_valid_q;
  logic [FieldsW-1:0] rsp_rdata_q;
  logic rsp_error_d;
  logic rsp_error_q;
  logic err_rsp_valid;
  logic err_rsp_rdata;
  logic err_rsp_error;

  // Private segment: only the control core writes (the fabric normally denies the others).
  assign rsp_error_d = rb_req_valid_i && (!offset_valid || (wr_req && !cc_write));

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rb_req_valid_i),
      .q_o   (rsp_valid_q),
      .err_o (err_rsp_valid)
  );

  idscp_tmr_reg #(
      .Width(FieldsW)
  ) u_rsp_rdata_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rdata_d[FieldsW-1:0]),
      .q_o   (rsp_rdata_q),
      .err_o (err_rsp_rdata)
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_error_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_error_d),
      .q_o   (rsp_error_q),
      .err_o (err_rsp_error)
  );

  // Bits of the register word above the fields are 0 (inj_word).
  logic unused_rdata_hi;
  assign unused_rdata_hi = ^rdata_d[31:FieldsW];

  assign rb_rsp_valid_o  = rsp_valid_q;
  always_comb begin : p_rsp
    rb_rsp_o = '0;
    rb_rsp_o.rdata[FieldsW-1:0] = rsp_rdata_q;
    rb_rsp_o.error = rsp_error_q;
  end

  assign err_o = (|err_inj) || err_rsp_valid || err_rsp_rdata || err_rsp_error;

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_req_handshake, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_rsp_per_req, rb_req_valid_i |=> rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_only_after_req, rb_rsp_valid_o |-> $past(rb_req_valid_i), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_inj_known, inj_o, clk_i, rst_ni)

endmodule
