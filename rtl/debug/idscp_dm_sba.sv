// idscp_dm_sba: system bus access of the debug module.
// One access at a time (debug accesses are not throughput-critical) of 8, 16 or 32 bits, routed
// by the address map: ITCM and DTCM through the TCM port (master TCM_MST_EXT), the shared and
// private register segments through the register bus (master RB_MST_DBG; the fabric makes the
// private segment read only), external memory through the AXI manager's debug memory port
// (single beat, machine mode). Other regions (fast page, AXI subordinate block, holes) end at
// once with a bus error. A read starts on a write of SB_ADDR (read-on-address) or a read of
// SB_DATA (read-on-data); a write starts on a write of SB_DATA. With auto-increment the address
// advances by the size after each access. Errors: SB_ERR_BUS (error or poisoned data),
// SB_ERR_ALIGN (misaligned or illegal size: no access), SB_ERR_BUSY (an access requested while
// one is in flight: the new one is dropped). While the error field is not zero no access starts.
// Latency: request one cycle after the APB write; SB_CTRL busy until the response.
// Handshakes: every request holds valid and payload until ready, from flops.
// Clock gating (ClockGating): the registers are clocked through a clock gate open in reset
// (in_reset_q), in an APB access cycle (access_i, from the port's flops) and while an access is in
// flight.
`include "idscp_assert.svh"

module idscp_dm_sba #(
    parameter bit ClockGating = 1'b0  // Cfg.clock_gating
) (
    // Clock and reset; scan-test enable of the clock gate
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    // APB access cycle (PREADY, from flops): the only cycles with register strobes
    input  logic                      access_i,
    // Register access from the APB port (access phase strobes)
    input  logic                [5:0] reg_addr_i,       // offset inside the block at DM_SB_CTRL
    input  logic                      reg_wr_i,
    input  logic                      reg_rd_i,
    input  idscp_pkg::word_t          reg_wdata_i,
    output idscp_pkg::word_t          reg_rdata_o,
    output logic                      reg_hit_o,
    // Register bus requester
    output logic                      rb_req_valid_o,
    input  logic                      rb_req_ready_i,
    output idscp_pkg::rb_req_t        rb_req_o,
    input  logic                      rb_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t        rb_rsp_i,
    // TCM requester
    output logic                      tcm_req_valid_o,
    input  logic                      tcm_req_ready_i,
    output idscp_pkg::tcm_req_t       tcm_req_o,
    input  logic                      tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t       tcm_rsp_i,
    // Memory port into the AXI manager
    output logic                      mem_req_valid_o,
    input  logic                      mem_req_ready_i,
    output idscp_pkg::mem_req_t       mem_req_o,
    input  logic                      mem_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t       mem_rsp_i
);

  import idscp_pkg::*;
  import idscp_dm_pkg::*;

  localparam logic [5:0] OffCtrl = 6'(DM_SB_CTRL - DM_SB_CTRL);
  localparam logic [5:0] OffAddr = 6'(DM_SB_ADDR - DM_SB_CTRL);
  localparam logic [5:0] OffData = 6'(DM_SB_DATA - DM_SB_CTRL);
  localparam logic [1:0] SizeWord = 2'd2;

  typedef enum logic [1:0] {
    PATH_TCM  = 2'd0,
    PATH_RB   = 2'd1,
    PATH_MEM  = 2'd2,
    PATH_NONE = 2'd3
  } sb_path_e;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_REQ  = 2'd1,  // request valid, waiting for ready
    ST_RSP  = 2'd2   // granted, waiting for the response
  } sb_state_e;

  // ------------------------------- registers -------------------------------------------------
  logic      [1:0] size_q;
  logic            auto_incr_q;
  logic            read_on_addr_q;
  logic            read_on_data_q;
  sb_err_e         err_q;
  sb_err_e         err_d;
  addr_t           addr_q;
  addr_t           addr_d;
  word_t           data_q;
  word_t           data_d;
  sb_state_e       state_q;
  sb_state_e       state_d;
  logic            write_q;
  logic            write_d;
  sb_path_e        path_q;
  sb_path_e        path_d;

  logic            sel_ctrl;
  logic            sel_addr;
  logic            sel_data;

  assign sel_ctrl  = reg_addr_i == OffCtrl;
  assign sel_addr  = reg_addr_i == OffAddr;
  assign sel_data  = reg_addr_i == OffData;
  assign reg_hit_o = sel_ctrl || sel_addr || sel_data;

  // ------------------------------- access start ----------------------------------------------
  logic     start_read;
  logic     start_write;
  logic     start;
  addr_t    start_addr;
  logic     misaligned;
  sb_path_e start_path;

  assign start_read  = (reg_wr_i && sel_addr && read_on_addr_q) ||
                       (reg_rd_i && sel_data && read_on_data_q);
  assign start_write = reg_wr_i && sel_data;
  assign start = start_read || start_write;
  // A read on address write uses the address being written.
  assign start_addr = (reg_wr_i && sel_addr) ? reg_wdata_i : addr_q;

  always_comb begin : p_align
    unique case (size_q)
      2'd0:    misaligned = 1'b0;
      2'd1:    misaligned = start_addr[0];
      2'd2:    misaligned = start_addr[1:0] != 2'b00;
      default: misaligned = 1'b1;  // no 64-bit accesses
    endcase
  end

  always_comb begin : p_path
    unique case (decode_region(
        start_addr
    ))
      REGION_ITCM, REGION_DTCM:      start_path = PATH_TCM;
      REGION_SHARED, REGION_PRIVATE: start_path = PATH_RB;
      REGION_EXTERNAL:               start_path = PATH_MEM;
      default:                       start_path = PATH_NONE;
    endcase
  end

  // ------------------------------- response ----------------------------------------------
  logic  rsp_valid;
  logic  rsp_error;
  word_t rsp_word;
  word_t rsp_data;

  always_comb begin : p_rsp
    unique case (path_q)
      PATH_TCM: begin
        rsp_valid = tcm_rsp_valid_i;
        rsp_error = tcm_rsp_i.error || tcm_rsp_i.poison;
        rsp_word  = addr_q[2] ? tcm_rsp_i.rdata[63:32] : tcm_rsp_i.rdata[31:0];
      end
      PATH_RB: begin
        rsp_valid = rb_rsp_valid_i;
        rsp_error = rb_rsp_i.error;
        rsp_word  = rb_rsp_i.rdata;
      end
      default: begin
        rsp_valid = mem_rsp_valid_i;
        rsp_error = mem_rsp_i.error || mem_rsp_i.poison;
        rsp_word  = addr_q[2] ? mem_rsp_i.rdata[63:32] : mem_rsp_i.rdata[31:0];
      end
    endcase
    rsp_valid = rsp_valid && (state_q == ST_RSP);
    rsp_data  = rsp_word >> {addr_q[1:0], 3'b000};
  end

  // ------------------------------- next state ------------------------------------------------
  logic  granted;
  addr_t addr_incr;

  always_comb begin : p_granted
    unique case (path_q)
      PATH_TCM: granted = tcm_req_ready_i;
      PATH_RB:  granted = rb_req_ready_i;
      default:  granted = mem_req_ready_i;
    endcase
  end

  assign addr_incr = addr_q + (addr_t'(1) << size_q);

  always_comb begin : p_next
    state_d = state_q;
    err_d   = err_q;
    addr_d  = addr_q;
    data_d  = data_q;
    write_d = write_q;
    path_d  = path_q;
    if (reg_wr_i && sel_ctrl && (reg_wdata_i[SbErrLo+:2] != 2'b00)) begin
      err_d = SB_ERR_NONE;  // W1C: any set bit clears the field
    end
    // The address and data of an access in flight stay: a write of SB_ADDR or SB_DATA while
    // busy changes neither and sets the busy error below.
    if (reg_wr_i && sel_addr && (state_q == ST_IDLE)) begin
      addr_d = reg_wdata_i;
    end
    if (reg_wr_i && sel_data && (state_q == ST_IDLE)) begin
      data_d = reg_wdata_i;
    end
    if (reg_wr_i && (sel_addr || sel_data) && (state_q != ST_IDLE)) begin
      err_d = SB_ERR_BUSY;
    end
    if (start && (err_q == SB_ERR_NONE)) begin
      if (state_q != ST_IDLE) begin
        err_d = SB_ERR_BUSY;
      end else if (misaligned) begin
        err_d = SB_ERR_ALIGN;
      end else if (start_path == PATH_NONE) begin
        err_d = SB_ERR_BUS;
      end else begin
        state_d = ST_REQ;
        write_d = start_write;
        path_d  = start_path;
      end
    end
    if ((state_q == ST_REQ) && granted) begin
      state_d = ST_RSP;
    end
    if (rsp_valid) begin
      state_d = ST_IDLE;
      if (rsp_error) begin
        err_d = SB_ERR_BUS;
      end else begin
        if (!write_q) begin
          data_d = rsp_data;
        end
        if (auto_incr_q) begin
          addr_d = addr_incr;
        end
      end
    end
  end

  // ------------------------------- clock gate ----------------------------------------------
  // Outside APB access cycles and with no access in flight no register changes
  // (a_gate_complete): the register strobes come only in access cycles, responses only while an
  // access is in flight. The registers hold their values, and so the read data, while the
  // clock is stopped. The gate is open while the reset is asserted (in_reset_q), so that the
  // registers see clock edges in reset: a reset low from power-up has no falling edge, and the
  // simulator then takes their asynchronous reset only at an edge of their clock. in_reset_q is a
  // local flop, set by the reset and cleared at the first edge after the release, so that the
  // reset tree is not a data input of the enable.
  logic cg_en;
  logic clk_gated;

  if (ClockGating) begin : g_cg
    logic in_reset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_reset_q <= 1'b1;
      end else begin
        in_reset_q <= 1'b0;
      end
    end

    assign cg_en = in_reset_q || access_i || (state_q != ST_IDLE);

    idscp_clock_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (cg_en),
        .test_en_i(test_en_i),
        .clk_o    (clk_gated)
    );

    `IDSCP_ASSERT(a_gate_complete,
                  !cg_en |-> (!(reg_wr_i && sel_ctrl) && (state_d == state_q) &&
                                               (err_d == err_q) && (addr_d == addr_q) &&
                                               (data_d == data_q) && (write_d == write_q) &&
                                               (path_d == path_q)),
                  clk_i, rst_ni)
    `IDSCP_COVER(c_gate_wake, !cg_en ##1 cg_en, clk_i, rst_ni)
  end else begin : g_no_cg
    logic unused_cg;
    assign cg_en     = 1'b1;
    assign unused_cg = ^{access_i, test_en_i, cg_en};
    assign clk_gated = clk_i;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      size_q         <= SizeWord;
      auto_incr_q    <= 1'b0;
      read_on_addr_q <= 1'b0;
      read_on_data_q <= 1'b0;
    end else if (reg_wr_i && sel_ctrl) begin
      size_q         <= reg_wdata_i[SbSizeLo+:2];
      auto_incr_q    <= reg_wdata_i[SbAutoIncr];
      read_on_addr_q <= reg_wdata_i[SbReadOnAddr];
      read_on_data_q <= reg_wdata_i[SbReadOnData];
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      err_q   <= SB_ERR_NONE;
      addr_q  <= '0;
      data_q  <= '0;
      write_q <= 1'b0;
      path_q  <= PATH_NONE;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
      addr_q  <= addr_d;
      data_q  <= data_d;
      write_q <= write_d;
      path_q  <= path_d;
    end
  end

  // ------------------------------- requests --------------------------------------------------
  logic   [3:0] word_be;
  dword_t       lane_wdata;

  assign word_be    = ((size_q == 2'd0) ? 4'b0001 : (size_q == 2'd1) ? 4'b0011 : 4'b1111)
                      << addr_q[1:0];
  assign lane_wdata = {2{data_q << {addr_q[1:0], 3'b000}}};

  always_comb begin : p_tcm_req
    tcm_req_o        = '0;
    tcm_req_o.master = TCM_MST_EXT;
    tcm_req_o.hart   = CtrlHartId;
    tcm_req_o.addr   = addr_q;
    tcm_req_o.op     = write_q ? TCM_OP_WRITE : TCM_OP_READ;
    tcm_req_o.be     = addr_q[2] ? {word_be, 4'h0} : {4'h0, word_be};
    tcm_req_o.wdata  = lane_wdata;
  end

  always_comb begin : p_rb_req
    rb_req_o        = '0;
    rb_req_o.master = RB_MST_DBG;
    rb_req_o.hart   = CtrlHartId;
    rb_req_o.addr   = addr_q;
    rb_req_o.write  = write_q;
    rb_req_o.strb   = word_be;
    rb_req_o.wdata  = lane_wdata[31:0];
  end

  always_comb begin : p_mem_req
    mem_req_o            = '0;
    mem_req_o.src        = MEM_SRC_DBG;
    mem_req_o.hart       = CtrlHartId;
    mem_req_o.addr       = addr_q;
    mem_req_o.write      = write_q;
    mem_req_o.size       = size_q;
    mem_req_o.privileged = 1'b1;
    mem_req_o.wdata      = lane_wdata;
    mem_req_o.wstrb      = write_q ? (addr_q[2] ? {word_be, 4'h0} : {4'h0, word_be}) : '0;
  end

  assign tcm_req_valid_o = (state_q == ST_REQ) && (path_q == PATH_TCM);
  assign rb_req_valid_o  = (state_q == ST_REQ) && (path_q == PATH_RB);
  assign mem_req_valid_o = (state_q == ST_REQ) && (path_q == PATH_MEM);

  // ------------------------------- register read ---------------------------------------------
  always_comb begin : p_rdata
    reg_rdata_o = '0;
    if (sel_ctrl) begin
      reg_rdata_o[SbSizeLo+:2]  = size_q;
      reg_rdata_o[SbAutoIncr]   = auto_incr_q;
      reg_rdata_o[SbReadOnAddr] = read_on_addr_q;
      reg_rdata_o[SbReadOnData] = read_on_data_q;
      reg_rdata_o[SbBusy]       = state_q != ST_IDLE;
      reg_rdata_o[SbErrLo+:2]   = err_q;
    end else if (sel_addr) begin
      reg_rdata_o = addr_q;
    end else if (sel_data) begin
      reg_rdata_o = data_q;
    end
  end

  // Response fields that one outstanding access does not need.
  logic unused_rsp;
  assign unused_rsp = ^{tcm_rsp_i.sc_fail, tcm_rsp_i.tag, mem_rsp_i.src, mem_rsp_i.hart,
                        mem_rsp_i.epoch, mem_rsp_i.tag, mem_rsp_i.write, mem_rsp_i.last};

  // ------------------------------- assertions ------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_rb_hs, rb_req_valid_o, rb_req_ready_i, rb_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_mem_hs, mem_req_valid_o, mem_req_ready_i, mem_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_one_req, {tcm_req_valid_o, rb_req_valid_o, mem_req_valid_o}, clk_i,
                        rst_ni)
  `IDSCP_ASSERT(a_tcm_rsp_expected,
                tcm_rsp_valid_i |-> (state_q == ST_RSP) && (path_q == PATH_TCM), clk_i, rst_ni)
  `IDSCP_ASSERT(a_rb_rsp_expected, rb_rsp_valid_i |-> (state_q == ST_RSP) && (path_q == PATH_RB),
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_mem_rsp_expected,
                mem_rsp_valid_i |-> (state_q == ST_RSP) && (path_q == PATH_MEM), clk_i, rst_ni)

endmodule
