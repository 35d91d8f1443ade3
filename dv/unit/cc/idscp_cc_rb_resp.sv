// idscp_cc_rb_resp: responder of one register-bus port of the control core, standing for the
// register fabric and its blocks: a register file backed by the memory image, random latency,
// error for error ranges. By default one request is outstanding (ready low until the response);
// with knobs.rb_pipelined it accepts up to knobs.rb_depth requests back to back and answers them
// in acceptance order, each at least its latency after its acceptance, as the fabric does. A
// request is performed on the image when it is accepted. Counts the stores answered with an
// error (num_store_errs). Checks that the shared port carries shared-segment addresses and the
// private port private ones.
class idscp_cc_rb_resp extends idscp_dv_pkg::idscp_driver #(int);

  virtual idscp_cc_rb_if vif;
  virtual idscp_cc_ctrl_if cvif;
  idscp_ref_pkg::idscp_ref_mem img;
  idscp_cc_knobs knobs;
  bit private_port;
  bit busy;
  longint unsigned due;
  idscp_pkg::rb_rsp_t pending;
  int unsigned num_reqs = 0;
  int unsigned num_store_errs = 0;
  int unsigned peak_outstanding = 0;
  // Pipelined mode: accepted requests not yet answered, oldest first.
  longint unsigned q_due[$];
  idscp_pkg::rb_rsp_t q_rsp[$];
  bit prev_wait;
  idscp_pkg::rb_req_t prev_req;

  function new(string name, virtual idscp_cc_rb_if vif, virtual idscp_cc_ctrl_if cvif,
               idscp_ref_pkg::idscp_ref_mem img, idscp_cc_knobs knobs, bit private_port);
    super.new(name);
    this.vif = vif;
    this.cvif = cvif;
    this.img = img;
    this.knobs = knobs;
    this.private_port = private_port;
    reset();
  endfunction

  virtual function void reset();
    busy = 0;
    prev_wait = 0;
    q_due.delete();
    q_rsp.delete();
  endfunction

  function idscp_pkg::rb_rsp_t serve(idscp_pkg::rb_req_t req);
    idscp_pkg::rb_rsp_t rsp = '0;
    idscp_pkg::region_e exp_region = private_port ? idscp_pkg::REGION_PRIVATE :
        idscp_pkg::REGION_SHARED;
    logic [31:0] a = {req.addr[31:2], 2'b00};
    num_reqs++;
    if (idscp_pkg::decode_region(req.addr) != exp_region) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("request to address 0x%08h", req.addr));
      rsp.error = 1'b1;
      return rsp;
    end
    if (req.master != idscp_pkg::RB_MST_CC) idscp_dv_pkg::idscp_report::error(name, "master");
    if (img.has_error(a, 4, req.write ? idscp_ref_mem::ACC_STORE : idscp_ref_mem::ACC_LOAD)) begin
      rsp.error = 1'b1;
      if (req.write) num_store_errs++;
      return rsp;
    end
    if (req.write) begin
      for (int i = 0; i < 4; i++) if (req.strb[i]) img.write8(a + i, req.wdata[8*i+:8]);
    end else begin
      rsp.rdata = img.read(a, 4);
    end
    return rsp;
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
      if (knobs.rb_pipelined) begin
        if (q_due.size() > 0 && q_due[0] <= cvif.cycle) begin
          vif.rsp_valid = 1'b1;
          vif.rsp = q_rsp.pop_front();
          void'(q_due.pop_front());
        end
        if (prev_wait && (!vif.req_valid || vif.req !== prev_req)) begin
          idscp_dv_pkg::idscp_report::error(name, "request withdrawn or changed before acceptance");
        end
        ready = (q_due.size() < knobs.rb_depth) && ($urandom_range(99) < knobs.rb_ready_pct);
        vif.req_ready = ready;
        prev_wait = vif.req_valid && !ready;
        prev_req = vif.req;
        if (vif.req_valid === 1'b1 && ready) begin
          longint unsigned d = cvif.cycle + $urandom_range(knobs.rb_lat_max, knobs.rb_lat_min);
          // In order: never before the previous response.
          if (q_due.size() > 0 && d <= q_due[$]) d = q_due[$] + 1;
          q_rsp.push_back(serve(vif.req));
          q_due.push_back(d);
          if (q_due.size() > peak_outstanding) peak_outstanding = q_due.size();
        end
        continue;
      end
      if (busy && due <= cvif.cycle) begin
        vif.rsp_valid = 1'b1;
        vif.rsp = pending;
        busy = 1'b0;
      end
      if (prev_wait && (!vif.req_valid || vif.req !== prev_req)) begin
        idscp_dv_pkg::idscp_report::error(name, "request withdrawn or changed before acceptance");
      end
      ready = !busy && ($urandom_range(99) < knobs.rb_ready_pct);
      vif.req_ready = ready;
      prev_wait = vif.req_valid && !ready;
      prev_req = vif.req;
      if (vif.req_valid === 1'b1 && ready) begin
        pending = serve(vif.req);
        busy = 1'b1;
        due = cvif.cycle + $urandom_range(knobs.rb_lat_max, knobs.rb_lat_min);
      end
    end
  endtask

endclass
