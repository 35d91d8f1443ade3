// idscp_cc_prog_gen: constrained-random RV32EMC program generator of the control core.
// Produces valid instruction streams in bulk with $urandom (no randomize() per instruction):
// ALU register and immediate forms, LUI/AUIPC, multiply and divide (with corner operands),
// loads and stores of every size to a data region (aligned, inside the region), forward
// branches and jumps, compressed forms, CSR reads and writes of mscratch and counters, and
// bounded backward loops whose bodies hold no control transfer, so every program terminates.
// Register use: x1..x9 random, x10 data base (region middle), x11..x15 trap handler.
class idscp_cc_prog_gen;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  idscp_cfg_pkg::cfg_t cfg;
  int unsigned data_bytes = 1024;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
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

  // One straight-line instruction (no control transfer). no_rd: register the body must keep.
  function void emit_plain(A p, bit [4:0] keep);
    bit [4:0] rd;
    bit [4:0] a = rreg();
    bit [4:0] b = rreg();
    int unsigned n;
    do rd = rreg(); while (rd == keep);
    case ($urandom_range(
        19
    ))
      0, 1: p.emit(A::op($urandom_range(1) ? 7'h00 : 7'h00, 3'($urandom_range(7)), rd, a, b));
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
        p.emit(A::load(
               n == 1 ? ($urandom_range(
                   1
               ) ? 3'b000 : 3'b100) : n == 2 ? ($urandom_range(
                   1
               ) ? 3'b001 : 3'b101) : 3'b010,
               rd,
               10,
               int'($urandom_range(
                   data_bytes / n - 1) * n) - int'(data_bytes / 2)
               ));
      end
      12, 13: begin
        n = 1 << $urandom_range(2);
        p.emit(A::store(
               3'($clog2(
                   n
               )),
               b,
               10,
               int'($urandom_range(
                   data_bytes / n - 1) * n) - int'(data_bytes / 2)
               ));
      end
      14: begin
        bit [4:0] c;
        do c = creg(); while (c == keep);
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
            4
        ))
          0: p.emit(A::csrrw(rd, 12'h340, a));
          1: p.emit(A::csrrs(rd, 12'h340, a));
          2: p.emit(A::csrrs(rd, 12'hB02, 0));
          3: p.emit(A::csrrs(rd, 12'hB00, 0));
          default: p.emit(A::csrrci(rd, 12'h340, 5'($urandom_range(31))));
        endcase
      end
      17: p.emit(A::add(rd, rd, rd));
      default: p.emit(A::addi(rd, a, int'($urandom_range(63)) - 32));
    endcase
  endfunction

  // A program of about n items in the given code and data regions.
  function idscp_cc_program generate_prog(string name, word_t code, word_t data, int unsigned n,
                                          idscp_cc_dir_progs dp, bit enable_irq = 0);
    idscp_cc_program g = dp.begin_prog(name, code);
    A p = g.code;
    int unsigned lbl = 0;
    int unsigned pending[$];  // label numbers still to be bound, in item order
    int unsigned at[$];  // item index where each pending label is bound
    for (int unsigned i = 0; i < data_bytes; i++) g.init.write8(data + i, 8'($urandom()));
    p.li(10, data + data_bytes / 2);
    if (enable_irq) begin
      p.li(1, 32'hFFFF_0888);
      p.emit(A::csrrw(0, 12'h304, 1));
      p.emit(A::csrrsi(0, 12'h300, 8));
    end
    for (int r = 1; r <= 9; r++) p.li(5'(r), rval());
    for (int unsigned i = 0; i < n; i++) begin
      // Bind the labels that target this item.
      for (int k = at.size() - 1; k >= 0; k--) begin
        if (at[k] == i) begin
          p.label($sformatf("L%0d", pending[k]));
          at.delete(k);
          pending.delete(k);
        end
      end
      case ($urandom_range(
          19
      ))
        0, 1: begin
          int unsigned skip = $urandom_range(6, 1);
          bit [2:0] f3;
          do f3 = 3'($urandom_range(7)); while (f3 == 3'b010 || f3 == 3'b011);
          p.br(f3, rreg(), rreg(), $sformatf("L%0d", lbl));
          pending.push_back(lbl);
          at.push_back(i + skip);
          lbl++;
        end
        2: begin
          int unsigned skip = $urandom_range(4, 1);
          case ($urandom_range(
              3
          ))
            0: p.j_to($urandom_range(1) ? 5'd0 : rreg(), $sformatf("L%0d", lbl));
            1: p.cj_to($sformatf("L%0d", lbl));
            2: p.cbeqz_to(creg(), $sformatf("L%0d", lbl));
            default: p.cbnez_to(creg(), $sformatf("L%0d", lbl));
          endcase
          pending.push_back(lbl);
          at.push_back(i + skip);
          lbl++;
        end
        3: begin
          // Bounded loop on x8: 2..5 iterations of a straight-line body that keeps x8.
          int unsigned body = $urandom_range(5, 1);
          string l = $sformatf("B%0d", lbl++);
          p.emit(A::addi(8, 0, $urandom_range(5, 2)));
          p.label(l);
          for (int unsigned b = 0; b < body; b++) emit_plain(p, 5'd8);
          p.emit(A::addi(8, 8, -1));
          p.br(idscp_riscv_pkg::F3_BNE, 8, 0, l);
        end
        default: emit_plain(p, 5'd0);
      endcase
    end
    // Labels past the last item.
    foreach (pending[k]) p.label($sformatf("L%0d", pending[k]));
    dp.end_prog(g);
    return g;
  endfunction

endclass
