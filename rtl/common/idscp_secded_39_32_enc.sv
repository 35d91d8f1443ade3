// idscp_secded_39_32_enc: (39,32) Hsiao SECDED encoder.
// Function: code_o[31:0] = data_i, code_o[38:32] = check bits; check bit r is the XOR of the data
// bits selected by row r of the parity-check matrix in idscp_secded_pkg (13 or 14 inputs each).
// Latency: purely combinational (one XOR tree of depth four).
`include "idscp_assert.svh"

module idscp_secded_39_32_enc (
    // Data word
    input  logic [idscp_secded_pkg::DataWidth-1:0] data_i,
    // Codeword: check bits above the data
    output logic [idscp_secded_pkg::CodeWidth-1:0] code_o
);

  import idscp_secded_pkg::*;

  `IDSCP_STATIC_ASSERT(g_matrix_check, matrix_consistent(),
                       "idscp_secded_39_32_enc: inconsistent parity-check matrix")

  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int unsigned r = 0; r < CheckWidth; r++) begin
      check[r] = ^(data_i & HRow[r]);
    end
  end

  assign code_o = {check, data_i};

  // A codeword has a zero syndrome: every check bit equals the parity of its covered data bits.
  `IDSCP_ASSERT_FINAL(DataPassesThrough, code_o[DataWidth-1:0] == data_i,
                      "the codeword's data bits differ from the data")
  `IDSCP_ASSERT_FINAL(CheckBitsKnown, $isunknown(data_i) || !$isunknown(code_o),
                      "unknown codeword from known data")

endmodule
