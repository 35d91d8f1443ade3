# GENERATED FILE, do not edit: port budgets of the bring-up layout parts, read by
# syn/idscp.sdc. Written by syn/gen_budgets.tcl (make budgets) from the assembled complex: the
# top level of make synth SYNTH_TOP=idscp_top_bringup_min with the parts' netlists of
# make pnr-synth.<part>, sources at revision 64e99a453b6b.
# Regenerate after an RTL change of a part's ports or timing: make synth
# SYNTH_TOP=idscp_top_bringup_min, make pnr-synth.<part> for every part of make pnr, make budgets.
# Each entry: {input|output <maximum delay, ps, relative to clk_core_io> <port bits>}. For
# every net between two parts the driver's output delay and each receiver's input delay add up
# to the period (2500 ps); syn/gen_budgets.tcl gives the method.
# 22828 port bits on 11499 nets; input delays 0..2210 ps, output
# delays 0..2156 ps; 4200 nets with no timed path at the floor (0 ps);
# 6342 timed nets between two parts: the driving side has 344..2210 ps from the
# clock edge to its output, the receiving side 290..2156 ps from its input to the edge.
# Check (each part's netlist alone with these budgets, slow corner, before
# placement, worst slack ps):
#   idscp_cc_core        setup    157.96  hold     -7.61
#   idscp_cmp_fetch      setup    163.78  hold    -14.74
#   idscp_cp_top         setup    155.75  hold     20.73
#   idscp_dc_top         setup    166.97  hold     -2.51
#   idscp_tcm_top        setup    142.06  hold    -13.29
#   idscp_tcm_port_mux   setup    121.70  hold     25.68
#   idscp_rb_fabric      setup    587.85  hold     22.27
#   idscp_rc_top         setup    165.52  hold     -2.94
#   idscp_ctq_top        setup    277.99  hold     -9.21
#   idscp_wdt_top        setup    893.59  hold     -7.49
#   idscp_emu_top        setup    196.91  hold     -9.21
#   idscp_intc_top       setup    798.72  hold     -5.18
#   idscp_rb_status      setup    614.53  hold     -1.65
#   idscp_axim_top       setup    223.38  hold     -8.34
#   idscp_axis_top       setup    129.68  hold     35.54
#   idscp_dm_top         setup    144.73  hold     11.91
#   idscp_reset_sync     setup    119.90  hold     67.23
set idscp_budget_parts {
  idscp_cc_core
  idscp_cmp_fetch
  idscp_cp_top
  idscp_dc_top
  idscp_tcm_top
  idscp_tcm_port_mux
  idscp_rb_fabric
  idscp_rc_top
  idscp_ctq_top
  idscp_wdt_top
  idscp_emu_top
  idscp_intc_top
  idscp_rb_status
  idscp_axim_top
  idscp_axis_top
  idscp_dm_top
  idscp_reset_sync
}
set idscp_budgets {}
dict set idscp_budgets idscp_cc_core {
  {input 0 {dbg_trig_i[0] dbg_trig_i[1] dbg_trig_i[70] dbg_trig_i[71] dbg_trig_i[140]
      dbg_trig_i[141] dbg_trig_i[210] dbg_trig_i[211] dmem_rsp_i[0] dmem_rsp_i[3]
      dmem_rsp_i[68] dmem_rsp_i[69] dmem_rsp_i[70] dmem_rsp_i[71] dmem_rsp_i[72] dmem_rsp_i[73]
      dmem_rsp_i[74] dmem_rsp_i[75] dmem_rsp_i[76] dmem_rsp_i[77] dmem_rsp_i[78] dtcm_rsp_i[0]
      dtcm_rsp_i[1] dtcm_rsp_i[2] dtcm_rsp_i[3] dtcm_rsp_i[4] hpm_ext_i[0] hpm_ext_i[1]
      hpm_ext_i[2] hpm_ext_i[3] hpm_ext_i[4] hpm_ext_i[5] imem_rsp_i[0] imem_rsp_i[3]
      imem_rsp_i[68] imem_rsp_i[69] imem_rsp_i[70] imem_rsp_i[71] imem_rsp_i[72] imem_rsp_i[73]
      imem_rsp_i[74] imem_rsp_i[75] imem_rsp_i[76] imem_rsp_i[77] imem_rsp_i[78] itcm_rsp_i[0]
      itcm_rsp_i[1] itcm_rsp_i[2] itcm_rsp_i[3] itcm_rsp_i[4] itcm_rsp_valid_i}}
  {input 693 {rbs_rsp_valid_i}}
  {input 702 {dbg_req_i[49]}}
  {input 781 {dmem_rsp_valid_i}}
  {input 782 {dtcm_rsp_i[5] dtcm_rsp_i[6] dtcm_rsp_valid_i}}
  {input 795 {rbp_rsp_valid_i}}
  {input 799 {rbs_rsp_i[0]}}
  {input 843 {rbp_rsp_i[0]}}
  {input 858 {dmem_rsp_i[1]}}
  {input 859 {dmem_rsp_i[2]}}
  {input 886 {imem_rsp_valid_i}}
  {input 927 {dtcm_rsp_i[62] dtcm_rsp_i[70] rbs_req_ready_i}}
  {input 928 {dtcm_rsp_i[54]}}
  {input 930 {rbs_rsp_i[32]}}
  {input 931 {dtcm_rsp_i[30] dtcm_rsp_i[38] dtcm_rsp_i[46] rbs_rsp_i[24]}}
  {input 943 {dtcm_rsp_i[22]}}
  {input 944 {rbs_rsp_i[16]}}
  {input 947 {dtcm_rsp_i[14]}}
  {input 956 {rbs_rsp_i[8]}}
  {input 968 {dtcm_rsp_i[63] dtcm_rsp_i[64] dtcm_rsp_i[65] dtcm_rsp_i[66] dtcm_rsp_i[67]
      dtcm_rsp_i[68] dtcm_rsp_i[69]}}
  {input 969 {dmem_rsp_i[27] dmem_rsp_i[35] rbs_rsp_i[26]}}
  {input 970 {rbp_req_ready_i rbs_rsp_i[25] rbs_rsp_i[27] rbs_rsp_i[28] rbs_rsp_i[29]
      rbs_rsp_i[30] rbs_rsp_i[31]}}
  {input 975 {rbp_rsp_i[24]}}
  {input 977 {rbp_rsp_i[32]}}
  {input 980 {dtcm_rsp_i[55] dtcm_rsp_i[56] dtcm_rsp_i[57] dtcm_rsp_i[58] dtcm_rsp_i[59]
      dtcm_rsp_i[60]}}
  {input 981 {dtcm_rsp_i[61] itcm_raw_valid_i}}
  {input 983 {dtcm_rsp_i[23] dtcm_rsp_i[24] dtcm_rsp_i[25] dtcm_rsp_i[26] dtcm_rsp_i[27]
      dtcm_rsp_i[28] dtcm_rsp_i[31] dtcm_rsp_i[32] dtcm_rsp_i[33] dtcm_rsp_i[34] dtcm_rsp_i[35]
      dtcm_rsp_i[36]}}
  {input 984 {dtcm_rsp_i[29] dtcm_rsp_i[37] rbs_rsp_i[17] rbs_rsp_i[18] rbs_rsp_i[19]
      rbs_rsp_i[20] rbs_rsp_i[21] rbs_rsp_i[22] rbs_rsp_i[23]}}
  {input 990 {rbp_rsp_i[8]}}
  {input 993 {rbp_rsp_i[16]}}
  {input 995 {dbg_req_i[48]}}
  {input 1001 {dtcm_rsp_i[47] dtcm_rsp_i[48] dtcm_rsp_i[49] dtcm_rsp_i[50] dtcm_rsp_i[51]
      dtcm_rsp_i[52] dtcm_rsp_i[53]}}
  {input 1007 {rbs_rsp_i[9] rbs_rsp_i[10] rbs_rsp_i[11] rbs_rsp_i[12] rbs_rsp_i[13]
      rbs_rsp_i[14] rbs_rsp_i[15]}}
  {input 1010 {dmem_rsp_i[19]}}
  {input 1012 {dtcm_rsp_i[39] dtcm_rsp_i[40] dtcm_rsp_i[41] dtcm_rsp_i[42] dtcm_rsp_i[43]
      dtcm_rsp_i[44] dtcm_rsp_i[45]}}
  {input 1013 {dmem_rsp_i[59] dmem_rsp_i[67] imem_rsp_i[22]}}
  {input 1014 {dtcm_rsp_i[7] dtcm_rsp_i[8] dtcm_rsp_i[9] dtcm_rsp_i[10] dtcm_rsp_i[11]
      dtcm_rsp_i[12] dtcm_rsp_i[13]}}
  {input 1016 {dtcm_rsp_i[15] dtcm_rsp_i[16] dtcm_rsp_i[17] dtcm_rsp_i[18] dtcm_rsp_i[19]
      dtcm_rsp_i[20] dtcm_rsp_i[21]}}
  {input 1019 {rbp_rsp_i[28] rbp_rsp_i[30]}}
  {input 1020 {dmem_rsp_i[51] rbp_rsp_i[27]}}
  {input 1021 {rbp_rsp_i[31]}}
  {input 1022 {dmem_rsp_i[20] dmem_rsp_i[21] dmem_rsp_i[22] dmem_rsp_i[23] dmem_rsp_i[24]
      dmem_rsp_i[25] rbp_rsp_i[25]}}
  {input 1023 {dmem_rsp_i[26] rbp_rsp_i[29]}}
  {input 1024 {dmem_rsp_i[11]}}
  {input 1025 {rbp_rsp_i[17] rbp_rsp_i[18] rbp_rsp_i[21] rbp_rsp_i[22] rbp_rsp_i[26]}}
  {input 1026 {rbp_rsp_i[23]}}
  {input 1027 {imem_rsp_i[10]}}
  {input 1028 {imem_rsp_i[27] mtime_i[61] rbp_rsp_i[19]}}
  {input 1029 {imem_rsp_i[14]}}
  {input 1030 {imem_rsp_i[11] mtime_i[33] rbp_rsp_i[20]}}
  {input 1032 {imem_rsp_i[30]}}
  {input 1033 {imem_rsp_i[54] mtime_i[62]}}
  {input 1035 {dmem_rsp_i[43] imem_rsp_i[42]}}
  {input 1036 {imem_rsp_i[5]}}
  {input 1037 {imem_rsp_i[59]}}
  {input 1041 {dmem_rsp_i[28] dmem_rsp_i[29] dmem_rsp_i[30] imem_rsp_i[62] mtime_i[34]}}
  {input 1042 {dmem_rsp_i[31] dmem_rsp_i[32] dmem_rsp_i[33] dmem_rsp_i[34] imem_rsp_i[58]}}
  {input 1044 {mtime_i[1]}}
  {input 1045 {imem_rsp_i[13] imem_rsp_i[36] imem_rsp_i[38] rbs_rsp_i[1] rbs_rsp_i[2]
      rbs_rsp_i[3] rbs_rsp_i[4] rbs_rsp_i[5] rbs_rsp_i[6] rbs_rsp_i[7]}}
  {input 1046 {imem_rsp_i[29] imem_rsp_i[34]}}
  {input 1047 {mtime_i[29]}}
  {input 1048 {mtime_i[39]}}
  {input 1049 {imem_rsp_i[46]}}
  {input 1050 {mtime_i[63]}}
  {input 1051 {dmem_rsp_i[61] imem_rsp_i[52]}}
  {input 1052 {dmem_rsp_i[60] dmem_rsp_i[62] dmem_rsp_i[63] dmem_rsp_i[64] dmem_rsp_i[65]
      dmem_rsp_i[66] imem_rsp_i[43] imem_rsp_i[61] mtime_i[54]}}
  {input 1053 {imem_rsp_i[53] rbp_rsp_i[2] rbp_rsp_i[4] rbp_rsp_i[5]}}
  {input 1054 {rbp_rsp_i[10] rbp_rsp_i[11] rbp_rsp_i[12] rbp_rsp_i[14]}}
  {input 1055 {imem_rsp_i[6] mtime_i[5] mtime_i[7] mtime_i[53] rbp_rsp_i[7]}}
  {input 1056 {imem_rsp_i[26] imem_rsp_i[35] imem_rsp_i[37] mtime_i[35] rbp_rsp_i[1]
      rbp_rsp_i[6]}}
  {input 1057 {imem_rsp_i[33] mtime_i[2] mtime_i[44] rbp_rsp_i[13] rbp_rsp_i[15]}}
  {input 1058 {rbp_rsp_i[3]}}
  {input 1059 {imem_rsp_i[55] mtime_i[22] mtime_i[59]}}
  {input 1060 {mtime_i[9] rbp_rsp_i[9]}}
  {input 1061 {imem_rsp_i[45] mtime_i[21]}}
  {input 1062 {mtime_i[0] mtime_i[14]}}
  {input 1064 {mtime_i[15] mtime_i[31]}}
  {input 1065 {imem_rsp_i[56] mtime_i[3] mtime_i[12] mtime_i[13] mtime_i[27]}}
  {input 1066 {dmem_rsp_i[52] dmem_rsp_i[53] dmem_rsp_i[54] dmem_rsp_i[55] dmem_rsp_i[56]
      dmem_rsp_i[57]}}
  {input 1067 {dmem_rsp_i[58] mtime_i[41] mtime_i[46]}}
  {input 1068 {imem_rsp_i[7] imem_rsp_i[20] mtime_i[47]}}
  {input 1069 {dmem_rsp_i[8] dmem_rsp_i[9] dmem_rsp_i[10]}}
  {input 1070 {dmem_rsp_i[4] dmem_rsp_i[5] dmem_rsp_i[6] dmem_rsp_i[7] imem_rsp_i[63]
      mtime_i[16]}}
  {input 1071 {imem_rsp_i[8] imem_rsp_i[28] imem_rsp_i[39] mtime_i[30] mtime_i[32]}}
  {input 1072 {imem_rsp_i[23] imem_rsp_i[51] mtime_i[42]}}
  {input 1073 {imem_rsp_i[12]}}
  {input 1075 {imem_rsp_i[31] imem_rsp_i[48] mtime_i[37] mtime_i[48]}}
  {input 1076 {imem_rsp_i[19] imem_rsp_i[24] mtime_i[36]}}
  {input 1077 {imem_rsp_i[66] mtime_i[23]}}
  {input 1078 {imem_rsp_i[40] mtime_i[55]}}
  {input 1079 {dmem_rsp_i[12] dmem_rsp_i[13] dmem_rsp_i[14] dmem_rsp_i[15] dmem_rsp_i[16]
      dmem_rsp_i[17] dmem_rsp_i[18] imem_rsp_i[21] mtime_i[8]}}
  {input 1080 {imem_rsp_i[4] imem_rsp_i[49] imem_rsp_i[67] mtime_i[18]}}
  {input 1081 {imem_rsp_i[17] imem_rsp_i[65] mtime_i[26] mtime_i[40] mtime_i[43] mtime_i[52]}}
  {input 1083 {imem_rsp_i[25] imem_rsp_i[47] imem_rsp_i[60] mtime_i[19] mtime_i[20] mtime_i[45]}}
  {input 1084 {imem_rsp_i[16] imem_rsp_i[18] mtime_i[10]}}
  {input 1085 {imem_rsp_i[15]}}
  {input 1086 {imem_rsp_i[9]}}
  {input 1087 {mtime_i[60]}}
  {input 1088 {dmem_rsp_i[36] dmem_rsp_i[37] mtime_i[24]}}
  {input 1089 {dmem_rsp_i[44] dmem_rsp_i[45] dmem_rsp_i[46] dmem_rsp_i[47] dmem_rsp_i[48]
      dmem_rsp_i[49] dmem_rsp_i[50] mtime_i[57]}}
  {input 1090 {mtime_i[56]}}
  {input 1091 {dtcm_raw_rdata_i[47]}}
  {input 1093 {dtcm_raw_rdata_i[23] mtime_i[17] mtime_i[58]}}
  {input 1094 {mtime_i[6] mtime_i[28]}}
  {input 1097 {mtime_i[38]}}
  {input 1098 {imem_rsp_i[32] mtime_i[50]}}
  {input 1099 {dtcm_raw_rdata_i[55]}}
  {input 1101 {dbg_trig_i[262]}}
  {input 1103 {dbg_trig_i[110] dbg_trig_i[252]}}
  {input 1104 {dbg_trig_i[104] imem_rsp_i[50]}}
  {input 1105 {dbg_trig_i[111] dbg_trig_i[190] dbg_trig_i[202] dtcm_raw_rdata_i[39] mtime_i[4]
      mtime_i[25]}}
  {input 1106 {dbg_trig_i[196] dbg_trig_i[200] dbg_trig_i[247]}}
  {input 1107 {dbg_trig_i[123] dbg_trig_i[189] dbg_trig_i[193] dbg_trig_i[198]
      dtcm_raw_rdata_i[63]}}
  {input 1108 {dbg_trig_i[124] dbg_trig_i[191] dtcm_raw_rdata_i[31] imem_rsp_i[41]
      imem_rsp_i[57]}}
  {input 1109 {dbg_trig_i[118] dbg_trig_i[125] dbg_trig_i[133] dbg_trig_i[176] dbg_trig_i[181]
      dbg_trig_i[192] dbg_trig_i[197] dbg_trig_i[203] mtime_i[51]}}
  {input 1110 {dbg_trig_i[195] dbg_trig_i[201] dbg_trig_i[266] imem_rsp_i[64]}}
  {input 1111 {dbg_trig_i[194] dbg_trig_i[205] dbg_trig_i[246] dbg_trig_i[260] dbg_trig_i[270]
      imem_rsp_i[44] mtime_i[11]}}
  {input 1112 {dbg_trig_i[271] mtime_i[49]}}
  {input 1113 {dbg_trig_i[182] dbg_trig_i[249] dmem_rsp_i[38] dmem_rsp_i[39] dmem_rsp_i[40]
      dmem_rsp_i[41] dmem_rsp_i[42]}}
  {input 1114 {dbg_trig_i[177] dbg_trig_i[256] dbg_trig_i[257] dbg_trig_i[265] dbg_trig_i[267]}}
  {input 1115 {dbg_trig_i[248] dbg_trig_i[263] dbg_trig_i[269] dbg_trig_i[273]}}
  {input 1116 {dbg_trig_i[258] dbg_trig_i[268]}}
  {input 1117 {dbg_trig_i[251] dbg_trig_i[255] dbg_trig_i[274] dbg_trig_i[275]}}
  {input 1118 {dbg_trig_i[244] dbg_trig_i[245] dbg_trig_i[253] dbg_trig_i[261]}}
  {input 1119 {dbg_trig_i[250] dbg_trig_i[264]}}
  {input 1120 {dbg_trig_i[230] dbg_trig_i[259]}}
  {input 1121 {dbg_trig_i[215]}}
  {input 1122 {dbg_trig_i[109] dtcm_raw_rdata_i[15]}}
  {input 1123 {dbg_trig_i[114] dbg_trig_i[220]}}
  {input 1124 {dbg_trig_i[72] dbg_trig_i[78] itcm_raw_rdata_i[38]}}
  {input 1125 {dbg_trig_i[79] dbg_trig_i[107] dbg_trig_i[158] itcm_raw_rdata_i[50]}}
  {input 1126 {dbg_trig_i[121] dbg_trig_i[128] dbg_trig_i[164] dbg_trig_i[170] dbg_trig_i[178]}}
  {input 1127 {dbg_trig_i[129] dbg_trig_i[132] dbg_trig_i[157] dbg_trig_i[159] dbg_trig_i[168]
      itcm_raw_rdata_i[18]}}
  {input 1128 {dbg_trig_i[92] dbg_trig_i[101] dbg_trig_i[127] dbg_trig_i[166]}}
  {input 1129 {dbg_trig_i[93] dbg_trig_i[160] dbg_trig_i[165] dbg_trig_i[171] dbg_trig_i[174]
      dbg_trig_i[199] itcm_raw_rdata_i[55]}}
  {input 1130 {dbg_trig_i[86] dbg_trig_i[91] dbg_trig_i[144] dbg_trig_i[169] dbg_trig_i[180]
      dbg_trig_i[214] dbg_trig_i[234] itcm_raw_rdata_i[58]}}
  {input 1131 {dbg_trig_i[134] dbg_trig_i[145] dbg_trig_i[162] dbg_trig_i[228] dbg_trig_i[238]}}
  {input 1132 {dbg_trig_i[179] dbg_trig_i[183] dbg_trig_i[184] dbg_trig_i[217] dbg_trig_i[239]}}
  {input 1133 {dbg_trig_i[150] dbg_trig_i[161] dbg_trig_i[173] dbg_trig_i[224]}}
  {input 1134 {dbg_trig_i[185] dbg_trig_i[186] dbg_trig_i[225] dbg_trig_i[233] dbg_trig_i[235]
      dbg_trig_i[241]}}
  {input 1135 {dbg_trig_i[120] dbg_trig_i[149] dbg_trig_i[163] dbg_trig_i[188] dbg_trig_i[216]
      dbg_trig_i[231] dbg_trig_i[237]}}
  {input 1136 {dbg_trig_i[226] dbg_trig_i[236] dbg_trig_i[254]}}
  {input 1137 {dbg_trig_i[105] dbg_trig_i[212] dbg_trig_i[219] dbg_trig_i[229]
      itcm_raw_rdata_i[34]}}
  {input 1138 {dbg_trig_i[187] dbg_trig_i[204] dbg_trig_i[221] dbg_trig_i[232] dbg_trig_i[243]
      dbg_trig_i[272]}}
  {input 1139 {dbg_trig_i[175] dbg_trig_i[218] dbg_trig_i[223]}}
  {input 1140 {dbg_trig_i[119] dbg_trig_i[242] itcm_raw_rdata_i[23]}}
  {input 1141 {dbg_trig_i[35] dbg_trig_i[135] dbg_trig_i[227] itcm_raw_rdata_i[6]}}
  {input 1142 {dbg_trig_i[36] dbg_trig_i[213] dtcm_raw_rdata_i[7] itcm_raw_rdata_i[49]}}
  {input 1143 {dbg_trig_i[82]}}
  {input 1144 {dbg_trig_i[102]}}
  {input 1145 {dbg_trig_i[115]}}
  {input 1146 {dbg_trig_i[41] dbg_trig_i[42] dbg_trig_i[77] dbg_trig_i[89] dbg_trig_i[100]
      dtcm_raw_rdata_i[49] dtcm_raw_rdata_i[53] itcm_raw_rdata_i[26]}}
  {input 1147 {dbg_trig_i[37] dbg_trig_i[106] dbg_trig_i[146] itcm_raw_rdata_i[51]}}
  {input 1148 {dbg_trig_i[51] dbg_trig_i[57] dbg_trig_i[75] dbg_trig_i[97] itcm_raw_rdata_i[1]
      itcm_raw_rdata_i[54]}}
  {input 1149 {dbg_trig_i[49] dbg_trig_i[63] dbg_trig_i[88] dbg_trig_i[95] dbg_trig_i[96]
      dbg_trig_i[112] dbg_trig_i[113] dbg_trig_i[167]}}
  {input 1150 {dbg_trig_i[59] dbg_trig_i[60] dbg_trig_i[122] dbg_trig_i[142] dbg_trig_i[148]
      itcm_raw_rdata_i[42]}}
  {input 1151 {dbg_trig_i[38] dbg_trig_i[116] dbg_trig_i[131] dbg_trig_i[154] dbg_trig_i[209]}}
  {input 1152 {dbg_trig_i[50] dbg_trig_i[52] dbg_trig_i[61] dbg_trig_i[117] dbg_trig_i[147]
      dbg_trig_i[151]}}
  {input 1153 {dbg_trig_i[34] dbg_trig_i[152]}}
  {input 1154 {dbg_trig_i[54] dbg_trig_i[153] itcm_raw_rdata_i[39]}}
  {input 1155 {dbg_trig_i[126] dbg_trig_i[222]}}
  {input 1156 {dbg_trig_i[108] dbg_trig_i[130] dbg_trig_i[156] itcm_raw_rdata_i[10]}}
  {input 1157 {dbg_trig_i[103] dbg_trig_i[240] dbg_trig_i[279] itcm_raw_rdata_i[7]
      itcm_raw_rdata_i[48]}}
  {input 1158 {dbg_trig_i[44] dbg_trig_i[64] dbg_trig_i[73] itcm_raw_rdata_i[32]}}
  {input 1159 {dbg_trig_i[39] dbg_trig_i[47] dbg_trig_i[143]}}
  {input 1160 {dbg_trig_i[40] dbg_trig_i[46] dbg_trig_i[48] dbg_trig_i[87] dbg_trig_i[155]
      dbg_trig_i[172] dtcm_raw_rdata_i[52]}}
  {input 1161 {dbg_trig_i[43] dbg_trig_i[45] dbg_trig_i[65] itcm_raw_rdata_i[57]}}
  {input 1162 {dbg_trig_i[3] dbg_trig_i[4] itcm_raw_rdata_i[59]}}
  {input 1163 {dtcm_raw_rdata_i[54] itcm_raw_rdata_i[35] itcm_raw_rdata_i[41]}}
  {input 1164 {dbg_trig_i[17] dbg_trig_i[19] dtcm_raw_rdata_i[48]}}
  {input 1165 {dbg_trig_i[10] dbg_trig_i[137] dtcm_raw_rdata_i[17]}}
  {input 1166 {dbg_trig_i[9] dbg_trig_i[55] dbg_trig_i[58] dbg_trig_i[83] dtcm_raw_rdata_i[56]}}
  {input 1167 {dbg_trig_i[20] dbg_trig_i[53] dbg_trig_i[74] itcm_raw_rdata_i[36]
      itcm_raw_rdata_i[52]}}
  {input 1168 {dbg_trig_i[25] dbg_trig_i[29] dbg_trig_i[31] dbg_trig_i[56] dbg_trig_i[62]
      itcm_raw_rdata_i[2] itcm_raw_rdata_i[33]}}
  {input 1169 {dbg_trig_i[22] dbg_trig_i[28] dbg_trig_i[80] dbg_trig_i[81] dbg_trig_i[90]
      dbg_trig_i[208]}}
  {input 1170 {dbg_trig_i[27] itcm_raw_rdata_i[47]}}
  {input 1171 {dbg_trig_i[6] dbg_trig_i[138] dtcm_raw_rdata_i[21]}}
  {input 1172 {dbg_trig_i[5] dbg_trig_i[18] dbg_trig_i[99] dbg_trig_i[139] itcm_raw_rdata_i[9]
      itcm_raw_rdata_i[30]}}
  {input 1173 {dbg_trig_i[33] dbg_trig_i[207]}}
  {input 1174 {dbg_trig_i[2] dbg_trig_i[85] dtcm_raw_rdata_i[61] dtcm_raw_rdata_i[62]}}
  {input 1175 {dtcm_raw_rdata_i[20] dtcm_raw_rdata_i[34] dtcm_raw_rdata_i[35]
      dtcm_raw_rdata_i[60]}}
  {input 1176 {dbg_trig_i[16]}}
  {input 1177 {dbg_trig_i[98] dtcm_raw_rdata_i[24] itcm_raw_rdata_i[44] itcm_raw_rdata_i[56]}}
  {input 1178 {dbg_trig_i[84] dtcm_raw_rdata_i[41] dtcm_raw_rdata_i[46] itcm_raw_rdata_i[62]}}
  {input 1179 {dbg_trig_i[94] dtcm_raw_rdata_i[16] dtcm_raw_rdata_i[22] dtcm_raw_rdata_i[33]}}
  {input 1180 {dbg_trig_i[76] dtcm_raw_rdata_i[36] dtcm_raw_rdata_i[38] dtcm_raw_rdata_i[58]
      itcm_raw_rdata_i[25]}}
  {input 1181 {dtcm_raw_rdata_i[51] dtcm_raw_rdata_i[57] itcm_raw_rdata_i[63]}}
  {input 1182 {dbg_trig_i[12] dbg_trig_i[69] dtcm_raw_rdata_i[45] itcm_raw_rdata_i[24]
      itcm_raw_rdata_i[31] itcm_raw_rdata_i[45] itcm_raw_rdata_i[61]}}
  {input 1183 {dtcm_raw_rdata_i[32] dtcm_raw_rdata_i[44] dtcm_raw_rdata_i[59]}}
  {input 1184 {dbg_trig_i[8] dbg_trig_i[15] dbg_trig_i[32] dtcm_raw_rdata_i[26]
      dtcm_raw_rdata_i[42] dtcm_raw_rdata_i[43] itcm_raw_rdata_i[3] itcm_raw_rdata_i[29]}}
  {input 1185 {dbg_trig_i[11] dtcm_raw_rdata_i[50] itcm_raw_rdata_i[19] itcm_raw_rdata_i[43]}}
  {input 1186 {dbg_trig_i[13] dbg_trig_i[278]}}
  {input 1187 {dbg_trig_i[7] dbg_trig_i[14] dbg_trig_i[30] dbg_trig_i[277] dtcm_raw_rdata_i[27]
      itcm_raw_rdata_i[22]}}
  {input 1188 {dtcm_raw_rdata_i[10] dtcm_raw_rdata_i[11] itcm_raw_rdata_i[4]}}
  {input 1189 {dbg_trig_i[26]}}
  {input 1190 {dtcm_raw_rdata_i[2] dtcm_raw_rdata_i[29] dtcm_raw_rdata_i[30]}}
  {input 1191 {dbg_trig_i[21] dbg_trig_i[23] dbg_trig_i[67] dtcm_raw_rdata_i[28]}}
  {input 1192 {itcm_raw_rdata_i[0] itcm_raw_rdata_i[27]}}
  {input 1193 {dbg_trig_i[24] dtcm_raw_rdata_i[3]}}
  {input 1195 {dtcm_raw_rdata_i[40]}}
  {input 1196 {dbg_trig_i[68]}}
  {input 1197 {dtcm_raw_rdata_i[19] dtcm_raw_rdata_i[25] itcm_raw_rdata_i[17]
      itcm_raw_rdata_i[53]}}
  {input 1198 {dtcm_raw_rdata_i[18]}}
  {input 1199 {itcm_raw_rdata_i[15]}}
  {input 1200 {dtcm_raw_rdata_i[37] itcm_raw_rdata_i[16]}}
  {input 1201 {dtcm_raw_rdata_i[14]}}
  {input 1202 {dtcm_raw_rdata_i[9]}}
  {input 1203 {itcm_raw_rdata_i[20]}}
  {input 1205 {dbg_trig_i[276] itcm_raw_rdata_i[46]}}
  {input 1206 {dbg_trig_i[206] dtcm_raw_rdata_i[13]}}
  {input 1207 {dtcm_raw_rdata_i[12] itcm_raw_rdata_i[21]}}
  {input 1210 {itcm_raw_rdata_i[14]}}
  {input 1212 {itcm_raw_rdata_i[11] itcm_raw_rdata_i[13] itcm_raw_rdata_i[60]}}
  {input 1214 {dbg_req_i[46]}}
  {input 1215 {itcm_raw_rdata_i[12]}}
  {input 1216 {itcm_raw_rdata_i[8]}}
  {input 1217 {itcm_raw_rdata_i[37] itcm_rsp_i[5] itcm_rsp_i[6]}}
  {input 1219 {dtcm_raw_rdata_i[8]}}
  {input 1220 {itcm_raw_rdata_i[5]}}
  {input 1225 {itcm_raw_rdata_i[28]}}
  {input 1228 {dtcm_raw_rdata_i[0] dtcm_raw_rdata_i[1]}}
  {input 1229 {itcm_raw_rdata_i[40]}}
  {input 1230 {dtcm_raw_rdata_i[6]}}
  {input 1232 {dtcm_raw_rdata_i[4]}}
  {input 1239 {dbg_trig_i[66] dbg_trig_i[136]}}
  {input 1249 {dbg_req_i[47] dtcm_raw_rdata_i[5]}}
  {input 1251 {itcm_rsp_i[8] itcm_rsp_i[23] itcm_rsp_i[25] itcm_rsp_i[30] itcm_rsp_i[32]
      itcm_rsp_i[33] itcm_rsp_i[34] itcm_rsp_i[35] itcm_rsp_i[36] itcm_rsp_i[37] itcm_rsp_i[38]
      itcm_rsp_i[40] itcm_rsp_i[45] itcm_rsp_i[47] itcm_rsp_i[48] itcm_rsp_i[49] itcm_rsp_i[56]
      itcm_rsp_i[57] itcm_rsp_i[58] itcm_rsp_i[59] itcm_rsp_i[62] itcm_rsp_i[63] itcm_rsp_i[64]
      itcm_rsp_i[65] itcm_rsp_i[66] itcm_rsp_i[68] itcm_rsp_i[69] itcm_rsp_i[70]}}
  {input 1260 {itcm_rsp_i[7] itcm_rsp_i[9] itcm_rsp_i[10] itcm_rsp_i[11] itcm_rsp_i[12]
      itcm_rsp_i[13] itcm_rsp_i[14] itcm_rsp_i[15] itcm_rsp_i[16] itcm_rsp_i[17] itcm_rsp_i[18]
      itcm_rsp_i[19] itcm_rsp_i[20] itcm_rsp_i[21] itcm_rsp_i[22] itcm_rsp_i[24] itcm_rsp_i[26]
      itcm_rsp_i[27] itcm_rsp_i[28] itcm_rsp_i[29] itcm_rsp_i[31] itcm_rsp_i[39] itcm_rsp_i[41]
      itcm_rsp_i[42] itcm_rsp_i[43] itcm_rsp_i[44] itcm_rsp_i[46] itcm_rsp_i[50] itcm_rsp_i[51]
      itcm_rsp_i[52] itcm_rsp_i[53] itcm_rsp_i[54] itcm_rsp_i[55] itcm_rsp_i[60] itcm_rsp_i[61]
      itcm_rsp_i[67]}}
  {input 1262 {dbg_req_i[31]}}
  {input 1268 {dbg_req_i[1] dbg_req_i[6] dbg_req_i[7] dbg_req_i[8] dbg_req_i[9] dbg_req_i[10]
      dbg_req_i[11] dbg_req_i[13] dbg_req_i[14] dbg_req_i[15] dbg_req_i[16] dbg_req_i[17]
      dbg_req_i[18] dbg_req_i[19] dbg_req_i[20] dbg_req_i[21] dbg_req_i[22] dbg_req_i[23]
      dbg_req_i[24] dbg_req_i[25] dbg_req_i[26] dbg_req_i[27] dbg_req_i[28] dbg_req_i[29]
      dbg_req_i[30] dbg_req_i[33] dbg_req_i[35] dbg_req_i[36] dbg_req_i[37] dbg_req_i[38]
      dbg_req_i[39] dbg_req_i[40] dbg_req_i[41] dbg_req_i[42] dbg_req_i[43]}}
  {input 1269 {dbg_req_i[0] dbg_req_i[2] dbg_req_i[4] dbg_req_i[5] dbg_req_i[32] dbg_req_i[34]
      dbg_req_i[44]}}
  {input 1271 {dbg_req_i[3] dbg_req_i[12]}}
  {input 1273 {dbg_req_i[45] itcm_raw_syn_i}}
  {input 1281 {imem_rsp_i[1] imem_rsp_i[2]}}
  {input 1283 {fetch_enable_i}}
  {input 1363 {dtcm_raw_valid_i}}
  {input 1488 {dtcm_req_ready_i}}
  {input 1587 {imem_req_ready_i}}
  {input 1645 {dtcm_raw_syn_i}}
  {input 1737 {itcm_req_ready_i}}
  {input 1807 {dmem_req_ready_i}}
  {output 0 {dmem_req_o[0] dmem_req_o[1] dmem_req_o[74] dmem_req_o[78] dmem_req_o[112]
      dmem_req_o[113] dmem_req_o[114] dmem_req_o[115] dmem_req_o[116] dmem_req_o[117]
      dmem_req_o[118] dmem_req_o[119] dmem_req_o[120] dmem_req_o[121] dtcm_req_o[0]
      dtcm_req_o[1] dtcm_req_o[2] dtcm_req_o[3] dtcm_req_o[76] dtcm_req_o[77] dtcm_req_o[78]
      dtcm_req_o[79] dtcm_req_o[81] dtcm_req_o[82] dtcm_req_o[83] dtcm_req_o[84]
      dtcm_req_o[115] dtcm_req_o[116] dtcm_req_o[117] dtcm_req_o[118] dtcm_req_o[119] err_o[0]
      err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7] err_o[8] err_o[9]
      err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16] err_o[17] err_o[18]
      err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25] err_o[26] err_o[27]
      err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34] err_o[35] err_o[36]
      err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43] err_o[44] err_o[45]
      err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51] err_o[52] err_o[53] err_o[54]
      err_o[55] err_o[56] err_o[57] imem_req_o[0] imem_req_o[1] imem_req_o[2] imem_req_o[3]
      imem_req_o[4] imem_req_o[5] imem_req_o[6] imem_req_o[7] imem_req_o[8] imem_req_o[9]
      imem_req_o[10] imem_req_o[11] imem_req_o[12] imem_req_o[13] imem_req_o[14] imem_req_o[15]
      imem_req_o[16] imem_req_o[17] imem_req_o[18] imem_req_o[19] imem_req_o[20] imem_req_o[21]
      imem_req_o[22] imem_req_o[23] imem_req_o[24] imem_req_o[25] imem_req_o[26] imem_req_o[27]
      imem_req_o[28] imem_req_o[29] imem_req_o[30] imem_req_o[31] imem_req_o[32] imem_req_o[33]
      imem_req_o[34] imem_req_o[35] imem_req_o[36] imem_req_o[37] imem_req_o[38] imem_req_o[39]
      imem_req_o[40] imem_req_o[41] imem_req_o[42] imem_req_o[43] imem_req_o[44] imem_req_o[45]
      imem_req_o[46] imem_req_o[47] imem_req_o[48] imem_req_o[49] imem_req_o[50] imem_req_o[51]
      imem_req_o[52] imem_req_o[53] imem_req_o[54] imem_req_o[55] imem_req_o[56] imem_req_o[57]
      imem_req_o[58] imem_req_o[59] imem_req_o[60] imem_req_o[61] imem_req_o[62] imem_req_o[63]
      imem_req_o[64] imem_req_o[65] imem_req_o[66] imem_req_o[67] imem_req_o[68] imem_req_o[69]
      imem_req_o[70] imem_req_o[71] imem_req_o[72] imem_req_o[73] imem_req_o[74] imem_req_o[76]
      imem_req_o[77] imem_req_o[78] imem_req_o[79] imem_req_o[80] imem_req_o[81] imem_req_o[82]
      imem_req_o[112] imem_req_o[113] imem_req_o[114] imem_req_o[115] imem_req_o[116]
      imem_req_o[117] imem_req_o[118] imem_req_o[119] imem_req_o[120] imem_req_o[121]
      itcm_req_o[0] itcm_req_o[1] itcm_req_o[2] itcm_req_o[3] itcm_req_o[4] itcm_req_o[5]
      itcm_req_o[6] itcm_req_o[7] itcm_req_o[8] itcm_req_o[9] itcm_req_o[10] itcm_req_o[11]
      itcm_req_o[12] itcm_req_o[13] itcm_req_o[14] itcm_req_o[15] itcm_req_o[16] itcm_req_o[17]
      itcm_req_o[18] itcm_req_o[19] itcm_req_o[20] itcm_req_o[21] itcm_req_o[22] itcm_req_o[23]
      itcm_req_o[24] itcm_req_o[25] itcm_req_o[26] itcm_req_o[27] itcm_req_o[28] itcm_req_o[29]
      itcm_req_o[30] itcm_req_o[31] itcm_req_o[32] itcm_req_o[33] itcm_req_o[34] itcm_req_o[35]
      itcm_req_o[36] itcm_req_o[37] itcm_req_o[38] itcm_req_o[39] itcm_req_o[40] itcm_req_o[41]
      itcm_req_o[42] itcm_req_o[43] itcm_req_o[44] itcm_req_o[45] itcm_req_o[46] itcm_req_o[47]
      itcm_req_o[48] itcm_req_o[49] itcm_req_o[50] itcm_req_o[51] itcm_req_o[52] itcm_req_o[53]
      itcm_req_o[54] itcm_req_o[55] itcm_req_o[56] itcm_req_o[57] itcm_req_o[58] itcm_req_o[59]
      itcm_req_o[60] itcm_req_o[61] itcm_req_o[62] itcm_req_o[63] itcm_req_o[64] itcm_req_o[65]
      itcm_req_o[66] itcm_req_o[67] itcm_req_o[68] itcm_req_o[69] itcm_req_o[70] itcm_req_o[71]
      itcm_req_o[72] itcm_req_o[73] itcm_req_o[74] itcm_req_o[75] itcm_req_o[76] itcm_req_o[77]
      itcm_req_o[78] itcm_req_o[79] itcm_req_o[80] itcm_req_o[81] itcm_req_o[82] itcm_req_o[83]
      itcm_req_o[84] itcm_req_o[85] itcm_req_o[115] itcm_req_o[116] itcm_req_o[117]
      itcm_req_o[118] itcm_req_o[119] rbp_req_o[69] rbp_req_o[70] rbp_req_o[71] rbp_req_o[72]
      rbp_req_o[73] rbs_req_o[69] rbs_req_o[70] rbs_req_o[71] rbs_req_o[72] rbs_req_o[73]
      retire_o[0] retire_o[1] retire_o[2] retire_o[3] retire_o[4] retire_o[5] retire_o[6]
      retire_o[7] retire_o[8] retire_o[9] retire_o[10] retire_o[11] retire_o[12] retire_o[13]
      retire_o[14] retire_o[15] retire_o[16] retire_o[17] retire_o[18] retire_o[19]
      retire_o[20] retire_o[21] retire_o[22] retire_o[23] retire_o[24] retire_o[25]
      retire_o[26] retire_o[27] retire_o[28] retire_o[29] retire_o[30] retire_o[31]
      retire_o[32] retire_o[33] retire_o[34] retire_o[40] retire_o[41] retire_o[42]
      retire_o[43] retire_o[44] retire_o[45] retire_o[46] retire_o[47] retire_o[48]
      retire_o[49] retire_o[50] retire_o[51] retire_o[52] retire_o[53] retire_o[54]
      retire_o[55] retire_o[56] retire_o[57] retire_o[58] retire_o[59] retire_o[60]
      retire_o[61] retire_o[62] retire_o[63] retire_o[64] retire_o[65] retire_o[174]
      retire_o[240] retire_o[241] retire_o[242]}}
  {output 750 {retire_o[35] retire_o[36] retire_o[37] retire_o[38] retire_o[39] retire_o[66]
      retire_o[67] retire_o[68] retire_o[69] retire_o[70] retire_o[71] retire_o[72]
      retire_o[73] retire_o[74] retire_o[75] retire_o[76] retire_o[77] retire_o[78]
      retire_o[79] retire_o[80] retire_o[81] retire_o[82] retire_o[83] retire_o[84]
      retire_o[85] retire_o[86] retire_o[87] retire_o[88] retire_o[89] retire_o[90]
      retire_o[91] retire_o[92] retire_o[93] retire_o[94] retire_o[95] retire_o[96]
      retire_o[97] retire_o[98] retire_o[99] retire_o[100] retire_o[101] retire_o[102]
      retire_o[103] retire_o[104] retire_o[105] retire_o[106] retire_o[107] retire_o[108]
      retire_o[109] retire_o[110] retire_o[111] retire_o[112] retire_o[113] retire_o[114]
      retire_o[115] retire_o[116] retire_o[117] retire_o[118] retire_o[119] retire_o[120]
      retire_o[121] retire_o[122] retire_o[123] retire_o[124] retire_o[125] retire_o[126]
      retire_o[127] retire_o[128] retire_o[129] retire_o[130] retire_o[131] retire_o[132]
      retire_o[133] retire_o[134] retire_o[135] retire_o[136] retire_o[137] retire_o[138]
      retire_o[139] retire_o[140] retire_o[141] retire_o[142] retire_o[143] retire_o[144]
      retire_o[145] retire_o[146] retire_o[147] retire_o[148] retire_o[149] retire_o[150]
      retire_o[151] retire_o[152] retire_o[153] retire_o[154] retire_o[155] retire_o[156]
      retire_o[157] retire_o[158] retire_o[159] retire_o[160] retire_o[161] retire_o[162]
      retire_o[163] retire_o[164] retire_o[165] retire_o[166] retire_o[167] retire_o[168]
      retire_o[169] retire_o[170] retire_o[171] retire_o[172] retire_o[173] retire_o[175]
      retire_o[176] retire_o[177] retire_o[178] retire_o[179] retire_o[180] retire_o[181]
      retire_o[182] retire_o[183] retire_o[184] retire_o[185] retire_o[186] retire_o[187]
      retire_o[188] retire_o[189] retire_o[190] retire_o[191] retire_o[192] retire_o[193]
      retire_o[194] retire_o[195] retire_o[196] retire_o[197] retire_o[198] retire_o[199]
      retire_o[200] retire_o[201] retire_o[202] retire_o[203] retire_o[204] retire_o[205]
      retire_o[206] retire_o[207] retire_o[208] retire_o[209] retire_o[210] retire_o[211]
      retire_o[212] retire_o[213] retire_o[214] retire_o[215] retire_o[216] retire_o[217]
      retire_o[218] retire_o[219] retire_o[220] retire_o[221] retire_o[222] retire_o[223]
      retire_o[224] retire_o[225] retire_o[226] retire_o[227] retire_o[228] retire_o[229]
      retire_o[230] retire_o[231] retire_o[232] retire_o[233] retire_o[234] retire_o[235]
      retire_o[236] retire_o[237] retire_o[238] retire_o[239] retire_o[243]}}
  {output 1051 {rbs_req_o[37]}}
  {output 1052 {rbp_req_o[37]}}
  {output 1055 {imem_req_o[102]}}
  {output 1056 {rbs_req_o[39]}}
  {output 1057 {imem_req_o[96] rbp_req_o[39]}}
  {output 1058 {imem_req_o[105]}}
  {output 1059 {imem_req_o[90] imem_req_o[97]}}
  {output 1060 {dmem_req_o[8]}}
  {output 1067 {rbs_req_o[34]}}
  {output 1069 {rbp_req_o[34]}}
  {output 1071 {imem_req_o[93]}}
  {output 1072 {dmem_req_o[2] dmem_req_o[3] imem_req_o[100] imem_req_o[104] rbs_req_o[9]
      rbs_req_o[11] rbs_req_o[12] rbs_req_o[13]}}
  {output 1073 {rbs_req_o[44] rbs_req_o[45] rbs_req_o[46] rbs_req_o[47] rbs_req_o[48]}}
  {output 1074 {imem_req_o[98] rbp_req_o[9] rbp_req_o[11] rbp_req_o[12] rbp_req_o[13]}}
  {output 1075 {imem_req_o[85]}}
  {output 1076 {dmem_req_o[7]}}
  {output 1079 {imem_req_o[91] imem_req_o[108] rbp_req_o[31] rbp_req_o[32] rbp_req_o[33]
      rbp_req_o[38] rbp_req_o[40] rbp_req_o[41] rbp_req_o[42] rbp_req_o[43] rbp_req_o[44]
      rbp_req_o[45] rbp_req_o[46] rbp_req_o[47] rbp_req_o[48]}}
  {output 1080 {dmem_req_o[4] dmem_req_o[5] rbs_req_o[26] rbs_req_o[27] rbs_req_o[28]
      rbs_req_o[29] rbs_req_o[30]}}
  {output 1082 {imem_req_o[92] rbp_req_o[26] rbp_req_o[27] rbp_req_o[28] rbp_req_o[29]
      rbp_req_o[30]}}
  {output 1083 {imem_req_o[84] imem_req_o[95]}}
  {output 1084 {rbs_req_o[16] rbs_req_o[17] rbs_req_o[18] rbs_req_o[19] rbs_req_o[20]
      rbs_req_o[21] rbs_req_o[22] rbs_req_o[23]}}
  {output 1085 {imem_req_o[87]}}
  {output 1086 {imem_req_o[86] imem_req_o[109] rbp_req_o[16] rbp_req_o[17] rbp_req_o[18]
      rbp_req_o[19] rbp_req_o[20] rbp_req_o[21] rbp_req_o[22] rbp_req_o[23]}}
  {output 1087 {imem_req_o[89] rbs_req_o[33]}}
  {output 1088 {imem_req_o[101]}}
  {output 1089 {dmem_req_o[6]}}
  {output 1091 {rbs_req_o[24] rbs_req_o[25] rbs_req_o[31] rbs_req_o[35]}}
  {output 1092 {rbp_req_o[0] rbp_req_o[1] rbp_req_o[2] rbp_req_o[3] rbp_req_o[4] rbp_req_o[5]
      rbp_req_o[6] rbp_req_o[7] rbp_req_o[14] rbp_req_o[15] rbp_req_o[24] rbp_req_o[25]
      rbs_req_o[8] rbs_req_o[10] rbs_req_o[14] rbs_req_o[15]}}
  {output 1093 {dmem_req_o[9] rbp_req_o[35] rbs_req_o[5] rbs_req_o[6] rbs_req_o[7]
      rbs_req_o[32] rbs_req_o[38] rbs_req_o[40] rbs_req_o[41] rbs_req_o[42] rbs_req_o[43]}}
  {output 1094 {rbp_req_o[8] rbp_req_o[10]}}
  {output 1099 {rbs_req_o[2] rbs_req_o[3] rbs_req_o[4]}}
  {output 1100 {imem_req_o[99] rbp_req_o[36]}}
  {output 1105 {rbs_req_o[49]}}
  {output 1107 {rbs_req_o[0] rbs_req_o[1] rbs_req_o[50]}}
  {output 1110 {dmem_req_o[51] dmem_req_o[55] rbp_req_o[49]}}
  {output 1113 {imem_req_o[110]}}
  {output 1114 {dmem_req_o[19] dmem_req_o[21] dmem_req_o[22] rbs_req_o[51]}}
  {output 1115 {imem_req_o[103]}}
  {output 1116 {imem_req_o[107]}}
  {output 1117 {dmem_req_o[23] dmem_req_o[53] dmem_req_o[54]}}
  {output 1118 {dmem_req_o[38] dmem_req_o[72]}}
  {output 1120 {dmem_req_o[26] dmem_req_o[27] dmem_req_o[31]}}
  {output 1122 {dmem_req_o[59] dmem_req_o[64] rbp_req_o[51]}}
  {output 1123 {rbp_req_o[50]}}
  {output 1125 {dmem_req_o[36] dmem_req_o[37] dmem_req_o[39] dmem_req_o[40] dmem_req_o[68]
      dmem_req_o[69] dmem_req_o[70] dmem_req_o[71]}}
  {output 1127 {dmem_req_o[28] dmem_req_o[29]}}
  {output 1128 {dmem_req_o[18] dmem_req_o[20]}}
  {output 1129 {dmem_req_o[30] dmem_req_o[32] dmem_req_o[33] dmem_req_o[58] dmem_req_o[60]
      dmem_req_o[61] dmem_req_o[62] dmem_req_o[63] dmem_req_o[65] imem_req_o[83]}}
  {output 1130 {dmem_req_o[50]}}
  {output 1133 {dmem_req_o[73]}}
  {output 1135 {dmem_req_o[24]}}
  {output 1136 {dmem_req_o[34] dmem_req_o[35] dmem_req_o[41] dmem_req_o[66] dmem_req_o[67]
      imem_req_o[88]}}
  {output 1137 {dmem_req_o[25] dmem_req_o[52] dmem_req_o[56] dmem_req_o[57]}}
  {output 1138 {imem_req_o[106]}}
  {output 1139 {rbs_req_valid_o}}
  {output 1143 {imem_req_o[75] rbs_req_o[53]}}
  {output 1145 {rbs_req_o[54]}}
  {output 1147 {rbs_req_o[52]}}
  {output 1150 {rbp_req_o[54] rbs_req_o[36]}}
  {output 1151 {rbp_req_o[52]}}
  {output 1155 {rbp_req_o[63]}}
  {output 1156 {imem_req_o[94]}}
  {output 1157 {rbp_req_o[58] rbp_req_o[62]}}
  {output 1161 {bus_err_o imem_req_o[111]}}
  {output 1171 {itcm_req_o[94]}}
  {output 1172 {rbs_req_o[63]}}
  {output 1174 {rbs_req_o[62]}}
  {output 1187 {dmem_req_o[75]}}
  {output 1190 {itcm_req_o[93]}}
  {output 1192 {rbp_req_o[61]}}
  {output 1193 {dbg_rsp_o[34]}}
  {output 1194 {rbp_req_o[59]}}
  {output 1195 {dbg_rsp_o[4] dbg_rsp_o[24] dbg_rsp_o[29]}}
  {output 1196 {rbp_req_o[67]}}
  {output 1197 {dbg_rsp_o[6] dbg_rsp_o[11] dbg_rsp_o[12] dbg_rsp_o[15] dbg_rsp_o[27]
      dbg_rsp_o[31]}}
  {output 1198 {voter_count_o[18]}}
  {output 1199 {rbp_req_o[65] rbp_req_o[68]}}
  {output 1200 {dbg_rsp_o[9] dbg_rsp_o[21] dbg_rsp_o[25] rbp_req_o[53] rbp_req_o[66]
      rbp_req_valid_o}}
  {output 1201 {dbg_rsp_o[3] dbg_rsp_o[5] dbg_rsp_o[7] dbg_rsp_o[8] dbg_rsp_o[10] dbg_rsp_o[13]
      dbg_rsp_o[14] dbg_rsp_o[16] dbg_rsp_o[17] dbg_rsp_o[18] dbg_rsp_o[19] dbg_rsp_o[20]
      dbg_rsp_o[22] dbg_rsp_o[23] dbg_rsp_o[26] dbg_rsp_o[28] dbg_rsp_o[30] dbg_rsp_o[32]
      dbg_rsp_o[33] rbp_req_o[64]}}
  {output 1206 {voter_count_o[24]}}
  {output 1207 {itcm_req_o[87] voter_count_o[7]}}
  {output 1208 {itcm_req_o[88] voter_count_o[27]}}
  {output 1209 {rbs_req_o[61]}}
  {output 1210 {voter_count_o[26]}}
  {output 1211 {rbs_req_o[59] voter_count_o[12] voter_count_o[17]}}
  {output 1212 {dmem_req_o[10] dmem_req_o[11] voter_count_o[2] voter_count_o[13]}}
  {output 1213 {dmem_req_o[15] voter_count_o[4] voter_count_o[10] voter_count_o[14]
      voter_count_o[19] voter_count_o[21] voter_count_o[23] voter_count_o[25]}}
  {output 1214 {itcm_req_o[89] voter_count_o[5] voter_count_o[6] voter_count_o[8]
      voter_count_o[11] voter_count_o[28] voter_count_o[31]}}
  {output 1215 {dmem_req_o[47] dmem_req_o[49] voter_count_o[15] voter_count_o[20]
      voter_count_o[22] voter_count_o[29] voter_count_o[30]}}
  {output 1216 {itcm_req_o[90] voter_count_o[9] voter_count_o[16]}}
  {output 1217 {rbs_req_o[58]}}
  {output 1218 {itcm_req_o[92] voter_count_o[1]}}
  {output 1219 {dmem_req_o[12] dmem_req_o[16] dmem_req_o[17]}}
  {output 1220 {dmem_req_o[13] dmem_req_o[14] dmem_req_o[97] rbp_req_o[60] rbs_req_o[67]
      voter_count_o[0]}}
  {output 1222 {dbg_rsp_o[37] dmem_req_o[42] dmem_req_o[43] dmem_req_o[44] dmem_req_o[45]
      dmem_req_o[46] dmem_req_o[48] rbp_req_o[57]}}
  {output 1223 {rbp_req_o[55] rbs_req_o[65]}}
  {output 1224 {rbp_req_o[56] rbs_req_o[66]}}
  {output 1225 {dmem_req_o[84] dmem_req_o[96] dmem_req_o[98] rbs_req_o[64]}}
  {output 1226 {dmem_req_o[108] dmem_req_o[110]}}
  {output 1227 {dmem_req_o[91] dmem_req_o[102]}}
  {output 1228 {dmem_req_o[76] dmem_req_o[109] dmem_req_o[111]}}
  {output 1229 {dmem_req_o[95] dmem_req_o[103] dmem_req_o[105] dmem_req_o[106] dmem_req_o[107]}}
  {output 1230 {dmem_req_o[81] dmem_req_o[82] dmem_req_o[93] dmem_req_o[94] dmem_req_o[99]
      dmem_req_o[104] rbs_req_o[68]}}
  {output 1231 {dmem_req_o[77]}}
  {output 1232 {dmem_req_o[87] dmem_req_o[88] dmem_req_o[89] dmem_req_o[90] dmem_req_o[92]}}
  {output 1233 {dmem_req_o[86]}}
  {output 1235 {dmem_req_o[83] dmem_req_o[85] dmem_req_o[100] dmem_req_o[101]}}
  {output 1237 {dmem_req_o[80] rbs_req_o[60]}}
  {output 1239 {err_o[58] rbs_req_o[57]}}
  {output 1241 {rbs_req_o[55] rbs_req_o[56] voter_count_o[3]}}
  {output 1243 {itcm_req_o[86]}}
  {output 1264 {dtcm_req_o[26] dtcm_req_o[58]}}
  {output 1266 {dbg_rsp_o[35]}}
  {output 1268 {itcm_req_o[91]}}
  {output 1270 {dmem_req_o[79] dtcm_req_o[31] dtcm_req_o[63]}}
  {output 1274 {dbg_rsp_o[36]}}
  {output 1278 {dtcm_req_o[24]}}
  {output 1279 {dtcm_req_o[56]}}
  {output 1280 {dtcm_req_o[30]}}
  {output 1281 {dtcm_req_o[28] dtcm_req_o[60] dtcm_req_o[62]}}
  {output 1285 {dtcm_req_o[25] dtcm_req_o[57]}}
  {output 1289 {dtcm_req_o[16] dtcm_req_o[67]}}
  {output 1290 {dtcm_req_o[48] dtcm_req_o[59]}}
  {output 1292 {dtcm_req_o[14] dtcm_req_o[27] dtcm_req_o[35] dtcm_req_o[46]}}
  {output 1293 {dtcm_req_o[12] dtcm_req_o[15] dtcm_req_o[44] dtcm_req_o[47]}}
  {output 1294 {dtcm_req_o[13] dtcm_req_o[17] dtcm_req_o[21] dtcm_req_o[29] dtcm_req_o[32]
      dtcm_req_o[45] dtcm_req_o[53] dtcm_req_o[61]}}
  {output 1295 {dtcm_req_o[18] dtcm_req_o[23] dtcm_req_o[33] dtcm_req_o[34] dtcm_req_o[49]
      dtcm_req_o[50] dtcm_req_o[64]}}
  {output 1296 {dtcm_req_o[19] dtcm_req_o[55] dtcm_req_o[65] dtcm_req_o[66]}}
  {output 1297 {dtcm_req_o[22] dtcm_req_o[51]}}
  {output 1298 {dtcm_req_o[20] dtcm_req_o[52] dtcm_req_o[54]}}
  {output 1306 {dtcm_req_o[37]}}
  {output 1307 {dbg_rsp_o[2] dtcm_req_o[5] dtcm_req_o[40]}}
  {output 1308 {dtcm_req_o[8]}}
  {output 1313 {dbg_rsp_o[0]}}
  {output 1317 {dbg_rsp_o[1]}}
  {output 1318 {dtcm_req_o[39] dtcm_req_o[43]}}
  {output 1319 {dtcm_req_o[7]}}
  {output 1320 {dtcm_req_o[11] dtcm_req_o[41]}}
  {output 1321 {dtcm_req_o[9] dtcm_req_o[38]}}
  {output 1322 {dtcm_req_o[6]}}
  {output 1324 {dtcm_req_o[36] dtcm_req_o[42]}}
  {output 1325 {dtcm_req_o[4]}}
  {output 1326 {dtcm_req_o[10]}}
  {output 1495 {dtcm_req_o[93]}}
  {output 1500 {dtcm_req_o[74]}}
  {output 1502 {dtcm_req_o[68]}}
  {output 1505 {dtcm_req_o[70]}}
  {output 1506 {dtcm_req_o[89]}}
  {output 1508 {dtcm_req_o[92] imem_req_valid_o}}
  {output 1509 {dtcm_req_o[69] dtcm_req_o[71] dtcm_req_o[72] dtcm_req_o[90] dtcm_req_o[91]}}
  {output 1519 {dtcm_req_o[86]}}
  {output 1522 {dtcm_req_o[73]}}
  {output 1530 {dtcm_req_o[87]}}
  {output 1531 {dtcm_req_o[75] dtcm_req_o[80]}}
  {output 1539 {dtcm_req_o[88]}}
  {output 1569 {dtcm_req_o[85]}}
  {output 1623 {dmem_req_valid_o}}
  {output 1688 {itcm_req_valid_o}}
  {output 1702 {itcm_req_o[100]}}
  {output 1721 {itcm_req_o[105]}}
  {output 1723 {dtcm_req_o[94]}}
  {output 1728 {itcm_req_o[108]}}
  {output 1730 {itcm_req_o[99]}}
  {output 1736 {itcm_req_o[101]}}
  {output 1745 {itcm_req_o[111]}}
  {output 1748 {itcm_req_o[96]}}
  {output 1750 {itcm_req_o[103]}}
  {output 1755 {itcm_req_o[107]}}
  {output 1764 {dtcm_req_valid_o itcm_req_o[104]}}
  {output 1765 {itcm_req_o[98]}}
  {output 1766 {itcm_req_o[95]}}
  {output 1768 {itcm_req_o[112]}}
  {output 1770 {dtcm_req_o[103]}}
  {output 1780 {dtcm_req_o[100]}}
  {output 1781 {dtcm_req_o[97] dtcm_req_o[109]}}
  {output 1782 {dtcm_req_o[98] dtcm_req_o[105] dtcm_req_o[106] dtcm_req_o[107] dtcm_req_o[110]
      dtcm_req_o[112]}}
  {output 1783 {dtcm_req_o[95] dtcm_req_o[108]}}
  {output 1794 {itcm_req_o[102]}}
  {output 1795 {dtcm_req_o[101]}}
  {output 1796 {dtcm_req_o[113]}}
  {output 1797 {dtcm_req_o[96] dtcm_req_o[99] dtcm_req_o[102] dtcm_req_o[104]}}
  {output 1798 {dtcm_req_o[111]}}
  {output 1807 {itcm_req_o[113]}}
  {output 1814 {itcm_req_o[106] itcm_req_o[110]}}
  {output 1832 {dtcm_req_o[114]}}
  {output 1841 {itcm_req_o[109]}}
  {output 1877 {itcm_req_o[97]}}
  {output 1881 {itcm_req_o[114]}}
}
dict set idscp_budgets idscp_cmp_fetch {
  {input 0 {bist_req_i[0] bist_req_i[1] bist_req_i[2] bist_req_i[3] bist_req_i[4] bist_req_i[5]
      bist_req_i[6] bist_req_i[7] bist_req_i[8] bist_req_i[9] bist_req_i[10] bist_req_i[11]
      bist_req_i[12] bist_req_i[13] bist_req_i[14] bist_req_i[15] bist_req_i[16] bist_req_i[17]
      bist_req_i[18] bist_req_i[19] bist_req_i[20] bist_req_i[21] bist_req_i[22] bist_req_i[23]
      bist_req_i[24] bist_req_i[25] bist_req_i[26] bist_req_i[27] bist_req_i[28] bist_req_i[29]
      bist_req_i[30] bist_req_i[31] bist_req_i[32] bist_req_i[33] bist_req_i[34] bist_req_i[35]
      bist_req_i[36] bist_req_i[37] bist_req_i[38] bist_req_i[39] bist_req_i[40] bist_req_i[41]
      bist_req_i[42] bist_req_i[43] bist_req_i[44] bist_req_i[45] bist_req_i[46] bist_req_i[47]
      bist_req_i[48] bist_req_i[49] bist_req_i[50] bist_req_i[51] bist_req_i[52] bist_req_i[53]
      bist_req_i[54] bist_req_i[55] bist_req_i[56] bist_req_i[57] bist_req_i[58] bist_req_i[59]
      bist_req_i[60] bist_req_i[61] bist_req_i[62] bist_req_i[63] bist_req_i[64] bist_req_i[65]
      bist_req_i[66] bist_req_i[67] bist_req_i[68] bist_req_i[69] bist_req_i[70] bist_req_i[71]
      bist_req_i[72] bist_req_i[73] bist_req_i[74] bist_req_i[75] bist_req_i[76] bist_req_i[77]
      bist_req_i[78] bist_req_i[79] bist_req_i[80] bist_req_i[81] bist_req_i[82] bist_req_i[83]
      bist_req_i[84] bist_req_i[85] bist_req_i[86] bist_req_i[87] bist_req_i[88] bist_req_i[89]
      bist_req_i[90] bist_req_i[91] bist_req_i[92] bist_req_i[93] bist_req_i[94] bist_req_i[95]
      bist_req_i[96] bist_req_i[97] bist_req_i[98] bist_req_i[99] bist_req_i[100]
      bist_req_i[101] bist_req_i[102] bist_req_i[103] bist_req_i[104] bist_req_i[105]
      bist_req_i[106] bist_req_i[107] bist_req_i[108] bist_req_i[109] bist_req_i[110]
      bist_req_i[111] bist_req_i[112] bist_req_i[113] bist_req_i[114] bist_req_i[115]
      bist_req_i[116] bist_req_i[117] bist_req_i[118] bist_req_i[119] bist_req_i[120]
      bist_req_i[121] bist_req_i[122] bist_req_i[123] bist_req_i[124] bist_req_i[125]
      bist_req_i[126] bist_req_i[127] bist_req_i[128] bist_req_i[129] bist_req_i[130]
      bist_req_i[131] bist_req_i[132] bist_req_i[133] bist_req_i[134] bist_req_i[135]
      bist_req_i[136] bist_req_i[137] bist_req_i[138] bist_req_i[139] bist_req_i[140]
      bist_req_i[141] bist_req_i[142] bist_req_i[143] bist_req_i[144] bist_req_i[145]
      bist_req_i[146] bist_req_i[147] bist_req_i[148] bist_req_i[149] bist_req_i[150]
      bist_req_i[151] bist_req_i[152] bist_req_i[153] bist_req_i[154] bist_req_i[155]
      bist_req_i[156] bist_req_i[157] bist_req_i[158] bist_req_i[159] bist_req_i[160]
      bist_req_i[161] bist_req_i[162] bist_req_i[163] bist_req_i[164] bist_req_i[165]
      bist_req_i[166] bist_req_i[167] bist_req_i[168] bist_req_i[169] bist_req_i[170]
      bist_req_i[171] bist_req_i[172] bist_req_i[173] bist_req_i[174] bist_req_i[175]
      bist_req_i[176] bist_req_i[177] bist_req_i[178] bist_req_i[179] bist_req_i[180]
      bist_req_i[181] bist_req_i[182] bist_req_i[183] bist_req_i[184] bist_req_i[185]
      bist_req_i[186] bist_req_i[187] bist_req_i[188] bist_req_i[189] bist_req_i[190]
      bist_req_i[191] bist_req_i[192] bist_req_i[193] bist_req_i[194] bist_req_i[195]
      bist_req_i[196] bist_req_i[197] bist_req_i[198] bist_req_i[199] bist_req_i[200]
      bist_req_i[201] bist_req_i[202] bist_req_i[203] bist_req_i[204] bist_req_i[205]
      bist_req_i[206] bist_req_i[207] bist_req_i[208] bist_req_i[209] bist_req_i[210]
      bist_req_i[211] bist_req_i[212] bist_req_i[213] bist_req_i[214] bist_req_i[215]
      bist_req_i[216] bist_req_i[217] bist_req_i[218] bist_req_i[219] bist_req_i[220]
      bist_req_i[221] bist_req_i[222] bist_req_i[223] bist_req_i[224] bist_req_i[225]
      bist_req_i[226] bist_req_i[227] bist_req_i[228] bist_req_i[229] bist_req_i[230]
      bist_req_i[231] bist_req_i[232] bist_req_i[233] bist_req_i[234] bist_req_i[235]
      bist_req_i[236] bist_req_i[237] bist_req_i[238] bist_req_i[239] bist_req_i[240]
      bist_req_i[241] bist_req_i[242] bist_req_i[243] bist_req_i[244] bist_req_i[245]
      bist_req_i[246] bist_req_i[247] bist_req_i[248] bist_req_i[249] bist_req_i[250]
      bist_req_i[251] bist_req_i[252] bist_req_i[253] bist_req_i[254] bist_req_i[255]
      bist_req_i[256] bist_req_i[257] bist_req_i[258] bist_req_i[259] bist_req_i[260]
      bist_req_i[261] bist_req_i[262] bist_req_i[263] bist_req_i[264] bist_req_i[265]
      bist_req_i[266] bist_req_i[267] bist_req_i[268] bist_req_i[269] bist_req_i[270]
      bist_req_i[271] bist_req_i[272] bist_req_i[273] bist_req_i[274] bist_req_i[275]
      bist_req_i[276] bist_req_i[277] bist_req_i[278] bist_req_i[279] bist_req_i[280]
      bist_req_i[281] bist_req_i[282] bist_req_i[283] bist_req_i[284] bist_req_i[285]
      bist_req_i[286] bist_req_i[287] bist_req_i[288] bist_req_i[289] bist_req_i[290]
      bist_req_i[291] bist_req_i[292] bist_req_i[293] bist_req_i[294] bist_req_i[295]
      bist_req_i[296] bist_req_i[297] bist_req_i[298] bist_req_i[299] bist_req_i[300]
      bist_req_i[301] bist_req_i[302] bist_req_i[303] bist_req_i[304] bist_req_i[305]
      bist_req_i[306] bist_req_i[307] bist_req_i[308] bist_req_i[309] bist_req_i[310]
      bist_req_i[311] bist_req_i[312] bist_req_i[313] bist_req_i[314] bist_req_i[315]
      bist_req_i[316] bist_req_i[317] bist_req_i[318] bist_req_i[319] bist_req_i[320]
      bist_req_i[321] bist_req_i[322] bist_req_i[323] bist_req_i[324] bist_req_i[325]
      bist_req_i[326] bist_req_i[327] bist_req_i[328] bist_req_i[329] bist_req_i[330]
      bist_req_i[331] bist_req_i[332] bist_req_i[333] bist_req_i[334] bist_req_i[335]
      bist_req_i[336] bist_req_i[337] bist_req_i[338] bist_req_i[339] bist_req_i[340]
      bist_req_i[341] bist_req_i[342] bist_req_i[343] bist_req_i[344] bist_req_i[345]
      bist_req_i[346] bist_req_i[347] bist_req_i[348] bist_req_i[349] bist_req_i[350]
      bist_req_i[351] bist_req_i[352] bist_req_i[353] bist_req_i[354] bist_req_i[355]
      bist_req_i[356] bist_req_i[357] bist_req_i[358] bist_req_i[359] mem_rsp_i[0]
      mem_rsp_i[70] mem_rsp_i[71] mem_rsp_i[72] mem_rsp_i[73] mem_rsp_i[74] mem_rsp_i[75]
      mem_rsp_i[76] mem_rsp_i[77] mem_rsp_i[78] redirect_w_i[0] redirect_x_i[0] seg_attr_i[0]
      seg_attr_i[1] seg_attr_i[5] seg_attr_i[6] seg_attr_i[7] seg_attr_i[8] seg_attr_i[9]
      seg_attr_i[10] seg_attr_i[11] seg_attr_i[12] seg_attr_i[13] seg_attr_i[14] seg_attr_i[15]
      seg_attr_i[16] seg_attr_i[17] seg_attr_i[18] seg_attr_i[22] seg_attr_i[23] seg_attr_i[24]
      seg_attr_i[25] seg_attr_i[26] seg_attr_i[27] seg_attr_i[28] seg_attr_i[29] seg_attr_i[30]
      seg_attr_i[31] seg_attr_i[32] seg_attr_i[33] seg_attr_i[34] seg_attr_i[35] seg_attr_i[39]
      seg_attr_i[40] seg_attr_i[41] seg_attr_i[42] seg_attr_i[43] seg_attr_i[44] seg_attr_i[45]
      seg_attr_i[46] seg_attr_i[47] seg_attr_i[48] seg_attr_i[49] seg_attr_i[50] seg_attr_i[51]
      seg_attr_i[52] seg_attr_i[56] seg_attr_i[57] seg_attr_i[58] seg_attr_i[59] seg_attr_i[60]
      seg_attr_i[61] seg_attr_i[62] seg_attr_i[63] seg_attr_i[64] seg_attr_i[65] seg_attr_i[66]
      seg_attr_i[67] seg_attr_i[68] seg_attr_i[69] seg_attr_i[73] seg_attr_i[74] seg_attr_i[75]
      seg_attr_i[76] seg_attr_i[77] seg_attr_i[78] seg_attr_i[79] seg_attr_i[80] seg_attr_i[81]
      seg_attr_i[82] seg_attr_i[83] seg_attr_i[84] seg_attr_i[85] seg_attr_i[86] seg_attr_i[90]
      seg_attr_i[91] seg_attr_i[92] seg_attr_i[93] seg_attr_i[94] seg_attr_i[95] seg_attr_i[96]
      seg_attr_i[97] seg_attr_i[98] seg_attr_i[99] seg_attr_i[100] seg_attr_i[101]
      seg_attr_i[102] seg_attr_i[103] seg_attr_i[107] seg_attr_i[108] seg_attr_i[109]
      seg_attr_i[110] seg_attr_i[111] seg_attr_i[112] seg_attr_i[113] seg_attr_i[114]
      seg_attr_i[115] seg_attr_i[116] seg_attr_i[117] seg_attr_i[118] seg_attr_i[119]
      seg_attr_i[120] seg_attr_i[124] seg_attr_i[125] seg_attr_i[126] seg_attr_i[127]
      seg_attr_i[128] seg_attr_i[129] seg_attr_i[130] seg_attr_i[131] seg_attr_i[132]
      seg_attr_i[133] seg_attr_i[134] seg_attr_i[135] seg_attr_i[136] seg_attr_i[137]
      seg_attr_i[141] seg_attr_i[142] seg_attr_i[143] seg_attr_i[144] seg_attr_i[145]
      seg_attr_i[146] seg_attr_i[147] seg_attr_i[148] seg_attr_i[149] seg_attr_i[150]
      seg_attr_i[151] seg_attr_i[152] seg_attr_i[153] seg_attr_i[154] seg_attr_i[158]
      seg_attr_i[159] seg_attr_i[160] seg_attr_i[161] seg_attr_i[162] seg_attr_i[163]
      seg_attr_i[164] seg_attr_i[165] seg_attr_i[166] seg_attr_i[167] seg_attr_i[168]
      seg_attr_i[169] seg_attr_i[170] seg_attr_i[171] seg_attr_i[175] seg_attr_i[176]
      seg_attr_i[177] seg_attr_i[178] seg_attr_i[179] seg_attr_i[180] seg_attr_i[181]
      seg_attr_i[182] seg_attr_i[183] seg_attr_i[184] seg_attr_i[185] seg_attr_i[186]
      seg_attr_i[187] seg_attr_i[188] seg_attr_i[192] seg_attr_i[193] seg_attr_i[194]
      seg_attr_i[195] seg_attr_i[196] seg_attr_i[197] seg_attr_i[198] seg_attr_i[199]
      seg_attr_i[200] seg_attr_i[201] seg_attr_i[202] seg_attr_i[203] seg_attr_i[204]
      seg_attr_i[205] seg_attr_i[209] seg_attr_i[210] seg_attr_i[211] seg_attr_i[212]
      seg_attr_i[213] seg_attr_i[214] seg_attr_i[215] seg_attr_i[216] seg_attr_i[217]
      seg_attr_i[218] seg_attr_i[219] seg_attr_i[220] seg_attr_i[221] seg_attr_i[222]
      seg_attr_i[226] seg_attr_i[227] seg_attr_i[228] seg_attr_i[229] seg_attr_i[230]
      seg_attr_i[231] seg_attr_i[232] seg_attr_i[233] seg_attr_i[234] seg_attr_i[235]
      seg_attr_i[236] seg_attr_i[237] seg_attr_i[238] seg_attr_i[239] seg_attr_i[243]
      seg_attr_i[244] seg_attr_i[245] seg_attr_i[246] seg_attr_i[247] seg_attr_i[248]
      seg_attr_i[249] seg_attr_i[250] seg_attr_i[251] seg_attr_i[252] seg_attr_i[253]
      seg_attr_i[254] seg_attr_i[255] seg_attr_i[256] seg_attr_i[260] seg_attr_i[261]
      seg_attr_i[262] seg_attr_i[263] seg_attr_i[264] seg_attr_i[265] seg_attr_i[266]
      seg_attr_i[267] seg_attr_i[268] seg_attr_i[269] seg_attr_i[270] seg_attr_i[271]
      tcm_rsp_i[0] tcm_rsp_i[1] tcm_rsp_i[2] tcm_rsp_i[3] tcm_rsp_i[4] tcm_rsp_valid_i
      update_i[2] update_i[11] update_i[50]}}
  {input 363 {seg_attr_i[157] seg_attr_i[206] seg_attr_i[208]}}
  {input 366 {seg_attr_i[174]}}
  {input 367 {seg_attr_i[172]}}
  {input 368 {seg_attr_i[106] seg_attr_i[240] seg_attr_i[242] seg_attr_i[259]}}
  {input 369 {seg_attr_i[104] seg_attr_i[191]}}
  {input 370 {seg_attr_i[55] seg_attr_i[225]}}
  {input 371 {seg_attr_i[138] seg_attr_i[140]}}
  {input 374 {seg_attr_i[123]}}
  {input 375 {seg_attr_i[21]}}
  {input 376 {seg_attr_i[70] seg_attr_i[72]}}
  {input 377 {seg_attr_i[2] seg_attr_i[4]}}
  {input 378 {seg_attr_i[36] seg_attr_i[38] seg_attr_i[155]}}
  {input 381 {seg_attr_i[257]}}
  {input 382 {seg_attr_i[89]}}
  {input 383 {seg_attr_i[189]}}
  {input 384 {seg_attr_i[53]}}
  {input 387 {seg_attr_i[223]}}
  {input 390 {seg_attr_i[121]}}
  {input 391 {seg_attr_i[19]}}
  {input 398 {seg_attr_i[87]}}
  {input 493 {epoch_i[3]}}
  {input 507 {epoch_i[1]}}
  {input 510 {epoch_i[2]}}
  {input 515 {epoch_i[0]}}
  {input 650 {fetch_en_i[1]}}
  {input 656 {fetch_en_i[0]}}
  {input 744 {fence_i_invalidate_i}}
  {input 796 {ic_invalidate_i}}
  {input 836 {inj_tag_i[15]}}
  {input 850 {inj_data_i[15]}}
  {input 861 {redirect_w_i[32]}}
  {input 863 {redirect_w_i[35]}}
  {input 865 {redirect_w_i[34]}}
  {input 868 {redirect_w_i[33]}}
  {input 871 {redirect_x_i[32]}}
  {input 873 {redirect_x_i[35]}}
  {input 875 {redirect_x_i[34]}}
  {input 879 {redirect_x_i[33]}}
  {input 888 {ic_check_i}}
  {input 914 {seg_attr_i[173]}}
  {input 915 {seg_attr_i[37]}}
  {input 916 {seg_attr_i[3] seg_attr_i[122] seg_attr_i[241]}}
  {input 917 {seg_attr_i[71] seg_attr_i[139]}}
  {input 918 {seg_attr_i[224]}}
  {input 919 {seg_attr_i[54] seg_attr_i[105] seg_attr_i[190]}}
  {input 920 {seg_attr_i[258]}}
  {input 921 {seg_attr_i[20] seg_attr_i[156] seg_attr_i[207]}}
  {input 922 {seg_attr_i[88]}}
  {input 1052 {tcm_rsp_i[5]}}
  {input 1054 {tcm_rsp_i[6] update_i[84]}}
  {input 1061 {update_i[12]}}
  {input 1067 {tcm_rsp_i[11] update_i[85]}}
  {input 1068 {tcm_rsp_i[55] tcm_rsp_i[56]}}
  {input 1069 {update_i[83]}}
  {input 1076 {tcm_rsp_i[34] tcm_rsp_i[46]}}
  {input 1077 {tcm_rsp_i[33]}}
  {input 1079 {update_i[82]}}
  {input 1080 {tcm_rsp_i[49]}}
  {input 1082 {tcm_rsp_i[62]}}
  {input 1083 {tcm_rsp_i[36]}}
  {input 1084 {tcm_rsp_i[64]}}
  {input 1085 {tcm_rsp_i[38] tcm_rsp_i[68]}}
  {input 1087 {tcm_rsp_i[47]}}
  {input 1089 {tcm_rsp_i[7]}}
  {input 1090 {tcm_rsp_i[12]}}
  {input 1092 {tcm_rsp_i[13] tcm_rsp_i[14]}}
  {input 1093 {tcm_rsp_i[16]}}
  {input 1094 {tcm_rsp_i[43]}}
  {input 1095 {tcm_rsp_i[44]}}
  {input 1096 {tcm_rsp_i[45] tcm_rsp_i[69]}}
  {input 1097 {tcm_rsp_i[57]}}
  {input 1098 {tcm_rsp_i[66]}}
  {input 1102 {tcm_rsp_i[32] tcm_rsp_i[59] tcm_rsp_i[60]}}
  {input 1103 {tcm_rsp_i[48] tcm_rsp_i[61]}}
  {input 1104 {tcm_rsp_i[50]}}
  {input 1105 {tcm_rsp_i[24] tcm_rsp_i[31] tcm_rsp_i[39]}}
  {input 1107 {tcm_rsp_i[19] tcm_rsp_i[52]}}
  {input 1108 {tcm_rsp_i[37] tcm_rsp_i[63]}}
  {input 1109 {tcm_rsp_i[29] tcm_rsp_i[65]}}
  {input 1110 {tcm_rsp_i[15] tcm_rsp_i[20] tcm_rsp_i[27]}}
  {input 1111 {tcm_rsp_i[21]}}
  {input 1116 {tcm_rsp_i[67]}}
  {input 1119 {tcm_rsp_i[8] tcm_rsp_i[17]}}
  {input 1121 {tcm_rsp_i[9]}}
  {input 1122 {tcm_rsp_i[10] tcm_rsp_i[58]}}
  {input 1123 {tcm_rsp_i[23] tcm_rsp_i[53]}}
  {input 1124 {tcm_rsp_i[18]}}
  {input 1125 {tcm_rsp_i[40]}}
  {input 1126 {tcm_rsp_i[35]}}
  {input 1127 {tcm_rsp_i[28]}}
  {input 1128 {tcm_rsp_i[54]}}
  {input 1130 {tcm_rsp_i[70]}}
  {input 1131 {tcm_rsp_i[22] tcm_rsp_i[26]}}
  {input 1132 {tcm_rsp_i[25]}}
  {input 1133 {tcm_rsp_i[30]}}
  {input 1134 {tcm_rsp_i[51]}}
  {input 1137 {tcm_rsp_i[42]}}
  {input 1138 {tcm_rsp_i[41]}}
  {input 1144 {inj_data_i[10]}}
  {input 1146 {inj_data_i[9] inj_tag_i[2]}}
  {input 1147 {inj_data_i[8]}}
  {input 1149 {inj_data_i[6]}}
  {input 1150 {inj_tag_i[3] inj_tag_i[12]}}
  {input 1154 {inj_tag_i[10] inj_tag_i[11]}}
  {input 1156 {inj_tag_i[13]}}
  {input 1157 {inj_data_i[2] inj_data_i[3]}}
  {input 1159 {inj_data_i[5] inj_tag_i[6]}}
  {input 1160 {inj_data_i[4] inj_tag_i[5] inj_tag_i[8]}}
  {input 1164 {inj_tag_i[1] update_i[46]}}
  {input 1165 {inj_tag_i[7]}}
  {input 1166 {update_i[0]}}
  {input 1167 {inj_tag_i[4]}}
  {input 1168 {inj_data_i[13]}}
  {input 1169 {inj_tag_i[0]}}
  {input 1173 {inj_tag_i[14]}}
  {input 1175 {inj_data_i[7]}}
  {input 1177 {inj_data_i[1] inj_data_i[12] inj_tag_i[9]}}
  {input 1180 {update_i[47]}}
  {input 1181 {inj_data_i[11] redirect_x_i[29]}}
  {input 1184 {inj_data_i[0]}}
  {input 1188 {update_i[48]}}
  {input 1189 {redirect_x_i[19]}}
  {input 1192 {inj_data_i[14]}}
  {input 1194 {redirect_w_i[28]}}
  {input 1196 {redirect_x_i[9]}}
  {input 1198 {redirect_x_i[23]}}
  {input 1202 {redirect_x_i[27]}}
  {input 1205 {redirect_w_i[29]}}
  {input 1207 {update_i[1]}}
  {input 1208 {redirect_x_i[24]}}
  {input 1210 {redirect_w_i[3] redirect_w_i[30]}}
  {input 1212 {redirect_x_i[3]}}
  {input 1213 {redirect_w_i[15]}}
  {input 1214 {redirect_w_i[23] redirect_x_i[28]}}
  {input 1216 {redirect_x_i[25]}}
  {input 1217 {redirect_x_i[6] redirect_x_i[13]}}
  {input 1218 {redirect_w_i[26] redirect_w_i[27]}}
  {input 1219 {redirect_x_i[20] redirect_x_i[26]}}
  {input 1220 {redirect_w_i[5] redirect_w_i[19] redirect_x_i[30]}}
  {input 1221 {redirect_w_i[7] redirect_x_i[7]}}
  {input 1222 {redirect_w_i[20] redirect_x_i[5]}}
  {input 1223 {redirect_w_i[6] redirect_w_i[10] redirect_w_i[12] redirect_x_i[12]}}
  {input 1224 {redirect_x_i[10]}}
  {input 1225 {redirect_w_i[1] redirect_w_i[2]}}
  {input 1226 {redirect_w_i[8] redirect_w_i[22] redirect_x_i[1] redirect_x_i[2] redirect_x_i[4]
      redirect_x_i[8] redirect_x_i[22]}}
  {input 1227 {redirect_w_i[11] redirect_w_i[17] redirect_w_i[21] redirect_x_i[31]}}
  {input 1228 {redirect_w_i[13]}}
  {input 1229 {redirect_x_i[18]}}
  {input 1232 {redirect_w_i[9]}}
  {input 1237 {redirect_w_i[25]}}
  {input 1240 {redirect_x_i[11] redirect_x_i[15] redirect_x_i[17] redirect_x_i[21]}}
  {input 1242 {redirect_w_i[24] redirect_w_i[31]}}
  {input 1247 {update_i[10]}}
  {input 1248 {redirect_w_i[18] update_i[3] update_i[4] update_i[5] update_i[6] update_i[7]
      update_i[8] update_i[9]}}
  {input 1249 {update_i[45]}}
  {input 1250 {redirect_w_i[4]}}
  {input 1254 {update_i[55] update_i[60] update_i[63]}}
  {input 1260 {redirect_w_i[14] redirect_w_i[16]}}
  {input 1261 {redirect_x_i[14] redirect_x_i[16]}}
  {input 1264 {update_i[54]}}
  {input 1265 {update_i[13] update_i[14] update_i[15] update_i[16] update_i[17] update_i[18]
      update_i[19] update_i[20] update_i[21] update_i[22] update_i[23] update_i[24]
      update_i[25] update_i[26] update_i[27] update_i[28] update_i[29] update_i[30]
      update_i[31] update_i[32] update_i[33] update_i[34] update_i[35] update_i[36]
      update_i[37] update_i[38] update_i[39] update_i[40] update_i[41] update_i[42]
      update_i[43] update_i[44] update_i[49] update_i[51] update_i[52] update_i[53]
      update_i[56] update_i[58] update_i[59] update_i[61] update_i[65] update_i[67]
      update_i[69] update_i[71] update_i[72] update_i[73] update_i[74] update_i[75]
      update_i[81]}}
  {input 1266 {update_i[57] update_i[62] update_i[64] update_i[66] update_i[68] update_i[70]
      update_i[76] update_i[77] update_i[78] update_i[79] update_i[80]}}
  {input 1313 {ic_enable_i mem_rsp_valid_i}}
  {input 1315 {mem_rsp_i[68]}}
  {input 1337 {mem_rsp_i[2]}}
  {input 1338 {mem_rsp_i[1]}}
  {input 1350 {mem_rsp_i[3] mem_rsp_i[69]}}
  {input 1351 {mem_rsp_i[8] mem_rsp_i[9] mem_rsp_i[10] mem_rsp_i[11] mem_rsp_i[12]
      mem_rsp_i[13] mem_rsp_i[14] mem_rsp_i[15] mem_rsp_i[16] mem_rsp_i[17] mem_rsp_i[18]
      mem_rsp_i[19] mem_rsp_i[20] mem_rsp_i[21] mem_rsp_i[22] mem_rsp_i[23] mem_rsp_i[24]
      mem_rsp_i[25] mem_rsp_i[26] mem_rsp_i[27] mem_rsp_i[28] mem_rsp_i[29] mem_rsp_i[30]
      mem_rsp_i[31] mem_rsp_i[32] mem_rsp_i[33] mem_rsp_i[34] mem_rsp_i[35] mem_rsp_i[36]
      mem_rsp_i[37]}}
  {input 1352 {mem_rsp_i[4] mem_rsp_i[5] mem_rsp_i[6] mem_rsp_i[7]}}
  {input 1376 {mem_rsp_i[38] mem_rsp_i[39] mem_rsp_i[40] mem_rsp_i[41] mem_rsp_i[42]
      mem_rsp_i[43] mem_rsp_i[44] mem_rsp_i[45] mem_rsp_i[46] mem_rsp_i[47] mem_rsp_i[48]
      mem_rsp_i[49] mem_rsp_i[50] mem_rsp_i[51] mem_rsp_i[52] mem_rsp_i[53] mem_rsp_i[54]
      mem_rsp_i[55] mem_rsp_i[56] mem_rsp_i[57] mem_rsp_i[58] mem_rsp_i[59] mem_rsp_i[60]
      mem_rsp_i[61] mem_rsp_i[62] mem_rsp_i[63] mem_rsp_i[64] mem_rsp_i[65] mem_rsp_i[66]
      mem_rsp_i[67]}}
  {input 1789 {insn_pop_i[1]}}
  {input 1848 {insn_pop_i[0]}}
  {input 2040 {tcm_req_ready_i}}
  {input 2044 {mem_req_ready_i}}
  {output 0 {bist_rsp_o[0] bist_rsp_o[1] bist_rsp_o[2] bist_rsp_o[3] bist_rsp_o[4]
      bist_rsp_o[5] bist_rsp_o[6] bist_rsp_o[7] bist_rsp_o[8] bist_rsp_o[9] bist_rsp_o[10]
      bist_rsp_o[11] bist_rsp_o[12] bist_rsp_o[13] bist_rsp_o[14] bist_rsp_o[15] bist_rsp_o[16]
      bist_rsp_o[17] bist_rsp_o[18] bist_rsp_o[19] bist_rsp_o[20] bist_rsp_o[21] bist_rsp_o[22]
      bist_rsp_o[23] bist_rsp_o[24] bist_rsp_o[25] bist_rsp_o[26] bist_rsp_o[27] bist_rsp_o[28]
      bist_rsp_o[29] bist_rsp_o[30] bist_rsp_o[31] bist_rsp_o[32] bist_rsp_o[33] bist_rsp_o[34]
      bist_rsp_o[35] bist_rsp_o[36] bist_rsp_o[37] bist_rsp_o[38] bist_rsp_o[39] bist_rsp_o[40]
      bist_rsp_o[41] bist_rsp_o[42] bist_rsp_o[43] err_o[3] err_o[5] err_o[6] err_o[7] err_o[8]
      err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16] err_o[17]
      err_o[18] err_o[51] err_o[52] err_o[53] err_o[55] err_o[56] err_o[57] hpm_o[0] hpm_o[1]
      hpm_o[2] hpm_o[3] hpm_o[4] hpm_o[5] insn_o[95] insn_o[222] mem_req_o[0] mem_req_o[1]
      mem_req_o[2] mem_req_o[3] mem_req_o[4] mem_req_o[5] mem_req_o[6] mem_req_o[7]
      mem_req_o[8] mem_req_o[9] mem_req_o[10] mem_req_o[11] mem_req_o[12] mem_req_o[13]
      mem_req_o[14] mem_req_o[15] mem_req_o[16] mem_req_o[17] mem_req_o[18] mem_req_o[19]
      mem_req_o[20] mem_req_o[21] mem_req_o[22] mem_req_o[23] mem_req_o[24] mem_req_o[25]
      mem_req_o[26] mem_req_o[27] mem_req_o[28] mem_req_o[29] mem_req_o[30] mem_req_o[31]
      mem_req_o[32] mem_req_o[33] mem_req_o[34] mem_req_o[35] mem_req_o[36] mem_req_o[37]
      mem_req_o[38] mem_req_o[39] mem_req_o[40] mem_req_o[41] mem_req_o[42] mem_req_o[43]
      mem_req_o[44] mem_req_o[45] mem_req_o[46] mem_req_o[47] mem_req_o[48] mem_req_o[49]
      mem_req_o[50] mem_req_o[51] mem_req_o[52] mem_req_o[53] mem_req_o[54] mem_req_o[55]
      mem_req_o[56] mem_req_o[57] mem_req_o[58] mem_req_o[59] mem_req_o[60] mem_req_o[61]
      mem_req_o[62] mem_req_o[63] mem_req_o[64] mem_req_o[65] mem_req_o[66] mem_req_o[67]
      mem_req_o[68] mem_req_o[69] mem_req_o[70] mem_req_o[71] mem_req_o[72] mem_req_o[73]
      mem_req_o[74] mem_req_o[75] mem_req_o[76] mem_req_o[77] mem_req_o[79] mem_req_o[80]
      mem_req_o[81] mem_req_o[82] mem_req_o[113] mem_req_o[119] mem_req_o[120] mem_req_o[121]
      tcm_req_o[3] tcm_req_o[4] tcm_req_o[5] tcm_req_o[6] tcm_req_o[7] tcm_req_o[8]
      tcm_req_o[9] tcm_req_o[10] tcm_req_o[11] tcm_req_o[12] tcm_req_o[13] tcm_req_o[14]
      tcm_req_o[15] tcm_req_o[16] tcm_req_o[17] tcm_req_o[18] tcm_req_o[19] tcm_req_o[20]
      tcm_req_o[21] tcm_req_o[22] tcm_req_o[23] tcm_req_o[24] tcm_req_o[25] tcm_req_o[26]
      tcm_req_o[27] tcm_req_o[28] tcm_req_o[29] tcm_req_o[30] tcm_req_o[31] tcm_req_o[32]
      tcm_req_o[33] tcm_req_o[34] tcm_req_o[35] tcm_req_o[36] tcm_req_o[37] tcm_req_o[38]
      tcm_req_o[39] tcm_req_o[40] tcm_req_o[41] tcm_req_o[42] tcm_req_o[43] tcm_req_o[44]
      tcm_req_o[45] tcm_req_o[46] tcm_req_o[47] tcm_req_o[48] tcm_req_o[49] tcm_req_o[50]
      tcm_req_o[51] tcm_req_o[52] tcm_req_o[53] tcm_req_o[54] tcm_req_o[55] tcm_req_o[56]
      tcm_req_o[57] tcm_req_o[58] tcm_req_o[59] tcm_req_o[60] tcm_req_o[61] tcm_req_o[62]
      tcm_req_o[63] tcm_req_o[64] tcm_req_o[65] tcm_req_o[66] tcm_req_o[67] tcm_req_o[68]
      tcm_req_o[69] tcm_req_o[70] tcm_req_o[71] tcm_req_o[72] tcm_req_o[73] tcm_req_o[74]
      tcm_req_o[75] tcm_req_o[76] tcm_req_o[77] tcm_req_o[78] tcm_req_o[79] tcm_req_o[80]
      tcm_req_o[81] tcm_req_o[82] tcm_req_o[83] tcm_req_o[84] tcm_req_o[85] tcm_req_o[118]
      tcm_req_o[119]}}
  {output 517 {tcm_req_o[0]}}
  {output 715 {inj_tag_done_o}}
  {output 747 {tcm_req_o[116]}}
  {output 756 {tcm_req_o[115]}}
  {output 759 {inj_data_done_o}}
  {output 800 {tcm_req_o[94]}}
  {output 834 {tcm_req_o[86]}}
  {output 835 {ic_check_busy_o}}
  {output 855 {tcm_req_o[87]}}
  {output 856 {tcm_req_o[91] tcm_req_o[92]}}
  {output 859 {tcm_req_o[88] tcm_req_o[90] tcm_req_o[93]}}
  {output 860 {tcm_req_o[89]}}
  {output 1018 {ic_invalidate_busy_o}}
  {output 1026 {insn_o[148] insn_o[149] insn_o[150] insn_o[151] insn_o[152] insn_o[153]
      insn_o[154] insn_o[155]}}
  {output 1028 {insn_o[158] insn_o[159] insn_o[160] insn_o[161] insn_o[162] insn_o[163]
      insn_o[164] insn_o[165] insn_o[166] insn_o[167] insn_o[168] insn_o[169] insn_o[170]
      insn_o[171] insn_o[172] insn_o[173] insn_o[174] insn_o[175] insn_o[176] insn_o[177]
      insn_o[178] insn_o[179] insn_o[180] insn_o[181] insn_o[182] insn_o[183] insn_o[184]
      insn_o[185] insn_o[186] insn_o[187]}}
  {output 1031 {insn_o[21] insn_o[22] insn_o[23] insn_o[24] insn_o[25] insn_o[26] insn_o[27]
      insn_o[28]}}
  {output 1034 {insn_o[31] insn_o[32] insn_o[33] insn_o[34] insn_o[35] insn_o[36] insn_o[37]
      insn_o[38] insn_o[39] insn_o[40] insn_o[41] insn_o[42] insn_o[43] insn_o[44] insn_o[45]
      insn_o[46] insn_o[47] insn_o[48] insn_o[49] insn_o[50] insn_o[51] insn_o[52] insn_o[53]
      insn_o[54] insn_o[55] insn_o[56] insn_o[57] insn_o[58] insn_o[59] insn_o[60]}}
  {output 1039 {insn_o[147]}}
  {output 1045 {insn_o[20]}}
  {output 1050 {insn_o[156] insn_o[157]}}
  {output 1056 {insn_o[29] insn_o[30]}}
  {output 1087 {insn_o[188]}}
  {output 1090 {insn_o[61]}}
  {output 1093 {insn_o[15] insn_o[142]}}
  {output 1096 {insn_o[17] insn_o[18] insn_o[19] insn_o[144] insn_o[145] insn_o[146]}}
  {output 1140 {tcm_req_o[2]}}
  {output 1144 {mem_req_o[85] mem_req_o[86] mem_req_o[87] mem_req_o[88] mem_req_o[89]
      mem_req_o[90] mem_req_o[91] mem_req_o[92] mem_req_o[93] mem_req_o[94] mem_req_o[95]
      mem_req_o[96] mem_req_o[97] mem_req_o[98] mem_req_o[99] mem_req_o[100] mem_req_o[101]
      mem_req_o[102] mem_req_o[103] mem_req_o[104] mem_req_o[105] mem_req_o[106] mem_req_o[107]}}
  {output 1145 {tcm_req_valid_o}}
  {output 1150 {insn_o[16]}}
  {output 1152 {insn_o[143]}}
  {output 1162 {mem_req_o[83] mem_req_o[84]}}
  {output 1163 {tcm_req_o[1]}}
  {output 1174 {tcm_req_o[103]}}
  {output 1177 {insn_o[224] tcm_req_o[97]}}
  {output 1180 {insn_o[96]}}
  {output 1183 {insn_o[247] insn_o[248] insn_o[249] insn_o[250] insn_o[251]}}
  {output 1184 {insn_o[225] insn_o[226] insn_o[227] insn_o[228] insn_o[229] insn_o[230]
      insn_o[231] insn_o[232] insn_o[233] insn_o[234] insn_o[235] insn_o[236] insn_o[237]
      insn_o[238] insn_o[239] insn_o[240] insn_o[241] insn_o[242] insn_o[243] insn_o[244]
      insn_o[245] insn_o[246] insn_o[252] insn_o[253] tcm_req_o[111]}}
  {output 1185 {insn_o[97] tcm_req_o[102] tcm_req_o[107] tcm_req_o[109]}}
  {output 1186 {tcm_req_o[99] tcm_req_o[108]}}
  {output 1187 {insn_o[120] insn_o[121] insn_o[122] insn_o[123] insn_o[124] tcm_req_o[112]}}
  {output 1188 {insn_o[98] insn_o[99] insn_o[100] insn_o[101] insn_o[102] insn_o[103]
      insn_o[104] insn_o[105] insn_o[106] insn_o[107] insn_o[108] insn_o[109] insn_o[110]
      insn_o[111] insn_o[112] insn_o[113] insn_o[114] insn_o[115] insn_o[116] insn_o[117]
      insn_o[118] insn_o[119] insn_o[125] insn_o[126]}}
  {output 1192 {insn_o[223]}}
  {output 1193 {mem_req_o[78]}}
  {output 1195 {tcm_req_o[100] tcm_req_o[110]}}
  {output 1204 {tcm_req_o[98]}}
  {output 1206 {tcm_req_o[113]}}
  {output 1210 {tcm_req_o[106]}}
  {output 1211 {tcm_req_o[105]}}
  {output 1213 {tcm_req_o[104]}}
  {output 1218 {tcm_req_o[95] tcm_req_o[114]}}
  {output 1226 {tcm_req_o[101]}}
  {output 1232 {tcm_req_o[96]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[4] err_o[19] err_o[20] err_o[21] err_o[22]
      err_o[23] err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31]
      err_o[32] err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40]
      err_o[41] err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49]
      err_o[50] err_o[54]}}
  {output 1285 {insn_o[218]}}
  {output 1286 {insn_o[91]}}
  {output 1292 {insn_o[216]}}
  {output 1298 {insn_o[215]}}
  {output 1300 {insn_o[92]}}
  {output 1304 {insn_o[219]}}
  {output 1308 {insn_o[217]}}
  {output 1309 {insn_o[89]}}
  {output 1313 {insn_o[90]}}
  {output 1314 {err_o[58]}}
  {output 1315 {insn_o[88] insn_o[220]}}
  {output 1316 {insn_o[221]}}
  {output 1318 {insn_o[94]}}
  {output 1319 {insn_o[93]}}
  {output 1353 {tcm_req_o[117]}}
  {output 1411 {insn_o[82]}}
  {output 1424 {insn_o[87]}}
  {output 1426 {insn_o[81]}}
  {output 1427 {insn_o[85]}}
  {output 1434 {insn_o[83]}}
  {output 1436 {insn_o[86]}}
  {output 1440 {insn_o[210]}}
  {output 1442 {insn_o[212]}}
  {output 1448 {insn_o[84] insn_o[214]}}
  {output 1451 {insn_o[213]}}
  {output 1454 {insn_o[211]}}
  {output 1458 {insn_o[79]}}
  {output 1459 {insn_o[80]}}
  {output 1460 {insn_o[209]}}
  {output 1466 {insn_o[206]}}
  {output 1467 {insn_o[207]}}
  {output 1474 {insn_o[208]}}
  {output 1539 {idle_o[0]}}
  {output 1541 {idle_o[1]}}
  {output 1547 {insn_o[131]}}
  {output 1548 {insn_o[128]}}
  {output 1557 {insn_o[129]}}
  {output 1559 {insn_o[4]}}
  {output 1561 {insn_o[70] insn_o[130]}}
  {output 1562 {insn_o[2]}}
  {output 1564 {insn_o[1] insn_o[72]}}
  {output 1566 {insn_o[71]}}
  {output 1567 {insn_o[68]}}
  {output 1568 {insn_o[69]}}
  {output 1571 {insn_o[3]}}
  {output 1573 {insn_o[62]}}
  {output 1575 {insn_o[0]}}
  {output 1580 {insn_o[75]}}
  {output 1581 {insn_o[63] insn_o[189]}}
  {output 1587 {insn_o[66]}}
  {output 1590 {insn_o[74]}}
  {output 1591 {insn_o[193]}}
  {output 1593 {insn_o[195] insn_o[196] insn_valid_o[1]}}
  {output 1594 {insn_o[67]}}
  {output 1595 {insn_o[73] insn_o[202]}}
  {output 1596 {insn_o[191]}}
  {output 1599 {insn_o[11]}}
  {output 1601 {insn_o[140]}}
  {output 1602 {insn_o[13] insn_o[64]}}
  {output 1603 {insn_o[9]}}
  {output 1604 {insn_o[127] insn_o[199] insn_valid_o[0]}}
  {output 1605 {insn_o[200]}}
  {output 1606 {insn_o[10] insn_o[194]}}
  {output 1607 {insn_o[5] insn_o[6] insn_o[7] insn_o[8] insn_o[12] insn_o[14] insn_o[198]
      insn_o[201]}}
  {output 1609 {insn_o[197]}}
  {output 1611 {insn_o[190]}}
  {output 1614 {insn_o[192]}}
  {output 1619 {insn_o[133] insn_o[139]}}
  {output 1621 {insn_o[136]}}
  {output 1625 {insn_o[138]}}
  {output 1629 {insn_o[65]}}
  {output 1630 {insn_o[135]}}
  {output 1640 {insn_o[137]}}
  {output 1641 {insn_o[134] insn_o[141]}}
  {output 1642 {insn_o[132]}}
  {output 1649 {mem_req_o[110]}}
  {output 1652 {insn_o[76]}}
  {output 1659 {mem_req_o[111]}}
  {output 1660 {insn_o[204]}}
  {output 1663 {insn_o[78]}}
  {output 1667 {insn_o[77] mem_req_o[109]}}
  {output 1680 {insn_o[205]}}
  {output 1685 {mem_req_o[108]}}
  {output 1693 {insn_o[203]}}
  {output 1738 {mem_req_o[112]}}
  {output 1753 {mem_req_o[115]}}
  {output 1754 {mem_req_o[114]}}
  {output 1764 {mem_req_o[118]}}
  {output 1765 {mem_req_o[117]}}
  {output 1776 {mem_req_valid_o}}
  {output 1800 {mem_req_o[116]}}
}
dict set idscp_budgets idscp_cp_top {
  {input 0 {bist_req_i[0] bist_req_i[1] bist_req_i[2] bist_req_i[3] bist_req_i[4] bist_req_i[5]
      bist_req_i[6] bist_req_i[7] bist_req_i[8] bist_req_i[9] bist_req_i[10] bist_req_i[11]
      bist_req_i[12] bist_req_i[13] bist_req_i[14] bist_req_i[15] bist_req_i[16] bist_req_i[17]
      bist_req_i[18] bist_req_i[19] bist_req_i[20] bist_req_i[21] bist_req_i[22] bist_req_i[23]
      bist_req_i[24] bist_req_i[25] bist_req_i[26] bist_req_i[27] bist_req_i[28] bist_req_i[29]
      bist_req_i[30] bist_req_i[31] bist_req_i[32] bist_req_i[33] bist_req_i[34] bist_req_i[35]
      bist_req_i[36] bist_req_i[37] bist_req_i[38] bist_req_i[39] bist_req_i[40] bist_req_i[41]
      bist_req_i[42] bist_req_i[43] bist_req_i[44] bist_req_i[45] bist_req_i[46] bist_req_i[47]
      bist_req_i[48] bist_req_i[49] bist_req_i[50] bist_req_i[51] bist_req_i[52] bist_req_i[53]
      bist_req_i[54] bist_req_i[55] bist_req_i[56] bist_req_i[57] bist_req_i[58] bist_req_i[59]
      bist_req_i[60] bist_req_i[61] bist_req_i[62] bist_req_i[63] bist_req_i[64] bist_req_i[65]
      bist_req_i[66] bist_req_i[67] bist_req_i[68] bist_req_i[69] bist_req_i[70] bist_req_i[71]
      bist_req_i[72] bist_req_i[73] bist_req_i[74] bist_req_i[75] bist_req_i[76] bist_req_i[77]
      bist_req_i[78] bist_req_i[79] bist_req_i[80] bist_req_i[81] bist_req_i[82] bist_req_i[83]
      bist_req_i[84] bist_req_i[85] bist_req_i[86] bist_req_i[87] bist_req_i[88] bist_req_i[89]
      bist_req_i[90] bist_req_i[91] bist_req_i[92] bist_req_i[93] bist_req_i[94] bist_req_i[95]
      bist_req_i[96] bist_req_i[97] bist_req_i[98] bist_req_i[99] bist_req_i[100]
      bist_req_i[101] bist_req_i[102] bist_req_i[103] bist_req_i[104] bist_req_i[105]
      bist_req_i[106] bist_req_i[107] bist_req_i[108] bist_req_i[109] bist_req_i[110]
      bist_req_i[111] bist_req_i[112] bist_req_i[113] bist_req_i[114] bist_req_i[115]
      bist_req_i[116] bist_req_i[117] bist_req_i[118] bist_req_i[119] bist_req_i[120]
      bist_req_i[121] bist_req_i[122] bist_req_i[123] bist_req_i[124] bist_req_i[125]
      bist_req_i[126] bist_req_i[127] bist_req_i[128] bist_req_i[129] bist_req_i[130]
      bist_req_i[131] bist_req_i[132] bist_req_i[133] bist_req_i[134] bist_req_i[135]
      bist_req_i[136] bist_req_i[137] bist_req_i[138] bist_req_i[139] bist_req_i[140]
      bist_req_i[141] bist_req_i[142] bist_req_i[143] bist_req_i[144] bist_req_i[145]
      bist_req_i[146] bist_req_i[147] bist_req_i[148] bist_req_i[149] bist_req_i[150]
      bist_req_i[151] bist_req_i[152] bist_req_i[153] bist_req_i[154] bist_req_i[155]
      bist_req_i[156] bist_req_i[157] bist_req_i[158] bist_req_i[159] bist_req_i[160]
      bist_req_i[161] bist_req_i[162] bist_req_i[163] bist_req_i[164] bist_req_i[165]
      bist_req_i[166] bist_req_i[167] bist_req_i[168] bist_req_i[169] bist_req_i[170]
      bist_req_i[171] bist_req_i[172] bist_req_i[173] bist_req_i[174] bist_req_i[175]
      bist_req_i[176] bist_req_i[177] bist_req_i[178] bist_req_i[179] bist_req_i[180]
      bist_req_i[181] bist_req_i[182] bist_req_i[183] bist_req_i[184] bist_req_i[185]
      bist_req_i[186] bist_req_i[187] bist_req_i[188] bist_req_i[189] bist_req_i[190]
      bist_req_i[191] bist_req_i[192] bist_req_i[193] bist_req_i[194] bist_req_i[195]
      bist_req_i[196] bist_req_i[197] bist_req_i[198] bist_req_i[199] bist_req_i[200]
      bist_req_i[201] bist_req_i[202] bist_req_i[203] bist_req_i[204] bist_req_i[205]
      bist_req_i[206] bist_req_i[207] bist_req_i[208] bist_req_i[209] bist_req_i[210]
      bist_req_i[211] bist_req_i[212] bist_req_i[213] bist_req_i[214] bist_req_i[215]
      bist_req_i[216] bist_req_i[217] bist_req_i[218] bist_req_i[219] bist_req_i[220]
      bist_req_i[221] bist_req_i[222] bist_req_i[223] bist_req_i[224] bist_req_i[225]
      bist_req_i[226] bist_req_i[227] bist_req_i[228] bist_req_i[229] bist_req_i[230]
      bist_req_i[231] bist_req_i[232] bist_req_i[233] bist_req_i[234] bist_req_i[235]
      bist_req_i[236] bist_req_i[237] bist_req_i[238] bist_req_i[239] bist_req_i[240]
      bist_req_i[241] bist_req_i[242] bist_req_i[243] bist_req_i[244] bist_req_i[245]
      bist_req_i[246] bist_req_i[247] bist_req_i[248] bist_req_i[249] bist_req_i[250]
      bist_req_i[251] bist_req_i[252] bist_req_i[253] bist_req_i[254] bist_req_i[255]
      bist_req_i[256] bist_req_i[257] bist_req_i[258] bist_req_i[259] bist_req_i[260]
      bist_req_i[261] bist_req_i[262] bist_req_i[263] bist_req_i[264] bist_req_i[265]
      bist_req_i[266] bist_req_i[267] bist_req_i[268] bist_req_i[269] bist_req_i[270]
      bist_req_i[271] bist_req_i[272] bist_req_i[273] bist_req_i[274] bist_req_i[275]
      bist_req_i[276] bist_req_i[277] bist_req_i[278] bist_req_i[279] bist_req_i[280]
      bist_req_i[281] bist_req_i[282] bist_req_i[283] bist_req_i[284] bist_req_i[285]
      bist_req_i[286] bist_req_i[287] bist_req_i[288] bist_req_i[289] bist_req_i[290]
      bist_req_i[291] bist_req_i[292] bist_req_i[293] bist_req_i[294] bist_req_i[295]
      bist_req_i[296] bist_req_i[297] bist_req_i[298] bist_req_i[299] bist_req_i[300]
      bist_req_i[301] bist_req_i[302] bist_req_i[303] bist_req_i[304] bist_req_i[305]
      bist_req_i[306] bist_req_i[307] bist_req_i[308] bist_req_i[309] bist_req_i[310]
      bist_req_i[311] bist_req_i[312] bist_req_i[313] bist_req_i[314] bist_req_i[315]
      bist_req_i[316] bist_req_i[317] bist_req_i[318] bist_req_i[319] bist_req_i[320]
      bist_req_i[321] bist_req_i[322] bist_req_i[323] bist_req_i[324] bist_req_i[325]
      bist_req_i[326] bist_req_i[327] bist_req_i[328] bist_req_i[329] bist_req_i[330]
      bist_req_i[331] bist_req_i[332] bist_req_i[333] bist_req_i[334] bist_req_i[335]
      bist_req_i[336] bist_req_i[337] bist_req_i[338] bist_req_i[339] bist_req_i[340]
      bist_req_i[341] bist_req_i[342] bist_req_i[343] bist_req_i[344] bist_req_i[345]
      bist_req_i[346] bist_req_i[347] bist_req_i[348] bist_req_i[349] bist_req_i[350]
      bist_req_i[351] bist_req_i[352] bist_req_i[353] bist_req_i[354] bist_req_i[355]
      bist_req_i[356] bist_req_i[357] bist_req_i[358] bist_req_i[359] dbg_trig_i[0]
      dbg_trig_i[1] dbg_trig_i[70] dbg_trig_i[71] dbg_trig_i[140] dbg_trig_i[141]
      dbg_trig_i[210] dbg_trig_i[211] dbg_trig_i[280] dbg_trig_i[281] dbg_trig_i[350]
      dbg_trig_i[351] dbg_trig_i[420] dbg_trig_i[421] dbg_trig_i[490] dbg_trig_i[491]
      hpm_dc_i[0] hpm_dc_i[1] hpm_dc_i[2] hpm_dc_i[3] hpm_dc_i[4] hpm_dc_i[5] hpm_dc_sb_full_i
      hpm_ext_i[0] hpm_ext_i[1] hpm_ext_i[2] hpm_ext_i[3] hpm_ext_i[4] hpm_ext_i[5]
      hpm_ext_i[6] hpm_ext_i[7] hpm_ext_i[8] hpm_ext_i[9] hpm_ext_i[10] hpm_ext_i[11]
      hpm_fe_i[0] hpm_fe_i[1] hpm_fe_i[2] hpm_fe_i[3] hpm_fe_i[4] hpm_fe_i[5] insn_i[95]
      insn_i[222] lsu_rsp_i[39] lsu_rsp_i[40] lsu_rsp_i[41] rc_ctrl_i[0] rc_ctrl_i[38]
      rcv_inj_i[0] rcv_inj_i[1] rcv_inj_i[2] rcv_inj_i[3] rcv_inj_i[4] rcv_inj_i[5]
      rcv_inj_i[6] rcv_inj_i[7] rcv_inj_i[8] rcv_inj_i[9] rcv_inj_i[10] rcv_inj_i[11]
      rcv_inj_i[12] rcv_inj_i[13] rcv_inj_i[14] rcv_inj_i[15] rcv_inj_i[16] rcv_inj_i[17]
      rcv_inj_i[18] rcv_inj_i[19] rcv_inj_i[20] rcv_inj_i[21] rcv_inj_i[22] rcv_inj_i[23]
      rcv_inj_i[24] rcv_inj_i[25] rcv_inj_i[26] rcv_inj_i[27] rcv_inj_i[28] rcv_inj_i[29]
      rcv_inj_i[30] rcv_inj_i[31] rcv_inj_i[32] rcv_inj_i[33] rcv_inj_i[34] rcv_inj_i[35]
      rcv_inj_i[36] rcv_inj_i[37] rcv_inj_i[38] rcv_inj_i[39] rcv_inj_i[40] rcv_inj_i[41]
      rcv_inj_i[42] rcv_inj_i[43] rcv_inj_i[44] rcv_inj_i[45] rcv_inj_i[46] rcv_inj_i[47]
      rcv_inj_i[48] rcv_inj_i[49] rcv_inj_i[50] rcv_inj_i[51] rcv_inj_i[52] rcv_inj_i[53]
      rcv_inj_i[54] rcv_inj_i[55] rcv_inj_i[56] rcv_inj_i[57] rcv_inj_i[58] rcv_inj_i[59]
      rcv_inj_i[60] rcv_inj_i[61] rcv_inj_i[62] rcv_inj_i[63] rcv_inj_i[64] rcv_inj_i[65]
      rcv_inj_i[66] rcv_inj_i[67] rcv_inj_i[68] rcv_inj_i[69] rcv_inj_i[70] rcv_inj_i[71]
      rcv_inj_i[72] rcv_inj_i[73] rcv_inj_i[74] rcv_inj_i[75] rcv_inj_i[76] rcv_inj_i[77]
      rcv_inj_i[78] rcv_inj_i[79] rcv_inj_i[80] rcv_inj_i[81] rcv_inj_i[82] rcv_inj_i[83]
      rcv_inj_i[84] rcv_inj_i[85] rcv_inj_i[86] rcv_inj_i[87] rcv_inj_i[88] rcv_inj_i[89]
      rcv_inj_i[90] rcv_inj_i[91] rcv_inj_i[92] rcv_inj_i[93] rcv_inj_i[94] rcv_inj_i[95]
      rcv_ld_i[0] rcv_ld_i[1] rcv_ld_i[2] rcv_ld_i[3] rcv_ld_i[4] rcv_ld_i[5] rcv_ld_i[6]
      rcv_ld_i[7] rcv_ld_i[8] rcv_ld_i[9] rcv_ld_i[10] rcv_ld_i[11] rcv_ld_i[12] rcv_ld_i[13]
      rcv_ld_i[14] rcv_ld_i[15] rcv_ld_i[16] rcv_ld_i[17] rcv_ld_i[18] rcv_ld_i[19]
      rcv_ld_i[20] rcv_ld_i[21] rcv_ld_i[22] rcv_ld_i[23] rcv_ld_i[24] rcv_ld_i[25]
      rcv_ld_i[26] rcv_ld_i[27] rcv_ld_i[28] rcv_ld_i[29] rcv_ld_i[30] rcv_ld_i[31]
      rcv_ld_i[32] rcv_ld_i[33] rcv_ld_i[34] rcv_ld_i[35] rcv_ld_i[36] rcv_ld_i[37]
      rcv_ld_i[38] rcv_ld_i[39] rcv_rel_ready_i rcv_st_i[0] rcv_st_i[1] rcv_st_i[2] rcv_st_i[3]
      rcv_st_i[4] rcv_st_i[5] rcv_st_i[6] rcv_st_i[7] rcv_st_i[8] rcv_st_i[9] rcv_st_i[10]
      rcv_st_i[11] rcv_st_i[12] rcv_st_i[13] rcv_st_i[14] rcv_st_i[15] rcv_st_i[16]
      rcv_st_i[17] rcv_st_i[18] rcv_st_i[19] rcv_st_i[20] rcv_st_i[21] rcv_st_i[22]
      rcv_st_i[23] rcv_st_i[24] rcv_st_i[25] rcv_st_i[26] rcv_st_i[27] rcv_st_i[28]
      rcv_st_i[29] rcv_st_i[30] rcv_st_i[31] rcv_st_i[32] rcv_st_i[33] rcv_st_i[34]
      rcv_st_i[35] rcv_st_i[36] rcv_st_i[37] rcv_st_i[38] rcv_st_i[39] rcv_st_i[40]
      rcv_st_i[41] rcv_st_i[42] rcv_st_i[43] rcv_st_i[44] rcv_st_i[45] rcv_st_i[46]
      rcv_st_i[47] rcv_st_i[48] rcv_st_i[49] rcv_st_i[50] rcv_st_i[51] rcv_st_i[52]
      rcv_st_i[53] rcv_st_i[54] rcv_st_i[55] rcv_st_i[56] rcv_st_i[57] rcv_st_i[58]
      rcv_st_i[59] rcv_st_i[60] rcv_st_i[61] rcv_st_i[62] rcv_st_i[63] rcv_st_i[64]
      rcv_st_i[65] rcv_st_i[66] rcv_st_i[67] rcv_st_i[68] rcv_st_i[69] rcv_st_i[70]
      rcv_st_i[71] rcv_st_i[72] rcv_st_i[73] rcv_st_i[74] rcv_st_valid_i reg_req_i[0]
      reg_req_i[1] reg_req_i[2] reg_req_i[3] reg_req_i[4] reg_req_i[5] reg_req_i[6]
      reg_req_i[7] reg_req_i[8] reg_req_i[9] reg_req_i[10] reg_req_i[11] reg_req_i[12]
      reg_req_i[13] reg_req_i[14] reg_req_i[15] reg_req_i[16] reg_req_i[17] reg_req_i[18]
      reg_req_i[19] reg_req_i[20] reg_req_i[21] reg_req_i[22] reg_req_i[23] reg_req_i[24]
      reg_req_i[25] reg_req_i[26] reg_req_i[27] reg_req_i[28] reg_req_i[29] reg_req_i[30]
      reg_req_i[31] reg_req_i[32] reg_req_i[33] reg_req_i[34] reg_req_i[35] reg_req_i[36]
      reg_req_i[37] reg_req_i[38] reg_req_i[39] reg_req_i[40] reg_req_i[41] reg_req_i[42]
      reg_req_i[43] reg_req_i[44] reg_req_i[45] reg_req_i[46] reg_req_i[47] reg_req_i[48]
      reg_req_i[49] reg_req_i[50] reg_req_i[51] reg_req_i[52] reg_req_i[53] reg_req_i[54]
      reg_req_i[55] reg_req_i[56] reg_req_i[57] reg_req_i[58] reg_req_i[59] reg_req_i[60]
      reg_req_i[61] reg_req_i[62] reg_req_i[63] reg_req_i[64] reg_req_i[65] reg_req_i[66]
      reg_req_i[67] reg_req_i[68] reg_req_i[69] reg_req_i[70] reg_req_i[71] reg_req_i[72]
      reg_req_i[73] reg_req_valid_i}}
  {input 344 {rc_ctrl_i[75]}}
  {input 347 {rc_ctrl_i[37]}}
  {input 409 {rc_ctrl_i[74]}}
  {input 430 {rc_ctrl_i[36]}}
  {input 447 {dbg_trig_i[406]}}
  {input 450 {dbg_trig_i[398]}}
  {input 453 {dbg_trig_i[546]}}
  {input 455 {dbg_trig_i[388]}}
  {input 456 {dbg_trig_i[318] dbg_trig_i[336] dbg_trig_i[543]}}
  {input 458 {dbg_trig_i[547] dbg_trig_i[552]}}
  {input 459 {dbg_trig_i[108] dbg_trig_i[328]}}
  {input 461 {dbg_trig_i[531]}}
  {input 462 {dbg_trig_i[534] dbg_trig_i[537]}}
  {input 463 {dbg_trig_i[540] dbg_trig_i[541] dbg_trig_i[542] dbg_trig_i[545] dbg_trig_i[551]
      dbg_trig_i[553] dbg_trig_i[555]}}
  {input 464 {dbg_trig_i[109] dbg_trig_i[538] dbg_trig_i[548]}}
  {input 465 {dbg_trig_i[374] dbg_trig_i[528] dbg_trig_i[533] dbg_trig_i[535]}}
  {input 466 {dbg_trig_i[104] dbg_trig_i[125] dbg_trig_i[249] dbg_trig_i[532] dbg_trig_i[550]}}
  {input 467 {dbg_trig_i[366]}}
  {input 468 {dbg_trig_i[407] dbg_trig_i[415] dbg_trig_i[476] dbg_trig_i[525]}}
  {input 469 {dbg_trig_i[118] dbg_trig_i[133] dbg_trig_i[458]}}
  {input 470 {dbg_trig_i[121] dbg_trig_i[128] dbg_trig_i[319] dbg_trig_i[389] dbg_trig_i[539]
      dbg_trig_i[554]}}
  {input 471 {dbg_trig_i[394] dbg_trig_i[412] dbg_trig_i[473] dbg_trig_i[485] dbg_trig_i[544]
      dbg_trig_i[549]}}
  {input 472 {dbg_trig_i[110] dbg_trig_i[274] dbg_trig_i[356] dbg_trig_i[482]}}
  {input 473 {dbg_trig_i[34] dbg_trig_i[183] dbg_trig_i[256] dbg_trig_i[304] dbg_trig_i[397]
      dbg_trig_i[402] dbg_trig_i[411] dbg_trig_i[477] dbg_trig_i[536]}}
  {input 474 {dbg_trig_i[107] dbg_trig_i[245] dbg_trig_i[253] dbg_trig_i[258] dbg_trig_i[273]
      dbg_trig_i[392] dbg_trig_i[400] dbg_trig_i[526]}}
  {input 475 {dbg_trig_i[105] dbg_trig_i[106] dbg_trig_i[111] dbg_trig_i[120] dbg_trig_i[129]
      dbg_trig_i[244] dbg_trig_i[246] dbg_trig_i[248] dbg_trig_i[250] dbg_trig_i[265]
      dbg_trig_i[269] dbg_trig_i[385] dbg_trig_i[401] dbg_trig_i[530]}}
  {input 476 {dbg_trig_i[186] dbg_trig_i[337] dbg_trig_i[345] dbg_trig_i[391] dbg_trig_i[395]
      dbg_trig_i[399] dbg_trig_i[403] dbg_trig_i[405] dbg_trig_i[408] dbg_trig_i[413]
      dbg_trig_i[464]}}
  {input 477 {dbg_trig_i[122] dbg_trig_i[132] dbg_trig_i[134] dbg_trig_i[296] dbg_trig_i[393]
      dbg_trig_i[410] dbg_trig_i[467] dbg_trig_i[469] dbg_trig_i[481] dbg_trig_i[514]
      dbg_trig_i[524]}}
  {input 478 {dbg_trig_i[55] dbg_trig_i[112] dbg_trig_i[115] dbg_trig_i[117] dbg_trig_i[123]
      dbg_trig_i[126] dbg_trig_i[127] dbg_trig_i[130] dbg_trig_i[131] dbg_trig_i[460]
      dbg_trig_i[468] dbg_trig_i[470] dbg_trig_i[471] dbg_trig_i[472] dbg_trig_i[474]
      dbg_trig_i[475] dbg_trig_i[479] dbg_trig_i[483] dbg_trig_i[527]}}
  {input 479 {dbg_trig_i[41] dbg_trig_i[65] dbg_trig_i[114] dbg_trig_i[119] dbg_trig_i[204]
      dbg_trig_i[342] dbg_trig_i[386] dbg_trig_i[396] dbg_trig_i[404] dbg_trig_i[462]
      dbg_trig_i[466] dbg_trig_i[478] dbg_trig_i[529]}}
  {input 480 {dbg_trig_i[38] dbg_trig_i[59] dbg_trig_i[116] dbg_trig_i[124] dbg_trig_i[135]
      dbg_trig_i[247] dbg_trig_i[260] dbg_trig_i[270] dbg_trig_i[275] dbg_trig_i[286]
      dbg_trig_i[324] dbg_trig_i[332] dbg_trig_i[455] dbg_trig_i[465] dbg_trig_i[511]}}
  {input 481 {dbg_trig_i[63] dbg_trig_i[179] dbg_trig_i[182] dbg_trig_i[188] dbg_trig_i[199]
      dbg_trig_i[203] dbg_trig_i[252] dbg_trig_i[320] dbg_trig_i[327] dbg_trig_i[329]
      dbg_trig_i[341] dbg_trig_i[390] dbg_trig_i[409] dbg_trig_i[414] dbg_trig_i[461]
      dbg_trig_i[480] dbg_trig_i[496]}}
  {input 482 {dbg_trig_i[35] dbg_trig_i[48] dbg_trig_i[51] dbg_trig_i[58] dbg_trig_i[72]
      dbg_trig_i[76] dbg_trig_i[113] dbg_trig_i[174] dbg_trig_i[175] dbg_trig_i[176]
      dbg_trig_i[181] dbg_trig_i[195] dbg_trig_i[255] dbg_trig_i[257] dbg_trig_i[259]
      dbg_trig_i[264] dbg_trig_i[266] dbg_trig_i[272] dbg_trig_i[315] dbg_trig_i[330]
      dbg_trig_i[387] dbg_trig_i[515]}}
  {input 483 {dbg_trig_i[205] dbg_trig_i[217] dbg_trig_i[251] dbg_trig_i[254] dbg_trig_i[262]
      dbg_trig_i[267] dbg_trig_i[271] dbg_trig_i[322] dbg_trig_i[459] dbg_trig_i[520]}}
  {input 484 {dbg_trig_i[42] dbg_trig_i[77] dbg_trig_i[268] dbg_trig_i[326] dbg_trig_i[331]
      dbg_trig_i[333] dbg_trig_i[334] dbg_trig_i[335] dbg_trig_i[339] dbg_trig_i[343]
      dbg_trig_i[456] dbg_trig_i[502] dbg_trig_i[523]}}
  {input 485 {dbg_trig_i[39] dbg_trig_i[45] dbg_trig_i[185] dbg_trig_i[187] dbg_trig_i[325]
      dbg_trig_i[338] dbg_trig_i[340] dbg_trig_i[375] dbg_trig_i[383] dbg_trig_i[384]
      dbg_trig_i[457] dbg_trig_i[484] dbg_trig_i[499] dbg_trig_i[505]}}
  {input 486 {dbg_trig_i[46] dbg_trig_i[47] dbg_trig_i[184] dbg_trig_i[316] dbg_trig_i[357]
      dbg_trig_i[454] dbg_trig_i[463] dbg_trig_i[500] dbg_trig_i[507] dbg_trig_i[513]}}
  {input 487 {dbg_trig_i[43] dbg_trig_i[44] dbg_trig_i[50] dbg_trig_i[180] dbg_trig_i[190]
      dbg_trig_i[200] dbg_trig_i[263] dbg_trig_i[362] dbg_trig_i[444] dbg_trig_i[493]
      dbg_trig_i[509] dbg_trig_i[510] dbg_trig_i[517] dbg_trig_i[519]}}
  {input 488 {dbg_trig_i[37] dbg_trig_i[64] dbg_trig_i[177] dbg_trig_i[224] dbg_trig_i[380]
      dbg_trig_i[426] dbg_trig_i[495] dbg_trig_i[504] dbg_trig_i[506] dbg_trig_i[516]
      dbg_trig_i[521]}}
  {input 489 {dbg_trig_i[36] dbg_trig_i[52] dbg_trig_i[62] dbg_trig_i[93] dbg_trig_i[97]
      dbg_trig_i[189] dbg_trig_i[196] dbg_trig_i[202] dbg_trig_i[261] dbg_trig_i[314]
      dbg_trig_i[321] dbg_trig_i[323] dbg_trig_i[344] dbg_trig_i[365] dbg_trig_i[441]
      dbg_trig_i[501] dbg_trig_i[503] dbg_trig_i[512]}}
  {input 490 {dbg_trig_i[53] dbg_trig_i[56] dbg_trig_i[57] dbg_trig_i[60] dbg_trig_i[61]
      dbg_trig_i[86] dbg_trig_i[96] dbg_trig_i[103] dbg_trig_i[178] dbg_trig_i[192]
      dbg_trig_i[194] dbg_trig_i[197] dbg_trig_i[201] dbg_trig_i[212] dbg_trig_i[226]
      dbg_trig_i[243] dbg_trig_i[317] dbg_trig_i[360] dbg_trig_i[367] dbg_trig_i[370]
      dbg_trig_i[379] dbg_trig_i[508] dbg_trig_i[518]}}
  {input 491 {dbg_trig_i[49] dbg_trig_i[54] dbg_trig_i[73] dbg_trig_i[89] dbg_trig_i[101]
      dbg_trig_i[198] dbg_trig_i[213] dbg_trig_i[216] dbg_trig_i[221] dbg_trig_i[237]
      dbg_trig_i[241] dbg_trig_i[242] dbg_trig_i[445]}}
  {input 492 {dbg_trig_i[2] dbg_trig_i[78] dbg_trig_i[214] dbg_trig_i[218] dbg_trig_i[233]
      dbg_trig_i[359] dbg_trig_i[369] dbg_trig_i[450]}}
  {input 493 {dbg_trig_i[154] dbg_trig_i[353] dbg_trig_i[355] dbg_trig_i[361] dbg_trig_i[364]
      dbg_trig_i[371] dbg_trig_i[372] dbg_trig_i[373] dbg_trig_i[377] dbg_trig_i[381]
      dbg_trig_i[492] rc_ctrl_i[40]}}
  {input 494 {dbg_trig_i[193] dbg_trig_i[305] dbg_trig_i[363] dbg_trig_i[368] dbg_trig_i[376]
      dbg_trig_i[378] dbg_trig_i[432] dbg_trig_i[453] dbg_trig_i[494] dbg_trig_i[498]
      dbg_trig_i[522]}}
  {input 495 {dbg_trig_i[151] dbg_trig_i[287] dbg_trig_i[354] dbg_trig_i[429] dbg_trig_i[435]}}
  {input 496 {dbg_trig_i[94] dbg_trig_i[167] dbg_trig_i[191] dbg_trig_i[238] dbg_trig_i[279]
      dbg_trig_i[358] dbg_trig_i[382] dbg_trig_i[437] dbg_trig_i[439] dbg_trig_i[443]
      dbg_trig_i[449] dbg_trig_i[497]}}
  {input 497 {dbg_trig_i[40] dbg_trig_i[74] dbg_trig_i[80] dbg_trig_i[139] dbg_trig_i[163]
      dbg_trig_i[171] dbg_trig_i[292] dbg_trig_i[310] dbg_trig_i[430] dbg_trig_i[436]
      dbg_trig_i[440] dbg_trig_i[447] dbg_trig_i[451]}}
  {input 498 {dbg_trig_i[23] dbg_trig_i[92] dbg_trig_i[434] dbg_trig_i[442] dbg_trig_i[446]}}
  {input 499 {dbg_trig_i[27] dbg_trig_i[79] dbg_trig_i[82] dbg_trig_i[83] dbg_trig_i[87]
      dbg_trig_i[88] dbg_trig_i[90] dbg_trig_i[91] dbg_trig_i[98] dbg_trig_i[100]
      dbg_trig_i[102] dbg_trig_i[172] dbg_trig_i[219] dbg_trig_i[220] dbg_trig_i[223]
      dbg_trig_i[227] dbg_trig_i[228] dbg_trig_i[234] dbg_trig_i[240] dbg_trig_i[295]
      dbg_trig_i[300] dbg_trig_i[309] dbg_trig_i[423] dbg_trig_i[428] dbg_trig_i[433]
      dbg_trig_i[438] dbg_trig_i[448]}}
  {input 500 {dbg_trig_i[6] dbg_trig_i[16] dbg_trig_i[84] dbg_trig_i[85] dbg_trig_i[95]
      dbg_trig_i[99] dbg_trig_i[143] dbg_trig_i[156] dbg_trig_i[173] dbg_trig_i[222]
      dbg_trig_i[225] dbg_trig_i[230] dbg_trig_i[232] dbg_trig_i[235] dbg_trig_i[239]
      dbg_trig_i[290] dbg_trig_i[297] dbg_trig_i[352] dbg_trig_i[431]}}
  {input 501 {dbg_trig_i[3] dbg_trig_i[10] dbg_trig_i[19] dbg_trig_i[26] dbg_trig_i[31]
      dbg_trig_i[33] dbg_trig_i[142] dbg_trig_i[144] dbg_trig_i[147] dbg_trig_i[215]
      dbg_trig_i[236] dbg_trig_i[283] dbg_trig_i[288] dbg_trig_i[299]}}
  {input 502 {dbg_trig_i[7] dbg_trig_i[150] dbg_trig_i[168] dbg_trig_i[289] dbg_trig_i[301]
      dbg_trig_i[302] dbg_trig_i[303] dbg_trig_i[307] dbg_trig_i[311] dbg_trig_i[313]
      dbg_trig_i[427]}}
  {input 503 {dbg_trig_i[153] dbg_trig_i[155] dbg_trig_i[291] dbg_trig_i[294] dbg_trig_i[298]
      dbg_trig_i[308] dbg_trig_i[424] dbg_trig_i[452]}}
  {input 504 {dbg_trig_i[9] dbg_trig_i[12] dbg_trig_i[13] dbg_trig_i[15] dbg_trig_i[81]
      dbg_trig_i[149] dbg_trig_i[152] dbg_trig_i[231] dbg_trig_i[293] dbg_trig_i[306]
      dbg_trig_i[419] dbg_trig_i[425]}}
  {input 505 {dbg_trig_i[8] dbg_trig_i[14] dbg_trig_i[24] dbg_trig_i[148] dbg_trig_i[158]
      dbg_trig_i[164] dbg_trig_i[170] dbg_trig_i[229] dbg_trig_i[284] dbg_trig_i[312]
      dbg_trig_i[422] dbg_trig_i[559]}}
  {input 506 {dbg_trig_i[69] dbg_trig_i[75] dbg_trig_i[145] dbg_trig_i[160] dbg_trig_i[162]
      dbg_trig_i[165] dbg_trig_i[169] dbg_trig_i[209]}}
  {input 507 {dbg_trig_i[4] dbg_trig_i[5] rc_ctrl_i[2]}}
  {input 508 {dbg_trig_i[21] dbg_trig_i[22] dbg_trig_i[30] dbg_trig_i[32] dbg_trig_i[157]
      dbg_trig_i[282] dbg_trig_i[285]}}
  {input 509 {dbg_trig_i[11] dbg_trig_i[17] dbg_trig_i[18] dbg_trig_i[20] dbg_trig_i[25]
      dbg_trig_i[28] dbg_trig_i[29]}}
  {input 510 {dbg_trig_i[146] dbg_trig_i[161] dbg_trig_i[166] rc_ctrl_i[39]}}
  {input 511 {dbg_trig_i[159] dbg_trig_i[349]}}
  {input 515 {rc_ctrl_i[1]}}
  {input 517 {dbg_trig_i[489]}}
  {input 531 {lsu_cpl_i[38] rc_ctrl_i[73]}}
  {input 540 {lsu_rsp_valid_i}}
  {input 544 {rc_ctrl_i[35]}}
  {input 593 {lsu_rsp_next_i}}
  {input 594 {dbg_req_i[49]}}
  {input 597 {lsu_cpl_valid_i}}
  {input 609 {dbg_req_i[99]}}
  {input 807 {insn_i[203]}}
  {input 820 {insn_i[205]}}
  {input 833 {insn_i[77]}}
  {input 837 {insn_i[78]}}
  {input 840 {insn_i[204]}}
  {input 848 {insn_i[76]}}
  {input 858 {insn_i[132]}}
  {input 859 {insn_i[134] insn_i[141]}}
  {input 860 {insn_i[137]}}
  {input 870 {insn_i[135]}}
  {input 871 {insn_i[65]}}
  {input 875 {insn_i[138]}}
  {input 879 {insn_i[136]}}
  {input 881 {insn_i[133] insn_i[139]}}
  {input 886 {insn_i[192]}}
  {input 889 {insn_i[190]}}
  {input 891 {insn_i[197]}}
  {input 893 {insn_i[5] insn_i[6] insn_i[7] insn_i[8] insn_i[12] insn_i[14] insn_i[198]
      insn_i[201]}}
  {input 894 {insn_i[10] insn_i[194]}}
  {input 895 {insn_i[200]}}
  {input 896 {insn_i[127] insn_i[199] insn_valid_i[0]}}
  {input 897 {insn_i[9]}}
  {input 898 {insn_i[13] insn_i[64]}}
  {input 899 {insn_i[140]}}
  {input 901 {insn_i[11]}}
  {input 904 {insn_i[191]}}
  {input 905 {insn_i[73] insn_i[202]}}
  {input 906 {insn_i[67]}}
  {input 907 {insn_i[195] insn_i[196] insn_valid_i[1]}}
  {input 909 {insn_i[193]}}
  {input 910 {insn_i[74]}}
  {input 913 {insn_i[66]}}
  {input 919 {insn_i[63] insn_i[189]}}
  {input 920 {insn_i[75]}}
  {input 925 {insn_i[0]}}
  {input 927 {insn_i[62]}}
  {input 929 {insn_i[3]}}
  {input 932 {insn_i[69] lsu_req_ready_i}}
  {input 933 {insn_i[68]}}
  {input 934 {insn_i[71]}}
  {input 936 {insn_i[1] insn_i[72]}}
  {input 938 {insn_i[2]}}
  {input 939 {insn_i[70] insn_i[130]}}
  {input 941 {insn_i[4]}}
  {input 943 {insn_i[129]}}
  {input 952 {insn_i[128]}}
  {input 953 {insn_i[131]}}
  {input 955 {dbg_trig_i[137]}}
  {input 958 {dbg_trig_i[138]}}
  {input 959 {fe_idle_i[1]}}
  {input 961 {fe_idle_i[0]}}
  {input 965 {dbg_trig_i[417]}}
  {input 966 {dbg_trig_i[67] dbg_trig_i[277]}}
  {input 967 {dbg_trig_i[418]}}
  {input 969 {dbg_trig_i[68] dbg_trig_i[278]}}
  {input 972 {dbg_trig_i[557]}}
  {input 974 {dbg_trig_i[347]}}
  {input 976 {dbg_trig_i[348] dbg_trig_i[558]}}
  {input 977 {dbg_trig_i[207]}}
  {input 980 {dbg_trig_i[208]}}
  {input 986 {dbg_trig_i[487]}}
  {input 989 {dbg_trig_i[488]}}
  {input 1026 {insn_i[208]}}
  {input 1028 {mtime_i[61]}}
  {input 1030 {mtime_i[33]}}
  {input 1033 {insn_i[207] mtime_i[62]}}
  {input 1034 {insn_i[206]}}
  {input 1040 {insn_i[209]}}
  {input 1041 {insn_i[80] mtime_i[34]}}
  {input 1042 {insn_i[79]}}
  {input 1044 {mtime_i[1]}}
  {input 1046 {insn_i[211]}}
  {input 1047 {mtime_i[29]}}
  {input 1048 {mtime_i[39]}}
  {input 1049 {insn_i[213]}}
  {input 1050 {mtime_i[63]}}
  {input 1052 {insn_i[84] insn_i[214] mtime_i[54]}}
  {input 1055 {mtime_i[5] mtime_i[7] mtime_i[53]}}
  {input 1056 {mtime_i[35]}}
  {input 1057 {mtime_i[2] mtime_i[44]}}
  {input 1058 {insn_i[212]}}
  {input 1059 {mtime_i[22] mtime_i[59]}}
  {input 1060 {insn_i[210] mtime_i[9]}}
  {input 1061 {mtime_i[21]}}
  {input 1062 {mtime_i[0] mtime_i[14]}}
  {input 1064 {insn_i[86] mtime_i[15] mtime_i[31]}}
  {input 1065 {mtime_i[3] mtime_i[12] mtime_i[13] mtime_i[27]}}
  {input 1066 {insn_i[83]}}
  {input 1067 {mtime_i[41] mtime_i[46]}}
  {input 1068 {mtime_i[47]}}
  {input 1070 {mtime_i[16]}}
  {input 1071 {mtime_i[30] mtime_i[32]}}
  {input 1072 {mtime_i[42]}}
  {input 1073 {insn_i[85]}}
  {input 1074 {insn_i[81]}}
  {input 1075 {mtime_i[37] mtime_i[48]}}
  {input 1076 {insn_i[87] mtime_i[36]}}
  {input 1077 {mtime_i[23]}}
  {input 1078 {mtime_i[55]}}
  {input 1079 {mtime_i[8]}}
  {input 1080 {mtime_i[18]}}
  {input 1081 {mtime_i[26] mtime_i[40] mtime_i[43] mtime_i[52]}}
  {input 1083 {mtime_i[19] mtime_i[20] mtime_i[45]}}
  {input 1084 {mtime_i[10]}}
  {input 1087 {mtime_i[60]}}
  {input 1088 {mtime_i[24]}}
  {input 1089 {insn_i[82] mtime_i[57]}}
  {input 1090 {mtime_i[56]}}
  {input 1093 {mtime_i[17] mtime_i[58]}}
  {input 1094 {mtime_i[6] mtime_i[28]}}
  {input 1097 {mtime_i[38]}}
  {input 1098 {mtime_i[50]}}
  {input 1105 {mtime_i[4] mtime_i[25]}}
  {input 1109 {mtime_i[51]}}
  {input 1111 {mtime_i[11]}}
  {input 1112 {mtime_i[49]}}
  {input 1134 {rf_inj_i[16]}}
  {input 1152 {rf_inj_i[21]}}
  {input 1154 {rf_inj_i[13]}}
  {input 1156 {rf_inj_i[19]}}
  {input 1157 {rf_inj_i[12]}}
  {input 1158 {rf_inj_i[18]}}
  {input 1159 {rf_inj_i[1]}}
  {input 1162 {rf_inj_i[28] rf_inj_i[30]}}
  {input 1163 {rf_inj_i[22]}}
  {input 1164 {rf_inj_i[17] rf_inj_i[29]}}
  {input 1165 {rf_inj_i[4]}}
  {input 1169 {rf_inj_i[0] rf_inj_i[7] rf_inj_i[8]}}
  {input 1170 {rf_inj_i[2]}}
  {input 1171 {rf_inj_i[11] rf_inj_i[27]}}
  {input 1174 {rf_inj_i[6] rf_inj_i[23] rf_inj_i[24]}}
  {input 1175 {rf_inj_i[3]}}
  {input 1176 {dbg_trig_i[276]}}
  {input 1180 {dbg_trig_i[556] rf_inj_i[5]}}
  {input 1181 {insn_i[93]}}
  {input 1182 {insn_i[94] rf_inj_i[25] rf_inj_i[26]}}
  {input 1183 {rf_inj_i[9]}}
  {input 1184 {insn_i[221] rf_inj_i[10]}}
  {input 1185 {dbg_trig_i[136] insn_i[88] insn_i[220]}}
  {input 1186 {rf_inj_i[20]}}
  {input 1187 {insn_i[90] rf_inj_i[14]}}
  {input 1191 {insn_i[89]}}
  {input 1192 {insn_i[217]}}
  {input 1193 {dbg_trig_i[486]}}
  {input 1194 {dbg_trig_i[206]}}
  {input 1196 {insn_i[219]}}
  {input 1199 {lsu_cpl_i[39]}}
  {input 1200 {dbg_trig_i[416] insn_i[92]}}
  {input 1201 {lsu_cpl_i[40]}}
  {input 1202 {insn_i[215]}}
  {input 1203 {dbg_req_i[48] dbg_req_i[98] lsu_rsp_i[38]}}
  {input 1205 {dbg_trig_i[66]}}
  {input 1207 {dbg_trig_i[346]}}
  {input 1208 {insn_i[216]}}
  {input 1214 {insn_i[91]}}
  {input 1215 {insn_i[218]}}
  {input 1220 {lsu_cpl_i[37] rf_inj_i[31]}}
  {input 1223 {rf_inj_i[15]}}
  {input 1224 {dbg_req_i[46] dbg_req_i[96]}}
  {input 1236 {lsu_cpl_i[0] lsu_cpl_i[1] lsu_cpl_i[2] lsu_cpl_i[3] lsu_cpl_i[4] lsu_cpl_i[5]
      lsu_cpl_i[6] lsu_cpl_i[7] lsu_cpl_i[8] lsu_cpl_i[9] lsu_cpl_i[10] lsu_cpl_i[11]
      lsu_cpl_i[12] lsu_cpl_i[13] lsu_cpl_i[14] lsu_cpl_i[15] lsu_cpl_i[16] lsu_cpl_i[17]
      lsu_cpl_i[18] lsu_cpl_i[19] lsu_cpl_i[20] lsu_cpl_i[21] lsu_cpl_i[22] lsu_cpl_i[23]
      lsu_cpl_i[24] lsu_cpl_i[25] lsu_cpl_i[26] lsu_cpl_i[27] lsu_cpl_i[28] lsu_cpl_i[29]
      lsu_cpl_i[30] lsu_cpl_i[31]}}
  {input 1238 {lsu_cpl_i[32] lsu_cpl_i[33] lsu_cpl_i[34] lsu_cpl_i[35] lsu_cpl_i[36]}}
  {input 1239 {lsu_rsp_i[37]}}
  {input 1248 {dbg_req_i[47]}}
  {input 1249 {dbg_req_i[97] rc_ctrl_i[45]}}
  {input 1250 {rc_ctrl_i[41] rc_ctrl_i[44]}}
  {input 1258 {rc_ctrl_i[3]}}
  {input 1259 {rc_ctrl_i[46]}}
  {input 1260 {rc_ctrl_i[42] rc_ctrl_i[43]}}
  {input 1261 {dbg_req_i[1]}}
  {input 1263 {dbg_req_i[6]}}
  {input 1264 {dbg_req_i[51] rc_ctrl_i[47]}}
  {input 1265 {dbg_req_i[4] dbg_req_i[5]}}
  {input 1266 {dbg_req_i[16] dbg_req_i[17] dbg_req_i[18] dbg_req_i[19] dbg_req_i[20]
      dbg_req_i[21] dbg_req_i[22] dbg_req_i[23] dbg_req_i[24] dbg_req_i[25] dbg_req_i[26]
      dbg_req_i[27] dbg_req_i[28] dbg_req_i[29] dbg_req_i[30] dbg_req_i[31] dbg_req_i[32]
      dbg_req_i[35] dbg_req_i[65] dbg_req_i[74] dbg_req_i[75] dbg_req_i[76] dbg_req_i[77]
      dbg_req_i[78] dbg_req_i[79] dbg_req_i[80] dbg_req_i[81] dbg_req_i[85]}}
  {input 1267 {dbg_req_i[0] dbg_req_i[2] dbg_req_i[3] dbg_req_i[7] dbg_req_i[11] dbg_req_i[12]
      dbg_req_i[14] dbg_req_i[15] dbg_req_i[33] dbg_req_i[36] dbg_req_i[37] dbg_req_i[40]
      dbg_req_i[41] dbg_req_i[42] dbg_req_i[52] dbg_req_i[53] dbg_req_i[57] dbg_req_i[60]
      dbg_req_i[61] dbg_req_i[64] dbg_req_i[66] dbg_req_i[67] dbg_req_i[68] dbg_req_i[69]
      dbg_req_i[70] dbg_req_i[71] dbg_req_i[72] dbg_req_i[73] dbg_req_i[82] dbg_req_i[94]}}
  {input 1268 {dbg_req_i[54] dbg_req_i[55] dbg_req_i[56] dbg_req_i[58] dbg_req_i[62]}}
  {input 1269 {dbg_req_i[43] dbg_req_i[44] dbg_req_i[90] rc_ctrl_i[6]}}
  {input 1270 {dbg_req_i[8] dbg_req_i[9] dbg_req_i[10] dbg_req_i[13] dbg_req_i[34]
      dbg_req_i[39] dbg_req_i[59] dbg_req_i[63] dbg_req_i[83] dbg_req_i[84] dbg_req_i[86]
      dbg_req_i[87] dbg_req_i[88] dbg_req_i[93] rc_ctrl_i[8] rc_ctrl_i[9] rc_ctrl_i[10]
      rc_ctrl_i[48] rc_ctrl_i[49] rc_ctrl_i[56]}}
  {input 1271 {dbg_req_i[38] dbg_req_i[89] dbg_req_i[91] dbg_req_i[92] rc_ctrl_i[4]
      rc_ctrl_i[5] rc_ctrl_i[12] rc_ctrl_i[15] rc_ctrl_i[16] rc_ctrl_i[20] rc_ctrl_i[21]
      rc_ctrl_i[22] rc_ctrl_i[23] rc_ctrl_i[24] rc_ctrl_i[25] rc_ctrl_i[26] rc_ctrl_i[28]
      rc_ctrl_i[29] rc_ctrl_i[30] rc_ctrl_i[31] rc_ctrl_i[32] rc_ctrl_i[33] rc_ctrl_i[50]
      rc_ctrl_i[51] rc_ctrl_i[54] rc_ctrl_i[55] rc_ctrl_i[57] rc_ctrl_i[58] rc_ctrl_i[59]
      rc_ctrl_i[60] rc_ctrl_i[61] rc_ctrl_i[62] rc_ctrl_i[65] rc_ctrl_i[66] rc_ctrl_i[67]
      rc_ctrl_i[68] rc_ctrl_i[69] rc_ctrl_i[70]}}
  {input 1272 {dbg_req_i[45] dbg_req_i[50] rc_ctrl_i[34] rc_ctrl_i[64] rc_ctrl_i[72]}}
  {input 1273 {rc_ctrl_i[18]}}
  {input 1274 {rc_ctrl_i[17] rc_ctrl_i[27] rc_ctrl_i[52]}}
  {input 1275 {dbg_req_i[95] rc_ctrl_i[7] rc_ctrl_i[53]}}
  {input 1276 {rc_ctrl_i[11] rc_ctrl_i[13] rc_ctrl_i[14] rc_ctrl_i[71]}}
  {input 1277 {rc_ctrl_i[19] rc_ctrl_i[63]}}
  {input 1308 {insn_i[223]}}
  {input 1312 {insn_i[98] insn_i[99] insn_i[100] insn_i[101] insn_i[102] insn_i[103]
      insn_i[104] insn_i[105] insn_i[106] insn_i[107] insn_i[108] insn_i[109] insn_i[110]
      insn_i[111] insn_i[112] insn_i[113] insn_i[114] insn_i[115] insn_i[116] insn_i[117]
      insn_i[118] insn_i[119] insn_i[125] insn_i[126]}}
  {input 1313 {insn_i[120] insn_i[121] insn_i[122] insn_i[123] insn_i[124]}}
  {input 1315 {insn_i[97]}}
  {input 1316 {insn_i[225] insn_i[226] insn_i[227] insn_i[228] insn_i[229] insn_i[230]
      insn_i[231] insn_i[232] insn_i[233] insn_i[234] insn_i[235] insn_i[236] insn_i[237]
      insn_i[238] insn_i[239] insn_i[240] insn_i[241] insn_i[242] insn_i[243] insn_i[244]
      insn_i[245] insn_i[246] insn_i[252] insn_i[253]}}
  {input 1317 {insn_i[247] insn_i[248] insn_i[249] insn_i[250] insn_i[251]}}
  {input 1320 {insn_i[96]}}
  {input 1323 {insn_i[224]}}
  {input 1339 {wdt_timeout_i[0] wdt_timeout_i[1]}}
  {input 1348 {insn_i[143]}}
  {input 1350 {insn_i[16]}}
  {input 1404 {insn_i[17] insn_i[18] insn_i[19] insn_i[144] insn_i[145] insn_i[146]}}
  {input 1407 {insn_i[15] insn_i[142]}}
  {input 1410 {insn_i[61]}}
  {input 1413 {insn_i[188]}}
  {input 1426 {lsu_idle_i[0]}}
  {input 1444 {insn_i[29] insn_i[30]}}
  {input 1450 {insn_i[156] insn_i[157]}}
  {input 1451 {lsu_idle_i[1]}}
  {input 1455 {insn_i[20]}}
  {input 1461 {insn_i[147]}}
  {input 1466 {insn_i[31] insn_i[32] insn_i[33] insn_i[34] insn_i[35] insn_i[36] insn_i[37]
      insn_i[38] insn_i[39] insn_i[40] insn_i[41] insn_i[42] insn_i[43] insn_i[44] insn_i[45]
      insn_i[46] insn_i[47] insn_i[48] insn_i[49] insn_i[50] insn_i[51] insn_i[52] insn_i[53]
      insn_i[54] insn_i[55] insn_i[56] insn_i[57] insn_i[58] insn_i[59] insn_i[60]}}
  {input 1469 {insn_i[21] insn_i[22] insn_i[23] insn_i[24] insn_i[25] insn_i[26] insn_i[27]
      insn_i[28]}}
  {input 1472 {insn_i[158] insn_i[159] insn_i[160] insn_i[161] insn_i[162] insn_i[163]
      insn_i[164] insn_i[165] insn_i[166] insn_i[167] insn_i[168] insn_i[169] insn_i[170]
      insn_i[171] insn_i[172] insn_i[173] insn_i[174] insn_i[175] insn_i[176] insn_i[177]
      insn_i[178] insn_i[179] insn_i[180] insn_i[181] insn_i[182] insn_i[183] insn_i[184]
      insn_i[185] insn_i[186] insn_i[187]}}
  {input 1474 {insn_i[148] insn_i[149] insn_i[150] insn_i[151] insn_i[152] insn_i[153]
      insn_i[154] insn_i[155]}}
  {input 1617 {lsu_rsp_i[20]}}
  {input 1624 {lsu_rsp_i[7]}}
  {input 1627 {lsu_rsp_i[11]}}
  {input 1628 {lsu_rsp_i[8]}}
  {input 1632 {lsu_rsp_i[5]}}
  {input 1633 {lsu_rsp_i[6] lsu_rsp_i[9] lsu_rsp_i[10]}}
  {input 1634 {lsu_rsp_i[12]}}
  {input 1639 {lsu_rsp_i[36]}}
  {input 1648 {lsu_rsp_i[35]}}
  {input 1649 {lsu_rsp_i[29]}}
  {input 1650 {lsu_rsp_i[32] lsu_rsp_i[33]}}
  {input 1651 {lsu_rsp_i[30] lsu_rsp_i[31] lsu_rsp_i[34]}}
  {input 1655 {lsu_rsp_i[13]}}
  {input 1664 {lsu_rsp_i[21]}}
  {input 1665 {lsu_rsp_i[14] lsu_rsp_i[22]}}
  {input 1666 {lsu_rsp_i[15] lsu_rsp_i[16] lsu_rsp_i[18]}}
  {input 1667 {lsu_rsp_i[19]}}
  {input 1669 {lsu_rsp_i[25]}}
  {input 1670 {lsu_rsp_i[17] lsu_rsp_i[23] lsu_rsp_i[24]}}
  {input 1683 {lsu_rsp_i[28]}}
  {input 1684 {lsu_rsp_i[26] lsu_rsp_i[27]}}
  {input 1760 {lsu_rsp_i[3]}}
  {input 1786 {lsu_rsp_i[1] lsu_rsp_i[4]}}
  {input 1787 {lsu_rsp_i[0] lsu_rsp_i[2]}}
  {output 0 {bist_rsp_o[0] bist_rsp_o[1] bist_rsp_o[2] bist_rsp_o[3] bist_rsp_o[4]
      bist_rsp_o[5] bist_rsp_o[6] bist_rsp_o[7] bist_rsp_o[8] bist_rsp_o[9] bist_rsp_o[10]
      bist_rsp_o[11] bist_rsp_o[12] bist_rsp_o[13] bist_rsp_o[14] bist_rsp_o[15] bist_rsp_o[16]
      bist_rsp_o[17] bist_rsp_o[18] bist_rsp_o[19] bist_rsp_o[20] bist_rsp_o[21] bist_rsp_o[22]
      bist_rsp_o[23] bist_rsp_o[24] bist_rsp_o[25] bist_rsp_o[26] bist_rsp_o[27] bist_rsp_o[28]
      bist_rsp_o[29] bist_rsp_o[30] bist_rsp_o[31] bist_rsp_o[32] bist_rsp_o[33] bist_rsp_o[34]
      bist_rsp_o[35] bist_rsp_o[36] bist_rsp_o[37] bist_rsp_o[38] bist_rsp_o[39] bist_rsp_o[40]
      bist_rsp_o[41] bist_rsp_o[42] bist_rsp_o[43] err_o[5] err_o[6] err_o[7] err_o[8] err_o[9]
      err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[51] err_o[53] err_o[54]
      err_o[56] err_o[57] lsu_commit_o[1] lsu_commit_o[2] lsu_commit_o[3] rcv_busy_o[0]
      rcv_busy_o[1] rcv_hold_o[0] rcv_hold_o[1] rcv_inj_done_o[0] rcv_inj_done_o[1]
      rcv_inj_done_o[2] rcv_inj_done_o[3] rcv_inj_done_o[4] rcv_inj_done_o[5] rcv_kill_o[0]
      rcv_kill_o[1] rcv_ld_overlap_o rcv_rel_o[0] rcv_rel_o[1] rcv_rel_o[2] rcv_rel_o[3]
      rcv_rel_o[4] rcv_rel_o[5] rcv_rel_o[6] rcv_rel_o[7] rcv_rel_o[8] rcv_rel_o[9]
      rcv_rel_o[10] rcv_rel_o[11] rcv_rel_o[12] rcv_rel_o[13] rcv_rel_o[14] rcv_rel_o[15]
      rcv_rel_o[16] rcv_rel_o[17] rcv_rel_o[18] rcv_rel_o[19] rcv_rel_o[20] rcv_rel_o[21]
      rcv_rel_o[22] rcv_rel_o[23] rcv_rel_o[24] rcv_rel_o[25] rcv_rel_o[26] rcv_rel_o[27]
      rcv_rel_o[28] rcv_rel_o[29] rcv_rel_o[30] rcv_rel_o[31] rcv_rel_o[32] rcv_rel_o[33]
      rcv_rel_o[34] rcv_rel_o[35] rcv_rel_o[36] rcv_rel_o[37] rcv_rel_o[38] rcv_rel_o[39]
      rcv_rel_o[40] rcv_rel_o[41] rcv_rel_o[42] rcv_rel_o[43] rcv_rel_o[44] rcv_rel_o[45]
      rcv_rel_o[46] rcv_rel_o[47] rcv_rel_o[48] rcv_rel_o[49] rcv_rel_o[50] rcv_rel_o[51]
      rcv_rel_o[52] rcv_rel_o[53] rcv_rel_o[54] rcv_rel_o[55] rcv_rel_o[56] rcv_rel_o[57]
      rcv_rel_o[58] rcv_rel_o[59] rcv_rel_o[60] rcv_rel_o[61] rcv_rel_o[62] rcv_rel_o[63]
      rcv_rel_o[64] rcv_rel_o[65] rcv_rel_o[66] rcv_rel_o[67] rcv_rel_o[68] rcv_rel_o[69]
      rcv_rel_o[70] rcv_rel_o[71] rcv_rel_o[72] rcv_rel_o[73] rcv_rel_o[74] rcv_rel_valid_o
      redirect_w_o[0] redirect_x_o[0] reg_req_ready_o reg_rsp_o[0] reg_rsp_o[1] reg_rsp_o[2]
      reg_rsp_o[3] reg_rsp_o[4] reg_rsp_o[5] reg_rsp_o[6] reg_rsp_o[7] reg_rsp_o[8]
      reg_rsp_o[9] reg_rsp_o[10] reg_rsp_o[11] reg_rsp_o[12] reg_rsp_o[13] reg_rsp_o[14]
      reg_rsp_o[15] reg_rsp_o[16] reg_rsp_o[17] reg_rsp_o[18] reg_rsp_o[19] reg_rsp_o[20]
      reg_rsp_o[21] reg_rsp_o[22] reg_rsp_o[23] reg_rsp_o[24] reg_rsp_o[25] reg_rsp_o[26]
      reg_rsp_o[27] reg_rsp_o[28] reg_rsp_o[29] reg_rsp_o[30] reg_rsp_o[31] reg_rsp_o[32]
      reg_rsp_valid_o retire_o[0] retire_o[1] retire_o[2] retire_o[3] retire_o[4] retire_o[5]
      retire_o[6] retire_o[7] retire_o[8] retire_o[9] retire_o[10] retire_o[11] retire_o[12]
      retire_o[13] retire_o[14] retire_o[15] retire_o[16] retire_o[17] retire_o[18]
      retire_o[19] retire_o[20] retire_o[21] retire_o[22] retire_o[23] retire_o[24]
      retire_o[25] retire_o[26] retire_o[27] retire_o[28] retire_o[29] retire_o[30]
      retire_o[31] retire_o[32] retire_o[33] retire_o[34] retire_o[40] retire_o[41]
      retire_o[42] retire_o[43] retire_o[44] retire_o[45] retire_o[46] retire_o[47]
      retire_o[48] retire_o[49] retire_o[50] retire_o[51] retire_o[52] retire_o[53]
      retire_o[54] retire_o[55] retire_o[56] retire_o[57] retire_o[58] retire_o[59]
      retire_o[60] retire_o[61] retire_o[62] retire_o[63] retire_o[64] retire_o[65]
      rtm_pop_hold_o[0] rtm_pop_hold_o[1] update_o[2] update_o[11] update_o[50]}}
  {output 567 {rc_status_o[6]}}
  {output 586 {rc_status_o[1]}}
  {output 609 {lsu_flush_o[0]}}
  {output 611 {lsu_flush_o[1]}}
  {output 652 {insn_pop_o[0]}}
  {output 711 {insn_pop_o[1]}}
  {output 750 {retire_o[35] retire_o[36] retire_o[37] retire_o[38] retire_o[39] retire_o[66]
      retire_o[67] retire_o[68] retire_o[69] retire_o[70] retire_o[71] retire_o[72]
      retire_o[73] retire_o[74] retire_o[75] retire_o[76] retire_o[77] retire_o[78]
      retire_o[79] retire_o[80] retire_o[81] retire_o[82] retire_o[83] retire_o[84]
      retire_o[85] retire_o[86] retire_o[87] retire_o[88] retire_o[89] retire_o[90]
      retire_o[91] retire_o[92] retire_o[93] retire_o[94] retire_o[95] retire_o[96]
      retire_o[97] retire_o[98] retire_o[99] retire_o[100] retire_o[101] retire_o[102]
      retire_o[103] retire_o[104] retire_o[105] retire_o[106] retire_o[107] retire_o[108]
      retire_o[109] retire_o[110] retire_o[111] retire_o[112] retire_o[113] retire_o[114]
      retire_o[115] retire_o[116] retire_o[117] retire_o[118] retire_o[119] retire_o[120]
      retire_o[121] retire_o[122] retire_o[123] retire_o[124] retire_o[125] retire_o[126]
      retire_o[127] retire_o[128] retire_o[129] retire_o[130] retire_o[131] retire_o[132]
      retire_o[133] retire_o[134] retire_o[135] retire_o[136] retire_o[137] retire_o[138]
      retire_o[139] retire_o[140] retire_o[141] retire_o[142] retire_o[143] retire_o[144]
      retire_o[145] retire_o[146] retire_o[147] retire_o[148] retire_o[149] retire_o[150]
      retire_o[151] retire_o[152] retire_o[153] retire_o[154] retire_o[155] retire_o[156]
      retire_o[157] retire_o[158] retire_o[159] retire_o[160] retire_o[161] retire_o[162]
      retire_o[163] retire_o[164] retire_o[165] retire_o[166] retire_o[167] retire_o[168]
      retire_o[169] retire_o[170] retire_o[171] retire_o[172] retire_o[173] retire_o[174]
      retire_o[175] retire_o[176] retire_o[177] retire_o[178] retire_o[179] retire_o[180]
      retire_o[181] retire_o[182] retire_o[183] retire_o[184] retire_o[185] retire_o[186]
      retire_o[187] retire_o[188] retire_o[189] retire_o[190] retire_o[191] retire_o[192]
      retire_o[193] retire_o[194] retire_o[195] retire_o[196] retire_o[197] retire_o[198]
      retire_o[199] retire_o[200] retire_o[201] retire_o[202] retire_o[203] retire_o[204]
      retire_o[205] retire_o[206] retire_o[207] retire_o[208] retire_o[209] retire_o[210]
      retire_o[211] retire_o[212] retire_o[213] retire_o[214] retire_o[215] retire_o[216]
      retire_o[217] retire_o[218] retire_o[219] retire_o[220] retire_o[221] retire_o[222]
      retire_o[223] retire_o[224] retire_o[225] retire_o[226] retire_o[227] retire_o[228]
      retire_o[229] retire_o[230] retire_o[231] retire_o[232] retire_o[233] retire_o[234]
      retire_o[235] retire_o[236] retire_o[237] retire_o[238] retire_o[239] retire_o[240]
      retire_o[241] retire_o[242] retire_o[243]}}
  {output 809 {lsu_req_o[52]}}
  {output 814 {lsu_req_o[53]}}
  {output 825 {lsu_req_o[49]}}
  {output 827 {lsu_req_o[56]}}
  {output 830 {lsu_req_o[51]}}
  {output 831 {lsu_req_o[55]}}
  {output 833 {rc_status_o[4] rc_status_o[9]}}
  {output 839 {lsu_req_o[54]}}
  {output 841 {lsu_req_o[48]}}
  {output 844 {lsu_req_o[50]}}
  {output 846 {lsu_req_o[47]}}
  {output 880 {lsu_req_o[46]}}
  {output 892 {lsu_req_o[40]}}
  {output 909 {lsu_req_slot_o}}
  {output 912 {lsu_req_o[39]}}
  {output 913 {lsu_cpl_ready_o}}
  {output 950 {lsu_req_o[45]}}
  {output 960 {lsu_req_o[37]}}
  {output 983 {lsu_req_o[44]}}
  {output 991 {lsu_req_o[33] lsu_req_o[34]}}
  {output 993 {lsu_req_o[32]}}
  {output 994 {lsu_req_o[6] lsu_req_o[15]}}
  {output 995 {lsu_req_o[11] lsu_req_o[35]}}
  {output 996 {lsu_req_o[14] lsu_req_o[21]}}
  {output 998 {lsu_req_o[12]}}
  {output 1005 {lsu_req_o[36] lsu_req_o[43]}}
  {output 1011 {lsu_req_o[4] lsu_req_o[22]}}
  {output 1012 {lsu_req_o[7] lsu_req_o[24]}}
  {output 1013 {lsu_req_o[16] lsu_req_o[19] lsu_req_o[20]}}
  {output 1017 {lsu_req_o[18]}}
  {output 1018 {lsu_req_o[8] lsu_req_o[9] lsu_req_o[23]}}
  {output 1019 {lsu_req_o[17]}}
  {output 1023 {lsu_req_o[13]}}
  {output 1026 {lsu_req_o[42]}}
  {output 1032 {lsu_req_o[27]}}
  {output 1033 {lsu_req_o[10]}}
  {output 1034 {lsu_req_o[25]}}
  {output 1035 {lsu_req_o[26] lsu_req_o[28] lsu_req_o[29]}}
  {output 1039 {lsu_req_o[30]}}
  {output 1042 {lsu_req_o[31]}}
  {output 1044 {lsu_req_o[5]}}
  {output 1072 {lsu_req_o[41]}}
  {output 1091 {lsu_req_valid_o}}
  {output 1130 {lsu_req_o[38]}}
  {output 1143 {lsu_req_o[67]}}
  {output 1144 {lsu_req_o[65]}}
  {output 1148 {lsu_req_o[66] lsu_req_o[69] lsu_req_o[70]}}
  {output 1166 {lsu_req_o[57]}}
  {output 1167 {lsu_req_o[64]}}
  {output 1168 {lsu_req_o[63]}}
  {output 1176 {lsu_req_o[61]}}
  {output 1177 {lsu_req_o[59]}}
  {output 1189 {lsu_req_o[58]}}
  {output 1198 {lsu_req_o[62] rf_inj_done_o[0]}}
  {output 1200 {rf_inj_done_o[1]}}
  {output 1210 {lsu_req_o[76] lsu_req_o[77]}}
  {output 1211 {lsu_req_o[60] rc_status_o[0] rc_status_o[5]}}
  {output 1223 {err_o[16] err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23]
      err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32]
      err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41]
      err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50]
      err_o[55]}}
  {output 1230 {dbg_rsp_o[4] dbg_rsp_o[27] dbg_rsp_o[28] dbg_rsp_o[29] dbg_rsp_o[30]
      dbg_rsp_o[31] dbg_rsp_o[32] dbg_rsp_o[33] dbg_rsp_o[34] dbg_rsp_o[42] dbg_rsp_o[65]
      dbg_rsp_o[66] dbg_rsp_o[67] dbg_rsp_o[68] dbg_rsp_o[69] dbg_rsp_o[70] dbg_rsp_o[71]
      dbg_rsp_o[72] lsu_req_o[0] lsu_req_o[1] lsu_req_o[2] lsu_req_o[3]}}
  {output 1231 {lsu_req_o[68]}}
  {output 1232 {dbg_rsp_o[3] dbg_rsp_o[5] dbg_rsp_o[6] dbg_rsp_o[7] dbg_rsp_o[8] dbg_rsp_o[9]
      dbg_rsp_o[10] dbg_rsp_o[11] dbg_rsp_o[12] dbg_rsp_o[13] dbg_rsp_o[14] dbg_rsp_o[15]
      dbg_rsp_o[16] dbg_rsp_o[17] dbg_rsp_o[18] dbg_rsp_o[19] dbg_rsp_o[20] dbg_rsp_o[21]
      dbg_rsp_o[22] dbg_rsp_o[23] dbg_rsp_o[24] dbg_rsp_o[25] dbg_rsp_o[26] dbg_rsp_o[41]
      dbg_rsp_o[43] dbg_rsp_o[44] dbg_rsp_o[45] dbg_rsp_o[46] dbg_rsp_o[47] dbg_rsp_o[48]
      dbg_rsp_o[49] dbg_rsp_o[50] dbg_rsp_o[51] dbg_rsp_o[52] dbg_rsp_o[53] dbg_rsp_o[54]
      dbg_rsp_o[55] dbg_rsp_o[56] dbg_rsp_o[57] dbg_rsp_o[58] dbg_rsp_o[59] dbg_rsp_o[60]
      dbg_rsp_o[61] dbg_rsp_o[62] dbg_rsp_o[63] dbg_rsp_o[64]}}
  {output 1234 {update_o[57] update_o[62] update_o[64] update_o[66] update_o[68] update_o[70]
      update_o[76] update_o[77] update_o[78] update_o[79] update_o[80]}}
  {output 1235 {update_o[13] update_o[14] update_o[15] update_o[16] update_o[17] update_o[18]
      update_o[19] update_o[20] update_o[21] update_o[22] update_o[23] update_o[24]
      update_o[25] update_o[26] update_o[27] update_o[28] update_o[29] update_o[30]
      update_o[31] update_o[32] update_o[33] update_o[34] update_o[35] update_o[36]
      update_o[37] update_o[38] update_o[39] update_o[40] update_o[41] update_o[42]
      update_o[43] update_o[44] update_o[49] update_o[51] update_o[52] update_o[53]
      update_o[56] update_o[58] update_o[59] update_o[61] update_o[65] update_o[67]
      update_o[69] update_o[71] update_o[72] update_o[73] update_o[74] update_o[75]
      update_o[81]}}
  {output 1236 {update_o[54]}}
  {output 1238 {rc_status_o[7]}}
  {output 1239 {err_o[52] redirect_x_o[14] redirect_x_o[16]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] redirect_w_o[14] redirect_w_o[16]}}
  {output 1246 {rc_status_o[8] resv_clear_o[0] resv_clear_o[1] update_o[55] update_o[60]
      update_o[63]}}
  {output 1247 {rc_status_o[2]}}
  {output 1250 {redirect_w_o[4]}}
  {output 1251 {update_o[45]}}
  {output 1252 {redirect_w_o[18] update_o[3] update_o[4] update_o[5] update_o[6] update_o[7]
      update_o[8] update_o[9]}}
  {output 1253 {update_o[10]}}
  {output 1255 {rc_status_o[3]}}
  {output 1258 {redirect_w_o[24] redirect_w_o[31]}}
  {output 1260 {redirect_x_o[11] redirect_x_o[15] redirect_x_o[17] redirect_x_o[21]}}
  {output 1263 {redirect_w_o[25]}}
  {output 1268 {redirect_w_o[9]}}
  {output 1271 {redirect_x_o[18]}}
  {output 1272 {redirect_w_o[13]}}
  {output 1273 {redirect_w_o[11] redirect_w_o[17] redirect_w_o[21] redirect_x_o[31]}}
  {output 1274 {redirect_w_o[8] redirect_w_o[22] redirect_x_o[1] redirect_x_o[2]
      redirect_x_o[4] redirect_x_o[8] redirect_x_o[22]}}
  {output 1275 {redirect_w_o[1] redirect_w_o[2]}}
  {output 1276 {redirect_x_o[10]}}
  {output 1277 {redirect_w_o[6] redirect_w_o[10] redirect_w_o[12] redirect_x_o[12]}}
  {output 1278 {redirect_w_o[20] redirect_x_o[5]}}
  {output 1279 {redirect_w_o[7] redirect_x_o[7]}}
  {output 1280 {redirect_w_o[5] redirect_w_o[19] redirect_x_o[30]}}
  {output 1281 {redirect_x_o[20] redirect_x_o[26]}}
  {output 1282 {redirect_w_o[26] redirect_w_o[27]}}
  {output 1283 {redirect_x_o[6] redirect_x_o[13]}}
  {output 1284 {redirect_x_o[25]}}
  {output 1286 {redirect_w_o[23] redirect_x_o[28]}}
  {output 1287 {redirect_w_o[15]}}
  {output 1288 {redirect_x_o[3]}}
  {output 1290 {redirect_w_o[3] redirect_w_o[30]}}
  {output 1292 {redirect_x_o[24]}}
  {output 1293 {update_o[1]}}
  {output 1294 {dbg_rsp_o[75]}}
  {output 1295 {redirect_w_o[29]}}
  {output 1298 {redirect_x_o[27]}}
  {output 1301 {dbg_rsp_o[73]}}
  {output 1302 {redirect_x_o[23]}}
  {output 1304 {redirect_x_o[9]}}
  {output 1305 {dbg_rsp_o[74]}}
  {output 1306 {redirect_w_o[28]}}
  {output 1311 {dbg_rsp_o[36] redirect_x_o[19]}}
  {output 1312 {update_o[48]}}
  {output 1314 {err_o[58]}}
  {output 1317 {dbg_rsp_o[35]}}
  {output 1319 {redirect_x_o[29]}}
  {output 1320 {update_o[47]}}
  {output 1331 {dbg_rsp_o[40]}}
  {output 1334 {update_o[0]}}
  {output 1336 {update_o[46]}}
  {output 1346 {dbg_rsp_o[37]}}
  {output 1352 {dbg_rsp_o[38]}}
  {output 1356 {dbg_rsp_o[39]}}
  {output 1403 {dbg_rsp_o[2]}}
  {output 1412 {dbg_rsp_o[1]}}
  {output 1413 {dbg_rsp_o[0]}}
  {output 1421 {update_o[82]}}
  {output 1431 {update_o[83]}}
  {output 1433 {update_o[85]}}
  {output 1439 {update_o[12]}}
  {output 1446 {update_o[84]}}
  {output 1447 {lsu_commit_o[0]}}
  {output 1567 {lsu_req_o[75]}}
  {output 1571 {lsu_commit_valid_o}}
  {output 1577 {lsu_req_o[74]}}
  {output 1581 {lsu_req_o[73]}}
  {output 1611 {lsu_req_o[72]}}
  {output 1617 {lsu_req_o[71]}}
  {output 1621 {redirect_x_o[33]}}
  {output 1625 {redirect_x_o[34]}}
  {output 1627 {redirect_x_o[35]}}
  {output 1629 {redirect_x_o[32]}}
  {output 1632 {redirect_w_o[33]}}
  {output 1635 {redirect_w_o[34]}}
  {output 1637 {redirect_w_o[35]}}
  {output 1639 {redirect_w_o[32]}}
  {output 1844 {fetch_en_o[0]}}
  {output 1850 {fetch_en_o[1]}}
}
dict set idscp_budgets idscp_dc_top {
  {input 0 {bist_req_i[0] bist_req_i[1] bist_req_i[2] bist_req_i[3] bist_req_i[4] bist_req_i[5]
      bist_req_i[6] bist_req_i[7] bist_req_i[8] bist_req_i[9] bist_req_i[10] bist_req_i[11]
      bist_req_i[12] bist_req_i[13] bist_req_i[14] bist_req_i[15] bist_req_i[16] bist_req_i[17]
      bist_req_i[18] bist_req_i[19] bist_req_i[20] bist_req_i[21] bist_req_i[22] bist_req_i[23]
      bist_req_i[24] bist_req_i[25] bist_req_i[26] bist_req_i[27] bist_req_i[28] bist_req_i[29]
      bist_req_i[30] bist_req_i[31] bist_req_i[32] bist_req_i[33] bist_req_i[34] bist_req_i[35]
      bist_req_i[36] bist_req_i[37] bist_req_i[38] bist_req_i[39] bist_req_i[40] bist_req_i[41]
      bist_req_i[42] bist_req_i[43] bist_req_i[44] bist_req_i[45] bist_req_i[46] bist_req_i[47]
      bist_req_i[48] bist_req_i[49] bist_req_i[50] bist_req_i[51] bist_req_i[52] bist_req_i[53]
      bist_req_i[54] bist_req_i[55] bist_req_i[56] bist_req_i[57] bist_req_i[58] bist_req_i[59]
      bist_req_i[60] bist_req_i[61] bist_req_i[62] bist_req_i[63] bist_req_i[64] bist_req_i[65]
      bist_req_i[66] bist_req_i[67] bist_req_i[68] bist_req_i[69] bist_req_i[70] bist_req_i[71]
      bist_req_i[72] bist_req_i[73] bist_req_i[74] bist_req_i[75] bist_req_i[76] bist_req_i[77]
      bist_req_i[78] bist_req_i[79] bist_req_i[80] bist_req_i[81] bist_req_i[82] bist_req_i[83]
      bist_req_i[84] bist_req_i[85] bist_req_i[86] bist_req_i[87] bist_req_i[88] bist_req_i[89]
      bist_req_i[90] bist_req_i[91] bist_req_i[92] bist_req_i[93] bist_req_i[94] bist_req_i[95]
      bist_req_i[96] bist_req_i[97] bist_req_i[98] bist_req_i[99] bist_req_i[100]
      bist_req_i[101] bist_req_i[102] bist_req_i[103] bist_req_i[104] bist_req_i[105]
      bist_req_i[106] bist_req_i[107] bist_req_i[108] bist_req_i[109] bist_req_i[110]
      bist_req_i[111] bist_req_i[112] bist_req_i[113] bist_req_i[114] bist_req_i[115]
      bist_req_i[116] bist_req_i[117] bist_req_i[118] bist_req_i[119] bist_req_i[120]
      bist_req_i[121] bist_req_i[122] bist_req_i[123] bist_req_i[124] bist_req_i[125]
      bist_req_i[126] bist_req_i[127] bist_req_i[128] bist_req_i[129] bist_req_i[130]
      bist_req_i[131] bist_req_i[132] bist_req_i[133] bist_req_i[134] bist_req_i[135]
      bist_req_i[136] bist_req_i[137] bist_req_i[138] bist_req_i[139] bist_req_i[140]
      bist_req_i[141] bist_req_i[142] bist_req_i[143] bist_req_i[144] bist_req_i[145]
      bist_req_i[146] bist_req_i[147] bist_req_i[148] bist_req_i[149] bist_req_i[150]
      bist_req_i[151] bist_req_i[152] bist_req_i[153] bist_req_i[154] bist_req_i[155]
      bist_req_i[156] bist_req_i[157] bist_req_i[158] bist_req_i[159] bist_req_i[160]
      bist_req_i[161] bist_req_i[162] bist_req_i[163] bist_req_i[164] bist_req_i[165]
      bist_req_i[166] bist_req_i[167] bist_req_i[168] bist_req_i[169] bist_req_i[170]
      bist_req_i[171] bist_req_i[172] bist_req_i[173] bist_req_i[174] bist_req_i[175]
      bist_req_i[176] bist_req_i[177] bist_req_i[178] bist_req_i[179] bist_req_i[180]
      bist_req_i[181] bist_req_i[182] bist_req_i[183] bist_req_i[184] bist_req_i[185]
      bist_req_i[186] bist_req_i[187] bist_req_i[188] bist_req_i[189] bist_req_i[190]
      bist_req_i[191] bist_req_i[192] bist_req_i[193] bist_req_i[194] bist_req_i[195]
      bist_req_i[196] bist_req_i[197] bist_req_i[198] bist_req_i[199] bist_req_i[200]
      bist_req_i[201] bist_req_i[202] bist_req_i[203] bist_req_i[204] bist_req_i[205]
      bist_req_i[206] bist_req_i[207] bist_req_i[208] bist_req_i[209] bist_req_i[210]
      bist_req_i[211] bist_req_i[212] bist_req_i[213] bist_req_i[214] bist_req_i[215]
      bist_req_i[216] bist_req_i[217] bist_req_i[218] bist_req_i[219] bist_req_i[220]
      bist_req_i[221] bist_req_i[222] bist_req_i[223] bist_req_i[224] bist_req_i[225]
      bist_req_i[226] bist_req_i[227] bist_req_i[228] bist_req_i[229] bist_req_i[230]
      bist_req_i[231] bist_req_i[232] bist_req_i[233] bist_req_i[234] bist_req_i[235]
      bist_req_i[236] bist_req_i[237] bist_req_i[238] bist_req_i[239] bist_req_i[240]
      bist_req_i[241] bist_req_i[242] bist_req_i[243] bist_req_i[244] bist_req_i[245]
      bist_req_i[246] bist_req_i[247] bist_req_i[248] bist_req_i[249] bist_req_i[250]
      bist_req_i[251] bist_req_i[252] bist_req_i[253] bist_req_i[254] bist_req_i[255]
      bist_req_i[256] bist_req_i[257] bist_req_i[258] bist_req_i[259] bist_req_i[260]
      bist_req_i[261] bist_req_i[262] bist_req_i[263] bist_req_i[264] bist_req_i[265]
      bist_req_i[266] bist_req_i[267] bist_req_i[268] bist_req_i[269] bist_req_i[270]
      bist_req_i[271] bist_req_i[272] bist_req_i[273] bist_req_i[274] bist_req_i[275]
      bist_req_i[276] bist_req_i[277] bist_req_i[278] bist_req_i[279] bist_req_i[280]
      bist_req_i[281] bist_req_i[282] bist_req_i[283] bist_req_i[284] bist_req_i[285]
      bist_req_i[286] bist_req_i[287] bist_req_i[288] bist_req_i[289] bist_req_i[290]
      bist_req_i[291] bist_req_i[292] bist_req_i[293] bist_req_i[294] bist_req_i[295]
      bist_req_i[296] bist_req_i[297] bist_req_i[298] bist_req_i[299] bist_req_i[300]
      bist_req_i[301] bist_req_i[302] bist_req_i[303] bist_req_i[304] bist_req_i[305]
      bist_req_i[306] bist_req_i[307] bist_req_i[308] bist_req_i[309] bist_req_i[310]
      bist_req_i[311] bist_req_i[312] bist_req_i[313] bist_req_i[314] bist_req_i[315]
      bist_req_i[316] bist_req_i[317] bist_req_i[318] bist_req_i[319] bist_req_i[320]
      bist_req_i[321] bist_req_i[322] bist_req_i[323] bist_req_i[324] bist_req_i[325]
      bist_req_i[326] bist_req_i[327] bist_req_i[328] bist_req_i[329] bist_req_i[330]
      bist_req_i[331] bist_req_i[332] bist_req_i[333] bist_req_i[334] bist_req_i[335]
      bist_req_i[336] bist_req_i[337] bist_req_i[338] bist_req_i[339] bist_req_i[340]
      bist_req_i[341] bist_req_i[342] bist_req_i[343] bist_req_i[344] bist_req_i[345]
      bist_req_i[346] bist_req_i[347] bist_req_i[348] bist_req_i[349] bist_req_i[350]
      bist_req_i[351] bist_req_i[352] bist_req_i[353] bist_req_i[354] bist_req_i[355]
      bist_req_i[356] bist_req_i[357] bist_req_i[358] bist_req_i[359] dc_clean_all_i
      dc_flush_all_i fill_rsp_i[0] fill_rsp_i[68] fill_rsp_i[70] fill_rsp_i[71] fill_rsp_i[72]
      fill_rsp_i[73] fill_rsp_i[74] fill_rsp_i[75] fill_rsp_i[76] fill_rsp_i[77] fill_rsp_i[78]
      fw_window_i[13] fw_window_i[14] fw_window_i[15] fw_window_i[16] fw_window_i[17]
      fw_window_i[18] fw_window_i[19] fw_window_i[20] fw_window_i[21] fw_window_i[22]
      fw_window_i[23] fw_window_i[24] fw_window_i[25] fw_window_i[26] fw_window_i[27]
      fw_window_i[28] fw_window_i[29] fw_window_i[30] fw_window_i[31] fw_window_i[44]
      fw_window_i[45] fw_window_i[46] fw_window_i[47] fw_window_i[48] fw_window_i[49]
      fw_window_i[50] fw_window_i[51] fw_window_i[52] fw_window_i[53] fw_window_i[54]
      fw_window_i[55] fw_window_i[56] fw_window_i[57] fw_window_i[58] fw_window_i[59]
      fw_window_i[60] fw_window_i[61] fw_window_i[62] fw_window_i[63] lsu_commit_i[1]
      lsu_commit_i[2] lsu_commit_i[3] rcv_busy_i[0] rcv_busy_i[1] rcv_hold_i[0] rcv_hold_i[1]
      rcv_ld_overlap_i rcv_rel_i[0] rcv_rel_i[1] rcv_rel_i[2] rcv_rel_i[3] rcv_rel_i[4]
      rcv_rel_i[5] rcv_rel_i[6] rcv_rel_i[7] rcv_rel_i[8] rcv_rel_i[9] rcv_rel_i[10]
      rcv_rel_i[11] rcv_rel_i[12] rcv_rel_i[13] rcv_rel_i[14] rcv_rel_i[15] rcv_rel_i[16]
      rcv_rel_i[17] rcv_rel_i[18] rcv_rel_i[19] rcv_rel_i[20] rcv_rel_i[21] rcv_rel_i[22]
      rcv_rel_i[23] rcv_rel_i[24] rcv_rel_i[25] rcv_rel_i[26] rcv_rel_i[27] rcv_rel_i[28]
      rcv_rel_i[29] rcv_rel_i[30] rcv_rel_i[31] rcv_rel_i[32] rcv_rel_i[33] rcv_rel_i[34]
      rcv_rel_i[35] rcv_rel_i[36] rcv_rel_i[37] rcv_rel_i[38] rcv_rel_i[39] rcv_rel_i[40]
      rcv_rel_i[41] rcv_rel_i[42] rcv_rel_i[43] rcv_rel_i[44] rcv_rel_i[45] rcv_rel_i[46]
      rcv_rel_i[47] rcv_rel_i[48] rcv_rel_i[49] rcv_rel_i[50] rcv_rel_i[51] rcv_rel_i[52]
      rcv_rel_i[53] rcv_rel_i[54] rcv_rel_i[55] rcv_rel_i[56] rcv_rel_i[57] rcv_rel_i[58]
      rcv_rel_i[59] rcv_rel_i[60] rcv_rel_i[61] rcv_rel_i[62] rcv_rel_i[63] rcv_rel_i[64]
      rcv_rel_i[65] rcv_rel_i[66] rcv_rel_i[67] rcv_rel_i[68] rcv_rel_i[69] rcv_rel_i[70]
      rcv_rel_i[71] rcv_rel_i[72] rcv_rel_i[73] rcv_rel_i[74] rcv_rel_valid_i rtm_pop_hold_i[0]
      rtm_pop_hold_i[1] sb_rsp_i[0] sb_rsp_i[1] sb_rsp_i[3] sb_rsp_i[4] sb_rsp_i[5] sb_rsp_i[6]
      sb_rsp_i[7] sb_rsp_i[8] sb_rsp_i[9] sb_rsp_i[10] sb_rsp_i[11] sb_rsp_i[12] sb_rsp_i[13]
      sb_rsp_i[14] sb_rsp_i[15] sb_rsp_i[16] sb_rsp_i[17] sb_rsp_i[18] sb_rsp_i[19]
      sb_rsp_i[20] sb_rsp_i[21] sb_rsp_i[22] sb_rsp_i[23] sb_rsp_i[24] sb_rsp_i[25]
      sb_rsp_i[26] sb_rsp_i[27] sb_rsp_i[28] sb_rsp_i[29] sb_rsp_i[30] sb_rsp_i[31]
      sb_rsp_i[32] sb_rsp_i[33] sb_rsp_i[34] sb_rsp_i[35] sb_rsp_i[36] sb_rsp_i[37]
      sb_rsp_i[38] sb_rsp_i[39] sb_rsp_i[40] sb_rsp_i[41] sb_rsp_i[42] sb_rsp_i[43]
      sb_rsp_i[44] sb_rsp_i[45] sb_rsp_i[46] sb_rsp_i[47] sb_rsp_i[48] sb_rsp_i[49]
      sb_rsp_i[50] sb_rsp_i[51] sb_rsp_i[52] sb_rsp_i[53] sb_rsp_i[54] sb_rsp_i[55]
      sb_rsp_i[56] sb_rsp_i[57] sb_rsp_i[58] sb_rsp_i[59] sb_rsp_i[60] sb_rsp_i[61]
      sb_rsp_i[62] sb_rsp_i[63] sb_rsp_i[64] sb_rsp_i[65] sb_rsp_i[66] sb_rsp_i[67]
      sb_rsp_i[68] sb_rsp_i[76] sb_rsp_i[77] sb_rsp_i[78] scrub_enable_i scrub_interval_i[0]
      scrub_interval_i[1] scrub_interval_i[2] scrub_interval_i[3] scrub_interval_i[4]
      scrub_interval_i[5] scrub_interval_i[6] scrub_interval_i[7] scrub_interval_i[8]
      scrub_interval_i[9] scrub_interval_i[10] scrub_interval_i[11] scrub_interval_i[12]
      scrub_interval_i[13] scrub_interval_i[14] scrub_interval_i[15] seg_attr_i[0]
      seg_attr_i[1] seg_attr_i[5] seg_attr_i[6] seg_attr_i[7] seg_attr_i[8] seg_attr_i[9]
      seg_attr_i[10] seg_attr_i[11] seg_attr_i[12] seg_attr_i[13] seg_attr_i[14] seg_attr_i[15]
      seg_attr_i[16] seg_attr_i[17] seg_attr_i[18] seg_attr_i[22] seg_attr_i[23] seg_attr_i[24]
      seg_attr_i[25] seg_attr_i[26] seg_attr_i[27] seg_attr_i[28] seg_attr_i[29] seg_attr_i[30]
      seg_attr_i[31] seg_attr_i[32] seg_attr_i[33] seg_attr_i[34] seg_attr_i[35] seg_attr_i[39]
      seg_attr_i[40] seg_attr_i[41] seg_attr_i[42] seg_attr_i[43] seg_attr_i[44] seg_attr_i[45]
      seg_attr_i[46] seg_attr_i[47] seg_attr_i[48] seg_attr_i[49] seg_attr_i[50] seg_attr_i[51]
      seg_attr_i[52] seg_attr_i[56] seg_attr_i[57] seg_attr_i[58] seg_attr_i[59] seg_attr_i[60]
      seg_attr_i[61] seg_attr_i[62] seg_attr_i[63] seg_attr_i[64] seg_attr_i[65] seg_attr_i[66]
      seg_attr_i[67] seg_attr_i[68] seg_attr_i[69] seg_attr_i[73] seg_attr_i[74] seg_attr_i[75]
      seg_attr_i[76] seg_attr_i[77] seg_attr_i[78] seg_attr_i[79] seg_attr_i[80] seg_attr_i[81]
      seg_attr_i[82] seg_attr_i[83] seg_attr_i[84] seg_attr_i[85] seg_attr_i[86] seg_attr_i[90]
      seg_attr_i[91] seg_attr_i[92] seg_attr_i[93] seg_attr_i[94] seg_attr_i[95] seg_attr_i[96]
      seg_attr_i[97] seg_attr_i[98] seg_attr_i[99] seg_attr_i[100] seg_attr_i[101]
      seg_attr_i[102] seg_attr_i[103] seg_attr_i[107] seg_attr_i[108] seg_attr_i[109]
      seg_attr_i[110] seg_attr_i[111] seg_attr_i[112] seg_attr_i[113] seg_attr_i[114]
      seg_attr_i[115] seg_attr_i[116] seg_attr_i[117] seg_attr_i[118] seg_attr_i[119]
      seg_attr_i[120] seg_attr_i[124] seg_attr_i[125] seg_attr_i[126] seg_attr_i[127]
      seg_attr_i[128] seg_attr_i[129] seg_attr_i[130] seg_attr_i[131] seg_attr_i[132]
      seg_attr_i[133] seg_attr_i[134] seg_attr_i[135] seg_attr_i[136] seg_attr_i[137]
      seg_attr_i[141] seg_attr_i[142] seg_attr_i[143] seg_attr_i[144] seg_attr_i[145]
      seg_attr_i[146] seg_attr_i[147] seg_attr_i[148] seg_attr_i[149] seg_attr_i[150]
      seg_attr_i[151] seg_attr_i[152] seg_attr_i[153] seg_attr_i[154] seg_attr_i[158]
      seg_attr_i[159] seg_attr_i[160] seg_attr_i[161] seg_attr_i[162] seg_attr_i[163]
      seg_attr_i[164] seg_attr_i[165] seg_attr_i[166] seg_attr_i[167] seg_attr_i[168]
      seg_attr_i[169] seg_attr_i[170] seg_attr_i[171] seg_attr_i[175] seg_attr_i[176]
      seg_attr_i[177] seg_attr_i[178] seg_attr_i[179] seg_attr_i[180] seg_attr_i[181]
      seg_attr_i[182] seg_attr_i[183] seg_attr_i[184] seg_attr_i[185] seg_attr_i[186]
      seg_attr_i[187] seg_attr_i[188] seg_attr_i[192] seg_attr_i[193] seg_attr_i[194]
      seg_attr_i[195] seg_attr_i[196] seg_attr_i[197] seg_attr_i[198] seg_attr_i[199]
      seg_attr_i[200] seg_attr_i[201] seg_attr_i[202] seg_attr_i[203] seg_attr_i[204]
      seg_attr_i[205] seg_attr_i[209] seg_attr_i[210] seg_attr_i[211] seg_attr_i[212]
      seg_attr_i[213] seg_attr_i[214] seg_attr_i[215] seg_attr_i[216] seg_attr_i[217]
      seg_attr_i[218] seg_attr_i[219] seg_attr_i[220] seg_attr_i[221] seg_attr_i[222]
      seg_attr_i[226] seg_attr_i[227] seg_attr_i[228] seg_attr_i[229] seg_attr_i[230]
      seg_attr_i[231] seg_attr_i[232] seg_attr_i[233] seg_attr_i[234] seg_attr_i[235]
      seg_attr_i[236] seg_attr_i[237] seg_attr_i[238] seg_attr_i[239] seg_attr_i[243]
      seg_attr_i[244] seg_attr_i[245] seg_attr_i[246] seg_attr_i[247] seg_attr_i[248]
      seg_attr_i[249] seg_attr_i[250] seg_attr_i[251] seg_attr_i[252] seg_attr_i[253]
      seg_attr_i[254] seg_attr_i[255] seg_attr_i[256] seg_attr_i[260] seg_attr_i[261]
      seg_attr_i[262] seg_attr_i[263] seg_attr_i[264] seg_attr_i[265] seg_attr_i[266]
      seg_attr_i[267] seg_attr_i[268] seg_attr_i[269] seg_attr_i[270] seg_attr_i[271]
      unc_rsp_i[0] unc_rsp_i[3] unc_rsp_i[68] unc_rsp_i[69] unc_rsp_i[70] unc_rsp_i[76]
      unc_rsp_i[77] unc_rsp_i[78]}}
  {input 363 {seg_attr_i[157] seg_attr_i[206] seg_attr_i[208]}}
  {input 366 {seg_attr_i[174]}}
  {input 367 {seg_attr_i[172]}}
  {input 368 {seg_attr_i[106] seg_attr_i[240] seg_attr_i[242] seg_attr_i[259]}}
  {input 369 {seg_attr_i[104] seg_attr_i[191]}}
  {input 370 {seg_attr_i[55] seg_attr_i[225]}}
  {input 371 {seg_attr_i[138] seg_attr_i[140]}}
  {input 374 {seg_attr_i[123]}}
  {input 375 {seg_attr_i[21]}}
  {input 376 {seg_attr_i[70] seg_attr_i[72]}}
  {input 377 {seg_attr_i[2] seg_attr_i[4]}}
  {input 378 {seg_attr_i[36] seg_attr_i[38] seg_attr_i[155]}}
  {input 381 {seg_attr_i[257]}}
  {input 382 {seg_attr_i[89]}}
  {input 383 {seg_attr_i[189]}}
  {input 384 {seg_attr_i[53]}}
  {input 387 {seg_attr_i[223]}}
  {input 390 {seg_attr_i[121]}}
  {input 391 {seg_attr_i[19]}}
  {input 398 {seg_attr_i[87]}}
  {input 469 {fill_rsp_valid_i}}
  {input 471 {tcm_rsp_i[6]}}
  {input 473 {tcm_rsp_i[5]}}
  {input 493 {epoch_i[3]}}
  {input 496 {fill_rsp_i[69]}}
  {input 507 {epoch_i[1]}}
  {input 510 {epoch_i[2]}}
  {input 515 {epoch_i[0]}}
  {input 539 {fill_rsp_i[1] fill_rsp_i[2]}}
  {input 604 {tcm_rsp_i[62] tcm_rsp_i[70]}}
  {input 605 {tcm_rsp_i[22] tcm_rsp_i[54]}}
  {input 613 {tcm_rsp_i[14]}}
  {input 615 {tcm_rsp_i[30] tcm_rsp_i[38] tcm_rsp_i[46]}}
  {input 672 {tcm_rsp_i[55] tcm_rsp_i[56] tcm_rsp_i[57] tcm_rsp_i[58] tcm_rsp_i[59]
      tcm_rsp_i[60]}}
  {input 673 {tcm_rsp_i[61]}}
  {input 675 {tcm_rsp_i[9] tcm_rsp_i[10] tcm_rsp_i[12]}}
  {input 676 {tcm_rsp_i[7] tcm_rsp_i[8] tcm_rsp_i[11] tcm_rsp_i[13] tcm_rsp_i[18] tcm_rsp_i[20]
      tcm_rsp_i[49] tcm_rsp_i[50] tcm_rsp_i[52]}}
  {input 677 {tcm_rsp_i[15] tcm_rsp_i[16] tcm_rsp_i[17] tcm_rsp_i[19] tcm_rsp_i[21]
      tcm_rsp_i[42] tcm_rsp_i[44] tcm_rsp_i[47] tcm_rsp_i[48] tcm_rsp_i[51] tcm_rsp_i[53]}}
  {input 678 {tcm_rsp_i[39] tcm_rsp_i[40] tcm_rsp_i[41] tcm_rsp_i[43] tcm_rsp_i[45]
      tcm_rsp_i[63] tcm_rsp_i[64]}}
  {input 680 {tcm_rsp_i[65] tcm_rsp_i[66] tcm_rsp_i[67] tcm_rsp_i[68] tcm_rsp_i[69]}}
  {input 682 {fill_rsp_i[19] tcm_rsp_i[23] tcm_rsp_i[24] tcm_rsp_i[25] tcm_rsp_i[27]}}
  {input 683 {tcm_rsp_i[26] tcm_rsp_i[28] tcm_rsp_i[29]}}
  {input 685 {fill_rsp_i[35]}}
  {input 686 {fill_rsp_i[27]}}
  {input 689 {tcm_rsp_i[31] tcm_rsp_i[32]}}
  {input 690 {tcm_rsp_i[33] tcm_rsp_i[34] tcm_rsp_i[36]}}
  {input 691 {tcm_rsp_i[35] tcm_rsp_i[37]}}
  {input 693 {fill_rsp_i[11]}}
  {input 705 {fill_rsp_i[36]}}
  {input 707 {fill_rsp_i[59] fill_rsp_i[67]}}
  {input 709 {fill_rsp_i[37] fill_rsp_i[51]}}
  {input 718 {fill_rsp_i[43]}}
  {input 721 {fill_rsp_i[26]}}
  {input 722 {fill_rsp_i[4]}}
  {input 723 {fill_rsp_i[5]}}
  {input 724 {fill_rsp_i[8] fill_rsp_i[30] fill_rsp_i[31]}}
  {input 725 {fill_rsp_i[29]}}
  {input 726 {fill_rsp_i[21] fill_rsp_i[25]}}
  {input 730 {fill_rsp_i[18] fill_rsp_i[22]}}
  {input 731 {fill_rsp_i[12]}}
  {input 732 {fill_rsp_i[13]}}
  {input 733 {fill_rsp_i[20] fill_rsp_i[28]}}
  {input 734 {fill_rsp_i[9]}}
  {input 735 {fill_rsp_i[15] fill_rsp_i[23] fill_rsp_i[24] fill_rsp_i[32] fill_rsp_i[34]}}
  {input 736 {fill_rsp_i[10] fill_rsp_i[17] fill_rsp_i[33]}}
  {input 737 {fill_rsp_i[14]}}
  {input 740 {fill_rsp_i[16]}}
  {input 741 {fill_rsp_i[58]}}
  {input 744 {fill_rsp_i[7]}}
  {input 746 {fill_rsp_i[63]}}
  {input 747 {fill_rsp_i[6]}}
  {input 748 {fill_rsp_i[40] fill_rsp_i[61] fill_rsp_i[62]}}
  {input 749 {fill_rsp_i[53]}}
  {input 751 {fill_rsp_i[44] fill_rsp_i[57]}}
  {input 752 {fill_rsp_i[52]}}
  {input 754 {fill_rsp_i[45] fill_rsp_i[50] fw_window_i[32] fw_window_i[35] fw_window_i[37]}}
  {input 755 {fill_rsp_i[55] fill_rsp_i[56] fw_window_i[33]}}
  {input 756 {fill_rsp_i[48] fill_rsp_i[60]}}
  {input 757 {fill_rsp_i[49]}}
  {input 758 {fill_rsp_i[54] fw_window_i[34]}}
  {input 759 {fill_rsp_i[46] fill_rsp_i[47] fill_rsp_i[65]}}
  {input 760 {fill_rsp_i[66] fw_window_i[40]}}
  {input 761 {fill_rsp_i[64]}}
  {input 765 {fw_window_i[36]}}
  {input 766 {fill_rsp_i[39]}}
  {input 767 {fw_window_i[38] fw_window_i[43]}}
  {input 768 {fw_window_i[41]}}
  {input 771 {fill_rsp_i[41] fill_rsp_i[42] fw_window_i[39]}}
  {input 776 {fw_window_i[42]}}
  {input 785 {fill_rsp_i[38]}}
  {input 833 {fw_window_i[0]}}
  {input 835 {fw_window_i[1]}}
  {input 868 {fw_window_i[4]}}
  {input 879 {fw_window_i[2]}}
  {input 883 {fw_window_i[3] fw_window_i[7] lsu_req_i[71]}}
  {input 889 {lsu_req_i[72]}}
  {input 892 {fw_window_i[6] fw_window_i[8]}}
  {input 896 {fw_window_i[5]}}
  {input 899 {dc_invalidate_i}}
  {input 902 {dc_enable_i prefetch_enable_i}}
  {input 907 {fw_window_i[12]}}
  {input 914 {seg_attr_i[173]}}
  {input 915 {seg_attr_i[37]}}
  {input 916 {seg_attr_i[3] seg_attr_i[122] seg_attr_i[241]}}
  {input 917 {seg_attr_i[71] seg_attr_i[139]}}
  {input 918 {seg_attr_i[224]}}
  {input 919 {fw_window_i[9] fw_window_i[10] lsu_req_i[73] seg_attr_i[54] seg_attr_i[105]
      seg_attr_i[190]}}
  {input 920 {seg_attr_i[258]}}
  {input 921 {seg_attr_i[20] seg_attr_i[156] seg_attr_i[207]}}
  {input 922 {seg_attr_i[88]}}
  {input 923 {lsu_req_i[74]}}
  {input 926 {fw_window_i[11]}}
  {input 929 {lsu_commit_valid_i}}
  {input 933 {lsu_req_i[75]}}
  {input 963 {tcm_rsp_i[0]}}
  {input 964 {tcm_rsp_i[1] tcm_rsp_i[2]}}
  {input 966 {tcm_rsp_i[3]}}
  {input 970 {tcm_rsp_valid_i}}
  {input 1006 {fp_rsp_valid_i}}
  {input 1014 {fp_rsp_i[35] rb_rsp_valid_i}}
  {input 1016 {fp_rsp_i[33]}}
  {input 1023 {unc_rsp_valid_i}}
  {input 1025 {fp_rsp_i[34]}}
  {input 1027 {restart_i[0]}}
  {input 1028 {restart_i[1]}}
  {input 1036 {unc_rsp_i[72]}}
  {input 1037 {unc_rsp_i[74]}}
  {input 1038 {unc_rsp_i[71] unc_rsp_i[75]}}
  {input 1048 {rb_rsp_i[32] unc_rsp_i[73]}}
  {input 1051 {rb_rsp_i[16]}}
  {input 1053 {lsu_commit_i[0]}}
  {input 1059 {rb_rsp_i[24]}}
  {input 1060 {fp_rsp_i[32]}}
  {input 1063 {fp_rsp_i[16]}}
  {input 1070 {fp_rsp_i[24] rb_req_ready_i}}
  {input 1082 {rb_rsp_i[8]}}
  {input 1086 {rb_rsp_i[9]}}
  {input 1087 {rb_rsp_i[17]}}
  {input 1088 {inj_data_i[13]}}
  {input 1091 {fp_rsp_i[8]}}
  {input 1092 {inj_data_i[12]}}
  {input 1093 {inj_data_i[6]}}
  {input 1094 {fp_rsp_i[9]}}
  {input 1096 {inj_data_i[4]}}
  {input 1097 {inj_data_i[5] inj_data_i[11]}}
  {input 1099 {fp_rsp_i[17] inj_data_i[14]}}
  {input 1100 {rb_rsp_i[13]}}
  {input 1102 {inj_data_i[0]}}
  {input 1104 {inj_data_i[9]}}
  {input 1105 {rb_rsp_i[18] rb_rsp_i[23]}}
  {input 1111 {fp_rsp_i[13] rb_rsp_i[25]}}
  {input 1114 {fp_rsp_i[18]}}
  {input 1117 {fp_rsp_i[23] rb_rsp_i[22]}}
  {input 1119 {inj_data_i[8]}}
  {input 1120 {fp_rsp_i[25] rb_rsp_i[15] rb_rsp_i[26] rb_rsp_i[30]}}
  {input 1121 {inj_data_i[7] rb_rsp_i[10] rb_rsp_i[14]}}
  {input 1122 {rb_rsp_i[31]}}
  {input 1125 {inj_data_i[10]}}
  {input 1126 {fp_rsp_i[22] inj_data_i[1]}}
  {input 1127 {inj_data_i[3]}}
  {input 1128 {rb_rsp_i[21] rb_rsp_i[29]}}
  {input 1129 {fp_rsp_i[14]}}
  {input 1130 {fp_rsp_i[31]}}
  {input 1131 {inj_data_i[2]}}
  {input 1132 {fp_rsp_i[15] fp_rsp_i[30] rb_rsp_i[2] rb_rsp_i[7]}}
  {input 1133 {fp_rsp_i[10] fp_rsp_i[26] rb_rsp_i[12]}}
  {input 1137 {fp_rsp_i[21]}}
  {input 1138 {rb_rsp_i[20]}}
  {input 1140 {fp_rsp_i[7] fp_rsp_i[29] rb_rsp_i[11] rb_rsp_i[28]}}
  {input 1143 {fp_rsp_i[2]}}
  {input 1144 {fp_rsp_i[12] inj_data_i[15] unc_rsp_i[35]}}
  {input 1145 {fill_rsp_i[3]}}
  {input 1146 {fp_rsp_i[20]}}
  {input 1147 {rb_rsp_i[27]}}
  {input 1148 {fp_rsp_i[28] unc_rsp_i[19]}}
  {input 1149 {fp_rsp_i[11]}}
  {input 1150 {rb_rsp_i[19]}}
  {input 1153 {rb_rsp_i[3] rb_rsp_i[5] rb_rsp_i[6]}}
  {input 1155 {fp_rsp_i[27] unc_rsp_i[67]}}
  {input 1156 {unc_rsp_i[27]}}
  {input 1157 {rb_rsp_i[4]}}
  {input 1158 {fp_rsp_i[19]}}
  {input 1159 {unc_rsp_i[51]}}
  {input 1160 {rb_rsp_i[1]}}
  {input 1162 {fp_rsp_i[3] fp_rsp_i[5] fp_rsp_i[6]}}
  {input 1166 {unc_rsp_i[59]}}
  {input 1168 {fp_rsp_i[1] unc_rsp_i[12]}}
  {input 1169 {fp_rsp_i[4] unc_rsp_i[11] unc_rsp_i[20]}}
  {input 1177 {inj_tag_i[15]}}
  {input 1182 {unc_rsp_i[16]}}
  {input 1184 {inj_tag_i[6] inj_tag_i[11]}}
  {input 1185 {inj_tag_i[0] inj_tag_i[5]}}
  {input 1187 {unc_rsp_i[21] unc_rsp_i[26]}}
  {input 1189 {inj_tag_i[4]}}
  {input 1190 {unc_rsp_i[43]}}
  {input 1192 {inj_tag_i[12]}}
  {input 1194 {inj_tag_i[13] inj_tag_i[14]}}
  {input 1196 {ctq_peek_i[65]}}
  {input 1199 {inj_tag_i[7] unc_rsp_i[25]}}
  {input 1200 {inj_tag_i[2]}}
  {input 1201 {inj_tag_i[3]}}
  {input 1202 {inj_tag_i[1] unc_rsp_i[18] unc_rsp_i[29] unc_rsp_i[33]}}
  {input 1203 {inj_tag_i[9] inj_tag_i[10] rb_rsp_i[0] unc_rsp_i[13] unc_rsp_i[17]}}
  {input 1204 {unc_rsp_i[34]}}
  {input 1208 {unc_rsp_i[28]}}
  {input 1209 {ctq_peek_i[132] unc_rsp_i[32]}}
  {input 1210 {inj_tag_i[8] tcm_rsp_i[4] unc_rsp_i[24]}}
  {input 1214 {unc_rsp_i[37]}}
  {input 1215 {unc_rsp_i[15]}}
  {input 1217 {unc_rsp_i[52]}}
  {input 1218 {unc_rsp_i[60]}}
  {input 1220 {unc_rsp_i[23]}}
  {input 1221 {unc_rsp_i[31]}}
  {input 1222 {fp_rsp_i[0] unc_rsp_i[14]}}
  {input 1223 {ctq_peek_i[131]}}
  {input 1224 {unc_rsp_i[44]}}
  {input 1226 {ctq_peek_i[64]}}
  {input 1228 {unc_rsp_i[53]}}
  {input 1229 {unc_rsp_i[5] unc_rsp_i[10] unc_rsp_i[30] unc_rsp_i[45] unc_rsp_i[49]
      unc_rsp_i[57]}}
  {input 1230 {unc_rsp_i[66]}}
  {input 1231 {unc_rsp_i[50] unc_rsp_i[58]}}
  {input 1232 {unc_rsp_i[22] unc_rsp_i[61] unc_rsp_i[65]}}
  {input 1235 {unc_rsp_i[8] unc_rsp_i[9] unc_rsp_i[64]}}
  {input 1236 {unc_rsp_i[6] unc_rsp_i[56]}}
  {input 1238 {unc_rsp_i[48]}}
  {input 1239 {ctq_peek_i[66] ctq_peek_i[133] unc_rsp_i[42]}}
  {input 1240 {unc_rsp_i[7]}}
  {input 1242 {unc_rsp_i[36]}}
  {input 1243 {unc_rsp_i[4]}}
  {input 1249 {unc_rsp_i[55]}}
  {input 1251 {unc_rsp_i[63]}}
  {input 1253 {unc_rsp_i[1] unc_rsp_i[2]}}
  {input 1254 {resv_clear_i[0] resv_clear_i[1]}}
  {input 1255 {unc_rsp_i[62]}}
  {input 1257 {unc_rsp_i[54]}}
  {input 1263 {unc_rsp_i[46]}}
  {input 1265 {unc_rsp_i[39] unc_rsp_i[47]}}
  {input 1269 {lsu_req_i[68]}}
  {input 1270 {lsu_req_i[0] lsu_req_i[1] lsu_req_i[2] lsu_req_i[3]}}
  {input 1272 {unc_rsp_i[38] unc_rsp_i[40] unc_rsp_i[41]}}
  {input 1289 {lsu_req_i[60]}}
  {input 1290 {lsu_req_i[76] lsu_req_i[77]}}
  {input 1302 {lsu_req_i[62]}}
  {input 1305 {ctq_peek_i[37] ctq_peek_i[38] sb_rsp_valid_i}}
  {input 1306 {ctq_peek_i[32] ctq_peek_i[33] ctq_peek_i[34] ctq_peek_i[35] ctq_peek_i[36]
      ctq_peek_i[63]}}
  {input 1307 {ctq_peek_i[39] ctq_peek_i[40] ctq_peek_i[41] ctq_peek_i[42] ctq_peek_i[43]
      ctq_peek_i[44] ctq_peek_i[45] ctq_peek_i[46] ctq_peek_i[47] ctq_peek_i[48] ctq_peek_i[49]
      ctq_peek_i[50] ctq_peek_i[51] ctq_peek_i[52] ctq_peek_i[53] ctq_peek_i[54] ctq_peek_i[55]
      ctq_peek_i[56] ctq_peek_i[57] ctq_peek_i[58] ctq_peek_i[59] ctq_peek_i[60] ctq_peek_i[61]
      ctq_peek_i[62] ctq_peek_i[104] ctq_peek_i[105]}}
  {input 1308 {ctq_peek_i[99] ctq_peek_i[100] ctq_peek_i[101] ctq_peek_i[102] ctq_peek_i[103]
      ctq_peek_i[130]}}
  {input 1309 {ctq_peek_i[106] ctq_peek_i[107] ctq_peek_i[108] ctq_peek_i[109] ctq_peek_i[110]
      ctq_peek_i[111] ctq_peek_i[112] ctq_peek_i[113] ctq_peek_i[114] ctq_peek_i[115]
      ctq_peek_i[116] ctq_peek_i[117] ctq_peek_i[118] ctq_peek_i[119] ctq_peek_i[120]
      ctq_peek_i[121] ctq_peek_i[122] ctq_peek_i[123] ctq_peek_i[124] ctq_peek_i[125]
      ctq_peek_i[126] ctq_peek_i[127] ctq_peek_i[128] ctq_peek_i[129]}}
  {input 1311 {lsu_req_i[58]}}
  {input 1318 {ctq_peek_i[0] ctq_peek_i[1] ctq_peek_i[2] ctq_peek_i[3] ctq_peek_i[31]}}
  {input 1319 {ctq_peek_i[25] ctq_peek_i[26] ctq_peek_i[27] ctq_peek_i[28] ctq_peek_i[29]
      ctq_peek_i[30]}}
  {input 1322 {ctq_peek_i[67] ctq_peek_i[68] ctq_peek_i[69] ctq_peek_i[70] ctq_peek_i[92]
      ctq_peek_i[93] ctq_peek_i[94] ctq_peek_i[95] ctq_peek_i[96] ctq_peek_i[97] ctq_peek_i[98]}}
  {input 1323 {ctq_peek_i[24] lsu_req_i[59]}}
  {input 1324 {lsu_req_i[61]}}
  {input 1327 {ctq_peek_i[91]}}
  {input 1332 {lsu_req_i[63] sb_rsp_i[74]}}
  {input 1333 {lsu_req_i[64] sb_rsp_i[2] sb_rsp_i[69] sb_rsp_i[70] sb_rsp_i[71] sb_rsp_i[72]
      sb_rsp_i[73] sb_rsp_i[75]}}
  {input 1334 {lsu_req_i[57]}}
  {input 1336 {ctq_peek_i[4] ctq_peek_i[5] ctq_peek_i[6] ctq_peek_i[7] ctq_peek_i[8]
      ctq_peek_i[9] ctq_peek_i[10] ctq_peek_i[11] ctq_peek_i[12] ctq_peek_i[13] ctq_peek_i[14]
      ctq_peek_i[15] ctq_peek_i[16] ctq_peek_i[17] ctq_peek_i[18] ctq_peek_i[19] ctq_peek_i[20]
      ctq_peek_i[21] ctq_peek_i[22] ctq_peek_i[23]}}
  {input 1339 {ctq_peek_i[71] ctq_peek_i[72] ctq_peek_i[73] ctq_peek_i[74] ctq_peek_i[75]
      ctq_peek_i[76] ctq_peek_i[77] ctq_peek_i[78] ctq_peek_i[79] ctq_peek_i[80] ctq_peek_i[81]
      ctq_peek_i[82] ctq_peek_i[83] ctq_peek_i[84] ctq_peek_i[85] ctq_peek_i[86] ctq_peek_i[87]
      ctq_peek_i[88] ctq_peek_i[89] ctq_peek_i[90]}}
  {input 1352 {lsu_req_i[66] lsu_req_i[69] lsu_req_i[70]}}
  {input 1356 {lsu_req_i[65]}}
  {input 1357 {lsu_req_i[67]}}
  {input 1370 {lsu_req_i[38]}}
  {input 1380 {fp_req_ready_i}}
  {input 1409 {lsu_req_valid_i}}
  {input 1428 {lsu_req_i[41]}}
  {input 1456 {lsu_req_i[5]}}
  {input 1458 {lsu_req_i[31]}}
  {input 1461 {lsu_req_i[30]}}
  {input 1465 {lsu_req_i[26] lsu_req_i[28] lsu_req_i[29]}}
  {input 1466 {lsu_req_i[25]}}
  {input 1467 {lsu_req_i[10]}}
  {input 1468 {lsu_req_i[27]}}
  {input 1474 {lsu_req_i[42]}}
  {input 1477 {lsu_req_i[13]}}
  {input 1481 {lsu_req_i[17]}}
  {input 1482 {ic_invalidate_busy_i lsu_req_i[8] lsu_req_i[9] lsu_req_i[23]}}
  {input 1483 {lsu_req_i[18]}}
  {input 1487 {lsu_req_i[16] lsu_req_i[19] lsu_req_i[20]}}
  {input 1488 {lsu_req_i[7] lsu_req_i[24]}}
  {input 1489 {lsu_req_i[4] lsu_req_i[22]}}
  {input 1495 {lsu_req_i[36] lsu_req_i[43]}}
  {input 1502 {lsu_req_i[12]}}
  {input 1504 {lsu_req_i[14] lsu_req_i[21]}}
  {input 1505 {lsu_req_i[11] lsu_req_i[35]}}
  {input 1506 {lsu_req_i[6] lsu_req_i[15]}}
  {input 1507 {lsu_req_i[32]}}
  {input 1509 {lsu_req_i[33] lsu_req_i[34]}}
  {input 1517 {lsu_req_i[44]}}
  {input 1540 {lsu_req_i[37]}}
  {input 1550 {lsu_req_i[45]}}
  {input 1587 {lsu_cpl_ready_i}}
  {input 1588 {lsu_req_i[39]}}
  {input 1591 {lsu_req_slot_i}}
  {input 1608 {lsu_req_i[40]}}
  {input 1620 {lsu_req_i[46]}}
  {input 1623 {tcm_req_ready_i}}
  {input 1654 {lsu_req_i[47]}}
  {input 1656 {lsu_req_i[50]}}
  {input 1659 {lsu_req_i[48]}}
  {input 1661 {lsu_req_i[54]}}
  {input 1669 {lsu_req_i[55]}}
  {input 1670 {lsu_req_i[51]}}
  {input 1673 {lsu_req_i[56]}}
  {input 1675 {lsu_req_i[49]}}
  {input 1686 {lsu_req_i[53]}}
  {input 1691 {lsu_req_i[52]}}
  {input 1772 {unc_req_ready_i}}
  {input 1889 {hart_flush_i[1]}}
  {input 1891 {hart_flush_i[0]}}
  {input 1929 {sb_req_ready_i}}
  {input 2009 {fill_req_ready_i}}
  {output 0 {bist_rsp_o[0] bist_rsp_o[1] bist_rsp_o[2] bist_rsp_o[3] bist_rsp_o[4]
      bist_rsp_o[5] bist_rsp_o[6] bist_rsp_o[7] bist_rsp_o[8] bist_rsp_o[9] bist_rsp_o[10]
      bist_rsp_o[11] bist_rsp_o[12] bist_rsp_o[13] bist_rsp_o[14] bist_rsp_o[15] bist_rsp_o[16]
      bist_rsp_o[17] bist_rsp_o[18] bist_rsp_o[19] bist_rsp_o[20] bist_rsp_o[21] bist_rsp_o[22]
      bist_rsp_o[23] bist_rsp_o[24] bist_rsp_o[25] bist_rsp_o[26] bist_rsp_o[27] bist_rsp_o[28]
      bist_rsp_o[29] bist_rsp_o[30] bist_rsp_o[31] bist_rsp_o[32] bist_rsp_o[33] bist_rsp_o[34]
      bist_rsp_o[35] bist_rsp_o[36] bist_rsp_o[37] bist_rsp_o[38] bist_rsp_o[39] bist_rsp_o[40]
      bist_rsp_o[41] bist_rsp_o[42] bist_rsp_o[43] bist_rsp_o[44] bist_rsp_o[45] bist_rsp_o[46]
      bist_rsp_o[47] bist_rsp_o[48] bist_rsp_o[49] bist_rsp_o[50] bist_rsp_o[51] bist_rsp_o[52]
      bist_rsp_o[53] bist_rsp_o[54] bist_rsp_o[55] bist_rsp_o[56] bist_rsp_o[57] bist_rsp_o[58]
      bist_rsp_o[59] bist_rsp_o[60] bist_rsp_o[61] bist_rsp_o[62] bist_rsp_o[63] bist_rsp_o[64]
      bist_rsp_o[65] bist_rsp_o[66] bist_rsp_o[67] bist_rsp_o[68] bist_rsp_o[69] bist_rsp_o[70]
      bist_rsp_o[71] bist_rsp_o[72] bist_rsp_o[73] bist_rsp_o[74] bist_rsp_o[75] bist_rsp_o[76]
      bist_rsp_o[77] bist_rsp_o[78] bist_rsp_o[79] bist_rsp_o[80] bist_rsp_o[81] bist_rsp_o[82]
      bist_rsp_o[83] bist_rsp_o[84] bist_rsp_o[85] bist_rsp_o[86] bist_rsp_o[87]
      dc_maint_busy_o err_o[7] err_o[8] err_o[9] err_o[10] err_o[11] err_o[12] err_o[13]
      err_o[14] err_o[15] err_o[55] err_o[56] err_o[57] err_upd_o[7] err_upd_o[8] err_upd_o[9]
      err_upd_o[10] err_upd_o[11] err_upd_o[12] err_upd_o[13] err_upd_o[14] err_upd_o[15]
      err_upd_o[51] err_upd_o[52] err_upd_o[55] err_upd_o[56] err_upd_o[57] fill_req_o[0]
      fill_req_o[1] fill_req_o[2] fill_req_o[3] fill_req_o[4] fill_req_o[5] fill_req_o[6]
      fill_req_o[7] fill_req_o[8] fill_req_o[9] fill_req_o[10] fill_req_o[11] fill_req_o[12]
      fill_req_o[13] fill_req_o[14] fill_req_o[15] fill_req_o[16] fill_req_o[17] fill_req_o[18]
      fill_req_o[19] fill_req_o[20] fill_req_o[21] fill_req_o[22] fill_req_o[23] fill_req_o[24]
      fill_req_o[25] fill_req_o[26] fill_req_o[27] fill_req_o[28] fill_req_o[29] fill_req_o[30]
      fill_req_o[31] fill_req_o[32] fill_req_o[33] fill_req_o[34] fill_req_o[35] fill_req_o[36]
      fill_req_o[37] fill_req_o[38] fill_req_o[39] fill_req_o[40] fill_req_o[41] fill_req_o[42]
      fill_req_o[43] fill_req_o[44] fill_req_o[45] fill_req_o[46] fill_req_o[47] fill_req_o[48]
      fill_req_o[49] fill_req_o[50] fill_req_o[51] fill_req_o[52] fill_req_o[53] fill_req_o[54]
      fill_req_o[55] fill_req_o[56] fill_req_o[57] fill_req_o[58] fill_req_o[59] fill_req_o[60]
      fill_req_o[61] fill_req_o[62] fill_req_o[63] fill_req_o[64] fill_req_o[65] fill_req_o[66]
      fill_req_o[67] fill_req_o[68] fill_req_o[69] fill_req_o[70] fill_req_o[71] fill_req_o[72]
      fill_req_o[73] fill_req_o[74] fill_req_o[75] fill_req_o[76] fill_req_o[77] fill_req_o[78]
      fill_req_o[79] fill_req_o[80] fill_req_o[81] fill_req_o[82] fill_req_o[113]
      fill_req_o[119] fill_req_o[120] fill_req_o[121] fp_req_o[0] fp_req_o[1] fp_req_o[2]
      fp_req_o[3] fp_req_o[4] fp_req_o[5] fp_req_o[6] fp_req_o[7] fp_req_o[8] fp_req_o[9]
      fp_req_o[10] fp_req_o[11] fp_req_o[12] fp_req_o[13] fp_req_o[14] fp_req_o[15]
      fp_req_o[16] fp_req_o[17] fp_req_o[18] fp_req_o[19] fp_req_o[20] fp_req_o[21]
      fp_req_o[22] fp_req_o[23] fp_req_o[24] fp_req_o[25] fp_req_o[26] fp_req_o[27]
      fp_req_o[28] fp_req_o[29] fp_req_o[30] fp_req_o[31] fp_req_o[32] fp_req_o[33]
      fp_req_o[34] fp_req_o[35] fp_req_o[37] fp_req_o[38] fp_req_o[48] fp_req_o[49]
      fp_req_o[50] fp_req_o[51] fp_req_o[52] fp_req_o[53] fp_req_o[54] fp_req_o[55]
      fp_req_o[56] fp_req_o[57] fp_req_o[58] fp_req_o[59] fp_req_o[60] fp_req_o[61]
      fp_req_o[62] fp_req_o[63] fp_req_o[64] fp_req_o[65] fp_req_o[66] fp_req_o[67]
      fp_req_o[68] fp_req_o[72] fp_req_o[73] fw_err_o[0] fw_err_o[1] fw_err_o[2] fw_err_o[3]
      fw_err_o[4] fw_err_o[5] fw_err_o[6] fw_err_o[7] fw_err_o[8] fw_err_o[9] fw_err_o[10]
      fw_err_o[11] fw_err_o[12] fw_err_o[13] fw_err_o[14] fw_err_o[15] fw_err_o[51]
      fw_err_o[53] fw_err_o[54] fw_err_o[55] fw_err_o[57] hpm_o[0] hpm_o[1] hpm_o[2] hpm_o[3]
      hpm_o[4] hpm_o[5] hpm_sb_full_o lsu_rsp_o[39] lsu_rsp_o[40] lsu_rsp_o[41] rb_req_o[72]
      rb_req_o[73] rcv_ld_o[0] rcv_ld_o[1] rcv_ld_o[2] rcv_ld_o[3] rcv_ld_o[4] rcv_ld_o[5]
      rcv_ld_o[6] rcv_ld_o[7] rcv_ld_o[8] rcv_ld_o[9] rcv_ld_o[10] rcv_ld_o[11] rcv_ld_o[12]
      rcv_ld_o[13] rcv_ld_o[14] rcv_ld_o[15] rcv_ld_o[16] rcv_ld_o[17] rcv_ld_o[18]
      rcv_ld_o[19] rcv_ld_o[20] rcv_ld_o[21] rcv_ld_o[22] rcv_ld_o[23] rcv_ld_o[24]
      rcv_ld_o[25] rcv_ld_o[26] rcv_ld_o[27] rcv_ld_o[28] rcv_ld_o[29] rcv_ld_o[30]
      rcv_ld_o[31] rcv_ld_o[32] rcv_ld_o[33] rcv_ld_o[34] rcv_ld_o[35] rcv_ld_o[36]
      rcv_ld_o[37] rcv_ld_o[38] rcv_ld_o[39] rcv_rel_ready_o rcv_st_o[0] rcv_st_o[1]
      rcv_st_o[2] rcv_st_o[3] rcv_st_o[4] rcv_st_o[5] rcv_st_o[6] rcv_st_o[7] rcv_st_o[8]
      rcv_st_o[9] rcv_st_o[10] rcv_st_o[11] rcv_st_o[12] rcv_st_o[13] rcv_st_o[14] rcv_st_o[15]
      rcv_st_o[16] rcv_st_o[17] rcv_st_o[18] rcv_st_o[19] rcv_st_o[20] rcv_st_o[21]
      rcv_st_o[22] rcv_st_o[23] rcv_st_o[24] rcv_st_o[25] rcv_st_o[26] rcv_st_o[27]
      rcv_st_o[28] rcv_st_o[29] rcv_st_o[30] rcv_st_o[31] rcv_st_o[32] rcv_st_o[33]
      rcv_st_o[34] rcv_st_o[35] rcv_st_o[36] rcv_st_o[37] rcv_st_o[38] rcv_st_o[39]
      rcv_st_o[40] rcv_st_o[41] rcv_st_o[42] rcv_st_o[43] rcv_st_o[44] rcv_st_o[45]
      rcv_st_o[46] rcv_st_o[47] rcv_st_o[48] rcv_st_o[49] rcv_st_o[50] rcv_st_o[51]
      rcv_st_o[52] rcv_st_o[53] rcv_st_o[54] rcv_st_o[55] rcv_st_o[56] rcv_st_o[57]
      rcv_st_o[58] rcv_st_o[59] rcv_st_o[60] rcv_st_o[61] rcv_st_o[62] rcv_st_o[63]
      rcv_st_o[64] rcv_st_o[65] rcv_st_o[66] rcv_st_o[67] rcv_st_o[68] rcv_st_o[69]
      rcv_st_o[70] rcv_st_o[71] rcv_st_o[72] rcv_st_o[73] rcv_st_o[74] rcv_st_valid_o
      sb_req_o[0] sb_req_o[1] sb_req_o[74] sb_req_o[75] sb_req_o[78] sb_req_o[79] sb_req_o[119]
      sb_req_o[120] sb_req_o[121] tcm_req_o[118] tcm_req_o[119] unc_req_o[0] unc_req_o[1]
      unc_req_o[2] unc_req_o[3] unc_req_o[4] unc_req_o[5] unc_req_o[6] unc_req_o[7]
      unc_req_o[8] unc_req_o[9] unc_req_o[10] unc_req_o[11] unc_req_o[12] unc_req_o[13]
      unc_req_o[14] unc_req_o[15] unc_req_o[16] unc_req_o[17] unc_req_o[18] unc_req_o[19]
      unc_req_o[20] unc_req_o[21] unc_req_o[22] unc_req_o[23] unc_req_o[24] unc_req_o[25]
      unc_req_o[26] unc_req_o[27] unc_req_o[28] unc_req_o[29] unc_req_o[30] unc_req_o[31]
      unc_req_o[32] unc_req_o[33] unc_req_o[34] unc_req_o[35] unc_req_o[36] unc_req_o[37]
      unc_req_o[38] unc_req_o[39] unc_req_o[40] unc_req_o[41] unc_req_o[42] unc_req_o[43]
      unc_req_o[44] unc_req_o[45] unc_req_o[46] unc_req_o[47] unc_req_o[48] unc_req_o[49]
      unc_req_o[50] unc_req_o[51] unc_req_o[52] unc_req_o[53] unc_req_o[54] unc_req_o[55]
      unc_req_o[56] unc_req_o[57] unc_req_o[58] unc_req_o[59] unc_req_o[60] unc_req_o[61]
      unc_req_o[62] unc_req_o[63] unc_req_o[64] unc_req_o[65] unc_req_o[66] unc_req_o[67]
      unc_req_o[68] unc_req_o[69] unc_req_o[70] unc_req_o[71] unc_req_o[72] unc_req_o[73]
      unc_req_o[74] unc_req_o[75] unc_req_o[78] unc_req_o[79] unc_req_o[112] unc_req_o[113]
      unc_req_o[119] unc_req_o[120] unc_req_o[121]}}
  {output 713 {lsu_rsp_o[0] lsu_rsp_o[2]}}
  {output 714 {lsu_rsp_o[1] lsu_rsp_o[4]}}
  {output 740 {lsu_rsp_o[3]}}
  {output 816 {lsu_rsp_o[26] lsu_rsp_o[27]}}
  {output 817 {lsu_rsp_o[28]}}
  {output 830 {lsu_rsp_o[17] lsu_rsp_o[23] lsu_rsp_o[24]}}
  {output 831 {lsu_rsp_o[25]}}
  {output 833 {lsu_rsp_o[19]}}
  {output 834 {lsu_rsp_o[15] lsu_rsp_o[16] lsu_rsp_o[18]}}
  {output 835 {lsu_rsp_o[14] lsu_rsp_o[22]}}
  {output 836 {lsu_rsp_o[21]}}
  {output 845 {lsu_rsp_o[13]}}
  {output 849 {lsu_rsp_o[30] lsu_rsp_o[31] lsu_rsp_o[34]}}
  {output 850 {lsu_rsp_o[32] lsu_rsp_o[33]}}
  {output 851 {lsu_rsp_o[29]}}
  {output 852 {lsu_rsp_o[35]}}
  {output 861 {lsu_rsp_o[36]}}
  {output 866 {lsu_rsp_o[12]}}
  {output 867 {lsu_rsp_o[6] lsu_rsp_o[9] lsu_rsp_o[10]}}
  {output 868 {lsu_rsp_o[5]}}
  {output 872 {lsu_rsp_o[8]}}
  {output 873 {lsu_rsp_o[11]}}
  {output 876 {lsu_rsp_o[7]}}
  {output 883 {lsu_rsp_o[20]}}
  {output 1045 {sb_req_o[8]}}
  {output 1047 {sb_req_o[100] sb_req_o[104] sb_req_o[105] sb_req_o[106]}}
  {output 1048 {sb_req_o[6] sb_req_o[9] sb_req_o[10] sb_req_o[11] sb_req_o[12] sb_req_o[13]
      sb_req_o[14] sb_req_o[15] sb_req_o[16] sb_req_o[17] sb_req_o[18] sb_req_o[19]
      sb_req_o[20] sb_req_o[21] sb_req_o[22] sb_req_o[24] sb_req_o[26] sb_req_o[27]
      sb_req_o[28] sb_req_o[29] sb_req_o[31] sb_req_o[73]}}
  {output 1049 {idle_o[1]}}
  {output 1051 {sb_req_o[7] sb_req_o[23] sb_req_o[25] sb_req_o[30] sb_req_o[32] sb_req_o[33]
      sb_req_o[34] sb_req_o[35] sb_req_o[36] sb_req_o[37] sb_req_o[38] sb_req_o[39]
      sb_req_o[40] sb_req_o[41] sb_req_o[42] sb_req_o[43] sb_req_o[44] sb_req_o[45]
      sb_req_o[46] sb_req_o[47] sb_req_o[48] sb_req_o[49] sb_req_o[50] sb_req_o[51]
      sb_req_o[52] sb_req_o[53] sb_req_o[54] sb_req_o[55] sb_req_o[56] sb_req_o[57]
      sb_req_o[58] sb_req_o[59] sb_req_o[60] sb_req_o[61] sb_req_o[62] sb_req_o[63]
      sb_req_o[64] sb_req_o[65] sb_req_o[66] sb_req_o[67] sb_req_o[68] sb_req_o[69]
      sb_req_o[70] sb_req_o[71] sb_req_o[72] sb_req_o[76] sb_req_o[77]}}
  {output 1054 {sb_req_o[86] sb_req_o[87] sb_req_o[88] sb_req_o[89] sb_req_o[90] sb_req_o[91]
      sb_req_o[92] sb_req_o[93] sb_req_o[94] sb_req_o[95] sb_req_o[96] sb_req_o[97]
      sb_req_o[99] sb_req_o[101] sb_req_o[102] sb_req_o[103] sb_req_o[107]}}
  {output 1055 {sb_req_o[98]}}
  {output 1058 {sb_req_o[85]}}
  {output 1060 {sb_req_o[4]}}
  {output 1061 {sb_req_o[83] sb_req_o[84]}}
  {output 1062 {sb_req_o[5]}}
  {output 1063 {sb_req_o[80] sb_req_o[81] sb_req_o[82]}}
  {output 1074 {idle_o[0]}}
  {output 1089 {ctq_pop_valid_o}}
  {output 1095 {sb_req_o[2] sb_req_o[3]}}
  {output 1193 {fill_req_o[83] fill_req_o[86] fill_req_o[87] fill_req_o[88] fill_req_o[89]
      fill_req_o[90] fill_req_o[91] fill_req_o[92] fill_req_o[93] fill_req_o[94] fill_req_o[95]
      fill_req_o[96] fill_req_o[97] fill_req_o[98] fill_req_o[99] fill_req_o[100]
      fill_req_o[101] fill_req_o[102] fill_req_o[103] fill_req_o[104] fill_req_o[105]
      fill_req_o[106] fill_req_o[107]}}
  {output 1206 {fill_req_o[85]}}
  {output 1218 {err_o[54]}}
  {output 1219 {fill_req_o[84] fw_err_o[56]}}
  {output 1220 {err_upd_o[54]}}
  {output 1223 {inj_tag_done_o}}
  {output 1225 {inj_data_done_o}}
  {output 1233 {err_o[52]}}
  {output 1234 {rb_req_o[0] rb_req_o[1] rb_req_o[2] rb_req_o[3] rb_req_o[4] rb_req_o[5]
      rb_req_o[6] rb_req_o[7] rb_req_o[8] rb_req_o[9] rb_req_o[10] rb_req_o[11] rb_req_o[12]
      rb_req_o[13] rb_req_o[14] rb_req_o[15] rb_req_o[16] rb_req_o[17] rb_req_o[18]
      rb_req_o[19] rb_req_o[20] rb_req_o[21] rb_req_o[22] rb_req_o[23] rb_req_o[24]
      rb_req_o[25] rb_req_o[26] rb_req_o[27] rb_req_o[28] rb_req_o[29] rb_req_o[30]
      rb_req_o[31] rb_req_o[32] rb_req_o[33] rb_req_o[34] rb_req_o[35] rb_req_o[36]
      rb_req_o[37] rb_req_o[38] rb_req_o[39] rb_req_o[40] rb_req_o[41] rb_req_o[42]
      rb_req_o[43] rb_req_o[44] rb_req_o[45] rb_req_o[46] rb_req_o[47] rb_req_o[48]
      rb_req_o[69] rb_req_o[70] rb_req_o[71]}}
  {output 1235 {err_o[53] tcm_req_o[0] tcm_req_o[1] tcm_req_o[2] tcm_req_o[3]}}
  {output 1238 {bus_err_irq_o[0] bus_err_irq_o[1] err_upd_o[53] fw_err_o[52]}}
  {output 1239 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[16]
      err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25]
      err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34]
      err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43]
      err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51]}}
  {output 1240 {err_upd_o[0] err_upd_o[1] err_upd_o[2] err_upd_o[3] err_upd_o[4] err_upd_o[5]
      err_upd_o[6] err_upd_o[16] err_upd_o[17] err_upd_o[18] err_upd_o[19] err_upd_o[20]
      err_upd_o[21] err_upd_o[22] err_upd_o[23] err_upd_o[24] err_upd_o[25] err_upd_o[26]
      err_upd_o[27] err_upd_o[28] err_upd_o[29] err_upd_o[30] err_upd_o[31] err_upd_o[32]
      err_upd_o[33] err_upd_o[34] err_upd_o[35] err_upd_o[36] err_upd_o[37] err_upd_o[38]
      err_upd_o[39] err_upd_o[40] err_upd_o[41] err_upd_o[42] err_upd_o[43] err_upd_o[44]
      err_upd_o[45] err_upd_o[46] err_upd_o[47] err_upd_o[48] err_upd_o[49] err_upd_o[50]
      fw_err_o[16] fw_err_o[17] fw_err_o[18] fw_err_o[19] fw_err_o[20] fw_err_o[21]
      fw_err_o[22] fw_err_o[23] fw_err_o[24] fw_err_o[25] fw_err_o[26] fw_err_o[27]
      fw_err_o[28] fw_err_o[29] fw_err_o[30] fw_err_o[31] fw_err_o[32] fw_err_o[33]
      fw_err_o[34] fw_err_o[35] fw_err_o[36] fw_err_o[37] fw_err_o[38] fw_err_o[39]
      fw_err_o[40] fw_err_o[41] fw_err_o[42] fw_err_o[43] fw_err_o[44] fw_err_o[45]
      fw_err_o[46] fw_err_o[47] fw_err_o[48] fw_err_o[49] fw_err_o[50]}}
  {output 1256 {unc_req_o[76] unc_req_o[77]}}
  {output 1261 {lsu_rsp_o[37]}}
  {output 1262 {lsu_cpl_o[32] lsu_cpl_o[33] lsu_cpl_o[34] lsu_cpl_o[35] lsu_cpl_o[36]}}
  {output 1264 {lsu_cpl_o[0] lsu_cpl_o[1] lsu_cpl_o[2] lsu_cpl_o[3] lsu_cpl_o[4] lsu_cpl_o[5]
      lsu_cpl_o[6] lsu_cpl_o[7] lsu_cpl_o[8] lsu_cpl_o[9] lsu_cpl_o[10] lsu_cpl_o[11]
      lsu_cpl_o[12] lsu_cpl_o[13] lsu_cpl_o[14] lsu_cpl_o[15] lsu_cpl_o[16] lsu_cpl_o[17]
      lsu_cpl_o[18] lsu_cpl_o[19] lsu_cpl_o[20] lsu_cpl_o[21] lsu_cpl_o[22] lsu_cpl_o[23]
      lsu_cpl_o[24] lsu_cpl_o[25] lsu_cpl_o[26] lsu_cpl_o[27] lsu_cpl_o[28] lsu_cpl_o[29]
      lsu_cpl_o[30] lsu_cpl_o[31]}}
  {output 1268 {rb_req_o[49]}}
  {output 1270 {rb_req_o[50]}}
  {output 1276 {rb_req_o[51]}}
  {output 1280 {lsu_cpl_o[37]}}
  {output 1295 {err_upd_o[58] fw_err_o[58]}}
  {output 1297 {lsu_rsp_o[38]}}
  {output 1299 {lsu_cpl_o[40]}}
  {output 1301 {lsu_cpl_o[39]}}
  {output 1305 {rb_req_o[53]}}
  {output 1307 {rb_req_o[54]}}
  {output 1308 {rb_req_o[52]}}
  {output 1311 {unc_req_o[80] unc_req_o[81] unc_req_o[82] unc_req_o[83] unc_req_o[84]
      unc_req_o[85] unc_req_o[86] unc_req_o[87] unc_req_o[88] unc_req_o[89] unc_req_o[90]
      unc_req_o[91] unc_req_o[92] unc_req_o[93] unc_req_o[94] unc_req_o[95] unc_req_o[96]
      unc_req_o[97] unc_req_o[98] unc_req_o[99] unc_req_o[100] unc_req_o[101] unc_req_o[102]
      unc_req_o[103] unc_req_o[104] unc_req_o[105] unc_req_o[106] unc_req_o[107]}}
  {output 1314 {err_o[58]}}
  {output 1329 {rb_req_valid_o}}
  {output 1334 {rb_req_o[63]}}
  {output 1336 {rb_req_o[62]}}
  {output 1363 {rb_req_o[67]}}
  {output 1365 {rb_req_o[68]}}
  {output 1366 {rb_req_o[65] rb_req_o[66]}}
  {output 1368 {rb_req_o[64]}}
  {output 1370 {rb_req_o[61]}}
  {output 1372 {rb_req_o[59]}}
  {output 1379 {rb_req_o[58]}}
  {output 1399 {rb_req_o[60]}}
  {output 1401 {rb_req_o[57]}}
  {output 1402 {rb_req_o[55]}}
  {output 1403 {rb_req_o[56]}}
  {output 1465 {tcm_req_o[33]}}
  {output 1467 {tcm_req_o[19] tcm_req_o[30]}}
  {output 1468 {tcm_req_o[5] tcm_req_o[8] tcm_req_o[22] tcm_req_o[24] tcm_req_o[28]
      tcm_req_o[31]}}
  {output 1469 {tcm_req_o[11] tcm_req_o[17] tcm_req_o[18] tcm_req_o[21]}}
  {output 1470 {tcm_req_o[27]}}
  {output 1471 {tcm_req_o[32]}}
  {output 1472 {tcm_req_o[23] tcm_req_o[26]}}
  {output 1473 {tcm_req_o[20]}}
  {output 1474 {tcm_req_o[25]}}
  {output 1475 {tcm_req_o[29]}}
  {output 1476 {tcm_req_o[34] tcm_req_o[35]}}
  {output 1478 {tcm_req_o[15]}}
  {output 1479 {tcm_req_o[4] tcm_req_o[6] tcm_req_o[12] tcm_req_o[14]}}
  {output 1480 {tcm_req_o[7] tcm_req_o[10] tcm_req_o[16] tcm_req_o[65]}}
  {output 1481 {tcm_req_o[13] tcm_req_o[62]}}
  {output 1482 {tcm_req_o[51] tcm_req_o[56]}}
  {output 1483 {fp_req_valid_o tcm_req_o[37] tcm_req_o[40] tcm_req_o[43] tcm_req_o[49]
      tcm_req_o[50] tcm_req_o[53] tcm_req_o[54] tcm_req_o[60] tcm_req_o[63]}}
  {output 1484 {tcm_req_o[9] tcm_req_o[58] tcm_req_o[64]}}
  {output 1485 {tcm_req_o[59]}}
  {output 1487 {tcm_req_o[55]}}
  {output 1488 {tcm_req_o[52]}}
  {output 1489 {tcm_req_o[57] tcm_req_o[61]}}
  {output 1490 {tcm_req_o[66]}}
  {output 1492 {tcm_req_o[67]}}
  {output 1493 {tcm_req_o[44] tcm_req_o[47]}}
  {output 1494 {tcm_req_o[36] tcm_req_o[38] tcm_req_o[42] tcm_req_o[46]}}
  {output 1495 {tcm_req_o[39] tcm_req_o[45] tcm_req_o[48]}}
  {output 1499 {tcm_req_o[41]}}
  {output 1510 {fp_req_o[41]}}
  {output 1511 {fp_req_o[39] fp_req_o[42]}}
  {output 1525 {fp_req_o[36]}}
  {output 1526 {fp_req_o[40]}}
  {output 1549 {fp_req_o[45]}}
  {output 1552 {fp_req_o[46]}}
  {output 1554 {fp_req_o[43]}}
  {output 1555 {fp_req_o[44] fp_req_o[47]}}
  {output 1568 {lsu_req_ready_o}}
  {output 1571 {sb_req_o[111]}}
  {output 1573 {sb_req_o[110]}}
  {output 1580 {sb_req_o[109]}}
  {output 1591 {ctq_pop_hart_o[1]}}
  {output 1598 {ctq_pop_hart_o[0]}}
  {output 1609 {ctq_pop_hart_o[2]}}
  {output 1613 {sb_req_o[108]}}
  {output 1661 {sb_req_o[116] sb_req_o[118]}}
  {output 1662 {sb_req_o[117]}}
  {output 1665 {sb_req_o[114]}}
  {output 1666 {sb_req_o[115]}}
  {output 1673 {sb_req_valid_o}}
  {output 1692 {sb_req_o[112] sb_req_o[113]}}
  {output 1750 {fill_req_o[110]}}
  {output 1756 {ic_invalidate_o}}
  {output 1758 {fill_req_o[109]}}
  {output 1774 {fill_req_o[111]}}
  {output 1776 {fill_req_o[108]}}
  {output 1787 {tcm_req_o[69] tcm_req_o[70]}}
  {output 1788 {tcm_req_o[68]}}
  {output 1789 {tcm_req_o[71]}}
  {output 1796 {tcm_req_o[116]}}
  {output 1804 {tcm_req_o[74] tcm_req_o[115]}}
  {output 1805 {tcm_req_o[73] tcm_req_o[117]}}
  {output 1806 {tcm_req_o[72]}}
  {output 1808 {tcm_req_o[75]}}
  {output 1830 {fp_req_o[71]}}
  {output 1832 {tcm_req_o[90]}}
  {output 1833 {fp_req_o[70]}}
  {output 1834 {fp_req_o[69]}}
  {output 1839 {tcm_req_o[91]}}
  {output 1841 {tcm_req_o[88]}}
  {output 1842 {tcm_req_o[87]}}
  {output 1844 {fill_req_o[116] tcm_req_o[86]}}
  {output 1845 {fill_req_o[114] fill_req_o[117]}}
  {output 1846 {fill_req_o[112]}}
  {output 1848 {fill_req_valid_o}}
  {output 1850 {tcm_req_o[92]}}
  {output 1857 {tcm_req_o[89]}}
  {output 1858 {tcm_req_o[85]}}
  {output 1863 {tcm_req_o[93]}}
  {output 1864 {unc_req_valid_o}}
  {output 1874 {fill_req_o[115]}}
  {output 1877 {fill_req_o[118]}}
  {output 1886 {unc_req_o[110]}}
  {output 1893 {unc_req_o[111]}}
  {output 1903 {lsu_cpl_valid_o}}
  {output 1907 {lsu_rsp_next_o}}
  {output 1909 {tcm_req_valid_o unc_req_o[109]}}
  {output 1930 {unc_req_o[108]}}
  {output 1935 {tcm_req_o[94]}}
  {output 1949 {tcm_req_o[83] tcm_req_o[84]}}
  {output 1953 {tcm_req_o[103]}}
  {output 1954 {tcm_req_o[79]}}
  {output 1960 {lsu_rsp_valid_o}}
  {output 1963 {tcm_req_o[76]}}
  {output 1964 {tcm_req_o[78]}}
  {output 1965 {tcm_req_o[77]}}
  {output 1969 {lsu_cpl_o[38] tcm_req_o[82]}}
  {output 1973 {tcm_req_o[112]}}
  {output 1975 {tcm_req_o[109]}}
  {output 1976 {tcm_req_o[107] tcm_req_o[110]}}
  {output 1983 {unc_req_o[114] unc_req_o[118]}}
  {output 1986 {tcm_req_o[80]}}
  {output 1987 {tcm_req_o[81] tcm_req_o[108]}}
  {output 1988 {tcm_req_o[105] tcm_req_o[106]}}
  {output 1992 {tcm_req_o[100]}}
  {output 1993 {tcm_req_o[96] tcm_req_o[97] tcm_req_o[101]}}
  {output 1994 {tcm_req_o[95] tcm_req_o[98] tcm_req_o[114] unc_req_o[115]}}
  {output 1995 {tcm_req_o[99] tcm_req_o[102] tcm_req_o[104] tcm_req_o[111] tcm_req_o[113]
      unc_req_o[116]}}
  {output 1996 {unc_req_o[117]}}
}
dict set idscp_budgets idscp_tcm_top {
  {input 0 {bist_req_i[0] bist_req_i[1] bist_req_i[2] bist_req_i[3] bist_req_i[4] bist_req_i[5]
      bist_req_i[6] bist_req_i[7] bist_req_i[8] bist_req_i[9] bist_req_i[10] bist_req_i[11]
      bist_req_i[12] bist_req_i[13] bist_req_i[14] bist_req_i[15] bist_req_i[16] bist_req_i[17]
      bist_req_i[18] bist_req_i[19] bist_req_i[20] bist_req_i[21] bist_req_i[22] bist_req_i[23]
      bist_req_i[24] bist_req_i[25] bist_req_i[26] bist_req_i[27] bist_req_i[28] bist_req_i[29]
      bist_req_i[30] bist_req_i[31] bist_req_i[32] bist_req_i[33] bist_req_i[34] bist_req_i[35]
      bist_req_i[36] bist_req_i[37] bist_req_i[38] bist_req_i[39] bist_req_i[40] bist_req_i[41]
      bist_req_i[42] bist_req_i[43] bist_req_i[44] bist_req_i[45] bist_req_i[46] bist_req_i[47]
      bist_req_i[48] bist_req_i[49] bist_req_i[50] bist_req_i[51] bist_req_i[52] bist_req_i[53]
      bist_req_i[54] bist_req_i[55] bist_req_i[56] bist_req_i[57] bist_req_i[58] bist_req_i[59]
      bist_req_i[60] bist_req_i[61] bist_req_i[62] bist_req_i[63] bist_req_i[64] bist_req_i[65]
      bist_req_i[66] bist_req_i[67] bist_req_i[68] bist_req_i[69] bist_req_i[70] bist_req_i[71]
      bist_req_i[72] bist_req_i[73] bist_req_i[74] bist_req_i[75] bist_req_i[76] bist_req_i[77]
      bist_req_i[78] bist_req_i[79] bist_req_i[80] bist_req_i[81] bist_req_i[82] bist_req_i[83]
      bist_req_i[84] bist_req_i[85] bist_req_i[86] bist_req_i[87] bist_req_i[88] bist_req_i[89]
      bist_req_i[90] bist_req_i[91] bist_req_i[92] bist_req_i[93] bist_req_i[94] bist_req_i[95]
      bist_req_i[96] bist_req_i[97] bist_req_i[98] bist_req_i[99] bist_req_i[100]
      bist_req_i[101] bist_req_i[102] bist_req_i[103] bist_req_i[104] bist_req_i[105]
      bist_req_i[106] bist_req_i[107] bist_req_i[108] bist_req_i[109] bist_req_i[110]
      bist_req_i[111] bist_req_i[112] bist_req_i[113] bist_req_i[114] bist_req_i[115]
      bist_req_i[116] bist_req_i[117] bist_req_i[118] bist_req_i[119] bist_req_i[120]
      bist_req_i[121] bist_req_i[122] bist_req_i[123] bist_req_i[124] bist_req_i[125]
      bist_req_i[126] bist_req_i[127] bist_req_i[128] bist_req_i[129] bist_req_i[130]
      bist_req_i[131] bist_req_i[132] bist_req_i[133] bist_req_i[134] bist_req_i[135]
      bist_req_i[136] bist_req_i[137] bist_req_i[138] bist_req_i[139] bist_req_i[140]
      bist_req_i[141] bist_req_i[142] bist_req_i[143] bist_req_i[144] bist_req_i[145]
      bist_req_i[146] bist_req_i[147] bist_req_i[148] bist_req_i[149] bist_req_i[150]
      bist_req_i[151] bist_req_i[152] bist_req_i[153] bist_req_i[154] bist_req_i[155]
      bist_req_i[156] bist_req_i[157] bist_req_i[158] bist_req_i[159] bist_req_i[160]
      bist_req_i[161] bist_req_i[162] bist_req_i[163] bist_req_i[164] bist_req_i[165]
      bist_req_i[166] bist_req_i[167] bist_req_i[168] bist_req_i[169] bist_req_i[170]
      bist_req_i[171] bist_req_i[172] bist_req_i[173] bist_req_i[174] bist_req_i[175]
      bist_req_i[176] bist_req_i[177] bist_req_i[178] bist_req_i[179] bist_req_i[180]
      bist_req_i[181] bist_req_i[182] bist_req_i[183] bist_req_i[184] bist_req_i[185]
      bist_req_i[186] bist_req_i[187] bist_req_i[188] bist_req_i[189] bist_req_i[190]
      bist_req_i[191] bist_req_i[192] bist_req_i[193] bist_req_i[194] bist_req_i[195]
      bist_req_i[196] bist_req_i[197] bist_req_i[198] bist_req_i[199] bist_req_i[200]
      bist_req_i[201] bist_req_i[202] bist_req_i[203] bist_req_i[204] bist_req_i[205]
      bist_req_i[206] bist_req_i[207] bist_req_i[208] bist_req_i[209] bist_req_i[210]
      bist_req_i[211] bist_req_i[212] bist_req_i[213] bist_req_i[214] bist_req_i[215]
      bist_req_i[216] bist_req_i[217] bist_req_i[218] bist_req_i[219] bist_req_i[220]
      bist_req_i[221] bist_req_i[222] bist_req_i[223] bist_req_i[224] bist_req_i[225]
      bist_req_i[226] bist_req_i[227] bist_req_i[228] bist_req_i[229] bist_req_i[230]
      bist_req_i[231] bist_req_i[232] bist_req_i[233] bist_req_i[234] bist_req_i[235]
      bist_req_i[236] bist_req_i[237] bist_req_i[238] bist_req_i[239] bist_req_i[240]
      bist_req_i[241] bist_req_i[242] bist_req_i[243] bist_req_i[244] bist_req_i[245]
      bist_req_i[246] bist_req_i[247] bist_req_i[248] bist_req_i[249] bist_req_i[250]
      bist_req_i[251] bist_req_i[252] bist_req_i[253] bist_req_i[254] bist_req_i[255]
      bist_req_i[256] bist_req_i[257] bist_req_i[258] bist_req_i[259] bist_req_i[260]
      bist_req_i[261] bist_req_i[262] bist_req_i[263] bist_req_i[264] bist_req_i[265]
      bist_req_i[266] bist_req_i[267] bist_req_i[268] bist_req_i[269] bist_req_i[270]
      bist_req_i[271] bist_req_i[272] bist_req_i[273] bist_req_i[274] bist_req_i[275]
      bist_req_i[276] bist_req_i[277] bist_req_i[278] bist_req_i[279] bist_req_i[280]
      bist_req_i[281] bist_req_i[282] bist_req_i[283] bist_req_i[284] bist_req_i[285]
      bist_req_i[286] bist_req_i[287] bist_req_i[288] bist_req_i[289] bist_req_i[290]
      bist_req_i[291] bist_req_i[292] bist_req_i[293] bist_req_i[294] bist_req_i[295]
      bist_req_i[296] bist_req_i[297] bist_req_i[298] bist_req_i[299] bist_req_i[300]
      bist_req_i[301] bist_req_i[302] bist_req_i[303] bist_req_i[304] bist_req_i[305]
      bist_req_i[306] bist_req_i[307] bist_req_i[308] bist_req_i[309] bist_req_i[310]
      bist_req_i[311] bist_req_i[312] bist_req_i[313] bist_req_i[314] bist_req_i[315]
      bist_req_i[316] bist_req_i[317] bist_req_i[318] bist_req_i[319] bist_req_i[320]
      bist_req_i[321] bist_req_i[322] bist_req_i[323] bist_req_i[324] bist_req_i[325]
      bist_req_i[326] bist_req_i[327] bist_req_i[328] bist_req_i[329] bist_req_i[330]
      bist_req_i[331] bist_req_i[332] bist_req_i[333] bist_req_i[334] bist_req_i[335]
      bist_req_i[336] bist_req_i[337] bist_req_i[338] bist_req_i[339] bist_req_i[340]
      bist_req_i[341] bist_req_i[342] bist_req_i[343] bist_req_i[344] bist_req_i[345]
      bist_req_i[346] bist_req_i[347] bist_req_i[348] bist_req_i[349] bist_req_i[350]
      bist_req_i[351] bist_req_i[352] bist_req_i[353] bist_req_i[354] bist_req_i[355]
      bist_req_i[356] bist_req_i[357] bist_req_i[358] bist_req_i[359] ccd_req_i[0] ccd_req_i[1]
      ccd_req_i[2] ccd_req_i[3] ccd_req_i[76] ccd_req_i[77] ccd_req_i[78] ccd_req_i[79]
      ccd_req_i[81] ccd_req_i[82] ccd_req_i[83] ccd_req_i[84] ccd_req_i[115] ccd_req_i[116]
      ccd_req_i[117] ccd_req_i[118] ccd_req_i[119] cci_req_i[0] cci_req_i[1] cci_req_i[2]
      cci_req_i[3] cci_req_i[4] cci_req_i[5] cci_req_i[6] cci_req_i[7] cci_req_i[8]
      cci_req_i[9] cci_req_i[10] cci_req_i[11] cci_req_i[12] cci_req_i[13] cci_req_i[14]
      cci_req_i[15] cci_req_i[16] cci_req_i[17] cci_req_i[18] cci_req_i[19] cci_req_i[20]
      cci_req_i[21] cci_req_i[22] cci_req_i[23] cci_req_i[24] cci_req_i[25] cci_req_i[26]
      cci_req_i[27] cci_req_i[28] cci_req_i[29] cci_req_i[30] cci_req_i[31] cci_req_i[32]
      cci_req_i[33] cci_req_i[34] cci_req_i[35] cci_req_i[36] cci_req_i[37] cci_req_i[38]
      cci_req_i[39] cci_req_i[40] cci_req_i[41] cci_req_i[42] cci_req_i[43] cci_req_i[44]
      cci_req_i[45] cci_req_i[46] cci_req_i[47] cci_req_i[48] cci_req_i[49] cci_req_i[50]
      cci_req_i[51] cci_req_i[52] cci_req_i[53] cci_req_i[54] cci_req_i[55] cci_req_i[56]
      cci_req_i[57] cci_req_i[58] cci_req_i[59] cci_req_i[60] cci_req_i[61] cci_req_i[62]
      cci_req_i[63] cci_req_i[64] cci_req_i[65] cci_req_i[66] cci_req_i[67] cci_req_i[68]
      cci_req_i[69] cci_req_i[70] cci_req_i[71] cci_req_i[72] cci_req_i[73] cci_req_i[74]
      cci_req_i[75] cci_req_i[76] cci_req_i[77] cci_req_i[78] cci_req_i[79] cci_req_i[80]
      cci_req_i[81] cci_req_i[82] cci_req_i[83] cci_req_i[84] cci_req_i[85] cci_req_i[115]
      cci_req_i[116] cci_req_i[117] cci_req_i[118] cci_req_i[119] cmpd_req_i[118]
      cmpd_req_i[119] cmpi_req_i[3] cmpi_req_i[4] cmpi_req_i[5] cmpi_req_i[6] cmpi_req_i[7]
      cmpi_req_i[8] cmpi_req_i[9] cmpi_req_i[10] cmpi_req_i[11] cmpi_req_i[12] cmpi_req_i[13]
      cmpi_req_i[14] cmpi_req_i[15] cmpi_req_i[16] cmpi_req_i[17] cmpi_req_i[18] cmpi_req_i[19]
      cmpi_req_i[20] cmpi_req_i[21] cmpi_req_i[22] cmpi_req_i[23] cmpi_req_i[24] cmpi_req_i[25]
      cmpi_req_i[26] cmpi_req_i[27] cmpi_req_i[28] cmpi_req_i[29] cmpi_req_i[30] cmpi_req_i[31]
      cmpi_req_i[32] cmpi_req_i[33] cmpi_req_i[34] cmpi_req_i[35] cmpi_req_i[36] cmpi_req_i[37]
      cmpi_req_i[38] cmpi_req_i[39] cmpi_req_i[40] cmpi_req_i[41] cmpi_req_i[42] cmpi_req_i[43]
      cmpi_req_i[44] cmpi_req_i[45] cmpi_req_i[46] cmpi_req_i[47] cmpi_req_i[48] cmpi_req_i[49]
      cmpi_req_i[50] cmpi_req_i[51] cmpi_req_i[52] cmpi_req_i[53] cmpi_req_i[54] cmpi_req_i[55]
      cmpi_req_i[56] cmpi_req_i[57] cmpi_req_i[58] cmpi_req_i[59] cmpi_req_i[60] cmpi_req_i[61]
      cmpi_req_i[62] cmpi_req_i[63] cmpi_req_i[64] cmpi_req_i[65] cmpi_req_i[66] cmpi_req_i[67]
      cmpi_req_i[68] cmpi_req_i[69] cmpi_req_i[70] cmpi_req_i[71] cmpi_req_i[72] cmpi_req_i[73]
      cmpi_req_i[74] cmpi_req_i[75] cmpi_req_i[76] cmpi_req_i[77] cmpi_req_i[78] cmpi_req_i[79]
      cmpi_req_i[80] cmpi_req_i[81] cmpi_req_i[82] cmpi_req_i[83] cmpi_req_i[84] cmpi_req_i[85]
      cmpi_req_i[118] cmpi_req_i[119] ext_req_i[83] ext_req_i[84] ext_req_i[118] ext_req_i[119]
      rb_req_i[13] rb_req_i[14] rb_req_i[15] rb_req_i[49] rb_req_i[50] rb_req_i[51]
      rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56] rb_req_i[57]
      rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62] rb_req_i[63]
      rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68] rb_req_i[69]
      rb_req_i[70] rb_req_i[71]}}
  {input 505 {cmpd_req_i[99] cmpd_req_i[102] cmpd_req_i[104] cmpd_req_i[111] cmpd_req_i[113]}}
  {input 506 {cmpd_req_i[95] cmpd_req_i[98] cmpd_req_i[114]}}
  {input 507 {cmpd_req_i[96] cmpd_req_i[97] cmpd_req_i[101]}}
  {input 508 {cmpd_req_i[100]}}
  {input 512 {cmpd_req_i[105] cmpd_req_i[106]}}
  {input 513 {cmpd_req_i[81] cmpd_req_i[108]}}
  {input 514 {cmpd_req_i[80]}}
  {input 524 {cmpd_req_i[107] cmpd_req_i[110]}}
  {input 525 {cmpd_req_i[109]}}
  {input 527 {cmpd_req_i[112]}}
  {input 531 {cmpd_req_i[82]}}
  {input 535 {cmpd_req_i[77]}}
  {input 536 {cmpd_req_i[78]}}
  {input 537 {cmpd_req_i[76]}}
  {input 546 {cmpd_req_i[79]}}
  {input 547 {cmpd_req_i[103]}}
  {input 551 {cmpd_req_i[83] cmpd_req_i[84]}}
  {input 565 {cmpd_req_i[94]}}
  {input 591 {cmpd_req_valid_i}}
  {input 619 {cci_req_i[114]}}
  {input 623 {cci_req_i[97]}}
  {input 637 {cmpd_req_i[93]}}
  {input 642 {cmpd_req_i[85]}}
  {input 643 {cmpd_req_i[89]}}
  {input 650 {cmpd_req_i[92]}}
  {input 656 {cmpd_req_i[86]}}
  {input 658 {cmpd_req_i[87]}}
  {input 659 {cci_req_i[109] cmpd_req_i[88]}}
  {input 661 {cmpd_req_i[91]}}
  {input 668 {ccd_req_i[114] cmpd_req_i[90]}}
  {input 686 {cci_req_i[106] cci_req_i[110]}}
  {input 692 {cmpd_req_i[75]}}
  {input 693 {cci_req_i[113]}}
  {input 694 {cmpd_req_i[72]}}
  {input 695 {cmpd_req_i[73] cmpd_req_i[117]}}
  {input 696 {cmpd_req_i[74] cmpd_req_i[115]}}
  {input 702 {ccd_req_i[111]}}
  {input 703 {ccd_req_i[96] ccd_req_i[99] ccd_req_i[102] ccd_req_i[104]}}
  {input 704 {ccd_req_i[113] cmpd_req_i[116]}}
  {input 705 {ccd_req_i[101]}}
  {input 706 {cci_req_i[102]}}
  {input 711 {cmpd_req_i[71]}}
  {input 712 {cmpd_req_i[68]}}
  {input 713 {cmpd_req_i[69] cmpd_req_i[70]}}
  {input 717 {ccd_req_i[95] ccd_req_i[108]}}
  {input 718 {ccd_req_i[98] ccd_req_i[105] ccd_req_i[106] ccd_req_i[107] ccd_req_i[110]
      ccd_req_i[112]}}
  {input 719 {ccd_req_i[97] ccd_req_i[109]}}
  {input 720 {ccd_req_i[100]}}
  {input 730 {ccd_req_i[103]}}
  {input 732 {cci_req_i[112]}}
  {input 734 {cci_req_i[95]}}
  {input 735 {cci_req_i[98]}}
  {input 736 {ccd_req_valid_i cci_req_i[104]}}
  {input 745 {cci_req_i[107]}}
  {input 750 {cci_req_i[103]}}
  {input 752 {cci_req_i[96]}}
  {input 755 {cci_req_i[111]}}
  {input 764 {cci_req_i[101]}}
  {input 770 {cci_req_i[99]}}
  {input 772 {cci_req_i[108]}}
  {input 777 {ccd_req_i[94]}}
  {input 779 {cci_req_i[105]}}
  {input 780 {inj_i[47]}}
  {input 784 {inj_i[31]}}
  {input 787 {inj_i[15]}}
  {input 798 {cci_req_i[100]}}
  {input 812 {cci_req_valid_i}}
  {input 844 {ext_req_valid_i}}
  {input 847 {ext_req_i[96] ext_req_i[99]}}
  {input 848 {ext_req_i[102] ext_req_i[104] ext_req_i[111]}}
  {input 849 {ext_req_i[114]}}
  {input 850 {ext_req_i[101]}}
  {input 851 {ext_req_i[113]}}
  {input 870 {ext_req_i[95]}}
  {input 871 {ext_req_i[98] ext_req_i[108]}}
  {input 872 {ext_req_i[107]}}
  {input 873 {ext_req_i[97]}}
  {input 874 {ext_req_i[110]}}
  {input 875 {ext_req_i[100]}}
  {input 876 {ext_req_i[109]}}
  {input 879 {ext_req_i[106]}}
  {input 880 {ext_req_i[105]}}
  {input 881 {ext_req_i[112]}}
  {input 882 {ext_req_i[81]}}
  {input 897 {ext_req_i[103]}}
  {input 902 {ext_req_i[82]}}
  {input 931 {ccd_req_i[85]}}
  {input 952 {ext_req_i[94]}}
  {input 961 {ccd_req_i[88]}}
  {input 969 {ccd_req_i[75] ccd_req_i[80]}}
  {input 970 {ccd_req_i[87]}}
  {input 978 {ccd_req_i[73]}}
  {input 981 {ccd_req_i[86]}}
  {input 991 {ccd_req_i[69] ccd_req_i[71] ccd_req_i[72] ccd_req_i[90] ccd_req_i[91]}}
  {input 992 {ccd_req_i[92]}}
  {input 994 {ccd_req_i[89]}}
  {input 995 {ccd_req_i[70]}}
  {input 998 {ccd_req_i[68]}}
  {input 1000 {ccd_req_i[74]}}
  {input 1001 {cmpd_req_i[41]}}
  {input 1005 {ccd_req_i[93] cmpd_req_i[39] cmpd_req_i[45] cmpd_req_i[48]}}
  {input 1006 {cmpd_req_i[36] cmpd_req_i[38] cmpd_req_i[42] cmpd_req_i[46]}}
  {input 1007 {cmpd_req_i[44] cmpd_req_i[47]}}
  {input 1008 {cmpd_req_i[67]}}
  {input 1010 {cmpd_req_i[66]}}
  {input 1011 {cmpd_req_i[57] cmpd_req_i[61]}}
  {input 1012 {cmpd_req_i[52]}}
  {input 1013 {cmpd_req_i[55]}}
  {input 1015 {cmpd_req_i[59]}}
  {input 1016 {cmpd_req_i[9] cmpd_req_i[58] cmpd_req_i[64]}}
  {input 1017 {cmpd_req_i[37] cmpd_req_i[40] cmpd_req_i[43] cmpd_req_i[49] cmpd_req_i[50]
      cmpd_req_i[53] cmpd_req_i[54] cmpd_req_i[60] cmpd_req_i[63]}}
  {input 1018 {cmpd_req_i[51] cmpd_req_i[56]}}
  {input 1019 {cmpd_req_i[13] cmpd_req_i[62]}}
  {input 1020 {cmpd_req_i[7] cmpd_req_i[10] cmpd_req_i[16] cmpd_req_i[65]}}
  {input 1021 {cmpd_req_i[4] cmpd_req_i[6] cmpd_req_i[12] cmpd_req_i[14]}}
  {input 1022 {cmpd_req_i[15]}}
  {input 1024 {cmpd_req_i[34] cmpd_req_i[35]}}
  {input 1025 {cmpd_req_i[29]}}
  {input 1026 {cmpd_req_i[25]}}
  {input 1027 {cmpd_req_i[20]}}
  {input 1028 {cmpd_req_i[23] cmpd_req_i[26]}}
  {input 1029 {cmpd_req_i[32]}}
  {input 1030 {cmpd_req_i[27]}}
  {input 1031 {cmpd_req_i[11] cmpd_req_i[17] cmpd_req_i[18] cmpd_req_i[21]}}
  {input 1032 {cmpd_req_i[5] cmpd_req_i[8] cmpd_req_i[22] cmpd_req_i[24] cmpd_req_i[28]
      cmpd_req_i[31]}}
  {input 1033 {cmpd_req_i[19] cmpd_req_i[30]}}
  {input 1034 {inj_i[22]}}
  {input 1035 {cmpd_req_i[33]}}
  {input 1038 {inj_i[20]}}
  {input 1039 {inj_i[29]}}
  {input 1043 {inj_i[19]}}
  {input 1045 {inj_i[24]}}
  {input 1048 {inj_i[7] inj_i[21] inj_i[30]}}
  {input 1049 {inj_i[8] inj_i[17] inj_i[34]}}
  {input 1050 {inj_i[27]}}
  {input 1052 {inj_i[18]}}
  {input 1053 {inj_i[0]}}
  {input 1054 {inj_i[32]}}
  {input 1056 {inj_i[38]}}
  {input 1058 {inj_i[28]}}
  {input 1059 {inj_i[39]}}
  {input 1060 {inj_i[40]}}
  {input 1062 {inj_i[1] inj_i[6] inj_i[13] inj_i[36]}}
  {input 1063 {inj_i[4] inj_i[45]}}
  {input 1066 {inj_i[41] inj_i[43]}}
  {input 1067 {inj_i[14] inj_i[25]}}
  {input 1068 {inj_i[16] inj_i[23]}}
  {input 1070 {inj_i[5] inj_i[33] inj_i[35]}}
  {input 1072 {inj_i[42] inj_i[46]}}
  {input 1073 {inj_i[11]}}
  {input 1074 {inj_i[44]}}
  {input 1076 {inj_i[9]}}
  {input 1077 {inj_i[26] inj_i[37]}}
  {input 1078 {inj_i[12]}}
  {input 1080 {inj_i[10]}}
  {input 1081 {inj_i[3]}}
  {input 1083 {inj_i[2]}}
  {input 1084 {rb_req_valid_i}}
  {input 1114 {rb_req_i[48]}}
  {input 1115 {rb_req_i[47]}}
  {input 1116 {rb_req_i[46]}}
  {input 1118 {rb_req_i[45]}}
  {input 1121 {rb_req_i[42]}}
  {input 1123 {rb_req_i[41] rb_req_i[44]}}
  {input 1125 {rb_req_i[43]}}
  {input 1130 {rb_req_i[73]}}
  {input 1136 {rb_req_i[37] rb_req_i[40]}}
  {input 1137 {rb_req_i[36] rb_req_i[38]}}
  {input 1140 {ext_req_i[80] ext_req_i[85]}}
  {input 1144 {rb_req_i[32] rb_req_i[39]}}
  {input 1147 {cmpi_req_i[117]}}
  {input 1153 {rb_req_i[72]}}
  {input 1170 {ext_req_i[92] ext_req_i[93] ext_req_i[117]}}
  {input 1171 {ext_req_i[87] ext_req_i[89]}}
  {input 1174 {ccd_req_i[10]}}
  {input 1175 {ccd_req_i[4]}}
  {input 1176 {ccd_req_i[36] ccd_req_i[42]}}
  {input 1177 {ext_req_i[115]}}
  {input 1178 {ccd_req_i[6]}}
  {input 1179 {ccd_req_i[9] ccd_req_i[38]}}
  {input 1180 {ccd_req_i[11] ccd_req_i[41]}}
  {input 1181 {ccd_req_i[7]}}
  {input 1182 {ccd_req_i[39] ccd_req_i[43] ext_req_i[88]}}
  {input 1183 {ext_req_i[86] ext_req_i[91]}}
  {input 1185 {ext_req_i[116]}}
  {input 1192 {ccd_req_i[8]}}
  {input 1193 {ccd_req_i[5] ccd_req_i[40]}}
  {input 1194 {ccd_req_i[37] ext_req_i[90]}}
  {input 1198 {rb_req_i[33]}}
  {input 1202 {ccd_req_i[20] ccd_req_i[52] ccd_req_i[54]}}
  {input 1203 {ccd_req_i[22] ccd_req_i[51] rb_req_i[3]}}
  {input 1204 {ccd_req_i[19] ccd_req_i[55] ccd_req_i[65] ccd_req_i[66]}}
  {input 1205 {ccd_req_i[18] ccd_req_i[23] ccd_req_i[33] ccd_req_i[34] ccd_req_i[49]
      ccd_req_i[50] ccd_req_i[64]}}
  {input 1206 {ccd_req_i[13] ccd_req_i[17] ccd_req_i[21] ccd_req_i[29] ccd_req_i[32]
      ccd_req_i[45] ccd_req_i[53] ccd_req_i[61]}}
  {input 1207 {ccd_req_i[12] ccd_req_i[15] ccd_req_i[44] ccd_req_i[47]}}
  {input 1208 {ccd_req_i[14] ccd_req_i[27] ccd_req_i[35] ccd_req_i[46]}}
  {input 1209 {rb_req_i[7]}}
  {input 1210 {ccd_req_i[48] ccd_req_i[59]}}
  {input 1211 {ccd_req_i[16] ccd_req_i[67] ext_req_i[72] ext_req_i[75]}}
  {input 1212 {ext_req_i[73] ext_req_i[74]}}
  {input 1213 {ext_req_i[71]}}
  {input 1214 {ext_req_i[68] ext_req_i[69]}}
  {input 1215 {ccd_req_i[25] ccd_req_i[57] ext_req_i[70]}}
  {input 1216 {rb_req_i[5]}}
  {input 1217 {rb_req_i[2]}}
  {input 1219 {ccd_req_i[28] ccd_req_i[60] ccd_req_i[62]}}
  {input 1220 {ccd_req_i[30]}}
  {input 1221 {ccd_req_i[56]}}
  {input 1222 {ccd_req_i[24]}}
  {input 1226 {rb_req_i[8]}}
  {input 1228 {rb_req_i[4]}}
  {input 1229 {rb_req_i[6]}}
  {input 1230 {ccd_req_i[31] ccd_req_i[63]}}
  {input 1232 {cci_req_i[91]}}
  {input 1236 {ccd_req_i[26] ccd_req_i[58]}}
  {input 1257 {cci_req_i[86]}}
  {input 1264 {rb_req_i[9]}}
  {input 1265 {cmpd_req_i[0] cmpd_req_i[1] cmpd_req_i[2] cmpd_req_i[3] rb_req_i[10]}}
  {input 1268 {cmpi_req_i[96]}}
  {input 1273 {rb_req_i[11]}}
  {input 1274 {cmpi_req_i[101]}}
  {input 1282 {cci_req_i[92] cmpi_req_i[95] cmpi_req_i[114]}}
  {input 1284 {cci_req_i[90]}}
  {input 1286 {cci_req_i[89]}}
  {input 1287 {cmpi_req_i[104]}}
  {input 1289 {cmpi_req_i[105] rb_req_i[12]}}
  {input 1290 {cmpi_req_i[106]}}
  {input 1292 {cci_req_i[88]}}
  {input 1293 {cci_req_i[87]}}
  {input 1294 {cmpi_req_i[113]}}
  {input 1296 {cmpi_req_i[98]}}
  {input 1305 {cmpi_req_i[100] cmpi_req_i[110]}}
  {input 1310 {cci_req_i[93]}}
  {input 1313 {cmpi_req_i[112]}}
  {input 1314 {cmpi_req_i[99] cmpi_req_i[108]}}
  {input 1315 {cmpi_req_i[102] cmpi_req_i[107] cmpi_req_i[109]}}
  {input 1316 {cmpi_req_i[111]}}
  {input 1323 {cmpi_req_i[97]}}
  {input 1326 {cmpi_req_i[103]}}
  {input 1329 {cci_req_i[94]}}
  {input 1334 {rb_req_i[34] rb_req_i[35]}}
  {input 1337 {cmpi_req_i[1]}}
  {input 1355 {cmpi_req_valid_i}}
  {input 1360 {cmpi_req_i[2]}}
  {input 1371 {rb_req_i[0]}}
  {input 1383 {resv_clear_i[1]}}
  {input 1384 {rb_req_i[1]}}
  {input 1385 {rb_req_i[16] rb_req_i[17] rb_req_i[18] rb_req_i[19] rb_req_i[20] rb_req_i[21]
      rb_req_i[22] rb_req_i[23] rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27]}}
  {input 1386 {rb_req_i[28] rb_req_i[29] rb_req_i[30] rb_req_i[31]}}
  {input 1389 {resv_clear_i[0]}}
  {input 1438 {ext_req_i[58]}}
  {input 1439 {ext_req_i[54]}}
  {input 1441 {ext_req_i[49]}}
  {input 1443 {ext_req_i[36]}}
  {input 1444 {ext_req_i[52] ext_req_i[60]}}
  {input 1445 {ext_req_i[26] ext_req_i[59]}}
  {input 1446 {ext_req_i[22] ext_req_i[39]}}
  {input 1447 {ext_req_i[20] ext_req_i[47] ext_req_i[51]}}
  {input 1448 {ext_req_i[17] ext_req_i[43] ext_req_i[53]}}
  {input 1449 {ext_req_i[19]}}
  {input 1450 {ext_req_i[44] ext_req_i[48] ext_req_i[62]}}
  {input 1451 {ext_req_i[4] ext_req_i[37] ext_req_i[45]}}
  {input 1452 {ext_req_i[65]}}
  {input 1453 {ext_req_i[7] ext_req_i[46]}}
  {input 1454 {ext_req_i[15]}}
  {input 1455 {ext_req_i[11]}}
  {input 1456 {ext_req_i[21]}}
  {input 1457 {ext_req_i[12] ext_req_i[16]}}
  {input 1458 {ext_req_i[13]}}
  {input 1459 {ext_req_i[5]}}
  {input 1460 {ext_req_i[14] ext_req_i[42] ext_req_i[64]}}
  {input 1462 {ext_req_i[41]}}
  {input 1463 {ext_req_i[40]}}
  {input 1464 {ext_req_i[28] ext_req_i[50]}}
  {input 1465 {ext_req_i[27] ext_req_i[38] ext_req_i[56] ext_req_i[61]}}
  {input 1466 {ext_req_i[30] ext_req_i[57] ext_req_i[66] ext_req_i[67]}}
  {input 1467 {ext_req_i[10] ext_req_i[55]}}
  {input 1468 {ext_req_i[33]}}
  {input 1469 {ext_req_i[9]}}
  {input 1470 {ext_req_i[8] ext_req_i[63]}}
  {input 1471 {ext_req_i[18]}}
  {input 1472 {ext_req_i[6] ext_req_i[24]}}
  {input 1473 {ext_req_i[25]}}
  {input 1474 {ext_req_i[23]}}
  {input 1480 {ext_req_i[32]}}
  {input 1485 {ext_req_i[29]}}
  {input 1486 {ext_req_i[34]}}
  {input 1487 {ext_req_i[35]}}
  {input 1490 {ext_req_i[31]}}
  {input 1640 {cmpi_req_i[89]}}
  {input 1641 {cmpi_req_i[88] cmpi_req_i[90] cmpi_req_i[93]}}
  {input 1644 {cmpi_req_i[91] cmpi_req_i[92]}}
  {input 1645 {cmpi_req_i[87]}}
  {input 1666 {cmpi_req_i[86]}}
  {input 1700 {cmpi_req_i[94]}}
  {input 1724 {ext_req_i[76] ext_req_i[77] ext_req_i[78] ext_req_i[79]}}
  {input 1744 {cmpi_req_i[115]}}
  {input 1753 {cmpi_req_i[116]}}
  {input 1793 {ext_req_i[3]}}
  {input 1794 {ext_req_i[0] ext_req_i[1] ext_req_i[2]}}
  {input 1983 {cmpi_req_i[0]}}
  {output 0 {bist_rsp_o[0] bist_rsp_o[1] bist_rsp_o[2] bist_rsp_o[3] bist_rsp_o[4]
      bist_rsp_o[5] bist_rsp_o[6] bist_rsp_o[7] bist_rsp_o[8] bist_rsp_o[9] bist_rsp_o[10]
      bist_rsp_o[11] bist_rsp_o[12] bist_rsp_o[13] bist_rsp_o[14] bist_rsp_o[15] bist_rsp_o[16]
      bist_rsp_o[17] bist_rsp_o[18] bist_rsp_o[19] bist_rsp_o[20] bist_rsp_o[21] bist_rsp_o[22]
      bist_rsp_o[23] bist_rsp_o[24] bist_rsp_o[25] bist_rsp_o[26] bist_rsp_o[27] bist_rsp_o[28]
      bist_rsp_o[29] bist_rsp_o[30] bist_rsp_o[31] bist_rsp_o[32] ccd_rsp_o[0] ccd_rsp_o[1]
      ccd_rsp_o[2] ccd_rsp_o[3] ccd_rsp_o[4] cci_rsp_o[0] cci_rsp_o[1] cci_rsp_o[2]
      cci_rsp_o[3] cci_rsp_o[4] cci_rsp_valid_o cmpi_rsp_o[0] cmpi_rsp_o[1] cmpi_rsp_o[2]
      cmpi_rsp_o[3] cmpi_rsp_o[4] cmpi_rsp_valid_o err_fw_o[0] err_fw_o[1] err_fw_o[2]
      err_fw_o[3] err_fw_o[4] err_fw_o[5] err_fw_o[6] err_fw_o[7] err_fw_o[8] err_fw_o[9]
      err_fw_o[10] err_fw_o[11] err_fw_o[12] err_fw_o[13] err_fw_o[14] err_fw_o[15]
      err_fw_o[51] err_fw_o[53] err_fw_o[54] err_fw_o[55] err_fw_o[57] ext_rsp_o[0]
      ext_rsp_o[1] ext_rsp_o[2] ext_rsp_o[3] ext_rsp_o[4] fw_window_o[13] fw_window_o[14]
      fw_window_o[15] fw_window_o[16] fw_window_o[17] fw_window_o[18] fw_window_o[19]
      fw_window_o[20] fw_window_o[21] fw_window_o[22] fw_window_o[23] fw_window_o[24]
      fw_window_o[25] fw_window_o[26] fw_window_o[27] fw_window_o[28] fw_window_o[29]
      fw_window_o[30] fw_window_o[31] fw_window_o[44] fw_window_o[45] fw_window_o[46]
      fw_window_o[47] fw_window_o[48] fw_window_o[49] fw_window_o[50] fw_window_o[51]
      fw_window_o[52] fw_window_o[53] fw_window_o[54] fw_window_o[55] fw_window_o[56]
      fw_window_o[57] fw_window_o[58] fw_window_o[59] fw_window_o[60] fw_window_o[61]
      fw_window_o[62] fw_window_o[63] hpm_data_loss_o[0] hpm_data_loss_o[1] hpm_data_loss_o[2]
      hpm_fetch_loss_o[0] hpm_fetch_loss_o[1] hpm_fetch_loss_o[2] rb_req_ready_o}}
  {output 290 {inj_done_o[0]}}
  {output 378 {inj_done_o[2]}}
  {output 382 {inj_done_o[1]}}
  {output 460 {cmpi_req_ready_o}}
  {output 763 {cci_req_ready_o}}
  {output 824 {ext_req_ready_o}}
  {output 855 {ccd_raw_syn_o}}
  {output 877 {cmpd_req_ready_o}}
  {output 1012 {ccd_req_ready_o}}
  {output 1137 {ccd_raw_valid_o}}
  {output 1223 {err_fw_o[56]}}
  {output 1227 {cci_raw_syn_o}}
  {output 1239 {err_fw_o[52]}}
  {output 1240 {cci_rsp_o[7] cci_rsp_o[9] cci_rsp_o[10] cci_rsp_o[11] cci_rsp_o[12]
      cci_rsp_o[13] cci_rsp_o[14] cci_rsp_o[15] cci_rsp_o[16] cci_rsp_o[17] cci_rsp_o[18]
      cci_rsp_o[19] cci_rsp_o[20] cci_rsp_o[21] cci_rsp_o[22] cci_rsp_o[24] cci_rsp_o[26]
      cci_rsp_o[27] cci_rsp_o[28] cci_rsp_o[29] cci_rsp_o[31] cci_rsp_o[39] cci_rsp_o[41]
      cci_rsp_o[42] cci_rsp_o[43] cci_rsp_o[44] cci_rsp_o[46] cci_rsp_o[50] cci_rsp_o[51]
      cci_rsp_o[52] cci_rsp_o[53] cci_rsp_o[54] cci_rsp_o[55] cci_rsp_o[60] cci_rsp_o[61]
      cci_rsp_o[67] err_dtcm0_o[0] err_dtcm0_o[1] err_dtcm0_o[2] err_dtcm0_o[3] err_dtcm0_o[4]
      err_dtcm0_o[5] err_dtcm0_o[6] err_dtcm0_o[7] err_dtcm0_o[8] err_dtcm0_o[9]
      err_dtcm0_o[10] err_dtcm0_o[11] err_dtcm0_o[12] err_dtcm0_o[13] err_dtcm0_o[14]
      err_dtcm0_o[15] err_dtcm0_o[16] err_dtcm0_o[17] err_dtcm0_o[18] err_dtcm0_o[19]
      err_dtcm0_o[20] err_dtcm0_o[21] err_dtcm0_o[22] err_dtcm0_o[23] err_dtcm0_o[24]
      err_dtcm0_o[25] err_dtcm0_o[26] err_dtcm0_o[27] err_dtcm0_o[28] err_dtcm0_o[29]
      err_dtcm0_o[30] err_dtcm0_o[31] err_dtcm0_o[32] err_dtcm0_o[33] err_dtcm0_o[34]
      err_dtcm0_o[35] err_dtcm0_o[36] err_dtcm0_o[37] err_dtcm0_o[38] err_dtcm0_o[39]
      err_dtcm0_o[40] err_dtcm0_o[41] err_dtcm0_o[42] err_dtcm0_o[43] err_dtcm0_o[44]
      err_dtcm0_o[45] err_dtcm0_o[46] err_dtcm0_o[47] err_dtcm0_o[48] err_dtcm0_o[49]
      err_dtcm0_o[50] err_dtcm0_o[51] err_dtcm0_o[52] err_dtcm0_o[53] err_dtcm0_o[54]
      err_dtcm0_o[55] err_dtcm0_o[56] err_dtcm0_o[57] err_dtcm1_o[0] err_dtcm1_o[1]
      err_dtcm1_o[2] err_dtcm1_o[3] err_dtcm1_o[4] err_dtcm1_o[5] err_dtcm1_o[6] err_dtcm1_o[7]
      err_dtcm1_o[8] err_dtcm1_o[9] err_dtcm1_o[10] err_dtcm1_o[11] err_dtcm1_o[12]
      err_dtcm1_o[13] err_dtcm1_o[14] err_dtcm1_o[15] err_dtcm1_o[16] err_dtcm1_o[17]
      err_dtcm1_o[18] err_dtcm1_o[19] err_dtcm1_o[20] err_dtcm1_o[21] err_dtcm1_o[22]
      err_dtcm1_o[23] err_dtcm1_o[24] err_dtcm1_o[25] err_dtcm1_o[26] err_dtcm1_o[27]
      err_dtcm1_o[28] err_dtcm1_o[29] err_dtcm1_o[30] err_dtcm1_o[31] err_dtcm1_o[32]
      err_dtcm1_o[33] err_dtcm1_o[34] err_dtcm1_o[35] err_dtcm1_o[36] err_dtcm1_o[37]
      err_dtcm1_o[38] err_dtcm1_o[39] err_dtcm1_o[40] err_dtcm1_o[41] err_dtcm1_o[42]
      err_dtcm1_o[43] err_dtcm1_o[44] err_dtcm1_o[45] err_dtcm1_o[46] err_dtcm1_o[47]
      err_dtcm1_o[48] err_dtcm1_o[49] err_dtcm1_o[50] err_dtcm1_o[51] err_dtcm1_o[52]
      err_dtcm1_o[53] err_dtcm1_o[54] err_dtcm1_o[55] err_dtcm1_o[56] err_dtcm1_o[57]
      err_fw_o[16] err_fw_o[17] err_fw_o[18] err_fw_o[19] err_fw_o[20] err_fw_o[21]
      err_fw_o[22] err_fw_o[23] err_fw_o[24] err_fw_o[25] err_fw_o[26] err_fw_o[27]
      err_fw_o[28] err_fw_o[29] err_fw_o[30] err_fw_o[31] err_fw_o[32] err_fw_o[33]
      err_fw_o[34] err_fw_o[35] err_fw_o[36] err_fw_o[37] err_fw_o[38] err_fw_o[39]
      err_fw_o[40] err_fw_o[41] err_fw_o[42] err_fw_o[43] err_fw_o[44] err_fw_o[45]
      err_fw_o[46] err_fw_o[47] err_fw_o[48] err_fw_o[49] err_fw_o[50] err_itcm_o[0]
      err_itcm_o[1] err_itcm_o[2] err_itcm_o[3] err_itcm_o[4] err_itcm_o[5] err_itcm_o[6]
      err_itcm_o[7] err_itcm_o[8] err_itcm_o[9] err_itcm_o[10] err_itcm_o[11] err_itcm_o[12]
      err_itcm_o[13] err_itcm_o[14] err_itcm_o[15] err_itcm_o[16] err_itcm_o[17] err_itcm_o[18]
      err_itcm_o[19] err_itcm_o[20] err_itcm_o[21] err_itcm_o[22] err_itcm_o[23] err_itcm_o[24]
      err_itcm_o[25] err_itcm_o[26] err_itcm_o[27] err_itcm_o[28] err_itcm_o[29] err_itcm_o[30]
      err_itcm_o[31] err_itcm_o[32] err_itcm_o[33] err_itcm_o[34] err_itcm_o[35] err_itcm_o[36]
      err_itcm_o[37] err_itcm_o[38] err_itcm_o[39] err_itcm_o[40] err_itcm_o[41] err_itcm_o[42]
      err_itcm_o[43] err_itcm_o[44] err_itcm_o[45] err_itcm_o[46] err_itcm_o[47] err_itcm_o[48]
      err_itcm_o[49] err_itcm_o[50] err_itcm_o[51] err_itcm_o[52] err_itcm_o[53] err_itcm_o[54]
      err_itcm_o[55] err_itcm_o[56] err_itcm_o[57] err_scrub_o[0] err_scrub_o[1] err_scrub_o[2]
      err_scrub_o[3] err_scrub_o[4] err_scrub_o[5] err_scrub_o[6] err_scrub_o[7] err_scrub_o[8]
      err_scrub_o[9] err_scrub_o[10] err_scrub_o[11] err_scrub_o[12] err_scrub_o[13]
      err_scrub_o[14] err_scrub_o[15] err_scrub_o[16] err_scrub_o[17] err_scrub_o[18]
      err_scrub_o[19] err_scrub_o[20] err_scrub_o[21] err_scrub_o[22] err_scrub_o[23]
      err_scrub_o[24] err_scrub_o[25] err_scrub_o[26] err_scrub_o[27] err_scrub_o[28]
      err_scrub_o[29] err_scrub_o[30] err_scrub_o[31] err_scrub_o[32] err_scrub_o[33]
      err_scrub_o[34] err_scrub_o[35] err_scrub_o[36] err_scrub_o[37] err_scrub_o[38]
      err_scrub_o[39] err_scrub_o[40] err_scrub_o[41] err_scrub_o[42] err_scrub_o[43]
      err_scrub_o[44] err_scrub_o[45] err_scrub_o[46] err_scrub_o[47] err_scrub_o[48]
      err_scrub_o[49] err_scrub_o[50] err_scrub_o[51] err_scrub_o[52] err_scrub_o[53]
      err_scrub_o[54] err_scrub_o[55] err_scrub_o[56] err_scrub_o[57]}}
  {output 1249 {cci_rsp_o[8] cci_rsp_o[23] cci_rsp_o[25] cci_rsp_o[30] cci_rsp_o[32]
      cci_rsp_o[33] cci_rsp_o[34] cci_rsp_o[35] cci_rsp_o[36] cci_rsp_o[37] cci_rsp_o[38]
      cci_rsp_o[40] cci_rsp_o[45] cci_rsp_o[47] cci_rsp_o[48] cci_rsp_o[49] cci_rsp_o[56]
      cci_rsp_o[57] cci_rsp_o[58] cci_rsp_o[59] cci_rsp_o[62] cci_rsp_o[63] cci_rsp_o[64]
      cci_rsp_o[65] cci_rsp_o[66] cci_rsp_o[68] cci_rsp_o[69] cci_rsp_o[70]}}
  {output 1251 {ccd_raw_rdata_o[5]}}
  {output 1268 {ccd_raw_rdata_o[4]}}
  {output 1269 {init_done_o}}
  {output 1270 {ccd_raw_rdata_o[6]}}
  {output 1271 {cci_raw_rdata_o[40]}}
  {output 1272 {ccd_raw_rdata_o[0] ccd_raw_rdata_o[1]}}
  {output 1275 {cci_raw_rdata_o[28]}}
  {output 1280 {cci_raw_rdata_o[5]}}
  {output 1281 {ccd_raw_rdata_o[8]}}
  {output 1283 {cci_raw_rdata_o[37] cci_rsp_o[5] cci_rsp_o[6]}}
  {output 1284 {cci_raw_rdata_o[8]}}
  {output 1285 {cci_raw_rdata_o[12]}}
  {output 1288 {cci_raw_rdata_o[11] cci_raw_rdata_o[13] cci_raw_rdata_o[60]}}
  {output 1290 {cci_raw_rdata_o[14] cmpd_rsp_o[4]}}
  {output 1293 {ccd_raw_rdata_o[12] cci_raw_rdata_o[21]}}
  {output 1294 {ccd_raw_rdata_o[13]}}
  {output 1295 {cci_raw_rdata_o[46]}}
  {output 1297 {cci_raw_rdata_o[20]}}
  {output 1298 {ccd_raw_rdata_o[9]}}
  {output 1299 {ccd_raw_rdata_o[14]}}
  {output 1300 {ccd_raw_rdata_o[37] cci_raw_rdata_o[16]}}
  {output 1301 {cci_raw_rdata_o[15]}}
  {output 1302 {ccd_raw_rdata_o[18]}}
  {output 1303 {ccd_raw_rdata_o[19] ccd_raw_rdata_o[25] cci_raw_rdata_o[17] cci_raw_rdata_o[53]}}
  {output 1305 {ccd_raw_rdata_o[40]}}
  {output 1307 {ccd_raw_rdata_o[3]}}
  {output 1308 {cci_raw_rdata_o[0] cci_raw_rdata_o[27]}}
  {output 1309 {ccd_raw_rdata_o[28]}}
  {output 1310 {ccd_raw_rdata_o[2] ccd_raw_rdata_o[29] ccd_raw_rdata_o[30]}}
  {output 1312 {ccd_raw_rdata_o[10] ccd_raw_rdata_o[11] cci_raw_rdata_o[4]}}
  {output 1313 {ccd_raw_rdata_o[27] cci_raw_rdata_o[22]}}
  {output 1314 {err_dtcm0_o[58] err_dtcm1_o[58] err_fw_o[58] err_itcm_o[58] err_scrub_o[58]}}
  {output 1315 {ccd_raw_rdata_o[50] cci_raw_rdata_o[19] cci_raw_rdata_o[43]}}
  {output 1316 {ccd_raw_rdata_o[26] ccd_raw_rdata_o[42] ccd_raw_rdata_o[43] cci_raw_rdata_o[3]
      cci_raw_rdata_o[29]}}
  {output 1317 {ccd_raw_rdata_o[32] ccd_raw_rdata_o[44] ccd_raw_rdata_o[59]}}
  {output 1318 {ccd_raw_rdata_o[45] cci_raw_rdata_o[24] cci_raw_rdata_o[31] cci_raw_rdata_o[45]
      cci_raw_rdata_o[61]}}
  {output 1319 {ccd_raw_rdata_o[51] ccd_raw_rdata_o[57] cci_raw_rdata_o[63]}}
  {output 1320 {ccd_raw_rdata_o[36] ccd_raw_rdata_o[38] ccd_raw_rdata_o[58] cci_raw_rdata_o[25]}}
  {output 1321 {ccd_raw_rdata_o[16] ccd_raw_rdata_o[22] ccd_raw_rdata_o[33]}}
  {output 1322 {ccd_raw_rdata_o[41] ccd_raw_rdata_o[46] cci_raw_rdata_o[62]}}
  {output 1323 {ccd_raw_rdata_o[24] cci_raw_rdata_o[44] cci_raw_rdata_o[56]}}
  {output 1325 {ccd_raw_rdata_o[20] ccd_raw_rdata_o[34] ccd_raw_rdata_o[35] ccd_raw_rdata_o[60]}}
  {output 1326 {ccd_raw_rdata_o[61] ccd_raw_rdata_o[62]}}
  {output 1328 {cci_raw_rdata_o[9] cci_raw_rdata_o[30]}}
  {output 1329 {ccd_raw_rdata_o[21]}}
  {output 1330 {cci_raw_rdata_o[47]}}
  {output 1332 {cci_raw_rdata_o[2] cci_raw_rdata_o[33] rb_rsp_o[0]}}
  {output 1333 {cci_raw_rdata_o[36] cci_raw_rdata_o[52]}}
  {output 1334 {ccd_raw_rdata_o[56]}}
  {output 1335 {ccd_raw_rdata_o[17]}}
  {output 1336 {ccd_raw_rdata_o[48]}}
  {output 1337 {ccd_raw_rdata_o[54] cci_raw_rdata_o[35] cci_raw_rdata_o[41]}}
  {output 1338 {cci_raw_rdata_o[59]}}
  {output 1339 {cci_raw_rdata_o[57]}}
  {output 1340 {ccd_raw_rdata_o[52] rb_rsp_o[6]}}
  {output 1341 {rb_rsp_o[2] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[14] rb_rsp_o[19] rb_rsp_o[20]
      rb_rsp_o[27]}}
  {output 1342 {cci_raw_rdata_o[32]}}
  {output 1343 {cci_raw_rdata_o[7] cci_raw_rdata_o[48] rb_rsp_o[4] rb_rsp_o[7]}}
  {output 1344 {cci_raw_rdata_o[10] rb_rsp_o[1] rb_rsp_o[3] rb_rsp_o[5] rb_rsp_o[8] rb_rsp_o[9]
      rb_rsp_o[10] rb_rsp_o[13] rb_rsp_o[15] rb_rsp_o[16] rb_rsp_o[17] rb_rsp_o[18]
      rb_rsp_o[21] rb_rsp_o[22] rb_rsp_o[23] rb_rsp_o[24] rb_rsp_o[25] rb_rsp_o[26]
      rb_rsp_o[28] rb_rsp_o[29] rb_rsp_o[30] rb_rsp_o[31] rb_rsp_o[32]}}
  {output 1346 {cci_raw_rdata_o[39]}}
  {output 1350 {cci_raw_rdata_o[42]}}
  {output 1352 {cci_raw_rdata_o[1] cci_raw_rdata_o[54]}}
  {output 1353 {cci_raw_rdata_o[51]}}
  {output 1354 {ccd_raw_rdata_o[49] ccd_raw_rdata_o[53] cci_raw_rdata_o[26]}}
  {output 1358 {ccd_raw_rdata_o[7] cci_raw_rdata_o[49]}}
  {output 1359 {cci_raw_rdata_o[6]}}
  {output 1360 {cci_raw_rdata_o[23]}}
  {output 1362 {cmpi_rsp_o[41]}}
  {output 1363 {cci_raw_rdata_o[34] cmpi_rsp_o[42]}}
  {output 1366 {cmpi_rsp_o[51]}}
  {output 1367 {cmpi_rsp_o[30]}}
  {output 1368 {cmpi_rsp_o[25]}}
  {output 1369 {cmpi_rsp_o[22] cmpi_rsp_o[26]}}
  {output 1370 {cci_raw_rdata_o[58] cmpi_rsp_o[70]}}
  {output 1371 {cci_raw_rdata_o[55]}}
  {output 1372 {cmpi_rsp_o[54]}}
  {output 1373 {cci_raw_rdata_o[18] cmpi_rsp_o[28]}}
  {output 1374 {cmpi_rsp_o[35]}}
  {output 1375 {cci_raw_rdata_o[50] cmpi_rsp_o[40]}}
  {output 1376 {cci_raw_rdata_o[38] cmpi_rsp_o[18]}}
  {output 1377 {cmpi_rsp_o[23] cmpi_rsp_o[53]}}
  {output 1378 {ccd_raw_rdata_o[15] cmpi_rsp_o[10] cmpi_rsp_o[58]}}
  {output 1379 {cmpi_rsp_o[9]}}
  {output 1381 {cmpi_rsp_o[8] cmpi_rsp_o[17]}}
  {output 1384 {cmpi_rsp_o[67]}}
  {output 1389 {cmpi_rsp_o[21]}}
  {output 1390 {cmpi_rsp_o[15] cmpi_rsp_o[20] cmpi_rsp_o[27]}}
  {output 1391 {cmpi_rsp_o[29] cmpi_rsp_o[65]}}
  {output 1392 {ccd_raw_rdata_o[31] cmpi_rsp_o[37] cmpi_rsp_o[63]}}
  {output 1393 {ccd_raw_rdata_o[63] cmpi_rsp_o[19] cmpi_rsp_o[52]}}
  {output 1395 {ccd_raw_rdata_o[39] cmpi_rsp_o[24] cmpi_rsp_o[31] cmpi_rsp_o[39]}}
  {output 1396 {cmpi_rsp_o[50]}}
  {output 1397 {cmpi_rsp_o[48] cmpi_rsp_o[61]}}
  {output 1398 {cmpi_rsp_o[32] cmpi_rsp_o[59] cmpi_rsp_o[60]}}
  {output 1401 {ccd_raw_rdata_o[55]}}
  {output 1402 {cmpi_rsp_o[66]}}
  {output 1403 {cmpi_rsp_o[57]}}
  {output 1404 {cmpi_rsp_o[45] cmpi_rsp_o[69]}}
  {output 1405 {cmpi_rsp_o[44]}}
  {output 1406 {cmpi_rsp_o[43]}}
  {output 1407 {ccd_raw_rdata_o[23] cmpi_rsp_o[16]}}
  {output 1408 {cmpi_rsp_o[13] cmpi_rsp_o[14]}}
  {output 1409 {ccd_raw_rdata_o[47]}}
  {output 1410 {cmpi_rsp_o[12]}}
  {output 1411 {cmpi_rsp_o[7]}}
  {output 1413 {cmpi_rsp_o[47]}}
  {output 1415 {cmpi_rsp_o[38] cmpi_rsp_o[68]}}
  {output 1416 {cmpi_rsp_o[64]}}
  {output 1417 {cmpi_rsp_o[36]}}
  {output 1418 {cmpi_rsp_o[62]}}
  {output 1420 {cmpi_rsp_o[49]}}
  {output 1423 {cmpi_rsp_o[33]}}
  {output 1424 {cmpi_rsp_o[34] cmpi_rsp_o[46]}}
  {output 1432 {cmpi_rsp_o[55] cmpi_rsp_o[56]}}
  {output 1433 {cmpi_rsp_o[11]}}
  {output 1446 {cmpi_rsp_o[6]}}
  {output 1448 {cmpi_rsp_o[5]}}
  {output 1484 {ccd_rsp_o[15] ccd_rsp_o[16] ccd_rsp_o[17] ccd_rsp_o[18] ccd_rsp_o[19]
      ccd_rsp_o[20] ccd_rsp_o[21]}}
  {output 1486 {ccd_rsp_o[7] ccd_rsp_o[8] ccd_rsp_o[9] ccd_rsp_o[10] ccd_rsp_o[11]
      ccd_rsp_o[12] ccd_rsp_o[13]}}
  {output 1488 {ccd_rsp_o[39] ccd_rsp_o[40] ccd_rsp_o[41] ccd_rsp_o[42] ccd_rsp_o[43]
      ccd_rsp_o[44] ccd_rsp_o[45]}}
  {output 1499 {ccd_rsp_o[47] ccd_rsp_o[48] ccd_rsp_o[49] ccd_rsp_o[50] ccd_rsp_o[51]
      ccd_rsp_o[52] ccd_rsp_o[53]}}
  {output 1515 {rb_rsp_valid_o}}
  {output 1516 {ccd_rsp_o[29] ccd_rsp_o[37]}}
  {output 1517 {ccd_rsp_o[23] ccd_rsp_o[24] ccd_rsp_o[25] ccd_rsp_o[26] ccd_rsp_o[27]
      ccd_rsp_o[28] ccd_rsp_o[31] ccd_rsp_o[32] ccd_rsp_o[33] ccd_rsp_o[34] ccd_rsp_o[35]
      ccd_rsp_o[36]}}
  {output 1519 {ccd_rsp_o[61] cci_raw_valid_o}}
  {output 1520 {ccd_rsp_o[55] ccd_rsp_o[56] ccd_rsp_o[57] ccd_rsp_o[58] ccd_rsp_o[59]
      ccd_rsp_o[60]}}
  {output 1530 {cmpd_rsp_valid_o}}
  {output 1532 {ccd_rsp_o[63] ccd_rsp_o[64] ccd_rsp_o[65] ccd_rsp_o[66] ccd_rsp_o[67]
      ccd_rsp_o[68] ccd_rsp_o[69]}}
  {output 1534 {cmpd_rsp_o[3]}}
  {output 1536 {cmpd_rsp_o[1] cmpd_rsp_o[2]}}
  {output 1537 {cmpd_rsp_o[0]}}
  {output 1553 {ccd_rsp_o[14]}}
  {output 1557 {ccd_rsp_o[22]}}
  {output 1569 {ccd_rsp_o[30] ccd_rsp_o[38] ccd_rsp_o[46]}}
  {output 1572 {ccd_rsp_o[54]}}
  {output 1573 {ccd_rsp_o[62] ccd_rsp_o[70]}}
  {output 1574 {fw_window_o[11]}}
  {output 1581 {fw_window_o[9] fw_window_o[10]}}
  {output 1593 {fw_window_o[12]}}
  {output 1604 {fw_window_o[5]}}
  {output 1608 {fw_window_o[6] fw_window_o[8]}}
  {output 1617 {fw_window_o[3] fw_window_o[7]}}
  {output 1621 {fw_window_o[2]}}
  {output 1632 {fw_window_o[4]}}
  {output 1662 {ext_rsp_o[43]}}
  {output 1665 {fw_window_o[1]}}
  {output 1666 {ext_rsp_o[56] ext_rsp_o[62]}}
  {output 1667 {fw_window_o[0]}}
  {output 1669 {ext_rsp_o[11]}}
  {output 1670 {ext_rsp_o[57] ext_rsp_o[61]}}
  {output 1671 {ext_rsp_o[55]}}
  {output 1673 {ext_rsp_o[47]}}
  {output 1674 {ext_rsp_o[39]}}
  {output 1675 {ext_rsp_o[24] ext_rsp_o[30] ext_rsp_o[48] ext_rsp_o[50] ext_rsp_o[52]
      ext_rsp_o[54]}}
  {output 1676 {ext_rsp_o[51]}}
  {output 1677 {ext_rsp_o[67]}}
  {output 1678 {ext_rsp_o[60]}}
  {output 1679 {ext_rsp_o[27] ext_rsp_o[40] ext_rsp_o[41] ext_rsp_o[42] ext_rsp_o[44]
      ext_rsp_o[46] ext_rsp_o[59] ext_rsp_o[63] ext_rsp_o[64] ext_rsp_o[66] ext_rsp_o[68]}}
  {output 1680 {ext_rsp_o[25] ext_rsp_o[29] ext_rsp_o[45] ext_rsp_o[70]}}
  {output 1681 {ext_rsp_o[23] ext_rsp_o[26] ext_rsp_o[58]}}
  {output 1683 {ext_rsp_o[15] ext_rsp_o[16] ext_rsp_o[20] ext_rsp_o[22]}}
  {output 1684 {ext_rsp_o[7] ext_rsp_o[35]}}
  {output 1685 {ext_rsp_o[18] ext_rsp_o[33] ext_rsp_o[37] ext_rsp_o[65] ext_rsp_o[69]}}
  {output 1686 {ext_rsp_o[17] ext_rsp_o[19] ext_rsp_o[21] ext_rsp_o[34]}}
  {output 1687 {ext_rsp_o[49] ext_rsp_o[53]}}
  {output 1688 {ext_rsp_o[28] ext_rsp_o[32] ext_rsp_o[36]}}
  {output 1689 {ext_rsp_o[8] ext_rsp_o[9] ext_rsp_o[10] ext_rsp_o[12] ext_rsp_o[14]
      ext_rsp_o[31] ext_rsp_o[38]}}
  {output 1690 {ext_rsp_o[13]}}
  {output 1718 {ccd_rsp_o[5] ccd_rsp_o[6] ccd_rsp_valid_o}}
  {output 1724 {fw_window_o[42]}}
  {output 1729 {fw_window_o[39]}}
  {output 1732 {fw_window_o[41]}}
  {output 1733 {fw_window_o[38] fw_window_o[43]}}
  {output 1735 {fw_window_o[36]}}
  {output 1740 {fw_window_o[40]}}
  {output 1742 {fw_window_o[34]}}
  {output 1745 {fw_window_o[33]}}
  {output 1746 {fw_window_o[32] fw_window_o[35] fw_window_o[37]}}
  {output 1765 {ext_rsp_o[6]}}
  {output 1770 {ext_rsp_o[5]}}
  {output 1795 {ext_rsp_valid_o}}
  {output 1809 {cmpd_rsp_o[35] cmpd_rsp_o[37]}}
  {output 1810 {cmpd_rsp_o[33] cmpd_rsp_o[34] cmpd_rsp_o[36]}}
  {output 1811 {cmpd_rsp_o[31] cmpd_rsp_o[32]}}
  {output 1817 {cmpd_rsp_o[26] cmpd_rsp_o[28] cmpd_rsp_o[29]}}
  {output 1818 {cmpd_rsp_o[23] cmpd_rsp_o[24] cmpd_rsp_o[25] cmpd_rsp_o[27]}}
  {output 1820 {cmpd_rsp_o[65] cmpd_rsp_o[66] cmpd_rsp_o[67] cmpd_rsp_o[68] cmpd_rsp_o[69]}}
  {output 1822 {cmpd_rsp_o[39] cmpd_rsp_o[40] cmpd_rsp_o[41] cmpd_rsp_o[43] cmpd_rsp_o[45]
      cmpd_rsp_o[63] cmpd_rsp_o[64]}}
  {output 1823 {cmpd_rsp_o[15] cmpd_rsp_o[16] cmpd_rsp_o[17] cmpd_rsp_o[19] cmpd_rsp_o[21]
      cmpd_rsp_o[42] cmpd_rsp_o[44] cmpd_rsp_o[47] cmpd_rsp_o[48] cmpd_rsp_o[51] cmpd_rsp_o[53]}}
  {output 1824 {cmpd_rsp_o[7] cmpd_rsp_o[8] cmpd_rsp_o[11] cmpd_rsp_o[13] cmpd_rsp_o[18]
      cmpd_rsp_o[20] cmpd_rsp_o[49] cmpd_rsp_o[50] cmpd_rsp_o[52]}}
  {output 1825 {cmpd_rsp_o[9] cmpd_rsp_o[10] cmpd_rsp_o[12]}}
  {output 1827 {cmpd_rsp_o[61]}}
  {output 1828 {cmpd_rsp_o[55] cmpd_rsp_o[56] cmpd_rsp_o[57] cmpd_rsp_o[58] cmpd_rsp_o[59]
      cmpd_rsp_o[60]}}
  {output 1885 {cmpd_rsp_o[30] cmpd_rsp_o[38] cmpd_rsp_o[46]}}
  {output 1887 {cmpd_rsp_o[14]}}
  {output 1895 {cmpd_rsp_o[22] cmpd_rsp_o[54]}}
  {output 1896 {cmpd_rsp_o[62] cmpd_rsp_o[70]}}
  {output 2027 {cmpd_rsp_o[5]}}
  {output 2029 {cmpd_rsp_o[6]}}
}
dict set idscp_budgets idscp_tcm_port_mux {
  {input 0 {out_rsp_i[0] out_rsp_i[1] out_rsp_i[2] out_rsp_i[3] out_rsp_i[4] req_i[0] req_i[1]
      req_i[2] req_i[3] req_i[76] req_i[77] req_i[78] req_i[79] req_i[80] req_i[81] req_i[82]
      req_i[83] req_i[84] req_i[115] req_i[116] req_i[117] req_i[118] req_i[119] req_i[122]
      req_i[123] req_i[124] req_i[125] req_i[126] req_i[127] req_i[128] req_i[129] req_i[130]
      req_i[131] req_i[132] req_i[133] req_i[134] req_i[135] req_i[136] req_i[137] req_i[138]
      req_i[139] req_i[140] req_i[141] req_i[142] req_i[143] req_i[144] req_i[145] req_i[146]
      req_i[147] req_i[148] req_i[149] req_i[150] req_i[151] req_i[152] req_i[153] req_i[154]
      req_i[155] req_i[156] req_i[157] req_i[158] req_i[159] req_i[160] req_i[161] req_i[162]
      req_i[163] req_i[164] req_i[165] req_i[166] req_i[167] req_i[168] req_i[169] req_i[170]
      req_i[171] req_i[172] req_i[173] req_i[174] req_i[175] req_i[176] req_i[177] req_i[178]
      req_i[179] req_i[180] req_i[181] req_i[182] req_i[183] req_i[184] req_i[185] req_i[186]
      req_i[187] req_i[196] req_i[197] req_i[198] req_i[199] req_i[200] req_i[201] req_i[202]
      req_i[203] req_i[204] req_i[235] req_i[236] req_i[237] req_i[238] req_i[239] req_i[240]
      req_i[241] req_i[242] req_i[243] req_i[316] req_i[317] req_i[318] req_i[319] req_i[321]
      req_i[322] req_i[323] req_i[324] req_i[355] req_i[356] req_i[357] req_i[358] req_i[359]}}
  {input 375 {req_i[224] req_i[231] req_i[234]}}
  {input 376 {req_i[216] req_i[219] req_i[222]}}
  {input 377 {req_i[221] req_i[233]}}
  {input 379 {req_i[336]}}
  {input 381 {req_i[96] req_i[99] req_i[354]}}
  {input 382 {req_i[102] req_i[111] req_i[114]}}
  {input 383 {req_i[101] req_i[104] req_i[113]}}
  {input 387 {req_i[215]}}
  {input 388 {req_i[218] req_i[227] req_i[228]}}
  {input 389 {req_i[217] req_i[220] req_i[230]}}
  {input 390 {req_i[229]}}
  {input 391 {req_i[351]}}
  {input 392 {req_i[225] req_i[226] req_i[232]}}
  {input 393 {req_i[95] req_i[98] req_i[108]}}
  {input 394 {req_i[97] req_i[107] req_i[353]}}
  {input 395 {req_i[100] req_i[110]}}
  {input 396 {req_i[109] req_i[339]}}
  {input 397 {req_i[106] req_i[338]}}
  {input 398 {req_i[105] req_i[112] req_i[350]}}
  {input 399 {req_i[223] req_i[341] req_i[342]}}
  {input 400 {req_i[344] req_i[346] req_i[352]}}
  {input 401 {req_i[337]}}
  {input 403 {req_i[348]}}
  {input 404 {req_i[335]}}
  {input 405 {req_i[340]}}
  {input 407 {req_i[103]}}
  {input 408 {req_i[345]}}
  {input 409 {req_i[347] req_valid_i[1]}}
  {input 410 {req_i[349]}}
  {input 417 {req_i[343]}}
  {input 420 {req_i[214]}}
  {input 422 {req_valid_i[2]}}
  {input 433 {req_i[334]}}
  {input 434 {req_i[94]}}
  {input 449 {req_valid_i[0]}}
  {input 514 {req_i[188]}}
  {input 546 {req_i[320]}}
  {input 547 {req_i[207]}}
  {input 548 {req_i[213]}}
  {input 550 {req_i[189] req_i[190] req_i[191] req_i[211] req_i[212] req_i[332]}}
  {input 552 {req_i[209]}}
  {input 555 {req_i[208]}}
  {input 557 {req_i[328] req_i[329]}}
  {input 560 {req_i[92] req_i[327]}}
  {input 561 {req_i[210]}}
  {input 564 {req_i[85] req_i[89] req_i[93] req_i[206] req_i[326] req_i[331]}}
  {input 566 {req_i[87]}}
  {input 568 {req_i[333]}}
  {input 570 {req_i[88] req_i[91]}}
  {input 572 {req_i[86]}}
  {input 573 {req_i[90]}}
  {input 581 {req_i[330]}}
  {input 612 {req_i[205]}}
  {input 645 {req_i[192] req_i[193] req_i[194] req_i[195]}}
  {input 646 {req_i[73] req_i[74] req_i[75]}}
  {input 648 {req_i[72]}}
  {input 649 {req_i[69] req_i[71]}}
  {input 650 {req_i[70] req_i[325]}}
  {input 651 {req_i[68]}}
  {input 670 {req_i[311]}}
  {input 681 {req_i[315]}}
  {input 693 {req_i[308]}}
  {input 696 {req_i[314]}}
  {input 698 {req_i[312]}}
  {input 700 {req_i[310]}}
  {input 704 {req_i[313]}}
  {input 705 {out_rsp_valid_i}}
  {input 707 {req_i[309]}}
  {input 730 {out_rsp_i[5]}}
  {input 735 {out_rsp_i[6]}}
  {input 777 {req_i[36]}}
  {input 785 {req_i[67]}}
  {input 788 {req_i[4]}}
  {input 796 {req_i[35]}}
  {input 807 {req_i[54] req_i[58]}}
  {input 808 {req_i[49]}}
  {input 809 {req_i[52]}}
  {input 810 {out_rsp_i[13] req_i[39] req_i[51] req_i[59] req_i[60]}}
  {input 811 {out_rsp_i[8] out_rsp_i[9] out_rsp_i[10] out_rsp_i[12] out_rsp_i[14] out_rsp_i[31]
      out_rsp_i[38] req_i[43] req_i[47]}}
  {input 812 {out_rsp_i[28] out_rsp_i[32] out_rsp_i[36] req_i[44] req_i[53] req_i[62]}}
  {input 813 {out_rsp_i[49] out_rsp_i[53] req_i[37] req_i[45] req_i[48] req_i[65]}}
  {input 814 {out_rsp_i[17] out_rsp_i[19] out_rsp_i[21] out_rsp_i[34] req_i[46]}}
  {input 815 {out_rsp_i[18] out_rsp_i[33] out_rsp_i[37] out_rsp_i[65] out_rsp_i[69]}}
  {input 816 {out_rsp_i[7] out_rsp_i[35]}}
  {input 817 {out_rsp_i[15] out_rsp_i[16] out_rsp_i[20] out_rsp_i[22]}}
  {input 818 {req_i[20] req_i[22] req_i[26] req_i[41] req_i[42] req_i[64]}}
  {input 819 {out_rsp_i[23] out_rsp_i[26] out_rsp_i[58] req_i[17] req_i[19] req_i[40]}}
  {input 820 {out_rsp_i[25] out_rsp_i[29] out_rsp_i[45] out_rsp_i[70] req_i[38] req_i[50]
      req_i[56] req_i[61]}}
  {input 821 {out_rsp_i[27] out_rsp_i[40] out_rsp_i[41] out_rsp_i[42] out_rsp_i[44]
      out_rsp_i[46] out_rsp_i[59] out_rsp_i[63] out_rsp_i[64] out_rsp_i[66] out_rsp_i[68]
      req_i[7] req_i[27] req_i[28] req_i[30] req_i[55] req_i[57] req_i[66]}}
  {input 822 {out_rsp_i[60] req_i[11] req_i[15] req_i[33] req_i[63]}}
  {input 823 {out_rsp_i[67] req_i[12] req_i[21]}}
  {input 824 {out_rsp_i[51] req_i[5] req_i[13] req_i[16]}}
  {input 825 {out_rsp_i[24] out_rsp_i[30] out_rsp_i[48] out_rsp_i[50] out_rsp_i[52]
      out_rsp_i[54] req_i[14]}}
  {input 826 {out_rsp_i[39]}}
  {input 827 {out_rsp_i[47]}}
  {input 829 {out_rsp_i[55] req_i[9] req_i[10] req_i[32]}}
  {input 830 {out_rsp_i[57] out_rsp_i[61] req_i[8]}}
  {input 831 {out_rsp_i[11] req_i[6] req_i[18] req_i[24] req_i[29]}}
  {input 832 {req_i[23] req_i[25] req_i[34]}}
  {input 833 {req_i[31]}}
  {input 834 {out_rsp_i[56] out_rsp_i[62]}}
  {input 838 {out_rsp_i[43]}}
  {input 860 {req_i[276]}}
  {input 862 {req_i[279]}}
  {input 863 {req_i[283]}}
  {input 864 {req_i[277]}}
  {input 865 {req_i[121]}}
  {input 867 {req_i[120]}}
  {input 869 {req_i[282]}}
  {input 870 {req_i[280] req_i[281]}}
  {input 871 {req_i[244] req_i[278]}}
  {input 873 {req_i[247]}}
  {input 874 {req_i[251]}}
  {input 875 {req_i[245]}}
  {input 880 {req_i[250]}}
  {input 881 {req_i[248] req_i[249]}}
  {input 882 {req_i[246] req_i[289]}}
  {input 883 {req_i[291]}}
  {input 886 {req_i[287]}}
  {input 887 {req_i[284]}}
  {input 888 {req_i[285] req_i[288]}}
  {input 889 {req_i[286]}}
  {input 890 {req_i[305]}}
  {input 891 {req_i[259]}}
  {input 892 {req_i[300]}}
  {input 893 {req_i[257] req_i[294] req_i[298]}}
  {input 894 {req_i[302]}}
  {input 895 {req_i[290] req_i[292]}}
  {input 896 {req_i[299]}}
  {input 897 {req_i[255] req_i[297]}}
  {input 898 {req_i[252] req_i[293] req_i[295]}}
  {input 899 {req_i[253] req_i[256] req_i[273]}}
  {input 900 {req_i[254] req_i[304]}}
  {input 901 {req_i[303]}}
  {input 902 {req_i[270]}}
  {input 903 {req_i[260] req_i[268] req_i[301] req_i[306] req_i[307]}}
  {input 904 {req_i[262] req_i[266]}}
  {input 906 {req_i[258]}}
  {input 907 {req_i[267] req_i[296]}}
  {input 908 {req_i[265]}}
  {input 909 {req_i[261] req_i[263]}}
  {input 911 {req_i[272]}}
  {input 912 {req_i[271]}}
  {input 914 {req_i[269] req_i[274]}}
  {input 915 {req_i[275]}}
  {input 918 {req_i[264]}}
  {input 1676 {out_req_ready_i}}
  {output 0 {out_req_o[83] out_req_o[84] out_req_o[118] out_req_o[119] rsp_o[0] rsp_o[1]
      rsp_o[2] rsp_o[3] rsp_o[4]}}
  {output 408 {req_ready_o[2]}}
  {output 565 {req_ready_o[1]}}
  {output 585 {req_ready_o[0]}}
  {output 706 {out_req_o[0] out_req_o[1] out_req_o[2]}}
  {output 707 {out_req_o[3]}}
  {output 776 {out_req_o[76] out_req_o[77] out_req_o[78] out_req_o[79]}}
  {output 895 {rsp_o[43]}}
  {output 905 {rsp_o[62]}}
  {output 906 {rsp_o[56]}}
  {output 911 {rsp_o[11]}}
  {output 913 {rsp_o[57] rsp_o[61]}}
  {output 914 {rsp_o[55]}}
  {output 919 {rsp_o[47]}}
  {output 920 {rsp_o[39]}}
  {output 921 {rsp_o[30]}}
  {output 922 {rsp_o[24] rsp_o[50]}}
  {output 923 {rsp_o[48] rsp_o[52] rsp_o[54]}}
  {output 924 {rsp_o[51] rsp_o[67]}}
  {output 928 {rsp_o[27] rsp_o[59] rsp_o[60]}}
  {output 929 {rsp_o[40] rsp_o[41] rsp_o[42] rsp_o[44] rsp_o[46] rsp_o[66]}}
  {output 930 {rsp_o[63]}}
  {output 932 {rsp_o[26] rsp_o[64] rsp_o[68]}}
  {output 933 {rsp_o[25] rsp_o[29] rsp_o[45] rsp_o[58]}}
  {output 934 {rsp_o[23] rsp_o[70]}}
  {output 938 {rsp_o[35]}}
  {output 939 {rsp_o[15] rsp_o[16] rsp_o[20] rsp_o[22]}}
  {output 940 {rsp_o[7]}}
  {output 941 {rsp_o[33] rsp_o[37] rsp_o[65] rsp_o[69]}}
  {output 943 {rsp_o[18] rsp_o[34]}}
  {output 944 {rsp_o[19] rsp_o[21]}}
  {output 945 {rsp_o[17] rsp_o[49] rsp_o[53]}}
  {output 948 {rsp_o[28] rsp_o[32] rsp_o[36]}}
  {output 949 {rsp_o[9] rsp_o[12] rsp_o[14]}}
  {output 950 {rsp_o[8] rsp_o[10] rsp_o[31] rsp_o[38]}}
  {output 953 {rsp_o[13]}}
  {output 1008 {rsp_valid_o[2]}}
  {output 1010 {out_req_o[31]}}
  {output 1013 {out_req_o[35]}}
  {output 1014 {out_req_o[34]}}
  {output 1015 {out_req_o[29]}}
  {output 1020 {out_req_o[32]}}
  {output 1026 {out_req_o[23]}}
  {output 1027 {out_req_o[25]}}
  {output 1028 {out_req_o[6] out_req_o[24]}}
  {output 1029 {out_req_o[18]}}
  {output 1030 {out_req_o[8] out_req_o[63]}}
  {output 1031 {out_req_o[9]}}
  {output 1032 {out_req_o[33]}}
  {output 1033 {out_req_o[10] out_req_o[55]}}
  {output 1034 {out_req_o[30] out_req_o[57] out_req_o[66] out_req_o[67]}}
  {output 1035 {out_req_o[27] out_req_o[38] out_req_o[56] out_req_o[61]}}
  {output 1036 {out_req_o[28] out_req_o[50]}}
  {output 1037 {out_req_o[40]}}
  {output 1038 {out_req_o[41]}}
  {output 1040 {out_req_o[14] out_req_o[42] out_req_o[64]}}
  {output 1041 {out_req_o[5]}}
  {output 1042 {out_req_o[13]}}
  {output 1043 {out_req_o[12] out_req_o[16]}}
  {output 1044 {out_req_o[21]}}
  {output 1045 {out_req_o[11]}}
  {output 1046 {out_req_o[15]}}
  {output 1047 {out_req_o[7] out_req_o[46]}}
  {output 1048 {out_req_o[65]}}
  {output 1049 {out_req_o[4] out_req_o[37] out_req_o[45]}}
  {output 1050 {out_req_o[44] out_req_o[48] out_req_o[62]}}
  {output 1051 {out_req_o[19]}}
  {output 1052 {out_req_o[17] out_req_o[43] out_req_o[53]}}
  {output 1053 {out_req_o[20] out_req_o[47] out_req_o[51]}}
  {output 1054 {out_req_o[22] out_req_o[39]}}
  {output 1055 {out_req_o[26] out_req_o[59]}}
  {output 1056 {out_req_o[52] out_req_o[60]}}
  {output 1057 {out_req_o[36]}}
  {output 1059 {out_req_o[49]}}
  {output 1061 {out_req_o[54]}}
  {output 1062 {out_req_o[58]}}
  {output 1099 {rsp_o[5]}}
  {output 1100 {rsp_o[6]}}
  {output 1141 {rsp_valid_o[0]}}
  {output 1145 {rsp_valid_o[1]}}
  {output 1285 {out_req_o[70]}}
  {output 1286 {out_req_o[68] out_req_o[69]}}
  {output 1287 {out_req_o[71]}}
  {output 1288 {out_req_o[73] out_req_o[74]}}
  {output 1289 {out_req_o[72] out_req_o[75]}}
  {output 1306 {out_req_o[90]}}
  {output 1315 {out_req_o[116]}}
  {output 1317 {out_req_o[86] out_req_o[91]}}
  {output 1318 {out_req_o[88]}}
  {output 1323 {out_req_o[115]}}
  {output 1329 {out_req_o[87] out_req_o[89]}}
  {output 1330 {out_req_o[92] out_req_o[93] out_req_o[117]}}
  {output 1360 {out_req_o[80] out_req_o[85]}}
  {output 1548 {out_req_o[94]}}
  {output 1598 {out_req_o[82]}}
  {output 1603 {out_req_o[103]}}
  {output 1618 {out_req_o[81]}}
  {output 1619 {out_req_o[112]}}
  {output 1620 {out_req_o[105]}}
  {output 1621 {out_req_o[106]}}
  {output 1624 {out_req_o[109]}}
  {output 1625 {out_req_o[100]}}
  {output 1626 {out_req_o[110]}}
  {output 1627 {out_req_o[97]}}
  {output 1628 {out_req_o[107]}}
  {output 1629 {out_req_o[98] out_req_o[108]}}
  {output 1630 {out_req_o[95]}}
  {output 1649 {out_req_o[113]}}
  {output 1650 {out_req_o[101]}}
  {output 1651 {out_req_o[114]}}
  {output 1652 {out_req_o[102] out_req_o[104] out_req_o[111]}}
  {output 1653 {out_req_o[96] out_req_o[99]}}
  {output 1656 {out_req_valid_o}}
}
dict set idscp_budgets idscp_rb_fabric {
  {input 0 {blk_req_ready_i[1] blk_req_ready_i[2] blk_req_ready_i[3] blk_req_ready_i[4]
      blk_req_ready_i[5] blk_req_ready_i[7] blk_req_ready_i[8] blk_req_ready_i[9]
      blk_req_ready_i[10] blk_req_ready_i[11] blk_req_ready_i[12] blk_rsp_i[133] blk_rsp_i[136]
      blk_rsp_i[137] blk_rsp_i[138] blk_rsp_i[139] blk_rsp_i[140] blk_rsp_i[141] blk_rsp_i[142]
      blk_rsp_i[143] blk_rsp_i[144] blk_rsp_i[145] blk_rsp_i[146] blk_rsp_i[147] blk_rsp_i[148]
      blk_rsp_i[149] blk_rsp_i[150] blk_rsp_i[151] blk_rsp_i[152] blk_rsp_i[153] blk_rsp_i[154]
      blk_rsp_i[155] blk_rsp_i[156] blk_rsp_i[157] blk_rsp_i[158] blk_rsp_i[159] blk_rsp_i[160]
      blk_rsp_i[161] blk_rsp_i[162] blk_rsp_i[163] blk_rsp_i[164] blk_rsp_i[322] blk_rsp_i[323]
      blk_rsp_i[324] blk_rsp_i[325] blk_rsp_i[326] blk_rsp_i[327] blk_rsp_i[328] blk_rsp_i[329]
      blk_rsp_i[347] blk_rsp_i[348] blk_rsp_i[349] blk_rsp_i[350] blk_rsp_i[351] blk_rsp_i[352]
      blk_rsp_i[353] blk_rsp_i[354] blk_rsp_i[355] blk_rsp_i[356] blk_rsp_i[357] blk_rsp_i[358]
      blk_rsp_i[359] blk_rsp_i[360] blk_rsp_i[361] blk_rsp_i[362] blk_rsp_i[363] blk_rsp_i[364]
      blk_rsp_i[365] blk_rsp_i[366] blk_rsp_i[367] blk_rsp_i[368] blk_rsp_i[369] blk_rsp_i[370]
      blk_rsp_i[371] blk_rsp_i[372] blk_rsp_i[373] blk_rsp_i[374] blk_rsp_i[375] blk_rsp_i[376]
      blk_rsp_i[377] blk_rsp_i[378] blk_rsp_i[379] blk_rsp_i[380] blk_rsp_i[381] blk_rsp_i[382]
      blk_rsp_i[383] blk_rsp_i[384] blk_rsp_i[385] blk_rsp_i[386] blk_rsp_i[387] blk_rsp_i[388]
      blk_rsp_i[389] blk_rsp_i[390] blk_rsp_i[391] blk_rsp_i[392] blk_rsp_i[393] blk_rsp_i[394]
      blk_rsp_i[395] blk_rsp_i[396] blk_rsp_i[397] blk_rsp_i[398] blk_rsp_i[399] blk_rsp_i[400]
      blk_rsp_i[401] blk_rsp_i[402] blk_rsp_i[403] blk_rsp_i[404] blk_rsp_i[405] blk_rsp_i[406]
      blk_rsp_i[407] blk_rsp_i[408] blk_rsp_i[409] blk_rsp_i[410] blk_rsp_i[411] blk_rsp_i[412]
      blk_rsp_i[413] blk_rsp_i[414] blk_rsp_i[415] blk_rsp_i[416] blk_rsp_i[417] blk_rsp_i[418]
      blk_rsp_i[419] blk_rsp_i[420] blk_rsp_i[421] blk_rsp_i[422] blk_rsp_i[423] blk_rsp_i[424]
      blk_rsp_i[425] blk_rsp_i[426] blk_rsp_i[427] blk_rsp_i[428] blk_rsp_valid_i[11]
      blk_rsp_valid_i[12] cc_req_i[69] cc_req_i[70] cc_req_i[71] cc_req_i[72] cc_req_i[73]
      ccp_req_i[69] ccp_req_i[70] ccp_req_i[71] ccp_req_i[72] ccp_req_i[73] cmp_req_i[72]
      cmp_req_i[73] dbg_req_i[69] dbg_req_i[70] dbg_req_i[71] dbg_req_i[72] dbg_req_i[73]
      extr_req_i[0] extr_req_i[1] extr_req_i[2] extr_req_i[3] extr_req_i[4] extr_req_i[5]
      extr_req_i[6] extr_req_i[7] extr_req_i[8] extr_req_i[9] extr_req_i[10] extr_req_i[11]
      extr_req_i[12] extr_req_i[13] extr_req_i[14] extr_req_i[15] extr_req_i[16] extr_req_i[17]
      extr_req_i[18] extr_req_i[19] extr_req_i[20] extr_req_i[21] extr_req_i[22] extr_req_i[23]
      extr_req_i[24] extr_req_i[25] extr_req_i[26] extr_req_i[27] extr_req_i[28] extr_req_i[29]
      extr_req_i[30] extr_req_i[31] extr_req_i[32] extr_req_i[33] extr_req_i[34] extr_req_i[35]
      extr_req_i[36] extr_req_i[37] extr_req_i[38] extr_req_i[69] extr_req_i[70] extr_req_i[71]
      extr_req_i[72] extr_req_i[73] extw_req_i[36] extw_req_i[37] extw_req_i[38] extw_req_i[69]
      extw_req_i[70] extw_req_i[71] extw_req_i[72] extw_req_i[73]}}
  {input 985 {blk_rsp_valid_i[8]}}
  {input 1026 {blk_rsp_valid_i[5]}}
  {input 1052 {blk_rsp_valid_i[7]}}
  {input 1057 {blk_rsp_valid_i[10]}}
  {input 1066 {blk_rsp_valid_i[9]}}
  {input 1070 {blk_rsp_valid_i[6]}}
  {input 1097 {cmp_req_i[56]}}
  {input 1098 {cmp_req_i[55]}}
  {input 1099 {cmp_req_i[57]}}
  {input 1101 {cmp_req_i[60]}}
  {input 1111 {dbg_req_i[68]}}
  {input 1113 {extr_req_i[61] extr_req_i[65]}}
  {input 1114 {extr_req_i[68]}}
  {input 1116 {dbg_req_i[65]}}
  {input 1117 {blk_rsp_valid_i[2] extr_req_i[67]}}
  {input 1119 {dbg_req_i[61]}}
  {input 1121 {cmp_req_i[58] dbg_req_i[67]}}
  {input 1123 {blk_rsp_valid_i[0]}}
  {input 1126 {blk_rsp_valid_i[4]}}
  {input 1127 {extw_req_i[61]}}
  {input 1128 {cmp_req_i[59] extw_req_i[65]}}
  {input 1129 {extw_req_i[68]}}
  {input 1130 {cmp_req_i[61]}}
  {input 1131 {extw_req_i[67]}}
  {input 1132 {cmp_req_i[64]}}
  {input 1134 {blk_rsp_valid_i[3] cmp_req_i[65] cmp_req_i[66]}}
  {input 1135 {cmp_req_i[68]}}
  {input 1136 {blk_rsp_valid_i[1]}}
  {input 1137 {cmp_req_i[67] extr_req_i[58]}}
  {input 1143 {dbg_req_i[64] extr_req_i[64]}}
  {input 1145 {extr_req_i[63]}}
  {input 1146 {dbg_req_i[58] dbg_req_i[66]}}
  {input 1147 {dbg_req_i[60] extr_req_i[57]}}
  {input 1148 {extr_req_i[66]}}
  {input 1149 {extr_req_i[60]}}
  {input 1150 {extr_req_i[59]}}
  {input 1151 {dbg_req_i[57] dbg_req_i[63]}}
  {input 1152 {extr_req_i[62] extw_req_i[58]}}
  {input 1153 {dbg_req_i[59]}}
  {input 1155 {dbg_req_i[62]}}
  {input 1156 {blk_rsp_i[265] blk_rsp_i[267] blk_rsp_i[269] blk_rsp_i[272] blk_rsp_i[273]
      blk_rsp_i[274] blk_rsp_i[277] blk_rsp_i[279] blk_rsp_i[280] blk_rsp_i[281] blk_rsp_i[282]
      blk_rsp_i[285] blk_rsp_i[286] blk_rsp_i[287] blk_rsp_i[288] blk_rsp_i[289] blk_rsp_i[290]
      blk_rsp_i[292] blk_rsp_i[293] blk_rsp_i[294] blk_rsp_i[295] blk_rsp_i[296] blk_rsp_i[300]
      blk_rsp_i[301] blk_rsp_i[302] blk_rsp_i[305] blk_rsp_i[307] blk_rsp_i[313] blk_rsp_i[315]
      blk_rsp_i[318] blk_rsp_i[319] blk_rsp_i[321]}}
  {input 1157 {blk_rsp_i[268] blk_rsp_i[271]}}
  {input 1158 {extw_req_i[64]}}
  {input 1159 {blk_rsp_i[266] blk_rsp_i[275] blk_rsp_i[276] blk_rsp_i[278] blk_rsp_i[283]
      blk_rsp_i[284] blk_rsp_i[291] blk_rsp_i[299] blk_rsp_i[303] blk_rsp_i[308] blk_rsp_i[309]
      blk_rsp_i[311] blk_rsp_i[316] blk_rsp_i[317]}}
  {input 1160 {blk_rsp_i[270] blk_rsp_i[298] blk_rsp_i[304] blk_rsp_i[306] blk_rsp_i[310]
      blk_rsp_i[312] blk_rsp_i[314] blk_rsp_i[320] extw_req_i[63]}}
  {input 1162 {extw_req_i[57] extw_req_i[66]}}
  {input 1163 {extw_req_i[60]}}
  {input 1164 {cmp_req_i[62] extw_req_i[59]}}
  {input 1166 {cmp_req_i[63] extw_req_i[62]}}
  {input 1167 {blk_rsp_i[297]}}
  {input 1168 {blk_rsp_i[264]}}
  {input 1171 {cmp_req_valid_i}}
  {input 1178 {extr_req_i[54]}}
  {input 1181 {dbg_req_i[54] extr_req_i[56]}}
  {input 1183 {extr_req_i[55]}}
  {input 1188 {blk_rsp_i[199] blk_rsp_i[205] blk_rsp_i[209] blk_rsp_i[210] blk_rsp_i[213]
      blk_rsp_i[218] blk_rsp_i[221] blk_rsp_i[223] blk_rsp_i[227] blk_rsp_i[229] blk_rsp_i[336]
      blk_rsp_i[341] dbg_req_i[56]}}
  {input 1189 {blk_rsp_i[200] blk_rsp_i[212] blk_rsp_i[333]}}
  {input 1190 {blk_rsp_i[179] blk_rsp_i[183] blk_rsp_i[184] blk_rsp_i[192] blk_rsp_i[201]
      blk_rsp_i[202] blk_rsp_i[203] blk_rsp_i[220] blk_rsp_i[226] blk_rsp_i[232] blk_rsp_i[240]
      blk_rsp_i[242] blk_rsp_i[243] blk_rsp_i[248] blk_rsp_i[251] blk_rsp_i[254] blk_rsp_i[255]
      blk_rsp_i[256] blk_rsp_i[260] blk_rsp_i[331] blk_rsp_i[334] blk_rsp_i[337] blk_rsp_i[339]
      dbg_req_i[55]}}
  {input 1191 {blk_rsp_i[169] blk_rsp_i[170] blk_rsp_i[171] blk_rsp_i[173] blk_rsp_i[175]
      blk_rsp_i[177] blk_rsp_i[181] blk_rsp_i[185] blk_rsp_i[186] blk_rsp_i[191] blk_rsp_i[193]
      blk_rsp_i[195] blk_rsp_i[207] blk_rsp_i[211] blk_rsp_i[215] blk_rsp_i[217] blk_rsp_i[222]
      blk_rsp_i[224] blk_rsp_i[225]}}
  {input 1192 {blk_rsp_i[168] blk_rsp_i[208] blk_rsp_i[234] blk_rsp_i[238] blk_rsp_i[244]
      blk_rsp_i[246] blk_rsp_i[253] blk_rsp_i[259] blk_rsp_i[262] cmp_req_i[52]}}
  {input 1193 {blk_rsp_i[197] blk_rsp_i[204] blk_rsp_i[219] blk_rsp_i[228] blk_rsp_i[231]
      blk_rsp_i[233] blk_rsp_i[236] blk_rsp_i[239] blk_rsp_i[241] blk_rsp_i[250] blk_rsp_i[257]
      blk_rsp_i[261] blk_rsp_i[263] blk_rsp_i[332] blk_rsp_i[344] cmp_req_i[54] extw_req_i[54]}}
  {input 1194 {blk_rsp_i[166] blk_rsp_i[167] blk_rsp_i[172] blk_rsp_i[174] blk_rsp_i[176]
      blk_rsp_i[180] blk_rsp_i[187] blk_rsp_i[188] blk_rsp_i[190] blk_rsp_i[194] blk_rsp_i[196]
      blk_rsp_i[214] blk_rsp_i[216] blk_rsp_i[249]}}
  {input 1195 {blk_rsp_i[198] blk_rsp_i[206] blk_rsp_i[237] blk_rsp_i[252] blk_rsp_i[342]
      blk_rsp_i[345] cmp_req_i[53] extw_req_i[56]}}
  {input 1196 {blk_rsp_i[189] blk_rsp_i[230] blk_rsp_i[247] blk_rsp_i[335] blk_rsp_i[338]
      blk_rsp_i[340] blk_rsp_i[346]}}
  {input 1197 {blk_rsp_i[235] blk_rsp_i[258] blk_rsp_i[343] extw_req_i[55]}}
  {input 1198 {blk_rsp_i[165] blk_rsp_i[245]}}
  {input 1199 {blk_rsp_i[178] blk_rsp_i[182]}}
  {input 1213 {extr_req_i[53]}}
  {input 1215 {blk_rsp_i[330]}}
  {input 1216 {dbg_req_i[36]}}
  {input 1219 {dbg_req_i[53]}}
  {input 1224 {cmp_req_i[51]}}
  {input 1230 {cmp_req_i[50]}}
  {input 1231 {extw_req_i[53]}}
  {input 1232 {cmp_req_i[49]}}
  {input 1235 {blk_rsp_i[67] blk_rsp_i[69] blk_rsp_i[76] blk_rsp_i[78] blk_rsp_i[80]
      blk_rsp_i[81] blk_rsp_i[82] blk_rsp_i[84]}}
  {input 1236 {blk_rsp_i[65] blk_rsp_i[68] blk_rsp_i[70] blk_rsp_i[71] blk_rsp_i[72]
      blk_rsp_i[73] blk_rsp_i[75] blk_rsp_i[77] blk_rsp_i[85] blk_rsp_i[86] blk_rsp_i[87]
      blk_rsp_i[88] blk_rsp_i[89] blk_rsp_i[90] blk_rsp_i[91] blk_rsp_i[92] blk_rsp_i[95]
      blk_rsp_i[97]}}
  {input 1237 {blk_rsp_i[35] blk_rsp_i[38] blk_rsp_i[39] blk_rsp_i[40] blk_rsp_i[41]
      blk_rsp_i[42] blk_rsp_i[43] blk_rsp_i[45] blk_rsp_i[46] blk_rsp_i[47] blk_rsp_i[48]
      blk_rsp_i[50] blk_rsp_i[52] blk_rsp_i[53] blk_rsp_i[55] blk_rsp_i[56] blk_rsp_i[57]
      blk_rsp_i[58] blk_rsp_i[59] blk_rsp_i[60] blk_rsp_i[61] blk_rsp_i[63] blk_rsp_i[64]}}
  {input 1239 {blk_rsp_i[83]}}
  {input 1240 {blk_rsp_i[34] blk_rsp_i[36] blk_rsp_i[37] blk_rsp_i[49] blk_rsp_i[62]}}
  {input 1241 {blk_rsp_i[74] blk_rsp_i[79] blk_rsp_i[93] blk_rsp_i[94] blk_rsp_i[96]
      blk_rsp_i[98]}}
  {input 1242 {blk_rsp_i[44] blk_rsp_i[51] blk_rsp_i[54]}}
  {input 1245 {blk_rsp_i[103] extr_req_i[51]}}
  {input 1246 {blk_rsp_i[1] blk_rsp_i[2] blk_rsp_i[3] blk_rsp_i[4] blk_rsp_i[5] blk_rsp_i[6]
      blk_rsp_i[8] blk_rsp_i[10] blk_rsp_i[11] blk_rsp_i[12] blk_rsp_i[13] blk_rsp_i[14]
      blk_rsp_i[15] blk_rsp_i[16] blk_rsp_i[17] blk_rsp_i[18] blk_rsp_i[19] blk_rsp_i[20]
      blk_rsp_i[21] blk_rsp_i[23] blk_rsp_i[24] blk_rsp_i[25] blk_rsp_i[26] blk_rsp_i[28]
      blk_rsp_i[29] blk_rsp_i[30] blk_rsp_i[31] blk_rsp_i[32] dbg_req_i[51]}}
  {input 1247 {blk_rsp_i[100] blk_rsp_i[101] blk_rsp_i[105] blk_rsp_i[106] blk_rsp_i[107]
      blk_rsp_i[108] blk_rsp_i[111] blk_rsp_i[112] blk_rsp_i[113] blk_rsp_i[115] blk_rsp_i[117]
      blk_rsp_i[120] blk_rsp_i[121] blk_rsp_i[122] blk_rsp_i[125] blk_rsp_i[126] blk_rsp_i[128]
      blk_rsp_i[129] blk_rsp_i[130] extw_req_i[51]}}
  {input 1249 {blk_rsp_i[9]}}
  {input 1250 {dbg_req_i[50] extr_req_i[49]}}
  {input 1252 {blk_rsp_i[7] blk_rsp_i[22] blk_rsp_i[27]}}
  {input 1253 {blk_rsp_i[109] blk_rsp_i[118] blk_rsp_i[119] blk_rsp_i[123]}}
  {input 1254 {blk_rsp_i[102] blk_rsp_i[104] blk_rsp_i[110] blk_rsp_i[114] blk_rsp_i[116]
      blk_rsp_i[124] blk_rsp_i[127] blk_rsp_i[131] dbg_req_i[49]}}
  {input 1255 {extr_req_i[50] extw_req_i[49]}}
  {input 1256 {blk_rsp_i[99] blk_rsp_i[134]}}
  {input 1258 {blk_req_ready_i[0] blk_rsp_i[135]}}
  {input 1259 {cc_req_i[55] cc_req_i[56]}}
  {input 1260 {blk_rsp_i[66]}}
  {input 1261 {blk_rsp_i[0] cc_req_i[57]}}
  {input 1263 {blk_rsp_i[33] cc_req_i[60]}}
  {input 1266 {blk_rsp_i[132] cmp_req_i[0] cmp_req_i[1] cmp_req_i[2] cmp_req_i[3] cmp_req_i[4]
      cmp_req_i[5] cmp_req_i[6] cmp_req_i[7] cmp_req_i[8] cmp_req_i[9] cmp_req_i[10]
      cmp_req_i[11] cmp_req_i[12] cmp_req_i[13] cmp_req_i[14] cmp_req_i[15] cmp_req_i[16]
      cmp_req_i[17] cmp_req_i[18] cmp_req_i[19] cmp_req_i[20] cmp_req_i[21] cmp_req_i[22]
      cmp_req_i[23] cmp_req_i[24] cmp_req_i[25] cmp_req_i[26] cmp_req_i[27] cmp_req_i[28]
      cmp_req_i[29] cmp_req_i[30] cmp_req_i[31] cmp_req_i[32] cmp_req_i[33] cmp_req_i[34]
      cmp_req_i[35] cmp_req_i[36] cmp_req_i[37] cmp_req_i[38] cmp_req_i[39] cmp_req_i[40]
      cmp_req_i[41] cmp_req_i[42] cmp_req_i[43] cmp_req_i[44] cmp_req_i[45] cmp_req_i[46]
      cmp_req_i[47] cmp_req_i[48] cmp_req_i[69] cmp_req_i[70] cmp_req_i[71]}}
  {input 1270 {cc_req_i[68]}}
  {input 1271 {extr_req_valid_i}}
  {input 1275 {cc_req_i[64] extw_req_i[50]}}
  {input 1276 {cc_req_i[66] ccp_req_i[56] dbg_req_i[52] extr_req_i[52]}}
  {input 1277 {cc_req_i[65] ccp_req_i[55]}}
  {input 1278 {ccp_req_i[57]}}
  {input 1280 {cc_req_i[67] ccp_req_i[60]}}
  {input 1281 {extw_req_i[52]}}
  {input 1283 {cc_req_i[58]}}
  {input 1289 {cc_req_i[59]}}
  {input 1291 {cc_req_i[61]}}
  {input 1294 {extw_req_valid_i}}
  {input 1296 {dbg_req_i[46]}}
  {input 1297 {dbg_req_i[42]}}
  {input 1299 {ccp_req_i[64]}}
  {input 1300 {ccp_req_i[53] ccp_req_i[66] ccp_req_valid_i}}
  {input 1301 {ccp_req_i[65] ccp_req_i[68] dbg_req_i[43] dbg_req_i[45]}}
  {input 1302 {dbg_req_i[40] extr_req_i[45]}}
  {input 1303 {dbg_req_i[41]}}
  {input 1304 {ccp_req_i[67] extr_req_i[41] extr_req_i[48]}}
  {input 1305 {dbg_req_i[48] extr_req_i[44] extr_req_i[47]}}
  {input 1306 {ccp_req_i[59] extr_req_i[42]}}
  {input 1307 {extr_req_i[46]}}
  {input 1308 {ccp_req_i[61] dbg_req_i[47] extr_req_i[43] extw_req_i[44] extw_req_i[46]}}
  {input 1309 {dbg_req_i[44] extw_req_i[48]}}
  {input 1310 {extw_req_i[42] extw_req_i[43] extw_req_i[45] extw_req_i[47]}}
  {input 1311 {extr_req_i[40] extw_req_i[40]}}
  {input 1312 {dbg_req_valid_i extw_req_i[41]}}
  {input 1317 {extw_req_i[39]}}
  {input 1323 {extw_req_i[31]}}
  {input 1324 {extw_req_i[0]}}
  {input 1326 {cc_req_i[62]}}
  {input 1328 {cc_req_i[63]}}
  {input 1330 {dbg_req_i[35]}}
  {input 1334 {blk_req_ready_i[6]}}
  {input 1335 {extw_req_i[32] extw_req_i[33] extw_req_i[34] extw_req_i[35]}}
  {input 1343 {ccp_req_i[58] ccp_req_i[62]}}
  {input 1344 {dbg_req_i[38]}}
  {input 1345 {ccp_req_i[63]}}
  {input 1349 {ccp_req_i[52]}}
  {input 1350 {cc_req_i[36] ccp_req_i[54] extw_req_i[1] extw_req_i[2] extw_req_i[3]
      extw_req_i[4] extw_req_i[5] extw_req_i[6] extw_req_i[7] extw_req_i[8] extw_req_i[9]
      extw_req_i[10] extw_req_i[11] extw_req_i[12] extw_req_i[13] extw_req_i[14] extw_req_i[15]
      extw_req_i[16] extw_req_i[17] extw_req_i[18] extw_req_i[19] extw_req_i[20] extw_req_i[21]
      extw_req_i[22] extw_req_i[23] extw_req_i[24] extw_req_i[25] extw_req_i[26] extw_req_i[27]
      extw_req_i[28] extw_req_i[29] extw_req_i[30]}}
  {input 1353 {cc_req_i[52]}}
  {input 1354 {dbg_req_i[34] extr_req_i[39]}}
  {input 1355 {cc_req_i[54]}}
  {input 1357 {cc_req_i[53]}}
  {input 1359 {dbg_req_i[32] dbg_req_i[33]}}
  {input 1361 {cc_req_valid_i}}
  {input 1370 {dbg_req_i[39]}}
  {input 1377 {ccp_req_i[50]}}
  {input 1378 {ccp_req_i[51]}}
  {input 1386 {cc_req_i[51]}}
  {input 1390 {ccp_req_i[49]}}
  {input 1393 {cc_req_i[0] cc_req_i[1] cc_req_i[50] dbg_req_i[37]}}
  {input 1395 {cc_req_i[49]}}
  {input 1400 {ccp_req_i[36] dbg_req_i[0] dbg_req_i[1] dbg_req_i[2] dbg_req_i[3] dbg_req_i[4]
      dbg_req_i[5] dbg_req_i[6] dbg_req_i[7]}}
  {input 1401 {cc_req_i[2] cc_req_i[3] cc_req_i[4]}}
  {input 1406 {ccp_req_i[8] ccp_req_i[10]}}
  {input 1407 {cc_req_i[5] cc_req_i[6] cc_req_i[7] cc_req_i[32] cc_req_i[38] cc_req_i[40]
      cc_req_i[41] cc_req_i[42] cc_req_i[43] ccp_req_i[35]}}
  {input 1408 {cc_req_i[8] cc_req_i[10] cc_req_i[14] cc_req_i[15] ccp_req_i[0] ccp_req_i[1]
      ccp_req_i[2] ccp_req_i[3] ccp_req_i[4] ccp_req_i[5] ccp_req_i[6] ccp_req_i[7]
      ccp_req_i[14] ccp_req_i[15] ccp_req_i[24] ccp_req_i[25]}}
  {input 1409 {cc_req_i[24] cc_req_i[25] cc_req_i[31] cc_req_i[35]}}
  {input 1413 {cc_req_i[33]}}
  {input 1414 {ccp_req_i[16] ccp_req_i[17] ccp_req_i[18] ccp_req_i[19] ccp_req_i[20]
      ccp_req_i[21] ccp_req_i[22] ccp_req_i[23]}}
  {input 1416 {cc_req_i[16] cc_req_i[17] cc_req_i[18] cc_req_i[19] cc_req_i[20] cc_req_i[21]
      cc_req_i[22] cc_req_i[23]}}
  {input 1417 {dbg_req_i[13] dbg_req_i[15]}}
  {input 1418 {ccp_req_i[26] ccp_req_i[27] ccp_req_i[28] ccp_req_i[29] ccp_req_i[30]
      dbg_req_i[8] dbg_req_i[9] dbg_req_i[10] dbg_req_i[11] dbg_req_i[12] dbg_req_i[14]}}
  {input 1419 {dbg_req_i[19] dbg_req_i[21]}}
  {input 1420 {cc_req_i[26] cc_req_i[27] cc_req_i[28] cc_req_i[29] cc_req_i[30] dbg_req_i[27]
      dbg_req_i[29]}}
  {input 1421 {ccp_req_i[31] ccp_req_i[32] ccp_req_i[33] ccp_req_i[38] ccp_req_i[40]
      ccp_req_i[41] ccp_req_i[42] ccp_req_i[43] ccp_req_i[44] ccp_req_i[45] ccp_req_i[46]
      ccp_req_i[47] ccp_req_i[48]}}
  {input 1424 {dbg_req_i[24] dbg_req_i[25] dbg_req_i[26] dbg_req_i[28] dbg_req_i[30]
      dbg_req_i[31]}}
  {input 1426 {ccp_req_i[9] ccp_req_i[11] ccp_req_i[12] ccp_req_i[13]}}
  {input 1427 {cc_req_i[44] cc_req_i[45] cc_req_i[46] cc_req_i[47] cc_req_i[48] dbg_req_i[16]
      dbg_req_i[17] dbg_req_i[18] dbg_req_i[20] dbg_req_i[22] dbg_req_i[23]}}
  {input 1428 {cc_req_i[9] cc_req_i[11] cc_req_i[12] cc_req_i[13]}}
  {input 1431 {ccp_req_i[34]}}
  {input 1433 {cc_req_i[34]}}
  {input 1443 {ccp_req_i[39]}}
  {input 1444 {cc_req_i[39]}}
  {input 1448 {ccp_req_i[37]}}
  {input 1449 {cc_req_i[37]}}
  {output 0 {blk_req_o[16] blk_req_o[17] blk_req_o[18] blk_req_o[19] blk_req_o[20]
      blk_req_o[21] blk_req_o[22] blk_req_o[23] blk_req_o[24] blk_req_o[25] blk_req_o[26]
      blk_req_o[27] blk_req_o[28] blk_req_o[29] blk_req_o[30] blk_req_o[31] blk_req_o[34]
      blk_req_o[35] blk_req_o[37] blk_req_o[38] blk_req_o[49] blk_req_o[50] blk_req_o[51]
      blk_req_o[52] blk_req_o[53] blk_req_o[54] blk_req_o[55] blk_req_o[56] blk_req_o[57]
      blk_req_o[58] blk_req_o[59] blk_req_o[60] blk_req_o[61] blk_req_o[62] blk_req_o[63]
      blk_req_o[64] blk_req_o[65] blk_req_o[66] blk_req_o[67] blk_req_o[68] blk_req_o[111]
      blk_req_o[112] blk_req_o[123] blk_req_o[124] blk_req_o[125] blk_req_o[126] blk_req_o[127]
      blk_req_o[128] blk_req_o[129] blk_req_o[130] blk_req_o[131] blk_req_o[132] blk_req_o[133]
      blk_req_o[134] blk_req_o[135] blk_req_o[136] blk_req_o[137] blk_req_o[138] blk_req_o[139]
      blk_req_o[140] blk_req_o[141] blk_req_o[142] blk_req_o[172] blk_req_o[173] blk_req_o[174]
      blk_req_o[175] blk_req_o[176] blk_req_o[177] blk_req_o[178] blk_req_o[179] blk_req_o[183]
      blk_req_o[185] blk_req_o[186] blk_req_o[197] blk_req_o[198] blk_req_o[199] blk_req_o[200]
      blk_req_o[201] blk_req_o[202] blk_req_o[203] blk_req_o[204] blk_req_o[205] blk_req_o[206]
      blk_req_o[207] blk_req_o[208] blk_req_o[209] blk_req_o[210] blk_req_o[211] blk_req_o[212]
      blk_req_o[213] blk_req_o[214] blk_req_o[215] blk_req_o[216] blk_req_o[217] blk_req_o[218]
      blk_req_o[219] blk_req_o[225] blk_req_o[226] blk_req_o[227] blk_req_o[228] blk_req_o[229]
      blk_req_o[230] blk_req_o[231] blk_req_o[232] blk_req_o[233] blk_req_o[234] blk_req_o[235]
      blk_req_o[236] blk_req_o[237] blk_req_o[238] blk_req_o[239] blk_req_o[240] blk_req_o[241]
      blk_req_o[242] blk_req_o[243] blk_req_o[244] blk_req_o[245] blk_req_o[246] blk_req_o[247]
      blk_req_o[248] blk_req_o[249] blk_req_o[250] blk_req_o[251] blk_req_o[252] blk_req_o[253]
      blk_req_o[255] blk_req_o[256] blk_req_o[257] blk_req_o[259] blk_req_o[260] blk_req_o[271]
      blk_req_o[272] blk_req_o[273] blk_req_o[274] blk_req_o[275] blk_req_o[276] blk_req_o[277]
      blk_req_o[278] blk_req_o[279] blk_req_o[280] blk_req_o[281] blk_req_o[282] blk_req_o[283]
      blk_req_o[284] blk_req_o[285] blk_req_o[286] blk_req_o[287] blk_req_o[288] blk_req_o[289]
      blk_req_o[290] blk_req_o[291] blk_req_o[292] blk_req_o[293] blk_req_o[296] blk_req_o[297]
      blk_req_o[298] blk_req_o[299] blk_req_o[300] blk_req_o[301] blk_req_o[302] blk_req_o[303]
      blk_req_o[304] blk_req_o[305] blk_req_o[306] blk_req_o[307] blk_req_o[308] blk_req_o[309]
      blk_req_o[310] blk_req_o[311] blk_req_o[312] blk_req_o[313] blk_req_o[314] blk_req_o[315]
      blk_req_o[316] blk_req_o[317] blk_req_o[318] blk_req_o[319] blk_req_o[320] blk_req_o[321]
      blk_req_o[322] blk_req_o[323] blk_req_o[324] blk_req_o[325] blk_req_o[326] blk_req_o[327]
      blk_req_o[328] blk_req_o[329] blk_req_o[330] blk_req_o[331] blk_req_o[333] blk_req_o[334]
      blk_req_o[345] blk_req_o[346] blk_req_o[347] blk_req_o[348] blk_req_o[349] blk_req_o[350]
      blk_req_o[351] blk_req_o[352] blk_req_o[353] blk_req_o[354] blk_req_o[355] blk_req_o[356]
      blk_req_o[357] blk_req_o[358] blk_req_o[359] blk_req_o[360] blk_req_o[361] blk_req_o[362]
      blk_req_o[363] blk_req_o[364] blk_req_o[407] blk_req_o[408] blk_req_o[419] blk_req_o[420]
      blk_req_o[421] blk_req_o[422] blk_req_o[423] blk_req_o[424] blk_req_o[425] blk_req_o[426]
      blk_req_o[427] blk_req_o[428] blk_req_o[429] blk_req_o[430] blk_req_o[431] blk_req_o[432]
      blk_req_o[433] blk_req_o[434] blk_req_o[435] blk_req_o[436] blk_req_o[437] blk_req_o[438]
      blk_req_o[439] blk_req_o[440] blk_req_o[441] blk_req_o[442] blk_req_o[443] blk_req_o[481]
      blk_req_o[482] blk_req_o[493] blk_req_o[494] blk_req_o[495] blk_req_o[496] blk_req_o[497]
      blk_req_o[498] blk_req_o[499] blk_req_o[500] blk_req_o[501] blk_req_o[502] blk_req_o[503]
      blk_req_o[504] blk_req_o[505] blk_req_o[506] blk_req_o[507] blk_req_o[508] blk_req_o[509]
      blk_req_o[510] blk_req_o[511] blk_req_o[512] blk_req_o[513] blk_req_o[514] blk_req_o[515]
      blk_req_o[555] blk_req_o[556] blk_req_o[567] blk_req_o[568] blk_req_o[569] blk_req_o[570]
      blk_req_o[571] blk_req_o[572] blk_req_o[573] blk_req_o[574] blk_req_o[575] blk_req_o[576]
      blk_req_o[577] blk_req_o[578] blk_req_o[579] blk_req_o[580] blk_req_o[581] blk_req_o[582]
      blk_req_o[583] blk_req_o[584] blk_req_o[585] blk_req_o[586] blk_req_o[587] blk_req_o[588]
      blk_req_o[589] blk_req_o[590] blk_req_o[591] blk_req_o[605] blk_req_o[606] blk_req_o[607]
      blk_req_o[641] blk_req_o[642] blk_req_o[643] blk_req_o[644] blk_req_o[645] blk_req_o[646]
      blk_req_o[647] blk_req_o[648] blk_req_o[649] blk_req_o[650] blk_req_o[651] blk_req_o[652]
      blk_req_o[653] blk_req_o[654] blk_req_o[655] blk_req_o[656] blk_req_o[657] blk_req_o[658]
      blk_req_o[659] blk_req_o[660] blk_req_o[661] blk_req_o[662] blk_req_o[663] blk_req_o[690]
      blk_req_o[691] blk_req_o[692] blk_req_o[693] blk_req_o[694] blk_req_o[695] blk_req_o[696]
      blk_req_o[697] blk_req_o[701] blk_req_o[703] blk_req_o[704] blk_req_o[715] blk_req_o[716]
      blk_req_o[717] blk_req_o[718] blk_req_o[719] blk_req_o[720] blk_req_o[721] blk_req_o[722]
      blk_req_o[723] blk_req_o[724] blk_req_o[725] blk_req_o[726] blk_req_o[727] blk_req_o[728]
      blk_req_o[729] blk_req_o[730] blk_req_o[731] blk_req_o[732] blk_req_o[733] blk_req_o[734]
      blk_req_o[735] blk_req_o[736] blk_req_o[737] blk_req_o[738] blk_req_o[739] blk_req_o[756]
      blk_req_o[757] blk_req_o[758] blk_req_o[759] blk_req_o[760] blk_req_o[761] blk_req_o[762]
      blk_req_o[763] blk_req_o[764] blk_req_o[765] blk_req_o[766] blk_req_o[767] blk_req_o[768]
      blk_req_o[769] blk_req_o[770] blk_req_o[771] blk_req_o[774] blk_req_o[775] blk_req_o[777]
      blk_req_o[778] blk_req_o[789] blk_req_o[790] blk_req_o[791] blk_req_o[792] blk_req_o[793]
      blk_req_o[794] blk_req_o[795] blk_req_o[796] blk_req_o[797] blk_req_o[798] blk_req_o[799]
      blk_req_o[800] blk_req_o[801] blk_req_o[802] blk_req_o[803] blk_req_o[804] blk_req_o[805]
      blk_req_o[806] blk_req_o[807] blk_req_o[808] blk_req_o[809] blk_req_o[810] blk_req_o[811]
      blk_req_o[814] blk_req_o[815] blk_req_o[816] blk_req_o[817] blk_req_o[818] blk_req_o[819]
      blk_req_o[820] blk_req_o[821] blk_req_o[822] blk_req_o[823] blk_req_o[824] blk_req_o[825]
      blk_req_o[826] blk_req_o[827] blk_req_o[828] blk_req_o[829] blk_req_o[830] blk_req_o[831]
      blk_req_o[832] blk_req_o[833] blk_req_o[834] blk_req_o[835] blk_req_o[836] blk_req_o[837]
      blk_req_o[838] blk_req_o[839] blk_req_o[840] blk_req_o[841] blk_req_o[842] blk_req_o[843]
      blk_req_o[844] blk_req_o[845] blk_req_o[846] blk_req_o[847] blk_req_o[848] blk_req_o[849]
      blk_req_o[850] blk_req_o[851] blk_req_o[852] blk_req_o[853] blk_req_o[854] blk_req_o[855]
      blk_req_o[856] blk_req_o[857] blk_req_o[858] blk_req_o[859] blk_req_o[860] blk_req_o[861]
      blk_req_o[862] blk_req_o[863] blk_req_o[864] blk_req_o[865] blk_req_o[866] blk_req_o[867]
      blk_req_o[868] blk_req_o[869] blk_req_o[870] blk_req_o[871] blk_req_o[872] blk_req_o[873]
      blk_req_o[874] blk_req_o[875] blk_req_o[876] blk_req_o[877] blk_req_o[878] blk_req_o[879]
      blk_req_o[880] blk_req_o[881] blk_req_o[882] blk_req_o[883] blk_req_o[884] blk_req_o[885]
      blk_req_o[886] blk_req_o[887] blk_req_o[888] blk_req_o[889] blk_req_o[890] blk_req_o[891]
      blk_req_o[892] blk_req_o[893] blk_req_o[894] blk_req_o[895] blk_req_o[896] blk_req_o[897]
      blk_req_o[898] blk_req_o[899] blk_req_o[900] blk_req_o[901] blk_req_o[902] blk_req_o[903]
      blk_req_o[904] blk_req_o[905] blk_req_o[906] blk_req_o[907] blk_req_o[908] blk_req_o[909]
      blk_req_o[910] blk_req_o[911] blk_req_o[912] blk_req_o[913] blk_req_o[914] blk_req_o[915]
      blk_req_o[916] blk_req_o[917] blk_req_o[918] blk_req_o[919] blk_req_o[920] blk_req_o[921]
      blk_req_o[922] blk_req_o[923] blk_req_o[924] blk_req_o[925] blk_req_o[926] blk_req_o[927]
      blk_req_o[928] blk_req_o[929] blk_req_o[930] blk_req_o[931] blk_req_o[932] blk_req_o[933]
      blk_req_o[934] blk_req_o[935] blk_req_o[936] blk_req_o[937] blk_req_o[938] blk_req_o[939]
      blk_req_o[940] blk_req_o[941] blk_req_o[942] blk_req_o[943] blk_req_o[944] blk_req_o[945]
      blk_req_o[946] blk_req_o[947] blk_req_o[948] blk_req_o[949] blk_req_o[950] blk_req_o[951]
      blk_req_o[952] blk_req_o[953] blk_req_o[954] blk_req_o[955] blk_req_o[956] blk_req_o[957]
      blk_req_o[958] blk_req_o[959] blk_req_o[960] blk_req_o[961] blk_req_valid_o[11]
      blk_req_valid_o[12] extw_rsp_o[1] extw_rsp_o[2] extw_rsp_o[3] extw_rsp_o[4] extw_rsp_o[5]
      extw_rsp_o[6] extw_rsp_o[7] extw_rsp_o[8] extw_rsp_o[9] extw_rsp_o[10] extw_rsp_o[11]
      extw_rsp_o[12] extw_rsp_o[13] extw_rsp_o[14] extw_rsp_o[15] extw_rsp_o[16] extw_rsp_o[17]
      extw_rsp_o[18] extw_rsp_o[19] extw_rsp_o[20] extw_rsp_o[21] extw_rsp_o[22] extw_rsp_o[23]
      extw_rsp_o[24] extw_rsp_o[25] extw_rsp_o[26] extw_rsp_o[27] extw_rsp_o[28] extw_rsp_o[29]
      extw_rsp_o[30] extw_rsp_o[31] extw_rsp_o[32]}}
  {output 954 {voter_flag_o}}
  {output 1112 {blk_req_o[678] blk_req_o[679] blk_req_o[680] blk_req_o[681]}}
  {output 1114 {blk_req_o[620] blk_req_o[621] blk_req_o[622] blk_req_o[623]}}
  {output 1115 {blk_req_o[608] blk_req_o[609] blk_req_o[610] blk_req_o[611] blk_req_o[612]
      blk_req_o[613] blk_req_o[614] blk_req_o[615] blk_req_o[616] blk_req_o[617] blk_req_o[618]
      blk_req_o[619] blk_req_o[689]}}
  {output 1116 {blk_req_o[373] blk_req_o[374] blk_req_o[375] blk_req_o[376] blk_req_o[377]
      blk_req_o[398] blk_req_o[399] blk_req_o[400] blk_req_o[401] blk_req_o[593]}}
  {output 1117 {blk_req_o[378] blk_req_o[381] blk_req_o[382] blk_req_o[383] blk_req_o[384]
      blk_req_o[385] blk_req_o[386] blk_req_o[387] blk_req_o[388] blk_req_o[389] blk_req_o[390]
      blk_req_o[391] blk_req_o[392] blk_req_o[393] blk_req_o[394] blk_req_o[395] blk_req_o[396]
      blk_req_o[397]}}
  {output 1118 {blk_req_o[370]}}
  {output 1119 {blk_req_o[379]}}
  {output 1128 {blk_req_o[685] blk_req_o[686] blk_req_o[687] blk_req_o[688]}}
  {output 1129 {blk_req_o[592]}}
  {output 1134 {blk_req_o[472] blk_req_o[473] blk_req_o[474] blk_req_o[475] blk_req_o[476]
      blk_req_o[477] blk_req_o[478] blk_req_o[479] blk_req_o[741] blk_req_o[742] blk_req_o[754]
      blk_req_o[755]}}
  {output 1135 {blk_req_o[444] blk_req_o[445] blk_req_o[446] blk_req_o[447] blk_req_o[448]
      blk_req_o[449] blk_req_o[450] blk_req_o[451] blk_req_o[452] blk_req_o[453] blk_req_o[454]
      blk_req_o[455] blk_req_o[456] blk_req_o[457] blk_req_o[458] blk_req_o[459] blk_req_o[460]
      blk_req_o[461] blk_req_o[462] blk_req_o[463] blk_req_o[464] blk_req_o[465] blk_req_o[466]
      blk_req_o[467] blk_req_o[468] blk_req_o[469] blk_req_o[470] blk_req_o[471] blk_req_o[480]
      blk_req_o[667] blk_req_o[668] blk_req_o[669] blk_req_o[670] blk_req_o[671] blk_req_o[672]
      blk_req_o[673] blk_req_o[674] blk_req_o[675] blk_req_o[676] blk_req_o[677] blk_req_o[682]
      blk_req_o[683] blk_req_o[684] blk_req_o[743] blk_req_o[744] blk_req_o[745] blk_req_o[746]
      blk_req_o[749]}}
  {output 1138 {blk_req_o[380]}}
  {output 1140 {blk_req_o[747] blk_req_o[748] blk_req_o[750] blk_req_o[751] blk_req_o[752]
      blk_req_o[753]}}
  {output 1142 {blk_req_o[740]}}
  {output 1148 {blk_req_o[549]}}
  {output 1153 {blk_req_o[15] blk_req_o[224]}}
  {output 1154 {blk_req_o[9] blk_req_o[10] blk_req_o[11] blk_req_o[12] blk_req_o[13]
      blk_req_o[14]}}
  {output 1155 {blk_req_o[222] blk_req_o[223]}}
  {output 1159 {blk_req_o[546] blk_req_o[547]}}
  {output 1160 {blk_req_o[542] blk_req_o[543] blk_req_o[544] blk_req_o[545] blk_req_o[548]}}
  {output 1163 {blk_req_o[666]}}
  {output 1166 {blk_req_o[626] blk_req_o[627]}}
  {output 1169 {blk_req_o[6]}}
  {output 1175 {blk_req_o[365] blk_req_o[366]}}
  {output 1177 {blk_req_o[8]}}
  {output 1183 {blk_req_o[553]}}
  {output 1187 {blk_req_o[531]}}
  {output 1193 {blk_req_o[7]}}
  {output 1196 {blk_req_o[105] blk_req_o[529] blk_req_o[534]}}
  {output 1200 {blk_req_o[772] blk_req_o[773]}}
  {output 1201 {blk_req_o[403]}}
  {output 1203 {blk_req_o[404] blk_req_o[405]}}
  {output 1204 {blk_req_o[371] blk_req_o[372]}}
  {output 1207 {blk_req_o[528]}}
  {output 1210 {blk_req_o[527] blk_req_o[540]}}
  {output 1211 {blk_req_o[368] blk_req_o[533] blk_req_o[604]}}
  {output 1212 {blk_req_o[538]}}
  {output 1213 {blk_req_o[539]}}
  {output 1214 {blk_req_o[332]}}
  {output 1217 {blk_req_o[95]}}
  {output 1219 {blk_req_o[103]}}
  {output 1220 {blk_req_o[88]}}
  {output 1221 {blk_req_o[96] blk_req_o[99] blk_req_o[335] blk_req_o[367]}}
  {output 1222 {blk_req_o[93]}}
  {output 1227 {blk_req_o[254] blk_req_o[258] blk_req_o[295] blk_req_o[603]}}
  {output 1229 {blk_req_o[343] blk_req_o[530] dbg_req_ready_o}}
  {output 1230 {blk_req_o[342] blk_req_o[344] blk_req_o[541]}}
  {output 1231 {blk_req_o[339] blk_req_o[341]}}
  {output 1232 {blk_req_o[294] blk_req_o[402] blk_req_o[526] blk_req_o[776]}}
  {output 1233 {blk_req_o[97] blk_req_o[263] blk_req_o[532]}}
  {output 1235 {blk_req_o[602]}}
  {output 1236 {blk_req_o[601] blk_req_o[700]}}
  {output 1237 {blk_req_o[261] blk_req_o[490]}}
  {output 1238 {blk_req_o[699]}}
  {output 1239 {blk_req_valid_o[6]}}
  {output 1240 {blk_req_o[87] blk_req_o[491] blk_req_o[537]}}
  {output 1241 {blk_req_o[100]}}
  {output 1242 {blk_req_o[89] blk_req_o[488] blk_req_o[535] blk_req_o[536]}}
  {output 1243 {blk_req_o[369] blk_req_o[711] blk_req_o[781]}}
  {output 1246 {blk_req_o[90] blk_req_o[698] blk_req_valid_o[4]}}
  {output 1247 {blk_req_o[104] blk_req_o[812]}}
  {output 1249 {blk_req_o[92]}}
  {output 1252 {extr_rsp_o[1] extr_rsp_o[2] extr_rsp_o[3] extr_rsp_o[4] extr_rsp_o[5]
      extr_rsp_o[6] extr_rsp_o[7] extr_rsp_o[8] extr_rsp_o[9] extr_rsp_o[10] extr_rsp_o[11]
      extr_rsp_o[12] extr_rsp_o[13] extr_rsp_o[14] extr_rsp_o[15] extr_rsp_o[16] extr_rsp_o[17]
      extr_rsp_o[18] extr_rsp_o[19] extr_rsp_o[20] extr_rsp_o[21] extr_rsp_o[22] extr_rsp_o[23]
      extr_rsp_o[24] extr_rsp_o[25] extr_rsp_o[26] extr_rsp_o[27] extr_rsp_o[28] extr_rsp_o[29]
      extr_rsp_o[30] extr_rsp_o[31] extr_rsp_o[32]}}
  {output 1253 {blk_req_o[101]}}
  {output 1256 {blk_req_o[85] blk_req_o[86] blk_req_o[264]}}
  {output 1257 {blk_req_o[340] blk_req_o[706] blk_req_o[708]}}
  {output 1258 {blk_req_o[91] blk_req_o[406] blk_req_o[516]}}
  {output 1259 {blk_req_o[337] blk_req_valid_o[3]}}
  {output 1260 {blk_req_o[336] blk_req_o[338]}}
  {output 1266 {blk_req_o[787]}}
  {output 1267 {blk_req_o[779] blk_req_o[788]}}
  {output 1268 {blk_req_o[492]}}
  {output 1269 {blk_req_o[33] blk_req_o[551] blk_req_o[780] blk_req_o[813]}}
  {output 1270 {blk_req_o[262] blk_req_o[483] blk_req_o[489]}}
  {output 1271 {blk_req_o[598]}}
  {output 1272 {blk_req_o[94] blk_req_o[486] blk_req_o[487] blk_req_o[596]}}
  {output 1273 {blk_req_o[523] blk_req_o[702] dbg_rsp_o[22]}}
  {output 1274 {blk_req_o[1] blk_req_o[485] blk_req_o[600] blk_req_o[707]}}
  {output 1275 {blk_req_o[5] blk_req_o[522] blk_req_o[785]}}
  {output 1276 {blk_req_o[484]}}
  {output 1277 {blk_req_o[521] dbg_rsp_o[1] dbg_rsp_o[27] dbg_rsp_o[31]}}
  {output 1278 {blk_req_o[782] blk_req_o[786] dbg_rsp_o[5]}}
  {output 1279 {dbg_rsp_o[11] dbg_rsp_o[15]}}
  {output 1280 {blk_req_o[78] blk_req_o[783]}}
  {output 1281 {blk_req_o[0] blk_req_o[102] blk_req_o[517] blk_req_o[552] blk_req_o[784]}}
  {output 1282 {blk_req_o[32] blk_req_o[75] dbg_rsp_o[20]}}
  {output 1283 {blk_req_o[269] blk_req_o[594] blk_req_valid_o[5]}}
  {output 1284 {blk_req_o[267] blk_req_o[413] blk_req_o[519] blk_req_o[597]}}
  {output 1285 {blk_req_o[270] blk_req_o[414]}}
  {output 1286 {blk_req_o[520] blk_req_o[705]}}
  {output 1287 {dbg_rsp_o[7]}}
  {output 1288 {blk_req_o[77] blk_req_o[79] blk_req_o[80] blk_req_o[82] dbg_rsp_o[24]}}
  {output 1289 {blk_req_o[268] dbg_rsp_o[18] dbg_rsp_o[21] dbg_rsp_o[29]}}
  {output 1291 {blk_req_o[81] blk_req_o[265] blk_req_o[599]}}
  {output 1292 {blk_req_o[266] dbg_rsp_o[19] dbg_rsp_o[23]}}
  {output 1293 {dbg_rsp_o[17]}}
  {output 1294 {blk_req_valid_o[10]}}
  {output 1295 {blk_req_o[36]}}
  {output 1297 {blk_req_o[3] blk_req_o[4] blk_req_o[595] cmp_rsp_o[0] dbg_rsp_o[9]
      dbg_rsp_o[10] dbg_rsp_o[14] dbg_rsp_o[16]}}
  {output 1298 {dbg_rsp_o[12]}}
  {output 1299 {blk_req_o[2] blk_req_o[98] blk_req_o[409] dbg_rsp_o[28]}}
  {output 1300 {blk_req_o[84]}}
  {output 1301 {dbg_rsp_o[13]}}
  {output 1302 {blk_req_o[625]}}
  {output 1303 {blk_req_o[83] blk_req_o[524] blk_req_o[712] blk_req_valid_o[9]}}
  {output 1304 {blk_req_o[108] dbg_rsp_o[25] dbg_rsp_o[26] dbg_rsp_o[30] dbg_rsp_o[32]}}
  {output 1305 {dbg_rsp_o[2] dbg_rsp_o[3] dbg_rsp_o[4] dbg_rsp_o[6] dbg_rsp_o[8]}}
  {output 1306 {blk_req_o[709]}}
  {output 1307 {blk_req_o[525]}}
  {output 1308 {blk_req_o[710]}}
  {output 1309 {blk_req_o[713] blk_req_o[714]}}
  {output 1314 {blk_req_o[109] blk_req_o[410]}}
  {output 1315 {blk_req_o[415] blk_req_o[416]}}
  {output 1318 {blk_req_o[107]}}
  {output 1321 {blk_req_o[163]}}
  {output 1322 {blk_req_o[157] blk_req_o[162]}}
  {output 1326 {blk_req_o[145]}}
  {output 1330 {blk_req_o[417]}}
  {output 1331 {blk_req_o[74]}}
  {output 1332 {blk_req_o[418]}}
  {output 1333 {blk_req_o[411]}}
  {output 1334 {blk_req_o[412]}}
  {output 1335 {blk_req_o[156]}}
  {output 1336 {extr_req_ready_o}}
  {output 1340 {cmp_rsp_o[1]}}
  {output 1341 {blk_req_o[161]}}
  {output 1343 {blk_req_o[160] cmp_rsp_o[4]}}
  {output 1344 {blk_req_o[76]}}
  {output 1347 {blk_req_o[664] cmp_rsp_o[3] cmp_rsp_o[5] cmp_rsp_o[6]}}
  {output 1350 {blk_req_o[143] cmp_rsp_o[19]}}
  {output 1351 {blk_req_o[146]}}
  {output 1353 {cmp_rsp_o[27]}}
  {output 1354 {blk_req_o[106] blk_req_o[144]}}
  {output 1356 {blk_req_o[158] blk_req_o[624] blk_req_o[631]}}
  {output 1358 {blk_req_valid_o[0]}}
  {output 1359 {extw_req_ready_o}}
  {output 1360 {cmp_rsp_o[11] cmp_rsp_o[28]}}
  {output 1362 {cmp_rsp_o[20]}}
  {output 1363 {blk_req_o[40] blk_req_o[154] blk_req_o[628] blk_req_o[630]}}
  {output 1364 {blk_req_o[629] blk_req_o[632]}}
  {output 1367 {blk_req_o[155] cmp_rsp_o[12] dbg_rsp_valid_o}}
  {output 1368 {blk_req_o[181] cmp_rsp_o[2] cmp_rsp_o[7]}}
  {output 1370 {blk_req_o[110] blk_req_o[665]}}
  {output 1372 {cmp_rsp_o[21] cmp_rsp_o[29]}}
  {output 1374 {blk_req_o[159]}}
  {output 1375 {blk_req_o[635]}}
  {output 1377 {blk_req_o[633] blk_req_o[636]}}
  {output 1378 {cmp_rsp_o[31]}}
  {output 1379 {blk_req_o[634] cmp_rsp_o[10] cmp_rsp_o[14] dbg_rsp_o[0]}}
  {output 1380 {cmp_rsp_o[15] cmp_rsp_o[26] cmp_rsp_o[30]}}
  {output 1381 {blk_req_o[113] blk_req_o[120]}}
  {output 1382 {blk_req_o[637]}}
  {output 1383 {cmp_rsp_o[22]}}
  {output 1384 {blk_req_o[638]}}
  {output 1385 {blk_req_o[147] blk_req_o[153] blk_req_o[639]}}
  {output 1386 {blk_req_o[640]}}
  {output 1387 {blk_req_o[41]}}
  {output 1389 {blk_req_o[44] cmp_rsp_o[25]}}
  {output 1392 {blk_req_o[48]}}
  {output 1393 {blk_req_o[45] blk_req_o[119]}}
  {output 1395 {blk_req_o[116] cmp_rsp_o[18] cmp_rsp_o[23]}}
  {output 1398 {blk_req_o[122]}}
  {output 1399 {blk_req_o[71]}}
  {output 1400 {blk_req_o[121] cmp_rsp_o[13]}}
  {output 1401 {blk_req_o[117] blk_req_o[118]}}
  {output 1402 {blk_req_o[39] blk_req_o[70] blk_req_o[72]}}
  {output 1403 {blk_req_o[46]}}
  {output 1409 {blk_req_o[152]}}
  {output 1410 {blk_req_o[69] blk_req_o[115]}}
  {output 1412 {blk_req_o[114]}}
  {output 1413 {blk_req_o[47] cmp_rsp_o[17] extw_rsp_o[0]}}
  {output 1414 {cmp_rsp_o[9] extr_rsp_o[0]}}
  {output 1415 {blk_req_valid_o[1]}}
  {output 1416 {blk_req_valid_o[8]}}
  {output 1417 {blk_req_o[43]}}
  {output 1418 {cmp_rsp_o[8]}}
  {output 1428 {blk_req_o[182]}}
  {output 1430 {blk_req_o[42] cmp_req_ready_o}}
  {output 1432 {blk_req_o[73] blk_req_o[151]}}
  {output 1440 {ccp_rsp_o[9]}}
  {output 1441 {cmp_rsp_o[24]}}
  {output 1442 {ccp_rsp_o[3]}}
  {output 1443 {ccp_rsp_o[13] ccp_rsp_o[15]}}
  {output 1444 {ccp_rsp_o[1] ccp_rsp_o[6]}}
  {output 1445 {ccp_rsp_o[7]}}
  {output 1446 {ccp_rsp_o[10] ccp_rsp_o[11] ccp_rsp_o[12] ccp_rsp_o[14]}}
  {output 1447 {ccp_rsp_o[2] ccp_rsp_o[4] ccp_rsp_o[5] extr_rsp_valid_o}}
  {output 1449 {cmp_rsp_o[16]}}
  {output 1450 {blk_req_o[170]}}
  {output 1451 {blk_req_o[168]}}
  {output 1452 {blk_req_o[167] cmp_rsp_o[32]}}
  {output 1455 {cc_rsp_o[1] cc_rsp_o[2] cc_rsp_o[3] cc_rsp_o[4] cc_rsp_o[5] cc_rsp_o[6]
      cc_rsp_o[7]}}
  {output 1459 {blk_req_o[150] blk_req_o[165]}}
  {output 1465 {extw_rsp_valid_o}}
  {output 1470 {ccp_rsp_o[20]}}
  {output 1472 {ccp_rsp_o[19]}}
  {output 1474 {ccp_rsp_o[23]}}
  {output 1475 {ccp_rsp_o[17] ccp_rsp_o[18] ccp_rsp_o[21] ccp_rsp_o[22] ccp_rsp_o[26]}}
  {output 1477 {ccp_rsp_o[29]}}
  {output 1478 {blk_req_o[166] ccp_rsp_o[25]}}
  {output 1479 {ccp_rsp_o[31]}}
  {output 1480 {blk_req_o[171] ccp_rsp_o[27]}}
  {output 1481 {blk_req_o[149] blk_req_o[169] ccp_rsp_o[28] ccp_rsp_o[30]}}
  {output 1482 {blk_req_o[164]}}
  {output 1483 {blk_req_o[148]}}
  {output 1486 {cmp_rsp_valid_o}}
  {output 1493 {cc_rsp_o[9] cc_rsp_o[10] cc_rsp_o[11] cc_rsp_o[12] cc_rsp_o[13] cc_rsp_o[14]
      cc_rsp_o[15]}}
  {output 1506 {blk_req_o[180]}}
  {output 1507 {ccp_rsp_o[16]}}
  {output 1509 {blk_req_o[557]}}
  {output 1510 {blk_req_o[558] ccp_rsp_o[8]}}
  {output 1511 {blk_req_o[565]}}
  {output 1512 {blk_req_o[566]}}
  {output 1514 {blk_req_o[518]}}
  {output 1516 {blk_req_o[550] cc_rsp_o[17] cc_rsp_o[18] cc_rsp_o[19] cc_rsp_o[20] cc_rsp_o[21]
      cc_rsp_o[22] cc_rsp_o[23]}}
  {output 1517 {blk_req_o[554]}}
  {output 1523 {ccp_rsp_o[32]}}
  {output 1525 {ccp_rsp_o[24]}}
  {output 1530 {cc_rsp_o[25] cc_rsp_o[27] cc_rsp_o[28] cc_rsp_o[29] cc_rsp_o[30] cc_rsp_o[31]
      ccp_req_ready_o}}
  {output 1531 {cc_rsp_o[26]}}
  {output 1536 {blk_req_o[560]}}
  {output 1537 {blk_req_o[559]}}
  {output 1544 {cc_rsp_o[8]}}
  {output 1546 {blk_req_o[563]}}
  {output 1548 {blk_req_o[564]}}
  {output 1550 {blk_req_o[561] blk_req_o[562]}}
  {output 1551 {blk_req_o[184]}}
  {output 1556 {cc_rsp_o[16]}}
  {output 1559 {blk_req_o[196] blk_req_o[220]}}
  {output 1564 {blk_req_o[195]}}
  {output 1565 {blk_req_o[193]}}
  {output 1569 {cc_rsp_o[24]}}
  {output 1570 {cc_rsp_o[32]}}
  {output 1573 {cc_req_ready_o}}
  {output 1580 {blk_req_o[190]}}
  {output 1581 {blk_req_o[188] blk_req_o[221]}}
  {output 1585 {blk_req_o[189]}}
  {output 1587 {blk_req_o[187]}}
  {output 1588 {blk_req_o[192] blk_req_o[194]}}
  {output 1593 {blk_req_valid_o[2]}}
  {output 1602 {blk_req_o[191]}}
  {output 1610 {blk_req_valid_o[7]}}
  {output 1657 {ccp_rsp_o[0]}}
  {output 1701 {cc_rsp_o[0]}}
  {output 1705 {ccp_rsp_valid_o}}
  {output 1807 {cc_rsp_valid_o}}
}
dict set idscp_budgets idscp_rc_top {
  {input 0 {rb_req_i[37] rb_req_i[38] rb_req_i[49] rb_req_i[50] rb_req_i[51] rb_req_i[52]
      rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56] rb_req_i[57] rb_req_i[58]
      rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62] rb_req_i[63] rb_req_i[64]
      rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68] rb_req_i[69] rb_req_i[70]
      rb_req_i[71] rb_req_i[72] rb_req_i[73]}}
  {input 1166 {rb_req_i[42]}}
  {input 1167 {rb_req_i[41]}}
  {input 1168 {rb_req_i[48]}}
  {input 1170 {rb_req_i[47]}}
  {input 1185 {rb_req_i[45] rb_req_i[46]}}
  {input 1186 {rb_req_i[40]}}
  {input 1201 {rb_req_i[39]}}
  {input 1215 {rb_req_i[44]}}
  {input 1216 {rb_req_i[43]}}
  {input 1217 {rb_req_valid_i}}
  {input 1242 {rb_req_i[36]}}
  {input 1245 {rc_status_i[3]}}
  {input 1253 {rc_status_i[2]}}
  {input 1254 {rc_status_i[8]}}
  {input 1262 {rc_status_i[7]}}
  {input 1268 {rb_req_i[32]}}
  {input 1289 {rc_status_i[0] rc_status_i[5]}}
  {input 1296 {rb_req_i[1] rb_req_i[2]}}
  {input 1297 {rb_req_i[34] rb_req_i[35]}}
  {input 1299 {rb_req_i[33]}}
  {input 1362 {rb_req_i[10]}}
  {input 1381 {rb_req_i[9]}}
  {input 1382 {rb_req_i[0]}}
  {input 1383 {rb_req_i[8] rb_req_i[11] rb_req_i[12] rb_req_i[13] rb_req_i[14] rb_req_i[15]
      rb_req_i[16] rb_req_i[17] rb_req_i[18] rb_req_i[19] rb_req_i[20] rb_req_i[21]
      rb_req_i[22] rb_req_i[23] rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27]}}
  {input 1384 {rb_req_i[3] rb_req_i[4] rb_req_i[5] rb_req_i[6] rb_req_i[7] rb_req_i[28]
      rb_req_i[29] rb_req_i[30] rb_req_i[31]}}
  {input 1667 {rc_status_i[4] rc_status_i[9]}}
  {input 1914 {rc_status_i[1]}}
  {input 1933 {rc_status_i[6]}}
  {output 0 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7] err_o[8]
      err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[50] err_o[51]
      err_o[53] err_o[55] err_o[57] rb_req_ready_o rc_ctrl_o[0] rc_ctrl_o[38] voter_err_o[0]
      voter_err_o[1] voter_err_o[2] voter_err_o[3] voter_err_o[4] voter_err_o[5] voter_err_o[6]
      voter_err_o[7] voter_err_o[8] voter_err_o[9] voter_err_o[10] voter_err_o[11]
      voter_err_o[12] voter_err_o[13] voter_err_o[14] voter_err_o[15] voter_err_o[16]
      voter_err_o[17] voter_err_o[18] voter_err_o[19] voter_err_o[20] voter_err_o[21]
      voter_err_o[22] voter_err_o[23] voter_err_o[24] voter_err_o[25] voter_err_o[26]
      voter_err_o[27] voter_err_o[28] voter_err_o[29] voter_err_o[30] voter_err_o[31]
      voter_err_o[32] voter_err_o[33] voter_err_o[34] voter_err_o[35] voter_err_o[36]
      voter_err_o[37] voter_err_o[38] voter_err_o[39] voter_err_o[40] voter_err_o[41]
      voter_err_o[42] voter_err_o[43] voter_err_o[44] voter_err_o[45] voter_err_o[46]
      voter_err_o[47] voter_err_o[48] voter_err_o[49] voter_err_o[50] voter_err_o[51]
      voter_err_o[52] voter_err_o[53] voter_err_o[54] voter_err_o[55] voter_err_o[56]
      voter_err_o[57]}}
  {output 38 {irq_o}}
  {output 1143 {resv_clear_o[0]}}
  {output 1146 {err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43] err_o[44] err_o[45]
      err_o[46]}}
  {output 1147 {err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25]
      err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34]
      err_o[35] err_o[36] err_o[37]}}
  {output 1148 {resv_clear_o[1]}}
  {output 1153 {err_o[47]}}
  {output 1155 {err_o[48]}}
  {output 1158 {err_o[56]}}
  {output 1159 {err_o[54]}}
  {output 1168 {err_o[16] err_o[17]}}
  {output 1170 {err_o[49]}}
  {output 1174 {err_o[52]}}
  {output 1223 {rc_ctrl_o[19] rc_ctrl_o[63]}}
  {output 1224 {rc_ctrl_o[11] rc_ctrl_o[13] rc_ctrl_o[14] rc_ctrl_o[71]}}
  {output 1225 {rc_ctrl_o[7] rc_ctrl_o[53]}}
  {output 1226 {rc_ctrl_o[17] rc_ctrl_o[27] rc_ctrl_o[52]}}
  {output 1227 {rc_ctrl_o[18]}}
  {output 1228 {rc_ctrl_o[34] rc_ctrl_o[64] rc_ctrl_o[72]}}
  {output 1229 {rc_ctrl_o[4] rc_ctrl_o[5] rc_ctrl_o[12] rc_ctrl_o[15] rc_ctrl_o[16]
      rc_ctrl_o[20] rc_ctrl_o[21] rc_ctrl_o[22] rc_ctrl_o[23] rc_ctrl_o[24] rc_ctrl_o[25]
      rc_ctrl_o[26] rc_ctrl_o[28] rc_ctrl_o[29] rc_ctrl_o[30] rc_ctrl_o[31] rc_ctrl_o[32]
      rc_ctrl_o[33] rc_ctrl_o[50] rc_ctrl_o[51] rc_ctrl_o[54] rc_ctrl_o[55] rc_ctrl_o[57]
      rc_ctrl_o[58] rc_ctrl_o[59] rc_ctrl_o[60] rc_ctrl_o[61] rc_ctrl_o[62] rc_ctrl_o[65]
      rc_ctrl_o[66] rc_ctrl_o[67] rc_ctrl_o[68] rc_ctrl_o[69] rc_ctrl_o[70]}}
  {output 1230 {rc_ctrl_o[8] rc_ctrl_o[9] rc_ctrl_o[10] rc_ctrl_o[48] rc_ctrl_o[49]
      rc_ctrl_o[56]}}
  {output 1231 {rc_ctrl_o[6]}}
  {output 1234 {err_o[58]}}
  {output 1236 {rc_ctrl_o[47]}}
  {output 1240 {rc_ctrl_o[42] rc_ctrl_o[43]}}
  {output 1241 {rc_ctrl_o[46]}}
  {output 1242 {rc_ctrl_o[3]}}
  {output 1244 {voter_err_o[58]}}
  {output 1250 {rc_ctrl_o[41] rc_ctrl_o[44]}}
  {output 1251 {rc_ctrl_o[45]}}
  {output 1301 {rb_rsp_o[13] rb_rsp_o[17]}}
  {output 1302 {rb_rsp_o[0]}}
  {output 1304 {rb_rsp_o[24]}}
  {output 1306 {rb_rsp_o[1] rb_rsp_o[2] rb_rsp_o[7] rb_rsp_o[9] rb_rsp_o[11] rb_rsp_o[15]
      rb_rsp_o[22] rb_rsp_o[23] rb_rsp_o[25] rb_rsp_o[29] rb_rsp_o[31]}}
  {output 1307 {rb_rsp_o[32]}}
  {output 1308 {rb_rsp_o[3]}}
  {output 1309 {rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[6] rb_rsp_o[8] rb_rsp_o[10] rb_rsp_o[12]
      rb_rsp_o[16] rb_rsp_o[20] rb_rsp_o[21] rb_rsp_o[26] rb_rsp_o[28] rb_rsp_o[30]}}
  {output 1310 {rb_rsp_o[14] rb_rsp_o[18] rb_rsp_o[19] rb_rsp_o[27]}}
  {output 1474 {rb_rsp_valid_o}}
  {output 1956 {rc_ctrl_o[35]}}
  {output 1969 {rc_ctrl_o[73]}}
  {output 1985 {rc_ctrl_o[1]}}
  {output 1990 {rc_ctrl_o[39]}}
  {output 1993 {rc_ctrl_o[2]}}
  {output 2007 {rc_ctrl_o[40]}}
  {output 2070 {rc_ctrl_o[36]}}
  {output 2091 {rc_ctrl_o[74]}}
  {output 2153 {rc_ctrl_o[37]}}
  {output 2156 {rc_ctrl_o[75]}}
}
dict set idscp_budgets idscp_ctq_top {
  {input 0 {fp_req_i[0] fp_req_i[1] fp_req_i[2] fp_req_i[3] fp_req_i[4] fp_req_i[5] fp_req_i[6]
      fp_req_i[7] fp_req_i[8] fp_req_i[9] fp_req_i[10] fp_req_i[11] fp_req_i[12] fp_req_i[13]
      fp_req_i[14] fp_req_i[15] fp_req_i[16] fp_req_i[17] fp_req_i[18] fp_req_i[19]
      fp_req_i[20] fp_req_i[21] fp_req_i[22] fp_req_i[23] fp_req_i[24] fp_req_i[25]
      fp_req_i[26] fp_req_i[27] fp_req_i[28] fp_req_i[29] fp_req_i[30] fp_req_i[31]
      fp_req_i[32] fp_req_i[33] fp_req_i[34] fp_req_i[35] fp_req_i[37] fp_req_i[38]
      fp_req_i[48] fp_req_i[49] fp_req_i[50] fp_req_i[51] fp_req_i[52] fp_req_i[53]
      fp_req_i[54] fp_req_i[55] fp_req_i[56] fp_req_i[57] fp_req_i[58] fp_req_i[59]
      fp_req_i[60] fp_req_i[61] fp_req_i[62] fp_req_i[63] fp_req_i[64] fp_req_i[65]
      fp_req_i[66] fp_req_i[67] fp_req_i[68] fp_req_i[72] fp_req_i[73] rb_req_i[37]
      rb_req_i[38] rb_req_i[49] rb_req_i[50] rb_req_i[51] rb_req_i[52] rb_req_i[53]
      rb_req_i[54] rb_req_i[55] rb_req_i[56] rb_req_i[57] rb_req_i[58] rb_req_i[59]
      rb_req_i[60] rb_req_i[61] rb_req_i[62] rb_req_i[63] rb_req_i[64] rb_req_i[65]
      rb_req_i[66] rb_req_i[67] rb_req_i[68] rb_req_i[69] rb_req_i[70] rb_req_i[71]
      rb_req_i[72] rb_req_i[73]}}
  {input 666 {fp_req_i[69]}}
  {input 667 {fp_req_i[70]}}
  {input 670 {fp_req_i[71]}}
  {input 890 {rb_req_valid_i}}
  {input 891 {pop_hart_i[2]}}
  {input 902 {pop_hart_i[0]}}
  {input 909 {pop_hart_i[1]}}
  {input 945 {fp_req_i[44] fp_req_i[47]}}
  {input 946 {fp_req_i[43]}}
  {input 948 {fp_req_i[46]}}
  {input 950 {rb_req_i[43] rb_req_i[44]}}
  {input 951 {fp_req_i[45]}}
  {input 952 {rb_req_i[46]}}
  {input 954 {rb_req_i[45]}}
  {input 963 {rb_req_i[41]}}
  {input 964 {rb_req_i[42]}}
  {input 974 {fp_req_i[40]}}
  {input 975 {fp_req_i[36]}}
  {input 983 {rb_req_i[36]}}
  {input 984 {rb_req_i[32]}}
  {input 986 {rb_req_i[0]}}
  {input 988 {rb_req_i[48]}}
  {input 989 {fp_req_i[39] fp_req_i[42] rb_req_i[47]}}
  {input 990 {fp_req_i[41] rb_req_i[40]}}
  {input 991 {rb_req_i[39]}}
  {input 1017 {fp_req_valid_i}}
  {input 1034 {hart_cancel_i[1]}}
  {input 1037 {hart_cancel_i[0]}}
  {input 1193 {rb_req_i[7]}}
  {input 1197 {rb_req_i[6]}}
  {input 1214 {rb_req_i[2]}}
  {input 1216 {rb_req_i[1]}}
  {input 1219 {rb_req_i[34]}}
  {input 1223 {rb_req_i[3]}}
  {input 1225 {rb_req_i[4]}}
  {input 1227 {rb_req_i[5]}}
  {input 1231 {rb_req_i[33]}}
  {input 1258 {rb_req_i[17] rb_req_i[18]}}
  {input 1260 {rb_req_i[19]}}
  {input 1267 {rb_req_i[14]}}
  {input 1268 {rb_req_i[8]}}
  {input 1270 {rb_req_i[23]}}
  {input 1271 {rb_req_i[12]}}
  {input 1287 {rb_req_i[21]}}
  {input 1288 {rb_req_i[20]}}
  {input 1289 {rb_req_i[15]}}
  {input 1290 {rb_req_i[9] rb_req_i[22]}}
  {input 1293 {rb_req_i[10]}}
  {input 1304 {rb_req_i[11] rb_req_i[16]}}
  {input 1313 {rb_req_i[13]}}
  {input 1317 {rb_req_i[35]}}
  {input 1340 {rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27] rb_req_i[30]}}
  {input 1341 {rb_req_i[28] rb_req_i[29]}}
  {input 1352 {rb_req_i[31]}}
  {input 1411 {pop_valid_i}}
  {output 0 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7] err_o[8]
      err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16] err_o[17]
      err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25] err_o[26]
      err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34] err_o[35]
      err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43] err_o[44]
      err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51] err_o[52] err_o[53]
      err_o[54] err_o[55] err_o[56] err_o[57] fp_wait_o[0] fp_wait_o[1] rb_req_ready_o}}
  {output 35 {handover_irq_o[0] handover_irq_o[1]}}
  {output 43 {done_irq_o}}
  {output 1120 {fp_req_ready_o}}
  {output 1161 {peek_o[71] peek_o[72] peek_o[73] peek_o[74] peek_o[75] peek_o[76] peek_o[77]
      peek_o[78] peek_o[79] peek_o[80] peek_o[81] peek_o[82] peek_o[83] peek_o[84] peek_o[85]
      peek_o[86] peek_o[87] peek_o[88] peek_o[89] peek_o[90]}}
  {output 1164 {peek_o[4] peek_o[5] peek_o[6] peek_o[7] peek_o[8] peek_o[9] peek_o[10]
      peek_o[11] peek_o[12] peek_o[13] peek_o[14] peek_o[15] peek_o[16] peek_o[17] peek_o[18]
      peek_o[19] peek_o[20] peek_o[21] peek_o[22] peek_o[23]}}
  {output 1173 {peek_o[91]}}
  {output 1177 {peek_o[24]}}
  {output 1178 {peek_o[67] peek_o[68] peek_o[69] peek_o[70] peek_o[92] peek_o[93] peek_o[94]
      peek_o[95] peek_o[96] peek_o[97] peek_o[98]}}
  {output 1181 {peek_o[25] peek_o[26] peek_o[27] peek_o[28] peek_o[29] peek_o[30]}}
  {output 1182 {peek_o[0] peek_o[1] peek_o[2] peek_o[3] peek_o[31]}}
  {output 1191 {peek_o[106] peek_o[107] peek_o[108] peek_o[109] peek_o[110] peek_o[111]
      peek_o[112] peek_o[113] peek_o[114] peek_o[115] peek_o[116] peek_o[117] peek_o[118]
      peek_o[119] peek_o[120] peek_o[121] peek_o[122] peek_o[123] peek_o[124] peek_o[125]
      peek_o[126] peek_o[127] peek_o[128] peek_o[129]}}
  {output 1192 {peek_o[99] peek_o[100] peek_o[101] peek_o[102] peek_o[103] peek_o[130]}}
  {output 1193 {peek_o[39] peek_o[40] peek_o[41] peek_o[42] peek_o[43] peek_o[44] peek_o[45]
      peek_o[46] peek_o[47] peek_o[48] peek_o[49] peek_o[50] peek_o[51] peek_o[52] peek_o[53]
      peek_o[54] peek_o[55] peek_o[56] peek_o[57] peek_o[58] peek_o[59] peek_o[60] peek_o[61]
      peek_o[62] peek_o[104] peek_o[105]}}
  {output 1194 {peek_o[32] peek_o[33] peek_o[34] peek_o[35] peek_o[36] peek_o[63]}}
  {output 1195 {peek_o[37] peek_o[38]}}
  {output 1197 {hb_set_o[0]}}
  {output 1203 {hb_set_o[1]}}
  {output 1243 {err_o[58]}}
  {output 1261 {peek_o[66] peek_o[133]}}
  {output 1274 {peek_o[64]}}
  {output 1277 {peek_o[131]}}
  {output 1278 {fp_rsp_o[0]}}
  {output 1291 {peek_o[132]}}
  {output 1302 {rb_rsp_o[14]}}
  {output 1303 {rb_rsp_o[4] rb_rsp_o[27]}}
  {output 1304 {peek_o[65] rb_rsp_o[16]}}
  {output 1305 {rb_rsp_o[6] rb_rsp_o[21]}}
  {output 1306 {rb_rsp_o[18]}}
  {output 1307 {rb_rsp_o[0] rb_rsp_o[2] rb_rsp_o[5] rb_rsp_o[8] rb_rsp_o[10] rb_rsp_o[19]
      rb_rsp_o[26] rb_rsp_o[30] rb_rsp_o[32]}}
  {output 1308 {rb_rsp_o[3] rb_rsp_o[7] rb_rsp_o[13] rb_rsp_o[15] rb_rsp_o[22] rb_rsp_o[28]
      rb_rsp_o[31]}}
  {output 1310 {rb_rsp_o[1] rb_rsp_o[9] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[17] rb_rsp_o[20]
      rb_rsp_o[23] rb_rsp_o[24] rb_rsp_o[25] rb_rsp_o[29]}}
  {output 1331 {fp_rsp_o[4]}}
  {output 1332 {fp_rsp_o[1]}}
  {output 1338 {fp_rsp_o[3] fp_rsp_o[5] fp_rsp_o[6]}}
  {output 1342 {fp_rsp_o[19]}}
  {output 1345 {fp_rsp_o[27]}}
  {output 1351 {fp_rsp_o[11]}}
  {output 1352 {fp_rsp_o[28]}}
  {output 1354 {fp_rsp_o[20]}}
  {output 1356 {fp_rsp_o[12]}}
  {output 1357 {fp_rsp_o[2]}}
  {output 1360 {fp_rsp_o[7] fp_rsp_o[29]}}
  {output 1363 {fp_rsp_o[21]}}
  {output 1367 {fp_rsp_o[10] fp_rsp_o[26]}}
  {output 1368 {fp_rsp_o[15] fp_rsp_o[30]}}
  {output 1370 {fp_rsp_o[31]}}
  {output 1371 {fp_rsp_o[14]}}
  {output 1374 {fp_rsp_o[22]}}
  {output 1380 {fp_rsp_o[25]}}
  {output 1383 {fp_rsp_o[23]}}
  {output 1386 {fp_rsp_o[18]}}
  {output 1389 {fp_rsp_o[13]}}
  {output 1401 {fp_rsp_o[17]}}
  {output 1406 {fp_rsp_o[9]}}
  {output 1409 {fp_rsp_o[8]}}
  {output 1430 {fp_rsp_o[24]}}
  {output 1437 {fp_rsp_o[16]}}
  {output 1440 {fp_rsp_o[32]}}
  {output 1448 {rb_rsp_valid_o}}
  {output 1475 {fp_rsp_o[34]}}
  {output 1484 {fp_rsp_o[33]}}
  {output 1486 {fp_rsp_o[35]}}
  {output 1494 {fp_rsp_valid_o}}
}
dict set idscp_budgets idscp_wdt_top {
  {input 0 {hb_req_i[0] hb_req_i[1] hb_req_i[2] hb_req_i[3] hb_req_i[4] hb_req_i[5] hb_req_i[6]
      hb_req_i[7] hb_req_i[8] hb_req_i[9] hb_req_i[10] hb_req_i[11] hb_req_i[12] hb_req_i[13]
      hb_req_i[14] hb_req_i[15] hb_req_i[16] hb_req_i[17] hb_req_i[18] hb_req_i[19]
      hb_req_i[20] hb_req_i[21] hb_req_i[22] hb_req_i[23] hb_req_i[24] hb_req_i[25]
      hb_req_i[26] hb_req_i[27] hb_req_i[28] hb_req_i[29] hb_req_i[30] hb_req_i[31]
      hb_req_i[32] hb_req_i[33] hb_req_i[34] hb_req_i[35] hb_req_i[37] hb_req_i[38]
      hb_req_i[49] hb_req_i[50] hb_req_i[51] hb_req_i[52] hb_req_i[53] hb_req_i[54]
      hb_req_i[55] hb_req_i[56] hb_req_i[57] hb_req_i[58] hb_req_i[59] hb_req_i[60]
      hb_req_i[61] hb_req_i[62] hb_req_i[63] hb_req_i[64] hb_req_i[65] hb_req_i[66]
      hb_req_i[67] hb_req_i[68] rb_req_i[37] rb_req_i[38] rb_req_i[49] rb_req_i[50]
      rb_req_i[51] rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56]
      rb_req_i[57] rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62]
      rb_req_i[63] rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68]
      rb_req_i[69] rb_req_i[70] rb_req_i[71]}}
  {input 1219 {rb_req_i[73]}}
  {input 1224 {rb_req_i[40]}}
  {input 1226 {rb_req_i[41]}}
  {input 1228 {rb_req_i[42] rb_req_i[43]}}
  {input 1230 {rb_req_i[39] rb_req_i[45]}}
  {input 1232 {rb_req_i[48]}}
  {input 1240 {hb_req_i[40] hb_req_i[42]}}
  {input 1241 {hb_req_i[41]}}
  {input 1242 {rb_req_i[72]}}
  {input 1243 {hb_req_i[44]}}
  {input 1254 {hb_req_valid_i}}
  {input 1257 {hb_req_i[73]}}
  {input 1258 {rb_req_i[44]}}
  {input 1260 {rb_req_i[47]}}
  {input 1261 {rb_req_valid_i}}
  {input 1263 {rb_req_i[46]}}
  {input 1269 {hb_req_i[43] hb_req_i[45]}}
  {input 1270 {hb_req_i[46] hb_req_i[48]}}
  {input 1271 {hb_req_i[47]}}
  {input 1279 {hb_req_i[39] hb_req_i[71]}}
  {input 1286 {hb_req_i[36]}}
  {input 1289 {hb_req_i[72]}}
  {input 1297 {hb_set_i[1]}}
  {input 1303 {hb_set_i[0]}}
  {input 1325 {hb_req_i[69] hb_req_i[70]}}
  {input 1365 {rb_req_i[0] rb_req_i[1] rb_req_i[2] rb_req_i[3] rb_req_i[4] rb_req_i[5]
      rb_req_i[6] rb_req_i[7] rb_req_i[8] rb_req_i[9] rb_req_i[10] rb_req_i[11] rb_req_i[12]
      rb_req_i[13] rb_req_i[14] rb_req_i[15] rb_req_i[16] rb_req_i[17] rb_req_i[18]
      rb_req_i[19] rb_req_i[20] rb_req_i[21] rb_req_i[22] rb_req_i[23] rb_req_i[24]
      rb_req_i[25] rb_req_i[26] rb_req_i[27] rb_req_i[36]}}
  {input 1366 {rb_req_i[28] rb_req_i[29] rb_req_i[30] rb_req_i[31] rb_req_i[32] rb_req_i[33]
      rb_req_i[34] rb_req_i[35]}}
  {output 0 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7] err_o[8]
      err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16] err_o[17]
      err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25] err_o[26]
      err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34] err_o[35]
      err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43] err_o[44]
      err_o[45] err_o[46] err_o[47] err_o[50] err_o[54] err_o[55] err_o[57] hb_req_ready_o
      hb_rsp_o[1] hb_rsp_o[4] hb_rsp_o[5] hb_rsp_o[6] hb_rsp_o[7] hb_rsp_o[8] hb_rsp_o[9]
      hb_rsp_o[10] hb_rsp_o[11] hb_rsp_o[12] hb_rsp_o[13] hb_rsp_o[14] hb_rsp_o[15]
      hb_rsp_o[16] hb_rsp_o[17] hb_rsp_o[18] hb_rsp_o[19] hb_rsp_o[20] hb_rsp_o[21]
      hb_rsp_o[22] hb_rsp_o[23] hb_rsp_o[24] hb_rsp_o[25] hb_rsp_o[26] hb_rsp_o[27]
      hb_rsp_o[28] hb_rsp_o[29] hb_rsp_o[30] hb_rsp_o[31] hb_rsp_o[32] voter_err_o[0]
      voter_err_o[1] voter_err_o[2] voter_err_o[3] voter_err_o[4] voter_err_o[5] voter_err_o[6]
      voter_err_o[7] voter_err_o[8] voter_err_o[9] voter_err_o[10] voter_err_o[11]
      voter_err_o[12] voter_err_o[13] voter_err_o[14] voter_err_o[15] voter_err_o[16]
      voter_err_o[17] voter_err_o[18] voter_err_o[19] voter_err_o[20] voter_err_o[21]
      voter_err_o[22] voter_err_o[23] voter_err_o[24] voter_err_o[25] voter_err_o[26]
      voter_err_o[27] voter_err_o[28] voter_err_o[29] voter_err_o[30] voter_err_o[31]
      voter_err_o[32] voter_err_o[33] voter_err_o[34] voter_err_o[35] voter_err_o[36]
      voter_err_o[37] voter_err_o[38] voter_err_o[39] voter_err_o[40] voter_err_o[41]
      voter_err_o[42] voter_err_o[43] voter_err_o[44] voter_err_o[45] voter_err_o[46]
      voter_err_o[47] voter_err_o[48] voter_err_o[49] voter_err_o[50] voter_err_o[51]
      voter_err_o[52] voter_err_o[53] voter_err_o[54] voter_err_o[55] voter_err_o[56]
      voter_err_o[57]}}
  {output 1161 {timeout_irq_o[0] timeout_irq_o[1]}}
  {output 1166 {rb_req_ready_o}}
  {output 1187 {err_o[56]}}
  {output 1202 {err_o[49] err_o[52]}}
  {output 1204 {err_o[53]}}
  {output 1205 {err_o[51]}}
  {output 1206 {err_o[48]}}
  {output 1234 {hb_rsp_o[0]}}
  {output 1242 {hb_rsp_o[3]}}
  {output 1244 {err_o[58] hb_rsp_o[2]}}
  {output 1246 {voter_err_o[58]}}
  {output 1304 {rb_rsp_o[32]}}
  {output 1305 {rb_rsp_o[0] rb_rsp_o[8]}}
  {output 1306 {rb_rsp_o[16] rb_rsp_o[18]}}
  {output 1307 {rb_rsp_o[6] rb_rsp_o[21] rb_rsp_o[30]}}
  {output 1308 {rb_rsp_o[10]}}
  {output 1309 {rb_rsp_o[9] rb_rsp_o[13] rb_rsp_o[17] rb_rsp_o[19] rb_rsp_o[24] rb_rsp_o[26]
      rb_rsp_o[27]}}
  {output 1310 {rb_rsp_o[3] rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[22] rb_rsp_o[28]}}
  {output 1311 {rb_rsp_o[2] rb_rsp_o[14]}}
  {output 1312 {rb_rsp_o[1] rb_rsp_o[7] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[15] rb_rsp_o[20]
      rb_rsp_o[23] rb_rsp_o[25] rb_rsp_o[29] rb_rsp_o[31]}}
  {output 1374 {hb_rsp_valid_o}}
  {output 1430 {rb_rsp_valid_o}}
}
dict set idscp_budgets idscp_emu_top {
  {input 0 {events_i[236] events_i[237] events_i[238] events_i[239] events_i[240] events_i[241]
      events_i[242] events_i[243] events_i[244] events_i[245] events_i[246] events_i[247]
      events_i[248] events_i[249] events_i[250] events_i[251] events_i[287] events_i[289]
      events_i[290] events_i[291] events_i[293] events_i[298] events_i[300] events_i[301]
      events_i[302] events_i[303] events_i[304] events_i[305] events_i[306] events_i[307]
      events_i[308] events_i[309] events_i[310] events_i[311] events_i[312] events_i[313]
      events_i[346] events_i[347] events_i[348] events_i[350] events_i[351] events_i[352]
      events_i[361] events_i[362] events_i[363] events_i[364] events_i[365] events_i[366]
      events_i[367] events_i[368] events_i[369] events_i[409] events_i[410] events_i[411]
      events_i[420] events_i[421] events_i[422] events_i[423] events_i[424] events_i[425]
      events_i[426] events_i[427] events_i[428] events_i[464] events_i[465] events_i[468]
      events_i[469] events_i[470] events_i[472] events_i[473] events_i[474] events_i[475]
      events_i[476] events_i[477] events_i[478] events_i[479] events_i[480] events_i[481]
      events_i[482] events_i[483] events_i[484] events_i[485] events_i[486] events_i[487]
      events_i[523] events_i[525] events_i[526] events_i[527] events_i[529] events_i[536]
      events_i[537] events_i[538] events_i[539] events_i[540] events_i[541] events_i[542]
      events_i[543] events_i[544] events_i[545] events_i[546] events_i[582] events_i[584]
      events_i[585] events_i[587] events_i[588] events_i[590] events_i[591] events_i[592]
      events_i[593] events_i[594] events_i[595] events_i[596] events_i[597] events_i[598]
      events_i[599] events_i[600] events_i[601] events_i[602] events_i[603] events_i[604]
      events_i[605] events_i[606] events_i[607] events_i[608] events_i[609] events_i[610]
      events_i[611] events_i[612] events_i[613] events_i[614] events_i[615] events_i[616]
      events_i[617] events_i[618] events_i[619] events_i[620] events_i[621] events_i[622]
      events_i[623] events_i[624] events_i[625] events_i[626] events_i[627] events_i[628]
      events_i[629] events_i[630] events_i[631] events_i[632] events_i[633] events_i[634]
      events_i[635] events_i[636] events_i[637] events_i[638] events_i[639] events_i[640]
      events_i[641] events_i[642] events_i[643] events_i[644] events_i[645] events_i[646]
      events_i[647] events_i[649] events_i[650] events_i[651] events_i[652] events_i[653]
      events_i[654] events_i[655] events_i[656] events_i[657] events_i[658] events_i[659]
      events_i[660] events_i[661] events_i[662] events_i[663] events_i[664] events_i[665]
      events_i[666] events_i[667] events_i[668] events_i[669] events_i[670] events_i[671]
      events_i[672] events_i[673] events_i[674] events_i[675] events_i[676] events_i[677]
      events_i[678] events_i[679] events_i[680] events_i[681] events_i[682] events_i[683]
      events_i[684] events_i[685] events_i[686] events_i[687] events_i[688] events_i[689]
      events_i[690] events_i[691] events_i[692] events_i[693] events_i[694] events_i[695]
      events_i[696] events_i[697] events_i[698] events_i[699] events_i[700] events_i[701]
      events_i[702] events_i[703] events_i[704] events_i[705] events_i[706] events_i[719]
      events_i[720] events_i[721] events_i[722] events_i[723] events_i[764] events_i[765]
      events_i[826] events_i[827] events_i[828] events_i[829] events_i[830] events_i[831]
      events_i[832] events_i[833] events_i[834] events_i[835] events_i[836] events_i[837]
      events_i[838] events_i[839] events_i[840] events_i[841] events_i[842] events_i[843]
      events_i[844] events_i[845] events_i[846] events_i[847] events_i[848] events_i[849]
      events_i[850] events_i[851] events_i[852] events_i[853] events_i[854] events_i[855]
      events_i[856] events_i[857] events_i[858] events_i[859] events_i[860] events_i[861]
      events_i[862] events_i[863] events_i[864] events_i[865] events_i[866] events_i[867]
      events_i[868] events_i[869] events_i[870] events_i[871] events_i[872] events_i[873]
      events_i[876] events_i[880] events_i[881] events_i[883] events_i[885] events_i[886]
      events_i[887] events_i[888] events_i[889] events_i[890] events_i[891] events_i[892]
      events_i[893] events_i[894] events_i[895] events_i[896] events_i[897] events_i[898]
      events_i[899] events_i[900] events_i[935] events_i[936] events_i[938] events_i[940]
      events_i[942] events_i[944] events_i[945] events_i[946] events_i[947] events_i[948]
      events_i[949] events_i[950] events_i[951] events_i[952] events_i[953] events_i[954]
      events_i[955] events_i[956] events_i[957] events_i[958] events_i[959] events_i[960]
      events_i[961] events_i[962] events_i[963] events_i[964] events_i[965] events_i[966]
      events_i[967] events_i[968] events_i[969] events_i[970] events_i[971] events_i[972]
      events_i[973] events_i[974] events_i[975] events_i[976] events_i[977] events_i[978]
      events_i[979] events_i[980] events_i[981] events_i[982] events_i[983] events_i[984]
      events_i[985] events_i[986] events_i[987] events_i[988] events_i[989] events_i[990]
      events_i[991] events_i[992] events_i[993] events_i[994] events_i[995] events_i[996]
      events_i[997] events_i[998] events_i[999] events_i[1000] events_i[1001] events_i[1003]
      events_i[1004] events_i[1005] events_i[1006] events_i[1007] events_i[1008] events_i[1009]
      events_i[1010] events_i[1011] events_i[1012] events_i[1013] events_i[1014] events_i[1015]
      events_i[1016] events_i[1017] events_i[1018] events_i[1019] events_i[1020] events_i[1021]
      events_i[1022] events_i[1023] events_i[1024] events_i[1025] events_i[1026] events_i[1027]
      events_i[1028] events_i[1029] events_i[1030] events_i[1031] events_i[1032] events_i[1033]
      events_i[1034] events_i[1035] events_i[1036] events_i[1037] events_i[1038] events_i[1039]
      events_i[1040] events_i[1041] events_i[1042] events_i[1043] events_i[1044] events_i[1045]
      events_i[1046] events_i[1047] events_i[1048] events_i[1049] events_i[1050] events_i[1051]
      events_i[1052] events_i[1053] events_i[1054] events_i[1055] events_i[1056] events_i[1057]
      events_i[1058] events_i[1059] events_i[1060] events_i[1062] events_i[1063] events_i[1064]
      events_i[1065] events_i[1066] events_i[1067] events_i[1068] events_i[1069] events_i[1070]
      events_i[1071] events_i[1072] events_i[1073] events_i[1074] events_i[1075] events_i[1076]
      events_i[1077] events_i[1078] events_i[1079] events_i[1080] events_i[1081] events_i[1082]
      events_i[1083] events_i[1084] events_i[1085] events_i[1086] events_i[1087] events_i[1088]
      events_i[1089] events_i[1090] events_i[1091] events_i[1092] events_i[1093] events_i[1094]
      events_i[1095] events_i[1096] events_i[1097] events_i[1098] events_i[1099] events_i[1100]
      events_i[1101] events_i[1102] events_i[1103] events_i[1104] events_i[1105] events_i[1106]
      events_i[1107] events_i[1108] events_i[1109] events_i[1110] events_i[1111] events_i[1112]
      events_i[1113] events_i[1114] events_i[1115] events_i[1116] events_i[1117] events_i[1118]
      events_i[1119] events_i[1120] events_i[1121] events_i[1122] events_i[1123] events_i[1124]
      events_i[1125] events_i[1126] events_i[1127] events_i[1128] events_i[1129] events_i[1130]
      events_i[1131] events_i[1132] events_i[1133] events_i[1134] events_i[1135] events_i[1136]
      events_i[1137] events_i[1138] events_i[1139] events_i[1140] events_i[1141] events_i[1142]
      events_i[1143] events_i[1144] events_i[1145] events_i[1146] events_i[1147] events_i[1148]
      events_i[1149] events_i[1150] events_i[1151] events_i[1152] events_i[1153] events_i[1154]
      events_i[1155] events_i[1156] events_i[1157] events_i[1158] events_i[1159] events_i[1160]
      events_i[1161] events_i[1162] events_i[1163] events_i[1164] events_i[1165] events_i[1166]
      events_i[1167] events_i[1168] events_i[1169] events_i[1170] events_i[1171] events_i[1172]
      events_i[1173] events_i[1174] events_i[1175] events_i[1176] events_i[1177] events_i[1178]
      events_i[1180] events_i[1181] events_i[1182] events_i[1183] events_i[1184] events_i[1185]
      events_i[1186] events_i[1187] events_i[1188] events_i[1189] events_i[1190] events_i[1191]
      events_i[1192] events_i[1193] events_i[1194] events_i[1195] events_i[1196] events_i[1197]
      events_i[1198] events_i[1199] events_i[1200] events_i[1201] events_i[1202] events_i[1203]
      events_i[1204] events_i[1205] events_i[1206] events_i[1207] events_i[1208] events_i[1209]
      events_i[1210] events_i[1211] events_i[1212] events_i[1213] events_i[1214] events_i[1215]
      events_i[1216] events_i[1217] events_i[1218] events_i[1219] events_i[1220] events_i[1221]
      events_i[1222] events_i[1223] events_i[1224] events_i[1225] events_i[1226] events_i[1227]
      events_i[1228] events_i[1229] events_i[1230] events_i[1231] events_i[1232] events_i[1233]
      events_i[1234] events_i[1235] events_i[1236] events_i[1237] inj_req_i[16] inj_req_i[17]
      inj_req_i[18] inj_req_i[19] inj_req_i[20] inj_req_i[21] inj_req_i[22] inj_req_i[23]
      inj_req_i[24] inj_req_i[25] inj_req_i[26] inj_req_i[27] inj_req_i[28] inj_req_i[29]
      inj_req_i[30] inj_req_i[31] inj_req_i[34] inj_req_i[35] inj_req_i[37] inj_req_i[38]
      inj_req_i[49] inj_req_i[50] inj_req_i[51] inj_req_i[52] inj_req_i[53] inj_req_i[54]
      inj_req_i[55] inj_req_i[56] inj_req_i[57] inj_req_i[58] inj_req_i[59] inj_req_i[60]
      inj_req_i[61] inj_req_i[62] inj_req_i[63] inj_req_i[64] inj_req_i[65] inj_req_i[66]
      inj_req_i[67] inj_req_i[68] inj_req_i[69] inj_req_i[70] inj_req_i[71] rb_req_i[24]
      rb_req_i[25] rb_req_i[26] rb_req_i[27] rb_req_i[28] rb_req_i[29] rb_req_i[30]
      rb_req_i[31] rb_req_i[35] rb_req_i[37] rb_req_i[38] rb_req_i[49] rb_req_i[50]
      rb_req_i[51] rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56]
      rb_req_i[57] rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62]
      rb_req_i[63] rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68]
      rb_req_i[69] rb_req_i[70] rb_req_i[71]}}
  {input 898 {rb_req_i[43]}}
  {input 907 {rb_req_valid_i}}
  {input 912 {rb_req_i[44] rb_req_i[46]}}
  {input 913 {rb_req_i[39]}}
  {input 915 {rb_req_i[41]}}
  {input 919 {rb_req_i[40] rb_req_i[73]}}
  {input 920 {rb_req_i[42]}}
  {input 935 {rb_req_i[45]}}
  {input 936 {rb_req_i[47]}}
  {input 941 {rb_req_i[48] rb_req_i[72]}}
  {input 949 {rb_req_i[36]}}
  {input 994 {rb_req_i[32]}}
  {input 1017 {rb_req_i[0]}}
  {input 1018 {rb_req_i[16]}}
  {input 1019 {rb_req_i[1] rb_req_i[21]}}
  {input 1020 {rb_req_i[23]}}
  {input 1022 {rb_req_i[18]}}
  {input 1041 {rb_req_i[2] rb_req_i[17]}}
  {input 1048 {rb_req_i[19]}}
  {input 1049 {rb_req_i[20]}}
  {input 1050 {rb_req_i[22]}}
  {input 1068 {rb_req_i[3]}}
  {input 1072 {rb_req_i[34]}}
  {input 1091 {rb_req_i[4]}}
  {input 1115 {rb_req_i[5]}}
  {input 1126 {rb_req_i[11]}}
  {input 1132 {rb_req_i[33]}}
  {input 1133 {rb_req_i[7]}}
  {input 1137 {rb_req_i[6]}}
  {input 1144 {rb_req_i[10]}}
  {input 1157 {rb_req_i[12]}}
  {input 1159 {rb_req_i[13]}}
  {input 1165 {rb_req_i[8]}}
  {input 1178 {rb_req_i[9] rb_req_i[14]}}
  {input 1179 {rb_req_i[15]}}
  {input 1186 {events_i[58] events_i[117] events_i[176] events_i[235] events_i[294]
      events_i[353] events_i[412] events_i[589] events_i[825]}}
  {input 1205 {events_i[471] events_i[530]}}
  {input 1206 {inj_req_valid_i}}
  {input 1211 {events_i[766]}}
  {input 1219 {inj_req_i[44]}}
  {input 1220 {inj_req_i[43]}}
  {input 1222 {inj_req_i[42] inj_req_i[46]}}
  {input 1225 {inj_req_i[45]}}
  {input 1231 {events_i[1238] inj_req_i[40] inj_req_i[73]}}
  {input 1233 {inj_req_i[39] inj_req_i[48]}}
  {input 1234 {inj_req_i[47]}}
  {input 1253 {inj_req_i[72]}}
  {input 1254 {events_i[1002]}}
  {input 1256 {events_i[884] events_i[1061]}}
  {input 1257 {events_i[707] events_i[1179] inj_req_i[41]}}
  {input 1260 {events_i[0] events_i[1] events_i[2] events_i[3] events_i[4] events_i[5]
      events_i[6] events_i[7] events_i[8] events_i[9] events_i[10] events_i[11] events_i[12]
      events_i[13] events_i[14] events_i[15] events_i[16] events_i[17] events_i[18]
      events_i[19] events_i[20] events_i[21] events_i[22] events_i[23] events_i[24]
      events_i[25] events_i[26] events_i[27] events_i[28] events_i[29] events_i[30]
      events_i[31] events_i[32] events_i[33] events_i[34] events_i[35] events_i[36]
      events_i[37] events_i[38] events_i[39] events_i[40] events_i[41] events_i[42]
      events_i[43] events_i[44] events_i[45] events_i[46] events_i[47] events_i[48]
      events_i[49] events_i[50] events_i[51] events_i[52] events_i[53] events_i[54]
      events_i[55] events_i[56] events_i[57] events_i[59] events_i[60] events_i[61]
      events_i[62] events_i[63] events_i[64] events_i[65] events_i[66] events_i[67]
      events_i[68] events_i[69] events_i[70] events_i[71] events_i[72] events_i[73]
      events_i[74] events_i[75] events_i[76] events_i[77] events_i[78] events_i[79]
      events_i[80] events_i[81] events_i[82] events_i[83] events_i[84] events_i[85]
      events_i[86] events_i[87] events_i[88] events_i[89] events_i[90] events_i[91]
      events_i[92] events_i[93] events_i[94] events_i[95] events_i[96] events_i[97]
      events_i[98] events_i[99] events_i[100] events_i[101] events_i[102] events_i[103]
      events_i[104] events_i[105] events_i[106] events_i[107] events_i[108] events_i[109]
      events_i[110] events_i[111] events_i[112] events_i[113] events_i[114] events_i[115]
      events_i[116] events_i[118] events_i[119] events_i[120] events_i[121] events_i[122]
      events_i[123] events_i[124] events_i[125] events_i[126] events_i[127] events_i[128]
      events_i[129] events_i[130] events_i[131] events_i[132] events_i[133] events_i[134]
      events_i[135] events_i[136] events_i[137] events_i[138] events_i[139] events_i[140]
      events_i[141] events_i[142] events_i[143] events_i[144] events_i[145] events_i[146]
      events_i[147] events_i[148] events_i[149] events_i[150] events_i[151] events_i[152]
      events_i[153] events_i[154] events_i[155] events_i[156] events_i[157] events_i[158]
      events_i[159] events_i[160] events_i[161] events_i[162] events_i[163] events_i[164]
      events_i[165] events_i[166] events_i[167] events_i[168] events_i[169] events_i[170]
      events_i[171] events_i[172] events_i[173] events_i[174] events_i[175] events_i[177]
      events_i[178] events_i[179] events_i[180] events_i[181] events_i[182] events_i[183]
      events_i[184] events_i[185] events_i[186] events_i[187] events_i[188] events_i[189]
      events_i[190] events_i[191] events_i[192] events_i[193] events_i[194] events_i[195]
      events_i[196] events_i[197] events_i[198] events_i[199] events_i[200] events_i[201]
      events_i[202] events_i[203] events_i[204] events_i[205] events_i[206] events_i[207]
      events_i[208] events_i[209] events_i[210] events_i[211] events_i[212] events_i[213]
      events_i[214] events_i[215] events_i[216] events_i[217] events_i[218] events_i[219]
      events_i[220] events_i[221] events_i[222] events_i[223] events_i[224] events_i[225]
      events_i[226] events_i[227] events_i[228] events_i[229] events_i[230] events_i[231]
      events_i[232] events_i[233] events_i[234] events_i[252] events_i[253] events_i[254]
      events_i[255] events_i[256] events_i[257] events_i[258] events_i[259] events_i[260]
      events_i[261] events_i[262] events_i[263] events_i[264] events_i[265] events_i[266]
      events_i[267] events_i[268] events_i[269] events_i[270] events_i[271] events_i[272]
      events_i[273] events_i[274] events_i[275] events_i[276] events_i[277] events_i[278]
      events_i[279] events_i[280] events_i[281] events_i[282] events_i[283] events_i[284]
      events_i[285] events_i[286] events_i[295] events_i[296] events_i[297] events_i[299]
      events_i[314] events_i[315] events_i[316] events_i[317] events_i[318] events_i[319]
      events_i[320] events_i[321] events_i[322] events_i[323] events_i[324] events_i[325]
      events_i[326] events_i[327] events_i[328] events_i[329] events_i[330] events_i[331]
      events_i[332] events_i[333] events_i[334] events_i[335] events_i[336] events_i[337]
      events_i[338] events_i[339] events_i[340] events_i[341] events_i[342] events_i[343]
      events_i[344] events_i[345] events_i[349] events_i[413] events_i[414] events_i[415]
      events_i[416] events_i[417] events_i[418] events_i[419] events_i[429] events_i[430]
      events_i[431] events_i[432] events_i[433] events_i[434] events_i[435] events_i[436]
      events_i[437] events_i[438] events_i[439] events_i[440] events_i[441] events_i[442]
      events_i[443] events_i[444] events_i[445] events_i[446] events_i[447] events_i[448]
      events_i[449] events_i[450] events_i[451] events_i[452] events_i[453] events_i[454]
      events_i[455] events_i[456] events_i[457] events_i[458] events_i[459] events_i[460]
      events_i[461] events_i[462] events_i[463] events_i[488] events_i[489] events_i[490]
      events_i[491] events_i[492] events_i[493] events_i[494] events_i[495] events_i[496]
      events_i[497] events_i[498] events_i[499] events_i[500] events_i[501] events_i[502]
      events_i[503] events_i[504] events_i[505] events_i[506] events_i[507] events_i[508]
      events_i[509] events_i[510] events_i[511] events_i[512] events_i[513] events_i[514]
      events_i[515] events_i[516] events_i[517] events_i[518] events_i[519] events_i[520]
      events_i[521] events_i[522] events_i[531] events_i[532] events_i[533] events_i[534]
      events_i[535] events_i[708] events_i[709] events_i[710] events_i[711] events_i[712]
      events_i[713] events_i[714] events_i[715] events_i[716] events_i[717] events_i[718]
      events_i[724] events_i[725] events_i[726] events_i[727] events_i[728] events_i[729]
      events_i[730] events_i[731] events_i[732] events_i[733] events_i[734] events_i[735]
      events_i[736] events_i[737] events_i[738] events_i[739] events_i[740] events_i[741]
      events_i[742] events_i[743] events_i[744] events_i[745] events_i[746] events_i[747]
      events_i[748] events_i[749] events_i[750] events_i[751] events_i[752] events_i[753]
      events_i[754] events_i[755] events_i[756] events_i[757] events_i[758] events_i[759]
      events_i[767] events_i[768] events_i[769] events_i[770] events_i[771] events_i[772]
      events_i[773] events_i[774] events_i[775] events_i[776] events_i[777] events_i[778]
      events_i[779] events_i[780] events_i[781] events_i[782] events_i[783] events_i[784]
      events_i[785] events_i[786] events_i[787] events_i[788] events_i[789] events_i[790]
      events_i[791] events_i[792] events_i[793] events_i[794] events_i[795] events_i[796]
      events_i[797] events_i[798] events_i[799] events_i[800] events_i[801] events_i[802]
      events_i[803] events_i[804] events_i[805] events_i[806] events_i[807] events_i[808]
      events_i[809] events_i[810] events_i[811] events_i[812] events_i[813] events_i[814]
      events_i[815] events_i[816] events_i[817] events_i[818] events_i[819] events_i[820]
      events_i[821] events_i[822] events_i[823] events_i[824]}}
  {input 1261 {events_i[288] events_i[354] events_i[355] events_i[356] events_i[357]
      events_i[358] events_i[359] events_i[360] events_i[370] events_i[371] events_i[372]
      events_i[373] events_i[374] events_i[375] events_i[376] events_i[377] events_i[378]
      events_i[379] events_i[380] events_i[381] events_i[382] events_i[383] events_i[384]
      events_i[385] events_i[386] events_i[387] events_i[388] events_i[389] events_i[390]
      events_i[391] events_i[392] events_i[393] events_i[394] events_i[395] events_i[396]
      events_i[397] events_i[398] events_i[399] events_i[400] events_i[401] events_i[402]
      events_i[403] events_i[404] events_i[405] events_i[583] events_i[648]}}
  {input 1262 {events_i[466] events_i[524]}}
  {input 1264 {events_i[760]}}
  {input 1265 {events_i[407]}}
  {input 1266 {events_i[943]}}
  {input 1267 {events_i[406]}}
  {input 1268 {inj_req_i[36]}}
  {input 1275 {inj_done_i[5]}}
  {input 1277 {events_i[292] events_i[547] events_i[548] events_i[549] events_i[550]
      events_i[551] events_i[552] events_i[553] events_i[554] events_i[555] events_i[556]
      events_i[557] events_i[558] events_i[559] events_i[560] events_i[561] events_i[562]
      events_i[563] events_i[564] events_i[565] events_i[566] events_i[567] events_i[568]
      events_i[569] events_i[570] events_i[571] events_i[572] events_i[573] events_i[574]
      events_i[575] events_i[576] events_i[577] events_i[578] events_i[579] events_i[580]
      events_i[581] events_i[586] inj_done_i[6]}}
  {input 1280 {events_i[467]}}
  {input 1281 {events_i[528]}}
  {input 1282 {events_i[408]}}
  {input 1286 {events_i[761] events_i[762] events_i[763]}}
  {input 1294 {events_i[874]}}
  {input 1295 {events_i[877]}}
  {input 1296 {events_i[879]}}
  {input 1298 {events_i[875] events_i[878]}}
  {input 1300 {inj_done_i[8] inj_req_i[32] inj_req_i[33]}}
  {input 1302 {inj_done_i[7]}}
  {input 1313 {events_i[882]}}
  {input 1326 {events_i[937]}}
  {input 1330 {events_i[934]}}
  {input 1332 {events_i[901] events_i[902]}}
  {input 1341 {events_i[939]}}
  {input 1342 {events_i[941]}}
  {input 1345 {events_i[933]}}
  {input 1347 {events_i[932]}}
  {input 1353 {events_i[903] events_i[904] events_i[905] events_i[906] events_i[907]
      events_i[908] events_i[909] events_i[910] events_i[911] events_i[912] events_i[913]
      events_i[914] events_i[915] events_i[916] events_i[917] events_i[918] events_i[919]
      events_i[920] events_i[921] events_i[922]}}
  {input 1354 {events_i[923] events_i[924] events_i[925] events_i[926] events_i[927]
      events_i[928] events_i[929] events_i[930] events_i[931]}}
  {input 1358 {inj_req_i[0]}}
  {input 1360 {inj_req_i[7] inj_req_i[8] inj_req_i[10] inj_req_i[11] inj_req_i[12]
      inj_req_i[13]}}
  {input 1365 {inj_req_i[3] inj_req_i[4] inj_req_i[5] inj_req_i[6] inj_req_i[9]}}
  {input 1366 {inj_req_i[1] inj_req_i[2] inj_req_i[14] inj_req_i[15]}}
  {input 1741 {inj_done_i[3]}}
  {input 1785 {inj_done_i[4]}}
  {input 2118 {inj_done_i[1]}}
  {input 2122 {inj_done_i[2]}}
  {input 2210 {inj_done_i[0]}}
  {output 0 {inj_req_ready_o inj_rsp_o[17] inj_rsp_o[18] inj_rsp_o[19] inj_rsp_o[20]
      inj_rsp_o[21] inj_rsp_o[22] inj_rsp_o[23] inj_rsp_o[24] inj_rsp_o[25] inj_rsp_o[26]
      inj_rsp_o[27] inj_rsp_o[28] inj_rsp_o[29] inj_rsp_o[30] inj_rsp_o[31] inj_rsp_o[32]
      rb_req_ready_o voter_err_o[0] voter_err_o[1] voter_err_o[2] voter_err_o[3] voter_err_o[4]
      voter_err_o[5] voter_err_o[6] voter_err_o[7] voter_err_o[8] voter_err_o[9]
      voter_err_o[10] voter_err_o[11] voter_err_o[12] voter_err_o[13] voter_err_o[14]
      voter_err_o[15] voter_err_o[16] voter_err_o[17] voter_err_o[18] voter_err_o[19]
      voter_err_o[20] voter_err_o[21] voter_err_o[22] voter_err_o[23] voter_err_o[24]
      voter_err_o[25] voter_err_o[26] voter_err_o[27] voter_err_o[28] voter_err_o[29]
      voter_err_o[30] voter_err_o[31] voter_err_o[32] voter_err_o[33] voter_err_o[34]
      voter_err_o[35] voter_err_o[36] voter_err_o[37] voter_err_o[38] voter_err_o[39]
      voter_err_o[40] voter_err_o[41] voter_err_o[42] voter_err_o[43] voter_err_o[44]
      voter_err_o[45] voter_err_o[46] voter_err_o[47] voter_err_o[48] voter_err_o[49]
      voter_err_o[50] voter_err_o[51] voter_err_o[52] voter_err_o[53] voter_err_o[54]
      voter_err_o[55] voter_err_o[56] voter_err_o[57] voter_err_o[58]}}
  {output 40 {irq_o}}
  {output 750 {err_fatal_o err_uncorrected_o}}
  {output 1240 {rb_rsp_o[0]}}
  {output 1259 {rb_rsp_o[8] rb_rsp_o[13] rb_rsp_o[27] rb_rsp_o[28] rb_rsp_o[30] rb_rsp_o[32]}}
  {output 1261 {rb_rsp_o[17]}}
  {output 1264 {rb_rsp_o[2] rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[6] rb_rsp_o[7] rb_rsp_o[9]
      rb_rsp_o[11] rb_rsp_o[19] rb_rsp_o[20] rb_rsp_o[21] rb_rsp_o[22] rb_rsp_o[23]
      rb_rsp_o[24] rb_rsp_o[25] rb_rsp_o[26] rb_rsp_o[29] rb_rsp_o[31]}}
  {output 1265 {rb_rsp_o[1] rb_rsp_o[3] rb_rsp_o[10] rb_rsp_o[12] rb_rsp_o[14] rb_rsp_o[15]
      rb_rsp_o[16] rb_rsp_o[18]}}
  {output 1277 {inj_o[127]}}
  {output 1280 {inj_o[143]}}
  {output 1285 {inj_rsp_o[0]}}
  {output 1290 {inj_o[104]}}
  {output 1297 {inj_o[105] inj_o[106]}}
  {output 1298 {inj_o[97]}}
  {output 1299 {inj_o[99]}}
  {output 1300 {inj_o[98]}}
  {output 1301 {inj_o[103]}}
  {output 1303 {inj_rsp_o[13]}}
  {output 1304 {inj_rsp_o[5] inj_rsp_o[8] inj_rsp_o[10] inj_rsp_o[16]}}
  {output 1305 {inj_rsp_o[12] inj_rsp_o[15]}}
  {output 1306 {inj_o[109] inj_o[110]}}
  {output 1307 {inj_rsp_o[2] inj_rsp_o[14]}}
  {output 1308 {inj_o[62] inj_o[108]}}
  {output 1310 {inj_rsp_o[1] inj_rsp_o[4] inj_rsp_o[7] inj_rsp_o[9]}}
  {output 1311 {inj_o[100] inj_rsp_o[3]}}
  {output 1312 {inj_rsp_o[6] inj_rsp_o[11]}}
  {output 1313 {inj_o[126]}}
  {output 1314 {inj_o[132]}}
  {output 1315 {inj_o[96] inj_o[101]}}
  {output 1316 {inj_o[48] inj_o[102] inj_o[107] inj_o[122]}}
  {output 1317 {inj_o[121]}}
  {output 1318 {inj_o[137] inj_o[138]}}
  {output 1319 {inj_o[59]}}
  {output 1320 {inj_o[117]}}
  {output 1323 {inj_o[49] inj_o[60] inj_o[73] inj_o[111]}}
  {output 1325 {inj_o[55] inj_o[115]}}
  {output 1326 {inj_o[118] inj_o[135] inj_o[136]}}
  {output 1327 {inj_o[78]}}
  {output 1329 {inj_o[123] inj_o[139]}}
  {output 1330 {inj_o[114]}}
  {output 1331 {inj_o[64] inj_o[112] inj_o[119] inj_o[120]}}
  {output 1332 {inj_o[61]}}
  {output 1333 {inj_o[68]}}
  {output 1335 {inj_o[71] inj_o[116]}}
  {output 1336 {inj_o[65] inj_o[129] inj_o[141]}}
  {output 1337 {inj_o[134]}}
  {output 1338 {inj_o[140] inj_o[142]}}
  {output 1340 {inj_o[52] inj_o[69] inj_o[72]}}
  {output 1341 {inj_o[53] inj_o[70] inj_o[113]}}
  {output 1342 {inj_o[130]}}
  {output 1343 {inj_o[50] inj_o[51] inj_o[124]}}
  {output 1344 {inj_o[77] inj_o[131]}}
  {output 1346 {inj_o[74] inj_o[75] inj_o[125]}}
  {output 1348 {inj_o[133]}}
  {output 1350 {inj_o[67] inj_o[76]}}
  {output 1351 {inj_o[54]}}
  {output 1353 {inj_o[56]}}
  {output 1354 {inj_o[57] inj_o[66]}}
  {output 1356 {inj_o[58] inj_o[95]}}
  {output 1366 {inj_o[128]}}
  {output 1369 {inj_o[82]}}
  {output 1373 {inj_o[83]}}
  {output 1374 {inj_o[81]}}
  {output 1375 {inj_o[90]}}
  {output 1379 {inj_o[87]}}
  {output 1381 {inj_o[88]}}
  {output 1383 {rb_rsp_valid_o}}
  {output 1396 {inj_o[89]}}
  {output 1398 {inj_o[80]}}
  {output 1401 {inj_o[94]}}
  {output 1403 {inj_o[85] inj_o[91]}}
  {output 1404 {inj_o[84]}}
  {output 1407 {inj_o[86]}}
  {output 1408 {inj_o[92]}}
  {output 1412 {inj_o[93]}}
  {output 1417 {inj_o[2]}}
  {output 1419 {inj_o[3]}}
  {output 1420 {inj_o[10]}}
  {output 1422 {inj_o[12]}}
  {output 1423 {inj_o[26] inj_o[37]}}
  {output 1424 {inj_o[9]}}
  {output 1426 {inj_o[44]}}
  {output 1427 {inj_o[11]}}
  {output 1428 {inj_o[42] inj_o[46]}}
  {output 1430 {inj_o[5] inj_o[33] inj_o[35]}}
  {output 1432 {inj_o[16] inj_o[23]}}
  {output 1433 {inj_o[14] inj_o[25]}}
  {output 1434 {inj_o[41] inj_o[43]}}
  {output 1437 {inj_o[4] inj_o[45]}}
  {output 1438 {inj_o[1] inj_o[6] inj_o[13] inj_o[36]}}
  {output 1440 {inj_o[40]}}
  {output 1441 {inj_o[39]}}
  {output 1442 {inj_o[28]}}
  {output 1443 {inj_rsp_valid_o}}
  {output 1444 {inj_o[38]}}
  {output 1446 {inj_o[32]}}
  {output 1447 {inj_o[0]}}
  {output 1448 {inj_o[18]}}
  {output 1450 {inj_o[27]}}
  {output 1451 {inj_o[8] inj_o[17] inj_o[34]}}
  {output 1452 {inj_o[7] inj_o[21] inj_o[30]}}
  {output 1455 {inj_o[24]}}
  {output 1457 {inj_o[19]}}
  {output 1461 {inj_o[29]}}
  {output 1462 {inj_o[20]}}
  {output 1466 {inj_o[22]}}
  {output 1650 {inj_o[63]}}
  {output 1664 {inj_o[79]}}
  {output 1713 {inj_o[15]}}
  {output 1716 {inj_o[31]}}
  {output 1720 {inj_o[47]}}
}
dict set idscp_budgets idscp_intc_top {
  {input 0 {rb_req_i[16] rb_req_i[17] rb_req_i[18] rb_req_i[19] rb_req_i[20] rb_req_i[21]
      rb_req_i[22] rb_req_i[23] rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27]
      rb_req_i[28] rb_req_i[29] rb_req_i[30] rb_req_i[31] rb_req_i[34] rb_req_i[35]
      rb_req_i[37] rb_req_i[38] rb_req_i[49] rb_req_i[50] rb_req_i[51] rb_req_i[52]
      rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56] rb_req_i[57] rb_req_i[58]
      rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62] rb_req_i[63] rb_req_i[64]
      rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68] tmr_req_i[37] tmr_req_i[38]
      tmr_req_i[49] tmr_req_i[50] tmr_req_i[51] tmr_req_i[52] tmr_req_i[53] tmr_req_i[54]
      tmr_req_i[55] tmr_req_i[56] tmr_req_i[57] tmr_req_i[58] tmr_req_i[59] tmr_req_i[60]
      tmr_req_i[61] tmr_req_i[62] tmr_req_i[63] tmr_req_i[64] tmr_req_i[65] tmr_req_i[66]
      tmr_req_i[67] tmr_req_i[68]}}
  {input 1068 {rb_req_i[73]}}
  {input 1070 {rb_req_i[42]}}
  {input 1083 {rb_req_i[43]}}
  {input 1085 {tmr_req_valid_i}}
  {input 1087 {rb_req_i[47]}}
  {input 1088 {tmr_req_i[40]}}
  {input 1090 {rb_req_i[69] tmr_req_i[41]}}
  {input 1097 {rb_req_i[46]}}
  {input 1098 {rb_req_i[39] rb_req_i[70] rb_req_i[72]}}
  {input 1099 {tmr_req_i[43] tmr_req_i[44]}}
  {input 1100 {tmr_req_i[47]}}
  {input 1101 {rb_req_i[71]}}
  {input 1102 {tmr_req_i[48]}}
  {input 1105 {tmr_req_i[42]}}
  {input 1107 {rb_req_i[45] tmr_req_i[45]}}
  {input 1108 {rb_req_i[48]}}
  {input 1111 {rb_req_i[44]}}
  {input 1113 {rb_req_i[41]}}
  {input 1115 {tmr_req_i[73]}}
  {input 1119 {tmr_req_i[39] tmr_req_i[46]}}
  {input 1130 {tmr_req_i[36]}}
  {input 1137 {rb_req_i[40]}}
  {input 1142 {rb_req_valid_i}}
  {input 1146 {tmr_req_i[32] tmr_req_i[70]}}
  {input 1149 {tmr_req_i[72]}}
  {input 1150 {tmr_req_i[69]}}
  {input 1156 {tmr_req_i[2]}}
  {input 1169 {tmr_req_i[0]}}
  {input 1174 {tmr_req_i[71]}}
  {input 1182 {tmr_req_i[33]}}
  {input 1186 {tmr_req_i[35]}}
  {input 1196 {tmr_req_i[34]}}
  {input 1197 {tmr_req_i[9]}}
  {input 1200 {tmr_req_i[10]}}
  {input 1201 {rb_req_i[2] tmr_req_i[24]}}
  {input 1203 {rb_req_i[3] rb_req_i[4]}}
  {input 1205 {rb_req_i[36]}}
  {input 1209 {tmr_req_i[7]}}
  {input 1212 {tmr_req_i[3] tmr_req_i[5] tmr_req_i[6] tmr_req_i[8]}}
  {input 1218 {rb_req_i[32] tmr_req_i[1]}}
  {input 1219 {rb_req_i[0] tmr_req_i[28]}}
  {input 1220 {tmr_req_i[4]}}
  {input 1225 {rb_req_i[5]}}
  {input 1226 {rb_req_i[1]}}
  {input 1228 {tmr_req_i[20]}}
  {input 1231 {rb_req_i[33]}}
  {input 1242 {tmr_req_i[17]}}
  {input 1244 {tmr_req_i[11] tmr_req_i[12]}}
  {input 1247 {tmr_req_i[27]}}
  {input 1251 {tmr_req_i[18]}}
  {input 1253 {tmr_req_i[30]}}
  {input 1254 {tmr_req_i[16]}}
  {input 1258 {tmr_req_i[15]}}
  {input 1259 {tmr_req_i[26]}}
  {input 1260 {tmr_req_i[13]}}
  {input 1262 {bus_err_i[1] bus_err_i[2]}}
  {input 1267 {tmr_req_i[23]}}
  {input 1278 {tmr_req_i[19]}}
  {input 1279 {tmr_req_i[22] tmr_req_i[25]}}
  {input 1280 {tmr_req_i[14]}}
  {input 1281 {tmr_req_i[29]}}
  {input 1283 {tmr_req_i[21]}}
  {input 1304 {tmr_req_i[31]}}
  {input 1307 {rb_req_i[7]}}
  {input 1323 {rb_req_i[8]}}
  {input 1331 {rb_req_i[6]}}
  {input 1339 {bus_err_i[0]}}
  {input 1346 {rb_req_i[9] rb_req_i[10] rb_req_i[11] rb_req_i[12] rb_req_i[13] rb_req_i[14]}}
  {input 1347 {rb_req_i[15]}}
  {output 0 {tmr_req_ready_o voter_err_o[0] voter_err_o[1] voter_err_o[2] voter_err_o[3]
      voter_err_o[4] voter_err_o[5] voter_err_o[6] voter_err_o[7] voter_err_o[8] voter_err_o[9]
      voter_err_o[10] voter_err_o[11] voter_err_o[12] voter_err_o[13] voter_err_o[14]
      voter_err_o[15] voter_err_o[16] voter_err_o[17] voter_err_o[18] voter_err_o[19]
      voter_err_o[20] voter_err_o[21] voter_err_o[22] voter_err_o[23] voter_err_o[24]
      voter_err_o[25] voter_err_o[26] voter_err_o[27] voter_err_o[28] voter_err_o[29]
      voter_err_o[30] voter_err_o[31] voter_err_o[32] voter_err_o[33] voter_err_o[34]
      voter_err_o[35] voter_err_o[36] voter_err_o[37] voter_err_o[38] voter_err_o[39]
      voter_err_o[40] voter_err_o[41] voter_err_o[42] voter_err_o[43] voter_err_o[44]
      voter_err_o[45] voter_err_o[46] voter_err_o[47] voter_err_o[48] voter_err_o[49]
      voter_err_o[50] voter_err_o[51] voter_err_o[52] voter_err_o[53] voter_err_o[54]
      voter_err_o[55] voter_err_o[56] voter_err_o[57]}}
  {output 33 {msip_o[1] msip_o[2] mtip_o[1] mtip_o[2]}}
  {output 35 {msip_o[0] mtip_o[0]}}
  {output 36 {meip_o[1] meip_o[2]}}
  {output 37 {bus_err_irq_o[1] bus_err_irq_o[2]}}
  {output 39 {bus_err_irq_o[0]}}
  {output 40 {meip_o[0]}}
  {output 1237 {tmr_rsp_o[0]}}
  {output 1239 {rb_rsp_o[0]}}
  {output 1242 {rb_req_ready_o}}
  {output 1243 {voter_err_o[58]}}
  {output 1248 {rb_rsp_o[7] rb_rsp_o[22] rb_rsp_o[27]}}
  {output 1251 {rb_rsp_o[9]}}
  {output 1254 {rb_rsp_o[1] rb_rsp_o[2] rb_rsp_o[3] rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[6]
      rb_rsp_o[8] rb_rsp_o[10] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[13] rb_rsp_o[14] rb_rsp_o[15]
      rb_rsp_o[16] rb_rsp_o[17] rb_rsp_o[18] rb_rsp_o[19] rb_rsp_o[20] rb_rsp_o[21]
      rb_rsp_o[23] rb_rsp_o[24] rb_rsp_o[25] rb_rsp_o[26] rb_rsp_o[28] rb_rsp_o[29]
      rb_rsp_o[30] rb_rsp_o[31] rb_rsp_o[32]}}
  {output 1258 {tmr_rsp_o[11] tmr_rsp_o[18] tmr_rsp_o[21]}}
  {output 1260 {tmr_rsp_o[1] tmr_rsp_o[3] tmr_rsp_o[4] tmr_rsp_o[16] tmr_rsp_o[29]}}
  {output 1263 {tmr_rsp_o[2] tmr_rsp_o[5] tmr_rsp_o[6] tmr_rsp_o[7] tmr_rsp_o[8] tmr_rsp_o[9]
      tmr_rsp_o[10] tmr_rsp_o[12] tmr_rsp_o[13] tmr_rsp_o[14] tmr_rsp_o[15] tmr_rsp_o[17]
      tmr_rsp_o[19] tmr_rsp_o[20] tmr_rsp_o[22] tmr_rsp_o[23] tmr_rsp_o[24] tmr_rsp_o[25]
      tmr_rsp_o[26] tmr_rsp_o[27] tmr_rsp_o[28] tmr_rsp_o[30] tmr_rsp_o[31]}}
  {output 1264 {tmr_rsp_o[32]}}
  {output 1364 {tmr_rsp_valid_o}}
  {output 1377 {rb_rsp_valid_o}}
  {output 1388 {mtime_o[49]}}
  {output 1389 {mtime_o[11]}}
  {output 1391 {mtime_o[51]}}
  {output 1395 {mtime_o[4] mtime_o[25]}}
  {output 1402 {mtime_o[50]}}
  {output 1403 {mtime_o[38]}}
  {output 1406 {mtime_o[6] mtime_o[28]}}
  {output 1407 {mtime_o[17] mtime_o[58]}}
  {output 1410 {mtime_o[56]}}
  {output 1411 {mtime_o[57]}}
  {output 1412 {mtime_o[24]}}
  {output 1413 {mtime_o[60]}}
  {output 1416 {mtime_o[10]}}
  {output 1417 {mtime_o[19] mtime_o[20] mtime_o[45]}}
  {output 1419 {mtime_o[26] mtime_o[40] mtime_o[43] mtime_o[52]}}
  {output 1420 {mtime_o[18]}}
  {output 1421 {mtime_o[8]}}
  {output 1422 {mtime_o[55]}}
  {output 1423 {mtime_o[23]}}
  {output 1424 {mtime_o[36]}}
  {output 1425 {mtime_o[37] mtime_o[48]}}
  {output 1428 {mtime_o[42]}}
  {output 1429 {mtime_o[30] mtime_o[32]}}
  {output 1430 {mtime_o[16]}}
  {output 1432 {mtime_o[47]}}
  {output 1433 {mtime_o[41] mtime_o[46]}}
  {output 1435 {mtime_o[3] mtime_o[12] mtime_o[13] mtime_o[27]}}
  {output 1436 {mtime_o[15] mtime_o[31]}}
  {output 1438 {mtime_o[0] mtime_o[14]}}
  {output 1439 {mtime_o[21]}}
  {output 1440 {mtime_o[9]}}
  {output 1441 {mtime_o[22] mtime_o[59]}}
  {output 1443 {mtime_o[2] mtime_o[44]}}
  {output 1444 {mtime_o[35]}}
  {output 1445 {mtime_o[5] mtime_o[7] mtime_o[53]}}
  {output 1448 {mtime_o[54]}}
  {output 1450 {mtime_o[63]}}
  {output 1452 {mtime_o[39]}}
  {output 1453 {mtime_o[29]}}
  {output 1456 {mtime_o[1]}}
  {output 1459 {mtime_o[34]}}
  {output 1467 {mtime_o[62]}}
  {output 1470 {mtime_o[33]}}
  {output 1472 {mtime_o[61]}}
}
dict set idscp_budgets idscp_rb_status {
  {input 0 {dc_maint_busy_i rb_req_i[3] rb_req_i[4] rb_req_i[5] rb_req_i[6] rb_req_i[7]
      rb_req_i[8] rb_req_i[9] rb_req_i[10] rb_req_i[11] rb_req_i[12] rb_req_i[13] rb_req_i[14]
      rb_req_i[15] rb_req_i[16] rb_req_i[17] rb_req_i[18] rb_req_i[19] rb_req_i[20]
      rb_req_i[21] rb_req_i[22] rb_req_i[23] rb_req_i[24] rb_req_i[25] rb_req_i[26]
      rb_req_i[27] rb_req_i[28] rb_req_i[29] rb_req_i[30] rb_req_i[31] rb_req_i[33]
      rb_req_i[34] rb_req_i[35] rb_req_i[37] rb_req_i[38] rb_req_i[49] rb_req_i[50]
      rb_req_i[51] rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56]
      rb_req_i[57] rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62]
      rb_req_i[63] rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68]
      rb_req_i[69] rb_req_i[70] rb_req_i[71]}}
  {input 1208 {rb_req_i[44]}}
  {input 1209 {rb_req_i[43]}}
  {input 1211 {rb_req_i[46]}}
  {input 1215 {rb_req_i[48]}}
  {input 1216 {rb_req_i[45]}}
  {input 1217 {rb_req_i[47]}}
  {input 1230 {rb_req_i[40]}}
  {input 1231 {tcm_init_done_i}}
  {input 1241 {rb_req_valid_i}}
  {input 1244 {rb_req_i[42]}}
  {input 1259 {voter_count_i[3]}}
  {input 1263 {rb_req_i[39]}}
  {input 1267 {rb_req_i[41]}}
  {input 1268 {rb_req_i[72]}}
  {input 1273 {rb_req_i[32] rb_req_i[36] rb_req_i[73]}}
  {input 1280 {voter_count_i[0]}}
  {input 1282 {voter_count_i[1]}}
  {input 1284 {voter_count_i[9] voter_count_i[16]}}
  {input 1285 {voter_count_i[15] voter_count_i[20] voter_count_i[22] voter_count_i[29]
      voter_count_i[30]}}
  {input 1286 {voter_count_i[5] voter_count_i[6] voter_count_i[8] voter_count_i[11]
      voter_count_i[28] voter_count_i[31]}}
  {input 1287 {voter_count_i[4] voter_count_i[10] voter_count_i[14] voter_count_i[19]
      voter_count_i[21] voter_count_i[23] voter_count_i[25]}}
  {input 1288 {voter_count_i[2] voter_count_i[13]}}
  {input 1289 {voter_count_i[12] voter_count_i[17]}}
  {input 1290 {voter_count_i[26]}}
  {input 1292 {voter_count_i[27]}}
  {input 1293 {voter_count_i[7]}}
  {input 1294 {voter_count_i[24]}}
  {input 1302 {voter_count_i[18]}}
  {input 1345 {rb_req_i[0] rb_req_i[1]}}
  {input 1347 {rb_req_i[2]}}
  {input 1546 {fabric_voter_flag_i}}
  {input 1665 {ic_check_busy_i}}
  {output 0 {dc_clean_all_o dc_flush_all_o dc_scrub_enable_o dc_scrub_period_o[0]
      dc_scrub_period_o[1] dc_scrub_period_o[2] dc_scrub_period_o[3] dc_scrub_period_o[4]
      dc_scrub_period_o[5] dc_scrub_period_o[6] dc_scrub_period_o[7] dc_scrub_period_o[8]
      dc_scrub_period_o[9] dc_scrub_period_o[10] dc_scrub_period_o[11] dc_scrub_period_o[12]
      dc_scrub_period_o[13] dc_scrub_period_o[14] dc_scrub_period_o[15] rb_req_ready_o
      voter_err_o[0] voter_err_o[1] voter_err_o[2] voter_err_o[3] voter_err_o[4] voter_err_o[5]
      voter_err_o[6] voter_err_o[7] voter_err_o[8] voter_err_o[9] voter_err_o[10]
      voter_err_o[11] voter_err_o[12] voter_err_o[13] voter_err_o[14] voter_err_o[15]
      voter_err_o[16] voter_err_o[17] voter_err_o[18] voter_err_o[19] voter_err_o[20]
      voter_err_o[21] voter_err_o[22] voter_err_o[23] voter_err_o[24] voter_err_o[25]
      voter_err_o[26] voter_err_o[27] voter_err_o[28] voter_err_o[29] voter_err_o[30]
      voter_err_o[31] voter_err_o[32] voter_err_o[33] voter_err_o[34] voter_err_o[35]
      voter_err_o[36] voter_err_o[37] voter_err_o[38] voter_err_o[39] voter_err_o[40]
      voter_err_o[41] voter_err_o[42] voter_err_o[43] voter_err_o[44] voter_err_o[45]
      voter_err_o[46] voter_err_o[47] voter_err_o[48] voter_err_o[49] voter_err_o[50]
      voter_err_o[51] voter_err_o[52] voter_err_o[53] voter_err_o[54] voter_err_o[55]
      voter_err_o[56] voter_err_o[57]}}
  {output 1187 {ic_enable_o}}
  {output 1244 {rb_rsp_o[0]}}
  {output 1246 {rb_rsp_o[3] rb_rsp_o[5] rb_rsp_o[11] rb_rsp_o[15] rb_rsp_o[17] rb_rsp_o[25]
      rb_rsp_o[28] rb_rsp_o[32]}}
  {output 1247 {rb_rsp_o[10] rb_rsp_o[19] rb_rsp_o[20] rb_rsp_o[24]}}
  {output 1253 {rb_rsp_o[1] rb_rsp_o[2] rb_rsp_o[6] rb_rsp_o[7] rb_rsp_o[8] rb_rsp_o[9]
      rb_rsp_o[12] rb_rsp_o[13] rb_rsp_o[14] rb_rsp_o[16] rb_rsp_o[18] rb_rsp_o[21]
      rb_rsp_o[22] rb_rsp_o[23] rb_rsp_o[26] rb_rsp_o[27] rb_rsp_o[29] rb_rsp_o[30]
      rb_rsp_o[31]}}
  {output 1255 {rb_rsp_o[4]}}
  {output 1269 {voter_err_o[58]}}
  {output 1366 {rb_rsp_valid_o}}
  {output 1598 {dc_enable_o prefetch_enable_o}}
  {output 1601 {dc_invalidate_o}}
  {output 1612 {ic_check_o}}
  {output 1704 {ic_invalidate_o}}
}
dict set idscp_budgets idscp_axim_top {
  {input 0 {rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27] rb_req_i[28] rb_req_i[29]
      rb_req_i[30] rb_req_i[31] rb_req_i[35] rb_req_i[37] rb_req_i[38] rb_req_i[49]
      rb_req_i[50] rb_req_i[51] rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55]
      rb_req_i[56] rb_req_i[57] rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61]
      rb_req_i[62] rb_req_i[63] rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67]
      rb_req_i[68] rb_req_i[69] rb_req_i[70] rb_req_i[71] rb_req_i[72] rb_req_i[73] req_i[0]
      req_i[1] req_i[2] req_i[3] req_i[4] req_i[5] req_i[6] req_i[7] req_i[8] req_i[9]
      req_i[10] req_i[11] req_i[12] req_i[13] req_i[14] req_i[15] req_i[16] req_i[17] req_i[18]
      req_i[19] req_i[20] req_i[21] req_i[22] req_i[23] req_i[24] req_i[25] req_i[26] req_i[27]
      req_i[28] req_i[29] req_i[30] req_i[31] req_i[32] req_i[33] req_i[34] req_i[35] req_i[36]
      req_i[37] req_i[38] req_i[39] req_i[40] req_i[41] req_i[42] req_i[43] req_i[44] req_i[45]
      req_i[46] req_i[47] req_i[48] req_i[49] req_i[50] req_i[51] req_i[52] req_i[53] req_i[54]
      req_i[55] req_i[56] req_i[57] req_i[58] req_i[59] req_i[60] req_i[61] req_i[62] req_i[63]
      req_i[64] req_i[65] req_i[66] req_i[67] req_i[68] req_i[69] req_i[70] req_i[71] req_i[72]
      req_i[73] req_i[74] req_i[76] req_i[77] req_i[78] req_i[79] req_i[80] req_i[81] req_i[82]
      req_i[112] req_i[113] req_i[114] req_i[115] req_i[116] req_i[117] req_i[118] req_i[119]
      req_i[120] req_i[121] req_i[122] req_i[123] req_i[196] req_i[200] req_i[234] req_i[235]
      req_i[236] req_i[237] req_i[238] req_i[239] req_i[240] req_i[241] req_i[242] req_i[243]
      req_i[244] req_i[245] req_i[246] req_i[247] req_i[248] req_i[249] req_i[250] req_i[251]
      req_i[252] req_i[253] req_i[254] req_i[255] req_i[256] req_i[257] req_i[258] req_i[259]
      req_i[260] req_i[261] req_i[262] req_i[263] req_i[264] req_i[265] req_i[266] req_i[267]
      req_i[268] req_i[269] req_i[270] req_i[271] req_i[272] req_i[273] req_i[274] req_i[275]
      req_i[276] req_i[277] req_i[278] req_i[279] req_i[280] req_i[281] req_i[282] req_i[283]
      req_i[284] req_i[285] req_i[286] req_i[287] req_i[288] req_i[289] req_i[290] req_i[291]
      req_i[292] req_i[293] req_i[294] req_i[295] req_i[296] req_i[297] req_i[298] req_i[299]
      req_i[300] req_i[301] req_i[302] req_i[303] req_i[304] req_i[305] req_i[306] req_i[307]
      req_i[308] req_i[309] req_i[310] req_i[311] req_i[312] req_i[313] req_i[314] req_i[315]
      req_i[316] req_i[317] req_i[318] req_i[319] req_i[320] req_i[321] req_i[323] req_i[324]
      req_i[325] req_i[326] req_i[357] req_i[363] req_i[364] req_i[365] req_i[366] req_i[367]
      req_i[368] req_i[369] req_i[370] req_i[371] req_i[372] req_i[373] req_i[374] req_i[375]
      req_i[376] req_i[377] req_i[378] req_i[379] req_i[380] req_i[381] req_i[382] req_i[383]
      req_i[384] req_i[385] req_i[386] req_i[387] req_i[388] req_i[389] req_i[390] req_i[391]
      req_i[392] req_i[393] req_i[394] req_i[395] req_i[396] req_i[397] req_i[398] req_i[399]
      req_i[400] req_i[401] req_i[402] req_i[403] req_i[404] req_i[405] req_i[406] req_i[407]
      req_i[408] req_i[409] req_i[410] req_i[411] req_i[412] req_i[413] req_i[414] req_i[415]
      req_i[416] req_i[417] req_i[418] req_i[419] req_i[420] req_i[421] req_i[422] req_i[423]
      req_i[424] req_i[425] req_i[426] req_i[427] req_i[428] req_i[429] req_i[430] req_i[431]
      req_i[432] req_i[433] req_i[434] req_i[435] req_i[436] req_i[437] req_i[438] req_i[439]
      req_i[440] req_i[441] req_i[442] req_i[443] req_i[444] req_i[445] req_i[446] req_i[447]
      req_i[448] req_i[479] req_i[485] req_i[486] req_i[487] req_i[488] req_i[489] req_i[562]
      req_i[563] req_i[566] req_i[567] req_i[607] req_i[608] req_i[609] req_i[610] req_i[611]
      req_i[612] req_i[613] req_i[614] req_i[615] req_i[616] req_i[617] req_i[618] req_i[619]
      req_i[620] req_i[621] req_i[622] req_i[623] req_i[624] req_i[625] req_i[626] req_i[627]
      req_i[628] req_i[629] req_i[630] req_i[631] req_i[632] req_i[633] req_i[634] req_i[635]
      req_i[636] req_i[637] req_i[638] req_i[639] req_i[640] req_i[641] req_i[642] req_i[643]
      req_i[644] req_i[645] req_i[646] req_i[647] req_i[648] req_i[649] req_i[650] req_i[651]
      req_i[652] req_i[653] req_i[654] req_i[655] req_i[656] req_i[657] req_i[658] req_i[659]
      req_i[660] req_i[661] req_i[662] req_i[663] req_i[664] req_i[665] req_i[666] req_i[667]
      req_i[668] req_i[669] req_i[670] req_i[671] req_i[672] req_i[673] req_i[674] req_i[675]
      req_i[676] req_i[677] req_i[678] req_i[679] req_i[680] req_i[681] req_i[682] req_i[683]
      req_i[684] req_i[685] req_i[688] req_i[689] req_i[722] req_i[723] req_i[729] req_i[730]
      req_i[731] req_i[732] req_i[733] req_i[806] req_i[807] req_i[810] req_i[844] req_i[845]
      req_i[846] req_i[847] req_i[848] req_i[849] req_i[850] req_i[851] req_i[852] req_i[853]
      req_i[854] req_i[855] req_i[856] req_i[857] req_i[858] req_i[859] req_i[860] req_i[861]
      req_i[862] req_i[863] req_i[864] req_i[865] req_i[866] req_i[867] req_i[868] req_i[869]
      req_i[870] req_i[871] req_i[872] req_i[873] req_i[874] req_i[875] req_i[876] req_i[877]
      req_i[878] req_i[879] req_i[880] req_i[881] req_i[882] req_i[883] req_i[884] req_i[885]
      req_i[886] req_i[887] req_i[888] req_i[889] req_i[890] req_i[891] req_i[892] req_i[893]
      req_i[894] req_i[895] req_i[896] req_i[897] req_i[898] req_i[899] req_i[900] req_i[901]
      req_i[902] req_i[903] req_i[904] req_i[905] req_i[906] req_i[907] req_i[908] req_i[909]
      req_i[910] req_i[911] req_i[912] req_i[913] req_i[914] req_i[915] req_i[916] req_i[917]
      req_i[918] req_i[919] req_i[920] req_i[921] req_i[922] req_i[923] req_i[924] req_i[925]
      req_i[926] req_i[927] req_i[928] req_i[929] req_i[930] req_i[931] req_i[932] req_i[933]
      req_i[934] req_i[935] req_i[936] req_i[937] req_i[938] req_i[939] req_i[940] req_i[941]
      req_i[942] req_i[943] req_i[944] req_i[945] req_i[946] req_i[947] req_i[948] req_i[949]
      req_i[950] req_i[951] req_i[952] req_i[953] req_i[954] req_i[955] req_i[956] req_i[957]
      req_i[958] req_i[959] req_i[960] req_i[961] req_i[962] req_i[963] req_i[964] req_i[965]
      req_i[966] req_i[967] req_i[968] req_i[969] req_i[970] req_i[971] req_i[972] req_i[973]
      req_i[974] req_i[975] req_valid_i[7]}}
  {input 504 {req_i[727]}}
  {input 505 {req_i[726]}}
  {input 506 {req_i[725]}}
  {input 517 {req_i[724] req_i[728]}}
  {input 570 {req_i[718]}}
  {input 591 {req_i[719]}}
  {input 607 {req_i[721]}}
  {input 614 {req_i[720]}}
  {input 623 {req_i[484]}}
  {input 626 {req_i[481]}}
  {input 636 {req_valid_i[5]}}
  {input 652 {req_valid_i[3]}}
  {input 654 {req_i[478]}}
  {input 655 {req_i[480] req_i[483]}}
  {input 656 {req_i[482]}}
  {input 688 {req_valid_i[6]}}
  {input 700 {req_i[360]}}
  {input 724 {req_i[474] req_valid_i[2]}}
  {input 726 {req_i[477]}}
  {input 735 {req_i[361]}}
  {input 736 {req_i[362]}}
  {input 742 {req_i[475]}}
  {input 746 {req_i[358]}}
  {input 747 {req_i[359]}}
  {input 750 {m_ar_ready_i m_aw_ready_i m_b_i[0] m_b_i[1] m_b_i[2] m_b_i[3] m_b_i[4] m_b_i[5]
      m_b_i[6] m_b_i[7] m_b_i[8] m_b_i[9] m_b_i[10] m_b_i[11] m_b_valid_i m_r_i[0] m_r_i[1]
      m_r_i[2] m_r_i[3] m_r_i[4] m_r_i[5] m_r_i[6] m_r_i[7] m_r_i[8] m_r_i[9] m_r_i[10]
      m_r_i[11] m_r_i[12] m_r_i[13] m_r_i[14] m_r_i[15] m_r_i[16] m_r_i[17] m_r_i[18] m_r_i[19]
      m_r_i[20] m_r_i[21] m_r_i[22] m_r_i[23] m_r_i[24] m_r_i[25] m_r_i[26] m_r_i[27] m_r_i[28]
      m_r_i[29] m_r_i[30] m_r_i[31] m_r_i[32] m_r_i[33] m_r_i[34] m_r_i[35] m_r_i[36] m_r_i[37]
      m_r_i[38] m_r_i[39] m_r_i[40] m_r_i[41] m_r_i[42] m_r_i[43] m_r_i[44] m_r_i[45] m_r_i[46]
      m_r_i[47] m_r_i[48] m_r_i[49] m_r_i[50] m_r_i[51] m_r_i[52] m_r_i[53] m_r_i[54] m_r_i[55]
      m_r_i[56] m_r_i[57] m_r_i[58] m_r_i[59] m_r_i[60] m_r_i[61] m_r_i[62] m_r_i[63] m_r_i[64]
      m_r_i[65] m_r_i[66] m_r_i[67] m_r_i[68] m_r_i[69] m_r_i[70] m_r_i[71] m_r_i[72] m_r_i[73]
      m_r_i[74] m_r_i[75] m_r_i[76] m_r_i[77] m_r_valid_i m_w_ready_i req_i[476]}}
  {input 762 {req_i[356]}}
  {input 808 {req_i[600] req_i[601]}}
  {input 815 {req_i[352]}}
  {input 827 {req_valid_i[4]}}
  {input 833 {req_i[353]}}
  {input 834 {req_i[603]}}
  {input 835 {req_i[602]}}
  {input 838 {req_i[605]}}
  {input 839 {req_i[604] req_i[606]}}
  {input 841 {req_i[355]}}
  {input 851 {req_i[354]}}
  {input 877 {req_valid_i[1]}}
  {input 887 {req_i[596]}}
  {input 920 {req_i[597]}}
  {input 927 {req_i[598]}}
  {input 929 {req_i[599]}}
  {input 992 {req_valid_i[0]}}
  {input 1188 {req_i[843]}}
  {input 1189 {req_i[690] req_i[691] req_i[692] req_i[693] req_i[694] req_i[695] req_i[696]
      req_i[697] req_i[698] req_i[699] req_i[700] req_i[701] req_i[702] req_i[703] req_i[704]
      req_i[705] req_i[706] req_i[707] req_i[708] req_i[709] req_i[710] req_i[711] req_i[712]
      req_i[713] req_i[714] req_i[715] req_i[716] req_i[717] req_i[841]}}
  {input 1191 {rb_req_i[47] rb_req_i[48] req_i[840]}}
  {input 1192 {rb_req_i[44]}}
  {input 1194 {rb_req_i[43] req_i[842]}}
  {input 1197 {rb_req_i[46] rb_req_valid_i}}
  {input 1198 {req_i[811]}}
  {input 1207 {req_i[817]}}
  {input 1208 {req_i[821]}}
  {input 1210 {req_i[825]}}
  {input 1211 {req_i[815] req_i[818] req_i[820] req_i[839]}}
  {input 1212 {req_i[835]}}
  {input 1213 {req_i[816] req_i[827]}}
  {input 1214 {rb_req_i[39]}}
  {input 1215 {req_i[823] req_i[826] req_i[832]}}
  {input 1216 {req_i[822] req_i[824] req_i[834]}}
  {input 1217 {req_i[829]}}
  {input 1218 {req_i[819] req_i[828] req_i[837]}}
  {input 1219 {req_i[836] req_i[838]}}
  {input 1220 {req_i[831]}}
  {input 1221 {req_i[833]}}
  {input 1222 {req_i[830]}}
  {input 1226 {rb_req_i[41]}}
  {input 1227 {rb_req_i[36]}}
  {input 1230 {req_i[201]}}
  {input 1243 {rb_req_i[40] rb_req_i[42]}}
  {input 1244 {req_i[686] req_i[687]}}
  {input 1246 {req_i[809]}}
  {input 1247 {req_i[808]}}
  {input 1248 {req_i[813]}}
  {input 1254 {rb_req_i[32]}}
  {input 1257 {rb_req_i[45]}}
  {input 1262 {rb_req_i[33]}}
  {input 1263 {req_i[202]}}
  {input 1264 {rb_req_i[34]}}
  {input 1265 {req_i[205] req_i[207] req_i[222] req_i[223]}}
  {input 1267 {req_i[208]}}
  {input 1268 {req_i[209] req_i[210] req_i[211] req_i[212] req_i[214]}}
  {input 1269 {req_i[199]}}
  {input 1270 {req_i[203] req_i[204] req_i[215] req_i[216] req_i[221] req_i[226]}}
  {input 1271 {req_i[217] req_i[225] req_i[227] req_i[228] req_i[229]}}
  {input 1272 {req_i[198] req_i[231] req_i[233]}}
  {input 1273 {req_i[213] req_i[224]}}
  {input 1274 {req_i[230] req_i[232]}}
  {input 1275 {req_i[206] req_i[218] req_i[220]}}
  {input 1278 {req_i[164] req_i[165] req_i[166] req_i[167] req_i[168] req_i[170]}}
  {input 1279 {req_i[814]}}
  {input 1280 {req_i[135] req_i[136] req_i[219]}}
  {input 1281 {req_i[134] req_i[138] req_i[139] req_i[450]}}
  {input 1285 {req_i[169] req_i[171]}}
  {input 1287 {req_i[137]}}
  {input 1288 {req_i[132] req_i[133]}}
  {input 1294 {req_i[451]}}
  {input 1301 {req_i[812]}}
  {input 1307 {req_i[322] req_i[449] req_i[452] req_i[453] req_i[454] req_i[455] req_i[456]
      req_i[457] req_i[458] req_i[459] req_i[460] req_i[461] req_i[462] req_i[463] req_i[464]
      req_i[465] req_i[466] req_i[467] req_i[468] req_i[469] req_i[470] req_i[471] req_i[472]
      req_i[473]}}
  {input 1313 {req_i[197]}}
  {input 1330 {req_i[741]}}
  {input 1333 {req_i[737]}}
  {input 1335 {req_i[736] req_i[740]}}
  {input 1336 {req_i[734]}}
  {input 1337 {rb_req_i[0]}}
  {input 1338 {req_i[327] req_i[328] req_i[738]}}
  {input 1339 {req_i[111] req_i[742] req_i[743] req_i[744] req_i[745] req_i[746] req_i[747]
      req_i[748] req_i[749]}}
  {input 1340 {req_i[735]}}
  {input 1341 {req_i[739]}}
  {input 1344 {req_i[94]}}
  {input 1354 {req_i[761] req_i[763]}}
  {input 1355 {req_i[769] req_i[771]}}
  {input 1356 {req_i[329] req_i[330] req_i[331] req_i[332] req_i[333] req_i[334] req_i[335]
      req_i[336] req_i[337] req_i[338] req_i[339] req_i[340] req_i[341] req_i[342] req_i[343]
      req_i[344] req_i[345] req_i[346] req_i[347] req_i[348] req_i[349] req_i[350] req_i[351]}}
  {input 1357 {req_i[75] req_i[755] req_i[757] req_i[774] req_i[775] req_i[776] req_i[777]
      req_i[778] req_i[779] req_i[780] req_i[781]}}
  {input 1358 {req_i[750] req_i[751] req_i[752] req_i[753] req_i[754] req_i[756]}}
  {input 1359 {req_i[766] req_i[767] req_i[768] req_i[770] req_i[772] req_i[773]}}
  {input 1361 {req_i[758] req_i[759] req_i[760] req_i[762] req_i[764] req_i[765]}}
  {input 1362 {req_i[106]}}
  {input 1363 {req_i[147] req_i[174] req_i[178] req_i[179]}}
  {input 1364 {req_i[88] req_i[156] req_i[157] req_i[163] req_i[188] req_i[189]}}
  {input 1365 {rb_req_i[1] rb_req_i[2] rb_req_i[3] rb_req_i[4] rb_req_i[5] rb_req_i[6]
      rb_req_i[7] rb_req_i[8] rb_req_i[9] rb_req_i[10] rb_req_i[11] rb_req_i[16] rb_req_i[17]
      rb_req_i[18] req_i[146]}}
  {input 1367 {req_i[195]}}
  {input 1370 {req_i[172]}}
  {input 1371 {req_i[83] req_i[152] req_i[154] req_i[155] req_i[180] req_i[182] req_i[183]
      req_i[184] req_i[185] req_i[187]}}
  {input 1372 {rb_req_i[19] rb_req_i[20] rb_req_i[21] rb_req_i[22] req_i[140] req_i[142]}}
  {input 1373 {req_i[150] req_i[151]}}
  {input 1374 {req_i[782] req_i[783] req_i[784] req_i[785] req_i[786] req_i[787] req_i[788]
      req_i[789]}}
  {input 1375 {req_i[158] req_i[159] req_i[161] req_i[162] req_i[190] req_i[191] req_i[192]
      req_i[193]}}
  {input 1376 {req_i[793] req_i[795]}}
  {input 1377 {req_i[801] req_i[803]}}
  {input 1378 {req_i[181] req_i[186]}}
  {input 1380 {req_i[148] req_i[149] req_i[153] req_i[798] req_i[799] req_i[800] req_i[802]
      req_i[804] req_i[805]}}
  {input 1382 {req_i[160] req_i[194]}}
  {input 1383 {req_i[145] req_i[175] req_i[176] req_i[790] req_i[791] req_i[792] req_i[794]
      req_i[796] req_i[797]}}
  {input 1384 {req_i[107]}}
  {input 1385 {rb_req_i[23] req_i[103]}}
  {input 1386 {req_i[141] req_i[143] req_i[144]}}
  {input 1387 {req_i[110]}}
  {input 1388 {rb_req_i[12] rb_req_i[13] rb_req_i[14] rb_req_i[15]}}
  {input 1390 {req_i[173] req_i[177]}}
  {input 1400 {req_i[99]}}
  {input 1405 {req_i[490] req_i[491]}}
  {input 1407 {req_i[131]}}
  {input 1411 {req_i[128]}}
  {input 1412 {req_i[101]}}
  {input 1413 {req_i[89]}}
  {input 1414 {req_i[86] req_i[109]}}
  {input 1415 {req_i[87]}}
  {input 1417 {req_i[84] req_i[95]}}
  {input 1418 {req_i[92]}}
  {input 1420 {req_i[126] req_i[127]}}
  {input 1421 {req_i[91] req_i[108]}}
  {input 1424 {req_i[129]}}
  {input 1425 {req_i[85]}}
  {input 1426 {req_i[98]}}
  {input 1428 {req_i[100] req_i[104] req_i[124] req_i[125]}}
  {input 1429 {req_i[93]}}
  {input 1437 {req_i[568] req_i[569] req_i[570]}}
  {input 1438 {req_i[493]}}
  {input 1439 {req_i[571] req_i[572]}}
  {input 1440 {req_i[130] req_i[492]}}
  {input 1441 {req_i[90] req_i[97]}}
  {input 1442 {req_i[105] req_i[573]}}
  {input 1443 {req_i[96]}}
  {input 1445 {req_i[102] req_i[586]}}
  {input 1446 {req_i[574] req_i[575] req_i[576] req_i[577] req_i[578] req_i[579] req_i[580]
      req_i[581] req_i[582] req_i[583] req_i[584] req_i[585] req_i[587] req_i[589] req_i[590]
      req_i[591] req_i[595]}}
  {input 1449 {req_i[495] req_i[511] req_i[513] req_i[518] req_i[520] req_i[521] req_i[522]
      req_i[523] req_i[524] req_i[525] req_i[526] req_i[527] req_i[528] req_i[529] req_i[530]
      req_i[531] req_i[532] req_i[533] req_i[534] req_i[535] req_i[536] req_i[537] req_i[538]
      req_i[539] req_i[540] req_i[541] req_i[542] req_i[543] req_i[544] req_i[545] req_i[546]
      req_i[547] req_i[548] req_i[549] req_i[550] req_i[551] req_i[552] req_i[553] req_i[554]
      req_i[555] req_i[556] req_i[557] req_i[558] req_i[559] req_i[560] req_i[564] req_i[565]}}
  {input 1452 {req_i[494] req_i[497] req_i[498] req_i[499] req_i[500] req_i[501] req_i[502]
      req_i[503] req_i[504] req_i[505] req_i[506] req_i[507] req_i[508] req_i[509] req_i[510]
      req_i[512] req_i[514] req_i[515] req_i[516] req_i[517] req_i[519] req_i[561]}}
  {input 1453 {req_i[588] req_i[592] req_i[593] req_i[594]}}
  {input 1455 {req_i[496]}}
  {output 0 {err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[56] err_o[57] m_ar_o[0]
      m_ar_o[1] m_ar_o[2] m_ar_o[3] m_ar_o[5] m_ar_o[11] m_ar_o[16] m_ar_o[19] m_ar_o[20]
      m_ar_o[21] m_ar_o[22] m_ar_o[23] m_ar_o[24] m_aw_o[0] m_aw_o[1] m_aw_o[2] m_aw_o[3]
      m_aw_o[5] m_aw_o[11] m_aw_o[16] m_aw_o[19] m_aw_o[20] m_aw_o[21] m_aw_o[22] m_aw_o[23]
      m_aw_o[24] m_b_ready_o m_r_ready_o m_w_o[0] m_w_o[1] rb_req_ready_o rb_rsp_o[25]
      rb_rsp_o[26] rb_rsp_o[27] rb_rsp_o[28] rb_rsp_o[29] rb_rsp_o[30] rb_rsp_o[31]
      rb_rsp_o[32] req_ready_o[7] rsp_o[0] rsp_o[3] rsp_o[68] rsp_o[69] rsp_o[70] rsp_o[71]
      rsp_o[72] rsp_o[73] rsp_o[74] rsp_o[75] rsp_o[76] rsp_o[77] rsp_o[78] rsp_o[79] rsp_o[82]
      rsp_o[147] rsp_o[148] rsp_o[149] rsp_o[150] rsp_o[151] rsp_o[152] rsp_o[153] rsp_o[154]
      rsp_o[155] rsp_o[156] rsp_o[157] rsp_o[158] rsp_o[228] rsp_o[229] rsp_o[230] rsp_o[231]
      rsp_o[232] rsp_o[233] rsp_o[234] rsp_o[235] rsp_o[236] rsp_o[237] rsp_o[305] rsp_o[307]
      rsp_o[308] rsp_o[309] rsp_o[310] rsp_o[311] rsp_o[312] rsp_o[313] rsp_o[314] rsp_o[315]
      rsp_o[316] rsp_o[317] rsp_o[319] rsp_o[320] rsp_o[321] rsp_o[322] rsp_o[323] rsp_o[324]
      rsp_o[325] rsp_o[326] rsp_o[327] rsp_o[328] rsp_o[329] rsp_o[330] rsp_o[331] rsp_o[332]
      rsp_o[333] rsp_o[334] rsp_o[335] rsp_o[336] rsp_o[337] rsp_o[338] rsp_o[339] rsp_o[340]
      rsp_o[341] rsp_o[342] rsp_o[343] rsp_o[344] rsp_o[345] rsp_o[346] rsp_o[347] rsp_o[348]
      rsp_o[349] rsp_o[350] rsp_o[351] rsp_o[352] rsp_o[353] rsp_o[354] rsp_o[355] rsp_o[356]
      rsp_o[357] rsp_o[358] rsp_o[359] rsp_o[360] rsp_o[361] rsp_o[362] rsp_o[363] rsp_o[364]
      rsp_o[365] rsp_o[366] rsp_o[367] rsp_o[368] rsp_o[369] rsp_o[370] rsp_o[371] rsp_o[372]
      rsp_o[373] rsp_o[374] rsp_o[375] rsp_o[376] rsp_o[377] rsp_o[378] rsp_o[379] rsp_o[380]
      rsp_o[381] rsp_o[382] rsp_o[383] rsp_o[384] rsp_o[392] rsp_o[393] rsp_o[394] rsp_o[395]
      rsp_o[398] rsp_o[463] rsp_o[464] rsp_o[465] rsp_o[471] rsp_o[472] rsp_o[473] rsp_o[474]
      rsp_o[477] rsp_o[542] rsp_o[543] rsp_o[544] rsp_o[545] rsp_o[546] rsp_o[547] rsp_o[548]
      rsp_o[549] rsp_o[550] rsp_o[551] rsp_o[552] rsp_o[553] rsp_o[554] rsp_o[555] rsp_o[556]
      rsp_o[557] rsp_o[558] rsp_o[559] rsp_o[560] rsp_o[561] rsp_o[562] rsp_o[563] rsp_o[564]
      rsp_o[565] rsp_o[566] rsp_o[567] rsp_o[568] rsp_o[569] rsp_o[570] rsp_o[571] rsp_o[572]
      rsp_o[573] rsp_o[574] rsp_o[575] rsp_o[576] rsp_o[577] rsp_o[578] rsp_o[579] rsp_o[580]
      rsp_o[581] rsp_o[582] rsp_o[583] rsp_o[584] rsp_o[585] rsp_o[586] rsp_o[587] rsp_o[588]
      rsp_o[589] rsp_o[590] rsp_o[591] rsp_o[592] rsp_o[593] rsp_o[594] rsp_o[595] rsp_o[596]
      rsp_o[597] rsp_o[598] rsp_o[599] rsp_o[600] rsp_o[601] rsp_o[602] rsp_o[603] rsp_o[604]
      rsp_o[605] rsp_o[606] rsp_o[607] rsp_o[608] rsp_o[609] rsp_o[610] rsp_o[611] rsp_o[612]
      rsp_o[613] rsp_o[614] rsp_o[615] rsp_o[616] rsp_o[617] rsp_o[618] rsp_o[619] rsp_o[620]
      rsp_o[621] rsp_o[622] rsp_o[623] rsp_o[624] rsp_o[625] rsp_o[626] rsp_o[627] rsp_o[628]
      rsp_o[629] rsp_o[630] rsp_o[631] rsp_valid_o[7] seg_attr_o[0] seg_attr_o[1] seg_attr_o[5]
      seg_attr_o[6] seg_attr_o[7] seg_attr_o[8] seg_attr_o[9] seg_attr_o[10] seg_attr_o[11]
      seg_attr_o[12] seg_attr_o[13] seg_attr_o[14] seg_attr_o[15] seg_attr_o[16] seg_attr_o[17]
      seg_attr_o[18] seg_attr_o[22] seg_attr_o[23] seg_attr_o[24] seg_attr_o[25] seg_attr_o[26]
      seg_attr_o[27] seg_attr_o[28] seg_attr_o[29] seg_attr_o[30] seg_attr_o[31] seg_attr_o[32]
      seg_attr_o[33] seg_attr_o[34] seg_attr_o[35] seg_attr_o[39] seg_attr_o[40] seg_attr_o[41]
      seg_attr_o[42] seg_attr_o[43] seg_attr_o[44] seg_attr_o[45] seg_attr_o[46] seg_attr_o[47]
      seg_attr_o[48] seg_attr_o[49] seg_attr_o[50] seg_attr_o[51] seg_attr_o[52] seg_attr_o[56]
      seg_attr_o[57] seg_attr_o[58] seg_attr_o[59] seg_attr_o[60] seg_attr_o[61] seg_attr_o[62]
      seg_attr_o[63] seg_attr_o[64] seg_attr_o[65] seg_attr_o[66] seg_attr_o[67] seg_attr_o[68]
      seg_attr_o[69] seg_attr_o[73] seg_attr_o[74] seg_attr_o[75] seg_attr_o[76] seg_attr_o[77]
      seg_attr_o[78] seg_attr_o[79] seg_attr_o[80] seg_attr_o[81] seg_attr_o[82] seg_attr_o[83]
      seg_attr_o[84] seg_attr_o[85] seg_attr_o[86] seg_attr_o[90] seg_attr_o[91] seg_attr_o[92]
      seg_attr_o[93] seg_attr_o[94] seg_attr_o[95] seg_attr_o[96] seg_attr_o[97] seg_attr_o[98]
      seg_attr_o[99] seg_attr_o[100] seg_attr_o[101] seg_attr_o[102] seg_attr_o[103]
      seg_attr_o[107] seg_attr_o[108] seg_attr_o[109] seg_attr_o[110] seg_attr_o[111]
      seg_attr_o[112] seg_attr_o[113] seg_attr_o[114] seg_attr_o[115] seg_attr_o[116]
      seg_attr_o[117] seg_attr_o[118] seg_attr_o[119] seg_attr_o[120] seg_attr_o[124]
      seg_attr_o[125] seg_attr_o[126] seg_attr_o[127] seg_attr_o[128] seg_attr_o[129]
      seg_attr_o[130] seg_attr_o[131] seg_attr_o[132] seg_attr_o[133] seg_attr_o[134]
      seg_attr_o[135] seg_attr_o[136] seg_attr_o[137] seg_attr_o[141] seg_attr_o[142]
      seg_attr_o[143] seg_attr_o[144] seg_attr_o[145] seg_attr_o[146] seg_attr_o[147]
      seg_attr_o[148] seg_attr_o[149] seg_attr_o[150] seg_attr_o[151] seg_attr_o[152]
      seg_attr_o[153] seg_attr_o[154] seg_attr_o[158] seg_attr_o[159] seg_attr_o[160]
      seg_attr_o[161] seg_attr_o[162] seg_attr_o[163] seg_attr_o[164] seg_attr_o[165]
      seg_attr_o[166] seg_attr_o[167] seg_attr_o[168] seg_attr_o[169] seg_attr_o[170]
      seg_attr_o[171] seg_attr_o[175] seg_attr_o[176] seg_attr_o[177] seg_attr_o[178]
      seg_attr_o[179] seg_attr_o[180] seg_attr_o[181] seg_attr_o[182] seg_attr_o[183]
      seg_attr_o[184] seg_attr_o[185] seg_attr_o[186] seg_attr_o[187] seg_attr_o[188]
      seg_attr_o[192] seg_attr_o[193] seg_attr_o[194] seg_attr_o[195] seg_attr_o[196]
      seg_attr_o[197] seg_attr_o[198] seg_attr_o[199] seg_attr_o[200] seg_attr_o[201]
      seg_attr_o[202] seg_attr_o[203] seg_attr_o[204] seg_attr_o[205] seg_attr_o[209]
      seg_attr_o[210] seg_attr_o[211] seg_attr_o[212] seg_attr_o[213] seg_attr_o[214]
      seg_attr_o[215] seg_attr_o[216] seg_attr_o[217] seg_attr_o[218] seg_attr_o[219]
      seg_attr_o[220] seg_attr_o[221] seg_attr_o[222] seg_attr_o[226] seg_attr_o[227]
      seg_attr_o[228] seg_attr_o[229] seg_attr_o[230] seg_attr_o[231] seg_attr_o[232]
      seg_attr_o[233] seg_attr_o[234] seg_attr_o[235] seg_attr_o[236] seg_attr_o[237]
      seg_attr_o[238] seg_attr_o[239] seg_attr_o[243] seg_attr_o[244] seg_attr_o[245]
      seg_attr_o[246] seg_attr_o[247] seg_attr_o[248] seg_attr_o[249] seg_attr_o[250]
      seg_attr_o[251] seg_attr_o[252] seg_attr_o[253] seg_attr_o[254] seg_attr_o[255]
      seg_attr_o[256] seg_attr_o[260] seg_attr_o[261] seg_attr_o[262] seg_attr_o[263]
      seg_attr_o[264] seg_attr_o[265] seg_attr_o[266] seg_attr_o[267] seg_attr_o[268]
      seg_attr_o[269] seg_attr_o[270] seg_attr_o[271]}}
  {output 456 {req_ready_o[2]}}
  {output 491 {req_ready_o[3]}}
  {output 492 {req_ready_o[6]}}
  {output 571 {req_ready_o[4]}}
  {output 693 {req_ready_o[1]}}
  {output 728 {req_ready_o[5]}}
  {output 750 {m_ar_o[4] m_ar_o[6] m_ar_o[7] m_ar_o[8] m_ar_o[9] m_ar_o[10] m_ar_o[12]
      m_ar_o[13] m_ar_o[14] m_ar_o[15] m_ar_o[17] m_ar_o[18] m_ar_o[25] m_ar_o[26] m_ar_o[27]
      m_ar_o[28] m_ar_o[29] m_ar_o[30] m_ar_o[31] m_ar_o[32] m_ar_o[33] m_ar_o[34] m_ar_o[35]
      m_ar_o[36] m_ar_o[37] m_ar_o[38] m_ar_o[39] m_ar_o[40] m_ar_o[41] m_ar_o[42] m_ar_o[43]
      m_ar_o[44] m_ar_o[45] m_ar_o[46] m_ar_o[47] m_ar_o[48] m_ar_o[49] m_ar_o[50] m_ar_o[51]
      m_ar_o[52] m_ar_o[53] m_ar_o[54] m_ar_o[55] m_ar_o[56] m_ar_o[57] m_ar_o[58] m_ar_o[59]
      m_ar_o[60] m_ar_o[61] m_ar_o[62] m_ar_o[63] m_ar_o[64] m_ar_o[65] m_ar_o[66] m_ar_o[67]
      m_ar_o[68] m_ar_o[69] m_ar_o[70] m_ar_o[71] m_ar_o[72] m_ar_o[73] m_ar_o[74] m_ar_valid_o
      m_aw_o[4] m_aw_o[6] m_aw_o[7] m_aw_o[8] m_aw_o[9] m_aw_o[10] m_aw_o[12] m_aw_o[13]
      m_aw_o[14] m_aw_o[15] m_aw_o[17] m_aw_o[18] m_aw_o[25] m_aw_o[26] m_aw_o[27] m_aw_o[28]
      m_aw_o[29] m_aw_o[30] m_aw_o[31] m_aw_o[32] m_aw_o[33] m_aw_o[34] m_aw_o[35] m_aw_o[36]
      m_aw_o[37] m_aw_o[38] m_aw_o[39] m_aw_o[40] m_aw_o[41] m_aw_o[42] m_aw_o[43] m_aw_o[44]
      m_aw_o[45] m_aw_o[46] m_aw_o[47] m_aw_o[48] m_aw_o[49] m_aw_o[50] m_aw_o[51] m_aw_o[52]
      m_aw_o[53] m_aw_o[54] m_aw_o[55] m_aw_o[56] m_aw_o[57] m_aw_o[58] m_aw_o[59] m_aw_o[60]
      m_aw_o[61] m_aw_o[62] m_aw_o[63] m_aw_o[64] m_aw_o[65] m_aw_o[66] m_aw_o[67] m_aw_o[68]
      m_aw_o[69] m_aw_o[70] m_aw_o[71] m_aw_o[72] m_aw_o[73] m_aw_o[74] m_aw_valid_o m_w_o[2]
      m_w_o[3] m_w_o[4] m_w_o[5] m_w_o[6] m_w_o[7] m_w_o[8] m_w_o[9] m_w_o[10] m_w_o[11]
      m_w_o[12] m_w_o[13] m_w_o[14] m_w_o[15] m_w_o[16] m_w_o[17] m_w_o[18] m_w_o[19] m_w_o[20]
      m_w_o[21] m_w_o[22] m_w_o[23] m_w_o[24] m_w_o[25] m_w_o[26] m_w_o[27] m_w_o[28] m_w_o[29]
      m_w_o[30] m_w_o[31] m_w_o[32] m_w_o[33] m_w_o[34] m_w_o[35] m_w_o[36] m_w_o[37] m_w_o[38]
      m_w_o[39] m_w_o[40] m_w_o[41] m_w_o[42] m_w_o[43] m_w_o[44] m_w_o[45] m_w_o[46] m_w_o[47]
      m_w_o[48] m_w_o[49] m_w_o[50] m_w_o[51] m_w_o[52] m_w_o[53] m_w_o[54] m_w_o[55] m_w_o[56]
      m_w_o[57] m_w_o[58] m_w_o[59] m_w_o[60] m_w_o[61] m_w_o[62] m_w_o[63] m_w_o[64] m_w_o[65]
      m_w_o[66] m_w_o[67] m_w_o[68] m_w_o[69] m_w_o[70] m_w_o[71] m_w_o[72] m_w_o[73]
      m_w_valid_o}}
  {output 913 {req_ready_o[0]}}
  {output 1124 {rsp_o[196] rsp_o[197] rsp_o[198] rsp_o[199] rsp_o[200] rsp_o[201] rsp_o[202]
      rsp_o[203] rsp_o[204] rsp_o[205] rsp_o[206] rsp_o[207] rsp_o[208] rsp_o[209] rsp_o[210]
      rsp_o[211] rsp_o[212] rsp_o[213] rsp_o[214] rsp_o[215] rsp_o[216] rsp_o[217] rsp_o[218]
      rsp_o[219] rsp_o[220] rsp_o[221] rsp_o[222] rsp_o[223] rsp_o[224] rsp_o[225]}}
  {output 1148 {rsp_o[162] rsp_o[163] rsp_o[164] rsp_o[165]}}
  {output 1149 {rsp_o[166] rsp_o[167] rsp_o[168] rsp_o[169] rsp_o[170] rsp_o[171] rsp_o[172]
      rsp_o[173] rsp_o[174] rsp_o[175] rsp_o[176] rsp_o[177] rsp_o[178] rsp_o[179] rsp_o[180]
      rsp_o[181] rsp_o[182] rsp_o[183] rsp_o[184] rsp_o[185] rsp_o[186] rsp_o[187] rsp_o[188]
      rsp_o[189] rsp_o[190] rsp_o[191] rsp_o[192] rsp_o[193] rsp_o[194] rsp_o[195]}}
  {output 1150 {rsp_o[161] rsp_o[227]}}
  {output 1162 {rsp_o[159]}}
  {output 1163 {rsp_o[160]}}
  {output 1167 {rsp_o[318] rsp_o[385] rsp_o[386] rsp_o[387] rsp_o[388] rsp_o[389] rsp_o[391]}}
  {output 1168 {rsp_o[390]}}
  {output 1185 {rsp_o[226]}}
  {output 1187 {rsp_valid_o[2]}}
  {output 1195 {rsp_valid_o[4]}}
  {output 1199 {rsp_o[520] rsp_o[524] rsp_o[528] rsp_o[532] rsp_o[536] rsp_o[540]}}
  {output 1200 {rsp_o[526]}}
  {output 1202 {rsp_o[514] rsp_o[529]}}
  {output 1204 {rsp_o[518] rsp_o[521]}}
  {output 1207 {rsp_o[519] rsp_o[523] rsp_o[525]}}
  {output 1208 {rsp_o[522]}}
  {output 1209 {rsp_o[527] rsp_o[530] rsp_o[531] rsp_o[533] rsp_o[534] rsp_o[537] rsp_o[538]}}
  {output 1212 {rsp_o[512] rsp_o[513] rsp_o[515] rsp_o[517]}}
  {output 1213 {rsp_o[516] rsp_o[541]}}
  {output 1214 {err_o[53] err_o[54] err_o[55] rsp_o[535] rsp_o[539]}}
  {output 1219 {rsp_o[1] rsp_o[2]}}
  {output 1228 {rsp_o[433] rsp_o[435] rsp_o[436] rsp_o[510]}}
  {output 1235 {rsp_o[434] rsp_o[442] rsp_o[488] rsp_o[492]}}
  {output 1236 {err_o[52]}}
  {output 1237 {rsp_o[441] rsp_o[511]}}
  {output 1238 {rsp_o[504] rsp_o[508]}}
  {output 1239 {rsp_o[482]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7]
      err_o[8] err_o[9] err_o[10] err_o[16] err_o[17] err_o[18] err_o[19] err_o[20] err_o[21]
      err_o[22] err_o[23] err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30]
      err_o[31] err_o[32] err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39]
      err_o[40] err_o[41] err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48]
      err_o[49] err_o[50] err_o[51] rsp_o[494] rsp_o[496] rsp_o[500]}}
  {output 1242 {rsp_o[497]}}
  {output 1243 {rsp_o[449] rsp_o[478]}}
  {output 1244 {rsp_o[486] rsp_o[487] rsp_o[489] rsp_o[491] rsp_o[493]}}
  {output 1245 {rsp_o[457]}}
  {output 1247 {rsp_o[396] rsp_o[397]}}
  {output 1248 {rsp_o[490]}}
  {output 1249 {rsp_o[458] rsp_o[495] rsp_o[498] rsp_o[501] rsp_o[505]}}
  {output 1250 {rsp_o[499] rsp_o[502] rsp_o[506] rsp_o[509]}}
  {output 1251 {rsp_o[450] rsp_o[503] rsp_o[507]}}
  {output 1252 {rsp_o[479] rsp_o[480] rsp_o[481] rsp_o[483] rsp_o[485]}}
  {output 1253 {rsp_o[484]}}
  {output 1257 {rsp_o[399]}}
  {output 1258 {rsp_o[431]}}
  {output 1260 {rsp_o[402]}}
  {output 1261 {rsp_o[437]}}
  {output 1262 {rsp_o[443]}}
  {output 1264 {rsp_o[401] rsp_o[451]}}
  {output 1265 {rsp_o[403] rsp_o[404] rsp_o[459]}}
  {output 1268 {rsp_o[417] rsp_o[456] rsp_o[460]}}
  {output 1269 {rsp_o[445] rsp_o[453]}}
  {output 1270 {rsp_o[461]}}
  {output 1271 {rsp_o[400] rsp_o[405] rsp_o[425] rsp_o[440] rsp_o[444] rsp_o[452]}}
  {output 1272 {rsp_o[448]}}
  {output 1276 {rsp_o[439]}}
  {output 1278 {rsp_o[409]}}
  {output 1279 {rsp_o[426]}}
  {output 1280 {rsp_o[418]}}
  {output 1282 {rsp_o[455]}}
  {output 1283 {rsp_o[447]}}
  {output 1285 {rsp_o[410]}}
  {output 1286 {rsp_o[432]}}
  {output 1289 {err_o[58]}}
  {output 1290 {rsp_o[419]}}
  {output 1291 {rsp_o[427]}}
  {output 1292 {rsp_o[423]}}
  {output 1296 {rsp_o[429]}}
  {output 1297 {rsp_o[408] rsp_o[412]}}
  {output 1298 {rsp_o[413] rsp_o[424] rsp_o[428]}}
  {output 1301 {rsp_o[420]}}
  {output 1310 {rsp_o[438]}}
  {output 1313 {rsp_o[416] rsp_o[421]}}
  {output 1318 {rsp_o[411]}}
  {output 1331 {rsp_o[406] rsp_o[415]}}
  {output 1332 {rsp_o[407]}}
  {output 1333 {rb_rsp_o[0]}}
  {output 1334 {rsp_o[454]}}
  {output 1339 {rsp_o[475] rsp_o[476]}}
  {output 1340 {rb_rsp_o[1] rb_rsp_o[7] rb_rsp_o[9] rb_rsp_o[13] rb_rsp_o[15] rb_rsp_o[17]
      rb_rsp_o[23]}}
  {output 1341 {rb_rsp_o[2] rb_rsp_o[6] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[14] rb_rsp_o[19]
      rb_rsp_o[20] rsp_o[446]}}
  {output 1342 {rsp_valid_o[6]}}
  {output 1344 {rb_rsp_o[3] rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[8] rb_rsp_o[10] rb_rsp_o[16]
      rb_rsp_o[18] rb_rsp_o[21] rb_rsp_o[22] rb_rsp_o[24] rsp_o[422]}}
  {output 1345 {rsp_o[462]}}
  {output 1352 {rsp_o[414]}}
  {output 1355 {rsp_o[240]}}
  {output 1356 {rsp_o[430]}}
  {output 1387 {rsp_o[117] rsp_o[118] rsp_o[119] rsp_o[120] rsp_o[121]}}
  {output 1389 {rsp_o[44]}}
  {output 1390 {rsp_o[64]}}
  {output 1392 {rsp_o[41] rsp_o[57]}}
  {output 1396 {rsp_o[50]}}
  {output 1402 {rsp_o[32]}}
  {output 1411 {rsp_o[123] rsp_o[124] rsp_o[125] rsp_o[126] rsp_o[127] rsp_o[128] rsp_o[129]}}
  {output 1412 {rsp_o[115] rsp_o[116]}}
  {output 1414 {rsp_o[9]}}
  {output 1415 {rsp_o[15]}}
  {output 1416 {rsp_o[16] rsp_o[18]}}
  {output 1417 {rsp_o[25] rsp_o[47] rsp_o[60]}}
  {output 1419 {rsp_o[17] rsp_o[65]}}
  {output 1420 {rsp_o[4] rsp_o[49] rsp_o[67]}}
  {output 1421 {rsp_o[21] rsp_o[91] rsp_o[92] rsp_o[93] rsp_o[94] rsp_o[95] rsp_o[96] rsp_o[97]}}
  {output 1422 {rsp_o[40]}}
  {output 1423 {rsp_o[66]}}
  {output 1424 {rsp_o[19] rsp_o[24]}}
  {output 1425 {rsp_o[31] rsp_o[48]}}
  {output 1427 {rsp_o[12]}}
  {output 1428 {rsp_o[23] rsp_o[51]}}
  {output 1429 {rsp_o[8] rsp_o[28] rsp_o[39]}}
  {output 1430 {rsp_o[63] rsp_o[83] rsp_o[84] rsp_o[85] rsp_o[86]}}
  {output 1431 {rsp_o[87] rsp_o[88] rsp_o[89]}}
  {output 1432 {rsp_o[7] rsp_o[20]}}
  {output 1433 {rsp_o[137]}}
  {output 1434 {rb_rsp_valid_o rsp_o[131] rsp_o[132] rsp_o[133] rsp_o[134] rsp_o[135]
      rsp_o[136]}}
  {output 1435 {rsp_o[56]}}
  {output 1439 {rsp_o[45]}}
  {output 1441 {rsp_o[55]}}
  {output 1443 {rsp_o[33]}}
  {output 1444 {rsp_o[26] rsp_o[35] rsp_o[37]}}
  {output 1445 {rsp_o[6]}}
  {output 1447 {rsp_o[53]}}
  {output 1448 {rsp_o[43] rsp_o[61] rsp_o[139] rsp_o[141] rsp_o[142] rsp_o[143] rsp_o[144]
      rsp_o[145]}}
  {output 1449 {rsp_o[52] rsp_o[140]}}
  {output 1451 {rsp_o[46]}}
  {output 1452 {rsp_o[468]}}
  {output 1454 {rsp_o[29] rsp_o[34]}}
  {output 1455 {rsp_o[13] rsp_o[36] rsp_o[38]}}
  {output 1458 {rsp_o[58] rsp_o[110] rsp_o[111] rsp_o[112] rsp_o[113]}}
  {output 1459 {rsp_o[62] rsp_o[107] rsp_o[108] rsp_o[109]}}
  {output 1462 {rsp_o[466] rsp_o[470]}}
  {output 1463 {rsp_o[59] rsp_o[469]}}
  {output 1464 {rsp_o[5] rsp_o[467]}}
  {output 1465 {rsp_o[42] rsp_o[122]}}
  {output 1467 {rsp_o[54]}}
  {output 1468 {rsp_o[30]}}
  {output 1470 {rsp_o[11]}}
  {output 1471 {rsp_o[14]}}
  {output 1472 {rsp_o[27]}}
  {output 1473 {rsp_o[10]}}
  {output 1476 {rsp_o[90]}}
  {output 1477 {rsp_o[105] rsp_valid_o[5]}}
  {output 1478 {rsp_o[99] rsp_o[100] rsp_o[101] rsp_o[102] rsp_o[103] rsp_o[104]}}
  {output 1480 {rsp_o[130]}}
  {output 1487 {rsp_o[22] rsp_o[138] rsp_o[146]}}
  {output 1490 {rsp_o[98]}}
  {output 1531 {rsp_o[106] rsp_o[114]}}
  {output 1578 {seg_attr_o[88]}}
  {output 1579 {seg_attr_o[20] seg_attr_o[156] seg_attr_o[207]}}
  {output 1580 {seg_attr_o[258]}}
  {output 1581 {seg_attr_o[54] seg_attr_o[105] seg_attr_o[190]}}
  {output 1582 {seg_attr_o[224]}}
  {output 1583 {seg_attr_o[71] seg_attr_o[139]}}
  {output 1584 {seg_attr_o[3] seg_attr_o[122] seg_attr_o[241]}}
  {output 1585 {seg_attr_o[37]}}
  {output 1586 {seg_attr_o[173]}}
  {output 1614 {rsp_valid_o[0]}}
  {output 1641 {rsp_o[81]}}
  {output 1642 {rsp_o[80]}}
  {output 1715 {rsp_o[275]}}
  {output 1719 {rsp_valid_o[1]}}
  {output 1729 {rsp_o[278] rsp_o[279]}}
  {output 1734 {rsp_o[276]}}
  {output 1739 {rsp_o[301]}}
  {output 1740 {rsp_o[303]}}
  {output 1741 {rsp_o[283] rsp_o[284] rsp_o[302]}}
  {output 1742 {rsp_o[291]}}
  {output 1743 {rsp_o[286]}}
  {output 1744 {rsp_o[285] rsp_o[297]}}
  {output 1745 {rsp_o[292] rsp_o[293]}}
  {output 1746 {rsp_o[282] rsp_o[287]}}
  {output 1748 {rsp_o[289]}}
  {output 1749 {rsp_o[281] rsp_o[294]}}
  {output 1751 {rsp_o[290]}}
  {output 1752 {rsp_o[277] rsp_o[298] rsp_o[299]}}
  {output 1753 {rsp_o[243]}}
  {output 1754 {rsp_o[300]}}
  {output 1756 {rsp_o[244]}}
  {output 1759 {rsp_o[295]}}
  {output 1760 {rsp_o[253]}}
  {output 1763 {rsp_o[251]}}
  {output 1764 {rsp_o[247] rsp_o[254] rsp_o[270]}}
  {output 1765 {rsp_o[252] rsp_o[260] rsp_o[261] rsp_o[269] rsp_o[271]}}
  {output 1766 {rsp_o[246]}}
  {output 1767 {rsp_o[257] rsp_o[265]}}
  {output 1768 {rsp_o[250]}}
  {output 1769 {rsp_o[249]}}
  {output 1770 {rsp_o[255] rsp_o[259]}}
  {output 1774 {rsp_o[258] rsp_o[262]}}
  {output 1775 {rsp_o[266]}}
  {output 1776 {rsp_o[245] rsp_o[267] rsp_o[268]}}
  {output 1777 {rsp_o[242]}}
  {output 1778 {rsp_o[241]}}
  {output 1779 {rsp_o[263]}}
  {output 1782 {rsp_o[280]}}
  {output 1791 {rsp_o[274] rsp_o[288]}}
  {output 1793 {rsp_o[296] rsp_o[304]}}
  {output 1795 {rsp_o[273]}}
  {output 1807 {rsp_o[248]}}
  {output 1814 {rsp_o[264]}}
  {output 1815 {rsp_o[272]}}
  {output 1818 {rsp_o[256]}}
  {output 1961 {rsp_o[238] rsp_o[239]}}
  {output 2004 {rsp_o[306]}}
  {output 2031 {rsp_valid_o[3]}}
  {output 2102 {seg_attr_o[87]}}
  {output 2109 {seg_attr_o[19]}}
  {output 2110 {seg_attr_o[121]}}
  {output 2113 {seg_attr_o[223]}}
  {output 2116 {seg_attr_o[53]}}
  {output 2117 {seg_attr_o[189]}}
  {output 2118 {seg_attr_o[89]}}
  {output 2119 {seg_attr_o[257]}}
  {output 2122 {seg_attr_o[36] seg_attr_o[38] seg_attr_o[155]}}
  {output 2123 {seg_attr_o[2] seg_attr_o[4]}}
  {output 2124 {seg_attr_o[70] seg_attr_o[72]}}
  {output 2125 {seg_attr_o[21]}}
  {output 2126 {seg_attr_o[123]}}
  {output 2129 {seg_attr_o[138] seg_attr_o[140]}}
  {output 2130 {seg_attr_o[55] seg_attr_o[225]}}
  {output 2131 {seg_attr_o[104] seg_attr_o[191]}}
  {output 2132 {seg_attr_o[106] seg_attr_o[240] seg_attr_o[242] seg_attr_o[259]}}
  {output 2133 {seg_attr_o[172]}}
  {output 2134 {seg_attr_o[174]}}
  {output 2137 {seg_attr_o[157] seg_attr_o[206] seg_attr_o[208]}}
}
dict set idscp_budgets idscp_axis_top {
  {input 0 {rbw_rsp_i[1] rbw_rsp_i[2] rbw_rsp_i[3] rbw_rsp_i[4] rbw_rsp_i[5] rbw_rsp_i[6]
      rbw_rsp_i[7] rbw_rsp_i[8] rbw_rsp_i[9] rbw_rsp_i[10] rbw_rsp_i[11] rbw_rsp_i[12]
      rbw_rsp_i[13] rbw_rsp_i[14] rbw_rsp_i[15] rbw_rsp_i[16] rbw_rsp_i[17] rbw_rsp_i[18]
      rbw_rsp_i[19] rbw_rsp_i[20] rbw_rsp_i[21] rbw_rsp_i[22] rbw_rsp_i[23] rbw_rsp_i[24]
      rbw_rsp_i[25] rbw_rsp_i[26] rbw_rsp_i[27] rbw_rsp_i[28] rbw_rsp_i[29] rbw_rsp_i[30]
      rbw_rsp_i[31] rbw_rsp_i[32] s_ar_i[0] s_ar_i[1] s_ar_i[2] s_ar_i[7] s_aw_i[0] s_aw_i[1]
      s_aw_i[2] s_aw_i[7] s_w_i[0] tcmr_rsp_i[0] tcmr_rsp_i[1] tcmr_rsp_i[2] tcmr_rsp_i[3]
      tcmr_rsp_i[4] tcmw_rsp_i[0] tcmw_rsp_i[1] tcmw_rsp_i[2] tcmw_rsp_i[3] tcmw_rsp_i[4]}}
  {input 750 {s_ar_i[3] s_ar_i[4] s_ar_i[5] s_ar_i[6] s_ar_i[8] s_ar_i[9] s_ar_i[10] s_ar_i[11]
      s_ar_i[12] s_ar_i[13] s_ar_i[14] s_ar_i[15] s_ar_i[16] s_ar_i[17] s_ar_i[18] s_ar_i[19]
      s_ar_i[20] s_ar_i[21] s_ar_i[22] s_ar_i[23] s_ar_i[24] s_ar_i[25] s_ar_i[26] s_ar_i[27]
      s_ar_i[28] s_ar_i[29] s_ar_i[30] s_ar_i[31] s_ar_i[32] s_ar_i[33] s_ar_i[34] s_ar_i[35]
      s_ar_i[36] s_ar_i[37] s_ar_i[38] s_ar_i[39] s_ar_i[40] s_ar_i[41] s_ar_i[42] s_ar_i[43]
      s_ar_i[44] s_ar_i[45] s_ar_i[46] s_ar_i[47] s_ar_i[48] s_ar_i[49] s_ar_i[50] s_ar_i[51]
      s_ar_valid_i s_aw_i[3] s_aw_i[4] s_aw_i[5] s_aw_i[6] s_aw_i[8] s_aw_i[9] s_aw_i[10]
      s_aw_i[11] s_aw_i[12] s_aw_i[13] s_aw_i[14] s_aw_i[15] s_aw_i[16] s_aw_i[17] s_aw_i[18]
      s_aw_i[19] s_aw_i[20] s_aw_i[21] s_aw_i[22] s_aw_i[23] s_aw_i[24] s_aw_i[25] s_aw_i[26]
      s_aw_i[27] s_aw_i[28] s_aw_i[29] s_aw_i[30] s_aw_i[31] s_aw_i[32] s_aw_i[33] s_aw_i[34]
      s_aw_i[35] s_aw_i[36] s_aw_i[37] s_aw_i[38] s_aw_i[39] s_aw_i[40] s_aw_i[41] s_aw_i[42]
      s_aw_i[43] s_aw_i[44] s_aw_i[45] s_aw_i[46] s_aw_i[47] s_aw_i[48] s_aw_i[49] s_aw_i[50]
      s_aw_i[51] s_aw_valid_i s_b_ready_i s_r_ready_i s_w_i[1] s_w_i[2] s_w_i[3] s_w_i[4]
      s_w_i[5] s_w_i[6] s_w_i[7] s_w_i[8] s_w_i[9] s_w_i[10] s_w_i[11] s_w_i[12] s_w_i[13]
      s_w_i[14] s_w_i[15] s_w_i[16] s_w_i[17] s_w_i[18] s_w_i[19] s_w_i[20] s_w_i[21] s_w_i[22]
      s_w_i[23] s_w_i[24] s_w_i[25] s_w_i[26] s_w_i[27] s_w_i[28] s_w_i[29] s_w_i[30] s_w_i[31]
      s_w_i[32] s_w_i[33] s_w_i[34] s_w_i[35] s_w_i[36] s_w_valid_i}}
  {input 1035 {rbw_rsp_valid_i}}
  {input 1053 {rbr_rsp_valid_i}}
  {input 1086 {rbr_rsp_i[0]}}
  {input 1087 {rbw_rsp_i[0]}}
  {input 1141 {rbw_req_ready_i}}
  {input 1164 {rbr_req_ready_i}}
  {input 1248 {rbr_rsp_i[1] rbr_rsp_i[2] rbr_rsp_i[3] rbr_rsp_i[4] rbr_rsp_i[5] rbr_rsp_i[6]
      rbr_rsp_i[7] rbr_rsp_i[8] rbr_rsp_i[9] rbr_rsp_i[10] rbr_rsp_i[11] rbr_rsp_i[12]
      rbr_rsp_i[13] rbr_rsp_i[14] rbr_rsp_i[15] rbr_rsp_i[16] rbr_rsp_i[17] rbr_rsp_i[18]
      rbr_rsp_i[19] rbr_rsp_i[20] rbr_rsp_i[21] rbr_rsp_i[22] rbr_rsp_i[23] rbr_rsp_i[24]
      rbr_rsp_i[25] rbr_rsp_i[26] rbr_rsp_i[27] rbr_rsp_i[28] rbr_rsp_i[29] rbr_rsp_i[30]
      rbr_rsp_i[31] rbr_rsp_i[32]}}
  {input 1355 {tcmr_rsp_valid_i}}
  {input 1359 {tcmw_rsp_valid_i}}
  {input 1400 {tcmr_rsp_i[6] tcmw_rsp_i[6]}}
  {input 1401 {tcmr_rsp_i[5] tcmw_rsp_i[5]}}
  {input 1547 {tcmr_rsp_i[13] tcmw_rsp_i[13]}}
  {input 1550 {tcmr_rsp_i[8] tcmr_rsp_i[10] tcmr_rsp_i[31] tcmr_rsp_i[38] tcmw_rsp_i[8]
      tcmw_rsp_i[10] tcmw_rsp_i[31] tcmw_rsp_i[38]}}
  {input 1551 {tcmr_rsp_i[9] tcmr_rsp_i[12] tcmr_rsp_i[14] tcmw_rsp_i[9] tcmw_rsp_i[12]
      tcmw_rsp_i[14]}}
  {input 1552 {tcmr_rsp_i[28] tcmr_rsp_i[32] tcmr_rsp_i[36] tcmw_rsp_i[28] tcmw_rsp_i[32]
      tcmw_rsp_i[36]}}
  {input 1555 {tcmr_rsp_i[17] tcmr_rsp_i[49] tcmr_rsp_i[53] tcmw_rsp_i[17] tcmw_rsp_i[49]
      tcmw_rsp_i[53]}}
  {input 1556 {tcmr_rsp_i[19] tcmr_rsp_i[21] tcmw_rsp_i[19] tcmw_rsp_i[21]}}
  {input 1557 {tcmr_rsp_i[18] tcmr_rsp_i[34] tcmw_rsp_i[18] tcmw_rsp_i[34]}}
  {input 1559 {tcmr_rsp_i[33] tcmr_rsp_i[37] tcmr_rsp_i[65] tcmr_rsp_i[69] tcmw_rsp_i[33]
      tcmw_rsp_i[37] tcmw_rsp_i[65] tcmw_rsp_i[69]}}
  {input 1560 {tcmr_rsp_i[7] tcmw_rsp_i[7]}}
  {input 1561 {tcmr_rsp_i[15] tcmr_rsp_i[16] tcmr_rsp_i[20] tcmr_rsp_i[22] tcmw_rsp_i[15]
      tcmw_rsp_i[16] tcmw_rsp_i[20] tcmw_rsp_i[22]}}
  {input 1562 {tcmr_rsp_i[35] tcmw_rsp_i[35]}}
  {input 1566 {tcmr_rsp_i[23] tcmr_rsp_i[70] tcmw_rsp_i[23] tcmw_rsp_i[70]}}
  {input 1567 {tcmr_rsp_i[25] tcmr_rsp_i[29] tcmr_rsp_i[45] tcmr_rsp_i[58] tcmw_rsp_i[25]
      tcmw_rsp_i[29] tcmw_rsp_i[45] tcmw_rsp_i[58]}}
  {input 1568 {tcmr_rsp_i[26] tcmr_rsp_i[64] tcmr_rsp_i[68] tcmw_rsp_i[26] tcmw_rsp_i[64]
      tcmw_rsp_i[68]}}
  {input 1570 {tcmr_rsp_i[63] tcmw_rsp_i[63]}}
  {input 1571 {tcmr_rsp_i[40] tcmr_rsp_i[41] tcmr_rsp_i[42] tcmr_rsp_i[44] tcmr_rsp_i[46]
      tcmr_rsp_i[66] tcmw_rsp_i[40] tcmw_rsp_i[41] tcmw_rsp_i[42] tcmw_rsp_i[44] tcmw_rsp_i[46]
      tcmw_rsp_i[66]}}
  {input 1572 {tcmr_rsp_i[27] tcmr_rsp_i[59] tcmr_rsp_i[60] tcmw_rsp_i[27] tcmw_rsp_i[59]
      tcmw_rsp_i[60]}}
  {input 1576 {tcmr_rsp_i[51] tcmr_rsp_i[67] tcmw_rsp_i[51] tcmw_rsp_i[67]}}
  {input 1577 {tcmr_rsp_i[48] tcmr_rsp_i[52] tcmr_rsp_i[54] tcmw_rsp_i[48] tcmw_rsp_i[52]
      tcmw_rsp_i[54]}}
  {input 1578 {tcmr_rsp_i[24] tcmr_rsp_i[50] tcmw_rsp_i[24] tcmw_rsp_i[50]}}
  {input 1579 {tcmr_rsp_i[30] tcmw_rsp_i[30]}}
  {input 1580 {tcmr_rsp_i[39] tcmw_rsp_i[39]}}
  {input 1581 {tcmr_rsp_i[47] tcmw_rsp_i[47]}}
  {input 1586 {tcmr_rsp_i[55] tcmw_rsp_i[55]}}
  {input 1587 {tcmr_rsp_i[57] tcmr_rsp_i[61] tcmw_rsp_i[57] tcmw_rsp_i[61]}}
  {input 1589 {tcmr_rsp_i[11] tcmw_rsp_i[11]}}
  {input 1594 {tcmr_rsp_i[56] tcmw_rsp_i[56]}}
  {input 1595 {tcmr_rsp_i[62] tcmw_rsp_i[62]}}
  {input 1605 {tcmr_rsp_i[43] tcmw_rsp_i[43]}}
  {input 1915 {tcmw_req_ready_i}}
  {input 1935 {tcmr_req_ready_i}}
  {output 0 {rbr_req_o[0] rbr_req_o[1] rbr_req_o[2] rbr_req_o[3] rbr_req_o[4] rbr_req_o[5]
      rbr_req_o[6] rbr_req_o[7] rbr_req_o[8] rbr_req_o[9] rbr_req_o[10] rbr_req_o[11]
      rbr_req_o[12] rbr_req_o[13] rbr_req_o[14] rbr_req_o[15] rbr_req_o[16] rbr_req_o[17]
      rbr_req_o[18] rbr_req_o[19] rbr_req_o[20] rbr_req_o[21] rbr_req_o[22] rbr_req_o[23]
      rbr_req_o[24] rbr_req_o[25] rbr_req_o[26] rbr_req_o[27] rbr_req_o[28] rbr_req_o[29]
      rbr_req_o[30] rbr_req_o[31] rbr_req_o[32] rbr_req_o[33] rbr_req_o[34] rbr_req_o[35]
      rbr_req_o[36] rbr_req_o[37] rbr_req_o[38] rbr_req_o[69] rbr_req_o[70] rbr_req_o[71]
      rbr_req_o[72] rbr_req_o[73] rbw_req_o[36] rbw_req_o[37] rbw_req_o[38] rbw_req_o[69]
      rbw_req_o[70] rbw_req_o[71] rbw_req_o[72] rbw_req_o[73] tcmr_req_o[2] tcmr_req_o[3]
      tcmr_req_o[4] tcmr_req_o[5] tcmr_req_o[6] tcmr_req_o[7] tcmr_req_o[8] tcmr_req_o[9]
      tcmr_req_o[10] tcmr_req_o[11] tcmr_req_o[12] tcmr_req_o[13] tcmr_req_o[14] tcmr_req_o[15]
      tcmr_req_o[16] tcmr_req_o[17] tcmr_req_o[18] tcmr_req_o[19] tcmr_req_o[20] tcmr_req_o[21]
      tcmr_req_o[22] tcmr_req_o[23] tcmr_req_o[24] tcmr_req_o[25] tcmr_req_o[26] tcmr_req_o[27]
      tcmr_req_o[28] tcmr_req_o[29] tcmr_req_o[30] tcmr_req_o[31] tcmr_req_o[32] tcmr_req_o[33]
      tcmr_req_o[34] tcmr_req_o[35] tcmr_req_o[36] tcmr_req_o[37] tcmr_req_o[38] tcmr_req_o[39]
      tcmr_req_o[40] tcmr_req_o[41] tcmr_req_o[42] tcmr_req_o[43] tcmr_req_o[44] tcmr_req_o[45]
      tcmr_req_o[46] tcmr_req_o[47] tcmr_req_o[48] tcmr_req_o[49] tcmr_req_o[50] tcmr_req_o[51]
      tcmr_req_o[52] tcmr_req_o[53] tcmr_req_o[54] tcmr_req_o[55] tcmr_req_o[56] tcmr_req_o[57]
      tcmr_req_o[58] tcmr_req_o[59] tcmr_req_o[60] tcmr_req_o[61] tcmr_req_o[62] tcmr_req_o[63]
      tcmr_req_o[64] tcmr_req_o[65] tcmr_req_o[66] tcmr_req_o[67] tcmr_req_o[76] tcmr_req_o[77]
      tcmr_req_o[78] tcmr_req_o[79] tcmr_req_o[80] tcmr_req_o[81] tcmr_req_o[82] tcmr_req_o[83]
      tcmr_req_o[84] tcmr_req_o[115] tcmr_req_o[116] tcmr_req_o[117] tcmr_req_o[118]
      tcmr_req_o[119] tcmw_req_o[0] tcmw_req_o[1] tcmw_req_o[2] tcmw_req_o[3] tcmw_req_o[76]
      tcmw_req_o[77] tcmw_req_o[78] tcmw_req_o[79] tcmw_req_o[80] tcmw_req_o[81] tcmw_req_o[82]
      tcmw_req_o[83] tcmw_req_o[84] tcmw_req_o[115] tcmw_req_o[116] tcmw_req_o[117]
      tcmw_req_o[118] tcmw_req_o[119]}}
  {output 750 {s_ar_ready_o s_aw_ready_o s_b_o[0] s_b_o[1] s_b_o[2] s_b_o[3] s_b_o[4] s_b_o[5]
      s_b_valid_o s_r_o[0] s_r_o[1] s_r_o[2] s_r_o[3] s_r_o[4] s_r_o[5] s_r_o[6] s_r_o[7]
      s_r_o[8] s_r_o[9] s_r_o[10] s_r_o[11] s_r_o[12] s_r_o[13] s_r_o[14] s_r_o[15] s_r_o[16]
      s_r_o[17] s_r_o[18] s_r_o[19] s_r_o[20] s_r_o[21] s_r_o[22] s_r_o[23] s_r_o[24] s_r_o[25]
      s_r_o[26] s_r_o[27] s_r_o[28] s_r_o[29] s_r_o[30] s_r_o[31] s_r_o[32] s_r_o[33] s_r_o[34]
      s_r_o[35] s_r_o[36] s_r_o[37] s_r_o[38] s_r_valid_o s_w_ready_o}}
  {output 1146 {rbr_req_o[39]}}
  {output 1150 {rbw_req_o[1] rbw_req_o[2] rbw_req_o[3] rbw_req_o[4] rbw_req_o[5] rbw_req_o[6]
      rbw_req_o[7] rbw_req_o[8] rbw_req_o[9] rbw_req_o[10] rbw_req_o[11] rbw_req_o[12]
      rbw_req_o[13] rbw_req_o[14] rbw_req_o[15] rbw_req_o[16] rbw_req_o[17] rbw_req_o[18]
      rbw_req_o[19] rbw_req_o[20] rbw_req_o[21] rbw_req_o[22] rbw_req_o[23] rbw_req_o[24]
      rbw_req_o[25] rbw_req_o[26] rbw_req_o[27] rbw_req_o[28] rbw_req_o[29] rbw_req_o[30]}}
  {output 1165 {rbw_req_o[32] rbw_req_o[33] rbw_req_o[34] rbw_req_o[35]}}
  {output 1176 {rbw_req_o[0]}}
  {output 1177 {rbw_req_o[31]}}
  {output 1183 {rbw_req_o[39]}}
  {output 1188 {rbw_req_o[41]}}
  {output 1189 {rbr_req_o[40] rbw_req_o[40]}}
  {output 1190 {rbw_req_o[42] rbw_req_o[43] rbw_req_o[45] rbw_req_o[47]}}
  {output 1191 {rbw_req_o[48]}}
  {output 1192 {rbr_req_o[43] rbw_req_o[44] rbw_req_o[46]}}
  {output 1193 {rbr_req_o[46]}}
  {output 1194 {rbr_req_o[42]}}
  {output 1195 {rbr_req_o[44] rbr_req_o[47]}}
  {output 1196 {rbr_req_o[41] rbr_req_o[48]}}
  {output 1198 {rbr_req_o[45]}}
  {output 1206 {rbw_req_valid_o}}
  {output 1219 {rbw_req_o[52]}}
  {output 1224 {rbr_req_o[52]}}
  {output 1225 {rbw_req_o[50]}}
  {output 1229 {rbr_req_valid_o}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7]
      err_o[8] err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16]
      err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25]
      err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34]
      err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43]
      err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51] err_o[52]
      err_o[53] err_o[54] err_o[55] err_o[56] err_o[57]}}
  {output 1245 {rbr_req_o[50] rbw_req_o[49]}}
  {output 1249 {boot_release_o}}
  {output 1250 {rbr_req_o[49]}}
  {output 1253 {rbw_req_o[51]}}
  {output 1255 {rbr_req_o[51]}}
  {output 1269 {rbw_req_o[53]}}
  {output 1287 {rbr_req_o[53]}}
  {output 1303 {rbw_req_o[55]}}
  {output 1305 {rbw_req_o[56]}}
  {output 1307 {rbw_req_o[54]}}
  {output 1314 {err_o[58]}}
  {output 1317 {rbr_req_o[55]}}
  {output 1319 {rbr_req_o[56]}}
  {output 1322 {rbr_req_o[54]}}
  {output 1334 {rbw_req_o[62]}}
  {output 1336 {rbw_req_o[59]}}
  {output 1337 {rbw_req_o[60]}}
  {output 1338 {rbw_req_o[57] rbw_req_o[66]}}
  {output 1340 {rbw_req_o[63]}}
  {output 1342 {rbw_req_o[64]}}
  {output 1348 {rbr_req_o[62] rbw_req_o[58]}}
  {output 1350 {rbr_req_o[59]}}
  {output 1351 {rbr_req_o[60]}}
  {output 1352 {rbr_req_o[66]}}
  {output 1353 {rbr_req_o[57]}}
  {output 1355 {rbr_req_o[63]}}
  {output 1357 {rbr_req_o[64]}}
  {output 1363 {rbr_req_o[58]}}
  {output 1369 {rbw_req_o[67]}}
  {output 1371 {rbw_req_o[68]}}
  {output 1372 {rbw_req_o[65]}}
  {output 1373 {rbw_req_o[61]}}
  {output 1383 {rbr_req_o[67]}}
  {output 1386 {rbr_req_o[68]}}
  {output 1387 {rbr_req_o[61] rbr_req_o[65]}}
  {output 1633 {tcmr_req_o[0]}}
  {output 1635 {tcmr_req_o[1]}}
  {output 1667 {tcmw_req_o[31]}}
  {output 1668 {tcmw_req_o[23] tcmw_req_o[25] tcmw_req_o[34]}}
  {output 1669 {tcmw_req_o[6] tcmw_req_o[18] tcmw_req_o[24] tcmw_req_o[29]}}
  {output 1670 {tcmw_req_o[8]}}
  {output 1671 {tcmw_req_o[9] tcmw_req_o[10] tcmw_req_o[32]}}
  {output 1675 {tcmw_req_o[14]}}
  {output 1676 {tcmw_req_o[5] tcmw_req_o[13] tcmw_req_o[16]}}
  {output 1677 {tcmw_req_o[12] tcmw_req_o[21]}}
  {output 1678 {tcmw_req_o[11] tcmw_req_o[15] tcmw_req_o[33] tcmw_req_o[63]}}
  {output 1679 {tcmw_req_o[7] tcmw_req_o[27] tcmw_req_o[28] tcmw_req_o[30] tcmw_req_o[55]
      tcmw_req_o[57] tcmw_req_o[66]}}
  {output 1680 {tcmw_req_o[38] tcmw_req_o[50] tcmw_req_o[56] tcmw_req_o[61]}}
  {output 1681 {tcmw_req_o[17] tcmw_req_o[19] tcmw_req_o[40]}}
  {output 1682 {tcmw_req_o[20] tcmw_req_o[22] tcmw_req_o[26] tcmw_req_o[41] tcmw_req_o[42]
      tcmw_req_o[64]}}
  {output 1686 {tcmw_req_o[46]}}
  {output 1687 {tcmw_req_o[37] tcmw_req_o[45] tcmw_req_o[48] tcmw_req_o[65]}}
  {output 1688 {tcmw_req_o[44] tcmw_req_o[53] tcmw_req_o[62]}}
  {output 1689 {tcmw_req_o[43] tcmw_req_o[47]}}
  {output 1690 {tcmw_req_o[39] tcmw_req_o[51] tcmw_req_o[59] tcmw_req_o[60]}}
  {output 1691 {tcmw_req_o[52]}}
  {output 1692 {tcmw_req_o[49]}}
  {output 1693 {tcmw_req_o[54] tcmw_req_o[58]}}
  {output 1704 {tcmw_req_o[35]}}
  {output 1712 {tcmw_req_o[4]}}
  {output 1715 {tcmw_req_o[67]}}
  {output 1723 {tcmw_req_o[36]}}
  {output 1849 {tcmw_req_o[68]}}
  {output 1850 {tcmw_req_o[70]}}
  {output 1851 {tcmw_req_o[69] tcmw_req_o[71]}}
  {output 1852 {tcmw_req_o[72]}}
  {output 1854 {tcmw_req_o[73] tcmw_req_o[74] tcmw_req_o[75]}}
  {output 1855 {tcmr_req_o[72] tcmr_req_o[73] tcmr_req_o[74] tcmr_req_o[75]}}
  {output 1888 {tcmr_req_o[85]}}
  {output 1927 {tcmw_req_o[90]}}
  {output 1928 {tcmw_req_o[86]}}
  {output 1930 {tcmw_req_o[88] tcmw_req_o[91]}}
  {output 1934 {tcmw_req_o[87]}}
  {output 1936 {tcmr_req_o[86] tcmw_req_o[85] tcmw_req_o[89] tcmw_req_o[93]}}
  {output 1939 {tcmr_req_o[90]}}
  {output 1940 {tcmw_req_o[92]}}
  {output 1945 {tcmr_req_o[88]}}
  {output 1948 {tcmr_req_o[89]}}
  {output 1950 {tcmr_req_o[69] tcmr_req_o[70] tcmr_req_o[71] tcmr_req_o[91] tcmr_req_o[92]}}
  {output 1952 {tcmr_req_o[93]}}
  {output 1953 {tcmr_req_o[87]}}
  {output 1986 {tcmr_req_o[68]}}
  {output 2051 {tcmw_req_valid_o}}
  {output 2066 {tcmw_req_o[94]}}
  {output 2080 {tcmr_req_o[94]}}
  {output 2091 {tcmr_req_valid_o}}
  {output 2093 {tcmw_req_o[103]}}
  {output 2101 {tcmr_req_o[103]}}
  {output 2102 {tcmw_req_o[105] tcmw_req_o[112]}}
  {output 2103 {tcmw_req_o[106]}}
  {output 2104 {tcmw_req_o[109]}}
  {output 2105 {tcmw_req_o[100] tcmw_req_o[110]}}
  {output 2106 {tcmw_req_o[97] tcmw_req_o[107]}}
  {output 2107 {tcmw_req_o[95] tcmw_req_o[98] tcmw_req_o[108]}}
  {output 2108 {tcmr_req_o[105] tcmr_req_o[106] tcmr_req_o[112]}}
  {output 2110 {tcmr_req_o[109]}}
  {output 2111 {tcmr_req_o[97] tcmr_req_o[100] tcmr_req_o[110]}}
  {output 2112 {tcmr_req_o[98] tcmr_req_o[107] tcmr_req_o[108]}}
  {output 2113 {tcmr_req_o[95]}}
  {output 2117 {tcmw_req_o[101] tcmw_req_o[104] tcmw_req_o[113]}}
  {output 2118 {tcmw_req_o[102] tcmw_req_o[111] tcmw_req_o[114]}}
  {output 2119 {tcmw_req_o[96] tcmw_req_o[99]}}
  {output 2123 {tcmr_req_o[101] tcmr_req_o[113]}}
  {output 2124 {tcmr_req_o[96] tcmr_req_o[99] tcmr_req_o[102]}}
  {output 2125 {tcmr_req_o[104] tcmr_req_o[111] tcmr_req_o[114]}}
}
dict set idscp_budgets idscp_dm_top {
  {input 0 {mbist_reg_hit_i mbist_reg_rdata_i[0] mbist_reg_rdata_i[1] mbist_reg_rdata_i[2]
      mbist_reg_rdata_i[3] mbist_reg_rdata_i[4] mbist_reg_rdata_i[5] mbist_reg_rdata_i[6]
      mbist_reg_rdata_i[7] mbist_reg_rdata_i[8] mbist_reg_rdata_i[9] mbist_reg_rdata_i[10]
      mbist_reg_rdata_i[11] mbist_reg_rdata_i[12] mbist_reg_rdata_i[13] mbist_reg_rdata_i[14]
      mbist_reg_rdata_i[15] mbist_reg_rdata_i[16] mbist_reg_rdata_i[17] mbist_reg_rdata_i[18]
      mbist_reg_rdata_i[19] mbist_reg_rdata_i[20] mbist_reg_rdata_i[21] mbist_reg_rdata_i[22]
      mbist_reg_rdata_i[23] mbist_reg_rdata_i[24] mbist_reg_rdata_i[25] mbist_reg_rdata_i[26]
      mbist_reg_rdata_i[27] mbist_reg_rdata_i[28] mbist_reg_rdata_i[29] mbist_reg_rdata_i[30]
      mbist_reg_rdata_i[31] mem_rsp_i[0] mem_rsp_i[3] mem_rsp_i[68] mem_rsp_i[69] mem_rsp_i[70]
      mem_rsp_i[71] mem_rsp_i[72] mem_rsp_i[73] mem_rsp_i[74] mem_rsp_i[75] mem_rsp_i[76]
      mem_rsp_i[77] mem_rsp_i[78] tcm_rsp_i[0] tcm_rsp_i[1] tcm_rsp_i[2] tcm_rsp_i[3]
      tcm_rsp_i[4] trace_reg_hit_i trace_reg_rdata_i[0] trace_reg_rdata_i[1]
      trace_reg_rdata_i[2] trace_reg_rdata_i[3] trace_reg_rdata_i[4] trace_reg_rdata_i[5]
      trace_reg_rdata_i[6] trace_reg_rdata_i[7] trace_reg_rdata_i[8] trace_reg_rdata_i[9]
      trace_reg_rdata_i[10] trace_reg_rdata_i[11] trace_reg_rdata_i[12] trace_reg_rdata_i[13]
      trace_reg_rdata_i[14] trace_reg_rdata_i[15] trace_reg_rdata_i[16] trace_reg_rdata_i[17]
      trace_reg_rdata_i[18] trace_reg_rdata_i[19] trace_reg_rdata_i[20] trace_reg_rdata_i[21]
      trace_reg_rdata_i[22] trace_reg_rdata_i[23] trace_reg_rdata_i[24] trace_reg_rdata_i[25]
      trace_reg_rdata_i[26] trace_reg_rdata_i[27] trace_reg_rdata_i[28] trace_reg_rdata_i[29]
      trace_reg_rdata_i[30] trace_reg_rdata_i[31]}}
  {input 531 {hart_restart_i[1]}}
  {input 544 {hart_restart_i[0]}}
  {input 750 {paddr_i[0] paddr_i[1] paddr_i[2] paddr_i[3] paddr_i[4] paddr_i[5] paddr_i[6]
      paddr_i[7] paddr_i[8] paddr_i[9] paddr_i[10] paddr_i[11] penable_i psel_i pstrb_i[0]
      pstrb_i[1] pstrb_i[2] pstrb_i[3] pwdata_i[0] pwdata_i[1] pwdata_i[2] pwdata_i[3]
      pwdata_i[4] pwdata_i[5] pwdata_i[6] pwdata_i[7] pwdata_i[8] pwdata_i[9] pwdata_i[10]
      pwdata_i[11] pwdata_i[12] pwdata_i[13] pwdata_i[14] pwdata_i[15] pwdata_i[16]
      pwdata_i[17] pwdata_i[18] pwdata_i[19] pwdata_i[20] pwdata_i[21] pwdata_i[22]
      pwdata_i[23] pwdata_i[24] pwdata_i[25] pwdata_i[26] pwdata_i[27] pwdata_i[28]
      pwdata_i[29] pwdata_i[30] pwdata_i[31] pwrite_i}}
  {input 1087 {cmp_dbg_rsp_i[0]}}
  {input 1088 {cmp_dbg_rsp_i[1]}}
  {input 1097 {cmp_dbg_rsp_i[2]}}
  {input 1121 {rb_rsp_i[0]}}
  {input 1133 {rb_rsp_valid_i}}
  {input 1144 {cmp_dbg_rsp_i[39]}}
  {input 1148 {cmp_dbg_rsp_i[38]}}
  {input 1154 {cmp_dbg_rsp_i[37]}}
  {input 1158 {mem_rsp_valid_i}}
  {input 1161 {mem_rsp_i[1] mem_rsp_i[2]}}
  {input 1169 {cmp_dbg_rsp_i[40]}}
  {input 1183 {cc_dbg_rsp_i[1] cmp_dbg_rsp_i[35]}}
  {input 1187 {cc_dbg_rsp_i[0]}}
  {input 1189 {cmp_dbg_rsp_i[36]}}
  {input 1193 {cc_dbg_rsp_i[2]}}
  {input 1195 {cmp_dbg_rsp_i[74] rb_rsp_i[2] rb_rsp_i[3] rb_rsp_i[4] rb_rsp_i[6] rb_rsp_i[8]}}
  {input 1196 {rb_rsp_i[25] rb_rsp_i[26] rb_rsp_i[30] rb_rsp_i[32]}}
  {input 1199 {cmp_dbg_rsp_i[73] rb_rsp_i[13]}}
  {input 1201 {rb_rsp_i[28]}}
  {input 1202 {rb_rsp_i[12]}}
  {input 1203 {rb_rsp_i[9] rb_rsp_i[10] rb_rsp_i[14] rb_rsp_i[16]}}
  {input 1206 {cmp_dbg_rsp_i[75]}}
  {input 1207 {rb_rsp_i[17]}}
  {input 1208 {rb_rsp_i[19] rb_rsp_i[23]}}
  {input 1211 {rb_rsp_i[18] rb_rsp_i[21] rb_rsp_i[29]}}
  {input 1212 {rb_rsp_i[24]}}
  {input 1213 {rb_rsp_i[7]}}
  {input 1218 {rb_rsp_i[20]}}
  {input 1221 {rb_rsp_i[11] rb_rsp_i[15]}}
  {input 1222 {rb_rsp_i[5]}}
  {input 1223 {rb_rsp_i[1] rb_rsp_i[27] rb_rsp_i[31]}}
  {input 1226 {cc_dbg_rsp_i[36]}}
  {input 1227 {rb_rsp_i[22]}}
  {input 1234 {cc_dbg_rsp_i[35]}}
  {input 1247 {mem_rsp_i[10]}}
  {input 1248 {mem_rsp_i[5] mem_rsp_i[6] mem_rsp_i[7] mem_rsp_i[9] mem_rsp_i[11]}}
  {input 1249 {mem_rsp_i[29] mem_rsp_i[33]}}
  {input 1250 {mem_rsp_i[25] mem_rsp_i[28] mem_rsp_i[32] mem_rsp_i[35]}}
  {input 1251 {mem_rsp_i[21] mem_rsp_i[24] mem_rsp_i[27] mem_rsp_i[31]}}
  {input 1252 {mem_rsp_i[16]}}
  {input 1256 {mem_rsp_i[12] mem_rsp_i[13] mem_rsp_i[15] mem_rsp_i[17] mem_rsp_i[19]}}
  {input 1257 {mem_rsp_i[4]}}
  {input 1258 {mem_rsp_i[23]}}
  {input 1260 {mem_rsp_i[20] mem_rsp_i[22] mem_rsp_i[26]}}
  {input 1261 {mem_rsp_i[8]}}
  {input 1262 {mem_rsp_i[30] mem_rsp_i[34]}}
  {input 1263 {mem_rsp_i[37]}}
  {input 1265 {mem_rsp_i[14] mem_rsp_i[18]}}
  {input 1268 {cmp_dbg_rsp_i[3] cmp_dbg_rsp_i[5] cmp_dbg_rsp_i[6] cmp_dbg_rsp_i[7]
      cmp_dbg_rsp_i[8] cmp_dbg_rsp_i[9] cmp_dbg_rsp_i[10] cmp_dbg_rsp_i[11] cmp_dbg_rsp_i[12]
      cmp_dbg_rsp_i[13] cmp_dbg_rsp_i[14] cmp_dbg_rsp_i[15] cmp_dbg_rsp_i[16] cmp_dbg_rsp_i[17]
      cmp_dbg_rsp_i[18] cmp_dbg_rsp_i[19] cmp_dbg_rsp_i[20] cmp_dbg_rsp_i[21] cmp_dbg_rsp_i[22]
      cmp_dbg_rsp_i[23] cmp_dbg_rsp_i[24] cmp_dbg_rsp_i[25] cmp_dbg_rsp_i[26] cmp_dbg_rsp_i[41]
      cmp_dbg_rsp_i[43] cmp_dbg_rsp_i[44] cmp_dbg_rsp_i[45] cmp_dbg_rsp_i[46] cmp_dbg_rsp_i[47]
      cmp_dbg_rsp_i[48] cmp_dbg_rsp_i[49] cmp_dbg_rsp_i[50] cmp_dbg_rsp_i[51] cmp_dbg_rsp_i[52]
      cmp_dbg_rsp_i[53] cmp_dbg_rsp_i[54] cmp_dbg_rsp_i[55] cmp_dbg_rsp_i[56] cmp_dbg_rsp_i[57]
      cmp_dbg_rsp_i[58] cmp_dbg_rsp_i[59] cmp_dbg_rsp_i[60] cmp_dbg_rsp_i[61] cmp_dbg_rsp_i[62]
      cmp_dbg_rsp_i[63] cmp_dbg_rsp_i[64]}}
  {input 1270 {cmp_dbg_rsp_i[4] cmp_dbg_rsp_i[27] cmp_dbg_rsp_i[28] cmp_dbg_rsp_i[29]
      cmp_dbg_rsp_i[30] cmp_dbg_rsp_i[31] cmp_dbg_rsp_i[32] cmp_dbg_rsp_i[33] cmp_dbg_rsp_i[34]
      cmp_dbg_rsp_i[42] cmp_dbg_rsp_i[65] cmp_dbg_rsp_i[66] cmp_dbg_rsp_i[67] cmp_dbg_rsp_i[68]
      cmp_dbg_rsp_i[69] cmp_dbg_rsp_i[70] cmp_dbg_rsp_i[71] cmp_dbg_rsp_i[72]}}
  {input 1271 {rb_req_ready_i}}
  {input 1272 {mem_rsp_i[36]}}
  {input 1278 {cc_dbg_rsp_i[37]}}
  {input 1286 {mem_rsp_i[61] mem_rsp_i[65]}}
  {input 1287 {mem_rsp_i[42] mem_rsp_i[67]}}
  {input 1288 {mem_rsp_i[38] mem_rsp_i[39] mem_rsp_i[41] mem_rsp_i[43]}}
  {input 1291 {mem_rsp_i[53] mem_rsp_i[56] mem_rsp_i[57] mem_rsp_i[59] mem_rsp_i[60]
      mem_rsp_i[63] mem_rsp_i[64]}}
  {input 1292 {mem_rsp_i[48]}}
  {input 1293 {mem_rsp_i[45] mem_rsp_i[49] mem_rsp_i[51]}}
  {input 1296 {mem_rsp_i[44] mem_rsp_i[47]}}
  {input 1298 {mem_rsp_i[40] mem_rsp_i[55]}}
  {input 1299 {cc_dbg_rsp_i[3] cc_dbg_rsp_i[5] cc_dbg_rsp_i[7] cc_dbg_rsp_i[8] cc_dbg_rsp_i[10]
      cc_dbg_rsp_i[13] cc_dbg_rsp_i[14] cc_dbg_rsp_i[16] cc_dbg_rsp_i[17] cc_dbg_rsp_i[18]
      cc_dbg_rsp_i[19] cc_dbg_rsp_i[20] cc_dbg_rsp_i[22] cc_dbg_rsp_i[23] cc_dbg_rsp_i[26]
      cc_dbg_rsp_i[28] cc_dbg_rsp_i[30] cc_dbg_rsp_i[32] cc_dbg_rsp_i[33]}}
  {input 1300 {cc_dbg_rsp_i[9] cc_dbg_rsp_i[21] cc_dbg_rsp_i[25] mem_rsp_i[52]}}
  {input 1301 {mem_rsp_i[46] mem_rsp_i[50] mem_rsp_i[54] mem_rsp_i[58] mem_rsp_i[62]
      mem_rsp_i[66]}}
  {input 1303 {cc_dbg_rsp_i[6] cc_dbg_rsp_i[11] cc_dbg_rsp_i[12] cc_dbg_rsp_i[15]
      cc_dbg_rsp_i[27] cc_dbg_rsp_i[31]}}
  {input 1305 {cc_dbg_rsp_i[4] cc_dbg_rsp_i[24] cc_dbg_rsp_i[29]}}
  {input 1307 {cc_dbg_rsp_i[34]}}
  {input 1400 {tcm_rsp_i[6]}}
  {input 1401 {tcm_rsp_i[5]}}
  {input 1492 {tcm_rsp_valid_i}}
  {input 1547 {tcm_rsp_i[13]}}
  {input 1550 {tcm_rsp_i[8] tcm_rsp_i[10] tcm_rsp_i[31] tcm_rsp_i[38]}}
  {input 1551 {tcm_rsp_i[9] tcm_rsp_i[12] tcm_rsp_i[14]}}
  {input 1552 {tcm_rsp_i[28] tcm_rsp_i[32] tcm_rsp_i[36]}}
  {input 1555 {tcm_rsp_i[17] tcm_rsp_i[49] tcm_rsp_i[53]}}
  {input 1556 {tcm_rsp_i[19] tcm_rsp_i[21]}}
  {input 1557 {tcm_rsp_i[18] tcm_rsp_i[34]}}
  {input 1559 {tcm_rsp_i[33] tcm_rsp_i[37] tcm_rsp_i[65] tcm_rsp_i[69]}}
  {input 1560 {tcm_rsp_i[7]}}
  {input 1561 {tcm_rsp_i[15] tcm_rsp_i[16] tcm_rsp_i[20] tcm_rsp_i[22]}}
  {input 1562 {tcm_rsp_i[35]}}
  {input 1566 {tcm_rsp_i[23] tcm_rsp_i[70]}}
  {input 1567 {tcm_rsp_i[25] tcm_rsp_i[29] tcm_rsp_i[45] tcm_rsp_i[58]}}
  {input 1568 {tcm_rsp_i[26] tcm_rsp_i[64] tcm_rsp_i[68]}}
  {input 1570 {tcm_rsp_i[63]}}
  {input 1571 {tcm_rsp_i[40] tcm_rsp_i[41] tcm_rsp_i[42] tcm_rsp_i[44] tcm_rsp_i[46]
      tcm_rsp_i[66]}}
  {input 1572 {tcm_rsp_i[27] tcm_rsp_i[59] tcm_rsp_i[60]}}
  {input 1576 {tcm_rsp_i[51] tcm_rsp_i[67]}}
  {input 1577 {tcm_rsp_i[48] tcm_rsp_i[52] tcm_rsp_i[54]}}
  {input 1578 {tcm_rsp_i[24] tcm_rsp_i[50]}}
  {input 1579 {tcm_rsp_i[30]}}
  {input 1580 {tcm_rsp_i[39]}}
  {input 1581 {tcm_rsp_i[47]}}
  {input 1586 {tcm_rsp_i[55]}}
  {input 1587 {tcm_rsp_i[57] tcm_rsp_i[61]}}
  {input 1589 {tcm_rsp_i[11]}}
  {input 1594 {tcm_rsp_i[56]}}
  {input 1595 {tcm_rsp_i[62]}}
  {input 1605 {tcm_rsp_i[43]}}
  {input 2008 {mem_req_ready_i}}
  {input 2092 {tcm_req_ready_i}}
  {output 0 {cc_trig_o[0] cc_trig_o[1] cc_trig_o[70] cc_trig_o[71] cc_trig_o[140]
      cc_trig_o[141] cc_trig_o[210] cc_trig_o[211] cmp_trig_o[0] cmp_trig_o[1] cmp_trig_o[70]
      cmp_trig_o[71] cmp_trig_o[140] cmp_trig_o[141] cmp_trig_o[210] cmp_trig_o[211]
      cmp_trig_o[280] cmp_trig_o[281] cmp_trig_o[350] cmp_trig_o[351] cmp_trig_o[420]
      cmp_trig_o[421] cmp_trig_o[490] cmp_trig_o[491] mbist_reg_addr_o[0] mbist_reg_addr_o[1]
      mbist_reg_addr_o[2] mbist_reg_addr_o[3] mbist_reg_addr_o[4] mbist_reg_addr_o[5]
      mbist_reg_addr_o[6] mbist_reg_addr_o[7] mbist_reg_strb_o[0] mbist_reg_strb_o[1]
      mbist_reg_strb_o[2] mbist_reg_strb_o[3] mbist_reg_wdata_o[0] mbist_reg_wdata_o[1]
      mbist_reg_wdata_o[2] mbist_reg_wdata_o[3] mbist_reg_wdata_o[4] mbist_reg_wdata_o[5]
      mbist_reg_wdata_o[6] mbist_reg_wdata_o[7] mbist_reg_wdata_o[8] mbist_reg_wdata_o[9]
      mbist_reg_wdata_o[10] mbist_reg_wdata_o[11] mbist_reg_wdata_o[12] mbist_reg_wdata_o[13]
      mbist_reg_wdata_o[14] mbist_reg_wdata_o[15] mbist_reg_wdata_o[16] mbist_reg_wdata_o[17]
      mbist_reg_wdata_o[18] mbist_reg_wdata_o[19] mbist_reg_wdata_o[20] mbist_reg_wdata_o[21]
      mbist_reg_wdata_o[22] mbist_reg_wdata_o[23] mbist_reg_wdata_o[24] mbist_reg_wdata_o[25]
      mbist_reg_wdata_o[26] mbist_reg_wdata_o[27] mbist_reg_wdata_o[28] mbist_reg_wdata_o[29]
      mbist_reg_wdata_o[30] mbist_reg_wdata_o[31] mbist_reg_wr_o mem_req_o[0] mem_req_o[1]
      mem_req_o[74] mem_req_o[75] mem_req_o[78] mem_req_o[112] mem_req_o[113] mem_req_o[114]
      mem_req_o[115] mem_req_o[116] mem_req_o[117] mem_req_o[118] mem_req_o[119] mem_req_o[120]
      mem_req_o[121] rb_req_o[69] rb_req_o[70] rb_req_o[71] rb_req_o[72] rb_req_o[73]
      tcm_req_o[0] tcm_req_o[1] tcm_req_o[2] tcm_req_o[3] tcm_req_o[76] tcm_req_o[77]
      tcm_req_o[78] tcm_req_o[79] tcm_req_o[81] tcm_req_o[82] tcm_req_o[83] tcm_req_o[84]
      tcm_req_o[115] tcm_req_o[116] tcm_req_o[117] tcm_req_o[118] tcm_req_o[119]
      trace_reg_addr_o[0] trace_reg_addr_o[1] trace_reg_addr_o[2] trace_reg_addr_o[3]
      trace_reg_addr_o[4] trace_reg_addr_o[5] trace_reg_addr_o[6] trace_reg_strb_o[0]
      trace_reg_strb_o[1] trace_reg_strb_o[2] trace_reg_strb_o[3] trace_reg_wdata_o[0]
      trace_reg_wdata_o[1] trace_reg_wdata_o[2] trace_reg_wdata_o[3] trace_reg_wdata_o[4]
      trace_reg_wdata_o[5] trace_reg_wdata_o[6] trace_reg_wdata_o[7] trace_reg_wdata_o[8]
      trace_reg_wdata_o[9] trace_reg_wdata_o[10] trace_reg_wdata_o[11] trace_reg_wdata_o[12]
      trace_reg_wdata_o[13] trace_reg_wdata_o[14] trace_reg_wdata_o[15] trace_reg_wdata_o[16]
      trace_reg_wdata_o[17] trace_reg_wdata_o[18] trace_reg_wdata_o[19] trace_reg_wdata_o[20]
      trace_reg_wdata_o[21] trace_reg_wdata_o[22] trace_reg_wdata_o[23] trace_reg_wdata_o[24]
      trace_reg_wdata_o[25] trace_reg_wdata_o[26] trace_reg_wdata_o[27] trace_reg_wdata_o[28]
      trace_reg_wdata_o[29] trace_reg_wdata_o[30] trace_reg_wdata_o[31] trace_reg_wr_o
      trace_trig_o[0] trace_trig_o[1] trace_trig_o[2] trace_trig_o[3] trace_trig_o[4]
      trace_trig_o[5] trace_trig_o[6] trace_trig_o[7] trace_trig_o[8] trace_trig_o[9]
      trace_trig_o[10] trace_trig_o[11] trace_trig_o[12] trace_trig_o[13] trace_trig_o[14]
      trace_trig_o[15] trace_trig_o[16] trace_trig_o[17] trace_trig_o[18] trace_trig_o[19]
      trace_trig_o[20] trace_trig_o[21] trace_trig_o[22] trace_trig_o[23] trace_trig_o[24]
      trace_trig_o[25] trace_trig_o[26] trace_trig_o[27] trace_trig_o[28] trace_trig_o[29]
      trace_trig_o[30] trace_trig_o[31] trace_trig_o[32] trace_trig_o[33] trace_trig_o[34]
      trace_trig_o[35] trace_trig_o[36] trace_trig_o[37] trace_trig_o[38] trace_trig_o[39]
      trace_trig_o[40] trace_trig_o[41] trace_trig_o[42] trace_trig_o[43] trace_trig_o[44]
      trace_trig_o[45] trace_trig_o[46] trace_trig_o[47] trace_trig_o[48] trace_trig_o[49]
      trace_trig_o[50] trace_trig_o[51] trace_trig_o[52] trace_trig_o[53] trace_trig_o[54]
      trace_trig_o[55] trace_trig_o[56] trace_trig_o[57] trace_trig_o[58] trace_trig_o[59]
      trace_trig_o[60] trace_trig_o[61] trace_trig_o[62] trace_trig_o[63] trace_trig_o[64]
      trace_trig_o[65] trace_trig_o[66] trace_trig_o[67] trace_trig_o[68] trace_trig_o[69]
      trace_trig_o[70] trace_trig_o[71] trace_trig_o[72] trace_trig_o[73] trace_trig_o[74]
      trace_trig_o[75] trace_trig_o[76] trace_trig_o[77] trace_trig_o[78] trace_trig_o[79]
      trace_trig_o[80] trace_trig_o[81] trace_trig_o[82] trace_trig_o[83] trace_trig_o[84]
      trace_trig_o[85] trace_trig_o[86] trace_trig_o[87] trace_trig_o[88] trace_trig_o[89]
      trace_trig_o[90] trace_trig_o[91] trace_trig_o[92] trace_trig_o[93] trace_trig_o[94]
      trace_trig_o[95] trace_trig_o[96] trace_trig_o[97] trace_trig_o[98] trace_trig_o[99]
      trace_trig_o[100] trace_trig_o[101] trace_trig_o[102] trace_trig_o[103] trace_trig_o[104]
      trace_trig_o[105] trace_trig_o[106] trace_trig_o[107] trace_trig_o[108] trace_trig_o[109]
      trace_trig_o[110] trace_trig_o[111] trace_trig_o[112] trace_trig_o[113] trace_trig_o[114]
      trace_trig_o[115] trace_trig_o[116] trace_trig_o[117] trace_trig_o[118] trace_trig_o[119]
      trace_trig_o[120] trace_trig_o[121] trace_trig_o[122] trace_trig_o[123] trace_trig_o[124]
      trace_trig_o[125] trace_trig_o[126] trace_trig_o[127] trace_trig_o[128] trace_trig_o[129]
      trace_trig_o[130] trace_trig_o[131] trace_trig_o[132] trace_trig_o[133] trace_trig_o[134]
      trace_trig_o[135] trace_trig_o[136] trace_trig_o[137] trace_trig_o[138] trace_trig_o[139]
      trace_trig_o[140] trace_trig_o[141] trace_trig_o[142] trace_trig_o[143] trace_trig_o[144]
      trace_trig_o[145] trace_trig_o[146] trace_trig_o[147] trace_trig_o[148] trace_trig_o[149]
      trace_trig_o[150] trace_trig_o[151] trace_trig_o[152] trace_trig_o[153] trace_trig_o[154]
      trace_trig_o[155] trace_trig_o[156] trace_trig_o[157] trace_trig_o[158] trace_trig_o[159]
      trace_trig_o[160] trace_trig_o[161] trace_trig_o[162] trace_trig_o[163] trace_trig_o[164]
      trace_trig_o[165] trace_trig_o[166] trace_trig_o[167] trace_trig_o[168] trace_trig_o[169]
      trace_trig_o[170] trace_trig_o[171] trace_trig_o[172] trace_trig_o[173] trace_trig_o[174]
      trace_trig_o[175] trace_trig_o[176] trace_trig_o[177] trace_trig_o[178] trace_trig_o[179]
      trace_trig_o[180] trace_trig_o[181] trace_trig_o[182] trace_trig_o[183] trace_trig_o[184]
      trace_trig_o[185] trace_trig_o[186] trace_trig_o[187] trace_trig_o[188] trace_trig_o[189]
      trace_trig_o[190] trace_trig_o[191] trace_trig_o[192] trace_trig_o[193] trace_trig_o[194]
      trace_trig_o[195] trace_trig_o[196] trace_trig_o[197] trace_trig_o[198] trace_trig_o[199]
      trace_trig_o[200] trace_trig_o[201] trace_trig_o[202] trace_trig_o[203] trace_trig_o[204]
      trace_trig_o[205] trace_trig_o[206] trace_trig_o[207] trace_trig_o[208] trace_trig_o[209]
      trace_trig_o[210] trace_trig_o[211] trace_trig_o[212] trace_trig_o[213] trace_trig_o[214]
      trace_trig_o[215] trace_trig_o[216] trace_trig_o[217] trace_trig_o[218] trace_trig_o[219]
      trace_trig_o[220] trace_trig_o[221] trace_trig_o[222] trace_trig_o[223] trace_trig_o[224]
      trace_trig_o[225] trace_trig_o[226] trace_trig_o[227] trace_trig_o[228] trace_trig_o[229]
      trace_trig_o[230] trace_trig_o[231] trace_trig_o[232] trace_trig_o[233] trace_trig_o[234]
      trace_trig_o[235] trace_trig_o[236] trace_trig_o[237] trace_trig_o[238] trace_trig_o[239]
      trace_trig_o[240] trace_trig_o[241] trace_trig_o[242] trace_trig_o[243] trace_trig_o[244]
      trace_trig_o[245] trace_trig_o[246] trace_trig_o[247] trace_trig_o[248] trace_trig_o[249]
      trace_trig_o[250] trace_trig_o[251] trace_trig_o[252] trace_trig_o[253] trace_trig_o[254]
      trace_trig_o[255] trace_trig_o[256] trace_trig_o[257] trace_trig_o[258] trace_trig_o[259]
      trace_trig_o[260] trace_trig_o[261] trace_trig_o[262] trace_trig_o[263] trace_trig_o[264]
      trace_trig_o[265] trace_trig_o[266] trace_trig_o[267] trace_trig_o[268] trace_trig_o[269]
      trace_trig_o[270] trace_trig_o[271] trace_trig_o[272] trace_trig_o[273] trace_trig_o[274]
      trace_trig_o[275] trace_trig_o[276] trace_trig_o[277] trace_trig_o[278] trace_trig_o[279]
      trace_trig_o[280] trace_trig_o[281] trace_trig_o[282] trace_trig_o[283] trace_trig_o[284]
      trace_trig_o[285] trace_trig_o[286] trace_trig_o[287] trace_trig_o[288] trace_trig_o[289]
      trace_trig_o[290] trace_trig_o[291] trace_trig_o[292] trace_trig_o[293] trace_trig_o[294]
      trace_trig_o[295] trace_trig_o[296] trace_trig_o[297] trace_trig_o[298] trace_trig_o[299]
      trace_trig_o[300] trace_trig_o[301] trace_trig_o[302] trace_trig_o[303] trace_trig_o[304]
      trace_trig_o[305] trace_trig_o[306] trace_trig_o[307] trace_trig_o[308] trace_trig_o[309]
      trace_trig_o[310] trace_trig_o[311] trace_trig_o[312] trace_trig_o[313] trace_trig_o[314]
      trace_trig_o[315] trace_trig_o[316] trace_trig_o[317] trace_trig_o[318] trace_trig_o[319]
      trace_trig_o[320] trace_trig_o[321] trace_trig_o[322] trace_trig_o[323] trace_trig_o[324]
      trace_trig_o[325] trace_trig_o[326] trace_trig_o[327] trace_trig_o[328] trace_trig_o[329]
      trace_trig_o[330] trace_trig_o[331] trace_trig_o[332] trace_trig_o[333] trace_trig_o[334]
      trace_trig_o[335] trace_trig_o[336] trace_trig_o[337] trace_trig_o[338] trace_trig_o[339]
      trace_trig_o[340] trace_trig_o[341] trace_trig_o[342] trace_trig_o[343] trace_trig_o[344]
      trace_trig_o[345] trace_trig_o[346] trace_trig_o[347] trace_trig_o[348] trace_trig_o[349]
      trace_trig_o[350] trace_trig_o[351] trace_trig_o[352] trace_trig_o[353] trace_trig_o[354]
      trace_trig_o[355] trace_trig_o[356] trace_trig_o[357] trace_trig_o[358] trace_trig_o[359]
      trace_trig_o[360] trace_trig_o[361] trace_trig_o[362] trace_trig_o[363] trace_trig_o[364]
      trace_trig_o[365] trace_trig_o[366] trace_trig_o[367] trace_trig_o[368] trace_trig_o[369]
      trace_trig_o[370] trace_trig_o[371] trace_trig_o[372] trace_trig_o[373] trace_trig_o[374]
      trace_trig_o[375] trace_trig_o[376] trace_trig_o[377] trace_trig_o[378] trace_trig_o[379]
      trace_trig_o[380] trace_trig_o[381] trace_trig_o[382] trace_trig_o[383] trace_trig_o[384]
      trace_trig_o[385] trace_trig_o[386] trace_trig_o[387] trace_trig_o[388] trace_trig_o[389]
      trace_trig_o[390] trace_trig_o[391] trace_trig_o[392] trace_trig_o[393] trace_trig_o[394]
      trace_trig_o[395] trace_trig_o[396] trace_trig_o[397] trace_trig_o[398] trace_trig_o[399]
      trace_trig_o[400] trace_trig_o[401] trace_trig_o[402] trace_trig_o[403] trace_trig_o[404]
      trace_trig_o[405] trace_trig_o[406] trace_trig_o[407] trace_trig_o[408] trace_trig_o[409]
      trace_trig_o[410] trace_trig_o[411] trace_trig_o[412] trace_trig_o[413] trace_trig_o[414]
      trace_trig_o[415] trace_trig_o[416] trace_trig_o[417] trace_trig_o[418] trace_trig_o[419]
      trace_trig_o[420] trace_trig_o[421] trace_trig_o[422] trace_trig_o[423] trace_trig_o[424]
      trace_trig_o[425] trace_trig_o[426] trace_trig_o[427] trace_trig_o[428] trace_trig_o[429]
      trace_trig_o[430] trace_trig_o[431] trace_trig_o[432] trace_trig_o[433] trace_trig_o[434]
      trace_trig_o[435] trace_trig_o[436] trace_trig_o[437] trace_trig_o[438] trace_trig_o[439]
      trace_trig_o[440] trace_trig_o[441] trace_trig_o[442] trace_trig_o[443] trace_trig_o[444]
      trace_trig_o[445] trace_trig_o[446] trace_trig_o[447] trace_trig_o[448] trace_trig_o[449]
      trace_trig_o[450] trace_trig_o[451] trace_trig_o[452] trace_trig_o[453] trace_trig_o[454]
      trace_trig_o[455] trace_trig_o[456] trace_trig_o[457] trace_trig_o[458] trace_trig_o[459]
      trace_trig_o[460] trace_trig_o[461] trace_trig_o[462] trace_trig_o[463] trace_trig_o[464]
      trace_trig_o[465] trace_trig_o[466] trace_trig_o[467] trace_trig_o[468] trace_trig_o[469]
      trace_trig_o[470] trace_trig_o[471] trace_trig_o[472] trace_trig_o[473] trace_trig_o[474]
      trace_trig_o[475] trace_trig_o[476] trace_trig_o[477] trace_trig_o[478] trace_trig_o[479]
      trace_trig_o[480] trace_trig_o[481] trace_trig_o[482] trace_trig_o[483] trace_trig_o[484]
      trace_trig_o[485] trace_trig_o[486] trace_trig_o[487] trace_trig_o[488] trace_trig_o[489]
      trace_trig_o[490] trace_trig_o[491] trace_trig_o[492] trace_trig_o[493] trace_trig_o[494]
      trace_trig_o[495] trace_trig_o[496] trace_trig_o[497] trace_trig_o[498] trace_trig_o[499]
      trace_trig_o[500] trace_trig_o[501] trace_trig_o[502] trace_trig_o[503] trace_trig_o[504]
      trace_trig_o[505] trace_trig_o[506] trace_trig_o[507] trace_trig_o[508] trace_trig_o[509]
      trace_trig_o[510] trace_trig_o[511] trace_trig_o[512] trace_trig_o[513] trace_trig_o[514]
      trace_trig_o[515] trace_trig_o[516] trace_trig_o[517] trace_trig_o[518] trace_trig_o[519]
      trace_trig_o[520] trace_trig_o[521] trace_trig_o[522] trace_trig_o[523] trace_trig_o[524]
      trace_trig_o[525] trace_trig_o[526] trace_trig_o[527] trace_trig_o[528] trace_trig_o[529]
      trace_trig_o[530] trace_trig_o[531] trace_trig_o[532] trace_trig_o[533] trace_trig_o[534]
      trace_trig_o[535] trace_trig_o[536] trace_trig_o[537] trace_trig_o[538] trace_trig_o[539]
      trace_trig_o[540] trace_trig_o[541] trace_trig_o[542] trace_trig_o[543] trace_trig_o[544]
      trace_trig_o[545] trace_trig_o[546] trace_trig_o[547] trace_trig_o[548] trace_trig_o[549]
      trace_trig_o[550] trace_trig_o[551] trace_trig_o[552] trace_trig_o[553] trace_trig_o[554]
      trace_trig_o[555] trace_trig_o[556] trace_trig_o[557] trace_trig_o[558] trace_trig_o[559]
      trace_trig_o[560] trace_trig_o[561] trace_trig_o[562] trace_trig_o[563] trace_trig_o[564]
      trace_trig_o[565] trace_trig_o[566] trace_trig_o[567] trace_trig_o[568] trace_trig_o[569]
      trace_trig_o[570] trace_trig_o[571] trace_trig_o[572] trace_trig_o[573] trace_trig_o[574]
      trace_trig_o[575] trace_trig_o[576] trace_trig_o[577] trace_trig_o[578] trace_trig_o[579]
      trace_trig_o[580] trace_trig_o[581] trace_trig_o[582] trace_trig_o[583] trace_trig_o[584]
      trace_trig_o[585] trace_trig_o[586] trace_trig_o[587] trace_trig_o[588] trace_trig_o[589]
      trace_trig_o[590] trace_trig_o[591] trace_trig_o[592] trace_trig_o[593] trace_trig_o[594]
      trace_trig_o[595] trace_trig_o[596] trace_trig_o[597] trace_trig_o[598] trace_trig_o[599]
      trace_trig_o[600] trace_trig_o[601] trace_trig_o[602] trace_trig_o[603] trace_trig_o[604]
      trace_trig_o[605] trace_trig_o[606] trace_trig_o[607] trace_trig_o[608] trace_trig_o[609]
      trace_trig_o[610] trace_trig_o[611] trace_trig_o[612] trace_trig_o[613] trace_trig_o[614]
      trace_trig_o[615] trace_trig_o[616] trace_trig_o[617] trace_trig_o[618] trace_trig_o[619]
      trace_trig_o[620] trace_trig_o[621] trace_trig_o[622] trace_trig_o[623] trace_trig_o[624]
      trace_trig_o[625] trace_trig_o[626] trace_trig_o[627] trace_trig_o[628] trace_trig_o[629]
      trace_trig_o[630] trace_trig_o[631] trace_trig_o[632] trace_trig_o[633] trace_trig_o[634]
      trace_trig_o[635] trace_trig_o[636] trace_trig_o[637] trace_trig_o[638] trace_trig_o[639]
      trace_trig_o[640] trace_trig_o[641] trace_trig_o[642] trace_trig_o[643] trace_trig_o[644]
      trace_trig_o[645] trace_trig_o[646] trace_trig_o[647] trace_trig_o[648] trace_trig_o[649]
      trace_trig_o[650] trace_trig_o[651] trace_trig_o[652] trace_trig_o[653] trace_trig_o[654]
      trace_trig_o[655] trace_trig_o[656] trace_trig_o[657] trace_trig_o[658] trace_trig_o[659]
      trace_trig_o[660] trace_trig_o[661] trace_trig_o[662] trace_trig_o[663] trace_trig_o[664]
      trace_trig_o[665] trace_trig_o[666] trace_trig_o[667] trace_trig_o[668] trace_trig_o[669]
      trace_trig_o[670] trace_trig_o[671] trace_trig_o[672] trace_trig_o[673] trace_trig_o[674]
      trace_trig_o[675] trace_trig_o[676] trace_trig_o[677] trace_trig_o[678] trace_trig_o[679]
      trace_trig_o[680] trace_trig_o[681] trace_trig_o[682] trace_trig_o[683] trace_trig_o[684]
      trace_trig_o[685] trace_trig_o[686] trace_trig_o[687] trace_trig_o[688] trace_trig_o[689]
      trace_trig_o[690] trace_trig_o[691] trace_trig_o[692] trace_trig_o[693] trace_trig_o[694]
      trace_trig_o[695] trace_trig_o[696] trace_trig_o[697] trace_trig_o[698] trace_trig_o[699]
      trace_trig_o[700] trace_trig_o[701] trace_trig_o[702] trace_trig_o[703] trace_trig_o[704]
      trace_trig_o[705] trace_trig_o[706] trace_trig_o[707] trace_trig_o[708] trace_trig_o[709]
      trace_trig_o[710] trace_trig_o[711] trace_trig_o[712] trace_trig_o[713] trace_trig_o[714]
      trace_trig_o[715] trace_trig_o[716] trace_trig_o[717] trace_trig_o[718] trace_trig_o[719]
      trace_trig_o[720] trace_trig_o[721] trace_trig_o[722] trace_trig_o[723] trace_trig_o[724]
      trace_trig_o[725] trace_trig_o[726] trace_trig_o[727] trace_trig_o[728] trace_trig_o[729]
      trace_trig_o[730] trace_trig_o[731] trace_trig_o[732] trace_trig_o[733] trace_trig_o[734]
      trace_trig_o[735] trace_trig_o[736] trace_trig_o[737] trace_trig_o[738] trace_trig_o[739]
      trace_trig_o[740] trace_trig_o[741] trace_trig_o[742] trace_trig_o[743] trace_trig_o[744]
      trace_trig_o[745] trace_trig_o[746] trace_trig_o[747] trace_trig_o[748] trace_trig_o[749]
      trace_trig_o[750] trace_trig_o[751] trace_trig_o[752] trace_trig_o[753] trace_trig_o[754]
      trace_trig_o[755] trace_trig_o[756] trace_trig_o[757] trace_trig_o[758] trace_trig_o[759]
      trace_trig_o[760] trace_trig_o[761] trace_trig_o[762] trace_trig_o[763] trace_trig_o[764]
      trace_trig_o[765] trace_trig_o[766] trace_trig_o[767] trace_trig_o[768] trace_trig_o[769]
      trace_trig_o[770] trace_trig_o[771] trace_trig_o[772] trace_trig_o[773] trace_trig_o[774]
      trace_trig_o[775] trace_trig_o[776] trace_trig_o[777] trace_trig_o[778] trace_trig_o[779]
      trace_trig_o[780] trace_trig_o[781] trace_trig_o[782] trace_trig_o[783] trace_trig_o[784]
      trace_trig_o[785] trace_trig_o[786] trace_trig_o[787] trace_trig_o[788] trace_trig_o[789]
      trace_trig_o[790] trace_trig_o[791] trace_trig_o[792] trace_trig_o[793] trace_trig_o[794]
      trace_trig_o[795] trace_trig_o[796] trace_trig_o[797] trace_trig_o[798] trace_trig_o[799]
      trace_trig_o[800] trace_trig_o[801] trace_trig_o[802] trace_trig_o[803] trace_trig_o[804]
      trace_trig_o[805] trace_trig_o[806] trace_trig_o[807] trace_trig_o[808] trace_trig_o[809]
      trace_trig_o[810] trace_trig_o[811] trace_trig_o[812] trace_trig_o[813] trace_trig_o[814]
      trace_trig_o[815] trace_trig_o[816] trace_trig_o[817] trace_trig_o[818] trace_trig_o[819]
      trace_trig_o[820] trace_trig_o[821] trace_trig_o[822] trace_trig_o[823] trace_trig_o[824]
      trace_trig_o[825] trace_trig_o[826] trace_trig_o[827] trace_trig_o[828] trace_trig_o[829]
      trace_trig_o[830] trace_trig_o[831] trace_trig_o[832] trace_trig_o[833] trace_trig_o[834]
      trace_trig_o[835] trace_trig_o[836] trace_trig_o[837] trace_trig_o[838] trace_trig_o[839]}}
  {output 750 {prdata_o[0] prdata_o[1] prdata_o[2] prdata_o[3] prdata_o[4] prdata_o[5]
      prdata_o[6] prdata_o[7] prdata_o[8] prdata_o[9] prdata_o[10] prdata_o[11] prdata_o[12]
      prdata_o[13] prdata_o[14] prdata_o[15] prdata_o[16] prdata_o[17] prdata_o[18]
      prdata_o[19] prdata_o[20] prdata_o[21] prdata_o[22] prdata_o[23] prdata_o[24]
      prdata_o[25] prdata_o[26] prdata_o[27] prdata_o[28] prdata_o[29] prdata_o[30]
      prdata_o[31] pready_o pslverr_o}}
  {output 1073 {rb_req_o[16] rb_req_o[17] rb_req_o[18] rb_req_o[20] rb_req_o[22] rb_req_o[23]}}
  {output 1076 {rb_req_o[24] rb_req_o[25] rb_req_o[26] rb_req_o[28] rb_req_o[30] rb_req_o[31]}}
  {output 1080 {rb_req_o[27] rb_req_o[29]}}
  {output 1081 {rb_req_o[19] rb_req_o[21]}}
  {output 1082 {rb_req_o[8] rb_req_o[9] rb_req_o[10] rb_req_o[11] rb_req_o[12] rb_req_o[14]}}
  {output 1083 {rb_req_o[13] rb_req_o[15]}}
  {output 1100 {rb_req_o[0] rb_req_o[1] rb_req_o[2] rb_req_o[3] rb_req_o[4] rb_req_o[5]
      rb_req_o[6] rb_req_o[7]}}
  {output 1107 {rb_req_o[37]}}
  {output 1117 {mem_req_o[58] mem_req_o[59] mem_req_o[60] mem_req_o[62] mem_req_o[64]
      mem_req_o[65]}}
  {output 1120 {mem_req_o[66] mem_req_o[67] mem_req_o[68] mem_req_o[70] mem_req_o[72]
      mem_req_o[73]}}
  {output 1123 {mem_req_o[69] mem_req_o[71]}}
  {output 1124 {mem_req_o[61] mem_req_o[63]}}
  {output 1126 {mem_req_o[50] mem_req_o[51] mem_req_o[52] mem_req_o[53] mem_req_o[54]
      mem_req_o[55] mem_req_o[56] mem_req_o[57]}}
  {output 1130 {rb_req_o[39]}}
  {output 1139 {mem_req_o[26] mem_req_o[27] mem_req_o[28] mem_req_o[30] mem_req_o[32]
      mem_req_o[33]}}
  {output 1141 {mem_req_o[34] mem_req_o[35] mem_req_o[36] mem_req_o[38] mem_req_o[40]
      mem_req_o[41] rb_req_o[32] rb_req_o[33]}}
  {output 1142 {mem_req_o[18] mem_req_o[19] mem_req_o[20] mem_req_o[21] mem_req_o[22]
      mem_req_o[24]}}
  {output 1143 {mem_req_o[23] mem_req_o[25] mem_req_o[42] mem_req_o[43] mem_req_o[44]
      mem_req_o[45] mem_req_o[46] mem_req_o[47] mem_req_o[48] mem_req_o[49]}}
  {output 1145 {mem_req_o[37] mem_req_o[39]}}
  {output 1146 {mem_req_o[29] mem_req_o[31] rb_req_o[34]}}
  {output 1156 {rb_req_o[38]}}
  {output 1159 {mem_req_o[7]}}
  {output 1160 {mem_req_o[3]}}
  {output 1161 {mem_req_o[10] mem_req_o[11] mem_req_o[12] mem_req_o[13] mem_req_o[14]
      mem_req_o[15] mem_req_o[16] mem_req_o[17]}}
  {output 1162 {mem_req_o[6]}}
  {output 1164 {mem_req_o[2]}}
  {output 1165 {mem_req_o[4] mem_req_o[8]}}
  {output 1167 {mem_req_o[5]}}
  {output 1170 {mem_req_o[9] rb_req_o[35]}}
  {output 1188 {rb_req_valid_o}}
  {output 1191 {rb_req_o[44]}}
  {output 1192 {rb_req_o[47]}}
  {output 1195 {rb_req_o[48]}}
  {output 1197 {rb_req_o[41]}}
  {output 1198 {rb_req_o[40]}}
  {output 1199 {mem_req_o[80] rb_req_o[43] rb_req_o[45]}}
  {output 1203 {rb_req_o[42]}}
  {output 1204 {rb_req_o[46]}}
  {output 1221 {mem_req_o[82]}}
  {output 1224 {rb_req_o[52]}}
  {output 1225 {cmp_dbg_req_o[95]}}
  {output 1227 {cc_dbg_req_o[45]}}
  {output 1228 {cmp_dbg_req_o[45] cmp_dbg_req_o[50]}}
  {output 1229 {cc_dbg_req_o[3] cc_dbg_req_o[12] cmp_dbg_req_o[38] cmp_dbg_req_o[89]
      cmp_dbg_req_o[91] cmp_dbg_req_o[92]}}
  {output 1230 {cmp_dbg_req_o[8] cmp_dbg_req_o[9] cmp_dbg_req_o[10] cmp_dbg_req_o[13]
      cmp_dbg_req_o[34] cmp_dbg_req_o[39] cmp_dbg_req_o[59] cmp_dbg_req_o[63] cmp_dbg_req_o[83]
      cmp_dbg_req_o[84] cmp_dbg_req_o[86] cmp_dbg_req_o[87] cmp_dbg_req_o[88] cmp_dbg_req_o[93]}}
  {output 1231 {cc_dbg_req_o[0] cc_dbg_req_o[2] cc_dbg_req_o[4] cc_dbg_req_o[5]
      cc_dbg_req_o[32] cc_dbg_req_o[34] cc_dbg_req_o[44] cmp_dbg_req_o[43] cmp_dbg_req_o[44]
      cmp_dbg_req_o[90]}}
  {output 1232 {cc_dbg_req_o[1] cc_dbg_req_o[6] cc_dbg_req_o[7] cc_dbg_req_o[8] cc_dbg_req_o[9]
      cc_dbg_req_o[10] cc_dbg_req_o[11] cc_dbg_req_o[13] cc_dbg_req_o[14] cc_dbg_req_o[15]
      cc_dbg_req_o[16] cc_dbg_req_o[17] cc_dbg_req_o[18] cc_dbg_req_o[19] cc_dbg_req_o[20]
      cc_dbg_req_o[21] cc_dbg_req_o[22] cc_dbg_req_o[23] cc_dbg_req_o[24] cc_dbg_req_o[25]
      cc_dbg_req_o[26] cc_dbg_req_o[27] cc_dbg_req_o[28] cc_dbg_req_o[29] cc_dbg_req_o[30]
      cc_dbg_req_o[33] cc_dbg_req_o[35] cc_dbg_req_o[36] cc_dbg_req_o[37] cc_dbg_req_o[38]
      cc_dbg_req_o[39] cc_dbg_req_o[40] cc_dbg_req_o[41] cc_dbg_req_o[42] cc_dbg_req_o[43]
      cmp_dbg_req_o[54] cmp_dbg_req_o[55] cmp_dbg_req_o[56] cmp_dbg_req_o[58] cmp_dbg_req_o[62]}}
  {output 1233 {cmp_dbg_req_o[0] cmp_dbg_req_o[2] cmp_dbg_req_o[3] cmp_dbg_req_o[7]
      cmp_dbg_req_o[11] cmp_dbg_req_o[12] cmp_dbg_req_o[14] cmp_dbg_req_o[15] cmp_dbg_req_o[33]
      cmp_dbg_req_o[36] cmp_dbg_req_o[37] cmp_dbg_req_o[40] cmp_dbg_req_o[41] cmp_dbg_req_o[42]
      cmp_dbg_req_o[52] cmp_dbg_req_o[53] cmp_dbg_req_o[57] cmp_dbg_req_o[60] cmp_dbg_req_o[61]
      cmp_dbg_req_o[64] cmp_dbg_req_o[66] cmp_dbg_req_o[67] cmp_dbg_req_o[68] cmp_dbg_req_o[69]
      cmp_dbg_req_o[70] cmp_dbg_req_o[71] cmp_dbg_req_o[72] cmp_dbg_req_o[73] cmp_dbg_req_o[82]
      cmp_dbg_req_o[94]}}
  {output 1234 {cmp_dbg_req_o[16] cmp_dbg_req_o[17] cmp_dbg_req_o[18] cmp_dbg_req_o[19]
      cmp_dbg_req_o[20] cmp_dbg_req_o[21] cmp_dbg_req_o[22] cmp_dbg_req_o[23] cmp_dbg_req_o[24]
      cmp_dbg_req_o[25] cmp_dbg_req_o[26] cmp_dbg_req_o[27] cmp_dbg_req_o[28] cmp_dbg_req_o[29]
      cmp_dbg_req_o[30] cmp_dbg_req_o[31] cmp_dbg_req_o[32] cmp_dbg_req_o[35] cmp_dbg_req_o[65]
      cmp_dbg_req_o[74] cmp_dbg_req_o[75] cmp_dbg_req_o[76] cmp_dbg_req_o[77] cmp_dbg_req_o[78]
      cmp_dbg_req_o[79] cmp_dbg_req_o[80] cmp_dbg_req_o[81] cmp_dbg_req_o[85]}}
  {output 1235 {cmp_dbg_req_o[4] cmp_dbg_req_o[5]}}
  {output 1236 {cmp_dbg_req_o[51]}}
  {output 1237 {cmp_dbg_req_o[6]}}
  {output 1238 {cc_dbg_req_o[31]}}
  {output 1239 {cmp_dbg_req_o[1]}}
  {output 1246 {rb_req_o[49]}}
  {output 1250 {rb_req_o[50]}}
  {output 1251 {cc_dbg_req_o[47] cmp_dbg_req_o[97]}}
  {output 1252 {cmp_dbg_req_o[47] mem_req_o[81]}}
  {output 1253 {mem_req_o[76]}}
  {output 1254 {mem_req_o[77] rb_req_o[51]}}
  {output 1261 {cc_trig_o[66] cc_trig_o[136]}}
  {output 1276 {cmp_dbg_req_o[46] cmp_dbg_req_o[96]}}
  {output 1278 {mem_req_o[98]}}
  {output 1279 {mem_req_o[101]}}
  {output 1280 {mem_req_o[99]}}
  {output 1281 {mem_req_o[104] mem_req_o[106] rb_req_o[53]}}
  {output 1282 {mem_req_o[87] mem_req_o[96] mem_req_o[105]}}
  {output 1283 {mem_req_o[97]}}
  {output 1284 {mem_req_o[90] mem_req_o[92] mem_req_o[102] rb_req_o[36]}}
  {output 1285 {mem_req_o[91] mem_req_o[94] mem_req_o[100]}}
  {output 1286 {cc_dbg_req_o[46]}}
  {output 1287 {mem_req_o[84] mem_req_o[95]}}
  {output 1288 {mem_req_o[103]}}
  {output 1289 {mem_req_o[83] mem_req_o[86] mem_req_o[88] mem_req_o[107]}}
  {output 1290 {mem_req_o[93]}}
  {output 1292 {mem_req_o[89]}}
  {output 1293 {cmp_trig_o[346] mem_req_o[85]}}
  {output 1294 {cc_trig_o[206]}}
  {output 1295 {cc_trig_o[276] cmp_trig_o[66]}}
  {output 1297 {cmp_dbg_req_o[48] cmp_dbg_req_o[98]}}
  {output 1300 {cmp_trig_o[416]}}
  {output 1302 {mem_req_o[79]}}
  {output 1304 {cc_trig_o[68]}}
  {output 1306 {cmp_trig_o[206] mem_req_o[110]}}
  {output 1307 {cc_trig_o[24] cmp_trig_o[486]}}
  {output 1309 {cc_trig_o[21] cc_trig_o[23] cc_trig_o[67] mem_req_o[108]}}
  {output 1310 {rb_req_o[55]}}
  {output 1311 {cc_trig_o[26] mem_req_o[109]}}
  {output 1312 {mem_req_o[111] rb_req_o[56]}}
  {output 1313 {cc_trig_o[7] cc_trig_o[14] cc_trig_o[30] cc_trig_o[277]}}
  {output 1314 {cc_trig_o[13] cc_trig_o[278]}}
  {output 1315 {cc_trig_o[11] cmp_trig_o[136]}}
  {output 1316 {cc_trig_o[8] cc_trig_o[15] cc_trig_o[32]}}
  {output 1318 {cc_trig_o[12] cc_trig_o[69]}}
  {output 1319 {rb_req_o[54]}}
  {output 1320 {cc_trig_o[76] cmp_trig_o[556]}}
  {output 1321 {cc_trig_o[94]}}
  {output 1322 {cc_trig_o[84]}}
  {output 1323 {cc_trig_o[98]}}
  {output 1324 {cc_trig_o[16] cmp_trig_o[276]}}
  {output 1326 {cc_trig_o[2] cc_trig_o[85]}}
  {output 1327 {cc_trig_o[33] cc_trig_o[207]}}
  {output 1328 {cc_trig_o[5] cc_trig_o[18] cc_trig_o[99] cc_trig_o[139]}}
  {output 1329 {cc_trig_o[6] cc_trig_o[138]}}
  {output 1330 {cc_trig_o[27]}}
  {output 1331 {cc_trig_o[22] cc_trig_o[28] cc_trig_o[80] cc_trig_o[81] cc_trig_o[90]
      cc_trig_o[208]}}
  {output 1332 {cc_trig_o[25] cc_trig_o[29] cc_trig_o[31] cc_trig_o[56] cc_trig_o[62]}}
  {output 1333 {cc_trig_o[20] cc_trig_o[53] cc_trig_o[74]}}
  {output 1334 {cc_trig_o[9] cc_trig_o[55] cc_trig_o[58] cc_trig_o[83]}}
  {output 1335 {cc_trig_o[10] cc_trig_o[137]}}
  {output 1336 {cc_trig_o[17] cc_trig_o[19]}}
  {output 1338 {cc_trig_o[3] cc_trig_o[4]}}
  {output 1339 {cc_trig_o[43] cc_trig_o[45] cc_trig_o[65]}}
  {output 1340 {cc_trig_o[40] cc_trig_o[46] cc_trig_o[48] cc_trig_o[87] cc_trig_o[155]
      cc_trig_o[172]}}
  {output 1341 {cc_trig_o[39] cc_trig_o[47] cc_trig_o[143]}}
  {output 1342 {cc_trig_o[44] cc_trig_o[64] cc_trig_o[73]}}
  {output 1343 {cc_trig_o[103] cc_trig_o[240] cc_trig_o[279]}}
  {output 1344 {cc_trig_o[108] cc_trig_o[130] cc_trig_o[156]}}
  {output 1345 {cc_trig_o[126] cc_trig_o[222] rb_req_o[62]}}
  {output 1346 {cc_trig_o[54] cc_trig_o[153]}}
  {output 1347 {cc_trig_o[34] cc_trig_o[152] rb_req_o[59]}}
  {output 1348 {cc_trig_o[50] cc_trig_o[52] cc_trig_o[61] cc_trig_o[117] cc_trig_o[147]
      cc_trig_o[151]}}
  {output 1349 {cc_trig_o[38] cc_trig_o[116] cc_trig_o[131] cc_trig_o[154] cc_trig_o[209]
      rb_req_o[57] rb_req_o[63]}}
  {output 1350 {cc_trig_o[59] cc_trig_o[60] cc_trig_o[122] cc_trig_o[142] cc_trig_o[148]}}
  {output 1351 {cc_trig_o[49] cc_trig_o[63] cc_trig_o[88] cc_trig_o[95] cc_trig_o[96]
      cc_trig_o[112] cc_trig_o[113] cc_trig_o[167]}}
  {output 1352 {cc_trig_o[51] cc_trig_o[57] cc_trig_o[75] cc_trig_o[97]}}
  {output 1353 {cc_trig_o[37] cc_trig_o[106] cc_trig_o[146] rb_req_o[60]}}
  {output 1354 {cc_trig_o[41] cc_trig_o[42] cc_trig_o[77] cc_trig_o[89] cc_trig_o[100]
      rb_req_o[58] rb_req_o[66]}}
  {output 1355 {cc_trig_o[115]}}
  {output 1356 {cc_trig_o[102]}}
  {output 1357 {cc_trig_o[82] rb_req_o[64]}}
  {output 1358 {cc_trig_o[36] cc_trig_o[213]}}
  {output 1359 {cc_trig_o[35] cc_trig_o[135] cc_trig_o[227]}}
  {output 1360 {cc_trig_o[119] cc_trig_o[242]}}
  {output 1361 {cc_trig_o[175] cc_trig_o[218] cc_trig_o[223]}}
  {output 1362 {cc_trig_o[187] cc_trig_o[204] cc_trig_o[221] cc_trig_o[232] cc_trig_o[243]
      cc_trig_o[272]}}
  {output 1363 {cc_trig_o[105] cc_trig_o[212] cc_trig_o[219] cc_trig_o[229]}}
  {output 1364 {cc_trig_o[226] cc_trig_o[236] cc_trig_o[254]}}
  {output 1365 {cc_trig_o[120] cc_trig_o[149] cc_trig_o[163] cc_trig_o[188] cc_trig_o[216]
      cc_trig_o[231] cc_trig_o[237]}}
  {output 1366 {cc_trig_o[185] cc_trig_o[186] cc_trig_o[225] cc_trig_o[233] cc_trig_o[235]
      cc_trig_o[241]}}
  {output 1367 {cc_trig_o[150] cc_trig_o[161] cc_trig_o[173] cc_trig_o[224]}}
  {output 1368 {cc_trig_o[179] cc_trig_o[183] cc_trig_o[184] cc_trig_o[217] cc_trig_o[239]}}
  {output 1369 {cc_trig_o[134] cc_trig_o[145] cc_trig_o[162] cc_trig_o[228] cc_trig_o[238]}}
  {output 1370 {cc_trig_o[86] cc_trig_o[91] cc_trig_o[144] cc_trig_o[169] cc_trig_o[180]
      cc_trig_o[214] cc_trig_o[234]}}
  {output 1371 {cc_trig_o[93] cc_trig_o[160] cc_trig_o[165] cc_trig_o[171] cc_trig_o[174]
      cc_trig_o[199]}}
  {output 1372 {cc_trig_o[92] cc_trig_o[101] cc_trig_o[127] cc_trig_o[166]}}
  {output 1373 {cc_trig_o[129] cc_trig_o[132] cc_trig_o[157] cc_trig_o[159] cc_trig_o[168]}}
  {output 1374 {cc_trig_o[121] cc_trig_o[128] cc_trig_o[164] cc_trig_o[170] cc_trig_o[178]}}
  {output 1375 {cc_trig_o[79] cc_trig_o[107] cc_trig_o[158]}}
  {output 1376 {cc_trig_o[72] cc_trig_o[78]}}
  {output 1377 {cc_trig_o[114] cc_trig_o[220]}}
  {output 1378 {cc_trig_o[109]}}
  {output 1379 {cc_trig_o[215] rb_req_o[67]}}
  {output 1380 {cc_trig_o[230] cc_trig_o[259]}}
  {output 1381 {cc_trig_o[250] cc_trig_o[264] rb_req_o[61]}}
  {output 1382 {cc_trig_o[244] cc_trig_o[245] cc_trig_o[253] cc_trig_o[261]}}
  {output 1383 {cc_trig_o[251] cc_trig_o[255] cc_trig_o[274] cc_trig_o[275]}}
  {output 1384 {cc_trig_o[258] cc_trig_o[268] rb_req_o[65]}}
  {output 1385 {cc_trig_o[248] cc_trig_o[263] cc_trig_o[269] cc_trig_o[273]}}
  {output 1386 {cc_trig_o[177] cc_trig_o[256] cc_trig_o[257] cc_trig_o[265] cc_trig_o[267]}}
  {output 1387 {cc_trig_o[182] cc_trig_o[249]}}
  {output 1388 {cc_trig_o[271]}}
  {output 1389 {cc_trig_o[194] cc_trig_o[205] cc_trig_o[246] cc_trig_o[260] cc_trig_o[270]
      rb_req_o[68]}}
  {output 1390 {cc_trig_o[195] cc_trig_o[201] cc_trig_o[266]}}
  {output 1391 {cc_trig_o[118] cc_trig_o[125] cc_trig_o[133] cc_trig_o[176] cc_trig_o[181]
      cc_trig_o[192] cc_trig_o[197] cc_trig_o[203]}}
  {output 1392 {cc_trig_o[124] cc_trig_o[191]}}
  {output 1393 {cc_trig_o[123] cc_trig_o[189] cc_trig_o[193] cc_trig_o[198]}}
  {output 1394 {cc_trig_o[196] cc_trig_o[200] cc_trig_o[247]}}
  {output 1395 {cc_trig_o[111] cc_trig_o[190] cc_trig_o[202]}}
  {output 1396 {cc_trig_o[104]}}
  {output 1397 {cc_trig_o[110] cc_trig_o[252]}}
  {output 1399 {cc_trig_o[262]}}
  {output 1505 {cc_dbg_req_o[48]}}
  {output 1511 {cmp_trig_o[488]}}
  {output 1514 {cmp_trig_o[487]}}
  {output 1520 {cmp_trig_o[208]}}
  {output 1523 {cmp_trig_o[207]}}
  {output 1524 {cmp_trig_o[348] cmp_trig_o[558]}}
  {output 1526 {cmp_trig_o[347]}}
  {output 1528 {cmp_trig_o[557]}}
  {output 1531 {cmp_trig_o[68] cmp_trig_o[278]}}
  {output 1533 {cmp_trig_o[418]}}
  {output 1534 {cmp_trig_o[67] cmp_trig_o[277]}}
  {output 1535 {cmp_trig_o[417]}}
  {output 1542 {cmp_trig_o[138]}}
  {output 1545 {cmp_trig_o[137]}}
  {output 1582 {tcm_req_o[24]}}
  {output 1585 {tcm_req_o[35]}}
  {output 1586 {tcm_req_o[29] tcm_req_o[34]}}
  {output 1588 {tcm_req_o[31]}}
  {output 1589 {tcm_req_o[32]}}
  {output 1591 {tcm_req_o[21] tcm_req_o[23]}}
  {output 1592 {tcm_req_o[25]}}
  {output 1593 {tcm_req_o[27] tcm_req_o[56]}}
  {output 1594 {tcm_req_o[18]}}
  {output 1596 {tcm_req_o[22] tcm_req_o[26]}}
  {output 1597 {tcm_req_o[20] tcm_req_o[28] tcm_req_o[61] tcm_req_o[66] tcm_req_o[67]}}
  {output 1598 {tcm_req_o[30]}}
  {output 1599 {tcm_req_o[63]}}
  {output 1600 {tcm_req_o[14] tcm_req_o[64]}}
  {output 1601 {tcm_req_o[13] tcm_req_o[16] tcm_req_o[33]}}
  {output 1602 {tcm_req_o[12] tcm_req_o[53] tcm_req_o[55]}}
  {output 1603 {tcm_req_o[15] tcm_req_o[57]}}
  {output 1604 {tcm_req_o[59]}}
  {output 1605 {tcm_req_o[50] tcm_req_o[52]}}
  {output 1606 {tcm_req_o[62]}}
  {output 1607 {tcm_req_o[17] tcm_req_o[54] tcm_req_o[58]}}
  {output 1608 {tcm_req_o[60]}}
  {output 1609 {tcm_req_o[19]}}
  {output 1610 {tcm_req_o[65]}}
  {output 1611 {tcm_req_o[46]}}
  {output 1612 {tcm_req_o[45] tcm_req_o[48]}}
  {output 1613 {tcm_req_o[44]}}
  {output 1614 {tcm_req_o[47]}}
  {output 1617 {tcm_req_o[51]}}
  {output 1618 {tcm_req_o[6] tcm_req_o[49]}}
  {output 1619 {tcm_req_o[8] tcm_req_o[9]}}
  {output 1620 {tcm_req_o[10]}}
  {output 1625 {tcm_req_o[5]}}
  {output 1626 {tcm_req_o[11]}}
  {output 1627 {tcm_req_o[7]}}
  {output 1629 {tcm_req_o[4] tcm_req_o[38]}}
  {output 1630 {tcm_req_o[40] tcm_req_o[41]}}
  {output 1631 {tcm_req_o[42]}}
  {output 1636 {tcm_req_o[37]}}
  {output 1637 {tcm_req_o[43]}}
  {output 1638 {tcm_req_o[39]}}
  {output 1640 {tcm_req_o[36]}}
  {output 1793 {tcm_req_o[69]}}
  {output 1796 {tcm_req_o[73]}}
  {output 1798 {cc_dbg_req_o[49]}}
  {output 1800 {tcm_req_o[70]}}
  {output 1802 {tcm_req_o[72]}}
  {output 1804 {tcm_req_o[74]}}
  {output 1807 {tcm_req_o[68]}}
  {output 1812 {mem_req_valid_o}}
  {output 1819 {tcm_req_o[75]}}
  {output 1830 {tcm_req_o[71]}}
  {output 1850 {tcm_req_o[85]}}
  {output 1891 {cmp_dbg_req_o[99]}}
  {output 1906 {cmp_dbg_req_o[49]}}
  {output 1919 {tcm_req_o[90]}}
  {output 1932 {tcm_req_o[93]}}
  {output 1936 {tcm_req_o[86] tcm_req_o[91]}}
  {output 1940 {tcm_req_o[87]}}
  {output 1943 {tcm_req_o[88] tcm_req_o[89]}}
  {output 1950 {tcm_req_o[92]}}
  {output 1954 {tcm_req_o[80]}}
  {output 1983 {cmp_trig_o[489]}}
  {output 1989 {cmp_trig_o[159] cmp_trig_o[349]}}
  {output 1990 {cmp_trig_o[146] cmp_trig_o[161] cmp_trig_o[166]}}
  {output 1991 {cmp_trig_o[11] cmp_trig_o[17] cmp_trig_o[18] cmp_trig_o[20] cmp_trig_o[25]
      cmp_trig_o[28] cmp_trig_o[29]}}
  {output 1992 {cmp_trig_o[21] cmp_trig_o[22] cmp_trig_o[30] cmp_trig_o[32] cmp_trig_o[157]
      cmp_trig_o[282] cmp_trig_o[285]}}
  {output 1993 {cmp_trig_o[4] cmp_trig_o[5]}}
  {output 1994 {cmp_trig_o[69] cmp_trig_o[75] cmp_trig_o[145] cmp_trig_o[160] cmp_trig_o[162]
      cmp_trig_o[165] cmp_trig_o[169] cmp_trig_o[209]}}
  {output 1995 {cmp_trig_o[8] cmp_trig_o[14] cmp_trig_o[24] cmp_trig_o[148] cmp_trig_o[158]
      cmp_trig_o[164] cmp_trig_o[170] cmp_trig_o[229] cmp_trig_o[284] cmp_trig_o[312]
      cmp_trig_o[422] cmp_trig_o[559]}}
  {output 1996 {cmp_trig_o[9] cmp_trig_o[12] cmp_trig_o[13] cmp_trig_o[15] cmp_trig_o[81]
      cmp_trig_o[149] cmp_trig_o[152] cmp_trig_o[231] cmp_trig_o[293] cmp_trig_o[306]
      cmp_trig_o[419] cmp_trig_o[425]}}
  {output 1997 {cmp_trig_o[153] cmp_trig_o[155] cmp_trig_o[291] cmp_trig_o[294] cmp_trig_o[298]
      cmp_trig_o[308] cmp_trig_o[424] cmp_trig_o[452]}}
  {output 1998 {cmp_trig_o[7] cmp_trig_o[150] cmp_trig_o[168] cmp_trig_o[289] cmp_trig_o[301]
      cmp_trig_o[302] cmp_trig_o[303] cmp_trig_o[307] cmp_trig_o[311] cmp_trig_o[313]
      cmp_trig_o[427]}}
  {output 1999 {cmp_trig_o[3] cmp_trig_o[10] cmp_trig_o[19] cmp_trig_o[26] cmp_trig_o[31]
      cmp_trig_o[33] cmp_trig_o[142] cmp_trig_o[144] cmp_trig_o[147] cmp_trig_o[215]
      cmp_trig_o[236] cmp_trig_o[283] cmp_trig_o[288] cmp_trig_o[299]}}
  {output 2000 {cmp_trig_o[6] cmp_trig_o[16] cmp_trig_o[84] cmp_trig_o[85] cmp_trig_o[95]
      cmp_trig_o[99] cmp_trig_o[143] cmp_trig_o[156] cmp_trig_o[173] cmp_trig_o[222]
      cmp_trig_o[225] cmp_trig_o[230] cmp_trig_o[232] cmp_trig_o[235] cmp_trig_o[239]
      cmp_trig_o[290] cmp_trig_o[297] cmp_trig_o[352] cmp_trig_o[431]}}
  {output 2001 {cmp_trig_o[27] cmp_trig_o[79] cmp_trig_o[82] cmp_trig_o[83] cmp_trig_o[87]
      cmp_trig_o[88] cmp_trig_o[90] cmp_trig_o[91] cmp_trig_o[98] cmp_trig_o[100]
      cmp_trig_o[102] cmp_trig_o[172] cmp_trig_o[219] cmp_trig_o[220] cmp_trig_o[223]
      cmp_trig_o[227] cmp_trig_o[228] cmp_trig_o[234] cmp_trig_o[240] cmp_trig_o[295]
      cmp_trig_o[300] cmp_trig_o[309] cmp_trig_o[423] cmp_trig_o[428] cmp_trig_o[433]
      cmp_trig_o[438] cmp_trig_o[448]}}
  {output 2002 {cmp_trig_o[23] cmp_trig_o[92] cmp_trig_o[434] cmp_trig_o[442] cmp_trig_o[446]}}
  {output 2003 {cmp_trig_o[40] cmp_trig_o[74] cmp_trig_o[80] cmp_trig_o[139] cmp_trig_o[163]
      cmp_trig_o[171] cmp_trig_o[292] cmp_trig_o[310] cmp_trig_o[430] cmp_trig_o[436]
      cmp_trig_o[440] cmp_trig_o[447] cmp_trig_o[451]}}
  {output 2004 {cmp_trig_o[94] cmp_trig_o[167] cmp_trig_o[191] cmp_trig_o[238] cmp_trig_o[279]
      cmp_trig_o[358] cmp_trig_o[382] cmp_trig_o[437] cmp_trig_o[439] cmp_trig_o[443]
      cmp_trig_o[449] cmp_trig_o[497]}}
  {output 2005 {cmp_trig_o[151] cmp_trig_o[287] cmp_trig_o[354] cmp_trig_o[429] cmp_trig_o[435]}}
  {output 2006 {cmp_trig_o[193] cmp_trig_o[305] cmp_trig_o[363] cmp_trig_o[368] cmp_trig_o[376]
      cmp_trig_o[378] cmp_trig_o[432] cmp_trig_o[453] cmp_trig_o[494] cmp_trig_o[498]
      cmp_trig_o[522]}}
  {output 2007 {cmp_trig_o[154] cmp_trig_o[353] cmp_trig_o[355] cmp_trig_o[361] cmp_trig_o[364]
      cmp_trig_o[371] cmp_trig_o[372] cmp_trig_o[373] cmp_trig_o[377] cmp_trig_o[381]
      cmp_trig_o[492]}}
  {output 2008 {cmp_trig_o[2] cmp_trig_o[78] cmp_trig_o[214] cmp_trig_o[218] cmp_trig_o[233]
      cmp_trig_o[359] cmp_trig_o[369] cmp_trig_o[450]}}
  {output 2009 {cmp_trig_o[49] cmp_trig_o[54] cmp_trig_o[73] cmp_trig_o[89] cmp_trig_o[101]
      cmp_trig_o[198] cmp_trig_o[213] cmp_trig_o[216] cmp_trig_o[221] cmp_trig_o[237]
      cmp_trig_o[241] cmp_trig_o[242] cmp_trig_o[445]}}
  {output 2010 {cmp_trig_o[53] cmp_trig_o[56] cmp_trig_o[57] cmp_trig_o[60] cmp_trig_o[61]
      cmp_trig_o[86] cmp_trig_o[96] cmp_trig_o[103] cmp_trig_o[178] cmp_trig_o[192]
      cmp_trig_o[194] cmp_trig_o[197] cmp_trig_o[201] cmp_trig_o[212] cmp_trig_o[226]
      cmp_trig_o[243] cmp_trig_o[317] cmp_trig_o[360] cmp_trig_o[367] cmp_trig_o[370]
      cmp_trig_o[379] cmp_trig_o[508] cmp_trig_o[518]}}
  {output 2011 {cmp_trig_o[36] cmp_trig_o[52] cmp_trig_o[62] cmp_trig_o[93] cmp_trig_o[97]
      cmp_trig_o[189] cmp_trig_o[196] cmp_trig_o[202] cmp_trig_o[261] cmp_trig_o[314]
      cmp_trig_o[321] cmp_trig_o[323] cmp_trig_o[344] cmp_trig_o[365] cmp_trig_o[441]
      cmp_trig_o[501] cmp_trig_o[503] cmp_trig_o[512]}}
  {output 2012 {cmp_trig_o[37] cmp_trig_o[64] cmp_trig_o[177] cmp_trig_o[224] cmp_trig_o[380]
      cmp_trig_o[426] cmp_trig_o[495] cmp_trig_o[504] cmp_trig_o[506] cmp_trig_o[516]
      cmp_trig_o[521]}}
  {output 2013 {cmp_trig_o[43] cmp_trig_o[44] cmp_trig_o[50] cmp_trig_o[180] cmp_trig_o[190]
      cmp_trig_o[200] cmp_trig_o[263] cmp_trig_o[362] cmp_trig_o[444] cmp_trig_o[493]
      cmp_trig_o[509] cmp_trig_o[510] cmp_trig_o[517] cmp_trig_o[519]}}
  {output 2014 {cmp_trig_o[46] cmp_trig_o[47] cmp_trig_o[184] cmp_trig_o[316] cmp_trig_o[357]
      cmp_trig_o[454] cmp_trig_o[463] cmp_trig_o[500] cmp_trig_o[507] cmp_trig_o[513]}}
  {output 2015 {cmp_trig_o[39] cmp_trig_o[45] cmp_trig_o[185] cmp_trig_o[187] cmp_trig_o[325]
      cmp_trig_o[338] cmp_trig_o[340] cmp_trig_o[375] cmp_trig_o[383] cmp_trig_o[384]
      cmp_trig_o[457] cmp_trig_o[484] cmp_trig_o[499] cmp_trig_o[505]}}
  {output 2016 {cmp_trig_o[42] cmp_trig_o[77] cmp_trig_o[268] cmp_trig_o[326] cmp_trig_o[331]
      cmp_trig_o[333] cmp_trig_o[334] cmp_trig_o[335] cmp_trig_o[339] cmp_trig_o[343]
      cmp_trig_o[456] cmp_trig_o[502] cmp_trig_o[523]}}
  {output 2017 {cmp_trig_o[205] cmp_trig_o[217] cmp_trig_o[251] cmp_trig_o[254] cmp_trig_o[262]
      cmp_trig_o[267] cmp_trig_o[271] cmp_trig_o[322] cmp_trig_o[459] cmp_trig_o[520]}}
  {output 2018 {cmp_trig_o[35] cmp_trig_o[48] cmp_trig_o[51] cmp_trig_o[58] cmp_trig_o[72]
      cmp_trig_o[76] cmp_trig_o[113] cmp_trig_o[174] cmp_trig_o[175] cmp_trig_o[176]
      cmp_trig_o[181] cmp_trig_o[195] cmp_trig_o[255] cmp_trig_o[257] cmp_trig_o[259]
      cmp_trig_o[264] cmp_trig_o[266] cmp_trig_o[272] cmp_trig_o[315] cmp_trig_o[330]
      cmp_trig_o[387] cmp_trig_o[515]}}
  {output 2019 {cmp_trig_o[63] cmp_trig_o[179] cmp_trig_o[182] cmp_trig_o[188] cmp_trig_o[199]
      cmp_trig_o[203] cmp_trig_o[252] cmp_trig_o[320] cmp_trig_o[327] cmp_trig_o[329]
      cmp_trig_o[341] cmp_trig_o[390] cmp_trig_o[409] cmp_trig_o[414] cmp_trig_o[461]
      cmp_trig_o[480] cmp_trig_o[496]}}
  {output 2020 {cmp_trig_o[38] cmp_trig_o[59] cmp_trig_o[116] cmp_trig_o[124] cmp_trig_o[135]
      cmp_trig_o[247] cmp_trig_o[260] cmp_trig_o[270] cmp_trig_o[275] cmp_trig_o[286]
      cmp_trig_o[324] cmp_trig_o[332] cmp_trig_o[455] cmp_trig_o[465] cmp_trig_o[511]}}
  {output 2021 {cmp_trig_o[41] cmp_trig_o[65] cmp_trig_o[114] cmp_trig_o[119] cmp_trig_o[204]
      cmp_trig_o[342] cmp_trig_o[386] cmp_trig_o[396] cmp_trig_o[404] cmp_trig_o[462]
      cmp_trig_o[466] cmp_trig_o[478] cmp_trig_o[529]}}
  {output 2022 {cmp_trig_o[55] cmp_trig_o[112] cmp_trig_o[115] cmp_trig_o[117] cmp_trig_o[123]
      cmp_trig_o[126] cmp_trig_o[127] cmp_trig_o[130] cmp_trig_o[131] cmp_trig_o[460]
      cmp_trig_o[468] cmp_trig_o[470] cmp_trig_o[471] cmp_trig_o[472] cmp_trig_o[474]
      cmp_trig_o[475] cmp_trig_o[479] cmp_trig_o[483] cmp_trig_o[527]}}
  {output 2023 {cmp_trig_o[122] cmp_trig_o[132] cmp_trig_o[134] cmp_trig_o[296] cmp_trig_o[393]
      cmp_trig_o[410] cmp_trig_o[467] cmp_trig_o[469] cmp_trig_o[481] cmp_trig_o[514]
      cmp_trig_o[524]}}
  {output 2024 {cmp_trig_o[186] cmp_trig_o[337] cmp_trig_o[345] cmp_trig_o[391] cmp_trig_o[395]
      cmp_trig_o[399] cmp_trig_o[403] cmp_trig_o[405] cmp_trig_o[408] cmp_trig_o[413]
      cmp_trig_o[464]}}
  {output 2025 {cmp_trig_o[105] cmp_trig_o[106] cmp_trig_o[111] cmp_trig_o[120] cmp_trig_o[129]
      cmp_trig_o[244] cmp_trig_o[246] cmp_trig_o[248] cmp_trig_o[250] cmp_trig_o[265]
      cmp_trig_o[269] cmp_trig_o[385] cmp_trig_o[401] cmp_trig_o[530]}}
  {output 2026 {cmp_trig_o[107] cmp_trig_o[245] cmp_trig_o[253] cmp_trig_o[258] cmp_trig_o[273]
      cmp_trig_o[392] cmp_trig_o[400] cmp_trig_o[526]}}
  {output 2027 {cmp_trig_o[34] cmp_trig_o[183] cmp_trig_o[256] cmp_trig_o[304] cmp_trig_o[397]
      cmp_trig_o[402] cmp_trig_o[411] cmp_trig_o[477] cmp_trig_o[536]}}
  {output 2028 {cmp_trig_o[110] cmp_trig_o[274] cmp_trig_o[356] cmp_trig_o[482]}}
  {output 2029 {cmp_trig_o[394] cmp_trig_o[412] cmp_trig_o[473] cmp_trig_o[485] cmp_trig_o[544]
      cmp_trig_o[549]}}
  {output 2030 {cmp_trig_o[121] cmp_trig_o[128] cmp_trig_o[319] cmp_trig_o[389] cmp_trig_o[539]
      cmp_trig_o[554]}}
  {output 2031 {cmp_trig_o[118] cmp_trig_o[133] cmp_trig_o[458]}}
  {output 2032 {cmp_trig_o[407] cmp_trig_o[415] cmp_trig_o[476] cmp_trig_o[525]}}
  {output 2033 {cmp_trig_o[366]}}
  {output 2034 {cmp_trig_o[104] cmp_trig_o[125] cmp_trig_o[249] cmp_trig_o[532] cmp_trig_o[550]}}
  {output 2035 {cmp_trig_o[374] cmp_trig_o[528] cmp_trig_o[533] cmp_trig_o[535]}}
  {output 2036 {cmp_trig_o[109] cmp_trig_o[538] cmp_trig_o[548]}}
  {output 2037 {cmp_trig_o[540] cmp_trig_o[541] cmp_trig_o[542] cmp_trig_o[545] cmp_trig_o[551]
      cmp_trig_o[553] cmp_trig_o[555]}}
  {output 2038 {cmp_trig_o[534] cmp_trig_o[537]}}
  {output 2039 {cmp_trig_o[531]}}
  {output 2041 {cmp_trig_o[108] cmp_trig_o[328]}}
  {output 2042 {cmp_trig_o[547] cmp_trig_o[552]}}
  {output 2044 {cmp_trig_o[318] cmp_trig_o[336] cmp_trig_o[543]}}
  {output 2045 {cmp_trig_o[388]}}
  {output 2047 {cmp_trig_o[546]}}
  {output 2050 {cmp_trig_o[398]}}
  {output 2053 {cmp_trig_o[406]}}
  {output 2067 {tcm_req_o[94]}}
  {output 2078 {tcm_req_valid_o}}
  {output 2083 {tcm_req_o[103]}}
  {output 2090 {tcm_req_o[109]}}
  {output 2091 {tcm_req_o[107]}}
  {output 2092 {tcm_req_o[105]}}
  {output 2095 {tcm_req_o[100]}}
  {output 2096 {tcm_req_o[95]}}
  {output 2097 {tcm_req_o[108]}}
  {output 2099 {tcm_req_o[97]}}
  {output 2100 {tcm_req_o[104] tcm_req_o[106] tcm_req_o[112]}}
  {output 2101 {tcm_req_o[101] tcm_req_o[102]}}
  {output 2102 {tcm_req_o[110]}}
  {output 2103 {tcm_req_o[98]}}
  {output 2104 {tcm_req_o[99]}}
  {output 2106 {tcm_req_o[113]}}
  {output 2109 {tcm_req_o[111]}}
  {output 2119 {tcm_req_o[114]}}
  {output 2121 {tcm_req_o[96]}}
}
dict set idscp_budgets idscp_reset_sync {
}
