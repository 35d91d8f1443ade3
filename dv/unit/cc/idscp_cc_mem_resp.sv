// idscp_cc_mem_resp: responder of one memory port (fetch or data) of the control core, standing
// for the AXI manager and external memory. Accepts with a random ready, serves the request from
// the image at acceptance, and answers in order after a random latency: one beat per single
// read, four wrapping beats per burst, one acknowledge per write. Error ranges of the image
// answer error. Checks that requests address external memory and carry the fields of the
// control-core chapter (Ports): the port's control-core source, hart, epoch and tag 0, and the
// instruction bit (AxPROT[2]) set on the fetch port only.
class idscp_cc_mem_resp extends idscp_dv_pkg::idscp_driver #(int);

  typedef struct {
    longint unsigned due;
    idscp_pkg::mem_rsp_t rsp;
  } beat_t;

  virtual idscp_cc_mem_if vif;
  virtual idscp_cc_ctrl_if cvif;
  idscp_ref_pkg::idscp_ref_mem img;
  idscp_cc_knobs knobs;
  bit fetch_port;
  beat_t beats[$];
  longint unsigned last_due;
  bit prev_wait;
  idscp_pkg::mem_req_t prev_req;
  int unsigned num_reqs = 0;

  function new(string name, virtual idscp_cc_mem_if vif, virtual idscp_cc_ctrl_if cvif,
               idscp_ref_pkg::idscp_ref_mem img, idscp_cc_knobs knobs, bit fetch_port);
    super.new(name);
    this.vif = vif;
    this.cvif = cvif;
    this.img = img;
    this.knobs = knobs;
    this.fetch_port = fetch_port;
    reset();
  endfunction

  virtual function void reset();
    beats.delete();
    last_due  = 0;
    prev_wait = 0;
  endfunction

  function void accept(idscp_pkg::mem_req_t req);
    beat_t b;
    longint unsigned due;
    int unsigned nbeats = (req.burst && !req.write) ? 4 : 1;
    idscp_ref_mem::acc_kind_e kind;
    num_reqs++;
    kind = fetch_port ? idscp_ref_mem::ACC_FETCH :
        (req.write ? idscp_ref_mem::ACC_STORE : idscp_ref_mem::ACC_LOAD);
    if (idscp_pkg::decode_region(req.addr) != idscp_pkg::REGION_EXTERNAL) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "request to non-external address 0x%08h", req.addr));
    end
    if (req.src != (fetch_port ? idscp_pkg::MEM_SRC_CC_I : idscp_pkg::MEM_SRC_CC_D)) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("wrong source %0d", req.src));
    end
    if (fetch_port && req.write) idscp_dv_pkg::idscp_report::error(name, "write on the fetch port");
    if (req.instr !== fetch_port) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "instruction bit %0b at 0x%08h", req.instr, req.addr));
    end
    if (req.hart != 0 || req.epoch != 0 || req.tag != 0) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf(
          "hart %0d, epoch %0d, tag %0d (all 0 on this port)", req.hart, req.epoch, req.tag));
    end
    due = cvif.cycle + $urandom_range(knobs.mem_lat_max, knobs.mem_lat_min);
    if (due <= last_due) due = last_due + 1;
    for (int unsigned i = 0; i < nbeats; i++) begin
      logic [31:0] a = {req.addr[31:5], req.addr[4:3] + 2'(i), 3'b000};
      if (nbeats == 1) a = req.addr;
      b.due = due + i;
      b.rsp = '0;
      b.rsp.src = req.src;
      b.rsp.hart = req.hart;
      b.rsp.epoch = req.epoch;
      b.rsp.tag = req.tag;
      b.rsp.write = req.write;
      b.rsp.last = (i == nbeats - 1);
      if (img.has_error({a[31:3], 3'b000}, 8, kind)) begin
        b.rsp.error = 1'b1;
      end else if (req.write) begin
        img.write_dword(req.addr, req.wdata, req.wstrb);
      end else begin
        b.rsp.rdata = img.read_dword(a);
      end
      beats.push_back(b);
    end
    last_due = due + nbeats - 1;
  endfunction

  virtual task run();
    vif.req_ready = 1'b0;
    vif.rsp_valid = 1'b0;
    vif.rsp = '0;
    forever begin
      bit ready;
      @(negedge vif.clk_i);
      if (!cvif.rst_n) begin
        reset();
        vif.req_ready = 1'b0;
        vif.rsp_valid = 1'b0;
        continue;
      end
      vif.rsp_valid = 1'b0;
      vif.rsp = '0;
      if (beats.size() != 0 && beats[0].due <= cvif.cycle) begin
        beat_t b = beats.pop_front();
        vif.rsp_valid = 1'b1;
        vif.rsp = b.rsp;
      end
      if (prev_wait && (!vif.req_valid || vif.req !== prev_req)) begin
        idscp_dv_pkg::idscp_report::error(name, "request withdrawn or changed before acceptance");
      end
      ready = ($urandom_range(99) < knobs.mem_ready_pct);
      vif.req_ready = ready;
      prev_wait = vif.req_valid && !ready;
      prev_req = vif.req;
      if (vif.req_valid === 1'b1 && ready) accept(vif.req);
    end
  endtask

endclass
