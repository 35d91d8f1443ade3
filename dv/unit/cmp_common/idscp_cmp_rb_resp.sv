// idscp_cmp_rb_resp: responder of a register-bus port of the compute core (shared register
// segment or hart fast page): a small register file backed by the memory image, random ready,
// one response per accepted request, in order (the fast page may answer harts out of order; in
// order is one of the allowed orders), after a random latency. Write data and strobes are
// lane-aligned to the 32-bit word. Injected fault ranges answer error. Checks the compute master
// id, the hart id and the address range of the port.
class idscp_cmp_rb_resp;

  typedef struct {
    int unsigned due;
    idscp_pkg::rb_rsp_t rsp;
    idscp_pkg::hart_id_t hart;  // requesting hart: the fast-page response names it
  } rsp_t;

  string name;
  virtual idscp_cmp_tb_if vif;
  idscp_cmp_mem_sys sys;
  idscp_cmp_knobs knobs;
  int unsigned port;  // 0: shared segment, 1: fast page
  rsp_t rsps[$];
  int unsigned cycle = 0;
  int unsigned last_due = 0;
  bit prev_wait;
  idscp_pkg::rb_req_t prev_req;
  int unsigned num_reqs = 0;

  function new(string name, virtual idscp_cmp_tb_if vif, idscp_cmp_mem_sys sys,
               idscp_cmp_knobs knobs, int unsigned port);
    this.name  = name;
    this.vif   = vif;
    this.sys   = sys;
    this.knobs = knobs;
    this.port  = port;
  endfunction

  function void reset();
    rsps.delete();
    prev_wait = 1'b0;
  endfunction

  function bit idle();
    return rsps.size() == 0;
  endfunction

  function void accept(idscp_pkg::rb_req_t req);
    rsp_t r;
    idscp_pkg::region_e region = idscp_pkg::decode_region(req.addr);
    logic [31:0] a = {req.addr[31:2], 2'b00};
    num_reqs++;
    if (req.master != idscp_pkg::RB_MST_CMP) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("master %0d is not RB_MST_CMP", req.master
                                        ));
    end
    if (req.hart < 1 || req.hart > sys.cfg.num_cmp_harts) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("hart id %0d out of range", req.hart));
    end
    if (region != (port == 0 ? idscp_pkg::REGION_SHARED : idscp_pkg::REGION_FAST_PAGE)) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("address 0x%08h on the wrong port", req.addr
                                        ));
    end
    r.rsp  = '0;
    r.hart = req.hart;
    if (sys.fault_of(a, 4, !req.write) != 0) begin
      r.rsp.error = 1'b1;
    end else if (req.write) begin
      sys.write_dword(a, {2{req.wdata}}, a[2] ? {req.strb, 4'h0} : {4'h0, req.strb});
    end else begin
      r.rsp.rdata = sys.img.read(a, 4);
    end
    r.due = cycle + $urandom_range(knobs.rb_lat_max, 1);
    if (r.due <= last_due) r.due = last_due + 1;
    last_due = r.due;
    rsps.push_back(r);
  endfunction

  function void drive();
    cycle++;
    vif.rb_rsp_valid[port] = 1'b0;
    vif.rb_rsp[port] = '0;
    vif.rb_rsp_hart[port] = '0;
    if (rsps.size() != 0 && rsps[0].due <= cycle) begin
      rsp_t r = rsps.pop_front();
      vif.rb_rsp_valid[port] = 1'b1;
      vif.rb_rsp[port] = r.rsp;
      vif.rb_rsp_hart[port] = r.hart;
    end
    vif.rb_req_ready[port] = ($urandom_range(99) < knobs.rb_ready_pct);
  endfunction

  function void sample ();
    bit valid = (vif.rb_req_valid[port] === 1'b1);
    if (prev_wait && (!valid || vif.rb_req[port] !== prev_req)) begin
      idscp_dv_pkg::idscp_report::error(name, "request withdrawn or changed before acceptance");
    end
    prev_wait = valid && !vif.rb_req_ready[port];
    prev_req  = vif.rb_req[port];
    if (valid && vif.rb_req_ready[port]) accept(vif.rb_req[port]);
  endfunction

endclass
