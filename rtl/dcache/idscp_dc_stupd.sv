// idscp_dc_stupd: store update of the data cache, one store-buffer entry at a time.
// Function: takes the oldest store-buffer entry whose cacheable write was acknowledged OKAY and
// looks its line up through the cache-array port (lk_* in X, result in M). On a miss the update is
// done. On a hit the row of the hit way is held; the two SECDED words of the entry's doubleword are
// corrected, merged with the entry's bytes and re-encoded, and the row is loaded into the array's
// write stage for the same way (wr_*), which writes it in the next cycle. A double-bit error in
// either word invalidates the way instead (the line is clean). From the lookup request to the
// write, busy_o names the set so that no fill replaces the way. A single-bit error corrected by
// the merge is reported on corr_* in the merge cycle (the lower word's when both words have one);
// wr_word_o names the first word of the doubleword that the store writes (error injection).
// done_o pulses when the entry's
// update is complete (the cycle after the row write, when lookups read the new row); the entry
// then counts as acknowledged.
// Latency: lookup grant + 1 (M) + 1 (merge, write stage loaded) + 1 (row write) + 1 (done).
`include "idscp_assert.svh"

module idscp_dc_stupd #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned SbIdxW = $clog2(Cfg.sb_entries)
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Store-buffer entry waiting for its update
    input  logic                                                    sb_valid_i,
    input  logic                      [                 SbIdxW-1:0] sb_idx_i,
    input  idscp_dc_pkg::dword_addr_t                               sb_dword_i,
    input  logic                      [                        7:0] sb_be_i,
    input  idscp_pkg::dword_t                                       sb_data_i,
    output logic                                                    done_o,
    output logic                      [                 SbIdxW-1:0] done_idx_o,
    // Lookup through the array port (X) and its result (M)
    output logic                                                    lk_valid_o,
    output idscp_pkg::addr_t                                        lk_addr_o,
    input  logic                                                    lk_gnt_i,
    input  logic                                                    m_hit_i,
    input  logic                                                    m_way_i,
    input  logic                      [idscp_dc_pkg::LineCodeW-1:0] m_row_i,
    // Row write and way invalidation
    output logic                                                    wr_valid_o,
    output idscp_dc_pkg::line_addr_t                                wr_line_o,
    output logic                                                    wr_way_o,
    output logic                      [idscp_dc_pkg::LineCodeW-1:0] wr_data_o,
    input  logic                                                    wr_gnt_i,
    output logic                      [                        2:0] wr_word_o,
    output logic                                                    inv_valid_o,
    output logic                      [                        6:0] inv_syndrome_o,
    // Single-bit error corrected by the merge (one event per update, lower word first)
    output logic                                                    corr_valid_o,
    output idscp_pkg::addr_t                                        corr_addr_o,
    output logic                      [                        6:0] corr_syndrome_o,
    // Held line (fills to this set wait)
    output logic                                                    busy_o,
    output idscp_dc_pkg::line_addr_t                                busy_line_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_stupd: bad Cfg")

  typedef enum logic [2:0] {
    UP_IDLE   = 3'd0,
    UP_LOOKUP = 3'd1,  // lookup requested (X)
    UP_M      = 3'd2,  // lookup in M: hit, way and row captured
    UP_MERGE  = 3'd3,  // merged row loaded into the write stage (or way invalidated, or miss)
    UP_WRITE  = 3'd4,  // the write stage writes the row
    UP_DONE   = 3'd5   // lookups see the new row: the entry is acknowledged
  } up_state_e;

  up_state_e                   state_q;
  up_state_e                   state_d;
  logic        [   SbIdxW-1:0] idx_q;
  dword_addr_t                 dword_q;
  logic        [          7:0] be_q;
  dword_t                      data_q;
  logic                        hit_q;
  logic                        way_q;
  logic        [LineCodeW-1:0] row_q;

  // ---------------------------------------------------------------------------------------------
  // Merge: correct the two words of the doubleword, insert the store bytes, re-encode
  // ---------------------------------------------------------------------------------------------
  dword_sel_t                  dsel;
  logic        [          1:0] dbl;
  logic        [          1:0] sgl;
  logic        [          6:0] syn      [2];
  dword_t                      old_data;
  dword_t                      new_data;
  logic        [LineCodeW-1:0] merged;

  assign dsel = dword_q[1:0];

  for (genvar k = 0; k < 2; k++) begin : g_word
    logic [CodeW-1:0] code;
    logic [CodeW-1:0] enc;
    assign code = row_q[(2*dsel+k)*CodeW+:CodeW];

    idscp_secded_39_32_dec u_dec (
        .code_i      (code),
        .data_o      (old_data[32*k+:32]),
        .syndrome_o  (syn[k]),
        .single_err_o(sgl[k]),
        .double_err_o(dbl[k])
    );
    idscp_secded_39_32_enc u_enc (
        .data_i(new_data[32*k+:32]),
        .code_o(enc)
    );

    always_comb begin
      for (int unsigned b = 0; b < 4; b++) begin
        new_data[32*k+8*b+:8] = be_q[4*k+b] ? data_q[32*k+8*b+:8] : old_data[32*k+8*b+:8];
      end
    end
  end

  always_comb begin
    merged = row_q;
    merged[2*dsel*CodeW+:2*CodeW] = {g_word[1].enc, g_word[0].enc};
  end

  // ---------------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------------
  logic finish;

  assign lk_valid_o = (state_q == UP_LOOKUP);
  assign lk_addr_o = {dword_q, 3'b000};
  assign wr_valid_o = (state_q == UP_MERGE) && hit_q && (dbl == 2'b00);
  assign wr_line_o = dword_q[DwordAddrW-1:2];
  assign wr_way_o = way_q;
  assign wr_data_o = merged;
  assign inv_valid_o = (state_q == UP_MERGE) && hit_q && (dbl != 2'b00);
  assign inv_syndrome_o = dbl[0] ? syn[0] : syn[1];
  assign wr_word_o = {dsel, (be_q[3:0] == 4'h0)};
  // Corrections are reported only for a row that is written back (no double-bit error).
  assign corr_valid_o = wr_valid_o && wr_gnt_i && (sgl != 2'b00);
  assign corr_addr_o = {dword_q, !sgl[0], 2'b00};
  assign corr_syndrome_o = sgl[0] ? syn[0] : syn[1];
  // A miss or an invalidation ends in MERGE; a written row one cycle after its write.
  assign finish = ((state_q == UP_MERGE) && (!hit_q || (dbl != 2'b00))) || (state_q == UP_DONE);
  assign done_o = finish;
  assign done_idx_o = idx_q;
  assign busy_o = (state_q == UP_LOOKUP) || (state_q == UP_M) || (state_q == UP_MERGE)
                  || (state_q == UP_WRITE);
  assign busy_line_o = dword_q[DwordAddrW-1:2];

  always_comb begin
    state_d = state_q;
    case (state_q)
      UP_IDLE: begin
        if (sb_valid_i) begin
          state_d = UP_LOOKUP;
        end
      end
      UP_LOOKUP: begin
        if (lk_gnt_i) begin
          state_d = UP_M;
        end
      end
      UP_M: begin
        state_d = UP_MERGE;
      end
      UP_MERGE: begin
        if (finish) begin
          state_d = UP_IDLE;
        end else if (wr_gnt_i) begin
          state_d = UP_WRITE;
        end
      end
      UP_WRITE: begin
        state_d = UP_DONE;
      end
      default: begin
        state_d = UP_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UP_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == UP_IDLE) && sb_valid_i) begin
      idx_q   <= sb_idx_i;
      dword_q <= sb_dword_i;
      be_q    <= sb_be_i;
      data_q  <= sb_data_i;
    end
    if (state_q == UP_M) begin
      hit_q <= m_hit_i;
      way_q <= m_way_i;
      row_q <= m_row_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_gnt_when_req, lk_gnt_i |-> lk_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_wr_gnt_when_req, wr_gnt_i |-> wr_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_wr_hs, wr_valid_o, wr_gnt_i, wr_data_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
