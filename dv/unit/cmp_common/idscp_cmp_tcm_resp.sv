// idscp_cmp_tcm_resp: responder of one TCM port of the compute core (fetch or data), written
// from the TCM chapter: random grant through ready, the request is performed at its grant and
// answered exactly TcmRspLatency (2) cycles later, never back-pressured, tag echoed. DTCM words
// use the half selected by addr[2] and are returned in both halves. Writes honour byte enables;
// AMOs return the old word; LR sets and SC checks the hart's reservation; any write to a word
// clears the reservations on it. Errors: address outside the configured TCMs, data-port writes,
// AMO or SC to the ITCM, writes, AMO and SC to the private DTCM window (sc_fail set for SC),
// fetches of the DTCM, misaligned atomics, and the injected fault ranges (error, or poison for
// reads). Checks the request protocol: held until granted, compute master, valid hart id.
class idscp_cmp_tcm_resp;

  string name;
  virtual idscp_cmp_tb_if vif;
  idscp_cmp_mem_sys sys;
  idscp_cmp_knobs knobs;
  int unsigned port;  // 0: fetch, 1: data
  idscp_pkg::tcm_rsp_t pipe_rsp[2];
  bit pipe_valid[2];
  bit prev_wait;
  idscp_pkg::tcm_req_t prev_req;
  int unsigned num_grants = 0;
  int unsigned num_amo = 0;
  bit busy;  // a request is being answered (idle check at the end)

  function new(string name, virtual idscp_cmp_tb_if vif, idscp_cmp_mem_sys sys,
               idscp_cmp_knobs knobs, int unsigned port);
    this.name  = name;
    this.vif   = vif;
    this.sys   = sys;
    this.knobs = knobs;
    this.port  = port;
    reset();
  endfunction

  function void reset();
    pipe_valid[0] = 1'b0;
    pipe_valid[1] = 1'b0;
    prev_wait = 1'b0;
  endfunction

  function bit in_window(logic [31:0] addr);
    logic [31:0] off = addr - idscp_pkg::DtcmBase;
    return (off - vif.fw_window.base) < vif.fw_window.size;
  endfunction

  static function logic [31:0] amo_apply(idscp_pkg::amo_op_e op, logic [31:0] old,
                                         logic [31:0] src);
    case (op)
      idscp_pkg::AMO_SWAP: return src;
      idscp_pkg::AMO_ADD: return old + src;
      idscp_pkg::AMO_XOR: return old ^ src;
      idscp_pkg::AMO_AND: return old & src;
      idscp_pkg::AMO_OR: return old | src;
      idscp_pkg::AMO_MIN: return ($signed(old) < $signed(src)) ? old : src;
      idscp_pkg::AMO_MAX: return ($signed(old) > $signed(src)) ? old : src;
      idscp_pkg::AMO_MINU: return (old < src) ? old : src;
      default: return (old > src) ? old : src;
    endcase
  endfunction

  function idscp_pkg::tcm_rsp_t serve(idscp_pkg::tcm_req_t req);
    idscp_pkg::tcm_rsp_t rsp;
    idscp_pkg::region_e region = idscp_pkg::decode_region(req.addr);
    bit itcm = (region == idscp_pkg::REGION_ITCM);
    bit dtcm = (region == idscp_pkg::REGION_DTCM);
    logic [31:0] off;
    logic [7:0] be;
    logic [31:0] old;
    logic [31:0] src;
    logic [31:0] waddr;
    int unsigned flt;
    bit wr = (req.op == idscp_pkg::TCM_OP_WRITE);
    bit is_atomic = (req.op == idscp_pkg::TCM_OP_AMO) || (req.op == idscp_pkg::TCM_OP_LR) ||
        (req.op == idscp_pkg::TCM_OP_SC);
    int unsigned h = req.hart;
    rsp = '0;
    rsp.tag = req.tag;
    num_grants++;
    if (req.master != idscp_pkg::TCM_MST_CMP) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("master %0d is not TCM_MST_CMP", req.master
                                        ));
    end
    if (h < 1 || h > sys.cfg.num_cmp_harts) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("hart id %0d out of range", h));
    end
    off = req.addr - (itcm ? idscp_pkg::ItcmBase : idscp_pkg::DtcmBase);
    if (!(itcm && off < sys.cfg.itcm_bytes) && !(dtcm && off < sys.cfg.dtcm_bytes)) begin
      rsp.error   = 1'b1;
      rsp.sc_fail = (req.op == idscp_pkg::TCM_OP_SC);
      return rsp;
    end
    if (port == 0 && (dtcm || req.op != idscp_pkg::TCM_OP_READ)) begin
      rsp.error = 1'b1;
      return rsp;
    end
    if (itcm && req.op != idscp_pkg::TCM_OP_READ) begin
      rsp.error   = 1'b1;
      rsp.sc_fail = (req.op == idscp_pkg::TCM_OP_SC);
      return rsp;
    end
    if (is_atomic && req.addr[1:0] != 2'b00) begin
      rsp.error   = 1'b1;
      rsp.sc_fail = (req.op == idscp_pkg::TCM_OP_SC);
      return rsp;
    end
    waddr = {req.addr[31:2], 2'b00};
    if (dtcm && (wr || req.op == idscp_pkg::TCM_OP_AMO || req.op == idscp_pkg::TCM_OP_SC) &&
        in_window(
            req.addr
        )) begin
      rsp.error   = 1'b1;
      rsp.sc_fail = (req.op == idscp_pkg::TCM_OP_SC);
      return rsp;
    end
    be = req.be;
    if (dtcm) be = req.addr[2] ? (be & 8'hF0) : (be & 8'h0F);
    flt = sys.fault_of(itcm ? {req.addr[31:3], 3'b000} : waddr, itcm ? 8 : 4, !wr);
    case (req.op)
      idscp_pkg::TCM_OP_READ, idscp_pkg::TCM_OP_LR: begin
        if (flt == 1) begin
          rsp.error = 1'b1;
          return rsp;
        end
        rsp.rdata = sys.img.read_dword(req.addr);
        if (dtcm) begin
          rsp.rdata = req.addr[2] ? {rsp.rdata[63:32], rsp.rdata[63:32]} :
              {rsp.rdata[31:0], rsp.rdata[31:0]};
        end
        rsp.poison = (flt == 2);
        if (req.op == idscp_pkg::TCM_OP_LR) begin
          sys.resv_valid[h] = 1'b1;
          sys.resv_addr[h]  = waddr;
        end
      end
      idscp_pkg::TCM_OP_WRITE: begin
        if (flt != 0) begin
          rsp.error = 1'b1;
          return rsp;
        end
        if (be != 0) begin
          sys.write_dword(req.addr, req.wdata, be);
          sys.clear_resv_on_write(req.addr);
        end
      end
      idscp_pkg::TCM_OP_AMO: begin
        num_amo++;
        old = sys.img.read(waddr, 4);
        src = req.addr[2] ? req.wdata[63:32] : req.wdata[31:0];
        rsp.rdata = {old, old};
        if (flt != 0) begin
          rsp.error  = 1'b1;
          rsp.poison = (flt == 2);
          return rsp;
        end
        sys.write_dword(waddr, {2{amo_apply(req.amo, old, src)}}, req.addr[2] ? 8'hF0 : 8'h0F);
        sys.clear_resv_on_write(waddr);
      end
      idscp_pkg::TCM_OP_SC: begin
        num_amo++;
        src = req.addr[2] ? req.wdata[63:32] : req.wdata[31:0];
        if (sys.resv_valid.exists(
                h
            ) && sys.resv_valid[h] && sys.resv_addr[h] == waddr && flt == 0) begin
          sys.write_dword(waddr, {src, src}, req.addr[2] ? 8'hF0 : 8'h0F);
          sys.clear_resv_on_write(waddr);
        end else begin
          rsp.sc_fail = 1'b1;
          rsp.error   = (flt != 0);
        end
        sys.clear_resv(h);
      end
      default: begin
        rsp.error = 1'b1;
      end
    endcase
    return rsp;
  endfunction

  // Falling edge: drive the response of the grant two cycles ago and a new random ready.
  function void drive();
    vif.tcm_rsp_valid[port] = pipe_valid[1];
    vif.tcm_rsp[port] = pipe_valid[1] ? pipe_rsp[1] : '0;
    pipe_valid[1] = pipe_valid[0];
    pipe_rsp[1] = pipe_rsp[0];
    pipe_valid[0] = 1'b0;
    vif.tcm_req_ready[port] = ($urandom_range(99) < knobs.tcm_ready_pct);
  endfunction

  // One step later: the handshake of this cycle.
  function void sample ();
    bit valid = (vif.tcm_req_valid[port] === 1'b1);
    if (prev_wait && (!valid || vif.tcm_req[port] !== prev_req)) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf(
          "request withdrawn or changed before its grant (addr 0x%08h)", prev_req.addr));
    end
    if (vif.tcm_req_valid[port] !== 1'b0 && vif.tcm_req_valid[port] !== 1'b1) begin
      idscp_dv_pkg::idscp_report::error(name, "request valid is unknown");
    end
    prev_wait = valid && !vif.tcm_req_ready[port];
    prev_req  = vif.tcm_req[port];
    if (valid && vif.tcm_req_ready[port]) begin
      pipe_rsp[0]   = serve(vif.tcm_req[port]);
      pipe_valid[0] = 1'b1;
    end
    busy = pipe_valid[0] || pipe_valid[1];
  endfunction

endclass
