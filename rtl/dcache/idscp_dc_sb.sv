// idscp_dc_sb: merging store buffer of the compute harts.
// Function: Cfg.sb_entries entries in age order, each an aligned doubleword with byte enables,
// written by committed stores in W. A store merges into a queued (not yet presented) entry of the
// same hart and doubleword unless either is a device store; a DTCM entry stays within one 32-bit
// word (the DTCM port writes one word). Entries issue in age order, one per cycle, to the TCM port
// arbiter (DTCM) or the memory port (single-beat write with strobes). An entry is acknowledged by
// the TCM response (tag = entry) or the write acknowledge (hart, epoch, tag), which is registered
// on arrival and matched in the next cycle. An OKAY acknowledge of a cacheable entry first waits
// for the store update of the cache line (up_*: the oldest such entry not taken by up_take_i, one
// a cycle); the entry still counts as unacknowledged until up_done_i. An acknowledged entry stops
// taking part in forwarding and ordering and is retired at the head. An external entry does not
// issue while an older entry to its doubleword is issued and unacknowledged (writes with
// different AXI IDs complete in any order). M-stage lookup: overlap with any unacknowledged entry,
// and forwarding when exactly one entry overlaps, of the load's hart, and it covers every byte.
// Write-back segments (Cfg.wb_dcache): an entry of such a segment never uses a port: at the issue
// pointer it moves at once to the wait for its update (a hit merges into the line, a miss goes to
// the eviction buffer); up_retry_i with up_done_i returns it to that wait. A store released by
// the recovery unit keeps the attributes (write-back included) that its store had at commit.
// Latency: an entry can issue the cycle after it is written; a write acknowledge is matched one
// cycle after its arrival and frees the entry one cycle later; stale_* is registered.
`include "idscp_assert.svh"

module idscp_dc_sb #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned CntW = $clog2(Cfg.sb_entries + 1),
    localparam int unsigned IdxW = $clog2(Cfg.sb_entries)
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // W: committed store
    input  logic                                 st_valid_i,
    input  idscp_pkg::hart_id_t                  st_hart_i,
    input  idscp_pkg::epoch_t                    st_epoch_i,
    input  idscp_pkg::addr_t                     st_addr_i,
    input  logic                      [     1:0] st_size_i,
    input  idscp_pkg::word_t                     st_wdata_i,
    input  logic                                 st_to_tcm_i,
    input  logic                                 st_device_i,
    input  logic                                 st_cacheable_i,
    input  logic                                 st_wb_i,
    // M: load lookup
    input  idscp_pkg::hart_id_t                  ld_hart_i,
    input  idscp_pkg::addr_t                     ld_addr_i,
    input  logic                      [     1:0] ld_size_i,
    output logic                                 ld_overlap_o,
    output logic                                 ld_fwd_o,
    output idscp_pkg::dword_t                    ld_fwd_data_o,
    // Occupancy
    output logic                      [CntW-1:0] free_cnt_o,
    output logic                      [   N-1:0] hart_busy_o,
    // The hart has an entry not yet acknowledged (hart_busy_o without the held interval)
    output logic                      [   N-1:0] entry_busy_o,
    // Memory port (MEM_SRC_SB)
    output logic                                 sb_req_valid_o,
    input  logic                                 sb_req_ready_i,
    output idscp_pkg::mem_req_t                  sb_req_o,
    input  logic                                 sb_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                  sb_rsp_i,
    // TCM port (DTCM writes) and the responses tagged for the store buffer
    output logic                                 tcm_valid_o,
    output idscp_pkg::tcm_req_t                  tcm_req_o,
    input  logic                                 tcm_gnt_i,
    input  logic                                 tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t                  tcm_rsp_i,
    // Acknowledge events
    output logic                                 ack_any_o,
    output logic                                 stale_valid_o,
    output idscp_dc_pkg::line_addr_t             stale_line_o,
    output logic                                 wr_err_o,
    output idscp_pkg::hart_id_t                  wr_err_hart_o,
    output idscp_pkg::epoch_t                    wr_err_epoch_o,
    // Store update of the cache line: the oldest entry waiting for it, and its completion
    output logic                                 up_valid_o,
    output logic                      [IdxW-1:0] up_idx_o,
    output idscp_dc_pkg::dword_addr_t            up_dword_o,
    output logic                      [     7:0] up_be_o,
    output idscp_pkg::dword_t                    up_data_o,
    output idscp_pkg::hart_id_t                  up_hart_o,
    output logic                                 up_wb_o,
    input  logic                                 up_take_i,
    input  logic                                 up_done_i,
    input  logic                                 up_retry_i,
    input  logic                      [IdxW-1:0] up_done_idx_i,
    // Recovery unit (Cfg.recovery; tied off without it): harts whose stores are held, the
    // committed store of such a hart (not entered here), the released stores (program order),
    // the M-stage load lookup of the held stores and its overlap, and the busy flag per hart
    input  logic                      [   N-1:0] rcv_hold_i,
    input  logic                      [   N-1:0] rcv_busy_i,
    output logic                                 rcv_st_valid_o,
    output idscp_cmp_pkg::rcv_st_t               rcv_st_o,
    input  logic                                 rcv_rel_valid_i,
    input  idscp_cmp_pkg::rcv_st_t               rcv_rel_i,
    output logic                                 rcv_rel_ready_o,
    output idscp_cmp_pkg::rcv_ld_t               rcv_ld_o,
    input  logic                                 rcv_ld_hit_i
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::rcv_st_t;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_sb: bad Cfg")

  localparam int unsigned E = Cfg.sb_entries;
  // Free entries that a released store leaves for the stores already accepted in X, M and W.
  localparam int unsigned RelReserve = 4;

  `IDSCP_STATIC_ASSERT(g_rel_check, !Cfg.recovery || (E > RelReserve),
                       "idscp_dc_sb: the recovery unit needs more entries than the reserve")

  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    hart_id_t    hart;
    epoch_t      epoch;
    dword_addr_t dword;
    logic [7:0]  be;
    dword_t      data;
    logic        to_tcm;
    logic        device;
    logic        cacheable;
    logic        wb;         // write-back segment (Cfg.wb_dcache): updated in the cache only
    logic [1:0]  size;       // single store: its size; merged: 3
    logic [2:0]  off;        // single store: its byte offset; merged: 0
  } entry_t;

  // A released store of the recovery unit enters the buffer in this cycle (Cfg.recovery); the
  // entries that released stores allocated take no merge.
  logic           rel_take;
  logic   [E-1:0] released_q;
  logic   [E-1:0] valid_q;
  logic   [E-1:0] issued_q;
  logic   [E-1:0] acked_q;
  logic   [E-1:0] upd_q;  // acknowledged OKAY, waiting for the cache line update
  logic   [E-1:0] upt_q;  // its update is in flight (taken by the store update)
  entry_t         ent_q                                                          [E];
  // dep_q[i][j]: entry j is an older memory write to the same doubleword that was not
  // acknowledged when entry i was written; entry i does not issue until j is acknowledged (write
  // acknowledge, or for a write-back entry its store update done).
  logic   [E-1:0] dep_q                                                          [E];
  idx_t           head_q;
  idx_t           iss_q;
  idx_t           tail_q;

  // ---------------------------------------------------------------------------------------------
  // Issue: the entry at the issue pointer, in age order
  // ---------------------------------------------------------------------------------------------
  logic           iss_valid;
  logic           iss_fire;
  entry_t         iss_ent;

  // Writes with different AXI IDs may be performed and acknowledged in any order: a write waits
  // for the acknowledge of every older write to its doubleword, so that memory, the acknowledges
  // and the cache line updates see same-address writes in one order.
  assign iss_ent   = ent_q[iss_q];
  assign iss_valid = valid_q[iss_q] && !issued_q[iss_q] && (dep_q[iss_q] == '0);
  logic iss_wb;  // the entry at the issue pointer is of a write-back segment: no port
  assign iss_wb = Cfg.wb_dcache && iss_ent.wb;
  assign tcm_valid_o = iss_valid && iss_ent.to_tcm;
  assign sb_req_valid_o = iss_valid && !iss_ent.to_tcm && !iss_wb;
  assign iss_fire = (tcm_valid_o && tcm_gnt_i) || (sb_req_valid_o && sb_req_ready_i)
                    || (iss_valid && iss_wb);

  always_comb begin
    tcm_req_o = '0;
    tcm_req_o.master = TCM_MST_CMP;
    tcm_req_o.hart = iss_ent.hart;
    tcm_req_o.addr = {iss_ent.dword, (iss_ent.be[3:0] == 4'h0), 2'b00};
    tcm_req_o.op = TCM_OP_WRITE;
    tcm_req_o.amo = AMO_SWAP;
    tcm_req_o.be = iss_ent.be;
    tcm_req_o.wdata = iss_ent.data;
    tcm_req_o.tag = {1'b1, (TcmTagW - 1)'(iss_q)};
  end

  // Device stores all use tag 0: one AXI ID per hart keeps them in order. Others use the entry.
  always_comb begin
    sb_req_o = '0;
    sb_req_o.src = MEM_SRC_SB;
    sb_req_o.hart = iss_ent.hart;
    sb_req_o.epoch = iss_ent.epoch;
    sb_req_o.tag = iss_ent.device ? '0 : MemTagW'(iss_q);
    sb_req_o.addr = {iss_ent.dword, iss_ent.off};
    sb_req_o.write = 1'b1;
    sb_req_o.burst = 1'b0;
    sb_req_o.size = iss_ent.size;
    sb_req_o.privileged = 1'b1;
    sb_req_o.instr = 1'b0;
    sb_req_o.wdata = iss_ent.data;
    sb_req_o.wstrb = iss_ent.be;
  end

  // ---------------------------------------------------------------------------------------------
  // Acknowledges
  // ---------------------------------------------------------------------------------------------
  logic                   tcm_ack;
  idx_t                   tcm_ack_idx;
  logic                   mem_ack;
  idx_t                   mem_ack_idx;

  // Write acknowledges are registered before the match over the entries.
  logic                   rsp_valid_q;
  hart_id_t               rsp_hart_q;
  epoch_t                 rsp_epoch_q;
  logic     [MemTagW-1:0] rsp_tag_q;
  logic                   rsp_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= sb_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_rsp_valid_i) begin
      rsp_hart_q  <= sb_rsp_i.hart;
      rsp_epoch_q <= sb_rsp_i.epoch;
      rsp_tag_q   <= sb_rsp_i.tag;
      rsp_error_q <= sb_rsp_i.error;
    end
  end

  assign tcm_ack = tcm_rsp_valid_i && tcm_rsp_i.tag[TcmTagSbBit];
  assign tcm_ack_idx = tcm_rsp_i.tag[IdxW-1:0];

  logic tcm_ack_expected;
  assign tcm_ack_expected = valid_q[tcm_ack_idx] && issued_q[tcm_ack_idx]
                            && !acked_q[tcm_ack_idx] && ent_q[tcm_ack_idx].to_tcm;

  // The write acknowledge belongs to the oldest issued, unacknowledged memory entry with the
  // same hart, epoch and tag (same-ID writes complete in order).
  always_comb begin
    mem_ack = 1'b0;
    mem_ack_idx = '0;
    for (int i = E - 1; i >= 0; i--) begin
      idx_t   k;
      entry_t e;
      logic   tag_ok;
      k = head_q + idx_t'(i);
      e = ent_q[k];
      tag_ok = e.device ? (rsp_tag_q == '0) : (rsp_tag_q == MemTagW'(k));
      if (rsp_valid_q && valid_q[k] && issued_q[k] && !acked_q[k] && !upd_q[k] && !e.to_tcm
          && (e.hart == rsp_hart_q) && (e.epoch == rsp_epoch_q) && tag_ok) begin
        mem_ack = 1'b1;
        mem_ack_idx = k;
      end
    end
  end

  // A cacheable entry written OKAY updates the cache line before it counts as acknowledged.
  logic mem_ack_upd;
  assign mem_ack_upd = mem_ack && ent_q[mem_ack_idx].cacheable && !rsp_error_q;

  logic up_ack;  // a store update completed its entry (not retried)
  assign up_ack = up_done_i && !(Cfg.wb_dcache && up_retry_i);
  // A released store counts as an acknowledge event: a load parked on a held store replays.
  assign ack_any_o = tcm_ack || (mem_ack && !mem_ack_upd) || up_ack || rel_take;

  // A cacheable acknowledge makes line fills of its line stale (their data may predate the
  // write); the event is registered and reaches the MSHRs before the entry's store update can
  // look the line up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_valid_o <= 1'b0;
    end else begin
      stale_valid_o <= mem_ack && ent_q[mem_ack_idx].cacheable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_ack) begin
      stale_line_o <= ent_q[mem_ack_idx].dword[DwordAddrW-1:2];
    end
  end

  // Write errors (imprecise): a memory write error wins over a TCM one in the same cycle.
  always_comb begin
    wr_err_o = 1'b0;
    wr_err_hart_o = ent_q[mem_ack_idx].hart;
    wr_err_epoch_o = ent_q[mem_ack_idx].epoch;
    if (mem_ack && rsp_error_q) begin
      wr_err_o = 1'b1;
    end else if (tcm_ack && tcm_rsp_i.error) begin
      wr_err_o = 1'b1;
      wr_err_hart_o = ent_q[tcm_ack_idx].hart;
      wr_err_epoch_o = ent_q[tcm_ack_idx].epoch;
    end
  end

  // Oldest entry waiting for its cache line update and not yet taken.
  always_comb begin
    up_valid_o = 1'b0;
    up_idx_o   = '0;
    for (int i = E - 1; i >= 0; i--) begin
      idx_t k;
      k = head_q + idx_t'(i);
      if (upd_q[k] && !upt_q[k]) begin
        up_valid_o = 1'b1;
        up_idx_o   = k;
      end
    end
  end
  assign up_dword_o = ent_q[up_idx_o].dword;
  assign up_be_o    = ent_q[up_idx_o].be;
  assign up_data_o  = ent_q[up_idx_o].data;
  assign up_hart_o  = ent_q[up_idx_o].hart;
  assign up_wb_o    = Cfg.wb_dcache && ent_q[up_idx_o].wb;

  // ---------------------------------------------------------------------------------------------
  // W: merge or allocate
  // ---------------------------------------------------------------------------------------------
  dword_addr_t         st_dword;
  logic        [  7:0] st_be;
  dword_t              st_data;
  logic        [E-1:0] merge_hit;
  logic                merge;
  idx_t                merge_idx;

  assign st_dword = st_addr_i[AddrW-1:3];
  assign st_be = lane_be(st_addr_i[2:0], st_size_i);
  assign st_data = lane_data(st_wdata_i, st_addr_i[2:0]);

  // Held stores (Cfg.recovery): a store of a hart whose stores are held goes to its recovery
  // unit; a released store enters here in a cycle without a store of W, as a new entry (it does
  // not merge), while at least RelReserve entries are free. The hold flag is decided from the W
  // flops (hart); only the late commit selects between the two uses of the entry port.
  logic st_hold;
  logic st_direct;
  dword_addr_t rel_dword;
  logic [7:0] rel_be;
  dword_t rel_data;
  logic [E-1:0] rel_dep;

  always_comb begin
    st_hold = 1'b0;
    for (int unsigned h = 0; h < N; h++) begin
      if (Cfg.recovery && rcv_hold_i[h] && (st_hart_i == hart_id_t'(h + 1))) begin
        st_hold = 1'b1;
      end
    end
  end
  assign st_direct = st_valid_i && !st_hold;
  assign rel_take = Cfg.recovery && rcv_rel_valid_i && !st_direct &&
                    (free_cnt_o >= CntW'(RelReserve));
  assign rcv_rel_ready_o = rel_take;
  assign rcv_st_valid_o = st_valid_i && st_hold;
  always_comb begin
    rcv_st_o = '0;
    rcv_st_o.hart = st_hart_i;
    rcv_st_o.epoch = st_epoch_i;
    rcv_st_o.addr = st_addr_i;
    rcv_st_o.size = st_size_i;
    rcv_st_o.wdata = st_wdata_i;
    rcv_st_o.to_tcm = st_to_tcm_i;
    rcv_st_o.device = st_device_i;
    rcv_st_o.cacheable = st_cacheable_i;
    rcv_st_o.wb = Cfg.wb_dcache && st_wb_i;
  end
  assign rel_dword = rcv_rel_i.addr[AddrW-1:3];
  assign rel_be = lane_be(rcv_rel_i.addr[2:0], rcv_rel_i.size);
  assign rel_data = lane_data(rcv_rel_i.wdata, rcv_rel_i.addr[2:0]);

  logic [E-1:0] st_dep;

  for (genvar i = 0; i < E; i++) begin : g_merge
    logic same_word;
    logic same_dword;
    assign same_dword = (ent_q[i].dword == st_dword);
    // Older memory write to the same doubleword, not acknowledged (an acknowledge in this cycle
    // counts: its bit would never be cleared).
    assign st_dep[i] = valid_q[i] && !acked_q[i] && !upd_q[i] && !ent_q[i].to_tcm && !st_to_tcm_i
                       && same_dword && !(mem_ack && (mem_ack_idx == idx_t'(i)));
    assign rel_dep[i] = valid_q[i] && !acked_q[i] && !upd_q[i] && !ent_q[i].to_tcm &&
                        !rcv_rel_i.to_tcm && (ent_q[i].dword == rel_dword) &&
                        !(mem_ack && (mem_ack_idx == idx_t'(i)));
    assign same_word = !ent_q[i].to_tcm || ((ent_q[i].be[3:0] == 4'h0) == (st_be[3:0] == 4'h0));
    // The entry at the issue pointer may be presented on a port: it no longer merges.
    // A store held by the recovery unit does not merge here, nor into a released entry.
    assign merge_hit[i] = valid_q[i] && !issued_q[i] && !(iss_valid && (iss_q == idx_t'(i)))
                          && !ent_q[i].device && !st_device_i && (ent_q[i].hart == st_hart_i)
                          && same_dword && same_word && !st_hold && !released_q[i];
  end

  always_comb begin
    merge = 1'b0;
    merge_idx = '0;
    for (int i = E - 1; i >= 0; i--) begin
      if (merge_hit[i]) begin
        merge = 1'b1;
        merge_idx = idx_t'(i);
      end
    end
  end

  logic alloc;
  assign alloc = (st_direct && !merge) || rel_take;

  // ---------------------------------------------------------------------------------------------
  // M: load lookup
  // ---------------------------------------------------------------------------------------------
  logic [  7:0] ld_be;
  logic [E-1:0] ld_hit;
  assign ld_be = lane_be(ld_addr_i[2:0], ld_size_i);

  for (genvar i = 0; i < E; i++) begin : g_lookup
    assign ld_hit[i] = valid_q[i] && !acked_q[i] && (ent_q[i].dword == ld_addr_i[AddrW-1:3])
                       && ((ent_q[i].be & ld_be) != 8'h00);
  end

  always_comb begin
    ld_fwd_o = 1'b0;
    ld_fwd_data_o = '0;
    for (int unsigned i = 0; i < E; i++) begin
      if (ld_hit[i]) begin
        ld_fwd_data_o = ent_q[i].data;
        ld_fwd_o = (ent_q[i].hart == ld_hart_i) && ((ent_q[i].be & ld_be) == ld_be);
      end
    end
    // Forwarding needs a single overlapping entry (the bytes of older entries are not merged).
    if (((ld_hit & (ld_hit - 1'b1)) != '0) || (Cfg.recovery && rcv_ld_hit_i)) begin
      ld_fwd_o = 1'b0;
    end
  end
  assign ld_overlap_o = (|ld_hit) || (Cfg.recovery && rcv_ld_hit_i);

  // The held stores of the load's hart are compared in its recovery unit; an overlap makes the
  // load wait (it parks and replays after a release or acknowledge), it never forwards.
  always_comb begin
    rcv_ld_o = '0;
    rcv_ld_o.hart = ld_hart_i;
    rcv_ld_o.dword = ld_addr_i[AddrW-1:3];
    rcv_ld_o.be = ld_be;
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    free_cnt_o  = CntW'(E);
    hart_busy_o = '0;
    for (int unsigned i = 0; i < E; i++) begin
      if (valid_q[i]) begin
        free_cnt_o = free_cnt_o - 1'b1;
      end
      if (valid_q[i] && !acked_q[i]) begin
        for (int unsigned h = 0; h < N; h++) begin
          if (ent_q[i].hart == hart_id_t'(h + 1)) begin
            hart_busy_o[h] = 1'b1;
          end
        end
      end
    end
    entry_busy_o = hart_busy_o;
    // A hart's committed interval that is not yet released counts as unacknowledged stores.
    if (Cfg.recovery) begin
      hart_busy_o = hart_busy_o | rcv_busy_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic retire;
  assign retire = valid_q[head_q] && acked_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
      upd_q <= '0;
      upt_q <= '0;
      head_q <= '0;
      iss_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc) begin
        valid_q[tail_q] <= 1'b1;
        issued_q[tail_q] <= 1'b0;
        acked_q[tail_q] <= 1'b0;
        upd_q[tail_q] <= 1'b0;
        upt_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      if (iss_fire) begin
        issued_q[iss_q] <= 1'b1;
        iss_q <= iss_q + 1'b1;
      end
      if (tcm_ack) begin
        acked_q[tcm_ack_idx] <= 1'b1;
      end
      if (mem_ack && !mem_ack_upd) begin
        acked_q[mem_ack_idx] <= 1'b1;
      end
      if (mem_ack_upd) begin
        upd_q[mem_ack_idx] <= 1'b1;
      end
      if (iss_valid && iss_wb) begin
        upd_q[iss_q] <= 1'b1;
      end
      if (up_take_i) begin
        upt_q[up_idx_o] <= 1'b1;
      end
      if (up_done_i) begin
        upt_q[up_done_idx_i] <= 1'b0;
      end
      if (up_ack) begin
        upd_q[up_done_idx_i]   <= 1'b0;
        acked_q[up_done_idx_i] <= 1'b1;
      end
      if (retire) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < E; i++) begin
        dep_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < E; i++) begin
        if (mem_ack) begin
          dep_q[i][mem_ack_idx] <= 1'b0;
        end
        // A write-back entry uses no port: its store update done is its acknowledge (a
        // write-through entry's dependents were released by its write acknowledge).
        if (Cfg.wb_dcache && up_ack) begin
          dep_q[i][up_done_idx_i] <= 1'b0;
        end
      end
      if (alloc) begin
        dep_q[tail_q] <= rel_take ? rel_dep : st_dep;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc && rel_take) begin
      ent_q[tail_q].hart <= rcv_rel_i.hart;
      ent_q[tail_q].epoch <= rcv_rel_i.epoch;
      ent_q[tail_q].dword <= rel_dword;
      ent_q[tail_q].be <= rel_be;
      ent_q[tail_q].data <= rel_data;
      ent_q[tail_q].to_tcm <= rcv_rel_i.to_tcm;
      ent_q[tail_q].device <= rcv_rel_i.device;
      ent_q[tail_q].cacheable <= rcv_rel_i.cacheable;
      ent_q[tail_q].wb <= Cfg.wb_dcache && rcv_rel_i.wb;
      ent_q[tail_q].size <= rcv_rel_i.size;
      ent_q[tail_q].off <= rcv_rel_i.addr[2:0];
    end else if (alloc) begin
      ent_q[tail_q].hart <= st_hart_i;
      ent_q[tail_q].epoch <= st_epoch_i;
      ent_q[tail_q].dword <= st_dword;
      ent_q[tail_q].be <= st_be;
      ent_q[tail_q].data <= st_data;
      ent_q[tail_q].to_tcm <= st_to_tcm_i;
      ent_q[tail_q].device <= st_device_i;
      ent_q[tail_q].cacheable <= st_cacheable_i;
      ent_q[tail_q].wb <= Cfg.wb_dcache && st_wb_i;
      ent_q[tail_q].size <= st_size_i;
      ent_q[tail_q].off <= st_addr_i[2:0];
    end
    if (st_direct && merge) begin
      ent_q[merge_idx].be   <= ent_q[merge_idx].be | st_be;
      ent_q[merge_idx].size <= 2'd3;
      ent_q[merge_idx].off  <= 3'd0;
      for (int unsigned b = 0; b < 8; b++) begin
        if (st_be[b]) begin
          ent_q[merge_idx].data[8*b+:8] <= st_data[8*b+:8];
        end
      end
    end
  end

  // Entries allocated by released stores (Cfg.recovery only).
  if (Cfg.recovery) begin : g_released
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        released_q <= '0;
      end else if (alloc) begin
        released_q[tail_q] <= rel_take;
      end
    end
  end else begin : g_no_released
    assign released_q = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_no_overflow, alloc |-> !valid_q[tail_q], clk_i, rst_ni)
  `IDSCP_ASSERT(a_tcm_ack_owner, tcm_ack |-> tcm_ack_expected, clk_i, rst_ni)
  `IDSCP_ASSERT(a_mem_ack_owner, rsp_valid_q |-> mem_ack, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_is_write, sb_rsp_valid_i |-> sb_rsp_i.write, clk_i, rst_ni)
  `IDSCP_ASSERT(a_up_done_pending, up_done_i |-> (upd_q[up_done_idx_i] && upt_q[up_done_idx_i]),
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_up_take_valid, up_take_i |-> up_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_merge_onehot, $onehot0(merge_hit), clk_i, rst_ni)
  // A held store never enters the buffer before its release.
  `IDSCP_ASSERT(a_held_not_entered, rcv_st_valid_o |-> !(alloc && !rel_take), clk_i, rst_ni)
  // An entry only depends on valid older entries.
  `IDSCP_ASSERT(a_dep_valid, valid_q[iss_q] |-> ((dep_q[iss_q] & ~valid_q) == '0), clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_sb_req_hs, sb_req_valid_o, sb_req_ready_i, sb_req_o, clk_i, rst_ni)
  // A store of a write-back segment never reaches a port.
  `IDSCP_ASSERT_IMPLY(a_wb_no_port, sb_req_valid_o || tcm_valid_o, !iss_wb, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_req_hs, tcm_valid_o, tcm_gnt_i, tcm_req_o, clk_i, rst_ni)

endmodule
