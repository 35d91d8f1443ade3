// idscp_top_tests.svh: the test classes of the top-level suite (one folder dv/unit/<name>/ each)
// and make_test(), which builds the test of a name. Included in the module tb_top_tests.
// Base classes shared by several tests come first.
`include "idscp_top_rand_test.sv"
`include "top_boot/idscp_top_boot_test.sv"
`include "top_mbist/idscp_top_mbist_test.sv"
`include "top_buserr/idscp_top_buserr_test.sv"
`include "top_crc_ext/idscp_top_crc_ext_test.sv"
`include "top_ctq/idscp_top_ctq_test.sv"
`include "top_dbg/idscp_top_dbg_test.sv"
`include "top_emu/idscp_top_emu_test.sv"
// Probes of the threshold tests (module items of tb_top_tests), then their classes.
`include "top_emu_thresh/idscp_top_emu_thresh_probes.svh"
`include "top_emu_thresh/idscp_top_emu_thresh_test.sv"
`include "top_errors/idscp_top_errors_test.sv"
`include "top_intc/idscp_top_intc_test.sv"
`include "top_intc_thresh/idscp_top_intc_thresh_probes.svh"
`include "top_intc_thresh/idscp_top_intc_thresh_test.sv"
`include "top_ipc/idscp_top_ipc_test.sv"
`include "top_ipc4/idscp_top_ipc4_test.sv"
`include "top_lrsc/idscp_top_lrsc_sb.sv"
`include "top_lrsc/idscp_top_lrsc_test.sv"
`include "top_rand_cc/idscp_top_rand_cc_test.sv"
`include "top_rand_cmp/idscp_top_rand_cmp_test.sv"
`include "top_rand_mt/idscp_top_rand_mt_test.sv"
`include "top_reset/idscp_top_reset_test.sv"
`include "top_stream/idscp_top_stream_test.sv"
`include "top_stream/idscp_top_stream_probes.svh"
`include "top_wdt/idscp_top_wdt_test.sv"
// Per-hart fast page, non-blocking context-queue push and debug reads: probes, then classes.
`include "top_fp_wait/idscp_top_fp_probes.svh"
`include "top_fp_wait/idscp_top_fp_wait_test.sv"
`include "top_ctq_deadlock/idscp_top_ctq_deadlock_test.sv"
`include "top_ctq_full/idscp_top_ctq_full_probes.svh"
`include "top_ctq_full/idscp_top_ctq_full_test.sv"
`include "top_dbg_claim/idscp_top_dbg_claim_test.sv"
`include "top_dbg_muldiv/idscp_top_dbg_muldiv_test.sv"
`include "top_cov_cc/idscp_top_cov_cc_test.sv"
`include "top_emu_seq/idscp_top_emu_seq_test.sv"
`include "top_wdt_reboot/idscp_top_wdt_reboot_test.sv"
`include "top_axi_xtab/idscp_top_axi_xtab_test.sv"
`include "top_inject_reach/idscp_top_inject_reach_test.sv"
`include "top_cc_ecc/idscp_top_cc_ecc_test.sv"
// D-cache disabled under the random multi-hart programs: probe, scoreboard, class.
`include "top_rand_mt_dcoff/idscp_top_rand_mt_dcoff_probes.svh"
`include "top_rand_mt_dcoff/idscp_top_dcoff_axi_sb.sv"
`include "top_rand_mt_dcoff/idscp_top_rand_mt_dcoff_test.sv"
// LR/SC with writes of other cores landing without program order: probes, scoreboard, class.
`include "top_lrsc_race/idscp_top_lrsc_race_probes.svh"
`include "top_lrsc_race/idscp_top_lrsc_race_sb.sv"
`include "top_lrsc_race/idscp_top_lrsc_race_test.sv"
// Counters and threshold interrupts of every EMU bank: probes, class.
`include "top_emu_banks/idscp_top_emu_banks_probes.svh"
`include "top_emu_banks/idscp_top_emu_banks_test.sv"
// Segment-table and firewall-window changes under traffic: probes, scoreboards, class.
`include "top_seg_fw/idscp_top_seg_fw_probes.svh"
`include "top_seg_fw/idscp_top_seg_fw_sb.sv"
`include "top_seg_fw/idscp_top_seg_fw_axi_sb.sv"
`include "top_seg_fw/idscp_top_seg_fw_test.sv"
// Upsets of the triplicated supervision units (probes in tb_top_tests), class.
`include "top_sup_upset/idscp_top_sup_upset_test.sv"
// Transfers on the SoC-facing ports from the first edge after the core reset release.
`include "top_reset_ports/idscp_top_reset_ports_test.sv"
// FENCE right behind a control-core TCM store.
`include "top_cc_fence/idscp_top_cc_fence_test.sv"
// Instruction access faults on the second halfword of a 32-bit compute instruction.
`include "top_cmp_ifault/idscp_top_cmp_ifault_test.sv"
// Compute harts halted by the debugger before their first start.
`include "top_dbg_prestart/idscp_top_dbg_prestart_test.sv"
// Fetch fairness at the ITCM and a restart behind a silent uncached load: probes, classes.
`include "top_restart_unc/idscp_top_restart_unc_probes.svh"
`include "top_restart_unc/idscp_top_restart_unc_test.sv"
`include "top_itcm_fair/idscp_top_itcm_fair_test.sv"
// Fetch fairness at the I-cache lookup port: probes, class.
`include "top_ic_fair/idscp_top_ic_fair_probes.svh"
`include "top_ic_fair/idscp_top_ic_fair_test.sv"
// Compute firewall stores killed at W: probes, class (the debugger tasks of top_dbg).
`include "top_fw_kill/idscp_top_fw_kill_probes.svh"
`include "top_fw_kill/idscp_top_fw_kill_test.sv"
// Compute firewall stores, AMOs and SCs killed at W, a trigger with action exception among them.
`include "top_fw_kill_trig/idscp_top_fw_kill_trig_test.sv"
`include "top_fw_kill_amo/idscp_top_fw_kill_amo_test.sv"
`include "top_fw_kill_sc/idscp_top_fw_kill_sc_test.sv"
// Debug halts 20 cycles after every resume on the programs of top_dbg.
`include "top_dbg_gap/idscp_top_dbg_gap_test.sv"
// Debug halts at a multiply or divide with an interrupt pending: probes, class.
`include "top_dbg_md/idscp_top_dbg_md_probes.svh"
`include "top_dbg_md/idscp_top_dbg_md_test.sv"
// Bit manipulation on the compute harts: instructions, encodings by configuration, random
// programs and the CRC32 loop with carry-less multiplies.
`include "top_zb/idscp_top_zb_test.sv"
`include "top_zb_trap/idscp_top_zb_trap_test.sv"
`include "top_rand_zb/idscp_top_rand_zb_test.sv"
`include "top_ipc_clmul/idscp_top_ipc_clmul_test.sv"
// AXI exclusives: scoreboard and base class, then the classes.
`include "top_excl/idscp_top_excl_sb.sv"
`include "top_excl/idscp_top_excl_test.sv"
`include "top_excl_count/idscp_top_excl_count_test.sv"
`include "top_excl_compete/idscp_top_excl_compete_test.sv"
`include "top_excl_never/idscp_top_excl_never_test.sv"
`include "top_excl_err/idscp_top_excl_err_test.sv"
`include "top_excl_noattr/idscp_top_excl_noattr_test.sv"
`include "top_excl_cache/idscp_top_excl_cache_test.sv"
`include "top_excl_restart/idscp_top_excl_restart_test.sv"
`include "top_excl_restart_mt/idscp_top_excl_restart_mt_test.sv"
`include "top_excl_timeout/idscp_top_excl_timeout_test.sv"
`include "top_excl_device/idscp_top_excl_device_test.sv"
`include "top_excl_amo_restart/idscp_top_excl_amo_restart_test.sv"
`include "top_excl_dtcm_sc/idscp_top_excl_dtcm_sc_test.sv"
`include "top_excl_latency/idscp_top_excl_latency_test.sv"
`include "top_excl_sba/idscp_top_excl_sba_test.sv"
// Instruction trace: the trace side of a test and the base test, then the tests.
`include "top_trace/idscp_top_trace_ctl.sv"
`include "top_trace/idscp_top_trace_test.sv"
`include "top_trace_mt/idscp_top_trace_mt_test.sv"
`include "top_trace_regs/idscp_top_trace_regs_test.sv"
`include "top_trace_ram/idscp_top_trace_ram_test.sv"
`include "top_trace_filter/idscp_top_trace_filter_test.sv"
`include "top_trace_drop/idscp_top_trace_drop_test.sv"
`include "top_trace_axi/idscp_top_trace_axi_test.sv"
`include "top_trace_busy/idscp_top_trace_busy_test.sv"
`include "top_trace_crc/idscp_top_trace_crc_test.sv"
`include "top_trace_trig/idscp_top_trace_trig_test.sv"
`include "top_trace_ram_drop/idscp_top_trace_ram_drop_test.sv"
`include "top_trace_trig_mem/idscp_top_trace_trig_mem_test.sv"
// Performance monitors: the tests top_hpm_* and their constructor make_hpm_test().
`include "top_hpm_count/idscp_top_hpm_tests.svh"
// Recovery unit: scoreboard and base class (probes in tb_top_tests), then the tests.
`include "top_rcv/idscp_top_rcv_sb.sv"
`include "top_rcv/idscp_top_rcv_test.sv"
`include "top_rcv_parity/idscp_top_rcv_parity_test.sv"
`include "top_rcv_rc4/idscp_top_rcv_rc4_test.sv"
`include "top_rcv_escalate/idscp_top_rcv_escalate_test.sv"
`include "top_rcv_seq/idscp_top_rcv_seq_test.sv"
`include "top_rcv_hold/idscp_top_rcv_hold_test.sv"
`include "top_rcv_wdt/idscp_top_rcv_wdt_test.sv"
`include "top_rcv_full/idscp_top_rcv_full_test.sv"
`include "top_rcv_poison/idscp_top_rcv_poison_test.sv"
`include "top_rcv_dbg/idscp_top_rcv_dbg_test.sv"
`include "top_rcv_rand/idscp_top_rcv_rand_test.sv"
`include "top_rcv_csr/idscp_top_rcv_csr_test.sv"
`include "top_rcv_csr_inj/idscp_top_rcv_csr_inj_test.sv"
`include "top_rcv_ecc/idscp_top_rcv_ecc_test.sv"
// Instruction trace through rollbacks and through the debug module's phases.
`include "top_trace_rcv/idscp_top_trace_rcv_test.sv"
`include "top_trace_dbg/idscp_top_trace_dbg_test.sv"
// Memory self-test: model, base class and the tests top_mbist_* with make_mbist_test().
`include "top_mbist_common/idscp_top_mbist_tests.svh"
`include "top_rtm_smoke/idscp_top_rtm_smoke_test.sv"
`include "top_rcv_wb/idscp_top_rcv_wb_test.sv"
// Write-back D-cache: base class, then the tests.
`include "top_wb_base/idscp_top_wb_test.sv"
`include "top_wb_mt/idscp_top_wb_mt_test.sv"
`include "top_wb_cbo/idscp_top_wb_cbo_test.sv"
`include "top_wb_fence/idscp_top_wb_fence_test.sv"
`include "top_wb_excl/idscp_top_wb_excl_test.sv"
`include "top_wb_dbg/idscp_top_wb_dbg_test.sv"
`include "top_wb_excl_st/idscp_top_wb_excl_st_test.sv"
`include "top_wb_excl_ord/idscp_top_wb_excl_ord_test.sv"
// Redundant-thread mode: the tests top_rtm_* and their constructor make_rtm_test().
`include "top_rtm/idscp_top_rtm_tests.svh"
`include "top_rtm_rollback/idscp_top_rtm_rollback_test.sv"
`include "top_rtm_csr_data/idscp_top_rtm_csr_data_test.sv"
// Clock gating: base class (probes in tb_top_tests), then the tests.
`include "top_cg/idscp_top_cg_test.sv"
`include "top_cg_hart/idscp_top_cg_hart_test.sv"
`include "top_cg_div/idscp_top_cg_div_test.sv"
`include "top_cg_fb/idscp_top_cg_fb_test.sv"
`include "top_cg_dm/idscp_top_cg_dm_test.sv"
`include "top_cg_scan/idscp_top_cg_scan_test.sv"
`include "top_cg_rand/idscp_top_cg_rand_test.sv"
// Unlisted offsets of every register block and of the debug port's windows.
`include "top_rb_unlisted/idscp_top_rb_unlisted_test.sv"

function automatic idscp_top_test make_test(string name, idscp_top_env env);
  if (name.len() > 8 && name.substr(0, 7) == "top_hpm_") return make_hpm_test(name, env);
  if (name.len() > 10 && name.substr(0, 9) == "top_mbist_") return make_mbist_test(name, env);
  if (name.len() > 8 && name.substr(0, 7) == "top_rtm_") begin
    idscp_top_test rtm_t = make_rtm_test(name, env);
    if (rtm_t != null) return rtm_t;
  end
  case (name)
    "top_boot": begin
      idscp_top_boot_test t = new(name, env);
      return t;
    end
    "top_mbist": begin
      idscp_top_mbist_test t = new(name, env);
      return t;
    end
    "top_buserr": begin
      idscp_top_buserr_test t = new(name, env);
      return t;
    end
    "top_crc_ext": begin
      idscp_top_crc_ext_test t = new(name, env);
      return t;
    end
    "top_ctq": begin
      idscp_top_ctq_test t = new(name, env);
      ctq_test = t;
      return t;
    end
    "top_dbg": begin
      idscp_top_dbg_test t = new(name, env);
      return t;
    end
    "top_emu": begin
      idscp_top_emu_test t = new(name, env);
      emu_test = t;
      return t;
    end
    "top_emu_thresh": begin
      idscp_top_emu_thresh_test t = new(name, env);
      emu_thresh_test = t;
      return t;
    end
    "top_errors": begin
      idscp_top_errors_test t = new(name, env);
      return t;
    end
    "top_intc": begin
      idscp_top_intc_test t = new(name, env);
      intc_test = t;
      return t;
    end
    "top_intc_thresh": begin
      idscp_top_intc_thresh_test t = new(name, env);
      intc_thresh_test = t;
      return t;
    end
    "top_ipc": begin
      idscp_top_ipc_test t = new(name, env);
      return t;
    end
    "top_ipc4": begin
      idscp_top_ipc4_test t = new(name, env);
      return t;
    end
    "top_lrsc": begin
      idscp_top_lrsc_test t = new(name, env);
      return t;
    end
    "top_rand_cc": begin
      idscp_top_rand_cc_test t = new(name, env);
      return t;
    end
    "top_rand_cmp": begin
      idscp_top_rand_cmp_test t = new(name, env);
      return t;
    end
    "top_rand_mt": begin
      idscp_top_rand_mt_test t = new(name, env);
      return t;
    end
    "top_reset": begin
      idscp_top_reset_test t = new(name, env);
      return t;
    end
    "top_stream": begin
      idscp_top_stream_test t = new(name, env);
      stream_test = t;
      return t;
    end
    "top_wdt": begin
      idscp_top_wdt_test t = new(name, env);
      wdt_test = t;
      return t;
    end
    "top_fp_wait": begin
      idscp_top_fp_wait_test t = new(name, env);
      fp_test = t;
      return t;
    end
    "top_ctq_deadlock": begin
      idscp_top_ctq_deadlock_test t = new(name, env);
      fp_test = t;
      return t;
    end
    "top_ctq_full": begin
      idscp_top_ctq_full_test t = new(name, env);
      ctq_full_test = t;
      return t;
    end
    "top_dbg_claim": begin
      idscp_top_dbg_claim_test t = new(name, env);
      return t;
    end
    "top_dbg_muldiv": begin
      idscp_top_dbg_muldiv_test t = new(name, env);
      return t;
    end
    "top_cov_cc": begin
      idscp_top_cov_cc_test t = new(name, env);
      return t;
    end
    "top_emu_seq": begin
      idscp_top_emu_seq_test t = new(name, env);
      return t;
    end
    "top_wdt_reboot": begin
      idscp_top_wdt_reboot_test t = new(name, env);
      wdt_reboot_test = t;
      return t;
    end
    "top_axi_xtab": begin
      idscp_top_axi_xtab_test t = new(name, env);
      xtab_test = t;
      return t;
    end
    "top_inject_reach": begin
      idscp_top_inject_reach_test t = new(name, env);
      return t;
    end
    "top_cc_ecc": begin
      idscp_top_cc_ecc_test t = new(name, env);
      return t;
    end
    "top_emu_banks": begin
      idscp_top_emu_banks_test t = new(name, env);
      eb_test = t;
      return t;
    end
    "top_seg_fw": begin
      idscp_top_seg_fw_test t = new(name, env);
      sf_test = t;
      return t;
    end
    "top_lrsc_race": begin
      idscp_top_lrsc_race_test t = new(name, env);
      race_test = t;
      return t;
    end
    "top_sup_upset": begin
      idscp_top_sup_upset_test t = new(name, env);
      sup_test = t;
      return t;
    end
    "top_reset_ports": begin
      idscp_top_reset_ports_test t = new(name, env);
      return t;
    end
    "top_rand_mt_dcoff": begin
      idscp_top_rand_mt_dcoff_test t = new(name, env);
      return t;
    end
    "top_cc_fence": begin
      idscp_top_cc_fence_test t = new(name, env);
      return t;
    end
    "top_cmp_ifault": begin
      idscp_top_cmp_ifault_test t = new(name, env);
      return t;
    end
    "top_dbg_prestart": begin
      idscp_top_dbg_prestart_test t = new(name, env);
      return t;
    end
    "top_restart_unc": begin
      idscp_top_restart_unc_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_itcm_fair": begin
      idscp_top_itcm_fair_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_ic_fair": begin
      idscp_top_ic_fair_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_fw_kill": begin
      idscp_top_fw_kill_test t = new(name, env);
      return t;
    end
    "top_fw_kill_trig": begin
      idscp_top_fw_kill_trig_test t = new(name, env);
      return t;
    end
    "top_fw_kill_amo": begin
      idscp_top_fw_kill_amo_test t = new(name, env);
      return t;
    end
    "top_fw_kill_sc": begin
      idscp_top_fw_kill_sc_test t = new(name, env);
      return t;
    end
    "top_dbg_gap": begin
      idscp_top_dbg_gap_test t = new(name, env);
      return t;
    end
    "top_dbg_md": begin
      idscp_top_dbg_md_test t = new(name, env);
      return t;
    end
    "top_zb": begin
      idscp_top_zb_test t = new(name, env);
      return t;
    end
    "top_zb_trap": begin
      idscp_top_zb_trap_test t = new(name, env);
      return t;
    end
    "top_rand_zb": begin
      idscp_top_rand_zb_test t = new(name, env);
      return t;
    end
    "top_ipc_clmul": begin
      idscp_top_ipc_clmul_test t = new(name, env);
      return t;
    end
    "top_excl_count": begin
      idscp_top_excl_count_test t = new(name, env);
      return t;
    end
    "top_excl_compete": begin
      idscp_top_excl_compete_test t = new(name, env);
      return t;
    end
    "top_excl_never": begin
      idscp_top_excl_never_test t = new(name, env);
      return t;
    end
    "top_excl_err": begin
      idscp_top_excl_err_test t = new(name, env);
      return t;
    end
    "top_excl_noattr": begin
      idscp_top_excl_noattr_test t = new(name, env);
      return t;
    end
    "top_excl_cache": begin
      idscp_top_excl_cache_test t = new(name, env);
      return t;
    end
    "top_excl_restart": begin
      idscp_top_excl_restart_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_excl_restart_mt": begin
      idscp_top_excl_restart_mt_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_excl_timeout": begin
      idscp_top_excl_timeout_test t = new(name, env);
      return t;
    end
    "top_excl_device": begin
      idscp_top_excl_device_test t = new(name, env);
      return t;
    end
    "top_excl_amo_restart": begin
      idscp_top_excl_amo_restart_test t = new(name, env);
      rc_probe_test = t;
      return t;
    end
    "top_excl_dtcm_sc": begin
      idscp_top_excl_dtcm_sc_test t = new(name, env);
      return t;
    end
    "top_excl_latency": begin
      idscp_top_excl_latency_test t = new(name, env);
      return t;
    end
    "top_excl_sba": begin
      idscp_top_excl_sba_test t = new(name, env);
      return t;
    end
    "top_trace_mt": begin
      idscp_top_trace_mt_test t = new(name, env);
      return t;
    end
    "top_trace_regs": begin
      idscp_top_trace_regs_test t = new(name, env);
      return t;
    end
    "top_trace_ram": begin
      idscp_top_trace_ram_test t = new(name, env);
      return t;
    end
    "top_trace_filter": begin
      idscp_top_trace_filter_test t = new(name, env);
      return t;
    end
    "top_trace_drop": begin
      idscp_top_trace_drop_test t = new(name, env);
      return t;
    end
    "top_trace_axi": begin
      idscp_top_trace_axi_test t = new(name, env);
      return t;
    end
    "top_trace_busy": begin
      idscp_top_trace_busy_test t = new(name, env);
      return t;
    end
    "top_trace_crc": begin
      idscp_top_trace_crc_test t = new(name, env);
      return t;
    end
    "top_trace_trig": begin
      idscp_top_trace_trig_test t = new(name, env);
      return t;
    end
    "top_trace_ram_drop": begin
      idscp_top_trace_ram_drop_test t = new(name, env);
      return t;
    end
    "top_trace_trig_mem": begin
      idscp_top_trace_trig_mem_test t = new(name, env);
      return t;
    end
    "top_trace_rcv": begin
      idscp_top_trace_rcv_test t = new(name, env);
      return t;
    end
    "top_trace_dbg": begin
      idscp_top_trace_dbg_test t = new(name, env);
      return t;
    end
    "top_rtm_smoke": begin
      idscp_top_rtm_smoke_test t = new(name, env);
      return t;
    end
    "top_rtm_rollback": begin
      idscp_top_rtm_rollback_test t = new(name, env);
      return t;
    end
    "top_rtm_csr_data": begin
      idscp_top_rtm_csr_data_test t = new(name, env);
      return t;
    end
    "top_rcv_parity": begin
      idscp_top_rcv_parity_test t = new(name, env);
      return t;
    end
    "top_rcv_rc4": begin
      idscp_top_rcv_rc4_test t = new(name, env);
      return t;
    end
    "top_rcv_escalate": begin
      idscp_top_rcv_escalate_test t = new(name, env);
      return t;
    end
    "top_rcv_seq": begin
      idscp_top_rcv_seq_test t = new(name, env);
      return t;
    end
    "top_rcv_hold": begin
      idscp_top_rcv_hold_test t = new(name, env);
      return t;
    end
    "top_rcv_wdt": begin
      idscp_top_rcv_wdt_test t = new(name, env);
      return t;
    end
    "top_rcv_full": begin
      idscp_top_rcv_full_test t = new(name, env);
      return t;
    end
    "top_rcv_poison": begin
      idscp_top_rcv_poison_test t = new(name, env);
      return t;
    end
    "top_rcv_dbg": begin
      idscp_top_rcv_dbg_test t = new(name, env);
      return t;
    end
    "top_rcv_rand": begin
      idscp_top_rcv_rand_test t = new(name, env);
      return t;
    end
    "top_rcv_wb": begin
      idscp_top_rcv_wb_test t = new(name, env);
      return t;
    end
    "top_rcv_csr": begin
      idscp_top_rcv_csr_test t = new(name, env);
      return t;
    end
    "top_rcv_csr_inj": begin
      idscp_top_rcv_csr_inj_test t = new(name, env);
      return t;
    end
    "top_rcv_ecc": begin
      idscp_top_rcv_ecc_test t = new(name, env);
      return t;
    end
    "top_wb_mt": begin
      idscp_top_wb_mt_test t = new(name, env);
      return t;
    end
    "top_wb_cbo": begin
      idscp_top_wb_cbo_test t = new(name, env);
      return t;
    end
    "top_wb_fence": begin
      idscp_top_wb_fence_test t = new(name, env);
      return t;
    end
    "top_wb_excl": begin
      idscp_top_wb_excl_test t = new(name, env);
      return t;
    end
    "top_wb_dbg": begin
      idscp_top_wb_dbg_test t = new(name, env);
      return t;
    end
    "top_wb_excl_st": begin
      idscp_top_wb_excl_st_test t = new(name, env);
      return t;
    end
    "top_wb_excl_ord": begin
      idscp_top_wb_excl_ord_test t = new(name, env);
      return t;
    end
    "top_cg_hart": begin
      idscp_top_cg_hart_test t = new(name, env);
      return t;
    end
    "top_cg_div": begin
      idscp_top_cg_div_test t = new(name, env);
      return t;
    end
    "top_cg_fb": begin
      idscp_top_cg_fb_test t = new(name, env);
      return t;
    end
    "top_cg_dm": begin
      idscp_top_cg_dm_test t = new(name, env);
      return t;
    end
    "top_cg_scan": begin
      idscp_top_cg_scan_test t = new(name, env);
      return t;
    end
    "top_cg_rand": begin
      idscp_top_cg_rand_test t = new(name, env);
      return t;
    end
    "top_rb_unlisted": begin
      idscp_top_rb_unlisted_test t = new(name, env);
      return t;
    end
    default: return null;
  endcase
endfunction
