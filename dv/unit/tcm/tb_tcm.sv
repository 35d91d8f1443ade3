// tb_tcm: unit test of idscp_tcm_top against a reference model written from the TCM chapter.
// The bench drives the five TCM ports, the TCMCFG register port and resv_clear_i at the falling
// clock edge and samples every output shortly after it. The reference model predicts, per cycle:
//   ready of every port (decode, error answers, RAM busy cycles after read-modify-write and AMO,
//   fixed priority ccd > cci > ext > cmpd > cmpi, wait counters and the starvation limit L),
//   the response of every grant at g+2 (reference memory with SECDED flip masks, AMO functions,
//   LR/SC reservations, firewall window), firewall events at g+1, ITCM, DTCM bank 0 and DTCM
//   bank 1 events at g+2 on their own outputs, the register block (strobes, lock, clamp, denied
//   writes, scrubber fields and status) and the init engine timing; the scrubber (walk order and
//   timing, events at read + 2, write-back lanes and data, cancellation by colliding writes,
//   demand write-backs, count) and the injection inputs (flipped lane, done cycle).
// SECDED errors are injected by flipping codeword bits of the RAM model by hierarchical access
// and through inj_i; expected syndromes and codewords come from the bench's own (39,32) model
// (its column table, not the RTL's package or cells).
// Phases: init and read-all, registers, random traffic, starvation bounds with two limits,
// read-modify-write and AMO busy cycles, firewall and lock, LR/SC contention, directed and random
// SECDED errors with the double-bit latency measurement, injection, scrubber, reset under traffic.
`include "idscp_tb_cfg.svh"

module tb_tcm;

  import idscp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned ItcmRows = Cfg.itcm_bytes / 8;
  localparam int unsigned BankWords = Cfg.dtcm_bytes / 8;
  localparam int unsigned DtcmLog2 = $clog2(Cfg.dtcm_bytes);
  localparam int unsigned InitEdges = ((ItcmRows > BankWords) ? ItcmRows : BankWords) + 1;
  localparam int unsigned NP = 5;
  localparam int unsigned MaxCycles = 400_000;

  // Port indices in fixed priority order.
  localparam int P_CCD = 0;
  localparam int P_CCI = 1;
  localparam int P_EXT = 2;
  localparam int P_CMPD = 3;
  localparam int P_CMPI = 4;
  // RAM indices.
  localparam int R_ITCM = 0;
  localparam int R_B0 = 1;
  localparam int R_B1 = 2;

  // Stimulus modes.
  localparam int M_IDLE = 0;
  localparam int M_RANDOM = 1;
  localparam int M_STARVE = 2;
  localparam int M_RESV = 3;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  logic [NP-1:0] req_valid;
  logic [NP-1:0] req_ready;
  tcm_req_t [NP-1:0] req;
  logic [NP-1:0] rsp_valid;
  tcm_rsp_t [NP-1:0] rsp;
  logic rb_valid;
  logic rb_ready;
  rb_req_t rb_req;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic [N-1:0] resv_clear;
  fw_window_t fw_window;
  logic init_done;
  err_event_t err_itcm;
  err_event_t err_dtcm[2];
  err_event_t err_scrub;
  err_event_t err_fw;
  inj_ctrl_t [2:0] inj;
  logic [2:0] inj_done;

  idscp_tcm_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ccd_req_valid_i (req_valid[P_CCD]),
      .ccd_req_ready_o (req_ready[P_CCD]),
      .ccd_req_i       (req[P_CCD]),
      .ccd_rsp_valid_o (rsp_valid[P_CCD]),
      .ccd_rsp_o       (rsp[P_CCD]),
      .cci_req_valid_i (req_valid[P_CCI]),
      .cci_req_ready_o (req_ready[P_CCI]),
      .cci_req_i       (req[P_CCI]),
      .cci_rsp_valid_o (rsp_valid[P_CCI]),
      .cci_rsp_o       (rsp[P_CCI]),
      .ext_req_valid_i (req_valid[P_EXT]),
      .ext_req_ready_o (req_ready[P_EXT]),
      .ext_req_i       (req[P_EXT]),
      .ext_rsp_valid_o (rsp_valid[P_EXT]),
      .ext_rsp_o       (rsp[P_EXT]),
      .cmpd_req_valid_i(req_valid[P_CMPD]),
      .cmpd_req_ready_o(req_ready[P_CMPD]),
      .cmpd_req_i      (req[P_CMPD]),
      .cmpd_rsp_valid_o(rsp_valid[P_CMPD]),
      .cmpd_rsp_o      (rsp[P_CMPD]),
      .cmpi_req_valid_i(req_valid[P_CMPI]),
      .cmpi_req_ready_o(req_ready[P_CMPI]),
      .cmpi_req_i      (req[P_CMPI]),
      .cmpi_rsp_valid_o(rsp_valid[P_CMPI]),
      .cmpi_rsp_o      (rsp[P_CMPI]),
      .rb_req_valid_i  (rb_valid),
      .rb_req_ready_o  (rb_ready),
      .rb_req_i        (rb_req),
      .rb_rsp_valid_o  (rb_rsp_valid),
      .rb_rsp_o        (rb_rsp),
      .resv_clear_i    (resv_clear),
      .fw_window_o     (fw_window),
      .init_done_o     (init_done),
      .err_itcm_o      (err_itcm),
      .err_dtcm0_o     (err_dtcm[0]),
      .err_dtcm1_o     (err_dtcm[1]),
      .err_scrub_o     (err_scrub),
      .err_fw_o        (err_fw),
      .inj_i           (inj),
      .inj_done_o      (inj_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_tcm: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------------------------
  logic [63:0] m_itcm[ItcmRows];
  logic [38:0] f_itcm[ItcmRows][2];  // flip mask per lane relative to a valid codeword
  logic [31:0] m_dtcm[2][BankWords];
  logic [38:0] f_dtcm[2][BankWords];
  bit resv_v[N+1];
  logic [29:0] resv_a[N+1];
  int unsigned busy_cnt[3];
  int unsigned wcnt[3][NP];
  int unsigned lim;  // starvation limit in use
  int unsigned lim_pend;
  int lim_due;  // cycle from which lim_pend applies, -1 none
  logic [31:0] win_base;
  logic [31:0] win_size;
  logic [31:0] r_base;
  logic [31:0] r_size;
  bit r_lock;
  logic [7:0] r_starve;
  logic [31:0] r_scrub;
  bit exp_init;
  int unsigned edges_since_rst;

  // Expected responses and events, keyed by cycle.
  tcm_rsp_t exp_rsp[NP][int];
  logic [63:0] exp_mask[NP][int];
  err_event_t exp_fw[int];
  err_event_t exp_itcm[int];
  err_event_t dt_new[2][int];
  err_event_t exp_scrub[int];
  bit exp_inj[3][int];
  bit exp_rb_v;
  rb_rsp_t exp_rb;
  bit exp_rb_chk_data;

  // Stimulus state.
  int mode;
  int unsigned rate[NP];
  bit have[NP];
  tcm_req_t cur[NP];
  tcm_req_t dq[NP][$];
  int unsigned wait_now[NP];
  int unsigned max_wait[NP];
  int unsigned grants[NP];
  tcm_rsp_t last_rsp[NP];
  int unsigned last_gnt[NP];
  int unsigned last_rsp_cycle[NP];
  int unsigned rsp_count[NP];
  bit rb_have;
  rb_req_t rb_cur;
  rb_rsp_t rb_last;
  logic [N-1:0] resv_clear_next;
  int unsigned inject_rate;  // per mille per cycle, random SECDED phase
  int unsigned last_wr[int];  // cycle of the last write grant per hot word key
  int unsigned n_ce;
  int unsigned n_ue;
  int unsigned n_fw;
  int unsigned n_sc_ok;
  int unsigned n_sc_fail;
  int unsigned n_amo;
  // Scrubber model.
  bit sc_en;
  int unsigned sc_int;
  int sc_pos_ram;
  int unsigned sc_pos_idx;
  logic [1:0] sc_ent[3];
  int unsigned sc_ent_idx[3];
  int unsigned sc_count;
  int sc_next;  // expected cycle of the next walk read (quiet mode), -1 unknown
  bit sc_quiet;  // no port traffic: the walk timing is checked exactly
  bit sc_fill_v[3];
  logic [1:0] sc_fill_l[3];
  int unsigned sc_fill_idx[3];
  int sc_last_ram;
  int unsigned last_sc_rd_cycle;
  int unsigned sc_last_idx;
  int unsigned sc_count_snap;
  logic [31:0] sc_pos_snap;
  int unsigned n_sc_rd;
  int unsigned n_sc_wb;
  int unsigned n_sc_ce;
  int unsigned n_sc_ue;
  int unsigned n_sc_cancel;
  // Injection model: armed control per RAM.
  inj_ctrl_t inj_drv[3];
  int unsigned n_inj;
  bit chk_events_none;

  // Double-bit latency measurement.
  int meas_ram;
  int unsigned meas_idx;
  int meas_read_cycle;
  int meas_lat_itcm;
  int meas_lat_dtcm;

  // ---------------------------------------------------------------------------------------------
  // SECDED reference: syndrome of a flip mask from the parity-check matrix of the (39,32) code.
  // ---------------------------------------------------------------------------------------------
  // The bench's own copy of the code's data columns (data bit 0 first); check bit r has the unit
  // column r. Codeword: data bits 0..31, check bits 32..38.
  localparam logic [6:0] TbCol[32] = '{
      7'h0B,
      7'h13,
      7'h23,
      7'h0D,
      7'h15,
      7'h25,
      7'h45,
      7'h19,
      7'h29,
      7'h49,
      7'h31,
      7'h51,
      7'h61,
      7'h0E,
      7'h16,
      7'h26,
      7'h46,
      7'h1A,
      7'h2A,
      7'h4A,
      7'h32,
      7'h52,
      7'h62,
      7'h1C,
      7'h2C,
      7'h4C,
      7'h34,
      7'h54,
      7'h64,
      7'h58,
      7'h68,
      7'h70
  };

  function automatic logic [6:0] syn_of(input logic [38:0] f);
    logic [6:0] s;
    s = '0;
    for (int j = 0; j < 32; j++) if (f[j]) s ^= TbCol[j];
    for (int r = 0; r < 7; r++) if (f[32+r]) s ^= 7'(1 << r);
    return s;
  endfunction

  // Encoder of the bench: check bit r is the parity of the data bits whose column has bit r set.
  function automatic logic [38:0] tb_enc(input logic [31:0] d);
    logic [6:0] c;
    c = '0;
    for (int j = 0; j < 32; j++) if (d[j]) c ^= TbCol[j];
    return {c, d};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request decode of the reference model
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit errans;  // answered with error, no RAM access, granted independent of arbitration
    bit fw_ev;  // firewall event
    bit fw_blk;  // arbitrated, nothing performed, error response (private window)
    int ram;
    int unsigned idx;  // row (ITCM) or bank word index
    logic [31:0] off;
  } dec_t;

  function automatic bit in_window(input logic [31:0] off);
    logic [32:0] lo;
    logic [32:0] hi;
    lo = {1'b0, win_base};
    hi = {1'b0, win_base} + {1'b0, win_size};
    return ({1'b0, off & ~32'h3} >= lo) && ({1'b0, off & ~32'h3} < hi);
  endfunction

  function automatic dec_t decode(input int p, input tcm_req_t r);
    dec_t d;
    bit   itcm;
    bit   dtcm;
    bit   wr_like;
    d.errans = 0;
    d.fw_ev = 0;
    d.fw_blk = 0;
    d.ram = -1;
    d.idx = 0;
    d.off = {12'h0, r.addr[19:0]};
    itcm = (r.addr[31:20] == 12'h000);
    dtcm = (r.addr[31:20] == 12'h001);
    wr_like = (r.op == TCM_OP_WRITE) || (r.op == TCM_OP_AMO) || (r.op == TCM_OP_SC);
    if (itcm && (d.off < Cfg.itcm_bytes)) begin
      d.ram = R_ITCM;
      d.idx = d.off[19:3];
    end else if (dtcm && (d.off < Cfg.dtcm_bytes)) begin
      d.ram = d.off[DtcmLog2-1] ? R_B1 : R_B0;
      d.idx = (d.off & ((Cfg.dtcm_bytes / 2) - 1)) >> 2;
    end else begin
      d.errans = 1;
    end
    if (r.op > TCM_OP_SC) d.errans = 1;
    if ((r.op == TCM_OP_AMO) && (r.amo > AMO_MAXU)) d.errans = 1;
    if ((p == P_CCI) || (p == P_CMPI)) begin
      if (dtcm || (r.op != TCM_OP_READ)) d.errans = 1;
    end
    if ((r.op == TCM_OP_AMO) || (r.op == TCM_OP_LR) || (r.op == TCM_OP_SC)) begin
      if ((p == P_CCD) || (p == P_EXT) || itcm || (r.addr[1:0] != 0)) d.errans = 1;
    end
    if ((p == P_CMPD) && itcm && wr_like) begin
      d.errans = 1;
      d.fw_ev  = 1;
    end
    if (!d.errans && (p == P_CMPD) && (d.ram != R_ITCM) && wr_like && in_window(d.off)) begin
      d.fw_blk = 1;
      d.fw_ev  = 1;
    end
    return d;
  endfunction

  function automatic bit is_rmw(input dec_t d, input tcm_req_t r);
    if (d.errans || d.fw_blk || (r.op != TCM_OP_WRITE)) return 0;
    if (d.ram == R_ITCM) begin
      return ((r.be[3:0] != 0) && (r.be[3:0] != 4'hF)) || ((r.be[7:4] != 0) && (r.be[7:4] != 4'hF));
    end
    return (r.be[4*r.addr[2]+:4] != 0) && (r.be[4*r.addr[2]+:4] != 4'hF);
  endfunction

  function automatic logic [31:0] amo_f(input amo_op_e f, input logic [31:0] a,
                                        input logic [31:0] b);
    case (f)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_XOR:  return a ^ b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_MIN:  return ($signed(a) < $signed(b)) ? a : b;
      AMO_MAX:  return ($signed(a) > $signed(b)) ? a : b;
      AMO_MINU: return (a < b) ? a : b;
      default:  return (a > b) ? a : b;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] nw,
                                        input logic [3:0] be);
    logic [31:0] m;
    m = old;
    for (int i = 0; i < 4; i++) if (be[i]) m[8*i+:8] = nw[8*i+:8];
    return m;
  endfunction

  // Clear every reservation on a word address (a write of the word at its grant).
  function automatic void resv_kill(input logic [29:0] wa);
    for (int h = 1; h <= N; h++) if (resv_v[h] && (resv_a[h] == wa)) resv_v[h] = 0;
  endfunction

  function automatic void add_dt_event(input int b, input int unsigned due, input err_event_t e);
    if (dt_new[b].exists(due)) fail("model: two DTCM events of one bank in one cycle");
    dt_new[b][due] = e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scrubber and injection model
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] sc_pos_addr();
    case (sc_pos_ram)
      R_ITCM:  return ItcmBase + (sc_pos_idx << 3);
      R_B0:    return DtcmBase + (sc_pos_idx << 2);
      default: return DtcmBase + Cfg.dtcm_bytes / 2 + (sc_pos_idx << 2);
    endcase
  endfunction

  // A write granted now removes the lane from a pending write-back of the same word.
  function automatic void sc_kill(input int ram, input int unsigned idx, input int lane);
    if ((sc_ent[ram][lane] != 0) && (sc_ent_idx[ram] == idx)) begin
      sc_ent[ram][lane] = 0;
      n_sc_cancel++;
    end
    if (sc_fill_v[ram] && (sc_fill_idx[ram] == idx)) sc_fill_l[ram][lane] = 0;
  endfunction

  // A demand read with correctable lanes: queued for a write-back in the next cycle when enabled.
  function automatic void demand_fill(input int ram, input int unsigned idx, input logic [1:0] fix);
    if (!sc_en || (fix == 0)) return;
    sc_fill_v[ram]   = 1;
    sc_fill_l[ram]   = fix;
    sc_fill_idx[ram] = idx;
  endfunction

  function automatic logic [38:0] inj_mask(input inj_ctrl_t c);
    logic [38:0] m;
    m = '0;
    if (c.bit_a < 39) m[c.bit_a] = 1;
    if (c.two && (c.bit_b < 39)) m[c.bit_b] = 1;
    return m;
  endfunction

  // A write of lanes (offset cycles after the grant): an armed control flips the lowest lane.
  function automatic void inj_on_write(input int ram, input int unsigned idx,
                                       input logic [1:0] lanes, input int unsigned offset);
    int l;
    if (!inj_drv[ram].armed || (exp_inj[ram].size() != 0) || (lanes == 0)) return;
    l = lanes[0] ? 0 : 1;
    if (ram == R_ITCM) f_itcm[idx][l] ^= inj_mask(inj_drv[ram]);
    else f_dtcm[ram-1][idx] ^= inj_mask(inj_drv[ram]);
    exp_inj[ram][cycle+offset] = 1;
    n_inj++;
  endfunction

  // Scrubber activity of this cycle, from the scrubber's grants (probed): walk reads are checked
  // against the model position and timing, write-backs against the model's entry and data.
  task automatic scrub_model();
    bit rd_now;
    rd_now = 0;
    for (int r = 0; r < 3; r++) begin
      if (sc_fill_v[r]) begin
        sc_fill_v[r] = 0;
        if ((sc_ent[r] == 0) && !(u_dut.scrub_gnt[r] && (u_dut.scrub_req[r].lane_wr == 0)) &&
            (sc_fill_l[r] != 0)) begin
          sc_ent[r] = sc_fill_l[r];
          sc_ent_idx[r] = sc_fill_idx[r];
        end
      end
    end
    for (int r = 0; r < 3; r++) begin
      idscp_tcm_pkg::tcm_dreq_t q;
      if (!u_dut.scrub_gnt[r]) continue;
      q = u_dut.scrub_req[r];
      if (q.lane_wr != 0) begin
        if ((q.lane_wr != sc_ent[r]) || (q.idx != sc_ent_idx[r]))
          fail($sformatf(
               "scrub write-back RAM %0d idx %0d lanes %b, expected idx %0d lanes %b",
               r,
               q.idx,
               q.lane_wr,
               sc_ent_idx[r],
               sc_ent[r]
               ));
        for (int l = 0; l < 2; l++) begin
          if (!q.lane_wr[l]) continue;
          if (r == R_ITCM) begin
            if (q.wdata[l] != m_itcm[q.idx][32*l+:32]) fail("scrub write-back data (ITCM)");
            f_itcm[q.idx][l] = '0;
          end else begin
            if (q.wdata[0] != m_dtcm[r-1][q.idx]) fail("scrub write-back data (DTCM)");
            f_dtcm[r-1][q.idx] = '0;
          end
          sc_count++;
        end
        inj_on_write(r, q.idx, q.lane_wr, 0);
        sc_ent[r] = 0;
        n_sc_wb++;
        if (sc_quiet && (sc_next >= 0) && (r == sc_pos_ram) && (sc_next <= int'(cycle)))
          sc_next = cycle + 1;
      end else begin
        err_event_t ev;
        int nel[2];
        logic [6:0] sy[2];
        int nl;
        if ((r != sc_pos_ram) || (q.idx != sc_pos_idx))
          fail($sformatf(
               "scrub read RAM %0d idx %0d, expected RAM %0d idx %0d",
               r,
               q.idx,
               sc_pos_ram,
               sc_pos_idx
               ));
        if (sc_quiet && (sc_next >= 0) && (int'(cycle) != sc_next))
          fail($sformatf("scrub read at cycle %0d, expected %0d", cycle, sc_next));
        if (sc_ent[r] != 0) fail("scrub read while the RAM's write-back is pending");
        rd_now = 1;
        n_sc_rd++;
        sc_last_ram = r;
        sc_last_idx = q.idx;
        last_sc_rd_cycle = cycle;
        nl = (r == R_ITCM) ? 2 : 1;
        for (int l = 0; l < 2; l++) begin
          logic [38:0] f;
          f = '0;
          if (l < nl) f = (r == R_ITCM) ? f_itcm[q.idx][l] : f_dtcm[r-1][q.idx];
          nel[l] = $countones(f);
          sy[l]  = syn_of(f);
          if (nel[l] == 1) sc_ent[r][l] = 1;
        end
        sc_ent_idx[r] = q.idx;
        if ((nel[0] != 0) || (nel[1] != 0)) begin
          ev = '0;
          ev.valid = 1;
          ev.src = (r == R_ITCM) ? ERR_SRC_ITCM : ERR_SRC_DTCM;
          ev.sev = ((nel[0] >= 2) || (nel[1] >= 2)) ? SEV_UNCORRECTED : SEV_CORRECTED;
          ev.hart = '0;
          ev.addr = sc_pos_addr() + (((r == R_ITCM) && (nel[0] == 0)) ? 32'h4 : 32'h0);
          ev.syndrome = (r == R_ITCM) ? {1'b0, sy[1], 1'b0, sy[0]} : {9'h0, sy[0]};
          exp_scrub[cycle+2] = ev;
          if (ev.sev == SEV_CORRECTED) n_sc_ce++;
          else n_sc_ue++;
        end
        // Advance the model position.
        if (sc_pos_idx == ((r == R_ITCM) ? ItcmRows - 1 : BankWords - 1)) begin
          sc_pos_idx = 0;
          sc_pos_ram = (r + 1) % 3;
        end else sc_pos_idx++;
        sc_next = cycle + ((sc_int > 2) ? sc_int : 2);
      end
    end
    if (sc_quiet && sc_en && (sc_next >= 0) && (int'(cycle) == sc_next) && !rd_now) begin
      // Blocked only by the write-back of the RAM the walk reads next.
      if (sc_ent[sc_pos_ram] == 0) fail($sformatf("scrub read missing at cycle %0d", cycle));
      sc_next = cycle + 1;
    end
  endtask

  // Perform a granted request on the reference model; returns the expected response.
  function automatic void perform(input int p, input tcm_req_t r, input dec_t d, input bit sc_ok_in,
                                  output tcm_rsp_t e, output logic [63:0] mask);
    logic [31:0] w;
    logic [38:0] f;
    int ne;
    logic [6:0] s;
    int b;
    logic [29:0] wa;
    e = '0;
    e.tag = r.tag;
    mask = '1;
    wa = r.addr[31:2];
    if (d.errans || d.fw_blk) begin
      e.error   = 1;
      e.sc_fail = (r.op == TCM_OP_SC);
      e.rdata   = '0;
      if (d.fw_ev) begin
        err_event_t fe;
        fe = '0;
        fe.valid = 1;
        fe.src = ERR_SRC_FIREWALL;
        fe.sev = SEV_UNCORRECTED;
        fe.hart = r.hart;
        fe.addr = r.addr;
        exp_fw[cycle+1] = fe;
        n_fw++;
      end
      return;
    end
    if (d.ram == R_ITCM) begin
      logic       [6:0] sy  [2];
      int               nel [2];
      bit               rd_l[2];
      err_event_t       ie;
      for (int l = 0; l < 2; l++) begin
        nel[l]  = $countones(f_itcm[d.idx][l]);
        sy[l]   = syn_of(f_itcm[d.idx][l]);
        rd_l[l] = (r.op == TCM_OP_READ) || ((r.be[4*l+:4] != 0) && (r.be[4*l+:4] != 4'hF));
        if (!rd_l[l]) begin
          nel[l] = 0;
          sy[l]  = '0;
        end
      end
      if (r.op == TCM_OP_READ) begin
        logic [1:0] fix;
        e.rdata = m_itcm[d.idx];
        for (int l = 0; l < 2; l++) begin
          fix[l] = (nel[l] == 1);
          if (nel[l] >= 2) begin
            mask[32*l+:32] = '0;
            if (r.be[4*l+:4] != 0) e.poison = 1;
          end
        end
        demand_fill(R_ITCM, d.idx, fix);
      end else begin
        logic [1:0] wg;
        logic [1:0] wg1;
        wg   = '0;
        wg1  = '0;
        mask = '0;
        for (int l = 0; l < 2; l++) begin
          logic [3:0] bl;
          bl = r.be[4*l+:4];
          if (bl != 0) begin
            last_wr[wkey(R_ITCM, d.idx)] = cycle;
            sc_kill(R_ITCM, d.idx, l);
          end
          if (bl == 4'hF) begin
            m_itcm[d.idx][32*l+:32] = r.wdata[32*l+:32];
            f_itcm[d.idx][l] = '0;
            wg[l] = 1;
          end else if (bl != 0) begin
            if (nel[l] >= 2) begin
              e.error  = 1;
              e.poison = 1;
            end else begin
              m_itcm[d.idx][32*l+:32] = merge(m_itcm[d.idx][32*l+:32], r.wdata[32*l+:32], bl);
              f_itcm[d.idx][l] = '0;
              wg1[l] = 1;
            end
          end
        end
        inj_on_write(R_ITCM, d.idx, (wg != 0) ? wg : wg1, (wg != 0) ? 0 : 1);
      end
      if ((nel[0] != 0) || (nel[1] != 0)) begin
        ie = '0;
        ie.valid = 1;
        ie.src = ERR_SRC_ITCM;
        ie.sev = ((nel[0] >= 2) || (nel[1] >= 2)) ? SEV_UNCORRECTED : SEV_CORRECTED;
        ie.hart = r.hart;
        ie.addr = ItcmBase + (d.off & ~32'h7) + ((nel[0] == 0) ? 32'h4 : 32'h0);
        ie.syndrome = {1'b0, sy[1], 1'b0, sy[0]};
        exp_itcm[cycle+2] = ie;
        if (ie.sev == SEV_CORRECTED) n_ce++;
        else n_ue++;
      end
      return;
    end
    // DTCM word
    b  = (d.ram == R_B1) ? 1 : 0;
    w  = m_dtcm[b][d.idx];
    f  = f_dtcm[b][d.idx];
    ne = $countones(f);
    s  = syn_of(f);
    begin
      bit rd;
      logic [3:0] bl;
      bl = r.be[4*r.addr[2]+:4];
      rd = (r.op == TCM_OP_READ) || (r.op == TCM_OP_LR) || (r.op == TCM_OP_AMO) ||
          ((r.op == TCM_OP_WRITE) && (bl != 0) && (bl != 4'hF));
      if (rd && (ne != 0)) begin
        err_event_t de;
        de = '0;
        de.valid = 1;
        de.src = ERR_SRC_DTCM;
        de.sev = (ne >= 2) ? SEV_UNCORRECTED : SEV_CORRECTED;
        de.hart = r.hart;
        de.addr = DtcmBase + (d.off & ~32'h3);
        de.syndrome = {9'h0, s};
        add_dt_event(b, cycle + 2, de);
        if (de.sev == SEV_CORRECTED) n_ce++;
        else n_ue++;
      end
      case (r.op)
        TCM_OP_READ, TCM_OP_LR: begin
          e.rdata = {w, w};
          demand_fill(d.ram, d.idx, {1'b0, ne == 1});
          if (ne >= 2) begin
            mask = '0;
            if ((r.op == TCM_OP_LR) || (bl != 0)) e.poison = 1;
          end
          if (r.op == TCM_OP_LR) begin
            resv_v[r.hart] = 1;
            resv_a[r.hart] = wa;
          end
        end
        TCM_OP_WRITE: begin
          mask = '0;
          if (bl != 0) begin
            resv_kill(wa);
            last_wr[wkey(d.ram, d.idx)] = cycle;
            sc_kill(d.ram, d.idx, 0);
          end
          if (bl == 4'hF) begin
            m_dtcm[b][d.idx] = r.wdata[32*r.addr[2]+:32];
            f_dtcm[b][d.idx] = '0;
            inj_on_write(d.ram, d.idx, 2'b01, 0);
          end else if (bl != 0) begin
            if (ne >= 2) begin
              e.error  = 1;
              e.poison = 1;
            end else begin
              m_dtcm[b][d.idx] = merge(w, r.wdata[32*r.addr[2]+:32], bl);
              f_dtcm[b][d.idx] = '0;
              inj_on_write(d.ram, d.idx, 2'b01, 1);
            end
          end
        end
        TCM_OP_AMO: begin
          n_amo++;
          resv_kill(wa);
          last_wr[wkey(d.ram, d.idx)] = cycle;
          sc_kill(d.ram, d.idx, 0);
          mask = '0;
          mask[32*r.addr[2]+:32] = '1;
          e.rdata = {w, w};
          if (ne >= 2) begin
            e.error = 1;
            e.poison = 1;
            mask = '0;
          end else begin
            m_dtcm[b][d.idx] = amo_f(r.amo, w, r.wdata[32*r.addr[2]+:32]);
            f_dtcm[b][d.idx] = '0;
            inj_on_write(d.ram, d.idx, 2'b01, 2);
          end
        end
        default: begin  // SC
          mask = '0;
          if (sc_ok_in) begin
            n_sc_ok++;
            resv_kill(wa);
            last_wr[wkey(d.ram, d.idx)] = cycle;
            sc_kill(d.ram, d.idx, 0);
            m_dtcm[b][d.idx] = r.wdata[32*r.addr[2]+:32];
            f_dtcm[b][d.idx] = '0;
            inj_on_write(d.ram, d.idx, 2'b01, 0);
          end else begin
            n_sc_fail++;
            e.sc_fail = 1;
          end
          resv_v[r.hart] = 0;
        end
      endcase
    end
  endfunction

  function automatic int wkey(input int ram, input int unsigned idx);
    return ram * 32'h0100_0000 + int'(idx);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register block model
  // ---------------------------------------------------------------------------------------------
  function automatic void reg_reset();
    r_base = Cfg.dtcm_bytes * 7 / 8;
    r_size = Cfg.dtcm_bytes / 8;
    r_lock = 0;
    r_starve = 8'd16;
    r_scrub = '0;
    win_base = r_base;
    win_size = r_size;
    lim = 16;
    lim_due = -1;
  endfunction

  function automatic logic [31:0] wmerge(input logic [31:0] old, input logic [31:0] nw,
                                         input logic [3:0] strb);
    return merge(old, nw, strb);
  endfunction

  function automatic void reg_access(input rb_req_t q, output rb_rsp_t e, output bit chk);
    logic [11:0] o;
    logic [31:0] bmask;
    logic [31:0] smask;
    bit wr_ok;
    o = q.addr[11:0];
    e = '0;
    chk = 1;
    bmask = ((32'h1 << DtcmLog2) - 1) & ~32'h3;
    smask = ((32'h1 << (DtcmLog2 + 1)) - 1) & ~32'h3;
    wr_ok = q.write && (q.master == RB_MST_CC);
    if (!((o == 12'h000) || (o == 12'h004) || (o == 12'h008) || (o == 12'h00C) ||
          (o == 12'h010) || (o == 12'h014) || (o == 12'h018))) begin
      e.error = 1;
      chk = 0;
      return;
    end
    if (q.write && ((q.master != RB_MST_CC) || (o == 12'h014) || (o == 12'h018))) begin
      e.error = 1;
      chk = 0;
      return;
    end
    case (o)
      12'h000: begin
        if (wr_ok && r_lock) begin
          e.error = 1;
          chk = 0;
        end else if (wr_ok) begin
          r_base   = wmerge(r_base, q.wdata, q.strb) & bmask;
          win_base = r_base;  // applied to grants from the next cycle (model order)
        end
        e.rdata = r_base;
      end
      12'h004: begin
        if (wr_ok && r_lock) begin
          e.error = 1;
          chk = 0;
        end else if (wr_ok) begin
          r_size   = wmerge(r_size, q.wdata, q.strb) & smask;
          win_size = r_size;
        end
        e.rdata = r_size;
      end
      12'h008: begin
        if (wr_ok && q.strb[0] && q.wdata[0]) r_lock = 1;
        e.rdata = {31'h0, r_lock};
      end
      12'h00C: begin
        if (wr_ok && q.strb[0]) begin
          r_starve = (q.wdata[7:0] < 8) ? 8'd8 : q.wdata[7:0];
          lim_pend = r_starve;
          lim_due  = cycle + 2;
        end
        e.rdata = {24'h0, r_starve};
      end
      12'h010: begin
        if (wr_ok) begin
          r_scrub = wmerge(r_scrub, q.wdata, q.strb) & 32'hFFFF_0001;
          sc_en   = r_scrub[0];
          sc_int  = r_scrub[31:16];
          sc_next = -1;
        end
        e.rdata = r_scrub;
      end
      12'h014: e.rdata = sc_count_snap;
      default: e.rdata = sc_pos_snap;
    endcase
    if (q.write) chk = 0;  // read data of a write is not specified
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model reset (the DUT's init engine rewrites every word with 0)
  // ---------------------------------------------------------------------------------------------
  function automatic void model_reset();
    for (int i = 0; i < ItcmRows; i++) begin
      m_itcm[i] = '0;
      f_itcm[i][0] = '0;
      f_itcm[i][1] = '0;
    end
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BankWords; i++) begin
        m_dtcm[b][i] = '0;
        f_dtcm[b][i] = '0;
      end
    end
    for (int h = 0; h <= N; h++) resv_v[h] = 0;
    for (int r = 0; r < 3; r++) begin
      busy_cnt[r] = 0;
      for (int p = 0; p < NP; p++) wcnt[r][p] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      exp_rsp[p].delete();
      exp_mask[p].delete();
      have[p] = 0;
      dq[p].delete();
      wait_now[p] = 0;
    end
    exp_fw.delete();
    exp_itcm.delete();
    dt_new[0].delete();
    dt_new[1].delete();
    exp_scrub.delete();
    for (int r = 0; r < 3; r++) begin
      exp_inj[r].delete();
      inj_drv[r] = '0;
      sc_ent[r] = 0;
      sc_fill_v[r] = 0;
    end
    sc_en = 0;
    sc_int = 0;
    sc_pos_ram = R_ITCM;
    sc_pos_idx = 0;
    sc_count = 0;
    sc_next = -1;
    exp_rb_v = 0;
    rb_have = 0;
    last_wr.delete();
    reg_reset();
    exp_init = 0;
    edges_since_rst = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] itcm_addr();
    logic [31:0] row;
    if (($urandom % 100) < 50) row = $urandom % 4;
    else row = $urandom % ItcmRows;
    return ItcmBase + (row << 3) + ($urandom % 8);
  endfunction

  // A DTCM word address: hot words in both banks and around the window base, or anywhere.
  function automatic logic [31:0] dtcm_word(input bit hot_only);
    int k;
    logic [31:0] off;
    k = $urandom % 100;
    if (hot_only || (k < 60)) begin
      case ($urandom % 4)
        0: off = ($urandom % 6) << 2;
        1: off = (Cfg.dtcm_bytes / 2) + (($urandom % 6) << 2);
        2: off = Cfg.dtcm_bytes * 7 / 8 - 8 + (($urandom % 4) << 2);
        default: off = ($urandom % 3) << 2;
      endcase
    end else begin
      off = ($urandom % (Cfg.dtcm_bytes / 4)) << 2;
    end
    return DtcmBase + off;
  endfunction

  function automatic logic [31:0] bad_addr();
    case ($urandom % 3)
      0: return ItcmBase + Cfg.itcm_bytes + (($urandom % 64) << 2);
      1: return DtcmBase + Cfg.dtcm_bytes + (($urandom % 64) << 2);
      default: return SharedRegBase + (($urandom % 64) << 2);
    endcase
  endfunction

  function automatic logic [7:0] rand_be();
    case ($urandom % 6)
      0: return 8'hFF;
      1: return 8'h0F;
      2: return 8'hF0;
      3: return 8'(1 << ($urandom % 8));
      4: return 8'(3 << (2 * ($urandom % 4)));
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic tcm_req_t base_req(input int p);
    tcm_req_t r;
    r = '0;
    r.tag = 4'($urandom);
    r.wdata = {$urandom, $urandom};
    r.be = 8'hFF;
    case (p)
      P_CCD, P_CCI: r.master = TCM_MST_CC;
      P_EXT: r.master = TCM_MST_EXT;
      default: r.master = TCM_MST_CMP;
    endcase
    r.hart = ((p == P_CMPD) || (p == P_CMPI)) ? hart_id_t'($urandom_range(1, N)) : '0;
    return r;
  endfunction

  function automatic tcm_req_t gen_random(input int p);
    tcm_req_t r;
    int k;
    r = base_req(p);
    k = $urandom % 100;
    case (p)
      P_CCI, P_CMPI: begin
        r.op = TCM_OP_READ;
        r.be = ($urandom % 2) ? 8'hFF : rand_be();
        if (k < 90) r.addr = itcm_addr();
        else if (k < 94) r.addr = dtcm_word(0);
        else if (k < 97) begin
          r.addr = itcm_addr();
          r.op   = tcm_op_e'($urandom_range(1, 4));
        end else r.addr = bad_addr();
      end
      P_CCD, P_EXT: begin
        if (k < 35) begin
          r.op   = TCM_OP_READ;
          r.addr = ($urandom % 2) ? itcm_addr() : dtcm_word(0);
          r.be   = rand_be();
        end else if (k < 88) begin
          r.op   = TCM_OP_WRITE;
          r.addr = ($urandom % 3 == 0) ? itcm_addr() : (dtcm_word(0) | ($urandom % 4));
          r.be   = rand_be();
        end else if (k < 90) begin
          r.op   = TCM_OP_WRITE;
          r.addr = ($urandom % 2) ? itcm_addr() : dtcm_word(0);
          r.be   = 8'h00;
        end else if (k < 95) begin
          r.op   = tcm_op_e'($urandom_range(2, 4));
          r.addr = dtcm_word(0);
        end else if (k < 97) begin
          r.op   = tcm_op_e'($urandom_range(5, 7));
          r.addr = dtcm_word(0);
        end else begin
          r.op   = TCM_OP_READ;
          r.addr = bad_addr();
        end
      end
      default: begin  // cmpd
        r.addr = dtcm_word(0);
        if (k < 20) begin
          r.op = TCM_OP_READ;
          r.be = rand_be();
          if ($urandom % 3 == 0) r.addr = itcm_addr();
        end else if (k < 42) begin
          r.op = TCM_OP_WRITE;
          r.be = rand_be();
          if (r.be[4*r.addr[2]+:4] == 0) r.be = 8'hFF;
        end else if (k < 60) begin
          r.op  = TCM_OP_AMO;
          r.amo = amo_op_e'($urandom % 9);
        end else if (k < 72) begin
          r.op = TCM_OP_LR;
        end else if (k < 84) begin
          r.op = TCM_OP_SC;
        end else if (k < 90) begin
          r.op   = ($urandom % 2) ? TCM_OP_WRITE : (($urandom % 2) ? TCM_OP_AMO : TCM_OP_SC);
          r.addr = itcm_addr() & ~32'h3;
          r.be   = rand_be();
        end else if (k < 94) begin
          // Misaligned AMO/LR/SC below the window: error answer, no firewall event.
          r.op   = tcm_op_e'($urandom_range(2, 4));
          r.addr = DtcmBase + (($urandom % 4) << 2) + $urandom_range(1, 3);
        end else if (k < 96) begin
          r.op   = TCM_OP_AMO;
          r.amo  = amo_op_e'($urandom_range(9, 15));
          r.addr = DtcmBase + (($urandom % 4) << 2);
        end else begin
          r.op   = TCM_OP_READ;
          r.addr = bad_addr();
        end
      end
    endcase
    return r;
  endfunction

  // Reservation contention: cmpd LR/SC/AMO of several harts on a few words, control core and ext
  // writing the same words.
  function automatic tcm_req_t gen_resv(input int p);
    tcm_req_t r;
    int k;
    r = base_req(p);
    r.addr = DtcmBase + (($urandom % 3) << 2) + ((($urandom % 4) == 0) ? Cfg.dtcm_bytes / 2 : 0);
    k = $urandom % 100;
    if (p == P_CMPD) begin
      if (k < 35) r.op = TCM_OP_LR;
      else if (k < 75) r.op = TCM_OP_SC;
      else if (k < 85) begin
        r.op  = TCM_OP_AMO;
        r.amo = AMO_ADD;
      end else if (k < 92) begin
        r.op = TCM_OP_WRITE;
        r.be = rand_be();
        if (r.be[4*r.addr[2]+:4] == 0) r.be = 8'hFF;
      end else r.op = TCM_OP_READ;
    end else begin
      r.op = (k < 50) ? TCM_OP_WRITE : TCM_OP_READ;
      r.be = rand_be();
    end
    return r;
  endfunction

  function automatic tcm_req_t gen_req(input int p);
    tcm_req_t r;
    case (mode)
      M_STARVE: begin
        r = base_req(p);
        r.op = TCM_OP_READ;
        r.addr = itcm_addr();
      end
      M_RESV:  r = gen_resv(p);
      default: r = gen_random(p);
    endcase
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One clock cycle: drive at the falling edge, settle, check against the model, advance it.
  // ---------------------------------------------------------------------------------------------
  function automatic bit ev_eq(input err_event_t a, input err_event_t b);
    return (a.valid == b.valid) && (!a.valid || (a == b));
  endfunction

  task automatic cycle_body();
    dec_t d[NP];
    logic [NP-1:0] exp_gnt;
    logic [NP-1:0] gnt;
    bit sc_ok[NP];
    bit busy_now[3];
    int starved_win;
    // Drive new requests.
    for (int p = 0; p < NP; p++) begin
      if (!have[p] && rst_n) begin
        if (dq[p].size() != 0) begin
          cur[p]  = dq[p].pop_front();
          have[p] = 1;
        end else if ((mode != M_IDLE) && (($urandom % 100) < rate[p])) begin
          cur[p]  = gen_req(p);
          have[p] = 1;
        end
      end
      req_valid[p] = have[p];
      req[p] = have[p] ? cur[p] : tcm_req_t'($urandom);
    end
    rb_valid = rb_have;
    rb_req   = rb_cur;
    for (int r = 0; r < 3; r++) inj[r] = inj_drv[r];
    resv_clear = resv_clear_next;
    resv_clear_next = '0;
    // Random SECDED injection into hot words that no write touched in the last cycles.
    if ((inject_rate != 0) && (($urandom % 1000) < inject_rate)) random_inject();
    #1;
    // Init engine: count the rising edges since the reset release.
    if (rst_n) begin
      edges_since_rst++;
      if (edges_since_rst >= InitEdges) exp_init = 1;
    end
    if (lim_due >= 0 && cycle >= lim_due) begin
      lim = lim_pend;
      lim_due = -1;
    end
    // ---- init engine
    if (exp_init != init_done)
      fail($sformatf("init_done_o %0b, expected %0b", init_done, exp_init));
    // ---- expected grants
    for (int r = 0; r < 3; r++) busy_now[r] = (busy_cnt[r] != 0);
    exp_gnt = '0;
    for (int p = 0; p < NP; p++) d[p] = decode(p, cur[p]);
    if (exp_init) begin
      for (int p = 0; p < NP; p++) if (have[p] && d[p].errans) exp_gnt[p] = 1;
      for (int r = 0; r < 3; r++) begin
        if (busy_now[r]) continue;
        starved_win = -1;
        for (int p = P_EXT; p <= P_CMPI; p++) begin
          if ((starved_win < 0) && have[p] && !d[p].errans && (d[p].ram == r) &&
              (wcnt[r][p] >= lim))
            starved_win = p;
        end
        if (starved_win < 0) begin
          for (int p = 0; p < NP; p++) begin
            if ((starved_win < 0) && have[p] && !d[p].errans && (d[p].ram == r)) starved_win = p;
          end
        end
        if (starved_win >= 0) exp_gnt[starved_win] = 1;
      end
    end
    gnt = req_valid & req_ready;
    if (gnt != exp_gnt) begin
      fail($sformatf(
           "grants %b, expected %b (busy %0d%0d%0d, L %0d, waits e%0d/%0d/%0d d%0d/%0d/%0d)",
           gnt,
           exp_gnt,
           busy_cnt[0],
           busy_cnt[1],
           busy_cnt[2],
           lim,
           wcnt[0][P_EXT],
           wcnt[1][P_EXT],
           wcnt[2][P_EXT],
           wcnt[0][P_CMPD],
           wcnt[1][P_CMPD],
           wcnt[2][P_CMPD]
           ));
    end
    // ---- responses due now
    for (int p = 0; p < NP; p++) begin
      bit due;
      due = exp_rsp[p].exists(cycle);
      if (rsp_valid[p] != due) begin
        fail($sformatf("port %0d: rsp_valid %0b, expected %0b", p, rsp_valid[p], due));
      end
      if (due) begin
        tcm_rsp_t e;
        logic [63:0] m;
        e = exp_rsp[p][cycle];
        m = exp_mask[p][cycle];
        if ((rsp[p].tag != e.tag) || (rsp[p].error != e.error) || (rsp[p].poison != e.poison) ||
            (rsp[p].sc_fail != e.sc_fail) || ((rsp[p].rdata & m) != (e.rdata & m))) begin
          fail($sformatf(
               {
                 "port %0d: response rdata %h err %0b poison %0b sc_fail %0b tag %h, ",
                 "expected rdata %h (mask %h) err %0b poison %0b sc_fail %0b tag %h"
               },
               p,
               rsp[p].rdata,
               rsp[p].error,
               rsp[p].poison,
               rsp[p].sc_fail,
               rsp[p].tag,
               e.rdata,
               m,
               e.error,
               e.poison,
               e.sc_fail,
               e.tag
               ));
        end
        last_rsp[p] = rsp[p];
        last_rsp_cycle[p] = cycle;
        rsp_count[p]++;
        exp_rsp[p].delete(cycle);
        exp_mask[p].delete(cycle);
      end
    end
    // ---- events due now
    begin
      err_event_t e;
      e = '0;
      if (exp_fw.exists(cycle)) begin
        e = exp_fw[cycle];
        exp_fw.delete(cycle);
      end
      if (!ev_eq(err_fw, e)) fail($sformatf("err_fw_o %p, expected %p", err_fw, e));
      e = '0;
      if (exp_itcm.exists(cycle)) begin
        e = exp_itcm[cycle];
        exp_itcm.delete(cycle);
      end
      if (!ev_eq(err_itcm, e)) fail($sformatf("err_itcm_o %p, expected %p", err_itcm, e));
      if ((meas_ram == R_ITCM) && err_itcm.valid && (meas_read_cycle >= 0)) begin
        meas_lat_itcm = cycle - meas_read_cycle;
        meas_ram = -1;
      end
      // DTCM: one output per bank, every event at g+2.
      for (int b = 0; b < 2; b++) begin
        e = '0;
        if (dt_new[b].exists(cycle)) begin
          e = dt_new[b][cycle];
          dt_new[b].delete(cycle);
        end
        if (!ev_eq(err_dtcm[b], e))
          fail($sformatf("err_dtcm%0d_o %p, expected %p", b, err_dtcm[b], e));
        if ((meas_ram == R_B0 + b) && err_dtcm[b].valid && (meas_read_cycle >= 0)) begin
          meas_lat_dtcm = cycle - meas_read_cycle;
          meas_ram = -1;
        end
      end
      e = '0;
      if (exp_scrub.exists(cycle)) begin
        e = exp_scrub[cycle];
        exp_scrub.delete(cycle);
      end
      if (!ev_eq(err_scrub, e)) fail($sformatf("err_scrub_o %p, expected %p", err_scrub, e));
    end
    // ---- register block
    if (rb_rsp_valid != exp_rb_v)
      fail($sformatf("rb_rsp_valid %0b, expected %0b", rb_rsp_valid, exp_rb_v));
    if (exp_rb_v) begin
      if ((rb_rsp.error != exp_rb.error) || (exp_rb_chk_data && (rb_rsp.rdata != exp_rb.rdata)))
        fail($sformatf(
             "TCMCFG response %h err %0b, expected %h err %0b",
             rb_rsp.rdata,
             rb_rsp.error,
             exp_rb.rdata,
             exp_rb.error
             ));
      rb_last = rb_rsp;
    end
    exp_rb_v = 0;
    if (fw_window.base != win_base || fw_window.size != win_size)
      fail($sformatf(
           "fw_window_o %h/%h, expected %h/%h", fw_window.base, fw_window.size, win_base, win_size
           ));
    // ---- RAM read probe for the double-bit latency measurement
    if ((meas_ram >= 0) && (meas_read_cycle < 0)) probe_ram_read();
    // ---- advance the model: SC checks see the state before this cycle's grants
    for (int p = 0; p < NP; p++) begin
      sc_ok[p] = have[p] && (cur[p].op == TCM_OP_SC) && resv_v[cur[p].hart] &&
          (resv_a[cur[p].hart] == cur[p].addr[31:2]);
    end
    for (int r = 0; r < 3; r++) if (busy_cnt[r] != 0) busy_cnt[r]--;
    sc_count_snap = sc_count;
    sc_pos_snap   = sc_pos_addr();
    scrub_model();
    for (int p = 0; p < NP; p++) begin
      if (gnt[p]) begin
        tcm_rsp_t e;
        logic [63:0] m;
        perform(p, cur[p], d[p], sc_ok[p], e, m);
        exp_rsp[p][cycle+2]  = e;
        exp_mask[p][cycle+2] = m;
        if (!d[p].errans && (d[p].ram >= 0)) begin
          if (is_rmw(d[p], cur[p])) busy_cnt[d[p].ram] = 1;
          if ((cur[p].op == TCM_OP_AMO) && !d[p].fw_blk) busy_cnt[d[p].ram] = 2;
        end
        last_gnt[p] = cycle;
        grants[p]++;
        have[p] = 0;
        wait_now[p] = 0;
      end else if (have[p] && exp_init) begin
        wait_now[p]++;
        if (wait_now[p] > max_wait[p]) max_wait[p] = wait_now[p];
      end
    end
    for (int h = 1; h <= N; h++) if (resv_clear[h-1]) resv_v[h] = 0;
    for (int r = 0; r < 3; r++) begin
      for (int p = P_EXT; p <= P_CMPI; p++) begin
        if (exp_init && have[p] && !d[p].errans && (d[p].ram == r) && !gnt[p]) begin
          if (wcnt[r][p] < 255) wcnt[r][p]++;
        end else wcnt[r][p] = 0;
      end
    end
    // Injection done pulses (a full write's flip is in its grant cycle).
    for (int r = 0; r < 3; r++) begin
      bit ed;
      ed = exp_inj[r].exists(cycle);
      if (inj_done[r] != ed)
        fail($sformatf("inj_done_o[%0d] %0b, expected %0b", r, inj_done[r], ed));
      if (ed) begin
        exp_inj[r].delete(cycle);
        inj_drv[r].armed = 0;  // the register clears itself after the done pulse
      end
    end
    // Register access: accepted now, answered next cycle.
    if (rb_have) begin
      if (!rb_ready) fail("rb_req_ready_o low");
      reg_access(rb_cur, exp_rb, exp_rb_chk_data);
      exp_rb_v = 1;
      rb_have  = 0;
    end
  endtask

  // The cycle engine: one process runs the model every cycle; the phases wait on step_done.
  event step_done;
  bit   engine_pause;

  initial begin : engine
    forever begin
      @(negedge clk);
      if (!engine_pause) cycle_body();
      ->step_done;
    end
  end

  task automatic step();
    @(step_done);
  endtask

  task automatic probe_ram_read();
    bit hit;
    hit = 0;
    case (meas_ram)
      R_ITCM:
      hit = u_dut.u_itcm.gen_lane[0].u_ram.req_i && !u_dut.u_itcm.gen_lane[0].u_ram.we_i &&
          (u_dut.u_itcm.gen_lane[0].u_ram.addr_i == meas_idx);
      R_B0:
      hit = u_dut.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.req_i &&
          !u_dut.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.we_i &&
          (u_dut.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.addr_i == meas_idx);
      default:
      hit = u_dut.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.req_i &&
          !u_dut.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.we_i &&
          (u_dut.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.addr_i == meas_idx);
    endcase
    if (hit) meas_read_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Error injection by hierarchical access to the RAM models
  // ---------------------------------------------------------------------------------------------
  task automatic flip_itcm(input int unsigned row, input int lane, input logic [38:0] m);
    if (lane == 0) u_dut.u_itcm.gen_lane[0].u_ram.g_flops.mem_q[row] ^= m;
    else u_dut.u_itcm.gen_lane[1].u_ram.g_flops.mem_q[row] ^= m;
    f_itcm[row][lane] ^= m;
  endtask

  task automatic flip_dtcm(input int b, input int unsigned idx, input logic [38:0] m);
    if (b == 0) u_dut.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.g_flops.mem_q[idx] ^= m;
    else u_dut.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.g_flops.mem_q[idx] ^= m;
    f_dtcm[b][idx] ^= m;
  endtask

  function automatic logic [38:0] rand_flips(input int n);
    logic [38:0] m;
    int a;
    int b;
    a = $urandom % 39;
    m = 39'(1) << a;
    if (n == 2) begin
      do b = $urandom % 39; while (b == a);
      m |= 39'(1) << b;
    end
    return m;
  endfunction

  // Inject into a hot word whose last write grant is old enough that no write-back is pending
  // and whose flip mask is clean (at most two flipped bits per word).
  task automatic random_inject();
    int ram;
    int unsigned idx;
    int lane;
    int key;
    int n;
    ram = $urandom % 3;
    n   = (($urandom % 4) == 0) ? 2 : 1;
    if (ram == R_ITCM) begin
      idx  = $urandom % 4;
      lane = $urandom % 2;
    end else begin
      logic [31:0] a;
      dec_t dd;
      tcm_req_t q;
      q = '0;
      q.addr = dtcm_word(1);
      dd = decode(P_CCD, q);
      ram = dd.ram;
      idx = dd.idx;
      lane = 0;
    end
    key = wkey(ram, idx) + lane * 32'h0080_0000;
    if (last_wr.exists(wkey(ram, idx)) && (cycle - last_wr[wkey(ram, idx)] < 4)) return;
    if (ram == R_ITCM) begin
      if (f_itcm[idx][lane] != 0) return;
      flip_itcm(idx, lane, rand_flips(n));
    end else begin
      if (f_dtcm[ram-1][idx] != 0) return;
      flip_dtcm(ram - 1, idx, rand_flips(n));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers of the directed phases
  // ---------------------------------------------------------------------------------------------
  task automatic run(input int unsigned n);
    repeat (n) step();
  endtask

  function automatic bit quiet();
    for (int p = 0; p < NP; p++) begin
      if (have[p] || (dq[p].size() != 0) || (exp_rsp[p].size() != 0)) return 0;
    end
    return !rb_have && !exp_rb_v && (exp_fw.size() == 0) && (exp_itcm.size() == 0) &&
        (dt_new[0].size() == 0) && (dt_new[1].size() == 0) && (exp_scrub.size() == 0) &&
        (exp_inj[0].size() == 0) && (exp_inj[1].size() == 0) && (exp_inj[2].size() == 0) &&
        (sc_ent[0] == 0) && (sc_ent[1] == 0) && (sc_ent[2] == 0) && !sc_fill_v[0] &&
        !sc_fill_v[1] && !sc_fill_v[2];
  endfunction

  task automatic drain();
    int unsigned n;
    n = 0;
    mode = M_IDLE;
    while (!quiet()) begin
      step();
      n++;
      if (n > 2000) fail("drain: requests not completed");
    end
    step();
  endtask

  task automatic issue(input int p, input tcm_req_t r);
    dq[p].push_back(r);
  endtask

  // Issue one request and wait for its response.
  task automatic do_req(input int p, input tcm_req_t r, output tcm_rsp_t o);
    int unsigned n_before;
    n_before = rsp_count[p];
    issue(p, r);
    while (rsp_count[p] == n_before) step();
    o = last_rsp[p];
  endtask

  task automatic rb_do(input rb_master_e m, input logic [11:0] off, input bit wr,
                       input logic [3:0] strb, input logic [31:0] data, output rb_rsp_t o);
    rb_cur = '0;
    rb_cur.master = m;
    rb_cur.addr = idscp_regmap_pkg::TcmCfgBase + 32'(off);
    rb_cur.write = wr;
    rb_cur.strb = strb;
    rb_cur.wdata = data;
    rb_have = 1;
    step();  // accepted
    step();  // answered and checked against the model
    o = rb_last;
  endtask

  function automatic tcm_req_t mk(input int p, input tcm_op_e op, input logic [31:0] addr,
                                  input logic [7:0] be, input logic [63:0] wdata,
                                  input hart_id_t hart);
    tcm_req_t r;
    r = base_req(p);
    r.op = op;
    r.addr = addr;
    r.be = be;
    r.wdata = wdata;
    if ((p == P_CMPD) || (p == P_CMPI)) r.hart = hart;
    return r;
  endfunction

  task automatic wait_init();
    int unsigned n;
    n = 0;
    while (!exp_init) begin
      step();
      n++;
      if (n > InitEdges + 10) fail("init engine did not finish");
    end
  endtask

  task automatic do_reset(input int unsigned hold);
    // Asynchronous assertion in the middle of a cycle, release at a falling edge.
    #2;
    engine_pause = 1;
    rst_n = 0;
    model_reset();
    for (int p = 0; p < NP; p++) req_valid[p] = 0;
    rb_valid = 0;
    repeat (hold) begin
      @(negedge clk);
      #1;
      if ((rsp_valid != 0) || init_done || err_itcm.valid || err_dtcm[0].valid ||
          err_dtcm[1].valid || err_scrub.valid || err_fw.valid || rb_rsp_valid || (inj_done != 0))
        fail("outputs active during reset");
    end
    @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic phase_init_readall();
    int unsigned n;
    // Every port requests during init (ready must stay 0; the model checks it).
    mode = M_RANDOM;
    for (int p = 0; p < NP; p++) rate[p] = 100;
    wait_init();
    mode = M_IDLE;
    // Drop the random requests still pending from init: they are granted in order by the model.
    drain();
    // Read every word once: ccd the ITCM rows, ext bank 0, cmpd bank 1, all with valid high.
    n = (ItcmRows > BankWords) ? ItcmRows : BankWords;
    for (int unsigned i = 0; i < n; i++) begin
      if (i < ItcmRows) issue(P_CCD, mk(P_CCD, TCM_OP_READ, ItcmBase + (i << 3), 8'hFF, '0, 0));
      if (i < BankWords) begin
        issue(P_EXT, mk(P_EXT, TCM_OP_READ, DtcmBase + (i << 2), 8'hFF, '0, 0));
        issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, DtcmBase + Cfg.dtcm_bytes / 2 + (i << 2), 8'hFF, '0, 1
              ));
      end
      if (dq[P_EXT].size() > 8) begin
        while (dq[P_EXT].size() > 2) step();
      end
    end
    drain();
    $display("init: init_done after %0d edges, %0d ITCM rows and %0d DTCM words read as zero",
             InitEdges, ItcmRows, 2 * BankWords);
  endtask

  task automatic phase_regs();
    rb_rsp_t o;
    // Reset values.
    rb_do(RB_MST_CC, 12'h000, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h004, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h008, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h00C, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h010, 0, 4'hF, 0, o);
    // Strobes, scrubber storage, unmapped offsets, denied writes, clamp.
    rb_do(RB_MST_CC, 12'h010, 1, 4'b0101, 32'hA5A5_5A5A, o);
    rb_do(RB_MST_CC, 12'h010, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h014, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h014, 1, 4'hF, 32'h1, o);
    if (!o.error) fail("write to TCMCFG_SCRUB_COUNT accepted");
    rb_do(RB_MST_CC, 12'h018, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h018, 1, 4'hF, 32'h8, o);
    rb_do(RB_MST_CC, 12'h01C, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h800, 0, 4'hF, 0, o);
    rb_do(RB_MST_EXT, 12'h010, 1, 4'hF, 32'h1234_5678, o);
    rb_do(RB_MST_DBG, 12'h00C, 1, 4'hF, 32'h20, o);
    rb_do(RB_MST_CMP, 12'h000, 1, 4'hF, 32'h0, o);
    rb_do(RB_MST_EXT, 12'h010, 0, 4'hF, 0, o);
    rb_do(RB_MST_DBG, 12'h000, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h00C, 1, 4'hF, 32'h3, o);
    rb_do(RB_MST_CC, 12'h00C, 0, 4'hF, 0, o);
    if (o.rdata != 8) fail("TCMCFG_STARVE not clamped to 8");
    rb_do(RB_MST_CC, 12'h00C, 1, 4'hF, 32'hFFFF_FF10, o);
    rb_do(RB_MST_CC, 12'h00C, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h000, 1, 4'b0001, 32'hFFFF_FFFF, o);
    rb_do(RB_MST_CC, 12'h000, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h000, 1, 4'hF, 32'hFFFF_FFFF, o);
    rb_do(RB_MST_CC, 12'h004, 1, 4'hF, 32'hFFFF_FFFF, o);
    rb_do(RB_MST_CC, 12'h000, 0, 4'hF, 0, o);
    rb_do(RB_MST_CC, 12'h004, 0, 4'hF, 0, o);
    // Back to the defaults.
    rb_do(RB_MST_CC, 12'h000, 1, 4'hF, Cfg.dtcm_bytes * 7 / 8, o);
    rb_do(RB_MST_CC, 12'h004, 1, 4'hF, Cfg.dtcm_bytes / 8, o);
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0, o);
    drain();
  endtask

  task automatic phase_random(input int unsigned cycles, input bit with_regs);
    rb_rsp_t o;
    mode = M_RANDOM;
    for (int unsigned c = 0; c < cycles; c += 100) begin
      if ((c % 1000) == 0) begin
        for (int p = 0; p < NP; p++) rate[p] = $urandom_range(20, 100);
      end
      if ((($urandom % 16) == 0)) resv_clear_next = N'($urandom);
      if (with_regs && (($urandom % 10) == 0)) begin
        case ($urandom % 4)
          0: rb_do(RB_MST_CC, 12'h00C, 1, 4'hF, $urandom_range(4, 40), o);
          1: rb_do(RB_MST_CC, 12'h000, 1, 4'hF, dtcm_word(1) - DtcmBase, o);
          2: rb_do(RB_MST_CC, 12'h004, 1, 4'hF, ($urandom % 8) << 2, o);
          default: rb_do(RB_MST_EXT, 12'h000, 0, 4'hF, 0, o);
        endcase
        run(98);
      end else run(100);
    end
    drain();
    if (with_regs) begin
      rb_do(RB_MST_CC, 12'h000, 1, 4'hF, Cfg.dtcm_bytes * 7 / 8, o);
      rb_do(RB_MST_CC, 12'h004, 1, 4'hF, Cfg.dtcm_bytes / 8, o);
      rb_do(RB_MST_CC, 12'h00C, 1, 4'hF, 32'd16, o);
      drain();
    end
  endtask

  // Anti-starvation: the control core keeps the ITCM busy; measure the compute ports' worst wait.
  task automatic phase_starve(input int unsigned limit, input bit ext_too);
    rb_rsp_t o;
    rb_do(RB_MST_CC, 12'h00C, 1, 4'hF, limit, o);
    run(3);
    for (int p = 0; p < NP; p++) begin
      max_wait[p] = 0;
      rate[p] = 100;
    end
    rate[P_EXT] = ext_too ? 100 : 0;
    mode = M_STARVE;
    run(3000);
    drain();
    $display(
        "starve: L=%0d%s worst wait ext %0d (bound %0d) cmpd %0d (bound %0d) cmpi %0d (bound %0d)",
        limit, ext_too ? " with ext" : "", max_wait[P_EXT], limit + 2, max_wait[P_CMPD], limit + 3,
        max_wait[P_CMPI], limit + 6);
    if (ext_too && (max_wait[P_EXT] > limit + 2)) fail("ext waited past L + 2");
    if (max_wait[P_CMPD] > limit + 3) fail("cmpd waited past L + 3");
    if (max_wait[P_CMPI] > limit + 6) fail("cmpi waited past L + 6");
    if (max_wait[P_CMPD] < limit) fail("cmpd granted before its limit under constant ccd traffic");
  endtask

  // Read-modify-write and AMO busy cycles with a competitor on the same RAM every cycle.
  task automatic phase_busy();
    tcm_rsp_t o;
    logic [31:0] a;
    int unsigned g;
    mode = M_IDLE;
    a = DtcmBase + 32'h40;
    // Byte and halfword writes of ccd; cmpd reads the same bank continuously.
    for (int i = 0; i < 8; i++) begin
      logic [7:0] be;
      be = (i < 4) ? 8'(1 << i) : 8'(3 << (2 * (i - 4)));
      if (i % 2) be = be << 4;
      issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, a + (i % 2) * 4, be, {$urandom, $urandom}, 0));
      issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, a + (i % 2) * 4, 8'hFF, '0, 1));
      issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, a + (i % 2) * 4, 8'hFF, '0, 1));
    end
    drain();
    // ITCM lane read-modify-write and full writes, cci fetching the same row.
    for (int i = 0; i < 6; i++) begin
      issue(P_EXT, mk(
            P_EXT, TCM_OP_WRITE, ItcmBase + 32'h80, (i < 3) ? 8'h30 : 8'hF0, {$urandom, $urandom}, 0
            ));
      issue(P_CCI, mk(P_CCI, TCM_OP_READ, ItcmBase + 32'h80, 8'hFF, '0, 0));
    end
    drain();
    // AMO: busy two cycles after the grant; ext reads the bank behind it.
    for (int f = 0; f < 9; f++) begin
      tcm_req_t q;
      issue(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, a, 8'h0F, {$urandom, $urandom}, 2));
      q = mk(P_CMPD, TCM_OP_AMO, a, 8'h00, {$urandom, $urandom}, 2);
      q.amo = amo_op_e'(f);
      issue(P_CMPD, q);
      issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, a, 8'hFF, '0, 2));
      issue(P_EXT, mk(P_EXT, TCM_OP_READ, a + 4, 8'hFF, '0, 0));
      issue(P_EXT, mk(P_EXT, TCM_OP_READ, a + 4, 8'hFF, '0, 0));
      drain();
    end
    // Signed/unsigned corner operands of every AMO function.
    for (int f = 0; f < 9; f++) begin
      logic [31:0] v[4];
      v[0] = 32'h8000_0000;
      v[1] = 32'h7FFF_FFFF;
      v[2] = 32'hFFFF_FFFF;
      v[3] = 32'h0000_0001;
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          tcm_req_t q;
          issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, a, 8'h0F, {32'h0, v[i]}, 0));
          q = mk(P_CMPD, TCM_OP_AMO, a, 8'h00, {32'h0, v[j]}, hart_id_t'(N));
          q.amo = amo_op_e'(f);
          issue(P_CMPD, q);
          drain();
        end
      end
    end
    // A read of the same RAM waits exactly one cycle after a byte write (no other traffic).
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, a, 8'h02, '1, 0));
    step();
    g = last_gnt[P_CCD];
    issue(P_EXT, mk(P_EXT, TCM_OP_READ, a, 8'hFF, '0, 0));
    drain();
    if (last_gnt[P_EXT] != g + 2) fail("read after a byte write not granted at g+2");
    issue(P_CMPD, mk(P_CMPD, TCM_OP_AMO, a, 8'h00, 64'h1, 1));
    step();
    g = last_gnt[P_CMPD];
    issue(P_EXT, mk(P_EXT, TCM_OP_READ, a, 8'hFF, '0, 0));
    drain();
    if (last_gnt[P_EXT] != g + 3) fail("read after an AMO not granted at g+3");
  endtask

  task automatic phase_firewall();
    tcm_rsp_t o;
    rb_rsp_t q;
    logic [31:0] wb;
    wb   = DtcmBase + Cfg.dtcm_bytes * 7 / 8;
    mode = M_IDLE;
    // Control core writes inside the window; compute writes, AMOs and SCs are blocked.
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, wb, 8'h0F, 64'h1111_2222, 0), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, wb, 8'h0F, 64'h3333_4444, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, wb, 8'h00, 64'h0, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, wb, 8'h00, 64'h5, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_AMO, wb + 4, 8'h00, 64'h5 << 32, 2), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, wb, 8'hFF, '0, 2), o);
    if (o.rdata[31:0] != 32'h1111_2222) fail("firewall: compute write to the window performed");
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, wb - 4, 8'hF0, 64'h7 << 32, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, ItcmBase + 32'h100, 8'hFF, '1, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, ItcmBase + 32'h100, 8'hFF, '1, 1), o);
    do_req(P_CMPI, mk(P_CMPI, TCM_OP_READ, wb, 8'hFF, '0, 1), o);
    do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, wb + 4, 8'hFF, '1, 0), o);
    // Move the window, check a write right after the register write, then lock.
    rb_do(RB_MST_CC, 12'h000, 1, 4'hF, 32'h100, q);
    rb_do(RB_MST_CC, 12'h004, 1, 4'hF, 32'h8, q);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, DtcmBase + 32'h104, 8'hFF, '1, hart_id_t'(N)), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, DtcmBase + 32'h108, 8'hFF, '1, hart_id_t'(N)), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, wb, 8'h0F, '1, hart_id_t'(N)), o);
    // A write issued in the cycle the register write is accepted: the model applies the window
    // to grants from the next cycle.
    rb_cur = '0;
    rb_cur.master = RB_MST_CC;
    rb_cur.addr = idscp_regmap_pkg::TcmCfgBase + 32'h4;
    rb_cur.write = 1;
    rb_cur.strb = 4'hF;
    rb_cur.wdata = 32'h0;
    rb_have = 1;
    issue(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, DtcmBase + 32'h100, 8'hFF, '1, hart_id_t'(N)));
    step();
    issue(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, DtcmBase + 32'h100, 8'hFF, '1, hart_id_t'(N)));
    drain();
    rb_do(RB_MST_CC, 12'h004, 1, 4'hF, Cfg.dtcm_bytes / 8, q);
    rb_do(RB_MST_CC, 12'h000, 1, 4'hF, Cfg.dtcm_bytes * 7 / 8, q);
    rb_do(RB_MST_CC, 12'h008, 1, 4'hF, 32'h0, q);
    rb_do(RB_MST_CC, 12'h008, 1, 4'hF, 32'h1, q);
    rb_do(RB_MST_CC, 12'h000, 1, 4'hF, 32'h0, q);
    if (!q.error) fail("lock: write to PRIV_BASE accepted");
    rb_do(RB_MST_CC, 12'h004, 1, 4'hF, 32'h0, q);
    rb_do(RB_MST_CC, 12'h008, 1, 4'hF, 32'h0, q);
    rb_do(RB_MST_CC, 12'h008, 0, 4'hF, 32'h0, q);
    if (q.rdata[0] != 1) fail("lock cleared by a write");
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, wb, 8'h0F, '1, 4 % (N + 1)), o);
    drain();
  endtask

  task automatic phase_resv();
    tcm_rsp_t o;
    logic [31:0] a;
    mode = M_IDLE;
    a = DtcmBase + 32'h20;
    // Basic: LR then SC succeeds; a second SC fails.
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h99, 1), o);
    if (o.sc_fail) fail("SC after LR failed");
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h98, 1), o);
    if (!o.sc_fail) fail("second SC succeeded");
    // Cleared by a control-core byte write, by ext, by resv_clear_i, by another hart's AMO.
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a, 8'h04, '1, 0), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h97, 1), o);
    if (!o.sc_fail) fail("SC after a control-core write succeeded");
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, N), o);
    do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, a, 8'h00, '1, 0), o);  // no byte: no clear
    do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, a, 8'hF0, '1, 0), o);  // other word: no clear
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h96, N), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
    resv_clear_next = 1;
    step();
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h95, 1), o);
    if (!o.sc_fail) fail("SC after resv_clear_i succeeded");
    // resv_clear_i in the cycle an LR is granted wins over the LR.
    issue(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1));
    resv_clear_next = 1;
    drain();
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h94, 1), o);
    if (!o.sc_fail) fail("LR won over resv_clear_i in its grant cycle");
    if (N >= 2) begin
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 2), o);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_AMO, a, 8'h0, 64'h1, 2), o);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h93, 1), o);
      if (!o.sc_fail) fail("SC after another hart's AMO succeeded");
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 2), o);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h92, 2), o);
      if (o.sc_fail) fail("SC of hart 2 failed");
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h91, 1), o);
      if (!o.sc_fail) fail("SC after another hart's SC succeeded");
    end
    // A write granted in the cycle before an SC clears it; the SC sees grants up to g-1.
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, a, 8'h0, '0, 1), o);
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, a, 8'h0F, '1, 0));
    issue(P_CMPD, mk(P_CMPD, TCM_OP_SC, a, 8'h0, 64'h90, 1));
    drain();
    // Random contention.
    mode = M_RESV;
    for (int p = 0; p < NP; p++) rate[p] = 0;
    rate[P_CMPD] = 90;
    rate[P_CCD]  = 15;
    rate[P_EXT]  = 15;
    for (int i = 0; i < 60; i++) begin
      if (($urandom % 4) == 0) resv_clear_next = N'($urandom);
      run(100);
    end
    drain();
  endtask

  task automatic phase_secded();
    tcm_rsp_t o;
    logic [31:0] a0;
    logic [31:0] a1;
    int unsigned i0;
    mode = M_IDLE;
    a0   = DtcmBase + 32'h80;
    a1   = DtcmBase + Cfg.dtcm_bytes / 2 + 32'h80;
    i0   = 32'h80 >> 2;
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a0, 8'h0F, 64'hCAFE_F00D, 0), o);
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a1, 8'h0F, 64'h1234_5678, 0), o);
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, ItcmBase + 32'h40, 8'hFF, 64'hDEAD_BEEF_0BAD_F00D, 0), o);
    // Every single-bit position of a DTCM word: corrected, logged with its syndrome.
    for (int b = 0; b < 39; b++) begin
      flip_dtcm(0, i0, 39'(1) << b);
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, a0, 8'hFF, '0, 1), o);
      flip_dtcm(0, i0, 39'(1) << b);
    end
    // Every single-bit position of both ITCM lanes.
    for (int b = 0; b < 39; b++) begin
      flip_itcm(32'h40 >> 3, b % 2, 39'(1) << b);
      do_req(P_CCI, mk(P_CCI, TCM_OP_READ, ItcmBase + 32'h40, 8'hFF, '0, 0), o);
      flip_itcm(32'h40 >> 3, b % 2, 39'(1) << b);
    end
    // Double-bit errors: poison, lane selective on the ITCM; latency from the RAM read.
    flip_dtcm(0, i0, rand_flips(2));
    meas_ram = R_B0;
    meas_idx = i0;
    meas_read_cycle = -1;
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, a0, 8'hFF, '0, 2), o);
    drain();
    flip_itcm(32'h40 >> 3, 1, rand_flips(2));
    meas_ram = R_ITCM;
    meas_idx = 32'h40 >> 3;
    meas_read_cycle = -1;
    do_req(P_CCD, mk(P_CCD, TCM_OP_READ, ItcmBase + 32'h40, 8'h0F, '0, 0), o);
    drain();
    if (o.poison) fail("ITCM poison on a lane the read does not enable");
    do_req(P_EXT, mk(P_EXT, TCM_OP_READ, ItcmBase + 32'h40, 8'hF0, '0, 0), o);
    if (!o.poison) fail("ITCM poison missing on an enabled lane");
    flip_itcm(32'h40 >> 3, 0, rand_flips(1));
    do_req(P_CMPI, mk(P_CMPI, TCM_OP_READ, ItcmBase + 32'h40, 8'hFF, '0, hart_id_t'(N)), o);
    // Read-modify-write on a double-bit lane: not written, error and poison.
    do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, ItcmBase + 32'h40, 8'h10, '1, 0), o);
    do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, ItcmBase + 32'h40, 8'h02, '1, 0), o);  // single: fixed
    do_req(P_CCD, mk(P_CCD, TCM_OP_READ, ItcmBase + 32'h40, 8'hFF, '0, 0), o);
    do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, ItcmBase + 32'h40, 8'hF0, '0, 0), o);  // full: clean
    do_req(P_CCD, mk(P_CCD, TCM_OP_READ, ItcmBase + 32'h40, 8'hFF, '0, 0), o);
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, a0, 8'h01, '1, 1), o);  // double: not written
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_AMO, a0, 8'h00, 64'h5, 1), o);  // double: error, poison
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, a0, 8'h0F, 64'h77, 1), o);
    flip_dtcm(0, i0, rand_flips(1));
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, a0, 8'h06, '1, 1), o);  // single: merged, rewritten
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, a0, 8'hFF, '0, 1), o);
    flip_dtcm(0, i0, rand_flips(1));
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_AMO, a0, 8'h00, 64'h3, 1), o);  // single: corrected old
    do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, a0, 8'hFF, '0, 1), o);
    // Both banks in one cycle: two events in consecutive cycles; a third in that window waits
    // or is dropped by the ranking rule.
    for (int k = 0; k < 6; k++) begin
      flip_dtcm(0, i0, rand_flips((k % 3 == 0) ? 2 : 1));
      flip_dtcm(1, i0, rand_flips((k % 2 == 0) ? 1 : 2));
      flip_dtcm(0, i0 + 1, rand_flips(1));
      flip_dtcm(1, i0 + 1, rand_flips((k == 4) ? 2 : 1));
      issue(P_EXT, mk(P_EXT, TCM_OP_READ, a0, 8'hFF, '0, 0));
      issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, a1, 8'hFF, '0, 2));
      if (k >= 3) begin
        issue(P_EXT, mk(P_EXT, TCM_OP_READ, a0 + 4, 8'hFF, '0, 0));
        issue(P_CMPD, mk(P_CMPD, TCM_OP_READ, a1 + 4, 8'hFF, '0, 2));
      end
      drain();
      do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a0, 8'h0F, 64'h1, 0), o);
      do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a0 + 4, 8'hF0, 64'h1, 0), o);
      do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a1, 8'h0F, 64'h2, 0), o);
      do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, a1 + 4, 8'hF0, 64'h2, 0), o);
    end
    $display("secded: double-bit RAM read to event valid: ITCM %0d cycles, DTCM %0d cycles",
             meas_lat_itcm, meas_lat_dtcm);
    if ((meas_lat_itcm < 0) || (meas_lat_itcm > 2) || (meas_lat_dtcm < 0) || (meas_lat_dtcm > 2))
      fail("uncorrectable event later than 2 cycles after the RAM read");
    // Random injection under random traffic.
    inject_rate = 60;
    phase_random(6000, 0);
    inject_rate = 0;
    // Clean the hot words (full writes) so later phases start without flipped words.
    for (int i = 0; i < 4; i++) begin
      issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, ItcmBase + (i << 3), 8'hFF, '0, 0));
    end
    for (int i = 0; i < BankWords; i++) begin
      if (f_dtcm[0][i] != 0)
        issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, DtcmBase + (i << 2), 8'hFF, '0, 0));
      if (f_dtcm[1][i] != 0)
        issue(P_EXT, mk(P_EXT, TCM_OP_WRITE, DtcmBase + Cfg.dtcm_bytes / 2 + (i << 2), 8'hFF, '0, 0
              ));
    end
    drain();
  endtask

  // Raw codeword of a RAM word: the bench's encoding of the model data with the model flip mask.
  task automatic check_raw(input int ram, input int unsigned idx, input int lane);
    logic [38:0] raw;
    logic [38:0] exp;
    case (ram)
      R_ITCM: begin
        raw = (lane == 0) ? u_dut.u_itcm.gen_lane[0].u_ram.g_flops.mem_q[idx] :
            u_dut.u_itcm.gen_lane[1].u_ram.g_flops.mem_q[idx];
        exp = tb_enc(m_itcm[idx][32*lane+:32]) ^ f_itcm[idx][lane];
      end
      R_B0: begin
        raw = u_dut.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.g_flops.mem_q[idx];
        exp = tb_enc(m_dtcm[0][idx]) ^ f_dtcm[0][idx];
      end
      default: begin
        raw = u_dut.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.g_flops.mem_q[idx];
        exp = tb_enc(m_dtcm[1][idx]) ^ f_dtcm[1][idx];
      end
    endcase
    if (raw != exp)
      fail($sformatf("RAM %0d idx %0d lane %0d codeword %h, expected %h", ram, idx, lane, raw, exp
           ));
  endtask

  // Injection through inj_i: one and two bits into each RAM, by full writes, lane writes,
  // read-modify-writes, AMOs and SCs; the done cycle, the raw codeword and the read-back events
  // are checked against the model.
  task automatic phase_inject();
    tcm_rsp_t o;
    logic [31:0] ad[3];
    ad[R_ITCM] = ItcmBase + 32'h200;
    ad[R_B0] = DtcmBase + 32'h200;
    ad[R_B1] = DtcmBase + Cfg.dtcm_bytes / 2 + 32'h200;
    mode = M_IDLE;
    // Six kinds of write per RAM, so that every writing port's word takes the flip on every lane
    // it writes; each kind with two bits, one bit and a random count.
    for (int k = 0; k < 54; k++) begin
      int r;
      int v;
      inj_ctrl_t c;
      dec_t dd;
      tcm_req_t q;
      r = k % 3;
      v = (k / 3) % 6;
      c = '0;
      c.armed = 1;
      c.two = (k / 18) != 1;
      c.bit_a = idscp_pkg::InjBitW'($urandom % 39);
      do c.bit_b = idscp_pkg::InjBitW'($urandom % 39); while (c.bit_b == c.bit_a);
      if (k == 53) c.bit_a = idscp_pkg::InjBitW'(45);  // past the codeword: flips nothing but bit_b
      if (k >= 36) c.two = ($urandom % 2);
      inj_drv[r] = c;
      if (r == R_ITCM) begin
        case (v)
          0: q = mk(P_CCD, TCM_OP_WRITE, ad[r], 8'hFF, {$urandom, $urandom}, 0);
          1: q = mk(P_EXT, TCM_OP_WRITE, ad[r], 8'hF0, {$urandom, $urandom}, 0);
          2: q = mk(P_CCD, TCM_OP_WRITE, ad[r], 8'h01, {$urandom, $urandom}, 0);
          3: q = mk(P_EXT, TCM_OP_WRITE, ad[r], 8'h3F, {$urandom, $urandom}, 0);
          4: q = mk(P_CCD, TCM_OP_WRITE, ad[r], 8'hF0, {$urandom, $urandom}, 0);
          default: q = mk(P_EXT, TCM_OP_WRITE, ad[r], 8'hFF, {$urandom, $urandom}, 0);
        endcase
        do_req((v % 2) ? P_EXT : P_CCD, q, o);
      end else begin
        case (v)
          0: do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, ad[r], 8'h0F, {$urandom, $urandom}, 0), o);
          1: do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, ad[r], 8'h06, {$urandom, $urandom}, 0), o);
          2: begin
            q = mk(P_CMPD, TCM_OP_AMO, ad[r], 8'h00, {$urandom, $urandom}, 1);
            q.amo = AMO_ADD;
            do_req(P_CMPD, q, o);
          end
          3: begin
            do_req(P_CMPD, mk(P_CMPD, TCM_OP_LR, ad[r], 8'h00, '0, 1), o);
            do_req(P_CMPD, mk(P_CMPD, TCM_OP_SC, ad[r], 8'h00, {$urandom, $urandom}, 1), o);
          end
          4: do_req(P_EXT, mk(P_EXT, TCM_OP_WRITE, ad[r], 8'h0F, {$urandom, $urandom}, 0), o);
          default: begin
            do_req(P_CMPD, mk(P_CMPD, TCM_OP_WRITE, ad[r], 8'h0F, {$urandom, $urandom}, 1), o);
          end
        endcase
      end
      drain();
      if (inj_drv[r].armed) fail($sformatf("injection into RAM %0d not done", r));
      q = '0;
      q.addr = ad[r];
      dd = decode(P_CCD, q);
      check_raw(r, dd.idx, 0);
      if (r == R_ITCM) check_raw(r, dd.idx, 1);
      // Read back: corrected or poisoned, with the event the model computes.
      do_req(P_CCD, mk(P_CCD, TCM_OP_READ, ad[r], 8'hFF, '0, 0), o);
      do_req(P_CCD, mk(P_CCD, TCM_OP_WRITE, ad[r], 8'hFF, '0, 0), o);
      drain();
    end
    $display("inject: %0d injections through inj_i checked", n_inj);
  endtask

  // Wait until the walk has read the given word (model view).
  task automatic wait_scrub_read(input int ram, input int unsigned idx);
    int unsigned n;
    n = 0;
    do begin
      step();
      n++;
      if (n > 200000) fail("scrubber did not reach the word");
    end while (!((sc_last_ram == ram) && (sc_last_idx == idx) && (n_sc_rd != 0) &&
                 (last_sc_rd_cycle == cycle)));
  endtask

  task automatic phase_scrub();
    rb_rsp_t q;
    tcm_rsp_t o;
    int unsigned walk;
    int unsigned c0;
    int unsigned t;
    mode = M_IDLE;
    walk = ItcmRows + 2 * BankWords;
    // Full walk at interval 2 with single and double errors in every RAM.
    flip_itcm(3, 0, rand_flips(1));
    flip_itcm(5, 1, rand_flips(1));
    flip_itcm(7, 0, rand_flips(1));
    flip_itcm(7, 1, rand_flips(2));
    flip_itcm(ItcmRows - 1, 1, rand_flips(2));
    flip_dtcm(0, 2, rand_flips(1));
    flip_dtcm(0, BankWords - 1, rand_flips(2));
    flip_dtcm(1, 0, rand_flips(1));
    flip_dtcm(1, 9, rand_flips(2));
    flip_dtcm(1, BankWords - 1, rand_flips(1));
    sc_quiet = 1;
    c0 = sc_count;
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0002_0001, q);
    while (n_sc_rd < walk + 4) step();
    if (sc_count - c0 != 6) fail($sformatf("scrub count %0d, expected 6", sc_count - c0));
    if ((f_itcm[3][0] | f_itcm[5][1] | f_itcm[7][0] | f_dtcm[0][2] | f_dtcm[1][0]) != 0)
      fail("corrected word not written back");
    if ((f_itcm[7][1] == 0) || (f_dtcm[1][9] == 0)) fail("uncorrectable word changed");
    check_raw(R_ITCM, 7, 0);
    check_raw(R_ITCM, 7, 1);
    check_raw(R_B0, BankWords - 1, 0);
    check_raw(R_B1, 9, 0);
    check_raw(R_B1, BankWords - 1, 0);
    // Interval 9: exact spacing (checked every cycle by the model).
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0009_0001, q);
    run(3000);
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0009_0000, q);
    drain();
    rb_do(RB_MST_CC, 12'h014, 0, 4'hF, 0, q);
    rb_do(RB_MST_CC, 12'h018, 0, 4'hF, 0, q);
    sc_quiet = 0;
    // Collisions: a control-core store to the word between the scrubber's read and its
    // write-back. In the fill cycle (store granted at read + 1), and while the write-back waits
    // behind other reads of the RAM (store later); on the ITCM a store to one lane of a row whose
    // two lanes are correctable leaves the other lane's write-back.
    for (int k = 0; k < 4; k++) begin
      int ram;
      int unsigned idx;
      logic [31:0] a;
      logic [31:0] other;
      ram = (k < 2) ? R_B0 + k : R_ITCM;
      rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0000_0000, q);
      drain();
      if ((sc_pos_ram == ram) && (sc_pos_idx + 8 < ((ram == R_ITCM) ? ItcmRows : BankWords)))
        idx = sc_pos_idx + 6;
      else idx = 6;
      if (ram == R_ITCM) begin
        a = ItcmBase + (idx << 3);
        other = a + 32'h40;
        flip_itcm(idx, 0, rand_flips(1));
        flip_itcm(idx, 1, rand_flips(1));
      end else begin
        a = DtcmBase + ((ram == R_B1) ? Cfg.dtcm_bytes / 2 : 0) + (idx << 2);
        other = a + 32'h40;
        flip_dtcm(ram - 1, idx, rand_flips(1));
      end
      rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0002_0001, q);
      wait_scrub_read(ram, idx);
      if (k % 2 == 0) begin
        issue(P_CCD, mk(
              P_CCD, TCM_OP_WRITE, a, (ram == R_ITCM) ? 8'hF0 : 8'hFF, 64'hA5A5_0000 + k, 0));
      end else begin
        for (int i = 0; i < 4; i++) issue(P_EXT, mk(P_EXT, TCM_OP_READ, other, 8'hFF, '0, 0));
        step();
        step();
        issue(P_CCD, mk(
              P_CCD, TCM_OP_WRITE, a, (ram == R_ITCM) ? 8'h0F : 8'hFF, 64'h5A5A_0000 + k, 0));
      end
      t = n_sc_cancel;
      drain();
      rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0000_0000, q);
      drain();
      if (n_sc_cancel == t) fail("collision did not cancel the write-back");
      do_req(P_CMPD, mk(P_CMPD, TCM_OP_READ, a, 8'hFF, '0, 1), o);
      if ((ram == R_ITCM) && ((f_itcm[idx][0] | f_itcm[idx][1]) != 0))
        fail("ITCM lane write-back after a one-lane store missing");
      drain();
    end
    // Demand write-back: a corrected demand read queues the word; it is rewritten without
    // another event, and counted. The walk runs at the longest interval.
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'hFFFF_0001, q);
    // The walk reads its first word right after the enable; a demand result in the cycle of a
    // walk read is not queued, so the demand reads start after it.
    run(8);
    // The first six also carry a one-bit injection, armed before the demand read: the
    // write-back is the RAM's next write, so it takes the flip (ITCM lane 0, then lane 1).
    for (int k = 0; k < 12; k++) begin
      int ram;
      logic [31:0] a;
      int unsigned idx;
      t   = sc_count;
      ram = k % 3;
      idx = 20 + k;
      if (k < 6) begin
        inj_ctrl_t c;
        c = '0;
        c.armed = 1;
        c.bit_a = idscp_pkg::InjBitW'($urandom % 39);
        inj_drv[ram] = c;
      end
      if (ram == R_ITCM) begin
        a = ItcmBase + (idx << 3);
        flip_itcm(idx, k % 2, rand_flips(1));
        do_req(P_CCI, mk(P_CCI, TCM_OP_READ, a, 8'hFF, '0, 0), o);
      end else begin
        a = DtcmBase + ((ram == R_B1) ? Cfg.dtcm_bytes / 2 : 0) + (idx << 2);
        flip_dtcm(ram - 1, idx, rand_flips(1));
        begin
          int p;
          p = (k < 3) ? P_EXT : P_CMPD;
          do_req(p, mk(p, TCM_OP_READ, a, 8'hFF, '0, 1), o);
        end
      end
      drain();
      if (sc_count != t + 1)
        fail($sformatf("demand write-back %0d not counted (%0d)", k, sc_count - t));
      if (inj_drv[ram].armed) fail($sformatf("injection into write-back %0d not done", k));
      if (k < 6) check_raw(ram, idx, (ram == R_ITCM) ? k % 2 : 0);
      // The read-back corrects the injected bit and queues the word again.
      do_req(P_CCD, mk(P_CCD, TCM_OP_READ, a, 8'hFF, '0, 0), o);
      drain();
    end
    rb_do(RB_MST_CC, 12'h010, 1, 4'hF, 32'h0000_0000, q);
    drain();
    rb_do(RB_MST_CC, 12'h014, 0, 4'hF, 0, q);
    // Clean the uncorrectable words.
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, ItcmBase + (7 << 3), 8'hFF, '0, 0));
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, ItcmBase + ((ItcmRows - 1) << 3), 8'hFF, '0, 0));
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, DtcmBase + ((BankWords - 1) << 2), 8'hFF, '0, 0));
    issue(P_CCD, mk(P_CCD, TCM_OP_WRITE, DtcmBase + Cfg.dtcm_bytes / 2 + (9 << 2), 8'hFF, '0, 0));
    drain();
    $display("scrub: %0d reads, %0d write-backs, %0d corrected and %0d uncorrectable found",
             n_sc_rd, n_sc_wb, n_sc_ce, n_sc_ue);
    $display("scrub: %0d write-backs cancelled by colliding writes, count %0d", n_sc_cancel,
             sc_count);
  endtask

  task automatic phase_reset();
    mode = M_RANDOM;
    for (int p = 0; p < NP; p++) rate[p] = 80;
    run(500);
    do_reset(3);
    // An armed injection during init: the init engine's writes are excluded.
    inj_drv[R_ITCM] = '{armed: 1'b1, two: 1'b0, bit_a: idscp_pkg::InjBitW'(7), bit_b: '0};
    wait_init();
    // Sample reads after the reset: all zero, registers at reset values (checked by the model).
    phase_regs();
    for (int i = 0; i < 64; i++) begin
      issue(P_CCD, mk(P_CCD, TCM_OP_READ, itcm_addr(), 8'hFF, '0, 0));
      issue(P_EXT, mk(P_EXT, TCM_OP_READ, dtcm_word(0), 8'hFF, '0, 0));
    end
    drain();
    phase_random(2000, 1);
    // Reset again right after init, during the first grants.
    mode = M_RANDOM;
    run(20);
    do_reset(1);
    wait_init();
    phase_random(1000, 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  initial begin
    rst_n = 0;
    req_valid = '0;
    req = '0;
    rb_valid = 0;
    rb_req = '0;
    resv_clear = '0;
    resv_clear_next = '0;
    mode = M_IDLE;
    inject_rate = 0;
    meas_ram = -1;
    meas_read_cycle = -1;
    meas_lat_itcm = -1;
    meas_lat_dtcm = -1;
    chk_events_none = 0;
    for (int p = 0; p < NP; p++) begin
      rate[p] = 0;
      max_wait[p] = 0;
      grants[p] = 0;
      rsp_count[p] = 0;
    end
    model_reset();
    engine_pause = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
    phase_init_readall();
    phase_regs();
    phase_random(20000, 1);
    $display("random: grants ccd %0d cci %0d ext %0d cmpd %0d cmpi %0d, firewall events %0d",
             grants[0], grants[1], grants[2], grants[3], grants[4], n_fw);
    phase_starve(16, 0);
    phase_starve(8, 1);
    phase_starve(40, 1);
    phase_busy();
    phase_firewall();
    phase_resv();
    $display("resv: SC success %0d, SC fail %0d, AMOs %0d", n_sc_ok, n_sc_fail, n_amo);
    phase_secded();
    $display("secded: corrected events %0d, uncorrected %0d", n_ce, n_ue);
    phase_inject();
    phase_scrub();
    phase_reset();
    $display("tb_tcm: %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
