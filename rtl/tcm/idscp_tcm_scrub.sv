// idscp_tcm_scrub: background scrubber and scrub write-back of the TCM subsystem.
// Walk: reads every ITCM row, then every word of DTCM bank 0, then of bank 1, and starts again,
// while enabled; the next read is requested interval cycles after the previous read's grant
// (at least ScrubMinSpacing). Each RAM has one write-back entry (lanes, index, corrected data)
// filled in cycle g+1 from a read granted in g: the scrubber's own reads always, demand reads
// (any port) while enabled and the entry is empty. An entry requests a full-lane write of the
// corrected data; a write of any other requester to an entry lane, granted between the read and
// the write-back, removes that lane (the other write's value stands). Requests are the lowest
// arbitration priority (requester ReqScrub) and come from flops; the write-back of a RAM has
// priority over the walk's next read of that RAM. Uncorrectable words are never written.
// Handshake: a request stays until granted (a write-back request may shrink or drop on a
// collision); one read in flight at a time. count_o counts the words (lanes) written back.
`include "idscp_assert.svh"

module idscp_tcm_scrub #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Settings (TCMCFG_SCRUB) and init done
    input logic enable_i,
    input logic [idscp_tcm_pkg::ScrubIntervalW-1:0] interval_i,
    input logic init_done_i,
    // Status: words written back, next word address of the walk
    output logic [idscp_tcm_pkg::ScrubCountW-1:0] count_o,
    output idscp_pkg::addr_t pos_o,
    // Requests to the RAM controllers (ITCM, DTCM bank 0, DTCM bank 1) and their grants
    output logic [idscp_tcm_pkg::NumRams-1:0] req_valid_o,
    output idscp_tcm_pkg::tcm_dreq_t [idscp_tcm_pkg::NumRams-1:0] req_o,
    input logic [idscp_tcm_pkg::NumRams-1:0] gnt_i,
    // Read results (cycle after the grant) and collision checks of the RAM controllers
    input idscp_tcm_pkg::tcm_rd_res_t [idscp_tcm_pkg::NumRams-1:0] rd_res_i,
    output logic [idscp_tcm_pkg::NumRams-1:0] wb_valid_o,
    output logic [idscp_tcm_pkg::NumRams-1:0][idscp_tcm_pkg::IdxW-1:0] wb_idx_o,
    input logic [idscp_tcm_pkg::NumRams-1:0][idscp_tcm_pkg::MaxLanes-1:0] wb_hit_i
);

  import idscp_pkg::*;
  import idscp_tcm_pkg::*;

  localparam int unsigned ItcmRows = Cfg.itcm_bytes / (MaxLanes * LaneBytes);
  localparam int unsigned BankWords = Cfg.dtcm_bytes / (2 * LaneBytes);
  localparam addr_t Dtcm1Base = DtcmBase | addr_t'(Cfg.dtcm_bytes / 2);
  localparam int unsigned IncW = 3;  // up to NumRams * MaxLanes words written back per cycle

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_idx_check, (ItcmRows <= (1 << IdxW)) && (BankWords <= (1 << IdxW)),
                       "RAM index width")
  `IDSCP_STATIC_ASSERT(gen_inc_check, NumRams * MaxLanes < (1 << IncW), "increment width")
  `IDSCP_STATIC_ASSERT(gen_spacing_check, ScrubMinSpacing == 2, "walk timer built for spacing 2")

  // Last index and lane mask of each RAM.
  function automatic logic [IdxW-1:0] last_idx(tcm_tgt_e ram);
    return (ram == TGT_ITCM) ? IdxW'(ItcmRows - 1) : IdxW'(BankWords - 1);
  endfunction

  function automatic logic [MaxLanes-1:0] ram_lanes(tcm_tgt_e ram);
    return (ram == TGT_ITCM) ? 2'b11 : 2'b01;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write-back entries, one per RAM
  // ---------------------------------------------------------------------------------------------
  logic [NumRams-1:0][MaxLanes-1:0] ent_lanes_q;
  logic [NumRams-1:0][MaxLanes-1:0] ent_lanes_d;
  logic [NumRams-1:0][IdxW-1:0] ent_idx_q;
  logic [NumRams-1:0][MaxLanes-1:0][LaneW-1:0] ent_data_q;
  logic [NumRams-1:0] ent_valid;
  logic [NumRams-1:0] ent_fill;
  logic [NumRams-1:0][MaxLanes-1:0] fill_lanes;
  logic [NumRams-1:0] wb_done;
  logic [NumRams-1:0] walk_gnt;
  logic walk_req;
  tcm_tgt_e pos_ram_q;
  logic [IdxW-1:0] pos_idx_q;

  for (genvar r = 0; r < NumRams; r++) begin : gen_ent_state
    assign ent_valid[r] = ent_lanes_q[r] != '0;
    // The scrubber requester of a RAM is the write-back while the entry is valid, else the read.
    assign wb_done[r]   = gnt_i[r] && ent_valid[r];
    assign walk_gnt[r]  = gnt_i[r] && !ent_valid[r];
  end

  // Fill in cycle g+1: the scrubber's read always finds its entry empty (the walk reads a RAM
  // only while its entry is empty, and a demand result is not taken in the walk read's grant
  // cycle). Lanes written by this cycle's grant at the read's index are not taken.
  always_comb begin
    for (int unsigned r = 0; r < NumRams; r++) begin
      fill_lanes[r] = rd_res_i[r].fix & ~wb_hit_i[r];
      ent_fill[r] = !ent_valid[r] && (fill_lanes[r] != '0) &&
          (rd_res_i[r].scrub || (enable_i && !walk_gnt[r]));
    end
  end

  // Lanes: set by a fill, cleared by the write-back grant, reduced by colliding writes.
  always_comb begin
    for (int unsigned r = 0; r < NumRams; r++) begin
      if (!ent_valid[r]) begin
        ent_lanes_d[r] = ent_fill[r] ? fill_lanes[r] : '0;
      end else if (wb_done[r]) begin
        ent_lanes_d[r] = '0;
      end else begin
        ent_lanes_d[r] = ent_lanes_q[r] & ~wb_hit_i[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_lanes_q <= '0;
    end else begin
      ent_lanes_q <= ent_lanes_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumRams; r++) begin
      if (ent_fill[r]) begin
        ent_idx_q[r]  <= rd_res_i[r].idx;
        ent_data_q[r] <= rd_res_i[r].data;
      end
    end
  end

  assign wb_valid_o = ent_valid;
  assign wb_idx_o   = ent_idx_q;

  // ---------------------------------------------------------------------------------------------
  // Walk: timer, state and position
  // ---------------------------------------------------------------------------------------------
  scrub_state_e state_q;
  scrub_state_e state_d;
  logic [ScrubIntervalW-1:0] timer_q;
  logic [ScrubIntervalW-1:0] timer_d;
  tcm_tgt_e pos_ram_d;
  logic [IdxW-1:0] pos_idx_d;
  logic read_gnt;

  assign read_gnt = walk_req && walk_gnt[pos_ram_q];

  // The timer is loaded at a read grant so that the next request comes interval cycles later:
  // the grant cycle and the request cycle after the timer reaches 0 count as the minimum of 2.
  always_comb begin
    state_d = state_q;
    timer_d = (timer_q != '0) ? timer_q - 1'b1 : '0;
    unique case (state_q)
      SCRUB_WAIT: begin
        if (enable_i && init_done_i && (timer_q == '0)) begin
          state_d = SCRUB_READ;
        end
      end
      SCRUB_READ: begin
        if (read_gnt) begin
          state_d = SCRUB_WAIT;
          timer_d = (interval_i > ScrubIntervalW'(ScrubMinSpacing)) ?
              interval_i - ScrubIntervalW'(ScrubMinSpacing) : '0;
        end
      end
      default: state_d = SCRUB_WAIT;
    endcase
  end

  // Position: advanced at the read grant, ITCM -> DTCM bank 0 -> DTCM bank 1 -> ITCM.
  always_comb begin
    pos_ram_d = pos_ram_q;
    pos_idx_d = pos_idx_q;
    if (read_gnt) begin
      if (pos_idx_q == last_idx(pos_ram_q)) begin
        pos_idx_d = '0;
        unique case (pos_ram_q)
          TGT_ITCM:  pos_ram_d = TGT_DTCM0;
          TGT_DTCM0: pos_ram_d = TGT_DTCM1;
          default:   pos_ram_d = TGT_ITCM;
        endcase
      end else begin
        pos_idx_d = pos_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SCRUB_WAIT;
      timer_q   <= '0;
      pos_ram_q <= TGT_ITCM;
      pos_idx_q <= '0;
    end else begin
      state_q   <= state_d;
      timer_q   <= timer_d;
      pos_ram_q <= pos_ram_d;
      pos_idx_q <= pos_idx_d;
    end
  end

  assign walk_req = state_q == SCRUB_READ;

  // ---------------------------------------------------------------------------------------------
  // Requests (from flops)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned r = 0; r < NumRams; r++) begin
      req_o[r] = '0;
      req_o[r].hart = CtrlHartId;
      if (ent_valid[r]) begin
        req_o[r].idx = ent_idx_q[r];
        req_o[r].lane_wr = ent_lanes_q[r];
        req_o[r].lane_en = ent_lanes_q[r];
        req_o[r].be = '1;
        req_o[r].wdata = ent_data_q[r];
      end else begin
        req_o[r].idx = pos_idx_q;
        req_o[r].lane_rd = ram_lanes(tcm_tgt_e'(r));
      end
      req_valid_o[r] = ent_valid[r] || (walk_req && (pos_ram_q == tcm_tgt_e'(r)));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status: words written back (saturating) and the next word address of the walk
  // ---------------------------------------------------------------------------------------------
  logic [ScrubCountW-1:0] count_q;
  logic [ScrubCountW-1:0] count_d;
  logic [IncW-1:0] count_inc;

  always_comb begin
    count_inc = '0;
    for (int unsigned r = 0; r < NumRams; r++) begin
      if (wb_done[r]) begin
        for (int unsigned l = 0; l < MaxLanes; l++) begin
          count_inc = count_inc + IncW'(ent_lanes_q[r][l]);
        end
      end
    end
  end

  always_comb begin
    logic [ScrubCountW:0] sum;
    sum = {1'b0, count_q} + (ScrubCountW + 1)'(count_inc);
    count_d = sum[ScrubCountW] ? '1 : sum[ScrubCountW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  always_comb begin
    unique case (pos_ram_q)
      TGT_ITCM:  pos_o = ItcmBase | (addr_t'(pos_idx_q) << 3);
      TGT_DTCM0: pos_o = DtcmBase | (addr_t'(pos_idx_q) << 2);
      default:   pos_o = Dtcm1Base | (addr_t'(pos_idx_q) << 2);
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_walk_gnt_onehot0, walk_gnt, clk_i, rst_ni)
  `IDSCP_ASSERT(a_gnt_requested, (gnt_i & ~req_valid_o) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(a_pos_ram, pos_ram_q != TGT_ERR, clk_i, rst_ni)
  `IDSCP_ASSERT(a_pos_range, pos_idx_q <= last_idx(pos_ram_q), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_read_held, walk_req && !read_gnt, ##1 walk_req, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_req_valid_known, req_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_lanes_known, ent_lanes_q, clk_i, rst_ni)
  for (genvar r = 0; r < NumRams; r++) begin : gen_ent_assert
    `IDSCP_ASSERT_IMPLY(a_scrub_read_fills, rd_res_i[r].scrub && (rd_res_i[r].fix != '0),
                        !ent_valid[r], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_lanes_shrink, ent_valid[r],
                        ##1 ((ent_lanes_q[r] & ~$past(ent_lanes_q[r])) == '0) || $past(wb_done[r]),
                        clk_i, rst_ni)
    `IDSCP_ASSERT(a_lanes_legal, (ent_lanes_q[r] & ~ram_lanes(tcm_tgt_e'(r))) == '0, clk_i, rst_ni)
  end

endmodule
