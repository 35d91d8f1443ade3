// idscp_top_rcv_csr_probes: probes of top_rcv_csr (idscp_top_rcv_csr_test). Included in the
// module tb_top_tests (harness instance u_tb), after the recovery probes (rcv_cycle, which
// counts clk_core edges after the reset release). They only act while that test runs
// (rcsr_test set):
// * upsets at the test's request: at the first record of hart rcsr_hart that is its MARK(h)
//   store (the start of a CRC pass of rcv_csr.c) after the request, one bit of one writable CSR
//   flop of the hart is inverted by a force for one clk_core cycle; the flop keeps the inverted
//   value (it is written only by the CSR instructions, traps, MRET and the restore);
// * errors planted in the recovery unit's checkpoint copy of the CSRs at the same point: the
//   codeword bits of one copy word given by a mask inverted by a force for one cycle (the copy
//   keeps them until its next write);
// * per compute hart: the cycles of its CSR read records (csrr of the seven checkpoint CSRs) and
//   of its rollback records, so that the test can check that no CSR read lay between an upset
//   and its rollback.
typedef class idscp_top_rcv_csr_test;

idscp_top_rcv_csr_test rcsr_test = null;

localparam realtime RcsrEdgeDelay = 0.1ns;
localparam realtime RcsrHold = 2.3ns;  // clk_core period 2.5 ns
localparam logic [31:0] RcsrMarkBase = 32'h0010_0860;  // IDSCP_MARK(h) = base + 4 h

// CSR numbers of the upsets, in the order of the checkpoint's CSR words (recovery unit chapter,
// State per hart): mstatus (the MPIE flop), mie, mtvec, mepc, mcause, mtval, mscratch.
localparam int RcsrMstatus = 0;
localparam int RcsrMie = 1;
localparam int RcsrMtvec = 2;
localparam int RcsrMepc = 3;
localparam int RcsrMcause = 4;
localparam int RcsrMtval = 5;
localparam int RcsrMscratch = 6;
localparam logic [11:0] RcsrAddr[7] = '{
    12'h300,
    12'h304,
    12'h305,
    12'h341,
    12'h342,
    12'h343,
    12'h340
};

// Request: hart (0: none), CSR number (-1: none) and bit, copy word (-1: none) and the mask of
// its codeword bits; done with the cycle of the upset.
int unsigned rcsr_hart = 0;
int rcsr_csr = -1;
int unsigned rcsr_bit = 0;
int rcsr_word = -1;
logic [38:0] rcsr_mask = '0;
bit rcsr_armed = 1'b0;
bit rcsr_done = 1'b0;
longint unsigned rcsr_cycle = 0;
logic [31:0] rcsr_before = '0;  // the flop's value before the upset

longint unsigned rcsr_reads[MaxHarts][$];
longint unsigned rcsr_rb_cycles[MaxHarts][$];

function automatic void rcsr_probe_clear();
  rcsr_hart  = 0;
  rcsr_csr   = -1;
  rcsr_word  = -1;
  rcsr_armed = 1'b0;
  rcsr_done  = 1'b0;
  foreach (rcsr_reads[h]) begin
    rcsr_reads[h].delete();
    rcsr_rb_cycles[h].delete();
  end
endfunction

// A CSR instruction (SYSTEM, funct3 != 0) on one of the seven checkpoint CSRs.
function automatic bit rcsr_is_ckpt_csr(logic [31:0] insn);
  if (insn[6:0] != 7'b1110011 || insn[14:12] == 3'b000) return 1'b0;
  foreach (RcsrAddr[i]) if (insn[31:20] == RcsrAddr[i]) return 1'b1;
  return 1'b0;
endfunction

