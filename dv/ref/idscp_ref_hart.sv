// idscp_ref_hart: instruction-set model of one RV32 hart of the complex, written from the RISC-V
// unprivileged and privileged specifications.
// Built for the control core (RV32E + M + C + Zicsr + Zifencei, M and U modes, 4 PMP regions,
// misa MISA_CTRL) or for a compute hart (RV32I + M + A + C + Zicsr + Zifencei, M mode only, misa
// MISA_CMP; with Zba, Zbb, Zbc and Zbs (idscp_ref_zb) and misa bit B when the configuration of
// the memory's complex enables them, cfg.zb_ext; otherwise their encodings are illegal; with
// the Zicbom cache-block operations when it has the write-back D-cache, cfg.wb_dcache).
// step() takes a pending enabled interrupt or executes one instruction and returns a retire
// record (idscp_pkg::retire_t). Interrupt lines are set by the testbench in mip_lines.
// WFI retires as a no-op. Values the model cannot know (mcycle, time, mip, mvoterr reads) are
// flagged in last_unpredictable so that a scoreboard adopts the design's value for them.
// Implementation-defined (WARL) choices follow the options below; their defaults follow the
// usual choices of the Spike simulator so that commit logs compare.
// A compute hart's LR reservation is cleared by its traps and SCs and, through the memory
// (idscp_ref_mem, where it registers), by a write of any modelled core to the reserved word.
// Where LR, SC and AMO are performed, and how the subordinate answers their exclusive accesses,
// is the memory's (idscp_ref_mem: atomic_ok, excl_fault).
// With the performance monitors of the configuration (cfg.zihpm) the hart has the registers of
// idscp_ref_hpm, mie and mip bit 13 (LCOFI, priority below MTI and above the local interrupts
// 16..31), minstret stopped by mcountinhibit.IR (the writing instruction follows the written
// setting), and mcycle known while mcountinhibit.CY keeps it at a written value.
class idscp_ref_hart;

  typedef logic [31:0] word_t;
  typedef enum int {
    CLS_ALU,
    CLS_BRANCH,
    CLS_JUMP,
    CLS_LOAD,
    CLS_STORE,
    CLS_MUL,
    CLS_DIV,
    CLS_CSR,
    CLS_SYSTEM,
    CLS_AMO,
    CLS_EXC,
    CLS_IRQ
  } insn_class_e;
  localparam int NumClasses = 12;

  localparam bit [1:0] PrivU = 2'b00;
  localparam bit [1:0] PrivM = 2'b11;

  // ------------------------------------------------------------------------------ configuration
  string name;
  bit ctrl;  // control core
  bit rve;  // 16 integer registers
  bit has_a;
  bit has_u;
  bit has_zb;  // Zba, Zbb, Zbc and Zbs
  bit has_cbo;  // Zicbom: cbo.clean, cbo.flush, cbo.inval
  int unsigned npmp;
  word_t misa_value;
  word_t hartid;
  idscp_ref_mem mem;

  // Implementation-defined choices.
  bit mtval_illegal_insn = 1'b1;  // mtval = instruction bits on illegal instruction, else 0
  bit mtval_ebreak_pc = 1'b1;  // mtval = pc on ebreak, else 0
  bit fetch_fault_tval_part = 1'b1;  // mtval = address of the faulting 16-bit part, else pc
  bit pmp_clear_w_without_r = 1'b1;  // R = 0, W = 1 is stored as R = 0, W = 0
  bit pmp_unimpl_csrs_read_zero = 1'b0;  // pmpcfg1..3, pmpaddr4..15 exist and read 0
  bit lr_cleared_by_trap = 1'b1;
  word_t mtvec_mask = 32'hFFFF_FFFD;  // mode 2 and 3 fold onto 0 and 1
  bit mtvec_vectored_align128;  // vectored mode: BASE[6:2] read 0 (compute harts)
  word_t mcause_mask = 32'hFFFF_FFFF;
  word_t mtvec_reset = 32'h0000_0000;
  word_t mvendorid_value = '0;
  word_t marchid_value = '0;
  word_t mimpid_value = '0;
  int unsigned irq_priority[$];  // interrupt numbers, highest priority first
  logic [11:0] extra_csrs_zero[$];  // further CSRs that exist and read 0 (writes ignored)
  idscp_ref_hpm hpm;  // performance monitors (cfg.zihpm); null without

  // ------------------------------------------------------------------------------ state
  word_t x[32];
  word_t pc;
  bit [1:0] priv;
  bit st_mie;
  bit st_mpie;
  bit [1:0] st_mpp;
  bit st_mprv;
  word_t mie_q;
  word_t mip_lines;  // interrupt lines, driven by the testbench
  word_t mtvec;
  word_t mscratch;
  word_t mepc;
  word_t mcause;
  word_t mtval;
  word_t mcounteren;
  bit [7:0] pmpcfg[16];
  word_t pmpaddr[16];
  bit [63:0] mcycle;
  bit [63:0] minstret;
  bit [63:0] mtime;  // time CSR, set by the testbench
  word_t mvoterr;
  bit resv_valid;
  word_t resv_addr;

  // ------------------------------------------------------------------------------ last step
  bit last_unpredictable;  // rd value of the last instruction is not known here
  insn_class_e last_class;
  bit last_compressed;
  bit last_exc;
  word_t last_tval;
  word_t last_insn;
  // The external data access of the last step: a load or store to the external region that
  // passed the alignment, region and PMP checks, whether or not the memory then answers it with
  // an error. The control core (no A extension) presents each such access once on its uncached
  // external data port; for a compute hart's AMO it is the last of its checks (the load's).
  bit last_ext_valid;
  bit last_ext_write;
  word_t last_ext_addr;
  int unsigned last_ext_bytes;
  bit last_ext_priv_m;  // the access's effective privilege is M (AxPROT[0])

  // Per-step working variables.
  protected bit exc;
  protected bit [4:0] exc_code;
  protected word_t exc_tval;
  protected bit instret_written;
  protected bit hpm_read_unknown;  // the last CSR read's value is not known (with hpm)
  protected word_t next_pc;

  // ------------------------------------------------------------------------------ construction
  function new(string name, bit ctrl, idscp_ref_mem mem, word_t hartid = 0);
    this.name = name;
    this.ctrl = ctrl;
    this.mem = mem;
    this.hartid = hartid;
    rve = ctrl;
    has_a = !ctrl;
    has_u = ctrl;
    has_zb = !ctrl && mem != null && mem.cfg.zb_ext;
    has_cbo = !ctrl && mem != null && mem.cfg.wb_dcache;
    npmp = ctrl ? 4 : 0;
    mtvec_vectored_align128 = !ctrl;
    misa_value = ctrl ? idscp_riscv_pkg::MISA_CTRL : idscp_riscv_pkg::MISA_CMP;
    // misa bit 1 (B) with the extensions: Zba, Zbb and Zbs together form the B extension.
    if (has_zb) misa_value[1] = 1'b1;
    // Default priority order: external, software, timer, then local interrupts 16..31.
    irq_priority = '{11, 3, 7, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31};
    if (mem != null && mem.cfg.zihpm) begin
      hpm = new(ctrl);
      irq_priority.insert(3, 13);
    end
    reset(32'h0);
    // A write of any core to the reserved word clears the reservation (idscp_ref_mem).
    if (has_a && mem != null) mem.register_resv_hart(this);
  endfunction

  function void reset(word_t boot_addr);
    foreach (x[i]) x[i] = '0;
    pc = boot_addr;
    priv = PrivM;
    st_mie = 1'b0;
    st_mpie = 1'b0;
    st_mpp = has_u ? PrivU : PrivM;
    st_mprv = 1'b0;
    mie_q = '0;
    mip_lines = '0;
    mtvec = mtvec_reset;
    mscratch = '0;
    mepc = '0;
    mcause = '0;
    mtval = '0;
    mcounteren = '0;
    foreach (pmpcfg[i]) pmpcfg[i] = '0;
    foreach (pmpaddr[i]) pmpaddr[i] = '0;
    mcycle = '0;
    minstret = '0;
    mtime = '0;
    mvoterr = '0;
    resv_valid = 1'b0;
    resv_addr = '0;
    if (hpm != null) hpm.reset();
  endfunction

  // ------------------------------------------------------------------------------ helpers
  static function word_t sext(word_t v, int unsigned bits);
    word_t m = word_t'(1) << (bits - 1);
    v = v & ((word_t'(1) << bits) - 1);
    return (v ^ m) - m;
  endfunction

  function bit bad_reg(bit [4:0] r);
    return rve && r[4];
  endfunction

  function word_t mip_mask();
    return (hpm != null) ? 32'hFFFF_2888 : 32'hFFFF_0888;
  endfunction

  function word_t mie_mask();
    return (hpm != null) ? 32'hFFFF_2888 : 32'hFFFF_0888;
  endfunction

  protected function void raise(bit [4:0] code, word_t tval);
    if (!exc) begin
      exc = 1'b1;
      exc_code = code;
      exc_tval = tval;
    end
  endfunction

  protected function void illegal();
    raise(idscp_riscv_pkg::EXC_ILLEGAL_INSN, '0);
  endfunction

  protected function void wr(ref idscp_pkg::retire_t r, input bit [4:0] rd, word_t v);
    r.rd = rd;
    if (rd != 0) begin
      x[rd] = v;
      r.rd_we = 1'b1;
      r.rd_wdata = v;
    end
  endfunction

  function word_t mstatus_value();
    word_t v = '0;
    v[idscp_riscv_pkg::MSTATUS_MIE] = st_mie;
    v[idscp_riscv_pkg::MSTATUS_MPIE] = st_mpie;
    v[12:11] = st_mpp;
    v[idscp_riscv_pkg::MSTATUS_MPRV] = st_mprv;
    return v;
  endfunction

  // ------------------------------------------------------------------------------ PMP
  function bit pmp_match(int unsigned i, word_t addr);
    bit [33:0] a = {2'b00, addr};
    bit [33:0] lo;
    bit [33:0] hi;
    word_t mask;
    case (pmpcfg[i][4:3])
      2'd1: begin
        lo = (i == 0) ? '0 : {pmpaddr[i-1], 2'b00};
        hi = {pmpaddr[i], 2'b00};
        return (a >= lo) && (a < hi);
      end
      2'd2: return a[33:2] == pmpaddr[i];
      2'd3: begin
        mask = pmpaddr[i] ^ (pmpaddr[i] + 1);
        return (a[33:2] | mask) == (pmpaddr[i] | mask);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Aligned accesses of up to 4 bytes never straddle a 4-byte PMP granule.
  function bit pmp_ok(word_t addr, idscp_ref_mem::acc_kind_e kind, bit [1:0] p);
    for (int unsigned i = 0; i < npmp; i++) begin
      if (pmp_match(i, addr)) begin
        if (p == PrivM && !pmpcfg[i][7]) return 1'b1;
        case (kind)
          idscp_ref_mem::ACC_FETCH: return pmpcfg[i][2];
          idscp_ref_mem::ACC_LOAD: return pmpcfg[i][0];
          default: return pmpcfg[i][1];
        endcase
      end
    end
    return (p == PrivM) || (npmp == 0);
  endfunction

  function bit fetch_ok(word_t addr);
    return mem.region_ok(addr, idscp_ref_mem::ACC_FETCH, ctrl) && pmp_ok(
        addr, idscp_ref_mem::ACC_FETCH, priv) && !mem.has_error(addr, 2, idscp_ref_mem::ACC_FETCH);
  endfunction

  // Privilege of data accesses: MPP in M mode with MPRV set, else the current mode.
  function bit [1:0] data_priv();
    return (priv == PrivM && st_mprv) ? st_mpp : priv;
  endfunction

  // An aligned access that passes the region and PMP checks reaches its port (an external one is
  // noted as the step's external access); it completes unless the memory answers it with an
  // error.
  function bit data_ok(word_t addr, int unsigned n, idscp_ref_mem::acc_kind_e kind);
    bit [1:0] p = data_priv();
    if (!mem.region_ok(addr, kind, ctrl) || !pmp_ok(addr, kind, p)) return 1'b0;
    if (mem.region_of(addr) == idscp_pkg::REGION_EXTERNAL) begin
      last_ext_valid  = 1'b1;
      last_ext_write  = (kind != idscp_ref_mem::ACC_LOAD);
      last_ext_addr   = addr;
      last_ext_bytes  = n;
      last_ext_priv_m = (p == PrivM);
    end
    return !mem.has_error(addr, n, kind);
  endfunction

  // ------------------------------------------------------------------------------ interrupts
  // 1 and the interrupt number when an enabled interrupt is pending at this boundary.
  function bit irq_pending(output int unsigned code);
    word_t p = mip_lines & mip_mask() & mie_q;
    code = 0;
    if (p == 0) return 1'b0;
    if (priv == PrivM && !st_mie) return 1'b0;
    foreach (irq_priority[i]) begin
      if (p[irq_priority[i]]) begin
        code = irq_priority[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void take_trap(bit intr, bit [4:0] code, word_t tval);
    mepc = pc;
    mcause = {intr, 26'd0, code};
    mtval = tval;
    st_mpie = st_mie;
    st_mie = 1'b0;
    st_mpp = has_u ? priv : PrivM;
    priv = PrivM;
    pc = {mtvec[31:2], 2'b00} + ((intr && mtvec[0]) ? 4 * code : 0);
    if (lr_cleared_by_trap) resv_valid = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------ CSRs
  function bit csr_exists(logic [11:0] a);
    case (a)
      12'h300, 12'h301, 12'h304, 12'h305, 12'h310, 12'h340, 12'h341, 12'h342, 12'h343, 12'h344,
      12'hB00, 12'hB02, 12'hB80, 12'hB82, 12'hC00, 12'hC01, 12'hC02, 12'hC80, 12'hC81, 12'hC82,
      12'hF11, 12'hF12, 12'hF13, 12'hF14:
      return 1'b1;
      12'h306: return has_u;
      12'hFC0: return ctrl;
      default: ;
    endcase
    if (npmp != 0) begin
      if (a >= 12'h3A0 && a <= 12'h3A3) return (a == 12'h3A0) || pmp_unimpl_csrs_read_zero;
      if (a >= 12'h3B0 && a <= 12'h3BF) return (a - 12'h3B0 < npmp) || pmp_unimpl_csrs_read_zero;
    end
    foreach (extra_csrs_zero[i]) if (extra_csrs_zero[i] == a) return 1'b1;
    if (hpm != null && hpm.exists(a)) return 1'b1;
    return 1'b0;
  endfunction

  // With the performance monitors: whether the value of CSR a is unknown here (at its read).
  function bit hpm_unpredictable(logic [11:0] a);
    bit u;
    if (hpm.exists(a)) begin
      void'(hpm.read(a, u));
      return u;
    end
    case (a)
      12'hB00, 12'hC00: return !hpm.mcycle_known(1'b0);
      12'hB80, 12'hC80: return !hpm.mcycle_known(1'b1);
      12'hB02, 12'hB82, 12'hC02, 12'hC82: return hpm.external;
      12'hC01, 12'hC81, 12'h344, 12'hFC0: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit csr_unpredictable(logic [11:0] a);
    if (hpm != null) return hpm_read_unknown;
    case (a)
      12'hB00, 12'hB80, 12'hC00, 12'hC80, 12'hC01, 12'hC81, 12'h344, 12'hFC0: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function word_t csr_read(logic [11:0] a);
    if (hpm != null) begin
      bit u;
      hpm_read_unknown = hpm_unpredictable(a);
      if (hpm.exists(a)) return hpm.read(a, u);
      if ((a == 12'hB00 || a == 12'hC00) && hpm.mcycle_known(1'b0)) return hpm.mcycle_value(1'b0);
      if ((a == 12'hB80 || a == 12'hC80) && hpm.mcycle_known(1'b1)) return hpm.mcycle_value(1'b1);
    end
    case (a)
      12'h300: return mstatus_value();
      12'h301: return misa_value;
      12'h304: return mie_q;
      12'h305: return mtvec;
      12'h306: return mcounteren;
      12'h310: return '0;
      12'h340: return mscratch;
      12'h341: return mepc;
      12'h342: return mcause;
      12'h343: return mtval;
      12'h344: return mip_lines & mip_mask();
      12'h3A0: return {pmpcfg[3], pmpcfg[2], pmpcfg[1], pmpcfg[0]};
      12'hB00, 12'hC00: return mcycle[31:0];
      12'hB80, 12'hC80: return mcycle[63:32];
      12'hB02, 12'hC02: return minstret[31:0];
      12'hB82, 12'hC82: return minstret[63:32];
      12'hC01: return mtime[31:0];
      12'hC81: return mtime[63:32];
      12'hF11: return mvendorid_value;
      12'hF12: return marchid_value;
      12'hF13: return mimpid_value;
      12'hF14: return hartid;
      12'hFC0: return mvoterr;
      default: begin
        if (a >= 12'h3B0 && a <= 12'h3BF && (a - 12'h3B0) < npmp) return pmpaddr[a-12'h3B0];
        return '0;
      end
    endcase
  endfunction

  function void pmpcfg_write(word_t v);
    for (int unsigned i = 0; i < 4 && i < npmp; i++) begin
      bit [7:0] b = v[8*i+:8];
      if (pmpcfg[i][7]) continue;
      b[6:5] = 2'b00;
      if (pmp_clear_w_without_r && !b[0]) b[1] = 1'b0;
      pmpcfg[i] = b;
    end
  endfunction

  function bit pmpaddr_locked(int unsigned i);
    if (pmpcfg[i][7]) return 1'b1;
    if (i + 1 < npmp && pmpcfg[i+1][7] && pmpcfg[i+1][4:3] == 2'd1) return 1'b1;
    return 1'b0;
  endfunction

  function void csr_write(logic [11:0] a, word_t v);
    case (a)
      12'h300: begin
        st_mie  = v[idscp_riscv_pkg::MSTATUS_MIE];
        st_mpie = v[idscp_riscv_pkg::MSTATUS_MPIE];
        if (has_u) begin
          st_mpp  = (v[12:11] == PrivM) ? PrivM : PrivU;
          st_mprv = v[idscp_riscv_pkg::MSTATUS_MPRV];
        end
      end
      12'h304: mie_q = v & mie_mask();
      12'h305: begin
        mtvec = v & mtvec_mask;
        if (mtvec_vectored_align128 && mtvec[0]) mtvec[6:2] = '0;
      end
      12'h306: mcounteren = v & 32'h7;
      12'h340: mscratch = v;
      12'h341: mepc = v & 32'hFFFF_FFFE;
      12'h342: mcause = v & mcause_mask;
      12'h343: mtval = v;
      12'h3A0: pmpcfg_write(v);
      12'hB00: begin
        mcycle[31:0] = v;
        if (hpm != null) hpm.mcycle_write(1'b0, v, priv);
      end
      12'hB80: begin
        mcycle[63:32] = v;
        if (hpm != null) hpm.mcycle_write(1'b1, v, priv);
      end
      12'hB02: begin
        minstret[31:0]  = v;
        instret_written = 1'b1;
      end
      12'hB82: begin
        minstret[63:32] = v;
        instret_written = 1'b1;
      end
      default: begin
        if (a >= 12'h3B0 && a <= 12'h3BF && (a - 12'h3B0) < npmp) begin
          if (!pmpaddr_locked(a - 12'h3B0)) pmpaddr[a-12'h3B0] = v;
        end
        if (hpm != null && hpm.exists(a)) hpm.write(a, v, priv);
      end
    endcase
  endfunction

  protected function void exec_csr(ref idscp_pkg::retire_t r, input word_t insn);
    bit [2:0] f3 = insn[14:12];
    bit [4:0] rd = insn[11:7];
    bit [4:0] src = insn[19:15];
    logic [11:0] a = insn[31:20];
    word_t operand;
    word_t old;
    word_t nv;
    bit do_write;
    last_class = CLS_CSR;
    if (f3 == 3'b000 || f3 == 3'b100) begin
      illegal();
      return;
    end
    if (bad_reg(rd) || (!f3[2] && bad_reg(src))) begin
      illegal();
      return;
    end
    do_write = (f3[1:0] == 2'b01) || (src != 0);
    if (!csr_exists(a) || (a[9:8] > priv) || (do_write && a[11:10] == 2'b11)) begin
      illegal();
      return;
    end
    if (priv == PrivU && (a[11:8] == 4'hC) && a[6:5] == 2'b00) begin
      if ((a[4:0] <= 2 || hpm != null) && !mcounteren[a[4:0]]) begin
        illegal();
        return;
      end
    end
    operand = f3[2] ? word_t'(src) : x[src];
    old = csr_read(a);
    case (f3[1:0])
      2'b01:   nv = operand;
      2'b10:   nv = old | operand;
      default: nv = old & ~operand;
    endcase
    if (do_write) csr_write(a, nv);
    wr(r, rd, old);
    if (csr_unpredictable(a)) last_unpredictable = 1'b1;
  endfunction

  // ------------------------------------------------------------------------------ RVC expansion
  // Returns the 32-bit equivalent of a compressed instruction; ill = reserved or unsupported.
  function word_t expand_c(bit [15:0] c, output bit ill);
    bit [4:0] rd = c[11:7];
    bit [4:0] rs2 = c[6:2];
    bit [4:0] rdp = {2'b01, c[4:2]};
    bit [4:0] rs1p = {2'b01, c[9:7]};
    word_t imm6 = sext({c[12], c[6:2]}, 6);
    word_t u;
    ill = 1'b0;
    case ({
      c[1:0], c[15:13]
    })
      5'b00_000: begin
        u = {c[10:7], c[12:11], c[5], c[6], 2'b00};
        if (u == 0) ill = 1'b1;
        return idscp_rv_asm::addi(rdp, 5'd2, u);
      end
      5'b00_010: return idscp_rv_asm::lw(rdp, rs1p, {c[5], c[12:10], c[6], 2'b00});
      5'b00_110: return idscp_rv_asm::sw(rdp, rs1p, {c[5], c[12:10], c[6], 2'b00});
      5'b01_000: return idscp_rv_asm::addi(rd, rd, imm6);
      5'b01_001, 5'b01_101: begin
        u = sext({c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0}, 12);
        return idscp_rv_asm::jal(c[15] ? 5'd0 : 5'd1, u);
      end
      5'b01_010: return idscp_rv_asm::addi(rd, 5'd0, imm6);
      5'b01_011: begin
        if (rd == 5'd2) begin
          u = sext({c[12], c[4:3], c[5], c[2], c[6], 4'b0000}, 10);
          if (u == 0) ill = 1'b1;
          return idscp_rv_asm::addi(5'd2, 5'd2, u);
        end
        if (imm6 == 0) ill = 1'b1;
        return idscp_rv_asm::lui(rd, imm6);
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: begin
            if (c[12]) ill = 1'b1;
            return idscp_rv_asm::srli(rs1p, rs1p, c[6:2]);
          end
          2'b01: begin
            if (c[12]) ill = 1'b1;
            return idscp_rv_asm::srai(rs1p, rs1p, c[6:2]);
          end
          2'b10: return idscp_rv_asm::andi(rs1p, rs1p, imm6);
          default: begin
            if (c[12]) ill = 1'b1;
            case (c[6:5])
              2'b00:   return idscp_rv_asm::sub(rs1p, rs1p, rdp);
              2'b01:   return idscp_rv_asm::xor_(rs1p, rs1p, rdp);
              2'b10:   return idscp_rv_asm::or_(rs1p, rs1p, rdp);
              default: return idscp_rv_asm::and_(rs1p, rs1p, rdp);
            endcase
          end
        endcase
      end
      5'b01_110, 5'b01_111: begin
        u = sext({c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0}, 9);
        return c[13] ? idscp_rv_asm::bne(rs1p, 5'd0, u) : idscp_rv_asm::beq(rs1p, 5'd0, u);
      end
      5'b10_000: begin
        if (c[12]) ill = 1'b1;
        return idscp_rv_asm::slli(rd, rd, c[6:2]);
      end
      5'b10_010: begin
        if (rd == 0) ill = 1'b1;
        return idscp_rv_asm::lw(rd, 5'd2, {c[3:2], c[12], c[6:4], 2'b00});
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 == 0) begin
            if (rd == 0) ill = 1'b1;
            return idscp_rv_asm::jalr(5'd0, rd, 0);
          end
          return idscp_rv_asm::add(rd, 5'd0, rs2);
        end
        if (rs2 == 0) begin
          if (rd == 0) return idscp_rv_asm::ebreak();
          return idscp_rv_asm::jalr(5'd1, rd, 0);
        end
        return idscp_rv_asm::add(rd, rd, rs2);
      end
      5'b10_110: return idscp_rv_asm::sw(rs2, 5'd2, {c[8:7], c[12:9], 2'b00});
      default: begin
        ill = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------------ M extension
  static function word_t muldiv_op(bit [2:0] f3, word_t a, word_t b);
    longint sa = longint'(signed'(a));
    longint sb = longint'(signed'(b));
    longint ub = longint'({32'h0, b});
    bit [63:0] p;
    case (f3)
      3'd0: begin
        p = sa * sb;
        return p[31:0];
      end
      3'd1: begin
        p = sa * sb;
        return p[63:32];
      end
      3'd2: begin
        p = sa * ub;
        return p[63:32];
      end
      3'd3: begin
        p = {32'h0, a} * {32'h0, b};
        return p[63:32];
      end
      3'd4: begin
        if (b == 0) return 32'hFFFF_FFFF;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h8000_0000;
        return word_t'(int'(a) / int'(b));
      end
      3'd5: begin
        if (b == 0) return 32'hFFFF_FFFF;
        return a / b;
      end
      3'd6: begin
        if (b == 0) return a;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h0;
        return word_t'(int'(a) % int'(b));
      end
      default: begin
        if (b == 0) return a;
        return a % b;
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------------ loads, stores
  protected function void exec_load(ref idscp_pkg::retire_t r, input bit [2:0] f3, bit [4:0] rd,
                                    word_t addr);
    int unsigned n = 1 << f3[1:0];
    word_t v;
    last_class = CLS_LOAD;
    if ((addr & (n - 1)) != 0) begin
      raise(idscp_riscv_pkg::EXC_LOAD_MISALIGNED, addr);
      return;
    end
    if (!data_ok(addr, n, idscp_ref_mem::ACC_LOAD)) begin
      raise(idscp_riscv_pkg::EXC_LOAD_ACCESS, addr);
      return;
    end
    v = mem.read(addr, n);
    if (!f3[2]) v = sext(v, 8 * n);
    r.mem_valid = 1'b1;
    r.mem_write = 1'b0;
    r.mem_addr = addr;
    r.mem_be = 4'((1 << n) - 1);
    wr(r, rd, v);
  endfunction

  protected function void exec_store(ref idscp_pkg::retire_t r, input bit [2:0] f3, word_t addr,
                                     word_t data);
    int unsigned n = 1 << f3[1:0];
    last_class = CLS_STORE;
    if ((addr & (n - 1)) != 0) begin
      raise(idscp_riscv_pkg::EXC_STORE_MISALIGNED, addr);
      return;
    end
    if (!data_ok(addr, n, idscp_ref_mem::ACC_STORE)) begin
      raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
      return;
    end
    if (n < 4) data = data & ((word_t'(1) << (8 * n)) - 1);
    mem.write(addr, data, n);
    if (resv_valid && resv_addr[31:2] == addr[31:2]) resv_valid = 1'b0;
    r.mem_valid = 1'b1;
    r.mem_write = 1'b1;
    r.mem_addr = addr;
    r.mem_wdata = data;
    r.mem_be = 4'((1 << n) - 1);
  endfunction

  // Zicbom (RISC-V Base Cache Management Operation ISA Extensions): cbo.inval, cbo.clean and
  // cbo.flush (imm 0, 1, 2; rd = x0, rs1 the address, no offset). Architecturally a no-op for
  // this model, whose memory is the harts' view (a test that invalidates a dirty line applies
  // the loss to the memory itself). The compute pipeline and D-cache chapters: the TCMs and the
  // external segments take it; any other address (register segments, fast page, holes, TCM
  // addresses past the configured size) is a store/AMO access fault with mtval = rs1. It reads no
  // memory and writes no register (no memory access in the retire record).
  protected function void exec_cbo(word_t insn);
    word_t addr = x[insn[19:15]];
    bit ok;
    if (insn[11:7] != 0 || insn[31:20] > 12'd2) begin
      illegal();
      return;
    end
    case (mem.region_of(
        addr
    ))
      idscp_pkg::REGION_ITCM: ok = addr - idscp_pkg::ItcmBase < mem.cfg.itcm_bytes;
      idscp_pkg::REGION_DTCM: ok = addr - idscp_pkg::DtcmBase < mem.cfg.dtcm_bytes;
      idscp_pkg::REGION_EXTERNAL: ok = 1'b1;
      default: ok = 1'b0;
    endcase
    if (!ok) raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
  endfunction

  protected function void exec_amo(ref idscp_pkg::retire_t r, input word_t insn);
    bit [4:0] f5 = insn[31:27];
    bit [4:0] rd = insn[11:7];
    word_t addr = x[insn[19:15]];
    word_t src = x[insn[24:20]];
    word_t old;
    word_t nv;
    last_class = CLS_AMO;
    if (!has_a || insn[14:12] != 3'b010) begin
      illegal();
      return;
    end
    case (f5)
      5'b00010: begin
        if (insn[24:20] != 0) begin
          illegal();
          return;
        end
        if (addr[1:0] != 0) begin
          raise(idscp_riscv_pkg::EXC_LOAD_MISALIGNED, addr);
          return;
        end
        if (!mem.atomic_ok(addr)) begin
          raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
          return;
        end
        if (!data_ok(addr, 4, idscp_ref_mem::ACC_LOAD) || mem.excl_read_fails(addr)) begin
          raise(idscp_riscv_pkg::EXC_LOAD_ACCESS, addr);
          return;
        end
        resv_valid = 1'b1;
        resv_addr = addr;
        r.mem_valid = 1'b1;
        r.mem_addr = addr;
        r.mem_be = 4'hF;
        wr(r, rd, mem.read(addr, 4));
        return;
      end
      5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
          5'b11100:
      ;
      default: begin
        illegal();
        return;
      end
    endcase
    if (addr[1:0] != 0) begin
      raise(idscp_riscv_pkg::EXC_STORE_MISALIGNED, addr);
      return;
    end
    if (!mem.atomic_ok(addr)) begin
      raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
      return;
    end
    if (!data_ok(
            addr, 4, idscp_ref_mem::ACC_STORE
        ) || !data_ok(
            addr, 4, idscp_ref_mem::ACC_LOAD
        )) begin
      raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
      return;
    end
    if (f5 == 5'b00011) begin
      bit ok = resv_valid && resv_addr == addr;
      resv_valid = 1'b0;
      if (ok && mem.excl_fault(addr, idscp_ref_mem::EXCL_FAULT_WRITE)) begin
        raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
        return;
      end
      if (ok) begin
        mem.write(addr, src, 4);
        r.mem_valid = 1'b1;
        r.mem_write = 1'b1;
        r.mem_addr = addr;
        r.mem_wdata = src;
        r.mem_be = 4'hF;
      end
      wr(r, rd, ok ? 32'd0 : 32'd1);
      return;
    end
    if (mem.excl_amo_fails(addr)) begin
      raise(idscp_riscv_pkg::EXC_STORE_ACCESS, addr);
      return;
    end
    old = mem.read(addr, 4);
    case (f5)
      5'b00001: nv = src;
      5'b00000: nv = old + src;
      5'b00100: nv = old ^ src;
      5'b01100: nv = old & src;
      5'b01000: nv = old | src;
      5'b10000: nv = (signed'(old) < signed'(src)) ? old : src;
      5'b10100: nv = (signed'(old) > signed'(src)) ? old : src;
      5'b11000: nv = (old < src) ? old : src;
      default:  nv = (old > src) ? old : src;
    endcase
    mem.write(addr, nv, 4);
    if (resv_valid && resv_addr[31:2] == addr[31:2]) resv_valid = 1'b0;
    r.mem_valid = 1'b1;
    r.mem_write = 1'b1;
    r.mem_addr = addr;
    r.mem_wdata = nv;
    r.mem_be = 4'hF;
    wr(r, rd, old);
  endfunction

  // ------------------------------------------------------------------------------ execute
  protected function void exec(ref idscp_pkg::retire_t r, input word_t insn, int unsigned len);
    bit [6:0] opc = insn[6:0];
    bit [4:0] rd = insn[11:7];
    bit [2:0] f3 = insn[14:12];
    bit [4:0] rs1 = insn[19:15];
    bit [4:0] rs2 = insn[24:20];
    bit [6:0] f7 = insn[31:25];
    word_t a = x[rs1];
    word_t b = x[rs2];
    word_t imm_i = sext(insn[31:20], 12);
    word_t imm_s = sext({insn[31:25], insn[11:7]}, 12);
    word_t imm_b = sext({insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}, 13);
    word_t imm_j = sext({insn[31], insn[19:12], insn[20], insn[30:21], 1'b0}, 21);
    word_t res;
    bit taken;
    idscp_ref_zb::zb_op_e zb_op;
    last_class = CLS_ALU;
    zb_op = has_zb ? idscp_ref_zb::decode(insn) : idscp_ref_zb::ZB_NONE;
    if (zb_op != idscp_ref_zb::ZB_NONE) begin
      // The carry-less multiplies run in the multiplier's pipeline.
      if (idscp_ref_zb::is_clmul(zb_op)) last_class = CLS_MUL;
      wr(r, rd, idscp_ref_zb::execute(zb_op, a, b, rs2));
      return;
    end
    case (opc)
      7'b0110111, 7'b0010111: begin
        if (bad_reg(rd)) begin
          illegal();
          return;
        end
        wr(r, rd, {insn[31:12], 12'h000} + ((opc == 7'b0010111) ? pc : 0));
      end
      7'b1101111: begin
        last_class = CLS_JUMP;
        if (bad_reg(rd)) begin
          illegal();
          return;
        end
        wr(r, rd, pc + len);
        next_pc = pc + imm_j;
      end
      7'b1100111: begin
        last_class = CLS_JUMP;
        if (f3 != 0 || bad_reg(rd) || bad_reg(rs1)) begin
          illegal();
          return;
        end
        res = (a + imm_i) & 32'hFFFF_FFFE;
        wr(r, rd, pc + len);
        next_pc = res;
      end
      7'b1100011: begin
        last_class = CLS_BRANCH;
        if (f3 == 3'b010 || f3 == 3'b011 || bad_reg(rs1) || bad_reg(rs2)) begin
          illegal();
          return;
        end
        case (f3)
          3'b000:  taken = a == b;
          3'b001:  taken = a != b;
          3'b100:  taken = signed'(a) < signed'(b);
          3'b101:  taken = signed'(a) >= signed'(b);
          3'b110:  taken = a < b;
          default: taken = a >= b;
        endcase
        if (taken) next_pc = pc + imm_b;
      end
      7'b0000011: begin
        if (f3 == 3'b011 || f3 == 3'b110 || f3 == 3'b111 || bad_reg(rd) || bad_reg(rs1)) begin
          last_class = CLS_LOAD;
          begin
            illegal();
            return;
          end
        end
        exec_load(r, f3, rd, a + imm_i);
      end
      7'b0100011: begin
        last_class = CLS_STORE;
        if (f3 > 3'b010 || bad_reg(rs1) || bad_reg(rs2)) begin
          illegal();
          return;
        end
        exec_store(r, f3, a + imm_s, b);
      end
      7'b0010011: begin
        if (bad_reg(rd) || bad_reg(rs1)) begin
          illegal();
          return;
        end
        case (f3)
          3'b000: res = a + imm_i;
          3'b010: res = (signed'(a) < signed'(imm_i)) ? 1 : 0;
          3'b011: res = (a < imm_i) ? 1 : 0;
          3'b100: res = a ^ imm_i;
          3'b110: res = a | imm_i;
          3'b111: res = a & imm_i;
          3'b001: begin
            if (f7 != 7'h00) begin
              illegal();
              return;
            end
            res = a << rs2;
          end
          default: begin
            if (f7 == 7'h00) res = a >> rs2;
            else if (f7 == 7'h20) res = word_t'(signed'(a) >>> rs2);
            else begin
              illegal();
              return;
            end
          end
        endcase
        wr(r, rd, res);
      end
      7'b0110011: begin
        if (bad_reg(rd) || bad_reg(rs1) || bad_reg(rs2)) begin
          illegal();
          return;
        end
        if (f7 == 7'h01) begin
          last_class = f3[2] ? CLS_DIV : CLS_MUL;
          res = muldiv_op(f3, a, b);
        end else if (f7 == 7'h00) begin
          case (f3)
            3'b000:  res = a + b;
            3'b001:  res = a << b[4:0];
            3'b010:  res = (signed'(a) < signed'(b)) ? 1 : 0;
            3'b011:  res = (a < b) ? 1 : 0;
            3'b100:  res = a ^ b;
            3'b101:  res = a >> b[4:0];
            3'b110:  res = a | b;
            default: res = a & b;
          endcase
        end else if (f7 == 7'h20 && f3 == 3'b000) begin
          res = a - b;
        end else if (f7 == 7'h20 && f3 == 3'b101) begin
          res = word_t'(signed'(a) >>> b[4:0]);
        end else begin
          begin
            illegal();
            return;
          end
        end
        wr(r, rd, res);
      end
      7'b0001111: begin
        last_class = CLS_SYSTEM;
        if (f3 == 3'b010 && has_cbo) begin
          exec_cbo(insn);
          return;
        end
        if (f3 != 3'b000 && f3 != 3'b001) begin
          illegal();
          return;
        end
      end
      7'b1110011: begin
        if (f3 != 3'b000) begin
          exec_csr(r, insn);
          return;
        end
        last_class = CLS_SYSTEM;
        case (insn)
          idscp_riscv_pkg::INSN_ECALL:
          raise((priv == PrivM) ? idscp_riscv_pkg::EXC_ECALL_M : idscp_riscv_pkg::EXC_ECALL_U, 0);
          idscp_riscv_pkg::INSN_EBREAK:
          raise(idscp_riscv_pkg::EXC_BREAKPOINT, mtval_ebreak_pc ? pc : 0);
          idscp_riscv_pkg::INSN_MRET: begin
            if (priv != PrivM) begin
              illegal();
              return;
            end
            priv = st_mpp;
            st_mie = st_mpie;
            st_mpie = 1'b1;
            st_mpp = has_u ? PrivU : PrivM;
            if (priv != PrivM) st_mprv = 1'b0;
            next_pc = mepc;
          end
          idscp_riscv_pkg::INSN_WFI: ;
          default: begin
            illegal();
            return;
          end
        endcase
      end
      7'b0101111: exec_amo(r, insn);
      default: begin
        illegal();
        return;
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------------ step
  function idscp_pkg::retire_t step();
    idscp_pkg::retire_t r;
    int unsigned code;
    bit [15:0] lo;
    bit [15:0] hi;
    word_t insn;
    word_t insn32;
    int unsigned len;
    bit ill;
    r = '0;
    r.valid = 1'b1;
    r.hart = hartid[idscp_pkg::HartIdW-1:0];
    r.pc = pc;
    exc = 1'b0;
    exc_code = '0;
    exc_tval = '0;
    instret_written = 1'b0;
    last_unpredictable = 1'b0;
    last_exc = 1'b0;
    last_compressed = 1'b0;
    last_tval = '0;
    last_insn = '0;
    last_ext_valid = 1'b0;
    mcycle++;
    // The setting in effect before this step governs it (the counters' quiet tracking).
    if (hpm != null) hpm.after_step(priv);
    if (irq_pending(code)) begin
      take_trap(1'b1, code[4:0], '0);
      r.trap = 1'b1;
      r.cause = mcause;
      last_class = CLS_IRQ;
      last_exc = 1'b1;
      return r;
    end
    // Fetch: one or two 16-bit parts, each checked on its own.
    len  = 2;
    insn = '0;
    if (!fetch_ok(pc)) begin
      raise(idscp_riscv_pkg::EXC_INSN_ACCESS, pc);
    end else begin
      lo   = mem.read(pc, 2);
      insn = {16'h0, lo};
      if (lo[1:0] == 2'b11) begin
        len = 4;
        if (!fetch_ok(pc + 2)) begin
          raise(idscp_riscv_pkg::EXC_INSN_ACCESS, fetch_fault_tval_part ? pc + 2 : pc);
        end else begin
          hi   = mem.read(pc + 2, 2);
          insn = {hi, lo};
        end
      end
    end
    r.insn = insn;
    last_insn = insn;
    next_pc = pc + len;
    if (!exc) begin
      if (len == 2) begin
        last_compressed = 1'b1;
        insn32 = expand_c(lo, ill);
        if (ill) illegal();
      end else begin
        insn32 = insn;
        // 48-bit and longer encodings are not supported.
        if (insn[4:2] == 3'b111) illegal();
      end
      if (!exc) exec(r, insn32, len);
      if (exc && exc_code == idscp_riscv_pkg::EXC_ILLEGAL_INSN) begin
        exc_tval = mtval_illegal_insn ? insn : 0;
      end
    end
    if (exc) begin
      // A trapped instruction leaves no architectural result.
      r.rd_we = 1'b0;
      r.rd = '0;
      r.rd_wdata = '0;
      r.mem_valid = 1'b0;
      r.mem_write = 1'b0;
      r.mem_addr = '0;
      r.mem_wdata = '0;
      r.mem_be = '0;
      r.trap = 1'b1;
      r.cause = {27'd0, exc_code};
      last_exc = 1'b1;
      last_tval = exc_tval;
      last_class = CLS_EXC;
      last_unpredictable = 1'b0;
      take_trap(1'b0, exc_code, exc_tval);
      return r;
    end
    pc = next_pc;
    if (!instret_written && (hpm == null || !hpm.mcountinhibit[idscp_ref_hpm::IrIndex])) minstret++;
    return r;
  endfunction

  // Register write hook: the scoreboard adopts a value the model cannot know.
  function void set_reg(bit [4:0] rd, word_t v);
    if (rd != 0) x[rd] = v;
  endfunction

  static function string class_name(insn_class_e c);
    case (c)
      CLS_ALU: return "alu";
      CLS_BRANCH: return "branch";
      CLS_JUMP: return "jump";
      CLS_LOAD: return "load";
      CLS_STORE: return "store";
      CLS_MUL: return "mul";
      CLS_DIV: return "div";
      CLS_CSR: return "csr";
      CLS_SYSTEM: return "system";
      CLS_AMO: return "amo";
      CLS_EXC: return "exception";
      default: return "interrupt";
    endcase
  endfunction

endclass
