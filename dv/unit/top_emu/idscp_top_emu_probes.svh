// idscp_top_emu_probes: probes of the top-level test top_emu (error management unit;
// idscp_top_emu_test). Included in the module tb_top_tests, whose harness instance is u_tb. The
// probes follow the control core's phase marker (its store to the mailbox marker word on the TCM
// port) and, after each of the three double-bit phases, measure from the first RAM read of the
// bad word (the RAM macro's read enable and index inside u_tb.u_dut.u_tcm, cycle 0) to the first
// cycle in which the EMU record of the word's bank is valid and to the first cycle in which the
// control core's mip bit 16 is set. They also count the rises of err_uncorrected_o and the
// cycles with err_fatal_o, count the writes that meet a pending scrub write-back of the race word
// (the TCM subsystem's write-back entry of DTCM bank 0 and its hit lanes), and pass the run
// controller's restart pulses to the scoreboard. They only watch, and only while top_emu runs
// (emu_test is set by make_test()).
// Cycles count clk_core edges after the reset release; a signal sampled at an edge belongs to
// the cycle that ends there.

localparam idscp_cfg_pkg::cfg_t EmuCfg = `IDSCP_TB_CFG;
// emu_test.h: harts, first restart PC, test words, phase markers.
localparam int unsigned EmuHarts = 32'h1E;
localparam word_t EmuRfEntry = 32'h0000_6000;
localparam word_t EmuItcmWord = 32'h0000_C000;
localparam word_t EmuDtcm0Word = 32'h0010_4000;
localparam word_t EmuDtcm1Word = 32'h0011_4000;
localparam word_t EmuPhaseItcmDouble = 32'hE1;
localparam word_t EmuPhaseDtcm0Double = 32'hE2;
localparam word_t EmuPhaseDtcm1Double = 32'hE3;
localparam word_t EmuPhaseRace = 32'hE7;
localparam word_t EmuPhaseRaceDone = 32'hE8;
localparam word_t EmuRaceWord = 32'h0010_5100;
localparam int unsigned EmuRaceTrials = 16;
localparam int unsigned EmuRaceAux = 7;
localparam word_t EmuCcMark = MarkBase;
localparam int unsigned EmuNumMeasuredRams = 3;
localparam int unsigned EmuRamItcm = 0;
localparam int unsigned EmuRamDtcm0 = 1;
localparam int unsigned EmuRamDtcm1 = 2;
localparam int unsigned EmuItcmRowBits = 3;
localparam int unsigned EmuDtcmWordBits = 2;
localparam word_t EmuDtcmBankBytes = EmuCfg.dtcm_bytes / 2;
localparam int unsigned EmuCcLocalEmuMip = 16 + idscp_pkg::CcLocalEmu;

idscp_top_sys_test emu_test = null;
longint unsigned emu_probe_cycle = 0;
word_t emu_cc_phase = '0;
int emu_meas_ram = -1;  // RAM being measured, -1: none
bit emu_lat_read_seen[EmuNumMeasuredRams];
bit emu_lat_rec_seen[EmuNumMeasuredRams];
bit emu_lat_mip_seen[EmuNumMeasuredRams];
bit emu_lat_done[EmuNumMeasuredRams];
longint unsigned emu_lat_read[EmuNumMeasuredRams];
longint unsigned emu_lat_rec[EmuNumMeasuredRams];
longint unsigned emu_lat_mip[EmuNumMeasuredRams];
int unsigned emu_race_collisions = 0;
int unsigned emu_uncorrected_rises = 0;
int unsigned emu_fatal_cycles = 0;
logic emu_uncorrected_q = 1'b0;

function automatic string emu_ram_name(int unsigned r);
  case (r)
    EmuRamItcm: return "ITCM";
    EmuRamDtcm0: return "DTCM bank 0";
    default: return "DTCM bank 1";
  endcase
endfunction

// RAM index of a word of RAM r; the bad word of each measured RAM; the record bank of its
// source.
function automatic int unsigned emu_ram_index(int unsigned r, word_t a);
  case (r)
    EmuRamItcm: return (a - idscp_pkg::ItcmBase) >> EmuItcmRowBits;
    EmuRamDtcm0: return (a - idscp_pkg::DtcmBase) >> EmuDtcmWordBits;
    default: return (a - idscp_pkg::DtcmBase - EmuDtcmBankBytes) >> EmuDtcmWordBits;
  endcase
endfunction

function automatic word_t emu_bad_word(int unsigned r);
  case (r)
    EmuRamItcm: return EmuItcmWord;
    EmuRamDtcm0: return EmuDtcm0Word;
    default: return EmuDtcm1Word;
  endcase
endfunction

function automatic int unsigned emu_ram_bank(int unsigned r);
  return EmuCfg.emu_bank_of_src[(r==EmuRamItcm)?idscp_pkg::ERR_SRC_ITCM : idscp_pkg::ERR_SRC_DTCM];
endfunction

// Read of the RAM r at index idx in this cycle (a request without write enable).
function automatic bit emu_ram_read(int unsigned r, int unsigned idx);
  case (r)
    EmuRamItcm:
    return u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.req_i &&
        !u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.we_i &&
        int'(u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.addr_i) == idx;
    EmuRamDtcm0:
    return u_tb.u_dut.u_tcm.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.req_i &&
        !u_tb.u_dut.u_tcm.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.we_i &&
        int'(u_tb.u_dut.u_tcm.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.addr_i) == idx;
    default:
    return u_tb.u_dut.u_tcm.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.req_i &&
        !u_tb.u_dut.u_tcm.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.we_i &&
        int'(u_tb.u_dut.u_tcm.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.addr_i) == idx;
  endcase
endfunction

always @(posedge u_tb.clk_core) begin
  if (emu_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      emu_probe_cycle   = 0;
      emu_uncorrected_q = 1'b0;
    end else begin
      emu_probe_cycle++;
      // Phase marker: the control core's full-word store to its marker word.
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready &&
          u_tb.u_dut.ccd_req.op == idscp_pkg::TCM_OP_WRITE &&
          u_tb.u_dut.ccd_req.addr == EmuCcMark) begin
        emu_cc_phase = u_tb.u_dut.ccd_req.wdata[31:0];
        case (emu_cc_phase)
          EmuPhaseItcmDouble: emu_meas_ram = EmuRamItcm;
          EmuPhaseDtcm0Double: emu_meas_ram = EmuRamDtcm0;
          EmuPhaseDtcm1Double: emu_meas_ram = EmuRamDtcm1;
          default: emu_meas_ram = -1;
        endcase
      end
      if (emu_meas_ram >= 0 && !emu_lat_done[emu_meas_ram]) begin
        if (!emu_lat_read_seen[emu_meas_ram]) begin
          if (emu_ram_read(
                  emu_meas_ram, emu_ram_index(emu_meas_ram, emu_bad_word(emu_meas_ram))
              )) begin
            emu_lat_read_seen[emu_meas_ram] = 1'b1;
            emu_lat_read[emu_meas_ram] = emu_probe_cycle;
          end
        end else begin
          if (!emu_lat_rec_seen[emu_meas_ram] && u_tb.u_dut.u_periph.u_emu.view[emu_ram_bank(
                  emu_meas_ram
              )].rec.valid) begin
            emu_lat_rec_seen[emu_meas_ram] = 1'b1;
            emu_lat_rec[emu_meas_ram] = emu_probe_cycle - emu_lat_read[emu_meas_ram];
          end
          if (!emu_lat_mip_seen[emu_meas_ram] && u_tb.u_dut.u_cc.u_csr.mip[EmuCcLocalEmuMip]) begin
            emu_lat_mip_seen[emu_meas_ram] = 1'b1;
            emu_lat_mip[emu_meas_ram] = emu_probe_cycle - emu_lat_read[emu_meas_ram];
          end
          emu_lat_done[emu_meas_ram] =
              emu_lat_rec_seen[emu_meas_ram] && emu_lat_mip_seen[emu_meas_ram];
        end
      end
      // Trace of the injections taken and of the cache refills (for reading failures).
      for (int unsigned k = 0; k < idscp_pkg::num_inj_arrays(EmuCfg); k++) begin
        if (u_tb.u_dut.inj_done[k])
          idscp_report::info("probe", $sformatf(
                             "cycle %0d: array %0d took its injection", emu_probe_cycle, k));
      end
      for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid)
          idscp_report::info("probe", $sformatf(
                             "cycle %0d: port %0d src %0d sev %0d hart %0d addr 0x%08h syn 0x%0h",
                             emu_probe_cycle,
                             p,
                             u_tb.u_dut.u_periph.u_emu.events_i[p].src,
                             u_tb.u_dut.u_periph.u_emu.events_i[p].sev,
                             u_tb.u_dut.u_periph.u_emu.events_i[p].hart,
                             u_tb.u_dut.u_periph.u_emu.events_i[p].addr,
                             u_tb.u_dut.u_periph.u_emu.events_i[p].syndrome
                             ));
      end
      if (u_tb.u_dut.mem_req_valid[idscp_pkg::MEM_SRC_IC] &&
          u_tb.u_dut.mem_req_ready[idscp_pkg::MEM_SRC_IC])
        idscp_report::info("probe", $sformatf(
                           "cycle %0d: I-cache refill of 0x%08h",
                           emu_probe_cycle,
                           u_tb.u_dut.mem_req[idscp_pkg::MEM_SRC_IC].addr
                           ));
      // A write granted to the race word while its scrub write-back is pending (DTCM bank 0).
      if (u_tb.u_dut.u_tcm.scrub_wb_valid[idscp_tcm_pkg::TGT_DTCM0] &&
          int'(u_tb.u_dut.u_tcm.scrub_wb_idx[idscp_tcm_pkg::TGT_DTCM0]) ==
          emu_ram_index(
              EmuRamDtcm0, EmuRaceWord
          ) && u_tb.u_dut.u_tcm.ram_wb_hit[idscp_tcm_pkg::TGT_DTCM0] != '0)
        emu_race_collisions++;
      if (u_tb.sys_if.err_uncorrected && !emu_uncorrected_q) emu_uncorrected_rises++;
      emu_uncorrected_q = u_tb.sys_if.err_uncorrected;
      if (u_tb.sys_if.err_fatal) emu_fatal_cycles++;
      for (int unsigned i = 0; i < EmuCfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart)
          emu_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end
end

initial begin
  for (int unsigned r = 0; r < EmuNumMeasuredRams; r++) begin
    emu_lat_read_seen[r] = 1'b0;
    emu_lat_rec_seen[r] = 1'b0;
    emu_lat_mip_seen[r] = 1'b0;
    emu_lat_done[r] = 1'b0;
  end
end
