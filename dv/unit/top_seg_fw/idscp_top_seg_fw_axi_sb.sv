// idscp_top_seg_fw_axi_sb: AXI scoreboard of the segment and firewall change test. The checks of
// idscp_top_axi_sb apply to every transaction, but the AxCACHE of segments 10 and 11, whose
// attributes change under traffic, is checked by idscp_top_seg_fw_probes.svh against the table
// of the request's acceptance cycle + 1 (AXI chapter); here the static expectation of those two
// segments is taken from the transaction itself, so that only the base class's other checks
// (ID fields, AxPROT, burst form per source, final memory) act on them.
class idscp_top_seg_fw_axi_sb extends idscp_top_axi_sb;

  function new(string name, idscp_axi_mem_agent agent, idscp_ref_pkg::idscp_ref_mem mem,
               idscp_top_retire_sb retire_sb, int unsigned num_cmp_harts);
    super.new(name, agent, mem, retire_sb, num_cmp_harts);
  endfunction

  virtual task run();
    idscp_axim_txn t;
    forever begin
      agent.txn_mbx.get(t);
      if (t.addr[31:28] inside {4'hA, 4'hB}) begin
        seg_device[t.addr[31:28]] = (t.cache == idscp_axi_pkg::AXI_CACHE_DEVICE);
        seg_cacheable[t.addr[31:28]] = (t.cache == idscp_axi_pkg::AXI_CACHE_NORMAL);
      end
      check_txn(t);
    end
  endtask

endclass
