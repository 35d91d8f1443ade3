// idscp_dc_rd_sel: read row and read enable of one data RAM of the D-cache arrays.
// Function: selects the read row of the pipeline request or of the internal array user (replay or
// store update lookup) by the pipeline request's acceptance (sel_pipe_i, late in the cycle), and
// enables the read when the lookup is valid and its primary bank is this RAM's bank.
// Timing: the array instantiates one select per data RAM and synthesis keeps each instance as its
// own hierarchy, so that the select cell of a row bit drives only its RAM's macro tiles (at most
// eight address or enable pins). Shared, one cell would drive the address pins of every tile of
// the arrays from the late acceptance, which is slow before placement adds buffers.
// Latency: combinational (the RAM samples row_o and en_o at the end of stage X).
// Handshakes: none.
`include "idscp_assert.svh"

module idscp_dc_rd_sel #(
    parameter int unsigned RowW = 7
) (
    // Clock and reset (assertions only)
    input  logic            clk_i,
    input  logic            rst_ni,
    // Lookup: valid, and the pipeline request accepted (else the internal user)
    input  logic            rd_valid_i,
    input  logic            sel_pipe_i,
    // Pipeline request: its row and whether this RAM's bank is its primary bank
    input  logic [RowW-1:0] pipe_row_i,
    input  logic            pipe_prim_i,
    // Internal user: its row and whether this RAM's bank is its primary bank
    input  logic [RowW-1:0] int_row_i,
    input  logic            int_prim_i,
    // To the RAM's read port
    output logic [RowW-1:0] row_o,
    output logic            en_o
);

  `IDSCP_STATIC_ASSERT(g_row_check, RowW >= 1, "idscp_dc_rd_sel: RowW must be at least 1")

  assign row_o = sel_pipe_i ? pipe_row_i : int_row_i;
  assign en_o  = rd_valid_i && (sel_pipe_i ? pipe_prim_i : int_prim_i);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // An accepted pipeline request is a lookup.
  `IDSCP_ASSERT(a_pipe_is_read, sel_pipe_i |-> rd_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_en_known, en_o, clk_i, rst_ni)

endmodule
