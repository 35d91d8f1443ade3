// idscp_rcv_csr_ckpt: the CSR part of one compute hart's checkpoint (recovery unit): mstatus
// (MIE, MPIE), mie, mtvec, mepc, mcause, mtval and mscratch as seven (39,32) SECDED words in
// flops. A write of these CSRs (chg_i, per word, from the CSR file in the cycle after it) marks
// the copy stale; in the cycle after the next commit point (bnd_i) the seven words are encoded
// from the CSR flops (csr_i) and written at once. Error injection (inj_i, the EMU's register of
// the copy): an armed control flips its codeword bits in one word of the next copy write, the
// lowest word written since the previous copy (word 0 for the rewrite after a restore);
// inj_done_o pulses in that write's cycle. Restore: rs_i (the rollback's read of checkpoint row
// 0, cycle a) decodes the words and writes their corrected data bits back into the copy; their
// errors are registered for cycle a + 1 (ce_o: a single-bit error, corrected; de_o: a
// double-bit error; word_o: the lowest word with that error, held until the next restore), and
// in cycle a + 1 we_o writes the data bits of the copy into the CSR file unless a word has a
// double-bit error. The cycle after that write the copy is rewritten from the restored CSRs.
// Latency: snapshot one cycle after the commit point; restore write one cycle after rs_i.
// Every output but inj_done_o is a flop or an AND of two flops (no decoder between the copy and
// the CSR file); inj_done_o is a few gates after flops.
`include "idscp_assert.svh"

module idscp_rcv_csr_ckpt (
    // Clock and reset
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      restart_i,
    // CSR flops of the hart, and the write of one of them in the cycle before
    input  idscp_rcv_pkg::rcv_csr_t                                   csr_i,
    input  logic                    [idscp_rcv_pkg::CkptCsrWords-1:0] chg_i,
    // Commit point of the hart (declared in this cycle); of it a point before the W record
    input  logic                                                      bnd_i,
    input  logic                                                      pre_i,
    // Restore: the rollback reads checkpoint row 0 in this cycle
    input  logic                                                      rs_i,
    // Restore write into the CSR file, and the words' errors (cycle after rs_i)
    output logic                                                      we_o,
    output idscp_rcv_pkg::rcv_csr_t                                   csr_o,
    output logic                                                      ce_o,
    output logic                                                      de_o,
    output logic                    [                            2:0] word_o,
    // Error injection (EMU injection register of the copy) and its done pulse
    input  idscp_pkg::inj_ctrl_t                                      inj_i,
    output logic                                                      inj_done_o
);

  import idscp_pkg::*;
  import idscp_rcv_pkg::*;
  import idscp_secded_pkg::CodeWidth;
  import idscp_secded_pkg::CheckWidth;
  import idscp_secded_pkg::DataWidth;

  typedef logic [CodeWidth-1:0] code_t;

  // ------------------------------------------------------------------ words
  word_t [CkptCsrWords-1:0] wdata;
  code_t [CkptCsrWords-1:0] wcode;
  code_t [CkptCsrWords-1:0] copy_q;
  word_t [CkptCsrWords-1:0] rdata;
  logic  [CkptCsrWords-1:0] single;
  logic  [CkptCsrWords-1:0] double;

  always_comb begin
    wdata = '0;
    wdata[CkptCsrMstatus][CkptMstatusMie] = csr_i.mie_bit;
    wdata[CkptCsrMstatus][CkptMstatusMpie] = csr_i.mpie;
    wdata[CkptCsrMie] = csr_i.mie;
    wdata[CkptCsrMtvec] = csr_i.mtvec;
    wdata[CkptCsrMepc] = csr_i.mepc;
    wdata[CkptCsrMcause] = csr_i.mcause;
    wdata[CkptCsrMtval] = csr_i.mtval;
    wdata[CkptCsrMscratch] = csr_i.mscratch;
  end

  for (genvar w = 0; w < CkptCsrWords; w++) begin : g_word
    logic [CheckWidth-1:0] syndrome;

    idscp_secded_39_32_enc u_enc (
        .data_i(wdata[w]),
        .code_o(wcode[w])
    );

    idscp_secded_39_32_dec u_dec (
        .code_i      (copy_q[w]),
        .data_o      (rdata[w]),
        .syndrome_o  (syndrome),
        .single_err_o(single[w]),
        .double_err_o(double[w])
    );

    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;
  end

  // The restore data: the data bits of the copy's flops (the codeword's low DataWidth bits),
  // which the restore's first cycle has corrected (below).
  word_t [CkptCsrWords-1:0] qdata;

  for (genvar w = 0; w < CkptCsrWords; w++) begin : g_qdata
    assign qdata[w] = copy_q[w][DataWidth-1:0];
  end

  always_comb begin
    csr_o = '0;
    csr_o.mie_bit = qdata[CkptCsrMstatus][CkptMstatusMie];
    csr_o.mpie = qdata[CkptCsrMstatus][CkptMstatusMpie];
    csr_o.mie = qdata[CkptCsrMie];
    csr_o.mtvec = qdata[CkptCsrMtvec];
    csr_o.mepc = qdata[CkptCsrMepc];
    csr_o.mcause = qdata[CkptCsrMcause];
    csr_o.mtval = qdata[CkptCsrMtval];
    csr_o.mscratch = qdata[CkptCsrMscratch];
  end

  // ------------------------------------------------------------------ snapshot
  // The CSRs change only at a commit point (a CSR write, trap or MRET ends its interval; an
  // abstract CSR write is followed by the resume's point), and a rollback reads the copy only
  // after its kill, when nothing of the hart executes: so the copy, taken in the cycle after
  // the first commit point since a change, holds the CSRs of the newest commit point whenever
  // a restore reads it. An upset of a CSR flop between two changes is never copied.
  // wr_q: the words whose CSR was written since the last copy (all seven after reset).
  logic [CkptCsrWords-1:0] wr_q;
  logic [CkptCsrWords-1:0] wr_now;
  logic bnd_q;
  logic pre_q;
  logic rs_q;
  logic rs_done_q;
  logic snap;

  assign wr_now = wr_q | chg_i;
  assign snap   = (bnd_q && (wr_now != '0)) || rs_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q  <= '1;
      bnd_q <= 1'b0;
      pre_q <= 1'b0;
    end else begin
      wr_q  <= snap ? '0 : wr_now;
      bnd_q <= bnd_i;
      pre_q <= pre_i;
    end
  end

  // ------------------------------------------------------------------ error injection
  // The copy write takes an armed injection into one word: the lowest written since the previous
  // copy; the rewrite after a restore (which writes all seven CSRs) word 0. The restore's
  // correction of the read words is no copy write and takes none.
  logic [CkptCsrWords-1:0] inj_cand;
  logic [CkptCsrWords-1:0] inj_word;
  logic [CodeWidth-1:0] inj_mask;
  code_t [CkptCsrWords-1:0] scode;

  assign inj_cand   = wr_now | CkptCsrWords'(rs_done_q);
  assign inj_word   = inj_cand & ~(inj_cand - 1'b1);
  assign inj_mask   = rcv_inj_mask(inj_i);
  assign inj_done_o = inj_i.armed && snap;

  for (genvar w = 0; w < CkptCsrWords; w++) begin : g_inj
    assign scode[w] = wcode[w] ^ (inj_word[w] ? inj_mask : '0);
  end

  // The restore's first cycle writes the decoder's corrected data bits back (the check bits stay
  // as read), so that the restore write of the next cycle comes from the flops; the copy is
  // encoded again from the restored CSRs after that write.
  always_ff @(posedge clk_i) begin
    if (snap) begin
      copy_q <= scode;
    end else if (rs_i) begin
      for (int w = 0; w < CkptCsrWords; w++) begin
        copy_q[w][DataWidth-1:0] <= rdata[w];
      end
    end
  end

  // ------------------------------------------------------------------ restore
  logic ce_q;
  logic de_q;
  logic [2:0] word_q;
  logic [2:0] ce_word;
  logic [2:0] de_word;

  always_comb begin
    ce_word = '0;
    de_word = '0;
    for (int w = CkptCsrWords - 1; w >= 0; w--) begin
      if (single[w]) begin
        ce_word = 3'(w);
      end
      if (double[w]) begin
        de_word = 3'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_q <= 1'b0;
      rs_done_q <= 1'b0;
      ce_q <= 1'b0;
      de_q <= 1'b0;
    end else begin
      rs_q <= rs_i && !restart_i;
      rs_done_q <= we_o && !restart_i;
      ce_q <= rs_i && !restart_i && (single != '0) && (double == '0);
      de_q <= rs_i && !restart_i && (double != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_i) begin
      word_q <= (double != '0) ? de_word : ce_word;
    end
  end

  // A restart in the cycle of the write clears the CSRs instead (the CSR file's priority).
  assign we_o   = rs_q && !de_q;
  assign ce_o   = ce_q;
  assign de_o   = de_q;
  assign word_o = word_q;

  // ------------------------------------------------------------------ assertions
  // A snapshot never meets a restore (no commit point during a rollback).
  `IDSCP_ASSERT(a_snap_not_in_restore, !(bnd_q && (rs_q || rs_i)), clk_i, rst_ni)
  // A commit point before the W record never comes with a CSR write by that record.
  `IDSCP_ASSERT(a_pre_no_change, pre_q |-> (chg_i == '0), clk_i, rst_ni)
  // A word just written decodes without error, unless it took an injection.
  logic snap_q;
  logic [CkptCsrWords-1:0] inj_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= 1'b0;
      inj_q  <= '0;
    end else begin
      snap_q <= snap;
      inj_q  <= (snap && inj_mask != '0) ? inj_word : '0;
    end
  end
  `IDSCP_ASSERT(a_copy_clean, snap_q |-> (((single | double) & ~inj_q) == '0), clk_i, rst_ni)
  `IDSCP_ASSERT(a_inj_one_word, $onehot(inj_word) || (inj_cand == '0), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_we_known, {we_o, inj_done_o}, clk_i, rst_ni)

endmodule
