// idscp_mbist_ctrl: memory built-in self-test controller (Cfg.mbist), one per complex.
// Function: runs March C- (elements 0..5) and/or the checkerboard (elements 6..10) on the
// selected arrays in parallel, one operation a cycle broadcast to every collar over the word
// addresses 0..D-1 (D = the deepest present array); records per array the first failing read
// (address, lowest failing bit, element) and later failures. Started by the strap in the first
// cycle after reset (algorithm 2, every present array; cc_hold_o holds the control core during
// that run) or by an APB write of MBIST_CTRL while
// the control core is held by the boot hold (hold_ok_i); other starts are refused. Registers:
// the APB debug window (CTRL and SEL writable; read data and hit combinational from flops, in
// the setup cycle) and the read-only private-segment block (answer in the next cycle).
// Latency: busy for MbistFenceCycles + P * D + MbistRspLatency + 1 cycles from the cycle after
// the start (P operations per address); the fence (request sel) is held for all of them.
// Handshakes: register bus valid/ready (ready = 1), response valid only.
`include "idscp_assert.svh"

module idscp_mbist_ctrl #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    // Strap (static while in reset) and the boot-hold state of the control core
    input  logic                                                              strap_i,
    input  logic                                                              hold_ok_i,
    // Collars: broadcast request, one response per array
    output idscp_mbist_pkg::mbist_req_t                                       bist_req_o,
    input  idscp_mbist_pkg::mbist_rsp_t [idscp_mbist_pkg::NumMbistArrays-1:0] bist_rsp_i,
    // The strap's run is in progress: the control core is held
    output logic                                                              cc_hold_o,
    // APB debug window 0x400..0x4FF: offset, write, data, strobes at the end of the access
    // cycle; read data and hit of the offset
    input  logic                        [                                7:0] dbg_addr_i,
    input  logic                                                              dbg_wr_i,
    input  idscp_pkg::word_t                                                  dbg_wdata_i,
    input  logic                        [                                3:0] dbg_strb_i,
    output idscp_pkg::word_t                                                  dbg_rdata_o,
    output logic                                                              dbg_hit_o,
    // Register bus, private-segment block BLK_MBIST (read only)
    input  logic                                                              rb_req_valid_i,
    output logic                                                              rb_req_ready_o,
    input  idscp_pkg::rb_req_t                                                rb_req_i,
    output logic                                                              rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                                                rb_rsp_o
);

  import idscp_pkg::*;
  import idscp_mbist_pkg::*;

  localparam int unsigned NumArr = NumMbistArrays;
  localparam logic [NumArr-1:0] Present = array_present(Cfg);
  localparam int unsigned Depth = max_depth(Cfg);
  localparam int unsigned DrainCycles = MbistRspLatency + 1;
  localparam int unsigned CntW = 3;
  localparam int unsigned PipeLen = MbistRspLatency;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg) && mbist_cfg_check(Cfg),
                       "idscp_mbist_ctrl: illegal configuration")
  `IDSCP_STATIC_ASSERT(g_cnt_check, (MbistFenceCycles < (1 << CntW)) && (DrainCycles < (1 << CntW)),
                       "idscp_mbist_ctrl: phase counter width")

  // Register offsets inside the block (the APB window and BLK_MBIST).
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegStatus = 8'h04;
  localparam logic [7:0] RegSel = 8'h08;
  localparam logic [7:0] RegResult = 8'h10;  // + 8k; FAIL_BIT at + 8k + 4

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_FENCE = 2'd1,
    ST_RUN   = 2'd2,
    ST_DRAIN = 2'd3
  } state_e;

  typedef logic [MbistAddrW-1:0] maddr_t;

  // ---------------------------------------------------------------------------------------------
  // Element table
  // ---------------------------------------------------------------------------------------------
  function automatic logic elem_down(mbist_elem_e e);
    return (e == MB_EL_DR0W1) || (e == MB_EL_DR1W0);
  endfunction

  function automatic logic elem_two(mbist_elem_e e);
    return (e == MB_EL_R0W1) || (e == MB_EL_R1W0) || (e == MB_EL_DR0W1) || (e == MB_EL_DR1W0);
  endfunction

  // First operation of an element (phase 0) is a read unless the element only writes.
  function automatic logic elem_first_write(mbist_elem_e e);
    return (e == MB_EL_W0) || (e == MB_EL_WP) || (e == MB_EL_WN) || (e == MB_EL_CLEAR);
  endfunction

  // Background of the element's operation: phase 0 (the read, or the only write) and phase 1.
  function automatic mbist_bg_e elem_bg(mbist_elem_e e, logic phase);
    unique case (e)
      MB_EL_W0, MB_EL_R0, MB_EL_CLEAR: return MB_BG_ZERO;
      MB_EL_R0W1, MB_EL_DR0W1:         return phase ? MB_BG_ONE : MB_BG_ZERO;
      MB_EL_R1W0, MB_EL_DR1W0:         return phase ? MB_BG_ZERO : MB_BG_ONE;
      MB_EL_WP, MB_EL_RP:              return MB_BG_CHECKER;
      MB_EL_WN, MB_EL_RN:              return MB_BG_CHECKER_N;
      default:                         return MB_BG_ZERO;
    endcase
  endfunction

  function automatic logic [MaxCodeW-1:0] pattern(mbist_bg_e bg, logic addr0);
    logic [MaxCodeW-1:0] p;
    for (int unsigned i = 0; i < MaxCodeW; i++) begin
      unique case (bg)
        MB_BG_ZERO:    p[i] = 1'b0;
        MB_BG_ONE:     p[i] = 1'b1;
        MB_BG_CHECKER: p[i] = (i % 2 == 1) ^ addr0;
        default:       p[i] = !((i % 2 == 1) ^ addr0);
      endcase
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers written by the APB port
  // ---------------------------------------------------------------------------------------------
  logic                    cfg_all_q;
  mbist_alg_e              cfg_alg_q;
  logic       [NumArr-1:0] cfg_sel_q;
  logic                    wr_ctrl;
  logic                    wr_sel;
  logic                    dbg_start;

  assign wr_ctrl   = dbg_wr_i && (dbg_addr_i == RegCtrl);
  assign wr_sel    = dbg_wr_i && (dbg_addr_i == RegSel);
  assign dbg_start = wr_ctrl && dbg_strb_i[0] && dbg_wdata_i[0];

  logic                    refuse;
  logic                    accept;
  logic                    strap_run;
  logic       [NumArr-1:0] start_sel;
  mbist_alg_e              start_alg;
  logic                    busy;
  logic                    strap_seen_q;

  // CTRL and SEL keep their values while a run is busy (a write then is refused or ignored).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_all_q <= 1'b0;
      cfg_alg_q <= MB_ALG_MARCH;
      cfg_sel_q <= '0;
    end else if (!busy) begin
      if (wr_ctrl && dbg_strb_i[0]) begin
        cfg_all_q <= dbg_wdata_i[1];
        cfg_alg_q <= mbist_alg_e'(dbg_wdata_i[5:4]);
      end
      if (wr_sel) begin
        for (int unsigned b = 0; b < 4; b++) begin
          for (int unsigned i = 8 * b; (i < 8 * b + 8) && (i < NumArr); i++) begin
            if (dbg_strb_i[b]) begin
              cfg_sel_q[i] <= dbg_wdata_i[i] && Present[i];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Start: the strap in the first cycle after reset, or an accepted APB start
  // ---------------------------------------------------------------------------------------------
  logic       [NumArr-1:0] dbg_sel;
  mbist_alg_e              dbg_alg;

  // The start write's own alg and all values apply.
  assign dbg_alg = dbg_strb_i[0] ? mbist_alg_e'(dbg_wdata_i[5:4]) : cfg_alg_q;
  assign dbg_sel = (dbg_strb_i[0] ? dbg_wdata_i[1] : cfg_all_q) ? Present : cfg_sel_q;

  assign strap_run = !strap_seen_q && strap_i;
  assign refuse = dbg_start && !strap_run &&
      (busy || !hold_ok_i || (dbg_alg == MB_ALG_RESERVED) || (dbg_sel == '0));
  assign accept = strap_run || (dbg_start && !refuse);
  assign start_sel = strap_run ? Present : dbg_sel;
  assign start_alg = strap_run ? MB_ALG_BOTH : dbg_alg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strap_seen_q <= 1'b0;
    end else begin
      strap_seen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequencer: state, phase counter, element, address, operation phase
  // ---------------------------------------------------------------------------------------------
  state_e                   state_q;
  state_e                   state_d;
  logic        [  CntW-1:0] cnt_q;
  logic        [  CntW-1:0] cnt_d;
  mbist_elem_e              elem_q;
  mbist_elem_e              elem_d;
  mbist_elem_e              last_elem_q;
  maddr_t                   addr_q;
  maddr_t                   addr_d;
  logic                     phase_q;
  logic                     phase_d;
  logic        [NumArr-1:0] run_sel_q;
  logic                     op_valid;
  logic                     op_we;
  logic                     addr_last;
  logic                     op_last;

  assign busy = (state_q != ST_IDLE);

  // Hold of the control core during the strap's run. It needs the flag and the busy state
  // together, and the flag clears whenever no run is busy, so a single upset of either flop
  // never stops a running control core (a debug-port run starts only while it is held anyway).
  // The control core's fetch enable is sticky from its first cycle out of reset, so the strap
  // cycle itself (before the flag and busy are set) holds it directly.
  logic strap_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strap_hold_q <= 1'b0;
    end else begin
      strap_hold_q <= strap_run || (strap_hold_q && busy);
    end
  end

  assign cc_hold_o = strap_run || (strap_hold_q && busy);

  assign op_valid = (state_q == ST_RUN);
  assign op_we = elem_first_write(elem_q) || phase_q;
  assign addr_last = elem_down(elem_q) ? (addr_q == '0) : (addr_q == maddr_t'(Depth - 1));
  // The last operation at an address: the only one, or the write of a two-operation element.
  assign op_last = !elem_two(elem_q) || phase_q;

  always_comb begin
    state_d = state_q;
    cnt_d   = cnt_q;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          state_d = ST_FENCE;
          cnt_d   = '0;
        end
      end
      ST_FENCE: begin
        cnt_d = cnt_q + 1'b1;
        if (cnt_q == CntW'(MbistFenceCycles - 1)) begin
          state_d = ST_RUN;
          cnt_d   = '0;
        end
      end
      ST_RUN: begin
        if (op_last && addr_last && (elem_q == last_elem_q)) begin
          state_d = ST_DRAIN;
        end
      end
      default: begin
        cnt_d = cnt_q + 1'b1;
        if (cnt_q == CntW'(DrainCycles - 1)) begin
          state_d = ST_IDLE;
        end
      end
    endcase
  end

  // Element, address and phase of the next operation.
  always_comb begin
    elem_d  = elem_q;
    addr_d  = addr_q;
    phase_d = phase_q;
    if ((state_q == ST_IDLE) && accept) begin
      elem_d  = (start_alg == MB_ALG_CHECKER) ? MB_EL_WP : MB_EL_W0;
      addr_d  = '0;
      phase_d = 1'b0;
    end else if (op_valid) begin
      if (!op_last) begin
        phase_d = 1'b1;
      end else begin
        phase_d = 1'b0;
        if (addr_last) begin
          elem_d = mbist_elem_e'(elem_q + 1'b1);
          addr_d = elem_down(mbist_elem_e'(elem_q + 1'b1)) ? maddr_t'(Depth - 1) : '0;
        end else begin
          addr_d = elem_down(elem_q) ? addr_q - 1'b1 : addr_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      cnt_q <= '0;
      elem_q <= MB_EL_W0;
      last_elem_q <= MB_EL_R0;
      addr_q <= '0;
      phase_q <= 1'b0;
      run_sel_q <= '0;
    end else begin
      state_q <= state_d;
      cnt_q   <= cnt_d;
      elem_q  <= elem_d;
      addr_q  <= addr_d;
      phase_q <= phase_d;
      if ((state_q == ST_IDLE) && accept) begin
        last_elem_q <= (start_alg == MB_ALG_MARCH) ? MB_EL_R0 : MB_EL_CLEAR;
        run_sel_q   <= start_sel;
      end else if (state_d == ST_IDLE) begin
        run_sel_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request register and the operation pipeline (address and element of each compared read)
  // ---------------------------------------------------------------------------------------------
  logic   [  NumArr-1:0]            req_sel_q;
  logic                             req_valid_q;
  logic                             req_we_q;
  maddr_t                           req_addr_q;
  logic   [MaxCodeW-1:0]            req_wdata_q;
  maddr_t [ PipeLen-1:0]            pipe_addr_q;
  logic   [ PipeLen-1:0][ElemW-1:0] pipe_elem_q;
  logic   [   ElemW-1:0]            req_elem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sel_q   <= '0;
      req_valid_q <= 1'b0;
    end else begin
      // The selection reaches the collars only while a run is busy (an upset of run_sel_q
      // while idle fences nothing).
      req_sel_q   <= busy ? run_sel_q : '0;
      req_valid_q <= op_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid) begin
      req_we_q    <= op_we;
      req_addr_q  <= addr_q;
      req_wdata_q <= pattern(elem_bg(elem_q, phase_q), addr_q[0]);
      req_elem_q  <= elem_q;
    end
  end

  // The pipeline follows the collars' latency: stage PipeLen-1 is the response's operation.
  always_ff @(posedge clk_i) begin
    pipe_addr_q <= {pipe_addr_q[PipeLen-2:0], req_addr_q};
    pipe_elem_q <= {pipe_elem_q[PipeLen-2:0], req_elem_q};
  end

  always_comb begin
    bist_req_o       = '0;
    bist_req_o.sel   = req_sel_q;
    bist_req_o.valid = req_valid_q;
    bist_req_o.we    = req_we_q;
    bist_req_o.addr  = req_addr_q;
    bist_req_o.wdata = req_wdata_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------------------------
  logic   [NumArr-1:0]              tested_q;
  logic   [NumArr-1:0]              fail_q;
  logic   [NumArr-1:0]              more_q;
  maddr_t [NumArr-1:0]              fail_addr_q;
  logic   [NumArr-1:0][BitIdxW-1:0] fail_bit_q;
  logic   [NumArr-1:0][  ElemW-1:0] fail_elem_q;
  logic                             done_q;
  logic                             any_fail_q;
  logic                             refused_q;
  logic                             strap_q;
  logic                             run_end;
  logic   [NumArr-1:0]              first_fail;
  maddr_t                           rsp_addr;
  logic   [ ElemW-1:0]              rsp_elem;

  assign run_end  = (state_q == ST_DRAIN) && (state_d == ST_IDLE);
  assign rsp_addr = pipe_addr_q[PipeLen-1];
  assign rsp_elem = pipe_elem_q[PipeLen-1];

  logic [NumArr-1:0] rsp_fail;
  logic [NumArr-1:0] rsp_valid;

  for (genvar k = 0; k < NumArr; k++) begin : g_res
    // Responses count only during a run (an upset response flop outside one records nothing).
    assign rsp_valid[k]  = bist_rsp_i[k].valid;
    assign rsp_fail[k]   = bist_rsp_i[k].valid && bist_rsp_i[k].fail && busy;
    assign first_fail[k] = rsp_fail[k] && !fail_q[k];
  end

  // Status and per-array flags (control state).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tested_q   <= '0;
      fail_q     <= '0;
      more_q     <= '0;
      done_q     <= 1'b0;
      any_fail_q <= 1'b0;
      refused_q  <= 1'b0;
      strap_q    <= 1'b0;
    end else begin
      if (accept) begin
        tested_q   <= start_sel;
        fail_q     <= '0;
        more_q     <= '0;
        done_q     <= 1'b0;
        any_fail_q <= 1'b0;
        refused_q  <= 1'b0;
        strap_q    <= strap_run;
      end else begin
        if (refuse) begin
          refused_q <= 1'b1;
        end
        for (int unsigned k = 0; k < NumArr; k++) begin
          if (rsp_fail[k]) begin
            fail_q[k] <= 1'b1;
            more_q[k] <= more_q[k] || fail_q[k];
          end
        end
        // The last read's response arrives in the run's last cycle.
        if (run_end) begin
          done_q     <= 1'b1;
          any_fail_q <= (|fail_q) || (|rsp_fail);
        end
      end
    end
  end

  // First failing read of each array (datapath, cleared with the flags at a start).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_addr_q <= '0;
      fail_bit_q  <= '0;
      fail_elem_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumArr; k++) begin
        if (accept) begin
          fail_addr_q[k] <= '0;
          fail_bit_q[k]  <= '0;
          fail_elem_q[k] <= '0;
        end else if (first_fail[k]) begin
          fail_addr_q[k] <= rsp_addr;
          fail_bit_q[k]  <= bist_rsp_i[k].fail_bit;
          fail_elem_q[k] <= rsp_elem;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register read (both ports)
  // ---------------------------------------------------------------------------------------------
  word_t              ctrl_word;
  word_t              status_word;
  word_t              sel_word;
  word_t [NumArr-1:0] result_word;
  word_t [NumArr-1:0] fail_bit_word;

  always_comb begin
    ctrl_word = '0;
    ctrl_word[1] = cfg_all_q;
    ctrl_word[5:4] = cfg_alg_q;
    status_word = '0;
    status_word[0] = busy;
    status_word[1] = done_q;
    status_word[2] = any_fail_q;
    status_word[3] = refused_q;
    status_word[4] = strap_q;
    status_word[23:16] = 8'(NumArr);
    sel_word = word_t'(cfg_sel_q);
  end

  for (genvar k = 0; k < NumArr; k++) begin : g_res_word
    always_comb begin
      result_word[k] = '0;
      result_word[k][0] = Present[k];
      result_word[k][1] = tested_q[k];
      result_word[k][2] = fail_q[k];
      result_word[k][31:16] = 16'(fail_addr_q[k]);
      fail_bit_word[k] = '0;
      fail_bit_word[k][BitIdxW-1:0] = fail_bit_q[k];
      fail_bit_word[k][19:16] = fail_elem_q[k];
      fail_bit_word[k][31] = more_q[k];
    end
  end

  // Offset decode: the header words, then RESULT and FAIL_BIT of array k at 0x10 + 8k. The block
  // bits above the 256-byte window and the byte bits are part of every select, in parallel with
  // the word decode, so an offset that names no register gives hit 0 and data 0.
  function automatic logic [32:0] reg_pick(logic [RegBlockBits-1:0] off, word_t ctrl, word_t status,
                                           word_t sel, word_t [NumArr-1:0] res,
                                           word_t [NumArr-1:0] fbit);
    word_t d;
    logic  hit;
    logic  word_ok;
    d       = '0;
    hit     = 1'b0;
    word_ok = (off[RegBlockBits-1:8] == '0) && (off[1:0] == 2'b00);
    if (word_ok) begin
      if (off[7:0] == RegCtrl) begin
        d   = ctrl;
        hit = 1'b1;
      end else if (off[7:0] == RegStatus) begin
        d   = status;
        hit = 1'b1;
      end else if (off[7:0] == RegSel) begin
        d   = sel;
        hit = 1'b1;
      end else if (off[7:0] >= RegResult) begin
        for (int unsigned k = 0; k < NumArr; k++) begin
          if (off[7:3] == 5'(k + 2)) begin
            d   = off[2] ? fbit[k] : res[k];
            hit = 1'b1;
          end
        end
      end
    end
    return {hit, d};
  endfunction

  assign {dbg_hit_o, dbg_rdata_o} = reg_pick(
      RegBlockBits'(dbg_addr_i), ctrl_word, status_word, sel_word, result_word, fail_bit_word
  );

  logic                       rb_rsp_valid_q;
  rb_rsp_t                    rb_rsp_q;
  logic    [            32:0] rb_read;
  logic    [RegBlockBits-1:0] rb_off;

  // A byte or halfword access reaches the word that holds it (register-bus rule).
  assign rb_off = {rb_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign rb_read = reg_pick(rb_off, ctrl_word, status_word, sel_word, result_word, fail_bit_word);
  assign rb_req_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_rsp_valid_q <= 1'b0;
    end else begin
      rb_rsp_valid_q <= rb_req_valid_i;
    end
  end

  // Every write and every offset that names no register answers with error and read data 0
  // (the decode's data is 0 when it does not hit).
  always_ff @(posedge clk_i) begin
    if (rb_req_valid_i) begin
      rb_rsp_q.error <= rb_req_i.write || !rb_read[32];
      rb_rsp_q.rdata <= rb_req_i.write ? '0 : rb_read[31:0];
    end
  end

  assign rb_rsp_valid_o = rb_rsp_valid_q;

  // The block decodes the offset only; the master, hart, strobes and data do not matter.
  logic unused_rb;
  assign unused_rb = ^{rb_req_i.master, rb_req_i.hart, rb_req_i.addr[AddrW-1:RegBlockBits],
                       rb_req_i.addr[1:0], rb_req_i.strb, rb_req_i.wdata};
  assign rb_rsp_o = rb_rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_sel_present, busy, (run_sel_q & ~Present) == '0, clk_i, rst_ni)
  // The selection is static through a run.
  `IDSCP_ASSERT(a_sel_static, (busy && $past(busy)) |-> $stable(run_sel_q), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_start_busy, busy, !accept, clk_i, rst_ni)
  // Responses arrive only during a run, and only from tested arrays.
  `IDSCP_ASSERT_IMPLY(a_rsp_in_run, rsp_valid != '0, busy, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rsp_tested, rsp_valid != '0, (rsp_valid & ~run_sel_q) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_known, rsp_valid, clk_i, rst_ni)
  // An error answer and a miss of the APB window carry read data 0.
  `IDSCP_ASSERT_IMPLY(a_rb_err_zero, rb_rsp_valid_o && rb_rsp_o.error, rb_rsp_o.rdata == '0, clk_i,
                      rst_ni)
  `IDSCP_ASSERT_IMPLY(a_dbg_miss_zero, !dbg_hit_o, dbg_rdata_o == '0, clk_i, rst_ni)

endmodule