always @(posedge u_tb.clk_core) begin
  if (rcsr_test != null && u_tb.sys_if.rst_core_n && u_tb.retire_if.cmp.valid === 1'b1) begin
    idscp_pkg::retire_t r;
    int unsigned h;
    r = u_tb.retire_if.cmp;
    h = r.hart;
    if (h < MaxHarts) begin
      if (r.rollback === 1'b1) rcsr_rb_cycles[h].push_back(rcv_cycle);
      else if (!r.trap && rcsr_is_ckpt_csr(r.insn)) rcsr_reads[h].push_back(rcv_cycle);
      if (rcsr_hart == h && !rcsr_armed && !rcsr_done && r.rollback !== 1'b1 && !r.trap &&
          r.mem_valid && r.mem_write && r.mem_addr == RcsrMarkBase + 4 * h)
        rcsr_armed = 1'b1;
    end
  end
end

// The flops and the copy exist only with the recovery unit (and the test needs four harts): the
// upsets and the samples are built for such a configuration only.
logic [31:0] rcsr_mtvec[MaxHarts];  // mtvec and mscratch of each hart, sampled every cycle
logic [31:0] rcsr_mscratch[MaxHarts];

// The flop of CSR c of hart index gh (constant), inverted at bit b for one cycle.
`define RCSR_FLOP(gh, name) u_tb.u_dut.u_cmp.u_cp.g_hart[gh].u_csr.name
`define RCSR_UPSET(gh, name) \
  begin \
    logic [31:0] v; \
    v = 32'(`RCSR_FLOP(gh, name)); \
    rcsr_before = v; \
    v[b] = ~v[b]; \
    force `RCSR_FLOP(gh, name) = v[$bits(`RCSR_FLOP(gh, name))-1:0]; \
    #(RcsrHold); \
    release `RCSR_FLOP(gh, name); \
  end
`define RCSR_UPSET_HART(gh) \
  case (c) \
    RcsrMstatus:  `RCSR_UPSET(gh, mpie_q) \
    RcsrMie:      `RCSR_UPSET(gh, mie_q) \
    RcsrMtvec:    `RCSR_UPSET(gh, mtvec_q) \
    RcsrMepc:     `RCSR_UPSET(gh, mepc_q) \
    RcsrMcause:   `RCSR_UPSET(gh, mcause_q) \
    RcsrMtval:    `RCSR_UPSET(gh, mtval_q) \
    RcsrMscratch: `RCSR_UPSET(gh, mscratch_q) \
    default: ; \
  endcase
// The copy words of hart index gh (constant): word w inverted at the bits of m for one cycle.
`define RCSR_COPY(gh) u_tb.u_dut.u_cmp.u_cp.g_rcv.u_rcv.g_hart[gh].u_csr_ckpt.copy_q
`define RCSR_PLANT(gh) \
  begin \
    logic [6:0][38:0] v; \
    v = `RCSR_COPY(gh); \
    v[w] = v[w] ^ m; \
    force `RCSR_COPY(gh) = v; \
    #(RcsrHold); \
    release `RCSR_COPY(gh); \
  end

if (RcvCfg.recovery && RcvCfg.num_cmp_harts >= 4) begin : g_rcsr
  task automatic upset_csr(int unsigned h, int c, int unsigned b);
    case (h)
      1: `RCSR_UPSET_HART(0)
      2: `RCSR_UPSET_HART(1)
      3: `RCSR_UPSET_HART(2)
      4: `RCSR_UPSET_HART(3)
      default: ;
    endcase
  endtask

  task automatic plant_copy(int unsigned h, int unsigned w, logic [38:0] m);
    case (h)
      1: `RCSR_PLANT(0)
      2: `RCSR_PLANT(1)
      3: `RCSR_PLANT(2)
      4: `RCSR_PLANT(3)
      default: ;
    endcase
  endtask

  always @(posedge u_tb.clk_core) begin
    rcsr_mtvec[1] <= `RCSR_FLOP(0, mtvec_q);
    rcsr_mtvec[2] <= `RCSR_FLOP(1, mtvec_q);
    rcsr_mtvec[3] <= `RCSR_FLOP(2, mtvec_q);
    rcsr_mtvec[4] <= `RCSR_FLOP(3, mtvec_q);
    rcsr_mscratch[1] <= `RCSR_FLOP(0, mscratch_q);
    rcsr_mscratch[2] <= `RCSR_FLOP(1, mscratch_q);
    rcsr_mscratch[3] <= `RCSR_FLOP(2, mscratch_q);
    rcsr_mscratch[4] <= `RCSR_FLOP(3, mscratch_q);
  end

  // The upsets run in this module's process (a force from a class task would make the forced
  // variable a target of blocking assignments for Verilator).
  initial begin
    forever begin
      wait (rcsr_armed);
      @(posedge u_tb.clk_core);
      #(RcsrEdgeDelay);
      rcsr_cycle = rcv_cycle;
      fork
        if (rcsr_csr >= 0) upset_csr(rcsr_hart, rcsr_csr, rcsr_bit);
        if (rcsr_word >= 0) plant_copy(rcsr_hart, rcsr_word, rcsr_mask);
      join
      rcsr_armed = 1'b0;
      rcsr_done  = 1'b1;
    end
  end
end

`undef RCSR_PLANT
`undef RCSR_COPY
`undef RCSR_UPSET_HART
`undef RCSR_UPSET
`undef RCSR_FLOP
