// idscp_top_axi_sb: checks of the AXI manager traffic against the specification and the model.
// Per transaction (from the memory agent): ID fields ({source, hart, epoch, tag}: a defined
// source; hart 0 for control-core sources, a compute hart for compute sources), AxCACHE and
// AxPROT from the segment attributes the test programmed, the burst form of each source (line
// refills are 4-beat WRAP bursts of 8 bytes, store-buffer writes and uncached loads single
// beats), and the address mapping (segments map to themselves in these tests). At the end:
// every byte the manager wrote was written by a retired store of the model, and the final
// external memory equals the model's for every byte a retired store wrote.
class idscp_top_axi_sb extends idscp_scoreboard;

  idscp_axi_mem_agent agent;
  idscp_ref_mem mem;
  idscp_top_retire_sb retire_sb;
  int unsigned num_cmp_harts;
  // Segment attributes after the control-core firmware has programmed the table.
  bit seg_cacheable[16];
  bit seg_device[16];
  idscp_axim_txn writes[$];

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
    end
  endfunction

  function void clear();
    writes.delete();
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
    num_checks++;
    src  = idscp_pkg::mem_src_e'(t.axi_id[idscp_pkg::AxiIdW-1-:3]);
    hart = t.axi_id[idscp_pkg::AxiIdW-4-:idscp_pkg::HartIdW];
    seg  = t.addr[31:28];
    if (int'(src) >= idscp_pkg::NumMemSrcs) fail("undefined source in the AXI ID", t);
    cmp_src = src inside {idscp_pkg::MEM_SRC_IC, idscp_pkg::MEM_SRC_DC, idscp_pkg::MEM_SRC_SB,
                          idscp_pkg::MEM_SRC_UNC};
    if (cmp_src && (hart == 0 || hart > num_cmp_harts)) fail("compute source with bad hart", t);
    if (src inside {idscp_pkg::MEM_SRC_CC_I, idscp_pkg::MEM_SRC_CC_D} && hart != 0)
      fail("control-core source with a nonzero hart", t);
    if (t.addr[39:32] != 8'(seg >> 4)) fail("segment mapping (segments map to themselves)", t);
    if (!cmp_src) return;
    exp_cache = seg_device[seg] ? idscp_axi_pkg::AXI_CACHE_DEVICE :
        seg_cacheable[seg] ? idscp_axi_pkg::AXI_CACHE_NORMAL : idscp_axi_pkg::AXI_CACHE_NORMAL_NC;
    if (t.cache !== exp_cache) fail($sformatf("AxCACHE, expected 0x%0h", exp_cache), t);
    if (t.prot[0] !== 1'b1) fail("AxPROT[0]: compute harts run in machine mode", t);
    if (t.prot[2] !== (src == idscp_pkg::MEM_SRC_IC)) fail("AxPROT[2] (instruction)", t);
    if (src inside {idscp_pkg::MEM_SRC_IC, idscp_pkg::MEM_SRC_DC}) begin
      if (t.write) fail("write from a refill source", t);
      if (t.len != 3 || t.size != 3 || t.burst != idscp_axi_pkg::AXI_BURST_WRAP || t.addr[2:0] != 0)
        fail("line refill must be a 4-beat WRAP burst of 8 bytes", t);
    end
    if (src inside {idscp_pkg::MEM_SRC_SB, idscp_pkg::MEM_SRC_UNC}) begin
      if (t.len != 0 || t.burst != idscp_axi_pkg::AXI_BURST_INCR) fail("single beat expected", t);
      if (t.write !== (src == idscp_pkg::MEM_SRC_SB)) fail("direction of the source", t);
    end
    if (t.write) writes.push_back(t);
  endfunction

  virtual task run();
    idscp_axim_txn t;
    forever begin
      agent.txn_mbx.get(t);
      check_txn(t);
    end
  endtask

  virtual function void final_check();
    int unsigned spurious = 0;
    int unsigned bad = 0;
    foreach (writes[i]) begin
      idscp_axim_txn t = writes[i];
      if (t.resp != idscp_axi_pkg::AXI_RESP_OKAY) continue;
      foreach (t.strb[b]) begin
        for (int k = 0; k < 8; k++) begin
          word_t a = {t.beat_addr(b)} & 32'hFFFF_FFF8;
          a += k;
          if (t.strb[b][k] && !retire_sb.ext_store_bytes.exists(a)) begin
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
    num_mismatches += spurious + bad;
  endfunction

endclass
