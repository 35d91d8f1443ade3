// idscp_top_rcv_csr_inj_probes: probes of top_rcv_csr_inj (idscp_top_rcv_csr_inj_test). Included
// in the module tb_top_tests (harness instance u_tb), after the recovery probes (rcv_cycle, which
// counts clk_core edges after the reset release). They only watch, and only while that test runs
// (rci_test set); no error is planted here (the test arms the injection registers):
// * per compute hart, from its retire records: the MARK(h) stores (cycle and pass), the rollback
//   records (cycle), and every CSR instruction on one of the seven checkpoint CSRs (cycle, CSR
//   number, whether it writes the CSR, the value it read);
// * per compute hart, the seven checkpoint CSR flops of its CSR file (mstatus as MIE and MPIE at
//   their mstatus bit positions), sampled every cycle, so that the test can compare them with the
//   program's values after an escalated restore, which writes no CSR.
typedef class idscp_top_rcv_csr_inj_test;

idscp_top_rcv_csr_inj_test rci_test = null;

localparam logic [31:0] RciMarkBase = 32'h0010_0860;  // IDSCP_MARK(h) = base + 4 h
// CSR numbers of the checkpoint CSR words 0..6 (recovery unit chapter, State per hart): mstatus,
// mie, mtvec, mepc, mcause, mtval, mscratch.
localparam logic [11:0] RciAddr[7] = '{
    12'h300,
    12'h304,
    12'h305,
    12'h341,
    12'h342,
    12'h343,
    12'h340
};

typedef struct {
  longint unsigned cycle;
  int unsigned value;
} rci_mark_t;

typedef struct {
  longint unsigned cycle;
  int unsigned word;  // checkpoint CSR word of the CSR
  bit write;  // the instruction writes the CSR
  logic [31:0] rdata;  // the value it read (rd)
} rci_csr_rec_t;

rci_mark_t rci_marks[MaxHarts][$];
longint unsigned rci_rb_cycles[MaxHarts][$];
rci_csr_rec_t rci_csr_recs[MaxHarts][$];
logic [31:0] rci_flops[MaxHarts][7];

function automatic void rci_probe_clear();
  foreach (rci_marks[h]) begin
    rci_marks[h].delete();
    rci_rb_cycles[h].delete();
    rci_csr_recs[h].delete();
  end
endfunction

// A CSR instruction (SYSTEM, funct3 != 0) on checkpoint CSR word w (returns -1 for any other
// instruction); wr: it writes the CSR (CSRRW and CSRRWI always, the others with rs1 or the
// immediate not 0).
function automatic int rci_ckpt_word(logic [31:0] insn, output bit wr);
  wr = 1'b0;
  if (insn[6:0] != 7'b1110011 || insn[14:12] == 3'b000 || insn[14:12] == 3'b100) return -1;
  wr = (insn[13:12] == 2'b01) || (insn[19:15] != 5'd0);
  foreach (RciAddr[i]) if (insn[31:20] == RciAddr[i]) return i;
  return -1;
endfunction

always @(posedge u_tb.clk_core) begin
  if (rci_test != null && u_tb.sys_if.rst_core_n && u_tb.retire_if.cmp.valid === 1'b1) begin
    idscp_pkg::retire_t r;
    int unsigned h;
    r = u_tb.retire_if.cmp;
    h = r.hart;
    if (h < MaxHarts) begin
      if (r.rollback === 1'b1) begin
        rci_rb_cycles[h].push_back(rcv_cycle);
      end else if (!r.trap) begin
        bit wr;
        int w;
        w = rci_ckpt_word(r.insn, wr);
        if (w >= 0) begin
          rci_csr_rec_t c;
          c.cycle = rcv_cycle;
          c.word  = w;
          c.write = wr;
          c.rdata = r.rd_wdata;
          rci_csr_recs[h].push_back(c);
        end
        if (r.mem_valid && r.mem_write && r.mem_addr == RciMarkBase + 4 * h) begin
          rci_mark_t m;
          m.cycle = rcv_cycle;
          m.value = r.mem_wdata;
          rci_marks[h].push_back(m);
        end
      end
    end
  end
end

// The flops exist only with the recovery unit (and the test needs four harts).
`define RCI_FLOP(gh, name) u_tb.u_dut.u_cmp.u_cp.g_hart[gh].u_csr.name
`define RCI_SAMPLE(gh) \
  begin \
    rci_flops[gh+1][0] <= (32'(`RCI_FLOP(gh, mie_bit_q)) << 3) | \
                          (32'(`RCI_FLOP(gh, mpie_q)) << 7); \
    rci_flops[gh+1][1] <= 32'(`RCI_FLOP(gh, mie_q)); \
    rci_flops[gh+1][2] <= 32'(`RCI_FLOP(gh, mtvec_q)); \
    rci_flops[gh+1][3] <= 32'(`RCI_FLOP(gh, mepc_q)); \
    rci_flops[gh+1][4] <= 32'(`RCI_FLOP(gh, mcause_q)); \
    rci_flops[gh+1][5] <= 32'(`RCI_FLOP(gh, mtval_q)); \
    rci_flops[gh+1][6] <= 32'(`RCI_FLOP(gh, mscratch_q)); \
  end

if (RcvCfg.recovery && RcvCfg.num_cmp_harts >= 4) begin : g_rci
  always @(posedge u_tb.clk_core) begin
    if (rci_test != null) begin
      `RCI_SAMPLE(0)
      `RCI_SAMPLE(1)
      `RCI_SAMPLE(2)
      `RCI_SAMPLE(3)
    end
  end
end

`undef RCI_SAMPLE
`undef RCI_FLOP
