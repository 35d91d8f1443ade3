// idscp_top_lrsc_race_probes: probes of the top-level test top_lrsc_race (LR/SC with writes of
// other cores landing without program order; idscp_top_lrsc_race_test). Included in the module
// tb_top_tests, whose harness instance is u_tb. In every cycle they take the grants of the TCM
// subsystem's data ports (ccd: control core, ext: AXI subordinate and debug, cmpd: compute harts)
// and the reservation clears of the compute pipeline (resv_clear) and apply the TCM chapter's
// Reservations and Operations rules to a model of their own: one reservation per compute hart,
// set by an LR at its grant; cleared for every hart whose reservation address matches at the
// grant of a request that writes the word (a write with a byte enabled in the word, an AMO, a
// successful SC, from any port; firewall-blocked requests do not write); an SC of hart h clears
// hart h's reservation and succeeds iff hart h held a reservation for the word at the grant and
// the word is not in the private window; resv_clear clears at the edge and wins over an LR of the
// same hart granted in that cycle; an SC granted in cycle g sees every grant up to g - 1. The
// model also holds the granule and neighbouring words of every hart (zero after the TCM's init,
// then every write in grant order), which gives the value each LR must return and the final
// contents. Per hart it queues the SC verdicts and LR values in grant order (the test's
// scoreboard takes them with the retire records), checks the sc_fail bit of every cmpd response
// against the verdict, and logs for each SC the writes to its granule and neighbouring word that
// landed between its LR and its SC (cycle and writer). They only watch, and only while
// top_lrsc_race runs (race_test is set by make_test()).

