// idscp_cc_retire_item: one retire record of the control core with the cycle it was observed.
class idscp_cc_retire_item extends idscp_dv_pkg::idscp_transaction;
  idscp_pkg::retire_t rec;
  longint unsigned cycle;

  function new(idscp_pkg::retire_t rec, longint unsigned cycle);
    super.new();
    this.rec   = rec;
    this.cycle = cycle;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        {
          "cycle %0d pc 0x%08h insn 0x%08h rd_we %0d x%0d=0x%08h",
          " mem %0d%0d 0x%08h trap %0d cause 0x%0h"
        },
        cycle,
        rec.pc,
        rec.insn,
        rec.rd_we,
        rec.rd,
        rec.rd_wdata,
        rec.mem_valid,
        rec.mem_write,
        rec.mem_addr,
        rec.trap,
        rec.cause
    );
  endfunction
endclass
