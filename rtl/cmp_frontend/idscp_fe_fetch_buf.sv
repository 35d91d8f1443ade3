// idscp_fe_fetch_buf: fetch buffer and RVC aligner of one compute hart.
// Function: two 64-bit block entries in fetch order (entry 0 is the head block) and a halfword
// residue register. The aligner presents the instruction at the lowest halfword still valid in
// entry 0: a compressed one, a 32-bit one inside entry 0, or a 32-bit one straddling into
// entry 1 (presented only once entry 1 is present). When entry 0 is left with only the first
// half of a straddling 32-bit instruction (its last halfword), that halfword moves to the
// residue register and the entry is freed, so that a block of misaligned code never holds an
// entry for one halfword; a block written into an empty buffer with only that halfword goes to
// the residue directly. While the residue is valid, the head is the residue with halfword 0
// of entry 0. pop_i consumes the head; the next head is presented in the next cycle. A block
// emptied by a pop leaves the buffer in the same edge, and a block written in that cycle
// enters behind the remaining ones. flush_i empties the buffer (and the residue) and wins over a
// write. misfetch_o flags a head 32-bit instruction whose second half was cut off by a
// predicted-taken BTB entry (a BTB alias): the head is not presented and the owner refetches
// from its pc. stopped_o: an instruction after which the stream continues only by a redirect
// from W (ECALL, EBREAK, MRET, WFI, FENCE.I) has been the head; low again after flush_i.
// Predecode: every halfword carries its predecode (idscp_cmp_pkg cmp_pd_hw_t, written with the
// block, a function of the halfword alone; the residue keeps its own); head_o.pd joins those of
// the head's halfwords into the fields that issue select and the hazard check take, as the
// pipeline's decoder gives them for head_o.insn, so that no decoder is on the issue-pop loop.
// Clock gating (Cfg.clock_gating): the entries and the residue are clocked through a clock gate
// opened by cg_en_i (from flops, a superset of every write and pop) or test_en_i.
// Latency: head_o is combinational from the registers; writes and pops act at the clock edge.
`include "idscp_assert.svh"

module idscp_fe_fetch_buf
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_fe_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Clock gate of the entries and the residue: enable from flops, scan-test override
    input  logic                        cg_en_i,
    input  logic                        test_en_i,
    // Control
    input  logic                        flush_i,
    // Write (end of F2)
    input  logic                        wr_valid_i,
    input  fe_buf_entry_t               wr_entry_i,
    // Head instruction (D) and pop
    output logic                        head_valid_o,
    output fe_insn_t                    head_o,
    input  logic                        pop_i,
    // Occupancy in blocks (the residue takes no entry)
    output logic          [        1:0] count_o,
    // The head redirects at W: fetch no further until the flush
    output logic                        stopped_o,
    // Misaligned prediction at the head: refetch address and state before that block
    output logic                        misfetch_o,
    output addr_t                       misfetch_pc_o,
    output logic          [   GhrW-1:0] misfetch_ghr_o,
    output logic          [RasPtrW-1:0] misfetch_ras_ptr_o
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg),
                       "idscp_fe_fetch_buf: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_depth_check, Cfg.fetch_buf_entries == 2,
                       "idscp_fe_fetch_buf: the buffer holds exactly two blocks")

  localparam int unsigned HwW = 16;
  localparam hw_idx_t LastHw = hw_idx_t'(HwPerBlock - 1);
  localparam logic [HwPerBlock-1:0] OnlyLastHw = 4'b1000;

  // The residue: the first halfword of a 32-bit instruction whose second halfword is halfword
  // 0 of entry 0 (the next block), the block address of its own block and its predecode.
  typedef struct packed {
    logic [HwW-1:0] data;
    block_addr_t    block;
    logic           sys;
    cmp_pd_lo_t     pd;
  } residue_t;

  // Predecode of the halfwords that the decoder sees in place of faulting ones: a head whose
  // first half faults is the compressed instruction 0, a second half that faults is 0.
  localparam cmp_pd_t PdFault = cmp_pd_of_c(cmp_pd_c(16'h0000));
  localparam cmp_pd_hi_t PdHiZero = cmp_pd_hi(16'h0000, Cfg.zb_ext, Cfg.zihpm);

  logic          [           1:0] valid_q;
  logic          [           1:0] valid_d;
  fe_buf_entry_t                  entry_q      [2];
  fe_buf_entry_t                  entry_d      [2];
  logic          [           1:0] entry_we;
  logic                           res_valid_q;
  logic                           res_valid_d;
  residue_t                       res_q;
  residue_t                       res_d;
  logic                           res_we;
  logic                           stopped_q;
  logic                           stopped_d;

  // Head decode.
  hw_idx_t                        first;
  hw_idx_t                        second;
  logic          [       HwW-1:0] lo_half;
  logic          [       HwW-1:0] hi_half;
  logic                           head_is32;
  logic                           second_in_e0;
  logic                           straddle;
  logic                           end_in_e1;
  hw_idx_t                        end_hw;
  fe_pred_t                       end_pred;
  logic                           head_sys;
  fe_insn_t                       e0_head;
  fe_insn_t                       res_head;
  cmp_pd_c_t                      lo_pd_c;
  cmp_pd_lo_t                     lo_pd_lo;
  cmp_pd_hi_t                     hi_pd;

  // Next state after the pop.
  logic          [HwPerBlock-1:0] consume0;
  logic          [HwPerBlock-1:0] consume1;
  fe_buf_entry_t                  rem0;
  fe_buf_entry_t                  rem1;
  logic                           keep0;
  logic                           keep1;
  logic                           rem0_to_res;
  logic                           wr_to_res;

  // A block whose only halfword left (or written) is the first half of a 32-bit instruction
  // continuing in the next block: not cut by a taken prediction (that is a misfetch) and not
  // faulting (a faulting halfword is delivered alone).
  function automatic logic lone_first_half(logic [HwPerBlock-1:0] hw_valid, logic last_is32,
                                           logic error, logic taken);
    return (hw_valid == OnlyLastHw) && last_is32 && !error && !taken;
  endfunction

  // ------------------------------------------------------------------ head decode
  always_comb begin
    first = LastHw;
    for (int i = HwPerBlock - 1; i >= 0; i--) begin
      if (entry_q[0].hw_valid[i]) begin
        first = hw_idx_t'(i);
      end
    end
  end

  assign second = first + 1'b1;
  assign lo_half = entry_q[0].data[first*HwW+:HwW];
  assign head_is32 = entry_q[0].is32[first] && !entry_q[0].error;
  assign second_in_e0 = (first != LastHw) && entry_q[0].hw_valid[second];
  // Second half in the next block: only when entry 0 runs to its last halfword uncut.
  assign straddle = head_is32 && !second_in_e0 && !entry_q[0].pred.taken;
  assign misfetch_o   = valid_q[0] && !res_valid_q && head_is32 && !second_in_e0 &&
                        entry_q[0].pred.taken;
  assign hi_half = straddle ? entry_q[1].data[0+:HwW] : entry_q[0].data[second*HwW+:HwW];
  assign end_in_e1 = straddle;
  assign end_hw = straddle ? '0 : (head_is32 ? second : first);
  assign end_pred = end_in_e1 ? entry_q[1].pred : entry_q[0].pred;
  // Predecode of the head's halfwords, through the same selects as lo_half and hi_half.
  assign lo_pd_c = entry_q[0].pd[first].c;
  assign lo_pd_lo = entry_q[0].pd[first].lo;
  assign hi_pd = straddle ? entry_q[1].pd[0].hi : entry_q[0].pd[second].hi;

  assign head_valid_o = res_valid_q ? valid_q[0] :
                        (valid_q[0] && !misfetch_o && (!straddle || valid_q[1]));
  assign head_sys = res_valid_q ? res_q.sys : entry_q[0].sys[first];

  // Instruction fields from entry 0 (and entry 1). Prediction, history and return-stack pointer
  // come from the block that holds the instruction's last halfword (the BTB is keyed by that
  // block).
  always_comb begin
    logic pred_here;
    pred_here           = end_pred.taken && (end_pred.off == end_hw);
    e0_head             = '0;
    e0_head.pc          = {entry_q[0].block, first, 1'b0};
    e0_head.compressed  = !head_is32;
    e0_head.insn        = head_is32 ? {hi_half, lo_half} : {16'd0, lo_half};
    e0_head.pred_taken  = pred_here;
    e0_head.pred_target = pred_here ? end_pred.target : '0;
    e0_head.ghr         = end_pred.ghr;
    // After a predicted-not-taken branch in the same block the history holds its 0.
    if (end_pred.hit && !end_pred.taken && (end_hw > end_pred.off)) begin
      e0_head.ghr = {end_pred.ghr[GhrW-2:0], 1'b0};
    end
    e0_head.ras_ptr     = end_pred.ras_ptr;
    e0_head.fetch_error = entry_q[0].error || (straddle && entry_q[1].error);
    // A straddling head's first half is from entry 0, which has no error (head_is32).
    e0_head.fault_hi    = straddle && entry_q[1].error;
    if (entry_q[0].error) begin
      e0_head.insn = '0;
    end else if (straddle && entry_q[1].error) begin
      e0_head.insn = {16'd0, lo_half};
    end
    // Predecoded fields of the instruction as presented in e0_head.insn.
    e0_head.pd = cmp_pd_join(lo_pd_lo, e0_head.fault_hi ? PdHiZero : hi_pd, e0_head.insn[15:0],
                             e0_head.insn[31:16]);
    if (!head_is32) begin
      e0_head.pd = cmp_pd_of_c(lo_pd_c);
    end
    if (entry_q[0].error) begin
      e0_head.pd = PdFault;
    end
  end

  // Instruction fields of the residue with halfword 0 of entry 0, which holds its end.
  always_comb begin
    logic       pred_here;
    cmp_pd_hi_t res_hi;
    pred_here            = entry_q[0].pred.taken && (entry_q[0].pred.off == '0);
    res_head             = '0;
    res_head.pc          = {res_q.block, LastHw, 1'b0};
    res_head.compressed  = 1'b0;
    res_head.insn        = {entry_q[0].data[0+:HwW], res_q.data};
    res_head.pred_taken  = pred_here;
    res_head.pred_target = pred_here ? entry_q[0].pred.target : '0;
    res_head.ghr         = entry_q[0].pred.ghr;
    res_head.ras_ptr     = entry_q[0].pred.ras_ptr;
    res_head.fetch_error = entry_q[0].error;
    // The residue never holds a faulting halfword: a fault of entry 0 is on the second half.
    res_head.fault_hi    = entry_q[0].error;
    if (entry_q[0].error) begin
      res_head.insn = {16'd0, res_q.data};
    end
    res_hi      = entry_q[0].error ? PdHiZero : entry_q[0].pd[0].hi;
    res_head.pd = cmp_pd_join(res_q.pd, res_hi, res_head.insn[15:0], res_head.insn[31:16]);
  end

  assign head_o             = res_valid_q ? res_head : e0_head;

  assign misfetch_pc_o      = {entry_q[0].block, first, 1'b0};
  assign misfetch_ghr_o     = entry_q[0].pred.ghr;
  assign misfetch_ras_ptr_o = entry_q[0].pred.ras_ptr;

  // ------------------------------------------------------------------ pop and write
  always_comb begin
    consume0 = '0;
    consume1 = '0;
    if (pop_i && res_valid_q) begin
      consume0[0] = 1'b1;
    end else if (pop_i) begin
      consume0[first] = 1'b1;
      if (head_is32 && second_in_e0) begin
        consume0[second] = 1'b1;
      end
      if (straddle) begin
        consume1[0] = 1'b1;
      end
    end
  end

  always_comb begin
    rem0 = entry_q[0];
    rem0.hw_valid = entry_q[0].hw_valid & ~consume0;
    rem1 = entry_q[1];
    rem1.hw_valid = entry_q[1].hw_valid & ~consume1;
    // Entry 0 left with a lone first half moves it to the residue (the residue is free: a
    // valid residue is consumed with halfword 0 of entry 0, which leaves halfwords 1 to 3).
    rem0_to_res = valid_q[0] &&
        lone_first_half(rem0.hw_valid, rem0.is32[LastHw], rem0.error, rem0.pred.taken);
    keep0 = valid_q[0] && (rem0.hw_valid != '0) && !rem0_to_res;
    keep1 = valid_q[1] && (rem1.hw_valid != '0);
    // A lone first half written into a buffer left empty goes to the residue.
    wr_to_res = wr_valid_i && lone_first_half(wr_entry_i.hw_valid, wr_entry_i.is32[LastHw],
                                              wr_entry_i.error, wr_entry_i.pred.taken) && !keep0 &&
        !keep1 && !rem0_to_res && (!res_valid_q || pop_i);
  end

  // Compact the remaining blocks towards the head and append the written block.
  always_comb begin
    valid_d    = '0;
    entry_d[0] = rem0;
    entry_d[1] = rem1;
    entry_we   = 2'b11;
    if (flush_i) begin
      valid_d  = '0;
      entry_we = '0;
    end else if (keep0) begin
      valid_d[0] = 1'b1;
      valid_d[1] = keep1 || wr_valid_i;
      entry_d[1] = keep1 ? rem1 : wr_entry_i;
    end else if (keep1) begin
      valid_d[0] = 1'b1;
      valid_d[1] = wr_valid_i;
      entry_d[0] = rem1;
      entry_d[1] = wr_entry_i;
    end else begin
      valid_d[0] = wr_valid_i && !wr_to_res;
      entry_d[0] = wr_entry_i;
    end
  end

  // Residue: loaded from entry 0 or from the written block, consumed by the pop of its
  // instruction.
  always_comb begin
    res_valid_d = res_valid_q && !pop_i;
    res_d       = res_q;
    res_we      = 1'b0;
    if (rem0_to_res) begin
      res_valid_d = 1'b1;
      res_d.data  = entry_q[0].data[LastHw*HwW+:HwW];
      res_d.block = entry_q[0].block;
      res_d.sys   = entry_q[0].sys[LastHw];
      res_d.pd    = entry_q[0].pd[LastHw].lo;
      res_we      = 1'b1;
    end else if (wr_to_res) begin
      res_valid_d = 1'b1;
      res_d.data  = wr_entry_i.data[LastHw*HwW+:HwW];
      res_d.block = wr_entry_i.block;
      res_d.sys   = wr_entry_i.sys[LastHw];
      res_d.pd    = wr_entry_i.pd[LastHw].lo;
      res_we      = 1'b1;
    end
    if (flush_i) begin
      res_valid_d = 1'b0;
      res_we      = 1'b0;
    end
  end

  // Stop once an instruction that W redirects is the head (complete: its blocks are in the
  // buffer), so that no block after it is fetched. The hart issues that head (it is the oldest
  // instruction not issued, and nothing younger is needed for it), and W redirects the hart
  // after it (a trap, MRET, WFI, FENCE.I, debug entry), or an older instruction redirects it
  // first: either way a flush ends the stop.
  assign stopped_d = !flush_i && (stopped_q || (head_valid_o && head_sys));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      res_valid_q <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      res_valid_q <= res_valid_d;
      stopped_q   <= stopped_d;
    end
  end

  // Clock of the entries and the residue (datapath): gated while the caller's enable is low.
  // Their contents change only by a write or a pop (BufGateComplete); a flush acts on the valid
  // flops, which stay on clk_i, and an entry that is not valid is never read.
  logic clk_gated;

  if (Cfg.clock_gating) begin : g_cg
    logic [1:0] entry_moves;

    idscp_clock_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (cg_en_i),
        .test_en_i(test_en_i),
        .clk_o    (clk_gated)
    );

    for (genvar i = 0; i < 2; i++) begin : g_moves
      assign entry_moves[i] = valid_d[i] && entry_we[i] && (entry_d[i] != entry_q[i]);
    end

    `IDSCP_ASSERT(BufGateComplete,
                  !cg_en_i |-> (!wr_valid_i && !pop_i && !res_we && (entry_moves == '0)), clk_i,
                  rst_ni)
    `IDSCP_COVER(CovBufGateWake, !cg_en_i ##1 cg_en_i, clk_i, rst_ni)
  end else begin : g_no_cg
    logic unused_cg;
    assign unused_cg = ^{cg_en_i, test_en_i};
    assign clk_gated = clk_i;
  end

  for (genvar i = 0; i < 2; i++) begin : g_entry
    always_ff @(posedge clk_gated) begin
      if (entry_we[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (res_we) begin
      res_q <= res_d;
    end
  end

  assign count_o   = {1'b0, valid_q[0]} + {1'b0, valid_q[1]};
  assign stopped_o = stopped_q;

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(PopWhenValid, pop_i |-> head_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(NoOverflow, (wr_valid_i && !flush_i) |-> !(keep0 && keep1), clk_i, rst_ni)
  `IDSCP_ASSERT(InOrder, valid_q[1] |-> valid_q[0], clk_i, rst_ni)
  `IDSCP_ASSERT(EntryNotEmpty, valid_q[0] |-> (entry_q[0].hw_valid != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(WriteNotEmpty, wr_valid_i |-> (wr_entry_i.hw_valid != '0), clk_i, rst_ni)
  logic next_block_seq;
  // A straddling instruction continues at halfword 0 of the sequentially next block.
  assign next_block_seq = entry_q[1].hw_valid[0] && (entry_q[1].block == entry_q[0].block + 1'b1);
  `IDSCP_ASSERT(StraddleSequential, (valid_q[1] && straddle) |-> next_block_seq, clk_i, rst_ni)
  // The residue's second half is halfword 0 of the next block, the head of entry 0.
  logic res_next_seq;
  assign res_next_seq = entry_q[0].hw_valid[0] && (entry_q[0].block == res_q.block + 1'b1);
  `IDSCP_ASSERT(ResidueSequential, (res_valid_q && valid_q[0]) |-> res_next_seq, clk_i, rst_ni)
  `IDSCP_ASSERT(ResidueLoadFree, (rem0_to_res || wr_to_res) |-> (!res_valid_q || pop_i), clk_i,
                rst_ni)
  // The stored predecode is a function of the stored halfwords (written with them, moved with
  // them), and the head's fields are those of the presented instruction.
`ifndef SYNTHESIS
  logic    [1:0] a_entry_pd_ok;
  logic          a_res_pd_ok;
  cmp_pd_t       a_head_pd;
  for (genvar i = 0; i < 2; i++) begin : g_a_pd
    always_comb begin
      a_entry_pd_ok[i] = 1'b1;
      for (int unsigned k = 0; k < HwPerBlock; k++) begin
        logic [HwW-1:0] hw;
        hw = entry_q[i].data[k*HwW+:HwW];
        if (entry_q[i].pd[k] != cmp_predecode_hw(hw, Cfg.zb_ext, Cfg.zihpm, Cfg.wb_dcache)) begin
          a_entry_pd_ok[i] = 1'b0;
        end
      end
    end
  end
  assign a_res_pd_ok = (res_q.pd == cmp_pd_lo(res_q.data, Cfg.wb_dcache));
  assign a_head_pd = cmp_predecode(
      head_o.insn, head_o.compressed, Cfg.zb_ext, Cfg.zihpm, Cfg.wb_dcache
  );
`endif
  `IDSCP_ASSERT(EntryPdOfData, ((valid_q & ~a_entry_pd_ok) == '0), clk_i, rst_ni)
  `IDSCP_ASSERT(ResiduePdOfData, res_valid_q |-> a_res_pd_ok, clk_i, rst_ni)
  `IDSCP_ASSERT(HeadPdOfInsn, head_valid_o |-> (head_o.pd == a_head_pd), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(HeadValidKnown, head_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(HeadKnown, head_valid_o, !$isunknown(head_o), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(StoppedKnown, stopped_o, clk_i, rst_ni)

endmodule
