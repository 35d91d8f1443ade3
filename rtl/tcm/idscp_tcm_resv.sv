// idscp_tcm_resv: LR/SC reservations, one per compute hart (hart h at index h-1).
// A reservation is a valid bit and a DTCM word offset (4-byte granule). It is set by an LR of the
// hart at its grant, cleared at the grant of any request that writes the reserved word (any port,
// either bank), by any SC of the hart, and by resv_clear_i (restart or trap), which wins over an
// LR granted in the same cycle. Updates come from the grant cycle of each DTCM bank, so an SC
// granted in cycle g sees every grant up to g-1. Latency: state visible the cycle after a grant.
`include "idscp_assert.svh"

module idscp_tcm_resv #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumHarts = Cfg.num_cmp_harts,
    localparam int unsigned ResvW = $clog2(Cfg.dtcm_bytes) - 2
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Grants of the two DTCM banks (grant cycle)
    input  logic                     [         1:0]            gnt_valid_i,
    input  idscp_tcm_pkg::tcm_dreq_t [         1:0]            gnt_req_i,
    // Clear from the run controller and the trap logic, bit h-1 for hart h
    input  logic                     [NumHarts-1:0]            resv_clear_i,
    // Reservation state
    output logic                     [NumHarts-1:0]            valid_o,
    output logic                     [NumHarts-1:0][ResvW-1:0] addr_o
);

  import idscp_pkg::*;
  import idscp_tcm_pkg::*;

  localparam int unsigned BankIdxW = ResvW - 1;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  logic [NumHarts-1:0] valid_q;
  logic [NumHarts-1:0] valid_d;
  logic [NumHarts-1:0][ResvW-1:0] addr_q;
  logic [1:0][ResvW-1:0] gnt_word;
  logic [NumHarts-1:0] set;
  logic [NumHarts-1:0][ResvW-1:0] set_addr;
  logic [NumHarts-1:0] clr;

  // Word offset inside the DTCM of each bank's granted request.
  for (genvar b = 0; b < 2; b++) begin : gen_bank_word
    assign gnt_word[b] = {b[0], gnt_req_i[b].idx[BankIdxW-1:0]};
  end

  always_comb begin
    set = '0;
    set_addr = addr_q;
    clr = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (gnt_valid_i[b]) begin
          if (gnt_req_i[b].resv_clr && (addr_q[h] == gnt_word[b])) begin
            clr[h] = 1'b1;
          end
          if (gnt_req_i[b].hart == hart_id_t'(h + 1)) begin
            if (gnt_req_i[b].sc) begin
              clr[h] = 1'b1;
            end
            if (gnt_req_i[b].lr) begin
              set[h] = 1'b1;
              set_addr[h] = gnt_word[b];
            end
          end
        end
      end
    end
  end

  // Priority: explicit clear, then a new reservation, then a clear by a write or SC.
  always_comb begin
    valid_d = valid_q;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (resv_clear_i[h]) begin
        valid_d[h] = 1'b0;
      end else if (set[h]) begin
        valid_d[h] = 1'b1;
      end else if (clr[h]) begin
        valid_d[h] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (set[h]) begin
        addr_q[h] <= set_addr[h];
      end
    end
  end

  assign valid_o = valid_q;
  assign addr_o  = addr_q;

  // Only the compute data port issues LR: at most one new reservation per cycle.
  `IDSCP_ASSERT_ONEHOT0(a_one_set, set, clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_lr, !(gnt_valid_i[0] && gnt_req_i[0].lr && gnt_valid_i[1] && gnt_req_i[1].lr),
                clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_valid_known, valid_q, clk_i, rst_ni)

endmodule
