// idscp_emu_pkg: private types of the error management unit.
// Record of one bank, record sequence number, bank control, per-bank register write commands and
// the register field positions of the EMU and error injection blocks (offsets and the sequence
// number field are in idscp_regmap_pkg).
package idscp_emu_pkg;

  import idscp_pkg::*;

  // Corrected-event counter and threshold width.
  localparam int unsigned CeCountW = 16;
  typedef logic [CeCountW-1:0] ce_count_t;
  localparam ce_count_t CeCountMax = '1;

  // Number of corrected events of one bank in one cycle: 0..NumErrPorts.
  localparam int unsigned CeIncW = $clog2(NumErrPorts + 1);
  typedef logic [CeIncW-1:0] ce_inc_t;

  localparam int unsigned SyndromeW = 16;

  // Record sequence number (B_STATUS[EMU_SEQ_LO +: EMU_SEQ_W]).
  localparam int unsigned SeqW = idscp_regmap_pkg::EMU_SEQ_W;
  typedef logic [SeqW-1:0] emu_seq_t;

  // Stale-clear counter (EMU_STALE_CLEARS[15:0]), saturating.
  localparam int unsigned StaleCountW = 16;
  typedef logic [StaleCountW-1:0] stale_count_t;
  localparam stale_count_t StaleCountMax = '1;

  // Record of one bank.
  typedef struct packed {
    logic valid;
    err_sev_e sev;
    err_src_e src;
    hart_id_t hart;
    addr_t addr;
    logic [SyndromeW-1:0] syndrome;
    logic overflow;
  } emu_rec_t;

  // B_CTRL of one bank.
  typedef struct packed {
    logic ue_out;  // drive err_uncorrected_o with uncorrected and fatal records
    logic th_ie;   // threshold interrupt enable
    logic rec_ie;  // record interrupt enable
  } emu_ctrl_t;

  localparam int unsigned CtrlW = $bits(emu_ctrl_t);
  localparam emu_ctrl_t CtrlReset = '{ue_out: 1'b0, th_ie: 1'b0, rec_ie: 1'b1};

  // Register write commands of one bank, decoded by idscp_emu_regs (control-core writes only).
  typedef struct packed {
    logic status;  // B_STATUS: W1C of valid and overflow
    logic count;   // B_CE_COUNT
    logic thresh;  // B_CE_THRESH
    logic ctrl;    // B_CTRL
  } emu_bank_wr_t;

  // State of one bank as the register block reads it.
  typedef struct packed {
    emu_rec_t  rec;
    emu_seq_t  seq;
    ce_count_t count;
    ce_count_t thresh;
    emu_ctrl_t ctrl;
    logic      th_reached;
  } emu_bank_view_t;

  // B_STATUS fields.
  localparam int unsigned StatusValid = 0;
  localparam int unsigned StatusSevLo = 1;
  localparam int unsigned StatusSrcLo = 3;
  localparam int unsigned StatusHartLo = 8;
  localparam int unsigned StatusOverflow = 11;
  localparam int unsigned StatusSeqLo = idscp_regmap_pkg::EMU_SEQ_LO;

  // SUMMARY fields: bank b at bit SummaryValidLo + b and SummaryThLo + b.
  localparam int unsigned SummaryValidLo = 0;
  localparam int unsigned SummaryThLo = 8;

  // Bank slot of an EMU block offset: offset[10:6] in the range 0x000..0x7FF.
  localparam int unsigned BankIdxW = 5;
  localparam int unsigned BankIdxLsb = 6;

  // Byte strobes applied to an old value.
  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

endpackage
