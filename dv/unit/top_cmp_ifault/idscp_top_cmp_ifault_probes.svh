// idscp_top_cmp_ifault_probes: probes of the top-level test top_cmp_ifault (instruction access
// faults on the second halfword of a 32-bit instruction; idscp_top_cmp_ifault_test). Included in
// the module tb_top_tests, whose harness instance is u_tb. For each compute hart they watch the
// fetch buffer of the front end (idscp_fe_fetch_buf, u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[]
// .u_buf) and count the pops of a 32-bit head that straddles two fetch blocks by the way the
// buffer presents it (front-end chapter, Head instruction and pop): from the residue register
// with halfword 0 of the head block, or from the two buffer entries. Among those, the pops of a
// head whose second block faults (fault_hi), and for the residue way how the residue was loaded:
// from the head block left with its last halfword by a pop, from the head block without a pop
// (a block that reached the head with only that halfword), or from a block written into the
// empty buffer. They only count (no expected value comes from them), and only while
// ifault_probe_on is set (by the test).

localparam idscp_cfg_pkg::cfg_t IfaultCfg = `IDSCP_TB_CFG;
localparam int unsigned IfaultHarts = IfaultCfg.num_cmp_harts;
// Ways of loading the residue (index of ifault_fault_load).
localparam int unsigned IfaultLoadPop = 0;
localparam int unsigned IfaultLoadHead = 1;
localparam int unsigned IfaultLoadWrite = 2;
localparam int unsigned IfaultLoadKinds = 3;

bit ifault_probe_on = 1'b0;
// Per hart id: straddling pops through the residue and through the two entries, and those with
// a faulting second block.
int unsigned ifault_strad_res[MaxHarts];
int unsigned ifault_strad_two[MaxHarts];
int unsigned ifault_fault_res[MaxHarts];
int unsigned ifault_fault_two[MaxHarts];
int unsigned ifault_fault_load[MaxHarts][IfaultLoadKinds];

// Empties the counts for the next run.
function automatic void ifault_probe_clear();
  foreach (ifault_strad_res[h]) begin
    ifault_strad_res[h] = 0;
    ifault_strad_two[h] = 0;
    ifault_fault_res[h] = 0;
    ifault_fault_two[h] = 0;
    foreach (ifault_fault_load[h][k]) ifault_fault_load[h][k] = 0;
  end
endfunction

for (genvar g = 0; g < IfaultHarts; g++) begin : g_ifault_probe
  // How the hart's present residue was loaded.
  int unsigned load_kind = IfaultLoadPop;
  // Sampled at the rising edge: the values of the cycle that ends there.
  always @(posedge u_tb.clk_core) begin
    if (ifault_probe_on && u_tb.sys_if.rst_core_n) begin
      if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.pop_i) begin
        if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.res_valid_q) begin
          ifault_strad_res[g+1]++;
          if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.head_o.fault_hi) begin
            ifault_fault_res[g+1]++;
            ifault_fault_load[g+1][load_kind]++;
          end
        end else if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.straddle) begin
          ifault_strad_two[g+1]++;
          if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.head_o.fault_hi)
            ifault_fault_two[g+1]++;
        end
      end
      if (!u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.flush_i) begin
        if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.rem0_to_res)
          load_kind = u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.pop_i ?
              IfaultLoadPop : IfaultLoadHead;
        else if (u_tb.u_dut.u_cmp.u_fetch.u_fe.g_hart[g].u_buf.wr_to_res)
          load_kind = IfaultLoadWrite;
      end
    end
  end
end
