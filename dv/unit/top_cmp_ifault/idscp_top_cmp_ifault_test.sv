// idscp_top_cmp_ifault_test: instruction access faults of a compute hart on the second halfword
// of a 32-bit instruction (RISC-V privileged specification, Machine Trap Value Register: mtval
// holds the address of the portion of the instruction that faulted, mepc the instruction's
// address; compute-pipeline chapter, Commit). Server-main. The program ifault_cmp (dv/tests/cases)
// runs from ITCM 0x2000 and calls the 16 probes of each of three 256-byte areas that end where
// fetching ends, twice; each area ends with c.nop at E - 4 and 0x0013, the low halfword of
// "addi x0, x0, 0", at E - 2, so the 32-bit instruction at E - 2 straddles into a block that
// faults:
//   ITCM 0xFFFE             E = 0x1_0000 is past the ITCM;
//   external 0x8000_0FFE    the bench answers the I-cache line at E = 0x8000_1000 with SLVERR;
//   external 0x8FFF_FFFE    E = 0x9000_0000 is in segment 9, device memory, which is not fetched.
// The probes enter the straddle in different ways and timings: jumps to E - 2 or E - 4 that the
// branch target buffer predicts on the second pass (alone in their block, behind a divide whose
// result the next instruction needs, a 32-bit jal that itself straddles two blocks, a taken
// beq), and a straight-line run that falls through into E - 2, entered at nine points from 190
// bytes before the straddle (mixed 16- and 32-bit code) to the straddle itself, across a divide
// and its dependent add at E - 24 (the fetch buffer fills behind the stall).
//   run 0: hart 1 alone (cc_boot_ifault, ifault_cmp);
//   run 1: harts 1..4 at once, each running every probe (cc_boot_ifault4, ifault_cmp4), so that
//          the harts compete for fetch (ITCM port, I-cache, the erroring line's refills).
// Expected for every probe k of a hart (0..95): a trap record at F = E - 2 with cause 1 (the
// retire record's insn: the first half in [15:0], 0 in [31:16]); the handler reads mcause 1,
// mepc = F, mtval = F + 2 and logs them with k. Every retire record is compared with the
// reference model and with Spike's commit log (Spike's memory ends at the same three addresses),
// which includes the handler's CSR reads; the test counts each hart's trap records (96), reads
// each hart's trap log through the AXI subordinate and compares it with the values above, and
// checks the programs' verdicts. The probes of idscp_top_cmp_ifault_probes.svh count, per hart,
// the pops of straddling heads by the way the fetch buffer presents them (residue register or
// two buffer entries) and of those with a faulting second block; the test prints them, checks
// that every faulting trap was popped as such a head (at least one pop per trap record) and that
// each way of loading the residue was reached by a faulting head.
class idscp_top_cmp_ifault_test extends idscp_top_test;

  typedef struct {
    string cc_prog;
    string cmp_prog;
    int unsigned mask;
  } ifault_run_t;

  localparam word_t LogBase = 32'h0010_1000;  // trap logs of link_cmp_ifault.ld
  localparam word_t LogStride = 32'h800;  // per hart, from hart 1
  localparam int unsigned SlotBytes = 16;
  localparam word_t ErrLine = 32'h8000_1000;
  localparam int unsigned LineBytes = 32;
  localparam word_t DeviceSeg = 32'h9000_0000;
  localparam int unsigned NumAreas = 3;
  localparam int unsigned ProbesPerArea = 16;
  localparam int unsigned Passes = 2;
  localparam int unsigned NumProbes = Passes * NumAreas * ProbesPerArea;
  // Address of the faulting instruction of each area (E - 2).
  localparam word_t FaultPc[NumAreas] = '{32'h0000_FFFE, 32'h8000_0FFE, 32'h8FFF_FFFE};

  ifault_run_t iruns[$];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  function void add_ifault_run(string cc, string cmp, int unsigned mask);
    ifault_run_t r;
    r.cc_prog = cc;
    r.cmp_prog = cmp;
    r.mask = mask;
    iruns.push_back(r);
  endfunction

  function void select_ifault_run(int unsigned i);
    cc_prog   = iruns[i].cc_prog;
    cmp_prog  = iruns[i].cmp_prog;
    hart_mask = iruns[i].mask;
  endfunction

  virtual function void configure();
    if (env.cfg.itcm_bytes != 32'h1_0000 || env.cfg.num_cmp_harts != 4)
      idscp_report::fatal(name, "the programs need the 64 KB ITCM and four harts of server-main");
    add_ifault_run("cc_boot_ifault", "ifault_cmp", 32'h2);
    add_ifault_run("cc_boot_ifault4", "ifault_cmp4", 32'h1E);
    select_ifault_run(0);
    cmp_entry  = CmpEntryTcm;
    use_spike  = 1'b1;
    max_cycles = 400000;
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

  // Trap count, trap log and fetch-buffer counts of hart h after run i.
  task check_hart(int unsigned i, int unsigned h);
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    word_t base = LogBase + LogStride * (h - 1);
    int unsigned faults;
    void'(idscp_report::check(
        env.sb.traps[h] == NumProbes,
        name,
        $sformatf(
            "run %0d: hart %0d took %0d traps, expected %0d", i, h, env.sb.traps[h], NumProbes)
    ));
    env.host.read32(base, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY && v == NumProbes,
        name,
        $sformatf(
            "run %0d: hart %0d trap log count %0d, expected %0d", i, h, v, NumProbes)
    ));
    for (int unsigned k = 0; k < NumProbes; k++) begin
      word_t f = FaultPc[(k%(NumAreas*ProbesPerArea))/ProbesPerArea];
      word_t exp[4] = '{32'h1, f, f + 2, k};
      string nm[4] = '{"mcause", "mepc", "mtval", "probe"};
      for (int unsigned j = 0; j < 4; j++) begin
        env.host.read32(base + 4 + SlotBytes * k + 4 * j, v, resp);
        void'(idscp_report::check(
            resp == idscp_axi_pkg::AXI_RESP_OKAY && v == exp[j],
            name,
            $sformatf(
                "run %0d: hart %0d probe %0d (fault at 0x%08h): %s 0x%08h, expected 0x%08h",
                i,
                h,
                k,
                f,
                nm[j],
                v,
                exp[j])
        ));
      end
    end
    faults = ifault_fault_res[h] + ifault_fault_two[h];
    idscp_report::info(name, $sformatf(
                       {
                         "run %0d: hart %0d straddling pops: residue %0d, two entries %0d; ",
                         "with a faulting second block: residue %0d (loaded at a pop %0d, ",
                         "at the head %0d, from a write %0d), two entries %0d"
                       },
                       i,
                       h,
                       ifault_strad_res[h],
                       ifault_strad_two[h],
                       ifault_fault_res[h],
                       ifault_fault_load[h][IfaultLoadPop],
                       ifault_fault_load[h][IfaultLoadHead],
                       ifault_fault_load[h][IfaultLoadWrite],
                       ifault_fault_two[h]
                       ));
    void'(idscp_report::check(
        faults >= NumProbes,
        name,
        $sformatf(
            "run %0d: hart %0d popped %0d heads with a faulting second block for %0d traps",
            i,
            h,
            faults,
            NumProbes)
    ));
  endtask

  virtual task body();
    int unsigned load_seen[IfaultLoadKinds];
    foreach (load_seen[k]) load_seen[k] = 0;
    foreach (iruns[i]) begin
      if (i != 0) begin
        print_stats();
        env.final_check();
        select_ifault_run(i);
        load_files();
        env.axi_mem.mem.delete();
      end
      idscp_report::info(
          name, $sformatf(
          "run %0d: firmware %s, compute %s, harts 0x%0h", i, cc_prog, cmp_prog, hart_mask));
      ifault_probe_clear();
      ifault_probe_on = 1'b1;
      reset_and_boot();
      wait_done();
      ifault_probe_on = 1'b0;
      check_results();
      for (int unsigned h = 1; h < MaxHarts; h++) begin
        if (!hart_mask[h]) continue;
        check_hart(i, h);
        foreach (load_seen[k]) load_seen[k] += ifault_fault_load[h][k];
      end
    end
    void'(idscp_report::check(
        load_seen[IfaultLoadPop] > 0 && load_seen[IfaultLoadHead] > 0 &&
            load_seen[IfaultLoadWrite] > 0,
        name,
        $sformatf(
            "faulting residue heads loaded at a pop %0d, at the head %0d, from a write %0d",
            load_seen[IfaultLoadPop],
            load_seen[IfaultLoadHead],
            load_seen[IfaultLoadWrite])
    ));
  endtask

endclass
