// idscp_rcv_hart: checkpoint and rollback of one compute hart (recovery unit).
// Function: logs every register write of the hart (SECDED) and holds its committed stores
// (idscp_rcv_stq); declares commit points (retire interval, nearly full buffer, park and
// completion, trap, MRET, WFI, CSR write, fast-page access, quiesce, debug halt, start, resume);
// commits in the background (one log entry a cycle into the checkpoint file, then the PC; held
// stores released in program order); takes rollback triggers (parity, mismatch, watchdog,
// command): kills the hart, waits for the declared commits, discards the open interval, presents
// the rollback record and event, restores x1..x31 from the checkpoint file (one a cycle) and
// requests the redirect to the checkpoint PC; escalates a second rollback to one checkpoint and
// a double-bit error (the hart stops). The zero walk of a reset or restart writes the checkpoint
// file directly.
// Redundant-thread pair (Cfg.rtm): as the trailing hart the unit holds the pair's checkpoint and
// takes the pair's triggers (hold_trig_i delays them); as the leading hart (lead_i) it keeps no
// log and declares no commit point: its held stores are compared by the trailing hart
// (lead_cmp_i) and closed at the trailing hart's commit points (lead_bnd_i), and discarded with
// the trailing hart's open interval (lead_discard_i). As the trailing hart (led_i) it declares
// only the pair's commit points (pair_bnd_i after the W record or at the current point,
// pair_pre_i before the W record) and its start. pair_o reports the state a pair needs.
// Latency: commit of k entries k + 3 cycles (log read, decode, write; then the PC); rollback
// from the kill: restore reads from the cycle after the commits end, 32 rows, writes two cycles
// behind, redirect request after the last write. kill_o is combinational from flops.
`include "idscp_assert.svh"

module idscp_rcv_hart #(
    parameter int unsigned LogEntries = 32,
    parameter int unsigned StEntries = 8,
    // Memory self-test (collars of the log and the checkpoint file) and their array indices
    parameter bit MbistEn = 1'b0,
    parameter int unsigned MbistCkptIdx = 0,
    parameter int unsigned MbistLogIdx = 0,
    localparam int unsigned LogIdxW = $clog2(LogEntries),
    localparam int unsigned LogCntW = $clog2(LogEntries + 1),
    localparam int unsigned StCntW = $clog2(StEntries + 1)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Configuration (recovery window)
    input logic enable_i,
    input logic [idscp_rcv_pkg::RcvIntervalW-1:0] interval_i,
    input logic wdt_enable_i,
    // Hart state
    input logic restart_i,  // run-controller restart pulse
    input logic quiesce_i,
    input logic halted_i,
    input logic parked_i,
    input logic walk_we_i,  // zero walk of reset or restart
    input logic [idscp_rcv_pkg::CkptRowW-1:0] walk_addr_i,
    input logic redir_gnt_i,  // start or resume redirect granted
    input idscp_pkg::addr_t redir_pc_i,
    // W-stage events of the hart
    input logic rec_i,  // a record of the hart in W
    input idscp_pkg::addr_t rec_next_pc_i,
    input logic rec_cpl_i,  // the record is a completion
    input logic rec_end_i,  // the record ends its interval
    input logic park_i,
    input logic perr_i,  // parity error in W
    input logic [4:0] perr_reg_i,
    // Other triggers
    input logic wdt_timeout_i,  // stage-1 time-out level
    input logic cmd_i,  // ROLLBACK command pulse
    input logic mismatch_i,  // redundant-thread mismatch
    input logic hold_trig_i,  // a pair's trigger waits (an access performed after commit)
    // Leading hart of a redundant pair
    input logic lead_i,
    input logic lead_bnd_i,  // the trailing hart declares a commit point
    input logic lead_cmp_i,  // the trailing hart compares the oldest uncompared held store
    input logic lead_discard_i,  // the open held stores are discarded
    // Trailing hart of a redundant pair: the pair declares its commit points
    input logic led_i,
    input logic pair_bnd_i,  // after the W record, or at the current point without one
    input logic pair_pre_i,  // before the W record
    input logic pair_perf_i,  // after an access performed after commit (also while a trigger waits)
    // Register-file writes to log (not the restore writes)
    input logic log_we_i,
    input logic [4:0] log_rd_i,
    input idscp_pkg::word_t log_data_i,
    // Held stores
    input logic st_push_i,
    input idscp_cmp_pkg::rcv_st_t st_i,
    output logic rel_valid_o,
    output idscp_cmp_pkg::rcv_st_t rel_st_o,
    input logic rel_ready_i,
    input logic [idscp_pkg::AddrW-1:3] ld_dword_i,
    input logic [7:0] ld_be_i,
    output logic ld_overlap_o,
    // Control of the hart
    output logic active_o,  // checkpointing active
    output logic busy_o,  // stores and after-commit accesses wait
    output logic stall_o,  // no issue: recovery buffer nearly full
    output logic kill_o,  // kill the hart's instructions
    output logic restoring_o,  // killed until the redirect
    output logic stop_o,  // pulse: escalation stops the hart
    output logic hold_halt_o,  // no debug halt entry now
    output logic rf_we_o,  // restore write
    output logic [4:0] rf_waddr_o,
    output idscp_pkg::word_t rf_wdata_o,
    output logic redir_req_o,
    output idscp_pkg::addr_t redir_pc_o,
    // Rollback record and EMU event
    output logic rec_req_o,
    output idscp_pkg::retire_t rec_o,
    input logic rec_take_i,
    output logic ev_valid_o,
    output idscp_rcv_pkg::rcv_event_t ev_o,
    input logic ev_take_i,
    // Checkpoint CSR words (idscp_rcv_csr_ckpt): the restore's read of row 0, and the words'
    // errors in the cycle after it (the word's number held from then on)
    output logic ck_first_o,
    input logic csr_ce_i,
    input logic csr_de_i,
    input logic [2:0] csr_word_i,
    // Status
    output idscp_rcv_pkg::rcv_status_t status_o,
    // Error injection (EMU injection registers): the next log write and the next commit write of
    // the checkpoint file flip codeword bits; done in that RAM write cycle
    input idscp_pkg::inj_ctrl_t log_inj_i,
    output logic log_inj_done_o,
    input idscp_pkg::inj_ctrl_t ck_inj_i,
    output logic ck_inj_done_o,
    // Memory self-test (MbistEn; the input defaults to idle): broadcast request, responses of
    // the checkpoint file (0) and the log (1)
    input idscp_pkg::mbist_req_t bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t [1:0] bist_rsp_o,
    output idscp_rcv_pkg::rcv_pair_info_t pair_o
);

  import idscp_pkg::*;
  import idscp_rcv_pkg::*;
  import idscp_secded_pkg::CodeWidth;

  `IDSCP_STATIC_ASSERT(g_log_check, (LogEntries >= 8) && ((1 << LogIdxW) == LogEntries),
                       "idscp_rcv_hart: LogEntries must be a power of two of at least 8")
  `IDSCP_STATIC_ASSERT(g_st_check, StEntries > RcvReserve,
                       "idscp_rcv_hart: the held-store queue must exceed the reserve")

  localparam int unsigned LogW = 5 + CodeWidth;
  localparam int unsigned MaxInterval = LogEntries - RcvReserve - 1;
  // Records of one interval are counted exactly (the rollback record reports them): an interval
  // never holds more than MaxRecords records, whatever RCV_INTERVAL says.
  localparam int unsigned RecCntW = 8;
  localparam int unsigned MaxRecords = (1 << RecCntW) - 1;

  typedef logic [LogIdxW-1:0] log_idx_t;
  // Log positions carry a wrap bit: the entries in use are tail - head.
  typedef logic [LogIdxW:0] log_ptr_t;

  // ------------------------------------------------------------------ state
  logic started_q;
  logic active_q;
  rcv_state_e state_q;
  logic trig_q;
  rcv_trig_e trig_code_q;
  logic [4:0] trig_reg_q;
  logic esc_q;
  logic performed_q;
  logic wdt_q;
  logic rb_once_q;  // rolled back to the newest checkpoint once already
  logic [7:0] rb_count_q;
  logic [RecCntW-1:0] open_rec_q;
  addr_t cur_pc_q;
  addr_t bnd_pc_q;
  logic pc_dirty_q;

  // Log pointers: head (next to commit), the newest commit point, tail (next write).
  log_ptr_t log_head_q;
  log_ptr_t log_bnd_q;
  log_ptr_t log_tail_q;
  logic [LogCntW-1:0] log_used;
  // Log write register: the write is encoded one cycle after the register-file write.
  logic log_wq_valid_q;
  log_idx_t log_wq_idx_q;
  logic [4:0] log_wq_rd_q;
  word_t log_wq_data_q;

  // ------------------------------------------------------------------ held stores
  logic [StCntW-1:0] st_used;
  logic [StCntW-1:0] st_open;
  logic st_closed;
  logic bnd;
  logic st_bnd;
  logic discard;

  idscp_rcv_stq #(
      .Entries(StEntries)
  ) u_stq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (st_push_i),
      .push_st_i   (st_i),
      .bnd_i       (st_bnd),
      .discard_i   (discard),
      .cmp_i       (lead_cmp_i),
      .lead_bnd_i  (lead_i && lead_bnd_i),
      .rel_valid_o (rel_valid_o),
      .rel_st_o    (rel_st_o),
      .rel_ready_i (rel_ready_i),
      .ld_dword_i  (ld_dword_i),
      .ld_be_i     (ld_be_i),
      .ld_overlap_o(ld_overlap_o),
      .used_o      (st_used),
      .open_o      (st_open),
      .closed_o    (st_closed)
  );

  // ------------------------------------------------------------------ commit busy
  logic dr_re;
  logic d1_valid_q;
  log_idx_t d1_idx_q;
  logic d2_valid_q;
  logic [4:0] d2_rd_q;
  word_t d2_data_q;
  logic d2_single_q;
  logic d2_double_q;
  logic pc_wr;
  logic commit_busy;

  assign commit_busy = (log_head_q != log_bnd_q) || d1_valid_q || d2_valid_q || pc_dirty_q ||
                       st_closed;

  // ------------------------------------------------------------------ triggers
  logic trig_in;
  rcv_trig_e trig_in_code;
  logic can_take;
  logic kill;

  assign can_take = active_q && started_q && (state_q == RCV_RUN) && !halted_i && !restart_i;

  always_comb begin
    trig_in = 1'b0;
    trig_in_code = TRIG_CMD;
    if (cmd_i) begin
      trig_in = 1'b1;
      trig_in_code = TRIG_CMD;
    end
    if (wdt_enable_i && wdt_timeout_i && !wdt_q) begin
      trig_in = 1'b1;
      trig_in_code = TRIG_WDT;
    end
    if (mismatch_i) begin
      trig_in = 1'b1;
      trig_in_code = TRIG_MISMATCH;
    end
    if (perr_i) begin
      trig_in = 1'b1;
      trig_in_code = TRIG_PARITY;
    end
  end

  // The kill is an AND of flops: trigger, unit state, debug halt, parked access and the pair's
  // trigger hold. A parked access may be performed from the first cycle in which the interval
  // before it has committed: from the cycle after that one (performed_q) the kill waits for its
  // completion to retire (which ends its interval); a kill in that first cycle cancels the
  // parked request before the load-store unit issues it (the unit takes the kill on its restart
  // input in the same cycle). A restart pulse kills the hart without this term (the caller ORs
  // it into every kill) and takes priority over the kill in the unit's state.
  assign kill = trig_q && active_q && started_q && (state_q == RCV_RUN) && !halted_i &&
                !performed_q && !hold_trig_i;
  assign kill_o = kill;
  assign hold_halt_o = trig_q || trig_in || (state_q != RCV_RUN);

  // ------------------------------------------------------------------ commit points
  logic log_push;
  log_ptr_t log_tail_next;
  logic open_nonempty;
  logic rec_bnd;
  logic lvl_bnd;
  logic full_bnd;
  logic int_bnd;
  logic start_bnd;
  logic [LogCntW-1:0] log_free;
  logic [StCntW-1:0] st_free;
  logic [RcvIntervalW-1:0] interval;

  assign log_push = log_we_i && active_q && started_q && (state_q == RCV_RUN) && !lead_i;
  assign log_tail_next = log_tail_q + log_ptr_t'(log_push);
  assign log_used = LogCntW'(log_tail_q - log_head_q);
  assign log_free = LogCntW'(LogEntries) - log_used;
  assign st_free = StCntW'(StEntries) - st_used;
  assign interval = (interval_i > RcvIntervalW'(MaxInterval)) ? RcvIntervalW'(MaxInterval) :
                    interval_i;
  // The open log entries are tail - bnd (at most LogEntries, below the wrap of the pointers), so
  // the late log write of this cycle enters as one OR term after the pointer compare.
  assign open_nonempty = (open_rec_q != '0) || rec_i || (log_tail_q != log_bnd_q) || log_push ||
                         (st_open != '0) || st_push_i;

  // Conditional points need no pending trigger (a pending trigger kills the hart instead).
  assign rec_bnd = rec_i && rec_end_i;
  // The interval compare runs on the count flops; the late W record only selects its result.
  logic [RecCntW-1:0] open_rec_inc;
  assign open_rec_inc = open_rec_q + 1'b1;
  assign int_bnd = ((interval != '0) && ((open_rec_q >= RecCntW'(interval)) ||
                                         (rec_i && (open_rec_inc >= RecCntW'(interval))))) ||
                   (open_rec_q == RecCntW'(MaxRecords)) ||
                   (rec_i && (open_rec_inc == RecCntW'(MaxRecords)));
  assign full_bnd = open_nonempty && ((log_free <= LogCntW'(RcvReserve + 1)) ||
                                      (st_free <= StCntW'(RcvReserve + 1)));
  assign lvl_bnd = open_nonempty && (quiesce_i || halted_i);
  // The start and a debug resume are commit points whatever is pending; the completion of a
  // performed access likewise ends its interval.
  assign start_bnd = redir_gnt_i && (state_q == RCV_RUN);
  // The trailing hart of a pair: its start, and the pair's points (whose signatures agreed);
  // not a resume (its interval may hold records that no compare has covered yet).
  logic own_bnd;
  logic led_bnd;
  assign own_bnd = (start_bnd && (started_q ? active_q : enable_i)) ||
                   (active_q && started_q &&
                    ((!trig_q && (park_i || rec_bnd || int_bnd || full_bnd || lvl_bnd)) ||
                     (rec_bnd && rec_cpl_i)));
  assign led_bnd = (start_bnd && !started_q && enable_i) ||
                   (active_q && started_q && open_nonempty &&
                    ((!trig_q && (pair_bnd_i || pair_pre_i)) || pair_perf_i));
  assign bnd = (state_q == RCV_RUN) && !restart_i && !lead_i && (led_i ? led_bnd : own_bnd);
  // The held-store queue takes the hart's own commit points only: the trailing hart of a pair
  // performs no data access, so its queue stays empty (an assertion) and the pair's commit
  // points, which follow the late W record and its checks, do not enter it.
  assign st_bnd = (state_q == RCV_RUN) && !restart_i && !lead_i && !led_i && own_bnd;
  // A point before the W record leaves the record (and its log write) in the next interval.
  logic bnd_pre;
  assign bnd_pre = bnd && led_i && pair_pre_i && rec_i;

  // ------------------------------------------------------------------ error injection
  // Log: every write of the RAM is an entry's.
  logic [CodeWidth-1:0] log_inj_flip;
  assign log_inj_flip   = rcv_inj_mask(log_inj_i);
  assign log_inj_done_o = log_inj_i.armed && log_wq_valid_q;

  // ------------------------------------------------------------------ log RAM
  logic log_fence;
  logic ck_fence;
  logic [LogW-1:0] log_wdata;
  logic [LogW-1:0] log_rdata;
  logic [CodeWidth-1:0] log_wcode;

  idscp_secded_39_32_enc u_log_enc (
      .data_i(log_wq_data_q),
      .code_o(log_wcode)
  );
  assign log_wdata = {log_wq_rd_q, log_wcode ^ log_inj_flip};

  // Commit: read the entry at the head unless it is written in this cycle.
  assign dr_re = (log_head_q != log_bnd_q) &&
                 !(log_wq_valid_q && (log_wq_idx_q == log_head_q[LogIdxW-1:0])) && !restart_i;

  // Memory self-test collar of the log (no hart runs during a test).
  logic               log_col_re;
  logic [LogIdxW-1:0] log_col_raddr;
  logic               log_col_we;
  logic [LogIdxW-1:0] log_col_waddr;
  logic [   LogW-1:0] log_col_wdata;

  idscp_mbist_collar #(
      .Enable(MbistEn),
      .Index (MbistLogIdx),
      .Width (LogW),
      .Depth (LogEntries)
  ) u_log_collar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bist_req_i  (bist_req_i),
      .bist_rsp_o  (bist_rsp_o[1]),
      .fence_o     (log_fence),
      .func_re_i   (dr_re),
      .func_raddr_i(log_head_q[LogIdxW-1:0]),
      .func_we_i   (log_wq_valid_q),
      .func_waddr_i(log_wq_idx_q),
      .func_wdata_i(log_wdata),
      .ram_re_o    (log_col_re),
      .ram_raddr_o (log_col_raddr),
      .ram_we_o    (log_col_we),
      .ram_waddr_o (log_col_waddr),
      .ram_wdata_o (log_col_wdata),
      .ram_rdata_i (log_rdata)
  );

  idscp_ram_1r1w #(
      .Width(LogW),
      .Depth(LogEntries)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (log_col_re),
      .raddr_i(log_col_raddr),
      .rdata_o(log_rdata),
      .we_i   (log_col_we),
      .waddr_i(log_col_waddr),
      .wdata_i(log_col_wdata)
  );

  word_t log_dec_data;
  logic log_single;
  logic log_double;
  logic [idscp_secded_pkg::CheckWidth-1:0] log_syndrome;

  idscp_secded_39_32_dec u_log_dec (
      .code_i      (log_rdata[CodeWidth-1:0]),
      .data_o      (log_dec_data),
      .syndrome_o  (log_syndrome),
      .single_err_o(log_single),
      .double_err_o(log_double)
  );

  // ------------------------------------------------------------------ checkpoint RAM
  logic ck_we;
  logic [CkptRowW-1:0] ck_waddr;
  word_t ck_wdata;
  logic [CodeWidth-1:0] ck_wcode;
  logic ck_re;
  logic [CkptRowW-1:0] ck_raddr;
  logic [CodeWidth-1:0] ck_rdata;

  always_comb begin
    ck_we = 1'b0;
    ck_waddr = '0;
    ck_wdata = '0;
    if (walk_we_i) begin
      ck_we = 1'b1;
      ck_waddr = walk_addr_i;
    end else if (d2_valid_q) begin
      ck_we = 1'b1;
      ck_waddr = d2_rd_q;
      ck_wdata = d2_data_q;
    end else if (pc_wr) begin
      ck_we = 1'b1;
      ck_waddr = CkptPcRow;
      ck_wdata = bnd_pc_q;
    end
  end

  // The PC is written after the last log entry of the newest commit point.
  assign pc_wr = pc_dirty_q && (log_head_q == log_bnd_q) && !d1_valid_q && !d2_valid_q &&
                 !walk_we_i;

  // Error injection: a commit's write (an entry's word or the PC), not the zero walk's.
  logic [CodeWidth-1:0] ck_inj_flip;
  assign ck_inj_flip   = walk_we_i ? '0 : rcv_inj_mask(ck_inj_i);
  assign ck_inj_done_o = ck_inj_i.armed && ck_we && !walk_we_i;

  idscp_secded_39_32_enc u_ck_enc (
      .data_i(ck_wdata),
      .code_o(ck_wcode)
  );

  // Memory self-test collar of the checkpoint file: a test leaves every row zero, the state
  // of the reset's zero walk.
  logic                 ck_col_re;
  logic [ CkptRowW-1:0] ck_col_raddr;
  logic                 ck_col_we;
  logic [ CkptRowW-1:0] ck_col_waddr;
  logic [CodeWidth-1:0] ck_col_wdata;

  idscp_mbist_collar #(
      .Enable(MbistEn),
      .Index (MbistCkptIdx),
      .Width (CodeWidth),
      .Depth (CkptRows)
  ) u_ckpt_collar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bist_req_i  (bist_req_i),
      .bist_rsp_o  (bist_rsp_o[0]),
      .fence_o     (ck_fence),
      .func_re_i   (ck_re),
      .func_raddr_i(ck_raddr),
      .func_we_i   (ck_we),
      .func_waddr_i(ck_waddr),
      .func_wdata_i(ck_wcode ^ ck_inj_flip),
      .ram_re_o    (ck_col_re),
      .ram_raddr_o (ck_col_raddr),
      .ram_we_o    (ck_col_we),
      .ram_waddr_o (ck_col_waddr),
      .ram_wdata_o (ck_col_wdata),
      .ram_rdata_i (ck_rdata)
  );

  idscp_ram_1r1w #(
      .Width(CodeWidth),
      .Depth(CkptRows)
  ) u_ckpt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ck_col_re),
      .raddr_i(ck_col_raddr),
      .rdata_o(ck_rdata),
      .we_i   (ck_col_we),
      .waddr_i(ck_col_waddr),
      .wdata_i(ck_col_wdata)
  );

  word_t ck_dec_data;
  logic ck_single;
  logic ck_double;
  logic [idscp_secded_pkg::CheckWidth-1:0] ck_syndrome;

  idscp_secded_39_32_dec u_ck_dec (
      .code_i      (ck_rdata),
      .data_o      (ck_dec_data),
      .syndrome_o  (ck_syndrome),
      .single_err_o(ck_single),
      .double_err_o(ck_double)
  );

  // ------------------------------------------------------------------ restore sequence
  logic [CkptRowW:0] rs_ptr_q;  // next row to read; CkptRows when all are read
  logic r1_valid_q;
  logic [CkptRowW-1:0] r1_row_q;
  logic r2_valid_q;
  logic [CkptRowW-1:0] r2_row_q;
  word_t r2_data_q;
  logic r2_single_q;
  logic r2_double_q;
  logic restoring;
  logic rs_done;
  logic resume_q;
  addr_t rs_pc_q;
  logic wait_done;

  assign wait_done = (state_q == RCV_WAIT) && !commit_busy;
  assign restoring = (state_q == RCV_RESTORE) && !resume_q;
  assign ck_re = restoring && (rs_ptr_q < (CkptRowW + 1)'(CkptRows)) && !rec_req_o;
  assign ck_raddr = rs_ptr_q[CkptRowW-1:0];
  assign rs_done = restoring && (rs_ptr_q == (CkptRowW + 1)'(CkptRows)) && !r1_valid_q &&
                   !r2_valid_q;

  assign rf_we_o = r2_valid_q && (r2_row_q != CkptPcRow) && !r2_double_q;
  assign rf_waddr_o = r2_row_q;
  assign rf_wdata_o = r2_data_q;
  assign redir_req_o = (state_q == RCV_RESTORE) && resume_q;
  assign redir_pc_o = rs_pc_q;
  assign restoring_o = (state_q == RCV_WAIT) || (state_q == RCV_RESTORE);

  // The restore's first read (row 0): the checkpoint CSR words are decoded in this cycle, and a
  // double-bit error among them escalates with row 0.
  assign ck_first_o = ck_re && (ck_raddr == CkptPcRow);

  // ------------------------------------------------------------------ escalation
  assign stop_o = (wait_done && esc_q) || (restoring && r2_valid_q && r2_double_q);
  // A rollback or an escalation discards the open interval when the commits have ended; a
  // restart at once (the committed stores are still released).
  assign discard = wait_done || restart_i || lead_discard_i;

  // ------------------------------------------------------------------ registers: unit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      active_q <= 1'b0;
      state_q <= RCV_RUN;
      trig_q <= 1'b0;
      trig_code_q <= TRIG_NONE;
      trig_reg_q <= '0;
      esc_q <= 1'b0;
      performed_q <= 1'b0;
      wdt_q <= 1'b0;
      rb_once_q <= 1'b0;
      rb_count_q <= '0;
      resume_q <= 1'b0;
    end else begin
      wdt_q <= wdt_timeout_i;
      if (restart_i) begin
        started_q <= 1'b0;
        state_q <= RCV_RUN;
        trig_q <= 1'b0;
        esc_q <= 1'b0;
        performed_q <= 1'b0;
        rb_once_q <= 1'b0;
        rb_count_q <= '0;
        resume_q <= 1'b0;
      end else begin
        // The mode is taken at the start; a running hart never changes it.
        if (start_bnd && !started_q) begin
          started_q <= 1'b1;
          active_q  <= enable_i;
        end
        // Triggers: dropped unless the hart can be rolled back; merged while one is pending.
        if (kill) begin
          trig_q  <= 1'b0;
          state_q <= RCV_WAIT;
          esc_q   <= rb_once_q || (trig_code_q == TRIG_NONE);
        end else if (trig_in && can_take && !trig_q) begin
          trig_q <= 1'b1;
          trig_code_q <= trig_in_code;
          trig_reg_q <= perr_reg_i;
        end
        // A double-bit error of a log entry being committed: the checkpoint is lost, the hart
        // escalates (a rollback in progress escalates instead of restoring).
        if (d2_valid_q && d2_double_q) begin
          esc_q <= 1'b1;
          if ((state_q == RCV_RUN) && !kill) begin
            trig_q <= 1'b1;
            trig_code_q <= TRIG_NONE;
          end
        end
        // A kill cancels the parked request (also one that it finds in its first cycle after
        // the commit, which the load-store unit has not issued).
        if (kill) begin
          performed_q <= 1'b0;
        end else if (parked_i && !commit_busy) begin
          performed_q <= 1'b1;
        end else if (rec_i) begin
          performed_q <= 1'b0;
        end
        if (bnd) begin
          rb_once_q <= 1'b0;
        end
        if (wait_done) begin
          state_q <= esc_q ? RCV_STOP : RCV_RESTORE;
          if (!esc_q) begin
            rb_once_q  <= 1'b1;
            rb_count_q <= (rb_count_q == 8'hFF) ? rb_count_q : (rb_count_q + 8'd1);
          end
        end
        if (state_q == RCV_RESTORE) begin
          if (r2_valid_q && r2_double_q) begin
            state_q <= RCV_STOP;
          end else if (rs_done) begin
            resume_q <= 1'b1;
          end
          if (resume_q && redir_gnt_i) begin
            resume_q <= 1'b0;
            state_q  <= RCV_RUN;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------ registers: interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_rec_q <= '0;
      pc_dirty_q <= 1'b0;
      log_head_q <= '0;
      log_bnd_q <= '0;
      log_tail_q <= '0;
      log_wq_valid_q <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d2_double_q <= 1'b0;
    end else if (restart_i) begin
      // The checkpoint file is rewritten by the zero walk: the log is dropped.
      open_rec_q <= '0;
      pc_dirty_q <= 1'b0;
      log_head_q <= '0;
      log_bnd_q <= '0;
      log_tail_q <= '0;
      log_wq_valid_q <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d2_double_q <= 1'b0;
    end else begin
      log_wq_valid_q <= log_push;
      log_tail_q <= discard ? log_bnd_q : log_tail_next;
      log_head_q <= log_head_q + log_ptr_t'(dr_re);
      if (bnd) begin
        log_bnd_q  <= bnd_pre ? log_tail_q : log_tail_next;
        open_rec_q <= RecCntW'(bnd_pre);
      end else if (rec_i && active_q && (state_q == RCV_RUN)) begin
        open_rec_q <= open_rec_q + 1'b1;
      end
      if (discard) begin
        open_rec_q <= '0;
      end
      pc_dirty_q  <= bnd || (pc_dirty_q && !pc_wr);
      d1_valid_q  <= dr_re;
      d2_valid_q  <= d1_valid_q;
      d2_double_q <= d1_valid_q && log_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_push) begin
      log_wq_idx_q  <= log_tail_q[LogIdxW-1:0];
      log_wq_rd_q   <= log_rd_i;
      log_wq_data_q <= log_data_i;
    end
    if (dr_re) begin
      d1_idx_q <= log_head_q[LogIdxW-1:0];
    end
    if (d1_valid_q) begin
      d2_rd_q   <= log_rdata[LogW-1:CodeWidth];
      d2_data_q <= log_dec_data;
    end
  end

  // PC after the hart's last record, and the newest commit point's PC.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_pc_q <= '0;
      bnd_pc_q <= '0;
    end else begin
      if (rec_i) begin
        cur_pc_q <= rec_next_pc_i;
      end else if (redir_gnt_i) begin
        cur_pc_q <= redir_pc_i;
      end
      if (bnd) begin
        bnd_pc_q <= start_bnd ? redir_pc_i : ((rec_i && !bnd_pre) ? rec_next_pc_i : cur_pc_q);
      end
    end
  end

  // ------------------------------------------------------------------ registers: restore
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_ptr_q <= '0;
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r2_double_q <= 1'b0;
    end else begin
      if (wait_done || restart_i) begin
        rs_ptr_q <= '0;
      end else if (ck_re) begin
        rs_ptr_q <= rs_ptr_q + 1'b1;
      end
      r1_valid_q  <= ck_re && !restart_i;
      r2_valid_q  <= r1_valid_q && !restart_i;
      r2_double_q <= r1_valid_q && (ck_double || csr_de_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ck_re) begin
      r1_row_q <= ck_raddr;
    end
    if (r1_valid_q) begin
      r2_row_q <= r1_row_q;
      r2_data_q <= ck_dec_data;
      r2_single_q <= ck_single;
    end
    if (r2_valid_q && (r2_row_q == CkptPcRow)) begin
      rs_pc_q <= {r2_data_q[XLen-1:1], 1'b0};
    end
  end

  // Row 0 in r2 escalates for a checkpoint CSR word (r1 holds row 0 in the cycle of csr_de_i).
  logic r2_csr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_csr_q <= 1'b0;
    end else begin
      r2_csr_q <= r1_valid_q && csr_de_i;
    end
  end

  // ------------------------------------------------------------------ record and event
  logic rec_req_q;
  retire_t rec_q;
  logic ev_valid_q;
  rcv_event_t ev_q;
  logic ev_new;
  rcv_event_t ev_new_data;
  logic [RecCntW-1:0] undo_cnt_q;

  // The rollback record is presented before the restore reads start (ck_re waits for it).
  assign rec_req_o = rec_req_q;
  assign rec_o = rec_q;

  always_comb begin
    ev_new = 1'b0;
    ev_new_data = '0;
    ev_new_data.addr = bnd_pc_q;
    if (wait_done) begin
      ev_new = 1'b1;
      ev_new_data.sev = esc_q ? SEV_UNCORRECTED : SEV_CORRECTED;
      ev_new_data.syndrome[2:0] = trig_code_q;
      ev_new_data.syndrome[7:3] = (trig_code_q == TRIG_PARITY) ? trig_reg_q : 5'd0;
      ev_new_data.syndrome[8] = esc_q && (trig_code_q == TRIG_NONE);
    end else if (r2_valid_q && r2_double_q) begin
      ev_new = 1'b1;
      ev_new_data.sev = SEV_UNCORRECTED;
      ev_new_data.syndrome[8] = 1'b1;
      ev_new_data.syndrome[7:3] = r2_csr_q ? 5'(csr_word_i) : r2_row_q;
      ev_new_data.syndrome[CkptCsrSynBit] = r2_csr_q;
    end else if (r2_valid_q && r2_single_q) begin
      ev_new = 1'b1;
      ev_new_data.sev = SEV_CORRECTED;
      ev_new_data.syndrome[2:0] = TRIG_CKPT_CE;
      ev_new_data.syndrome[7:3] = r2_row_q;
    end else if (d2_valid_q && d2_single_q) begin
      ev_new = 1'b1;
      ev_new_data.sev = SEV_CORRECTED;
      ev_new_data.syndrome[2:0] = TRIG_LOG_CE;
      ev_new_data.syndrome[7:3] = d2_rd_q;
    end else if (csr_ce_i) begin
      ev_new = 1'b1;
      ev_new_data.sev = SEV_CORRECTED;
      ev_new_data.syndrome[2:0] = TRIG_CSR_CE;
      ev_new_data.syndrome[7:3] = 5'(csr_word_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_valid_q) begin
      d2_single_q <= log_single;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_req_q  <= 1'b0;
      ev_valid_q <= 1'b0;
      undo_cnt_q <= '0;
    end else begin
      if (kill) begin
        undo_cnt_q <= open_rec_q;
      end
      if (restart_i) begin
        rec_req_q <= 1'b0;
      end else if (wait_done && !esc_q) begin
        rec_req_q <= 1'b1;
      end else if (rec_take_i) begin
        rec_req_q <= 1'b0;
      end
      // An event that finds the previous one not yet taken keeps the higher severity.
      if (ev_new && (!ev_valid_q || ev_take_i || (ev_new_data.sev > ev_q.sev))) begin
        ev_valid_q <= 1'b1;
      end else if (ev_take_i) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_new && (!ev_valid_q || ev_take_i || (ev_new_data.sev > ev_q.sev))) begin
      ev_q <= ev_new_data;
    end
    if (wait_done) begin
      rec_q <= '0;
      rec_q.valid <= 1'b1;
      rec_q.pc <= bnd_pc_q;
      rec_q.trap <= 1'b1;
      rec_q.rollback <= 1'b1;
      rec_q.cause <= XLen'(trig_code_q);
      rec_q.tval <= XLen'(undo_cnt_q);
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

  // ------------------------------------------------------------------ outputs
  assign active_o = active_q && started_q;
  // Every held store counts as an unacknowledged store of the hart: a FENCE parks (and so
  // commits its interval), and accesses performed after commit wait for the release. A hart
  // stopped by an escalation has discarded its open interval: once the commit in progress has
  // released its stores the hart is idle, so that the quiesce of its restart completes.
  assign busy_o = commit_busy || (st_used != '0) || (state_q == RCV_WAIT) ||
                  (state_q == RCV_RESTORE) || kill;
  assign stall_o = active_q && started_q && ((log_free < LogCntW'(RcvReserve)) ||
                                             (st_free < StCntW'(RcvReserve)));

  always_comb begin
    status_o = '0;
    status_o.ckpt_pc = bnd_pc_q;
    case (state_q)
      RCV_RUN:  status_o.state = commit_busy ? StatusCommit : StatusRun;
      RCV_STOP: status_o.state = StatusStopped;
      default:  status_o.state = StatusRollback;
    endcase
    status_o.active = active_q && started_q;
    status_o.trig = trig_q;
    status_o.rollbacks = rb_count_q;
    status_o.log_used = 8'(log_used);
    status_o.st_used = 5'(st_used);
  end

  always_comb begin
    pair_o = '0;
    pair_o.can_take = can_take;
    pair_o.trig = trig_q;
    pair_o.bnd = bnd;
    pair_o.discard = wait_done;
    pair_o.rb_start = wait_done && !esc_q;
    pair_o.started = started_q;
    pair_o.start = start_bnd && !started_q && !restart_i;
    pair_o.open = (open_rec_q != '0);
    pair_o.open_rec = open_rec_q;
    pair_o.trig_code = trig_code_q;
    pair_o.cur_pc = cur_pc_q;
  end

  logic unused;
  assign unused = ^{d1_idx_q, log_syndrome, ck_syndrome};

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(a_log_no_overflow, log_push |-> (log_used < LogCntW'(LogEntries)), clk_i, rst_ni)
  logic log_order_ok;
  assign log_order_ok = (LogCntW'(log_bnd_q - log_head_q) <= log_used) &&
                        (LogCntW'(log_tail_q - log_bnd_q) <= log_used);
  `IDSCP_ASSERT(a_log_order, log_order_ok, clk_i, rst_ni)
  `IDSCP_ASSERT(a_st_no_overflow, st_push_i |-> (st_used < StCntW'(StEntries)), clk_i, rst_ni)
  // A commit and a rollback restore never overlap.
  `IDSCP_ASSERT(a_commit_not_in_restore, (state_q == RCV_RESTORE) |-> !commit_busy, clk_i, rst_ni)
  `IDSCP_ASSERT(a_restore_not_walk, (r2_valid_q || ck_re) |-> !walk_we_i, clk_i, rst_ni)
  // Nothing of the hart retires between the kill and the redirect.
  `IDSCP_ASSERT(a_no_record_in_rollback, restoring_o |-> !(rec_i || park_i || st_push_i), clk_i,
                rst_ni)
  // Stores are pushed only for an active hart.
  `IDSCP_ASSERT(a_push_active, st_push_i |-> active_o, clk_i, rst_ni)
  // The checkpoint file write port serves one source per cycle.
  `IDSCP_ASSERT(a_ckpt_write_one, !(walk_we_i && d2_valid_q), clk_i, rst_ni)
  // An injection is taken by the write of a log entry pushed in the previous cycle, or by a
  // commit's write of the checkpoint file (an entry's word or the PC), never by the zero walk.
  `IDSCP_ASSERT_KNOWN(a_inj_done_known, {log_inj_done_o, ck_inj_done_o}, clk_i, rst_ni)
  `IDSCP_ASSERT(a_log_inj_entry, log_inj_done_o |-> $past(log_push), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_ckpt_inj_commit, ck_inj_done_o, d2_valid_q || pc_wr, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_kill_known, kill_o, clk_i, rst_ni)
  // The trailing hart of a pair: its open interval stays within the log (the leading hart's
  // entries end it within MaxInterval + 1 register writes).
  logic [LogCntW-1:0] open_log;
  logic led_run;
  assign open_log = LogCntW'(log_tail_q - log_bnd_q);
  assign led_run  = led_i && active_q && started_q && (state_q == RCV_RUN);
  `IDSCP_ASSERT(a_led_interval, led_run |-> (open_log <= LogCntW'(MaxInterval + 1)), clk_i, rst_ni)
  // ... and holds no store (its queue takes no commit point of the pair).
  `IDSCP_ASSERT(a_led_no_store, led_i |-> (!st_push_i && (st_used == '0)), clk_i, rst_ni)

  // The hart does not run while its arrays are under self-test: no commit reads the log.
  if (MbistEn) begin : g_bist_checks
    `IDSCP_ASSERT_IMPLY(a_no_log_read_bist, log_fence, !dr_re, clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_no_ckpt_read_bist, ck_fence, !ck_re, clk_i, rst_ni)
  end else begin : g_no_bist_checks
    logic unused_fence;
    assign unused_fence = ^{log_fence, ck_fence};
  end

endmodule
