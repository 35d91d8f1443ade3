// idscp_axis_pkg: types and burst address arithmetic of the AXI subordinate.
// A burst decodes once, from its start address, to one target: the TCM port, the register bus,
// the subordinate's own register block, or a decode error. next_beat_addr() gives the address of
// the following beat for FIXED, INCR and WRAP bursts (AXI4 rules; a burst stays in its 4 KB page,
// so only the low 12 bits take part in the addition).
package idscp_axis_pkg;

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  localparam int unsigned PageBits = 12;

  typedef enum logic [1:0] {
    AXIS_TGT_TCM    = 2'd0,
    AXIS_TGT_RB     = 2'd1,
    AXIS_TGT_OWN    = 2'd2,  // own register block (boot control)
    AXIS_TGT_DECERR = 2'd3   // no target: decode error, no access
  } axis_tgt_e;

  function automatic axis_tgt_e decode_target(addr_t addr);
    axis_tgt_e tgt;
    case (decode_region(
        addr
    ))
      REGION_ITCM, REGION_DTCM:      tgt = AXIS_TGT_TCM;
      REGION_SHARED, REGION_PRIVATE: tgt = AXIS_TGT_RB;
      REGION_AXIS:                   tgt = AXIS_TGT_OWN;
      default:                       tgt = AXIS_TGT_DECERR;
    endcase
    return tgt;
  endfunction

  // Address of the next beat. size is 0..2; len is the AXI length (beats - 1), used by WRAP.
  function automatic addr_t next_beat_addr(addr_t addr, logic [1:0] size, axi_burst_e burst,
                                           logic [3:0] len);
    logic [PageBits-1:0] step;
    logic [PageBits-1:0] size_mask;
    logic [PageBits-1:0] wrap_mask;
    logic [PageBits-1:0] aligned;
    logic [PageBits-1:0] sum;
    addr_t next;
    step = PageBits'(1) << size;
    size_mask = step - 1'b1;
    // Wrap lengths are 2, 4, 8 or 16 beats, so (len << size) | (step - 1) is the wrap window mask.
    wrap_mask = (PageBits'(len) << size) | size_mask;
    aligned = addr[PageBits-1:0] & ~size_mask;
    sum = aligned + step;
    next = addr;
    case (burst)
      AXI_BURST_INCR: next[PageBits-1:0] = sum;
      AXI_BURST_WRAP: next[PageBits-1:0] = (addr[PageBits-1:0] & ~wrap_mask) | (sum & wrap_mask);
      default:        next = addr;
    endcase
    return next;
  endfunction

  // Error events of the subordinate (ERR_SRC_AXIS): cause in syndrome[2:0], write in [3], the
  // AXI ID in [7:4], and [8] set when an earlier event of the same channel was dropped.
  typedef enum logic [2:0] {
    AXIS_ERR_NONE    = 3'd0,
    AXIS_ERR_TCM     = 3'd1,  // TCM access error: firewall or outside the TCM
    AXIS_ERR_POISON  = 3'd2,  // TCM uncorrectable data (poison)
    AXIS_ERR_RB      = 3'd3,  // register-bus error: denied access or unassigned register
    AXIS_ERR_OWN_OFF = 3'd4   // unassigned offset of the subordinate's own block
  } axis_err_cause_e;

  localparam int unsigned AxisSynCauseLo = 0;
  localparam int unsigned AxisSynWrite = 3;
  localparam int unsigned AxisSynIdLo = 4;
  localparam int unsigned AxisSynLost = 8;

  // Event of one SLVERR beat; poison is deferred (the data is marked bad and the requester got
  // SLVERR), every other cause is uncorrected and contained (no access was performed).
  function automatic err_event_t axis_err_event(axis_err_cause_e cause, logic write,
                                                logic [AxiSIdW-1:0] id, addr_t addr);
    err_event_t ev;
    ev = '0;
    ev.valid = 1'b1;
    ev.src = ERR_SRC_AXIS;
    ev.sev = (cause == AXIS_ERR_POISON) ? SEV_DEFERRED : SEV_UNCORRECTED;
    ev.hart = CtrlHartId;
    ev.addr = addr;
    ev.syndrome[AxisSynCauseLo+:3] = cause;
    ev.syndrome[AxisSynWrite] = write;
    ev.syndrome[AxisSynIdLo+:AxiSIdW] = id;
    ev.syndrome[AxisSynLost] = 1'b0;  // set by the event queue of idscp_axis_top
    return ev;
  endfunction

  // Cause of a TCM response answered with SLVERR: an access error wins over poison.
  function automatic axis_err_cause_e tcm_err_cause(logic access_error);
    return access_error ? AXIS_ERR_TCM : AXIS_ERR_POISON;
  endfunction

  // Worse of two AXI responses: DECERR > SLVERR > OKAY (the encodings are ordered so).
  function automatic axi_resp_e worse_resp(axi_resp_e a, axi_resp_e b);
    return (a > b) ? a : b;
  endfunction

endpackage
