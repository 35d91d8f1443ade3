// idscp_cc_lsu: data port formatting and routing of the control core.
// Function: drives one of four data ports (TCM, shared register segment, private register
// segment, external memory) with the access held in the writeback register: lane-aligned write
// data (the store value replicated across lanes) and byte enables, size and privilege. Selects
// the response of the same port, reports an error (error or poison) and aligns and extends load
// data (word select by addr[2] on 64-bit ports, byte/halfword by addr[1:0]).
// Latency: combinational; the request valid comes from the writeback state flops, so every port
// is driven from flops. Handshakes: valid/ready requests; responses never back-pressured.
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
    output logic                    grant_o,
    output logic                    rsp_valid_o,
    output logic                    rsp_err_o,
    output idscp_pkg::word_t        load_data_o,
    // Data TCM port
    output logic                    dtcm_req_valid_o,
    input  logic                    dtcm_req_ready_i,
    output idscp_pkg::tcm_req_t     dtcm_req_o,
    input  logic                    dtcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t     dtcm_rsp_i,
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
    input  idscp_pkg::rb_rsp_t      rbp_rsp_i
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_lsu: illegal Cfg")

  logic [7:0] size_mask;
  logic [7:0] be;
  dword_t wdata_lanes;

  always_comb begin
    unique case (size_i)
      MEM_SIZE_B: size_mask = 8'b0000_0001;
      MEM_SIZE_H: size_mask = 8'b0000_0011;
      default:    size_mask = 8'b0000_1111;
    endcase
  end

  assign be = size_mask << addr_i[2:0];

  always_comb begin
    unique case (size_i)
      MEM_SIZE_B: wdata_lanes = {8{wdata_i[7:0]}};
      MEM_SIZE_H: wdata_lanes = {4{wdata_i[15:0]}};
      default:    wdata_lanes = {2{wdata_i}};
    endcase
  end

  // Requests.
  always_comb begin
    dtcm_req_o = '0;
    dtcm_req_o.master = TCM_MST_CC;
    dtcm_req_o.hart = CtrlHartId;
    dtcm_req_o.addr = addr_i;
    dtcm_req_o.op = write_i ? TCM_OP_WRITE : TCM_OP_READ;
    dtcm_req_o.amo = AMO_SWAP;
    dtcm_req_o.be = be;
    dtcm_req_o.wdata = wdata_lanes;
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

  always_comb begin
    rb_req = '0;
    rb_req.master = RB_MST_CC;
    rb_req.hart = CtrlHartId;
    rb_req.addr = addr_i;
    rb_req.write = write_i;
    rb_req.strb = size_mask[3:0] << addr_i[1:0];
    rb_req.wdata = wdata_lanes[31:0];
  end

  assign rbs_req_o = rb_req;
  assign rbp_req_o = rb_req;

  assign dtcm_req_valid_o = req_valid_i && (port_i == DPORT_TCM);
  assign rbs_req_valid_o = req_valid_i && (port_i == DPORT_RBS);
  assign rbp_req_valid_o = req_valid_i && (port_i == DPORT_RBP);
  assign dmem_req_valid_o = req_valid_i && (port_i == DPORT_MEM);

  always_comb begin
    unique case (port_i)
      DPORT_TCM: grant_o = dtcm_req_valid_o && dtcm_req_ready_i;
      DPORT_RBS: grant_o = rbs_req_valid_o && rbs_req_ready_i;
      DPORT_RBP: grant_o = rbp_req_valid_o && rbp_req_ready_i;
      default:   grant_o = dmem_req_valid_o && dmem_req_ready_i;
    endcase
  end

  // Responses.
  word_t rsp_word;

  always_comb begin
    unique case (port_i)
      DPORT_TCM: begin
        rsp_valid_o = rsp_wait_i && dtcm_rsp_valid_i;
        rsp_err_o = dtcm_rsp_i.error || dtcm_rsp_i.poison;
        rsp_word = addr_i[2] ? dtcm_rsp_i.rdata[63:32] : dtcm_rsp_i.rdata[31:0];
      end
      DPORT_RBS: begin
        rsp_valid_o = rsp_wait_i && rbs_rsp_valid_i;
        rsp_err_o = rbs_rsp_i.error;
        rsp_word = rbs_rsp_i.rdata;
      end
      DPORT_RBP: begin
        rsp_valid_o = rsp_wait_i && rbp_rsp_valid_i;
        rsp_err_o = rbp_rsp_i.error;
        rsp_word = rbp_rsp_i.rdata;
      end
      default: begin
        rsp_valid_o = rsp_wait_i && dmem_rsp_valid_i;
        rsp_err_o = dmem_rsp_i.error || dmem_rsp_i.poison;
        rsp_word = addr_i[2] ? dmem_rsp_i.rdata[63:32] : dmem_rsp_i.rdata[31:0];
      end
    endcase
  end

  // Load alignment and extension.
  word_t shifted;

  assign shifted = rsp_word >> {addr_i[1:0], 3'b000};

  always_comb begin
    unique case (size_i)
      MEM_SIZE_B: load_data_o = {{24{!unsigned_i && shifted[7]}}, shifted[7:0]};
      MEM_SIZE_H: load_data_o = {{16{!unsigned_i && shifted[15]}}, shifted[15:0]};
      default:    load_data_o = shifted;
    endcase
  end

  // Tags and routing fields of the responses: one access is outstanding, so they carry nothing.
  logic unused_lsu;
  assign unused_lsu = ^{dtcm_rsp_i.sc_fail, dtcm_rsp_i.tag, dmem_rsp_i.src, dmem_rsp_i.hart,
                        dmem_rsp_i.epoch, dmem_rsp_i.tag, dmem_rsp_i.write, dmem_rsp_i.last};

  `IDSCP_ASSERT_HANDSHAKE(DtcmReqHold, dtcm_req_valid_o, dtcm_req_ready_i, dtcm_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(DmemReqHold, dmem_req_valid_o, dmem_req_ready_i, dmem_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(RbsReqHold, rbs_req_valid_o, rbs_req_ready_i, rbs_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(RbpReqHold, rbp_req_valid_o, rbp_req_ready_i, rbp_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(OnePortValid, {dtcm_req_valid_o, rbs_req_valid_o, rbp_req_valid_o,
                                       dmem_req_valid_o}, clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnexpectedTcmRsp, dtcm_rsp_valid_i |-> (rsp_wait_i && (port_i == DPORT_TCM)),
                clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnexpectedMemRsp, dmem_rsp_valid_i |-> (rsp_wait_i && (port_i == DPORT_MEM)),
                clk_i, rst_ni)

endmodule
