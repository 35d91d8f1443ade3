// idscp_cc_spike_progs: frame of the control-core programs compared with Spike. The code starts
// at ITCM offset 0x2000 (Spike's debug module and boot ROM occupy 0x0..0x1FFF): a jump over the
// trap vector table, the table (vectored mtvec: entry 0, the exceptions, jumps to the handler;
// every interrupt entry is an MRET, so an interrupt taken by the design, which Spike never
// takes, changes no register the program reads), the exception handler (x11..x15: resumes
// after the trapping instruction, 2 or 4 bytes by its encoding read back through the data port;
// an instruction access fault resumes at x1; x15 counts exceptions; mcause and mtval stay in x14
// and x13 and are compared with Spike's at the handler's CSR reads), then the body, which starts
// with every register x1..x15 written. The end stores 1 to tohost (Spike stops) and jumps to
// itself ("end").
class idscp_cc_spike_progs;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  localparam word_t Code = 32'h0000_2000;
  localparam word_t Dtcm = 32'h0010_0000;
  localparam word_t ToHost = 32'h0011_F000;  // DTCM offset 0x1F000 (server-main DTCM)
  localparam word_t ExtData = 32'h9000_0000;
  localparam word_t MstatusMie = 32'h8;
  localparam int unsigned VecEntries = 32;

  idscp_cfg_pkg::cfg_t cfg;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
  endfunction

  static function void emit_handler(A p);
    p.align(4);
    p.label("vec");
    p.j_to(0, "exc");
    for (int unsigned i = 1; i < VecEntries; i++) p.emit(A::mret());
    p.label("exc");
    p.emit(A::csrrs(14, 12'h342, 0));
    p.emit(A::csrrs(13, 12'h343, 0));
    p.emit(A::addi(15, 15, 1));
    p.emit(A::addi(12, 0, 1));
    p.br(idscp_riscv_pkg::F3_BEQ, 14, 12, "exc_fetch");
    p.emit(A::csrrs(12, 12'h341, 0));
    p.emit(A::lhu(11, 12, 0));
    p.emit(A::andi(11, 11, 3));
    p.emit(A::addi(11, 11, -3));
    p.emit(A::addi(12, 12, 2));
    p.br(idscp_riscv_pkg::F3_BNE, 11, 0, "exc_c");
    p.emit(A::addi(12, 12, 2));
    p.label("exc_c");
    p.emit(A::csrrw(0, 12'h341, 12));
    p.emit(A::mret());
    p.label("exc_fetch");
    p.emit(A::csrrw(0, 12'h341, 1));
    p.emit(A::mret());
  endfunction

  // New program: vector table, handler, vectored mtvec, every register written.
  function idscp_cc_program begin_prog(string name, word_t base = Code);
    idscp_cc_program g = new(name, cfg, base);
    A p = g.code;
    p.j_to(0, "start");
    emit_handler(p);
    p.label("start");
    p.la_to(1, "vec");
    p.emit(A::ori(1, 1, 1));
    p.emit(A::csrrw(0, 12'h305, 1));
    for (int r = 1; r <= 15; r++) p.emit(A::addi(5'(r), 0, 0));
    return g;
  endfunction

  // Interrupts of mask (mie bits; not the timer, which Spike's own timer would raise) enabled.
  static function void enable_irqs(A p, word_t mask);
    p.li(1, mask);
    p.emit(A::csrrw(0, 12'h304, 1));
    p.emit(A::csrrsi(0, 12'h300, 5'(MstatusMie)));
    p.emit(A::addi(1, 0, 0));
  endfunction

  function void end_prog(idscp_cc_program g);
    A p = g.code;
    p.li(12, ToHost);
    p.emit(A::addi(13, 0, 1));
    p.emit(A::sw(13, 12, 0));
    p.label("end");
    p.j_to(0, "end");
    g.finish();
  endfunction

  // Pads the code with NOPs up to address a.
  static function void pad_to(A p, word_t a);
    if (p.here() > a) $fatal(1, "idscp_cc_spike_progs: code past 0x%08h", a);
    while (p.here() + 4 <= a) p.emit(A::addi(0, 0, 0));
    if (p.here() != a) p.emit(A::c_nop());
  endfunction

  // Fills n bytes of the initial image with a fixed pattern.
  static function void fill(idscp_cc_program g, word_t base, int unsigned n, int unsigned seed);
    for (int unsigned i = 0; i < n; i++)
    g.init.write8(base + i, 8'((i * 37 + seed * 11) ^ (i >> 3)));
  endfunction

endclass
