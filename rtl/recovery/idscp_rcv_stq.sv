// idscp_rcv_stq: held-store queue of one compute hart (recovery unit).
// Function: a circular buffer of Entries committed stores of the hart, in program order. A store
// pushed in the cycle of its W commit is open (part of the open interval) unless a commit point
// is declared in the same cycle; a commit point (bnd_i) closes every open entry. Closed entries
// are released to the store buffer oldest first (rel_valid_o/rel_ready_i). discard_i drops the
// open entries (rollback, restart, escalation). The M-stage load lookup compares the load's
// doubleword and bytes with every valid entry (one compare level, no search over a RAM).
// Leading hart of a redundant pair (Cfg.rtm): the trailing hart compares the open entries in
// order (cmp_i, one per cycle), and lead_bnd_i, the trailing hart's commit point of the previous
// cycle (a register of the pair), closes the entries compared before its own cycle (a compare of
// its cycle belongs to the next interval); a discard in that cycle keeps the entries it closes.
// bnd_i is then never raised.
// Latency: a pushed entry can be released in the next cycle after its commit point (after
// lead_bnd_i, two cycles after the trailing hart's); the lookup is combinational from the entry
// flops and the load's address.
`include "idscp_assert.svh"

module idscp_rcv_stq #(
    parameter int unsigned Entries = 8,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned CntW = $clog2(Entries + 1)
) (
    // Clock and reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Push: a committed store of the hart (W)
    input  logic                                          push_i,
    input  idscp_cmp_pkg::rcv_st_t                        push_st_i,
    // Commit point (closes the open entries, the pushed one included) and discard of the open
    // entries that no commit point closes (not in the same cycle as a push)
    input  logic                                          bnd_i,
    input  logic                                          discard_i,
    // Leading hart of a redundant pair: an open entry compared, the entries compared before
    // this cycle closed
    input  logic                                          cmp_i,
    input  logic                                          lead_bnd_i,
    // Release to the store buffer
    output logic                                          rel_valid_o,
    output idscp_cmp_pkg::rcv_st_t                        rel_st_o,
    input  logic                                          rel_ready_i,
    // M-stage lookup of a load of this hart
    input  logic                   [idscp_pkg::AddrW-1:3] ld_dword_i,
    input  logic                   [                 7:0] ld_be_i,
    output logic                                          ld_overlap_o,
    // Occupancy
    output logic                   [            CntW-1:0] used_o,
    output logic                   [            CntW-1:0] open_o,
    output logic                                          closed_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  `IDSCP_STATIC_ASSERT(g_entries_check, (Entries >= 2) && ((1 << IdxW) == Entries),
                       "idscp_rcv_stq: Entries must be a power of two of at least 2")

  typedef logic [IdxW-1:0] idx_t;

  logic    [Entries-1:0] valid_q;
  logic    [Entries-1:0] open_q;
  rcv_st_t               ent_q              [Entries];
  idx_t                  head_q;
  idx_t                  tail_q;
  logic    [   CntW-1:0] used_q;
  logic    [   CntW-1:0] open_cnt_q;
  logic    [   CntW-1:0] cmp_cnt_q;

  logic                  rel_fire;
  idx_t                  tail_after_discard;
  idx_t                  first_open;
  logic    [   CntW-1:0] close_cnt;
  logic    [Entries-1:0] close_mask;

  // ------------------------------------------------------------------ compared entries
  // The open entries are the open_cnt youngest; the compared ones are the oldest of them. A
  // leading commit point closes the entries compared before its cycle (from the count flops
  // only: the compare of this cycle arrives late and counts for the next interval).
  assign first_open = tail_q - idx_t'(open_cnt_q);
  assign close_cnt  = lead_bnd_i ? cmp_cnt_q : '0;
  for (genvar i = 0; i < Entries; i++) begin : g_close
    idx_t rel;
    assign rel = idx_t'(i) - first_open;
    assign close_mask[i] = (CntW'(rel) < close_cnt);
  end

  // ------------------------------------------------------------------ release, oldest first
  assign rel_valid_o = valid_q[head_q] && !open_q[head_q];
  assign rel_st_o = ent_q[head_q];
  assign rel_fire = rel_valid_o && rel_ready_i;
  assign closed_o = |(valid_q & ~open_q);

  // ------------------------------------------------------------------ load lookup
  logic [Entries-1:0] ld_hit;
  for (genvar i = 0; i < Entries; i++) begin : g_lookup
    logic [7:0] be;
    assign be = idscp_dc_lane_be(ent_q[i].addr[2:0], ent_q[i].size);
    assign ld_hit[i] = valid_q[i] && (ent_q[i].addr[AddrW-1:3] == ld_dword_i) &&
                       ((be & ld_be_i) != 8'h00);
  end
  assign ld_overlap_o = |ld_hit;

  // Byte enables of an access of 2**size bytes at byte offset off inside a doubleword (the
  // store buffer's lane layout).
  function automatic logic [7:0] idscp_dc_lane_be(logic [2:0] off, logic [1:0] size);
    logic [7:0] mask;
    case (size)
      2'd0:    mask = 8'h01;
      2'd1:    mask = 8'h03;
      2'd2:    mask = 8'h0F;
      default: mask = 8'hFF;
    endcase
    return mask << off;
  endfunction

  // ------------------------------------------------------------------ registers
  // A discard drops the open entries that are not closed in its cycle.
  logic [CntW-1:0] drop_cnt;
  logic [Entries-1:0] rel_mask;
  assign rel_mask = rel_fire ? (Entries'(1) << head_q) : '0;
  assign drop_cnt = open_cnt_q - close_cnt;
  assign tail_after_discard = tail_q - idx_t'(drop_cnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      open_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      open_cnt_q <= '0;
      cmp_cnt_q <= '0;
    end else begin
      if (discard_i) begin
        valid_q <= valid_q & ~(open_q & ~close_mask) & ~rel_mask;
        open_q <= '0;
        tail_q <= tail_after_discard;
        used_q <= used_q - drop_cnt - CntW'(rel_fire);
        open_cnt_q <= '0;
        cmp_cnt_q <= '0;
      end else begin
        if (push_i) begin
          valid_q[tail_q] <= 1'b1;
          tail_q <= tail_q + 1'b1;
        end
        if (rel_fire) begin
          valid_q[head_q] <= 1'b0;
        end
        open_q <= bnd_i ? '0 : ((open_q & ~close_mask) | (push_i ? (Entries'(1) << tail_q) : '0));
        open_cnt_q <= bnd_i ? '0 : (open_cnt_q - close_cnt + CntW'(push_i));
        cmp_cnt_q <= (lead_bnd_i ? '0 : cmp_cnt_q) + CntW'(cmp_i);
        used_q <= used_q + CntW'(push_i) - CntW'(rel_fire);
      end
      if (rel_fire) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      ent_q[tail_q] <= push_st_i;
    end
  end

  assign used_o = used_q;
  assign open_o = open_cnt_q;

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(a_no_overflow, push_i |-> (used_q < CntW'(Entries)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_no_push_on_discard, discard_i |-> !push_i, clk_i, rst_ni)
  // Release in order: the released entry is the oldest valid one and belongs to a commit.
  `IDSCP_ASSERT(a_release_closed, rel_fire |-> (valid_q[head_q] && !open_q[head_q]), clk_i, rst_ni)
  `IDSCP_ASSERT(a_open_young, (open_cnt_q <= used_q), clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_rel_hs, rel_valid_o, rel_ready_i, rel_st_o, clk_i, rst_ni)
  // A compare finds an open entry that is not compared yet (a store pushed in this cycle is
  // compared three cycles later at the earliest); the two commit-point kinds never meet.
  `IDSCP_ASSERT(a_cmp_open, (cmp_i && !discard_i) |-> (cmp_cnt_q < open_cnt_q), clk_i, rst_ni)
  `IDSCP_ASSERT(a_cmp_le_open, cmp_cnt_q <= open_cnt_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_bnd_kind, !(bnd_i && lead_bnd_i), clk_i, rst_ni)

endmodule
