// idscp_secded_pkg: parity-check matrix of the (39,32) Hsiao SECDED code of the common cells.
// Codeword layout: bits [31:0] data, bits [38:32] check bits 0..6. Data column j of the
// parity-check matrix is HCol[j]; check bit r is the even parity of the data bits whose column
// has bit r set (row mask HRow<r>). The check-bit columns are the unit vectors.
// All 32 data columns have weight 3 (distinct, odd), chosen from the 35 weight-3 columns so that
// the rows carry 13 or 14 ones each (balanced XOR trees of at most 14 inputs).
package idscp_secded_pkg;

  localparam int unsigned DataWidth = 32;
  localparam int unsigned CheckWidth = 7;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  typedef logic [CheckWidth-1:0] syndrome_t;

  // Data columns, index 0 (data bit 0) first.
  localparam syndrome_t HCol[DataWidth] = '{
      7'b0001011,
      7'b0010011,
      7'b0100011,
      7'b0001101,
      7'b0010101,
      7'b0100101,
      7'b1000101,
      7'b0011001,
      7'b0101001,
      7'b1001001,
      7'b0110001,
      7'b1010001,
      7'b1100001,
      7'b0001110,
      7'b0010110,
      7'b0100110,
      7'b1000110,
      7'b0011010,
      7'b0101010,
      7'b1001010,
      7'b0110010,
      7'b1010010,
      7'b1100010,
      7'b0011100,
      7'b0101100,
      7'b1001100,
      7'b0110100,
      7'b1010100,
      7'b1100100,
      7'b1011000,
      7'b1101000,
      7'b1110000
  };

  // Rows of the data part of the matrix (check bit r covers data bit j when HRow<r>[j] is set).
  localparam logic [DataWidth-1:0] HRow0 = 32'h00001fff;  // weight 13
  localparam logic [DataWidth-1:0] HRow1 = 32'h007fe007;  // weight 13
  localparam logic [DataWidth-1:0] HRow2 = 32'h1f81e078;  // weight 14
  localparam logic [DataWidth-1:0] HRow3 = 32'h638e2389;  // weight 14
  localparam logic [DataWidth-1:0] HRow4 = 32'hacb24c92;  // weight 14
  localparam logic [DataWidth-1:0] HRow5 = 32'hd5549524;  // weight 14
  localparam logic [DataWidth-1:0] HRow6 = 32'hfa691a40;  // weight 14

  localparam logic [DataWidth-1:0] HRow[CheckWidth] = '{
      HRow0,
      HRow1,
      HRow2,
      HRow3,
      HRow4,
      HRow5,
      HRow6
  };

  // The row masks and the columns describe the same matrix; the encoder and decoder assert it.
  function automatic bit matrix_consistent();
    bit ok;
    ok = 1'b1;
    for (int unsigned j = 0; j < DataWidth; j++) begin
      for (int unsigned r = 0; r < CheckWidth; r++) begin
        ok &= (HCol[j][r] == HRow[r][j]);
      end
      ok &= ($countones(HCol[j]) == 3);
      for (int unsigned k = 0; k < j; k++) begin
        ok &= (HCol[j] != HCol[k]);
      end
    end
    return ok;
  endfunction

endpackage
