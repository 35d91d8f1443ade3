// idscp_top_errors_test: precise load access faults from AXI errors and poison; APB PSLVERR.
class idscp_top_errors_test extends idscp_top_test;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "err_load";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    use_spike = 1'b0;
    max_cycles = 800000;
    add_error(32'h8004_0000, 32, AXI_ERR_SLVERR);
    add_error(32'h8004_1000, 32, AXI_ERR_DECERR);
    add_error(32'h8004_2000, 32, AXI_ERR_POISON);
    add_error(32'h9000_0000, 32, AXI_ERR_SLVERR);
    env.axi_mem.ar_bp_pct = 20;
    env.axi_mem.rd_lat_min = 2;
    env.axi_mem.rd_lat_max = 30;
    env.axi_mem.out_of_order = 1'b1;
    env.irq.active_mask = '1;
    env.irq.enabled = 1'b1;
  endfunction

  virtual task before_release();
    env.apb.expect_all_error(32);
  endtask

  virtual task body();
    super.body();
    env.apb.expect_all_error(32);
    void'(idscp_report::check(
        env.sb.traps[1] == 5,
        name,
        $sformatf(
            "hart 1 took %0d traps, expected 5 (four bus errors, one firewall)", env.sb.traps[1])
    ));
  endtask

endclass
