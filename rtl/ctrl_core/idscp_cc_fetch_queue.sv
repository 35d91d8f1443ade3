// idscp_cc_fetch_queue: fetch queue, RVC aligner and instruction register of the control core.
// Function: four 64-bit entries allocated in program order when fetch requests a block (with
// the PMP fault bits of its two granules) and filled in the same order: an ITCM block with the
// raw word of grant + 1, an external block at its response. An ITCM block whose raw word had a
// non-zero syndrome (or none) is pending: the aligner does not use it, and in the next cycle the
// corrected word and the error/poison flags of grant + 2 rewrite it. The aligner takes the
// instruction at the decode pc from the head block (a 32-bit instruction at offset 6 also takes
// the next block), expands RVC and loads the instruction register (IR) when decode takes the
// previous one. A redirect empties queue and IR; a redirect from decode (a predicted jump in the
// IR) keeps the IR, marked as predicted.
// Latency: block usable in the cycle after its raw word (two after a pending one); IR one cycle
// later. Handshakes: none (allocation and fills come from idscp_cc_fetch, in order).
`include "idscp_assert.svh"

module idscp_cc_fetch_queue #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Boot address (until the release) and redirect
    input logic released_i,
    input idscp_pkg::addr_t boot_addr_i,
    input logic redirect_valid_i,
    input idscp_pkg::addr_t redirect_pc_i,
    input logic redirect_keep_ir_i,
    // Allocation and fill, in program order
    input logic alloc_i,
    input logic alloc_wr_i,  // the same without a redirect of this cycle (entry write)
    input logic alloc_phantom_i,  // faulted, no request
    input logic [1:0] alloc_fault_i,  // {hi, lo} granules
    input logic fill_i,
    input logic fill_wr_i,  // the same without a redirect of this cycle (entry write)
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
    logic       pred;  // decode has redirected fetch to the head's target (predicted jump)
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
  logic fill_any;

  assign fill_any = fill_i || alloc_phantom_i;
  assign fix_d = fill_i && fill_pend_i && !redirect_valid_i;
  assign fix_ptr = fill_ptr_q - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < FetchQueueDepth; i++) begin
      logic fix_here;
      logic alloc_here;
      fix_here = fix_q && !redirect_valid_i && (fix_ptr == FetchPtrW'(i));
      alloc_here = alloc_wr_i && (alloc_ptr_q == FetchPtrW'(i));
      fq_data_en[i] = (fill_wr_i && (fill_ptr_q == FetchPtrW'(i))) || fix_here;
      fq_data_d[i] = fix_here ? itcm_rsp_i.rdata : fill_data_i;
      fq_pend_d[i] = !alloc_here && !fix_here && fill_pend_i;
      fq_fault_en[i] = alloc_here || fq_data_en[i];
      fq_fault_d[i] = alloc_here ? fq_fault_t'(alloc_fault_i) :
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
  // A redirect of this cycle does not gate the load: the entry written is dropped by the
  // buffer's control, and pointers, counts and the decode pc take the redirect first, so the
  // late redirect reaches no data register.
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

  ir_t  ir_new;
  logic keep_head;  // a decode redirect keeps its jump (the head), marked predicted

  always_comb begin
    ir_new = '0;
    ir_new.pc = {dec_pc_q, 1'b0};
    ir_new.raw = raw;
    ir_new.insn = expanded;
    ir_new.compressed = rvc_compressed;
    ir_new.rvc_illegal = rvc_illegal && !hw0_fault;
    ir_new.fetch_fault = hw0_fault || (is32 && hw1_fault);
    ir_new.fault_hi = !hw0_fault && is32 && hw1_fault;
    ir_new.predicted = 1'b0;
  end

  assign keep_head = redirect_valid_i && redirect_keep_ir_i;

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
    if (keep_head) begin
      // The jump stays (unless decode takes it now); a younger entry is dropped.
      ib_ctl_d.cnt  = ir_taken_i ? 2'd0 : 2'd1;
      ib_ctl_d.rd   = ib_ctl_q.rd ^ ir_taken_i;
      ib_ctl_d.wr   = ib_ctl_q.rd ^ 1'b1;
      ib_ctl_d.pred = !ir_taken_i;
    end else if (redirect_valid_i) begin
      ib_ctl_d.cnt  = 2'd0;
      ib_ctl_d.wr   = ib_ctl_q.rd ^ ir_taken_i;
      ib_ctl_d.pred = 1'b0;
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
    if (redirect_valid_i) begin
      rd_ptr_d = '0;
      alloc_ptr_d = '0;
      fill_ptr_d = '0;
      n_alloc_d = '0;
      n_fill_d = '0;
    end
  end

  always_comb begin
    dec_pc_d = dec_pc_q;
    if (!released_i) begin
      dec_pc_d = boot_addr_i[AddrW-1:1];
    end else if (redirect_valid_i) begin
      dec_pc_d = redirect_pc_i[AddrW-1:1];
    end else if (ir_load) begin
      dec_pc_d = dec_pc_q + (is32 ? HwW'(2) : HwW'(1));
    end
  end

  // Bits not needed here: halfword alignment, response tag and flags, the data of the second
  // block beyond its first halfword, and its upper granule.
  logic unused_queue;
  assign unused_queue = ^{boot_addr_i[0], redirect_pc_i[0], itcm_rsp_i.sc_fail, itcm_rsp_i.tag,
                          next_data[63:16], next_fault.hi};

  assign ir_valid_o = (ib_ctl_q.cnt != 2'd0);
  always_comb begin
    ir_o = ib_q[ib_ctl_q.rd];
    ir_o.predicted = ib_ctl_q.pred;
  end
  assign dec_pc_o = {dec_pc_q, 1'b0};

  `IDSCP_ASSERT(NoFillOverflow, fill_i |-> (n_fill_q < n_alloc_q), clk_i, rst_ni)
  `IDSCP_ASSERT(IbBound, ib_ctl_q.cnt <= 2'(IbDepth), clk_i, rst_ni)
  `IDSCP_ASSERT(IbTakeHeld, ir_taken_i |-> (ib_ctl_q.cnt != 2'd0), clk_i, rst_ni)
  `IDSCP_ASSERT(IbPointers, ib_ctl_q.wr == (ib_ctl_q.rd ^ ib_ctl_q.cnt[0]), clk_i, rst_ni)
  `IDSCP_ASSERT(FillBelowAlloc, n_fill_q <= n_alloc_q, clk_i, rst_ni)
  `IDSCP_ASSERT(AllocBound, n_alloc_q <= FetchCntW'(FetchQueueDepth), clk_i, rst_ni)
  // A pending entry is never popped: it stays filled until its fix.
  `IDSCP_ASSERT(NoPopPending, pop |-> !fq_pend_q[rd_ptr_q], clk_i, rst_ni)
  `IDSCP_ASSERT(FixFilled, fix_q |-> (n_fill_q != '0) || redirect_valid_i, clk_i, rst_ni)

endmodule
