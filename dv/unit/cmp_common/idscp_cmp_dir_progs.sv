// idscp_cmp_dir_progs: directed programs of the compute-core tests, assembled with the reference
// model's assembler (idscp_rv_asm). Every program starts with the same prologue (data-area base
// registers x10 DTCM, x11 external, x12 ITCM read-only, x14 device, mtvec = trap handler), ends
// in a jump to itself (end_pc) and carries a trap handler that resumes after the trapping
// 32-bit instruction, or at the link register x1 after an instruction access fault. A program
// that a restart enters may first check the reset state (state_check) before the prologue.
class idscp_cmp_dir_progs;

  typedef idscp_ref_pkg::idscp_rv_asm asm_t;

  idscp_cmp_layout lay;
  asm_t a;
  int unsigned h;
  logic [31:0] end_pc;
  // PCs of the loop body of restart_loop (in program order) and of its divide and device load.
  logic [31:0] loop_pcs[$];
  logic [31:0] loop_div_pc;
  logic [31:0] loop_load_pc;

  function new(idscp_cmp_layout lay);
    this.lay = lay;
  endfunction

  function void begin_prog(int unsigned hi, logic [31:0] base, bit check_state = 1'b0);
    h = hi;
    a = new(base);
    if (check_state) state_check();
    a.li(5'd10, lay.dtcm_data(h));
    a.li(5'd11, lay.ext_data(h));
    a.li(5'd12, lay.itcm_rodata());
    a.li(5'd14, lay.dev_data(h));
    a.la_to(5'd5, "handler");
    a.emit(asm_t::csrrw(5'd0, 12'h305, 5'd5));
  endfunction

  // Ends the program, appends the handler and writes the image.
  function void end_prog(idscp_cmp_mem_sys sys);
    a.label("end");
    end_pc = a.here();
    a.j_to(5'd0, "end");
    a.align(4);
    a.label("handler");
    a.emit(asm_t::csrrs(5'd30, 12'h342, 5'd0));
    a.emit(asm_t::addi(5'd31, 5'd0, 1));
    a.br(3'b001, 5'd30, 5'd31, "h_skip");
    a.emit(asm_t::csrrw(5'd0, 12'h341, 5'd1));
    a.emit(asm_t::mret());
    a.label("h_skip");
    a.emit(asm_t::csrrs(5'd30, 12'h341, 5'd0));
    a.emit(asm_t::addi(5'd30, 5'd30, 4));
    a.emit(asm_t::csrrw(5'd0, 12'h341, 5'd30));
    a.emit(asm_t::mret());
    a.finish();
    foreach (a.bytes[i]) sys.img.write8(a.base + i, a.bytes[i]);
  endfunction

  // Reset state after a restart, checked by the model's values: x1..x31 are ORed into x1 one by
  // one (each step writes x1, so a register that is not zero shows at its step), then the CSRs
  // that a restart resets are read (mstatus, mie, mtvec, mscratch, mepc, mcause, mtval).
  function void state_check();
    for (int unsigned r = 2; r < 32; r++) a.emit(asm_t::or_(5'd1, 5'd1, 5'(r)));
    a.emit(asm_t::csrrs(5'd2, 12'h300, 5'd0));
    a.emit(asm_t::csrrs(5'd3, 12'h304, 5'd0));
    a.emit(asm_t::csrrs(5'd4, 12'h305, 5'd0));
    a.emit(asm_t::csrrs(5'd5, 12'h340, 5'd0));
    a.emit(asm_t::csrrs(5'd6, 12'h341, 5'd0));
    a.emit(asm_t::csrrs(5'd7, 12'h342, 5'd0));
    a.emit(asm_t::csrrs(5'd8, 12'h343, 5'd0));
  endfunction

  // State that a restart must clear: mscratch, mepc, mcause, mtval, a local interrupt enable
  // and mstatus.MPIE take non-zero values, and x15..x31 non-zero values.
  function void dirty_state();
    a.li(5'd5, 32'h5A5A_0F0C + 16 * h);
    a.emit(asm_t::csrrw(5'd0, 12'h340, 5'd5));
    a.emit(asm_t::csrrw(5'd0, 12'h341, 5'd5));
    a.emit(asm_t::csrrw(5'd0, 12'h342, 5'd5));
    a.emit(asm_t::csrrw(5'd0, 12'h343, 5'd5));
    a.li(5'd6, 32'h0001_0000);
    a.emit(asm_t::csrrs(5'd0, 12'h304, 5'd6));
    a.emit(asm_t::addi(5'd6, 5'd0, 12'h080));
    a.emit(asm_t::csrrs(5'd0, 12'h300, 5'd6));
    for (int unsigned r = 15; r < 32; r++) a.emit(asm_t::addi(5'(r), 5'd0, int'(r) * 3 + 1));
  endfunction

  // A load that parks (the test holds its address in the memory model), then a use of it:
  // base x14 for the hart's device area, x11 for its cacheable external area.
  function void parking_load(bit device, int unsigned offset);
    a.emit(asm_t::lw(5'd20, device ? 5'd14 : 5'd11, int'(offset)));
    a.emit(asm_t::add(5'd21, 5'd20, 5'd21));
    a.emit(asm_t::xor_(5'd22, 5'd21, 5'd20));
  endfunction

  // Loop of n iterations loading the eight words of the line at line_addr (pointer x5, counter
  // x13) and folding them into x20..x22: every load result reaches a register the model checks.
  function void line_loads(logic [31:0] line_addr, int unsigned n);
    a.li(5'd5, line_addr);
    a.li(5'd13, n);
    a.label("ll_loop");
    for (int unsigned w = 0; w < 8; w++) begin
      a.emit(asm_t::lw(5'd20, 5'd5, int'(4 * w)));
      a.emit(asm_t::add(5'd21, 5'd21, 5'd20));
    end
    a.emit(asm_t::xor_(5'd22, 5'd22, 5'd21));
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "ll_loop");
  endfunction

  // Loop for restarts at every point of its body (iterations n): ALU work, a divide and its use,
  // a store, a device load at offset (parks) and its use. Records the body's PCs.
  function void restart_loop(int unsigned n, int unsigned offset);
    loop_pcs.delete();
    a.li(5'd13, n);
    a.li(5'd5, 32'h7654_3210 + h);
    a.li(5'd6, 32'h0000_0135 + 2 * h);
    a.label("rl_loop");
    loop_pcs.push_back(a.here());
    a.emit(asm_t::addi(5'd18, 5'd18, 1));
    loop_div_pc = a.here();
    loop_pcs.push_back(a.here());
    a.emit(asm_t::div(5'd7, 5'd5, 5'd6));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::add(5'd5, 5'd5, 5'd7));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::ori(5'd6, 5'd6, 1));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::addi(5'd15, 5'd15, 3));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::xor_(5'd16, 5'd15, 5'd5));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::sw(5'd16, 5'd10, 40));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::addi(5'd17, 5'd16, 5));
    loop_load_pc = a.here();
    loop_pcs.push_back(a.here());
    a.emit(asm_t::lw(5'd20, 5'd14, int'(offset)));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::add(5'd21, 5'd20, 5'd21));
    loop_pcs.push_back(a.here());
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    loop_pcs.push_back(a.here());
    a.br(3'b001, 5'd13, 5'd0, "rl_loop");
  endfunction

  // Back-to-back dependencies through every forwarding distance, load-use from the DTCM, the
  // ITCM and external memory, multiply chains and multiply/ALU mixes, divide results used at once.
  function void dependencies();
    a.li(5'd5, 32'h1234_5678);
    for (int unsigned i = 0; i < 8; i++) begin
      a.emit(asm_t::add(5'd6, 5'd5, 5'd5));
      a.emit(asm_t::xor_(5'd5, 5'd6, 5'd5));
      a.emit(asm_t::addi(5'd7, 5'd6, 3));
      a.emit(asm_t::sub(5'd8, 5'd7, 5'd6));
      a.emit(asm_t::or_(5'd9, 5'd8, 5'd5));
      a.emit(asm_t::c_add(5'd9, 5'd7));
    end
    // distance 1, 2, 3 and 4 consumers of one result
    for (int unsigned d = 0; d < 4; d++) begin
      a.emit(asm_t::addi(5'd15, 5'd15, 17));
      for (int unsigned k = 0; k < d; k++) a.emit(asm_t::addi(5'd16, 5'd16, 1));
      a.emit(asm_t::add(5'd17, 5'd15, 5'd17));
    end
    // load-use and load-to-address chains
    for (int unsigned i = 0; i < 4; i++) begin
      logic [4:0] base = (i == 0) ? 5'd10 : ((i == 1) ? 5'd11 : ((i == 2) ? 5'd12 : 5'd10));
      a.emit(asm_t::sw(5'd9, 5'd10, 16));
      a.emit(asm_t::lw(5'd18, base, 16));
      a.emit(asm_t::add(5'd19, 5'd18, 5'd18));
      a.emit(asm_t::lbu(5'd20, base, 17));
      a.emit(asm_t::sub(5'd21, 5'd20, 5'd19));
      a.emit(asm_t::lh(5'd22, base, 18));
      a.emit(asm_t::nop());
      a.emit(asm_t::add(5'd23, 5'd22, 5'd21));
      a.emit(asm_t::sw(5'd23, 5'd10, 20));
      a.emit(asm_t::lw(5'd24, 5'd10, 20));
      a.emit(asm_t::sw(5'd24, 5'd11, 24));
      a.emit(asm_t::lw(5'd25, 5'd11, 24));
      a.emit(asm_t::xor_(5'd26, 5'd25, 5'd24));
    end
    // multiply chains
    a.li(5'd5, 32'h9E37_79B9);
    a.li(5'd6, 32'h7F4A_7C15);
    for (int unsigned i = 0; i < 6; i++) begin
      a.emit(asm_t::mul(5'd7, 5'd5, 5'd6));
      a.emit(asm_t::mulh(5'd8, 5'd7, 5'd6));
      a.emit(asm_t::mulhu(5'd9, 5'd8, 5'd7));
      a.emit(asm_t::add(5'd5, 5'd9, 5'd7));
      a.emit(asm_t::mulhsu(5'd6, 5'd5, 5'd8));
      a.emit(asm_t::addi(5'd6, 5'd6, 1));
    end
    // divides and their immediate use, zero divisor and overflow
    a.li(5'd15, 32'h8000_0000);
    a.li(5'd16, 32'hFFFF_FFFF);
    a.emit(asm_t::div(5'd17, 5'd15, 5'd16));
    a.emit(asm_t::rem(5'd18, 5'd15, 5'd16));
    a.emit(asm_t::divu(5'd19, 5'd5, 5'd0));
    a.emit(asm_t::remu(5'd20, 5'd5, 5'd0));
    a.emit(asm_t::div(5'd21, 5'd5, 5'd6));
    a.emit(asm_t::add(5'd22, 5'd21, 5'd17));
    a.emit(asm_t::rem(5'd23, 5'd22, 5'd6));
    a.emit(asm_t::mul(5'd24, 5'd23, 5'd23));
    // CSR reads after ALU and counter reads
    a.emit(asm_t::csrrw(5'd0, 12'h340, 5'd24));
    a.emit(asm_t::csrrs(5'd25, 12'h340, 5'd0));
    a.emit(asm_t::csrrs(5'd26, 12'hB02, 5'd0));
    a.emit(asm_t::csrrs(5'd27, 12'hF14, 5'd0));
    a.emit(asm_t::add(5'd28, 5'd27, 5'd26));
  endfunction

  // Divide loop (n iterations) for divider contention.
  function void div_loop(int unsigned n);
    a.li(5'd13, n);
    a.li(5'd5, 32'h7654_3210 + h);
    a.li(5'd6, 32'h0000_0135 + 2 * h);
    a.label("div_loop");
    a.emit(asm_t::div(5'd7, 5'd5, 5'd6));
    a.emit(asm_t::remu(5'd8, 5'd5, 5'd6));
    a.emit(asm_t::add(5'd5, 5'd5, 5'd8));
    a.emit(asm_t::xor_(5'd6, 5'd6, 5'd7));
    a.emit(asm_t::ori(5'd6, 5'd6, 1));
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "div_loop");
  endfunction

  // Data-dependent branches (taken pattern from an LFSR): mispredicts on this hart.
  function void branchy(int unsigned n);
    a.li(5'd13, n);
    a.li(5'd5, 32'hACE1_2345 + h);
    a.label("br_loop");
    a.emit(asm_t::srli(5'd6, 5'd5, 1));
    a.emit(asm_t::andi(5'd7, 5'd5, 1));
    a.emit(asm_t::sub(5'd7, 5'd0, 5'd7));
    a.li(5'd8, 32'hB400_0000);
    a.emit(asm_t::and_(5'd7, 5'd7, 5'd8));
    a.emit(asm_t::xor_(5'd5, 5'd6, 5'd7));
    a.emit(asm_t::andi(5'd9, 5'd5, 3));
    a.br(3'b000, 5'd9, 5'd0, "br_a");
    a.emit(asm_t::addi(5'd15, 5'd15, 1));
    a.cbeqz_to(5'd8, "br_b");
    a.label("br_a");
    a.emit(asm_t::addi(5'd16, 5'd16, 1));
    a.label("br_b");
    a.emit(asm_t::andi(5'd9, 5'd5, 4));
    a.br(3'b001, 5'd9, 5'd0, "br_c");
    a.emit(asm_t::addi(5'd17, 5'd17, 3));
    a.label("br_c");
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "br_loop");
  endfunction

  // Call chain deeper than the return stack (depth levels), repeated reps times.
  function void deep_calls(int unsigned depth, int unsigned reps);
    a.li(5'd13, reps);
    a.label("dc_loop");
    a.j_to(5'd1, "fn0");
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "dc_loop");
    a.j_to(5'd0, "dc_done");
    // fn_i saves x1 in the DTCM area, calls fn_(i+1), restores x1 and returns
    for (int unsigned i = 0; i < depth; i++) begin
      a.label($sformatf("fn%0d", i));
      a.emit(asm_t::addi(5'd15, 5'd15, int'(i) + 1));
      if (i + 1 < depth) begin
        a.emit(asm_t::sw(5'd1, 5'd10, 64 + 4 * int'(i)));
        a.j_to(5'd1, $sformatf("fn%0d", i + 1));
        a.emit(asm_t::lw(5'd1, 5'd10, 64 + 4 * int'(i)));
      end
      if (i % 2 == 0) a.emit(asm_t::jalr(5'd0, 5'd1, 0));
      else a.emit(asm_t::c_jr(5'd1));
    end
    a.label("dc_done");
  endfunction

  // 32-bit instructions straddling 8-byte fetch blocks, also as branch targets and after a
  // taken branch into the middle of a block.
  function void rvc_straddle();
    a.align(8);
    for (int unsigned i = 0; i < 6; i++) begin
      a.emit(asm_t::c_addi(5'd15, 1));
      a.emit(asm_t::c_addi(5'd16, 2));
      a.emit(asm_t::c_addi(5'd17, 3));
      a.emit(asm_t::lui(5'd18, 32'h12345 + i));
      a.emit(asm_t::add(5'd19, 5'd18, 5'd15));
      a.emit(asm_t::c_mv(5'd20, 5'd19));
    end
    a.li(5'd13, 5);
    a.align(8);
    a.emit(asm_t::c_nop());
    a.emit(asm_t::c_nop());
    a.emit(asm_t::c_nop());
    a.label("st_loop");
    a.emit(asm_t::addi(5'd21, 5'd21, 7));
    a.emit(asm_t::c_addi(5'd22, 1));
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "st_loop");
  endfunction

  // Misaligned accesses: each traps (cause 4 or 6) and the handler resumes after it.
  function void misaligned();
    a.emit(asm_t::lw(5'd5, 5'd10, 1));
    a.emit(asm_t::lh(5'd6, 5'd11, 3));
    a.emit(asm_t::lhu(5'd6, 5'd12, 5));
    a.emit(asm_t::sw(5'd5, 5'd10, 2));
    a.emit(asm_t::sh(5'd5, 5'd11, 1));
    a.emit(asm_t::addi(5'd7, 5'd10, 2));
    a.emit(asm_t::amo(5'b00000, 5'd8, 5'd7, 5'd5));
    a.emit(asm_t::lr_w(5'd8, 5'd7));
    a.emit(asm_t::sc_w(5'd8, 5'd7, 5'd5));
    a.emit(asm_t::lw(5'd9, 5'd10, 0));
  endfunction

  // Access faults: closed segment, private register segment, store to the ITCM, store to the
  // private DTCM window, injected error and poison lines, AMO and LR outside the DTCM, fetch from
  // a closed segment and from a faulting external line (addresses given by the test).
  function void access_faults(logic [31:0] err_line, logic [31:0] poison_line,
                              logic [31:0] fetch_err_line, logic [31:0] dtcm_poison);
    a.li(5'd5, 32'h5000_0000);
    a.emit(asm_t::lw(5'd6, 5'd5, 0));
    a.emit(asm_t::sw(5'd6, 5'd5, 4));
    a.li(5'd5, idscp_pkg::PrivRegBase);
    a.emit(asm_t::lw(5'd6, 5'd5, 0));
    a.emit(asm_t::sw(5'd6, 5'd12, 0));
    a.li(5'd5, idscp_pkg::DtcmBase + lay.fw_base());
    a.emit(asm_t::sw(5'd6, 5'd5, 8));
    a.emit(asm_t::lw(5'd7, 5'd5, 8));
    a.li(5'd5, err_line);
    a.emit(asm_t::lw(5'd6, 5'd5, 4));
    a.li(5'd5, poison_line);
    a.emit(asm_t::lw(5'd6, 5'd5, 8));
    a.li(5'd5, dtcm_poison);
    a.emit(asm_t::lw(5'd6, 5'd5, 0));
    a.emit(asm_t::amo(5'b00000, 5'd8, 5'd11, 5'd6));
    a.emit(asm_t::lr_w(5'd8, 5'd11));
    a.emit(asm_t::amo(5'b00001, 5'd8, 5'd10, 5'd6));
    a.emit(asm_t::lr_w(5'd8, 5'd10));
    a.emit(asm_t::sc_w(5'd9, 5'd10, 5'd6));
    a.li(5'd5, 32'h6000_0000);
    a.emit(asm_t::jalr(5'd1, 5'd5, 0));
    a.li(5'd5, fetch_err_line);
    a.emit(asm_t::jalr(5'd1, 5'd5, 0));
    a.emit(asm_t::addi(5'd9, 5'd9, 1));
  endfunction

  // Interrupt of kind irq (mie bit) taken while spinning; the handler clears the mie bit; WFI
  // first with MIE = 0 (wake without a trap), then the spin with MIE = 1.
  function void irq_wait(int unsigned bitno);
    a.li(5'd5, 32'h1 << bitno);
    a.emit(asm_t::csrrs(5'd0, 12'h304, 5'd5));
    a.emit(asm_t::wfi());
    a.emit(asm_t::addi(5'd15, 5'd15, 1));
    a.emit(asm_t::csrrsi(5'd0, 12'h300, 5'd8));
    a.label("irq_spin");
    a.emit(asm_t::csrrs(5'd6, 12'h304, 5'd0));
    a.emit(asm_t::and_(5'd6, 5'd6, 5'd5));
    a.br(3'b001, 5'd6, 5'd0, "irq_spin");
    a.emit(asm_t::csrrci(5'd0, 12'h300, 5'd8));
  endfunction

  // Handler variant for interrupts: clears every mie bit that is pending, returns to mepc.
  function void end_prog_irq(idscp_cmp_mem_sys sys);
    a.label("end");
    end_pc = a.here();
    a.j_to(5'd0, "end");
    a.align(4);
    a.label("handler");
    a.emit(asm_t::csrrs(5'd30, 12'h342, 5'd0));
    a.br(3'b100, 5'd30, 5'd0, "h_irq");
    a.emit(asm_t::csrrs(5'd30, 12'h341, 5'd0));
    a.emit(asm_t::addi(5'd30, 5'd30, 4));
    a.emit(asm_t::csrrw(5'd0, 12'h341, 5'd30));
    a.emit(asm_t::mret());
    a.label("h_irq");
    a.emit(asm_t::addi(5'd16, 5'd16, 1));
    a.emit(asm_t::csrrw(5'd0, 12'h304, 5'd0));
    a.emit(asm_t::mret());
    a.finish();
    foreach (a.bytes[i]) sys.img.write8(a.base + i, a.bytes[i]);
  endfunction

  // Register-file parity: a polling loop whose loop register is read from the array.
  function void parity_loop();
    a.label("par_loop");
    a.emit(asm_t::addi(5'd7, 5'd0, 0));
    a.emit(asm_t::nop());
    a.emit(asm_t::nop());
    a.emit(asm_t::nop());
    a.emit(asm_t::nop());
    a.emit(asm_t::nop());
    a.br(3'b000, 5'd7, 5'd0, "par_loop");
  endfunction

  // FENCE after stores, and FENCE.I after rewriting an instruction of external code.
  function void fences(logic [31:0] patch_at);
    a.emit(asm_t::sw(5'd5, 5'd10, 0));
    a.emit(asm_t::sw(5'd5, 5'd11, 0));
    a.emit(asm_t::fence());
    a.emit(asm_t::lw(5'd6, 5'd11, 0));
    // FENCE as the target of a taken jump whose fall-through is a store (wrong path)
    a.li(5'd16, 32'h0001_6001);
    a.j_to(5'd2, "fn_fence");
    a.emit(asm_t::sh(5'd16, 5'd11, 70));
    a.label("fn_fence");
    a.emit(asm_t::fence());
    a.li(5'd7, patch_at);
    a.emit(asm_t::jalr(5'd1, 5'd7, 0));
    a.li(5'd8, asm_t::addi(5'd20, 5'd20, 77));
    a.emit(asm_t::sw(5'd8, 5'd7, 0));
    a.emit(asm_t::fence_i());
    a.emit(asm_t::jalr(5'd1, 5'd7, 0));
  endfunction

  // A patchable routine at an external address: addi x20, x20, 1; ret.
  function void patch_target(idscp_cmp_mem_sys sys, logic [31:0] at);
    sys.img.write(at, asm_t::addi(5'd20, 5'd20, 1), 4);
    sys.img.write(at + 4, asm_t::jalr(5'd0, 5'd1, 0), 4);
  endfunction

endclass
