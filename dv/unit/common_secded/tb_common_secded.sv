// tb_common_secded: unit test of idscp_secded_39_32_enc, idscp_secded_39_32_dec and idscp_parity.
// Reference model: the parity-check matrix of the specification, rebuilt here from its rule (the
// weight-3 columns of 7 bits in lexicographic order of their bit positions, without {0,1,2},
// {3,4,5} and {0,1,6}; check bit r has the unit column r), and a bit-serial syndrome (XOR of the
// columns of the set codeword bits). For random and corner data words the encoder must produce a
// zero-syndrome codeword with the data in bits [31:0]; the decoder is given the clean codeword,
// every single-bit error (corrected, flagged single) and every double-bit error (flagged double,
// data unchanged). The parity cell is compared with a bit count.
`include "idscp_tb_cfg.svh"

module tb_common_secded;

  localparam int unsigned DataBits = 32;
  localparam int unsigned CheckBits = 7;
  localparam int unsigned CodeBits = DataBits + CheckBits;
  localparam int unsigned RandomWords = 24;
  localparam int unsigned ParityWidth = 37;

  typedef logic [CheckBits-1:0] col_t;

  col_t                          h_col        [CodeBits];
  logic        [   DataBits-1:0] enc_data;
  logic        [   CodeBits-1:0] enc_code;
  logic        [   CodeBits-1:0] dec_code;
  logic        [   DataBits-1:0] dec_data;
  logic        [  CheckBits-1:0] dec_syndrome;
  logic                          dec_single;
  logic                          dec_double;
  logic        [ParityWidth-1:0] par_data;
  logic                          par_bit;
  int unsigned                   checks;

  idscp_secded_39_32_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  idscp_secded_39_32_dec u_dec (
      .code_i      (dec_code),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  idscp_parity #(
      .Width(ParityWidth)
  ) u_parity (
      .data_i  (par_data),
      .parity_o(par_bit)
  );

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_common_secded: %s", msg);
  endfunction

  // Watchdog: the test applies about 20,000 words at 1 ns each.
  initial begin
    #1ms;
    fail("watchdog: time limit reached");
  end

  // Matrix of the specification, built from its rule.
  function automatic void build_matrix();
    int unsigned n;
    n = 0;
    for (int unsigned a = 0; a < CheckBits; a++) begin
      for (int unsigned b = a + 1; b < CheckBits; b++) begin
        for (int unsigned c = b + 1; c < CheckBits; c++) begin
          if (!((a == 0 && b == 1 && c == 2) || (a == 3 && b == 4 && c == 5) ||
                (a == 0 && b == 1 && c == 6))) begin
            h_col[n] = col_t'((1 << a) | (1 << b) | (1 << c));
            n++;
          end
        end
      end
    end
    if (n != DataBits) fail("reference matrix construction");
    for (int unsigned r = 0; r < CheckBits; r++) h_col[DataBits+r] = col_t'(1 << r);
  endfunction

  // Bit-serial syndrome of a codeword.
  function automatic col_t model_syndrome(input logic [CodeBits-1:0] code);
    col_t s;
    s = '0;
    for (int unsigned i = 0; i < CodeBits; i++) begin
      if (code[i]) s ^= h_col[i];
    end
    return s;
  endfunction

  // Bit-serial encoder: the check bits that make the syndrome zero.
  function automatic logic [CodeBits-1:0] model_encode(input logic [DataBits-1:0] data);
    col_t chk;
    chk = '0;
    for (int unsigned i = 0; i < DataBits; i++) begin
      if (data[i]) chk ^= h_col[i];
    end
    return {chk, data};
  endfunction

  task automatic check_decode(input logic [CodeBits-1:0] code, input logic [DataBits-1:0] data,
                              input int unsigned nerr, input string what);
    col_t exp_syn;
    dec_code = code;
    #1;
    exp_syn = model_syndrome(code);
    if (dec_syndrome !== exp_syn) begin
      fail($sformatf("%s: syndrome %b, expected %b", what, dec_syndrome, exp_syn));
    end
    case (nerr)
      0: begin
        if (dec_single || dec_double) fail($sformatf("%s: error flagged on a clean word", what));
        if (dec_data !== data) fail($sformatf("%s: data changed", what));
      end
      1: begin
        if (!dec_single || dec_double) fail($sformatf("%s: not flagged single", what));
        if (dec_data !== data) begin
          fail($sformatf("%s: corrected %h, expected %h", what, dec_data, data));
        end
      end
      default: begin
        if (dec_single || !dec_double) fail($sformatf("%s: not flagged double", what));
        if (dec_data !== code[DataBits-1:0]) fail($sformatf("%s: data modified", what));
      end
    endcase
    checks++;
  endtask

  task automatic test_word(input logic [DataBits-1:0] data);
    logic [CodeBits-1:0] code;
    enc_data = data;
    #1;
    code = model_encode(data);
    if (enc_code !== code) fail($sformatf("encode %h: %h, expected %h", data, enc_code, code));
    if (model_syndrome(enc_code) != '0) fail("encoder output has a nonzero syndrome");
    check_decode(code, data, 0, "clean");
    for (int unsigned i = 0; i < CodeBits; i++) begin
      check_decode(code ^ (CodeBits'(1) << i), data, 1, $sformatf("%h single bit %0d", data, i));
    end
    for (int unsigned i = 0; i < CodeBits; i++) begin
      for (int unsigned j = i + 1; j < CodeBits; j++) begin
        check_decode(code ^ (CodeBits'(1) << i) ^ (CodeBits'(1) << j), data, 2, $sformatf(
                     "%h double bits %0d,%0d", data, i, j));
      end
    end
  endtask

  task automatic test_parity();
    int unsigned ones;
    for (int unsigned t = 0; t < 1000; t++) begin
      par_data = {$urandom, $urandom};
      if (t < ParityWidth) par_data = ParityWidth'(1) << t;
      #1;
      ones = 0;
      for (int unsigned i = 0; i < ParityWidth; i++) ones += 32'(par_data[i]);
      if (par_bit !== ones[0]) fail($sformatf("parity of %h: %b", par_data, par_bit));
    end
  endtask

  initial begin
    checks   = 0;
    enc_data = '0;
    dec_code = '0;
    par_data = '0;
    build_matrix();
    test_word('0);
    test_word('1);
    test_word(32'h8000_0001);
    for (int unsigned w = 0; w < RandomWords; w++) test_word($urandom);
    test_parity();
    $display("secded: %0d decoder checks (all single and double errors of %0d words)", checks,
             RandomWords + 3);
    $display("TEST PASSED");
    $finish;
  end

endmodule
