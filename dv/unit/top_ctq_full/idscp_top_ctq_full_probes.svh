// idscp_top_ctq_full_probes: probes of the top-level test top_ctq_full (a push into the full
// context queue is refused at once; idscp_top_ctq_full_test). Included in the module
// tb_top_tests (through idscp_top_tests.svh), whose harness instance is u_tb. They watch the
// control core's two requester ports of the register fabric (cc: shared segment, ccp: private
// segment) and record every request (address, direction, the cycle it was accepted) with its
// response (cycle, error); responses are in order per port. The own latency of a request counts
// from the later of its acceptance and the previous response of its port (the fabric sends a
// request on when the port's earlier requests are answered). They only watch, and only while
// top_ctq_full runs (ctq_full_test is set by make_test()). Cycles count clk_core edges after the
// reset release.

localparam int unsigned CtqFullPorts = 2;  // 0: cc, 1: ccp

typedef struct {
  word_t addr;
  bit write;
  longint unsigned accepted;
  longint unsigned answered;
  longint unsigned own;
  bit error;
} ctq_full_acc_t;

idscp_top_sys_test ctq_full_test = null;
longint unsigned ctq_full_cycle = 0;
ctq_full_acc_t ctq_full_out[CtqFullPorts][$];  // accepted, not answered
ctq_full_acc_t ctq_full_log[$];  // answered, in response order
longint unsigned ctq_full_last_rsp[CtqFullPorts];

function automatic void ctq_full_accept(int unsigned p, idscp_pkg::rb_req_t r);
  ctq_full_acc_t a;
  a.addr = r.addr;
  a.write = r.write;
  a.accepted = ctq_full_cycle;
  a.answered = 0;
  a.own = 0;
  a.error = 1'b0;
  ctq_full_out[p].push_back(a);
endfunction

function automatic void ctq_full_answer(int unsigned p, bit error);
  ctq_full_acc_t   a;
  longint unsigned from;
  if (ctq_full_out[p].size() == 0) begin
    idscp_report::error("probe", $sformatf("register response on port %0d without a request", p));
    return;
  end
  a = ctq_full_out[p].pop_front();
  from = a.accepted > ctq_full_last_rsp[p] ? a.accepted : ctq_full_last_rsp[p];
  a.answered = ctq_full_cycle;
  a.own = ctq_full_cycle - from;
  a.error = error;
  ctq_full_last_rsp[p] = ctq_full_cycle;
  ctq_full_log.push_back(a);
endfunction

always @(posedge u_tb.clk_core) begin
  if (ctq_full_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      ctq_full_cycle = 0;
      foreach (ctq_full_out[p]) begin
        ctq_full_out[p].delete();
        ctq_full_last_rsp[p] = 0;
      end
      ctq_full_log.delete();
    end else begin
      ctq_full_cycle++;
      if (u_tb.u_dut.u_periph.cc_rsp_valid_o)
        ctq_full_answer(0, u_tb.u_dut.u_periph.cc_rsp_o.error);
      if (u_tb.u_dut.u_periph.ccp_rsp_valid_o)
        ctq_full_answer(1, u_tb.u_dut.u_periph.ccp_rsp_o.error);
      if (u_tb.u_dut.u_periph.cc_req_valid_i && u_tb.u_dut.u_periph.cc_req_ready_o)
        ctq_full_accept(0, u_tb.u_dut.u_periph.cc_req_i);
      if (u_tb.u_dut.u_periph.ccp_req_valid_i && u_tb.u_dut.u_periph.ccp_req_ready_o)
        ctq_full_accept(1, u_tb.u_dut.u_periph.ccp_req_i);
    end
  end
end
