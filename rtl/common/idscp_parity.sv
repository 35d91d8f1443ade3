// idscp_parity: even parity generator.
// Function: parity_o is the XOR of all bits of data_i, so {data_i, parity_o} has an even number
// of ones. A checker compares a stored parity bit with parity_o of the stored data.
// Latency: purely combinational.
`include "idscp_assert.svh"

module idscp_parity #(
    parameter int unsigned Width = 1
) (
    // Data and its parity bit
    input  logic [Width-1:0] data_i,
    output logic             parity_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_parity: Width must be at least 1")

  assign parity_o = ^data_i;

  // The parity bit makes the number of ones even (checked by counting, not by XOR).
  `IDSCP_ASSERT_FINAL(EvenOnes, $isunknown(data_i) || (($countones({data_i, parity_o}) & 1) == 0),
                      "data and parity bit have an odd number of ones")

endmodule
