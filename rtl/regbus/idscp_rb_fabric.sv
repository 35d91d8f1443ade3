// idscp_rb_fabric: register bus fabric of the shared and the private register segment.
// Six requesters (control core shared and private ports, compute LSU, AXI subordinate write and
// read, debug system bus) reach eleven 4 KB register blocks. Each request is decoded by
// addr[31:12]; holes and denied accesses (private segment from cc/cmp, shared segment from ccp,
// private writes from ext/dbg) are answered with error by the fabric in the next cycle, without a
// block access. Per block a round-robin arbiter loads a request register that drives the block
// (valid and payload stable until ready); each block has one request outstanding and each
// requester one request in the fabric, so responses are in order per requester.
// Latency: request accepted at t, block request at t+1, block response at t+2 (earliest),
// requester response at t+3 from a register. Denied request: response at t+1.
// Handshakes: valid/ready on requests, valid-only responses (never back-pressured).
`include "idscp_assert.svh"

module idscp_rb_fabric #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,

    // Control core, shared-segment data port
    input  logic               cc_req_valid_i,
    output logic               cc_req_ready_o,
    input  idscp_pkg::rb_req_t cc_req_i,
    output logic               cc_rsp_valid_o,
    output idscp_pkg::rb_rsp_t cc_rsp_o,
    // Control core, private-segment data port
    input  logic               ccp_req_valid_i,
    output logic               ccp_req_ready_o,
    input  idscp_pkg::rb_req_t ccp_req_i,
    output logic               ccp_rsp_valid_o,
    output idscp_pkg::rb_rsp_t ccp_rsp_o,
    // Compute load-store unit (shared segment only)
    input  logic               cmp_req_valid_i,
    output logic               cmp_req_ready_o,
    input  idscp_pkg::rb_req_t cmp_req_i,
    output logic               cmp_rsp_valid_o,
    output idscp_pkg::rb_rsp_t cmp_rsp_o,
    // AXI subordinate, write channel
    input  logic               extw_req_valid_i,
    output logic               extw_req_ready_o,
    input  idscp_pkg::rb_req_t extw_req_i,
    output logic               extw_rsp_valid_o,
    output idscp_pkg::rb_rsp_t extw_rsp_o,
    // AXI subordinate, read channel
    input  logic               extr_req_valid_i,
    output logic               extr_req_ready_o,
    input  idscp_pkg::rb_req_t extr_req_i,
    output logic               extr_rsp_valid_o,
    output idscp_pkg::rb_rsp_t extr_rsp_o,
    // Debug system bus
    input  logic               dbg_req_valid_i,
    output logic               dbg_req_ready_o,
    input  idscp_pkg::rb_req_t dbg_req_i,
    output logic               dbg_rsp_valid_o,
    output idscp_pkg::rb_rsp_t dbg_rsp_o,

    // Shared segment: interrupt controller
    output logic               intc_req_valid_o,
    input  logic               intc_req_ready_i,
    output idscp_pkg::rb_req_t intc_req_o,
    input  logic               intc_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t intc_rsp_i,
    // Shared segment: timer
    output logic               timer_req_valid_o,
    input  logic               timer_req_ready_i,
    output idscp_pkg::rb_req_t timer_req_o,
    input  logic               timer_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t timer_rsp_i,
    // Shared segment: error management unit
    output logic               emu_req_valid_o,
    input  logic               emu_req_ready_i,
    output idscp_pkg::rb_req_t emu_req_o,
    input  logic               emu_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t emu_rsp_i,
    // Shared segment: cache and TCM status
    output logic               status_req_valid_o,
    input  logic               status_req_ready_i,
    output idscp_pkg::rb_req_t status_req_o,
    input  logic               status_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t status_rsp_i,
    // Shared segment: heartbeat
    output logic               heartbeat_req_valid_o,
    input  logic               heartbeat_req_ready_i,
    output idscp_pkg::rb_req_t heartbeat_req_o,
    input  logic               heartbeat_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t heartbeat_rsp_i,
    // Private segment: run controller
    output logic               runctl_req_valid_o,
    input  logic               runctl_req_ready_i,
    output idscp_pkg::rb_req_t runctl_req_o,
    input  logic               runctl_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t runctl_rsp_i,
    // Private segment: watchdog
    output logic               wdt_req_valid_o,
    input  logic               wdt_req_ready_i,
    output idscp_pkg::rb_req_t wdt_req_o,
    input  logic               wdt_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t wdt_rsp_i,
    // Private segment: context transfer queue
    output logic               ctq_req_valid_o,
    input  logic               ctq_req_ready_i,
    output idscp_pkg::rb_req_t ctq_req_o,
    input  logic               ctq_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t ctq_rsp_i,
    // Private segment: TCM configuration
    output logic               tcmcfg_req_valid_o,
    input  logic               tcmcfg_req_ready_i,
    output idscp_pkg::rb_req_t tcmcfg_req_o,
    input  logic               tcmcfg_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t tcmcfg_rsp_i,
    // Private segment: segment table
    output logic               segment_req_valid_o,
    input  logic               segment_req_ready_i,
    output idscp_pkg::rb_req_t segment_req_o,
    input  logic               segment_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t segment_rsp_i,
    // Private segment: error injection
    output logic               inject_req_valid_o,
    input  logic               inject_req_ready_i,
    output idscp_pkg::rb_req_t inject_req_o,
    input  logic               inject_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t inject_rsp_i
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  // Requester indices.
  localparam int unsigned ReqCc = 0;
  localparam int unsigned ReqCcp = 1;
  localparam int unsigned ReqCmp = 2;
  localparam int unsigned ReqExtw = 3;
  localparam int unsigned ReqExtr = 4;
  localparam int unsigned ReqDbg = 5;
  localparam int unsigned NumReqs = 6;
  localparam int unsigned ReqIdxW = $clog2(NumReqs);

  // Block indices: shared segment blocks first, then the private segment.
  localparam int unsigned NumSharedBlks = 5;
  localparam int unsigned NumBlks = 11;
  localparam int unsigned BlkPageW = AddrW - RegBlockBits;
  typedef logic [BlkPageW-1:0] blk_page_t;

  localparam addr_t [NumBlks-1:0] BlkBase = {
    InjectBase,
    SegmentBase,
    TcmCfgBase,
    CtqBase,
    WdtBase,
    RunctlBase,
    HeartbeatBase,
    StatusBase,
    EmuBase,
    TimerBase,
    IntcBase
  };

  // Access rights of a requester port on a block.
  function automatic logic blk_allowed(int unsigned req_idx, int unsigned blk_idx, logic write);
    logic shared;
    logic allowed;
    shared = (blk_idx < NumSharedBlks);
    case (req_idx)
      ReqCc, ReqCmp: allowed = shared;
      ReqCcp:        allowed = !shared;
      default:       allowed = shared || !write;  // ext write/read, debug: private read only
    endcase
    return allowed;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port packing
  // ---------------------------------------------------------------------------------------------
  logic    [NumReqs-1:0] req_valid;
  logic    [NumReqs-1:0] req_ready;
  rb_req_t [NumReqs-1:0] req;
  logic    [NumReqs-1:0] rsp_valid_q;
  rb_rsp_t [NumReqs-1:0] rsp_q;

  logic    [NumBlks-1:0] blk_req_valid_q;
  logic    [NumBlks-1:0] blk_req_ready;
  rb_req_t [NumBlks-1:0] blk_req_q;
  logic    [NumBlks-1:0] blk_rsp_valid;
  rb_rsp_t [NumBlks-1:0] blk_rsp;

  assign req_valid = {
    dbg_req_valid_i,
    extr_req_valid_i,
    extw_req_valid_i,
    cmp_req_valid_i,
    ccp_req_valid_i,
    cc_req_valid_i
  };
  assign req = {dbg_req_i, extr_req_i, extw_req_i, cmp_req_i, ccp_req_i, cc_req_i};

  assign cc_req_ready_o = req_ready[ReqCc];
  assign ccp_req_ready_o = req_ready[ReqCcp];
  assign cmp_req_ready_o = req_ready[ReqCmp];
  assign extw_req_ready_o = req_ready[ReqExtw];
  assign extr_req_ready_o = req_ready[ReqExtr];
  assign dbg_req_ready_o = req_ready[ReqDbg];

  assign cc_rsp_valid_o = rsp_valid_q[ReqCc];
  assign ccp_rsp_valid_o = rsp_valid_q[ReqCcp];
  assign cmp_rsp_valid_o = rsp_valid_q[ReqCmp];
  assign extw_rsp_valid_o = rsp_valid_q[ReqExtw];
  assign extr_rsp_valid_o = rsp_valid_q[ReqExtr];
  assign dbg_rsp_valid_o = rsp_valid_q[ReqDbg];
  assign cc_rsp_o = rsp_q[ReqCc];
  assign ccp_rsp_o = rsp_q[ReqCcp];
  assign cmp_rsp_o = rsp_q[ReqCmp];
  assign extw_rsp_o = rsp_q[ReqExtw];
  assign extr_rsp_o = rsp_q[ReqExtr];
  assign dbg_rsp_o = rsp_q[ReqDbg];

  assign blk_req_ready = {
    inject_req_ready_i,
    segment_req_ready_i,
    tcmcfg_req_ready_i,
    ctq_req_ready_i,
    wdt_req_ready_i,
    runctl_req_ready_i,
    heartbeat_req_ready_i,
    status_req_ready_i,
    emu_req_ready_i,
    timer_req_ready_i,
    intc_req_ready_i
  };
  assign blk_rsp_valid = {
    inject_rsp_valid_i,
    segment_rsp_valid_i,
    tcmcfg_rsp_valid_i,
    ctq_rsp_valid_i,
    wdt_rsp_valid_i,
    runctl_rsp_valid_i,
    heartbeat_rsp_valid_i,
    status_rsp_valid_i,
    emu_rsp_valid_i,
    timer_rsp_valid_i,
    intc_rsp_valid_i
  };
  assign blk_rsp = {
    inject_rsp_i,
    segment_rsp_i,
    tcmcfg_rsp_i,
    ctq_rsp_i,
    wdt_rsp_i,
    runctl_rsp_i,
    heartbeat_rsp_i,
    status_rsp_i,
    emu_rsp_i,
    timer_rsp_i,
    intc_rsp_i
  };

  assign intc_req_valid_o = blk_req_valid_q[0];
  assign timer_req_valid_o = blk_req_valid_q[1];
  assign emu_req_valid_o = blk_req_valid_q[2];
  assign status_req_valid_o = blk_req_valid_q[3];
  assign heartbeat_req_valid_o = blk_req_valid_q[4];
  assign runctl_req_valid_o = blk_req_valid_q[5];
  assign wdt_req_valid_o = blk_req_valid_q[6];
  assign ctq_req_valid_o = blk_req_valid_q[7];
  assign tcmcfg_req_valid_o = blk_req_valid_q[8];
  assign segment_req_valid_o = blk_req_valid_q[9];
  assign inject_req_valid_o = blk_req_valid_q[10];
  assign intc_req_o = blk_req_q[0];
  assign timer_req_o = blk_req_q[1];
  assign emu_req_o = blk_req_q[2];
  assign status_req_o = blk_req_q[3];
  assign heartbeat_req_o = blk_req_q[4];
  assign runctl_req_o = blk_req_q[5];
  assign wdt_req_o = blk_req_q[6];
  assign ctq_req_o = blk_req_q[7];
  assign tcmcfg_req_o = blk_req_q[8];
  assign segment_req_o = blk_req_q[9];
  assign inject_req_o = blk_req_q[10];

  // ---------------------------------------------------------------------------------------------
  // Decode: one 20-bit compare per requester and block, in parallel
  // ---------------------------------------------------------------------------------------------
  logic [NumReqs-1:0]              pend_q;  // request in the fabric, response not yet given
  logic [NumReqs-1:0][NumBlks-1:0] route;  // request may go to this block
  logic [NumReqs-1:0]              deny;  // hole or denied: answered by the fabric
  logic [NumReqs-1:0]              free_req;  // valid request with no earlier one in the fabric

  always_comb begin
    route = '0;
    for (int unsigned m = 0; m < NumReqs; m++) begin
      for (int unsigned b = 0; b < NumBlks; b++) begin
        route[m][b] = (req[m].addr[AddrW-1:RegBlockBits] == blk_page_t'(BlkBase[b] >>
                       RegBlockBits)) && blk_allowed(m, b, req[m].write);
      end
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumReqs; m++) begin
      free_req[m] = req_valid[m] && !pend_q[m];
      deny[m] = (route[m] == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-block arbitration and request register
  // ---------------------------------------------------------------------------------------------
  logic [NumBlks-1:0]              blk_busy_q;  // request accepted by the block, no response
  logic [NumBlks-1:0][ReqIdxW-1:0] blk_owner_q;  // requester of the outstanding request
  logic [NumBlks-1:0]              blk_free;
  logic [NumBlks-1:0]              blk_load;
  logic [NumBlks-1:0][NumReqs-1:0] arb_req;
  logic [NumBlks-1:0][NumReqs-1:0] arb_gnt;
  logic [NumBlks-1:0][ReqIdxW-1:0] arb_gnt_idx;

  for (genvar b = 0; b < NumBlks; b++) begin : gen_blk
    always_comb begin
      for (int unsigned m = 0; m < NumReqs; m++) begin
        arb_req[b][m] = free_req[m] && route[m][b];
      end
    end

    assign blk_free[b] = !blk_req_valid_q[b] && !blk_busy_q[b];
    assign blk_load[b] = blk_free[b] && (arb_req[b] != '0);

    idscp_rr_arb #(
        .N(NumReqs)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (arb_req[b]),
        .advance_i(blk_load[b]),
        .gnt_o    (arb_gnt[b]),
        .gnt_idx_o(arb_gnt_idx[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        blk_req_valid_q[b] <= 1'b0;
        blk_busy_q[b] <= 1'b0;
        blk_owner_q[b] <= '0;
      end else begin
        if (blk_load[b]) begin
          blk_req_valid_q[b] <= 1'b1;
          blk_owner_q[b] <= arb_gnt_idx[b];
        end else if (blk_req_valid_q[b] && blk_req_ready[b]) begin
          blk_req_valid_q[b] <= 1'b0;
          blk_busy_q[b] <= 1'b1;
        end else if (blk_rsp_valid[b]) begin
          blk_busy_q[b] <= 1'b0;
        end
      end
    end

    // Request payload: a datapath register, written only when the block is loaded.
    always_ff @(posedge clk_i) begin
      if (blk_load[b]) begin
        blk_req_q[b] <= req[arb_gnt_idx[b]];
      end
    end

    `IDSCP_ASSERT_HANDSHAKE(a_blk_req_hs, blk_req_valid_q[b], blk_req_ready[b], blk_req_q[b], clk_i,
                            rst_ni)
    `IDSCP_ASSERT_ONEHOT0(a_arb_gnt_onehot, arb_gnt[b], clk_i, rst_ni)
    // A block answers only a request it accepted in an earlier cycle.
    `IDSCP_ASSERT_IMPLY(a_blk_rsp_expected, blk_rsp_valid[b], blk_busy_q[b], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_blk_owner_pending, blk_req_valid_q[b] || blk_busy_q[b],
                        pend_q[blk_owner_q[b]], clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Requester side: acceptance, pending flag and response register
  // ---------------------------------------------------------------------------------------------
  logic [NumReqs-1:0] granted;     // request loaded into a block register this cycle
  logic [NumReqs-1:0] blk_answer;  // a block answers this requester this cycle
  rb_rsp_t [NumReqs-1:0] blk_answer_rsp;

  always_comb begin
    granted = '0;
    for (int unsigned b = 0; b < NumBlks; b++) begin
      if (blk_load[b]) begin
        granted = granted | arb_gnt[b];
      end
    end
  end

  // AND-OR select of the answering block; at most one block answers a requester per cycle
  // because a requester has at most one request in the fabric.
  always_comb begin
    blk_answer = '0;
    blk_answer_rsp = '0;
    for (int unsigned m = 0; m < NumReqs; m++) begin
      for (int unsigned b = 0; b < NumBlks; b++) begin
        if (blk_rsp_valid[b] && (blk_owner_q[b] == ReqIdxW'(m))) begin
          blk_answer[m] = 1'b1;
          blk_answer_rsp[m] = blk_answer_rsp[m] | blk_rsp[b];
        end
      end
    end
  end

  assign req_ready = (free_req & deny) | granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      pend_q <= (pend_q | granted) & ~blk_answer;
      rsp_valid_q <= (free_req & deny) | blk_answer;
    end
  end

  for (genvar m = 0; m < NumReqs; m++) begin : gen_req
    always_ff @(posedge clk_i) begin
      if (free_req[m] && deny[m]) begin
        rsp_q[m] <= '{rdata: '0, error: 1'b1};
      end else if (blk_answer[m]) begin
        rsp_q[m] <= blk_answer_rsp[m];
      end
    end

    `IDSCP_ASSERT_HANDSHAKE(a_req_hs, req_valid[m], req_ready[m], req[m], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_answer_pending, blk_answer[m], pend_q[m], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_no_ready_pending, req_ready[m], !pend_q[m], clk_i, rst_ni)
    `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_q[m], clk_i, rst_ni)
  end

  // A requester is granted by at most one block (its request decodes to one block).
  for (genvar m = 0; m < NumReqs; m++) begin : gen_one_route
    `IDSCP_ASSERT_ONEHOT0(a_route_onehot, route[m], clk_i, rst_ni)
  end

endmodule
