// idscp_ic_refill: refill slots of the instruction cache.
// Function: a miss answered in F2 joins the slot of the same line (same block for an uncached
// read), allocates a free slot whose victim way no other slot of the set is refilling, or is
// recorded as a retry waiter of the lowest busy slot. Each slot sends one memory request (a
// 4-beat wrapping line read, or a single-beat read when the cache is disabled), from a lock that
// keeps the presented request stable until accepted. Read beats are registered and written into
// the arrays in the next cycle (req_ready of the cache is low then). The first beat writes the
// tag and clears the way's valid bit; the last beat sets it (no error, no invalidation since the
// miss, cached refill). At completion every waiter whose epoch is unchanged gets a refill_done
// pulse (one cycle later) and, after an error or for an uncached read, a delivery record that
// answers its next lookup.
`include "idscp_assert.svh"

module idscp_ic_refill
  import idscp_pkg::*;
  import idscp_ic_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumHarts = Cfg.num_cmp_harts,
    localparam int unsigned Ways = Cfg.ic_ways,
    localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned SetW = $clog2(ic_sets(Cfg.ic_bytes, Cfg.ic_ways)),
    localparam int unsigned TagW = AddrW - LineOffW - SetW
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Lookup answered in F2
    input  logic                       lk_valid_i,
    input  hart_idx_t                  lk_hart_i,
    input  epoch_t                     lk_epoch_i,
    input  block_addr_t                lk_block_i,
    input  logic                       lk_miss_i,
    input  logic                       lk_uncached_i,
    input  logic        [    WayW-1:0] lk_victim_i,
    // Allocation of a cached refill (victim way becomes most recently used)
    output logic                       alloc_o,
    output logic        [    WayW-1:0] alloc_way_o,
    // Delivery records, per hart
    output logic        [NumHarts-1:0] rec_valid_o,
    output logic        [NumHarts-1:0] rec_error_o,
    output block_addr_t                rec_block_o    [NumHarts],
    output dword_t                     rec_data_o     [NumHarts],
    // Array writes
    output logic                       arr_busy_o,
    output logic                       wr_valid_o,
    output logic        [    WayW-1:0] wr_way_o,
    output logic        [    SetW-1:0] wr_set_o,
    output logic        [  DwIdxW-1:0] wr_dw_o,
    output dword_t                     wr_data_o,
    output logic                       wr_tag_o,
    output logic        [    TagW-1:0] wr_tag_val_o,
    output logic                       valid_set_o,
    // Control
    input  logic                       invalidate_i,
    input  epoch_t      [NumHarts-1:0] epoch_i,
    output logic        [NumHarts-1:0] refill_done_o,
    // Memory port
    output logic                       mem_req_valid_o,
    input  logic                       mem_req_ready_i,
    output mem_req_t                   mem_req_o,
    input  logic                       mem_rsp_valid_i,
    input  mem_rsp_t                   mem_rsp_i
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_ic_refill: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_slot_check, NumSlots <= (1 << MemTagW),
                       "idscp_ic_refill: slots must fit the memory-port tag")

  typedef struct packed {
    logic              valid;
    logic              uncached;  // single-beat read, not written into the arrays
    logic              sent;      // memory request accepted
    logic              started;   // first beat written
    logic              error;     // a beat had error or poison
    logic              no_alloc;  // invalidated since the miss: do not set the line valid
    block_addr_t       block;     // missed block (critical doubleword)
    logic [WayW-1:0]   way;
    logic [DwIdxW-1:0] beat;      // beats received
    hart_idx_t         hart;      // first missing hart (request hart and epoch)
    epoch_t            epoch;
  } slot_t;

  slot_t slot_q[NumSlots];
  slot_t slot_d[NumSlots];
  logic [NumHarts-1:0] wait_q[NumSlots];  // harts that missed on the slot's line or block
  logic [NumHarts-1:0] wait_d[NumSlots];
  logic [NumHarts-1:0] retry_q[NumSlots];  // harts that only retry when the slot completes
  logic [NumHarts-1:0] retry_d[NumSlots];
  epoch_t wepoch_q[NumSlots][NumHarts];
  logic [NumSlots-1:0] wepoch_we;

  // ------------------------------------------------------------------ miss placement
  logic [SetW-1:0] lk_set;
  logic lk_fire;
  logic [NumSlots-1:0] join_match;
  logic [NumSlots-1:0] free_first;
  logic [NumSlots-1:0] busy_first;
  logic [NumSlots-1:0] set_match;
  logic [Ways-1:0] way_busy;
  logic way_ok;
  logic [WayW-1:0] way_pick;
  logic [NumSlots-1:0] alloc_sel;
  logic [NumSlots-1:0] join_sel;
  logic [NumSlots-1:0] retry_sel;

  logic [NumHarts-1:0] lk_hart_mask;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      lk_hart_mask[h] = (lk_hart_i == hart_idx_t'(h));
    end
  end

  assign lk_set  = lk_block_i[DwIdxW+:SetW];
  assign lk_fire = lk_valid_i && lk_miss_i;

  always_comb begin
    free_first = '0;
    busy_first = '0;
    way_busy   = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      join_match[s] = slot_q[s].valid && (slot_q[s].uncached == lk_uncached_i) &&
                      (lk_uncached_i ? (slot_q[s].block == lk_block_i) :
                       (slot_q[s].block[BlockAddrW-1:DwIdxW] == lk_block_i[BlockAddrW-1:DwIdxW]));
      set_match[s]  = slot_q[s].valid && !slot_q[s].uncached &&
                      (slot_q[s].block[DwIdxW+:SetW] == lk_set);
      if (set_match[s]) begin
        way_busy[slot_q[s].way] = 1'b1;
      end
      if (!slot_q[s].valid && (free_first == '0)) begin
        free_first[s] = 1'b1;
      end
      if (slot_q[s].valid && (busy_first == '0)) begin
        busy_first[s] = 1'b1;
      end
    end
  end

  // Victim: the preferred way unless another slot refills it, else a way no slot refills.
  always_comb begin
    way_pick = lk_victim_i;
    way_ok   = lk_uncached_i || !way_busy[lk_victim_i];
    for (int unsigned w = 0; w < Ways; w++) begin
      if (!way_ok && !way_busy[w]) begin
        way_pick = WayW'(w);
        way_ok   = 1'b1;
      end
    end
  end

  always_comb begin
    alloc_sel = '0;
    join_sel  = '0;
    retry_sel = '0;
    if (lk_fire) begin
      if (join_match != '0) begin
        join_sel = join_match;
      end else if ((free_first != '0) && way_ok) begin
        alloc_sel = free_first;
      end else begin
        retry_sel = busy_first;
      end
    end
  end

  assign alloc_o     = (alloc_sel != '0) && !lk_uncached_i;
  assign alloc_way_o = way_pick;

  // ------------------------------------------------------------------ memory request
  logic             lock_q;
  logic [SlotW-1:0] lock_slot_q;
  logic [SlotW-1:0] req_slot;
  logic             req_any;
  logic             req_fire;

  always_comb begin
    req_any  = 1'b0;
    req_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_q[s].valid && !slot_q[s].sent) begin
        req_any  = 1'b1;
        req_slot = SlotW'(s);
      end
    end
    if (lock_q) begin
      req_slot = lock_slot_q;
    end
  end

  assign mem_req_valid_o = lock_q || req_any;
  assign req_fire        = mem_req_valid_o && mem_req_ready_i;

  always_comb begin
    mem_req_o            = '0;
    mem_req_o.src        = MEM_SRC_IC;
    mem_req_o.hart       = hart_id_t'(slot_q[req_slot].hart + 1'b1);
    mem_req_o.epoch      = slot_q[req_slot].epoch;
    mem_req_o.tag        = MemTagW'(req_slot);
    mem_req_o.addr       = {slot_q[req_slot].block, BlockOffW'(0)};
    mem_req_o.write      = 1'b0;
    mem_req_o.burst      = !slot_q[req_slot].uncached;
    mem_req_o.size       = 2'd3;
    mem_req_o.privileged = 1'b1;
    mem_req_o.instr      = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_slot_q <= '0;
    end else begin
      lock_q      <= mem_req_valid_o && !mem_req_ready_i;
      lock_slot_q <= req_slot;
    end
  end

  // ------------------------------------------------------------------ beat register and write
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    dword_t           data;
    logic             bad;
    logic             last;
  } beat_t;

  beat_t beat_q;
  beat_t beat_d;
  logic  beat_done;
  logic  beat_first;
  logic  unused_rsp;  // src, hart and epoch of a beat are implied by the slot tag

  assign unused_rsp = ^{mem_rsp_i.src, mem_rsp_i.hart, mem_rsp_i.epoch};

  always_comb begin
    beat_d       = '0;
    beat_d.valid = mem_rsp_valid_i && !mem_rsp_i.write;
    beat_d.slot  = SlotW'(mem_rsp_i.tag);
    beat_d.data  = mem_rsp_i.rdata;
    beat_d.bad   = mem_rsp_i.error || mem_rsp_i.poison;
    beat_d.last  = mem_rsp_i.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  assign beat_done = beat_q.valid && beat_q.last;
  assign beat_first = !slot_q[beat_q.slot].started;

  // Array write of a cached beat, critical doubleword first, wrapping inside the line.
  assign arr_busy_o = beat_q.valid && !slot_q[beat_q.slot].uncached;
  assign wr_valid_o = arr_busy_o;
  assign wr_way_o = slot_q[beat_q.slot].way;
  assign wr_set_o = slot_q[beat_q.slot].block[DwIdxW+:SetW];
  assign wr_dw_o = slot_q[beat_q.slot].block[DwIdxW-1:0] + slot_q[beat_q.slot].beat;
  assign wr_data_o = beat_q.data;
  assign wr_tag_o = arr_busy_o && beat_first;
  assign wr_tag_val_o = slot_q[beat_q.slot].block[BlockAddrW-1:DwIdxW+SetW];
  assign valid_set_o  = arr_busy_o && beat_done && !slot_q[beat_q.slot].error && !beat_q.bad &&
                        !slot_q[beat_q.slot].no_alloc && !invalidate_i;

  // ------------------------------------------------------------------ slot state
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_d[s]    = slot_q[s];
      wait_d[s]    = wait_q[s];
      retry_d[s]   = retry_q[s];
      wepoch_we[s] = 1'b0;
      if (alloc_sel[s]) begin
        slot_d[s].valid    = 1'b1;
        slot_d[s].uncached = lk_uncached_i;
        slot_d[s].sent     = 1'b0;
        slot_d[s].started  = 1'b0;
        slot_d[s].error    = 1'b0;
        slot_d[s].no_alloc = 1'b0;
        slot_d[s].block    = lk_block_i;
        slot_d[s].way      = way_pick;
        slot_d[s].beat     = '0;
        slot_d[s].hart     = lk_hart_i;
        slot_d[s].epoch    = lk_epoch_i;
        wait_d[s]          = '0;
        retry_d[s]         = '0;
      end
      if (alloc_sel[s] || join_sel[s]) begin
        wait_d[s]    = wait_d[s] | lk_hart_mask;
        wepoch_we[s] = 1'b1;
      end
      if (retry_sel[s]) begin
        retry_d[s] = retry_d[s] | lk_hart_mask;
      end
      if (req_fire && (req_slot == SlotW'(s))) begin
        slot_d[s].sent = 1'b1;
      end
      if (invalidate_i) begin
        slot_d[s].no_alloc = 1'b1;
      end
      if (beat_q.valid && (beat_q.slot == SlotW'(s))) begin
        slot_d[s].started = 1'b1;
        slot_d[s].beat    = slot_q[s].beat + 1'b1;
        slot_d[s].error   = slot_q[s].error || beat_q.bad;
        if (beat_q.last) begin
          slot_d[s].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        slot_q[s]  <= '0;
        wait_q[s]  <= '0;
        retry_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        slot_q[s]  <= slot_d[s];
        wait_q[s]  <= wait_d[s];
        retry_q[s] <= retry_d[s];
      end
    end
  end

  // Epoch of each waiter when it was recorded (datapath; read only for recorded waiters).
  for (genvar s = 0; s < NumSlots; s++) begin : g_wepoch
    for (genvar h = 0; h < NumHarts; h++) begin : g_hart
      always_ff @(posedge clk_i) begin
        if (wepoch_we[s] && (lk_hart_i == hart_idx_t'(h))) begin
          wepoch_q[s][h] <= lk_epoch_i;
        end
      end
    end
  end

  // ------------------------------------------------------------------ completion
  // Waiters recorded in the completing cycle itself are included.
  logic [NumHarts-1:0] done_wait;
  logic [NumHarts-1:0] done_retry;
  logic [NumHarts-1:0] done_d;
  logic [NumHarts-1:0] done_q;
  logic                done_bad;

  always_comb begin
    done_wait  = '0;
    done_retry = '0;
    done_bad   = slot_q[beat_q.slot].error || beat_q.bad;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic joined_now;
      joined_now = 1'b0;
      if (beat_done) begin
        joined_now    = (join_sel[beat_q.slot] || retry_sel[beat_q.slot]) &&
                        (lk_hart_i == hart_idx_t'(h)) && (lk_epoch_i == epoch_i[h]);
        done_wait[h]  = (wait_q[beat_q.slot][h] && (wepoch_q[beat_q.slot][h] == epoch_i[h])) ||
                        (joined_now && join_sel[beat_q.slot]);
        // A retry waiter only looks up again; a spurious retry is harmless.
        done_retry[h] = retry_q[beat_q.slot][h] || (joined_now && retry_sel[beat_q.slot]);
      end
    end
    done_d = done_wait | done_retry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_d;
    end
  end

  assign refill_done_o = done_q;

  // ------------------------------------------------------------------ delivery records
  logic        [NumHarts-1:0] rec_valid_q;
  logic        [NumHarts-1:0] rec_error_q;
  block_addr_t                rec_block_q [NumHarts];
  dword_t                     rec_data_q  [NumHarts];
  logic        [NumHarts-1:0] rec_set;

  assign rec_set = (done_bad || slot_q[beat_q.slot].uncached) ? done_wait : '0;

  for (genvar h = 0; h < NumHarts; h++) begin : g_rec
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_valid_q[h] <= 1'b0;
        rec_error_q[h] <= 1'b0;
      end else if (rec_set[h]) begin
        rec_valid_q[h] <= 1'b1;
        rec_error_q[h] <= done_bad;
      end else if (invalidate_i || (lk_valid_i && (lk_hart_i == hart_idx_t'(h)))) begin
        rec_valid_q[h] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rec_set[h]) begin
        rec_block_q[h] <= slot_q[beat_q.slot].block;
        rec_data_q[h]  <= beat_q.data;
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_error_o = rec_error_q;
  assign rec_block_o = rec_block_q;
  assign rec_data_o  = rec_data_q;

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT_HANDSHAKE(MemReqStable, mem_req_valid_o, mem_req_ready_i, mem_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT(BeatForBusySlot,
                beat_q.valid |-> (slot_q[beat_q.slot].valid && slot_q[beat_q.slot].sent), clk_i,
                rst_ni)
  `IDSCP_ASSERT(BeatTagInRange, beat_d.valid |-> (mem_rsp_i.tag < MemTagW'(NumSlots)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(BeatFromIc, beat_d.valid |-> (mem_rsp_i.src == MEM_SRC_IC), clk_i, rst_ni)
  `IDSCP_ASSERT(UncachedSingleBeat, (beat_q.valid && slot_q[beat_q.slot].uncached) |-> beat_q.last,
                clk_i, rst_ni)
  `IDSCP_ASSERT(AtMostFourBeats,
                (beat_q.valid && (slot_q[beat_q.slot].beat == 2'd3)) |-> beat_q.last, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(PlaceOneHot0, {alloc_sel, join_sel, retry_sel}, clk_i, rst_ni)
  `IDSCP_ASSERT(MissRecorded, lk_fire |-> ({alloc_sel, join_sel, retry_sel} != '0), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(MemReqValidKnown, mem_req_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(DoneKnown, refill_done_o, clk_i, rst_ni)

endmodule
