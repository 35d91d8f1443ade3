// idscp_fv_pd_equiv: equivalence of the fetch buffer's issue predecode with the compute
// pipeline's decode, for a SAT proof (run.sh in this folder; not a job of make formal).
// Free input: an instruction word as the fetch buffer presents it (a compressed one in bits
// [15:0] with bits [31:16] zero, a 32-bit one with bits [1:0] = 11). ok_o is high when the
// word is not such a one, or when cmp_predecode of idscp_cmp_pkg gives the use bits and classes,
// and each used register number, of idscp_cp_rvc_expand and idscp_cp_decode (the fields that
// the pipeline's assertion PdIsDecode compares on every head).
module idscp_fv_pd_equiv
  import idscp_cmp_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter bit ZbEn  = 1'b0,
    parameter bit HpmEn = 1'b0,
    parameter bit CboEn = 1'b0
) (
    input  logic [31:0] insn_i,
    input  logic        compressed_i,
    output logic        ok_o
);

  logic    [31:0] expanded;
  logic           rvc_illegal;
  dec_t           dec;
  cmp_pd_t        pd;
  logic           presented;

  idscp_cp_rvc_expand u_rvc (
      .insn_i      (insn_i),
      .compressed_i(compressed_i),
      .insn_o      (expanded),
      .illegal_o   (rvc_illegal)
  );

  idscp_cp_decode #(
      .ZbEn (ZbEn),
      .HpmEn(HpmEn),
      .CboEn(CboEn)
  ) u_dec (
      .insn_i       (expanded),
      .rvc_illegal_i(rvc_illegal),
      .dec_o        (dec)
  );

  assign pd = cmp_predecode(insn_i, compressed_i, ZbEn, HpmEn, CboEn);
  assign presented = compressed_i ? ((insn_i[31:16] == '0) && (insn_i[1:0] != 2'b11)) :
                                    (insn_i[1:0] == 2'b11);
  assign ok_o = !presented || ((pd.rs1_en == dec.rs1_en) && (pd.rs2_en == dec.rs2_en) &&
                               (!pd.rs1_en || (pd.rs1 == dec.rs1)) &&
                               (!pd.rs2_en || (pd.rs2 == dec.rs2)) &&
                               (pd.is_mem == dec.is_mem) && (pd.is_csr == dec.is_csr) &&
                               (pd.is_div == dec.is_div));

endmodule
