// idscp_cc_fetch: fetch stage of the control core (IF): block fetch, fetch queue, RVC aligner.
// Function: requests 64-bit blocks in program order from the ITCM (TCM port) or uncached external
// memory (memory port); other regions get no request and a faulted queue entry. The 4-entry
// queue is allocated at grant (PMP X check of both 4-byte granules of the block, stored with the
// entry) and filled by the in-order responses. The aligner takes the instruction at the decode pc
// from the head block (a 32-bit instruction at offset 6 also takes the next block), expands RVC
// and loads the instruction register (IR). A redirect flushes queue and IR; responses of requests
// outstanding at the redirect are dropped by per-port counters. A redirect from decode (a
// predicted jump in the IR) flushes the queue but keeps the IR, marked as predicted. A request
// presented and not yet granted at a redirect keeps being presented (valid/ready rule) and is
// dropped when it returns. The pc of the next IR load is an output (halt with empty pipeline).
// Latency: request from flops; block usable one cycle after its response; IR one cycle later.
// Handshakes: itcm/imem valid/ready requests (payloads: idscp_cc_fetch_req), responses never
// back-pressured.
`include "idscp_assert.svh"

module idscp_cc_fetch #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Boot strap and release
    input idscp_pkg::addr_t boot_addr_i,
    input logic fetch_enable_i,
    // Redirect (applied at the next edge) and debug hold
    input logic redirect_valid_i,
    input idscp_pkg::addr_t redirect_pc_i,
    input logic redirect_keep_ir_i,  // redirect from decode: the IR (the jump) stays
    input logic hold_i,
    // Fetch protection state
    input logic priv_m_i,
    input logic [Cfg.pmp_regions-1:0][7:0] pmp_cfg_i,
    input logic [Cfg.pmp_regions-1:0][31:0] pmp_addr_i,
    // Instruction TCM port
    output logic itcm_req_valid_o,
    input logic itcm_req_ready_i,
    output idscp_pkg::tcm_req_t itcm_req_o,
    input logic itcm_rsp_valid_i,
    input idscp_pkg::tcm_rsp_t itcm_rsp_i,
    input logic itcm_raw_valid_i,
    input idscp_pkg::dword_t itcm_raw_rdata_i,
    input logic itcm_raw_syn_i,
    // Instruction memory port (uncached external)
    output logic imem_req_valid_o,
    input logic imem_req_ready_i,
    output idscp_pkg::mem_req_t imem_req_o,
    input logic imem_rsp_valid_i,
    input idscp_pkg::mem_rsp_t imem_rsp_i,
    // Instruction register to decode
    output logic ir_valid_o,
    output idscp_cc_pkg::ir_t ir_o,
    input logic ir_taken_i,  // decode consumes the IR
    // Boot release seen, and the pc the next IR load takes (for a halt with an empty pipeline)
    output logic released_o,
    output idscp_pkg::addr_t next_pc_o,
    // Voter disagreement of this stage's registers
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_fetch: illegal Cfg")

  localparam int unsigned BlkW = AddrW - BlockOffW;  // block address bits [31:3]
  localparam int unsigned HwW = AddrW - 1;  // halfword address bits [31:1]
  localparam logic [FetchOutW-1:0] OutMax = '1;
  localparam int unsigned NumErr = 17 + 3 * FetchQueueDepth;
  localparam logic [TcmWindowBits:0] ItcmLimit = (TcmWindowBits + 1)'(Cfg.itcm_bytes);

  typedef struct packed {
    logic lo;  // granule {blk, 0..3} faults
    logic hi;  // granule {blk, 4..7} faults
  } fq_fault_t;

  logic [NumErr-1:0] err;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic released_d;
  logic released_q;
  logic [BlkW-1:0] fetch_blk_d;
  logic [BlkW-1:0] fetch_blk_q;
  logic [HwW-1:0] dec_pc_d;
  logic [HwW-1:0] dec_pc_q;
  logic defer_d;
  logic defer_q;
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
  logic [FetchOutW-1:0] out_itcm_d;
  logic [FetchOutW-1:0] out_itcm_q;
  logic [FetchOutW-1:0] drop_itcm_d;
  logic [FetchOutW-1:0] drop_itcm_q;
  logic [FetchOutW-1:0] out_imem_d;
  logic [FetchOutW-1:0] out_imem_q;
  logic [FetchOutW-1:0] drop_imem_d;
  logic [FetchOutW-1:0] drop_imem_q;
  logic ir_valid_d;
  logic ir_valid_q;
  ir_t ir_d;
  ir_t ir_q;
  logic [FetchQueueDepth-1:0] fq_data_en;
  logic [FetchQueueDepth-1:0] fq_fault_en;
  dword_t [FetchQueueDepth-1:0] fq_data_d;
  dword_t [FetchQueueDepth-1:0] fq_data_q;
  fq_fault_t [FetchQueueDepth-1:0] fq_fault_d;
  fq_fault_t [FetchQueueDepth-1:0] fq_fault_q;
  logic [FetchQueueDepth-1:0] fq_pend_d;
  logic [FetchQueueDepth-1:0] fq_pend_q;
  dword_t fill_data;
  logic itcm_due_q;  // an ITCM fetch was granted in the last cycle: its raw word is here
  logic fix_d;
  logic fix_q;  // the entry filled last from a raw word waits for its corrected word

  idscp_tmr_reg #(
      .Width(1)
  ) u_released_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(released_d),
      .q_o(released_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width(BlkW)
  ) u_fetch_blk_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(fetch_blk_d),
      .q_o(fetch_blk_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(HwW)
  ) u_dec_pc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(dec_pc_d),
      .q_o(dec_pc_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_defer_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(defer_d),
      .q_o(defer_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_rd_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(rd_ptr_d),
      .q_o(rd_ptr_q),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_alloc_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(alloc_ptr_d),
      .q_o(alloc_ptr_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width(FetchPtrW)
  ) u_fill_ptr_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(fill_ptr_d),
      .q_o(fill_ptr_q),
      .err_o(err[6])
  );
  idscp_tmr_reg #(
      .Width(FetchCntW)
  ) u_n_alloc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(n_alloc_d),
      .q_o(n_alloc_q),
      .err_o(err[7])
  );
  idscp_tmr_reg #(
      .Width(FetchCntW)
  ) u_n_fill_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(n_fill_d),
      .q_o(n_fill_q),
      .err_o(err[8])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_out_itcm_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(out_itcm_d),
      .q_o(out_itcm_q),
      .err_o(err[9])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_drop_itcm_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(drop_itcm_d),
      .q_o(drop_itcm_q),
      .err_o(err[10])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_out_imem_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(out_imem_d),
      .q_o(out_imem_q),
      .err_o(err[11])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_drop_imem_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(drop_imem_d),
      .q_o(drop_imem_q),
      .err_o(err[12])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_ir_valid_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(ir_valid_d),
      .q_o(ir_valid_q),
      .err_o(err[13])
  );
  idscp_tmr_reg #(
      .Width($bits(ir_t))
  ) u_ir_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(ir_d),
      .q_o(ir_q),
      .err_o(err[14])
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
        .err_o(err[17+3*i])
    );
    idscp_tmr_reg #(
        .Width($bits(fq_fault_t))
    ) u_fq_fault_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(fq_fault_en[i]),
        .d_i(fq_fault_d[i]),
        .q_o(fq_fault_q[i]),
        .err_o(err[18+3*i])
    );
    idscp_tmr_reg #(
        .Width(1)
    ) u_fq_pend_q (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(fq_data_en[i]),
        .d_i(fq_pend_d[i]),
        .q_o(fq_pend_q[i]),
        .err_o(err[19+3*i])
    );
  end

  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // Request side: region of the next block, port selection and PMP check at allocation
  // ------------------------------------------------------------------------------------------
  addr_t fetch_addr;
  region_e fetch_region;
  logic region_itcm;
  logic region_ext;
  logic live_itcm;
  logic live_imem;
  logic can_alloc;
  logic grant_itcm;
  logic grant_imem;
  logic grant;
  logic kill_grant;
  logic alloc_req;
  logic alloc_phantom;
  logic alloc;
  logic pmp_deny_lo;
  logic pmp_deny_hi;
  fq_fault_t alloc_fault;

  assign fetch_addr = {fetch_blk_q, {BlockOffW{1'b0}}};
  assign fetch_region = decode_region(fetch_addr);
  assign region_itcm = (fetch_region == REGION_ITCM) &&
                       ({1'b0, fetch_addr[TcmWindowBits-1:0]} < ItcmLimit);
  assign region_ext = (fetch_region == REGION_EXTERNAL);
  assign live_itcm = (out_itcm_q != drop_itcm_q);
  assign live_imem = (out_imem_q != drop_imem_q);

  // A presented request that a redirect overtook (defer_q) stays valid until granted.
  logic queue_room;

  assign queue_room = (n_alloc_q < FetchCntW'(FetchQueueDepth));
  assign can_alloc = released_q && (defer_q || (!hold_i && queue_room));
  assign itcm_req_valid_o = can_alloc && region_itcm && !live_imem && (out_itcm_q != OutMax);
  assign imem_req_valid_o = can_alloc && region_ext && !live_itcm && (out_imem_q != OutMax);
  assign grant_itcm = itcm_req_valid_o && itcm_req_ready_i;
  assign grant_imem = imem_req_valid_o && imem_req_ready_i;
  assign grant = grant_itcm || grant_imem;
  // A grant that belongs to the stream before a redirect allocates nothing; it is dropped.
  assign kill_grant = defer_q || redirect_valid_i;
  assign alloc_req = grant && !kill_grant;
  // Blocks outside ITCM and external memory get a faulted entry in order, without a request.
  assign alloc_phantom = can_alloc && !defer_q && !redirect_valid_i && !region_itcm &&
                         !region_ext && !live_itcm && !live_imem && (n_alloc_q == n_fill_q);
  assign alloc = alloc_req || alloc_phantom;

  idscp_cc_pmp #(
      .Cfg(Cfg)
  ) u_pmp_lo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (pmp_cfg_i),
      .addr_i       (pmp_addr_i),
      .access_addr_i(fetch_addr),
      .priv_m_i     (priv_m_i),
      .read_i       (1'b0),
      .write_i      (1'b0),
      .exec_i       (1'b1),
      .deny_o       (pmp_deny_lo)
  );

  idscp_cc_pmp #(
      .Cfg(Cfg)
  ) u_pmp_hi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (pmp_cfg_i),
      .addr_i       (pmp_addr_i),
      .access_addr_i(fetch_addr | addr_t'(4)),
      .priv_m_i     (priv_m_i),
      .read_i       (1'b0),
      .write_i      (1'b0),
      .exec_i       (1'b1),
      .deny_o       (pmp_deny_hi)
  );

  assign alloc_fault.lo = pmp_deny_lo || alloc_phantom;
  assign alloc_fault.hi = pmp_deny_hi || alloc_phantom;

  // Request payloads; a presented external request keeps its privilege until its grant.
  idscp_cc_fetch_req #(
      .Cfg(Cfg)
  ) u_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_addr_i    (fetch_addr),
      .priv_m_i        (priv_m_i),
      .imem_req_valid_i(imem_req_valid_o),
      .imem_req_ready_i(imem_req_ready_i),
      .itcm_req_o      (itcm_req_o),
      .imem_req_o      (imem_req_o),
      .tmr_err_o       (err[15])
  );

  // ------------------------------------------------------------------------------------------
  // Response side: drop or fill in order. An ITCM block fills its entry with the raw word of
  // grant + 1 (the TCM answers every grant then; itcm_due_q, a flop, marks the cycle, so no
  // input valid reaches the queue control). A raw word with a non-zero syndrome, or none (an
  // error answer), leaves the entry pending: the aligner does not use it, and in the next cycle
  // (fix_q) the corrected word and the error/poison flags of grant + 2 rewrite it. An external
  // block fills at its response.
  // ------------------------------------------------------------------------------------------
  logic drop_rsp_itcm;
  logic drop_rsp_imem;
  logic fill_itcm;
  logic fill;
  logic fill_err;
  logic fill_pend;
  logic [FetchPtrW-1:0] fix_ptr;

  assign drop_rsp_itcm = itcm_due_q && (drop_itcm_q != '0);
  assign drop_rsp_imem = imem_rsp_valid_i && (drop_imem_q != '0);
  assign fill_itcm = itcm_due_q && !drop_rsp_itcm;
  assign fill = !redirect_valid_i && (fill_itcm || (imem_rsp_valid_i && !drop_rsp_imem));
  assign fill_data = fill_itcm ? itcm_raw_rdata_i : imem_rsp_i.rdata;
  assign fill_err = !fill_itcm && (imem_rsp_i.error || imem_rsp_i.poison);
  assign fill_pend = fill_itcm && (itcm_raw_syn_i || !itcm_raw_valid_i);
  assign fix_d = fill && fill_pend;
  assign fix_ptr = fill_ptr_q - 1'b1;

  idscp_tmr_reg #(
      .Width(2)
  ) u_raw_flags_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({grant_itcm, fix_d}),
      .q_o({itcm_due_q, fix_q}),
      .err_o(err[16])
  );


  always_comb begin
    for (int unsigned i = 0; i < FetchQueueDepth; i++) begin
      logic fix_here;
      fix_here = fix_q && !redirect_valid_i && (fix_ptr == FetchPtrW'(i));
      fq_data_en[i] = (fill && (fill_ptr_q == FetchPtrW'(i))) || fix_here;
      fq_data_d[i] = fix_here ? itcm_rsp_i.rdata : fill_data;
      fq_pend_d[i] = !fix_here && fill_pend;
      fq_fault_en[i] = (alloc && (alloc_ptr_q == FetchPtrW'(i))) || fq_data_en[i];
      fq_fault_d[i] = (alloc && (alloc_ptr_q == FetchPtrW'(i))) ? alloc_fault :
                      (fq_fault_q[i] | {2{fix_here ? (itcm_rsp_i.error || itcm_rsp_i.poison) :
                                             fill_err}});
    end
  end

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
  assign head_data = fq_data_q[rd_ptr_q];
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
  assign insn_avail = (n_fill_q != '0) && !fq_pend_q[rd_ptr_q] &&
                      (!need_next || ((n_fill_q >= FetchCntW'(2)) && !fq_pend_q[next_ptr]));
  assign ends_block = (hw_off == 2'd3) || (is32 && (hw_off == 2'd2));
  assign ir_load = insn_avail && (!ir_valid_q || ir_taken_i) && !redirect_valid_i;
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

  always_comb begin
    ir_d = ir_q;
    ir_valid_d = ir_valid_q && !ir_taken_i;
    if (ir_load) begin
      ir_valid_d = 1'b1;
      ir_d.pc = {dec_pc_q, 1'b0};
      ir_d.raw = raw;
      ir_d.insn = expanded;
      ir_d.compressed = rvc_compressed;
      ir_d.rvc_illegal = rvc_illegal && !hw0_fault;
      ir_d.fetch_fault = hw0_fault || (is32 && hw1_fault);
      ir_d.fault_hi = !hw0_fault && is32 && hw1_fault;
      ir_d.predicted = 1'b0;
    end
    if (redirect_valid_i && redirect_keep_ir_i) begin
      ir_d.predicted = 1'b1;
    end else if (redirect_valid_i) begin
      ir_valid_d = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next state of pointers, counters and addresses
  // ------------------------------------------------------------------------------------------
  logic pop;
  logic rsp_itcm;
  logic rsp_imem;

  assign pop = ir_load && ends_block;
  assign rsp_itcm = itcm_due_q;
  assign rsp_imem = imem_rsp_valid_i;

  always_comb begin
    out_itcm_d = out_itcm_q + FetchOutW'(grant_itcm) - FetchOutW'(rsp_itcm);
    out_imem_d = out_imem_q + FetchOutW'(grant_imem) - FetchOutW'(rsp_imem);
    drop_itcm_d = drop_itcm_q - FetchOutW'(drop_rsp_itcm) +
                  FetchOutW'(grant_itcm && defer_q && !redirect_valid_i);
    drop_imem_d = drop_imem_q - FetchOutW'(drop_rsp_imem) +
                  FetchOutW'(grant_imem && defer_q && !redirect_valid_i);
    if (redirect_valid_i) begin
      // Everything in flight after this edge belongs to the old stream.
      drop_itcm_d = out_itcm_d;
      drop_imem_d = out_imem_d;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q + FetchPtrW'(pop);
    alloc_ptr_d = alloc_ptr_q + FetchPtrW'(alloc);
    fill_ptr_d = fill_ptr_q + FetchPtrW'(fill || alloc_phantom);
    n_alloc_d = n_alloc_q + FetchCntW'(alloc) - FetchCntW'(pop);
    n_fill_d = n_fill_q + FetchCntW'(fill || alloc_phantom) - FetchCntW'(pop);
    if (redirect_valid_i) begin
      rd_ptr_d = '0;
      alloc_ptr_d = '0;
      fill_ptr_d = '0;
      n_alloc_d = '0;
      n_fill_d = '0;
    end
  end

  always_comb begin
    released_d = released_q || fetch_enable_i;
    fetch_blk_d = fetch_blk_q;
    dec_pc_d = dec_pc_q;
    defer_d = defer_q;
    if (!released_q) begin
      fetch_blk_d = boot_addr_i[AddrW-1:BlockOffW];
      dec_pc_d = boot_addr_i[AddrW-1:1];
    end else if (redirect_valid_i) begin
      dec_pc_d = redirect_pc_i[AddrW-1:1];
      if ((itcm_req_valid_o && !itcm_req_ready_i) || (imem_req_valid_o && !imem_req_ready_i)) begin
        defer_d = 1'b1;
      end else begin
        fetch_blk_d = redirect_pc_i[AddrW-1:BlockOffW];
        defer_d = 1'b0;
      end
    end else begin
      if (ir_load) begin
        dec_pc_d = dec_pc_q + (is32 ? HwW'(2) : HwW'(1));
      end
      if (defer_q && grant) begin
        fetch_blk_d = dec_pc_q[HwW-1:BlockOffW-1];
        defer_d = 1'b0;
      end else if (alloc) begin
        fetch_blk_d = fetch_blk_q + 1'b1;
      end
    end
  end

  // Bits not needed here: halfword alignment, response tags and routing fields, the data of the
  // second block beyond its first halfword, and its upper granule.
  logic unused_fetch;
  assign unused_fetch = ^{boot_addr_i[0], redirect_pc_i[0], itcm_rsp_i.sc_fail, itcm_rsp_i.tag,
                          imem_rsp_i.src, imem_rsp_i.hart, imem_rsp_i.epoch, imem_rsp_i.tag,
                          imem_rsp_i.write, imem_rsp_i.last, next_data[63:16], next_fault.hi};

  assign ir_valid_o = ir_valid_q;
  assign released_o = released_q;
  assign next_pc_o = {dec_pc_q, 1'b0};
  assign ir_o = ir_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(ItcmReqHold, itcm_req_valid_o, itcm_req_ready_i, itcm_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(ImemReqHold, imem_req_valid_o, imem_req_ready_i, imem_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT(ItcmRspExpected, itcm_due_q |-> (out_itcm_q != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(ItcmRspAfterRaw, itcm_rsp_valid_i |-> $past(itcm_due_q), clk_i, rst_ni)
  // A block is pending for one cycle only: its fix follows at once (or a redirect drops it).
  `IDSCP_ASSERT(FixOnResponse, fix_q |-> itcm_rsp_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(ImemRspExpected, imem_rsp_valid_i |-> (out_imem_q != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(OnePortValid, !(itcm_req_valid_o && imem_req_valid_o), clk_i, rst_ni)
  `IDSCP_ASSERT(NoFillOverflow, fill |-> (n_fill_q < n_alloc_q), clk_i, rst_ni)
  `IDSCP_ASSERT(FillBelowAlloc, n_fill_q <= n_alloc_q, clk_i, rst_ni)
  `IDSCP_ASSERT(AllocBound, n_alloc_q <= FetchCntW'(FetchQueueDepth), clk_i, rst_ni)
  `IDSCP_ASSERT(DropBound, (drop_itcm_q <= out_itcm_q) && (drop_imem_q <= out_imem_q), clk_i,
                rst_ni)
  `IDSCP_ASSERT(LiveOnOnePort, !(live_itcm && live_imem), clk_i, rst_ni)

endmodule
