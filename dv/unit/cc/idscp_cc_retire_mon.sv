// idscp_cc_retire_mon: samples the retire interface of the control core once per cycle (out of
// reset) and passes every valid record to the scoreboard. Also checks that retire_o carries no
// unknown bits while valid.
class idscp_cc_retire_mon extends idscp_dv_pkg::idscp_monitor #(idscp_cc_retire_item);

  virtual idscp_cc_ctrl_if cvif;
  int unsigned num_records = 0;
  bit raw;

  function new(string name, virtual idscp_cc_ctrl_if cvif);
    super.new(name);
    this.cvif = cvif;
    raw = $test$plusargs("cc_raw");
  endfunction

  virtual task run();
    forever begin
      @(negedge cvif.clk_i);
      if (cvif.rst_n !== 1'b1) continue;
      if (raw)
        $display(
            "[%0t] RAW cycle %0d retire valid %b pc 0x%08h trap %b",
            $time,
            cvif.cycle,
            cvif.retire.valid,
            cvif.retire.pc,
            cvif.retire.trap
        );
      if (cvif.retire.valid === 1'b1) begin
        idscp_cc_retire_item it;
        if ($isunknown(cvif.retire)) begin
          idscp_dv_pkg::idscp_report::error(
              name, $sformatf("unknown bits in retire record, pc 0x%08h", cvif.retire.pc));
        end
        it = new(cvif.retire, cvif.cycle);
        num_records++;
        out_mbx.put(it);
      end else if ($isunknown(cvif.retire.valid)) begin
        idscp_dv_pkg::idscp_report::error(name, "retire valid unknown");
      end
    end
  endtask

endclass
