// idscp_fv.svh: property macros of the formal wrappers in dv/formal.
// One property text serves both flows. Under FORMAL (Yosys read_slang, SymbiYosys) a property is
// an immediate assertion or assumption on the current values, checked in every step outside
// reset. Otherwise (Verilator) it is the concurrent IDSCP_ASSERT / IDSCP_ASSUME of
// idscp_assert.svh, sampled on the rising edge outside reset. The wrapper provides clk_i and
// rst_ni. Properties over two cycles use flops of the wrapper that hold the previous values.
`ifndef IDSCP_FV_SVH
`define IDSCP_FV_SVH

`include "idscp_assert.svh"

`ifdef FORMAL

`define FV_ASSERT(name, prop) \
  always_comb begin \
    if (rst_ni) name : assert (prop); \
  end

`define FV_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) name : assume (prop); \
  end

// Every trace starts in reset (the flops of the wrapper and of the block start from their reset
// values; memories without reset start from any value).
`define FV_RESET_FIRST \
  logic fv_first_q = 1'b1; \
  always_ff @(posedge clk_i) fv_first_q <= 1'b0; \
  always_comb begin : g_fv_reset_first \
    if (fv_first_q) assume (!rst_ni); \
  end

`else

`define FV_ASSERT(name, prop) `IDSCP_ASSERT(name, prop, clk_i, rst_ni)

`define FV_ASSUME(name, prop) `IDSCP_ASSUME(name, prop, clk_i, rst_ni)

// The bench applies the reset.
`define FV_RESET_FIRST

`endif

`endif
