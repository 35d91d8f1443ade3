// idscp_dc_excl: state of the exclusive accesses of the parked slots (Cfg.axi_exclusive only).
// Function: per slot, whether it holds an exclusive sequence (an LR, SC or AMO of the uncached
// port), its phase (the exclusive write is next or outstanding), the AMO's attempts and whether
// its line invalidation was taken by idscp_dc_xinv (instantiated here); per hart, the local
// reservation (valid, word address, epoch) and whether the TCM's reservation may be stale. From
// them: an SC that fails at once without an access (no valid reservation of its address in the
// present epoch; or an SC to the DTCM after an exclusive LR or SC, whose TCM reservation may be
// of an older LR), and the word of the exclusive write (SC operand, or the AMO function of the
// old word and the operand). The reservation is set by an LR answered EXOKAY and cleared by a
// trap (resv_clear_i), a restart, every exclusive access issued, the SC's own check, the commit
// of an SC to the DTCM and an LR to the DTCM; a reservation of an earlier epoch is not valid.
// The exclusive-access events of the slots (read answered OKAY, AMO attempts exhausted) leave
// as one event per cycle. A slot requests its line invalidation only once its hart has no store
// in the store buffer that is not acknowledged (sb_busy_i), so that the invalidation's marking
// does not drop the fill that an earlier store of the hart waits for (write-allocate) and its
// flush writes back the line with that store merged. (Stores that reach the store buffer later,
// released by the recovery unit, and partial line writes of stores that missed are waited for by
// the exclusive read, with every wait for the hart's stores.)
// Write-back (Cfg.wb_dcache): per hart the line of its exclusive sequence is kept out of the cache
// (xl_valid_o, xl_line_o, from flops): the slot's line from the cycle after the slot write of its
// LR, SC or AMO to the cycle after its last invalidation ends, and while the reservation is valid
// in the present epoch the reserved line. The W stage allocates no MSHR for such a line, so no copy
// of it read before an exclusive write is made dirty and written back over that write by the flush
// after it; a slot's invalidation starts only when its line is kept out (the lock is visible to the
// W stage before the invalidation's stale marking, which drops every fill allocated earlier). A
// slot cancelled while its exclusive write is outstanding keeps its line out until the write's
// acknowledge arrives (unc_rsp_*: the hart's next uncached write acknowledge); the invalidations of
// the hart's next sequence wait for it.
// Latency: every output but x_wdata_o and the events from flops; x_wdata_o one adder after the
// slot's flops; events combinational from the slot's response handling.
// Handshakes: idscp_dc_xinv's (request held until granted, done pulse).
`include "idscp_assert.svh"

module idscp_dc_excl #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Slots: state, port, request, result register, cancel and issue
    input idscp_dc_pkg::slot_state_e [N-1:0] state_i,
    input idscp_dc_pkg::slot_port_e [N-1:0] port_i,
    input idscp_cmp_pkg::lsu_req_t [N-1:0] req_i,
    input idscp_pkg::word_t [N-1:0] rdata_i,
    input logic [N-1:0] cancel_i,
    input logic [N-1:0] issued_i,
    // The hart has a store-buffer entry not acknowledged
    input logic [N-1:0] sb_busy_i,
    // Run control and traps
    input idscp_pkg::epoch_t [N-1:0] epoch_i,
    input logic [N-1:0] restart_i,
    input logic [N-1:0] resv_clear_i,
    // Slot write by the pipeline (a committed request) or a replay
    input logic wr_valid_i,
    input logic wr_replay_i,
    input logic [HIdxW-1:0] wr_idx_i,
    input idscp_dc_pkg::line_addr_t wr_line_i,
    input idscp_dc_pkg::slot_port_e wr_port_i,
    input idscp_cmp_pkg::lsu_op_e wr_op_i,
    // Events of the slots' response handling
    input logic [N-1:0] ev_wr_set_i,  // AMO read EXOKAY
    input logic [N-1:0] ev_retry_i,  // AMO write OKAY, not last
    input logic [N-1:0] ev_resv_set_i,  // LR EXOKAY
    input logic [N-1:0] ev_noexcl_i,  // exclusive read OKAY
    input logic [N-1:0] ev_retries_i,  // AMO write OKAY, last
    // Per slot state
    output logic [N-1:0] x_op_o,
    output logic [N-1:0] x_wr_o,
    output logic [N-1:0] x_last_o,
    output logic [N-1:0] x_taken_o,
    output logic [N-1:0] x_local_fail_o,
    output idscp_pkg::word_t [N-1:0] x_wdata_o,
    output logic [N-1:0] xi_done_o,
    // Write-back: the line of each hart's exclusive sequence or reservation, not to be allocated
    output logic [N-1:0] xl_valid_o,
    output idscp_dc_pkg::line_addr_t [N-1:0] xl_line_o,
    // Line invalidation: stale marking and store update lookup
    input logic sb_stale_valid_i,
    output logic mark_valid_o,
    output idscp_dc_pkg::line_addr_t mark_line_o,
    output logic up_valid_o,
    output idscp_dc_pkg::line_addr_t up_line_o,
    output idscp_pkg::hart_id_t up_hart_o,
    input logic up_take_i,
    input logic up_done_i,
    // Write-back (Cfg.wb_dcache): retry of the lookup, lines of the eviction buffer
    input logic up_retry_i,
    // Write-back: uncached responses (the acknowledge of a cancelled slot's exclusive write)
    input logic unc_rsp_valid_i,
    input idscp_pkg::mem_rsp_t unc_rsp_i,
    input logic [idscp_dc_pkg::EvbEntries-1:0] evb_valid_i,
    input idscp_dc_pkg::line_addr_t [idscp_dc_pkg::EvbEntries-1:0] evb_line_i,
    // Exclusive access not granted
    output logic xev_valid_o,
    output logic [2:0] xev_cause_o,
    output idscp_pkg::hart_id_t xev_hart_o,
    output idscp_pkg::addr_t xev_addr_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_excl: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_en_check, Cfg.axi_exclusive, "idscp_dc_excl: AXI exclusives disabled")

  localparam int unsigned WordAddrW = AddrW - 2;

  logic [N-1:0] wr_q;
  logic [N-1:0] taken_q;
  logic [ExclTryW-1:0] tries_q[N];
  logic [N-1:0] resv_valid_q;
  logic [WordAddrW-1:0] resv_addr_q[N];
  epoch_t resv_epoch_q[N];
  logic [N-1:0] tcm_resv_stale_q;
  logic [N-1:0] xi_req;
  logic [N-1:0] xl_seq_q;  // the lock holds the slot's line (a sequence in progress)
  logic [N-1:0] xi_gnt;
  line_addr_t [N-1:0] xi_lines;

  for (genvar h = 0; h < N; h++) begin : g_hart
    lsu_req_t r;
    logic     pipe_wr;  // the pipeline writes slot h (a committed request)
    logic     lr_commit;
    logic     sc_commit;
    logic     resv_ok;  // a valid reservation of the slot's address in the present epoch
    logic     resv_clr;

    assign r = req_i[h];
    assign pipe_wr = wr_valid_i && !wr_replay_i && (wr_idx_i == HIdxW'(h));
    assign lr_commit = pipe_wr && (wr_op_i == LSU_LR);
    assign sc_commit = pipe_wr && (wr_op_i == LSU_SC);

    assign x_op_o[h] = (port_i[h] == PORT_UNC) && (r.op != LSU_LOAD);
    assign x_wr_o[h] = wr_q[h];
    assign x_last_o[h] = (tries_q[h] == ExclTryW'(ExclAmoAttempts - 1));
    assign x_taken_o[h] = taken_q[h];
    assign resv_ok = resv_valid_q[h] && (resv_addr_q[h] == r.addr[AddrW-1:2])
                     && (resv_epoch_q[h] == epoch_i[h]);
    assign x_local_fail_o[h] = (state_i[h] == SLOT_ISSUE) && (r.op == LSU_SC)
                               && ((x_op_o[h] && !resv_ok)
                                   || ((port_i[h] == PORT_TCM) && tcm_resv_stale_q[h]));
    assign x_wdata_o[h] = (r.op == LSU_AMO) ? amo_apply(r.amo, rdata_i[h], r.wdata) : r.wdata;
    assign xi_req[h] = (state_i[h] == SLOT_XINV) && !taken_q[h] && !cancel_i[h] && !sb_busy_i[h]
                       && (!Cfg.wb_dcache || xl_seq_q[h]);
    assign xi_lines[h] = r.addr[AddrW-1:LineOffW];
    // Cleared by a trap or restart, by every exclusive access issued (an LR's read replaces it),
    // by the SC's own check, and by an LR or SC to the DTCM at its commit: every SC of the hart
    // ends the reservation, also one that fails at once or goes to the TCM subsystem. A faulting
    // SC never reaches a slot; its trap clears the reservation.
    assign resv_clr = resv_clear_i[h] || restart_i[h] || (issued_i[h] && x_op_o[h])
                      || (x_local_fail_o[h] && x_op_o[h])
                      || ((lr_commit || sc_commit) && (wr_port_i == PORT_TCM));

    // Sequence state of the slot: phase, attempts, invalidation taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_q[h] <= 1'b0;
        tries_q[h] <= '0;
        taken_q[h] <= 1'b0;
      end else begin
        if (pipe_wr) begin
          wr_q[h] <= (wr_op_i == LSU_SC);
          tries_q[h] <= '0;
        end else if (ev_wr_set_i[h]) begin
          wr_q[h] <= 1'b1;
        end else if (ev_retry_i[h]) begin
          wr_q[h] <= 1'b0;
          tries_q[h] <= tries_q[h] + 1'b1;
        end
        if (xi_gnt[h]) begin
          taken_q[h] <= 1'b1;
        end else if (xi_done_o[h] || cancel_i[h]) begin
          taken_q[h] <= 1'b0;
        end
      end
    end

    // Reservation of the hart, and whether the TCM's reservation of the hart may be older than
    // its latest LR or SC (an exclusive LR or SC does not reach the TCM subsystem)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resv_valid_q[h] <= 1'b0;
        tcm_resv_stale_q[h] <= 1'b0;
      end else begin
        if (resv_clr) begin
          resv_valid_q[h] <= 1'b0;
        end else if (ev_resv_set_i[h] && !cancel_i[h]) begin
          resv_valid_q[h] <= 1'b1;
        end
        if (restart_i[h] || (lr_commit && (wr_port_i == PORT_TCM))) begin
          tcm_resv_stale_q[h] <= 1'b0;
        end else if ((lr_commit || sc_commit) && (wr_port_i == PORT_UNC)) begin
          tcm_resv_stale_q[h] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (ev_resv_set_i[h]) begin
        resv_addr_q[h]  <= r.addr[AddrW-1:2];
        resv_epoch_q[h] <= epoch_i[h];
      end
    end

    // Write-back: the line kept out of the cache. A sequence is in progress from the slot write of
    // its request (seq_start: the W stage parks an exclusive access on the uncached port) to the
    // end of its last invalidation (the slot completes then); an SC succeeds only with a valid
    // reservation of the present epoch, so the reserved line stays kept out between an LR and its
    // SC.
    if (Cfg.wb_dcache) begin : g_lock
      logic       seq_start;
      logic       in_seq;
      logic       resv_live;
      logic       wr_cancel;  // the slot is cancelled with its exclusive write outstanding
      logic       wr_ack;  // an uncached write acknowledge of the hart
      logic       xw_pend;  // a cancelled slot's exclusive write is not yet acknowledged
      logic       xw_pend_q;
      logic       xl_valid_q;
      line_addr_t xl_line_q;
      assign seq_start = pipe_wr && (wr_port_i == PORT_UNC) && (wr_op_i != LSU_LOAD);
      assign in_seq = x_op_o[h] && (state_i[h] != SLOT_IDLE) && (state_i[h] != SLOT_DONE);
      assign resv_live = resv_valid_q[h] && (resv_epoch_q[h] == epoch_i[h]);
      // Only exclusive writes are uncached writes, and the hart's next one waits for this one's
      // acknowledge (its invalidation waits for xl_seq_q), so the next write acknowledge is its.
      assign wr_cancel = cancel_i[h] && x_op_o[h] && wr_q[h] && (state_i[h] == SLOT_WAIT_RSP);
      assign wr_ack = unc_rsp_valid_i && unc_rsp_i.write && (unc_rsp_i.hart == hart_id_t'(h + 1));
      assign xw_pend = (xw_pend_q || wr_cancel) && !wr_ack;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          xw_pend_q   <= 1'b0;
          xl_valid_q  <= 1'b0;
          xl_seq_q[h] <= 1'b0;
        end else begin
          xw_pend_q   <= xw_pend;
          xl_valid_q  <= seq_start || in_seq || resv_live || xw_pend;
          xl_seq_q[h] <= (seq_start || in_seq) && !xw_pend_q;
        end
      end
      // The line of a cancelled slot's outstanding write stays until its acknowledge; a new
      // sequence or reservation of the hart takes the register after it.
      always_ff @(posedge clk_i) begin
        if (seq_start && !xw_pend_q) begin
          xl_line_q <= wr_line_i;
        end else if (in_seq && !xw_pend_q) begin
          xl_line_q <= r.addr[AddrW-1:LineOffW];
        end else if (resv_live && !xw_pend_q) begin
          xl_line_q <= resv_addr_q[h][WordAddrW-1:LineOffW-2];
        end
      end
      assign xl_valid_o[h] = xl_valid_q;
      assign xl_line_o[h]  = xl_line_q;
    end else begin : g_no_lock
      assign xl_valid_o[h] = 1'b0;
      assign xl_line_o[h]  = '0;
      assign xl_seq_q[h]   = 1'b0;
    end

    // Only exclusive sequences invalidate lines; an AMO never attempts more than the bound.
    `IDSCP_ASSERT_IMPLY(a_xinv_only_excl, state_i[h] == SLOT_XINV, x_op_o[h], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_retry_bound, ev_retry_i[h], !x_last_o[h], clk_i, rst_ni)
    // The write phase follows only an exclusive read answered EXOKAY (an SC starts in it).
    `IDSCP_ASSERT_IMPLY(a_wr_set_read, ev_wr_set_i[h], x_op_o[h] && !wr_q[h], clk_i, rst_ni)
    // An invalidation is taken only with the hart's store-buffer entries acknowledged.
    `IDSCP_ASSERT_IMPLY(a_gnt_stores_done, xi_gnt[h], !sb_busy_i[h], clk_i, rst_ni)
  end

  if (!Cfg.wb_dcache) begin : g_no_wb
    logic unused_unc;
    assign unused_unc = ^{unc_rsp_valid_i, unc_rsp_i};
  end

  idscp_dc_xinv #(
      .Cfg(Cfg)
  ) u_xinv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (xi_req),
      .line_i          (xi_lines),
      .gnt_o           (xi_gnt),
      .done_o          (xi_done_o),
      .sb_stale_valid_i(sb_stale_valid_i),
      .mark_valid_o    (mark_valid_o),
      .mark_line_o     (mark_line_o),
      .up_valid_o      (up_valid_o),
      .up_line_o       (up_line_o),
      .up_hart_o       (up_hart_o),
      .up_take_i       (up_take_i),
      .up_done_i       (up_done_i),
      .up_retry_i      (up_retry_i),
      .evb_valid_i     (evb_valid_i),
      .evb_line_i      (evb_line_i)
  );

  // Exclusive-access events: only an uncached response ends a sequence with one, so at most one
  // hart raises one per cycle.
  logic [HIdxW-1:0] ev_idx;

  always_comb begin
    ev_idx = '0;
    for (int h = N - 1; h >= 0; h--) begin
      if (ev_noexcl_i[h] || ev_retries_i[h]) begin
        ev_idx = HIdxW'(h);
      end
    end
  end

  assign xev_valid_o = |(ev_noexcl_i | ev_retries_i);
  assign xev_cause_o = ev_retries_i[ev_idx] ? ExclCauseRetries : ExclCauseNoExcl;
  assign xev_hart_o  = req_i[ev_idx].hart;
  assign xev_addr_o  = req_i[ev_idx].addr;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_xev_onehot, ev_noexcl_i | ev_retries_i, clk_i, rst_ni)

endmodule
