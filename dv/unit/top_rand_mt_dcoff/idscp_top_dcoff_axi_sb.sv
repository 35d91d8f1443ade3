// idscp_top_dcoff_axi_sb: AXI scoreboard of the random multi-hart test with the D-cache disabled
// (idscp_top_rand_mt_dcoff_test). Besides the checks of idscp_top_axi_sb it applies the rule of
// the D-cache chapter (Response status: with dc_enable_i = 0 cacheable segments are treated as
// non-cacheable, loads through the unc port after commit): no transaction of the D-cache's fill
// source (no line fill and no prefetch, whatever the prefetch enable bit), so every compute load
// of a cacheable segment is an uncached single beat; such loads are counted per segment so that
// the test can require that the case was exercised. The AxCACHE of those loads still follows the
// segment attributes (AXI chapter, Transactions), which the base class checks.
class idscp_top_dcoff_axi_sb extends idscp_top_axi_sb;

  int unsigned num_fills = 0;  // transactions of MEM_SRC_DC (must stay 0)
  int unsigned num_unc_cacheable = 0;  // uncached loads of a cacheable segment
  int unsigned num_sb_cacheable = 0;  // store-buffer writes to a cacheable segment

  function new(string name, idscp_axi_mem_agent agent, idscp_ref_pkg::idscp_ref_mem mem,
               idscp_top_retire_sb retire_sb, int unsigned num_cmp_harts);
    super.new(name, agent, mem, retire_sb, num_cmp_harts);
  endfunction

  function void check_dcoff(idscp_axim_txn t);
    idscp_pkg::mem_src_e src;
    int unsigned seg;
    src = idscp_pkg::mem_src_e'(t.axi_id[idscp_pkg::AxiIdW-1-:3]);
    seg = t.addr[31:28];
    num_checks++;
    if (src == idscp_pkg::MEM_SRC_DC) begin
      num_fills++;
      fail("check dcoff_no_fill: a D-cache fill or prefetch with DC_CTRL.enable = 0", t);
    end
    if (seg_cacheable[seg] && !seg_device[seg]) begin
      if (src == idscp_pkg::MEM_SRC_UNC) num_unc_cacheable++;
      if (src == idscp_pkg::MEM_SRC_SB) num_sb_cacheable++;
    end
  endfunction

  virtual task run();
    idscp_axim_txn t;
    forever begin
      agent.txn_mbx.get(t);
      check_txn(t);
      check_dcoff(t);
    end
  endtask

endclass
