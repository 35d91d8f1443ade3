// idscp_cc_fetch_queue: fetch queue, RVC aligner, predecode and instruction buffer of the
// control core.
// Function: four 64-bit entries allocated in program order when fetch requests a block (with the
// PMP fault bits of its two granules) and filled in the same order: an ITCM block with the raw
// word of grant + 1, an external block at its response. An ITCM block whose raw word had a
// non-zero syndrome (or none) is pending: the aligner does not use it, and in the next cycle the
// corrected word and the error/poison flags of grant + 2 rewrite it. The aligner takes the
// instruction at the decode pc from the head block (a 32-bit instruction at offset 6 also takes
// the next block), expands RVC, predecodes it (JAL and backward conditional branch: predicted
// taken) and writes it into the two-entry instruction buffer while the buffer had a free entry at
// the start of the cycle (its registered count is the aligner's credit). A predicted jump at the
// buffer's head restarts fetch at its target (this module's adder) in the cycle it is there; the
// jump stays, younger entries are dropped. A registered redirect (flush_i) restarts queue and
// buffer and withholds the buffer's stale contents from decode in that cycle.
// Latency: block usable in the cycle of its raw word (bypass into the aligner when the queue is
// empty) or the next; two cycles after a pending one. Handshakes: none (allocation and fills come
// from idscp_cc_fetch, in order; decode takes the buffer's head with ir_taken_i).
`include "idscp_assert.svh"

module idscp_cc_fetch_queue #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Boot address (until the release) and redirect
    input logic released_i,
    input idscp_pkg::addr_t boot_addr_i,
    // Registered redirect of writeback or execute, and the prediction of this cycle
    input logic flush_i,
    input idscp_pkg::addr_t flush_pc_i,
    output logic pred_valid_o,
    output idscp_pkg::addr_t pred_pc_o,
    // Allocation and fill, in program order
    input logic alloc_i,
    input logic alloc_wr_i,  // the same without a prediction of this cycle (entry write)
    input logic alloc_phantom_i,  // faulted, no request
    input logic [1:0] alloc_fault_i,  // {hi, lo} granules
    input logic fill_i,
    input logic fill_wr_i,  // the same without a restart of this cycle (entry write)
    input idscp_pkg::dword_t fill_data_i,
    input logic fill_err_i,
    input logic fill_pend_i,  // raw word not usable
    input logic fill_raw_i,  // the fill is a raw ITCM word
    input idscp_pkg::tcm_rsp_t itcm_rsp_i,  // corrected word (fix)
    output logic queue_room_o,
    output logic all_filled_o,  // no fill outstanding
    output logic [idscp_cc_pkg::FetchCntW-1:0] n_alloc_o,
    output logic [idscp_cc_pkg::FetchCntW-1:0] n_fill_o,
    // Instruction register to decode
    output logic ir_valid_o,
    output idscp_cc_pkg::ir_t ir_o,
    input logic ir_taken_i,
    // pc of the next IR load
    output idscp_pkg::addr_t dec_pc_o,
    // Voter disagreement
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg),
                       "idscp_cc_fetch_queue: illegal Cfg")

  localparam int unsigned HwW = AddrW - 1;  // halfword address bits [31:1]
  localparam int unsigned NumErr = 10 + 3 * FetchQueueDepth;

  typedef struct packed {
    logic lo;  // granule {blk, 0..3} faults
    logic hi;  // granule {blk, 4..7} faults
  } fq_fault_t;

  logic [NumErr-1:0] err;

  logic [HwW-1:0] dec_pc_d;
  logic [HwW-1:0] dec_pc_q;
  logic [FetchPtrW-1:0] rd_ptr_d;
  logic [FetchPtrW-1:0] rd_ptr_q;
  logic [FetchPtrW-1:0] alloc_ptr_d;
  logic [FetchPtrW-1:0] alloc_ptr_q;
  logic [FetchPtrW-1:0] fill_ptr_d;
  logic [FetchPtrW-1:0] fill_ptr_q;
  logic [FetchCntW-1:0] n_alloc_d;
  logic [FetchCntW-1:0] n_alloc_q;
  logic [FetchCntW-1:0] n_fill_d;
  logic [FetchCntW-1:0] n_fill_q;
  // Instruction buffer (two IR entries) written by the aligner while it had a free entry at
  // the start of the cycle (ib_cnt_q), read by decode at ib_rd_q.
  localparam int unsigned IbDepth = 2;

  typedef struct packed {
    logic [1:0] cnt;   // entries held, 0..IbDepth
    logic       rd;    // entry decode reads
    logic       wr;    // entry the aligner writes
    logic       pred;  // fetch has restarted at the head's target (predicted jump)
  } ib_ctl_t;

  ib_ctl_t ib_ctl_d;
  ib_ctl_t ib_ctl_q;
  logic [IbDepth-1:0] ib_en;
  ir_t [IbDepth-1:0] ib_d;
  ir_t [IbDepth-1:0] ib_q;
  logic fix_d;
  logic fix_q;  // the entry filled last waits for its corrected word
  logic [FetchQueueDepth-1:0] fq_data_en;
  logic [FetchQueueDepth-1:0] fq_fault_en;
  dword_t [FetchQueueDepth-1:0] fq_data_d;
  dword_t [FetchQueueDepth-1:0] fq_data_q;
  fq_fault_t [FetchQueueDepth-1:0] fq_fault_d;
  fq_fault_t [FetchQueueDepth-1:0] fq_fault_q;
  logic [FetchQueueDepth-1:0] fq_pend_d;
  logic [FetchQueueDepth-1:0] fq_pend_q;

  idscp_tmr_reg #(
      .Width(HwW)
  ) u_dec_pc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(dec_pc_d),
      .q_o(dec_pc_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_rd_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(rd_ptr_d),
      .q_o(rd_ptr_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_alloc_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(alloc_ptr_d),
      .q_o(alloc_ptr_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_fill_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(fill_ptr_d),
      .q_o(fill_ptr_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(FetchCntW)
  ) u_n_alloc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(n_alloc_d),
      .q_o(n_alloc_q),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width(FetchCntW)
  ) u_n_fill_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(n_fill_d),
      .q_o(n_fill_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width($bits(ib_ctl_t))
  ) u_ib_ctl_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(ib_ctl_d),
      .q_o(ib_ctl_q),
      .err_o(err[6])
  );
  for (genvar i = 0; i < IbDepth; i++) begin : gen_ib
    idscp_tmr_reg #(
        .Width($bits(ir_t))
    ) u_ib_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(ib_en[i]),
        .d_i(ib_d[i]),
        .q_o(ib_q[i]),
        .err_o(err[7+i])
    );
  end
  idscp_tmr_reg #(
      .Width(1)
  ) u_fix_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(fix_d),
      .q_o(fix_q),
      .err_o(err[9])
  );

  for (genvar i = 0; i < FetchQueueDepth; i++) begin : gen_fq
    idscp_tmr_reg #(
        .Width(64)
    ) u_fq_data_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(fq_data_en[i]),
        .d_i(fq_data_d[i]),
        .q_o(fq_data_q[i]),
        .err_o(err[10+3*i])
    );
    idscp_tmr_reg #(
        .Width($bits(fq_fault_t))
    ) u_fq_fault_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(fq_fault_en[i]),
        .d_i(fq_fault_d[i]),
        .q_o(fq_fault_q[i]),
        .err_o(err[11+3*i])
    );
    idscp_tmr_reg #(
        .Width(1)
    ) u_fq_pend_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(fq_fault_en[i]),
        .d_i(fq_pend_d[i]),
        .q_o(fq_pend_q[i]),
        .err_o(err[12+3*i])
    );
  end

  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // Allocation, fill and the fix of a pending entry (fix_q: the entry filled last, one cycle
  // after its raw word, i.e. in the cycle of its corrected response)
  // ------------------------------------------------------------------------------------------
  logic [FetchPtrW-1:0] fix_ptr;
  logic [FetchPtrW-1:0] alloc_idx;
  logic fill_any;
  logic restart;  // the registered redirect or the prediction: the old stream is dropped
  logic pred_valid;

  // The allocation's fault bits by granule (the input is {hi, lo}).
  fq_fault_t alloc_fault;

  assign alloc_fault.lo = alloc_fault_i[0];
  assign alloc_fault.hi = alloc_fault_i[1];
  assign restart = flush_i || pred_valid;
  assign fill_any = fill_i || alloc_phantom_i;
  assign fix_d = fill_i && fill_pend_i;
  assign fix_ptr = fill_ptr_q - 1'b1;
  // At a registered redirect the target's block takes the first entry.
  assign alloc_idx = flush_i ? '0 : alloc_ptr_q;

  always_comb begin
    for (int unsigned i = 0; i < FetchQueueDepth; i++) begin
      logic fix_here;
      logic alloc_here;
      fix_here = fix_q && !restart && (fix_ptr == FetchPtrW'(i));
      alloc_here = alloc_wr_i && (alloc_idx == FetchPtrW'(i));
      fq_data_en[i] = (fill_wr_i && (fill_ptr_q == FetchPtrW'(i))) || fix_here;
      fq_data_d[i] = fix_here ? itcm_rsp_i.rdata : fill_data_i;
      fq_pend_d[i] = !alloc_here && !fix_here && fill_pend_i;
      fq_fault_en[i] = alloc_here || fq_data_en[i];
      fq_fault_d[i] = alloc_here ? alloc_fault :
                      (fq_fault_q[i] | {2{fix_here ? (itcm_rsp_i.error || itcm_rsp_i.poison) :
                                             fill_err_i}});
    end
  end

  assign queue_room_o = (n_alloc_q < FetchCntW'(FetchQueueDepth));
  assign all_filled_o = (n_alloc_q == n_fill_q);
  assign n_alloc_o = n_alloc_q;
  assign n_fill_o = n_fill_q;

  // ------------------------------------------------------------------------------------------
  // Aligner
  // ------------------------------------------------------------------------------------------
  logic [FetchPtrW-1:0] next_ptr;
  dword_t head_data;
  dword_t next_data;
  fq_fault_t head_fault;
  fq_fault_t next_fault;
  logic [1:0] hw_off;
  logic [15:0] hw0;
  logic [15:0] hw1;
  logic hw0_fault;
  logic hw1_fault;
  logic is32;
  logic need_next;
  logic insn_avail;
  logic ends_block;
  logic ir_load;
  logic [31:0] raw;
  logic [31:0] expanded;
  logic rvc_compressed;
  logic rvc_illegal;

  assign next_ptr = rd_ptr_q + 1'b1;
  // Raw bypass: with the queue empty, the raw word filling the head entry in this cycle is
  // also the aligner's input, so the IR loads in the cycle the raw word arrives; a raw word
  // with a non-zero syndrome (pending) is not bypassed: its entry waits for the corrected word.
  logic bypass;

  assign bypass = (n_fill_q == '0) && fill_wr_i && fill_raw_i && !fill_pend_i;
  assign head_data = bypass ? fill_data_i : fq_data_q[rd_ptr_q];
  assign next_data = fq_data_q[next_ptr];
  assign head_fault = fq_fault_q[rd_ptr_q];
  assign next_fault = fq_fault_q[next_ptr];
  assign hw_off = dec_pc_q[1:0];
  always_comb begin
    unique case (hw_off)
      2'd0: begin
        hw0 = head_data[15:0];
        hw1 = head_data[31:16];
      end
      2'd1: begin
        hw0 = head_data[31:16];
        hw1 = head_data[47:32];
      end
      2'd2: begin
        hw0 = head_data[47:32];
        hw1 = head_data[63:48];
      end
      default: begin
        hw0 = head_data[63:48];
        hw1 = next_data[15:0];
      end
    endcase
  end
  assign hw0_fault = hw_off[1] ? head_fault.hi : head_fault.lo;
  assign hw1_fault = (hw_off == 2'd3) ? next_fault.lo : (hw_off == 2'd1) ? head_fault.hi :
                     hw0_fault;
  // A faulted lower half is delivered alone: its length is unknown and the trap flushes.
  assign is32 = !hw0_fault && (hw0[1:0] == 2'b11);
  assign need_next = is32 && (hw_off == 2'd3);
  // A pending entry (raw word with a non-zero syndrome) is used once its corrected word is in.
  assign insn_avail = (bypass && !need_next) || ((n_fill_q != '0) && !fq_pend_q[rd_ptr_q] &&
                      (!need_next || ((n_fill_q >= FetchCntW'(2)) && !fq_pend_q[next_ptr])));
  assign ends_block = (hw_off == 2'd3) || (is32 && (hw_off == 2'd2));
  // The aligner writes the instruction buffer while it had a free entry at the start of the
  // cycle: decode's take of this cycle (the end of the writeback completion chain) reaches only
  // the buffer's control register, never the aligner, the queue or the decode pc.
  // A restart of this cycle does not gate the load: the entry written is dropped by the
  // buffer's control, and pointers, counts and the decode pc take the restart first.
  assign ir_load = insn_avail && (ib_ctl_q.cnt != 2'(IbDepth));
  assign raw = hw0_fault ? 32'b0 : is32 ? {hw1, hw0} : {16'b0, hw0};

  idscp_cc_rvc #(
      .Cfg(Cfg)
  ) u_rvc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insn_i      (raw),
      .insn_o      (expanded),
      .compressed_o(rvc_compressed),
      .illegal_o   (rvc_illegal)
  );

  // Predecode, from the instruction bits beside the RVC expansion: JAL, C.J, C.JAL and a
  // conditional branch (BEQ..BGEU, C.BEQZ, C.BNEZ) with a negative offset are predicted taken.
  // An illegal encoding that looks like one is predicted too; execute corrects it (decode
  // marks it illegal and writeback traps).
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [1:0] RvcQ1 = 2'b01;
  localparam logic [2:0] RvcJal = 3'b001;
  localparam logic [2:0] RvcJ = 3'b101;
  localparam logic [2:0] RvcBeqz = 3'b110;
  localparam logic [2:0] RvcBnez = 3'b111;

  logic pre_jal;
  logic pre_branch_back;
  logic pre_taken;

  always_comb begin
    if (is32) begin
      pre_jal = (hw0[6:0] == OpJal);
      pre_branch_back = (hw0[6:0] == OpBranch) && hw1[15];
    end else begin
      pre_jal = (hw0[1:0] == RvcQ1) && ((hw0[15:13] == RvcJal) || (hw0[15:13] == RvcJ));
      pre_branch_back = (hw0[1:0] == RvcQ1) && hw0[12] &&
                        ((hw0[15:13] == RvcBeqz) || (hw0[15:13] == RvcBnez));
    end
  end
  assign pre_taken = (pre_jal || pre_branch_back) && !hw0_fault && !(is32 && hw1_fault);

  ir_t ir_new;

  always_comb begin
    ir_new = '0;
    ir_new.pc = {dec_pc_q, 1'b0};
    ir_new.raw = raw;
    ir_new.insn = expanded;
    ir_new.compressed = rvc_compressed;
    ir_new.rvc_illegal = rvc_illegal && !hw0_fault;
    ir_new.fetch_fault = hw0_fault || (is32 && hw1_fault);
    ir_new.fault_hi = !hw0_fault && is32 && hw1_fault;
    ir_new.predicted = pre_taken;
  end

  // The prediction of the buffer's head, once per instruction (ib_ctl_q.pred afterwards): the
  // target from this module's adder (pc + the J or B immediate of the expanded form).
  ir_t   head;
  word_t pred_imm;

  assign head = ib_q[ib_ctl_q.rd];
  assign pred_valid = !flush_i && (ib_ctl_q.cnt != 2'd0) && head.predicted && !ib_ctl_q.pred;
  assign pred_imm = head.insn[2] ?
      {{12{head.insn[31]}}, head.insn[19:12], head.insn[20], head.insn[30:21], 1'b0} :
      {{20{head.insn[31]}}, head.insn[7], head.insn[30:25], head.insn[11:8], 1'b0};
  assign pred_pc_o = head.pc + pred_imm;
  assign pred_valid_o = pred_valid;

  always_comb begin
    for (int unsigned i = 0; i < IbDepth; i++) begin
      ib_en[i] = ir_load && (ib_ctl_q.wr == 1'(i));
      ib_d[i]  = ir_new;
    end
  end

  always_comb begin
    ib_ctl_d.cnt  = ib_ctl_q.cnt + 2'(ir_load) - 2'(ir_taken_i);
    ib_ctl_d.rd   = ib_ctl_q.rd ^ ir_taken_i;
    ib_ctl_d.wr   = ib_ctl_q.wr ^ ir_load;
    ib_ctl_d.pred = ib_ctl_q.pred && !ir_taken_i;
    if (flush_i) begin
      // Stale: decode took nothing (ir_valid_o is low).
      ib_ctl_d.cnt  = 2'd0;
      ib_ctl_d.wr   = ib_ctl_q.rd;
      ib_ctl_d.pred = 1'b0;
    end else if (pred_valid) begin
      // The jump stays (unless decode takes it now); a younger entry is dropped.
      ib_ctl_d.cnt  = ir_taken_i ? 2'd0 : 2'd1;
      ib_ctl_d.rd   = ib_ctl_q.rd ^ ir_taken_i;
      ib_ctl_d.wr   = ib_ctl_q.rd ^ 1'b1;
      ib_ctl_d.pred = !ir_taken_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next state of pointers, counters and the decode pc
  // ------------------------------------------------------------------------------------------
  logic pop;

  assign pop = ir_load && ends_block;

  always_comb begin
    rd_ptr_d = rd_ptr_q + FetchPtrW'(pop);
    alloc_ptr_d = alloc_ptr_q + FetchPtrW'(alloc_i);
    fill_ptr_d = fill_ptr_q + FetchPtrW'(fill_any);
    n_alloc_d = n_alloc_q + FetchCntW'(alloc_i) - FetchCntW'(pop);
    n_fill_d = n_fill_q + FetchCntW'(fill_any) - FetchCntW'(pop);
    if (restart) begin
      // The old stream's entries are dropped; an allocation of this cycle is the target's (a
      // prediction kills the grant of its cycle, so it allocates nothing).
      rd_ptr_d = '0;
      alloc_ptr_d = FetchPtrW'(alloc_i);
      fill_ptr_d = FetchPtrW'(alloc_phantom_i);
      n_alloc_d = FetchCntW'(alloc_i);
      n_fill_d = FetchCntW'(alloc_phantom_i);
    end
  end

  always_comb begin
    dec_pc_d = dec_pc_q;
    if (!released_i) begin
      dec_pc_d = boot_addr_i[AddrW-1:1];
    end else if (flush_i) begin
      dec_pc_d = flush_pc_i[AddrW-1:1];
    end else if (pred_valid) begin
      dec_pc_d = pred_pc_o[AddrW-1:1];
    end else if (ir_load) begin
      dec_pc_d = dec_pc_q + (is32 ? HwW'(2) : HwW'(1));
    end
  end

  // Bits not needed here: halfword alignment, response tag and flags, the data of the second
  // block beyond its first halfword, and its upper granule.
  logic unused_queue;
  assign unused_queue = ^{boot_addr_i[0], flush_pc_i[0], itcm_rsp_i.sc_fail, itcm_rsp_i.tag,
                          next_data[63:16], next_fault.hi};

  // The buffer's contents are stale in the cycle of a registered redirect.
  assign ir_valid_o = (ib_ctl_q.cnt != 2'd0) && !flush_i;
  assign ir_o = head;
  assign dec_pc_o = {dec_pc_q, 1'b0};

  `IDSCP_ASSERT(NoFillOverflow, fill_i |-> (n_fill_q < n_alloc_q), clk_i, rst_ni)
  `IDSCP_ASSERT(IbBound, ib_ctl_q.cnt <= 2'(IbDepth), clk_i, rst_ni)
  `IDSCP_ASSERT(IbTakeHeld, ir_taken_i |-> (ib_ctl_q.cnt != 2'd0), clk_i, rst_ni)
  `IDSCP_ASSERT(IbPointers, ib_ctl_q.wr == (ib_ctl_q.rd ^ ib_ctl_q.cnt[0]), clk_i, rst_ni)
  `IDSCP_ASSERT(FillBelowAlloc, n_fill_q <= n_alloc_q, clk_i, rst_ni)
  `IDSCP_ASSERT(AllocBound, n_alloc_q <= FetchCntW'(FetchQueueDepth), clk_i, rst_ni)
  // A pending entry is never popped: it stays filled until its fix.
  `IDSCP_ASSERT(NoPopPending, pop |-> !fq_pend_q[rd_ptr_q], clk_i, rst_ni)
  `IDSCP_ASSERT(FixFilled, fix_q |-> (n_fill_q != '0) || restart, clk_i, rst_ni)
  // Decode sees a predicted head only after fetch restarted at its target (or in that cycle).
  `IDSCP_ASSERT(PredBeforeTake, (ir_taken_i && head.predicted) |-> (ib_ctl_q.pred || pred_valid),
                clk_i, rst_ni)
  `IDSCP_ASSERT(PredTargetAligned, pred_valid |-> !pred_pc_o[0], clk_i, rst_ni)

endmodule
