// idscp_fe_btb: branch target buffer of the compute front end, fully associative, flop based.
// Function: each entry is tagged by hart index and by the block address of the last halfword of
// a control-flow instruction, and holds that halfword's offset, the kind and the target. The
// lookup (F1, combinational) hits an entry of the same hart and block whose offset is at or
// after the fetch's first halfword. At most one entry exists per hart and block.
// Update (registered command from the predictor update pipeline): alloc writes the entry of the
// same hart and block, else the first invalid entry, else the round-robin victim; inval clears
// the matching entry. A lookup in the cycle of an update sees the old contents.
`include "idscp_assert.svh"

module idscp_fe_btb
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_fe_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // Lookup (F1)
    input  hart_idx_t   lk_hart_i,
    input  block_addr_t lk_block_i,
    input  hw_idx_t     lk_start_i,
    output logic        lk_hit_o,
    output hw_idx_t     lk_off_o,
    output cf_kind_e    lk_kind_o,
    output addr_t       lk_target_o,
    // Update command
    input  logic        upd_alloc_i,
    input  logic        upd_inval_i,
    input  hart_idx_t   upd_hart_i,
    input  block_addr_t upd_block_i,
    input  hw_idx_t     upd_off_i,
    input  cf_kind_e    upd_kind_i,
    input  addr_t       upd_target_i
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_fe_btb: illegal Cfg")

  localparam int unsigned Entries = Cfg.btb_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned TargetW = AddrW - 1;  // targets are halfword aligned

  logic        [Entries-1:0] valid_q;
  logic        [Entries-1:0] valid_d;
  hart_idx_t                 hart_q                                             [Entries];
  block_addr_t               block_q                                            [Entries];
  hw_idx_t                   off_q                                              [Entries];
  cf_kind_e                  kind_q                                             [Entries];
  logic        [TargetW-1:0] target_q                                           [Entries];

  logic        [Entries-1:0] lk_match;
  logic        [Entries-1:0] upd_match;
  logic        [Entries-1:0] free_first;
  logic        [Entries-1:0] wr_sel;
  logic        [   IdxW-1:0] repl_ptr_q;
  logic        [   IdxW-1:0] repl_ptr_d;
  logic                      unused_target_lsb;  // targets are halfword aligned

  assign unused_target_lsb = upd_target_i[0];

  // ------------------------------------------------------------------ lookup (CAM)
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      lk_match[e] = valid_q[e] && (hart_q[e] == lk_hart_i) && (block_q[e] == lk_block_i) &&
                    (off_q[e] >= lk_start_i);
    end
  end

  // One-hot AND-OR read of the matching entry.
  always_comb begin
    logic [TargetW-1:0] target;
    logic [        2:0] kind;
    lk_hit_o = |lk_match;
    lk_off_o = '0;
    kind     = '0;
    target   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      lk_off_o |= off_q[e] & {HwIdxW{lk_match[e]}};
      kind |= kind_q[e] & {3{lk_match[e]}};
      target |= target_q[e] & {TargetW{lk_match[e]}};
    end
    lk_kind_o   = cf_kind_e'(kind);
    lk_target_o = {target, 1'b0};
  end

  // ------------------------------------------------------------------ update
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      upd_match[e] = valid_q[e] && (hart_q[e] == upd_hart_i) && (block_q[e] == upd_block_i);
    end
  end

  // First invalid entry (fixed priority).
  always_comb begin
    free_first = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!valid_q[e] && (free_first == '0)) begin
        free_first[e] = 1'b1;
      end
    end
  end

  always_comb begin
    wr_sel     = '0;
    repl_ptr_d = repl_ptr_q;
    if (upd_alloc_i) begin
      if (upd_match != '0) begin
        wr_sel = upd_match;
      end else if (free_first != '0) begin
        wr_sel = free_first;
      end else begin
        wr_sel[repl_ptr_q] = 1'b1;
        repl_ptr_d         = repl_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    valid_d = valid_q | wr_sel;
    if (upd_inval_i) begin
      valid_d = valid_q & ~upd_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      repl_ptr_q <= '0;
    end else begin
      valid_q    <= valid_d;
      repl_ptr_q <= repl_ptr_d;
    end
  end

  // Entry contents: datapath, written only on allocation.
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (wr_sel[e]) begin
        hart_q[e]   <= upd_hart_i;
        block_q[e]  <= upd_block_i;
        off_q[e]    <= upd_off_i;
        kind_q[e]   <= upd_kind_i;
        target_q[e] <= upd_target_i[AddrW-1:1];
      end
    end
  end

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT_ONEHOT0(LookupOneHot0, lk_match, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(UpdateOneHot0, upd_match, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(WriteOneHot0, wr_sel, clk_i, rst_ni)
  `IDSCP_ASSERT(AllocOrInval, !(upd_alloc_i && upd_inval_i), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(HitKnown, lk_hit_o, clk_i, rst_ni)

endmodule
