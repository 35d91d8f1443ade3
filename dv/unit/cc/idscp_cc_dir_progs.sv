// idscp_cc_dir_progs: directed programs of the control core, hand-assembled with idscp_rv_asm.
// Expected results come from the reference model; each program exercises one feature group.
// Register use: x1..x10 by the program, x11..x15 by the common trap handler (x15 counts traps).
class idscp_cc_dir_progs;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  localparam word_t ItcmCode = 32'h0000_0100;
  localparam word_t ExtCode = 32'h8000_0000;
  localparam word_t Dtcm = 32'h0010_0000;
  localparam word_t ExtData = 32'h9000_0000;
  localparam word_t SharedReg = 32'h0020_3000;  // status block of the shared segment
  localparam word_t PrivReg = 32'h0021_2000;  // CTQ block of the private segment

  idscp_cfg_pkg::cfg_t cfg;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
  endfunction

  // Common handler: exceptions resume after the trapping instruction, instruction access faults
  // resume at x1, interrupts at mepc.
  static function void emit_handler(A p);
    p.label("trap");
    p.emit(A::csrrs(14, 12'h342, 0));
    p.emit(A::csrrs(13, 12'h343, 0));
    p.emit(A::addi(15, 15, 1));
    p.br(idscp_riscv_pkg::F3_BLT, 14, 0, "trap_ret");
    p.emit(A::addi(12, 0, 1));
    p.br(idscp_riscv_pkg::F3_BEQ, 14, 12, "trap_fetch");
    p.emit(A::csrrs(12, 12'h341, 0));
    p.emit(A::lhu(11, 12, 0));
    p.emit(A::andi(11, 11, 3));
    p.emit(A::addi(11, 11, -3));
    p.emit(A::addi(12, 12, 2));
    p.br(idscp_riscv_pkg::F3_BNE, 11, 0, "trap_c");
    p.emit(A::addi(12, 12, 2));
    p.label("trap_c");
    p.emit(A::csrrw(0, 12'h341, 12));
    p.label("trap_ret");
    p.emit(A::mret());
    p.label("trap_fetch");
    p.emit(A::csrrw(0, 12'h341, 1));
    p.emit(A::mret());
  endfunction

  // New program with the handler, mtvec set and x15 = 0; the body follows.
  function idscp_cc_program begin_prog(string name, word_t base = ItcmCode);
    idscp_cc_program g = new(name, cfg, base);
    g.code.j_to(0, "start");
    emit_handler(g.code);
    g.code.label("start");
    g.code.la_to(1, "trap");
    g.code.emit(A::csrrw(0, 12'h305, 1));
    g.code.emit(A::addi(15, 0, 0));
    return g;
  endfunction

  function void end_prog(idscp_cc_program g);
    g.code.label("end");
    g.code.j_to(0, "end");
    g.finish();
  endfunction

  // Fills n bytes of the initial image with a fixed pattern.
  function void fill(idscp_cc_program g, word_t base, int unsigned n, int unsigned seed);
    for (int unsigned i = 0; i < n; i++)
    g.init.write8(base + i, 8'((i * 37 + seed * 11) ^ (i >> 3)));
  endfunction

  // ---------------------------------------------------------------------------------- ALU
  function idscp_cc_program alu(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("alu", base);
    A p = g.code;
    word_t vals[6] = '{32'h0, 32'h1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF, 32'h1234_5678};
    p.li(10, Dtcm + 32'h100);
    foreach (vals[i]) begin
      p.li(1, vals[i]);
      p.li(2, vals[(i+3)%6] ^ 32'h0000_0013);
      for (int f = 0; f < 8; f++) begin
        p.emit(A::op(7'h00, 3'(f), 3, 1, 2));
        p.emit(A::sw(3, 10, 0));
        p.emit(A::addi(10, 10, 4));
      end
      p.emit(A::sub(4, 1, 2));
      p.emit(A::sra(5, 1, 2));
      p.emit(A::addi(6, 1, -2048));
      p.emit(A::slti(7, 1, -1));
      p.emit(A::sltiu(8, 1, 2047));
      p.emit(A::xori(9, 1, -1));
      p.emit(A::ori(3, 1, 1365));
      p.emit(A::andi(4, 4, -256));
      p.emit(A::slli(5, 1, 31));
      p.emit(A::srli(6, 1, 17));
      p.emit(A::srai(7, 1, 9));
      p.emit(A::lui(8, 20'hABCDE));
      p.emit(A::auipc(9, 20'h00123));
      // Back-to-back dependencies (forwarding and interlocks).
      p.emit(A::add(3, 3, 4));
      p.emit(A::add(3, 3, 5));
      p.emit(A::xor_(3, 3, 6));
      p.emit(A::sw(3, 10, 0));
      p.emit(A::addi(10, 10, 4));
    end
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- branches
  function idscp_cc_program branches(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("branches", base);
    A p = g.code;
    word_t vals[4] = '{32'h0, 32'hFFFF_FFFF, 32'h8000_0000, 32'h7FFF_FFFF};
    int n = 0;
    p.emit(A::addi(9, 0, 0));
    foreach (vals[i]) begin
      foreach (vals[j]) begin
        p.li(1, vals[i]);
        p.li(2, vals[j]);
        for (int f = 0; f < 8; f++) begin
          if (f == 2 || f == 3) continue;
          p.br(3'(f), 1, 2, $sformatf("t%0d", n));
          p.emit(A::addi(9, 9, 1));  // not taken
          p.label($sformatf("t%0d", n));
          n++;
        end
      end
    end
    // jal / jalr with link, backward loop of 10 iterations, c.jalr.
    p.j_to(1, "sub");
    p.emit(A::addi(9, 9, 100));
    p.emit(A::addi(3, 0, 10));
    p.label("loop");
    p.emit(A::addi(9, 9, 3));
    p.emit(A::addi(3, 3, -1));
    p.br(idscp_riscv_pkg::F3_BNE, 3, 0, "loop");
    p.la_to(4, "sub");
    p.emit(A::jalr(1, 4, 0));
    p.emit(A::c_jalr(4));
    p.j_to(0, "end");
    p.label("sub");
    p.emit(A::addi(9, 9, 7));
    p.emit(A::jalr(0, 1, 0));
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- memory
  // Loads and stores of every size and sign to one region (DTCM, ITCM, external, registers).
  function idscp_cc_program ldst(string name, word_t data, word_t base = ItcmCode);
    idscp_cc_program g = begin_prog(name, base);
    A p = g.code;
    fill(g, data, 64, 3);
    p.li(10, data);
    p.li(1, 32'h8899_AABB);
    p.li(2, 32'h1357_9BDF);
    for (int k = 0; k < 4; k++) begin
      p.emit(A::sw(1, 10, 16 + 4 * k));
      p.emit(A::sh(2, 10, 32 + 2 * k));
      p.emit(A::sb(1, 10, 48 + k));
      p.emit(A::srli(1, 1, 3));
      p.emit(A::xor_(2, 2, 1));
    end
    for (int k = 0; k < 16; k++) begin
      p.emit(A::lb(3, 10, k + 12));
      p.emit(A::lbu(4, 10, k + 30));
      p.emit(A::lh(5, 10, 2 * (k % 8) + 16));
      p.emit(A::lhu(6, 10, 2 * (k % 8) + 40));
      p.emit(A::lw(7, 10, 4 * (k % 8) + 16));
      p.emit(A::add(8, 3, 7));  // load-use
    end
    // Store then load of the same address, back to back.
    p.emit(A::sw(8, 10, 60));
    p.emit(A::lw(9, 10, 60));
    p.emit(A::sb(9, 10, 61));
    p.emit(A::lh(9, 10, 60));
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- RVC
  function idscp_cc_program rvc(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("rvc", base);
    A p = g.code;
    p.li(2, Dtcm + 32'h200);
    p.emit(A::c_li(8, -5));
    p.emit(A::c_addi(8, 12));
    p.emit(A::c_lui(9, 6'h3F));
    p.emit(A::c_addi16sp(-32));
    p.emit(A::c_addi4spn(10, 16));
    p.emit(A::c_sw(8, 10, 4));
    p.emit(A::c_lw(11, 10, 4));
    p.emit(A::c_swsp(9, 8));
    p.emit(A::c_lwsp(1, 8));
    p.emit(A::c_mv(12, 8));
    p.emit(A::c_add(12, 11));
    p.emit(A::c_sub(12, 8));
    p.emit(A::c_xor(12, 9));
    p.emit(A::c_or(11, 9));
    p.emit(A::c_and(11, 8));
    p.emit(A::c_andi(12, -16));
    p.emit(A::c_srai(12, 4));
    p.emit(A::c_srli(9, 12));
    p.emit(A::c_slli(11, 28));
    p.cbeqz_to(8, "bad");
    p.cbnez_to(8, "f1");
    p.label("bad");
    p.emit(A::c_li(13, 1));
    p.label("f1");
    p.cjal_to("sub");
    p.cj_to("f2");
    p.emit(A::c_li(13, 2));
    p.label("sub");
    p.emit(A::c_addi(14, 3));
    p.emit(A::c_jr(1));
    p.label("f2");
    // 32-bit instructions at 2-byte offsets (straddling 4- and 8-byte boundaries).
    for (int k = 0; k < 6; k++) begin
      p.emit(A::c_addi(3, 1));
      p.emit(A::addi(4, 3, k));
      p.emit(A::c_mv(5, 4));
    end
    p.emit(A::c_nop());
    p.emit(A::c_ebreak());  // breakpoint exception
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- M
  function idscp_cc_program muldiv(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("muldiv", base);
    A p = g.code;
    word_t vals[8] = '{
        32'h0,
        32'h1,
        32'hFFFF_FFFF,
        32'h8000_0000,
        32'h7FFF_FFFF,
        32'h0000_0007,
        32'hFFFF_FFF9,
        32'h1234_5678
    };
    p.li(10, Dtcm + 32'h300);
    foreach (vals[i]) begin
      foreach (vals[j]) begin
        if ((i + j) % 2 == 1 && i != 0 && j != 0 && i != 2 && j != 2) continue;
        p.li(1, vals[i]);
        p.li(2, vals[j]);
        for (int f = 0; f < 8; f++) p.emit(A::muldiv(3'(f), 3 + f % 6, 1, 2));
        p.emit(A::muldiv(3'd0, 3, 3, 4));  // dependent chain
        p.emit(A::muldiv(3'd4, 5, 3, 1));
        p.emit(A::add(6, 5, 3));
        p.emit(A::sw(6, 10, 0));
        p.emit(A::addi(10, 10, 4));
      end
    end
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- CSRs
  function idscp_cc_program csr(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("csr", base);
    A p = g.code;
    logic [11:0] ro[$] = '{
        12'h301,
        12'hF11,
        12'hF12,
        12'hF13,
        12'hF14,
        12'h310,
        12'hB00,
        12'hB02,
        12'hB80,
        12'hB82,
        12'hC00,
        12'hC01,
        12'hC02,
        12'hC80,
        12'hC81,
        12'hC82,
        12'hFC0,
        12'h344,
        12'h306
    };
    p.li(1, 32'hA5A5_0F0F);
    p.emit(A::csrrw(2, 12'h340, 1));
    p.emit(A::csrrsi(3, 12'h340, 5'h10));
    p.emit(A::csrrci(4, 12'h340, 5'h0F));
    p.emit(A::csrrs(5, 12'h340, 0));
    p.emit(A::csrrc(6, 12'h340, 1));
    p.emit(A::csrrwi(7, 12'h340, 5'h1F));
    p.emit(A::addi(8, 7, 1));  // CSR read-use
    foreach (ro[i]) p.emit(A::csrrs(9, ro[i], 0));
    p.emit(A::csrrw(0, 12'hB02, 0));
    p.emit(A::nop());
    p.emit(A::csrrs(9, 12'hB02, 0));
    p.li(1, 32'hFFFF_FFFF);
    foreach (ro[i]) begin
      if (ro[i] == 12'h344 || ro[i] == 12'h306 || ro[i] == 12'h310) continue;
      if (ro[i] >= 12'hB00 && ro[i] <= 12'hB82) continue;
      p.emit(A::csrrw(9, ro[i], 1));  // read-only CSR: illegal
    end
    foreach (ro[i]) p.emit(A::csrrs(0, ro[i], 0));
    p.emit(A::csrrw(0, 12'h305, 1));
    p.emit(A::csrrs(3, 12'h305, 0));
    p.la_to(2, "trap");
    p.emit(A::csrrw(0, 12'h305, 2));
    p.emit(A::csrrw(0, 12'h341, 1));
    p.emit(A::csrrs(3, 12'h341, 0));
    p.emit(A::csrrw(0, 12'h342, 1));
    p.emit(A::csrrs(3, 12'h342, 0));
    p.emit(A::csrrw(0, 12'h343, 1));
    p.emit(A::csrrs(3, 12'h343, 0));
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrs(3, 12'h304, 0));
    p.emit(A::csrrw(0, 12'h304, 0));
    p.emit(A::csrrw(0, 12'h306, 1));
    p.emit(A::csrrs(3, 12'h306, 0));
    p.li(1, 32'h0002_1880);  // mstatus: MPRV, MPP, MPIE (MIE stays 0)
    p.emit(A::csrrw(0, 12'h300, 1));
    p.emit(A::csrrs(3, 12'h300, 0));
    p.li(1, 32'h0000_0800);
    p.emit(A::csrrw(0, 12'h300, 1));
    p.emit(A::csrrs(3, 12'h300, 0));
    p.emit(A::csrrw(0, 12'h300, 0));
    p.emit(A::csrrs(3, 12'h123, 0));  // no such CSR
    p.emit(A::csrrs(3, 12'h7B0, 0));  // dcsr outside debug mode
    p.emit(A::csrrs(3, 12'h7B1, 0));  // dpc outside debug mode
    // Dependent CSR sequences (CSR hazards).
    p.emit(A::csrrw(0, 12'h340, 8));
    p.emit(A::csrrs(4, 12'h340, 0));
    p.emit(A::csrrw(4, 12'h340, 4));
    p.emit(A::csrrs(5, 12'h340, 4));
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- privilege
  function idscp_cc_program priv(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("ecall_mret_umode", base);
    A p = g.code;
    p.emit(A::ecall());
    p.la_to(1, "user");
    p.emit(A::csrrw(0, 12'h341, 1));
    p.emit(A::csrrw(0, 12'h300, 0));
    p.li(3, 32'h1);
    p.emit(A::csrrw(0, 12'h306, 3));
    p.li(4, 32'hFFFF_FFFF);
    p.emit(A::csrrw(0, 12'h3B0, 4));
    p.li(4, 32'h0000_001F);
    p.emit(A::csrrw(0, 12'h3A0, 4));
    p.emit(A::mret());
    p.label("user");
    p.emit(A::ecall());
    p.emit(A::csrrs(5, 12'h300, 0));
    p.emit(A::mret());
    p.emit(A::csrrs(5, 12'hC00, 0));
    p.emit(A::csrrs(6, 12'hC02, 0));
    p.emit(A::csrrs(6, 12'hC01, 0));
    p.emit(A::wfi());
    p.emit(A::c_ebreak());
    p.li(7, Dtcm + 32'h40);
    p.emit(A::sw(7, 7, 0));
    p.emit(A::lw(8, 7, 0));
    p.emit(A::ecall());
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- illegal
  function idscp_cc_program illegal(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("illegal", base);
    A p = g.code;
    word_t bad[$] = '{
        32'h0000_0000,
        A::c_lui(5, 0),
        A::c_addi16sp(0),
        A::c_jr(0),
        A::c_lwsp(0, 4),
        A::c_srli(8, 32),
        A::c_slli(8, 33),
        32'h0000_6000,
        32'h0000_2002,
        32'h0000_9C21,
        32'h0000_8000,
        32'h0000_A000,
        32'h0000_E002,
        A::c_mv(16, 1),
        A::c_add(3, 20),
        A::c_lwsp(17, 4),
        A::add(16, 1, 2),
        A::addi(1, 17, 0),
        A::sw(18, 2, 0),
        A::lui(31, 1),
        A::jal(16, 8),
        A::csrrw(20, 12'h340, 0),
        A::csrrs(1, 12'h340, 21),
        A::slli(1, 1, 0) | 32'h0200_0000,
        A::srai(1, 1, 1) | 32'h0200_0000,
        A::op(7'h02, 3'b000, 1, 2, 3),
        A::op(7'h20, 3'b001, 1, 2, 3),
        A::load(3'b011, 1, 2, 0),
        A::load(3'b110, 1, 2, 0),
        A::store(3'b011, 1, 2, 0),
        A::branch(3'b010, 1, 2, 8),
        A::jalr(1, 2, 0) | 32'h0000_1000,
        A::amo(5'b00000, 1, 2, 3),
        A::lr_w(1, 2),
        32'h0000_007F,
        32'h0000_001F,
        32'h0020_0073,
        idscp_riscv_pkg::INSN_DRET,
        32'h0000_4073,
        32'h0000_200F,
        32'h0000_0007,
        32'h0000_0027,
        32'h0000_0053,
        32'h0000_001B,
        32'hFFFF_FFFF
    };
    foreach (bad[i]) begin
      if (A::is_compressed(bad[i])) p.half(bad[i][15:0]);
      else p.word(bad[i]);
      p.emit(A::addi(1, 1, 1));
    end
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- faults
  // Misaligned loads and stores, address-map faults on load, store and fetch.
  function idscp_cc_program faults(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("misaligned_and_map", base);
    A p = g.code;
    word_t regions[$] = '{Dtcm, ExtData, SharedReg};
    word_t holes[$] = '{
        32'h0030_0000,
        32'h0022_0000,
        Dtcm + cfg.dtcm_bytes,
        32'h0000_0000 + cfg.itcm_bytes,
        32'hFFFF_F800,
        32'h003F_FFFC
    };
    foreach (regions[r]) begin
      p.li(10, regions[r]);
      for (int o = 1; o < 4; o++) begin
        p.emit(A::lh(3, 10, o + 8));
        p.emit(A::lw(3, 10, o + 8));
        p.emit(A::sh(3, 10, o + 8));
        p.emit(A::sw(3, 10, o + 8));
      end
      p.emit(A::lhu(4, 10, 10));
      p.emit(A::sh(4, 10, 14));
    end
    foreach (holes[h]) begin
      p.li(10, holes[h]);
      p.emit(A::lw(3, 10, 0));
      p.emit(A::sw(3, 10, 0));
      p.emit(A::lb(3, 10, 3));
      p.emit(A::jalr(1, 10, 0));  // instruction access fault, resume at x1
    end
    p.li(10, Dtcm);
    p.emit(A::jalr(1, 10, 0));  // DTCM is not executable
    p.li(10, SharedReg);
    p.emit(A::jalr(1, 10, 0));  // registers are not executable
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- PMP
  function idscp_cc_program pmp(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("pmp", base);
    A p = g.code;
    word_t d = Dtcm;
    p.li(1, 32'h0010_0000 >> 2);  // region 0 TOR: ITCM window, RX
    p.emit(A::csrrw(0, 12'h3B0, 1));
    p.li(1, (d + 32'h10) >> 2);  // region 1 NA4: R
    p.emit(A::csrrw(0, 12'h3B1, 1));
    p.li(1, ((d + 32'h100) >> 2) | 32'h1F);  // region 2 NAPOT 256 B: RW
    p.emit(A::csrrw(0, 12'h3B2, 1));
    p.li(1, ((d + 32'h200) >> 2) | 32'h7);  // region 3 NAPOT 64 B, locked, no access
    p.emit(A::csrrw(0, 12'h3B3, 1));
    p.li(1, 32'h981B_110D);
    p.emit(A::csrrw(0, 12'h3A0, 1));
    p.emit(A::csrrs(2, 12'h3A0, 0));
    p.li(3, d + 32'h200);
    p.emit(A::lw(4, 3, 0));  // locked: faults in M
    p.emit(A::sw(4, 3, 8));
    p.emit(A::csrrw(0, 12'h3B3, 0));  // locked address: ignored
    p.emit(A::csrrs(5, 12'h3B3, 0));
    p.emit(A::csrrw(0, 12'h3A0, 0));  // byte 3 locked: kept
    p.emit(A::csrrs(5, 12'h3A0, 0));
    p.li(1, 32'h981B_110D);
    p.emit(A::csrrw(0, 12'h3A0, 1));
    p.li(1, 32'h0002_0000);  // MPRV = 1, MPP = U
    p.emit(A::csrrw(0, 12'h300, 1));
    p.li(3, d);
    p.emit(A::lw(6, 3, 32'h10));  // NA4 R
    p.emit(A::sw(6, 3, 32'h10));  // fault
    p.emit(A::lw(6, 3, 32'h14));  // no match: fault
    p.emit(A::sw(6, 3, 32'h104));  // NAPOT RW
    p.emit(A::csrrw(0, 12'h300, 0));
    p.emit(A::sw(6, 3, 32'h10));  // M without MPRV: allowed
    p.la_to(6, "user");
    p.emit(A::csrrw(0, 12'h341, 6));
    p.emit(A::mret());
    p.label("user");
    p.emit(A::lw(7, 3, 32'h10));
    p.emit(A::sw(7, 3, 32'h10));
    p.emit(A::lw(7, 3, 32'h14));
    p.emit(A::sw(3, 3, 32'h1FC));
    p.emit(A::lw(8, 3, 32'h1FC));
    p.emit(A::lh(8, 3, 32'h1FE));
    p.emit(A::sw(3, 3, 32'h200));
    p.emit(A::lw(8, 3, 32'h100));
    p.emit(A::lw(8, 3, 32'h0FC));  // just below region 2
    p.li(9, ExtData);
    p.emit(A::lw(8, 9, 0));  // external: no match in U
    p.emit(A::jalr(1, 9, 0));  // fetch outside region 0: fault
    p.emit(A::ecall());
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- interrupts
  // mtip, meip, msip and local interrupts, direct and vect mtvec, two at once, wfi wake.
  function idscp_cc_program irq(bit vect, word_t base = ItcmCode);
    idscp_cc_program g = begin_prog(vect ? "irq_vectored" : "irq_direct", base);
    A p = g.code;
    int unsigned lines[$] = '{7, 11, 3, 16, 17, 19, 23, 31};
    if (vect) begin
      p.j_to(0, "vec_done");
      p.align(256);
      p.label("vec");
      for (int k = 0; k < 32; k++) p.j_to(0, "trap");
      p.label("vec_done");
      p.la_to(1, "vec");
      p.emit(A::ori(1, 1, 1));
      p.emit(A::csrrw(0, 12'h305, 1));
    end
    p.li(1, 32'hFFFF_0888);
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrsi(0, 12'h300, 8));
    foreach (lines[i]) begin
      p.label($sformatf("w%0d", i));
      p.emit(A::addi(2, 0, 40));
      p.label($sformatf("l%0d", i));
      p.emit(A::addi(2, 2, -1));
      p.br(idscp_riscv_pkg::F3_BNE, 2, 0, $sformatf("l%0d", i));
    end
    // Two lines at once: priority.
    p.label("both");
    p.emit(A::csrrci(0, 12'h300, 8));
    p.emit(A::addi(2, 0, 20));
    p.label("lb");
    p.emit(A::addi(2, 2, -1));
    p.br(idscp_riscv_pkg::F3_BNE, 2, 0, "lb");
    p.label("both_on");
    p.emit(A::csrrsi(0, 12'h300, 8));
    p.emit(A::nop());
    p.emit(A::nop());
    p.label("pre_wfi1");
    p.emit(A::nop());
    // wfi with MIE = 1: the interrupt wakes the core and is taken.
    p.label("wfi1");
    p.emit(A::wfi());
    p.emit(A::addi(3, 3, 1));
    // wfi with MIE = 0: the pending interrupt wakes the core without a trap.
    p.label("pre_wfi2");
    p.emit(A::csrrci(0, 12'h300, 8));
    p.label("wfi2");
    p.emit(A::wfi());
    p.emit(A::addi(3, 3, 1));
    p.emit(A::nop());
    end_prog(g);
    foreach (lines[i]) g.add_irq(p.addr_of($sformatf("w%0d", i)), 5 + 3 * i, lines[i]);
    g.add_irq(p.addr_of("both"), 2, 7);
    g.add_irq(p.addr_of("both"), 3, 11);
    g.add_irq(p.addr_of("both"), 4, 18);
    // WFI retires only once an interrupt is pending: raise the line from the instruction before.
    g.add_irq(p.addr_of("pre_wfi1"), 60, 7);
    g.add_irq(p.addr_of("pre_wfi2"), 60, 11, 200);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- bus errors
  // Error and poison responses: loads from TCM, external and register ports, fetch from
  // external memory and ITCM. A store to a register segment is posted: its error response does
  // not fault but pulses bus_err_o (the responder alone answers it with an error; the store
  // writes zero, so the model's write leaves the same image as the refused one).
  function idscp_cc_program mem_errors(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("mem_errors", base);
    A p = g.code;
    word_t targets[$] = '{
        Dtcm + 32'h80,
        Dtcm + 32'h88,
        ExtData + 32'h40,
        SharedReg + 32'h10,
        PrivReg + 32'h20,
        32'h0000_0F00
    };
    foreach (targets[i]) begin
      idscp_pkg::region_e r = idscp_pkg::decode_region(targets[i]);
      bit rb = r inside {idscp_pkg::REGION_SHARED, idscp_pkg::REGION_PRIVATE};
      g.init.add_error(targets[i], 8, 1'b1, 1'b1, !rb);
      if (rb) begin
        g.add_dut_store_error(targets[i], 8);
        g.exp_store_errs++;
      end
      p.li(10, targets[i]);
      p.emit(A::lw(3, 10, 0));
      p.emit(A::lbu(4, 10, 5));
      // Store error: store access fault. The TCM answers only a read-modify-write (sub-word)
      // store with an error; a full-word TCM store replaces the word and is posted. A register
      // segment store is posted (bus_err_o).
      if (r inside {idscp_pkg::REGION_ITCM, idscp_pkg::REGION_DTCM}) p.emit(A::sh(3, 10, 4));
      else if (rb) p.emit(A::sw(0, 10, 4));
      else p.emit(A::sw(3, 10, 4));
      p.emit(A::sb(3, 10, 12));  // next doubleword: no error
      p.emit(A::lw(5, 10, 8));  // next doubleword: no error
      p.emit(A::add(6, 3, 4));
    end
    g.init.add_error(ExtCode + 32'h100, 8, 1'b1, 1'b0, 1'b0);
    p.li(10, ExtCode + 32'h100);
    p.emit(A::jalr(1, 10, 0));  // fetch error: instruction access fault
    p.li(10, 32'h0000_0F00);
    p.emit(A::jalr(1, 10, 0));  // ITCM fetch error
    end_prog(g);
    // Code at ExtCode + 0xF8: a 32-bit instruction whose second half is in the error range.
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- CRC32
  function idscp_cc_program crc32(string name, word_t base, word_t data, int unsigned len);
    idscp_cc_program g = new(name, cfg, base);
    A p = g.code;
    fill(g, data, len, 5);
    p.li(10, data);
    p.li(11, len);
    p.li(12, 32'hFFFF_FFFF);
    p.li(13, 32'hEDB8_8320);
    p.label("byte");
    p.emit(A::lbu(14, 10, 0));
    p.emit(A::c_xor(12, 14));
    p.emit(A::c_li(15, 8));
    p.label("bit");
    p.emit(A::andi(14, 12, 1));
    p.emit(A::c_srli(12, 1));
    p.cbeqz_to(14, "skip");
    p.emit(A::c_xor(12, 13));
    p.label("skip");
    p.emit(A::c_addi(15, -1));
    p.cbnez_to(15, "bit");
    p.emit(A::c_addi(10, 1));
    p.emit(A::c_addi(11, -1));
    p.cbnez_to(11, "byte");
    p.emit(A::xori(12, 12, -1));
    p.li(1, data + len + 4);
    p.emit(A::sw(12, 1, 0));
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- fence.i
  // Self-modifying code: store a new instruction into the ITCM, fence.i, execute it.
  function idscp_cc_program fence_i(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("fence_i", base);
    A p = g.code;
    p.la_to(10, "patch");
    p.li(1, A::addi(3, 0, 77));
    p.emit(A::sw(1, 10, 0));
    p.emit(A::fence());
    p.emit(A::fence_i());
    p.label("patch");
    p.emit(A::addi(3, 0, 1));
    p.emit(A::addi(4, 3, 0));
    end_prog(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- posting
  // Posted full-word TCM stores: a load right behind a store to the same word, to another word
  // and through the other TCM, a sub-word store behind a posted one, back-to-back posted
  // stores, a store followed by register-bus and external accesses (which wait until the
  // posted store is written), a store before an interrupt and a store before FENCE.I.
  function idscp_cc_program posted(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("posted", base);
    A p = g.code;
    p.li(10, Dtcm + 32'h200);
    p.li(9, 32'h0000_0E00);  // ITCM data
    p.li(8, ExtData + 32'h80);
    p.li(7, SharedReg);
    p.li(1, 32'h1111_2222);
    p.li(2, 32'h3333_4444);
    for (int r = 0; r < 2; r++) begin
      p.emit(A::sw(1, 10, 0));
      p.emit(A::lw(3, 10, 0));  // same word, back to back
      p.emit(A::sw(2, 10, 4));
      p.emit(A::lw(4, 10, 0));  // other word of the doubleword
      p.emit(A::sw(3, 9, 8));
      p.emit(A::lw(5, 9, 8));  // ITCM data through the data port
      p.emit(A::sw(1, 10, 8));
      p.emit(A::sb(2, 10, 9));  // sub-word store behind a posted one
      p.emit(A::lw(6, 10, 8));
      p.emit(A::sw(1, 10, 12));
      p.emit(A::sw(2, 10, 16));
      p.emit(A::sw(3, 10, 20));
      p.emit(A::sw(4, 10, 24));
      p.emit(A::lw(6, 10, 20));
      p.emit(A::add(6, 6, 5));
      p.emit(A::sw(6, 10, 28));
      p.emit(A::lw(6, 8, 0));  // external load behind a posted store
      p.emit(A::sw(5, 10, 32));
      p.emit(A::sw(6, 7, 0));  // register-bus store behind a posted store
      p.emit(A::sw(1, 10, 36));
      p.emit(A::lw(6, 7, 0));  // register-bus load behind a posted store
      p.emit(A::sw(6, 10, 40));
      p.emit(A::sw(6, 8, 4));  // external store behind a posted store
      p.emit(A::lw(3, 10, 40));
      p.emit(A::addi(1, 1, 17));
      p.emit(A::addi(2, 2, -5));
      p.emit(A::addi(10, 10, 64));
    end
    // Store right before an interrupt is taken (mtip raised from the store's retirement).
    p.emit(A::addi(1, 0, 128));
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrsi(0, 12'h300, 8));
    p.label("irq_store");
    p.emit(A::sw(2, 10, 0));
    p.emit(A::lw(3, 10, 0));
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::csrrci(0, 12'h300, 8));
    p.emit(A::lw(4, 10, 0));
    // Store of an instruction into the ITCM, FENCE.I right behind it, then execute it.
    p.la_to(9, "patch");
    p.li(1, A::addi(3, 0, 99));
    p.emit(A::sw(1, 9, 0));
    p.emit(A::fence_i());
    p.label("patch");
    p.emit(A::addi(3, 0, 1));
    p.emit(A::sw(3, 10, 4));
    end_prog(g);
    g.add_irq(g.code.addr_of("irq_store"), 0, 7, 0);
    return g;
  endfunction

  // Posted register-bus stores with a responder that accepts back to back and answers in order
  // (latency 4, as the fabric): stores to one port one per cycle, loads of the same port behind
  // them (reading the last value), the other register port behind them, sub-word stores, TCM
  // and external accesses and FENCE between them, a store loop, a store right before an
  // interrupt, and error responses to posted stores on both ports (the responder alone answers
  // them with an error; the stores write zero, so the model's writes leave the same image).
  function idscp_cc_program rb_post(word_t base = ItcmCode);
    idscp_cc_program g = begin_prog("rb_post", base);
    A p = g.code;
    g.knobs.rb_pipelined = 1'b1;
    g.knobs.rb_lat_min   = 4;
    g.knobs.rb_lat_max   = 4;
    p.li(7, SharedReg + 32'h40);
    p.li(8, PrivReg + 32'h40);
    p.li(10, Dtcm + 32'h300);
    p.li(9, ExtData + 32'hC0);
    p.li(1, 32'h0102_0304);
    p.li(2, 32'hA5A5_5A5A);
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 8; i++) p.emit(A::sw((i % 2) ? 2 : 1, 8, 4 * i));
      p.emit(A::lw(3, 8, 28));  // same port, behind eight posted stores
      p.emit(A::sw(3, 8, 0));
      p.emit(A::sw(1, 8, 0));
      p.emit(A::lw(4, 8, 0));  // the last of two stores to the word
      for (int i = 0; i < 4; i++) p.emit(A::sw(4, 7, 4 * i));
      p.emit(A::lw(5, 8, 4));  // other register port behind posted shared stores
      p.emit(A::lw(6, 7, 12));
      p.emit(A::sb(2, 7, 1));  // sub-word stores
      p.emit(A::sh(1, 7, 6));
      p.emit(A::lw(3, 7, 0));
      p.emit(A::lhu(4, 7, 4));
      p.emit(A::sw(3, 8, 8));  // TCM accesses next to posted register stores
      p.emit(A::sw(3, 10, 0));
      p.emit(A::lw(5, 10, 0));
      p.emit(A::sw(5, 8, 12));
      p.emit(A::lw(6, 10, 4));
      p.emit(A::sw(6, 7, 8));
      p.emit(A::lw(6, 9, 0));  // external load behind a posted store
      p.emit(A::sw(6, 8, 16));
      p.emit(A::sw(6, 9, 4));  // external store behind a posted store
      p.emit(A::sw(2, 8, 20));
      p.emit(A::fence());  // waits for every response
      p.emit(A::lw(3, 8, 20));
      p.emit(A::add(1, 1, 3));
      p.emit(A::addi(2, 2, 77));
      p.emit(A::addi(10, 10, 16));
    end
    // A loop of stores to one register.
    p.emit(A::addi(11, 0, 6));
    p.label("rb_loop");
    p.emit(A::sw(11, 8, 24));
    p.emit(A::addi(11, 11, -1));
    p.cbnez_to(11, "rb_loop");
    p.emit(A::lw(12, 8, 24));
    // Error responses to posted stores: two back to back on the private port, one on the shared
    // port, with good stores around them; execution continues without a trap.
    g.add_dut_store_error(PrivReg + 32'h100, 8);
    g.add_dut_store_error(SharedReg + 32'h100, 4);
    g.exp_store_errs += 3;
    p.li(13, PrivReg + 32'h100);
    p.li(14, SharedReg + 32'h100);
    p.emit(A::sw(1, 8, 0));
    p.emit(A::sw(0, 13, 0));
    p.emit(A::sw(0, 13, 4));
    p.emit(A::sw(2, 8, 4));
    p.emit(A::sw(0, 14, 0));
    p.emit(A::sw(1, 7, 0));
    p.emit(A::lw(3, 8, 4));
    p.emit(A::lw(4, 7, 0));
    // Store right before an interrupt is taken (mtip raised from the store's retirement).
    p.emit(A::addi(1, 0, 128));
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrsi(0, 12'h300, 8));
    p.label("irq_rb_store");
    p.emit(A::sw(2, 8, 8));
    p.emit(A::sw(3, 8, 12));
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::nop());
    p.emit(A::csrrci(0, 12'h300, 8));
    p.emit(A::lw(5, 8, 12));
    end_prog(g);
    g.add_irq(g.code.addr_of("irq_rb_store"), 0, 7, 0);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- jumps first
  // Data words between jumps and their targets: never executed, each harmful when it is (an
  // illegal word, a backward JAL and a backward branch whose prediction would redirect fetch, a
  // CSR write and an ECALL) and the first an all-ones halfword that would start a 32-bit fetch.
  static function void data_words(A p, int unsigned n);
    word_t w[6] = '{
        32'hFFFF_FFFF,
        32'h0000_0000,
        A::jal(0, -16),
        A::beq(0, 0, -20),
        A::csrrw(0, 12'h305, 0),
        A::ecall()
    };
    for (int unsigned i = 0; i < n; i++) p.word(w[i%6]);
  endfunction

  // Data halfwords (reserved compressed encoding 0) up to byte offset off of an 8-byte block:
  // off 6 places a following 32-bit instruction across two fetch blocks.
  static function void pad_to(A p, int unsigned off);
    while ((p.here() % 8) != off) p.half(16'h0000);
  endfunction

  // Jumps as the first instruction of a fetch stream. At the boot address: JAL over a NOP and
  // data words (at boot address 0 exactly the word 0x0180006f, j 0x18). Then JALs and backward
  // branches as the first instruction at a target of each redirect source: a decode prediction
  // (JAL, backward branch), an execute correction (taken forward branch, not-taken backward
  // branch, JALR), a writeback redirect (CSR write, FENCE.I, MRET) and a trap vector (direct
  // mode, and an interrupt in vectored mode), with 32-bit jumps across two fetch blocks and
  // compressed jumps. fe_delay: cycles from reset release to fetch enable. The jumps write
  // their link registers and the loops count in registers the scoreboard compares.
  function idscp_cc_program jal_first(string name, word_t base, int unsigned fe_delay = 0);
    idscp_cc_program g = new(name, cfg, base);
    A p = g.code;
    g.fetch_enable_delay = fe_delay;
    p.j_to(0, "start");
    p.emit(A::nop());
    data_words(p, 4);
    p.label("start");
    p.la_to(1, "tvec");
    p.emit(A::csrrw(0, 12'h305, 1));
    p.emit(A::addi(15, 0, 0));
    p.li(10, Dtcm + 32'h500);
    // Chain of JALs, each the first instruction at the previous one's target: a 32-bit JAL
    // across two blocks, a compressed one, one with a link.
    p.j_to(0, "c1");
    data_words(p, 2);
    pad_to(p, 6);
    p.label("c1");
    p.j_to(0, "c2");
    data_words(p, 1);
    pad_to(p, 2);
    p.label("c2");
    p.cj_to("c3");
    data_words(p, 1);
    p.label("c3");
    p.j_to(1, "c4");
    data_words(p, 3);
    p.label("c4");
    p.emit(A::sw(1, 10, 0));
    // Backward branch as the first instruction at a JAL target (taken three times, then not
    // taken: execute corrects to the JAL behind it), and a JAL at the branch target.
    p.emit(A::addi(2, 0, 4));
    p.emit(A::addi(3, 0, 0));
    p.j_to(0, "bb");
    data_words(p, 2);
    p.label("bl");
    p.j_to(0, "bdec");
    data_words(p, 1);
    p.label("bdec");
    p.emit(A::addi(2, 2, -1));
    p.emit(A::addi(3, 3, 5));
    p.j_to(0, "bb");
    data_words(p, 2);
    pad_to(p, 6);
    p.label("bb");
    p.br(idscp_riscv_pkg::F3_BNE, 2, 0, "bl");
    p.j_to(0, "bdone");
    data_words(p, 2);
    p.label("bdone");
    p.emit(A::sw(3, 10, 4));
    // Backward branch as the first instruction at a taken forward branch's target (execute
    // redirect), compressed JAL behind it after its not-taken correction.
    p.emit(A::addi(4, 0, 2));
    p.label("fl");
    p.emit(A::addi(4, 4, -1));
    p.emit(A::addi(3, 3, 1));
    p.br(idscp_riscv_pkg::F3_BEQ, 0, 0, "fb");
    data_words(p, 2);
    p.label("fb");
    p.br(idscp_riscv_pkg::F3_BNE, 4, 0, "fl");
    p.cj_to("fdone");
    data_words(p, 1);
    p.label("fdone");
    // JAL as the first instruction at a JALR target, backward branch at that JAL's target.
    p.la_to(5, "jr_t");
    p.emit(A::jalr(1, 5, 0));
    data_words(p, 2);
    pad_to(p, 4);
    p.label("jr_t");
    p.j_to(6, "jr_b");
    data_words(p, 1);
    p.label("jr_l");
    p.emit(A::addi(3, 3, 7));
    p.j_to(0, "jr_done");
    data_words(p, 1);
    p.label("jr_b");
    p.br(idscp_riscv_pkg::F3_BEQ, 0, 0, "jr_l");
    data_words(p, 1);
    p.label("jr_done");
    p.emit(A::sw(1, 10, 8));
    p.emit(A::sw(6, 10, 12));
    // JAL as the first instruction after writeback redirects: a CSR write, FENCE.I.
    p.emit(A::csrrw(0, 12'h340, 3));
    p.j_to(0, "w1");
    data_words(p, 2);
    p.label("w1");
    p.emit(A::fence_i());
    p.cj_to("w2");
    data_words(p, 1);
    p.label("w2");
    // Exception: the JAL at the trap vector goes to the handler; its MRET returns to a JAL.
    p.emit(A::ecall());
    p.j_to(0, "e1");
    data_words(p, 2);
    p.label("e1");
    p.emit(A::addi(7, 15, 0));
    // Interrupt in vectored mode: JALs at the exception entry and at the timer entry (7), data
    // words at the entries between them.
    p.la_to(1, "vtab");
    p.emit(A::ori(1, 1, 1));
    p.emit(A::csrrw(0, 12'h305, 1));
    p.emit(A::addi(8, 0, 0));
    p.emit(A::addi(1, 0, 128));
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrsi(0, 12'h300, 8));
    p.label("irq_at");
    for (int i = 0; i < 8; i++) p.emit(A::addi(8, 8, 1));
    p.emit(A::csrrci(0, 12'h300, 8));
    p.emit(A::sw(8, 10, 16));
    p.emit(A::sw(15, 10, 20));
    p.label("end");
    p.j_to(0, "end");
    // Direct trap vector at byte 4 of a block: a JAL, then data words.
    data_words(p, 1);
    pad_to(p, 4);
    p.label("tvec");
    p.j_to(0, "trap");
    data_words(p, 3);
    // Vector table: 64-byte aligned.
    while ((p.here() % 64) != 0) p.half(16'h0000);
    p.label("vtab");
    p.j_to(0, "trap");
    data_words(p, 6);
    p.j_to(0, "trap");
    data_words(p, 2);
    emit_handler(p);
    g.finish();
    g.add_irq(p.addr_of("irq_at"), 2, 7);
    return g;
  endfunction

  // ---------------------------------------------------------------------------------- cycles
  // One measurement program per instruction class: PerfCount instances of the class between the
  // labels perf_begin and perf_end, code in the ITCM. The directed test runs them with ideal
  // responders and prints (cycles from perf_begin to perf_end retired - 1) / PerfCount.
  localparam int unsigned PerfCount = 16;

  function idscp_cc_program perf(string cls);
    idscp_cc_program g = begin_prog({"perf_", cls});
    A p = g.code;
    g.perf_class = cls;
    g.perf_count = PerfCount;
    p.li(1, 32'h0001_2345);
    p.li(2, 32'h0000_0067);
    p.li(6, 32'h0000_0005);
    p.li(10, Dtcm + 32'h40);
    p.li(11, SharedReg);
    p.li(3, PerfCount);
    p.la_to(5, "jr0");
    p.label("perf_begin");
    p.emit(A::addi(9, 0, 0));
    for (int unsigned i = 0; i < PerfCount; i++) begin
      case (cls)
        "alu": p.emit(A::add(6, 1, 2));
        "alu_dep": p.emit(A::add(6, 6, 1));
        "load_tcm": p.emit(A::lw(6, 10, 0));
        "load_tcm_use": begin
          p.emit(A::lw(6, 10, 0));
          p.emit(A::add(7, 6, 6));
        end
        "load_tcm_use2": begin
          p.emit(A::lw(6, 10, 0));
          p.emit(A::add(8, 1, 2));
          p.emit(A::add(7, 6, 6));
        end
        "store_tcm_word": p.emit(A::sw(1, 10, 4 * i));
        "store_tcm_byte": p.emit(A::sb(1, 10, i));
        "store_load_tcm": begin
          p.emit(A::sw(1, 10, 0));
          p.emit(A::lw(6, 10, 0));
        end
        "load_regbus": p.emit(A::lw(6, 11, 0));
        "store_regbus": p.emit(A::sw(1, 11, 0));
        "branch_taken_fwd": begin
          p.br(idscp_riscv_pkg::F3_BEQ, 0, 0, $sformatf("bt%0d", i));
          p.label($sformatf("bt%0d", i));
        end
        "branch_not_taken": p.emit(A::bne(0, 0, 8));
        "loop_backward": begin
          if (i == 0) begin
            p.label("loop");
            p.emit(A::addi(3, 3, -1));
            p.br(idscp_riscv_pkg::F3_BNE, 3, 0, "loop");
          end
        end
        "jal": begin
          p.j_to(0, $sformatf("jt%0d", i));
          p.label($sformatf("jt%0d", i));
        end
        "jalr": begin
          if (i == 0) p.label("jr0");
          p.emit(A::jalr(0, 5, 4 * (i + 1)));
        end
        "mul": p.emit(A::mul(7, 1, 2));
        "div": p.emit(A::div(7, 1, 2));
        default: ;
      endcase
    end
    if (cls != "jalr") p.label("jr0");
    p.label("perf_end");
    p.emit(A::addi(9, 0, 1));
    end_prog(g);
    return g;
  endfunction

  // The measured classes, in the order of the printed table.
  function void perf_all(ref idscp_cc_program q[$]);
    string classes[$] = '{
        "alu",
        "alu_dep",
        "load_tcm",
        "load_tcm_use",
        "load_tcm_use2",
        "store_tcm_word",
        "store_tcm_byte",
        "store_load_tcm",
        "load_regbus",
        "store_regbus",
        "branch_taken_fwd",
        "branch_not_taken",
        "loop_backward",
        "jal",
        "jalr",
        "mul",
        "div"
    };
    foreach (classes[i]) q.push_back(perf(classes[i]));
  endfunction

  // All directed programs in one list.
  function void all(ref idscp_cc_program q[$]);
    q.push_back(alu());
    q.push_back(branches());
    q.push_back(ldst("ldst_dtcm", Dtcm + 32'h40));
    q.push_back(ldst("ldst_itcm", 32'h0000_0C00));
    q.push_back(ldst("ldst_ext", ExtData));
    q.push_back(ldst("ldst_shared_reg", SharedReg));
    q.push_back(ldst("ldst_private_reg", PrivReg));
    q.push_back(rvc());
    q.push_back(muldiv());
    q.push_back(csr());
    q.push_back(priv());
    q.push_back(illegal());
    q.push_back(faults());
    q.push_back(pmp());
    q.push_back(irq(0));
    q.push_back(irq(1));
    q.push_back(mem_errors());
    q.push_back(fence_i());
    q.push_back(posted());
    q.push_back(rb_post());
    q.push_back(ldst("ldst_private_reg_pipelined", PrivReg));
    q[$].knobs.rb_pipelined = 1'b1;
    q.push_back(crc32("crc32_itcm", ItcmCode, Dtcm + 32'h400, 64));
    q.push_back(crc32("crc32_ext", ExtCode, ExtData + 32'h400, 32));
    q.push_back(alu(ExtCode));
    q[$].name = "alu_ext_code";
    q.push_back(rvc(ExtCode));
    q[$].name = "rvc_ext_code";
    q.push_back(branches(ExtCode));
    q[$].name = "branches_ext_code";
    // Jumps first at boot: the reset vector 0, a block offset 6 (the JAL across two blocks),
    // external code, and fetch enable raised late after reset release.
    q.push_back(jal_first("jal_first_boot0", 32'h0000_0000));
    q.push_back(jal_first("jal_first_boot6", ItcmCode + 32'h6));
    q.push_back(jal_first("jal_first_ext", ExtCode));
    q.push_back(jal_first("jal_first_late_fe", 32'h0000_0000, 9));
    q.push_back(jal_first("jal_first_late_fe_ext", ExtCode + 32'h4, 3));
  endfunction

endclass
