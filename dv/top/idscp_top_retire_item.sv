// idscp_top_retire_item: one retire record of either core with the cycle it was observed in.
class idscp_top_retire_item extends idscp_transaction;

  idscp_pkg::retire_t r;
  longint unsigned cycle;

  function new(idscp_pkg::retire_t r, longint unsigned cycle);
    super.new();
    this.r = r;
    this.cycle = cycle;
  endfunction

  virtual function string convert2string();
    string s;
    s = $sformatf("hart %0d pc 0x%08h insn 0x%08h", r.hart, r.pc, r.insn);
    if (r.rd_we) s = {s, $sformatf(" x%0d=0x%08h", r.rd, r.rd_wdata)};
    if (r.mem_valid) begin
      s = {s, $sformatf(" %s 0x%08h be %b", r.mem_write ? "store" : "load", r.mem_addr, r.mem_be)};
      if (r.mem_write) s = {s, $sformatf(" data 0x%08h", r.mem_wdata)};
    end
    if (r.trap) s = {s, $sformatf(" TRAP cause 0x%0h", r.cause)};
    return s;
  endfunction

endclass
