// idscp_top_emu_banks_probes: probes of the top-level test top_emu_banks (corrected-event
// counters and threshold interrupts of every record bank; idscp_top_emu_banks_test). Included in
// the module tb_top_tests, whose harness instance is u_tb. In every cycle they step the EMU's
// reference model (dv/ref/idscp_ref_emu.sv, in the cycle order that its header gives and that
// dv/unit/emu uses: register writes first, then the intake of the registered events, the count
// increment of the events one cycle older, the threshold flags of the count before the cycle)
// with the events that reach the EMU's 16 event ports and the register-bus requests it accepts,
// and compare, before each step, the state of every bank as the EMU's register block sees it
// (record, sequence number, count, threshold, control, threshold-reached flag) and irq_o with
// the model, and every EMU register read response with the model's read of the request's cycle.
// Counted for the test: cycles in which one bank takes two or more corrected events, cycles with
// corrected events in two or more banks, the largest number of corrected events of one bank in
// one cycle, corrected events per source, flag rises with the threshold interrupt enabled per
// bank, saturating count steps. They only watch, and only while top_emu_banks runs (eb_test is
// set by make_test()).

localparam idscp_cfg_pkg::cfg_t EbCfg = `IDSCP_TB_CFG;
localparam int unsigned EbBanks = EbCfg.emu_banks;
localparam int unsigned EbMaxMismatches = 10;

typedef idscp_pkg::err_event_t eb_events_t[idscp_pkg::NumErrPorts];

idscp_top_test eb_test = null;
idscp_ref_pkg::idscp_ref_emu eb_model = null;
eb_events_t eb_ev_q;
int unsigned eb_inc_q[];
bit eb_rd_pending = 1'b0;
idscp_pkg::rb_rsp_t eb_rd_exp;
idscp_pkg::rb_req_t eb_rd_req;
longint unsigned eb_cycle = 0;
int unsigned eb_mismatches = 0;
int unsigned eb_compared = 0;
int unsigned eb_reads_checked = 0;
int unsigned eb_multi_bank_cycles = 0;  // one bank, two or more corrected events in one cycle
int unsigned eb_several_banks_cycles = 0;  // corrected events in two or more banks
int unsigned eb_max_per_bank = 0;
int unsigned eb_src_events[16];
int unsigned eb_bank_events[8];
int unsigned eb_flag_rises[8];
int unsigned eb_saturations = 0;
bit eb_flag_q[8];

function automatic void eb_reset();
  if (eb_model == null) eb_model = new(EbCfg);
  eb_model.reset();
  foreach (eb_ev_q[p]) eb_ev_q[p] = '0;
  eb_inc_q = new[EbBanks];
  foreach (eb_inc_q[b]) eb_inc_q[b] = 0;
  eb_rd_pending = 1'b0;
  foreach (eb_flag_q[b]) eb_flag_q[b] = 1'b0;
endfunction

function automatic void eb_mismatch(string what);
  eb_mismatches++;
  if (eb_mismatches <= EbMaxMismatches)
    idscp_report::error("emu_banks_probe", $sformatf(
                        "check emu_model: cycle %0d: %s", eb_cycle, what));
endfunction

// The design's bank b against the model (state of the current cycle).
function automatic void eb_compare_bank(int unsigned b, idscp_emu_pkg::emu_bank_view_t v);
  bit m_valid;
  bit m_ovf;
  int unsigned m_sev;
  logic [3:0] m_src;
  logic [2:0] m_hart;
  word_t m_addr;
  logic [15:0] m_syn;
  eb_compared++;
  if (v.count !== eb_model.count[b])
    eb_mismatch($sformatf("bank %0d count 0x%04h, model 0x%04h", b, v.count, eb_model.count[b]));
  if (v.th_reached !== eb_model.thr_flag[b])
    eb_mismatch($sformatf(
                "bank %0d threshold flag %0d, model %0d", b, v.th_reached, eb_model.thr_flag[b]));
  if (v.thresh !== eb_model.thresh[b] || v.ctrl !== eb_model.ctrl[b])
    eb_mismatch($sformatf(
                "bank %0d threshold 0x%04h ctrl %b, model 0x%04h %b",
                b,
                v.thresh,
                v.ctrl,
                eb_model.thresh[b],
                eb_model.ctrl[b]
                ));
  m_valid = eb_model.rec[b].valid;
  m_ovf   = eb_model.rec[b].overflow;
  m_sev   = eb_model.rec[b].sev;
  m_src   = eb_model.rec[b].src;
  m_hart  = eb_model.rec[b].hart;
  m_addr  = eb_model.rec[b].addr;
  m_syn   = eb_model.rec[b].syndrome;
  if (v.rec.valid !== m_valid || v.rec.overflow !== m_ovf || v.seq !== eb_model.seq[b] ||
      (m_valid && (v.rec.sev !== m_sev || v.rec.src !== m_src || v.rec.hart !== m_hart ||
                   v.rec.addr !== m_addr || v.rec.syndrome !== m_syn)))
    eb_mismatch($sformatf(
                "bank %0d record valid %0d sev %0d src %0d addr 0x%08h ovf %0d seq %0d, model %s",
                b,
                v.rec.valid,
                v.rec.sev,
                v.rec.src,
                v.rec.addr,
                v.rec.overflow,
                v.seq,
                $sformatf(
                    "valid %0d sev %0d src %0d addr 0x%08h ovf %0d seq %0d",
                    m_valid,
                    m_sev,
                    m_src,
                    m_addr,
                    m_ovf,
                    eb_model.seq[b]
                )
                ));
endfunction

// Statistics of the events of one cycle at the event ports.
function automatic void eb_count_events(eb_events_t ev);
  int unsigned n[8];
  int unsigned banks = 0;
  foreach (n[b]) n[b] = 0;
  foreach (ev[p]) begin
    if (ev[p].valid && ev[p].sev == idscp_pkg::SEV_CORRECTED) begin
      n[eb_model.bank_of(ev[p].src)]++;
      eb_src_events[ev[p].src]++;
    end
  end
  foreach (n[b]) begin
    eb_bank_events[b] += n[b];
    if (n[b] != 0) banks++;
    if (n[b] >= 2) eb_multi_bank_cycles++;
    if (n[b] > eb_max_per_bank) eb_max_per_bank = n[b];
  end
  if (banks >= 2) eb_several_banks_cycles++;
endfunction

always @(posedge u_tb.clk_core or negedge u_tb.sys_if.rst_core_n) begin
  if (!u_tb.sys_if.rst_core_n) begin
    eb_cycle = 0;
    if (eb_test != null) eb_reset();
  end else if (eb_test != null) begin
    bit thr[];
    eb_events_t ev;
    int unsigned inc_n[];
    bit acc;
    idscp_pkg::rb_req_t req;
    eb_cycle++;
    // State of this cycle against the model.
    for (int unsigned b = 0; b < EbBanks; b++)
    eb_compare_bank(b, u_tb.u_dut.u_periph.u_emu.view[b]);
    if (u_tb.u_dut.u_periph.u_emu.irq_o !== eb_model.irq())
      eb_mismatch($sformatf("irq_o %0d, model %0d", u_tb.u_dut.u_periph.u_emu.irq_o, eb_model.irq()
                  ));
    // The response to the request of the previous cycle.
    if (u_tb.u_dut.u_periph.u_emu.rb_rsp_valid_o !== eb_rd_pending) begin
      eb_mismatch($sformatf(
                  "EMU response valid %0d, a request accepted the cycle before: %0d",
                  u_tb.u_dut.u_periph.u_emu.rb_rsp_valid_o,
                  eb_rd_pending
                  ));
    end else if (eb_rd_pending) begin
      automatic idscp_pkg::rb_rsp_t rsp = u_tb.u_dut.u_periph.u_emu.rb_rsp_o;
      eb_reads_checked++;
      if (rsp.error !== eb_rd_exp.error || (!eb_rd_req.write && rsp.rdata !== eb_rd_exp.rdata))
        eb_mismatch($sformatf(
                    "EMU response to %s 0x%08h: 0x%08h error %0d, model 0x%08h %0d",
                    eb_rd_req.write ? "write" : "read",
                    eb_rd_req.addr,
                    rsp.rdata,
                    rsp.error,
                    eb_rd_exp.rdata,
                    eb_rd_exp.error
                    ));
    end
    foreach (eb_flag_q[b]) begin
      if (b < EbBanks) begin
        if (eb_model.thr_flag[b] && !eb_flag_q[b] && eb_model.ctrl[b][1]) eb_flag_rises[b]++;
        eb_flag_q[b] = eb_model.thr_flag[b];
      end
    end
    // One step of the model with this cycle's inputs.
    foreach (ev[p]) ev[p] = u_tb.u_dut.u_periph.u_emu.events_i[p];
    eb_count_events(ev);
    acc = u_tb.u_dut.u_periph.u_emu.rb_req_valid_i && u_tb.u_dut.u_periph.u_emu.rb_req_ready_o;
    req = u_tb.u_dut.u_periph.u_emu.rb_req_i;
    eb_model.thr_compare(thr);
    eb_rd_pending = acc;
    eb_rd_req = req;
    if (acc) begin
      bit err;
      if (req.write) begin
        err = eb_model.reg_write(req.master, req.addr, req.strb, req.wdata);
        eb_rd_exp = '{rdata: '0, error: err};
      end else begin
        eb_rd_exp.rdata = eb_model.reg_read(req.master, req.addr, err);
        eb_rd_exp.error = err;
      end
    end
    eb_model.apply_events(eb_ev_q);
    eb_model.commit_seq();
    for (int unsigned b = 0; b < EbBanks; b++) begin
      if (int'(eb_model.count[b]) + eb_inc_q[b] > 32'hFFFF) eb_saturations++;
    end
    eb_model.add_corrected(eb_inc_q);
    eb_model.set_thr_flags(thr);
    eb_model.corrected_per_bank(eb_ev_q, inc_n);
    eb_inc_q = inc_n;
    eb_ev_q  = ev;
  end
end
