// idscp_emu_bank: one record bank of the error management unit.
// Takes the registered events of all ports, keeps the ones whose source maps to this bank
// (Cfg.emu_bank_of_src) and, in one cycle, selects the highest-severity event (lowest port on a
// tie), compares it with the record and updates record, valid and overflow. A control-core
// clear (W1C) acts only when the write carries the record sequence number (wdata_i[23:16] with
// strobe 2), and then before the events of the same cycle; any other clear is stale (stale_o,
// no effect). The sequence number is incremented in every cycle in which the record changes.
// The number of corrected events is registered and added to the saturating counter in the next
// cycle; the threshold compare is registered once more. Every register is an idscp_tmr_reg;
// err_o reports a copy disagreement of any of them in the same cycle.
// Latency from ev_i: record, overflow and sequence number 1 edge; counter 2 edges; threshold
// flag 3 edges. Register writes (wr_i with wdata_i, strb_i) take effect at the next edge;
// stale_o and err_o are combinational in their cycle.
`include "idscp_assert.svh"

module idscp_emu_bank #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned Bank = 0
) (
    // Clock and reset
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Registered events of every port
    input  idscp_pkg::err_event_t         [idscp_pkg::NumErrPorts-1:0] ev_i,
    // Control-core register writes of this bank
    input  idscp_emu_pkg::emu_bank_wr_t                                wr_i,
    input  idscp_pkg::word_t                                           wdata_i,
    input  logic                          [                       3:0] strb_i,
    // Bank state, from flops
    output idscp_emu_pkg::emu_bank_view_t                              view_o,
    // The B_STATUS write of this cycle requests a clear without the current sequence number
    output logic                                                       stale_o,
    // A copy of a register of this bank disagrees in this cycle (combinational)
    output logic                                                       err_o
);

  import idscp_pkg::*;
  import idscp_emu_pkg::*;

  localparam int unsigned NumPorts = NumErrPorts;
  localparam int unsigned NumSev = 4;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_bank_check, Bank < Cfg.emu_banks, "bank index out of range")

  // ------------------------------- registers -----------------------------------------------
  logic rec_valid_d;
  logic rec_valid_q;
  logic rec_ovf_d;
  logic rec_ovf_q;
  err_sev_e rec_sev_q;
  err_src_e rec_src_q;
  hart_id_t rec_hart_q;
  addr_t rec_addr_q;
  logic [SyndromeW-1:0] rec_syndrome_q;
  ce_inc_t ce_inc_d;
  ce_inc_t ce_inc_q;
  ce_count_t count_d;
  ce_count_t count_q;
  ce_count_t thresh_d;
  ce_count_t thresh_q;
  emu_ctrl_t ctrl_d;
  emu_ctrl_t ctrl_q;
  logic th_reached_d;
  logic th_reached_q;
  emu_seq_t seq_d;
  emu_seq_t seq_q;

  // ------------------------------- bank match and severity ---------------------------------
  logic [NumPorts-1:0] hit;
  logic [NumSev-1:0][NumPorts-1:0] sev_hit;
  logic [NumSev-1:0] sev_any;
  err_sev_e max_sev;
  logic any_hit;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_hit
    assign hit[p] = ev_i[p].valid && (emu_bank_of(
        Cfg, ev_i[p].src
    ) == idscp_cfg_pkg::EmuBankIdxW'(Bank));
    for (genvar s = 0; s < NumSev; s++) begin : gen_sev
      assign sev_hit[s][p] = hit[p] && (ev_i[p].sev == err_sev_e'(s));
    end
  end

  for (genvar s = 0; s < NumSev; s++) begin : gen_sev_any
    assign sev_any[s] = |sev_hit[s];
  end

  assign any_hit = |hit;

  // Corrected is the default of the priority chain below.
  logic unused_sev_any;
  assign unused_sev_any = sev_any[SEV_CORRECTED];

  always_comb begin : p_max_sev
    if (sev_any[SEV_FATAL]) begin
      max_sev = SEV_FATAL;
    end else if (sev_any[SEV_UNCORRECTED]) begin
      max_sev = SEV_UNCORRECTED;
    end else if (sev_any[SEV_DEFERRED]) begin
      max_sev = SEV_DEFERRED;
    end else begin
      max_sev = SEV_CORRECTED;
    end
  end

  // ------------------------------- winner: lowest port of the highest severity -------------
  logic [NumPorts-1:0] cand;
  logic [NumPorts-1:0] win_oh;
  logic multi;

  assign cand = sev_hit[max_sev];

  always_comb begin : p_win_oh
    logic lower_set;
    lower_set = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      win_oh[p] = cand[p] && !lower_set;
      lower_set = lower_set || cand[p];
    end
  end

  // Every event of the bank but the winner is not recorded.
  assign multi = |(hit & ~win_oh);

  // Winner payload: one-hot AND-OR.
  err_src_e win_src;
  hart_id_t win_hart;
  addr_t win_addr;
  logic [SyndromeW-1:0] win_syndrome;

  always_comb begin : p_win_payload
    logic [$bits(err_src_e)-1:0] src_bits;
    src_bits = '0;
    win_hart = '0;
    win_addr = '0;
    win_syndrome = '0;
    for (int p = 0; p < NumPorts; p++) begin
      src_bits = src_bits | ({$bits(err_src_e) {win_oh[p]}} & ev_i[p].src);
      win_hart = win_hart | ({HartIdW{win_oh[p]}} & ev_i[p].hart);
      win_addr = win_addr | ({AddrW{win_oh[p]}} & ev_i[p].addr);
      win_syndrome = win_syndrome | ({SyndromeW{win_oh[p]}} & ev_i[p].syndrome);
    end
    win_src = err_src_e'(src_bits);
  end

  // ------------------------------- clear and sequence match --------------------------------
  // A clear is requested by W1C bits with their strobes; it matches when the write carries the
  // current sequence number in its byte 2. The match uses the flop only, never the events.
  logic req_clr_valid;
  logic req_clr_ovf;
  logic seq_match;
  logic clr_valid;
  logic clr_ovf;

  assign req_clr_valid = wr_i.status && strb_i[StatusValid/8] && wdata_i[StatusValid];
  assign req_clr_ovf = wr_i.status && strb_i[StatusOverflow/8] && wdata_i[StatusOverflow];
  assign seq_match = strb_i[StatusSeqLo/8] && (wdata_i[StatusSeqLo+:SeqW] == seq_q);
  assign clr_valid = req_clr_valid && seq_match;
  assign clr_ovf = req_clr_ovf && seq_match;
  assign stale_o = (req_clr_valid || req_clr_ovf) && !seq_match;

  // ------------------------------- record next state ---------------------------------------
  // The clear of this cycle acts first: the events compete with the record after the clear.
  logic rec_valid_eff;
  logic rec_ovf_eff;
  logic take;
  logic ovf_set;

  assign rec_valid_eff = rec_valid_q && !clr_valid;
  assign rec_ovf_eff = rec_ovf_q && !clr_ovf;
  assign take = any_hit && (!rec_valid_eff || (max_sev > rec_sev_q));
  // Overflow: an event not kept (a second event, or the winner losing against the record) or a
  // valid record replaced by the winner.
  assign ovf_set = multi || (any_hit && rec_valid_eff);

  always_comb begin : p_rec_flags
    rec_valid_d = rec_valid_eff || any_hit;
    rec_ovf_d   = rec_ovf_eff || ovf_set;
  end

  // ------------------------------- sequence number -----------------------------------------
  // The record changes when a clear removes a set bit, an event is written into it, or overflow
  // rises from its value after the clear. One increment per cycle; the incremented value comes
  // from the flop, so the events only drive the select.
  logic rec_change;

  assign rec_change = (clr_valid && rec_valid_q) || (clr_ovf && rec_ovf_q) || take
                      || (ovf_set && !rec_ovf_eff);

  assign seq_d = seq_q + emu_seq_t'(1);

  // ------------------------------- corrected-event counter ---------------------------------
  always_comb begin : p_ce_inc
    ce_inc_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ce_inc_d = ce_inc_d + ce_inc_t'(sev_hit[SEV_CORRECTED][p]);
    end
  end

  // A write replaces the old value; the increment of the same cycle is added to the new value.
  ce_count_t count_base;
  word_t count_merged;
  logic [CeCountW:0] count_sum;
  logic count_en;

  assign count_merged = apply_strb(word_t'(count_q), wdata_i, strb_i);
  assign count_base = wr_i.count ? count_merged[CeCountW-1:0] : count_q;
  assign count_sum = {1'b0, count_base} + (CeCountW + 1)'(ce_inc_q);
  assign count_en = wr_i.count || (ce_inc_q != '0);

  always_comb begin : p_count
    count_d = count_sum[CeCountW] ? CeCountMax : count_sum[CeCountW-1:0];
  end

  // ------------------------------- threshold and control -----------------------------------
  word_t thresh_merged;

  assign thresh_merged = apply_strb(word_t'(thresh_q), wdata_i, strb_i);

  logic ctrl_we;

  assign thresh_d = thresh_merged[CeCountW-1:0];
  assign ctrl_we = wr_i.ctrl && strb_i[0];
  assign ctrl_d = emu_ctrl_t'(wdata_i[CtrlW-1:0]);

  assign th_reached_d = (thresh_q != '0) && (count_q >= thresh_q);

  // Bits of the merged words above the 16-bit fields are not kept.
  logic unused_merged;
  assign unused_merged = ^{count_merged[31:CeCountW], thresh_merged[31:CeCountW]};

  // ------------------------------- registers (triplicated) --------------------------------
  // Every register is an idscp_tmr_reg: three copies, majority vote, the voted value written
  // back in every cycle. The next-state logic above is single and sees only voted values.
  logic err_rec_valid;
  logic err_rec_ovf;
  logic err_rec_sev;
  logic err_rec_src;
  logic err_rec_hart;
  logic err_rec_addr;
  logic err_rec_syndrome;
  logic err_ce_inc;
  logic err_count;
  logic err_thresh;
  logic err_ctrl;
  logic err_th_reached;
  logic err_seq;

  // Record flags: control state, loaded every cycle.
  idscp_tmr_reg #(
      .Width(1)
  ) u_rec_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rec_valid_d),
      .q_o   (rec_valid_q),
      .err_o (err_rec_valid)
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_rec_ovf_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rec_ovf_d),
      .q_o   (rec_ovf_q),
      .err_o (err_rec_ovf)
  );

  // Record payload: datapath registers, loaded when the winner is written into the record. The
  // enumerated fields are held as plain vectors.
  logic [$bits(err_sev_e)-1:0] rec_sev_bits;
  logic [$bits(err_src_e)-1:0] rec_src_bits;

  idscp_tmr_reg #(
      .Width     ($bits(err_sev_e)),
      .ResetValue(SEV_CORRECTED)
  ) u_rec_sev_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   (max_sev),
      .q_o   (rec_sev_bits),
      .err_o (err_rec_sev)
  );

  assign rec_sev_q = err_sev_e'(rec_sev_bits);

  idscp_tmr_reg #(
      .Width     ($bits(err_src_e)),
      .ResetValue(ERR_SRC_ITCM)
  ) u_rec_src_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   (win_src),
      .q_o   (rec_src_bits),
      .err_o (err_rec_src)
  );

  assign rec_src_q = err_src_e'(rec_src_bits);

  idscp_tmr_reg #(
      .Width(HartIdW)
  ) u_rec_hart_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   (win_hart),
      .q_o   (rec_hart_q),
      .err_o (err_rec_hart)
  );

  idscp_tmr_reg #(
      .Width(AddrW)
  ) u_rec_addr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   (win_addr),
      .q_o   (rec_addr_q),
      .err_o (err_rec_addr)
  );

  idscp_tmr_reg #(
      .Width(SyndromeW)
  ) u_rec_syndrome_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (take),
      .d_i   (win_syndrome),
      .q_o   (rec_syndrome_q),
      .err_o (err_rec_syndrome)
  );

  // Sequence number: loaded with its increment in the cycles in which the record changes.
  idscp_tmr_reg #(
      .Width(SeqW)
  ) u_seq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rec_change),
      .d_i   (seq_d),
      .q_o   (seq_q),
      .err_o (err_seq)
  );

  // Corrected events of the cycle (registered every cycle, 0 without one), counter, threshold,
  // control and threshold flag.
  idscp_tmr_reg #(
      .Width(CeIncW)
  ) u_ce_inc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ce_inc_d),
      .q_o   (ce_inc_q),
      .err_o (err_ce_inc)
  );

  idscp_tmr_reg #(
      .Width(CeCountW)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (count_en),
      .d_i   (count_d),
      .q_o   (count_q),
      .err_o (err_count)
  );

  idscp_tmr_reg #(
      .Width(CeCountW)
  ) u_thresh_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_i.thresh),
      .d_i   (thresh_d),
      .q_o   (thresh_q),
      .err_o (err_thresh)
  );

  idscp_tmr_reg #(
      .Width     (CtrlW),
      .ResetValue(CtrlReset)
  ) u_ctrl_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (ctrl_we),
      .d_i   (ctrl_d),
      .q_o   (ctrl_q),
      .err_o (err_ctrl)
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_th_reached_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (th_reached_d),
      .q_o   (th_reached_q),
      .err_o (err_th_reached)
  );

  // Disagreement of any copy of this bank in this cycle.
  assign err_o = err_rec_valid || err_rec_ovf || err_rec_sev || err_rec_src || err_rec_hart
                 || err_rec_addr || err_rec_syndrome || err_seq || err_ce_inc || err_count
                 || err_thresh || err_ctrl || err_th_reached;

  always_comb begin : p_view
    view_o.rec.valid = rec_valid_q;
    view_o.rec.sev = rec_sev_q;
    view_o.rec.src = rec_src_q;
    view_o.rec.hart = rec_hart_q;
    view_o.rec.addr = rec_addr_q;
    view_o.rec.syndrome = rec_syndrome_q;
    view_o.rec.overflow = rec_ovf_q;
    view_o.seq = seq_q;
    view_o.count = count_q;
    view_o.thresh = thresh_q;
    view_o.ctrl = ctrl_q;
    view_o.th_reached = th_reached_q;
  end

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_win_onehot, win_oh, clk_i, rst_ni)
  `IDSCP_ASSERT(a_win_iff_hit, (|win_oh) == any_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_win_is_hit, |win_oh, (win_oh & ~hit) == '0, clk_i, rst_ni)
  // No event lost: each event of the bank is recorded or sets overflow (corrected ones are also
  // counted, checked below).
  `IDSCP_ASSERT_IMPLY(a_event_kept, any_hit, take || ovf_set, clk_i, rst_ni)
  `IDSCP_ASSERT(a_event_leaves_valid, any_hit |=> rec_valid_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_multi_sets_ovf, multi |=> rec_ovf_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_met_record_sets_ovf, (any_hit && rec_valid_eff) |=> rec_ovf_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_take_sev, take |=> (rec_sev_q == $past(max_sev)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_higher_sev_taken, (any_hit && rec_valid_eff && (max_sev > rec_sev_q)) |-> take,
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_ce_counted, (ce_inc_d != '0) |=> (ce_inc_q == $past(ce_inc_d)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_ce_inc_range, int'(ce_inc_q) <= int'(NumPorts), clk_i, rst_ni)
  `IDSCP_ASSERT(a_count_monotonic, !wr_i.count |=> (count_q >= $past(count_q)), clk_i, rst_ni)
  // Sequence number: incremented by one exactly in the cycles in which the record changes.
  `IDSCP_ASSERT(a_seq_bump, rec_change |=> (seq_q == $past(seq_q) + emu_seq_t'(1)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_seq_hold, !rec_change |=> (seq_q == $past(seq_q)), clk_i, rst_ni)
  // Independent of rec_change: a visible change of valid, overflow or a record field implies an
  // increment.
  `IDSCP_ASSERT(a_seq_visible, (view_o.rec != $past(view_o.rec)) |-> (seq_q != $past(seq_q)),
                clk_i, rst_ni)
  // A stale clear removes nothing: without an event of the bank the record and the sequence
  // number stay as they are.
  `IDSCP_ASSERT_IMPLY(a_stale_no_clear, stale_o, !clr_valid && !clr_ovf, clk_i, rst_ni)
  `IDSCP_ASSERT(a_stale_keeps_record, (stale_o && !any_hit) |=> ((view_o.rec == $past(view_o.rec)
                                      ) && (seq_q == $past(seq_q))), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_stale_only_write, stale_o, wr_i.status, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_view_known, view_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_stale_known, stale_o, clk_i, rst_ni)

endmodule
