// idscp_tcm_pkg: unit-private types of the TCM subsystem.
// Requester indices of the per-RAM arbiters, the decoded request that a port hands to a RAM
// controller (target RAM, lane enables and operation flags, computed in parallel with the
// arbitration), the response a RAM controller returns in the cycle after the grant, the read
// result that the scrubber uses, and the fields of the scrubber settings register.
package idscp_tcm_pkg;

  import idscp_pkg::*;

  // Arbiter requesters, index 0 has the highest fixed priority.
  localparam int unsigned ReqCcd = 0;
  localparam int unsigned ReqCci = 1;
  localparam int unsigned ReqExt = 2;
  localparam int unsigned ReqCmpd = 3;
  localparam int unsigned ReqCmpi = 4;
  localparam int unsigned ReqScrub = 5;
  localparam int unsigned NumReq = 6;

  // Requesters with an anti-starvation wait counter.
  localparam logic [NumReq-1:0] StarveMask = 6'b01_1100;

  // Requesters that write a RAM: ccd, ext and the scrubber's write-back on every RAM, cmpd on
  // the DTCM banks only (its ITCM stores are error answers); the fetch ports only read. Each
  // writer's word is encoded before the grant select.
  localparam logic [NumReq-1:0] ItcmWriters = 6'b10_0101;
  localparam logic [NumReq-1:0] DtcmWriters = 6'b10_1101;

  // Anti-starvation limit register.
  localparam int unsigned StarveW = 8;
  localparam logic [StarveW-1:0] StarveMin = 8'd8;
  localparam logic [StarveW-1:0] StarveReset = 8'd16;

  // Lanes of a RAM row: two for the ITCM (64-bit rows), one for a DTCM bank.
  localparam int unsigned MaxLanes = 2;
  localparam int unsigned LaneW = 32;
  localparam int unsigned LaneBytes = 4;
  localparam int unsigned CodeW = 39;
  localparam int unsigned SyndW = 7;

  // Row or word index inside one RAM, wide enough for a full 1 MB TCM window.
  localparam int unsigned IdxW = TcmWindowBits - 2;

  typedef enum logic [1:0] {
    TGT_ITCM  = 2'd0,
    TGT_DTCM0 = 2'd1,
    TGT_DTCM1 = 2'd2,
    TGT_ERR   = 2'd3   // answered with an error, no RAM access
  } tcm_tgt_e;

  localparam int unsigned NumRams = 3;

  // Request as seen by a RAM controller. Lane flags already include the firewall decision: a
  // blocked write has no write flag set and fw set.
  typedef struct packed {
    logic [IdxW-1:0]                    idx;       // row (ITCM) or word (DTCM bank) index
    logic [MaxLanes-1:0]                lane_rd;   // lane read in the grant cycle
    logic [MaxLanes-1:0]                lane_wr;   // lane written in the grant cycle (all bytes)
    logic [MaxLanes-1:0]                lane_rmw;  // lane read-modify-write (some bytes)
    logic [MaxLanes-1:0]                lane_en;   // lane has an enabled byte (poison select)
    logic [MaxLanes-1:0][LaneBytes-1:0] be;        // byte enables per lane
    logic [MaxLanes-1:0][LaneW-1:0]     wdata;     // write data or AMO operand per lane
    logic                               amo;       // AMO: read, compute, write
    amo_op_e                            amo_op;
    logic                               lr;        // load-reserved: sets the reservation
    logic                               sc;        // store-conditional attempt
    logic                               sc_ok;     // SC writes (reservation held, not blocked)
    logic                               resv_clr;  // the grant writes the word
    logic                               fw;        // blocked by the firewall
    hart_id_t                           hart;
  } tcm_dreq_t;

  // Response of a RAM controller in the cycle after the grant (combinational, after the SECDED
  // decoders); the port registers it. raw and syn are the RAM output and the syndrome check only
  // (no correction), passed on unregistered to the control core's ports.
  typedef struct packed {
    logic [MaxLanes-1:0][LaneW-1:0] rdata;    // corrected lanes
    logic                           poison;
    logic                           error;
    logic                           sc_fail;
    logic [MaxLanes-1:0][LaneW-1:0] raw;      // lanes as read, before correction
    logic                           syn;      // a lane the request enables has a non-zero syndrome
  } tcm_ram_rsp_t;

  // Result of the read granted in the previous cycle, for the scrubber (cycle g+1).
  typedef struct packed {
    logic                           scrub;  // the read was the scrubber's
    logic [MaxLanes-1:0]            fix;    // correctable lanes the request does not rewrite
    logic [IdxW-1:0]                idx;    // row or word index of the read
    logic [MaxLanes-1:0][LaneW-1:0] data;   // corrected lanes
  } tcm_rd_res_t;

  // TCMCFG_SCRUB fields.
  localparam int unsigned ScrubEnableBit = 0;
  localparam int unsigned ScrubIntervalLo = 16;
  localparam int unsigned ScrubIntervalW = 16;
  localparam int unsigned ScrubCountW = 32;

  // TCMCFG_REMAP fields (Cfg.mbist): enable and the remapped row of a RAM.
  localparam int unsigned RemapEnableBit = 0;
  localparam int unsigned RemapRowLo = 16;
  localparam int unsigned RemapRowW = 16;

  typedef struct packed {
    logic                 en;
    logic [RemapRowW-1:0] row;
  } tcm_remap_t;

  // Minimum number of cycles from the grant of one scrubber read to the next read request.
  localparam int unsigned ScrubMinSpacing = 2;

  // Scrubber walk: waiting for the interval, or requesting the read of the next word.
  typedef enum logic {
    SCRUB_WAIT = 1'b0,
    SCRUB_READ = 1'b1
  } scrub_state_e;

endpackage
