// idscp_dc_evb: eviction buffer of the write-back data cache (Cfg.wb_dcache).
// Function: EvbEntries entries, each a line address, the line as eight SECDED words and a strobe
// per byte (all set for a dirty line, the store's bytes for a store that missed), pushed by the
// store update pipeline's G stage. Entries are written back in push order, each as one 4-beat
// write burst on the D-cache's memory port (ID {MEM_SRC_DC, hart 0, epoch 0, entry}); an entry
// waits while an older entry of the same line is sent and not acknowledged. Each beat's two words
// are corrected on the way into the beat register; an uncorrectable word sends its beat with
// wuser (poison). An entry frees at its write acknowledge (error or not). The port is shared with
// the MSHRs' fill requests: a presented request stays selected until accepted, the four beats of a
// burst follow each other, and otherwise a fill goes first. Read responses pass to the MSHRs,
// write acknowledges are taken here. Events: one corrected and one uncorrected event per entry at
// most (first word found), from flops. Each entry that holds a store's bytes (a store update that
// missed) keeps the store's hart: store_harts_o names the harts with such an entry, whose waits
// for their stores (FENCE, the non-speculative accesses) last until it is acknowledged.
// Latency: push at t, first beat in the beat register at t+1 at the earliest, presented from t+2;
// an entry frees in the cycle after its acknowledge arrives (freed_o pulses then).
// Handshakes: the port's valid and payload come from flops (fill FIFO or beat register) and are
// held until accepted; push_i only with free_o.
`include "idscp_assert.svh"

module idscp_dc_evb #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned E = idscp_dc_pkg::EvbEntries,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Push from the store update pipeline
    input  logic                                                    push_i,
    input  idscp_dc_pkg::line_addr_t                                push_line_i,
    input  logic                     [ idscp_dc_pkg::LineCodeW-1:0] push_row_i,
    input  logic                     [idscp_cfg_pkg::LineBytes-1:0] push_strb_i,
    // The hart of a store's bytes (one-hot; 0 for a line)
    input  logic                     [                       N-1:0] push_harts_i,
    // State: room for a push (flops), nothing held, an entry freed, the lines held
    output logic                                                    free_o,
    output logic                                                    empty_o,
    output logic                                                    freed_o,
    output logic                     [                       E-1:0] valid_o,
    output idscp_dc_pkg::line_addr_t [                       E-1:0] line_o,
    // Harts of the stores whose bytes an entry holds (from flops)
    output logic                     [                       N-1:0] store_harts_o,
    // Fill requests of the MSHRs and their responses
    input  logic                                                    fill_req_valid_i,
    output logic                                                    fill_req_ready_o,
    input  idscp_pkg::mem_req_t                                     fill_req_i,
    output logic                                                    fill_rsp_valid_o,
    output idscp_pkg::mem_rsp_t                                     fill_rsp_o,
    // D-cache memory port (MEM_SRC_DC)
    output logic                                                    mem_req_valid_o,
    input  logic                                                    mem_req_ready_i,
    output idscp_pkg::mem_req_t                                     mem_req_o,
    input  logic                                                    mem_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                     mem_rsp_i,
    // Error events of the written-back words: corrected, uncorrected (address of the doubleword)
    output logic                                                    corr_valid_o,
    output logic                                                    unc_valid_o,
    output idscp_pkg::addr_t                                        ev_addr_o,
    output logic                     [                         6:0] ev_syndrome_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_evb: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_en_check, Cfg.wb_dcache, "idscp_dc_evb: write-back D-cache disabled")
  `IDSCP_STATIC_ASSERT(g_tag_check, E <= (1 << MemTagW), "idscp_dc_evb: an entry needs its tag")

  localparam int unsigned IdxW = (E > 1) ? $clog2(E) : 1;
  localparam int unsigned Beats = DwordsPerLine;
  localparam int unsigned DwordCodeW = 2 * CodeW;

  typedef logic [IdxW-1:0] idx_t;

  logic [E-1:0] valid_q;
  logic [E-1:0] started_q;  // its first beat was loaded into the beat register
  logic [E-1:0] sent_q;  // every beat accepted by the port
  logic [E-1:0] corr_done_q;  // its corrected event was raised
  logic [E-1:0] unc_done_q;  // its uncorrected event was raised
  line_addr_t line_q[E];
  logic [LineCodeW-1:0] row_q[E];
  logic [idscp_cfg_pkg::LineBytes-1:0] strb_q[E];
  logic [N-1:0] harts_q[E];  // hart of the store whose bytes the entry holds

  // ---------------------------------------------------------------------------------------------
  // Push: the lowest free entry; its index enters the send order
  // ---------------------------------------------------------------------------------------------
  idx_t free_idx;
  logic any_free;

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int i = E - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        any_free = 1'b1;
        free_idx = idx_t'(i);
      end
    end
  end

  assign free_o  = any_free;
  assign empty_o = (valid_q == '0);

  always_comb begin
    store_harts_o = '0;
    for (int unsigned i = 0; i < E; i++) begin
      if (valid_q[i]) begin
        store_harts_o = store_harts_o | harts_q[i];
      end
    end
  end
  for (genvar i = 0; i < E; i++) begin : g_view
    assign valid_o[i] = valid_q[i];
    assign line_o[i]  = line_q[i];
  end

  logic so_valid;  // send order: oldest entry not yet sent
  idx_t so_idx;
  logic so_pop;
  logic so_in_ready;

  idscp_fifo #(
      .Width(IdxW),
      .Depth(E)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (so_in_ready),
      .in_data_i  (free_idx),
      .out_valid_o(so_valid),
      .out_ready_i(so_pop),
      .out_data_o (so_idx),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------------
  // Beat register: the next beat of the oldest unsent entry, corrected, loaded ahead of the port
  // ---------------------------------------------------------------------------------------------
  // Writes with different AXI IDs complete in any order: an entry waits until every older entry
  // of its line is acknowledged (every other started entry is older: entries start in push
  // order).
  logic [E-1:0] same_line_sent;
  for (genvar i = 0; i < E; i++) begin : g_dep
    assign same_line_sent[i] = valid_q[i] && started_q[i] && (idx_t'(i) != so_idx)
                               && (line_q[i] == line_q[so_idx]);
  end

  logic           bq_valid_q;  // beat register holds a beat
  mem_req_t       bq_q;
  logic           bq_fire;  // the beat register's beat is accepted by the port
  logic     [1:0] beat_q;  // next beat of the entry at the head of the send order to load
  logic           bq_load;
  logic           bq_last;

  assign bq_load = so_valid && (same_line_sent == '0) && (!bq_valid_q || bq_fire);
  assign bq_last = (beat_q == 2'(Beats - 1));
  assign so_pop  = bq_load && bq_last;

  logic   [DwordCodeW-1:0] beat_code;
  dword_t                  beat_data;
  logic   [           1:0] beat_sgl;
  logic   [           1:0] beat_dbl;
  logic   [           6:0] beat_syn  [2];

  assign beat_code = row_q[so_idx][beat_q*DwordCodeW+:DwordCodeW];
  for (genvar k = 0; k < 2; k++) begin : g_dec
    idscp_secded_39_32_dec u_dec (
        .code_i      (beat_code[k*CodeW+:CodeW]),
        .data_o      (beat_data[32*k+:32]),
        .syndrome_o  (beat_syn[k]),
        .single_err_o(beat_sgl[k]),
        .double_err_o(beat_dbl[k])
    );
  end

  // Only words with a strobe count: the unwritten words of a store's partial line are not data.
  logic [7:0] beat_strb;
  logic [1:0] word_used;
  logic       beat_poison;
  logic [1:0] ev_sgl;
  logic [1:0] ev_dbl;

  assign beat_strb   = strb_q[so_idx][8*beat_q+:8];
  assign word_used   = {(beat_strb[7:4] != 4'h0), (beat_strb[3:0] != 4'h0)};
  assign ev_sgl      = beat_sgl & word_used;
  assign ev_dbl      = beat_dbl & word_used;
  assign beat_poison = (ev_dbl != 2'b00);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (bq_load) begin
        bq_valid_q <= 1'b1;
        beat_q <= beat_q + 1'b1;
      end else if (bq_fire) begin
        bq_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bq_load) begin
      bq_q <= '0;
      bq_q.src <= MEM_SRC_DC;
      bq_q.hart <= '0;
      bq_q.epoch <= '0;
      bq_q.tag <= MemTagW'(so_idx);
      bq_q.addr <= {line_q[so_idx], LineOffW'(0)};
      bq_q.write <= 1'b1;
      bq_q.burst <= 1'b1;
      bq_q.size <= 2'd3;
      bq_q.privileged <= 1'b1;
      bq_q.wdata <= beat_data;
      bq_q.wstrb <= beat_strb;
      bq_q.wuser <= beat_poison;
    end
  end

  // One corrected and one uncorrected event per entry: the first word found (lower word first).
  logic ev_corr;
  logic ev_unc;
  assign ev_corr = bq_load && (ev_sgl != 2'b00) && !corr_done_q[so_idx];
  assign ev_unc  = bq_load && (ev_dbl != 2'b00) && !unc_done_q[so_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_o <= 1'b0;
      unc_valid_o  <= 1'b0;
    end else begin
      corr_valid_o <= ev_corr;
      unc_valid_o  <= ev_unc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_corr || ev_unc) begin
      ev_addr_o <= {line_q[so_idx], beat_q, 3'b000};
      if (ev_unc) begin
        ev_syndrome_o <= ev_dbl[0] ? beat_syn[0] : beat_syn[1];
      end else begin
        ev_syndrome_o <= ev_sgl[0] ? beat_syn[0] : beat_syn[1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port: fill requests and write-back beats
  // ---------------------------------------------------------------------------------------------
  // The selection changes only when nothing is presented or the presented request was accepted,
  // and stays on the write-back from its first beat's acceptance to its last.
  logic sel_wb;
  logic sel_wb_q;
  logic held_q;  // a request was presented and not accepted in the previous cycle
  logic burst_q;  // the first beat of a burst was accepted, the last not yet

  always_comb begin
    if (burst_q || held_q) begin
      sel_wb = burst_q || sel_wb_q;
    end else begin
      sel_wb = !fill_req_valid_i && bq_valid_q;
    end
  end

  assign mem_req_valid_o  = sel_wb ? bq_valid_q : fill_req_valid_i;
  assign mem_req_o        = sel_wb ? bq_q : fill_req_i;
  assign fill_req_ready_o = !sel_wb && mem_req_ready_i;
  assign bq_fire          = sel_wb && bq_valid_q && mem_req_ready_i;

  // Beats accepted of the burst in progress.
  logic [1:0] acc_beat_q;
  logic       acc_last;
  assign acc_last = bq_fire && (acc_beat_q == 2'(Beats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_wb_q <= 1'b0;
      held_q <= 1'b0;
      burst_q <= 1'b0;
      acc_beat_q <= '0;
    end else begin
      sel_wb_q <= sel_wb;
      held_q   <= mem_req_valid_o && !mem_req_ready_i;
      if (bq_fire) begin
        acc_beat_q <= acc_beat_q + 1'b1;
        burst_q <= !acc_last;
      end
    end
  end

  // Responses: read beats to the MSHRs, write acknowledges to the entries.
  logic ack;
  idx_t ack_idx;
  assign fill_rsp_valid_o = mem_rsp_valid_i && !mem_rsp_i.write;
  assign fill_rsp_o       = mem_rsp_i;
  assign ack              = mem_rsp_valid_i && mem_rsp_i.write;
  assign ack_idx          = idx_t'(mem_rsp_i.tag);

  // ---------------------------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------------------------
  logic ack_q;
  idx_t ack_idx_q;

  // The acknowledge is registered before it frees its entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ack;
    end
  end
  always_ff @(posedge clk_i) begin
    if (ack) begin
      ack_idx_q <= ack_idx;
    end
  end
  assign freed_o = ack_q;

  // The entry whose last beat is accepted: the tag of the beat register.
  idx_t sent_idx;
  assign sent_idx = idx_t'(bq_q.tag);

  for (genvar i = 0; i < E; i++) begin : g_entry
    logic push_here;
    assign push_here = push_i && (free_idx == idx_t'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        started_q[i] <= 1'b0;
        sent_q[i] <= 1'b0;
        corr_done_q[i] <= 1'b0;
        unc_done_q[i] <= 1'b0;
        harts_q[i] <= '0;
      end else begin
        if (push_here) begin
          valid_q[i] <= 1'b1;
          started_q[i] <= 1'b0;
          sent_q[i] <= 1'b0;
          corr_done_q[i] <= 1'b0;
          unc_done_q[i] <= 1'b0;
          harts_q[i] <= push_harts_i;
        end else begin
          if (ack_q && (ack_idx_q == idx_t'(i))) begin
            valid_q[i] <= 1'b0;
          end
          if (bq_load && (beat_q == '0) && (so_idx == idx_t'(i))) begin
            started_q[i] <= 1'b1;
          end
          if (acc_last && (sent_idx == idx_t'(i))) begin
            sent_q[i] <= 1'b1;
          end
          if (ev_corr && (so_idx == idx_t'(i))) begin
            corr_done_q[i] <= 1'b1;
          end
          if (ev_unc && (so_idx == idx_t'(i))) begin
            unc_done_q[i] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_here) begin
        line_q[i] <= push_line_i;
        row_q[i]  <= push_row_i;
        strb_q[i] <= push_strb_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_push_room, push_i |-> (any_free && so_in_ready), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_push_harts_onehot, push_harts_i, clk_i, rst_ni)
  // The send order pops only an entry it holds.
  `IDSCP_ASSERT_IMPLY(a_so_pop_valid, so_pop, so_valid, clk_i, rst_ni)
  // A write acknowledge's tag names an entry (the port's tag is wider than the entry index).
  `IDSCP_ASSERT_IMPLY(a_ack_tag, ack, int'(mem_rsp_i.tag) < E, clk_i, rst_ni)
  // A write acknowledge belongs to an entry whose burst was sent.
  `IDSCP_ASSERT(a_ack_owner, ack |-> (valid_q[ack_idx] && sent_q[ack_idx]), clk_i, rst_ni)
  `IDSCP_ASSERT(a_ack_id, ack |-> ((mem_rsp_i.hart == '0) && (mem_rsp_i.epoch == '0)), clk_i,
                rst_ni)
  // Every write-back is one burst of exactly four beats in consecutive accepted requests of the
  // port: nothing else is accepted between its first and its last beat.
  `IDSCP_ASSERT(a_burst_beats, (burst_q && mem_req_valid_o) |-> sel_wb, clk_i, rst_ni)
  `IDSCP_ASSERT(a_burst_four, acc_last |-> (acc_beat_q == 2'(Beats - 1)) && burst_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_beat_form, bq_valid_q, bq_q.write && bq_q.burst && (bq_q.size == 2'd3),
                      clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_mem_req_hs, mem_req_valid_o, mem_req_ready_i, mem_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_valid_known, {valid_q, bq_valid_q, burst_q}, clk_i, rst_ni)

endmodule