localparam idscp_cfg_pkg::cfg_t RaceCfg = `IDSCP_TB_CFG;
localparam int unsigned RaceMaxHarts = 8;
localparam word_t RaceBlockBase = 32'h0010_0000;
localparam word_t RaceBlockBytes = 32'h100;
// Private window at its reset value (TCM chapter, TCMCFG_PRIV_BASE / _SIZE; the firmware keeps it).
localparam word_t RacePrivBase = RaceCfg.dtcm_bytes * 7 / 8;
localparam word_t RacePrivSize = RaceCfg.dtcm_bytes / 8;

typedef enum int unsigned {
  RACE_W_CC,
  RACE_W_EXT,
  RACE_W_OTHER_HART,
  RACE_W_OWN_HART
} race_writer_e;

typedef struct {
  int unsigned hart;
  longint unsigned lr_cycle;
  longint unsigned sc_cycle;
  bit ok;  // the verdict
  bit have_lr;  // hart h's reservation was set by an LR to this word (not cleared since)
  int clear_writer;  // writer of the first write to the granule after the LR (-1: none)
  longint unsigned clear_cycle;
  int unsigned neighbour_writes;  // writes of any core to the neighbouring word after the LR
} race_sc_t;

idscp_top_test race_test = null;
longint unsigned race_cycle = 0;
bit race_resv_valid[RaceMaxHarts];
word_t race_resv_addr[RaceMaxHarts];
longint unsigned race_lr_cycle[RaceMaxHarts];
int race_clear_writer[RaceMaxHarts];
longint unsigned race_clear_cycle[RaceMaxHarts];
int unsigned race_nb_writes[RaceMaxHarts];
word_t race_mem[word_t];  // granule and neighbouring words
race_sc_t race_sc_q[RaceMaxHarts][$];  // verdicts for the scoreboard, per hart in grant order
word_t race_lr_q[RaceMaxHarts][$];  // LR values for the scoreboard
race_sc_t race_sc_log[$];  // every SC, for the test's counts
// Expected sc_fail of each cmpd grant in grant order (-1: not an SC).
int race_cmpd_exp[$];
int unsigned race_rsp_checked = 0;
int unsigned race_errors = 0;

function automatic bit race_tracked(word_t a);
  word_t off = a - RaceBlockBase;
  return a >= RaceBlockBase && off < RaceBlockBytes * RaceMaxHarts && (off % RaceBlockBytes) < 8;
endfunction

function automatic bit race_in_window(word_t a);
  word_t off = a - idscp_pkg::DtcmBase;
  return off >= RacePrivBase && off < RacePrivBase + RacePrivSize;
endfunction

function automatic bit race_is_dtcm(word_t a);
  return a >= idscp_pkg::DtcmBase && a < idscp_pkg::DtcmBase + RaceCfg.dtcm_bytes;
endfunction

function automatic void race_reset();
  foreach (race_resv_valid[h]) begin
    race_resv_valid[h] = 1'b0;
    race_resv_addr[h] = '0;
    race_clear_writer[h] = -1;
    race_nb_writes[h] = 0;
    race_lr_cycle[h] = 0;
    race_clear_cycle[h] = 0;
  end
  race_mem.delete();
  race_cmpd_exp.delete();
endfunction

function automatic word_t race_word(word_t a);
  return race_mem.exists(a) ? race_mem[a] : '0;
endfunction

// A write of the word at wa (bytes by be4, data wd) by the writer w (hart q for cmpd): memory,
// the reservation clears and the per-SC log of the harts that hold a reservation.
function automatic void race_write(word_t wa, logic [3:0] be4, word_t wd, race_writer_e w_kind,
                                   int unsigned q);
  if (be4 == '0) return;
  if (race_tracked(wa)) begin
    word_t v = race_word(wa);
    for (int i = 0; i < 4; i++) if (be4[i]) v[8*i+:8] = wd[8*i+:8];
    race_mem[wa] = v;
  end
  for (int unsigned h = 1; h < RaceMaxHarts; h++) begin
    if (race_resv_valid[h] && race_resv_addr[h] == wa) begin
      race_resv_valid[h] = 1'b0;
      if (race_clear_writer[h] < 0) begin
        race_clear_writer[h] = (w_kind == RACE_W_OTHER_HART && q == h) ? int'(RACE_W_OWN_HART) :
            int'(w_kind);
        race_clear_cycle[h] = race_cycle;
      end
    end
    if (race_lr_cycle[h] != 0 && wa == race_resv_addr[h] + 4) race_nb_writes[h]++;
  end
endfunction

// One grant of a DTCM data port.
function automatic void race_grant(idscp_pkg::tcm_req_t r, race_writer_e w_kind);
  word_t wa = {r.addr[31:2], 2'b00};
  logic [3:0] be4 = r.addr[2] ? r.be[7:4] : r.be[3:0];
  word_t wd = r.addr[2] ? r.wdata[63:32] : r.wdata[31:0];
  int unsigned h = r.hart;
  bit blocked = (w_kind == RACE_W_OTHER_HART) && race_in_window(
      wa
  ) && (r.op inside {idscp_pkg::TCM_OP_WRITE, idscp_pkg::TCM_OP_AMO, idscp_pkg::TCM_OP_SC});
  if (!race_is_dtcm(wa)) return;
  case (r.op)
    idscp_pkg::TCM_OP_WRITE: if (!blocked) race_write(wa, be4, wd, w_kind, h);
    idscp_pkg::TCM_OP_AMO: begin
      if (!blocked) race_write(wa, 4'hF, idscp_pkg::amo_apply(r.amo, race_word(wa), wd), w_kind, h);
    end
    idscp_pkg::TCM_OP_LR: begin
      race_resv_valid[h] = 1'b1;
      race_resv_addr[h] = wa;
      race_lr_cycle[h] = race_cycle;
      race_clear_writer[h] = -1;
      race_nb_writes[h] = 0;
      race_lr_q[h].push_back(race_word(wa));
    end
    idscp_pkg::TCM_OP_SC: begin
      race_sc_t s;
      s.hart = h;
      s.ok = race_resv_valid[h] && race_resv_addr[h] == wa && !race_in_window(wa);
      s.have_lr = race_lr_cycle[h] != 0 && race_resv_addr[h] == wa;
      s.lr_cycle = race_lr_cycle[h];
      s.sc_cycle = race_cycle;
      s.clear_writer = race_clear_writer[h];
      s.clear_cycle = race_clear_cycle[h];
      s.neighbour_writes = race_nb_writes[h];
      race_resv_valid[h] = 1'b0;
      race_lr_cycle[h] = 0;
      race_sc_q[h].push_back(s);
      race_sc_log.push_back(s);
      if (s.ok) race_write(wa, 4'hF, wd, w_kind, h);
    end
    default: ;
  endcase
endfunction

always @(posedge u_tb.clk_core or negedge u_tb.sys_if.rst_core_n) begin
  if (!u_tb.sys_if.rst_core_n) begin
    race_cycle = 0;
    race_reset();
  end else if (race_test != null) begin
    race_cycle++;
    // cmpd responses of this cycle belong to grants of cycle - 2 (taken below in earlier
    // cycles): compare the SC bit first.
    if (u_tb.u_dut.cmpd_rsp_valid) begin
      if (race_cmpd_exp.size() == 0) begin
        race_errors++;
        idscp_report::error(
            "race_probe", $sformatf(
            "check race_cmpd_rsp: cmpd response without a grant at cycle %0d", race_cycle));
      end else begin
        automatic int e = race_cmpd_exp.pop_front();
        if (e >= 0) begin
          race_rsp_checked++;
          if (u_tb.u_dut.cmpd_rsp.sc_fail !== 1'(e)) begin
            race_errors++;
            idscp_report::error("race_probe", $sformatf(
                                "check race_sc_fail_bit: cmpd SC response at cycle %0d: %s",
                                race_cycle,
                                $sformatf(
                                    "sc_fail %0d, reservation rule %0d",
                                    u_tb.u_dut.cmpd_rsp.sc_fail,
                                    e
                                )
                                ));
          end
        end
      end
    end
    // Grants of this cycle, in the arbiters' priority order (one RAM grants one port per cycle).
    if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready)
      race_grant(u_tb.u_dut.ccd_req, RACE_W_CC);
    if (u_tb.u_dut.ext_req_valid && u_tb.u_dut.ext_req_ready)
      race_grant(u_tb.u_dut.ext_req, RACE_W_EXT);
    if (u_tb.u_dut.cmpd_req_valid && u_tb.u_dut.cmpd_req_ready) begin
      automatic int e = -1;
      automatic idscp_pkg::tcm_req_t r = u_tb.u_dut.cmpd_req;
      race_grant(r, RACE_W_OTHER_HART);
      if (r.op == idscp_pkg::TCM_OP_SC && race_is_dtcm(r.addr))
        e = race_sc_log[race_sc_log.size()-1].ok ? 0 : 1;
      race_cmpd_exp.push_back(e);
    end
    // The pipeline's reservation clears act at this edge, after the grants of the cycle.
    for (int unsigned h = 1; h <= RaceCfg.num_cmp_harts; h++) begin
      if (u_tb.u_dut.resv_clear[h-1]) begin
        race_resv_valid[h] = 1'b0;
        race_lr_cycle[h]   = 0;
      end
    end
  end
end
