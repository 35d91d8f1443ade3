// idscp_top_cmp_ifault_test: instruction access faults of a compute hart on the second halfword
// of a 32-bit instruction (RISC-V privileged specification, Machine Trap Value Register: mtval
// holds the address of the portion of the instruction that faulted, mepc the instruction's
// address). Server-main (the program's code is at the end of the 64 KB ITCM). The firmware
// cc_boot_ifault starts hart 1 at ITCM 0x2000; the program ifault_cmp (dv/tests/cases) jumps to
// three words that each hold c.nop in their low halfword and 0x0013, the low halfword of
// "addi x0, x0, 0", in their high halfword, at the end of a fetchable region:
//   ITCM 0xFFFC            the next halfword, 0x1_0000, is past the ITCM;
//   external 0x8000_0FFC   the bench answers the I-cache line at 0x8000_1000 with SLVERR;
//   external 0x8FFF_FFFC   0x9000_0000 is in segment 9, device memory, which is not fetched.
// Expected at each: c.nop retires, then a trap record at word + 2 with cause 1; the handler reads
// mcause 1, mepc = word + 2, mtval = word + 4. Every retire record is compared with the
// reference model and with Spike's commit log (Spike's memory ends at the same three addresses),
// which includes the handler's CSR reads; the test also counts hart 1's trap records and reads
// the trap log through the AXI subordinate and compares it with the values above.
class idscp_top_cmp_ifault_test extends idscp_top_test;

  localparam word_t LogBase = 32'h0010_0000;  // trap log of link_cmp_ifault.ld
  localparam word_t ErrLine = 32'h8000_1000;
  localparam int unsigned LineBytes = 32;
  localparam word_t DeviceSeg = 32'h9000_0000;
  localparam int unsigned NumFaults = 3;
  localparam word_t FaultWord[NumFaults] = '{32'h0000_FFFC, 32'h8000_0FFC, 32'h8FFF_FFFC};

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (env.cfg.itcm_bytes != 32'h1_0000)
      idscp_report::fatal(name, "the program needs the 64 KB ITCM of server-main");
    cc_prog = "cc_boot_ifault";
    cmp_prog = "ifault_cmp";
    cmp_entry = CmpEntryTcm;
    hart_mask = 32'h2;
    use_spike = 1'b1;
    max_cycles = 200000;
    add_error(ErrLine, LineBytes, AXI_ERR_SLVERR);
  endfunction

  // The model's fetch faults beside the address map: the erroring line and the device segment
  // (the model memory decodes every external address as fetchable).
  virtual task before_release();
    env.mem.add_error(ErrLine, LineBytes, 1'b1, 1'b0, 1'b0);
    env.mem.add_error(DeviceSeg, 32'h1000, 1'b1, 1'b0, 1'b0);
  endtask

  virtual function word_t expected_result(int unsigned h);
    return 32'h0;  // the program's verdict word: 0 = every check passed
  endfunction

  virtual task body();
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    super.body();
    void'(idscp_report::check(
        env.sb.traps[1] == NumFaults,
        name,
        $sformatf(
            "hart 1 took %0d traps, expected %0d", env.sb.traps[1], NumFaults)
    ));
    env.host.read32(LogBase, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY && v == NumFaults,
        name,
        $sformatf(
            "trap log count %0d, expected %0d", v, NumFaults)
    ));
    for (int unsigned i = 0; i < NumFaults; i++) begin
      word_t exp[3] = '{32'h1, FaultWord[i] + 2, FaultWord[i] + 4};
      string nm [3] = '{"mcause", "mepc", "mtval"};
      for (int unsigned k = 0; k < 3; k++) begin
        env.host.read32(LogBase + 4 + 16 * i + 4 * k, v, resp);
        void'(idscp_report::check(
            resp == idscp_axi_pkg::AXI_RESP_OKAY && v == exp[k],
            name,
            $sformatf(
                "fault at 0x%08h: %s 0x%08h, expected 0x%08h", FaultWord[i], nm[k], v, exp[k])
        ));
      end
    end
  endtask

endclass
