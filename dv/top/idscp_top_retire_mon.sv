// idscp_top_retire_mon: samples cc_retire_o and cmp_retire_o every clk_core cycle and puts each
// valid record into out_mbx (compute records first in a cycle: a compute store retires before
// the control core can observe it). Counts cycles since the last reset release.
class idscp_top_retire_mon extends idscp_monitor #(idscp_top_retire_item);

  virtual idscp_tb_retire_if vif;
  longint unsigned cycle = 0;

  function new(string name, virtual idscp_tb_retire_if vif);
    super.new(name);
    this.vif = vif;
  endfunction

  virtual task run();
    idscp_top_retire_item it;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        cycle = 0;
        continue;
      end
      cycle++;
      if (vif.cb.cmp.valid === 1'b1) begin
        it = new(vif.cb.cmp, cycle);
        out_mbx.put(it);
      end
      if (vif.cb.cc.valid === 1'b1) begin
        it = new(vif.cb.cc, cycle);
        out_mbx.put(it);
      end
    end
  endtask

endclass
