// idscp_ctq_if: signals of the context transfer queue's top (idscp_ctq_top) as seen by its bench,
// and the upset request of the bench to the top module (which holds the hierarchical forces).
`include "idscp_tb_cfg.svh"

interface idscp_ctq_if;

  localparam int unsigned N = `IDSCP_TB_CFG.num_cmp_harts;

  logic clk;
  logic rst_n;
  logic rb_req_valid;
  logic rb_req_ready;
  idscp_pkg::rb_req_t rb_req;
  logic rb_rsp_valid;
  idscp_pkg::rb_rsp_t rb_rsp;
  idscp_pkg::ctq_peek_t [N-1:0] peek;
  logic pop_valid;
  idscp_pkg::hart_id_t pop_hart;
  logic fp_req_valid;
  logic fp_req_ready;
  idscp_pkg::rb_req_t fp_req;
  logic fp_rsp_valid;
  idscp_pkg::fp_rsp_t fp_rsp;
  logic [N-1:0] hart_cancel;
  logic [N-1:0] hb_set;
  logic [N-1:0] handover_irq;
  logic done_irq;
  idscp_pkg::err_event_t err;

  // The model's passed-over flag of the cycle (every fast-page request is held), driven by the
  // bench at the falling edge for the module's assertions.
  bit fp_hold_exp;

  // Upset request: set by the bench at a falling edge; the top forces one bit of one copy of
  // register upset_idx until the next rising edge and clears upset_req.
  bit upset_req;
  int unsigned upset_idx;
  int unsigned upset_copy;
  int unsigned upset_bit;

endinterface
