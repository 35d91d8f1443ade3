// idscp_ctq_pkg: types and register fields of the context transfer queue.
// Transfer state encoding, the CONFIG, CMD and STATUS fields of the CTQ register block, the
// CTQ_STATUS word of the hart fast page and the states of the responder's waiting-pop slots.
// Field positions are those of the register chapter.
package idscp_ctq_pkg;

  // Transfer state (STATUS busy, done and aborted are decodes of it).
  typedef enum logic [1:0] {
    CTQ_IDLE    = 2'd0,
    CTQ_ACTIVE  = 2'd1,
    CTQ_DONE    = 2'd2,
    CTQ_ABORTED = 2'd3
  } ctq_state_e;

  // Register fields are sized for the largest configuration (7 compute harts, 64 entries).
  localparam int unsigned MaskW = 8;  // destination hart mask, bit h = hart id h
  localparam int unsigned CountW = 16;  // word count of a transfer
  localparam int unsigned LevelW = 8;  // level and available-count fields

  // CONFIG register.
  typedef struct packed {
    logic              bcast;  // [31] broadcast
    logic [6:0]        rsvd;   // [30:24] read as 0
    logic [CountW-1:0] count;  // [23:8] word count
    logic [MaskW-1:0]  mask;   // [7:0] destination hart mask
  } ctq_config_t;

  // CMD register bits.
  localparam int unsigned CmdAbortBit = 0;
  localparam int unsigned CmdAckBit = 1;
  localparam int unsigned CmdClrOverflowBit = 2;

  // STATUS register.
  typedef struct packed {
    logic [CountW-1:0] push_left;  // [31:16] words still to be pushed
    logic [3:0]        rsvd;       // [15:12] read as 0
    logic              overflow;   // [11] sticky: a push found no room and was refused
    logic              aborted;    // [10]
    logic              done;       // [9]
    logic              busy;       // [8]
    logic [LevelW-1:0] level;      // [7:0] occupied entries
  } ctq_status_t;

  // CTQ_STATUS word of the fast page.
  typedef struct packed {
    logic [21:0]       rsvd;     // [31:10] read as 0
    logic              aborted;  // [9] transfer aborted
    logic              dest;     // [8] the hart is a destination
    logic [LevelW-1:0] avail;    // [7:0] words available to the hart
  } ctq_fp_status_t;

  // Request kinds of the fast-page responder.
  typedef enum logic [1:0] {
    FP_KIND_POP    = 2'd0,  // CTQ_POP read
    FP_KIND_STATUS = 2'd1,  // CTQ_STATUS read
    FP_KIND_HB     = 2'd2,  // HEARTBEAT write
    FP_KIND_BAD    = 2'd3   // any other offset, direction, master or hart
  } ctq_fp_kind_e;

  // Waiting-pop slot of one compute hart in the fast-page responder.
  typedef enum logic [1:0] {
    FP_SLOT_EMPTY = 2'd0,  // no pop of the hart waits: its requests are accepted
    FP_SLOT_WAIT  = 2'd1,  // a CTQ_POP waits for a word
    FP_SLOT_ERROR = 2'd2   // the waiting pop ends with an error; response pending
  } ctq_fp_slot_e;

endpackage
