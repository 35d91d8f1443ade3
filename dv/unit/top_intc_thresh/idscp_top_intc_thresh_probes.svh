// idscp_top_intc_thresh_probes: probes of the top-level test top_intc_thresh (priority threshold
// of the interrupt controller; idscp_top_intc_thresh_test). Included in the module tb_top_tests
// (through idscp_top_tests.svh), whose harness instance is u_tb. They take hart 1's full-word
// stores on the compute TCM port (both lanes of a doubleword): its step marker and its requests
// for edges (queued for the test class, which drives the inputs). In every cycle they log, with
// the cycle number and hart 1's step: the rises of the test sources' irq_i inputs, the rises and
// falls of the interrupt controller's meip_o of target 1, and the accepted INTC requests of
// target 1's block (T_THRESHOLD writes, claims with their response and its cycle, completes).
// The test class checks the log. They only watch, and only while top_intc_thresh runs
// (intc_thresh_test is set by make_test()).
// Cycles count clk_core edges after the reset release; a signal sampled at an edge belongs to
// the cycle that ends there.

localparam idscp_cfg_pkg::cfg_t IntcThCfg = `IDSCP_TB_CFG;
// intc_thresh.c: hart, sources, request word, step markers.
localparam int unsigned IntcThHart = 1;
localparam int unsigned IntcThSrcA = 3;
localparam int unsigned IntcThSrcB = 4;
localparam int unsigned IntcThSrcC = 6;
localparam int unsigned IntcThSrcD = 9;
localparam logic [15:0] IntcThSrcMask = 16'((1 << IntcThSrcA) | (1 << IntcThSrcB) |
                                            (1 << IntcThSrcC) | (1 << IntcThSrcD));
localparam word_t IntcThReqWord = AuxBase + 4 * IntcThHart;
localparam word_t IntcThMarkWord = MarkBase + 4 * IntcThHart;
localparam word_t IntcThStepMasked = 32'h51;
localparam word_t IntcThStepInput = 32'h52;
localparam word_t IntcThStepLower = 32'h53;
localparam word_t IntcThStepRaise = 32'h54;
localparam word_t IntcThStepOrder = 32'h55;
localparam word_t IntcThStepEnd = 32'h5F;
// Offsets of target 1's block in the INTC block (doc/units/intc.rst, Registers).
localparam logic [11:0] IntcThOffThreshold = 12'(32'h200 + 32'h20 * IntcThHart + 32'h08);
localparam logic [11:0] IntcThOffClaim = 12'(32'h200 + 32'h20 * IntcThHart + 32'h0C);

typedef enum int unsigned {
  INTC_TH_RAISE,
  INTC_TH_MEIP_RISE,
  INTC_TH_MEIP_FALL,
  INTC_TH_THRESH_WR,
  INTC_TH_CLAIM,
  INTC_TH_COMPLETE
} intc_th_kind_e;

typedef struct {
  intc_th_kind_e kind;
  longint unsigned cycle;
  word_t step;
  word_t value;  // raise: source; threshold write and complete: data; claim: response data
  longint unsigned rsp_cycle;  // claim: cycle of its response
} intc_th_entry_t;

idscp_top_sys_test intc_thresh_test = null;
longint unsigned intc_th_cycle = 0;
word_t intc_th_step = '0;
word_t intc_th_req_q[$];
intc_th_entry_t intc_th_log[$];
logic [15:0] intc_th_irq_q = '0;
logic intc_th_meip_q = 1'b0;
int intc_th_rsp_kind[$];  // accepted requests of the INTC block in order: log index or -1

function automatic void intc_th_note(intc_th_kind_e kind, word_t value);
  intc_th_entry_t e;
  e.kind = kind;
  e.cycle = intc_th_cycle;
  e.step = intc_th_step;
  e.value = value;
  e.rsp_cycle = 0;
  intc_th_log.push_back(e);
endfunction

function automatic void intc_th_store(word_t a, word_t d);
  if (a == IntcThMarkWord) intc_th_step = d;
  if (a == IntcThReqWord) intc_th_req_q.push_back(d);
endfunction

always @(posedge u_tb.clk_core) begin
  if (intc_thresh_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      intc_th_cycle  = 0;
      intc_th_meip_q = 1'b0;
      intc_th_irq_q  = '0;
      intc_th_log.delete();
      intc_th_rsp_kind.delete();
    end else begin
      logic [15:0] irq;
      logic meip;
      int k;
      intc_th_cycle++;
      if (u_tb.u_dut.cmpd_req_valid && u_tb.u_dut.cmpd_req_ready &&
          u_tb.u_dut.cmpd_req.op == idscp_pkg::TCM_OP_WRITE &&
          u_tb.u_dut.cmpd_req.hart == IntcThHart) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (u_tb.u_dut.cmpd_req.be[4*lane+:4] == 4'hF)
            intc_th_store({u_tb.u_dut.cmpd_req.addr[31:3], 3'b000} + 4 * lane,
                          u_tb.u_dut.cmpd_req.wdata[32*lane+:32]);
        end
      end
      irq  = u_tb.irq_if.irq[15:0] & IntcThSrcMask;
      meip = u_tb.u_dut.u_periph.u_intc.meip_o[IntcThHart];
      for (int unsigned s = 0; s < 16; s++) begin
        if (irq[s] && !intc_th_irq_q[s]) intc_th_note(INTC_TH_RAISE, s);
      end
      if (meip && !intc_th_meip_q) intc_th_note(INTC_TH_MEIP_RISE, '0);
      if (!meip && intc_th_meip_q) intc_th_note(INTC_TH_MEIP_FALL, '0);
      intc_th_irq_q  = irq;
      intc_th_meip_q = meip;
      // Responses come in request order, one per request.
      // Variables of this block are assigned, not initialized: an initializer would run once only.
      if (u_tb.u_dut.u_periph.u_intc.rb_rsp_valid_o && intc_th_rsp_kind.size() != 0) begin
        k = intc_th_rsp_kind.pop_front();
        if (k >= 0) begin
          intc_th_log[k].value = u_tb.u_dut.u_periph.u_intc.rb_rsp_o.rdata;
          intc_th_log[k].rsp_cycle = intc_th_cycle;
        end
      end
      if (u_tb.u_dut.u_periph.u_intc.rb_req_valid_i && u_tb.u_dut.u_periph.u_intc.rb_req_ready_o)
      begin
        k = -1;
        if (u_tb.u_dut.u_periph.u_intc.rb_req_i.addr[11:0] == IntcThOffThreshold &&
            u_tb.u_dut.u_periph.u_intc.rb_req_i.write) begin
          intc_th_note(INTC_TH_THRESH_WR, u_tb.u_dut.u_periph.u_intc.rb_req_i.wdata);
        end else if (u_tb.u_dut.u_periph.u_intc.rb_req_i.addr[11:0] == IntcThOffClaim) begin
          if (u_tb.u_dut.u_periph.u_intc.rb_req_i.write) begin
            intc_th_note(INTC_TH_COMPLETE, u_tb.u_dut.u_periph.u_intc.rb_req_i.wdata);
          end else begin
            k = intc_th_log.size();
            intc_th_note(INTC_TH_CLAIM, '0);
          end
        end
        intc_th_rsp_kind.push_back(k);
      end
    end
  end
end
