// idscp_secded_39_32_dec: (39,32) Hsiao SECDED decoder and corrector.
// Function: syndrome_o = recomputed check bits XOR received check bits.
//   zero                          no error;
//   equal to data column j        single error in data bit j, corrected in data_o;
//   a unit vector                 single error in a check bit, data_o is the received data;
//   any other value               uncorrectable (double error, or three or more), data_o is the
//                                 received data unchanged.
// single_err_o and double_err_o are never high together.
// Latency: purely combinational (syndrome XOR tree, column compare, correction XOR).
`include "idscp_assert.svh"

module idscp_secded_39_32_dec (
    // Received codeword
    input  logic [ idscp_secded_pkg::CodeWidth-1:0] code_i,
    // Corrected data, syndrome and error flags
    output logic [ idscp_secded_pkg::DataWidth-1:0] data_o,
    output logic [idscp_secded_pkg::CheckWidth-1:0] syndrome_o,
    output logic                                    single_err_o,
    output logic                                    double_err_o
);

  import idscp_secded_pkg::*;

  `IDSCP_STATIC_ASSERT(g_matrix_check, matrix_consistent(),
                       "idscp_secded_39_32_dec: inconsistent parity-check matrix")

  logic [ DataWidth-1:0] data_in;
  logic [CheckWidth-1:0] check_in;
  logic [ DataWidth-1:0] flip;
  logic                  check_bit_err;

  assign data_in  = code_i[DataWidth-1:0];
  assign check_in = code_i[CodeWidth-1:DataWidth];

  always_comb begin
    for (int unsigned r = 0; r < CheckWidth; r++) begin
      syndrome_o[r] = (^(data_in & HRow[r])) ^ check_in[r];
    end
  end

  // Column match: at most one data bit can match because the columns are distinct.
  always_comb begin
    for (int unsigned j = 0; j < DataWidth; j++) begin
      flip[j] = (syndrome_o == HCol[j]);
    end
  end

  // Exactly one syndrome bit set: a check-bit error.
  assign check_bit_err = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - 1'b1)) == '0);
  assign data_o        = data_in ^ flip;
  assign single_err_o  = (flip != '0) || check_bit_err;
  assign double_err_o  = (syndrome_o != '0) && !single_err_o;

  `IDSCP_ASSERT_FINAL(AtMostOneFlip, $onehot0(flip), "more than one data bit corrected")
  `IDSCP_ASSERT_FINAL(FlagsExclusive, !(single_err_o && double_err_o),
                      "single and double error flagged together")
  `IDSCP_ASSERT_FINAL(NoErrorNoFlag,
                      (syndrome_o != '0) || (!single_err_o && !double_err_o && data_o == data_in),
                      "zero syndrome with an error flag or changed data")

endmodule
