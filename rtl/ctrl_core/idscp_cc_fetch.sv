// idscp_cc_fetch: fetch stage of the control core (IF): block requests, drop counters and the
// fetch queue (idscp_cc_fetch_queue: entries, RVC aligner, predecode, instruction buffer).
// Function: requests 64-bit blocks in program order from the ITCM (TCM port) or uncached external
// memory (memory port); other regions get no request and a faulted queue entry. A queue entry is
// allocated at the grant (PMP X check of both 4-byte granules) and filled in order: an ITCM block
// with the raw word of grant + 1 (a flop marks the cycle), pending for its corrected word when the
// raw word's syndrome is non-zero; an external block at its response. A redirect of writeback or
// execute is registered here first: in the next cycle the request for its target is presented
// from that register, the queue and the instruction buffer restart and the buffer's stale
// contents are not delivered. A taken prediction of the queue's predecode (JAL, backward branch
// at the buffer's head) restarts fetch at its target in its own cycle (flops only). Blocks of
// requests outstanding at a restart are dropped by per-port counters; a request presented and not
// yet granted keeps being presented (valid/ready) and is dropped when it returns.
// Latency: redirect to request one cycle (the register); ITCM block usable with its raw word.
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
    // Redirect of writeback or execute (registered here, applied in the next cycle) and debug
    // hold
    input logic redirect_valid_i,
    input idscp_pkg::addr_t redirect_pc_i,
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
    // Queue state and restarts of this cycle (cover properties of the core)
    output logic [idscp_cc_pkg::FetchCntW-1:0] queue_cnt_o,
    output logic queue_full_o,  // no room for another block of the region fetched
    output logic pred_valid_o,
    // Voter disagreement of this stage's registers
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_fetch: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_ahead_check, (FetchItcmAhead >= 2) && (FetchItcmAhead <= FetchQueueDepth),
                       "idscp_cc_fetch: ITCM run-ahead of 2 to FetchQueueDepth blocks")

  localparam int unsigned BlkW = AddrW - BlockOffW;  // block address bits [31:3]
  localparam logic [FetchOutW-1:0] OutMax = '1;
  localparam int unsigned NumErr = 12;
  localparam int unsigned HwW = AddrW - 1;  // halfword address bits [31:1]
  localparam logic [TcmWindowBits:0] ItcmLimit = (TcmWindowBits + 1)'(Cfg.itcm_bytes);

  logic [NumErr-1:0] err;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic released_d;
  logic released_q;
  logic [BlkW-1:0] fetch_blk_d;
  logic [BlkW-1:0] fetch_blk_q;
  logic defer_d;
  logic defer_q;
  logic [FetchOutW-1:0] out_itcm_d;
  logic [FetchOutW-1:0] out_itcm_q;
  logic [FetchOutW-1:0] drop_itcm_d;
  logic [FetchOutW-1:0] drop_itcm_q;
  logic [FetchOutW-1:0] out_imem_d;
  logic [FetchOutW-1:0] out_imem_q;
  logic [FetchOutW-1:0] drop_imem_d;
  logic [FetchOutW-1:0] drop_imem_q;
  logic itcm_due_q;  // an ITCM fetch was granted in the last cycle: its raw word is here
  logic redir_q;  // a writeback or execute redirect of the last cycle is applied now
  logic [HwW-1:0] redir_pc_q;
  logic req_wait_d;
  logic req_wait_q;  // a request was presented and not granted in the last cycle

  // The redirect of writeback and execute is registered before it reaches the fetch address, the
  // queue's counts or the instruction buffer's control: its decision (trap, halt, PMP, branch
  // compare) ends at these flops. The younger stages are flushed by the unregistered redirect.
  idscp_tmr_reg #(
      .Width(1)
  ) u_redir_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(redirect_valid_i),
      .q_o(redir_q),
      .err_o(err[9])
  );
  idscp_tmr_reg #(
      .Width(HwW)
  ) u_redir_pc_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(redirect_valid_i),
      .d_i(redirect_pc_i[AddrW-1:1]),
      .q_o(redir_pc_q),
      .err_o(err[10])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_req_wait_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(req_wait_d),
      .q_o(req_wait_q),
      .err_o(err[11])
  );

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
      .Width(1)
  ) u_defer_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(defer_d),
      .q_o(defer_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_out_itcm_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(out_itcm_d),
      .q_o(out_itcm_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_drop_itcm_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(drop_itcm_d),
      .q_o(drop_itcm_q),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_out_imem_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(out_imem_d),
      .q_o(out_imem_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width(FetchOutW)
  ) u_drop_imem_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(drop_imem_d),
      .q_o(drop_imem_q),
      .err_o(err[6])
  );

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
  logic [1:0] alloc_fault;  // {hi, lo} granules

  // Restarts: the registered redirect (redir_q, oldest) and the predecode's taken prediction
  // (pred_valid, from the instruction buffer's head; never with redir_q).
  logic pred_valid;
  addr_t pred_pc;
  logic defer;  // a presented request of the old stream is still waiting for its grant
  logic use_redir;  // the request of this cycle is for the registered redirect's target
  logic pending;  // a request is presented and not granted in this cycle

  assign defer = defer_q || (redir_q && req_wait_q);
  assign use_redir = redir_q && !defer;
  assign fetch_addr = use_redir ? {redir_pc_q[HwW-1:BlockOffW-1], {BlockOffW{1'b0}}} :
                                  {fetch_blk_q, {BlockOffW{1'b0}}};
  assign fetch_region = decode_region(fetch_addr);
  assign region_itcm = (fetch_region == REGION_ITCM) &&
                       ({1'b0, fetch_addr[TcmWindowBits-1:0]} < ItcmLimit);
  assign region_ext = (fetch_region == REGION_EXTERNAL);
  // Live requests of the old stream do not count at a redirect: all are dropped at this edge.
  assign live_itcm = (out_itcm_q != drop_itcm_q) && !use_redir;
  assign live_imem = (out_imem_q != drop_imem_q) && !use_redir;

  // A presented request that a restart overtook (defer) stays valid until granted.
  logic queue_room;
  logic all_filled;
  logic [FetchCntW-1:0] n_alloc;
  logic room;  // the queue takes another block of this region

  assign room = region_itcm ? (n_alloc < FetchCntW'(FetchItcmAhead)) : queue_room;

  assign can_alloc = released_q && (defer || (!hold_i && (room || use_redir)));
  assign itcm_req_valid_o = can_alloc && region_itcm && !live_imem && (out_itcm_q != OutMax);
  assign imem_req_valid_o = can_alloc && region_ext && !live_itcm && (out_imem_q != OutMax);
  assign grant_itcm = itcm_req_valid_o && itcm_req_ready_i;
  assign grant_imem = imem_req_valid_o && imem_req_ready_i;
  assign grant = grant_itcm || grant_imem;
  assign pending = (itcm_req_valid_o && !itcm_req_ready_i) ||
                   (imem_req_valid_o && !imem_req_ready_i);
  assign req_wait_d = pending;
  // A grant that belongs to the stream before a restart allocates nothing; it is dropped.
  assign kill_grant = defer || pred_valid;
  assign alloc_req = grant && !kill_grant;
  // Blocks outside ITCM and external memory get a faulted entry in order, without a request.
  logic phantom_ok;

  assign phantom_ok = can_alloc && !defer && !region_itcm && !region_ext &&
                      (use_redir || (!live_itcm && !live_imem && all_filled));
  assign alloc_phantom = phantom_ok && !pred_valid;
  assign alloc = alloc_req || alloc_phantom;
  // The entry's fault bits are written at a grant whatever a prediction of this cycle does (the
  // counts drop the entry then).
  logic phantom_wr;
  logic alloc_wr;

  assign phantom_wr = phantom_ok;
  assign alloc_wr   = (grant && !defer) || phantom_wr;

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

  assign alloc_fault = {pmp_deny_hi || phantom_wr, pmp_deny_lo || phantom_wr};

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
      .tmr_err_o       (err[7])
  );

  // ------------------------------------------------------------------------------------------
  // Response side: drop or fill in order. An ITCM block fills its entry with the raw word of
  // grant + 1 (the TCM answers every grant then; itcm_due_q, a flop, marks the cycle, so no
  // input valid reaches the queue control). A raw word with a non-zero syndrome, or none (an
  // error answer), leaves the entry pending: the aligner does not use it, and in the next cycle
  // (fix_q) the corrected word and the error/poison flags of grant + 2 rewrite it. An external
  // block fills at its response.
  // ------------------------------------------------------------------------------------------
  logic   drop_rsp_itcm;
  logic   drop_rsp_imem;
  logic   fill_itcm;
  logic   fill;
  logic   fill_err;
  logic   fill_pend;
  dword_t fill_data;

  assign drop_rsp_itcm = itcm_due_q && (drop_itcm_q != '0);
  assign drop_rsp_imem = imem_rsp_valid_i && (drop_imem_q != '0);
  assign fill_itcm = itcm_due_q && !drop_rsp_itcm;
  // fill_wr writes the entry whatever a restart of this cycle does (the counts drop it then);
  // fill, which the counts take, excludes the restart (a fill then is of the old stream).
  logic fill_wr;

  assign fill_wr = fill_itcm || (imem_rsp_valid_i && !drop_rsp_imem);
  assign fill = !redir_q && !pred_valid && fill_wr;
  assign fill_data = fill_itcm ? itcm_raw_rdata_i : imem_rsp_i.rdata;
  assign fill_err = !fill_itcm && (imem_rsp_i.error || imem_rsp_i.poison);
  assign fill_pend = fill_itcm && (itcm_raw_syn_i || !itcm_raw_valid_i);

  idscp_tmr_reg #(
      .Width(1)
  ) u_itcm_due_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(grant_itcm),
      .q_o(itcm_due_q),
      .err_o(err[8])
  );

  // ------------------------------------------------------------------------------------------
  // Fetch queue, aligner and instruction register
  // ------------------------------------------------------------------------------------------
  logic queue_err;
  logic [FetchCntW-1:0] n_fill;
  addr_t dec_pc;

  idscp_cc_fetch_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .released_i     (released_q),
      .boot_addr_i    (boot_addr_i),
      .flush_i        (redir_q),
      .flush_pc_i     ({redir_pc_q, 1'b0}),
      .pred_valid_o   (pred_valid),
      .pred_pc_o      (pred_pc),
      .alloc_i        (alloc),
      .alloc_wr_i     (alloc_wr),
      .alloc_phantom_i(alloc_phantom),
      .alloc_fault_i  (alloc_fault),
      .fill_i         (fill),
      .fill_wr_i      (fill_wr),
      .fill_data_i    (fill_data),
      .fill_err_i     (fill_err),
      .fill_pend_i    (fill_pend),
      .fill_raw_i     (fill_itcm),
      .itcm_rsp_i     (itcm_rsp_i),
      .queue_room_o   (queue_room),
      .all_filled_o   (all_filled),
      .n_alloc_o      (n_alloc),
      .n_fill_o       (n_fill),
      .ir_valid_o     (ir_valid_o),
      .ir_o           (ir_o),
      .ir_taken_i     (ir_taken_i),
      .dec_pc_o       (dec_pc),
      .tmr_err_o      (queue_err)
  );

  assign tmr_err_o = |err || queue_err;

  // ------------------------------------------------------------------------------------------
  // Next state of counters and addresses
  // ------------------------------------------------------------------------------------------
  logic rsp_itcm;
  logic rsp_imem;

  assign rsp_itcm = itcm_due_q;
  assign rsp_imem = imem_rsp_valid_i;

  always_comb begin
    out_itcm_d  = out_itcm_q + FetchOutW'(grant_itcm) - FetchOutW'(rsp_itcm);
    out_imem_d  = out_imem_q + FetchOutW'(grant_imem) - FetchOutW'(rsp_imem);
    drop_itcm_d = drop_itcm_q - FetchOutW'(drop_rsp_itcm) + FetchOutW'(grant_itcm && defer);
    drop_imem_d = drop_imem_q - FetchOutW'(drop_rsp_imem) + FetchOutW'(grant_imem && defer);
    if (pred_valid) begin
      // Everything in flight after this edge belongs to the old stream.
      drop_itcm_d = out_itcm_d;
      drop_imem_d = out_imem_d;
    end else if (redir_q) begin
      // Everything but a grant of the redirect's target.
      drop_itcm_d = out_itcm_d - FetchOutW'(grant_itcm && !defer);
      drop_imem_d = out_imem_d - FetchOutW'(grant_imem && !defer);
    end
  end

  always_comb begin
    released_d = released_q || fetch_enable_i;
    fetch_blk_d = fetch_addr[AddrW-1:BlockOffW] + BlkW'(alloc);
    defer_d = defer;
    if (!released_q) begin
      fetch_blk_d = boot_addr_i[AddrW-1:BlockOffW];
    end else if (redir_q && defer) begin
      // The old stream's request waits for its grant; the target is fetched after it.
      fetch_blk_d = grant ? redir_pc_q[HwW-1:BlockOffW-1] : fetch_blk_q;
      defer_d = !grant;
    end else if (pred_valid) begin
      if (pending) begin
        defer_d = 1'b1;
        fetch_blk_d = fetch_blk_q;
      end else begin
        fetch_blk_d = pred_pc[AddrW-1:BlockOffW];
        defer_d = 1'b0;
      end
    end else if (defer_q && grant) begin
      // The target of the restart waits in the queue's decode pc.
      fetch_blk_d = dec_pc[AddrW-1:BlockOffW];
      defer_d = 1'b0;
    end
  end

  // Bits not needed here: the low bits of the boot and redirect pcs (the queue takes them), the
  // routing fields of the external response, the response valid of the ITCM (its raw word's
  // cycle is known from the grant).
  logic unused_fetch;
  assign unused_fetch = ^{boot_addr_i[BlockOffW-1:0], redirect_pc_i[0], pred_pc[BlockOffW-1:0],
                          imem_rsp_i.src, imem_rsp_i.hart, imem_rsp_i.epoch, imem_rsp_i.tag,
                          imem_rsp_i.write, imem_rsp_i.last, dec_pc[BlockOffW-1:0]};

  assign released_o = released_q;
  assign next_pc_o = redir_q ? {redir_pc_q, 1'b0} : dec_pc;
  assign queue_cnt_o = n_alloc;
  assign queue_full_o = !room;
  assign pred_valid_o = pred_valid;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(ItcmReqHold, itcm_req_valid_o, itcm_req_ready_i, itcm_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(ImemReqHold, imem_req_valid_o, imem_req_ready_i, imem_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT(ItcmRspExpected, itcm_due_q |-> (out_itcm_q != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(ItcmRspAfterRaw, itcm_rsp_valid_i |-> $past(itcm_due_q), clk_i, rst_ni)
  `IDSCP_ASSERT(ImemRspExpected, imem_rsp_valid_i |-> (out_imem_q != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(OnePortValid, !(itcm_req_valid_o && imem_req_valid_o), clk_i, rst_ni)
  `IDSCP_ASSERT(DropBound, (drop_itcm_q <= out_itcm_q) && (drop_imem_q <= out_imem_q), clk_i,
                rst_ni)
  `IDSCP_ASSERT(LiveOnOnePort, !(live_itcm && live_imem), clk_i, rst_ni)
  `IDSCP_ASSERT(FillAllocated, fill |-> (n_fill < n_alloc), clk_i, rst_ni)
  // The prediction reads a buffer that a registered redirect has made stale: never both.
  `IDSCP_ASSERT(PredNotStale, pred_valid |-> !redir_q, clk_i, rst_ni)
  `IDSCP_ASSERT(DeferWaits, defer_q |-> (itcm_req_valid_o || imem_req_valid_o), clk_i, rst_ni)

endmodule
