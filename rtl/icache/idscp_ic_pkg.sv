// idscp_ic_pkg: geometry and types private to the instruction cache.
// Address split of a 32-bit fetch address: [31:5+S] tag, [5+S-1:5] set, [4:3] doubleword in
// the line, [2:0] byte in the block, with S = log2(sets).
package idscp_ic_pkg;

  import idscp_pkg::*;

  localparam int unsigned LineOffW = $clog2(idscp_cfg_pkg::LineBytes);  // 5
  localparam int unsigned BlockOffW = $clog2(idscp_cfg_pkg::FetchBytes);  // 3
  localparam int unsigned DwPerLine = idscp_cfg_pkg::LineBytes / idscp_cfg_pkg::FetchBytes;
  localparam int unsigned DwIdxW = LineOffW - BlockOffW;  // 2
  localparam int unsigned BlockAddrW = AddrW - BlockOffW;  // 29
  localparam int unsigned NumSlots = 2;  // refill slots
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned DataParW = 2;  // one bit per 32 bits

  typedef logic [BlockAddrW-1:0] block_addr_t;
  typedef logic [HartIdW-1:0] hart_idx_t;  // hart id - 1

  // Sets of a cache of the given size and associativity (elaboration only).
  function automatic int unsigned ic_sets(int unsigned bytes, int unsigned ways);
    return bytes / (idscp_cfg_pkg::LineBytes * ways);
  endfunction

endpackage
