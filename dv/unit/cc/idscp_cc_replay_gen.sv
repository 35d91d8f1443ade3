// idscp_cc_replay_gen: random RV32EMC programs for the replay tests, compared with Spike (frame
// of idscp_cc_spike_progs). Besides the straight-line mix of the unit bench's generator (ALU,
// immediates, LUI/AUIPC, multiply and divide, loads and stores of every size, compressed forms,
// mscratch accesses; no counter read, whose value Spike cannot know), a fifth of the items is a
// TCM load followed, after zero, one or two independent instructions, by a consumer of its value:
// an ALU instruction, a multiply, a store of it, a branch on it, an mscratch write of it, a load
// or store through it (a pointer word of the table), a load using it as base, or a JALR through
// it (a code pointer of the table). Forward branches and jumps (compressed too), bounded backward
// loops whose body holds loads and their uses, FENCE.I, ECALL and EBREAK (the handler resumes
// behind them). Data: 1 KB of random bytes at the data base (DTCM or ITCM), x10 its middle;
// the pointer table follows it and no store reaches it. Registers: x1..x9 random (x8 the loop
// counter inside a loop), x10 the data pointer, x11..x15 the handler.
class idscp_cc_replay_gen;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  localparam int unsigned DataBytes = 1024;
  localparam int unsigned NumDataPtrs = 16;
  localparam int unsigned NumCodePtrs = 16;
  // Table offsets from x10 (the data middle): data pointers, then code pointers.
  localparam int DataPtrOff = DataBytes / 2;
  localparam int CodePtrOff = DataBytes / 2 + 4 * NumDataPtrs;

  idscp_cfg_pkg::cfg_t cfg;
  idscp_cc_spike_progs sp;
  int unsigned lbl;
  int unsigned pending[$];  // label numbers still to be bound, in item order
  int unsigned at[$];  // item index where each pending label is bound
  string code_ptr_label[NumCodePtrs];
  bit code_ptr_used[NumCodePtrs];

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    sp = new(cfg);
  endfunction

  static function bit [4:0] rreg();
    return 5'($urandom_range(9, 1));
  endfunction

  static function bit [4:0] creg();  // x8 or x9 (compressed register fields)
    return 5'($urandom_range(9, 8));
  endfunction

  static function word_t rval();
    case ($urandom_range(
        7
    ))
      0: return 32'h0;
      1: return 32'hFFFF_FFFF;
      2: return 32'h8000_0000;
      3: return 32'h7FFF_FFFF;
      4: return $urandom_range(31);
      default: return $urandom();
    endcase
  endfunction

  static function bit [4:0] reg_not(bit [4:0] a, bit [4:0] b = 0, bit [4:0] c = 0);
    bit [4:0] r;
    do r = rreg(); while (r == a || r == b || r == c);
    return r;
  endfunction

  // A data offset from x10 for an access of n bytes (inside the data area).
  static function int data_off(int unsigned n);
    return int'($urandom_range(DataBytes / n - 1) * n) - int'(DataBytes / 2);
  endfunction

  static function word_t load_of(int unsigned n, bit [4:0] rd, bit [4:0] rs1, int off);
    bit u = $urandom_range(1);
    case (n)
      1: return A::load(u ? 3'b100 : 3'b000, rd, rs1, off);
      2: return A::load(u ? 3'b101 : 3'b001, rd, rs1, off);
      default: return A::lw(rd, rs1, off);
    endcase
  endfunction

  // One straight-line instruction writing no register in keep (x0: none).
  function void emit_plain(A p, bit [4:0] keep, bit [4:0] keep2 = 0);
    bit [4:0] rd;
    bit [4:0] a = rreg();
    bit [4:0] b = rreg();
    int unsigned n;
    do rd = rreg(); while (rd == keep || rd == keep2);
    case ($urandom_range(
        19
    ))
      0, 1: p.emit(A::op(7'h00, 3'($urandom_range(7)), rd, a, b));
      2: p.emit($urandom_range(1) ? A::sub(rd, a, b) : A::sra(rd, a, b));
      3, 4: begin
        bit [2:0] f3;
        do f3 = 3'($urandom_range(7)); while (f3 == 3'b001 || f3 == 3'b101);
        p.emit(A::op_imm(f3, rd, a, int'($urandom_range(4095)) - 2048));
      end
      5: begin
        case ($urandom_range(
            2
        ))
          0: p.emit(A::slli(rd, a, $urandom_range(31)));
          1: p.emit(A::srli(rd, a, $urandom_range(31)));
          default: p.emit(A::srai(rd, a, $urandom_range(31)));
        endcase
      end
      6: p.emit($urandom_range(1) ? A::lui(rd, $urandom()) : A::auipc(rd, $urandom()));
      7: p.emit(A::muldiv(3'($urandom_range(3)), rd, a, b));
      8: p.emit(A::muldiv(3'($urandom_range(7, 4)), rd, a, b));
      9: p.li(rd, rval());
      10, 11: begin
        n = 1 << $urandom_range(2);
        p.emit(load_of(n, rd, 10, data_off(n)));
      end
      12, 13: begin
        n = 1 << $urandom_range(2);
        p.emit(A::store(3'($clog2(n)), b, 10, data_off(n)));
      end
      14: begin
        bit [4:0] c;
        do c = creg(); while (c == keep || c == keep2);
        case ($urandom_range(
            9
        ))
          0: p.emit(A::c_addi(rd, int'($urandom_range(63)) - 32));
          1: p.emit(A::c_li(rd, int'($urandom_range(63)) - 32));
          2: p.emit(A::c_lui(rd, $urandom_range(63, 1)));
          3: p.emit(A::c_mv(rd, a));
          4: p.emit(A::c_add(rd, a));
          5: p.emit(A::c_alu(2'($urandom_range(3)), c, creg()));
          6: p.emit(A::c_andi(c, int'($urandom_range(63)) - 32));
          7:
          p.emit($urandom_range(1) ? A::c_srli(c, $urandom_range(31, 1)) : A::c_srai(
                 c, $urandom_range(31, 1)));
          8: p.emit(A::c_slli(rd, $urandom_range(31, 1)));
          default: p.emit(A::c_lw(c, 10, 4 * $urandom_range(31)));
        endcase
      end
      15: p.emit(A::c_sw(creg(), 10, 4 * $urandom_range(31)));
      16: begin
        case ($urandom_range(
            2
        ))
          0: p.emit(A::csrrw(rd, 12'h340, a));
          1: p.emit(A::csrrs(rd, 12'h340, a));
          default: p.emit(A::csrrci(rd, 12'h340, 5'($urandom_range(31))));
        endcase
      end
      17: p.emit(A::add(rd, rd, rd));
      default: p.emit(A::addi(rd, a, int'($urandom_range(63)) - 32));
    endcase
  endfunction

  // Zero to two independent instructions (none writes a or b).
  function void fillers(A p, int unsigned k, bit [4:0] a, bit [4:0] b = 0);
    for (int unsigned i = 0; i < k; i++) begin
      bit [4:0] rd = reg_not(a, b);
      case ($urandom_range(
          3
      ))
        0: p.emit(A::addi(rd, reg_not(a, b), int'($urandom_range(63)) - 32));
        1: p.emit(A::c_li(rd, int'($urandom_range(63)) - 32));
        2: p.emit(A::xor_(rd, rd, reg_not(a, b)));
        default: p.emit(A::lw(rd, 10, data_off(4)));  // a second, independent load
      endcase
    end
  endfunction

  // A label L<n> for a forward target, bound at item + skip.
  function void bind_later(int unsigned item, int unsigned skip);
    pending.push_back(lbl);
    at.push_back(item + skip);
    lbl++;
  endfunction

  // A TCM load and, k instructions later, a consumer of its value. in_loop: no control transfer.
  function void emit_load_use(A p, int unsigned item, bit in_loop, bit [4:0] keep);
    bit [4:0] r = reg_not(keep);
    bit [4:0] s = reg_not(keep, r);
    bit [4:0] d = reg_not(keep, r);
    int unsigned k = $urandom_range(2);
    int unsigned kind = $urandom_range(in_loop ? 5 : 8);
    int unsigned n = 1 << $urandom_range(2);
    case (kind)
      0, 1: begin  // ALU or multiply
        p.emit(load_of(n, r, 10, data_off(n)));
        fillers(p, k, r, keep);
        if (kind == 0) p.emit(A::op(7'h00, 3'($urandom_range(7)), d, r, s));
        else p.emit(A::muldiv(3'($urandom_range(3)), d, s, r));
      end
      2: begin  // store data
        p.emit(load_of(n, r, 10, data_off(n)));
        fillers(p, k, r, keep);
        n = 1 << $urandom_range(2);
        p.emit(A::store(3'($clog2(n)), r, 10, data_off(n)));
      end
      3: begin  // mscratch write of the value, read back by the same instruction's next write
        p.emit(load_of(n, r, 10, data_off(n)));
        fillers(p, k, r, keep);
        p.emit(A::csrrw(d, 12'h340, r));
      end
      4, 5: begin  // store or load through a pointer, or a load with the loaded base
        int unsigned ptr = $urandom_range(NumDataPtrs - 1);
        p.emit(A::lw(r, 10, DataPtrOff + 4 * ptr));
        fillers(p, k, r, keep);
        case ($urandom_range(
            2
        ))
          0: p.emit(A::sw(s, r, 0));
          1: p.emit(A::lbu(d, r, 3));
          default: p.emit(A::lw(d, r, 0));
        endcase
      end
      6: begin  // branch on the value (forward)
        p.emit(load_of(n, r, 10, data_off(n)));
        fillers(p, k, r, keep);
        p.br($urandom_range(1) ? idscp_riscv_pkg::F3_BLT : idscp_riscv_pkg::F3_BNE, r, s, $sformatf(
             "L%0d", lbl));
        bind_later(item, $urandom_range(3, 1));
      end
      7: begin  // JALR through a code pointer (forward target)
        int unsigned cp;
        do cp = $urandom_range(NumCodePtrs - 1); while (code_ptr_used[cp]);
        code_ptr_used[cp]  = 1;
        code_ptr_label[cp] = $sformatf("L%0d", lbl);
        p.emit(A::lw(r, 10, CodePtrOff + 4 * cp));
        fillers(p, k, r, keep);
        p.emit(A::jalr($urandom_range(1) ? 5'd0 : d, r, 0));
        bind_later(item, $urandom_range(3, 1));
      end
      default: begin  // the loaded value used as the base of the next access
        p.emit(A::lw(r, 10, DataPtrOff + 4 * $urandom_range(NumDataPtrs - 1)));
        fillers(p, k, r, keep);
        p.emit(A::sw(r, r, 4));
      end
    endcase
  endfunction

  // A program of about n items; data at data_base (1 KB, then the pointer table).
  function idscp_cc_program generate_prog(string name, word_t data_base, int unsigned n,
                                          word_t irq_mask = 0);
    idscp_cc_program g = sp.begin_prog(name);
    A p = g.code;
    word_t mid = data_base + DataBytes / 2;
    lbl = 0;
    pending.delete();
    at.delete();
    foreach (code_ptr_used[i]) code_ptr_used[i] = 0;
    for (int unsigned i = 0; i < DataBytes; i++) g.init.write8(data_base + i, 8'($urandom()));
    // Data pointers: aligned words of the data area, at least 8 bytes from its end.
    for (int unsigned i = 0; i < NumDataPtrs; i++) begin
      g.init.write(mid + DataPtrOff + 4 * i, data_base + 4 * $urandom_range(DataBytes / 4 - 3), 4);
    end
    p.li(10, mid);
    if (irq_mask != 0) idscp_cc_spike_progs::enable_irqs(p, irq_mask);
    for (int r = 1; r <= 9; r++) p.li(5'(r), rval());
    for (int unsigned i = 0; i < n; i++) begin
      for (int k = at.size() - 1; k >= 0; k--) begin
        if (at[k] == i) begin
          p.label($sformatf("L%0d", pending[k]));
          at.delete(k);
          pending.delete(k);
        end
      end
      case ($urandom_range(
          39
      ))
        0, 1, 2: begin
          bit [2:0] f3;
          do f3 = 3'($urandom_range(7)); while (f3 == 3'b010 || f3 == 3'b011);
          p.br(f3, rreg(), rreg(), $sformatf("L%0d", lbl));
          bind_later(i, $urandom_range(6, 1));
        end
        3, 4: begin
          case ($urandom_range(
              3
          ))
            0: p.j_to($urandom_range(1) ? 5'd0 : rreg(), $sformatf("L%0d", lbl));
            1: p.cj_to($sformatf("L%0d", lbl));
            2: p.cbeqz_to(creg(), $sformatf("L%0d", lbl));
            default: p.cbnez_to(creg(), $sformatf("L%0d", lbl));
          endcase
          bind_later(i, $urandom_range(4, 1));
        end
        5, 6: begin
          // Bounded loop on x8: 2..5 iterations of a body with loads and their uses.
          int unsigned body = $urandom_range(5, 1);
          string l = $sformatf("B%0d", lbl++);
          p.emit(A::addi(8, 0, $urandom_range(5, 2)));
          p.label(l);
          for (int unsigned b = 0; b < body; b++) begin
            if ($urandom_range(1)) emit_load_use(p, i, 1, 5'd8);
            else emit_plain(p, 5'd8);
          end
          p.emit(A::addi(8, 8, -1));
          p.br(idscp_riscv_pkg::F3_BNE, 8, 0, l);
        end
        7: begin
          case ($urandom_range(
              3
          ))
            0: p.emit(A::fence_i());
            1: p.emit(A::ecall());
            2: p.emit(A::ebreak());
            default: p.emit(A::fence());
          endcase
        end
        8, 9, 10, 11, 12, 13, 14, 15: emit_load_use(p, i, 0, 5'd0);
        default: emit_plain(p, 5'd0);
      endcase
    end
    foreach (pending[k]) p.label($sformatf("L%0d", pending[k]));
    // Unused code pointers point at the end.
    foreach (code_ptr_used[i]) if (!code_ptr_used[i]) code_ptr_label[i] = "end";
    sp.end_prog(g);
    foreach (code_ptr_label[i]) begin
      word_t t = g.code.addr_of(code_ptr_label[i]);
      g.init.write(mid + CodePtrOff + 4 * i, t, 4);
    end
    return g;
  endfunction

endclass
