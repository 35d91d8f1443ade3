// idscp_axim_txn: transaction table and response path of the AXI manager.
// One slot per outstanding transaction (Cfg.axi_outstanding): a request takes the lowest free slot
// when accepted (alloc_i) and keeps it until its completion is delivered and its AXI response, if
// any, has arrived or timed out; the free mask is the credit pool. At a response time-out (one
// slot per cycle) the slot's ID moves into the timed-out ID table (idscp_axim_xtab), which drops
// the late R beats and B by ID and frees its entry with the final one; the slot frees once its
// error completion is delivered. IDs in a busy slot or the table are not accepted (same_id_o), so
// a late response never reaches a new transaction. With the table full a timed-out slot is held
// (drops its late responses itself) and raises one fatal event (cause 5, with the ID); retire_i
// frees every table entry and held slot. XTAB counts come from flops.
// R and B are registered on arrival (rready = bready = 1); R beats are delivered in the next
// cycle; B results, time-outs and denials are queued in the slot and delivered by a round-robin
// pick, one beat per cycle, never to the source of the cycle's R beat (a timed-out read delivers
// each missing beat with error). A write-back burst's completion waits until its last beat is
// accepted (wb_open_i low): a local acknowledge follows the last W beat as a B does.
// Error events are logged once per transaction (the fatal one also after an earlier error); an
// R-beat event wins over a queued one, which waits. EXOKAY (Cfg.axi_exclusive) comes from the R
// beat or is kept in the slot with the B; OKAY, errors, time-outs and denials give exokay = 0.
// Latency: R or B at the pins in cycle u -> rsp_* at u+2 (queued completions later when blocked).
`include "idscp_assert.svh"

module idscp_axim_txn #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned TimeoutW = 24,
    localparam int unsigned CountW = $clog2(Cfg.axi_outstanding + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Same-ID check of the presented requests, one ID per source
    input  logic [idscp_pkg::NumMemSrcs-1:0][idscp_pkg::AxiIdW-1:0] src_id_i,
    output logic [idscp_pkg::NumMemSrcs-1:0]                        same_id_o,

    // Slot allocation (one per cycle); slot_avail_o comes from flops
    output logic                                     slot_avail_o,
    input  logic                                     alloc_i,
    input  logic             [idscp_pkg::AxiIdW-1:0] alloc_id_i,
    input  idscp_pkg::addr_t                         alloc_addr_i,
    input  logic                                     alloc_write_i,
    input  logic                                     alloc_burst_i,
    input  logic                                     alloc_deny_i,
    // Write-back bursts (Cfg.wb_dcache): the allocation is a burst's first beat; the burst's
    // later beats are still to be accepted (its completion waits)
    input  logic                                     alloc_wb_i,
    input  logic                                     wb_open_i,

    // Response timeout in cycles (0 = off)
    input logic [TimeoutW-1:0] timeout_i,

    // Timed-out ID table: retire command (one-cycle pulse) and state for the XTAB register
    input  logic              retire_i,
    output logic [CountW-1:0] xtab_count_o,
    output logic              xtab_full_o,
    output logic [CountW-1:0] held_count_o,

    // AXI response channels
    input  logic                   m_b_valid_i,
    output logic                   m_b_ready_o,
    input  idscp_axi_pkg::axim_b_t m_b_i,
    input  logic                   m_r_valid_i,
    output logic                   m_r_ready_o,
    input  idscp_axi_pkg::axim_r_t m_r_i,

    // Responses to the sources
    output logic                [idscp_pkg::NumMemSrcs-1:0] rsp_valid_o,
    output idscp_pkg::mem_rsp_t [idscp_pkg::NumMemSrcs-1:0] rsp_o,

    // Bus error events
    output idscp_pkg::err_event_t err_o
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  localparam int unsigned NumSlots = Cfg.axi_outstanding;
  localparam int unsigned SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  // Timed-out ID table: one entry per slot, so a full set of silent transactions can time out
  // with every slot freed.
  localparam int unsigned NumExp = NumSlots;
  // Beats of a completion: 4 for a refill burst, 1 otherwise.
  localparam int unsigned BeatCntW = 3;
  localparam logic [BeatCntW-1:0] BurstBeats = BeatCntW'(4);
  localparam logic [BeatCntW-1:0] SingleBeats = BeatCntW'(1);

  // Fields of the AXI ID {src, hart, epoch, tag}.
  localparam int unsigned IdTagLo = 0;
  localparam int unsigned IdEpochLo = MemTagW;
  localparam int unsigned IdHartLo = MemTagW + EpochW;
  localparam int unsigned IdSrcLo = MemTagW + EpochW + HartIdW;
  typedef logic [AxiIdW-1:0] axi_id_t;

  // Error causes in syndrome[2:0].
  typedef enum logic [2:0] {
    CAUSE_NONE    = 3'd0,
    CAUSE_SLVERR  = 3'd1,
    CAUSE_DECERR  = 3'd2,
    CAUSE_TIMEOUT = 3'd3,
    CAUSE_DENIED  = 3'd4,
    CAUSE_XFULL   = 3'd5   // time-out with the timed-out ID table full (fatal)
  } cause_e;

  // Syndrome fields: cause, direction, source; with CAUSE_XFULL also the ID's tag and epoch.
  localparam int unsigned SynCauseLo = 0;
  localparam int unsigned SynWriteBit = 3;
  localparam int unsigned SynSrcLo = 4;
  localparam int unsigned SynTagLo = 7;
  localparam int unsigned SynEpochLo = SynTagLo + MemTagW;

  // Source field of an ID.
  function automatic mem_src_e id_src(axi_id_t id);
    mem_src_e src;
    src = mem_src_e'(id >> IdSrcLo);
    return src;
  endfunction

  function automatic cause_e resp_cause(axi_resp_e resp);
    return (resp == AXI_RESP_DECERR) ? CAUSE_DECERR : CAUSE_SLVERR;
  endfunction

  // Response fields that come from the ID.
  function automatic mem_rsp_t rsp_from_id(axi_id_t id);
    mem_rsp_t rsp;
    rsp = '0;
    rsp.src = id_src(id);
    rsp.hart = id[IdHartLo+:HartIdW];
    rsp.epoch = id[IdEpochLo+:EpochW];
    rsp.tag = id[IdTagLo+:MemTagW];
    return rsp;
  endfunction

  function automatic err_event_t make_err(axi_id_t id, addr_t addr, logic write, cause_e cause);
    err_event_t ev;
    ev = '0;
    ev.valid = 1'b1;
    ev.src = ERR_SRC_AXI;
    ev.sev = (cause == CAUSE_XFULL) ? SEV_FATAL : SEV_UNCORRECTED;
    ev.hart = id[IdHartLo+:HartIdW];
    ev.addr = addr;
    ev.syndrome[SynCauseLo+:3] = cause;
    ev.syndrome[SynWriteBit] = write;
    ev.syndrome[SynSrcLo+:3] = id_src(id);
    if (cause == CAUSE_XFULL) begin
      ev.syndrome[SynTagLo+:MemTagW]  = id[IdTagLo+:MemTagW];
      ev.syndrome[SynEpochLo+:EpochW] = id[IdEpochLo+:EpochW];
    end
    return ev;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Slot state. Control bits are reset; ID, address and completion data are written on events.
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] busy_q;  // slot holds a transaction
  logic [NumSlots-1:0] owed_q;  // AXI response (last R beat or B) still expected
  logic [NumSlots-1:0] pend_q;  // completion queued for delivery from the slot
  logic [NumSlots-1:0] expired_q;  // held: timed out with the table full, late responses dropped
  logic [NumSlots-1:0] logged_q;  // error event already raised for this transaction
  logic [NumSlots-1:0] fatal_q;  // the fatal event of a time-out with the table full is owed
  axi_id_t [NumSlots-1:0] id_q;
  addr_t [NumSlots-1:0] addr_q;
  logic [NumSlots-1:0] write_q;
  logic [NumSlots-1:0] burst_q;
  logic [NumSlots-1:0][BeatCntW-1:0] rcvd_q;  // R beats delivered to the source
  logic [NumSlots-1:0][BeatCntW-1:0] pend_beats_q;  // beats left in the queued completion
  logic [NumSlots-1:0] pend_err_q;  // queued completion carries an error
  cause_e [NumSlots-1:0] pend_cause_q;
  logic [NumSlots-1:0][TimeoutW-1:0] timer_q;

  // ---------------------------------------------------------------------------------------------
  // Allocation and same-ID check
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] alloc_oh;  // lowest free slot, one-hot

  always_comb begin
    alloc_oh = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (!busy_q[k] && (alloc_oh == '0)) begin
        alloc_oh[k] = 1'b1;
      end
    end
  end

  assign slot_avail_o = !(&busy_q);

  logic [NumMemSrcs-1:0] slot_same_id;
  logic [NumMemSrcs-1:0] x_same_id;

  always_comb begin
    slot_same_id = '0;
    for (int unsigned s = 0; s < NumMemSrcs; s++) begin
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (busy_q[k] && (id_q[k] == src_id_i[s])) begin
          slot_same_id[s] = 1'b1;
        end
      end
    end
  end

  assign same_id_o = slot_same_id | x_same_id;

  // ---------------------------------------------------------------------------------------------
  // Response input registers (never back-pressured)
  // ---------------------------------------------------------------------------------------------
  logic    r_valid_q;
  axim_r_t r_q;
  logic    b_valid_q;
  axim_b_t b_q;

  assign m_r_ready_o = 1'b1;
  assign m_b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_r_valid_i;
      b_valid_q <= m_b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_r_valid_i) begin
      r_q <= m_r_i;
    end
    if (m_b_valid_i) begin
      b_q <= m_b_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R beat: lookup, discard of expired slots, delivery and error event
  // ---------------------------------------------------------------------------------------------
  logic     [NumSlots-1:0] r_hit;
  logic                    r_drop;
  logic                    r_deliver;
  logic                    r_log;
  addr_t                   r_addr;
  mem_src_e                r_src;

  always_comb begin
    r_hit = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      r_hit[k] = r_valid_q && busy_q[k] && owed_q[k] && !write_q[k] && (id_q[k] == r_q.id);
    end
  end

  always_comb begin
    r_addr = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (r_hit[k]) begin
        r_addr = r_addr | addr_q[k];
      end
    end
  end

  assign r_src = id_src(r_q.id);
  assign r_drop = |(r_hit & expired_q);
  assign r_deliver = (r_hit != '0) && !r_drop;
  assign r_log = r_deliver && r_q.resp[1] && !(|(r_hit & logged_q));

  // ---------------------------------------------------------------------------------------------
  // B: lookup; the result is queued in the slot (or discarded when expired)
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] b_hit;

  always_comb begin
    b_hit = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      b_hit[k] = b_valid_q && busy_q[k] && owed_q[k] && write_q[k] && (id_q[k] == b_q.id);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response time-out: counts cycles from acceptance while the AXI response is owed. A response
  // in the same cycle as the expiry wins. One slot expires per cycle (lowest index), so one ID
  // enters the table per cycle; a slot that waits expires in a later cycle.
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] expire_cand;
  logic [NumSlots-1:0] expire;
  logic                x_room;
  logic                expire_any;
  logic                expire_move;  // the expiring slot's ID moves into the table

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      expire_cand[k] = busy_q[k] && owed_q[k] && !expired_q[k] && (timeout_i != '0) &&
                       (timer_q[k] >= timeout_i) && !b_hit[k] && !(r_hit[k] && r_q.last);
    end
  end

  always_comb begin
    expire = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (expire_cand[k] && (expire == '0)) begin
        expire[k] = 1'b1;
      end
    end
  end

  assign expire_any  = (expire != '0);
  assign expire_move = expire_any && x_room;

  // ID and direction of the expiring slot (AND-OR over the one-hot expire).
  axi_id_t exp_id;
  logic    exp_write;

  always_comb begin
    exp_id = '0;
    exp_write = 1'b0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (expire[k]) begin
        exp_id = exp_id | id_q[k];
        exp_write = exp_write | write_q[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Timed-out ID table: late R beats and B of timed-out transactions are dropped there; the
  // final one (last R beat, or B) frees the entry.
  // ---------------------------------------------------------------------------------------------
  logic x_r_hit;
  logic x_b_hit;

  idscp_axim_xtab #(
      .NumEntries(NumExp)
  ) u_xtab (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_id_i    (src_id_i),
      .same_id_o   (x_same_id),
      .room_o      (x_room),
      .push_i      (expire_move),
      .push_id_i   (exp_id),
      .push_write_i(exp_write),
      .r_valid_i   (r_valid_q),
      .r_id_i      (r_q.id),
      .r_last_i    (r_q.last),
      .r_hit_o     (x_r_hit),
      .b_valid_i   (b_valid_q),
      .b_id_i      (b_q.id),
      .b_hit_o     (x_b_hit),
      .retire_i    (retire_i),
      .count_o     (xtab_count_o)
  );

  assign xtab_full_o = !x_room;

  // Held slots: timed out with the table full and still waiting for their final response.
  logic [NumSlots-1:0] held;
  assign held = busy_q & owed_q & expired_q;

  always_comb begin
    held_count_o = '0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      held_count_o = held_count_o + CountW'(held[k]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Delivery of queued completions: round-robin over pending slots that do not collide with the
  // R beat's source or, when they log an error, with the R beat's error event.
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] dlv_cand;
  logic [NumSlots-1:0] dlv_gnt;
  logic [SlotIdxW-1:0] dlv_idx;
  logic                dlv_valid;
  logic                dlv_log;

  // Slot of the open write-back burst: its completion is not delivered before the burst's last
  // beat has been accepted. Without the write-back D-cache there is no such slot.
  logic [NumSlots-1:0] wb_hold;

  if (Cfg.wb_dcache) begin : gen_wb_hold
    logic [NumSlots-1:0] wb_slot_q;  // slot of the last write-back burst allocated

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_slot_q <= '0;
      end else if (alloc_i && alloc_wb_i) begin
        wb_slot_q <= alloc_oh;
      end
    end

    assign wb_hold = wb_open_i ? wb_slot_q : '0;
  end else begin : gen_no_wb_hold
    assign wb_hold = '0;
    logic unused_wb;
    assign unused_wb = ^{alloc_wb_i, wb_open_i};
  end

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      dlv_cand[k] = pend_q[k] && !wb_hold[k] && !(r_deliver && (id_src(id_q[k]) == r_src)) &&
          !(r_log && pend_err_q[k]);
    end
  end

  idscp_rr_arb #(
      .N(NumSlots)
  ) u_dlv_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dlv_cand),
      .advance_i(dlv_valid),
      .gnt_o    (dlv_gnt),
      .gnt_idx_o(dlv_idx)
  );

  assign dlv_valid = (dlv_cand != '0);
  // The fatal event of a time-out with the table full is raised even after an earlier error beat.
  assign dlv_log   = dlv_valid && pend_err_q[dlv_idx] && (!logged_q[dlv_idx] || fatal_q[dlv_idx]);

  logic dlv_last;  // the delivered beat ends the queued completion

  assign dlv_last = (pend_beats_q[dlv_idx] == SingleBeats);

  // ---------------------------------------------------------------------------------------------
  // Slot next state
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] owed_d;
  logic [NumSlots-1:0] pend_d;
  logic [NumSlots-1:0] expired_d;
  logic [NumSlots-1:0] logged_d;
  logic [NumSlots-1:0] fatal_d;
  logic [NumSlots-1:0] busy_d;
  logic [NumSlots-1:0] alloc_en;

  assign alloc_en = alloc_i ? alloc_oh : '0;

  always_comb begin
    owed_d = owed_q;
    pend_d = pend_q;
    expired_d = expired_q;
    logged_d = logged_q;
    fatal_d = fatal_q;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if ((r_hit[k] && r_q.last) || b_hit[k]) begin
        owed_d[k] = 1'b0;
      end
      if (r_hit[k] && r_log) begin
        logged_d[k] = 1'b1;
      end
      if ((b_hit[k] && !expired_q[k]) || expire[k]) begin
        pend_d[k] = 1'b1;
      end
      // The ID moves into the table (nothing owed any more), or the slot drops its late
      // responses itself when the table is full.
      if (expire[k] && x_room) begin
        owed_d[k] = 1'b0;
      end
      if (expire[k] && !x_room) begin
        expired_d[k] = 1'b1;
        fatal_d[k]   = 1'b1;
      end
      // Retire: a held slot stops waiting (it frees once its completion is delivered).
      if (retire_i && held[k]) begin
        owed_d[k] = 1'b0;
      end
      if (dlv_valid && dlv_gnt[k] && dlv_log) begin
        logged_d[k] = 1'b1;
        fatal_d[k]  = 1'b0;
      end
      if (dlv_valid && dlv_gnt[k] && dlv_last) begin
        pend_d[k] = 1'b0;
      end
      if (alloc_en[k]) begin
        owed_d[k] = !alloc_deny_i;
        pend_d[k] = alloc_deny_i;
        expired_d[k] = 1'b0;
        logged_d[k] = 1'b0;
        fatal_d[k] = 1'b0;
      end
    end
  end

  assign busy_d = alloc_en | (busy_q & (owed_d | pend_d));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      owed_q <= '0;
      pend_q <= '0;
      expired_q <= '0;
      logged_q <= '0;
      fatal_q <= '0;
      timer_q <= '0;
    end else begin
      busy_q <= busy_d;
      owed_q <= owed_d;
      pend_q <= pend_d;
      expired_q <= expired_d;
      logged_q <= logged_d;
      fatal_q <= fatal_d;
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (alloc_en[k]) begin
          timer_q[k] <= '0;
        end else if (busy_q[k] && owed_q[k] && !expired_q[k] && (timer_q[k] != '1)) begin
          timer_q[k] <= timer_q[k] + 1'b1;
        end
      end
    end
  end

  // Beat counters: R beats delivered, and beats left in the queued completion (a timed-out
  // read completes each beat that did not arrive; every other completion is one beat).
  logic [NumSlots-1:0][BeatCntW-1:0] rcvd_next;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      rcvd_next[k] = rcvd_q[k] + BeatCntW'(r_hit[k] && r_deliver);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcvd_q <= '0;
      pend_beats_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (alloc_en[k]) begin
          rcvd_q[k] <= '0;
          pend_beats_q[k] <= SingleBeats;
        end else begin
          rcvd_q[k] <= rcvd_next[k];
          if (expire[k]) begin
            pend_beats_q[k] <= write_q[k] ? SingleBeats :
                (burst_q[k] ? BurstBeats : SingleBeats) - rcvd_next[k];
          end else if (b_hit[k] && !expired_q[k]) begin
            pend_beats_q[k] <= SingleBeats;
          end else if (dlv_valid && dlv_gnt[k]) begin
            pend_beats_q[k] <= pend_beats_q[k] - 1'b1;
          end
        end
      end
    end
  end

  // Slot payload and queued-completion data.
  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_data
    always_ff @(posedge clk_i) begin
      if (alloc_en[k]) begin
        id_q[k] <= alloc_id_i;
        addr_q[k] <= alloc_addr_i;
        write_q[k] <= alloc_write_i;
        burst_q[k] <= alloc_burst_i && !alloc_write_i;
        pend_err_q[k] <= 1'b1;
        pend_cause_q[k] <= CAUSE_DENIED;
      end else if (expire[k]) begin
        pend_err_q[k]   <= 1'b1;
        pend_cause_q[k] <= x_room ? CAUSE_TIMEOUT : CAUSE_XFULL;
      end else if (b_hit[k] && !expired_q[k]) begin
        pend_err_q[k]   <= b_q.resp[1];
        pend_cause_q[k] <= b_q.resp[1] ? resp_cause(b_q.resp) : CAUSE_NONE;
      end
    end
  end

  // EXOKAY of a write acknowledge, kept with the queued completion (exclusive writes). Without AXI
  // exclusives there is no flop.
  logic dlv_exokay;  // the delivered completion carries EXOKAY
  if (Cfg.axi_exclusive) begin : gen_exokay
    logic [NumSlots-1:0] pend_exokay_q;
    for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_exokay
      always_ff @(posedge clk_i) begin
        if (alloc_en[k] || expire[k]) begin
          pend_exokay_q[k] <= 1'b0;
        end else if (b_hit[k] && !expired_q[k]) begin
          pend_exokay_q[k] <= (b_q.resp == AXI_RESP_EXOKAY);
        end
      end
    end
    assign dlv_exokay = pend_exokay_q[dlv_idx];
  end else begin : gen_no_exokay
    assign dlv_exokay = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Output registers: one for R beats, one for queued completions; each source sees at most one
  // of them per cycle.
  // ---------------------------------------------------------------------------------------------
  logic     [NumMemSrcs-1:0] rsp_r_valid_q;
  mem_rsp_t                  rsp_r_q;
  logic     [NumMemSrcs-1:0] rsp_c_valid_q;
  mem_rsp_t                  rsp_c_q;
  mem_rsp_t                  rsp_r_d;
  mem_rsp_t                  rsp_c_d;
  axi_id_t                   dlv_id;

  assign dlv_id = id_q[dlv_idx];

  always_comb begin
    rsp_r_d = rsp_from_id(r_q.id);
    rsp_r_d.write = 1'b0;
    rsp_r_d.rdata = r_q.data;
    rsp_r_d.last = r_q.last;
    rsp_r_d.error = r_q.resp[1];
    rsp_r_d.poison = r_q.resp[1] || r_q.user;
    rsp_r_d.exokay = Cfg.axi_exclusive && (r_q.resp == AXI_RESP_EXOKAY);
  end

  always_comb begin
    rsp_c_d = rsp_from_id(dlv_id);
    rsp_c_d.write = write_q[dlv_idx];
    rsp_c_d.rdata = '0;
    rsp_c_d.last = dlv_last;
    rsp_c_d.error = pend_err_q[dlv_idx];
    rsp_c_d.poison = pend_err_q[dlv_idx] && !write_q[dlv_idx];
    rsp_c_d.exokay = dlv_exokay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_r_valid_q <= '0;
      rsp_c_valid_q <= '0;
    end else begin
      rsp_r_valid_q <= '0;
      rsp_c_valid_q <= '0;
      if (r_deliver) begin
        rsp_r_valid_q[r_src] <= 1'b1;
      end
      if (dlv_valid) begin
        rsp_c_valid_q[id_src(dlv_id)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_deliver) begin
      rsp_r_q <= rsp_r_d;
    end
    if (dlv_valid) begin
      rsp_c_q <= rsp_c_d;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumMemSrcs; s++) begin
      rsp_valid_o[s] = rsp_r_valid_q[s] || rsp_c_valid_q[s];
      rsp_o[s] = rsp_r_valid_q[s] ? rsp_r_q : rsp_c_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error event register
  // ---------------------------------------------------------------------------------------------
  err_event_t err_q;
  err_event_t err_d;

  always_comb begin
    err_d = '0;
    if (r_log) begin
      err_d = make_err(r_q.id, r_addr, 1'b0, resp_cause(r_q.resp));
    end else if (dlv_log) begin
      err_d = make_err(dlv_id, addr_q[dlv_idx], write_q[dlv_idx], pend_cause_q[dlv_idx]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // IDs of busy slots are unique, so a response hits at most one slot.
  `IDSCP_ASSERT_ONEHOT0(a_r_hit_onehot, r_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_b_hit_onehot, b_hit, clk_i, rst_ni)
  // Every response belongs to an outstanding or a timed-out transaction, never to both.
  `IDSCP_ASSERT_IMPLY(a_r_expected, r_valid_q, (r_hit != '0) || x_r_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_b_expected, b_valid_q, (b_hit != '0) || x_b_hit, clk_i, rst_ni)
  `IDSCP_ASSERT(a_r_one_owner, !((r_hit != '0) && x_r_hit), clk_i, rst_ni)
  `IDSCP_ASSERT(a_b_one_owner, !((b_hit != '0) && x_b_hit), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_expire_onehot, expire, clk_i, rst_ni)
  // A queued completion has one to four beats left.
  for (genvar k = 0; k < NumSlots; k++) begin : gen_beat_checks
    `IDSCP_ASSERT_IMPLY(a_pend_beats, pend_q[k],
                        (pend_beats_q[k] != '0) && (pend_beats_q[k] <= BurstBeats), clk_i, rst_ni)
  end
  // Allocation only into a free slot (credit check).
  `IDSCP_ASSERT_IMPLY(a_alloc_credit, alloc_i, slot_avail_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh, clk_i, rst_ni)
  // A source never receives two responses in one cycle.
  `IDSCP_ASSERT(a_rsp_one_per_src, (rsp_r_valid_q & rsp_c_valid_q) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_rsp_r_onehot, rsp_r_valid_q, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_rsp_c_onehot, rsp_c_valid_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_pend_busy, pend_q != '0, (pend_q & ~busy_q) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_owed_busy, owed_q != '0, (owed_q & ~busy_q) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_valid_known, err_o.valid, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_retire_known, retire_i, clk_i, rst_ni)
  // A slot owing the fatal event has its completion queued (the event leaves with its first
  // beat), and the fatal cause is queued only with it.
  `IDSCP_ASSERT_IMPLY(a_fatal_pend, fatal_q != '0, (fatal_q & ~pend_q) == '0, clk_i, rst_ni)
  // A time-out with the table full holds its slot.
  `IDSCP_ASSERT(a_full_holds, (expire_any && !x_room) |=> ((held & $past(expire)) != '0), clk_i,
                rst_ni)
  // After a retire no slot is held except one that timed out in the same cycle.
  `IDSCP_ASSERT(a_retire_held, retire_i |=> ((held & ~$past(expire)) == '0), clk_i, rst_ni)

  // Busy IDs are unique; an ID in the timed-out table is in no slot that still expects a
  // response (the same-ID check covers both), so a response has one owner (a_r_one_owner,
  // a_b_one_owner).
  for (genvar k = 0; k < NumSlots; k++) begin : gen_id_unique
    for (genvar j = k + 1; j < NumSlots; j++) begin : gen_pair
      `IDSCP_ASSERT(a_id_unique, !(busy_q[k] && busy_q[j] && (id_q[k] == id_q[j])), clk_i, rst_ni)
    end
  end

`ifndef SYNTHESIS
  // Exactly one fatal event per time-out with the table full: the time-outs counted minus the
  // fatal events raised equals the slots still owing theirs.
  int unsigned full_timeouts_q;
  int unsigned fatal_events_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_fatal_count_q
    if (!rst_ni) begin
      full_timeouts_q <= 0;
      fatal_events_q  <= 0;
    end else begin
      full_timeouts_q <= full_timeouts_q + 32'(expire_any && !x_room);
      fatal_events_q  <= fatal_events_q + 32'(err_d.valid && (err_d.sev == SEV_FATAL));
    end
  end
  `IDSCP_ASSERT(a_fatal_once, (full_timeouts_q - fatal_events_q) == 32'($countones(fatal_q)),
                clk_i, rst_ni)
`endif

endmodule
