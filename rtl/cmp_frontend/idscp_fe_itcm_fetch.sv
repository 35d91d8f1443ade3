// idscp_fe_itcm_fetch: ITCM fetch path of the compute front end.
// Function: a fetch selected in F1 is presented on the TCM port in the same cycle. When it is
// not granted it moves into a holding register and is presented from there, unchanged, until
// granted (a request is never withdrawn). Granted requests travel down a pipeline of
// TcmRspLatency stages and meet their response in its last stage. kill_i marks every request
// of the flagged harts (held, in flight, or entering this cycle) as killed; a killed request
// still completes on the port, but its response is not delivered.
// Latency: response delivered TcmRspLatency cycles after the grant, in the response cycle.
`include "idscp_assert.svh"

module idscp_fe_itcm_fetch
  import idscp_pkg::*;
  import idscp_fe_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumHarts = Cfg.num_cmp_harts
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Fetch from F1 (only while hold_busy_o is low)
    input logic f1_valid_i,
    input fe_fetch_t f1_fetch_i,
    // Kill every request of these harts
    input logic [NumHarts-1:0] kill_i,
    // Status
    output logic hold_busy_o,
    output logic [NumHarts-1:0] live_o,  // a request of the hart that is not killed
    output logic [NumHarts-1:0] busy_o,  // any request of the hart, killed or not
    output logic [1:0] live_cnt_o[NumHarts],
    // Delivered response (not killed)
    output logic rsp_valid_o,
    output fe_fetch_t rsp_fetch_o,
    output dword_t rsp_data_o,
    output logic rsp_error_o,
    // TCM port
    output logic tcm_req_valid_o,
    input logic tcm_req_ready_i,
    output tcm_req_t tcm_req_o,
    input logic tcm_rsp_valid_i,
    input tcm_rsp_t tcm_rsp_i
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg),
                       "idscp_fe_itcm_fetch: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_lat_check, TcmRspLatency >= 1, "idscp_fe_itcm_fetch: latency >= 1")

  localparam int unsigned Stages = TcmRspLatency;
  localparam int unsigned Slots = Stages + 1;  // holding register and pipeline stages
  localparam logic [TcmTagW-1:0] FetchTagMark = '0;  // tag bit 3 = 0: front-end fetch

  typedef struct packed {
    logic      valid;
    logic      kill;
    fe_fetch_t fetch;
  } slot_t;

  slot_t hold_q;
  slot_t hold_d;
  slot_t pipe_q   [Stages];
  slot_t pipe_d   [Stages];
  slot_t entering;
  slot_t cur;
  logic  grant;
  slot_t all_slots[ Slots];

  function automatic logic hart_killed(logic [NumHarts-1:0] kill, hart_idx_t idx);
    logic killed;
    killed = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      killed |= kill[h] && (idx == hart_idx_t'(h));
    end
    return killed;
  endfunction

  // The request on the port: the held one, else the one from F1.
  always_comb begin
    entering       = '0;
    entering.valid = f1_valid_i;
    entering.kill  = hart_killed(kill_i, f1_fetch_i.hart_idx);
    entering.fetch = f1_fetch_i;
    cur            = hold_q.valid ? hold_q : entering;
  end

  assign tcm_req_valid_o = cur.valid;
  assign grant           = tcm_req_valid_o && tcm_req_ready_i;

  always_comb begin
    tcm_req_o        = '0;
    tcm_req_o.master = TCM_MST_CMP;
    tcm_req_o.hart   = hart_id_t'(cur.fetch.hart_idx + 1'b1);
    tcm_req_o.addr   = {cur.fetch.pc[AddrW-1:BlockOffW], BlockOffW'(0)};
    tcm_req_o.op     = TCM_OP_READ;
    tcm_req_o.amo    = AMO_SWAP;
    tcm_req_o.be     = '1;
    tcm_req_o.wdata  = '0;
    tcm_req_o.tag    = FetchTagMark | TcmTagW'(cur.fetch.hart_idx);
  end

  // Holding register: filled by an F1 request that was not granted, emptied by its grant.
  always_comb begin
    hold_d = hold_q;
    if (hold_q.valid) begin
      hold_d.valid = !grant;
    end else if (f1_valid_i && !grant) begin
      hold_d = entering;
    end
    if (hart_killed(kill_i, hold_d.fetch.hart_idx)) begin
      hold_d.kill = 1'b1;
    end
  end

  // Response pipeline.
  always_comb begin
    for (int unsigned s = 0; s < Stages; s++) begin
      if (s == 0) begin
        pipe_d[s]       = cur;
        pipe_d[s].valid = grant;
      end else begin
        pipe_d[s] = pipe_q[s-1];
      end
      if (hart_killed(kill_i, pipe_d[s].fetch.hart_idx)) begin
        pipe_d[s].kill = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      for (int unsigned s = 0; s < Stages; s++) begin
        pipe_q[s] <= '0;
      end
    end else begin
      hold_q <= hold_d;
      for (int unsigned s = 0; s < Stages; s++) begin
        pipe_q[s] <= pipe_d[s];
      end
    end
  end

  // Delivery from the last stage.
  assign rsp_valid_o = pipe_q[Stages-1].valid && !pipe_q[Stages-1].kill && !hart_killed(
      kill_i, pipe_q[Stages-1].fetch.hart_idx
  );
  assign rsp_fetch_o = pipe_q[Stages-1].fetch;
  assign rsp_data_o = tcm_rsp_i.rdata;
  assign rsp_error_o = tcm_rsp_i.poison || tcm_rsp_i.error;

  // Per-hart status.
  always_comb begin
    all_slots[0] = hold_q;
    for (int unsigned s = 0; s < Stages; s++) begin
      all_slots[s+1] = pipe_q[s];
    end
  end

  always_comb begin
    live_o = '0;
    busy_o = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      live_cnt_o[h] = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (all_slots[s].valid && (all_slots[s].fetch.hart_idx == hart_idx_t'(h))) begin
          busy_o[h] = 1'b1;
          if (!all_slots[s].kill) begin
            live_o[h]     = 1'b1;
            live_cnt_o[h] = live_cnt_o[h] + 2'd1;
          end
        end
      end
    end
  end

  assign hold_busy_o = hold_q.valid;

  logic unused_rsp;  // sc_fail and the echoed tag are not used by fetches
  assign unused_rsp = tcm_rsp_i.sc_fail ^ (^tcm_rsp_i.tag);

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT_HANDSHAKE(TcmReqStable, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT(NoF1WhileHeld, hold_q.valid |-> !f1_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(RspWhenExpected, tcm_rsp_valid_i == pipe_q[Stages-1].valid, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ReqValidKnown, tcm_req_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(RspKnown, rsp_valid_o, !$isunknown({rsp_data_o, rsp_error_o}), clk_i, rst_ni)

endmodule
