// idscp_tcm_ctrl: controller of one TCM RAM (the ITCM with two lanes, or one DTCM bank).
// Arbitrates the decoded port requests (idscp_starve_arb), drives one idscp_ram_1p of 39 bits per
// 32-bit lane, encodes and decodes the (39,32) SECDED code, and sequences read-modify-writes,
// AMOs and the init engine.
// Cycle g: grant, RAM enable/address, full-lane writes. Each writer's word (Writers) is encoded
//   before the grant, which only selects among the codewords, indices and enables.
// Cycle g+1: RAM output, decode and correction; rsp_o, rd_res_o, err_o and err_scrub_o
//   (combinational) for the port, the scrubber and the event flops; a read-modify-write lane is
//   merged, re-encoded and written.
// Cycle g+2: an AMO writes f(old, operand) from the registered old word.
// Busy: no grant in g+1 after a read-modify-write, none in g+1 and g+2 after an AMO.
// Injection: while inj_i is armed the next write (not the init engine) flips codeword bits of the
// lowest written lane; inj_done_o pulses in that write cycle.
// Init: after reset every row is written with zero data and valid check bits, one row per cycle;
// no grant until init_done_i (all RAMs initialised). Memory self-test (Cfg.mbist): a collar per
// lane; while the RAM is tested nothing is granted and the init engine waits at row 0, then
// runs again. Row remap: with remap_i.en every access of row remap_i.row uses the spare row
// (flops) instead; remap_load_i loads the spare with the zero codeword.
`include "idscp_assert.svh"

module idscp_tcm_ctrl #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned Lanes = 1,
    parameter int unsigned Depth = 1024,
    parameter bit AmoEn = 1'b0,
    parameter logic [idscp_tcm_pkg::NumReq-1:0] Writers = idscp_tcm_pkg::DtcmWriters,
    parameter idscp_pkg::addr_t ErrBase = '0,
    parameter int unsigned RowBytesLog2 = 2,
    parameter idscp_pkg::err_src_e ErrSrc = idscp_pkg::ERR_SRC_DTCM,
    parameter int unsigned MbistIdx = 0
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Decoded requests of the ports, one per arbiter requester
    input  logic                        [  idscp_tcm_pkg::NumReq-1:0] req_valid_i,
    input  idscp_tcm_pkg::tcm_dreq_t    [  idscp_tcm_pkg::NumReq-1:0] req_i,
    output logic                        [  idscp_tcm_pkg::NumReq-1:0] gnt_o,
    // Arbitration control
    input  logic                        [ idscp_tcm_pkg::StarveW-1:0] starve_limit_i,
    input  logic                                                      init_done_i,
    // Granted request (grant cycle), for the reservations
    output logic                                                      gnt_valid_o,
    output idscp_tcm_pkg::tcm_dreq_t                                  gnt_req_o,
    // Response of the request granted in the previous cycle
    output idscp_tcm_pkg::tcm_ram_rsp_t                               rsp_o,
    // Read result of the request granted in the previous cycle, for the scrubber
    output idscp_tcm_pkg::tcm_rd_res_t                                rd_res_o,
    // Pending scrubber write-back (index) and the lanes of it that this cycle's grant writes
    input  logic                                                      wb_valid_i,
    input  logic                        [    idscp_tcm_pkg::IdxW-1:0] wb_idx_i,
    output logic                        [idscp_tcm_pkg::MaxLanes-1:0] wb_hit_o,
    // SECDED events of the request granted in the previous cycle (combinational): demand
    // requests on err_o, scrubber reads on err_scrub_o
    output idscp_pkg::err_event_t                                     err_o,
    output idscp_pkg::err_event_t                                     err_scrub_o,
    // Error injection into the next write, done pulse in the write cycle
    input  idscp_pkg::inj_ctrl_t                                      inj_i,
    output logic                                                      inj_done_o,
    // This RAM's init engine is done
    output logic                                                      init_done_o,
    // Memory self-test (Cfg.mbist): broadcast request, this RAM's response
    input  idscp_pkg::mbist_req_t                                     bist_req_i,
    output idscp_pkg::mbist_rsp_t                                     bist_rsp_o,
    // Row remap (Cfg.mbist): remapped row and the load of the spare row with zero
    input  idscp_tcm_pkg::tcm_remap_t                                 remap_i,
    input  logic                                                      remap_load_i
);

  import idscp_pkg::*;
  import idscp_tcm_pkg::*;

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned ReqIdxW = $clog2(NumReq);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_lanes_check, (Lanes == 1) || (Lanes == MaxLanes), "one or two lanes")
  `IDSCP_STATIC_ASSERT(gen_depth_check, idscp_cfg_pkg::is_pow2(Depth) && (AddrBits <= IdxW),
                       "RAM depth must be a power of two within the TCM window")
  `IDSCP_STATIC_ASSERT(gen_amo_check, !AmoEn || (Lanes == 1), "AMOs only on one-lane RAMs")
  `IDSCP_STATIC_ASSERT(gen_row_check, RowBytesLog2 == $clog2(Lanes * LaneBytes),
                       "row size must match the lanes")
  `IDSCP_STATIC_ASSERT(gen_writers_check,
                       Writers[ReqScrub] && !Writers[ReqCci] && !Writers[ReqCmpi],
                       "the scrubber writes back, the fetch ports never write")
  `IDSCP_STATIC_ASSERT(gen_remap_check, !Cfg.mbist || (AddrBits <= RemapRowW),
                       "RAM rows past the remap row field")

  // Fence of the memory self-test (from the lane collars; all lanes are tested together).
  logic bist_fence;

  // ---------------------------------------------------------------------------------------------
  // Init engine
  // ---------------------------------------------------------------------------------------------
  logic init_busy_q;
  logic init_busy_d;
  logic [AddrBits-1:0] init_cnt_q;
  logic [AddrBits-1:0] init_cnt_d;

  // A self-test holds the engine at row 0; it runs again from row 0 after the test.
  always_comb begin
    init_busy_d = init_busy_q;
    init_cnt_d  = init_cnt_q;
    if (bist_fence) begin
      init_busy_d = 1'b1;
      init_cnt_d  = '0;
    end else if (init_busy_q) begin
      init_cnt_d = init_cnt_q + 1'b1;
      if (init_cnt_q == AddrBits'(Depth - 1)) begin
        init_busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_cnt_q  <= '0;
    end else begin
      init_busy_q <= init_busy_d;
      init_cnt_q  <= init_cnt_d;
    end
  end

  // A self-test clears init done in its first cycle, before the engine's busy flop follows.
  assign init_done_o = !init_busy_q && !bist_fence;

  // ---------------------------------------------------------------------------------------------
  // Arbitration and grant mux
  // ---------------------------------------------------------------------------------------------
  logic s1_valid_q;
  logic s1_scrub_q;
  tcm_dreq_t s1_q;
  logic s2_amo_q;
  logic rmw_cycle;
  logic busy;
  logic gnt_valid;
  logic [ReqIdxW-1:0] gnt_idx;
  tcm_dreq_t gnt_req;

  // Busy cycles come from flops only: the RMW write-back cycle and the two AMO cycles.
  assign rmw_cycle = s1_valid_q && (s1_q.lane_rmw[Lanes-1:0] != '0);
  assign busy = rmw_cycle || (s1_valid_q && s1_q.amo) || s2_amo_q;

  // Requester ccd (index 0) is granted from its own request and flops only (busy, init done,
  // the arbiter's starved flags), which keeps the other ports' decode off its ready path. The
  // port's ready is the grant, so every grant is consumed (advance_i = 1).
  idscp_starve_arb #(
      .N      (NumReq),
      .CntW   (StarveW),
      .CntMask(StarveMask)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid_i),
      .block_i  (busy || !init_done_i || bist_fence),
      .advance_i(1'b1),
      .limit_i  (starve_limit_i),
      .gnt_o    (gnt_o),
      .gnt_idx_o(gnt_idx)
  );

  // Granted request for the stage-1 flops and the reservations (used only with gnt_valid): an
  // AND-OR mux selected by the decoded grant index, which keeps its hundred-odd loads off the
  // one-hot grant nets that select the RAM pins below.
  always_comb begin
    gnt_req = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt_idx == ReqIdxW'(i)) begin
        gnt_req = tcm_dreq_t'(gnt_req | req_i[i]);
      end
    end
  end

  assign gnt_valid   = |gnt_o;
  assign gnt_valid_o = gnt_valid;
  assign gnt_req_o   = gnt_req;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: request granted in the previous cycle
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_scrub_q <= 1'b0;
    end else begin
      s1_valid_q <= gnt_valid;
      s1_scrub_q <= gnt_o[ReqScrub];
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      s1_q <= gnt_req;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Injection mask and the internal accesses (init engine, RMW and AMO write-backs)
  // ---------------------------------------------------------------------------------------------
  logic [CodeW-1:0] inj_mask;
  logic inj_active;
  logic amo_we;
  logic [AddrBits-1:0] amo_idx;
  logic [LaneW-1:0] amo_result;
  logic int_rmw;
  logic int_amo;
  logic int_busy;
  logic [AddrBits-1:0] int_addr;

  // Injection mask: codeword bits bit_a and, with two, bit_b; an index past the codeword flips
  // nothing. The controls come from registers, so the mask is settled long before the write.
  always_comb begin
    for (int unsigned i = 0; i < CodeW; i++) begin
      inj_mask[i] = (32'(inj_i.bit_a) == i) || (inj_i.two && (32'(inj_i.bit_b) == i));
    end
  end

  assign inj_active = inj_i.armed && !init_busy_q;

  // The internal accesses take the RAM in cycles in which the arbiter grants nothing (init not
  // done, busy), so their selects are flops ORed into the grant select. The init engine wins:
  // a self-test that starts while a write-back is due drops the write-back (the collar holds the
  // RAM port then).
  assign int_rmw = rmw_cycle && !init_busy_q;
  assign int_amo = s2_amo_q && !init_busy_q && !rmw_cycle;
  assign int_busy = init_busy_q || rmw_cycle || s2_amo_q;

  always_comb begin
    if (init_busy_q) begin
      int_addr = init_cnt_q;
    end else if (rmw_cycle) begin
      int_addr = s1_q.idx[AddrBits-1:0];
    end else begin
      int_addr = amo_idx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Requester words, encoded before the grant select
  // ---------------------------------------------------------------------------------------------
  // Each writer's lane word is encoded (and takes the injection flip) from its own request, in
  // parallel with the arbitration; the one-hot grant then only selects codewords, address and
  // enables (one AND-OR level, with the internal access from flops as one more term).
  logic [NumReq-1:0][Lanes-1:0] req_acc;
  logic [NumReq-1:0][Lanes-1:0] req_we;
  logic [NumReq-1:0][Lanes-1:0][CodeW-1:0] req_code;

  for (genvar i = 0; i < NumReq; i++) begin : gen_req
    for (genvar l = 0; l < Lanes; l++) begin : gen_req_lane
      // Only a writer's write flags reach the RAM (an assertion checks that the others have none).
      assign req_we[i][l]  = Writers[i] && req_i[i].lane_wr[l];
      assign req_acc[i][l] = req_i[i].lane_rd[l] || req_we[i][l];

      if (Writers[i]) begin : gen_enc
        logic [CodeW-1:0] code;
        logic             inj_sel;

        idscp_secded_39_32_enc u_enc (
            .data_i(req_i[i].wdata[l]),
            .code_o(code)
        );

        // The flip goes to the lowest lane that the request writes. Lane 0's word matters only
        // when lane 0 is written, so its select is the armed flag alone.
        if (l == 0) begin : gen_inj_first
          assign inj_sel = inj_active;
        end else begin : gen_inj_other
          assign inj_sel = inj_active && (req_we[i][l-1:0] == '0);
        end

        assign req_code[i][l] = inj_sel ? (code ^ inj_mask) : code;
      end else begin : gen_no_enc
        assign req_code[i][l] = '0;
      end
    end
  end

  // RAM address: one AND-OR of the granted index and the internal access's index (both lanes).
  logic [AddrBits-1:0] ram_addr;

  always_comb begin
    ram_addr = int_busy ? int_addr : '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt_o[i]) begin
        ram_addr = ram_addr | req_i[i].idx[AddrBits-1:0];
      end
    end
  end

  // Row remap (Cfg.mbist): the access is to the remapped row. Each requester's index and the
  // internal index are compared in parallel with the arbitration; the grant selects the result
  // like the address, so the compare is not behind the address select.
  logic row_hit;

  if (Cfg.mbist) begin : gen_row_hit
    logic [NumReq-1:0] req_hit;
    logic              int_hit;

    for (genvar i = 0; i < NumReq; i++) begin : gen_req_hit
      assign req_hit[i] = req_i[i].idx[AddrBits-1:0] == remap_i.row[AddrBits-1:0];
    end
    assign int_hit = int_addr == remap_i.row[AddrBits-1:0];

    always_comb begin
      row_hit = int_busy && int_hit;
      for (int unsigned i = 0; i < NumReq; i++) begin
        row_hit = row_hit || (gnt_o[i] && req_hit[i]);
      end
      row_hit = row_hit && remap_i.en;
    end

    `IDSCP_ASSERT_IMPLY(a_row_hit, int_busy || gnt_valid,
                        row_hit == (remap_i.en && (ram_addr == remap_i.row[AddrBits-1:0])), clk_i,
                        rst_ni)
  end else begin : gen_no_row_hit
    // Without the self-test there is no spare row to select.
    logic unused_row_hit;
    assign row_hit = 1'b0;
    assign unused_row_hit = row_hit;
  end

  // ---------------------------------------------------------------------------------------------
  // Lanes: RAM, internal write word and its encoder, decoder, read-modify-write merge
  // ---------------------------------------------------------------------------------------------
  logic [Lanes-1:0][LaneW-1:0] dec_word;
  logic [Lanes-1:0][SyndW-1:0] dec_syndrome;
  logic [Lanes-1:0][LaneW-1:0] raw_word;
  logic [Lanes-1:0] lane_single;
  logic [Lanes-1:0] lane_double;
  logic [Lanes-1:0] rmw_we;
  logic [Lanes-1:0] wb_we;
  logic [Lanes-1:0] lane_we;
  idscp_pkg::mbist_rsp_t [Lanes-1:0] lane_bist_rsp;
  logic [Lanes-1:0] lane_fence;

  assign inj_done_o = inj_active && (lane_we != '0);

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    logic ram_req;
    logic ram_we;
    logic int_we;
    logic [LaneW-1:0] int_word;
    logic [CodeW-1:0] int_code_raw;
    logic [CodeW-1:0] int_code;
    logic int_inj;
    logic [CodeW-1:0] ram_wdata;
    logic [CodeW-1:0] rd_code;
    logic [LaneW-1:0] merged;
    logic dec_single;
    logic dec_double;
    logic lane_read;

    // The lane was read in the grant cycle: only then is the RAM output current.
    assign lane_read = s1_valid_q && s1_q.lane_rd[l];
    assign lane_single[l] = lane_read && dec_single;
    assign lane_double[l] = lane_read && dec_double;
    assign rmw_we[l] = s1_valid_q && s1_q.lane_rmw[l] && !lane_double[l];

    // Read-modify-write merge of the corrected old word with the enabled write bytes.
    always_comb begin
      merged = dec_word[l];
      for (int unsigned b = 0; b < LaneBytes; b++) begin
        if (s1_q.be[l][b]) begin
          merged[8*b+:8] = s1_q.wdata[l][8*b+:8];
        end
      end
    end

    // Internal write of the lane: the init engine's zero word (whose codeword is zero: every
    // check bit is a parity of data bits), the merged RMW word or the AMO result, selected by
    // flops ahead of one encoder. The injection takes the lowest lane the write-back writes
    // (inj_active is 0 during init).
    assign wb_we[l] = (int_rmw && rmw_we[l]) || (int_amo && amo_we);
    assign int_we   = init_busy_q || wb_we[l];

    always_comb begin
      if (init_busy_q) begin
        int_word = '0;
      end else if (rmw_cycle) begin
        int_word = merged;
      end else begin
        int_word = amo_result;
      end
    end

    idscp_secded_39_32_enc u_enc (
        .data_i(int_word),
        .code_o(int_code_raw)
    );

    if (l == 0) begin : gen_int_inj_first
      assign int_inj = inj_active;
    end else begin : gen_int_inj_other
      assign int_inj = inj_active && (wb_we[l-1:0] == '0);
    end

    assign int_code = int_inj ? (int_code_raw ^ inj_mask) : int_code_raw;

    // RAM port: the grant selects among the requesters' precomputed enables and codewords; the
    // internal access is the term of the cycles without a grant.
    always_comb begin
      ram_req   = int_we;
      ram_we    = int_we;
      ram_wdata = int_busy ? int_code : '0;
      for (int unsigned i = 0; i < NumReq; i++) begin
        ram_req = ram_req || (gnt_o[i] && req_acc[i][l]);
        ram_we  = ram_we || (gnt_o[i] && req_we[i][l]);
        if (Writers[i] && gnt_o[i]) begin
          ram_wdata = ram_wdata | req_code[i][l];
        end
      end
    end

    assign lane_we[l] = ram_req && ram_we;

    // The init engine writes the zero codeword (no injection while init runs).
    `IDSCP_ASSERT_IMPLY(a_init_zero_code, init_busy_q, ram_wdata == '0, clk_i, rst_ni)

    // Memory self-test collar between the lane's port and its RAM.
    logic                col_re;
    logic                col_we;
    logic [AddrBits-1:0] col_addr;
    logic [AddrBits-1:0] col_waddr;
    logic [   CodeW-1:0] col_wdata;
    logic [   CodeW-1:0] ram_rdata;

    idscp_mbist_collar #(
        .Enable   (Cfg.mbist),
        .Index    (MbistIdx),
        .Width    (CodeW),
        .Depth    (Depth),
        .OnePort  (1'b1),
        .BitOffset(l * CodeW)
    ) u_collar (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .bist_req_i  (bist_req_i),
        .bist_rsp_o  (lane_bist_rsp[l]),
        .fence_o     (lane_fence[l]),
        .func_re_i   (ram_req),
        .func_raddr_i(ram_addr),
        .func_we_i   (ram_we),
        .func_waddr_i(ram_addr),
        .func_wdata_i(ram_wdata),
        .ram_re_o    (col_re),
        .ram_raddr_o (col_addr),
        .ram_we_o    (col_we),
        .ram_waddr_o (col_waddr),
        .ram_wdata_o (col_wdata),
        .ram_rdata_i (ram_rdata)
    );

    logic unused_col_waddr;
    assign unused_col_waddr = ^col_waddr;

    idscp_ram_1p #(
        .Width(CodeW),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (col_re),
        .we_i   (col_we),
        .addr_i (col_addr),
        .wdata_i(col_wdata),
        .rdata_o(ram_rdata)
    );

    // Spare row of the remap: written with every write of the remapped row (the RAM row is
    // written too, and never read), read in its place through one 2:1 multiplexer after the
    // RAM output. The hit of the last read is a flop, like the RAM's own read tracking.
    if (Cfg.mbist) begin : gen_spare
      logic             hit_q;
      logic [CodeW-1:0] spare_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hit_q <= 1'b0;
        end else if (ram_req && !ram_we) begin
          hit_q <= row_hit;
        end
      end

      // The register write's load wins over a write of the row in the same cycle.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          spare_q <= '0;
        end else if (remap_load_i) begin
          spare_q <= '0;
        end else if (ram_req && ram_we && row_hit) begin
          spare_q <= ram_wdata;
        end
      end

      assign rd_code = hit_q ? spare_q : ram_rdata;
    end else begin : gen_no_spare
      assign rd_code = ram_rdata;
    end

    // Codeword bits 0..31 are the data bits: the word as read, for the control core's raw copy.
    assign raw_word[l] = rd_code[LaneW-1:0];

    idscp_secded_39_32_dec u_dec (
        .code_i      (rd_code),
        .data_o      (dec_word[l]),
        .syndrome_o  (dec_syndrome[l]),
        .single_err_o(dec_single),
        .double_err_o(dec_double)
    );
  end

  // Self-test response of the RAM: the lowest failing lane (its collar adds the lane's bit
  // offset); both lanes compare in the same cycle.
  assign bist_fence = lane_fence[0];

  if (Lanes > 1) begin : gen_bist_rsp_lanes
    always_comb begin
      bist_rsp_o = lane_bist_rsp[0].fail ? lane_bist_rsp[0] : lane_bist_rsp[1];
      bist_rsp_o.valid = lane_bist_rsp[0].valid || lane_bist_rsp[1].valid;
    end
  end else begin : gen_bist_rsp_one
    assign bist_rsp_o = lane_bist_rsp[0];
  end

  if (!Cfg.mbist) begin : gen_no_remap
    logic unused_remap;
    assign unused_remap = ^{remap_i, remap_load_i};
  end

  // ---------------------------------------------------------------------------------------------
  // AMO write-back stage (cycle g+2)
  // ---------------------------------------------------------------------------------------------
  if (AmoEn) begin : gen_amo
    logic s2_ok_q;
    logic [AddrBits-1:0] s2_idx_q;
    amo_op_e s2_op_q;
    logic [LaneW-1:0] s2_old_q;
    logic [LaneW-1:0] s2_operand_q;
    logic amo_cycle1;

    assign amo_cycle1 = s1_valid_q && s1_q.amo;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s2_amo_q <= 1'b0;
      end else begin
        s2_amo_q <= amo_cycle1;
      end
    end

    // An uncorrectable old word is not written back.
    // Reset although only read while s2_amo_q is 1: the synthesized write-data mux shares terms of
    // the AMO adder (old + operand) with its select, so unknown power-up values here make the
    // selected write data of every later write unknown in a gate-level simulation that starts
    // with unknown flops (the logic computes x | !x on them). Silicon is not affected.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s2_ok_q <= 1'b0;
        s2_idx_q <= '0;
        s2_op_q <= AMO_SWAP;
        s2_old_q <= '0;
        s2_operand_q <= '0;
      end else if (amo_cycle1) begin
        s2_ok_q <= !lane_double[0];
        s2_idx_q <= s1_q.idx[AddrBits-1:0];
        s2_op_q <= s1_q.amo_op;
        s2_old_q <= dec_word[0];
        s2_operand_q <= s1_q.wdata[0];
      end
    end

    idscp_tcm_amo_alu #(
        .Width(LaneW)
    ) u_alu (
        .op_i     (s2_op_q),
        .old_i    (s2_old_q),
        .operand_i(s2_operand_q),
        .result_o (amo_result)
    );

    assign amo_we  = s2_amo_q && s2_ok_q;
    assign amo_idx = s2_idx_q;
  end else begin : gen_no_amo
    assign s2_amo_q = 1'b0;
    assign amo_we = 1'b0;
    assign amo_idx = '0;
    assign amo_result = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Response and error event of the request granted in the previous cycle
  // ---------------------------------------------------------------------------------------------
  logic [Lanes-1:0] write_lanes;

  // Lanes whose uncorrectable error cancels a write: RMW lanes and the AMO word.
  always_comb begin
    write_lanes = s1_q.lane_rmw[Lanes-1:0];
    write_lanes[0] = write_lanes[0] || s1_q.amo;
  end

  always_comb begin
    rsp_o = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      rsp_o.rdata[l] = s1_q.fw ? '0 : dec_word[l];
    end
    rsp_o.poison  = |(lane_double & s1_q.lane_en[Lanes-1:0]);
    rsp_o.error   = s1_q.fw || (|(lane_double & write_lanes));
    rsp_o.sc_fail = s1_q.sc && !s1_q.sc_ok;
    for (int unsigned l = 0; l < Lanes; l++) begin
      rsp_o.raw[l] = s1_q.fw ? '0 : raw_word[l];
    end
    rsp_o.syn = |((lane_single | lane_double) & s1_q.lane_en[Lanes-1:0]);
  end

  err_event_t err_ev;

  always_comb begin
    err_ev = '0;
    err_ev.valid = |(lane_single | lane_double);
    err_ev.src = ErrSrc;
    err_ev.sev = (|lane_double) ? SEV_UNCORRECTED : SEV_CORRECTED;
    err_ev.hart = s1_q.hart;
    err_ev.addr = ErrBase | (addr_t'(s1_q.idx[AddrBits-1:0]) << RowBytesLog2);
    // A two-lane row: the address names lane 1 when lane 0 is error-free.
    if ((Lanes > 1) && !(lane_single[0] || lane_double[0])) begin
      err_ev.addr[2] = 1'b1;
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (lane_single[l] || lane_double[l]) begin
        err_ev.syndrome[8*l+:SyndW] = dec_syndrome[l];
      end
    end
  end

  // Scrubber reads report on their own output; the scrubber has one read in flight at a time.
  always_comb begin
    err_o = err_ev;
    err_o.valid = err_ev.valid && !s1_scrub_q;
    err_scrub_o = err_ev;
    err_scrub_o.valid = err_ev.valid && s1_scrub_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Scrubber interface
  // ---------------------------------------------------------------------------------------------
  // Correctable lanes that the request itself does not rewrite (a read-modify-write or AMO
  // writes its own corrected word): candidates for a write-back.
  always_comb begin
    rd_res_o = '0;
    rd_res_o.scrub = s1_valid_q && s1_scrub_q;
    rd_res_o.idx = s1_q.idx;
    for (int unsigned l = 0; l < Lanes; l++) begin
      rd_res_o.fix[l]  = lane_single[l] && !write_lanes[l];
      rd_res_o.data[l] = dec_word[l];
    end
  end

  // Collision check of a pending write-back: the lanes that this cycle's grant writes at the
  // write-back's index (or, with no write-back pending, at the index of the read checked in this
  // cycle). The index compare of each requester runs in parallel with the arbitration; only the
  // one-hot grant selects the result, and the result ends in the scrubber's flops.
  logic [IdxW-1:0] wb_cmp_idx;

  assign wb_cmp_idx = wb_valid_i ? wb_idx_i : s1_q.idx;

  always_comb begin
    wb_hit_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if ((i != ReqScrub) && gnt_o[i] && (req_i[i].idx == wb_cmp_idx)) begin
        wb_hit_o = wb_hit_o | req_i[i].lane_wr | req_i[i].lane_rmw |
            {{(MaxLanes - 1) {1'b0}}, req_i[i].amo};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot0, gnt_o, clk_i, rst_ni)
  // The grant index selects the stage-1 request; the RAM pins take the one-hot grant.
  `IDSCP_ASSERT_IMPLY(a_gnt_idx, gnt_valid, gnt_o[gnt_idx], clk_i, rst_ni)
  `IDSCP_ASSERT(a_gnt_requested, (gnt_o & ~req_valid_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_gnt_busy, busy || !init_done_i, !gnt_valid, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_gnt_init, init_busy_q, !init_done_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_amo_enabled, AmoEn || !(gnt_valid && gnt_req.amo), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_lanes_used, gnt_valid,
                      (gnt_req.lane_rd | gnt_req.lane_wr | gnt_req.lane_rmw) < (1 << Lanes), clk_i,
                      rst_ni)
  `IDSCP_ASSERT_IMPLY(a_wr_rmw_exclusive, gnt_valid, (gnt_req.lane_wr & gnt_req.lane_rmw) == '0,
                      clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_idx_range, gnt_valid, 32'(gnt_req.idx) < Depth, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_gnt_known, gnt_o, clk_i, rst_ni)
  // The RAM pins take the write flags and codewords of the writers only.
  for (genvar i = 0; i < NumReq; i++) begin : gen_writer_checks
    if (!Writers[i]) begin : gen_reader
      `IDSCP_ASSERT_IMPLY(a_reader_no_write, gnt_o[i],
                          (req_i[i].lane_wr == '0) && (req_i[i].lane_rmw == '0) && !req_i[i].amo,
                          clk_i, rst_ni)
    end
  end
  // The internal accesses are the select term of cycles without a grant.
  `IDSCP_ASSERT_IMPLY(a_int_no_gnt, int_busy, !gnt_valid, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_known, {err_o.valid, err_scrub_o.valid}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_inj_done_known, inj_done_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_inj_not_init, init_busy_q, !inj_done_o, clk_i, rst_ni)
  // No request is granted while the RAM is under self-test.
  if (Cfg.mbist) begin : gen_bist_checks
    `IDSCP_ASSERT_IMPLY(a_no_gnt_bist, bist_fence, !gnt_valid, clk_i, rst_ni)
    `IDSCP_ASSERT(a_lanes_fenced, (lane_fence == '0) || (lane_fence == '1), clk_i, rst_ni)
  end else begin : gen_no_bist_checks
    logic unused_lane_fence;
    assign unused_lane_fence = ^lane_fence;
  end
  `IDSCP_ASSERT_IMPLY(
      a_scrub_no_atomic, gnt_valid && gnt_o[ReqScrub],
      !gnt_req.amo && !gnt_req.lr && !gnt_req.sc && (gnt_req.lane_rmw == '0) && !gnt_req.resv_clr,
      clk_i, rst_ni)

endmodule
