// idscp_wdt_pkg: constants and crossing payloads of the watchdog.
// Register index of the WDT block (block offset bits [4:2]), register fields, reset values and
// the register-access word that crosses from clk_core to clk_aon.
package idscp_wdt_pkg;

  import idscp_pkg::*;

  // Register index = block offset [4:2] (offsets in idscp_regmap_pkg).
  localparam int unsigned RegIdxW = 3;
  localparam int unsigned RegIdxLsb = 2;
  localparam int unsigned RegAreaLsb = RegIdxLsb + RegIdxW;  // offsets 0x000..0x01C

  typedef enum logic [RegIdxW-1:0] {
    WDT_REG_CTRL        = 3'd0,
    WDT_REG_KICK        = 3'd1,
    WDT_REG_STAGE1      = 3'd2,
    WDT_REG_STAGE2      = 3'd3,
    WDT_REG_MONITOR     = 3'd4,
    WDT_REG_FLAGS       = 3'd5,
    WDT_REG_STATUS      = 3'd6,
    WDT_REG_RESET_CAUSE = 3'd7
  } wdt_reg_e;

  localparam int unsigned NumWdtRegs = 8;

  // CTRL fields.
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlLockBit = 1;
  // STATUS: bit h stage-1 timeout of hart h, this bit stage 2.
  localparam int unsigned StatusStage2Bit = 31;
  // RESET_CAUSE: bit h missed heartbeat of hart h at a stage-2 expiry, the count of watchdog
  // resets (saturating), this bit stage-2 expiry.
  localparam int unsigned CauseStage2Bit = 31;
  localparam int unsigned CauseCountLsb = 16;
  localparam int unsigned CauseCountW = 8;
  // Limit reset values in clk_aon cycles.
  localparam word_t Stage1Reset = 32'h0000_FFFF;
  localparam word_t Stage2Reset = 32'h000F_FFFF;

  // Register access carried from clk_core to clk_aon (held stable by the handshake cell).
  typedef struct packed {
    logic       write;
    wdt_reg_e   idx;
    logic [3:0] strb;
    word_t      wdata;
  } wdt_acc_t;

  // Expiry event vector: bit 0 stage 2, bit h stage-1 timeout of hart h.
  localparam int unsigned EvtStage2Bit = 0;

endpackage
