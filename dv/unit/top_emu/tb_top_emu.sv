// tb_top_emu: error management unit at the top level (idscp_top_emu_test). The probes below
// follow the control core's phase marker (its store to the mailbox marker word on the TCM port)
// and, after each of the three double-bit phases, measure from the first RAM read of the bad
// word (the RAM macro's read enable and index inside u_dut.u_tcm, cycle 0) to the first cycle
// in which the EMU record of the word's bank is valid and to the first cycle in which the
// control core's mip bit 16 is set. They also count the rises of err_uncorrected_o and the
// cycles with err_fatal_o, count the writes that meet a pending scrub write-back of the race word
// (the TCM subsystem's write-back entry of DTCM bank 0 and its hit lanes), and pass the run
// controller's restart pulses to the scoreboard.
// Cycles count clk_core edges after the reset release; a signal sampled at an edge belongs to
// the cycle that ends there.
module tb_top_emu;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  // emu_test.h: harts, first restart PC, test words, phase markers.
  localparam int unsigned EmuHarts = 32'h1E;
  localparam word_t EmuRfEntry = 32'h0000_6000;
  localparam word_t EmuItcmWord = 32'h0000_C000;
  localparam word_t EmuDtcm0Word = 32'h0010_4000;
  localparam word_t EmuDtcm1Word = 32'h0011_4000;
  localparam word_t PhaseItcmDouble = 32'hE1;
  localparam word_t PhaseDtcm0Double = 32'hE2;
  localparam word_t PhaseDtcm1Double = 32'hE3;
  localparam word_t PhaseRace = 32'hE7;
  localparam word_t PhaseRaceDone = 32'hE8;
  localparam word_t EmuRaceWord = 32'h0010_5100;
  localparam int unsigned EmuRaceTrials = 16;
  localparam int unsigned EmuRaceAux = 7;
  localparam word_t CcMark = MarkBase;
  localparam int unsigned NumMeasuredRams = 3;
  localparam int unsigned RamItcm = 0;
  localparam int unsigned RamDtcm0 = 1;
  localparam int unsigned RamDtcm1 = 2;
  localparam int unsigned ItcmRowBits = 3;
  localparam int unsigned DtcmWordBits = 2;
  localparam word_t DtcmBankBytes = Cfg.dtcm_bytes / 2;
  localparam int unsigned CcLocalEmuMip = 16 + idscp_pkg::CcLocalEmu;

  longint unsigned probe_cycle = 0;
  word_t cc_phase = '0;
  int meas_ram = -1;  // RAM being measured, -1: none
  bit lat_read_seen[NumMeasuredRams];
  bit lat_rec_seen[NumMeasuredRams];
  bit lat_mip_seen[NumMeasuredRams];
  bit lat_done[NumMeasuredRams];
  longint unsigned lat_read[NumMeasuredRams];
  longint unsigned lat_rec[NumMeasuredRams];
  longint unsigned lat_mip[NumMeasuredRams];
  int unsigned race_collisions = 0;
  int unsigned uncorrected_rises = 0;
  int unsigned fatal_cycles = 0;
  logic uncorrected_q = 1'b0;

  function automatic string ram_name(int unsigned r);
    case (r)
      RamItcm:  return "ITCM";
      RamDtcm0: return "DTCM bank 0";
      default:  return "DTCM bank 1";
    endcase
  endfunction

  // RAM index of a word of RAM r; the bad word of each measured RAM; the record bank of its
  // source.
  function automatic int unsigned ram_index(int unsigned r, word_t a);
    case (r)
      RamItcm:  return (a - idscp_pkg::ItcmBase) >> ItcmRowBits;
      RamDtcm0: return (a - idscp_pkg::DtcmBase) >> DtcmWordBits;
      default:  return (a - idscp_pkg::DtcmBase - DtcmBankBytes) >> DtcmWordBits;
    endcase
  endfunction

  function automatic word_t bad_word(int unsigned r);
    case (r)
      RamItcm:  return EmuItcmWord;
      RamDtcm0: return EmuDtcm0Word;
      default:  return EmuDtcm1Word;
    endcase
  endfunction

  function automatic int unsigned ram_bank(int unsigned r);
    return Cfg.emu_bank_of_src[(r==RamItcm)?idscp_pkg::ERR_SRC_ITCM : idscp_pkg::ERR_SRC_DTCM];
  endfunction

  `include "idscp_top_sys_sb.sv"
  `include "idscp_top_sys_test.sv"
  `include "idscp_top_emu_test.sv"

idscp_top_emu_test test;

  tb_top u_tb ();

  // Read of the RAM r at index idx in this cycle (a request without write enable).
  function automatic bit ram_read(int unsigned r, int unsigned idx);
    case (r)
      RamItcm:
      return u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.req_i &&
          !u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.we_i &&
          int'(u_tb.u_dut.u_tcm.u_itcm.gen_lane[0].u_ram.addr_i) == idx;
      RamDtcm0:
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
    if (!u_tb.sys_if.rst_core_n) begin
      probe_cycle   = 0;
      uncorrected_q = 1'b0;
    end else begin
      probe_cycle++;
      // Phase marker: the control core's full-word store to its marker word.
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready &&
          u_tb.u_dut.ccd_req.op == idscp_pkg::TCM_OP_WRITE &&
          u_tb.u_dut.ccd_req.addr == CcMark) begin
        cc_phase = u_tb.u_dut.ccd_req.wdata[31:0];
        case (cc_phase)
          PhaseItcmDouble: meas_ram = RamItcm;
          PhaseDtcm0Double: meas_ram = RamDtcm0;
          PhaseDtcm1Double: meas_ram = RamDtcm1;
          default: meas_ram = -1;
        endcase
      end
      if (meas_ram >= 0 && !lat_done[meas_ram]) begin
        if (!lat_read_seen[meas_ram]) begin
          if (ram_read(meas_ram, ram_index(meas_ram, bad_word(meas_ram)))) begin
            lat_read_seen[meas_ram] = 1'b1;
            lat_read[meas_ram] = probe_cycle;
          end
        end else begin
          if (!lat_rec_seen[meas_ram] && u_tb.u_dut.u_periph.u_emu.view[ram_bank(
                  meas_ram
              )].rec.valid) begin
            lat_rec_seen[meas_ram] = 1'b1;
            lat_rec[meas_ram] = probe_cycle - lat_read[meas_ram];
          end
          if (!lat_mip_seen[meas_ram] && u_tb.u_dut.u_cc.u_csr.mip[CcLocalEmuMip]) begin
            lat_mip_seen[meas_ram] = 1'b1;
            lat_mip[meas_ram] = probe_cycle - lat_read[meas_ram];
          end
          lat_done[meas_ram] = lat_rec_seen[meas_ram] && lat_mip_seen[meas_ram];
        end
      end
      // Trace of the injections taken and of the cache refills (for reading failures).
      for (int unsigned k = 0; k < idscp_pkg::NumInjFixed + Cfg.num_cmp_harts; k++) begin
        if (u_tb.u_dut.inj_done[k])
          idscp_report::info("probe", $sformatf(
                             "cycle %0d: array %0d took its injection", probe_cycle, k));
      end
      for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
        if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid)
          idscp_report::info("probe", $sformatf(
                             "cycle %0d: port %0d src %0d sev %0d hart %0d addr 0x%08h syn 0x%0h",
                             probe_cycle,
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
                           probe_cycle,
                           u_tb.u_dut.mem_req[idscp_pkg::MEM_SRC_IC].addr
                           ));
      // A write granted to the race word while its scrub write-back is pending (DTCM bank 0).
      if (u_tb.u_dut.u_tcm.scrub_wb_valid[idscp_tcm_pkg::TGT_DTCM0] &&
          int'(u_tb.u_dut.u_tcm.scrub_wb_idx[idscp_tcm_pkg::TGT_DTCM0]) ==
          ram_index(
              RamDtcm0, EmuRaceWord
          ) && u_tb.u_dut.u_tcm.ram_wb_hit[idscp_tcm_pkg::TGT_DTCM0] != '0)
        race_collisions++;
      if (u_tb.sys_if.err_uncorrected && !uncorrected_q) uncorrected_rises++;
      uncorrected_q = u_tb.sys_if.err_uncorrected;
      if (u_tb.sys_if.err_fatal) fatal_cycles++;
      for (int unsigned i = 0; i < Cfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart && test != null)
          test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end

  initial begin
    for (int unsigned r = 0; r < NumMeasuredRams; r++) begin
      lat_read_seen[r] = 1'b0;
      lat_rec_seen[r] = 1'b0;
      lat_mip_seen[r] = 1'b0;
      lat_done[r] = 1'b0;
    end
    wait (g_env != null);
    test = new("top_emu", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
