// idscp_top_axi_sb: checks of the AXI manager traffic against the specification and the model.
// Per transaction (from the memory agent): ID fields ({source, hart, epoch, tag}: a defined
// source; hart 0 for control-core sources, a compute hart for compute sources), AxCACHE from the
// segment attributes the test programmed (compute sources), AxPROT of every source (AXI chapter:
// {instr, 1'b0, privileged}; the instruction bit on the I-cache's and the control core's fetch
// sources only, the non-secure bit never set, machine mode on every source but the control
// core's, whose data transactions are paired with its model below), the burst form of each
// source (line refills are 4-beat WRAP bursts of 8 bytes, store-buffer writes and uncached loads
// single beats), and the address mapping (segments map to themselves in these tests). Exclusive
// accesses (AxLOCK = 1; AMBA AXI protocol specification, section A7.2): only to segments the test
// marked exclusive-capable, only from compute sources, a single beat of 4 bytes (LR.W, SC.W and
// the word AMOs) at an address aligned to it, AxCACHE not cacheable (AxCACHE[3:2] = 0, so that the
// subordinate's monitor sees the access); an exclusive write follows an exclusive read of the
// same ID whose last beat had arrived before its AW, with the same address, size, length, burst,
// AxCACHE and AxPROT, and strobes on all its bytes; with excl_write_needs_exokay, no exclusive
// write follows an exclusive read that was not answered EXOKAY (the specification recommends
// that a manager does not perform the write of a sequence whose read got OKAY, as a subordinate
// without exclusive support performs it). Write-back bursts of the D-cache (write-back D-cache
// chapter and AXI chapter: source D-cache, hart 0 in the ID, a 4-beat INCR burst of 8 bytes at a
// line-aligned address) only to segments the test marked write-back, with the cacheable
// AxCACHE. At the end: every byte the manager wrote (writes that updated the memory) was written
// by a retired store of the model, or (a write-back burst writes whole lines) holds the model's
// value, and the final external memory equals the model's for every byte a retired store wrote
// (a test of write-back segments flushes the D-cache before it ends). Control-core data
// transactions (source MEM_SRC_CC_D, in acceptance order) are paired, in every run, with the
// external data accesses of the control core's retired instructions (retire_sb.cc_ext_acc,
// program order; control-core chapter, Ports: one access at a time, presented from writeback
// after the instruction's checks): the same number (one more when the run ends with an access
// whose instruction has not retired), and each pair with the same address, direction and size,
// a single INCR beat, and AxPROT[0] set exactly when the access's effective privilege is M. The
// control core's fetch transactions (MEM_SRC_CC_I) are not paired: their AxPROT[0] (the mode
// when the block was requested) is not checked.
class idscp_top_axi_sb extends idscp_scoreboard;

  idscp_axi_mem_agent agent;
  idscp_ref_mem mem;
  idscp_top_retire_sb retire_sb;
  int unsigned num_cmp_harts;
  // Segment attributes after the control-core firmware has programmed the table.
  bit seg_cacheable[16];
  bit seg_device[16];
  bit seg_exclusive[16];  // exclusive-capable (set by the tests of AXI exclusives)
  bit seg_wb[16];  // write-back (set by the tests of the write-back D-cache)
  int unsigned num_wb_bursts = 0;  // write-back bursts of this run
  int unsigned num_wb_wuser = 0;  // their beats with WUSER poison
  bit excl_write_needs_exokay = 1'b1;
  idscp_axim_txn writes[$];
  idscp_axim_txn excl_reads[$];  // every exclusive read, in AR order
  idscp_axim_txn excl_writes[$];  // every exclusive write, in completion order
  // Exclusive accesses marked cacheable (reported by the name excl_axcache: the first two
  // and the count at the end of the run).
  int unsigned excl_cache_errors = 0;
  // Last exclusive read of each ID not yet paired with a write.
  protected idscp_axim_txn excl_open[logic [idscp_axi_pkg::AxiMIdW-1:0]];
  // Transactions of the control core's data source not yet paired, in acceptance order (see
  // above), and the pairs of every run (those at user privilege).
  idscp_axim_txn cc_data[$];
  protected bit cc_pair_stopped = 1'b0;
  int unsigned cc_paired = 0;
  int unsigned cc_paired_user = 0;

  function new(string name, idscp_axi_mem_agent agent, idscp_ref_mem mem,
               idscp_top_retire_sb retire_sb, int unsigned num_cmp_harts);
    super.new(name);
    this.agent = agent;
    this.mem = mem;
    this.retire_sb = retire_sb;
    this.num_cmp_harts = num_cmp_harts;
    foreach (seg_device[i]) begin
      seg_device[i] = 1'b1;
      seg_cacheable[i] = 1'b0;
      seg_exclusive[i] = 1'b0;
      seg_wb[i] = 1'b0;
    end
  endfunction

  // A fresh run (after a reset): ends the pairing of the run before (call it before the retire
  // scoreboard's clear()).
  function void clear();
    end_cc_data();
    cc_pair_stopped = 1'b0;
    writes.delete();
    excl_reads.delete();
    excl_writes.delete();
    excl_open.delete();
    cc_data.delete();
    excl_cache_errors = 0;
    num_wb_bursts = 0;
    num_wb_wuser = 0;
  endfunction

  protected function void fail(string what, idscp_axim_txn t);
    num_mismatches++;
    idscp_report::error(name, {what, ": ", t.convert2string()});
  endfunction

  function void check_txn(idscp_axim_txn t);
    idscp_pkg::mem_src_e src;
    int unsigned hart;
    int unsigned seg;
    logic [3:0] exp_cache;
    bit cmp_src;
    bit cc_src;
    num_checks++;
    src  = idscp_pkg::mem_src_e'(t.axi_id[idscp_pkg::AxiIdW-1-:3]);
    hart = t.axi_id[idscp_pkg::AxiIdW-4-:idscp_pkg::HartIdW];
    seg  = t.addr[31:28];
    if (int'(src) >= idscp_pkg::NumMemSrcs) fail("undefined source in the AXI ID", t);
    cmp_src = src inside {idscp_pkg::MEM_SRC_IC, idscp_pkg::MEM_SRC_DC, idscp_pkg::MEM_SRC_SB,
                          idscp_pkg::MEM_SRC_UNC};
    // A write of the D-cache source is a write-back burst: hart 0 in its ID (its line belongs to
    // no hart).
    if (src == idscp_pkg::MEM_SRC_DC && t.write) check_write_back(t, seg);
    else if (cmp_src && (hart == 0 || hart > num_cmp_harts))
      fail("compute source with bad hart", t);
    if (src inside {idscp_pkg::MEM_SRC_CC_I, idscp_pkg::MEM_SRC_CC_D} && hart != 0)
      fail("control-core source with a nonzero hart", t);
    if (t.addr[39:32] != 8'(seg >> 4)) fail("segment mapping (segments map to themselves)", t);
    if (t.lock) check_exclusive(t, cmp_src, seg);
    cc_src = src inside {idscp_pkg::MEM_SRC_CC_I, idscp_pkg::MEM_SRC_CC_D};
    if (t.prot[2] !== (src inside {idscp_pkg::MEM_SRC_IC, idscp_pkg::MEM_SRC_CC_I}))
      fail("AxPROT[2] (instruction access)", t);
    if (t.prot[1] !== 1'b0) fail("AxPROT[1] (non-secure access)", t);
    if (!cc_src && t.prot[0] !== 1'b1) fail("AxPROT[0]: this source runs in machine mode", t);
    if (src == idscp_pkg::MEM_SRC_CC_D) begin
      pair_cc_data();
      cc_data.push_back(t);
    end
    if (!cmp_src) return;
    exp_cache = seg_device[seg] ? idscp_axi_pkg::AXI_CACHE_DEVICE :
        seg_cacheable[seg] ? idscp_axi_pkg::AXI_CACHE_NORMAL : idscp_axi_pkg::AXI_CACHE_NORMAL_NC;
    if (!t.lock && t.cache !== exp_cache) fail($sformatf("AxCACHE, expected 0x%0h", exp_cache), t);
    if (src == idscp_pkg::MEM_SRC_IC || (src == idscp_pkg::MEM_SRC_DC && !t.write)) begin
      if (t.write) fail("write from a refill source", t);
      if (t.len != 3 || t.size != 3 || t.burst != idscp_axi_pkg::AXI_BURST_WRAP || t.addr[2:0] != 0)
        fail("line refill must be a 4-beat WRAP burst of 8 bytes", t);
    end
    if (src inside {idscp_pkg::MEM_SRC_SB, idscp_pkg::MEM_SRC_UNC}) begin
      if (t.len != 0 || t.burst != idscp_axi_pkg::AXI_BURST_INCR) fail("single beat expected", t);
      if (!t.lock && t.write !== (src == idscp_pkg::MEM_SRC_SB)) fail("direction of the source", t);
    end
    if (t.write) writes.push_back(t);
  endfunction

  // Form of a write-back burst (see above).
  protected function void check_write_back(idscp_axim_txn t, int unsigned seg);
    num_wb_bursts++;
    foreach (t.wuser[b]) if (t.wuser[b]) num_wb_wuser++;
    if (!seg_wb[seg]) fail("write-back burst to a segment that is not write-back", t);
    if (t.axi_id[idscp_pkg::AxiIdW-4-:idscp_pkg::HartIdW] != 0)
      fail("write-back burst with a hart in its ID", t);
    if (t.len != 3 || t.size != 3 || t.burst != idscp_axi_pkg::AXI_BURST_INCR || t.addr[4:0] != 0)
      fail("write-back must be a 4-beat INCR burst of 8 bytes at a line address", t);
  endfunction

  // Protocol rules of an exclusive access (see above).
  protected function void check_exclusive(idscp_axim_txn t, bit cmp_src, int unsigned seg);
    idscp_axim_txn rd;
    if (!seg_exclusive[seg])
      fail("exclusive access to a segment without the exclusive attribute", t);
    if (!cmp_src) fail("exclusive access from a source other than a compute hart's data path", t);
    if (t.len != 0) fail("exclusive access of more than one beat", t);
    if (t.size != 2) fail("exclusive access of a size other than 4 bytes", t);
    if (t.addr[1:0] != 0) fail("exclusive access not aligned to its 4 bytes", t);
    if (t.cache[3:2] != 2'b00) begin
      excl_cache_errors++;
      if (excl_cache_errors <= 2)
        fail("check excl_axcache: exclusive access marked cacheable (AxCACHE[3:2])", t);
      else num_mismatches++;
    end
    if (!t.write) begin
      excl_reads.push_back(t);
      excl_open[t.axi_id] = t;
      return;
    end
    excl_writes.push_back(t);
    if (!excl_open.exists(t.axi_id)) begin
      fail("exclusive write without an exclusive read of its ID before it", t);
      return;
    end
    rd = excl_open[t.axi_id];
    excl_open.delete(t.axi_id);
    if (rd.addr != t.addr || rd.size != t.size || rd.len != t.len || rd.burst != t.burst ||
        rd.cache !== t.cache || rd.prot !== t.prot)
      fail({"exclusive write differs from its exclusive read (", rd.convert2string(), ")"}, t);
    if (rd.last_beat_cycle == 0 || rd.last_beat_cycle >= t.accept_cycle)
      fail("exclusive write's AW before the last beat of its exclusive read", t);
    if (excl_write_needs_exokay && !rd.excl_granted)
      fail("exclusive write after an exclusive read that was answered OKAY", t);
    foreach (t.strb[b]) begin
      logic [7:0] want = 8'(4'hF << t.addr[2:0]);
      if (t.strb[b] !== want)
        fail($sformatf("exclusive write strobes 0x%02h, expected 0x%02h", t.strb[b], want), t);
    end
  endfunction

  // Exclusive reads and writes of one compute hart (ID field hart) to [base, base + size).
  function int unsigned count_excl(bit write, int unsigned hart, word_t base, word_t size);
    int unsigned n = 0;
    if (write) begin
      foreach (excl_writes[i])
      if (txn_hart(excl_writes[i]) == hart && in_range(excl_writes[i], base, size)) n++;
    end else begin
      foreach (excl_reads[i])
      if (txn_hart(excl_reads[i]) == hart && in_range(excl_reads[i], base, size)) n++;
    end
    return n;
  endfunction

  // Exclusive writes of this run answered with resp.
  function int unsigned count_excl_resp(idscp_axi_pkg::axi_resp_e resp);
    int unsigned n = 0;
    foreach (excl_writes[i]) if (excl_writes[i].resp == resp) n++;
    return n;
  endfunction

  static function int unsigned txn_hart(idscp_axim_txn t);
    return t.axi_id[idscp_pkg::AxiIdW-4-:idscp_pkg::HartIdW];
  endfunction

  static function bit in_range(idscp_axim_txn t, word_t base, word_t size);
    return t.addr[39:32] == 0 && t.addr[31:0] - base < size;
  endfunction

  virtual task run();
    idscp_axim_txn t;
    forever begin
      agent.txn_mbx.get(t);
      check_txn(t);
    end
  endtask

  // The pairing of the control core's data transactions with its retired accesses (see above):
  // each new transaction first pairs the transactions and accesses that both lists hold (the
  // access of a transaction retires before the core presents its next one), and the end of a run
  // (clear() before the next run, final_check()) pairs the rest and checks that every retired
  // access had its transaction and at most one transaction is left. Pairing stops at the run's
  // first pair that differs (the lists are out of step after it) and after a divergence of the
  // control core's retire stream (a failure of its own; its model's accesses end there).
  protected function void pair_cc_data();
    idscp_top_retire_sb::cc_ext_acc_t a;
    idscp_axim_txn t;
    string want;
    if (cc_pair_stopped || retire_sb.diverged[0]) return;
    while (cc_data.size() != 0 && retire_sb.cc_ext_acc.size() != 0) begin
      t = cc_data.pop_front();
      a = retire_sb.cc_ext_acc.pop_front();
      num_checks++;
      cc_paired++;
      if (!a.priv_m) cc_paired_user++;
      want = $sformatf(
          "%s of %0d bytes at 0x%08h at %s privilege (retired at cycle %0d)",
          a.write ? "store" : "load",
          a.bytes,
          a.addr,
          a.priv_m ? "M" : "U",
          a.cycle
      );
      if (t.addr != {8'h00, a.addr} || t.write != a.write || (1 << t.size) != a.bytes ||
          t.len != 0 || t.burst != idscp_axi_pkg::AXI_BURST_INCR) begin
        fail({"control-core data transaction is not its retired access, a ", want}, t);
        cc_pair_stopped = 1'b1;
        return;
      end
      if (t.prot[0] !== a.priv_m)
        fail({"AxPROT[0] of the control core's data access, a ", want}, t);
    end
  endfunction

  protected function void end_cc_data();
    pair_cc_data();
    if (cc_pair_stopped || retire_sb.diverged[0]) return;
    num_checks++;
    if (retire_sb.cc_ext_acc.size() != 0 || cc_data.size() > 1) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "end of run: %0d control-core data transactions and %0d %s unpaired",
                          cc_data.size(),
                          retire_sb.cc_ext_acc.size(),
                          "retired external data accesses of the control core"
                          ));
    end
  endfunction

  virtual function void report();
    super.report();
    idscp_report::info(name, $sformatf(
                       "%0d control-core data transactions paired with retired accesses (%0d %s)",
                       cc_paired,
                       cc_paired_user,
                       "at user privilege"
                       ));
  endfunction

  virtual function void final_check();
    int unsigned spurious = 0;
    int unsigned bad = 0;
    bit wb_bytes[word_t];  // bytes of write-back bursts that no retired store wrote
    end_cc_data();
    foreach (writes[i]) begin
      idscp_axim_txn t = writes[i];
      if (!t.performed) continue;
      foreach (t.strb[b]) begin
        for (int k = 0; k < 8; k++) begin
          word_t a = {t.beat_addr(b)} & 32'hFFFF_FFF8;
          a += k;
          if (t.strb[b][k] && !retire_sb.ext_store_bytes.exists(
                  a
              ) && t.axi_id[idscp_pkg::AxiIdW-1-:3] == idscp_pkg::MEM_SRC_DC) begin
            wb_bytes[a] = 1'b1;
          end else if (t.strb[b][k] && !retire_sb.ext_store_bytes.exists(a)) begin
            if (spurious++ < 5)
              idscp_report::error(
                  name, $sformatf(
                  "AXI write of byte 0x%08h that no retired store wrote (%s)", a, t.convert2string()
                  ));
          end
        end
      end
    end
    foreach (retire_sb.ext_store_bytes[a]) begin
      bit [7:0] exp = mem.read8(a);
      bit [7:0] act = agent.read_byte({8'h00, a});
      num_checks++;
      if (act !== exp) begin
        if (bad++ < 5)
          idscp_report::error(name, $sformatf(
                              "final external memory at 0x%08h: 0x%02h, model 0x%02h", a, act, exp
                              ));
      end
    end
    // A write-back wrote bytes of its line that no store wrote: they hold the model's value.
    foreach (wb_bytes[a]) begin
      bit [7:0] exp = mem.read8(a);
      bit [7:0] act = agent.read_byte({8'h00, a});
      num_checks++;
      if (act !== exp) begin
        if (bad++ < 5)
          idscp_report::error(name, $sformatf(
                              "final external memory at 0x%08h (written back, not stored): %s",
                              a,
                              $sformatf(
                                  "0x%02h, model 0x%02h", act, exp
                              )
                              ));
      end
    end
    num_mismatches += spurious + bad;
    if (excl_cache_errors > 2)
      idscp_report::error(
          name, $sformatf(
          "check excl_axcache: %0d exclusive accesses marked cacheable", excl_cache_errors));
  endfunction

endclass
