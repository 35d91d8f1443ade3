// idscp_emu_item: stimulus of one clock cycle of the EMU bench: the event ports (all but
// ERR_PORT_EMU_VOTER, which carries the unit's own voter event), one optional request on each
// register-bus port, the injection done pulses, an optional one-copy upset of a triplicated
// register and the reset level.
class idscp_emu_item extends idscp_transaction;

  idscp_ref_emu::events_t ev;
  bit rb_valid;
  idscp_pkg::rb_req_t rb_req;
  bit inj_valid;
  idscp_pkg::rb_req_t inj_req;
  logic [NumInj-1:0] inj_done;
  bit rst;  // hold rst_ni low in this cycle
  bit upset;  // force one bit of one copy of a register from this falling edge to the next edge
  int unsigned upset_reg;  // index into idscp_emu_upset_paths.svh
  int unsigned upset_copy;  // 0 a, 1 b, 2 c
  int unsigned upset_bit;  // bit index, modulo the register's width

  function new();
    super.new();
    foreach (ev[p]) ev[p] = '0;
    rb_valid = 1'b0;
    rb_req = '0;
    inj_valid = 1'b0;
    inj_req = '0;
    inj_done = '0;
    rst = 1'b0;
    upset = 1'b0;
    upset_reg = 0;
    upset_copy = 0;
    upset_bit = 0;
  endfunction

  function void set_upset(int unsigned reg_idx, int unsigned copy, int unsigned bit_idx);
    upset = 1'b1;
    upset_reg = reg_idx;
    upset_copy = copy;
    upset_bit = bit_idx;
  endfunction

  function void add_event(idscp_pkg::err_port_e port, logic [4:0] src, idscp_pkg::err_sev_e sev,
                          idscp_pkg::hart_id_t hart = '0, idscp_pkg::addr_t addr = '0,
                          logic [15:0] syndrome = '0);
    // The unit's own voter event occupies this port (fed back as in the complex).
    if (port == idscp_pkg::ERR_PORT_EMU_VOTER) return;
    ev[port] = '{
        valid: 1'b1,
        src: idscp_pkg::err_src_e'(src),
        sev: sev,
        hart: hart,
        addr: addr,
        syndrome: syndrome
    };
  endfunction

  function void set_rb(idscp_pkg::rb_master_e master, idscp_pkg::addr_t addr, bit write,
                       idscp_pkg::word_t wdata = '0, logic [3:0] strb = 4'hF);
    rb_valid = 1'b1;
    rb_req   = '{master: master, hart: '0, addr: addr, write: write, strb: strb, wdata: wdata};
  endfunction

  function void set_inj(idscp_pkg::rb_master_e master, idscp_pkg::addr_t addr, bit write,
                        idscp_pkg::word_t wdata = '0, logic [3:0] strb = 4'hF);
    inj_valid = 1'b1;
    inj_req   = '{master: master, hart: '0, addr: addr, write: write, strb: strb, wdata: wdata};
  endfunction

  virtual function string convert2string();
    int n;
    n = 0;
    foreach (ev[p]) n += ev[p].valid;
    return $sformatf(
        "events %0d rb %0d(%s 0x%08h) inj %0d(%s 0x%08h) done 0x%0h rst %0d upset %0d:%0d",
        n,
        rb_valid,
        rb_req.write ? "W" : "R",
        rb_req.addr,
        inj_valid,
        inj_req.write ? "W" : "R",
        inj_req.addr,
        inj_done,
        rst,
        upset,
        upset_reg
    );
  endfunction

endclass
