// idscp_dc_park: parked-request slots (one per compute hart).
// Function: a committed PARKED request of hart h is written into slot h by the W stage, which
// gives its first state. Loads wait for their fill-buffer doubleword (captured from the beat
// broadcast: early restart), for the response of their TCM read issued from X, for a free MSHR,
// or for a store-buffer acknowledge or a write-back wake-up, and replay through the cache
// pipeline (rp_*).
// Non-speculative accesses wait until the hart's stores are acknowledged (ordering), then issue
// once into the output register of their port (idscp_dc_park_port): TCM (AMO, LR, SC; then
// through the TCM port's own output register), register bus, fast page, or uncached load port.
// FENCE waits for the stores; FENCE.I then pulses ic_invalidate_o and waits for the I-cache.
// Results are completed through lsu_cpl (round-robin over harts, registered). An epoch change
// or a restart pulse of the hart cancels its slot (also one whose result is ready); an issued
// request stays presented until accepted and its late response completes nothing: the hart's
// next access of the same TCM, register-bus or fast-page port issues after it, one of the
// uncached port only when the old one is of the same epoch (the port's rules). The result of a
// replay still in flight when its slot is cancelled is dropped (a replay writes only a slot in
// lookup). Exclusive accesses (Cfg.axi_exclusive): an LR, SC or AMO to an exclusive-capable
// segment runs its sequence on the uncached port: line invalidation, exclusive read and write
// with the hart's ID, AMO attempts up to ExclAmoAttempts; its per-slot phase, attempts and the
// hart's reservation are kept in idscp_dc_excl.
// Write-back (Cfg.wb_dcache): a cache-block operation waits for its stores, then runs its line
// operation (idscp_dc_cbo) and completes; every wait for the hart's stores (FENCE, FENCE.I, the
// non-speculative accesses, the cache-block operations) also waits for the eviction buffer
// entries that were held when the request parked and for every entry that holds bytes of the
// hart's own stores (an earlier store whose update missed after the park), until their
// write-backs are acknowledged. The line of each hart's exclusive sequence or reservation is
// shown to the W stage (xl_*), which does not allocate it.
// Latency: port request one cycle after issue, from flops, held until accepted; a response is
// written into the slot in its arrival cycle; lsu_cpl follows one cycle later.
`include "idscp_assert.svh"

module idscp_dc_park #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1
) (
    // Clock and reset
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // W: slot write (pipeline commit of a PARKED request, or the result of a replay)
    input  logic                                                       wr_valid_i,
    input  logic                                                       wr_replay_i,
    input  logic                        [                   HIdxW-1:0] wr_idx_i,
    input  idscp_dc_pkg::slot_state_e                                  wr_state_i,
    input  idscp_dc_pkg::slot_port_e                                   wr_port_i,
    input  idscp_cmp_pkg::lsu_req_t                                    wr_req_i,
    input  logic                        [                MshrIdxW-1:0] wr_mshr_i,
    input  idscp_pkg::word_t                                           wr_rdata_i,
    input  logic                                                       wr_fault_i,
    input  idscp_riscv_pkg::exc_cause_e                                wr_cause_i,
    // Status
    input  idscp_pkg::epoch_t           [                       N-1:0] epoch_i,
    input  logic                        [                       N-1:0] restart_i,
    input  logic                        [                       N-1:0] resv_clear_i,
    output logic                        [                       N-1:0] slot_idle_o,
    output logic                        [                       N-1:0] outstanding_o,
    input  logic                        [                       N-1:0] sb_hart_busy_i,
    // The hart has a store-buffer entry not acknowledged (no held interval of the recovery unit)
    input  logic                        [                       N-1:0] sb_entry_busy_i,
    input  logic                                                       sb_ack_i,
    input  logic                                                       mshr_free_i,
    output logic                                                       mshr_waiting_o,
    // Per hart: the parked load waits for a free MSHR (performance-monitor tap)
    output logic                        [                       N-1:0] mshr_wait_o,
    // Replay lookups
    output logic                                                       rp_valid_o,
    output idscp_cmp_pkg::lsu_req_t                                    rp_req_o,
    input  logic                                                       rp_gnt_i,
    // Fill-buffer beat broadcast
    input  logic                                                       beat_valid_i,
    input  logic                        [                MshrIdxW-1:0] beat_mshr_i,
    input  idscp_dc_pkg::dword_sel_t                                   beat_dword_i,
    input  idscp_pkg::dword_t                                          beat_data_i,
    input  logic                                                       beat_bad_i,
    input  logic                                                       beat_abort_i,
    // TCM port (atomics) and the responses tagged for a slot
    output logic                                                       tcm_valid_o,
    output idscp_pkg::tcm_req_t                                        tcm_req_o,
    input  logic                                                       tcm_gnt_i,
    input  logic                                                       tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t                                        tcm_rsp_i,
    // Response of a TCM load issued from X, and its hart
    input  logic                                                       tcm_xrsp_valid_i,
    input  logic                        [                   HIdxW-1:0] tcm_xrsp_idx_i,
    // Uncached load port
    output logic                                                       unc_req_valid_o,
    input  logic                                                       unc_req_ready_i,
    output idscp_pkg::mem_req_t                                        unc_req_o,
    input  logic                                                       unc_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                        unc_rsp_i,
    // Register bus and hart fast page
    output logic                                                       rb_req_valid_o,
    input  logic                                                       rb_req_ready_i,
    output idscp_pkg::rb_req_t                                         rb_req_o,
    input  logic                                                       rb_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t                                         rb_rsp_i,
    output logic                                                       fp_req_valid_o,
    input  logic                                                       fp_req_ready_i,
    output idscp_pkg::rb_req_t                                         fp_req_o,
    input  logic                                                       fp_rsp_valid_i,
    input  idscp_pkg::fp_rsp_t                                         fp_rsp_i,
    // I-cache invalidation (FENCE.I)
    output logic                                                       ic_invalidate_o,
    input  logic                                                       ic_invalidate_busy_i,
    // Line invalidation of the exclusive accesses: stale marking and store update lookup
    input  logic                                                       sb_stale_valid_i,
    output logic                                                       xi_mark_valid_o,
    output idscp_dc_pkg::line_addr_t                                   xi_mark_line_o,
    output logic                                                       xi_valid_o,
    output idscp_dc_pkg::line_addr_t                                   xi_line_o,
    output idscp_pkg::hart_id_t                                        xi_hart_o,
    input  logic                                                       xi_take_i,
    input  logic                                                       xi_done_i,
    input  logic                                                       xi_retry_i,
    // Exclusive access not granted (exclusive read answered OKAY, AMO attempts exhausted)
    output logic                                                       xev_valid_o,
    output logic                        [                         2:0] xev_cause_o,
    output idscp_pkg::hart_id_t                                        xev_hart_o,
    output idscp_pkg::addr_t                                           xev_addr_o,
    // Write-back: line operations of the cache-block operations, eviction buffer lines
    output logic                                                       cb_lop_valid_o,
    output idscp_dc_pkg::lop_kind_e                                    cb_lop_kind_o,
    output idscp_dc_pkg::line_addr_t                                   cb_lop_line_o,
    input  logic                                                       cb_lop_take_i,
    input  logic                                                       cb_lop_done_i,
    input  logic                                                       cb_lop_retry_i,
    input  logic                        [idscp_dc_pkg::EvbEntries-1:0] evb_valid_i,
    input  idscp_dc_pkg::line_addr_t    [idscp_dc_pkg::EvbEntries-1:0] evb_line_i,
    input  logic                        [                       N-1:0] evb_st_busy_i,
    input  logic                                                       wb_wake_i,
    // Write-back and exclusives: the line of each hart's exclusive sequence, not to be allocated
    output logic                        [                       N-1:0] xl_valid_o,
    output idscp_dc_pkg::line_addr_t    [                       N-1:0] xl_line_o,
    // Completions
    output logic                                                       cpl_valid_o,
    input  logic                                                       cpl_ready_i,
    output idscp_cmp_pkg::lsu_cpl_t                                    cpl_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_park: bad Cfg")

  slot_state_e                state_q                                                          [N];
  slot_state_e                state_d                                                          [N];
  slot_port_e                 port_q                                                           [N];
  lsu_req_t                   req_q                                                            [N];
  epoch_t                     epoch_q                                                          [N];
  logic        [MshrIdxW-1:0] mshr_q                                                           [N];
  word_t                      rdata_q                                                          [N];
  logic                       fault_q                                                          [N];
  exc_cause_e                 cause_q                                                          [N];

  // ---------------------------------------------------------------------------------------------
  // Port output registers and response routing
  // ---------------------------------------------------------------------------------------------
  logic        [       N-1:0] cancel;
  logic        [       N-1:0] issue_req;
  logic        [       N-1:0] issued;
  logic        [       N-1:0] outst;
  slot_port_e  [       N-1:0] port_vec;
  lsu_req_t    [       N-1:0] req_vec;
  logic        [       N-1:0] rsp_here;
  dword_t      [       N-1:0] rsp_data;
  logic        [       N-1:0] rsp_bad;
  logic        [       N-1:0] rsp_sc_fail;
  logic        [       N-1:0] rsp_exokay;

  // Exclusive accesses (idscp_dc_excl; all 0 without Cfg.axi_exclusive): per slot, the sequence
  // (x_op), its write phase (x_wr), the AMO's last attempt (x_last), the line invalidation taken
  // (x_taken) and done (xi_done), an SC failing at once without an access (x_local_fail) and the
  // word of the exclusive write (x_wdata: SC operand or AMO result).
  logic        [       N-1:0] x_op;
  logic        [       N-1:0] x_wr;
  logic        [       N-1:0] x_last;
  logic        [       N-1:0] x_taken;
  logic        [       N-1:0] x_local_fail;
  word_t       [       N-1:0] x_wdata;
  logic        [       N-1:0] xi_done;
  // Events of the slot state machines: AMO read EXOKAY (the write follows), AMO write OKAY
  // (another attempt), LR EXOKAY (reservation), exclusive read answered OKAY, AMO write OKAY in
  // its last attempt.
  logic        [       N-1:0] st_busy;  // the hart's stores (and write-backs) not acknowledged
  logic        [       N-1:0] cb_done;  // cache-block operation done
  logic        [       N-1:0] ev_wr_set;
  logic        [       N-1:0] ev_retry;
  logic        [       N-1:0] ev_resv_set;
  logic        [       N-1:0] ev_noexcl;
  logic        [       N-1:0] ev_retries;

  for (genvar h = 0; h < N; h++) begin : g_port_vec
    assign issue_req[h] = (state_q[h] == SLOT_ISSUE) && !st_busy[h] && !cancel[h]
                          && !x_local_fail[h];
    assign port_vec[h] = port_q[h];
    assign req_vec[h] = req_q[h];
  end

  idscp_dc_park_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req),
      .port_i         (port_vec),
      .req_i          (req_vec),
      .epoch_i        (epoch_i),
      .issued_o       (issued),
      .outstanding_o  (outst),
      .rsp_here_o     (rsp_here),
      .rsp_data_o     (rsp_data),
      .rsp_bad_o      (rsp_bad),
      .rsp_sc_fail_o  (rsp_sc_fail),
      .rsp_exokay_o   (rsp_exokay),
      .excl_i         (x_op),
      .excl_write_i   (x_wr),
      .excl_wdata_i   (x_wdata),
      .tcm_valid_o    (tcm_valid_o),
      .tcm_req_o      (tcm_req_o),
      .tcm_gnt_i      (tcm_gnt_i),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i),
      .unc_req_valid_o(unc_req_valid_o),
      .unc_req_ready_i(unc_req_ready_i),
      .unc_req_o      (unc_req_o),
      .unc_rsp_valid_i(unc_rsp_valid_i),
      .unc_rsp_i      (unc_rsp_i),
      .rb_req_valid_o (rb_req_valid_o),
      .rb_req_ready_i (rb_req_ready_i),
      .rb_req_o       (rb_req_o),
      .rb_rsp_valid_i (rb_rsp_valid_i),
      .rb_rsp_i       (rb_rsp_i),
      .fp_req_valid_o (fp_req_valid_o),
      .fp_req_ready_i (fp_req_ready_i),
      .fp_req_o       (fp_req_o),
      .fp_rsp_valid_i (fp_rsp_valid_i),
      .fp_rsp_i       (fp_rsp_i)
  );

  assign outstanding_o = outst;

  // ---------------------------------------------------------------------------------------------
  // FENCE.I: one invalidation at a time; busy is sampled from the second cycle after the pulse
  // ---------------------------------------------------------------------------------------------
  logic             fi_active_q;
  logic [HIdxW-1:0] fi_owner_q;
  logic [      1:0] fi_age_q;
  logic             fi_pulse_q;
  logic [    N-1:0] fi_req;
  logic             fi_start;
  logic [HIdxW-1:0] fi_start_idx;
  logic             fi_done;

  for (genvar h = 0; h < N; h++) begin : g_fi_req
    assign fi_req[h] = (state_q[h] == SLOT_FENCE_I) && !st_busy[h];
  end

  always_comb begin
    fi_start_idx = '0;
    for (int h = N - 1; h >= 0; h--) begin
      if (fi_req[h]) begin
        fi_start_idx = HIdxW'(h);
      end
    end
  end
  assign fi_start = !fi_active_q && (|fi_req);
  assign fi_done = fi_active_q && (fi_age_q == 2'd2) && !ic_invalidate_busy_i;
  assign ic_invalidate_o = fi_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fi_active_q <= 1'b0;
      fi_owner_q <= '0;
      fi_age_q <= '0;
      fi_pulse_q <= 1'b0;
    end else begin
      fi_pulse_q <= fi_start;
      if (fi_start) begin
        fi_active_q <= 1'b1;
        fi_owner_q <= fi_start_idx;
        fi_age_q <= '0;
      end else if (fi_active_q) begin
        if (fi_age_q != 2'd2) begin
          fi_age_q <= fi_age_q + 1'b1;
        end
        if (fi_done) begin
          fi_active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Replay and completion selection
  // ---------------------------------------------------------------------------------------------
  logic [    N-1:0] rp_req;
  logic [HIdxW-1:0] rp_idx;
  logic [    N-1:0] done_req;
  logic [    N-1:0] cpl_gnt;
  logic [HIdxW-1:0] cpl_idx;
  logic             cpl_load;

  logic [    N-1:0] need_mshr;

  for (genvar h = 0; h < N; h++) begin : g_sel_req
    assign rp_req[h] = (state_q[h] == SLOT_REPLAY);
    // A result of a slot cancelled in this cycle is not completed.
    assign done_req[h] = (state_q[h] == SLOT_DONE) && !cancel[h];
    assign need_mshr[h] = (state_q[h] == SLOT_NEED_MSHR) || (state_q[h] == SLOT_REPLAY)
                          || (state_q[h] == SLOT_LOOKUP);
    assign mshr_wait_o[h] = (state_q[h] == SLOT_NEED_MSHR);
  end
  // A load waiting for an MSHR, or replaying (it may miss), keeps the prefetcher from taking free
  // MSHRs.
  assign mshr_waiting_o = |need_mshr;

  always_comb begin
    rp_idx = '0;
    for (int h = N - 1; h >= 0; h--) begin
      if (rp_req[h]) begin
        rp_idx = HIdxW'(h);
      end
    end
  end
  assign rp_valid_o = |rp_req;
  assign rp_req_o   = req_q[rp_idx];

  idscp_rr_arb #(
      .N(N)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_req),
      .advance_i(cpl_load),
      .gnt_o    (cpl_gnt),
      .gnt_idx_o(cpl_idx)
  );

  assign cpl_load = (|done_req) && (!cpl_valid_o || cpl_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_o <= 1'b0;
    end else if (cpl_load) begin
      cpl_valid_o <= 1'b1;
    end else if (cpl_ready_i) begin
      cpl_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_load) begin
      cpl_o.hart  <= req_q[cpl_idx].hart;
      cpl_o.fault <= fault_q[cpl_idx];
      cpl_o.cause <= cause_q[cpl_idx];
      cpl_o.rdata <= rdata_q[cpl_idx];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot state machines
  // ---------------------------------------------------------------------------------------------
  for (genvar h = 0; h < N; h++) begin : g_slot
    logic       wr_here;
    logic       beat_mine;
    logic       take_rsp;
    logic       take_xrsp;
    logic       set_result;
    word_t      res_rdata;
    logic       res_fault;
    exc_cause_e res_cause;
    lsu_req_t   r;

    assign r = req_q[h];
    assign wr_here = wr_valid_i && (wr_idx_i == HIdxW'(h))
                     && (!wr_replay_i || (state_q[h] == SLOT_LOOKUP));
    assign cancel[h] = (state_q[h] != SLOT_IDLE) && ((epoch_i[h] != epoch_q[h]) || restart_i[h]);
    assign beat_mine = beat_valid_i && (beat_mshr_i == mshr_q[h]);
    assign take_rsp = rsp_here[h] && (state_q[h] == SLOT_WAIT_RSP);
    assign take_xrsp = tcm_xrsp_valid_i && (tcm_xrsp_idx_i == HIdxW'(h))
                       && (state_q[h] == SLOT_WAIT_TCM);

    // Next state
    always_comb begin
      state_d[h] = state_q[h];
      set_result = 1'b0;
      ev_wr_set[h] = 1'b0;
      ev_retry[h] = 1'b0;
      ev_resv_set[h] = 1'b0;
      ev_noexcl[h] = 1'b0;
      ev_retries[h] = 1'b0;
      res_rdata = '0;
      res_fault = 1'b0;
      res_cause = (r.op == LSU_LOAD || r.op == LSU_LR) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      case (state_q[h])
        SLOT_REPLAY: begin
          if (rp_gnt_i && (rp_idx == HIdxW'(h))) begin
            state_d[h] = SLOT_LOOKUP;
          end
        end
        SLOT_NEED_MSHR: begin
          if (mshr_free_i) begin
            state_d[h] = SLOT_REPLAY;
          end
        end
        SLOT_WAIT_SB: begin
          // A load waiting for a write-back of its line also replays when an eviction buffer
          // entry frees or a line operation ends (wb_wake_i; 0 without the write-back D-cache).
          if (sb_ack_i || (Cfg.wb_dcache && wb_wake_i)) begin
            state_d[h] = SLOT_REPLAY;
          end
        end
        SLOT_WAIT_FILL: begin
          if (beat_mine && (beat_dword_i == r.addr[4:3])) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
            res_fault  = beat_bad_i;
            res_rdata  = load_align(beat_data_i, r.addr[2:0], r.size, r.is_unsigned);
          end else if (beat_mine && beat_abort_i) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
            res_fault  = 1'b1;
          end
        end
        SLOT_WAIT_TCM: begin
          if (take_xrsp) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
            res_fault  = tcm_rsp_i.poison || tcm_rsp_i.error;
            res_rdata  = load_align(tcm_rsp_i.rdata, r.addr[2:0], r.size, r.is_unsigned);
          end
        end
        SLOT_ISSUE: begin
          if (issued[h]) begin
            state_d[h] = SLOT_WAIT_RSP;
          end
        end
        SLOT_WAIT_RSP: begin
          if (take_rsp) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
            res_fault  = rsp_bad[h];
            if (r.op == LSU_SC) begin
              res_rdata = {31'h0, rsp_sc_fail[h]};
            end else if (r.op == LSU_STORE) begin
              res_rdata = '0;
            end else begin
              res_rdata = load_align(rsp_data[h], r.addr[2:0], (r.op == LSU_LOAD) ? r.size : 2'd2,
                                     r.is_unsigned);
            end
          end
        end
        SLOT_FENCE: begin
          if (!st_busy[h]) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
          end
        end
        SLOT_FENCE_I: begin
          if (fi_done && (fi_owner_q == HIdxW'(h))) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
          end
        end
        SLOT_CBO: begin
          if (cb_done[h]) begin
            state_d[h] = SLOT_DONE;
            set_result = 1'b1;
          end
        end
        SLOT_DONE: begin
          if (cpl_load && cpl_gnt[h]) begin
            state_d[h] = SLOT_IDLE;
          end
        end
        default: ;
      endcase
      // Exclusive sequences, outside the case so that nothing of them remains without AXI
      // exclusives; they override the plain port handling of their states.
      if (Cfg.axi_exclusive && (state_q[h] == SLOT_ISSUE) && x_local_fail[h]) begin
        // SC without its reservation: fails at once, memory unchanged.
        state_d[h] = SLOT_DONE;
        set_result = 1'b1;
        res_fault  = 1'b0;
        res_rdata  = 32'h1;
      end
      if (Cfg.axi_exclusive && (state_q[h] == SLOT_XINV) && xi_done[h] && x_taken[h]) begin
        // After the line invalidation: the exclusive read, or the completion of a write.
        state_d[h] = x_wr[h] ? SLOT_DONE : SLOT_ISSUE;
      end
      if (Cfg.axi_exclusive && take_rsp && x_op[h]) begin
        state_d[h] = SLOT_DONE;
        set_result = 1'b1;
        res_fault  = rsp_bad[h];
        res_rdata  = load_align(rsp_data[h], r.addr[2:0], 2'd2, 1'b0);
        if (!rsp_bad[h] && !x_wr[h] && !rsp_exokay[h]) begin
          // Exclusive read answered OKAY: no exclusive support at the address.
          res_fault = 1'b1;
          ev_noexcl[h] = 1'b1;
        end else if (!rsp_bad[h] && !x_wr[h] && (r.op == LSU_AMO)) begin
          // The AMO's old word is kept; its exclusive write follows.
          state_d[h]   = SLOT_ISSUE;
          ev_wr_set[h] = 1'b1;
        end else if (!rsp_bad[h] && !x_wr[h]) begin
          ev_resv_set[h] = 1'b1;
        end else if (!rsp_bad[h] && rsp_exokay[h]) begin
          // Write performed: invalidate the line, then complete (SC 0, AMO its old word).
          state_d[h] = SLOT_XINV;
          set_result = (r.op == LSU_SC);
          res_rdata  = '0;
        end else if (!rsp_bad[h] && (r.op == LSU_SC)) begin
          res_rdata = 32'h1;
        end else if (!rsp_bad[h] && x_last[h]) begin
          res_fault = 1'b1;
          ev_retries[h] = 1'b1;
        end else if (!rsp_bad[h]) begin
          // AMO write answered OKAY: exclusivity was lost, memory unchanged; try again.
          state_d[h]  = SLOT_XINV;
          set_result  = 1'b0;
          ev_retry[h] = 1'b1;
        end
      end
      if (wr_here) begin
        state_d[h] = wr_state_i;
      end
      if (cancel[h]) begin
        state_d[h] = SLOT_IDLE;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[h] <= SLOT_IDLE;
      end else begin
        state_q[h] <= state_d[h];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_here) begin
        port_q[h]  <= wr_port_i;
        req_q[h]   <= wr_req_i;
        mshr_q[h]  <= wr_mshr_i;
        rdata_q[h] <= wr_rdata_i;
        fault_q[h] <= wr_fault_i;
        cause_q[h] <= wr_cause_i;
        if (state_q[h] == SLOT_IDLE) begin
          epoch_q[h] <= epoch_i[h];
        end
      end else if (set_result) begin
        rdata_q[h] <= res_rdata;
        fault_q[h] <= res_fault;
        cause_q[h] <= res_cause;
      end
    end

    assign slot_idle_o[h] = (state_q[h] == SLOT_IDLE);

    // A slot is written by the pipeline only while idle, by a replay only while in lookup.
    `IDSCP_ASSERT(a_wr_state,
                  wr_here |-> ((state_q[h] == SLOT_IDLE) || (state_q[h] == SLOT_LOOKUP)), clk_i,
                  rst_ni)
    `IDSCP_ASSERT(
        a_pipe_wr_idle,
        (wr_valid_i && !wr_replay_i && (wr_idx_i == HIdxW'(h))) |-> (state_q[h] == SLOT_IDLE),
        clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back: eviction buffer entries a parked request waits for, cache-block operations
  // ---------------------------------------------------------------------------------------------
  if (Cfg.wb_dcache) begin : g_wb
    // While the slot is idle its mask follows the eviction buffer; once parked it only loses the
    // entries that free, so a wait for the write-backs ends although new ones arrive.
    logic [idscp_dc_pkg::EvbEntries-1:0] wbw_q[N];
    logic [N-1:0] cb_req;
    idscp_dc_pkg::line_addr_t [N-1:0] cb_line;
    idscp_dc_pkg::lop_kind_e [N-1:0] cb_kind;
    logic [N-1:0] cb_gnt;
    logic [N-1:0] cb_taken_q;

    for (genvar h = 0; h < N; h++) begin : g_hart
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wbw_q[h] <= '0;
        end else if (state_q[h] == SLOT_IDLE) begin
          wbw_q[h] <= evb_valid_i;
        end else begin
          wbw_q[h] <= wbw_q[h] & evb_valid_i;
        end
      end
      assign st_busy[h] = sb_hart_busy_i[h] || (wbw_q[h] != '0) || evb_st_busy_i[h];
      assign cb_req[h] = (state_q[h] == SLOT_CBO) && !st_busy[h] && !cancel[h] && !cb_taken_q[h];
      assign cb_line[h] = req_q[h].addr[AddrW-1:LineOffW];
      assign cb_kind[h] = (req_q[h].op == LSU_CBO_CLEAN) ? LOP_LINE_CLEAN
                        : (req_q[h].op == LSU_CBO_FLUSH) ? LOP_LINE_FLUSH : LOP_LINE_INVAL;
    end

    // Taken: the slot waits for its done (a cancelled slot's operation completes unseen).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cb_taken_q <= '0;
      end else begin
        for (int unsigned h = 0; h < N; h++) begin
          if (cb_gnt[h]) begin
            cb_taken_q[h] <= 1'b1;
          end else if (cb_done[h] || cancel[h] || (state_q[h] != SLOT_CBO)) begin
            cb_taken_q[h] <= 1'b0;
          end
        end
      end
    end

    logic [N-1:0] cb_done_raw;
    assign cb_done = cb_done_raw & cb_taken_q;

    idscp_dc_cbo #(
        .Cfg(Cfg)
    ) u_cbo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (cb_req),
        .line_i     (cb_line),
        .kind_i     (cb_kind),
        .gnt_o      (cb_gnt),
        .done_o     (cb_done_raw),
        .lop_valid_o(cb_lop_valid_o),
        .lop_kind_o (cb_lop_kind_o),
        .lop_line_o (cb_lop_line_o),
        .lop_take_i (cb_lop_take_i),
        .lop_done_i (cb_lop_done_i),
        .lop_retry_i(cb_lop_retry_i),
        .evb_valid_i(evb_valid_i),
        .evb_line_i (evb_line_i)
    );
  end else begin : g_no_wb
    assign st_busy = sb_hart_busy_i;
    assign cb_done = '0;
    assign cb_lop_valid_o = 1'b0;
    assign cb_lop_kind_o = LOP_LINE_CLEAN;
    assign cb_lop_line_o = '0;
    logic unused_wb;
    assign unused_wb = ^{cb_lop_take_i, cb_lop_done_i, cb_lop_retry_i, evb_valid_i, evb_line_i,
                         evb_st_busy_i, wb_wake_i};
  end

  // ---------------------------------------------------------------------------------------------
  // Exclusive accesses: sequence state per slot, reservation per hart, line invalidation
  // ---------------------------------------------------------------------------------------------
  if (Cfg.axi_exclusive) begin : g_excl
    slot_state_e [N-1:0] state_vec;
    word_t       [N-1:0] rdata_vec;
    for (genvar h = 0; h < N; h++) begin : g_vec
      assign state_vec[h] = state_q[h];
      assign rdata_vec[h] = rdata_q[h];
    end

    idscp_dc_excl #(
        .Cfg(Cfg)
    ) u_excl (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .state_i         (state_vec),
        .port_i          (port_vec),
        .req_i           (req_vec),
        .rdata_i         (rdata_vec),
        .cancel_i        (cancel),
        .issued_i        (issued),
        .sb_busy_i       (sb_entry_busy_i),
        .epoch_i         (epoch_i),
        .restart_i       (restart_i),
        .resv_clear_i    (resv_clear_i),
        .wr_valid_i      (wr_valid_i),
        .wr_replay_i     (wr_replay_i),
        .wr_idx_i        (wr_idx_i),
        .wr_line_i       (wr_req_i.addr[AddrW-1:LineOffW]),
        .wr_port_i       (wr_port_i),
        .wr_op_i         (wr_req_i.op),
        .ev_wr_set_i     (ev_wr_set),
        .ev_retry_i      (ev_retry),
        .ev_resv_set_i   (ev_resv_set),
        .ev_noexcl_i     (ev_noexcl),
        .ev_retries_i    (ev_retries),
        .x_op_o          (x_op),
        .x_wr_o          (x_wr),
        .x_last_o        (x_last),
        .x_taken_o       (x_taken),
        .x_local_fail_o  (x_local_fail),
        .x_wdata_o       (x_wdata),
        .xi_done_o       (xi_done),
        .xl_valid_o      (xl_valid_o),
        .xl_line_o       (xl_line_o),
        .sb_stale_valid_i(sb_stale_valid_i),
        .mark_valid_o    (xi_mark_valid_o),
        .mark_line_o     (xi_mark_line_o),
        .up_valid_o      (xi_valid_o),
        .up_line_o       (xi_line_o),
        .up_hart_o       (xi_hart_o),
        .up_take_i       (xi_take_i),
        .up_done_i       (xi_done_i),
        .up_retry_i      (xi_retry_i),
        .unc_rsp_valid_i (unc_rsp_valid_i),
        .unc_rsp_i       (unc_rsp_i),
        .evb_valid_i     (evb_valid_i),
        .evb_line_i      (evb_line_i),
        .xev_valid_o     (xev_valid_o),
        .xev_cause_o     (xev_cause_o),
        .xev_hart_o      (xev_hart_o),
        .xev_addr_o      (xev_addr_o)
    );
  end else begin : g_no_excl
    assign x_op = '0;
    assign x_wr = '0;
    assign x_last = '0;
    assign x_taken = '0;
    assign x_local_fail = '0;
    assign x_wdata = '0;
    assign xi_done = '0;
    assign xl_valid_o = '0;
    assign xl_line_o = '0;
    assign xi_mark_valid_o = 1'b0;
    assign xi_mark_line_o = '0;
    assign xi_valid_o = 1'b0;
    assign xi_line_o = '0;
    assign xi_hart_o = '0;
    assign xev_valid_o = 1'b0;
    assign xev_cause_o = '0;
    assign xev_hart_o = '0;
    assign xev_addr_o = '0;
    // Without AXI exclusives the uncached port carries loads only and nothing is invalidated.
    logic unused_excl;
    assign unused_excl = ^{resv_clear_i, sb_stale_valid_i, sb_entry_busy_i, xi_take_i, xi_done_i,
                           xi_retry_i, rsp_exokay,
                           ev_wr_set, ev_retry, ev_resv_set, ev_noexcl, ev_retries};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_cpl_gnt_onehot, cpl_gnt, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_cpl_hs, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)

endmodule
