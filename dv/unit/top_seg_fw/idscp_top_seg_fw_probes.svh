// idscp_top_seg_fw_probes: probes of the top-level test top_seg_fw (segment-table and firewall
// window changes under traffic; idscp_top_seg_fw_test). Included in the module tb_top_tests,
// whose harness instance is u_tb. They keep their own copy of the segment table and of the
// private window from the register writes the blocks accept (register chapter reset values;
// AXI chapter: a SEG write accepted in cycle t shows from t + 1; TCM chapter: a window write acts
// on grants from the cycle after its acceptance, the limit base + size computed at the write and
// saturating) and check, in every cycle, with the chapters' rules:
// * AXI manager (check segfw_axi_deny, segfw_axi_order): a compute-source request (I-cache,
//   D-cache, store buffer, uncached) accepted in cycle a to a segment closed to the compute harts
//   in the table of cycle a is denied: no AXI transaction, a cause-4 error event with its hart,
//   address and direction (check segfw_deny_event); every other accepted request is the next
//   AR (reads) or AW (writes) in acceptance order, with the ID {source, hart, epoch, tag}, the
//   address extended and AxCACHE taken from the table of cycle a + 1 (device 0000, else
//   cacheable 1111, else 0011; check segfw_axcache);
// * TCM (check segfw_fw_block, segfw_fw_event): a compute write, AMO or SC granted in cycle g to
//   a DTCM word inside the window of cycle g writes nothing, is answered with error = 1 and raises
//   a firewall event (hart, address) in cycle g + 1; outside it, it writes and is answered without
//   error, with no event. The firewall words' contents follow the writes that were not blocked.
// They also record the history of the table and the window, the denied requests and the
// load-store unit's firewall events, which the scoreboard uses to explain every access fault of
// a compute hart. They only watch, and only while top_seg_fw runs (sf_test is set by
// make_test()).

