// idscp_top_rcv_ecc_probes: probes of top_rcv_ecc (idscp_top_rcv_ecc_test). Included in the
// module tb_top_tests after the probes of top_rcv and top_mbist_common, whose harness instance
// is u_tb; they run only while rcv_ecc_on is set (by the test). Besides the injection registers
// of the recovery unit's log and checkpoint RAMs, the test corrupts their words through the back
// door: the behavioural arrays that mbist_get() and mbist_put() of top_mbist_common reach (memory
// self-test chapter's numbering: checkpoint file of hart h 16 + 2 (h - 1), codeword [38:0];
// recovery log of hart h 17 + 2 (h - 1), codeword [38:0], destination register [43:39]).
// * Log writes: after each marker record of hart h, the first write of the hart's log RAM whose
//   destination register is rcv_ecc_log_rd is logged (rcv_ecc_log_writes: cycle, entry and the
//   written word, as the RAM's write port carries it).
// * Log plant (rcv_ecc_log_mask[h] != 0, one shot): after the record of the marker hint
//   addi x0, x0, 0x5EC of hart h (rcv_ecc.S), the next write of the hart's log RAM whose
//   destination register is rcv_ecc_log_rd is seen on the RAM's write port at a falling edge
//   (the write happens at the next rising edge); at the falling edge after that write the
//   codeword bits of the mask are flipped in the written entry. A commit never reads an entry
//   in its write cycle (recovery unit chapter, Commit), so the first read of the entry sees the
//   flip. Each plant is logged (rcv_ecc_log_plants) with its cycle, entry and the entry's words
//   before and after.
// * Records of every compute hart: the cycles and PCs of the marker records, every WFI record
//   (cycle and PC) and the PC of the first record after each rollback record.
// Cycles are rcv_cycle (top_rcv probes: clk_core edges after the reset release).
typedef struct {
  longint unsigned cycle;
  int unsigned entry;
  logic [43:0] word_old;
  logic [43:0] word_new;
} rcv_ecc_plant_t;

typedef struct {
  longint unsigned cycle;
  logic [31:0] pc;
} rcv_ecc_rec_t;

localparam logic [31:0] RcvEccMarker = 32'h5EC0_0013;  // addi x0, x0, 0x5EC
localparam logic [31:0] RcvEccWfi = 32'h1050_0073;
localparam int unsigned RcvEccCkptArr = 16;  // + 2 (h - 1): memory self-test numbering
localparam int unsigned RcvEccLogArr = 17;  // + 2 (h - 1)

bit rcv_ecc_on = 1'b0;
int unsigned rcv_ecc_log_rd = 10;
logic [38:0] rcv_ecc_log_mask[MaxHarts];
bit rcv_ecc_log_watch[MaxHarts];  // marker seen, the entry's write not yet
bit rcv_ecc_log_due[MaxHarts];  // entry written at the last rising edge: flip it now
int unsigned rcv_ecc_log_entry[MaxHarts];
rcv_ecc_plant_t rcv_ecc_log_plants[MaxHarts][$];
rcv_ecc_plant_t rcv_ecc_log_writes[MaxHarts][$];  // word_old = word_new = the written word
longint unsigned rcv_ecc_marker_cycles[MaxHarts][$];
logic [31:0] rcv_ecc_marker_pcs[MaxHarts][$];
rcv_ecc_rec_t rcv_ecc_wfis[MaxHarts][$];
bit rcv_ecc_rb_open[MaxHarts];
rcv_ecc_rec_t rcv_ecc_after_rb[MaxHarts][$];  // first record after each rollback record

function automatic void rcv_ecc_clear();
  for (int unsigned h = 0; h < MaxHarts; h++) begin
    rcv_ecc_log_mask[h]  = '0;
    rcv_ecc_log_watch[h] = 1'b0;
    rcv_ecc_log_due[h]   = 1'b0;
    rcv_ecc_log_entry[h] = 0;
    rcv_ecc_log_plants[h].delete();
    rcv_ecc_log_writes[h].delete();
    rcv_ecc_marker_cycles[h].delete();
    rcv_ecc_marker_pcs[h].delete();
    rcv_ecc_wfis[h].delete();
    rcv_ecc_rb_open[h] = 1'b0;
    rcv_ecc_after_rb[h].delete();
  end
endfunction

