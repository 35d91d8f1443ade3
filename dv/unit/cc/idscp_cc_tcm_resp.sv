// idscp_cc_tcm_resp: responder of one TCM port (fetch or data) of the control core.
// Grants with a random ready (back-pressure), serves the request from the memory image at the
// grant and answers exactly TcmRspLatency (2) cycles after it, never back-pressured. DTCM
// accesses use the 32-bit half selected by addr[2] and return the word in both halves. Addresses
// past the configured TCM size and error ranges of the image answer error; a load in an error
// range of an odd doubleword answers poison instead; a full-word store into an error range is
// reported as a test error (the TCM never answers it with an error). Checks the request
// protocol and routing. Raw copy: one cycle after the grant, the word read before correction
// with its syndrome flag; it equals the response data except in the knobs' flip range (one bit
// flipped, flag set) and for poisoned answers (two bits flipped, flag set). Random raw-word errors
// and the double-bit mode of the knobs (idscp_cc_knobs) add single-bit errors of every kind at
// random and an uncorrectable answer with its raw copy for every read of an error range; with
// log_grants set, every grant is recorded (cycle, address, write data, raw error) for the tests.
class idscp_cc_tcm_resp extends idscp_dv_pkg::idscp_driver #(int);

  virtual idscp_cc_tcm_if vif;
  virtual idscp_cc_ctrl_if cvif;
  idscp_ref_pkg::idscp_ref_mem img;
  idscp_cc_knobs knobs;
  bit fetch_port;
  idscp_pkg::tcm_rsp_t pipe_rsp[2];
  bit pipe_valid[2];
  idscp_pkg::dword_t pipe_raw[2];
  bit pipe_syn[2];
  int unsigned num_raw_flips = 0;
  bit prev_wait;
  idscp_pkg::tcm_req_t prev_req;
  int unsigned num_grants = 0;
  int unsigned num_errors = 0;

  // Grant record of the tests (log_grants): raw_err 1 when the raw copy had its syndrome flag set
  // for a correctable word, poison 1 for an uncorrectable one, other_lane 1 for a flipped bit in
  // the lane a data access to the ITCM does not enable (no flag).
  typedef struct {
    longint unsigned cycle;
    logic [31:0] addr;
    bit write;
    logic [7:0] be;
    logic [63:0] wdata;
    bit raw_err;
    bit poison;
    bit other_lane;
  } grant_rec_t;
  bit log_grants = 0;
  grant_rec_t grants[$];
  int unsigned num_rand_data = 0;  // random single-bit errors in a data bit (flag set)
  int unsigned num_rand_check = 0;  // random check-bit errors (raw word right, flag set)
  int unsigned num_rand_other = 0;  // random errors in the other lane of an ITCM data access

  function new(string name, virtual idscp_cc_tcm_if vif, virtual idscp_cc_ctrl_if cvif,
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
    pipe_valid[0] = 0;
    pipe_valid[1] = 0;
    prev_wait = 0;
  endfunction

  function idscp_pkg::tcm_rsp_t serve(idscp_pkg::tcm_req_t req);
    idscp_pkg::tcm_rsp_t rsp;
    idscp_pkg::region_e region = idscp_pkg::decode_region(req.addr);
    logic [7:0] be = req.be;
    bit is_write = (req.op == idscp_pkg::TCM_OP_WRITE);
    idscp_ref_mem::acc_kind_e kind;
    logic [31:0] offset;
    rsp = '0;
    rsp.tag = req.tag;
    kind = fetch_port ? idscp_ref_mem::ACC_FETCH :
        (is_write ? idscp_ref_mem::ACC_STORE : idscp_ref_mem::ACC_LOAD);
    num_grants++;
    if (region != idscp_pkg::REGION_ITCM && region != idscp_pkg::REGION_DTCM) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "request to non-TCM address 0x%08h", req.addr));
      rsp.error = 1'b1;
      return rsp;
    end
    if (req.master != idscp_pkg::TCM_MST_CC || req.hart != idscp_pkg::CtrlHartId) begin
      idscp_dv_pkg::idscp_report::error(name, "request master or hart is not the control core");
    end
    if (req.op != idscp_pkg::TCM_OP_READ && (fetch_port || !is_write)) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("unexpected op %0d", req.op));
      rsp.error = 1'b1;
      return rsp;
    end
    offset = req.addr - ((region == idscp_pkg::REGION_ITCM) ? idscp_pkg::ItcmBase :
                         idscp_pkg::DtcmBase);
    if (offset >= ((region == idscp_pkg::REGION_ITCM) ? img.cfg.itcm_bytes : img.cfg.dtcm_bytes))
        begin
      rsp.error = 1'b1;
      num_errors++;
      return rsp;
    end
    if (region == idscp_pkg::REGION_DTCM) be = req.addr[2] ? (be & 8'hF0) : (be & 8'h0F);
    if (img.has_error({req.addr[31:3], 3'b000}, 8, kind)) begin
      num_errors++;
      if (knobs.poison_all && !is_write && (req.addr < knobs.error_lo ||
                                            req.addr >= knobs.error_hi)) begin
        rsp.poison = 1'b1;
        rsp.rdata  = poisoned_word(req.addr, region == idscp_pkg::REGION_DTCM);
        return rsp;
      end
      // The TCM rewrites a fully written 32-bit lane with fresh check bits and answers only
      // read-modify-write lanes with an error; the core relies on that and posts word stores.
      if (is_write && (be == 8'h0F || be == 8'hF0)) begin
        idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                          "full-word store to 0x%08h in an error range", req.addr));
      end
      if (!is_write && req.addr[3] && !fetch_port) rsp.poison = 1'b1;
      else rsp.error = 1'b1;
      if (rsp.poison) rsp.rdata = img.read_dword(req.addr);
      return rsp;
    end
    if (is_write) begin
      img.write_dword(req.addr, req.wdata, be);
    end else begin
      rsp.rdata = img.read_dword(req.addr);
      if (region == idscp_pkg::REGION_DTCM) begin
        rsp.rdata = req.addr[2] ? {rsp.rdata[63:32], rsp.rdata[63:32]} :
            {rsp.rdata[31:0], rsp.rdata[31:0]};
      end
    end
    return rsp;
  endfunction

  // The uncorrectable word of the double-bit mode: the stored data XOR the knob's mask (a DTCM word
  // in both halves), as read and as answered.
  function idscp_pkg::dword_t poisoned_word(logic [31:0] addr, bit dtcm);
    idscp_pkg::dword_t d = img.read_dword(addr);
    logic [31:0] w;
    if (!dtcm) return d ^ knobs.poison_xor;
    w = (addr[2] ? d[63:32] : d[31:0]) ^ knobs.poison_xor[31:0];
    return {w, w};
  endfunction

  // Random single-bit error of one read grant (knobs raw_rand_*): changes the raw copy and its
  // flag. Fetch rows: one data bit in lane 0, lane 1 or both (each lane's error is correctable);
  // DTCM words: one data bit, in both halves of the copy; ITCM data accesses: a bit of the
  // enabled lane, or of the other lane with no flag.
  function void rand_raw_error(idscp_pkg::tcm_req_t req, inout idscp_pkg::dword_t raw,
                               inout bit syn);
    bit dtcm = (idscp_pkg::decode_region(req.addr) == idscp_pkg::REGION_DTCM);
    int unsigned b;
    // No random draw while the mode is off: the other tests' sequences stay as they were.
    if (knobs.raw_rand_pct == 0) return;
    if (knobs.raw_rand_gap != 0 && knobs.raw_last_flip_cycle != 0 &&
        cvif.cycle < knobs.raw_last_flip_cycle + knobs.raw_rand_gap)
      return;
    if ($urandom_range(99) >= knobs.raw_rand_pct) return;
    b = $urandom_range(31);
    knobs.raw_last_flip_cycle = cvif.cycle;
    if (!fetch_port && !dtcm && $urandom_range(3) == 0) begin
      raw ^= idscp_pkg::dword_t'(1) << (req.addr[2] ? b : 32 + b);
      num_rand_other++;
      return;
    end
    syn = 1'b1;
    if ($urandom_range(99) < knobs.raw_rand_check_pct) begin
      num_rand_check++;
      return;
    end
    num_rand_data++;
    if (dtcm) begin
      raw ^= {32'd1 << b, 32'd1 << b};
    end else if (fetch_port) begin
      case ($urandom_range(
          2
      ))
        0: raw ^= idscp_pkg::dword_t'(1) << b;
        1: raw ^= idscp_pkg::dword_t'(1) << (32 + b);
        default: raw ^= {32'd1 << $urandom_range(31), 32'd1 << b};
      endcase
    end else begin
      raw ^= idscp_pkg::dword_t'(1) << (req.addr[2] ? 32 + b : b);
    end
  endfunction

  virtual task run();
    vif.req_ready = 1'b0;
    vif.rsp_valid = 1'b0;
    vif.rsp = '0;
    vif.raw_valid = 1'b0;
    vif.raw_rdata = '0;
    vif.raw_syn = 1'b0;
    forever begin
      bit ready;
      @(negedge vif.clk_i);
      if (!cvif.rst_n) begin
        reset();
        vif.req_ready = 1'b0;
        vif.rsp_valid = 1'b0;
        vif.raw_valid = 1'b0;
        continue;
      end
      // Response of the request granted two cycles ago.
      vif.rsp_valid = pipe_valid[1];
      vif.rsp = pipe_valid[1] ? pipe_rsp[1] : '0;
      pipe_valid[1] = pipe_valid[0];
      pipe_rsp[1] = pipe_rsp[0];
      pipe_raw[1] = pipe_raw[0];
      pipe_syn[1] = pipe_syn[0];
      pipe_valid[0] = 1'b0;
      // Raw copy of the request granted one cycle ago (error answers have none).
      vif.raw_valid = pipe_valid[1] && !pipe_rsp[1].error;
      vif.raw_rdata = vif.raw_valid ? pipe_raw[1] : '0;
      vif.raw_syn = vif.raw_valid && pipe_syn[1];
      // Random mode: the raw data of an answer without a raw copy is meaningless; make it so.
      if (knobs.raw_rand_pct != 0 && !vif.raw_valid) vif.raw_rdata = {$urandom(), $urandom()};
      if (prev_wait && (!vif.req_valid || vif.req !== prev_req)) begin
        idscp_dv_pkg::idscp_report::error(name, "request withdrawn or changed before the grant");
      end
      ready = ($urandom_range(99) < knobs.tcm_ready_pct) &&
          (!fetch_port || ($urandom_range(99) < knobs.fetch_ready_pct));
      vif.req_ready = ready;
      prev_wait = vif.req_valid && !ready;
      prev_req = vif.req;
      if (vif.req_valid === 1'b1 && ready) begin
        if ($test$plusargs("cc_raw"))
          $display(
              "[%0t] RAW %s grant addr 0x%08h op %0d be %b wdata 0x%016h",
              $time,
              name,
              vif.req.addr,
              vif.req.op,
              vif.req.be,
              vif.req.wdata
          );
        pipe_rsp[0]   = serve(vif.req);
        pipe_valid[0] = 1'b1;
        pipe_raw[0]   = pipe_rsp[0].rdata;
        pipe_syn[0]   = 1'b0;
        if (pipe_rsp[0].poison) begin
          pipe_raw[0] = pipe_rsp[0].rdata ^ 64'h0000_0101_0000_0101;
          pipe_syn[0] = 1'b1;
        end else if (!pipe_rsp[0].error && vif.req.op == idscp_pkg::TCM_OP_READ &&
                     vif.req.addr >= knobs.raw_flip_lo && vif.req.addr < knobs.raw_flip_hi) begin
          pipe_raw[0] = pipe_rsp[0].rdata ^ (64'd1 << knobs.raw_flip_bit);
          pipe_syn[0] = 1'b1;
          num_raw_flips++;
        end
        if (pipe_rsp[0].poison && knobs.poison_all) begin
          pipe_raw[0] = pipe_rsp[0].rdata;
        end else if (!pipe_syn[0] && !pipe_rsp[0].error) begin
          // A write's raw copy is unspecified (chapter): random in the random mode.
          if (vif.req.op != idscp_pkg::TCM_OP_READ && knobs.raw_rand_pct != 0)
            pipe_raw[0] = {$urandom(), $urandom()};
          else if (vif.req.op == idscp_pkg::TCM_OP_READ)
            rand_raw_error(vif.req, pipe_raw[0], pipe_syn[0]);
        end
        if (log_grants) begin
          grant_rec_t g;
          g.cycle = cvif.cycle;
          g.addr = vif.req.addr;
          g.write = (vif.req.op != idscp_pkg::TCM_OP_READ);
          g.be = vif.req.be;
          g.wdata = vif.req.wdata;
          g.raw_err = pipe_syn[0] && !pipe_rsp[0].poison;
          g.poison = pipe_rsp[0].poison;
          g.other_lane = !pipe_syn[0] && !pipe_rsp[0].error && pipe_raw[0] !== pipe_rsp[0].rdata &&
              !g.write;
          grants.push_back(g);
        end
      end
    end
  endtask

endclass
