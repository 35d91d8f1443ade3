// idscp_emu_if: signals of the error management unit's top (idscp_emu_top) as seen by its bench:
// clock and reset, the event ports, the EMU and injection register-bus ports, the injection
// controls and their done pulses, the three error outputs, the voter event, and the request of
// a one-copy upset that the top module forces into a triplicated register.
`include "idscp_tb_cfg.svh"

interface idscp_emu_if;

  localparam int unsigned NumInj = idscp_pkg::num_inj_arrays(`IDSCP_TB_CFG);

  logic clk;
  logic rst_n;
  idscp_pkg::err_event_t [idscp_pkg::NumErrPorts-1:0] events;
  logic rb_req_valid;
  logic rb_req_ready;
  idscp_pkg::rb_req_t rb_req;
  logic rb_rsp_valid;
  idscp_pkg::rb_rsp_t rb_rsp;
  logic inj_req_valid;
  logic inj_req_ready;
  idscp_pkg::rb_req_t inj_req;
  logic inj_rsp_valid;
  idscp_pkg::rb_rsp_t inj_rsp;
  idscp_pkg::inj_ctrl_t [NumInj-1:0] inj;
  logic [NumInj-1:0] inj_done;
  logic irq;
  logic err_uncorrected;
  logic err_fatal;
  idscp_pkg::err_event_t voter_err;
  // Upset request: each change of upset_stb forces one bit (upset_bit, modulo the register's
  // width) of copy upset_copy (0 a, 1 b, 2 c) of register upset_reg of the upset table, from
  // the falling edge at which it is driven to the next rising edge.
  bit upset_stb;
  int unsigned upset_reg;
  int unsigned upset_copy;
  int unsigned upset_bit;

endinterface
