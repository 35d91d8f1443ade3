// idscp_axim_xtab: timed-out ID table of the AXI manager.
// Holds the AXI ID and direction of every timed-out transaction whose final AXI response (R beat
// with RLAST, or B) has not arrived. An ID enters with push_i (at most one per cycle, into the
// lowest free entry; room_o from flops tells whether one is free). R and B are compared with
// every entry: a hit means the response belongs to a timed-out transaction and is dropped by the
// caller; the final response clears its entry. same_id_o flags the sources whose presented ID is
// in the table, so that an ID is not reused while its late response may still arrive.
// retire_i (the firmware's retire command, after the SoC has reset the path) frees every entry;
// a push in the same cycle enters after the retire. count_o is the number of valid entries.
// Latency: lookups are combinational from the registered R and B; a push, clear or retire takes
// effect in the next cycle.
`include "idscp_assert.svh"

module idscp_axim_xtab #(
    parameter int unsigned NumEntries = 8,
    localparam int unsigned CountW = $clog2(NumEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Same-ID check of the presented requests, one ID per source
    input  logic [idscp_pkg::NumMemSrcs-1:0][idscp_pkg::AxiIdW-1:0] src_id_i,
    output logic [idscp_pkg::NumMemSrcs-1:0]                        same_id_o,

    // Entry of a timed-out transaction (room_o from flops)
    output logic                         room_o,
    input  logic                         push_i,
    input  logic [idscp_pkg::AxiIdW-1:0] push_id_i,
    input  logic                         push_write_i,

    // Registered AXI responses: lookup and drop
    input  logic                         r_valid_i,
    input  logic [idscp_pkg::AxiIdW-1:0] r_id_i,
    input  logic                         r_last_i,
    output logic                         r_hit_o,
    input  logic                         b_valid_i,
    input  logic [idscp_pkg::AxiIdW-1:0] b_id_i,
    output logic                         b_hit_o,

    // Retire command (one-cycle pulse) and the number of valid entries (from flops)
    input  logic              retire_i = 1'b0,
    output logic [CountW-1:0] count_o
);

  import idscp_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_entries, (NumEntries >= 1) && (NumEntries <= 16), "table entries")

  typedef logic [AxiIdW-1:0] axi_id_t;

  logic    [NumEntries-1:0] valid_q;
  axi_id_t [NumEntries-1:0] id_q;
  logic    [NumEntries-1:0] write_q;

  // ---------------------------------------------------------------------------------------------
  // Lookup of the registered responses
  // ---------------------------------------------------------------------------------------------
  logic [NumEntries-1:0] r_hit;
  logic [NumEntries-1:0] b_hit;
  logic [NumEntries-1:0] clear;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      r_hit[e] = r_valid_i && valid_q[e] && !write_q[e] && (id_q[e] == r_id_i);
      b_hit[e] = b_valid_i && valid_q[e] && write_q[e] && (id_q[e] == b_id_i);
      clear[e] = (r_hit[e] && r_last_i) || b_hit[e];
    end
  end

  assign r_hit_o = (r_hit != '0);
  assign b_hit_o = (b_hit != '0);

  // ---------------------------------------------------------------------------------------------
  // Same-ID check
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    same_id_o = '0;
    for (int unsigned s = 0; s < NumMemSrcs; s++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (valid_q[e] && (id_q[e] == src_id_i[s])) begin
          same_id_o[s] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation: lowest free entry
  // ---------------------------------------------------------------------------------------------
  logic [NumEntries-1:0] alloc_oh;

  always_comb begin
    alloc_oh = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!valid_q[e] && (alloc_oh == '0)) begin
        alloc_oh[e] = 1'b1;
      end
    end
  end

  assign room_o = !(&valid_q);

  always_comb begin
    count_o = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      count_o = count_o + CountW'(valid_q[e]);
    end
  end

  // Retire acts before the push of the same cycle (the pushed ID timed out after the command).
  logic [NumEntries-1:0] keep;
  assign keep = retire_i ? '0 : (valid_q & ~clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= keep | (push_i ? alloc_oh : '0);
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (push_i && alloc_oh[e]) begin
        id_q[e] <= push_id_i;
        write_q[e] <= push_write_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_IMPLY(a_push_room, push_i, room_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_r_hit_onehot, r_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_b_hit_onehot, b_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_alloc_onehot, alloc_oh, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_valid_known, valid_q, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_retire_known, retire_i, clk_i, rst_ni)
  // After a retire only the entry pushed in the same cycle is valid.
  `IDSCP_ASSERT(a_retire_empty, retire_i |=> (valid_q == $past(push_i ? alloc_oh : '0)), clk_i,
                rst_ni)
  // An ID is in the table at most once (the same-ID check keeps a timed-out ID from reuse).
  for (genvar e = 0; e < NumEntries; e++) begin : gen_unique
    for (genvar f = e + 1; f < NumEntries; f++) begin : gen_pair
      `IDSCP_ASSERT(a_id_unique, !(valid_q[e] && valid_q[f] && (id_q[e] == id_q[f])), clk_i, rst_ni)
    end
    // A pushed ID is not in the table already.
    `IDSCP_ASSERT(a_push_new, !(push_i && valid_q[e] && (id_q[e] == push_id_i)), clk_i, rst_ni)
  end

endmodule