// Compute-hart records, sampled at the falling edge (as the top_rcv probes' stimuli do).
always @(negedge u_tb.clk_core) begin
  if (rcv_ecc_on && u_tb.sys_if.rst_core_n && u_tb.retire_if.cmp.valid === 1'b1 &&
      u_tb.retire_if.cmp.hart < MaxHarts) begin
    idscp_pkg::retire_t r;
    int unsigned h;
    r = u_tb.retire_if.cmp;
    h = r.hart;
    if (r.rollback === 1'b1) begin
      rcv_ecc_rb_open[h] = 1'b1;
    end else begin
      if (rcv_ecc_rb_open[h]) begin
        rcv_ecc_rec_t a;
        a.cycle = rcv_cycle;
        a.pc = r.pc;
        rcv_ecc_after_rb[h].push_back(a);
        rcv_ecc_rb_open[h] = 1'b0;
      end
      if (!r.trap && r.insn == RcvEccMarker) begin
        rcv_ecc_marker_cycles[h].push_back(rcv_cycle);
        rcv_ecc_marker_pcs[h].push_back(r.pc);
        rcv_ecc_log_watch[h] = 1'b1;
      end
      if (!r.trap && r.insn == RcvEccWfi) begin
        rcv_ecc_rec_t w;
        w.cycle = rcv_cycle;
        w.pc = r.pc;
        rcv_ecc_wfis[h].push_back(w);
      end
    end
  end
end

// The log plant, per hart (configurations with the recovery unit).
if (RcvCfg.recovery) begin : g_rcv_ecc_probes
  for (genvar gh = 0; gh < RcvCfg.num_cmp_harts; gh++) begin : g_hart
    always @(negedge u_tb.clk_core) begin
      if (rcv_ecc_on && u_tb.sys_if.rst_core_n) begin
        if (rcv_ecc_log_due[gh+1]) begin
          rcv_ecc_plant_t p;
          mbist_row_t v;
          v = mbist_get(RcvEccLogArr + 2 * gh, rcv_ecc_log_entry[gh+1]);
          p.cycle = rcv_cycle;
          p.entry = rcv_ecc_log_entry[gh+1];
          p.word_old = v[43:0];
          v[38:0] = v[38:0] ^ rcv_ecc_log_mask[gh+1];
          mbist_put(RcvEccLogArr + 2 * gh, rcv_ecc_log_entry[gh+1], v);
          p.word_new = mbist_get(RcvEccLogArr + 2 * gh, rcv_ecc_log_entry[gh+1]) [43:0];
          rcv_ecc_log_plants[gh+1].push_back(p);
          rcv_ecc_log_due[gh+1]  = 1'b0;
          rcv_ecc_log_mask[gh+1] = '0;
          idscp_report::info("probe", $sformatf(
                             "cycle %0d: hart %0d log entry %0d (x%0d) 0x%011h flipped to 0x%011h",
                             p.cycle,
                             gh + 1,
                             p.entry,
                             p.word_old[43:39],
                             p.word_old,
                             p.word_new
                             ));
        end
        if (rcv_ecc_log_watch[gh+1] &&
            u_tb.u_dut.u_cmp.u_cp.g_rcv.u_rcv.g_hart[gh].u_hart.u_log.we_i &&
            int'(u_tb.u_dut.u_cmp.u_cp.g_rcv.u_rcv.g_hart[gh].u_hart.u_log.wdata_i[43:39]) ==
                rcv_ecc_log_rd) begin
          rcv_ecc_plant_t w;
          w.cycle = rcv_cycle;
          w.entry = int'(u_tb.u_dut.u_cmp.u_cp.g_rcv.u_rcv.g_hart[gh].u_hart.u_log.waddr_i);
          w.word_old = u_tb.u_dut.u_cmp.u_cp.g_rcv.u_rcv.g_hart[gh].u_hart.u_log.wdata_i[43:0];
          w.word_new = w.word_old;
          rcv_ecc_log_writes[gh+1].push_back(w);
          if (rcv_ecc_log_mask[gh+1] != '0) begin
            rcv_ecc_log_entry[gh+1] = w.entry;
            rcv_ecc_log_due[gh+1]   = 1'b1;
          end
          rcv_ecc_log_watch[gh+1] = 1'b0;
        end
      end
    end
  end
end
