// idscp_fv_axim_xtab: formal wrapper of idscp_axim_xtab (timed-out ID table of the AXI manager).
// Free inputs: reset, the presented source IDs, the push, the registered R and B, the retire
// command and the watched ID watch_id_i (held for the whole trace). Assumed: the trace starts in
// reset; the caller keeps the table's contract, that is, it pushes only with room_o high and
// never pushes an ID that is already in the table. A reference bit tracks whether the watched ID
// is in the table and in which direction; a reference count tracks the number of entries. The
// retire command (AXI chapter, Response timeout: retire) frees every entry; a push in its cycle
// enters after it.
//   SameIdWatched   same_id_o of a source presenting the watched ID is high exactly when the ID
//                   is in the table
//   RHitWatched     an R beat with the watched ID hits exactly when the ID is in the table as a
//                   read
//   BHitWatched     a B with the watched ID hits exactly when the ID is in the table as a write
//   RHitOneHot0, BHitOneHot0, AllocOneHot0   at most one entry hits R, at most one hits B,
//                   the allocation is one-hot0
//   IdUnique        an ID is in at most one valid entry
//   CountMatchesRef the number of valid entries equals the reference count (pushes minus final
//                   responses that hit, 0 or the push after a retire), at most NumEntries
//   RoomMatches     room_o is high exactly when an entry is free
//   CountOut        count_o (XTAB occupancy) equals the reference count
//   FullMatches     count_o equals NumEntries (XTAB full) exactly when room_o is low
//   RetireEmpties   after a retire without a push the table is empty: no entry valid, no source
//                   flagged by the same-ID check, no R or B hit
//   RetirePush      after a retire with a push exactly one entry is valid, holding the pushed
//                   ID and direction
//   WatchedEntry    (lemma for the induction) the reference bit and direction match the table
`include "idscp_fv.svh"

module idscp_fv_axim_xtab #(
    parameter int unsigned NumEntries = 8
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic [idscp_pkg::NumMemSrcs-1:0][idscp_pkg::AxiIdW-1:0] src_id_i,
    input logic                                                    push_i,
    input logic [    idscp_pkg::AxiIdW-1:0]                        push_id_i,
    input logic                                                    push_write_i,
    input logic                                                    r_valid_i,
    input logic [    idscp_pkg::AxiIdW-1:0]                        r_id_i,
    input logic                                                    r_last_i,
    input logic                                                    b_valid_i,
    input logic [    idscp_pkg::AxiIdW-1:0]                        b_id_i,
    input logic                                                    retire_i,
    input logic [    idscp_pkg::AxiIdW-1:0]                        watch_id_i
);

  localparam int unsigned NumSrcs = idscp_pkg::NumMemSrcs;
  localparam int unsigned IdW = idscp_pkg::AxiIdW;
  localparam int unsigned CntWidth = $clog2(NumEntries + 1);

  logic [ NumSrcs-1:0] same_id;
  logic                room;
  logic                r_hit;
  logic                b_hit;
  logic [CntWidth-1:0] count;

  idscp_axim_xtab #(
      .NumEntries(NumEntries)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_id_i    (src_id_i),
      .same_id_o   (same_id),
      .room_o      (room),
      .push_i      (push_i),
      .push_id_i   (push_id_i),
      .push_write_i(push_write_i),
      .r_valid_i   (r_valid_i),
      .r_id_i      (r_id_i),
      .r_last_i    (r_last_i),
      .r_hit_o     (r_hit),
      .b_valid_i   (b_valid_i),
      .b_id_i      (b_id_i),
      .b_hit_o     (b_hit),
      .retire_i    (retire_i),
      .count_o     (count)
  );

  `FV_RESET_FIRST

  logic [IdW-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_id_i;
  `FV_ASSUME(WatchStable, watch_id_i == watch_q)

  // The caller's contract: push only into a free entry, never an ID already in the table.
  logic push_dup;
  always_comb begin
    push_dup = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (u_dut.valid_q[e] && (u_dut.id_q[e] == push_id_i)) push_dup = 1'b1;
    end
  end
  `FV_ASSUME(PushRoom, !push_i || room)
  `FV_ASSUME(PushNew, !(push_i && push_dup))

  // Reference: the watched ID in the table and its direction; the number of entries.
  logic                in_q;
  logic                in_write_q;
  logic [CntWidth-1:0] ref_cnt_q;
  logic                w_r_hit;
  logic                w_b_hit;
  logic                w_clear;
  assign w_r_hit = in_q && !in_write_q && r_valid_i && (r_id_i == watch_id_i);
  assign w_b_hit = in_q && in_write_q && b_valid_i && (b_id_i == watch_id_i);
  assign w_clear = (w_r_hit && r_last_i) || w_b_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q       <= 1'b0;
      in_write_q <= 1'b0;
      ref_cnt_q  <= '0;
    end else begin
      if (push_i && (push_id_i == watch_id_i)) begin
        in_q       <= 1'b1;
        in_write_q <= push_write_i;
      end else if (retire_i || w_clear) begin
        in_q <= 1'b0;
      end
      if (retire_i) ref_cnt_q <= CntWidth'(push_i);
      else
        ref_cnt_q <= ref_cnt_q + CntWidth'(push_i) - CntWidth'(r_hit && r_last_i) -
            CntWidth'(b_hit);
    end
  end

  // The previous cycle's retire command and push (two-cycle properties).
  logic           retire_q;
  logic           retire_push_q;
  logic [IdW-1:0] retire_push_id_q;
  logic           retire_push_write_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q            <= 1'b0;
      retire_push_q       <= 1'b0;
      retire_push_id_q    <= '0;
      retire_push_write_q <= 1'b0;
    end else begin
      retire_q            <= retire_i;
      retire_push_q       <= retire_i && push_i;
      retire_push_id_q    <= push_id_i;
      retire_push_write_q <= push_write_i;
    end
  end

  // Table contents seen from the watched ID and in total.
  logic [NumEntries-1:0] w_match;
  logic [  CntWidth-1:0] valid_cnt;
  always_comb begin
    valid_cnt = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      w_match[e] = u_dut.valid_q[e] && (u_dut.id_q[e] == watch_id_i);
      valid_cnt  = valid_cnt + CntWidth'(u_dut.valid_q[e]);
    end
  end

  logic id_unique;
  always_comb begin
    id_unique = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned f = e + 1; f < NumEntries; f++) begin
        if (u_dut.valid_q[e] && u_dut.valid_q[f] && (u_dut.id_q[e] == u_dut.id_q[f])) begin
          id_unique = 1'b0;
        end
      end
    end
  end

  logic w_write;
  always_comb begin
    w_write = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (w_match[e]) w_write = u_dut.write_q[e];
    end
  end

  for (genvar s = 0; s < NumSrcs; s++) begin : g_src
    `FV_ASSERT(SameIdWatched, (src_id_i[s] != watch_id_i) || (same_id[s] == in_q))
  end
  `FV_ASSERT(RHitWatched,
             !(r_valid_i && (r_id_i == watch_id_i)) || (r_hit == (in_q && !in_write_q)))
  `FV_ASSERT(BHitWatched, !(b_valid_i && (b_id_i == watch_id_i)) || (b_hit == (in_q && in_write_q)))
  `FV_ASSERT(RHitOneHot0, (u_dut.r_hit & (u_dut.r_hit - 1'b1)) == '0)
  `FV_ASSERT(BHitOneHot0, (u_dut.b_hit & (u_dut.b_hit - 1'b1)) == '0)
  `FV_ASSERT(AllocOneHot0, (u_dut.alloc_oh & (u_dut.alloc_oh - 1'b1)) == '0)
  `FV_ASSERT(IdUnique, id_unique)
  `FV_ASSERT(CountMatchesRef, (valid_cnt == ref_cnt_q) && (ref_cnt_q <= CntWidth'(NumEntries)))
  `FV_ASSERT(RoomMatches, room == (ref_cnt_q != CntWidth'(NumEntries)))
  `FV_ASSERT(WatchedEntry, ((w_match != '0) == in_q) && (!in_q || (w_write == in_write_q)))
  `FV_ASSERT(CountOut, count == ref_cnt_q)
  `FV_ASSERT(FullMatches, (count == CntWidth'(NumEntries)) == !room)
  logic table_empty;
  assign table_empty = (u_dut.valid_q == '0) && (same_id == '0) && !r_hit && !b_hit;
  `FV_ASSERT(RetireEmpties, !(retire_q && !retire_push_q) || table_empty)

  // After a retire with a push: the pushed entry alone.
  logic push_kept;
  always_comb begin
    push_kept = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (u_dut.valid_q[e] && (u_dut.id_q[e] == retire_push_id_q) &&
          (u_dut.write_q[e] == retire_push_write_q)) begin
        push_kept = 1'b1;
      end
    end
  end
  `FV_ASSERT(RetirePush, !retire_push_q || ((valid_cnt == CntWidth'(1)) && push_kept))

endmodule
