// idscp_cc_pmp: physical memory protection check of one access (4 regions, 4-byte granules).
// Function: matches a 32-bit address against pmpaddr0..3 under the modes OFF/TOR/NA4/NAPOT of
// pmpcfg0. The lowest-numbered matching entry decides. Its R/W/X permission applies when the
// effective privilege is U or the entry is locked; otherwise (M mode, unlocked) the access is
// allowed. With no match, U mode is denied and M mode allowed. The access never crosses a
// 4-byte granule (misaligned accesses trap before the check), so one address is checked.
// Timing: four 32-bit less-than compares and four masked equality compares in parallel, then
// a four-entry priority select; no adder.
// Latency: combinational, no handshake.
`include "idscp_assert.svh"

module idscp_cc_pmp #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset of the assertions only (the logic is combinational)
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // PMP state
    input  logic             [Cfg.pmp_regions-1:0][ 7:0] cfg_i,
    input  logic             [Cfg.pmp_regions-1:0][31:0] addr_i,
    // Access
    input  idscp_pkg::addr_t                             access_addr_i,
    input  logic                                         priv_m_i,       // effective privilege is M
    input  logic                                         read_i,
    input  logic                                         write_i,
    input  logic                                         exec_i,
    // Result
    output logic                                         deny_o
);

  import idscp_riscv_pkg::*;

  localparam int unsigned NumRegions = Cfg.pmp_regions;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_pmp: illegal Cfg")

  logic [          31:0]       word_addr;  // access address in pmpaddr units (addr[33:2])
  logic [NumRegions-1:0]       below_top;  // word_addr < pmpaddr[i]
  logic [NumRegions-1:0]       match;
  logic [NumRegions-1:0][31:0] napot_ignore;  // address bits ignored by a NAPOT region

  assign word_addr = {2'b00, access_addr_i[31:2]};

  // Bits below and including the lowest zero of pmpaddr are ignored by a NAPOT compare. The mask
  // depends on the CSR value only and settles off the address path.
  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      napot_ignore[i][0] = 1'b1;
      for (int unsigned b = 1; b < 32; b++) begin
        napot_ignore[i][b] = napot_ignore[i][b-1] & addr_i[i][b-1];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      below_top[i] = (word_addr < addr_i[i]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      unique case (pmp_mode_e'(cfg_i[i][PMPCFG_A_HI:PMPCFG_A_LO]))
        PMP_TOR:   match[i] = below_top[i] && ((i == 0) || !below_top[(i==0)?0 : i-1]);
        PMP_NA4:   match[i] = (word_addr == addr_i[i]);
        PMP_NAPOT: match[i] = (((word_addr ^ addr_i[i]) & ~napot_ignore[i]) == '0);
        default:   match[i] = 1'b0;
      endcase
    end
  end

  // The byte offset inside a granule does not take part in the check.
  logic unused_pmp;
  assign unused_pmp = ^access_addr_i[1:0];

  // Lowest-numbered match decides.
  always_comb begin
    deny_o = !priv_m_i;
    for (int i = NumRegions - 1; i >= 0; i--) begin
      if (match[i]) begin
        if (!priv_m_i || cfg_i[i][PMPCFG_L]) begin
          deny_o = (read_i && !cfg_i[i][PMPCFG_R]) || (write_i && !cfg_i[i][PMPCFG_W]) ||
                   (exec_i && !cfg_i[i][PMPCFG_X]);
        end else begin
          deny_o = 1'b0;
        end
      end
    end
  end

  // Machine mode without a matching entry is always allowed.
  `IDSCP_ASSERT(MachineDefaultAllow, !priv_m_i || (match != '0) || !deny_o, clk_i, rst_ni)
  // User mode without a matching entry is always denied.
  `IDSCP_ASSERT(UserDefaultDeny, priv_m_i || (match != '0) || deny_o, clk_i, rst_ni)

endmodule
