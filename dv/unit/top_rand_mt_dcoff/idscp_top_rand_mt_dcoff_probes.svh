// idscp_top_rand_mt_dcoff_probes: probe of the top-level test top_rand_mt_dcoff
// (idscp_top_rand_mt_dcoff_test). Included in the module tb_top_tests, whose harness instance is
// u_tb: the status block's D-cache enable output as the compute core receives it.

logic dcoff_dc_enable;
assign dcoff_dc_enable = u_tb.u_dut.dc_enable;
