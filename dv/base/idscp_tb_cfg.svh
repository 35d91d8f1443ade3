// idscp_tb_cfg.svh: configuration selected for a testbench build.
// IDSCP_TB_CFG is the bring-up configuration when the build defines IDSCP_BRINGUP_MIN and the
// main server configuration otherwise. Testbenches pass it as the Cfg parameter of the DUT.
`ifndef IDSCP_TB_CFG_SVH
`define IDSCP_TB_CFG_SVH

`ifdef IDSCP_BRINGUP_MIN
`define IDSCP_TB_CFG idscp_cfg_pkg::CfgBringupMin
`else
`define IDSCP_TB_CFG idscp_cfg_pkg::CfgServerMain
`endif

`endif