localparam idscp_cfg_pkg::cfg_t SfCfg = `IDSCP_TB_CFG;
localparam int unsigned SfDtcmOffW = $clog2(SfCfg.dtcm_bytes);
localparam int unsigned SfMaxErr = 20;

typedef struct {
  longint unsigned cycle;  // first cycle in which the value is in effect
  idscp_pkg::seg_attr_t attr;
} sf_seg_t;

typedef struct {
  longint unsigned cycle;
  word_t base;
  word_t limit;
} sf_win_t;

typedef struct {
  longint unsigned cycle;
  int unsigned src;
  int unsigned hart;
  word_t addr;
  bit write;
} sf_deny_t;

typedef struct {
  logic [idscp_pkg::AxiIdW-1:0] id;
  logic [39:0] addr;
  logic [3:0] cache;
  longint unsigned cycle;
} sf_ax_t;

idscp_top_test sf_test = null;
longint unsigned sf_cycle = 0;
idscp_pkg::seg_attr_t sf_table[16];
sf_seg_t sf_seg_hist[16][$];
word_t sf_win_base;
word_t sf_win_size;
word_t sf_win_limit;
sf_win_t sf_win_hist[$];
sf_deny_t sf_denials[$];  // every denial of the run
sf_deny_t sf_deny_open[$];  // denials whose error event has not been seen
sf_ax_t sf_ar_q[$];
sf_ax_t sf_aw_q[$];
int sf_cmpd_exp[$];  // per cmpd grant: -1 no check, else the expected error bit
longint unsigned sf_fw_exp[$];  // cycles of the expected TCM firewall events
int unsigned sf_fw_exp_hart[$];
word_t sf_fw_exp_addr[$];
word_t sf_fmem[word_t];  // firewall words (DTCM) after the writes that were not blocked
longint unsigned sf_lsu_fw_cycle[$];  // the load-store unit's firewall events
word_t sf_lsu_fw_addr[$];
int unsigned sf_lsu_fw_hart[$];
int unsigned sf_errors = 0;
int unsigned sf_n_accept = 0;
int unsigned sf_n_deny = 0;
int unsigned sf_n_ax = 0;
int unsigned sf_n_blocked = 0;
int unsigned sf_n_written = 0;
int unsigned sf_n_cache[3];  // AXI transactions of segment 10 by AxCACHE: device, NC, cacheable
int unsigned sf_n_fw_commit = 0;  // firewall faults committed in the load-store unit's W stage
int unsigned sf_n_fw_emu = 0;  // events at the EMU's compute firewall port

function automatic void sf_error(string check_name, string msg);
  sf_errors++;
  if (sf_errors <= SfMaxErr)
    idscp_report::error("seg_fw_probe", $sformatf(
                        "check %s: cycle %0d: %s", check_name, sf_cycle, msg));
endfunction

function automatic idscp_pkg::seg_attr_t sf_seg_reset(int unsigned i);
  idscp_pkg::seg_attr_t a;
  a = '0;
  a.axi_base = 12'(i);
  a.device = 1'b1;
  return a;
endfunction

function automatic word_t sf_sat_limit(word_t base, word_t size);
  word_t sum = base + size;
  return (sum >= (word_t'(1) << (SfDtcmOffW + 1))) ? ((word_t'(1) << (SfDtcmOffW + 1)) - 1) : sum;
endfunction

function automatic void sf_reset();
  for (int unsigned i = 0; i < 16; i++) begin
    sf_table[i] = sf_seg_reset(i);
    sf_seg_hist[i].delete();
    sf_seg_hist[i].push_back('{cycle: 0, attr: sf_table[i]});
  end
  sf_win_base  = SfCfg.dtcm_bytes * 7 / 8;
  sf_win_size  = SfCfg.dtcm_bytes / 8;
  sf_win_limit = sf_sat_limit(sf_win_base, sf_win_size);
  sf_win_hist.delete();
  sf_win_hist.push_back('{cycle: 0, base: sf_win_base, limit: sf_win_limit});
  sf_denials.delete();
  sf_deny_open.delete();
  sf_ar_q.delete();
  sf_aw_q.delete();
  sf_cmpd_exp.delete();
  sf_fw_exp.delete();
  sf_fw_exp_hart.delete();
  sf_fw_exp_addr.delete();
  sf_fmem.delete();
  sf_lsu_fw_cycle.delete();
  sf_lsu_fw_addr.delete();
  sf_lsu_fw_hart.delete();
endfunction

function automatic bit sf_cmp_src(int unsigned s);
  return s inside {idscp_pkg::MEM_SRC_IC, idscp_pkg::MEM_SRC_DC, idscp_pkg::MEM_SRC_SB,
                   idscp_pkg::MEM_SRC_UNC};
endfunction

function automatic logic [3:0] sf_cache_of(idscp_pkg::seg_attr_t a);
  if (a.device) return idscp_axi_pkg::AXI_CACHE_DEVICE;
  if (a.cacheable) return idscp_axi_pkg::AXI_CACHE_NORMAL;
  return idscp_axi_pkg::AXI_CACHE_NORMAL_NC;
endfunction

function automatic bit sf_in_window(word_t addr);
  word_t off = addr - idscp_pkg::DtcmBase;
  return addr >= idscp_pkg::DtcmBase && addr < idscp_pkg::DtcmBase + SfCfg.dtcm_bytes &&
      off >= sf_win_base && off < sf_win_limit;
endfunction

// ---------------------------------------------------------------------------------------------
// Queries of the history for the scoreboard: cycles c0 .. c1 (inclusive).
// ---------------------------------------------------------------------------------------------
function automatic bit sf_seg_closed_between(int unsigned seg, longint unsigned c0,
                                             longint unsigned c1);
  for (int i = 0; i < sf_seg_hist[seg].size(); i++) begin
    longint unsigned from = sf_seg_hist[seg][i].cycle;
    longint unsigned upto = (i + 1 < sf_seg_hist[seg].size()) ? sf_seg_hist[seg][i+1].cycle - 1 :
        64'hFFFF_FFFF_FFFF_FFFF;
    if (upto >= c0 && from <= c1 && !sf_seg_hist[seg][i].attr.cmp_enable) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit sf_window_between(word_t addr, longint unsigned c0, longint unsigned c1);
  word_t off = addr - idscp_pkg::DtcmBase;
  if (addr < idscp_pkg::DtcmBase || addr >= idscp_pkg::DtcmBase + SfCfg.dtcm_bytes) return 1'b0;
  for (int i = 0; i < sf_win_hist.size(); i++) begin
    longint unsigned from = sf_win_hist[i].cycle;
    longint unsigned upto = (i + 1 < sf_win_hist.size()) ? sf_win_hist[i+1].cycle - 1 :
        64'hFFFF_FFFF_FFFF_FFFF;
    if (upto >= c0 && from <= c1 && off >= sf_win_hist[i].base && off < sf_win_hist[i].limit)
      return 1'b1;
  end
  return 1'b0;
endfunction

// A denial of a read of hart h covering addr (a fill names the critical doubleword of the line).
function automatic bit sf_denied_between(int unsigned h, word_t addr, longint unsigned c0,
                                         longint unsigned c1);
  foreach (sf_denials[i]) begin
    sf_deny_t d = sf_denials[i];
    if (d.hart == h && !d.write && d.cycle >= c0 && d.cycle <= c1 &&
        ((d.src == idscp_pkg::MEM_SRC_DC) ? (d.addr[31:5] == addr[31:5]) : (d.addr == addr)))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Firewall faults of the compute harts (from the scoreboard), matched with the load-store unit's
// firewall events at the end of the run (the event comes in the cycle after the fault's commit,
// after the scoreboard has seen the trap record).
int unsigned sf_fault_fw_hart[$];
word_t sf_fault_fw_addr[$];

function automatic int sf_take_lsu_fw(int unsigned h, word_t addr);
  foreach (sf_lsu_fw_cycle[i]) begin
    if (sf_lsu_fw_hart[i] == h && sf_lsu_fw_addr[i] == addr) begin
      sf_lsu_fw_cycle.delete(i);
      sf_lsu_fw_hart.delete(i);
      sf_lsu_fw_addr.delete(i);
      return 1;
    end
  end
  return 0;
endfunction

// ---------------------------------------------------------------------------------------------
// The cycle engine.
// ---------------------------------------------------------------------------------------------
function automatic void sf_accept(int unsigned s, idscp_pkg::mem_req_t r,
                                  idscp_pkg::seg_attr_t tab_a[16],
                                  idscp_pkg::seg_attr_t tab_a1[16]);
  int unsigned seg = r.addr[31:28];
  sf_n_accept++;
  if (sf_cmp_src(s) && !tab_a[seg].cmp_enable) begin
    sf_deny_t d = '{cycle: sf_cycle, src: s, hart: r.hart, addr: r.addr, write: r.write};
    sf_n_deny++;
    sf_denials.push_back(d);
    sf_deny_open.push_back(d);
  end else begin
    sf_ax_t x;
    x.id   = {3'(s), r.hart, r.epoch, r.tag};
    x.addr = {tab_a1[seg].axi_base, r.addr[27:0]};
    if (!r.write && r.burst) x.addr[2:0] = '0;
    x.cache = sf_cache_of(tab_a1[seg]);
    x.cycle = sf_cycle;
    if (r.write) sf_aw_q.push_back(x);
    else sf_ar_q.push_back(x);
  end
endfunction

function automatic void sf_channel(string ch, idscp_axi_pkg::axim_ax_t ax, ref sf_ax_t q[$]);
  sf_ax_t x;
  sf_n_ax++;
  if (q.size() == 0) begin
    sf_error("segfw_axi_order", $sformatf(
             "%s id 0x%0h addr 0x%010h without an accepted request", ch, ax.id, ax.addr));
    return;
  end
  x = q.pop_front();
  if (ax.id !== x.id || ax.addr !== x.addr)
    sf_error("segfw_axi_order", $sformatf(
             "%s id 0x%0h addr 0x%010h, the next accepted request (cycle %0d): 0x%0h 0x%010h",
             ch,
             ax.id,
             ax.addr,
             x.cycle,
             x.id,
             x.addr
             ));
  else if (ax.cache !== x.cache)
    sf_error("segfw_axcache", $sformatf(
             "%s id 0x%0h addr 0x%010h AxCACHE 0x%0h, the table of cycle %0d + 1 gives 0x%0h",
             ch,
             ax.id,
             ax.addr,
             ax.cache,
             x.cycle,
             x.cache
             ));
  if (ax.addr[31:28] == 4'hA) begin
    if (ax.cache == idscp_axi_pkg::AXI_CACHE_DEVICE) sf_n_cache[0]++;
    else if (ax.cache == idscp_axi_pkg::AXI_CACHE_NORMAL_NC) sf_n_cache[1]++;
    else sf_n_cache[2]++;
  end
endfunction

function automatic void sf_tcm_grant(idscp_pkg::tcm_req_t r);
  word_t wa = {r.addr[31:2], 2'b00};
  bit dtcm = wa >= idscp_pkg::DtcmBase && wa < idscp_pkg::DtcmBase + SfCfg.dtcm_bytes;
  bit wr = r.op inside {idscp_pkg::TCM_OP_WRITE, idscp_pkg::TCM_OP_AMO, idscp_pkg::TCM_OP_SC};
  if (!(dtcm && wr)) begin
    sf_cmpd_exp.push_back(-1);
    return;
  end
  if (sf_in_window(wa)) begin
    sf_n_blocked++;
    sf_cmpd_exp.push_back(1);
    sf_fw_exp.push_back(sf_cycle + 1);
    sf_fw_exp_hart.push_back(r.hart);
    sf_fw_exp_addr.push_back(r.addr);
  end else begin
    logic [3:0] be4 = r.addr[2] ? r.be[7:4] : r.be[3:0];
    word_t wd = r.addr[2] ? r.wdata[63:32] : r.wdata[31:0];
    sf_cmpd_exp.push_back(0);
    if (r.op == idscp_pkg::TCM_OP_WRITE && be4 != '0) begin
      word_t v = sf_fmem.exists(wa) ? sf_fmem[wa] : '0;
      for (int i = 0; i < 4; i++) if (be4[i]) v[8*i+:8] = wd[8*i+:8];
      sf_fmem[wa] = v;
      sf_n_written++;
    end
  end
endfunction

always @(posedge u_tb.clk_core or negedge u_tb.sys_if.rst_core_n) begin
  if (!u_tb.sys_if.rst_core_n) begin
    sf_cycle = 0;
    if (sf_test != null) sf_reset();
  end else if (sf_test != null) begin
    idscp_pkg::seg_attr_t tab_a[16];
    idscp_pkg::rb_req_t   sr;
    idscp_pkg::rb_req_t   tr;
    sf_cycle++;
    tab_a = sf_table;
    // Segment-table write accepted in this cycle: the table of the next cycle.
    sr = u_tb.u_dut.segment_req;
    if (u_tb.u_dut.segment_req_valid && u_tb.u_dut.segment_req_ready && sr.write &&
        sr.master == idscp_pkg::RB_MST_CC && sr.addr[11:0] < 12'h040) begin
      automatic int unsigned i = sr.addr[5:2];
      automatic
      word_t
      v = word_t'(sf_table[i].axi_base) | (word_t'(sf_table[i].cacheable) << 16) |
          (word_t'(sf_table[i].device) << 17) | (word_t'(sf_table[i].cmp_enable) << 18);
      for (int b = 0; b < 4; b++) if (sr.strb[b]) v[8*b+:8] = sr.wdata[8*b+:8];
      sf_table[i].axi_base = v[11:0];
      sf_table[i].cacheable = v[16];
      sf_table[i].device = v[17];
      sf_table[i].cmp_enable = v[18];
      sf_seg_hist[i].push_back('{cycle: sf_cycle + 1, attr: sf_table[i]});
    end
    // Requests accepted by the AXI manager in this cycle.
    for (int unsigned s = 0; s < idscp_pkg::NumMemSrcs; s++) begin
      if (u_tb.u_dut.mem_req_valid[s] && u_tb.u_dut.mem_req_ready[s])
        sf_accept(s, u_tb.u_dut.mem_req[s], tab_a, sf_table);
    end
    if (u_tb.u_dut.m_ar_valid_o && u_tb.u_dut.m_ar_ready_i)
      sf_channel("AR", u_tb.u_dut.m_ar_o, sf_ar_q);
    if (u_tb.u_dut.m_aw_valid_o && u_tb.u_dut.m_aw_ready_i)
      sf_channel("AW", u_tb.u_dut.m_aw_o, sf_aw_q);
    // The AXI manager's error events: every one a denial that is still open.
    if (u_tb.u_dut.err_axim.valid) begin
      automatic idscp_pkg::err_event_t e = u_tb.u_dut.err_axim;
      automatic int found = -1;
      foreach (sf_deny_open[k]) begin
        if (found < 0 && e.syndrome[2:0] == 3'd4 && e.hart == sf_deny_open[k].hart &&
            e.addr == sf_deny_open[k].addr && e.syndrome[3] == sf_deny_open[k].write)
          found = k;
      end
      if (found < 0)
        sf_error("segfw_deny_event", $sformatf(
                 "AXI manager event cause %0d hart %0d addr 0x%08h without a denied request",
                 e.syndrome[2:0],
                 e.hart,
                 e.addr
                 ));
      else sf_deny_open.delete(found);
    end
    // TCM: the cmpd response of a grant two cycles ago, the firewall event of the last cycle's
    // grant, then this cycle's grant against the window of this cycle.
    if (u_tb.u_dut.cmpd_rsp_valid) begin
      if (sf_cmpd_exp.size() == 0) sf_error("segfw_fw_block", "cmpd response without a grant");
      else begin
        automatic int e = sf_cmpd_exp.pop_front();
        if (e >= 0 && u_tb.u_dut.cmpd_rsp.error !== 1'(e))
          sf_error("segfw_fw_block", $sformatf(
                   "cmpd write response error %0d, the window of its grant gives %0d",
                   u_tb.u_dut.cmpd_rsp.error,
                   e
                   ));
      end
    end
    if (u_tb.u_dut.err_tcm_fw.valid) begin
      if (sf_fw_exp.size() == 0 || sf_fw_exp[0] != sf_cycle)
        sf_error("segfw_fw_event", $sformatf(
                 "TCM firewall event hart %0d addr 0x%08h unexpected",
                 u_tb.u_dut.err_tcm_fw.hart,
                 u_tb.u_dut.err_tcm_fw.addr
                 ));
      else begin
        if (u_tb.u_dut.err_tcm_fw.hart != sf_fw_exp_hart[0] ||
            u_tb.u_dut.err_tcm_fw.addr != sf_fw_exp_addr[0] ||
            u_tb.u_dut.err_tcm_fw.src != idscp_pkg::ERR_SRC_FIREWALL)
          sf_error("segfw_fw_event", $sformatf(
                   "TCM firewall event hart %0d addr 0x%08h, %s",
                   u_tb.u_dut.err_tcm_fw.hart,
                   u_tb.u_dut.err_tcm_fw.addr,
                   $sformatf(
                       "expected hart %0d addr 0x%08h", sf_fw_exp_hart[0], sf_fw_exp_addr[0]
                   )
                   ));
        void'(sf_fw_exp.pop_front());
        void'(sf_fw_exp_hart.pop_front());
        void'(sf_fw_exp_addr.pop_front());
      end
    end else if (sf_fw_exp.size() != 0 && sf_fw_exp[0] == sf_cycle) begin
      sf_error("segfw_fw_event", $sformatf(
               "no TCM firewall event for the blocked write of %s %0d", "hart", sf_fw_exp_hart[0]));
      void'(sf_fw_exp.pop_front());
      void'(sf_fw_exp_hart.pop_front());
      void'(sf_fw_exp_addr.pop_front());
    end
    if (u_tb.u_dut.cmpd_req_valid && u_tb.u_dut.cmpd_req_ready) sf_tcm_grant(u_tb.u_dut.cmpd_req);
    // Window write accepted in this cycle: it acts on the grants of the next cycle.
    tr = u_tb.u_dut.tcmcfg_req;
    if (u_tb.u_dut.tcmcfg_req_valid && u_tb.u_dut.tcmcfg_req_ready && tr.write &&
        tr.master == idscp_pkg::RB_MST_CC &&
        (tr.addr[11:0] == 12'h000 || tr.addr[11:0] == 12'h004)) begin
      automatic word_t v = (tr.addr[11:0] == 12'h000) ? sf_win_base : sf_win_size;
      for (int b = 0; b < 4; b++) if (tr.strb[b]) v[8*b+:8] = tr.wdata[8*b+:8];
      if (tr.addr[11:0] == 12'h000) sf_win_base = v & ((word_t'(1) << SfDtcmOffW) - 4);
      else sf_win_size = v & ((word_t'(1) << (SfDtcmOffW + 1)) - 4);
      sf_win_limit = sf_sat_limit(sf_win_base, sf_win_size);
      sf_win_hist.push_back('{cycle: sf_cycle + 1, base: sf_win_base, limit: sf_win_limit});
    end
    // The load-store unit's firewall events (precise faults), counted also where the load-store
    // unit commits the fault and where the EMU receives the event.
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.w_fw_commit) sf_n_fw_commit++;
    if (u_tb.u_dut.u_periph.u_emu.events_i[idscp_pkg::ERR_PORT_CMP_FW].valid) sf_n_fw_emu++;
    if (u_tb.u_dut.err_cmp_fw.valid) begin
      sf_lsu_fw_cycle.push_back(sf_cycle);
      sf_lsu_fw_addr.push_back(u_tb.u_dut.err_cmp_fw.addr);
      sf_lsu_fw_hart.push_back(u_tb.u_dut.err_cmp_fw.hart);
    end
  end
end
