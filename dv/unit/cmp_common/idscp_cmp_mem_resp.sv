// idscp_cmp_mem_resp: responder of one memory port of the compute core (I-cache refill, D-cache
// fill, store buffer or uncached loads), standing in for the AXI manager. Requests are accepted
// with a random ready and answered in order after a random latency (knobs, 1..30 cycles). Reads
// are single beats or 4-beat wrapping line refills, critical doubleword first, with random idle
// cycles between beats; read data is taken at acceptance. A request to a hold range of the memory
// system is answered after the range's latency (later requests of the port queue behind it, as
// the port answers in order). Writes update the image when their acknowledge is sent. Injected
// fault ranges answer error (or poison, reads) on the affected beats. Checks: held until
// accepted, source of the port, external address in a segment open to the compute harts
// (cacheable for refills and fills), single-beat sizes and strobes.
class idscp_cmp_mem_resp;

  typedef struct {
    int unsigned due;
    idscp_pkg::mem_rsp_t rsp;
    bit is_write;
    logic [31:0] addr;
    logic [63:0] wdata;
    logic [7:0] wstrb;
  } beat_t;

  string name;
  virtual idscp_cmp_tb_if vif;
  idscp_cmp_mem_sys sys;
  idscp_cmp_knobs knobs;
  int unsigned port;
  idscp_pkg::mem_src_e exp_src;
  beat_t beats[$];
  int unsigned cycle = 0;
  int unsigned last_due = 0;
  bit prev_wait;
  idscp_pkg::mem_req_t prev_req;
  int unsigned num_reqs = 0;
  int unsigned num_err_beats = 0;

  function new(string name, virtual idscp_cmp_tb_if vif, idscp_cmp_mem_sys sys,
               idscp_cmp_knobs knobs, int unsigned port);
    this.name  = name;
    this.vif   = vif;
    this.sys   = sys;
    this.knobs = knobs;
    this.port  = port;
    case (port)
      0: exp_src = idscp_pkg::MEM_SRC_IC;
      1: exp_src = idscp_pkg::MEM_SRC_DC;
      2: exp_src = idscp_pkg::MEM_SRC_SB;
      default: exp_src = idscp_pkg::MEM_SRC_UNC;
    endcase
  endfunction

  function void reset();
    beats.delete();
    prev_wait = 1'b0;
  endfunction

  function bit idle();
    return beats.size() == 0;
  endfunction

  function void accept(idscp_pkg::mem_req_t req);
    idscp_pkg::seg_attr_t seg = vif.seg_attr[req.addr[31:28]];
    int unsigned lat = $urandom_range(knobs.mem_lat_max, knobs.mem_lat_min);
    int unsigned held = sys.hold_of(req.addr);
    int unsigned nbeats = req.burst ? 4 : 1;
    int unsigned due;
    int unsigned flt;
    bit deny;
    num_reqs++;
    if (held != 0) lat = held;
    due = cycle + lat;
    if (req.src != exp_src) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "request source %0d, expected %0d", req.src, exp_src));
    end
    if (req.hart < 1 || req.hart > sys.cfg.num_cmp_harts) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("hart id %0d out of range", req.hart));
    end
    deny = (idscp_pkg::decode_region(req.addr) != idscp_pkg::REGION_EXTERNAL) || !seg.cmp_enable;
    if (deny) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf("request to 0x%08h: not an open external segment", req.addr));
    end
    if ((port == 0 || port == 1) && req.burst && !seg.cacheable) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf("line refill of 0x%08h in a non-cacheable segment", req.addr));
    end
    if (req.write != (port == 2)) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("write = %0d on this port", req.write));
    end
    if (req.burst && (req.write || req.size != 2'd3)) begin
      idscp_dv_pkg::idscp_report::error(name, "burst that is a write or not of 8-byte beats");
    end
    if (due <= last_due) due = last_due + 1;
    for (int unsigned i = 0; i < nbeats; i++) begin
      beat_t b;
      logic [31:0] a;
      a = req.burst ? {req.addr[31:5], 2'(req.addr[4:3] + i), 3'b000} : req.addr;
      b.rsp = '0;
      b.rsp.src = req.src;
      b.rsp.hart = req.hart;
      b.rsp.epoch = req.epoch;
      b.rsp.tag = req.tag;
      b.rsp.write = req.write;
      b.rsp.last = (i == nbeats - 1);
      b.is_write = req.write;
      b.addr = a;
      b.wdata = req.wdata;
      b.wstrb = req.wstrb;
      if (req.write) begin
        flt = sys.fault_of({a[31:3], 3'b000}, 8, 1'b0);
        b.rsp.error = deny || (flt != 0);
      end else begin
        b.rsp.rdata = sys.img.read_dword(a);
        flt = sys.fault_of({a[31:3], 3'b000}, 8, 1'b1);
        b.rsp.error = deny || (flt == 1);
        b.rsp.poison = (flt == 2) || b.rsp.error;
      end
      if (b.rsp.error || b.rsp.poison) num_err_beats++;
      b.due = due;
      beats.push_back(b);
      last_due = due;
      due = due + 1 + (($urandom_range(99) < knobs.beat_gap_pct) ? 1 : 0);
    end
  endfunction

  function void drive();
    cycle++;
    vif.mem_rsp_valid[port] = 1'b0;
    vif.mem_rsp[port] = '0;
    if (beats.size() != 0 && beats[0].due <= cycle) begin
      beat_t b = beats.pop_front();
      if (b.is_write && !b.rsp.error) begin
        logic [7:0] strb = b.wstrb;
        sys.write_dword(b.addr, b.wdata, strb);
        if (idscp_pkg::decode_region(b.addr) == idscp_pkg::REGION_EXTERNAL) begin
          sys.clear_resv_on_write(b.addr);
        end
      end
      vif.mem_rsp_valid[port] = 1'b1;
      vif.mem_rsp[port] = b.rsp;
    end
    vif.mem_req_ready[port] = ($urandom_range(99) < knobs.mem_ready_pct);
  endfunction

  function void sample ();
    bit valid = (vif.mem_req_valid[port] === 1'b1);
    if (prev_wait && (!valid || vif.mem_req[port] !== prev_req)) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf("request withdrawn or changed before acceptance (0x%08h)", prev_req.addr
          ));
    end
    prev_wait = valid && !vif.mem_req_ready[port];
    prev_req  = vif.mem_req[port];
    if (valid && vif.mem_req_ready[port]) accept(vif.mem_req[port]);
  endfunction

endclass
