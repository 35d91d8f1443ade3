// idscp_cc_lsu: data port formatting, routing and TCM store buffer of the control core.
// Function: drives one of four data ports (TCM, shared register segment, private register segment,
// external memory) with the access held in the writeback register: lane-aligned write data (the
// store value replicated across lanes) and byte enables, size and privilege. A full-word TCM store
// is posted: writeback hands it to the one-entry store buffer and retires; the buffer presents it
// on the TCM port ahead of any later access and its response is discarded. Writeback accesses to
// the TCM port wait behind the buffer (program order on the port); accesses to the other ports wait
// until the posted store is answered (program order across ports). A store to a register segment is
// posted too: writeback hands it to a one-entry register-bus store buffer and retires; the buffer
// presents it on its port once no posted TCM store is outstanding and the other register-bus port
// has no posted store outstanding, and a counter per port (at most RbPostDepth) tracks its
// response, which is discarded (an error pulses bus_err_o once). A writeback access to a
// register-bus port waits until the buffer is empty and the other register-bus port has nothing
// outstanding, then issues behind the posted stores of its own port (the fabric answers a requester
// in order: the response that comes when the counter of that port is zero is the writeback
// access's); an external access waits until no register-bus store is buffered or outstanding. A TCM
// store (posted or not) waits until no register-bus store is buffered or outstanding (stores in
// program order across all ports); TCM loads do not wait for them. An early load (see idscp_cc_id)
// is held in a request register loaded when the load moves to execute; it is presented once no
// older access can still be presented (store buffer empty, writeback holds no unissued access), and
// once presented it stays presented until granted, also when a writeback redirect cancels the load
// (its response is then discarded). Port priority: a presented early load, the store buffer, the
// writeback access, a new early load. Responses due to writeback are tracked per cycle of the fixed
// TCM latency. Selects the response of the writeback access, reports an error (error or poison) and
// aligns and extends load data.
// Latency: requests from flops (writeback state, store buffer); responses combinational.
// Handshakes: valid/ready requests; responses never back-pressured.
`include "idscp_assert.svh"

module idscp_cc_lsu #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Access from writeback
    input  logic                    req_valid_i,       // request state: present the request
    input  logic                    rsp_wait_i,        // response state: expect the response
    input  idscp_cc_pkg::dport_e    port_i,
    input  idscp_pkg::addr_t        addr_i,
    input  idscp_cc_pkg::mem_size_e size_i,
    input  logic                    unsigned_i,
    input  logic                    write_i,
    input  idscp_pkg::word_t        wdata_i,
    input  logic                    priv_m_i,          // effective privilege of the access
    input  logic                    post_i,            // post the full-word TCM store now
    output logic                    post_ready_o,      // the store buffer accepts a store
    input  logic                    post_rb_i,         // post the register-bus store now
    input  idscp_cc_pkg::dport_e    post_port_i,       // its port (DPORT_RBS or DPORT_RBP)
    output logic                    post_rb_ready_o,   // the register-bus buffer accepts a store
    output logic                    all_idle_o,        // no posted store on any port (FENCE)
    // Early load from decode
    input  logic                    early_load_i,      // load the request register now
    input  logic                    early_wr_i,        // write its address (any load while free)
    input  idscp_pkg::addr_t        early_addr_i,
    input  idscp_cc_pkg::mem_size_e early_size_i,
    input  logic                    early_block_i,     // writeback holds an older access
    input  logic                    cancel_i,          // writeback redirect: the load is gone
    output logic                    early_free_o,      // the register takes a load at this edge
    output logic                    grant_o,
    output logic                    rsp_valid_o,
    output logic                    rsp_err_o,
    output idscp_pkg::word_t        load_data_o,
    // Raw TCM word (grant + 1) for writeback's speculative load completion, and the corrected
    // response of grant + 2 for its replay
    input  logic                    raw_take_i,        // writeback completes with the raw word
    output logic                    raw_own_o,         // this cycle's raw word is writeback's
    output idscp_pkg::word_t        raw_load_data_o,
    output logic                    raw_syn_o,         // its syndrome is non-zero
    output idscp_pkg::dword_t       tcm_rdata_o,       // corrected data of this cycle's response
    output logic                    tcm_rsp_err_o,     // its error or poison
    // Data TCM port
    output logic                    dtcm_req_valid_o,
    input  logic                    dtcm_req_ready_i,
    output idscp_pkg::tcm_req_t     dtcm_req_o,
    input  logic                    dtcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t     dtcm_rsp_i,
    input  logic                    dtcm_raw_valid_i,
    input  idscp_pkg::dword_t       dtcm_raw_rdata_i,
    input  logic                    dtcm_raw_syn_i,
    // Data memory port
    output logic                    dmem_req_valid_o,
    input  logic                    dmem_req_ready_i,
    output idscp_pkg::mem_req_t     dmem_req_o,
    input  logic                    dmem_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t     dmem_rsp_i,
    // Shared register segment
    output logic                    rbs_req_valid_o,
    input  logic                    rbs_req_ready_i,
    output idscp_pkg::rb_req_t      rbs_req_o,
    input  logic                    rbs_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t      rbs_rsp_i,
    // Private register segment
    output logic                    rbp_req_valid_o,
    input  logic                    rbp_req_ready_i,
    output idscp_pkg::rb_req_t      rbp_req_o,
    input  logic                    rbp_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t      rbp_rsp_i,
    // Error response of a posted register-bus store: one cycle per erroring store
    output logic                    bus_err_o,
    // Voter disagreement
    output logic                    tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_lsu: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_latency_check, TcmRspLatency >= 2,
                       "idscp_cc_lsu: the store buffer assumes a TCM latency of two or more")

  localparam int unsigned NumErr = 12;
  localparam logic [7:0] WordMask = 8'b0000_1111;

  logic [NumErr-1:0] err;
  logic [7:0] size_mask;
  logic [7:0] be;
  dword_t wdata_lanes;

  always_comb begin
    unique case (size_i)
      MEM_SIZE_B: size_mask = 8'b0000_0001;
      MEM_SIZE_H: size_mask = 8'b0000_0011;
      default:    size_mask = WordMask;
    endcase
  end

  assign be = size_mask << addr_i[2:0];

  // ------------------------------------------------------------------------------------------
  // Store buffer: one posted full-word TCM store. post_pipe_q marks the cycles in which the
  // response of a granted posted store is due (TcmRspLatency after its grant); that response
  // is not the writeback access's and is discarded.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    addr_t addr;
    word_t data;
  } sbuf_t;

  logic sb_valid_d;
  logic sb_valid_q;
  sbuf_t sb_d;
  sbuf_t sb_q;
  logic [TcmRspLatency-1:0] post_pipe_d;
  logic [TcmRspLatency-1:0] post_pipe_q;
  logic sb_grant;
  logic tcm_free;  // nothing buffered: the writeback access may use the TCM port
  logic tcm_idle;  // nothing buffered, in flight or presented: the other ports may be used
  logic ereq_shown_q;
  logic rb_idle;  // no register-bus store buffered or outstanding: a TCM store may issue

  // Stores stay in program order across ports: a TCM store is accepted only once every posted
  // register-bus store has been answered (TCM loads do not wait for them).
  assign sb_grant = sb_valid_q && !ereq_shown_q && dtcm_req_ready_i;
  assign post_ready_o = (!sb_valid_q || sb_grant) && rb_idle;
  assign tcm_free = !sb_valid_q && !ereq_shown_q;
  assign tcm_idle = !sb_valid_q && (post_pipe_q == '0) && !ereq_shown_q;

  always_comb begin
    sb_valid_d = sb_valid_q && !sb_grant;
    if (post_i) begin
      sb_valid_d = 1'b1;
    end
  end

  assign sb_d.addr   = addr_i;
  assign sb_d.data   = wdata_i;
  assign post_pipe_d = {post_pipe_q[TcmRspLatency-2:0], sb_grant};

  idscp_tmr_reg #(
      .Width(1)
  ) u_sb_valid_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(sb_valid_d),
      .q_o(sb_valid_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width($bits(sbuf_t))
  ) u_sb_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(post_i),
      .d_i(sb_d),
      .q_o(sb_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(TcmRspLatency)
  ) u_post_pipe_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(post_pipe_d),
      .q_o(post_pipe_q),
      .err_o(err[2])
  );

  // ------------------------------------------------------------------------------------------
  // Early load request register and the owners of the TCM responses in flight. own_pipe_q[i]:
  // the response due in TcmRspLatency - 1 - i cycles belongs to writeback.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    addr_t     addr;
    mem_size_e size;
  } ereq_t;

  logic ereq_valid_d;
  logic ereq_valid_q;
  logic ereq_drop_d;
  logic ereq_drop_q;
  logic ereq_shown_d;
  ereq_t ereq_d;
  ereq_t ereq_q;
  logic [TcmRspLatency-1:0] own_pipe_d;
  logic [TcmRspLatency-1:0] own_pipe_q;
  logic ereq_present;
  logic ereq_grant;
  logic wb_tcm_valid;
  logic wb_tcm_grant;
  logic [7:0] ereq_mask;

  // A presented early load keeps the port; a new one waits for the store buffer and for every
  // older writeback access.
  assign ereq_present = ereq_valid_q && (ereq_shown_q || (!sb_valid_q && !early_block_i));
  assign ereq_grant   = ereq_present && dtcm_req_ready_i;
  assign early_free_o = !ereq_valid_q || ereq_grant;

  always_comb begin
    ereq_valid_d = ereq_valid_q && !ereq_grant;
    ereq_drop_d  = ereq_drop_q;
    ereq_shown_d = ereq_present && !ereq_grant;
    if (cancel_i && !ereq_shown_d) begin
      ereq_valid_d = 1'b0;
    end
    if (cancel_i) begin
      ereq_drop_d = 1'b1;
    end
    if (early_load_i) begin
      ereq_valid_d = 1'b1;
      ereq_drop_d  = 1'b0;
    end
  end

  assign ereq_d.addr = early_addr_i;
  assign ereq_d.size = early_size_i;

  // A load that writeback completes with the raw word (one cycle before the corrected response)
  // gives up its corrected response: it is not writeback's (a replay takes it by its own rule).
  always_comb begin
    own_pipe_d = '0;
    for (int unsigned i = 1; i < TcmRspLatency; i++) begin
      own_pipe_d[i] = own_pipe_q[i-1] && !cancel_i && !((i == TcmRspLatency - 1) && raw_take_i);
    end
    own_pipe_d[0] = wb_tcm_grant || (ereq_grant && !ereq_drop_q && !cancel_i);
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_ereq_valid_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(ereq_valid_d),
      .q_o(ereq_valid_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(2)
  ) u_ereq_flags_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({ereq_drop_d, ereq_shown_d}),
      .q_o({ereq_drop_q, ereq_shown_q}),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width($bits(ereq_t))
  ) u_ereq_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(early_wr_i),
      .d_i(ereq_d),
      .q_o(ereq_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width(TcmRspLatency)
  ) u_own_pipe_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(own_pipe_d),
      .q_o(own_pipe_q),
      .err_o(err[6])
  );

  // ------------------------------------------------------------------------------------------
  // Register-bus store buffer: one posted store to a register segment, and per port the count
  // of posted stores granted and not yet answered. rb_shown_q: the buffered store has been
  // presented and stays presented until granted (a TCM store posted meanwhile must not
  // withdraw it). The buffer presents only while its port has fewer than RbPostDepth responses
  // outstanding, so a counter never exceeds RbPostDepth. The fabric answers a request at least
  // one cycle after its grant, so a response in a grant cycle belongs to an earlier request.
  // ------------------------------------------------------------------------------------------
  logic rb_valid_d;
  logic rb_valid_q;
  logic rb_shown_d;
  logic rb_shown_q;
  rb_post_t rb_d;
  rb_post_t rb_q;
  logic [RbPostCntW-1:0] rbs_cnt_d;
  logic [RbPostCntW-1:0] rbs_cnt_q;
  logic [RbPostCntW-1:0] rbp_cnt_d;
  logic [RbPostCntW-1:0] rbp_cnt_q;
  logic [RbErrCntW-1:0] err_pend_d;
  logic [RbErrCntW-1:0] err_pend_q;
  logic rb_own_room;  // the buffered store's port has fewer than RbPostDepth outstanding
  logic rb_other_zero;  // the other register-bus port has no response outstanding
  logic rb_present;
  logic rb_grant;
  logic rbs_posted_rsp;
  logic rbp_posted_rsp;
  logic rbs_new_err;
  logic rbp_new_err;
  logic rb_free;  // writeback may present an access on a register-bus port (with port check)

  assign rb_own_room = rb_q.priv ? (rbp_cnt_q < RbPostCntW'(RbPostDepth)) :
                                   (rbs_cnt_q < RbPostCntW'(RbPostDepth));
  assign rb_other_zero = rb_q.priv ? (rbs_cnt_q == '0) : (rbp_cnt_q == '0);
  // Program order across ports: behind every posted TCM store (tcm_idle) and behind every
  // posted store of the other register-bus port (its counter zero).
  assign rb_present = rb_valid_q && (rb_shown_q || (tcm_idle && rb_other_zero && rb_own_room));
  assign rb_grant = rb_present && (rb_q.priv ? rbp_req_ready_i : rbs_req_ready_i);
  assign post_rb_ready_o = !rb_valid_q || rb_grant;
  assign rb_free = tcm_idle && !rb_valid_q;
  assign rb_idle = !rb_valid_q && (rbs_cnt_q == '0) && (rbp_cnt_q == '0);
  assign all_idle_o = tcm_idle && rb_idle;

  always_comb begin
    rb_valid_d = rb_valid_q && !rb_grant;
    if (post_rb_i) begin
      rb_valid_d = 1'b1;
    end
  end

  assign rb_shown_d = rb_present && !rb_grant;
  assign rb_d.priv = (post_port_i == DPORT_RBP);
  assign rb_d.addr = addr_i;
  assign rb_d.strb = size_mask[3:0] << addr_i[1:0];
  assign rb_d.wdata = wdata_lanes[31:0];

  // Responses of posted stores: the first cnt responses of a port after a grant are theirs.
  assign rbs_posted_rsp = rbs_rsp_valid_i && (rbs_cnt_q != '0);
  assign rbp_posted_rsp = rbp_rsp_valid_i && (rbp_cnt_q != '0);
  assign rbs_new_err = rbs_posted_rsp && rbs_rsp_i.error;
  assign rbp_new_err = rbp_posted_rsp && rbp_rsp_i.error;
  assign rbs_cnt_d = rbs_cnt_q + RbPostCntW'(rb_grant && !rb_q.priv) - RbPostCntW'(rbs_posted_rsp);
  assign rbp_cnt_d = rbp_cnt_q + RbPostCntW'(rb_grant && rb_q.priv) - RbPostCntW'(rbp_posted_rsp);
  // Both ports may answer with an error in one cycle: the pending count emits one pulse per
  // cycle, so every erroring store gives exactly one bus_err_o cycle (registered output).
  assign err_pend_d = err_pend_q - RbErrCntW'(err_pend_q != '0) + RbErrCntW'(rbs_new_err) +
                      RbErrCntW'(rbp_new_err);
  assign bus_err_o = (err_pend_q != '0);

  idscp_tmr_reg #(
      .Width(2)
  ) u_rb_flags_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({rb_valid_d, rb_shown_d}),
      .q_o({rb_valid_q, rb_shown_q}),
      .err_o(err[7])
  );
  idscp_tmr_reg #(
      .Width($bits(rb_post_t))
  ) u_rb_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(post_rb_i),
      .d_i(rb_d),
      .q_o(rb_q),
      .err_o(err[8])
  );
  idscp_tmr_reg #(
      .Width(RbPostCntW)
  ) u_rbs_cnt_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(rbs_cnt_d),
      .q_o(rbs_cnt_q),
      .err_o(err[9])
  );
  idscp_tmr_reg #(
      .Width(RbPostCntW)
  ) u_rbp_cnt_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(rbp_cnt_d),
      .q_o(rbp_cnt_q),
      .err_o(err[10])
  );
  idscp_tmr_reg #(
      .Width(RbErrCntW)
  ) u_err_pend_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(err_pend_d),
      .q_o(err_pend_q),
      .err_o(err[11])
  );

  assign tmr_err_o = |err;

  always_comb begin
    unique case (size_i)
      MEM_SIZE_B: wdata_lanes = {8{wdata_i[7:0]}};
      MEM_SIZE_H: wdata_lanes = {4{wdata_i[15:0]}};
      default:    wdata_lanes = {2{wdata_i}};
    endcase
  end

  // Requests. The TCM port carries a presented early load, else the buffered store, else the
  // writeback access, else a new early load.
  always_comb begin
    unique case (ereq_q.size)
      MEM_SIZE_B: ereq_mask = 8'b0000_0001;
      MEM_SIZE_H: ereq_mask = 8'b0000_0011;
      default:    ereq_mask = WordMask;
    endcase
  end

  always_comb begin
    dtcm_req_o = '0;
    dtcm_req_o.master = TCM_MST_CC;
    dtcm_req_o.hart = CtrlHartId;
    dtcm_req_o.amo = AMO_SWAP;
    if (!ereq_shown_q && sb_valid_q) begin
      dtcm_req_o.addr = sb_q.addr;
      dtcm_req_o.op = TCM_OP_WRITE;
      dtcm_req_o.be = WordMask << sb_q.addr[2:0];
      dtcm_req_o.wdata = {2{sb_q.data}};
    end else if (!ereq_shown_q && wb_tcm_valid) begin
      dtcm_req_o.addr = addr_i;
      dtcm_req_o.op = write_i ? TCM_OP_WRITE : TCM_OP_READ;
      dtcm_req_o.be = be;
      dtcm_req_o.wdata = wdata_lanes;
    end else begin
      dtcm_req_o.addr = ereq_q.addr;
      dtcm_req_o.op   = TCM_OP_READ;
      dtcm_req_o.be   = ereq_mask << ereq_q.addr[2:0];
    end
  end

  always_comb begin
    dmem_req_o = '0;
    dmem_req_o.src = MEM_SRC_CC_D;
    dmem_req_o.hart = CtrlHartId;
    dmem_req_o.addr = addr_i;
    dmem_req_o.write = write_i;
    dmem_req_o.burst = 1'b0;
    dmem_req_o.size = size_i;
    dmem_req_o.privileged = priv_m_i;
    dmem_req_o.instr = 1'b0;
    dmem_req_o.wdata = wdata_lanes;
    dmem_req_o.wstrb = write_i ? be : '0;
  end

  rb_req_t rb_req;
  rb_req_t rb_post_req;

  always_comb begin
    rb_req = '0;
    rb_req.master = RB_MST_CC;
    rb_req.hart = CtrlHartId;
    rb_req.addr = addr_i;
    rb_req.write = write_i;
    rb_req.strb = size_mask[3:0] << addr_i[1:0];
    rb_req.wdata = wdata_lanes[31:0];
  end

  always_comb begin
    rb_post_req = '0;
    rb_post_req.master = RB_MST_CC;
    rb_post_req.hart = CtrlHartId;
    rb_post_req.addr = rb_q.addr;
    rb_post_req.write = 1'b1;
    rb_post_req.strb = rb_q.strb;
    rb_post_req.wdata = rb_q.wdata;
  end

  // While a store is buffered, writeback presents nothing on a register-bus port, so the
  // buffered store owns the payload of its port until its grant.
  assign rbs_req_o = (rb_valid_q && !rb_q.priv) ? rb_post_req : rb_req;
  assign rbp_req_o = (rb_valid_q && rb_q.priv) ? rb_post_req : rb_req;

  assign wb_tcm_valid = req_valid_i && (port_i == DPORT_TCM) && tcm_free && (!write_i || rb_idle);
  assign wb_tcm_grant = wb_tcm_valid && dtcm_req_ready_i;
  assign dtcm_req_valid_o = sb_valid_q || wb_tcm_valid || ereq_present;
  // Writeback accesses to the register-bus ports and external memory: behind every posted TCM
  // store and the buffered register-bus store; behind the outstanding posted stores of every
  // other port (a register-bus access issues behind those of its own port, answered in order).
  logic wb_rbs_valid;
  logic wb_rbp_valid;

  assign wb_rbs_valid = req_valid_i && (port_i == DPORT_RBS) && rb_free && (rbp_cnt_q == '0);
  assign wb_rbp_valid = req_valid_i && (port_i == DPORT_RBP) && rb_free && (rbs_cnt_q == '0);
  assign rbs_req_valid_o = wb_rbs_valid || (rb_present && !rb_q.priv);
  assign rbp_req_valid_o = wb_rbp_valid || (rb_present && rb_q.priv);
  assign dmem_req_valid_o = req_valid_i && (port_i == DPORT_MEM) && rb_free &&
                            (rbs_cnt_q == '0) && (rbp_cnt_q == '0);

  always_comb begin
    unique case (port_i)
      DPORT_TCM: grant_o = wb_tcm_grant;
      DPORT_RBS: grant_o = wb_rbs_valid && rbs_req_ready_i;
      DPORT_RBP: grant_o = wb_rbp_valid && rbp_req_ready_i;
      default:   grant_o = dmem_req_valid_o && dmem_req_ready_i;
    endcase
  end

  // Responses. A TCM response is the writeback access's when own_pipe_q says so (an early load
  // may receive it in its first writeback cycle); the other ports answer writeback, and on a
  // register-bus port only once the posted stores of that port are answered (counter zero).
  // The TCM answers at a fixed latency, so the owner flop alone selects the response source:
  // the response valid inputs only pass through the final multiplexer to rsp_valid_o (they feed
  // writeback's completion chain into fetch) and select no data.
  word_t rsp_word;
  logic  tcm_rsp_wb;

  assign tcm_rsp_wb = own_pipe_q[TcmRspLatency-1];

  always_comb begin
    rsp_valid_o = dtcm_rsp_valid_i;
    rsp_err_o = dtcm_rsp_i.error || dtcm_rsp_i.poison;
    rsp_word = addr_i[2] ? dtcm_rsp_i.rdata[63:32] : dtcm_rsp_i.rdata[31:0];
    if (!tcm_rsp_wb) begin
      unique case (port_i)
        DPORT_RBS: begin
          rsp_valid_o = rsp_wait_i && rbs_rsp_valid_i && (rbs_cnt_q == '0);
          rsp_err_o = rbs_rsp_i.error;
          rsp_word = rbs_rsp_i.rdata;
        end
        DPORT_RBP: begin
          rsp_valid_o = rsp_wait_i && rbp_rsp_valid_i && (rbp_cnt_q == '0);
          rsp_err_o = rbp_rsp_i.error;
          rsp_word = rbp_rsp_i.rdata;
        end
        DPORT_MEM: begin
          rsp_valid_o = rsp_wait_i && dmem_rsp_valid_i;
          rsp_err_o = dmem_rsp_i.error || dmem_rsp_i.poison;
          rsp_word = addr_i[2] ? dmem_rsp_i.rdata[63:32] : dmem_rsp_i.rdata[31:0];
        end
        default: rsp_valid_o = 1'b0;  // TCM: only through own_pipe_q
      endcase
    end
  end

  // Load alignment and extension.
  assign load_data_o = load_align({rsp_word, rsp_word}, {1'b0, addr_i[1:0]}, size_i, unsigned_i);

  // Raw word of grant + 1: the TCM answers every granted read, so the owner flop of the cycle
  // before the response says whether it is writeback's (never the input valid).
  assign raw_own_o = own_pipe_q[TcmRspLatency-2] && !own_pipe_q[TcmRspLatency-1];
  assign raw_load_data_o = load_align(dtcm_raw_rdata_i, addr_i[2:0], size_i, unsigned_i);
  // A read answered without a raw word (an error answer) is replayed like one with a non-zero
  // syndrome: the replay then takes the error of the response.
  assign raw_syn_o = dtcm_raw_syn_i || !dtcm_raw_valid_i;
  assign tcm_rdata_o = dtcm_rsp_i.rdata;
  assign tcm_rsp_err_o = dtcm_rsp_i.error || dtcm_rsp_i.poison;

  // Tags and routing fields of the responses: responses return in request order per port, so
  // they carry nothing.
  logic unused_lsu;
  assign unused_lsu = ^{dtcm_rsp_i.sc_fail, dtcm_rsp_i.tag, dmem_rsp_i.src, dmem_rsp_i.hart,
                        dmem_rsp_i.epoch, dmem_rsp_i.tag, dmem_rsp_i.write, dmem_rsp_i.last};

  `IDSCP_ASSERT_HANDSHAKE(DtcmReqHold, dtcm_req_valid_o, dtcm_req_ready_i, dtcm_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(DmemReqHold, dmem_req_valid_o, dmem_req_ready_i, dmem_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(RbsReqHold, rbs_req_valid_o, rbs_req_ready_i, rbs_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(RbpReqHold, rbp_req_valid_o, rbp_req_ready_i, rbp_req_o, clk_i, rst_ni)
  // The TCM port may carry a request next to a posted register-bus store; the register-bus and
  // external ports carry one request at a time (program order across them).
  `IDSCP_ASSERT_ONEHOT0(OneDevPortValid, {rbs_req_valid_o, rbp_req_valid_o, dmem_req_valid_o},
                        clk_i, rst_ni)
  `IDSCP_ASSERT(RbCntBounded,
                (rbs_cnt_q <= RbPostCntW'(RbPostDepth)) && (rbp_cnt_q <= RbPostCntW'(RbPostDepth)),
                clk_i, rst_ni)
  `IDSCP_ASSERT(ErrPendBounded, err_pend_q < RbErrCntW'(2 * RbPostDepth + 1), clk_i, rst_ni)
  `IDSCP_ASSERT(
      PostRbOnlyStore,
      post_rb_i |-> (write_i && ((post_port_i == DPORT_RBS) || (post_port_i == DPORT_RBP))), clk_i,
      rst_ni)
  `IDSCP_ASSERT(PostRbOnlyWhenReady, post_rb_i |-> post_rb_ready_o, clk_i, rst_ni)
  `IDSCP_ASSERT(NoPostBoth, !(post_i && post_rb_i), clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnexpectedRbsRsp,
                rbs_rsp_valid_i |-> ((rbs_cnt_q != '0) || (rsp_wait_i && (port_i == DPORT_RBS))),
                clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnexpectedRbpRsp,
                rbp_rsp_valid_i |-> ((rbp_cnt_q != '0) || (rsp_wait_i && (port_i == DPORT_RBP))),
                clk_i, rst_ni)
  // The TCM answers every granted request after exactly TcmRspLatency cycles.
  `IDSCP_ASSERT(PostedRspOnTime, post_pipe_q[TcmRspLatency-1] |-> dtcm_rsp_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(OwnRspOnTime, own_pipe_q[TcmRspLatency-1] |-> dtcm_rsp_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(RawTakeOwned, raw_take_i |-> raw_own_o, clk_i, rst_ni)
  // A full-lane TCM write replaces the SECDED word and is never answered with an error (only
  // read-modify-write lanes of sub-word stores are); a posted store therefore cannot fault.
  `IDSCP_ASSERT(PostedStoreNoError,
                post_pipe_q[TcmRspLatency-1] |-> !(dtcm_rsp_i.error || dtcm_rsp_i.poison), clk_i,
                rst_ni)
  `IDSCP_ASSERT(PostOnlyWordTcmStore, post_i |-> (write_i && (size_i == MEM_SIZE_W)), clk_i, rst_ni)
  `IDSCP_ASSERT(PostOnlyWhenReady, post_i |-> post_ready_o, clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnexpectedMemRsp, dmem_rsp_valid_i |-> (rsp_wait_i && (port_i == DPORT_MEM)),
                clk_i, rst_ni)

endmodule
