// idscp_intc_pkg: constants of the interrupt controller and timer.
// Field widths, the search geometry and the register-field positions of the INTC and TIMER
// blocks (block offsets are in idscp_regmap_pkg).
package idscp_intc_pkg;

  // Priority of a source (0 = off) and threshold of a target.
  localparam int unsigned PrioW = 3;
  // Source number in claim and complete (64 sources at most).
  localparam int unsigned SrcIdW = 6;
  // Sources compared by one first-stage comparator tree.
  localparam int unsigned GroupSize = 8;
  // Interrupt targets: hart 0 and the compute harts (hart id width).
  localparam int unsigned TgtW = 3;
  localparam int unsigned MaxTgts = 8;
  localparam int unsigned WordBits = 32;
  // Claim response: valid bit.
  localparam int unsigned ClaimValidBit = 31;
  // Register bits per hart in BUSERR (bit h = hart h).
  localparam int unsigned HartBits = 8;

  // Target block layout: 0x200 + 0x20 * t, register in offset bits [4:0].
  localparam int unsigned TgtRegBits = 5;
  localparam logic [3:0] TgtAreaPage = 4'h2;  // offsets 0x200..0x2FF

  // Timer compare slots: 0x100 + 8 * h (64 bytes), MSIP slots: 0x200 + 4 * h (32 bytes).
  localparam int unsigned CmpSlotBits = 6;
  localparam int unsigned MsipSlotBits = 5;
  localparam int unsigned TimerHalfW = 32;

endpackage
