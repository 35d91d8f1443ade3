// idscp_top_emu_thresh_probes: probes of the top-level test top_emu_thresh (threshold interrupt
// of the error management unit; idscp_top_emu_thresh_test). Included in the module tb_top_tests
// (through idscp_top_tests.svh), whose harness instance is u_tb. In every cycle they log, with
// the cycle number and the control core's phase marker (its store to its marker word): the RAM
// reads of the test word's ITCM row (lane 0), the ITCM events on the EMU's event ports (with the
// bank's count in that cycle), the control core's accepted writes of B_CE_COUNT, B_CE_THRESH
// and B_CTRL of the test bank, the changes of the bank's count as the register block reads it,
// and the rises and falls of the bank's threshold-reached flag, of the EMU's irq_o and of the
// control core's mip bit 16. The test class checks the log. They only watch, and only while
// top_emu_thresh runs (emu_thresh_test is set by make_test()).
// Cycles count clk_core edges after the reset release; a signal sampled at an edge belongs to
// the cycle that ends there.

localparam idscp_cfg_pkg::cfg_t EmuThCfg = `IDSCP_TB_CFG;
// emu_thresh_cc.c: test word, bank, phase markers.
localparam word_t EmuThWord = 32'h0000_0F00;
localparam int unsigned EmuThBank = 0;
localparam word_t EmuThPhaseBelow = 32'h71;
localparam word_t EmuThPhaseReach = 32'h72;
localparam word_t EmuThPhaseRaise = 32'h73;
localparam word_t EmuThPhaseOff = 32'h74;
localparam word_t EmuThPhaseSat = 32'h75;
localparam word_t EmuThPhaseEnd = 32'h7F;
localparam int unsigned EmuThItcmRowBits = 3;
// doc/registers.rst, control-core mip local bits: [16] EMU record or threshold.
localparam int unsigned EmuThMip = 16;
// Register offsets of the test bank in the EMU block (doc/units/emu.rst, Registers).
localparam int unsigned EmuThBankStride = 32'h40;
localparam logic [11:0] EmuThOffCount = 12'(32'h0C + EmuThBankStride * EmuThBank);
localparam logic [11:0] EmuThOffThresh = 12'(32'h10 + EmuThBankStride * EmuThBank);
localparam logic [11:0] EmuThOffCtrl = 12'(32'h14 + EmuThBankStride * EmuThBank);

typedef enum int unsigned {
  EMU_TH_RAM_READ,
  EMU_TH_EVENT,
  EMU_TH_COUNT_WR,
  EMU_TH_THRESH_WR,
  EMU_TH_CTRL_WR,
  EMU_TH_COUNT_CHG,
  EMU_TH_FLAG_RISE,
  EMU_TH_FLAG_FALL,
  EMU_TH_IRQ_RISE,
  EMU_TH_IRQ_FALL,
  EMU_TH_MIP_RISE,
  EMU_TH_MIP_FALL
} emu_th_kind_e;

typedef struct {
  emu_th_kind_e kind;
  longint unsigned cycle;
  word_t phase;
  word_t value;  // event: severity; write: data; count change: new count; edges: the count
  word_t count;  // the bank's count (register view) in that cycle
} emu_th_entry_t;

idscp_top_sys_test emu_thresh_test = null;
longint unsigned emu_th_cycle = 0;
word_t emu_th_phase = '0;
emu_th_entry_t emu_th_log[$];
word_t emu_th_count_q = '0;
logic emu_th_flag_q = 1'b0;
logic emu_th_irq_q = 1'b0;
logic emu_th_mip_q = 1'b0;

function automatic void emu_th_note(emu_th_kind_e kind, word_t value);
  emu_th_entry_t e;
  e.kind  = kind;
  e.cycle = emu_th_cycle;
  e.phase = emu_th_phase;
  e.value = value;
  e.count = word_t'(u_tb.u_dut.u_periph.u_emu.view[EmuThBank].count);
  emu_th_log.push_back(e);
endfunction

always @(posedge u_tb.clk_core) begin
  if (emu_thresh_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      emu_th_cycle  = 0;
      emu_th_flag_q = 1'b0;
      emu_th_irq_q  = 1'b0;
      emu_th_mip_q  = 1'b0;
      emu_th_log.delete();
    end else begin
      word_t count;
      logic  flag;
      logic  irq;
      logic  mip;
      emu_th_cycle++;
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready &&
          u_tb.u_dut.ccd_req.op == idscp_pkg::TCM_OP_WRITE && u_tb.u_dut.ccd_req.addr == MarkBase)
        emu_th_phase = u_tb.u_dut.ccd_req.wdata[31:0];
      if (u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.req_i &&
          !u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.we_i &&
          int'(u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.addr_i) ==
          int'((EmuThWord - idscp_pkg::ItcmBase) >> EmuThItcmRowBits))
        emu_th_note(EMU_TH_RAM_READ, '0);
      for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid &&
            u_tb.u_dut.u_periph.u_emu.events_i[p].src == idscp_pkg::ERR_SRC_ITCM)
          emu_th_note(EMU_TH_EVENT, word_t'(u_tb.u_dut.u_periph.u_emu.events_i[p].sev));
      end
      if (u_tb.u_dut.u_periph.u_emu.rb_req_valid_i && u_tb.u_dut.u_periph.u_emu.rb_req_ready_o &&
          u_tb.u_dut.u_periph.u_emu.rb_req_i.write &&
          u_tb.u_dut.u_periph.u_emu.rb_req_i.master == idscp_pkg::RB_MST_CC) begin
        case (u_tb.u_dut.u_periph.u_emu.rb_req_i.addr[11:0])
          EmuThOffCount: emu_th_note(EMU_TH_COUNT_WR, u_tb.u_dut.u_periph.u_emu.rb_req_i.wdata);
          EmuThOffThresh: emu_th_note(EMU_TH_THRESH_WR, u_tb.u_dut.u_periph.u_emu.rb_req_i.wdata);
          EmuThOffCtrl: emu_th_note(EMU_TH_CTRL_WR, u_tb.u_dut.u_periph.u_emu.rb_req_i.wdata);
          default: ;
        endcase
      end
      count = word_t'(u_tb.u_dut.u_periph.u_emu.view[EmuThBank].count);
      flag  = u_tb.u_dut.u_periph.u_emu.view[EmuThBank].th_reached;
      irq   = u_tb.u_dut.u_periph.u_emu.irq_o;
      mip   = u_tb.u_dut.u_cc.u_csr.mip[EmuThMip];
      if (count != emu_th_count_q) emu_th_note(EMU_TH_COUNT_CHG, count);
      if (flag && !emu_th_flag_q) emu_th_note(EMU_TH_FLAG_RISE, count);
      if (!flag && emu_th_flag_q) emu_th_note(EMU_TH_FLAG_FALL, count);
      if (irq && !emu_th_irq_q) emu_th_note(EMU_TH_IRQ_RISE, count);
      if (!irq && emu_th_irq_q) emu_th_note(EMU_TH_IRQ_FALL, count);
      if (mip && !emu_th_mip_q) emu_th_note(EMU_TH_MIP_RISE, count);
      if (!mip && emu_th_mip_q) emu_th_note(EMU_TH_MIP_FALL, count);
      emu_th_count_q = count;
      emu_th_flag_q  = flag;
      emu_th_irq_q   = irq;
      emu_th_mip_q   = mip;
    end
  end
end
