# GENERATED FILE, do not edit: port budgets of the bring-up layout parts, read by
# syn/idscp.sdc. Written by syn/gen_budgets.tcl (make budgets) from the assembled complex: the
# top level of make synth SYNTH_TOP=idscp_top_bringup_min with the parts' netlists of
# make pnr-synth.<part>, sources at revision 813eed79cba7.
# Regenerate after an RTL change of a part's ports or timing: make synth
# SYNTH_TOP=idscp_top_bringup_min, make pnr-synth.<part> for every part of make pnr, make budgets.
# Each entry: {input|output <maximum delay, ps, relative to clk_core_io> <port bits>}. For
# every net between two parts the driver's output delay and each receiver's input delay add up
# to the period (2500 ps); syn/gen_budgets.tcl gives the method.
# 15831 port bits on 8231 nets; input delays 0..2272 ps, output
# delays 0..2194 ps; 1628 nets with no timed path at the floor (0 ps);
# 5647 timed nets between two parts: the driving side has 306..2272 ps from the
# clock edge to its output, the receiving side 228..2194 ps from its input to the edge.
# Check (each part's netlist alone with these budgets, slow corner, before
# placement, worst slack ps):
#   idscp_cc_core        setup    161.62  hold     -7.61
#   idscp_cmp_fetch      setup    123.54  hold    -14.74
#   idscp_cp_top         setup    113.22  hold     17.17
#   idscp_dc_top         setup    169.05  hold     -2.51
#   idscp_tcm_top        setup     48.61  hold    -13.29
#   idscp_tcm_port_mux   setup    134.70  hold     25.68
#   idscp_periph         setup    127.73  hold     -9.21
#   idscp_axim_top       setup    184.38  hold    -13.13
#   idscp_axis_top       setup    136.11  hold     26.28
#   idscp_dm_top         setup    156.80  hold      9.82
#   idscp_reset_sync     setup    119.90  hold     67.23
set idscp_budget_parts {
  idscp_cc_core
  idscp_cmp_fetch
  idscp_cp_top
  idscp_dc_top
  idscp_tcm_top
  idscp_tcm_port_mux
  idscp_periph
  idscp_axim_top
  idscp_axis_top
  idscp_dm_top
  idscp_reset_sync
}
set idscp_budgets {}
dict set idscp_budgets idscp_cc_core {
  {input 0 {dmem_rsp_i[2] dmem_rsp_i[67] dmem_rsp_i[68] dmem_rsp_i[69] dmem_rsp_i[70]
      dmem_rsp_i[71] dmem_rsp_i[72] dmem_rsp_i[73] dmem_rsp_i[74] dmem_rsp_i[75] dmem_rsp_i[76]
      dmem_rsp_i[77] dtcm_rsp_i[0] dtcm_rsp_i[1] dtcm_rsp_i[2] dtcm_rsp_i[3] dtcm_rsp_i[4]
      imem_rsp_i[2] imem_rsp_i[67] imem_rsp_i[68] imem_rsp_i[69] imem_rsp_i[70] imem_rsp_i[71]
      imem_rsp_i[72] imem_rsp_i[73] imem_rsp_i[74] imem_rsp_i[75] imem_rsp_i[76] imem_rsp_i[77]
      itcm_rsp_i[0] itcm_rsp_i[1] itcm_rsp_i[2] itcm_rsp_i[3] itcm_rsp_i[4] itcm_rsp_valid_i}}
  {input 749 {dbg_req_i[49]}}
  {input 758 {rbs_rsp_valid_i}}
  {input 813 {dtcm_rsp_i[5] dtcm_rsp_i[6]}}
  {input 830 {rbs_rsp_i[0]}}
  {input 853 {dtcm_rsp_valid_i}}
  {input 854 {dmem_rsp_valid_i}}
  {input 864 {rbp_rsp_valid_i}}
  {input 871 {rbp_rsp_i[0]}}
  {input 886 {imem_rsp_valid_i}}
  {input 889 {dmem_rsp_i[0]}}
  {input 890 {dmem_rsp_i[1] rbs_req_ready_i}}
  {input 927 {dtcm_rsp_i[62] dtcm_rsp_i[70]}}
  {input 928 {dtcm_rsp_i[54]}}
  {input 930 {rbs_rsp_i[24] rbs_rsp_i[32]}}
  {input 931 {dtcm_rsp_i[30] dtcm_rsp_i[38] dtcm_rsp_i[46]}}
  {input 942 {rbp_req_ready_i}}
  {input 943 {dtcm_rsp_i[22]}}
  {input 944 {rbs_rsp_i[16]}}
  {input 947 {dtcm_rsp_i[14]}}
  {input 956 {rbs_rsp_i[8]}}
  {input 966 {rbp_rsp_i[32]}}
  {input 967 {dtcm_rsp_i[64] dtcm_rsp_i[67] rbp_rsp_i[24]}}
  {input 968 {dtcm_rsp_i[63] dtcm_rsp_i[65] dtcm_rsp_i[66] dtcm_rsp_i[68] dtcm_rsp_i[69]}}
  {input 969 {dmem_rsp_i[26] dmem_rsp_i[34] rbs_rsp_i[25] rbs_rsp_i[26] rbs_rsp_i[27]
      rbs_rsp_i[28] rbs_rsp_i[29] rbs_rsp_i[30]}}
  {input 970 {rbs_rsp_i[31]}}
  {input 980 {dtcm_rsp_i[55] dtcm_rsp_i[56] dtcm_rsp_i[57] dtcm_rsp_i[58] dtcm_rsp_i[59]
      dtcm_rsp_i[60]}}
  {input 981 {dtcm_rsp_i[61] itcm_raw_valid_i}}
  {input 983 {dtcm_rsp_i[23] dtcm_rsp_i[24] dtcm_rsp_i[25] dtcm_rsp_i[26] dtcm_rsp_i[27]
      dtcm_rsp_i[28] dtcm_rsp_i[31] dtcm_rsp_i[32] dtcm_rsp_i[33] dtcm_rsp_i[34] dtcm_rsp_i[35]
      dtcm_rsp_i[36] rbs_rsp_i[17] rbs_rsp_i[18] rbs_rsp_i[19] rbs_rsp_i[20] rbs_rsp_i[21]}}
  {input 984 {dtcm_rsp_i[29] dtcm_rsp_i[37] rbp_rsp_i[8] rbs_rsp_i[22] rbs_rsp_i[23]}}
  {input 986 {rbp_rsp_i[16]}}
  {input 1001 {dtcm_rsp_i[47] dtcm_rsp_i[48] dtcm_rsp_i[49] dtcm_rsp_i[50] dtcm_rsp_i[51]
      dtcm_rsp_i[52] dtcm_rsp_i[53]}}
  {input 1007 {rbs_rsp_i[9] rbs_rsp_i[10] rbs_rsp_i[11] rbs_rsp_i[12] rbs_rsp_i[13]
      rbs_rsp_i[14] rbs_rsp_i[15]}}
  {input 1010 {dmem_rsp_i[18]}}
  {input 1012 {dtcm_rsp_i[39] dtcm_rsp_i[40] dtcm_rsp_i[41] dtcm_rsp_i[42] dtcm_rsp_i[43]
      dtcm_rsp_i[44] dtcm_rsp_i[45] rbp_rsp_i[26] rbp_rsp_i[28] rbp_rsp_i[29] rbp_rsp_i[30]}}
  {input 1013 {dmem_rsp_i[58] dmem_rsp_i[66] imem_rsp_i[21] rbp_rsp_i[31]}}
  {input 1014 {dtcm_rsp_i[7] dtcm_rsp_i[8] dtcm_rsp_i[9] dtcm_rsp_i[10] dtcm_rsp_i[11]
      dtcm_rsp_i[12] dtcm_rsp_i[13]}}
  {input 1015 {rbp_rsp_i[25] rbp_rsp_i[27]}}
  {input 1016 {dtcm_rsp_i[15] dtcm_rsp_i[16] dtcm_rsp_i[17] dtcm_rsp_i[18] dtcm_rsp_i[19]
      dtcm_rsp_i[20] dtcm_rsp_i[21]}}
  {input 1017 {rbp_rsp_i[17] rbp_rsp_i[18] rbp_rsp_i[19] rbp_rsp_i[20] rbp_rsp_i[21]}}
  {input 1018 {rbp_rsp_i[23]}}
  {input 1020 {dmem_rsp_i[50]}}
  {input 1021 {rbp_rsp_i[22]}}
  {input 1022 {dmem_rsp_i[19] dmem_rsp_i[20] dmem_rsp_i[21] dmem_rsp_i[22] dmem_rsp_i[23]
      dmem_rsp_i[24]}}
  {input 1023 {dmem_rsp_i[25]}}
  {input 1024 {dmem_rsp_i[10]}}
  {input 1027 {imem_rsp_i[9]}}
  {input 1028 {imem_rsp_i[26]}}
  {input 1029 {imem_rsp_i[13]}}
  {input 1030 {imem_rsp_i[10]}}
  {input 1032 {imem_rsp_i[29]}}
  {input 1033 {imem_rsp_i[53]}}
  {input 1035 {dmem_rsp_i[42] imem_rsp_i[41]}}
  {input 1036 {imem_rsp_i[4]}}
  {input 1037 {imem_rsp_i[58] mtime_i[20]}}
  {input 1041 {dmem_rsp_i[27] dmem_rsp_i[28] dmem_rsp_i[30] dmem_rsp_i[31] imem_rsp_i[61]}}
  {input 1042 {dmem_rsp_i[29] dmem_rsp_i[32] dmem_rsp_i[33] imem_rsp_i[57]}}
  {input 1045 {imem_rsp_i[12] imem_rsp_i[35] imem_rsp_i[37] rbp_rsp_i[1] rbp_rsp_i[4]
      rbp_rsp_i[7] rbs_rsp_i[1] rbs_rsp_i[2] rbs_rsp_i[3] rbs_rsp_i[4] rbs_rsp_i[5]
      rbs_rsp_i[6] rbs_rsp_i[7]}}
  {input 1046 {imem_rsp_i[28] imem_rsp_i[33] rbp_rsp_i[2] rbp_rsp_i[3] rbp_rsp_i[5]
      rbp_rsp_i[6]}}
  {input 1047 {dbg_req_i[48] rbp_rsp_i[10] rbp_rsp_i[12] rbp_rsp_i[14] rbp_rsp_i[15]}}
  {input 1049 {imem_rsp_i[45]}}
  {input 1050 {rbp_rsp_i[9] rbp_rsp_i[11] rbp_rsp_i[13]}}
  {input 1051 {dmem_rsp_i[60] imem_rsp_i[51] mtime_i[52]}}
  {input 1052 {dmem_rsp_i[59] dmem_rsp_i[61] dmem_rsp_i[62] dmem_rsp_i[63] dmem_rsp_i[64]
      dmem_rsp_i[65] imem_rsp_i[42] imem_rsp_i[60]}}
  {input 1053 {imem_rsp_i[52]}}
  {input 1055 {imem_rsp_i[5]}}
  {input 1056 {imem_rsp_i[25] imem_rsp_i[34] imem_rsp_i[36]}}
  {input 1057 {imem_rsp_i[32]}}
  {input 1059 {imem_rsp_i[54]}}
  {input 1061 {imem_rsp_i[44]}}
  {input 1065 {imem_rsp_i[55]}}
  {input 1066 {dmem_rsp_i[51] dmem_rsp_i[52] dmem_rsp_i[53] dmem_rsp_i[54] dmem_rsp_i[55]
      dmem_rsp_i[56]}}
  {input 1067 {dmem_rsp_i[57]}}
  {input 1068 {imem_rsp_i[6] imem_rsp_i[19]}}
  {input 1069 {dmem_rsp_i[7] dmem_rsp_i[8] dmem_rsp_i[9]}}
  {input 1070 {dmem_rsp_i[3] dmem_rsp_i[4] dmem_rsp_i[5] dmem_rsp_i[6] imem_rsp_i[62]}}
  {input 1071 {imem_rsp_i[7] imem_rsp_i[27] imem_rsp_i[38] mtime_i[7]}}
  {input 1072 {imem_rsp_i[22] imem_rsp_i[50]}}
  {input 1073 {imem_rsp_i[11] mtime_i[11]}}
  {input 1075 {imem_rsp_i[30] imem_rsp_i[47] mtime_i[16]}}
  {input 1076 {imem_rsp_i[18] imem_rsp_i[23] mtime_i[43]}}
  {input 1077 {imem_rsp_i[65] mtime_i[39]}}
  {input 1078 {imem_rsp_i[39]}}
  {input 1079 {dmem_rsp_i[11] dmem_rsp_i[12] dmem_rsp_i[13] dmem_rsp_i[14] dmem_rsp_i[15]
      dmem_rsp_i[16] dmem_rsp_i[17] dtcm_raw_rdata_i[47] imem_rsp_i[20] mtime_i[41]}}
  {input 1080 {imem_rsp_i[3] imem_rsp_i[48] imem_rsp_i[66]}}
  {input 1081 {imem_rsp_i[16] imem_rsp_i[64]}}
  {input 1083 {imem_rsp_i[24] imem_rsp_i[46] imem_rsp_i[59] mtime_i[22]}}
  {input 1084 {imem_rsp_i[15] imem_rsp_i[17]}}
  {input 1085 {imem_rsp_i[14] mtime_i[37]}}
  {input 1086 {imem_rsp_i[8]}}
  {input 1088 {dmem_rsp_i[35] dmem_rsp_i[36] mtime_i[1]}}
  {input 1089 {dmem_rsp_i[43] dmem_rsp_i[44] dmem_rsp_i[45] dmem_rsp_i[46] dmem_rsp_i[47]
      dmem_rsp_i[48] dmem_rsp_i[49]}}
  {input 1090 {mtime_i[8] mtime_i[57]}}
  {input 1091 {dbg_trig_i[100] dbg_trig_i[244] mtime_i[35]}}
  {input 1092 {dbg_trig_i[184] dbg_trig_i[187] dbg_trig_i[196] dbg_trig_i[254] mtime_i[5]
      mtime_i[27]}}
  {input 1093 {dbg_trig_i[114] dbg_trig_i[175] dbg_trig_i[183] dbg_trig_i[190] dbg_trig_i[194]
      mtime_i[2] mtime_i[9]}}
  {input 1094 {dbg_trig_i[170] dbg_trig_i[185] dbg_trig_i[192] dbg_trig_i[239] mtime_i[25]}}
  {input 1095 {dbg_trig_i[106] dbg_trig_i[189] dtcm_raw_rdata_i[39] mtime_i[10] mtime_i[12]
      mtime_i[31] mtime_i[45]}}
  {input 1096 {dbg_trig_i[107] dbg_trig_i[186] dbg_trig_i[191] dbg_trig_i[197]
      dtcm_raw_rdata_i[63] mtime_i[17] mtime_i[28]}}
  {input 1097 {dbg_trig_i[195] dtcm_raw_rdata_i[31] mtime_i[13] mtime_i[40] mtime_i[48]}}
  {input 1098 {dbg_trig_i[171] dbg_trig_i[188] dtcm_raw_rdata_i[23] dtcm_raw_rdata_i[55]
      imem_rsp_i[31] mtime_i[6] mtime_i[33]}}
  {input 1099 {dbg_trig_i[119] dbg_trig_i[120] dbg_trig_i[199] mtime_i[15] mtime_i[26]
      mtime_i[42]}}
  {input 1100 {dbg_trig_i[129] mtime_i[21] mtime_i[56]}}
  {input 1101 {dbg_trig_i[121] dbg_trig_i[176] dbg_trig_i[258]}}
  {input 1102 {dbg_trig_i[68] dbg_trig_i[87] dbg_trig_i[248] dbg_trig_i[249] dbg_trig_i[252]
      dbg_trig_i[262] mtime_i[38]}}
  {input 1103 {dbg_trig_i[97] dbg_trig_i[152] dbg_trig_i[238] dbg_trig_i[263]}}
  {input 1104 {dbg_trig_i[89] dbg_trig_i[241] imem_rsp_i[49] mtime_i[59]}}
  {input 1105 {dbg_trig_i[88] dbg_trig_i[243] dbg_trig_i[247] dbg_trig_i[259]}}
  {input 1106 {dbg_trig_i[82] dbg_trig_i[160] dbg_trig_i[245] dbg_trig_i[255] dbg_trig_i[257]
      dbg_trig_i[265] dbg_trig_i[266] mtime_i[44]}}
  {input 1107 {dbg_trig_i[222] dbg_trig_i[240] dbg_trig_i[242] dbg_trig_i[250] dbg_trig_i[260]
      dbg_trig_i[261] mtime_i[0] mtime_i[54]}}
  {input 1108 {dbg_trig_i[164] imem_rsp_i[40] imem_rsp_i[56] mtime_i[49]}}
  {input 1109 {dbg_trig_i[153] dbg_trig_i[162] dbg_trig_i[236] dbg_trig_i[253] mtime_i[58]}}
  {input 1110 {dbg_trig_i[74] dbg_trig_i[124] dbg_trig_i[154] dbg_trig_i[158] dbg_trig_i[237]
      dbg_trig_i[251] dbg_trig_i[256] dbg_trig_i[267] dtcm_raw_rdata_i[15] imem_rsp_i[63]
      mtime_i[3]}}
  {input 1111 {dbg_trig_i[75] dbg_trig_i[103] dbg_trig_i[151] dbg_trig_i[207] dbg_trig_i[212]
      imem_rsp_i[43]}}
  {input 1112 {dbg_trig_i[156]}}
  {input 1113 {dbg_trig_i[138] dbg_trig_i[144] dbg_trig_i[168] dbg_trig_i[172] dbg_trig_i[180]
      dmem_rsp_i[37] dmem_rsp_i[38] dmem_rsp_i[39] dmem_rsp_i[40] dmem_rsp_i[41] mtime_i[23]}}
  {input 1114 {dbg_trig_i[165] dbg_trig_i[173]}}
  {input 1115 {dbg_trig_i[105] dbg_trig_i[110] dbg_trig_i[159] dbg_trig_i[163] dbg_trig_i[174]}}
  {input 1116 {dbg_trig_i[193] dbg_trig_i[220] dbg_trig_i[230] mtime_i[24]}}
  {input 1117 {dbg_trig_i[139] dbg_trig_i[167] dbg_trig_i[177] dbg_trig_i[178] dbg_trig_i[181]
      dbg_trig_i[209] mtime_i[60] mtime_i[63]}}
  {input 1118 {dbg_trig_i[117] dbg_trig_i[128] dbg_trig_i[157] dbg_trig_i[179] mtime_i[14]
      mtime_i[55]}}
  {input 1119 {dbg_trig_i[116] dbg_trig_i[125] dbg_trig_i[143] dbg_trig_i[155] dbg_trig_i[206]
      dbg_trig_i[216] dbg_trig_i[225] dbg_trig_i[226]}}
  {input 1120 {dbg_trig_i[123] dbg_trig_i[198] dbg_trig_i[217] dbg_trig_i[228] mtime_i[53]}}
  {input 1121 {dbg_trig_i[182] dbg_trig_i[208] dbg_trig_i[231] dbg_trig_i[235]}}
  {input 1122 {dbg_trig_i[71] dbg_trig_i[96] dbg_trig_i[169] dbg_trig_i[233]}}
  {input 1123 {dbg_trig_i[85] dbg_trig_i[204] dbg_trig_i[211] dbg_trig_i[221] dbg_trig_i[223]
      dbg_trig_i[227] mtime_i[61]}}
  {input 1124 {dbg_trig_i[93] dbg_trig_i[101] dbg_trig_i[115] dbg_trig_i[205] dbg_trig_i[213]
      dbg_trig_i[224] dbg_trig_i[229] dbg_trig_i[246] mtime_i[51]}}
  {input 1125 {dbg_trig_i[91] dbg_trig_i[98] dbg_trig_i[210] dbg_trig_i[215] dbg_trig_i[218]
      dbg_trig_i[234]}}
  {input 1126 {dbg_trig_i[131] mtime_i[29] mtime_i[47]}}
  {input 1127 {dbg_trig_i[92] dbg_trig_i[136]}}
  {input 1128 {dbg_trig_i[33] dbg_trig_i[78] dbg_trig_i[130] dbg_trig_i[140]
      itcm_raw_rdata_i[38] itcm_raw_rdata_i[50] mtime_i[34] mtime_i[46]}}
  {input 1129 {dbg_trig_i[34] dbg_trig_i[219] dbg_trig_i[264] itcm_raw_rdata_i[55] mtime_i[30]}}
  {input 1130 {dbg_trig_i[84] dbg_trig_i[141] itcm_raw_rdata_i[18]}}
  {input 1131 {dbg_trig_i[73]}}
  {input 1132 {dbg_trig_i[49] dbg_trig_i[55] dtcm_raw_rdata_i[7]}}
  {input 1133 {dbg_trig_i[35] dbg_trig_i[47] dbg_trig_i[58] dbg_trig_i[61] dbg_trig_i[161]
      itcm_raw_rdata_i[58] mtime_i[36]}}
  {input 1134 {dbg_trig_i[57] dbg_trig_i[102] dbg_trig_i[137] dbg_trig_i[142]
      itcm_raw_rdata_i[54]}}
  {input 1135 {dbg_trig_i[99] dbg_trig_i[145] mtime_i[50]}}
  {input 1136 {dbg_trig_i[39] dbg_trig_i[40] dbg_trig_i[48] dbg_trig_i[50] dbg_trig_i[59]
      dbg_trig_i[69] dbg_trig_i[146] dbg_trig_i[203] mtime_i[4]}}
  {input 1137 {dbg_trig_i[36] dbg_trig_i[111] dbg_trig_i[147]}}
  {input 1138 {dbg_trig_i[52] dbg_trig_i[148] dbg_trig_i[166]}}
  {input 1139 {dbg_trig_i[2] dbg_trig_i[109] mtime_i[18] mtime_i[19]}}
  {input 1140 {dbg_trig_i[32] dbg_trig_i[108] dbg_trig_i[214] itcm_raw_rdata_i[34]}}
  {input 1141 {dbg_trig_i[63] dbg_trig_i[118] dbg_trig_i[150] mtime_i[32]}}
  {input 1142 {dbg_trig_i[112] dbg_trig_i[113] itcm_raw_rdata_i[42] mtime_i[62]}}
  {input 1143 {dbg_trig_i[1] dbg_trig_i[46] dbg_trig_i[127] dbg_trig_i[232]
      itcm_raw_rdata_i[48] itcm_raw_rdata_i[57]}}
  {input 1144 {dbg_trig_i[3] dbg_trig_i[104] dbg_trig_i[149] dbg_trig_i[271]
      itcm_raw_rdata_i[6] itcm_raw_rdata_i[39]}}
  {input 1145 {dbg_trig_i[23] dbg_trig_i[29] dbg_trig_i[70] dbg_trig_i[83] dbg_trig_i[86]
      itcm_raw_rdata_i[23] itcm_raw_rdata_i[49]}}
  {input 1146 {dbg_trig_i[8] dbg_trig_i[15] dbg_trig_i[122] itcm_raw_rdata_i[10]}}
  {input 1147 {dbg_trig_i[126] itcm_raw_rdata_i[7]}}
  {input 1148 {dbg_trig_i[17] dbg_trig_i[25] dbg_trig_i[26] dbg_trig_i[42]}}
  {input 1149 {dbg_trig_i[45] dbg_trig_i[53] dbg_trig_i[56] dtcm_raw_rdata_i[49]
      itcm_raw_rdata_i[26]}}
  {input 1150 {dbg_trig_i[7] dbg_trig_i[16] dbg_trig_i[27] dbg_trig_i[38] dbg_trig_i[43]
      dbg_trig_i[44] dbg_trig_i[51] dbg_trig_i[62] dtcm_raw_rdata_i[48] dtcm_raw_rdata_i[52]
      dtcm_raw_rdata_i[53] dtcm_raw_rdata_i[54] itcm_raw_rdata_i[51]}}
  {input 1151 {dbg_trig_i[4] dbg_trig_i[18] dbg_trig_i[37] dbg_trig_i[41] dbg_trig_i[54]
      dbg_trig_i[60] dbg_trig_i[202]}}
  {input 1152 {dbg_trig_i[31] dbg_trig_i[79] itcm_raw_rdata_i[1]}}
  {input 1153 {dbg_trig_i[20] dbg_trig_i[94] dbg_trig_i[133] dbg_trig_i[134]
      itcm_raw_rdata_i[41]}}
  {input 1154 {dbg_trig_i[76]}}
  {input 1155 {dbg_trig_i[77] dbg_trig_i[90]}}
  {input 1156 {dbg_trig_i[0] dbg_trig_i[135]}}
  {input 1157 {dbg_trig_i[201] itcm_raw_rdata_i[32] itcm_raw_rdata_i[52]}}
  {input 1158 {itcm_raw_rdata_i[47]}}
  {input 1159 {dbg_trig_i[14] dbg_trig_i[81] dbg_trig_i[95]}}
  {input 1160 {dbg_trig_i[72] dbg_trig_i[80]}}
  {input 1162 {itcm_raw_rdata_i[9] itcm_raw_rdata_i[30] itcm_raw_rdata_i[44]
      itcm_raw_rdata_i[59]}}
  {input 1163 {dtcm_raw_rdata_i[57] itcm_raw_rdata_i[25] itcm_raw_rdata_i[35]}}
  {input 1164 {dtcm_raw_rdata_i[56] dtcm_raw_rdata_i[60] dtcm_raw_rdata_i[61]
      dtcm_raw_rdata_i[62]}}
  {input 1165 {dtcm_raw_rdata_i[16] dtcm_raw_rdata_i[17] dtcm_raw_rdata_i[20]
      dtcm_raw_rdata_i[21] dtcm_raw_rdata_i[22]}}
  {input 1167 {dbg_trig_i[24] dbg_trig_i[67]}}
  {input 1168 {dbg_trig_i[6] dbg_trig_i[10] dtcm_raw_rdata_i[44] dtcm_raw_rdata_i[45]
      dtcm_raw_rdata_i[46] itcm_raw_rdata_i[2] itcm_raw_rdata_i[45]}}
  {input 1169 {dbg_trig_i[9] dbg_trig_i[12] dbg_trig_i[13] dtcm_raw_rdata_i[41]
      itcm_raw_rdata_i[62]}}
  {input 1170 {dbg_trig_i[11] dbg_trig_i[28] dbg_trig_i[30]}}
  {input 1171 {dbg_trig_i[5] dbg_trig_i[19] dbg_trig_i[21] dbg_trig_i[22] dbg_trig_i[269]
      dtcm_raw_rdata_i[40] itcm_raw_rdata_i[63]}}
  {input 1172 {dbg_trig_i[270] itcm_raw_rdata_i[31]}}
  {input 1173 {itcm_raw_rdata_i[22] itcm_raw_rdata_i[61]}}
  {input 1175 {dtcm_raw_rdata_i[35] itcm_raw_rdata_i[29] itcm_raw_rdata_i[56]}}
  {input 1176 {dtcm_raw_rdata_i[42]}}
  {input 1177 {dtcm_raw_rdata_i[43] itcm_raw_rdata_i[36]}}
  {input 1178 {dbg_trig_i[66] dtcm_raw_rdata_i[34] itcm_raw_rdata_i[43]}}
  {input 1179 {dtcm_raw_rdata_i[10] dtcm_raw_rdata_i[25] dtcm_raw_rdata_i[30]}}
  {input 1180 {dbg_trig_i[65] dtcm_raw_rdata_i[24] dtcm_raw_rdata_i[28] dtcm_raw_rdata_i[29]}}
  {input 1181 {dtcm_raw_rdata_i[11] dtcm_raw_rdata_i[32] dtcm_raw_rdata_i[37]}}
  {input 1182 {itcm_raw_rdata_i[33]}}
  {input 1183 {dtcm_raw_rdata_i[58] dtcm_raw_rdata_i[59]}}
  {input 1184 {dtcm_raw_rdata_i[38] dtcm_raw_rdata_i[51] itcm_raw_rdata_i[3]}}
  {input 1185 {itcm_raw_rdata_i[16] itcm_raw_rdata_i[24]}}
  {input 1187 {dtcm_raw_rdata_i[26] dtcm_raw_rdata_i[27] itcm_raw_rdata_i[15]}}
  {input 1188 {dtcm_raw_rdata_i[50] itcm_raw_rdata_i[4] itcm_raw_rdata_i[19]}}
  {input 1190 {dbg_trig_i[200] dtcm_raw_rdata_i[2] dtcm_raw_rdata_i[36] itcm_raw_rdata_i[8]}}
  {input 1191 {dtcm_raw_rdata_i[12] dtcm_raw_rdata_i[13] dtcm_raw_rdata_i[14]}}
  {input 1192 {dtcm_raw_rdata_i[8] dtcm_raw_rdata_i[9] itcm_raw_rdata_i[27]}}
  {input 1193 {dtcm_raw_rdata_i[3] dtcm_raw_rdata_i[33] itcm_raw_rdata_i[20]}}
  {input 1194 {dbg_trig_i[268] itcm_raw_rdata_i[0]}}
  {input 1195 {itcm_raw_rdata_i[46]}}
  {input 1196 {itcm_raw_rdata_i[17]}}
  {input 1198 {itcm_raw_rdata_i[13] itcm_raw_rdata_i[37]}}
  {input 1200 {dtcm_raw_rdata_i[19] itcm_raw_rdata_i[12] itcm_raw_rdata_i[14]
      itcm_raw_rdata_i[21] itcm_raw_rdata_i[53]}}
  {input 1201 {dtcm_raw_rdata_i[18] itcm_raw_rdata_i[5]}}
  {input 1202 {itcm_raw_rdata_i[60]}}
  {input 1205 {itcm_raw_rdata_i[11] itcm_raw_rdata_i[40]}}
  {input 1214 {dbg_req_i[46]}}
  {input 1215 {itcm_raw_rdata_i[28]}}
  {input 1217 {itcm_rsp_i[5] itcm_rsp_i[6]}}
  {input 1223 {dbg_trig_i[64]}}
  {input 1226 {dbg_trig_i[132]}}
  {input 1231 {dtcm_raw_rdata_i[0] dtcm_raw_rdata_i[5]}}
  {input 1233 {dtcm_raw_rdata_i[1] dtcm_raw_rdata_i[4] dtcm_raw_rdata_i[6]}}
  {input 1251 {itcm_rsp_i[8] itcm_rsp_i[23] itcm_rsp_i[25] itcm_rsp_i[30] itcm_rsp_i[32]
      itcm_rsp_i[33] itcm_rsp_i[34] itcm_rsp_i[35] itcm_rsp_i[36] itcm_rsp_i[37] itcm_rsp_i[38]
      itcm_rsp_i[40] itcm_rsp_i[45] itcm_rsp_i[47] itcm_rsp_i[48] itcm_rsp_i[49] itcm_rsp_i[56]
      itcm_rsp_i[57] itcm_rsp_i[58] itcm_rsp_i[59] itcm_rsp_i[62] itcm_rsp_i[63] itcm_rsp_i[64]
      itcm_rsp_i[65] itcm_rsp_i[66] itcm_rsp_i[68] itcm_rsp_i[69] itcm_rsp_i[70]}}
  {input 1253 {dbg_req_i[47]}}
  {input 1260 {itcm_rsp_i[7] itcm_rsp_i[9] itcm_rsp_i[10] itcm_rsp_i[11] itcm_rsp_i[12]
      itcm_rsp_i[13] itcm_rsp_i[14] itcm_rsp_i[15] itcm_rsp_i[16] itcm_rsp_i[17] itcm_rsp_i[18]
      itcm_rsp_i[19] itcm_rsp_i[20] itcm_rsp_i[21] itcm_rsp_i[22] itcm_rsp_i[24] itcm_rsp_i[26]
      itcm_rsp_i[27] itcm_rsp_i[28] itcm_rsp_i[29] itcm_rsp_i[31] itcm_rsp_i[39] itcm_rsp_i[41]
      itcm_rsp_i[42] itcm_rsp_i[43] itcm_rsp_i[44] itcm_rsp_i[46] itcm_rsp_i[50] itcm_rsp_i[51]
      itcm_rsp_i[52] itcm_rsp_i[53] itcm_rsp_i[54] itcm_rsp_i[55] itcm_rsp_i[60] itcm_rsp_i[61]
      itcm_rsp_i[67]}}
  {input 1262 {dbg_req_i[31]}}
  {input 1265 {dbg_req_i[14] dbg_req_i[15] dbg_req_i[16] dbg_req_i[17] dbg_req_i[18]
      dbg_req_i[19] dbg_req_i[20] dbg_req_i[21] dbg_req_i[22] dbg_req_i[23] dbg_req_i[24]
      dbg_req_i[25] dbg_req_i[26] dbg_req_i[27] dbg_req_i[28] dbg_req_i[29] dbg_req_i[30]}}
  {input 1266 {dbg_req_i[6] dbg_req_i[7] dbg_req_i[9] dbg_req_i[10] dbg_req_i[11] dbg_req_i[12]}}
  {input 1267 {dbg_req_i[13]}}
  {input 1268 {dbg_req_i[1] dbg_req_i[33] dbg_req_i[35] dbg_req_i[36] dbg_req_i[37]
      dbg_req_i[40]}}
  {input 1269 {dbg_req_i[0] dbg_req_i[2] dbg_req_i[3] dbg_req_i[4] dbg_req_i[5] dbg_req_i[8]
      dbg_req_i[38] dbg_req_i[39] dbg_req_i[41] dbg_req_i[42] dbg_req_i[43]}}
  {input 1270 {dbg_req_i[44]}}
  {input 1272 {dbg_req_i[32] dbg_req_i[34]}}
  {input 1274 {dbg_req_i[45]}}
  {input 1281 {imem_rsp_i[0] imem_rsp_i[1]}}
  {input 1285 {fetch_enable_i}}
  {input 1295 {itcm_raw_syn_i}}
  {input 1363 {dtcm_raw_valid_i}}
  {input 1412 {dtcm_req_ready_i}}
  {input 1611 {imem_req_ready_i}}
  {input 1667 {dtcm_raw_syn_i}}
  {input 1737 {itcm_req_ready_i}}
  {input 1876 {dmem_req_ready_i}}
  {output 0 {dmem_req_o[72] dmem_req_o[76] dmem_req_o[110] dmem_req_o[111] dmem_req_o[112]
      dmem_req_o[113] dmem_req_o[114] dmem_req_o[115] dmem_req_o[116] dmem_req_o[117]
      dmem_req_o[118] dmem_req_o[119] dtcm_req_o[0] dtcm_req_o[1] dtcm_req_o[2] dtcm_req_o[3]
      dtcm_req_o[76] dtcm_req_o[77] dtcm_req_o[78] dtcm_req_o[79] dtcm_req_o[81] dtcm_req_o[82]
      dtcm_req_o[83] dtcm_req_o[84] dtcm_req_o[115] dtcm_req_o[116] dtcm_req_o[117]
      dtcm_req_o[118] dtcm_req_o[119] err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5]
      err_o[6] err_o[7] err_o[8] err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14]
      err_o[15] err_o[16] err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23]
      err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32]
      err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41]
      err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50]
      err_o[51] err_o[52] err_o[53] err_o[54] err_o[55] err_o[56] err_o[57] imem_req_o[0]
      imem_req_o[1] imem_req_o[2] imem_req_o[3] imem_req_o[4] imem_req_o[5] imem_req_o[6]
      imem_req_o[7] imem_req_o[8] imem_req_o[9] imem_req_o[10] imem_req_o[11] imem_req_o[12]
      imem_req_o[13] imem_req_o[14] imem_req_o[15] imem_req_o[16] imem_req_o[17] imem_req_o[18]
      imem_req_o[19] imem_req_o[20] imem_req_o[21] imem_req_o[22] imem_req_o[23] imem_req_o[24]
      imem_req_o[25] imem_req_o[26] imem_req_o[27] imem_req_o[28] imem_req_o[29] imem_req_o[30]
      imem_req_o[31] imem_req_o[32] imem_req_o[33] imem_req_o[34] imem_req_o[35] imem_req_o[36]
      imem_req_o[37] imem_req_o[38] imem_req_o[39] imem_req_o[40] imem_req_o[41] imem_req_o[42]
      imem_req_o[43] imem_req_o[44] imem_req_o[45] imem_req_o[46] imem_req_o[47] imem_req_o[48]
      imem_req_o[49] imem_req_o[50] imem_req_o[51] imem_req_o[52] imem_req_o[53] imem_req_o[54]
      imem_req_o[55] imem_req_o[56] imem_req_o[57] imem_req_o[58] imem_req_o[59] imem_req_o[60]
      imem_req_o[61] imem_req_o[62] imem_req_o[63] imem_req_o[64] imem_req_o[65] imem_req_o[66]
      imem_req_o[67] imem_req_o[68] imem_req_o[69] imem_req_o[70] imem_req_o[71] imem_req_o[72]
      imem_req_o[74] imem_req_o[75] imem_req_o[76] imem_req_o[77] imem_req_o[78] imem_req_o[79]
      imem_req_o[80] imem_req_o[110] imem_req_o[111] imem_req_o[112] imem_req_o[113]
      imem_req_o[114] imem_req_o[115] imem_req_o[116] imem_req_o[117] imem_req_o[118]
      imem_req_o[119] itcm_req_o[0] itcm_req_o[1] itcm_req_o[2] itcm_req_o[3] itcm_req_o[4]
      itcm_req_o[5] itcm_req_o[6] itcm_req_o[7] itcm_req_o[8] itcm_req_o[9] itcm_req_o[10]
      itcm_req_o[11] itcm_req_o[12] itcm_req_o[13] itcm_req_o[14] itcm_req_o[15] itcm_req_o[16]
      itcm_req_o[17] itcm_req_o[18] itcm_req_o[19] itcm_req_o[20] itcm_req_o[21] itcm_req_o[22]
      itcm_req_o[23] itcm_req_o[24] itcm_req_o[25] itcm_req_o[26] itcm_req_o[27] itcm_req_o[28]
      itcm_req_o[29] itcm_req_o[30] itcm_req_o[31] itcm_req_o[32] itcm_req_o[33] itcm_req_o[34]
      itcm_req_o[35] itcm_req_o[36] itcm_req_o[37] itcm_req_o[38] itcm_req_o[39] itcm_req_o[40]
      itcm_req_o[41] itcm_req_o[42] itcm_req_o[43] itcm_req_o[44] itcm_req_o[45] itcm_req_o[46]
      itcm_req_o[47] itcm_req_o[48] itcm_req_o[49] itcm_req_o[50] itcm_req_o[51] itcm_req_o[52]
      itcm_req_o[53] itcm_req_o[54] itcm_req_o[55] itcm_req_o[56] itcm_req_o[57] itcm_req_o[58]
      itcm_req_o[59] itcm_req_o[60] itcm_req_o[61] itcm_req_o[62] itcm_req_o[63] itcm_req_o[64]
      itcm_req_o[65] itcm_req_o[66] itcm_req_o[67] itcm_req_o[68] itcm_req_o[69] itcm_req_o[70]
      itcm_req_o[71] itcm_req_o[72] itcm_req_o[73] itcm_req_o[74] itcm_req_o[75] itcm_req_o[76]
      itcm_req_o[77] itcm_req_o[78] itcm_req_o[79] itcm_req_o[80] itcm_req_o[81] itcm_req_o[82]
      itcm_req_o[83] itcm_req_o[84] itcm_req_o[85] itcm_req_o[115] itcm_req_o[116]
      itcm_req_o[117] itcm_req_o[118] itcm_req_o[119] rbp_req_o[69] rbp_req_o[70] rbp_req_o[71]
      rbp_req_o[72] rbp_req_o[73] rbs_req_o[69] rbs_req_o[70] rbs_req_o[71] rbs_req_o[72]
      rbs_req_o[73] retire_o[5] retire_o[6] retire_o[7] retire_o[8] retire_o[9] retire_o[10]
      retire_o[11] retire_o[12] retire_o[13] retire_o[14] retire_o[15] retire_o[16]
      retire_o[17] retire_o[18] retire_o[19] retire_o[20] retire_o[21] retire_o[22]
      retire_o[23] retire_o[24] retire_o[25] retire_o[26] retire_o[27] retire_o[28]
      retire_o[29] retire_o[30] retire_o[139] retire_o[205] retire_o[206] retire_o[207]}}
  {output 750 {retire_o[0] retire_o[1] retire_o[2] retire_o[3] retire_o[4] retire_o[31]
      retire_o[32] retire_o[33] retire_o[34] retire_o[35] retire_o[36] retire_o[37]
      retire_o[38] retire_o[39] retire_o[40] retire_o[41] retire_o[42] retire_o[43]
      retire_o[44] retire_o[45] retire_o[46] retire_o[47] retire_o[48] retire_o[49]
      retire_o[50] retire_o[51] retire_o[52] retire_o[53] retire_o[54] retire_o[55]
      retire_o[56] retire_o[57] retire_o[58] retire_o[59] retire_o[60] retire_o[61]
      retire_o[62] retire_o[63] retire_o[64] retire_o[65] retire_o[66] retire_o[67]
      retire_o[68] retire_o[69] retire_o[70] retire_o[71] retire_o[72] retire_o[73]
      retire_o[74] retire_o[75] retire_o[76] retire_o[77] retire_o[78] retire_o[79]
      retire_o[80] retire_o[81] retire_o[82] retire_o[83] retire_o[84] retire_o[85]
      retire_o[86] retire_o[87] retire_o[88] retire_o[89] retire_o[90] retire_o[91]
      retire_o[92] retire_o[93] retire_o[94] retire_o[95] retire_o[96] retire_o[97]
      retire_o[98] retire_o[99] retire_o[100] retire_o[101] retire_o[102] retire_o[103]
      retire_o[104] retire_o[105] retire_o[106] retire_o[107] retire_o[108] retire_o[109]
      retire_o[110] retire_o[111] retire_o[112] retire_o[113] retire_o[114] retire_o[115]
      retire_o[116] retire_o[117] retire_o[118] retire_o[119] retire_o[120] retire_o[121]
      retire_o[122] retire_o[123] retire_o[124] retire_o[125] retire_o[126] retire_o[127]
      retire_o[128] retire_o[129] retire_o[130] retire_o[131] retire_o[132] retire_o[133]
      retire_o[134] retire_o[135] retire_o[136] retire_o[137] retire_o[138] retire_o[140]
      retire_o[141] retire_o[142] retire_o[143] retire_o[144] retire_o[145] retire_o[146]
      retire_o[147] retire_o[148] retire_o[149] retire_o[150] retire_o[151] retire_o[152]
      retire_o[153] retire_o[154] retire_o[155] retire_o[156] retire_o[157] retire_o[158]
      retire_o[159] retire_o[160] retire_o[161] retire_o[162] retire_o[163] retire_o[164]
      retire_o[165] retire_o[166] retire_o[167] retire_o[168] retire_o[169] retire_o[170]
      retire_o[171] retire_o[172] retire_o[173] retire_o[174] retire_o[175] retire_o[176]
      retire_o[177] retire_o[178] retire_o[179] retire_o[180] retire_o[181] retire_o[182]
      retire_o[183] retire_o[184] retire_o[185] retire_o[186] retire_o[187] retire_o[188]
      retire_o[189] retire_o[190] retire_o[191] retire_o[192] retire_o[193] retire_o[194]
      retire_o[195] retire_o[196] retire_o[197] retire_o[198] retire_o[199] retire_o[200]
      retire_o[201] retire_o[202] retire_o[203] retire_o[204] retire_o[208]}}
  {output 1051 {rbs_req_o[37]}}
  {output 1052 {rbp_req_o[37]}}
  {output 1056 {rbs_req_o[39]}}
  {output 1057 {rbp_req_o[39]}}
  {output 1060 {dmem_req_o[6]}}
  {output 1067 {dmem_req_o[5] rbs_req_o[34]}}
  {output 1069 {rbp_req_o[34]}}
  {output 1070 {dmem_req_o[0] dmem_req_o[1] dmem_req_o[2] dmem_req_o[3]}}
  {output 1072 {rbs_req_o[9] rbs_req_o[11] rbs_req_o[12] rbs_req_o[13]}}
  {output 1073 {rbs_req_o[44] rbs_req_o[45] rbs_req_o[46] rbs_req_o[47] rbs_req_o[48]}}
  {output 1074 {rbp_req_o[9] rbp_req_o[11] rbp_req_o[12] rbp_req_o[13]}}
  {output 1078 {dmem_req_o[4]}}
  {output 1079 {rbp_req_o[31] rbp_req_o[32] rbp_req_o[33] rbp_req_o[38] rbp_req_o[40]
      rbp_req_o[41] rbp_req_o[42] rbp_req_o[43] rbp_req_o[44] rbp_req_o[45] rbp_req_o[46]
      rbp_req_o[47] rbp_req_o[48]}}
  {output 1080 {rbs_req_o[26] rbs_req_o[27] rbs_req_o[28] rbs_req_o[29] rbs_req_o[30]}}
  {output 1082 {rbp_req_o[26] rbp_req_o[27] rbp_req_o[28] rbp_req_o[29] rbp_req_o[30]}}
  {output 1084 {rbs_req_o[16] rbs_req_o[17] rbs_req_o[18] rbs_req_o[19] rbs_req_o[20]
      rbs_req_o[21] rbs_req_o[22] rbs_req_o[23]}}
  {output 1086 {rbp_req_o[16] rbp_req_o[17] rbp_req_o[18] rbp_req_o[19] rbp_req_o[20]
      rbp_req_o[21] rbp_req_o[22] rbp_req_o[23]}}
  {output 1087 {dmem_req_o[7] rbs_req_o[33]}}
  {output 1091 {imem_req_o[100] rbs_req_o[24] rbs_req_o[25] rbs_req_o[31] rbs_req_o[35]}}
  {output 1092 {imem_req_o[95] rbp_req_o[0] rbp_req_o[1] rbp_req_o[2] rbp_req_o[3] rbp_req_o[4]
      rbp_req_o[5] rbp_req_o[6] rbp_req_o[7] rbp_req_o[14] rbp_req_o[15] rbp_req_o[24]
      rbp_req_o[25] rbs_req_o[8] rbs_req_o[10] rbs_req_o[14] rbs_req_o[15]}}
  {output 1093 {imem_req_o[94] rbp_req_o[35] rbs_req_o[5] rbs_req_o[6] rbs_req_o[7]
      rbs_req_o[32] rbs_req_o[38] rbs_req_o[40] rbs_req_o[41] rbs_req_o[42] rbs_req_o[43]}}
  {output 1094 {imem_req_o[103] rbp_req_o[8] rbp_req_o[10]}}
  {output 1095 {imem_req_o[88]}}
  {output 1099 {rbs_req_o[2] rbs_req_o[3] rbs_req_o[4]}}
  {output 1100 {rbp_req_o[36]}}
  {output 1105 {rbs_req_o[49]}}
  {output 1107 {dmem_req_o[17] dmem_req_o[19] dmem_req_o[20] dmem_req_o[21] dmem_req_o[49]
      dmem_req_o[51] dmem_req_o[52] dmem_req_o[53] imem_req_o[102] rbs_req_o[0] rbs_req_o[1]
      rbs_req_o[50]}}
  {output 1108 {imem_req_o[91] imem_req_o[98]}}
  {output 1109 {imem_req_o[96]}}
  {output 1110 {rbp_req_o[49]}}
  {output 1111 {imem_req_o[83]}}
  {output 1114 {imem_req_o[89] imem_req_o[106] rbs_req_o[51]}}
  {output 1115 {dmem_req_o[34] dmem_req_o[35] dmem_req_o[36] dmem_req_o[37] dmem_req_o[38]
      dmem_req_o[66] dmem_req_o[67] dmem_req_o[68] dmem_req_o[69] dmem_req_o[70]}}
  {output 1118 {imem_req_o[90]}}
  {output 1119 {dmem_req_o[24] dmem_req_o[25] dmem_req_o[26] dmem_req_o[27] dmem_req_o[28]
      dmem_req_o[29] dmem_req_o[30] dmem_req_o[31] dmem_req_o[56] dmem_req_o[57] dmem_req_o[58]
      dmem_req_o[59] dmem_req_o[60] dmem_req_o[61] dmem_req_o[62] dmem_req_o[63] imem_req_o[82]}}
  {output 1120 {imem_req_o[93]}}
  {output 1121 {imem_req_o[85]}}
  {output 1122 {imem_req_o[107] rbp_req_o[51]}}
  {output 1123 {imem_req_o[84] imem_req_o[87] rbp_req_o[50]}}
  {output 1125 {imem_req_o[99]}}
  {output 1126 {dmem_req_o[32] dmem_req_o[33] dmem_req_o[39] dmem_req_o[64] dmem_req_o[65]
      dmem_req_o[71]}}
  {output 1127 {dmem_req_o[18] dmem_req_o[22] dmem_req_o[23] dmem_req_o[48] dmem_req_o[50]
      dmem_req_o[54] dmem_req_o[55]}}
  {output 1128 {dmem_req_o[16]}}
  {output 1136 {imem_req_o[97]}}
  {output 1143 {rbs_req_o[53]}}
  {output 1145 {rbs_req_o[54]}}
  {output 1147 {rbs_req_o[52]}}
  {output 1148 {imem_req_o[73]}}
  {output 1149 {imem_req_o[108] rbp_req_o[54]}}
  {output 1150 {rbp_req_o[52] rbs_req_o[36]}}
  {output 1151 {imem_req_o[101]}}
  {output 1152 {imem_req_o[105] rbs_req_valid_o}}
  {output 1155 {rbp_req_o[63]}}
  {output 1156 {rbp_req_o[58]}}
  {output 1157 {rbp_req_o[62]}}
  {output 1161 {bus_err_o}}
  {output 1166 {imem_req_o[81]}}
  {output 1169 {dmem_req_o[73]}}
  {output 1172 {imem_req_o[86] rbs_req_o[63]}}
  {output 1173 {rbp_req_valid_o}}
  {output 1174 {imem_req_o[104] rbs_req_o[62]}}
  {output 1190 {dbg_rsp_o[37]}}
  {output 1191 {rbp_req_o[61]}}
  {output 1192 {imem_req_o[92]}}
  {output 1193 {rbp_req_o[59]}}
  {output 1195 {dbg_rsp_o[15] rbp_req_o[67]}}
  {output 1197 {imem_req_o[109]}}
  {output 1198 {rbp_req_o[68]}}
  {output 1199 {dbg_rsp_o[4] dbg_rsp_o[34] rbp_req_o[65] rbp_req_o[66]}}
  {output 1200 {rbp_req_o[53] rbp_req_o[64]}}
  {output 1201 {dbg_rsp_o[3] dbg_rsp_o[5] dbg_rsp_o[6] dbg_rsp_o[7] dbg_rsp_o[8] dbg_rsp_o[9]
      dbg_rsp_o[10] dbg_rsp_o[11] dbg_rsp_o[12] dbg_rsp_o[13] dbg_rsp_o[14] dbg_rsp_o[16]
      dbg_rsp_o[17] dbg_rsp_o[18] dbg_rsp_o[19] dbg_rsp_o[20] dbg_rsp_o[21] dbg_rsp_o[22]
      dbg_rsp_o[23] dbg_rsp_o[24] dbg_rsp_o[25] dbg_rsp_o[26] dbg_rsp_o[27] dbg_rsp_o[28]
      dbg_rsp_o[29] dbg_rsp_o[30] dbg_rsp_o[31] dbg_rsp_o[32] dbg_rsp_o[33]}}
  {output 1204 {voter_count_o[10]}}
  {output 1205 {voter_count_o[11]}}
  {output 1206 {voter_count_o[5]}}
  {output 1207 {voter_count_o[7] voter_count_o[19]}}
  {output 1208 {voter_count_o[14]}}
  {output 1209 {rbs_req_o[61] voter_count_o[15] voter_count_o[23]}}
  {output 1210 {voter_count_o[2] voter_count_o[24]}}
  {output 1211 {rbs_req_o[59] voter_count_o[16] voter_count_o[20] voter_count_o[27]
      voter_count_o[29]}}
  {output 1212 {dmem_req_o[8] dmem_req_o[10] dmem_req_o[11] dmem_req_o[13] dmem_req_o[15]
      dmem_req_o[40] dmem_req_o[42] dmem_req_o[43] dmem_req_o[44] dmem_req_o[45] dmem_req_o[46]
      dmem_req_o[47] voter_count_o[8] voter_count_o[17] voter_count_o[18] voter_count_o[25]}}
  {output 1213 {dmem_req_o[12] dmem_req_o[14] voter_count_o[4] voter_count_o[6]
      voter_count_o[12] voter_count_o[21] voter_count_o[22] voter_count_o[28] voter_count_o[30]}}
  {output 1214 {voter_count_o[26] voter_count_o[31]}}
  {output 1215 {dmem_req_o[41] voter_count_o[9] voter_count_o[13]}}
  {output 1216 {dmem_req_o[9] voter_count_o[1]}}
  {output 1217 {rbs_req_o[58]}}
  {output 1220 {rbp_req_o[60] rbs_req_o[67]}}
  {output 1221 {dmem_req_o[74]}}
  {output 1222 {rbp_req_o[57]}}
  {output 1223 {dmem_req_o[75] rbp_req_o[55] rbp_req_o[56] rbs_req_o[65] voter_count_o[3]}}
  {output 1224 {rbs_req_o[66]}}
  {output 1225 {rbs_req_o[64]}}
  {output 1226 {voter_count_o[0]}}
  {output 1230 {rbs_req_o[68]}}
  {output 1235 {dmem_req_o[95]}}
  {output 1237 {rbs_req_o[60]}}
  {output 1239 {rbs_req_o[57]}}
  {output 1241 {rbs_req_o[55] rbs_req_o[56]}}
  {output 1242 {dmem_req_o[79] dmem_req_o[82] dmem_req_o[94] dmem_req_o[106] err_o[58]}}
  {output 1243 {dmem_req_o[98] dmem_req_o[108]}}
  {output 1244 {dmem_req_o[89] dmem_req_o[90] dmem_req_o[97] dmem_req_o[100]}}
  {output 1245 {dmem_req_o[104] dmem_req_o[109]}}
  {output 1246 {dmem_req_o[92] dmem_req_o[105] dmem_req_o[107]}}
  {output 1247 {dmem_req_o[91] dmem_req_o[101] dmem_req_o[102]}}
  {output 1248 {dmem_req_o[80] dmem_req_o[96]}}
  {output 1249 {dmem_req_o[83] dmem_req_o[84] dmem_req_o[87] dmem_req_o[88]}}
  {output 1250 {dmem_req_o[81] dmem_req_o[85] dmem_req_o[86] dmem_req_o[93] dmem_req_o[103]}}
  {output 1252 {dmem_req_o[99]}}
  {output 1254 {dmem_req_o[78]}}
  {output 1270 {dtcm_req_o[64]}}
  {output 1271 {dtcm_req_o[66] dtcm_req_o[67]}}
  {output 1273 {dtcm_req_o[32]}}
  {output 1274 {dtcm_req_o[34] dtcm_req_o[35]}}
  {output 1289 {dbg_rsp_o[35] dmem_req_o[77]}}
  {output 1292 {dbg_rsp_o[36]}}
  {output 1301 {dbg_rsp_o[2]}}
  {output 1310 {dbg_rsp_o[0] dbg_rsp_o[1]}}
  {output 1313 {dtcm_req_o[62]}}
  {output 1316 {dtcm_req_o[30]}}
  {output 1318 {dtcm_req_o[44] dtcm_req_o[52]}}
  {output 1319 {dtcm_req_o[50]}}
  {output 1321 {dtcm_req_o[12] dtcm_req_o[20] dtcm_req_o[51]}}
  {output 1322 {dtcm_req_o[18] dtcm_req_o[56]}}
  {output 1323 {dtcm_req_o[53]}}
  {output 1324 {dtcm_req_o[19] dtcm_req_o[63] dtcm_req_o[65]}}
  {output 1325 {dtcm_req_o[24] dtcm_req_o[60]}}
  {output 1326 {dtcm_req_o[21]}}
  {output 1327 {dtcm_req_o[31] dtcm_req_o[33] dtcm_req_o[46]}}
  {output 1328 {dtcm_req_o[28]}}
  {output 1329 {dtcm_req_o[59]}}
  {output 1330 {dtcm_req_o[14] dtcm_req_o[47]}}
  {output 1332 {dtcm_req_o[27]}}
  {output 1333 {dtcm_req_o[15] dtcm_req_o[55]}}
  {output 1334 {dtcm_req_o[45]}}
  {output 1336 {dtcm_req_o[23] dtcm_req_o[49]}}
  {output 1337 {dtcm_req_o[13]}}
  {output 1338 {dtcm_req_o[48]}}
  {output 1339 {dtcm_req_o[17]}}
  {output 1341 {dtcm_req_o[16] dtcm_req_o[57]}}
  {output 1344 {dtcm_req_o[25]}}
  {output 1346 {dtcm_req_o[37]}}
  {output 1348 {dtcm_req_o[61]}}
  {output 1351 {dtcm_req_o[5] dtcm_req_o[29]}}
  {output 1352 {dtcm_req_o[58]}}
  {output 1353 {dtcm_req_o[38]}}
  {output 1355 {dtcm_req_o[26]}}
  {output 1358 {dtcm_req_o[6]}}
  {output 1370 {dtcm_req_o[54]}}
  {output 1373 {dtcm_req_o[22] dtcm_req_o[36]}}
  {output 1374 {dtcm_req_o[39]}}
  {output 1377 {dtcm_req_o[4]}}
  {output 1378 {dtcm_req_o[7]}}
  {output 1380 {dtcm_req_o[40]}}
  {output 1385 {dtcm_req_o[8]}}
  {output 1401 {dtcm_req_o[41]}}
  {output 1403 {dtcm_req_o[43]}}
  {output 1406 {dtcm_req_o[9]}}
  {output 1408 {dtcm_req_o[11]}}
  {output 1413 {dtcm_req_o[42]}}
  {output 1417 {dtcm_req_o[10]}}
  {output 1432 {itcm_req_o[93] itcm_req_o[94]}}
  {output 1453 {itcm_req_o[88]}}
  {output 1454 {itcm_req_o[87]}}
  {output 1457 {imem_req_valid_o}}
  {output 1460 {itcm_req_o[89]}}
  {output 1464 {itcm_req_o[90]}}
  {output 1469 {itcm_req_o[92]}}
  {output 1508 {itcm_req_o[86]}}
  {output 1515 {dtcm_req_o[93]}}
  {output 1517 {dtcm_req_o[90] dtcm_req_o[92]}}
  {output 1525 {dtcm_req_o[89] dtcm_req_o[91]}}
  {output 1526 {itcm_req_o[91]}}
  {output 1545 {dtcm_req_o[86]}}
  {output 1546 {dtcm_req_o[87]}}
  {output 1555 {dtcm_req_o[88]}}
  {output 1583 {dtcm_req_o[74]}}
  {output 1585 {dtcm_req_o[68]}}
  {output 1588 {dtcm_req_o[70]}}
  {output 1592 {dtcm_req_o[69] dtcm_req_o[71] dtcm_req_o[72]}}
  {output 1605 {dtcm_req_o[73]}}
  {output 1614 {dtcm_req_o[75]}}
  {output 1624 {dmem_req_valid_o}}
  {output 1627 {dtcm_req_o[85]}}
  {output 1632 {dtcm_req_o[80]}}
  {output 1646 {itcm_req_valid_o}}
  {output 1697 {itcm_req_o[100]}}
  {output 1717 {itcm_req_o[105]}}
  {output 1723 {itcm_req_o[108]}}
  {output 1726 {itcm_req_o[99]}}
  {output 1732 {itcm_req_o[101]}}
  {output 1740 {itcm_req_o[111]}}
  {output 1744 {itcm_req_o[96]}}
  {output 1745 {itcm_req_o[103]}}
  {output 1751 {itcm_req_o[107]}}
  {output 1760 {dtcm_req_o[94] itcm_req_o[98] itcm_req_o[104]}}
  {output 1761 {itcm_req_o[95]}}
  {output 1764 {itcm_req_o[112]}}
  {output 1789 {itcm_req_o[102]}}
  {output 1803 {dtcm_req_valid_o itcm_req_o[113]}}
  {output 1805 {dtcm_req_o[103]}}
  {output 1809 {itcm_req_o[106] itcm_req_o[110]}}
  {output 1816 {dtcm_req_o[105]}}
  {output 1817 {dtcm_req_o[106] dtcm_req_o[112]}}
  {output 1819 {dtcm_req_o[100]}}
  {output 1820 {dtcm_req_o[109]}}
  {output 1821 {dtcm_req_o[97] dtcm_req_o[107] dtcm_req_o[110]}}
  {output 1822 {dtcm_req_o[95] dtcm_req_o[98] dtcm_req_o[108]}}
  {output 1835 {dtcm_req_o[101] dtcm_req_o[113]}}
  {output 1836 {dtcm_req_o[96] dtcm_req_o[99] dtcm_req_o[102] dtcm_req_o[104] itcm_req_o[109]}}
  {output 1837 {dtcm_req_o[111]}}
  {output 1871 {dtcm_req_o[114]}}
  {output 1872 {itcm_req_o[97]}}
  {output 1876 {itcm_req_o[114]}}
}
dict set idscp_budgets idscp_cmp_fetch {
  {input 0 {mem_rsp_i[69] mem_rsp_i[70] mem_rsp_i[71] mem_rsp_i[72] mem_rsp_i[73] mem_rsp_i[74]
      mem_rsp_i[75] mem_rsp_i[76] mem_rsp_i[77] redirect_w_i[0] redirect_x_i[0] seg_attr_i[3]
      seg_attr_i[4] seg_attr_i[5] seg_attr_i[6] seg_attr_i[7] seg_attr_i[8] seg_attr_i[9]
      seg_attr_i[10] seg_attr_i[11] seg_attr_i[12] seg_attr_i[13] seg_attr_i[14] seg_attr_i[18]
      seg_attr_i[19] seg_attr_i[20] seg_attr_i[21] seg_attr_i[22] seg_attr_i[23] seg_attr_i[24]
      seg_attr_i[25] seg_attr_i[26] seg_attr_i[27] seg_attr_i[28] seg_attr_i[29] seg_attr_i[33]
      seg_attr_i[34] seg_attr_i[35] seg_attr_i[36] seg_attr_i[37] seg_attr_i[38] seg_attr_i[39]
      seg_attr_i[40] seg_attr_i[41] seg_attr_i[42] seg_attr_i[43] seg_attr_i[44] seg_attr_i[48]
      seg_attr_i[49] seg_attr_i[50] seg_attr_i[51] seg_attr_i[52] seg_attr_i[53] seg_attr_i[54]
      seg_attr_i[55] seg_attr_i[56] seg_attr_i[57] seg_attr_i[58] seg_attr_i[59] seg_attr_i[63]
      seg_attr_i[64] seg_attr_i[65] seg_attr_i[66] seg_attr_i[67] seg_attr_i[68] seg_attr_i[69]
      seg_attr_i[70] seg_attr_i[71] seg_attr_i[72] seg_attr_i[73] seg_attr_i[74] seg_attr_i[78]
      seg_attr_i[79] seg_attr_i[80] seg_attr_i[81] seg_attr_i[82] seg_attr_i[83] seg_attr_i[84]
      seg_attr_i[85] seg_attr_i[86] seg_attr_i[87] seg_attr_i[88] seg_attr_i[89] seg_attr_i[93]
      seg_attr_i[94] seg_attr_i[95] seg_attr_i[96] seg_attr_i[97] seg_attr_i[98] seg_attr_i[99]
      seg_attr_i[100] seg_attr_i[101] seg_attr_i[102] seg_attr_i[103] seg_attr_i[104]
      seg_attr_i[108] seg_attr_i[109] seg_attr_i[110] seg_attr_i[111] seg_attr_i[112]
      seg_attr_i[113] seg_attr_i[114] seg_attr_i[115] seg_attr_i[116] seg_attr_i[117]
      seg_attr_i[118] seg_attr_i[119] seg_attr_i[123] seg_attr_i[124] seg_attr_i[125]
      seg_attr_i[126] seg_attr_i[127] seg_attr_i[128] seg_attr_i[129] seg_attr_i[130]
      seg_attr_i[131] seg_attr_i[132] seg_attr_i[133] seg_attr_i[134] seg_attr_i[138]
      seg_attr_i[139] seg_attr_i[140] seg_attr_i[141] seg_attr_i[142] seg_attr_i[143]
      seg_attr_i[144] seg_attr_i[145] seg_attr_i[146] seg_attr_i[147] seg_attr_i[148]
      seg_attr_i[149] seg_attr_i[153] seg_attr_i[154] seg_attr_i[155] seg_attr_i[156]
      seg_attr_i[157] seg_attr_i[158] seg_attr_i[159] seg_attr_i[160] seg_attr_i[161]
      seg_attr_i[162] seg_attr_i[163] seg_attr_i[164] seg_attr_i[168] seg_attr_i[169]
      seg_attr_i[170] seg_attr_i[171] seg_attr_i[172] seg_attr_i[173] seg_attr_i[174]
      seg_attr_i[175] seg_attr_i[176] seg_attr_i[177] seg_attr_i[178] seg_attr_i[179]
      seg_attr_i[183] seg_attr_i[184] seg_attr_i[185] seg_attr_i[186] seg_attr_i[187]
      seg_attr_i[188] seg_attr_i[189] seg_attr_i[190] seg_attr_i[191] seg_attr_i[192]
      seg_attr_i[193] seg_attr_i[194] seg_attr_i[198] seg_attr_i[199] seg_attr_i[200]
      seg_attr_i[201] seg_attr_i[202] seg_attr_i[203] seg_attr_i[204] seg_attr_i[205]
      seg_attr_i[206] seg_attr_i[207] seg_attr_i[208] seg_attr_i[209] seg_attr_i[213]
      seg_attr_i[214] seg_attr_i[215] seg_attr_i[216] seg_attr_i[217] seg_attr_i[218]
      seg_attr_i[219] seg_attr_i[220] seg_attr_i[221] seg_attr_i[222] seg_attr_i[223]
      seg_attr_i[224] seg_attr_i[228] seg_attr_i[229] seg_attr_i[230] seg_attr_i[231]
      seg_attr_i[232] seg_attr_i[233] seg_attr_i[234] seg_attr_i[235] seg_attr_i[236]
      seg_attr_i[237] seg_attr_i[238] seg_attr_i[239] tcm_rsp_i[0] tcm_rsp_i[1] tcm_rsp_i[2]
      tcm_rsp_i[3] tcm_rsp_i[4] tcm_rsp_valid_i update_i[2] update_i[11] update_i[50]}}
  {input 324 {seg_attr_i[45] seg_attr_i[47]}}
  {input 325 {seg_attr_i[77]}}
  {input 326 {seg_attr_i[0] seg_attr_i[2] seg_attr_i[90] seg_attr_i[92] seg_attr_i[210]
      seg_attr_i[212]}}
  {input 327 {seg_attr_i[227]}}
  {input 328 {seg_attr_i[137] seg_attr_i[182]}}
  {input 329 {seg_attr_i[32] seg_attr_i[75]}}
  {input 331 {seg_attr_i[107]}}
  {input 332 {seg_attr_i[62] seg_attr_i[197]}}
  {input 333 {seg_attr_i[165] seg_attr_i[167]}}
  {input 334 {seg_attr_i[17]}}
  {input 335 {seg_attr_i[152]}}
  {input 336 {seg_attr_i[120] seg_attr_i[122]}}
  {input 337 {seg_attr_i[195]}}
  {input 341 {seg_attr_i[180]}}
  {input 342 {seg_attr_i[135] seg_attr_i[225]}}
  {input 343 {seg_attr_i[30]}}
  {input 345 {seg_attr_i[60] seg_attr_i[105]}}
  {input 349 {seg_attr_i[15]}}
  {input 351 {seg_attr_i[150]}}
  {input 585 {epoch_i[3]}}
  {input 589 {epoch_i[0]}}
  {input 590 {epoch_i[1]}}
  {input 591 {epoch_i[2]}}
  {input 594 {fetch_en_i[1]}}
  {input 601 {fetch_en_i[0]}}
  {input 737 {fence_i_invalidate_i}}
  {input 789 {ic_invalidate_i}}
  {input 826 {inj_tag_i[15]}}
  {input 851 {inj_data_i[15]}}
  {input 891 {seg_attr_i[46]}}
  {input 892 {seg_attr_i[1] seg_attr_i[76] seg_attr_i[91] seg_attr_i[166] seg_attr_i[196]}}
  {input 893 {seg_attr_i[121] seg_attr_i[211]}}
  {input 895 {seg_attr_i[31] seg_attr_i[106]}}
  {input 896 {seg_attr_i[16] seg_attr_i[61] seg_attr_i[136] seg_attr_i[151] seg_attr_i[226]}}
  {input 897 {ic_check_i seg_attr_i[181]}}
  {input 911 {redirect_x_i[33]}}
  {input 914 {redirect_x_i[35]}}
  {input 917 {redirect_x_i[34]}}
  {input 919 {redirect_w_i[34]}}
  {input 920 {redirect_x_i[32]}}
  {input 922 {redirect_w_i[32]}}
  {input 924 {redirect_w_i[33]}}
  {input 927 {redirect_w_i[35]}}
  {input 1062 {tcm_rsp_i[5]}}
  {input 1063 {tcm_rsp_i[6]}}
  {input 1064 {update_i[85]}}
  {input 1076 {update_i[12]}}
  {input 1078 {update_i[82]}}
  {input 1080 {update_i[84]}}
  {input 1087 {tcm_rsp_i[55] tcm_rsp_i[56]}}
  {input 1092 {update_i[83]}}
  {input 1116 {tcm_rsp_i[23] tcm_rsp_i[25] tcm_rsp_i[39] tcm_rsp_i[41]}}
  {input 1117 {tcm_rsp_i[26] tcm_rsp_i[42]}}
  {input 1118 {tcm_rsp_i[30] tcm_rsp_i[46]}}
  {input 1121 {tcm_rsp_i[32] tcm_rsp_i[33] tcm_rsp_i[48] tcm_rsp_i[49]}}
  {input 1122 {tcm_rsp_i[34] tcm_rsp_i[50]}}
  {input 1135 {tcm_rsp_i[67]}}
  {input 1140 {tcm_rsp_i[59] tcm_rsp_i[60]}}
  {input 1141 {tcm_rsp_i[38] tcm_rsp_i[54]}}
  {input 1142 {tcm_rsp_i[61]}}
  {input 1145 {tcm_rsp_i[31] tcm_rsp_i[47] tcm_rsp_i[62]}}
  {input 1146 {tcm_rsp_i[63]}}
  {input 1147 {inj_tag_i[3] tcm_rsp_i[7] tcm_rsp_i[9] tcm_rsp_i[64]}}
  {input 1148 {tcm_rsp_i[10] tcm_rsp_i[14]}}
  {input 1149 {inj_data_i[8] inj_tag_i[2] tcm_rsp_i[65]}}
  {input 1151 {tcm_rsp_i[16] tcm_rsp_i[17]}}
  {input 1152 {inj_tag_i[5]}}
  {input 1153 {tcm_rsp_i[18]}}
  {input 1155 {inj_data_i[7] inj_tag_i[11] inj_tag_i[12]}}
  {input 1156 {inj_tag_i[13]}}
  {input 1157 {inj_tag_i[6] tcm_rsp_i[27] tcm_rsp_i[28] tcm_rsp_i[29] tcm_rsp_i[43]
      tcm_rsp_i[44] tcm_rsp_i[45]}}
  {input 1159 {inj_data_i[10] inj_tag_i[4] inj_tag_i[8]}}
  {input 1160 {tcm_rsp_i[58]}}
  {input 1161 {tcm_rsp_i[57]}}
  {input 1162 {inj_tag_i[0] inj_tag_i[10]}}
  {input 1166 {tcm_rsp_i[68] tcm_rsp_i[69]}}
  {input 1168 {inj_tag_i[1] inj_tag_i[7] tcm_rsp_i[19] update_i[46]}}
  {input 1170 {update_i[0]}}
  {input 1171 {tcm_rsp_i[22] tcm_rsp_i[66]}}
  {input 1172 {inj_data_i[2] inj_tag_i[9] tcm_rsp_i[11]}}
  {input 1173 {tcm_rsp_i[12]}}
  {input 1174 {tcm_rsp_i[13]}}
  {input 1175 {tcm_rsp_i[15]}}
  {input 1176 {tcm_rsp_i[70]}}
  {input 1177 {inj_data_i[13]}}
  {input 1178 {inj_data_i[3] inj_data_i[6] inj_tag_i[14] update_i[47]}}
  {input 1181 {tcm_rsp_i[35] tcm_rsp_i[51]}}
  {input 1183 {inj_data_i[12]}}
  {input 1186 {inj_data_i[9]}}
  {input 1187 {inj_data_i[14] update_i[48]}}
  {input 1188 {inj_data_i[4] tcm_rsp_i[24] tcm_rsp_i[40]}}
  {input 1189 {inj_data_i[0] inj_data_i[5] inj_data_i[11]}}
  {input 1191 {redirect_x_i[30]}}
  {input 1194 {tcm_rsp_i[36] tcm_rsp_i[52]}}
  {input 1195 {tcm_rsp_i[37] tcm_rsp_i[53]}}
  {input 1196 {redirect_x_i[4]}}
  {input 1197 {redirect_x_i[8]}}
  {input 1198 {inj_data_i[1]}}
  {input 1199 {tcm_rsp_i[21]}}
  {input 1200 {redirect_x_i[18] tcm_rsp_i[20]}}
  {input 1202 {redirect_x_i[25]}}
  {input 1205 {tcm_rsp_i[8]}}
  {input 1207 {redirect_w_i[3] redirect_x_i[9]}}
  {input 1210 {redirect_x_i[29] update_i[1]}}
  {input 1211 {redirect_x_i[10]}}
  {input 1214 {redirect_x_i[6] redirect_x_i[20]}}
  {input 1215 {redirect_w_i[30] redirect_x_i[26]}}
  {input 1216 {redirect_x_i[15]}}
  {input 1217 {redirect_x_i[31]}}
  {input 1218 {redirect_x_i[3] redirect_x_i[19] redirect_x_i[22] redirect_x_i[27]
      redirect_x_i[28]}}
  {input 1219 {redirect_w_i[26]}}
  {input 1223 {redirect_w_i[18]}}
  {input 1224 {redirect_w_i[27] redirect_w_i[28]}}
  {input 1226 {redirect_w_i[29]}}
  {input 1227 {redirect_w_i[19] redirect_x_i[21]}}
  {input 1230 {redirect_x_i[11]}}
  {input 1232 {redirect_w_i[12] redirect_w_i[13] redirect_w_i[15] redirect_x_i[17]
      redirect_x_i[23]}}
  {input 1233 {redirect_w_i[17] redirect_x_i[5] update_i[45]}}
  {input 1235 {redirect_x_i[14] redirect_x_i[16]}}
  {input 1236 {redirect_w_i[4] redirect_w_i[8] redirect_w_i[10] redirect_w_i[22]
      redirect_w_i[25]}}
  {input 1239 {redirect_w_i[20] redirect_w_i[31]}}
  {input 1241 {redirect_x_i[1] redirect_x_i[2] redirect_x_i[24]}}
  {input 1242 {redirect_w_i[1] redirect_w_i[2] redirect_w_i[16] redirect_w_i[24]}}
  {input 1243 {redirect_w_i[14]}}
  {input 1244 {redirect_w_i[5] redirect_w_i[7] redirect_w_i[23] redirect_x_i[7]
      redirect_x_i[12] redirect_x_i[13]}}
  {input 1247 {redirect_w_i[9] redirect_w_i[21] update_i[10]}}
  {input 1248 {redirect_w_i[6] update_i[3] update_i[4] update_i[5] update_i[6] update_i[7]
      update_i[8] update_i[9]}}
  {input 1253 {redirect_w_i[11]}}
  {input 1254 {update_i[58] update_i[59] update_i[60] update_i[61] update_i[64] update_i[66]
      update_i[67] update_i[70] update_i[74] update_i[79] update_i[80]}}
  {input 1264 {update_i[54] update_i[76]}}
  {input 1265 {update_i[13] update_i[14] update_i[15] update_i[16] update_i[17] update_i[18]
      update_i[19] update_i[20] update_i[21] update_i[22] update_i[23] update_i[24]
      update_i[25] update_i[26] update_i[27] update_i[28] update_i[29] update_i[30]
      update_i[31] update_i[32] update_i[33] update_i[34] update_i[35] update_i[36]
      update_i[37] update_i[38] update_i[39] update_i[40] update_i[41] update_i[42]
      update_i[43] update_i[44] update_i[49] update_i[51] update_i[52] update_i[55]
      update_i[57] update_i[62] update_i[63] update_i[65] update_i[68] update_i[72]
      update_i[73] update_i[81]}}
  {input 1266 {update_i[53] update_i[56] update_i[69] update_i[71] update_i[75] update_i[77]
      update_i[78]}}
  {input 1310 {ic_enable_i}}
  {input 1313 {mem_rsp_valid_i}}
  {input 1315 {mem_rsp_i[67]}}
  {input 1337 {mem_rsp_i[1]}}
  {input 1338 {mem_rsp_i[0]}}
  {input 1350 {mem_rsp_i[2] mem_rsp_i[68]}}
  {input 1351 {mem_rsp_i[7] mem_rsp_i[8] mem_rsp_i[9] mem_rsp_i[10] mem_rsp_i[11] mem_rsp_i[12]
      mem_rsp_i[13] mem_rsp_i[14] mem_rsp_i[15] mem_rsp_i[16] mem_rsp_i[17] mem_rsp_i[18]
      mem_rsp_i[19] mem_rsp_i[20] mem_rsp_i[21] mem_rsp_i[22] mem_rsp_i[23] mem_rsp_i[24]
      mem_rsp_i[25] mem_rsp_i[26] mem_rsp_i[27] mem_rsp_i[28] mem_rsp_i[29] mem_rsp_i[30]
      mem_rsp_i[31] mem_rsp_i[32] mem_rsp_i[33] mem_rsp_i[34] mem_rsp_i[35] mem_rsp_i[36]}}
  {input 1352 {mem_rsp_i[3] mem_rsp_i[4] mem_rsp_i[5] mem_rsp_i[6]}}
  {input 1376 {mem_rsp_i[37] mem_rsp_i[38] mem_rsp_i[39] mem_rsp_i[40] mem_rsp_i[41]
      mem_rsp_i[42] mem_rsp_i[43] mem_rsp_i[44] mem_rsp_i[45] mem_rsp_i[46] mem_rsp_i[47]
      mem_rsp_i[48] mem_rsp_i[49] mem_rsp_i[50] mem_rsp_i[51] mem_rsp_i[52] mem_rsp_i[53]
      mem_rsp_i[54] mem_rsp_i[55] mem_rsp_i[56] mem_rsp_i[57] mem_rsp_i[58] mem_rsp_i[59]
      mem_rsp_i[60] mem_rsp_i[61] mem_rsp_i[62] mem_rsp_i[63] mem_rsp_i[64] mem_rsp_i[65]
      mem_rsp_i[66]}}
  {input 1856 {insn_pop_i[1]}}
  {input 1897 {insn_pop_i[0]}}
  {input 2021 {mem_req_ready_i}}
  {input 2060 {tcm_req_ready_i}}
  {output 0 {err_o[3] err_o[5] err_o[6] err_o[7] err_o[8] err_o[9] err_o[10] err_o[11]
      err_o[12] err_o[13] err_o[14] err_o[15] err_o[16] err_o[17] err_o[18] err_o[51] err_o[52]
      err_o[53] err_o[55] err_o[56] err_o[57] insn_o[79] insn_o[190] mem_req_o[0] mem_req_o[1]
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
      mem_req_o[74] mem_req_o[75] mem_req_o[77] mem_req_o[78] mem_req_o[79] mem_req_o[80]
      mem_req_o[111] mem_req_o[117] mem_req_o[118] mem_req_o[119] tcm_req_o[3] tcm_req_o[4]
      tcm_req_o[5] tcm_req_o[6] tcm_req_o[7] tcm_req_o[8] tcm_req_o[9] tcm_req_o[10]
      tcm_req_o[11] tcm_req_o[12] tcm_req_o[13] tcm_req_o[14] tcm_req_o[15] tcm_req_o[16]
      tcm_req_o[17] tcm_req_o[18] tcm_req_o[19] tcm_req_o[20] tcm_req_o[21] tcm_req_o[22]
      tcm_req_o[23] tcm_req_o[24] tcm_req_o[25] tcm_req_o[26] tcm_req_o[27] tcm_req_o[28]
      tcm_req_o[29] tcm_req_o[30] tcm_req_o[31] tcm_req_o[32] tcm_req_o[33] tcm_req_o[34]
      tcm_req_o[35] tcm_req_o[36] tcm_req_o[37] tcm_req_o[38] tcm_req_o[39] tcm_req_o[40]
      tcm_req_o[41] tcm_req_o[42] tcm_req_o[43] tcm_req_o[44] tcm_req_o[45] tcm_req_o[46]
      tcm_req_o[47] tcm_req_o[48] tcm_req_o[49] tcm_req_o[50] tcm_req_o[51] tcm_req_o[52]
      tcm_req_o[53] tcm_req_o[54] tcm_req_o[55] tcm_req_o[56] tcm_req_o[57] tcm_req_o[58]
      tcm_req_o[59] tcm_req_o[60] tcm_req_o[61] tcm_req_o[62] tcm_req_o[63] tcm_req_o[64]
      tcm_req_o[65] tcm_req_o[66] tcm_req_o[67] tcm_req_o[68] tcm_req_o[69] tcm_req_o[70]
      tcm_req_o[71] tcm_req_o[72] tcm_req_o[73] tcm_req_o[74] tcm_req_o[75] tcm_req_o[76]
      tcm_req_o[77] tcm_req_o[78] tcm_req_o[79] tcm_req_o[80] tcm_req_o[81] tcm_req_o[82]
      tcm_req_o[83] tcm_req_o[84] tcm_req_o[85] tcm_req_o[118] tcm_req_o[119]}}
  {output 504 {tcm_req_o[0]}}
  {output 713 {inj_tag_done_o}}
  {output 764 {inj_data_done_o}}
  {output 832 {ic_check_busy_o}}
  {output 886 {tcm_req_o[116]}}
  {output 895 {tcm_req_o[115]}}
  {output 909 {tcm_req_o[87]}}
  {output 916 {tcm_req_o[86]}}
  {output 926 {tcm_req_o[90]}}
  {output 933 {tcm_req_o[89]}}
  {output 934 {tcm_req_o[88]}}
  {output 935 {tcm_req_o[91] tcm_req_o[92]}}
  {output 937 {tcm_req_o[94]}}
  {output 958 {tcm_req_o[93]}}
  {output 1026 {ic_invalidate_busy_o}}
  {output 1069 {insn_o[126] insn_o[127] insn_o[128] insn_o[129] insn_o[130] insn_o[131]
      insn_o[132] insn_o[133] insn_o[134] insn_o[135] insn_o[136] insn_o[137] insn_o[138]
      insn_o[139] insn_o[140] insn_o[141] insn_o[142] insn_o[143] insn_o[144] insn_o[145]
      insn_o[146] insn_o[147] insn_o[148] insn_o[149] insn_o[150] insn_o[151] insn_o[152]
      insn_o[153] insn_o[154] insn_o[155]}}
  {output 1074 {insn_o[9] insn_o[116] insn_o[118] insn_o[120] insn_o[122]}}
  {output 1075 {insn_o[117] insn_o[119] insn_o[121]}}
  {output 1080 {insn_o[115]}}
  {output 1081 {insn_o[10] insn_o[15] insn_o[16] insn_o[17] insn_o[18] insn_o[19] insn_o[20]
      insn_o[21] insn_o[22] insn_o[23] insn_o[24] insn_o[25] insn_o[26] insn_o[27] insn_o[28]
      insn_o[29] insn_o[30] insn_o[31] insn_o[32] insn_o[33] insn_o[34] insn_o[35] insn_o[36]
      insn_o[37] insn_o[38] insn_o[39] insn_o[40] insn_o[41] insn_o[42] insn_o[43] insn_o[44]}}
  {output 1085 {insn_o[11]}}
  {output 1087 {insn_o[6] insn_o[7] insn_o[8] insn_o[12]}}
  {output 1089 {insn_o[123]}}
  {output 1090 {insn_o[124] insn_o[125]}}
  {output 1092 {insn_o[112] insn_o[113] insn_o[114] insn_o[156]}}
  {output 1094 {insn_o[45]}}
  {output 1095 {insn_o[1] insn_o[2] insn_o[3]}}
  {output 1096 {insn_o[4] insn_o[5]}}
  {output 1102 {insn_o[13] insn_o[14]}}
  {output 1135 {tcm_req_o[2]}}
  {output 1141 {mem_req_o[101] mem_req_o[102] mem_req_o[103] mem_req_o[104] mem_req_o[105]}}
  {output 1142 {mem_req_o[81] mem_req_o[82] mem_req_o[83] mem_req_o[84] mem_req_o[85]
      mem_req_o[86] mem_req_o[87] mem_req_o[88] mem_req_o[89] mem_req_o[90] mem_req_o[91]
      mem_req_o[92] mem_req_o[93] mem_req_o[94] mem_req_o[95] mem_req_o[96] mem_req_o[97]
      mem_req_o[98] mem_req_o[99] mem_req_o[100]}}
  {output 1149 {tcm_req_o[1]}}
  {output 1150 {insn_o[0]}}
  {output 1162 {insn_o[111]}}
  {output 1165 {insn_o[194] insn_o[195] insn_o[196] insn_o[197] insn_o[199] insn_o[201]
      insn_o[211] insn_o[213] insn_o[214] insn_o[221]}}
  {output 1174 {insn_o[198] insn_o[200] insn_o[202] insn_o[203] insn_o[204] insn_o[205]
      insn_o[206] insn_o[207] insn_o[208] insn_o[209] insn_o[210] insn_o[212] insn_o[215]
      insn_o[216] insn_o[217]}}
  {output 1175 {insn_o[193]}}
  {output 1176 {insn_o[220] mem_req_o[76]}}
  {output 1177 {insn_o[218] insn_o[219]}}
  {output 1186 {insn_o[99] insn_o[100] insn_o[101] insn_o[102] insn_o[103] insn_o[104]
      insn_o[105] insn_o[106] insn_o[107] insn_o[108]}}
  {output 1187 {insn_o[80] insn_o[81]}}
  {output 1188 {insn_o[109]}}
  {output 1195 {insn_o[83] insn_o[84] insn_o[85] insn_o[86] insn_o[87] insn_o[88] insn_o[89]
      insn_o[90] insn_o[91] insn_o[92] insn_o[93] insn_o[94] insn_o[95] insn_o[96] insn_o[97]
      insn_o[98]}}
  {output 1210 {insn_o[191] insn_o[192]}}
  {output 1211 {insn_o[82] insn_o[110]}}
  {output 1220 {tcm_req_valid_o}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[4] err_o[19] err_o[20] err_o[21] err_o[22]
      err_o[23] err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31]
      err_o[32] err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40]
      err_o[41] err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49]
      err_o[50] err_o[54] tcm_req_o[102]}}
  {output 1245 {tcm_req_o[108]}}
  {output 1246 {tcm_req_o[99]}}
  {output 1250 {tcm_req_o[107]}}
  {output 1253 {tcm_req_o[103]}}
  {output 1255 {tcm_req_o[111]}}
  {output 1258 {tcm_req_o[112]}}
  {output 1262 {tcm_req_o[110]}}
  {output 1267 {tcm_req_o[98]}}
  {output 1278 {tcm_req_o[97] tcm_req_o[109]}}
  {output 1279 {tcm_req_o[106]}}
  {output 1285 {tcm_req_o[105]}}
  {output 1287 {tcm_req_o[104]}}
  {output 1291 {tcm_req_o[100]}}
  {output 1296 {tcm_req_o[95] tcm_req_o[113]}}
  {output 1297 {tcm_req_o[114]}}
  {output 1303 {tcm_req_o[96]}}
  {output 1308 {tcm_req_o[101]}}
  {output 1314 {err_o[58]}}
  {output 1584 {idle_o[1]}}
  {output 1593 {idle_o[0]}}
  {output 1627 {mem_req_o[109]}}
  {output 1638 {tcm_req_o[117]}}
  {output 1660 {mem_req_o[107]}}
  {output 1663 {mem_req_o[108]}}
  {output 1674 {insn_valid_o[0]}}
  {output 1683 {mem_req_o[106]}}
  {output 1734 {insn_o[66]}}
  {output 1735 {insn_o[65]}}
  {output 1736 {insn_o[72]}}
  {output 1737 {insn_o[77]}}
  {output 1739 {insn_o[183]}}
  {output 1741 {insn_valid_o[1]}}
  {output 1742 {insn_o[70]}}
  {output 1743 {insn_o[187]}}
  {output 1744 {insn_o[71]}}
  {output 1747 {insn_o[68] insn_o[76]}}
  {output 1748 {insn_o[67] insn_o[73] insn_o[78]}}
  {output 1749 {insn_o[181] mem_req_o[110]}}
  {output 1750 {insn_o[188]}}
  {output 1751 {insn_o[74] insn_o[185]}}
  {output 1753 {insn_o[69] insn_o[184] insn_o[186]}}
  {output 1754 {insn_o[175] insn_o[177] insn_o[182]}}
  {output 1757 {insn_o[174] insn_o[176] mem_req_o[115]}}
  {output 1758 {insn_o[180] insn_o[189]}}
  {output 1760 {insn_o[75]}}
  {output 1763 {insn_o[64]}}
  {output 1764 {mem_req_o[116]}}
  {output 1768 {insn_o[63]}}
  {output 1771 {mem_req_o[113]}}
  {output 1774 {insn_o[178]}}
  {output 1775 {insn_o[179]}}
  {output 1778 {mem_req_valid_o}}
  {output 1779 {mem_req_o[112]}}
  {output 1804 {mem_req_o[114]}}
  {output 1876 {insn_o[46]}}
  {output 1894 {insn_o[162]}}
  {output 1895 {insn_o[161]}}
  {output 1897 {insn_o[159] insn_o[173]}}
  {output 1900 {insn_o[164]}}
  {output 1901 {insn_o[163]}}
  {output 1905 {insn_o[59] insn_o[172]}}
  {output 1906 {insn_o[171]}}
  {output 1911 {insn_o[47]}}
  {output 1912 {insn_o[62]}}
  {output 1920 {insn_o[50] insn_o[158]}}
  {output 1922 {insn_o[49]}}
  {output 1923 {insn_o[55]}}
  {output 1928 {insn_o[48]}}
  {output 1932 {insn_o[160]}}
  {output 1933 {insn_o[51] insn_o[166]}}
  {output 1935 {insn_o[52] insn_o[53] insn_o[165] insn_o[170]}}
  {output 1939 {insn_o[56]}}
  {output 1941 {insn_o[60]}}
  {output 1943 {insn_o[57] insn_o[167]}}
  {output 1946 {insn_o[54]}}
  {output 1947 {insn_o[168] insn_o[169]}}
  {output 1949 {insn_o[61]}}
  {output 1962 {insn_o[58]}}
  {output 1963 {insn_o[157]}}
}
dict set idscp_budgets idscp_cp_top {
  {input 0 {insn_i[79] insn_i[190] lsu_rsp_i[39] lsu_rsp_i[40] lsu_rsp_i[41]}}
  {input 306 {rc_ctrl_i[36]}}
  {input 312 {rc_ctrl_i[73]}}
  {input 375 {rc_ctrl_i[72]}}
  {input 382 {rc_ctrl_i[35]}}
  {input 453 {dbg_trig_i[37] dbg_trig_i[105] dbg_trig_i[379] dbg_trig_i[380]}}
  {input 454 {dbg_trig_i[240] dbg_trig_i[384] dbg_trig_i[393] dbg_trig_i[395]}}
  {input 455 {dbg_trig_i[63] dbg_trig_i[243] dbg_trig_i[255] dbg_trig_i[258] dbg_trig_i[387]
      dbg_trig_i[401] dbg_trig_i[527]}}
  {input 457 {dbg_trig_i[382] dbg_trig_i[392]}}
  {input 458 {dbg_trig_i[104] dbg_trig_i[259] dbg_trig_i[266] dbg_trig_i[390]}}
  {input 459 {dbg_trig_i[520] dbg_trig_i[533] dbg_trig_i[537] dbg_trig_i[538]}}
  {input 460 {dbg_trig_i[33] dbg_trig_i[101] dbg_trig_i[246] dbg_trig_i[391] dbg_trig_i[529]}}
  {input 461 {dbg_trig_i[51] dbg_trig_i[119] dbg_trig_i[256] dbg_trig_i[311] dbg_trig_i[372]
      dbg_trig_i[374]}}
  {input 462 {dbg_trig_i[190] dbg_trig_i[236] dbg_trig_i[237] dbg_trig_i[241] dbg_trig_i[248]
      dbg_trig_i[261] dbg_trig_i[319] dbg_trig_i[325] dbg_trig_i[327] dbg_trig_i[377]
      dbg_trig_i[381] dbg_trig_i[383] dbg_trig_i[388] dbg_trig_i[396] dbg_trig_i[532]}}
  {input 463 {dbg_trig_i[34] dbg_trig_i[100] dbg_trig_i[102] dbg_trig_i[131] dbg_trig_i[187]
      dbg_trig_i[238] dbg_trig_i[253] dbg_trig_i[260] dbg_trig_i[263] dbg_trig_i[264]
      dbg_trig_i[265] dbg_trig_i[312] dbg_trig_i[316] dbg_trig_i[398]}}
  {input 464 {dbg_trig_i[172] dbg_trig_i[244] dbg_trig_i[249] dbg_trig_i[262] dbg_trig_i[386]
      dbg_trig_i[389] dbg_trig_i[399] dbg_trig_i[403] dbg_trig_i[514]}}
  {input 465 {dbg_trig_i[198] dbg_trig_i[239] dbg_trig_i[254] dbg_trig_i[267] dbg_trig_i[314]
      dbg_trig_i[333] dbg_trig_i[373] dbg_trig_i[385] dbg_trig_i[517]}}
  {input 466 {dbg_trig_i[191] dbg_trig_i[247] dbg_trig_i[304] dbg_trig_i[322] dbg_trig_i[394]
      dbg_trig_i[513] dbg_trig_i[519] dbg_trig_i[530]}}
  {input 467 {dbg_trig_i[52] dbg_trig_i[245] dbg_trig_i[376] dbg_trig_i[459]}}
  {input 468 {dbg_trig_i[55] dbg_trig_i[73] dbg_trig_i[111] dbg_trig_i[120] dbg_trig_i[123]
      dbg_trig_i[188] dbg_trig_i[226] dbg_trig_i[323] dbg_trig_i[324] dbg_trig_i[348]
      dbg_trig_i[369] dbg_trig_i[400] dbg_trig_i[515] dbg_trig_i[516] dbg_trig_i[521]
      dbg_trig_i[524] dbg_trig_i[526] dbg_trig_i[528] dbg_trig_i[531] dbg_trig_i[535]
      dbg_trig_i[536] dbg_trig_i[539]}}
  {input 469 {dbg_trig_i[106] dbg_trig_i[122] dbg_trig_i[208] dbg_trig_i[257] dbg_trig_i[315]
      dbg_trig_i[320] dbg_trig_i[347] dbg_trig_i[361] dbg_trig_i[378] dbg_trig_i[397]
      dbg_trig_i[518] dbg_trig_i[534]}}
  {input 470 {dbg_trig_i[113] dbg_trig_i[169] dbg_trig_i[183] dbg_trig_i[193] dbg_trig_i[196]
      dbg_trig_i[197] dbg_trig_i[199] dbg_trig_i[251] dbg_trig_i[252] dbg_trig_i[352]
      dbg_trig_i[360]}}
  {input 471 {dbg_trig_i[32] dbg_trig_i[36] dbg_trig_i[56] dbg_trig_i[72] dbg_trig_i[109]
      dbg_trig_i[170] dbg_trig_i[175] dbg_trig_i[180] dbg_trig_i[185] dbg_trig_i[192]
      dbg_trig_i[195] dbg_trig_i[242] dbg_trig_i[318] dbg_trig_i[321] dbg_trig_i[355]
      dbg_trig_i[402] dbg_trig_i[445] dbg_trig_i[446] dbg_trig_i[452] dbg_trig_i[465]
      dbg_trig_i[470]}}
  {input 472 {dbg_trig_i[45] dbg_trig_i[54] dbg_trig_i[58] dbg_trig_i[99] dbg_trig_i[103]
      dbg_trig_i[124] dbg_trig_i[171] dbg_trig_i[182] dbg_trig_i[223] dbg_trig_i[227]
      dbg_trig_i[250] dbg_trig_i[308] dbg_trig_i[313] dbg_trig_i[317] dbg_trig_i[350]
      dbg_trig_i[366] dbg_trig_i[367] dbg_trig_i[461] dbg_trig_i[469] dbg_trig_i[495]
      dbg_trig_i[523] dbg_trig_i[525]}}
  {input 473 {dbg_trig_i[41] dbg_trig_i[43] dbg_trig_i[44] dbg_trig_i[59] dbg_trig_i[60]
      dbg_trig_i[115] dbg_trig_i[126] dbg_trig_i[127] dbg_trig_i[128] dbg_trig_i[140]
      dbg_trig_i[158] dbg_trig_i[168] dbg_trig_i[173] dbg_trig_i[186] dbg_trig_i[209]
      dbg_trig_i[224] dbg_trig_i[306] dbg_trig_i[309] dbg_trig_i[328] dbg_trig_i[330]
      dbg_trig_i[363] dbg_trig_i[364] dbg_trig_i[375]}}
  {input 474 {dbg_trig_i[35] dbg_trig_i[108] dbg_trig_i[116] dbg_trig_i[211] dbg_trig_i[230]
      dbg_trig_i[331] dbg_trig_i[508] dbg_trig_i[509] dbg_trig_i[510] dbg_trig_i[511]}}
  {input 475 {dbg_trig_i[107] dbg_trig_i[112] dbg_trig_i[174] dbg_trig_i[194] dbg_trig_i[345]
      dbg_trig_i[362] dbg_trig_i[440] dbg_trig_i[464] dbg_trig_i[512]}}
  {input 476 {dbg_trig_i[49] dbg_trig_i[53] dbg_trig_i[57] dbg_trig_i[69] dbg_trig_i[110]
      dbg_trig_i[117] dbg_trig_i[121] dbg_trig_i[125] dbg_trig_i[155] dbg_trig_i[210]
      dbg_trig_i[234] dbg_trig_i[305] dbg_trig_i[326] dbg_trig_i[349] dbg_trig_i[351]
      dbg_trig_i[505] dbg_trig_i[506]}}
  {input 477 {dbg_trig_i[48] dbg_trig_i[114] dbg_trig_i[156] dbg_trig_i[159] dbg_trig_i[178]
      dbg_trig_i[214] dbg_trig_i[215] dbg_trig_i[342] dbg_trig_i[358] dbg_trig_i[359]
      dbg_trig_i[449] dbg_trig_i[497]}}
  {input 478 {dbg_trig_i[74] dbg_trig_i[79] dbg_trig_i[87] dbg_trig_i[162] dbg_trig_i[184]
      dbg_trig_i[233] dbg_trig_i[280] dbg_trig_i[301] dbg_trig_i[335] dbg_trig_i[340]
      dbg_trig_i[356] dbg_trig_i[451] dbg_trig_i[462] dbg_trig_i[488]}}
  {input 479 {dbg_trig_i[40] dbg_trig_i[42] dbg_trig_i[47] dbg_trig_i[68] dbg_trig_i[70]
      dbg_trig_i[118] dbg_trig_i[176] dbg_trig_i[204] dbg_trig_i[205] dbg_trig_i[219]
      dbg_trig_i[279] dbg_trig_i[310] dbg_trig_i[329] dbg_trig_i[332] dbg_trig_i[334]
      dbg_trig_i[471] dbg_trig_i[482] dbg_trig_i[501] dbg_trig_i[522]}}
  {input 480 {dbg_trig_i[39] dbg_trig_i[62] dbg_trig_i[90] dbg_trig_i[129] dbg_trig_i[130]
      dbg_trig_i[142] dbg_trig_i[166] dbg_trig_i[181] dbg_trig_i[189] dbg_trig_i[206]
      dbg_trig_i[207] dbg_trig_i[218] dbg_trig_i[221] dbg_trig_i[292] dbg_trig_i[293]
      dbg_trig_i[354] dbg_trig_i[357] dbg_trig_i[441] dbg_trig_i[442] dbg_trig_i[447]
      dbg_trig_i[448] dbg_trig_i[453] dbg_trig_i[455] dbg_trig_i[456] dbg_trig_i[458]
      dbg_trig_i[468] dbg_trig_i[498]}}
  {input 481 {dbg_trig_i[38] dbg_trig_i[50] dbg_trig_i[80] dbg_trig_i[217] dbg_trig_i[228]
      dbg_trig_i[232] dbg_trig_i[284] dbg_trig_i[346] dbg_trig_i[353] dbg_trig_i[368]
      dbg_trig_i[371] dbg_trig_i[444] dbg_trig_i[450] dbg_trig_i[460] dbg_trig_i[463]
      dbg_trig_i[466] dbg_trig_i[467] dbg_trig_i[507]}}
  {input 482 {dbg_trig_i[4] dbg_trig_i[95] dbg_trig_i[136] dbg_trig_i[163] dbg_trig_i[167]
      dbg_trig_i[177] dbg_trig_i[222] dbg_trig_i[225] dbg_trig_i[282] dbg_trig_i[287]
      dbg_trig_i[298] dbg_trig_i[299] dbg_trig_i[307] dbg_trig_i[341] dbg_trig_i[365]
      dbg_trig_i[500]}}
  {input 483 {dbg_trig_i[31] dbg_trig_i[61] dbg_trig_i[137] dbg_trig_i[138] dbg_trig_i[151]
      dbg_trig_i[161] dbg_trig_i[165] dbg_trig_i[213] dbg_trig_i[277] dbg_trig_i[296]
      dbg_trig_i[481] dbg_trig_i[485]}}
  {input 484 {dbg_trig_i[46] dbg_trig_i[76] dbg_trig_i[88] dbg_trig_i[153] dbg_trig_i[179]
      dbg_trig_i[295] dbg_trig_i[344] dbg_trig_i[491] dbg_trig_i[492] dbg_trig_i[496]
      dbg_trig_i[504]}}
  {input 485 {dbg_trig_i[5] dbg_trig_i[19] dbg_trig_i[71] dbg_trig_i[91] dbg_trig_i[150]
      dbg_trig_i[160] dbg_trig_i[164] dbg_trig_i[235] dbg_trig_i[343] dbg_trig_i[457]
      dbg_trig_i[483] dbg_trig_i[489] dbg_trig_i[494] dbg_trig_i[499] dbg_trig_i[502]}}
  {input 486 {dbg_trig_i[77] dbg_trig_i[78] dbg_trig_i[135] dbg_trig_i[139] dbg_trig_i[147]
      dbg_trig_i[154] dbg_trig_i[157] dbg_trig_i[212] dbg_trig_i[231] dbg_trig_i[281]
      dbg_trig_i[283] dbg_trig_i[294] dbg_trig_i[454] dbg_trig_i[486]}}
  {input 487 {dbg_trig_i[1] dbg_trig_i[11] dbg_trig_i[22] dbg_trig_i[81] dbg_trig_i[86]
      dbg_trig_i[143] dbg_trig_i[216] dbg_trig_i[229] dbg_trig_i[290] dbg_trig_i[291]
      dbg_trig_i[427] dbg_trig_i[443] dbg_trig_i[487]}}
  {input 488 {dbg_trig_i[84] dbg_trig_i[288] dbg_trig_i[370] dbg_trig_i[414] dbg_trig_i[484]
      dbg_trig_i[503]}}
  {input 489 {dbg_trig_i[2] dbg_trig_i[6] dbg_trig_i[9] dbg_trig_i[12] dbg_trig_i[75]
      dbg_trig_i[82] dbg_trig_i[83] dbg_trig_i[92] dbg_trig_i[93] dbg_trig_i[94]
      dbg_trig_i[141] dbg_trig_i[220] dbg_trig_i[420] dbg_trig_i[433] dbg_trig_i[493]}}
  {input 490 {dbg_trig_i[0] dbg_trig_i[10] dbg_trig_i[13] dbg_trig_i[96] dbg_trig_i[146]
      dbg_trig_i[286] dbg_trig_i[476] dbg_trig_i[477] dbg_trig_i[490]}}
  {input 491 {dbg_trig_i[20] dbg_trig_i[97] dbg_trig_i[274] dbg_trig_i[285] dbg_trig_i[289]
      dbg_trig_i[437] dbg_trig_i[438] dbg_trig_i[478] dbg_trig_i[480]}}
  {input 492 {dbg_trig_i[8] dbg_trig_i[23] dbg_trig_i[85] dbg_trig_i[271] dbg_trig_i[272]
      dbg_trig_i[297] dbg_trig_i[300] dbg_trig_i[303] dbg_trig_i[413] dbg_trig_i[429]
      dbg_trig_i[439]}}
  {input 493 {dbg_trig_i[7] dbg_trig_i[27] dbg_trig_i[67] dbg_trig_i[89] dbg_trig_i[152]
      dbg_trig_i[275]}}
  {input 494 {dbg_trig_i[18] dbg_trig_i[149]}}
  {input 495 {dbg_trig_i[14] dbg_trig_i[16] dbg_trig_i[144] dbg_trig_i[148] dbg_trig_i[278]
      dbg_trig_i[430]}}
  {input 496 {dbg_trig_i[15] dbg_trig_i[24] dbg_trig_i[26] dbg_trig_i[28] dbg_trig_i[145]
      dbg_trig_i[273] dbg_trig_i[407] dbg_trig_i[479] dbg_trig_i[543]}}
  {input 497 {dbg_trig_i[29] dbg_trig_i[98] dbg_trig_i[417] dbg_trig_i[419] dbg_trig_i[432]}}
  {input 498 {dbg_trig_i[3] dbg_trig_i[17] dbg_trig_i[276] dbg_trig_i[435]}}
  {input 499 {dbg_trig_i[21] dbg_trig_i[25] dbg_trig_i[203] dbg_trig_i[302] dbg_trig_i[408]
      dbg_trig_i[409] dbg_trig_i[410] dbg_trig_i[416] dbg_trig_i[423] dbg_trig_i[424]
      dbg_trig_i[428] dbg_trig_i[436]}}
  {input 500 {dbg_trig_i[412] dbg_trig_i[415] dbg_trig_i[418] dbg_trig_i[421] dbg_trig_i[426]
      dbg_trig_i[431] dbg_trig_i[434]}}
  {input 501 {dbg_trig_i[411] dbg_trig_i[475]}}
  {input 504 {dbg_trig_i[30] dbg_trig_i[425] rc_ctrl_i[71]}}
  {input 505 {dbg_trig_i[422]}}
  {input 507 {dbg_trig_i[339]}}
  {input 515 {rc_ctrl_i[34]}}
  {input 528 {lsu_cpl_i[38]}}
  {input 535 {lsu_rsp_valid_i}}
  {input 537 {insn_i[157]}}
  {input 538 {insn_i[58]}}
  {input 551 {insn_i[61]}}
  {input 553 {insn_i[168] insn_i[169]}}
  {input 554 {insn_i[54]}}
  {input 556 {lsu_rsp_next_i}}
  {input 557 {insn_i[57] insn_i[167]}}
  {input 559 {insn_i[60]}}
  {input 561 {insn_i[56]}}
  {input 565 {insn_i[52] insn_i[53] insn_i[165] insn_i[170]}}
  {input 567 {insn_i[51] insn_i[166]}}
  {input 568 {dbg_req_i[99] insn_i[160]}}
  {input 572 {insn_i[48]}}
  {input 576 {lsu_cpl_valid_i}}
  {input 577 {insn_i[55]}}
  {input 578 {insn_i[49]}}
  {input 580 {insn_i[50] insn_i[158]}}
  {input 585 {rc_ctrl_i[38]}}
  {input 588 {insn_i[62]}}
  {input 589 {insn_i[47] rc_ctrl_i[0]}}
  {input 590 {rc_ctrl_i[1]}}
  {input 591 {rc_ctrl_i[37]}}
  {input 594 {insn_i[171]}}
  {input 595 {insn_i[59] insn_i[172]}}
  {input 596 {dbg_req_i[49]}}
  {input 599 {insn_i[163]}}
  {input 600 {insn_i[164]}}
  {input 603 {insn_i[159] insn_i[173]}}
  {input 605 {insn_i[161]}}
  {input 606 {insn_i[162]}}
  {input 624 {insn_i[46]}}
  {input 725 {insn_i[179]}}
  {input 726 {insn_i[178]}}
  {input 732 {insn_i[63]}}
  {input 737 {insn_i[64]}}
  {input 740 {insn_i[75]}}
  {input 742 {insn_i[180] insn_i[189]}}
  {input 743 {insn_i[174] insn_i[176]}}
  {input 746 {insn_i[175] insn_i[177] insn_i[182]}}
  {input 747 {insn_i[69] insn_i[184] insn_i[186]}}
  {input 749 {insn_i[74] insn_i[185]}}
  {input 750 {insn_i[188]}}
  {input 751 {insn_i[181]}}
  {input 752 {insn_i[67] insn_i[73] insn_i[78]}}
  {input 753 {insn_i[68] insn_i[76]}}
  {input 756 {insn_i[71]}}
  {input 757 {insn_i[187]}}
  {input 758 {insn_i[70]}}
  {input 759 {insn_valid_i[1]}}
  {input 761 {insn_i[183]}}
  {input 763 {insn_i[77]}}
  {input 764 {insn_i[72]}}
  {input 765 {insn_i[65]}}
  {input 766 {insn_i[66]}}
  {input 826 {insn_valid_i[0]}}
  {input 907 {fe_idle_i[0]}}
  {input 916 {fe_idle_i[1]}}
  {input 922 {dbg_trig_i[133]}}
  {input 931 {dbg_trig_i[134]}}
  {input 935 {dbg_trig_i[66] dbg_trig_i[541]}}
  {input 936 {dbg_trig_i[65]}}
  {input 938 {dbg_trig_i[542]}}
  {input 942 {dbg_trig_i[269]}}
  {input 944 {dbg_trig_i[473]}}
  {input 947 {dbg_trig_i[474]}}
  {input 952 {dbg_trig_i[270]}}
  {input 954 {dbg_trig_i[405]}}
  {input 955 {dbg_trig_i[202]}}
  {input 956 {dbg_trig_i[406]}}
  {input 960 {dbg_trig_i[201]}}
  {input 961 {dbg_trig_i[337]}}
  {input 970 {dbg_trig_i[338]}}
  {input 991 {lsu_req_ready_i}}
  {input 1008 {lsu_rsp_i[38]}}
  {input 1018 {lsu_rsp_i[37]}}
  {input 1037 {mtime_i[20]}}
  {input 1051 {mtime_i[52]}}
  {input 1071 {mtime_i[7]}}
  {input 1073 {mtime_i[11]}}
  {input 1075 {mtime_i[16]}}
  {input 1076 {mtime_i[43]}}
  {input 1077 {mtime_i[39]}}
  {input 1078 {lsu_idle_i[1]}}
  {input 1079 {mtime_i[41]}}
  {input 1083 {mtime_i[22]}}
  {input 1085 {mtime_i[37]}}
  {input 1088 {mtime_i[1]}}
  {input 1090 {mtime_i[8] mtime_i[57]}}
  {input 1091 {mtime_i[35]}}
  {input 1092 {mtime_i[5] mtime_i[27]}}
  {input 1093 {lsu_idle_i[0] mtime_i[2] mtime_i[9]}}
  {input 1094 {mtime_i[25]}}
  {input 1095 {mtime_i[10] mtime_i[12] mtime_i[31] mtime_i[45]}}
  {input 1096 {mtime_i[17] mtime_i[28]}}
  {input 1097 {mtime_i[13] mtime_i[40] mtime_i[48]}}
  {input 1098 {mtime_i[6] mtime_i[33]}}
  {input 1099 {mtime_i[15] mtime_i[26] mtime_i[42]}}
  {input 1100 {mtime_i[21] mtime_i[56]}}
  {input 1102 {mtime_i[38]}}
  {input 1104 {mtime_i[59]}}
  {input 1106 {mtime_i[44]}}
  {input 1107 {mtime_i[0] mtime_i[54]}}
  {input 1108 {mtime_i[49]}}
  {input 1109 {mtime_i[58]}}
  {input 1110 {mtime_i[3]}}
  {input 1113 {mtime_i[23]}}
  {input 1116 {mtime_i[24]}}
  {input 1117 {mtime_i[60] mtime_i[63]}}
  {input 1118 {mtime_i[14] mtime_i[55]}}
  {input 1120 {mtime_i[53]}}
  {input 1123 {dbg_trig_i[540] mtime_i[61]}}
  {input 1124 {dbg_trig_i[268] mtime_i[51]}}
  {input 1125 {dbg_trig_i[132] dbg_trig_i[404]}}
  {input 1126 {mtime_i[29] mtime_i[47]}}
  {input 1128 {mtime_i[34] mtime_i[46]}}
  {input 1129 {mtime_i[30]}}
  {input 1133 {mtime_i[36]}}
  {input 1135 {mtime_i[50]}}
  {input 1136 {dbg_trig_i[64] dbg_trig_i[200] dbg_trig_i[472] mtime_i[4]}}
  {input 1137 {dbg_trig_i[336] rf_inj_i[6]}}
  {input 1139 {mtime_i[18] mtime_i[19]}}
  {input 1141 {mtime_i[32]}}
  {input 1142 {mtime_i[62]}}
  {input 1144 {rf_inj_i[30]}}
  {input 1148 {rf_inj_i[14]}}
  {input 1150 {rf_inj_i[26]}}
  {input 1151 {rf_inj_i[10]}}
  {input 1154 {rf_inj_i[21]}}
  {input 1156 {rf_inj_i[5]}}
  {input 1157 {rf_inj_i[22]}}
  {input 1158 {rf_inj_i[9]}}
  {input 1159 {rf_inj_i[20] rf_inj_i[25]}}
  {input 1160 {rf_inj_i[29]}}
  {input 1163 {rf_inj_i[28]}}
  {input 1164 {rf_inj_i[4] rf_inj_i[12]}}
  {input 1165 {rf_inj_i[11] rf_inj_i[16] rf_inj_i[18] rf_inj_i[19] rf_inj_i[27]}}
  {input 1168 {rf_inj_i[13]}}
  {input 1169 {rf_inj_i[17]}}
  {input 1170 {rf_inj_i[7]}}
  {input 1171 {rf_inj_i[0] rf_inj_i[8]}}
  {input 1172 {rf_inj_i[2] rf_inj_i[3] rf_inj_i[15]}}
  {input 1173 {rf_inj_i[24]}}
  {input 1178 {rf_inj_i[1]}}
  {input 1179 {rf_inj_i[23]}}
  {input 1181 {rf_inj_i[31]}}
  {input 1199 {lsu_cpl_i[39]}}
  {input 1201 {lsu_cpl_i[40]}}
  {input 1220 {lsu_cpl_i[37]}}
  {input 1224 {dbg_req_i[46] dbg_req_i[96]}}
  {input 1234 {dbg_req_i[48] dbg_req_i[98]}}
  {input 1236 {lsu_cpl_i[0] lsu_cpl_i[1] lsu_cpl_i[2] lsu_cpl_i[3] lsu_cpl_i[4] lsu_cpl_i[5]
      lsu_cpl_i[6] lsu_cpl_i[7] lsu_cpl_i[8] lsu_cpl_i[9] lsu_cpl_i[10] lsu_cpl_i[11]
      lsu_cpl_i[12] lsu_cpl_i[13] lsu_cpl_i[14] lsu_cpl_i[15] lsu_cpl_i[16] lsu_cpl_i[17]
      lsu_cpl_i[18] lsu_cpl_i[19] lsu_cpl_i[20] lsu_cpl_i[21] lsu_cpl_i[22] lsu_cpl_i[23]
      lsu_cpl_i[24] lsu_cpl_i[25] lsu_cpl_i[26] lsu_cpl_i[27] lsu_cpl_i[28] lsu_cpl_i[29]
      lsu_cpl_i[30] lsu_cpl_i[31]}}
  {input 1238 {lsu_cpl_i[32] lsu_cpl_i[33] lsu_cpl_i[34] lsu_cpl_i[35] lsu_cpl_i[36]}}
  {input 1243 {rc_ctrl_i[4]}}
  {input 1245 {rc_ctrl_i[10] rc_ctrl_i[30]}}
  {input 1250 {rc_ctrl_i[18]}}
  {input 1252 {rc_ctrl_i[59]}}
  {input 1254 {rc_ctrl_i[39] rc_ctrl_i[40]}}
  {input 1255 {rc_ctrl_i[42]}}
  {input 1256 {rc_ctrl_i[8]}}
  {input 1259 {rc_ctrl_i[9] rc_ctrl_i[13] rc_ctrl_i[14] rc_ctrl_i[15] rc_ctrl_i[17]
      rc_ctrl_i[19] rc_ctrl_i[23] rc_ctrl_i[25] rc_ctrl_i[27] rc_ctrl_i[31] rc_ctrl_i[33]}}
  {input 1260 {dbg_req_i[31] dbg_req_i[51] dbg_req_i[82] dbg_req_i[86] dbg_req_i[87]
      dbg_req_i[89] dbg_req_i[90] dbg_req_i[91] dbg_req_i[92] rc_ctrl_i[57]}}
  {input 1261 {dbg_req_i[81] dbg_req_i[83] dbg_req_i[93] dbg_req_i[94]}}
  {input 1263 {dbg_req_i[85] dbg_req_i[88]}}
  {input 1264 {dbg_req_i[3] rc_ctrl_i[12] rc_ctrl_i[21] rc_ctrl_i[32]}}
  {input 1266 {dbg_req_i[2] dbg_req_i[14] dbg_req_i[15] dbg_req_i[16] dbg_req_i[17]
      dbg_req_i[18] dbg_req_i[19] dbg_req_i[20] dbg_req_i[21] dbg_req_i[22] dbg_req_i[23]
      dbg_req_i[24] dbg_req_i[25] dbg_req_i[26] dbg_req_i[27] dbg_req_i[28] dbg_req_i[29]
      dbg_req_i[30] dbg_req_i[33] dbg_req_i[50] dbg_req_i[52] dbg_req_i[64] dbg_req_i[65]
      dbg_req_i[66] dbg_req_i[67] dbg_req_i[68] dbg_req_i[69] dbg_req_i[70] dbg_req_i[71]
      dbg_req_i[72] dbg_req_i[73] dbg_req_i[74] dbg_req_i[75] dbg_req_i[76] dbg_req_i[77]
      dbg_req_i[78] dbg_req_i[79] dbg_req_i[80] dbg_req_i[84]}}
  {input 1267 {dbg_req_i[0] dbg_req_i[1] dbg_req_i[4] dbg_req_i[5] dbg_req_i[6] dbg_req_i[7]
      dbg_req_i[8] dbg_req_i[9] dbg_req_i[10] dbg_req_i[11] dbg_req_i[12] dbg_req_i[13]
      dbg_req_i[35] dbg_req_i[37] dbg_req_i[95]}}
  {input 1268 {rc_ctrl_i[65]}}
  {input 1269 {dbg_req_i[34] dbg_req_i[39] dbg_req_i[40] dbg_req_i[41] dbg_req_i[42]
      dbg_req_i[43] dbg_req_i[44] dbg_req_i[54] dbg_req_i[55] dbg_req_i[56] dbg_req_i[57]
      dbg_req_i[58] dbg_req_i[59] dbg_req_i[60] dbg_req_i[61] dbg_req_i[62] dbg_req_i[63]
      rc_ctrl_i[43]}}
  {input 1270 {dbg_req_i[32] dbg_req_i[36] dbg_req_i[38] dbg_req_i[47] dbg_req_i[53]}}
  {input 1274 {dbg_req_i[45] rc_ctrl_i[5] rc_ctrl_i[47] rc_ctrl_i[48] rc_ctrl_i[53]
      rc_ctrl_i[61] rc_ctrl_i[67]}}
  {input 1275 {dbg_req_i[97] rc_ctrl_i[6]}}
  {input 1276 {rc_ctrl_i[41]}}
  {input 1277 {rc_ctrl_i[66]}}
  {input 1279 {rc_ctrl_i[55]}}
  {input 1280 {rc_ctrl_i[20]}}
  {input 1281 {rc_ctrl_i[44] rc_ctrl_i[49] rc_ctrl_i[50] rc_ctrl_i[51] rc_ctrl_i[56]
      rc_ctrl_i[58] rc_ctrl_i[60] rc_ctrl_i[62] rc_ctrl_i[64] rc_ctrl_i[68]}}
  {input 1282 {rc_ctrl_i[28] rc_ctrl_i[70]}}
  {input 1283 {rc_ctrl_i[11] rc_ctrl_i[16] rc_ctrl_i[24] rc_ctrl_i[26] rc_ctrl_i[29]
      rc_ctrl_i[45] rc_ctrl_i[52]}}
  {input 1286 {rc_ctrl_i[46] rc_ctrl_i[54] rc_ctrl_i[69]}}
  {input 1288 {rc_ctrl_i[2] rc_ctrl_i[3] rc_ctrl_i[22]}}
  {input 1289 {insn_i[82] insn_i[110]}}
  {input 1290 {insn_i[191] insn_i[192]}}
  {input 1292 {rc_ctrl_i[63]}}
  {input 1295 {rc_ctrl_i[7]}}
  {input 1305 {insn_i[83] insn_i[84] insn_i[85] insn_i[86] insn_i[87] insn_i[88] insn_i[89]
      insn_i[90] insn_i[91] insn_i[92] insn_i[93] insn_i[94] insn_i[95] insn_i[96] insn_i[97]
      insn_i[98]}}
  {input 1312 {insn_i[109]}}
  {input 1313 {insn_i[80] insn_i[81]}}
  {input 1314 {insn_i[99] insn_i[100] insn_i[101] insn_i[102] insn_i[103] insn_i[104]
      insn_i[105] insn_i[106] insn_i[107] insn_i[108]}}
  {input 1323 {insn_i[218] insn_i[219]}}
  {input 1324 {insn_i[220]}}
  {input 1325 {insn_i[193]}}
  {input 1326 {insn_i[198] insn_i[200] insn_i[202] insn_i[203] insn_i[204] insn_i[205]
      insn_i[206] insn_i[207] insn_i[208] insn_i[209] insn_i[210] insn_i[212] insn_i[215]
      insn_i[216] insn_i[217]}}
  {input 1334 {lsu_rsp_i[2]}}
  {input 1335 {insn_i[194] insn_i[195] insn_i[196] insn_i[197] insn_i[199] insn_i[201]
      insn_i[211] insn_i[213] insn_i[214] insn_i[221]}}
  {input 1338 {insn_i[111]}}
  {input 1340 {lsu_rsp_i[1] lsu_rsp_i[3]}}
  {input 1348 {lsu_rsp_i[0]}}
  {input 1350 {insn_i[0]}}
  {input 1355 {lsu_rsp_i[4]}}
  {input 1398 {insn_i[13] insn_i[14]}}
  {input 1404 {insn_i[4] insn_i[5]}}
  {input 1405 {insn_i[1] insn_i[2] insn_i[3]}}
  {input 1406 {insn_i[45]}}
  {input 1408 {insn_i[112] insn_i[113] insn_i[114] insn_i[156]}}
  {input 1410 {insn_i[124] insn_i[125]}}
  {input 1411 {insn_i[123]}}
  {input 1413 {insn_i[6] insn_i[7] insn_i[8] insn_i[12]}}
  {input 1415 {insn_i[11]}}
  {input 1419 {insn_i[10] insn_i[15] insn_i[16] insn_i[17] insn_i[18] insn_i[19] insn_i[20]
      insn_i[21] insn_i[22] insn_i[23] insn_i[24] insn_i[25] insn_i[26] insn_i[27] insn_i[28]
      insn_i[29] insn_i[30] insn_i[31] insn_i[32] insn_i[33] insn_i[34] insn_i[35] insn_i[36]
      insn_i[37] insn_i[38] insn_i[39] insn_i[40] insn_i[41] insn_i[42] insn_i[43] insn_i[44]}}
  {input 1420 {insn_i[115]}}
  {input 1425 {insn_i[117] insn_i[119] insn_i[121]}}
  {input 1426 {insn_i[9] insn_i[116] insn_i[118] insn_i[120] insn_i[122]}}
  {input 1431 {insn_i[126] insn_i[127] insn_i[128] insn_i[129] insn_i[130] insn_i[131]
      insn_i[132] insn_i[133] insn_i[134] insn_i[135] insn_i[136] insn_i[137] insn_i[138]
      insn_i[139] insn_i[140] insn_i[141] insn_i[142] insn_i[143] insn_i[144] insn_i[145]
      insn_i[146] insn_i[147] insn_i[148] insn_i[149] insn_i[150] insn_i[151] insn_i[152]
      insn_i[153] insn_i[154] insn_i[155]}}
  {input 1560 {lsu_rsp_i[20]}}
  {input 1561 {lsu_rsp_i[5] lsu_rsp_i[29]}}
  {input 1563 {lsu_rsp_i[6]}}
  {input 1564 {lsu_rsp_i[30] lsu_rsp_i[31] lsu_rsp_i[33] lsu_rsp_i[35]}}
  {input 1565 {lsu_rsp_i[32] lsu_rsp_i[34] lsu_rsp_i[36]}}
  {input 1566 {lsu_rsp_i[8] lsu_rsp_i[10] lsu_rsp_i[11]}}
  {input 1567 {lsu_rsp_i[7] lsu_rsp_i[9]}}
  {input 1590 {lsu_rsp_i[13] lsu_rsp_i[21]}}
  {input 1591 {lsu_rsp_i[22]}}
  {input 1593 {lsu_rsp_i[12] lsu_rsp_i[19]}}
  {input 1594 {lsu_rsp_i[16] lsu_rsp_i[18] lsu_rsp_i[28]}}
  {input 1595 {lsu_rsp_i[14] lsu_rsp_i[15] lsu_rsp_i[17] lsu_rsp_i[23] lsu_rsp_i[25]
      lsu_rsp_i[27]}}
  {input 1596 {lsu_rsp_i[24] lsu_rsp_i[26]}}
  {output 0 {err_o[5] err_o[6] err_o[7] err_o[8] err_o[9] err_o[10] err_o[11] err_o[12]
      err_o[13] err_o[14] err_o[15] err_o[51] err_o[53] err_o[54] err_o[56] err_o[57]
      lsu_commit_o[1] lsu_commit_o[2] lsu_commit_o[3] redirect_w_o[0] redirect_x_o[0]
      retire_o[5] retire_o[6] retire_o[7] retire_o[8] retire_o[9] retire_o[10] retire_o[11]
      retire_o[12] retire_o[13] retire_o[14] retire_o[15] retire_o[16] retire_o[17]
      retire_o[18] retire_o[19] retire_o[20] retire_o[21] retire_o[22] retire_o[23]
      retire_o[24] retire_o[25] retire_o[26] retire_o[27] retire_o[28] retire_o[29]
      retire_o[30] update_o[2] update_o[11] update_o[50]}}
  {output 603 {insn_pop_o[0]}}
  {output 622 {lsu_flush_o[1]}}
  {output 637 {lsu_flush_o[0]}}
  {output 644 {insn_pop_o[1]}}
  {output 744 {rc_status_o[6]}}
  {output 750 {retire_o[0] retire_o[1] retire_o[2] retire_o[3] retire_o[4] retire_o[31]
      retire_o[32] retire_o[33] retire_o[34] retire_o[35] retire_o[36] retire_o[37]
      retire_o[38] retire_o[39] retire_o[40] retire_o[41] retire_o[42] retire_o[43]
      retire_o[44] retire_o[45] retire_o[46] retire_o[47] retire_o[48] retire_o[49]
      retire_o[50] retire_o[51] retire_o[52] retire_o[53] retire_o[54] retire_o[55]
      retire_o[56] retire_o[57] retire_o[58] retire_o[59] retire_o[60] retire_o[61]
      retire_o[62] retire_o[63] retire_o[64] retire_o[65] retire_o[66] retire_o[67]
      retire_o[68] retire_o[69] retire_o[70] retire_o[71] retire_o[72] retire_o[73]
      retire_o[74] retire_o[75] retire_o[76] retire_o[77] retire_o[78] retire_o[79]
      retire_o[80] retire_o[81] retire_o[82] retire_o[83] retire_o[84] retire_o[85]
      retire_o[86] retire_o[87] retire_o[88] retire_o[89] retire_o[90] retire_o[91]
      retire_o[92] retire_o[93] retire_o[94] retire_o[95] retire_o[96] retire_o[97]
      retire_o[98] retire_o[99] retire_o[100] retire_o[101] retire_o[102] retire_o[103]
      retire_o[104] retire_o[105] retire_o[106] retire_o[107] retire_o[108] retire_o[109]
      retire_o[110] retire_o[111] retire_o[112] retire_o[113] retire_o[114] retire_o[115]
      retire_o[116] retire_o[117] retire_o[118] retire_o[119] retire_o[120] retire_o[121]
      retire_o[122] retire_o[123] retire_o[124] retire_o[125] retire_o[126] retire_o[127]
      retire_o[128] retire_o[129] retire_o[130] retire_o[131] retire_o[132] retire_o[133]
      retire_o[134] retire_o[135] retire_o[136] retire_o[137] retire_o[138] retire_o[139]
      retire_o[140] retire_o[141] retire_o[142] retire_o[143] retire_o[144] retire_o[145]
      retire_o[146] retire_o[147] retire_o[148] retire_o[149] retire_o[150] retire_o[151]
      retire_o[152] retire_o[153] retire_o[154] retire_o[155] retire_o[156] retire_o[157]
      retire_o[158] retire_o[159] retire_o[160] retire_o[161] retire_o[162] retire_o[163]
      retire_o[164] retire_o[165] retire_o[166] retire_o[167] retire_o[168] retire_o[169]
      retire_o[170] retire_o[171] retire_o[172] retire_o[173] retire_o[174] retire_o[175]
      retire_o[176] retire_o[177] retire_o[178] retire_o[179] retire_o[180] retire_o[181]
      retire_o[182] retire_o[183] retire_o[184] retire_o[185] retire_o[186] retire_o[187]
      retire_o[188] retire_o[189] retire_o[190] retire_o[191] retire_o[192] retire_o[193]
      retire_o[194] retire_o[195] retire_o[196] retire_o[197] retire_o[198] retire_o[199]
      retire_o[200] retire_o[201] retire_o[202] retire_o[203] retire_o[204] retire_o[205]
      retire_o[206] retire_o[207] retire_o[208]}}
  {output 760 {rc_status_o[1]}}
  {output 832 {rc_status_o[9]}}
  {output 836 {lsu_req_o[56]}}
  {output 843 {lsu_req_o[55]}}
  {output 852 {lsu_req_o[51]}}
  {output 857 {lsu_req_o[52] rc_status_o[4]}}
  {output 865 {lsu_req_o[53]}}
  {output 869 {lsu_req_o[49]}}
  {output 871 {lsu_req_o[48]}}
  {output 879 {lsu_req_o[54]}}
  {output 882 {lsu_req_o[50]}}
  {output 890 {lsu_req_o[47]}}
  {output 912 {lsu_req_o[46]}}
  {output 924 {lsu_req_slot_o}}
  {output 954 {lsu_req_o[39]}}
  {output 956 {lsu_req_o[22]}}
  {output 964 {lsu_req_o[40]}}
  {output 974 {lsu_req_o[7] lsu_req_o[10] lsu_req_o[11]}}
  {output 980 {lsu_req_o[20]}}
  {output 981 {lsu_cpl_ready_o}}
  {output 982 {lsu_req_o[6]}}
  {output 983 {lsu_req_o[9] lsu_req_o[23]}}
  {output 986 {lsu_req_o[21]}}
  {output 993 {lsu_req_o[37]}}
  {output 996 {lsu_req_o[15]}}
  {output 1001 {lsu_req_o[27] lsu_req_o[28] lsu_req_o[33]}}
  {output 1002 {lsu_req_o[25]}}
  {output 1007 {lsu_req_o[4]}}
  {output 1012 {lsu_req_o[24]}}
  {output 1020 {lsu_req_o[45]}}
  {output 1022 {lsu_req_o[34]}}
  {output 1025 {lsu_req_o[13] lsu_req_o[30]}}
  {output 1026 {lsu_req_o[18] lsu_req_o[19] lsu_req_o[26]}}
  {output 1028 {lsu_req_o[35]}}
  {output 1030 {lsu_req_o[12]}}
  {output 1033 {lsu_req_o[31]}}
  {output 1035 {lsu_req_o[14]}}
  {output 1036 {lsu_req_o[5]}}
  {output 1037 {lsu_req_o[8] lsu_req_o[44]}}
  {output 1038 {lsu_req_o[17] lsu_req_o[36]}}
  {output 1041 {lsu_req_o[32]}}
  {output 1043 {lsu_req_o[29]}}
  {output 1050 {lsu_req_o[16]}}
  {output 1074 {lsu_req_o[42]}}
  {output 1081 {lsu_req_o[43]}}
  {output 1097 {lsu_req_o[41]}}
  {output 1102 {lsu_req_valid_o}}
  {output 1122 {lsu_req_o[67]}}
  {output 1134 {lsu_req_o[69] lsu_req_o[70]}}
  {output 1154 {lsu_req_o[59]}}
  {output 1163 {lsu_req_o[63]}}
  {output 1166 {lsu_req_o[66]}}
  {output 1171 {lsu_req_o[38]}}
  {output 1173 {lsu_req_o[65]}}
  {output 1182 {lsu_req_o[60]}}
  {output 1187 {rf_inj_done_o[1]}}
  {output 1192 {lsu_req_o[61]}}
  {output 1195 {lsu_req_o[57] lsu_req_o[64]}}
  {output 1197 {lsu_req_o[58] lsu_req_o[62]}}
  {output 1198 {rf_inj_done_o[0]}}
  {output 1218 {lsu_req_o[77]}}
  {output 1221 {rc_status_o[5]}}
  {output 1223 {err_o[16] err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23]
      err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32]
      err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41]
      err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50]
      err_o[55]}}
  {output 1225 {rc_status_o[7]}}
  {output 1227 {lsu_req_o[76]}}
  {output 1229 {lsu_req_o[0] lsu_req_o[1] lsu_req_o[2] lsu_req_o[3]}}
  {output 1230 {dbg_rsp_o[4] dbg_rsp_o[34] dbg_rsp_o[42] dbg_rsp_o[72] lsu_req_o[68]}}
  {output 1232 {dbg_rsp_o[3] dbg_rsp_o[5] dbg_rsp_o[6] dbg_rsp_o[7] dbg_rsp_o[8] dbg_rsp_o[9]
      dbg_rsp_o[10] dbg_rsp_o[11] dbg_rsp_o[12] dbg_rsp_o[13] dbg_rsp_o[14] dbg_rsp_o[15]
      dbg_rsp_o[16] dbg_rsp_o[17] dbg_rsp_o[18] dbg_rsp_o[19] dbg_rsp_o[20] dbg_rsp_o[21]
      dbg_rsp_o[22] dbg_rsp_o[23] dbg_rsp_o[24] dbg_rsp_o[25] dbg_rsp_o[26] dbg_rsp_o[27]
      dbg_rsp_o[28] dbg_rsp_o[29] dbg_rsp_o[30] dbg_rsp_o[31] dbg_rsp_o[32] dbg_rsp_o[33]
      dbg_rsp_o[41] dbg_rsp_o[43] dbg_rsp_o[44] dbg_rsp_o[45] dbg_rsp_o[46] dbg_rsp_o[47]
      dbg_rsp_o[48] dbg_rsp_o[49] dbg_rsp_o[50] dbg_rsp_o[51] dbg_rsp_o[52] dbg_rsp_o[53]
      dbg_rsp_o[54] dbg_rsp_o[55] dbg_rsp_o[56] dbg_rsp_o[57] dbg_rsp_o[58] dbg_rsp_o[59]
      dbg_rsp_o[60] dbg_rsp_o[61] dbg_rsp_o[62] dbg_rsp_o[63] dbg_rsp_o[64] dbg_rsp_o[65]
      dbg_rsp_o[66] dbg_rsp_o[67] dbg_rsp_o[68] dbg_rsp_o[69] dbg_rsp_o[70] dbg_rsp_o[71]}}
  {output 1234 {update_o[53] update_o[56] update_o[69] update_o[71] update_o[75] update_o[77]
      update_o[78]}}
  {output 1235 {update_o[13] update_o[14] update_o[15] update_o[16] update_o[17] update_o[18]
      update_o[19] update_o[20] update_o[21] update_o[22] update_o[23] update_o[24]
      update_o[25] update_o[26] update_o[27] update_o[28] update_o[29] update_o[30]
      update_o[31] update_o[32] update_o[33] update_o[34] update_o[35] update_o[36]
      update_o[37] update_o[38] update_o[39] update_o[40] update_o[41] update_o[42]
      update_o[43] update_o[44] update_o[49] update_o[51] update_o[52] update_o[55]
      update_o[57] update_o[62] update_o[63] update_o[65] update_o[68] update_o[72]
      update_o[73] update_o[81]}}
  {output 1236 {update_o[54] update_o[76]}}
  {output 1239 {err_o[52]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4]}}
  {output 1241 {rc_status_o[0]}}
  {output 1246 {update_o[58] update_o[59] update_o[60] update_o[61] update_o[64] update_o[66]
      update_o[67] update_o[70] update_o[74] update_o[79] update_o[80]}}
  {output 1247 {rc_status_o[2] redirect_w_o[11] resv_clear_o[0] resv_clear_o[1]}}
  {output 1252 {redirect_w_o[6] update_o[3] update_o[4] update_o[5] update_o[6] update_o[7]
      update_o[8] update_o[9]}}
  {output 1253 {redirect_w_o[9] redirect_w_o[21] update_o[10]}}
  {output 1256 {redirect_w_o[5] redirect_w_o[7] redirect_w_o[23] redirect_x_o[7]
      redirect_x_o[12] redirect_x_o[13]}}
  {output 1257 {redirect_w_o[14]}}
  {output 1258 {redirect_w_o[1] redirect_w_o[2] redirect_w_o[16] redirect_w_o[24]}}
  {output 1259 {redirect_x_o[1] redirect_x_o[2] redirect_x_o[24]}}
  {output 1261 {redirect_w_o[20] redirect_w_o[31]}}
  {output 1262 {rc_status_o[3] rc_status_o[8]}}
  {output 1264 {redirect_w_o[4] redirect_w_o[8] redirect_w_o[10] redirect_w_o[22]
      redirect_w_o[25]}}
  {output 1265 {redirect_x_o[14] redirect_x_o[16]}}
  {output 1267 {redirect_w_o[17] redirect_x_o[5] update_o[45]}}
  {output 1268 {redirect_w_o[12] redirect_w_o[13] redirect_w_o[15] redirect_x_o[17]
      redirect_x_o[23]}}
  {output 1270 {redirect_x_o[11]}}
  {output 1273 {redirect_w_o[19] redirect_x_o[21]}}
  {output 1274 {redirect_w_o[29]}}
  {output 1276 {redirect_w_o[27] redirect_w_o[28]}}
  {output 1277 {redirect_w_o[18]}}
  {output 1281 {redirect_w_o[26]}}
  {output 1282 {redirect_x_o[3] redirect_x_o[19] redirect_x_o[22] redirect_x_o[27]
      redirect_x_o[28]}}
  {output 1283 {redirect_x_o[31]}}
  {output 1284 {redirect_x_o[15]}}
  {output 1285 {redirect_w_o[30] redirect_x_o[26]}}
  {output 1286 {redirect_x_o[6] redirect_x_o[20]}}
  {output 1289 {redirect_x_o[10]}}
  {output 1290 {redirect_x_o[29] update_o[1]}}
  {output 1293 {redirect_w_o[3] redirect_x_o[9]}}
  {output 1296 {dbg_rsp_o[73]}}
  {output 1298 {dbg_rsp_o[35] redirect_x_o[25]}}
  {output 1300 {redirect_x_o[18]}}
  {output 1302 {dbg_rsp_o[36]}}
  {output 1303 {redirect_x_o[8]}}
  {output 1304 {redirect_x_o[4]}}
  {output 1309 {dbg_rsp_o[74] redirect_x_o[30]}}
  {output 1313 {update_o[48]}}
  {output 1314 {err_o[58]}}
  {output 1322 {update_o[47]}}
  {output 1330 {update_o[0]}}
  {output 1332 {update_o[46]}}
  {output 1341 {dbg_rsp_o[75]}}
  {output 1347 {dbg_rsp_o[40]}}
  {output 1353 {dbg_rsp_o[37]}}
  {output 1375 {dbg_rsp_o[2]}}
  {output 1377 {dbg_rsp_o[39]}}
  {output 1381 {dbg_rsp_o[1]}}
  {output 1388 {dbg_rsp_o[38]}}
  {output 1408 {update_o[83]}}
  {output 1420 {update_o[84]}}
  {output 1422 {update_o[82]}}
  {output 1424 {update_o[12]}}
  {output 1433 {dbg_rsp_o[0]}}
  {output 1436 {update_o[85]}}
  {output 1469 {lsu_commit_o[0]}}
  {output 1573 {redirect_w_o[35]}}
  {output 1576 {redirect_w_o[33]}}
  {output 1577 {lsu_req_o[75]}}
  {output 1578 {redirect_w_o[32]}}
  {output 1580 {redirect_x_o[32]}}
  {output 1581 {redirect_w_o[34]}}
  {output 1583 {redirect_x_o[34]}}
  {output 1585 {lsu_req_o[72] lsu_req_o[74]}}
  {output 1586 {redirect_x_o[35]}}
  {output 1589 {redirect_x_o[33]}}
  {output 1590 {lsu_req_o[71] lsu_req_o[73]}}
  {output 1592 {lsu_commit_valid_o}}
  {output 1899 {fetch_en_o[0]}}
  {output 1906 {fetch_en_o[1]}}
}
dict set idscp_budgets idscp_dc_top {
  {input 0 {fill_rsp_i[67] fill_rsp_i[69] fill_rsp_i[70] fill_rsp_i[71] fill_rsp_i[72]
      fill_rsp_i[73] fill_rsp_i[74] fill_rsp_i[75] fill_rsp_i[76] fill_rsp_i[77]
      fw_window_i[13] fw_window_i[14] fw_window_i[15] fw_window_i[16] fw_window_i[17]
      fw_window_i[18] fw_window_i[19] fw_window_i[20] fw_window_i[21] fw_window_i[22]
      fw_window_i[23] fw_window_i[24] fw_window_i[25] fw_window_i[26] fw_window_i[27]
      fw_window_i[28] fw_window_i[29] fw_window_i[30] fw_window_i[31] fw_window_i[44]
      fw_window_i[45] fw_window_i[46] fw_window_i[47] fw_window_i[48] fw_window_i[49]
      fw_window_i[50] fw_window_i[51] fw_window_i[52] fw_window_i[53] fw_window_i[54]
      fw_window_i[55] fw_window_i[56] fw_window_i[57] fw_window_i[58] fw_window_i[59]
      fw_window_i[60] fw_window_i[61] fw_window_i[62] fw_window_i[63] lsu_commit_i[1]
      lsu_commit_i[2] lsu_commit_i[3] sb_rsp_i[0] sb_rsp_i[2] sb_rsp_i[3] sb_rsp_i[4]
      sb_rsp_i[5] sb_rsp_i[6] sb_rsp_i[7] sb_rsp_i[8] sb_rsp_i[9] sb_rsp_i[10] sb_rsp_i[11]
      sb_rsp_i[12] sb_rsp_i[13] sb_rsp_i[14] sb_rsp_i[15] sb_rsp_i[16] sb_rsp_i[17]
      sb_rsp_i[18] sb_rsp_i[19] sb_rsp_i[20] sb_rsp_i[21] sb_rsp_i[22] sb_rsp_i[23]
      sb_rsp_i[24] sb_rsp_i[25] sb_rsp_i[26] sb_rsp_i[27] sb_rsp_i[28] sb_rsp_i[29]
      sb_rsp_i[30] sb_rsp_i[31] sb_rsp_i[32] sb_rsp_i[33] sb_rsp_i[34] sb_rsp_i[35]
      sb_rsp_i[36] sb_rsp_i[37] sb_rsp_i[38] sb_rsp_i[39] sb_rsp_i[40] sb_rsp_i[41]
      sb_rsp_i[42] sb_rsp_i[43] sb_rsp_i[44] sb_rsp_i[45] sb_rsp_i[46] sb_rsp_i[47]
      sb_rsp_i[48] sb_rsp_i[49] sb_rsp_i[50] sb_rsp_i[51] sb_rsp_i[52] sb_rsp_i[53]
      sb_rsp_i[54] sb_rsp_i[55] sb_rsp_i[56] sb_rsp_i[57] sb_rsp_i[58] sb_rsp_i[59]
      sb_rsp_i[60] sb_rsp_i[61] sb_rsp_i[62] sb_rsp_i[63] sb_rsp_i[64] sb_rsp_i[65]
      sb_rsp_i[66] sb_rsp_i[67] sb_rsp_i[75] sb_rsp_i[76] sb_rsp_i[77] seg_attr_i[3]
      seg_attr_i[4] seg_attr_i[5] seg_attr_i[6] seg_attr_i[7] seg_attr_i[8] seg_attr_i[9]
      seg_attr_i[10] seg_attr_i[11] seg_attr_i[12] seg_attr_i[13] seg_attr_i[14] seg_attr_i[18]
      seg_attr_i[19] seg_attr_i[20] seg_attr_i[21] seg_attr_i[22] seg_attr_i[23] seg_attr_i[24]
      seg_attr_i[25] seg_attr_i[26] seg_attr_i[27] seg_attr_i[28] seg_attr_i[29] seg_attr_i[33]
      seg_attr_i[34] seg_attr_i[35] seg_attr_i[36] seg_attr_i[37] seg_attr_i[38] seg_attr_i[39]
      seg_attr_i[40] seg_attr_i[41] seg_attr_i[42] seg_attr_i[43] seg_attr_i[44] seg_attr_i[48]
      seg_attr_i[49] seg_attr_i[50] seg_attr_i[51] seg_attr_i[52] seg_attr_i[53] seg_attr_i[54]
      seg_attr_i[55] seg_attr_i[56] seg_attr_i[57] seg_attr_i[58] seg_attr_i[59] seg_attr_i[63]
      seg_attr_i[64] seg_attr_i[65] seg_attr_i[66] seg_attr_i[67] seg_attr_i[68] seg_attr_i[69]
      seg_attr_i[70] seg_attr_i[71] seg_attr_i[72] seg_attr_i[73] seg_attr_i[74] seg_attr_i[78]
      seg_attr_i[79] seg_attr_i[80] seg_attr_i[81] seg_attr_i[82] seg_attr_i[83] seg_attr_i[84]
      seg_attr_i[85] seg_attr_i[86] seg_attr_i[87] seg_attr_i[88] seg_attr_i[89] seg_attr_i[93]
      seg_attr_i[94] seg_attr_i[95] seg_attr_i[96] seg_attr_i[97] seg_attr_i[98] seg_attr_i[99]
      seg_attr_i[100] seg_attr_i[101] seg_attr_i[102] seg_attr_i[103] seg_attr_i[104]
      seg_attr_i[108] seg_attr_i[109] seg_attr_i[110] seg_attr_i[111] seg_attr_i[112]
      seg_attr_i[113] seg_attr_i[114] seg_attr_i[115] seg_attr_i[116] seg_attr_i[117]
      seg_attr_i[118] seg_attr_i[119] seg_attr_i[123] seg_attr_i[124] seg_attr_i[125]
      seg_attr_i[126] seg_attr_i[127] seg_attr_i[128] seg_attr_i[129] seg_attr_i[130]
      seg_attr_i[131] seg_attr_i[132] seg_attr_i[133] seg_attr_i[134] seg_attr_i[138]
      seg_attr_i[139] seg_attr_i[140] seg_attr_i[141] seg_attr_i[142] seg_attr_i[143]
      seg_attr_i[144] seg_attr_i[145] seg_attr_i[146] seg_attr_i[147] seg_attr_i[148]
      seg_attr_i[149] seg_attr_i[153] seg_attr_i[154] seg_attr_i[155] seg_attr_i[156]
      seg_attr_i[157] seg_attr_i[158] seg_attr_i[159] seg_attr_i[160] seg_attr_i[161]
      seg_attr_i[162] seg_attr_i[163] seg_attr_i[164] seg_attr_i[168] seg_attr_i[169]
      seg_attr_i[170] seg_attr_i[171] seg_attr_i[172] seg_attr_i[173] seg_attr_i[174]
      seg_attr_i[175] seg_attr_i[176] seg_attr_i[177] seg_attr_i[178] seg_attr_i[179]
      seg_attr_i[183] seg_attr_i[184] seg_attr_i[185] seg_attr_i[186] seg_attr_i[187]
      seg_attr_i[188] seg_attr_i[189] seg_attr_i[190] seg_attr_i[191] seg_attr_i[192]
      seg_attr_i[193] seg_attr_i[194] seg_attr_i[198] seg_attr_i[199] seg_attr_i[200]
      seg_attr_i[201] seg_attr_i[202] seg_attr_i[203] seg_attr_i[204] seg_attr_i[205]
      seg_attr_i[206] seg_attr_i[207] seg_attr_i[208] seg_attr_i[209] seg_attr_i[213]
      seg_attr_i[214] seg_attr_i[215] seg_attr_i[216] seg_attr_i[217] seg_attr_i[218]
      seg_attr_i[219] seg_attr_i[220] seg_attr_i[221] seg_attr_i[222] seg_attr_i[223]
      seg_attr_i[224] seg_attr_i[228] seg_attr_i[229] seg_attr_i[230] seg_attr_i[231]
      seg_attr_i[232] seg_attr_i[233] seg_attr_i[234] seg_attr_i[235] seg_attr_i[236]
      seg_attr_i[237] seg_attr_i[238] seg_attr_i[239] unc_rsp_i[2] unc_rsp_i[67] unc_rsp_i[68]
      unc_rsp_i[69] unc_rsp_i[70] unc_rsp_i[71] unc_rsp_i[75] unc_rsp_i[76] unc_rsp_i[77]}}
  {input 324 {seg_attr_i[45] seg_attr_i[47]}}
  {input 325 {seg_attr_i[77]}}
  {input 326 {seg_attr_i[0] seg_attr_i[2] seg_attr_i[90] seg_attr_i[92] seg_attr_i[210]
      seg_attr_i[212]}}
  {input 327 {seg_attr_i[227]}}
  {input 328 {seg_attr_i[137] seg_attr_i[182]}}
  {input 329 {seg_attr_i[32] seg_attr_i[75]}}
  {input 331 {seg_attr_i[107]}}
  {input 332 {seg_attr_i[62] seg_attr_i[197]}}
  {input 333 {seg_attr_i[165] seg_attr_i[167]}}
  {input 334 {seg_attr_i[17]}}
  {input 335 {seg_attr_i[152]}}
  {input 336 {seg_attr_i[120] seg_attr_i[122]}}
  {input 337 {seg_attr_i[195]}}
  {input 341 {seg_attr_i[180]}}
  {input 342 {seg_attr_i[135] seg_attr_i[225]}}
  {input 343 {seg_attr_i[30]}}
  {input 345 {seg_attr_i[60] seg_attr_i[105]}}
  {input 349 {seg_attr_i[15]}}
  {input 351 {seg_attr_i[150]}}
  {input 464 {tcm_rsp_i[5] tcm_rsp_i[6]}}
  {input 504 {restart_i[1]}}
  {input 515 {restart_i[0]}}
  {input 585 {epoch_i[3]}}
  {input 589 {epoch_i[0]}}
  {input 590 {epoch_i[1]}}
  {input 591 {epoch_i[2]}}
  {input 598 {tcm_rsp_i[54] tcm_rsp_i[62]}}
  {input 599 {tcm_rsp_i[22] tcm_rsp_i[30] tcm_rsp_i[46]}}
  {input 600 {tcm_rsp_i[14]}}
  {input 605 {tcm_rsp_i[38]}}
  {input 609 {tcm_rsp_i[70]}}
  {input 670 {tcm_rsp_i[47] tcm_rsp_i[55]}}
  {input 671 {tcm_rsp_i[15] tcm_rsp_i[16] tcm_rsp_i[23] tcm_rsp_i[39] tcm_rsp_i[48]
      tcm_rsp_i[49] tcm_rsp_i[50] tcm_rsp_i[52] tcm_rsp_i[53] tcm_rsp_i[56] tcm_rsp_i[57]
      tcm_rsp_i[58] tcm_rsp_i[63]}}
  {input 672 {tcm_rsp_i[7] tcm_rsp_i[17] tcm_rsp_i[18] tcm_rsp_i[19] tcm_rsp_i[20]
      tcm_rsp_i[21] tcm_rsp_i[24] tcm_rsp_i[25] tcm_rsp_i[40] tcm_rsp_i[41] tcm_rsp_i[42]
      tcm_rsp_i[44] tcm_rsp_i[51] tcm_rsp_i[60] tcm_rsp_i[61] tcm_rsp_i[64]}}
  {input 673 {tcm_rsp_i[8] tcm_rsp_i[9] tcm_rsp_i[10] tcm_rsp_i[12] tcm_rsp_i[26] tcm_rsp_i[27]
      tcm_rsp_i[28] tcm_rsp_i[29] tcm_rsp_i[31] tcm_rsp_i[43] tcm_rsp_i[45] tcm_rsp_i[59]}}
  {input 674 {tcm_rsp_i[11] tcm_rsp_i[13] tcm_rsp_i[32] tcm_rsp_i[65] tcm_rsp_i[66]
      tcm_rsp_i[67] tcm_rsp_i[68] tcm_rsp_i[69]}}
  {input 676 {tcm_rsp_i[33] tcm_rsp_i[34] tcm_rsp_i[35] tcm_rsp_i[36] tcm_rsp_i[37]}}
  {input 717 {fw_window_i[35]}}
  {input 720 {fw_window_i[36]}}
  {input 722 {fw_window_i[34]}}
  {input 737 {fw_window_i[39]}}
  {input 740 {fw_window_i[38]}}
  {input 743 {fw_window_i[37]}}
  {input 746 {fw_window_i[32]}}
  {input 747 {fw_window_i[42] fw_window_i[43]}}
  {input 748 {fw_window_i[33]}}
  {input 759 {fw_window_i[40]}}
  {input 763 {fw_window_i[41]}}
  {input 788 {fw_window_i[0]}}
  {input 791 {fw_window_i[1]}}
  {input 806 {fw_window_i[6]}}
  {input 832 {fw_window_i[12]}}
  {input 847 {fw_window_i[3]}}
  {input 850 {fw_window_i[5]}}
  {input 860 {fw_window_i[2]}}
  {input 864 {fw_window_i[4]}}
  {input 881 {fw_window_i[10] fw_window_i[11]}}
  {input 891 {fw_window_i[7] fw_window_i[9] seg_attr_i[46]}}
  {input 892 {seg_attr_i[1] seg_attr_i[76] seg_attr_i[91] seg_attr_i[166] seg_attr_i[196]}}
  {input 893 {seg_attr_i[121] seg_attr_i[211]}}
  {input 895 {seg_attr_i[31] seg_attr_i[106]}}
  {input 896 {seg_attr_i[16] seg_attr_i[61] seg_attr_i[136] seg_attr_i[151] seg_attr_i[226]}}
  {input 897 {seg_attr_i[181]}}
  {input 908 {lsu_commit_valid_i}}
  {input 910 {lsu_req_i[71] lsu_req_i[73]}}
  {input 915 {lsu_req_i[72] lsu_req_i[74]}}
  {input 923 {lsu_req_i[75]}}
  {input 932 {fw_window_i[8]}}
  {input 965 {tcm_rsp_i[0] tcm_rsp_i[2]}}
  {input 966 {tcm_rsp_i[1]}}
  {input 975 {fill_rsp_i[68]}}
  {input 977 {tcm_rsp_i[3]}}
  {input 981 {tcm_rsp_valid_i}}
  {input 983 {rb_rsp_valid_i}}
  {input 1003 {fp_rsp_valid_i}}
  {input 1006 {dc_enable_i fp_rsp_i[34]}}
  {input 1008 {fp_rsp_i[35]}}
  {input 1018 {fp_rsp_i[33]}}
  {input 1030 {unc_rsp_valid_i}}
  {input 1031 {lsu_commit_i[0]}}
  {input 1039 {dc_invalidate_i}}
  {input 1046 {unc_rsp_i[73] unc_rsp_i[74]}}
  {input 1056 {unc_rsp_i[72]}}
  {input 1072 {rb_rsp_i[16] rb_rsp_i[24]}}
  {input 1079 {inj_data_i[6]}}
  {input 1081 {inj_data_i[5]}}
  {input 1082 {inj_data_i[11] inj_data_i[12]}}
  {input 1084 {rb_req_ready_i}}
  {input 1086 {inj_data_i[13]}}
  {input 1088 {inj_data_i[4]}}
  {input 1089 {fill_rsp_valid_i inj_data_i[9]}}
  {input 1090 {inj_data_i[14]}}
  {input 1093 {rb_rsp_i[8]}}
  {input 1096 {inj_data_i[0]}}
  {input 1098 {rb_rsp_i[32]}}
  {input 1104 {inj_data_i[7]}}
  {input 1112 {rb_rsp_i[17] rb_rsp_i[25]}}
  {input 1117 {fp_rsp_i[24] inj_data_i[8]}}
  {input 1119 {fp_rsp_i[16]}}
  {input 1120 {inj_data_i[3]}}
  {input 1123 {inj_data_i[1] inj_data_i[2] inj_data_i[10] rb_rsp_i[1]}}
  {input 1124 {rb_rsp_i[13]}}
  {input 1125 {rb_rsp_i[19]}}
  {input 1127 {rb_rsp_i[18] rb_rsp_i[21] rb_rsp_i[28]}}
  {input 1128 {inj_data_i[15]}}
  {input 1129 {prefetch_enable_i}}
  {input 1130 {rb_rsp_i[22]}}
  {input 1131 {fill_rsp_i[0] fill_rsp_i[1] rb_rsp_i[20] rb_rsp_i[23]}}
  {input 1135 {fp_rsp_i[8] rb_rsp_i[31]}}
  {input 1136 {rb_rsp_i[9] rb_rsp_i[27] rb_rsp_i[29] rb_rsp_i[30]}}
  {input 1137 {rb_rsp_i[7]}}
  {input 1139 {fill_rsp_i[7]}}
  {input 1141 {rb_rsp_i[26]}}
  {input 1145 {fp_rsp_i[32]}}
  {input 1149 {rb_rsp_i[11] rb_rsp_i[12] rb_rsp_i[15] unc_rsp_i[18]}}
  {input 1150 {fill_rsp_i[31]}}
  {input 1151 {fill_rsp_i[25] rb_rsp_i[3] rb_rsp_i[4] rb_rsp_i[5]}}
  {input 1152 {unc_rsp_i[26]}}
  {input 1153 {unc_rsp_i[10]}}
  {input 1155 {fill_rsp_i[9] fp_rsp_i[25]}}
  {input 1156 {fill_rsp_i[2] fp_rsp_i[17]}}
  {input 1158 {rb_rsp_i[14]}}
  {input 1161 {fp_rsp_i[9] unc_rsp_i[50]}}
  {input 1162 {rb_rsp_i[10]}}
  {input 1164 {rb_rsp_i[6]}}
  {input 1165 {fill_rsp_i[11] fill_rsp_i[13]}}
  {input 1166 {fill_rsp_i[3] fill_rsp_i[6] fill_rsp_i[8] fill_rsp_i[12] unc_rsp_i[42]}}
  {input 1167 {fill_rsp_i[14] fp_rsp_i[1] inj_tag_i[15] unc_rsp_i[58]}}
  {input 1168 {fill_rsp_i[5] fill_rsp_i[10] fill_rsp_i[35]}}
  {input 1169 {fp_rsp_i[19]}}
  {input 1170 {fp_rsp_i[21] fp_rsp_i[28]}}
  {input 1171 {fp_rsp_i[18]}}
  {input 1172 {inj_tag_i[3]}}
  {input 1174 {fp_rsp_i[20] fp_rsp_i[22] fp_rsp_i[23]}}
  {input 1175 {fill_rsp_i[21] fill_rsp_i[27] fill_rsp_i[34] fp_rsp_i[13]}}
  {input 1176 {fill_rsp_i[18] fill_rsp_i[42]}}
  {input 1177 {fill_rsp_i[23] fill_rsp_i[29] fill_rsp_i[32] fill_rsp_i[33] inj_tag_i[12]}}
  {input 1178 {fill_rsp_i[20] fill_rsp_i[26] inj_tag_i[11] rb_rsp_i[2]}}
  {input 1179 {fill_rsp_i[28] fp_rsp_i[3] fp_rsp_i[27] fp_rsp_i[29] fp_rsp_i[30] fp_rsp_i[31]
      inj_tag_i[5] inj_tag_i[6] inj_tag_i[13]}}
  {input 1180 {fp_rsp_i[11] fp_rsp_i[12] fp_rsp_i[15] inj_tag_i[4] inj_tag_i[8]}}
  {input 1181 {fill_rsp_i[15] fill_rsp_i[24] fill_rsp_i[30] fp_rsp_i[7]}}
  {input 1182 {fill_rsp_i[40] fp_rsp_i[4] fp_rsp_i[5] unc_rsp_i[34] unc_rsp_i[35]}}
  {input 1183 {fill_rsp_i[16] fill_rsp_i[17] fill_rsp_i[19] fill_rsp_i[41]}}
  {input 1185 {fp_rsp_i[26] unc_rsp_i[11]}}
  {input 1186 {fill_rsp_i[4] fill_rsp_i[50] rb_rsp_i[0]}}
  {input 1188 {inj_tag_i[7]}}
  {input 1189 {fill_rsp_i[54] tcm_rsp_i[4]}}
  {input 1190 {inj_tag_i[0]}}
  {input 1192 {fill_rsp_i[22] unc_rsp_i[66]}}
  {input 1193 {fill_rsp_i[58] fp_rsp_i[10] inj_tag_i[1] inj_tag_i[14]}}
  {input 1194 {fill_rsp_i[36] fill_rsp_i[62] unc_rsp_i[19]}}
  {input 1195 {ctq_peek_i[132] unc_rsp_i[21] unc_rsp_i[27]}}
  {input 1196 {unc_rsp_i[3]}}
  {input 1197 {inj_tag_i[2] unc_rsp_i[43]}}
  {input 1198 {fp_rsp_i[14] unc_rsp_i[13] unc_rsp_i[14] unc_rsp_i[15] unc_rsp_i[17]}}
  {input 1200 {unc_rsp_i[7] unc_rsp_i[9]}}
  {input 1201 {fill_rsp_i[39] fill_rsp_i[45] inj_tag_i[9] inj_tag_i[10] unc_rsp_i[5]
      unc_rsp_i[6]}}
  {input 1202 {fill_rsp_i[46]}}
  {input 1203 {fill_rsp_i[66] unc_rsp_i[20]}}
  {input 1204 {unc_rsp_i[23] unc_rsp_i[32]}}
  {input 1205 {fill_rsp_i[55] unc_rsp_i[51] unc_rsp_i[59]}}
  {input 1206 {fill_rsp_i[44] fill_rsp_i[52]}}
  {input 1207 {fill_rsp_i[38] fill_rsp_i[43] fill_rsp_i[49] unc_rsp_i[53]}}
  {input 1208 {fp_rsp_i[6]}}
  {input 1209 {fp_rsp_i[2]}}
  {input 1210 {fill_rsp_i[37] fill_rsp_i[47] unc_rsp_i[30] unc_rsp_i[45] unc_rsp_i[46]
      unc_rsp_i[47] unc_rsp_i[49]}}
  {input 1211 {unc_rsp_i[12] unc_rsp_i[16]}}
  {input 1212 {unc_rsp_i[37] unc_rsp_i[38] unc_rsp_i[39] unc_rsp_i[41]}}
  {input 1213 {unc_rsp_i[24]}}
  {input 1214 {unc_rsp_i[0] unc_rsp_i[1] unc_rsp_i[22] unc_rsp_i[25] unc_rsp_i[36]}}
  {input 1215 {fill_rsp_i[57] unc_rsp_i[52]}}
  {input 1216 {fill_rsp_i[59] fill_rsp_i[64]}}
  {input 1217 {fill_rsp_i[65]}}
  {input 1218 {fill_rsp_i[60] unc_rsp_i[33]}}
  {input 1219 {fill_rsp_i[48] fill_rsp_i[53] unc_rsp_i[29] unc_rsp_i[31]}}
  {input 1220 {unc_rsp_i[55] unc_rsp_i[62]}}
  {input 1222 {fill_rsp_i[51] fill_rsp_i[63]}}
  {input 1223 {fill_rsp_i[61] unc_rsp_i[44] unc_rsp_i[48]}}
  {input 1224 {ctq_peek_i[65] unc_rsp_i[28] unc_rsp_i[54] unc_rsp_i[56] unc_rsp_i[57]}}
  {input 1227 {unc_rsp_i[8]}}
  {input 1228 {unc_rsp_i[4]}}
  {input 1229 {ctq_peek_i[66] unc_rsp_i[61] unc_rsp_i[63] unc_rsp_i[65]}}
  {input 1230 {ctq_peek_i[133] unc_rsp_i[64]}}
  {input 1234 {unc_rsp_i[60]}}
  {input 1238 {fp_rsp_i[0]}}
  {input 1239 {unc_rsp_i[40]}}
  {input 1240 {fill_rsp_i[56]}}
  {input 1257 {ctq_peek_i[64] ctq_peek_i[131]}}
  {input 1270 {lsu_req_i[68]}}
  {input 1271 {lsu_req_i[0] lsu_req_i[1] lsu_req_i[2] lsu_req_i[3]}}
  {input 1273 {lsu_req_i[76]}}
  {input 1282 {lsu_req_i[77]}}
  {input 1287 {ctq_peek_i[63]}}
  {input 1303 {ctq_peek_i[31] ctq_peek_i[34] lsu_req_i[58] lsu_req_i[62]}}
  {input 1304 {ctq_peek_i[35]}}
  {input 1305 {lsu_req_i[57] lsu_req_i[64] sb_rsp_valid_i}}
  {input 1306 {ctq_peek_i[32] ctq_peek_i[33]}}
  {input 1308 {ctq_peek_i[130] lsu_req_i[61]}}
  {input 1310 {ctq_peek_i[36] ctq_peek_i[46] ctq_peek_i[52] ctq_peek_i[53] ctq_peek_i[54]
      ctq_peek_i[55] ctq_peek_i[56] ctq_peek_i[61]}}
  {input 1311 {ctq_peek_i[29]}}
  {input 1312 {ctq_peek_i[37] ctq_peek_i[38] ctq_peek_i[39] ctq_peek_i[40] ctq_peek_i[41]
      ctq_peek_i[42] ctq_peek_i[43] ctq_peek_i[44] ctq_peek_i[45] ctq_peek_i[47] ctq_peek_i[48]
      ctq_peek_i[49] ctq_peek_i[50] ctq_peek_i[51] ctq_peek_i[57] ctq_peek_i[58] ctq_peek_i[59]
      ctq_peek_i[60] ctq_peek_i[62]}}
  {input 1313 {ctq_peek_i[30]}}
  {input 1318 {lsu_req_i[60]}}
  {input 1320 {ctq_peek_i[23] ctq_peek_i[24]}}
  {input 1321 {ctq_peek_i[98]}}
  {input 1323 {ctq_peek_i[25] ctq_peek_i[26] ctq_peek_i[27] ctq_peek_i[28]}}
  {input 1325 {ctq_peek_i[101] ctq_peek_i[102]}}
  {input 1326 {ctq_peek_i[3] ctq_peek_i[4] ctq_peek_i[14] ctq_peek_i[20] ctq_peek_i[21]
      ctq_peek_i[22]}}
  {input 1327 {ctq_peek_i[2] ctq_peek_i[99] ctq_peek_i[100] lsu_req_i[65]}}
  {input 1328 {ctq_peek_i[96]}}
  {input 1329 {ctq_peek_i[0] ctq_peek_i[1] ctq_peek_i[5] ctq_peek_i[6] ctq_peek_i[7]
      ctq_peek_i[10] ctq_peek_i[11] ctq_peek_i[12] ctq_peek_i[13] ctq_peek_i[15] ctq_peek_i[16]
      ctq_peek_i[17] ctq_peek_i[18] ctq_peek_i[19] lsu_req_i[38]}}
  {input 1330 {ctq_peek_i[8] ctq_peek_i[9] ctq_peek_i[97]}}
  {input 1331 {ctq_peek_i[103] ctq_peek_i[113] ctq_peek_i[119] ctq_peek_i[120] ctq_peek_i[121]
      ctq_peek_i[122] ctq_peek_i[123] ctq_peek_i[128]}}
  {input 1332 {sb_rsp_i[73]}}
  {input 1333 {sb_rsp_i[1] sb_rsp_i[68] sb_rsp_i[69] sb_rsp_i[70] sb_rsp_i[71] sb_rsp_i[72]
      sb_rsp_i[74]}}
  {input 1334 {ctq_peek_i[104] ctq_peek_i[105] ctq_peek_i[106] ctq_peek_i[107] ctq_peek_i[108]
      ctq_peek_i[109] ctq_peek_i[110] ctq_peek_i[111] ctq_peek_i[112] ctq_peek_i[114]
      ctq_peek_i[115] ctq_peek_i[116] ctq_peek_i[117] ctq_peek_i[118] ctq_peek_i[124]
      ctq_peek_i[125] ctq_peek_i[126] ctq_peek_i[127] ctq_peek_i[129] lsu_req_i[66]}}
  {input 1337 {ctq_peek_i[90] ctq_peek_i[91] lsu_req_i[63]}}
  {input 1340 {ctq_peek_i[92] ctq_peek_i[93] ctq_peek_i[94] ctq_peek_i[95]}}
  {input 1343 {ctq_peek_i[70] ctq_peek_i[71] ctq_peek_i[81] ctq_peek_i[87] ctq_peek_i[88]
      ctq_peek_i[89]}}
  {input 1344 {ctq_peek_i[69]}}
  {input 1346 {ctq_peek_i[67] ctq_peek_i[68] ctq_peek_i[72] ctq_peek_i[73] ctq_peek_i[74]
      ctq_peek_i[77] ctq_peek_i[78] ctq_peek_i[79] ctq_peek_i[80] ctq_peek_i[82] ctq_peek_i[83]
      ctq_peek_i[84] ctq_peek_i[85] ctq_peek_i[86] lsu_req_i[59]}}
  {input 1347 {ctq_peek_i[75] ctq_peek_i[76]}}
  {input 1366 {lsu_req_i[69] lsu_req_i[70]}}
  {input 1378 {lsu_req_i[67]}}
  {input 1398 {lsu_req_valid_i}}
  {input 1403 {lsu_req_i[41]}}
  {input 1419 {lsu_req_i[43]}}
  {input 1426 {lsu_req_i[42]}}
  {input 1450 {lsu_req_i[16]}}
  {input 1452 {fp_req_ready_i}}
  {input 1457 {lsu_req_i[29]}}
  {input 1459 {lsu_req_i[32]}}
  {input 1462 {lsu_req_i[17] lsu_req_i[36]}}
  {input 1463 {lsu_req_i[8] lsu_req_i[44]}}
  {input 1464 {lsu_req_i[5]}}
  {input 1465 {lsu_req_i[14]}}
  {input 1467 {lsu_req_i[31]}}
  {input 1470 {lsu_req_i[12]}}
  {input 1472 {lsu_req_i[35]}}
  {input 1474 {ic_invalidate_busy_i lsu_req_i[18] lsu_req_i[19] lsu_req_i[26]}}
  {input 1475 {lsu_req_i[13] lsu_req_i[30]}}
  {input 1478 {lsu_req_i[34]}}
  {input 1480 {lsu_req_i[45]}}
  {input 1488 {lsu_req_i[24]}}
  {input 1493 {lsu_req_i[4]}}
  {input 1498 {lsu_req_i[25]}}
  {input 1499 {lsu_req_i[27] lsu_req_i[28] lsu_req_i[33]}}
  {input 1504 {lsu_req_i[15]}}
  {input 1507 {lsu_req_i[37]}}
  {input 1514 {lsu_req_i[21]}}
  {input 1517 {lsu_req_i[9] lsu_req_i[23]}}
  {input 1518 {lsu_req_i[6]}}
  {input 1519 {lsu_cpl_ready_i}}
  {input 1520 {lsu_req_i[20]}}
  {input 1526 {lsu_req_i[7] lsu_req_i[10] lsu_req_i[11]}}
  {input 1536 {lsu_req_i[40]}}
  {input 1544 {lsu_req_i[22]}}
  {input 1546 {lsu_req_i[39]}}
  {input 1576 {lsu_req_slot_i}}
  {input 1588 {lsu_req_i[46]}}
  {input 1610 {lsu_req_i[47]}}
  {input 1618 {lsu_req_i[50]}}
  {input 1621 {lsu_req_i[54]}}
  {input 1629 {lsu_req_i[48]}}
  {input 1631 {lsu_req_i[49]}}
  {input 1635 {lsu_req_i[53]}}
  {input 1643 {lsu_req_i[52]}}
  {input 1648 {lsu_req_i[51]}}
  {input 1657 {lsu_req_i[55] tcm_req_ready_i}}
  {input 1664 {lsu_req_i[56]}}
  {input 1823 {unc_req_ready_i}}
  {input 1863 {hart_flush_i[0]}}
  {input 1878 {hart_flush_i[1]}}
  {input 1948 {sb_req_ready_i}}
  {input 2048 {fill_req_ready_i}}
  {output 0 {err_o[7] err_o[8] err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14]
      err_o[15] err_o[55] err_o[56] err_o[57] err_upd_o[7] err_upd_o[8] err_upd_o[9]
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
      fill_req_o[79] fill_req_o[80] fill_req_o[111] fill_req_o[117] fill_req_o[118]
      fill_req_o[119] fp_req_o[0] fp_req_o[1] fp_req_o[2] fp_req_o[3] fp_req_o[4] fp_req_o[5]
      fp_req_o[6] fp_req_o[7] fp_req_o[8] fp_req_o[9] fp_req_o[10] fp_req_o[11] fp_req_o[12]
      fp_req_o[13] fp_req_o[14] fp_req_o[15] fp_req_o[16] fp_req_o[17] fp_req_o[18]
      fp_req_o[19] fp_req_o[20] fp_req_o[21] fp_req_o[22] fp_req_o[23] fp_req_o[24]
      fp_req_o[25] fp_req_o[26] fp_req_o[27] fp_req_o[28] fp_req_o[29] fp_req_o[30]
      fp_req_o[31] fp_req_o[32] fp_req_o[33] fp_req_o[34] fp_req_o[35] fp_req_o[37]
      fp_req_o[38] fp_req_o[48] fp_req_o[49] fp_req_o[50] fp_req_o[51] fp_req_o[52]
      fp_req_o[53] fp_req_o[54] fp_req_o[55] fp_req_o[56] fp_req_o[57] fp_req_o[58]
      fp_req_o[59] fp_req_o[60] fp_req_o[61] fp_req_o[62] fp_req_o[63] fp_req_o[64]
      fp_req_o[65] fp_req_o[66] fp_req_o[67] fp_req_o[68] fp_req_o[72] fp_req_o[73] fw_err_o[0]
      fw_err_o[1] fw_err_o[2] fw_err_o[3] fw_err_o[4] fw_err_o[5] fw_err_o[6] fw_err_o[7]
      fw_err_o[8] fw_err_o[9] fw_err_o[10] fw_err_o[11] fw_err_o[12] fw_err_o[13] fw_err_o[14]
      fw_err_o[15] fw_err_o[51] fw_err_o[53] fw_err_o[54] fw_err_o[55] fw_err_o[57]
      lsu_rsp_o[39] lsu_rsp_o[40] lsu_rsp_o[41] rb_req_o[72] rb_req_o[73] sb_req_o[72]
      sb_req_o[73] sb_req_o[76] sb_req_o[77] sb_req_o[117] sb_req_o[118] sb_req_o[119]
      tcm_req_o[118] tcm_req_o[119] unc_req_o[0] unc_req_o[1] unc_req_o[2] unc_req_o[3]
      unc_req_o[4] unc_req_o[5] unc_req_o[6] unc_req_o[7] unc_req_o[8] unc_req_o[9]
      unc_req_o[10] unc_req_o[11] unc_req_o[12] unc_req_o[13] unc_req_o[14] unc_req_o[15]
      unc_req_o[16] unc_req_o[17] unc_req_o[18] unc_req_o[19] unc_req_o[20] unc_req_o[21]
      unc_req_o[22] unc_req_o[23] unc_req_o[24] unc_req_o[25] unc_req_o[26] unc_req_o[27]
      unc_req_o[28] unc_req_o[29] unc_req_o[30] unc_req_o[31] unc_req_o[32] unc_req_o[33]
      unc_req_o[34] unc_req_o[35] unc_req_o[36] unc_req_o[37] unc_req_o[38] unc_req_o[39]
      unc_req_o[40] unc_req_o[41] unc_req_o[42] unc_req_o[43] unc_req_o[44] unc_req_o[45]
      unc_req_o[46] unc_req_o[47] unc_req_o[48] unc_req_o[49] unc_req_o[50] unc_req_o[51]
      unc_req_o[52] unc_req_o[53] unc_req_o[54] unc_req_o[55] unc_req_o[56] unc_req_o[57]
      unc_req_o[58] unc_req_o[59] unc_req_o[60] unc_req_o[61] unc_req_o[62] unc_req_o[63]
      unc_req_o[64] unc_req_o[65] unc_req_o[66] unc_req_o[67] unc_req_o[68] unc_req_o[69]
      unc_req_o[70] unc_req_o[71] unc_req_o[72] unc_req_o[73] unc_req_o[76] unc_req_o[77]
      unc_req_o[110] unc_req_o[111] unc_req_o[117] unc_req_o[118] unc_req_o[119]}}
  {output 904 {lsu_rsp_o[24] lsu_rsp_o[26]}}
  {output 905 {lsu_rsp_o[14] lsu_rsp_o[15] lsu_rsp_o[17] lsu_rsp_o[23] lsu_rsp_o[25]
      lsu_rsp_o[27]}}
  {output 906 {lsu_rsp_o[16] lsu_rsp_o[18] lsu_rsp_o[28]}}
  {output 907 {lsu_rsp_o[12] lsu_rsp_o[19]}}
  {output 909 {lsu_rsp_o[22]}}
  {output 910 {lsu_rsp_o[13] lsu_rsp_o[21]}}
  {output 933 {lsu_rsp_o[7] lsu_rsp_o[9]}}
  {output 934 {lsu_rsp_o[8] lsu_rsp_o[10] lsu_rsp_o[11]}}
  {output 935 {lsu_rsp_o[32] lsu_rsp_o[34] lsu_rsp_o[36]}}
  {output 936 {lsu_rsp_o[30] lsu_rsp_o[31] lsu_rsp_o[33] lsu_rsp_o[35]}}
  {output 937 {lsu_rsp_o[6]}}
  {output 939 {lsu_rsp_o[5] lsu_rsp_o[29]}}
  {output 940 {lsu_rsp_o[20]}}
  {output 989 {sb_req_o[6]}}
  {output 1008 {sb_req_o[4] sb_req_o[5] sb_req_o[7]}}
  {output 1030 {sb_req_o[81] sb_req_o[82] sb_req_o[83] sb_req_o[84] sb_req_o[85] sb_req_o[86]
      sb_req_o[87] sb_req_o[88] sb_req_o[89] sb_req_o[90] sb_req_o[91] sb_req_o[92]
      sb_req_o[93] sb_req_o[94] sb_req_o[95] sb_req_o[96] sb_req_o[97] sb_req_o[98]
      sb_req_o[99] sb_req_o[100] sb_req_o[101] sb_req_o[102] sb_req_o[103] sb_req_o[104]
      sb_req_o[105]}}
  {output 1035 {sb_req_o[71]}}
  {output 1038 {sb_req_o[68] sb_req_o[69] sb_req_o[70] sb_req_o[74] sb_req_o[75]}}
  {output 1039 {sb_req_o[2] sb_req_o[31] sb_req_o[32] sb_req_o[33] sb_req_o[34] sb_req_o[35]
      sb_req_o[36] sb_req_o[37] sb_req_o[38] sb_req_o[39] sb_req_o[40] sb_req_o[41]
      sb_req_o[42] sb_req_o[43] sb_req_o[44] sb_req_o[45] sb_req_o[46] sb_req_o[47]
      sb_req_o[48] sb_req_o[49] sb_req_o[50] sb_req_o[51] sb_req_o[52] sb_req_o[53]
      sb_req_o[54] sb_req_o[55] sb_req_o[56] sb_req_o[57] sb_req_o[58] sb_req_o[59]
      sb_req_o[60] sb_req_o[61] sb_req_o[62] sb_req_o[63] sb_req_o[64] sb_req_o[65]
      sb_req_o[66] sb_req_o[67]}}
  {output 1042 {sb_req_o[3]}}
  {output 1045 {sb_req_o[8] sb_req_o[9] sb_req_o[10] sb_req_o[11] sb_req_o[12] sb_req_o[13]
      sb_req_o[14] sb_req_o[15] sb_req_o[16] sb_req_o[17] sb_req_o[18] sb_req_o[19]
      sb_req_o[20] sb_req_o[21] sb_req_o[22] sb_req_o[23] sb_req_o[24] sb_req_o[25]
      sb_req_o[26] sb_req_o[27] sb_req_o[28] sb_req_o[29] sb_req_o[30]}}
  {output 1059 {sb_req_o[79]}}
  {output 1061 {sb_req_o[78] sb_req_o[80]}}
  {output 1066 {sb_req_o[0]}}
  {output 1076 {sb_req_o[1]}}
  {output 1145 {lsu_rsp_o[4]}}
  {output 1152 {lsu_rsp_o[0]}}
  {output 1157 {ctq_pop_valid_o}}
  {output 1160 {lsu_rsp_o[1] lsu_rsp_o[3]}}
  {output 1166 {lsu_rsp_o[2]}}
  {output 1204 {fill_req_o[83] fill_req_o[84] fill_req_o[85] fill_req_o[86] fill_req_o[87]
      fill_req_o[88] fill_req_o[89] fill_req_o[90] fill_req_o[91] fill_req_o[92] fill_req_o[93]
      fill_req_o[94] fill_req_o[95] fill_req_o[96] fill_req_o[97] fill_req_o[98] fill_req_o[99]
      fill_req_o[100] fill_req_o[101] fill_req_o[102] fill_req_o[103] fill_req_o[104]
      fill_req_o[105]}}
  {output 1215 {err_o[54]}}
  {output 1217 {fill_req_o[81]}}
  {output 1219 {fw_err_o[56]}}
  {output 1220 {err_upd_o[54]}}
  {output 1223 {inj_tag_done_o}}
  {output 1225 {inj_data_done_o}}
  {output 1230 {fill_req_o[82]}}
  {output 1232 {err_o[53]}}
  {output 1234 {rb_req_o[0] rb_req_o[1] rb_req_o[2] rb_req_o[3] rb_req_o[4] rb_req_o[5]
      rb_req_o[6] rb_req_o[7] rb_req_o[8] rb_req_o[9] rb_req_o[10] rb_req_o[11] rb_req_o[12]
      rb_req_o[13] rb_req_o[14] rb_req_o[15] rb_req_o[16] rb_req_o[17] rb_req_o[18]
      rb_req_o[19] rb_req_o[20] rb_req_o[21] rb_req_o[22] rb_req_o[23] rb_req_o[24]
      rb_req_o[25] rb_req_o[26] rb_req_o[27] rb_req_o[28] rb_req_o[29] rb_req_o[30]
      rb_req_o[31] rb_req_o[32] rb_req_o[33] rb_req_o[34] rb_req_o[35] rb_req_o[36]
      rb_req_o[37] rb_req_o[38] rb_req_o[39] rb_req_o[40] rb_req_o[41] rb_req_o[42]
      rb_req_o[43] rb_req_o[44] rb_req_o[45] rb_req_o[46] rb_req_o[47] rb_req_o[48]
      rb_req_o[69] rb_req_o[70] rb_req_o[71] tcm_req_o[3]}}
  {output 1235 {tcm_req_o[0] tcm_req_o[1] tcm_req_o[2]}}
  {output 1238 {bus_err_irq_o[0] bus_err_irq_o[1] err_upd_o[53] fw_err_o[52]}}
  {output 1239 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[16]
      err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25]
      err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34]
      err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43]
      err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51] err_o[52]}}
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
  {output 1259 {unc_req_o[74] unc_req_o[75]}}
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
  {output 1283 {unc_req_o[78] unc_req_o[80] unc_req_o[81] unc_req_o[82] unc_req_o[83]
      unc_req_o[84] unc_req_o[85] unc_req_o[86] unc_req_o[87] unc_req_o[88] unc_req_o[89]
      unc_req_o[90] unc_req_o[91] unc_req_o[92] unc_req_o[93] unc_req_o[94] unc_req_o[95]
      unc_req_o[96] unc_req_o[97] unc_req_o[98] unc_req_o[99] unc_req_o[100] unc_req_o[101]
      unc_req_o[102] unc_req_o[103] unc_req_o[104] unc_req_o[105]}}
  {output 1295 {err_upd_o[58] fw_err_o[58] unc_req_o[79]}}
  {output 1299 {lsu_cpl_o[40]}}
  {output 1301 {lsu_cpl_o[39]}}
  {output 1303 {rb_req_valid_o}}
  {output 1305 {rb_req_o[53]}}
  {output 1307 {rb_req_o[54]}}
  {output 1308 {rb_req_o[52]}}
  {output 1314 {err_o[58]}}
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
  {output 1407 {idle_o[0]}}
  {output 1422 {idle_o[1]}}
  {output 1461 {tcm_req_o[35]}}
  {output 1470 {tcm_req_o[34]}}
  {output 1473 {tcm_req_o[67]}}
  {output 1476 {tcm_req_o[6]}}
  {output 1480 {tcm_req_o[32]}}
  {output 1482 {lsu_rsp_o[37]}}
  {output 1487 {tcm_req_o[38]}}
  {output 1490 {tcm_req_o[66]}}
  {output 1491 {tcm_req_o[64]}}
  {output 1492 {lsu_rsp_o[38]}}
  {output 1503 {sb_req_o[109]}}
  {output 1505 {tcm_req_o[30]}}
  {output 1506 {fp_req_valid_o tcm_req_o[17]}}
  {output 1508 {tcm_req_o[33]}}
  {output 1509 {lsu_req_ready_o}}
  {output 1511 {tcm_req_o[19]}}
  {output 1513 {tcm_req_o[18]}}
  {output 1515 {tcm_req_o[13]}}
  {output 1516 {tcm_req_o[21] tcm_req_o[62]}}
  {output 1517 {tcm_req_o[28] tcm_req_o[31] tcm_req_o[49]}}
  {output 1518 {tcm_req_o[12] tcm_req_o[29]}}
  {output 1519 {tcm_req_o[22] tcm_req_o[65]}}
  {output 1520 {tcm_req_o[15]}}
  {output 1522 {tcm_req_o[51]}}
  {output 1524 {tcm_req_o[9] tcm_req_o[23] tcm_req_o[25]}}
  {output 1525 {tcm_req_o[11] tcm_req_o[50]}}
  {output 1526 {tcm_req_o[45]}}
  {output 1527 {tcm_req_o[53]}}
  {output 1528 {tcm_req_o[60] tcm_req_o[63]}}
  {output 1529 {tcm_req_o[20] tcm_req_o[44] tcm_req_o[61]}}
  {output 1530 {tcm_req_o[5] tcm_req_o[54]}}
  {output 1531 {tcm_req_o[24] tcm_req_o[47]}}
  {output 1532 {fp_req_o[39]}}
  {output 1535 {tcm_req_o[41] tcm_req_o[55] tcm_req_o[57]}}
  {output 1536 {tcm_req_o[43]}}
  {output 1537 {sb_req_o[108] tcm_req_o[4]}}
  {output 1538 {sb_req_o[107]}}
  {output 1539 {fp_req_o[36] tcm_req_o[7]}}
  {output 1540 {fp_req_o[40] tcm_req_o[27] tcm_req_o[52]}}
  {output 1541 {tcm_req_o[10] tcm_req_o[14] tcm_req_o[37]}}
  {output 1542 {tcm_req_o[56]}}
  {output 1544 {fp_req_o[45]}}
  {output 1545 {fp_req_o[42] fp_req_o[47] tcm_req_o[8]}}
  {output 1548 {tcm_req_o[36]}}
  {output 1549 {tcm_req_o[16]}}
  {output 1550 {fp_req_o[43] fp_req_o[46] tcm_req_o[39]}}
  {output 1551 {fp_req_o[41] fp_req_o[44] sb_req_o[106] tcm_req_o[59]}}
  {output 1552 {tcm_req_o[42] tcm_req_o[46]}}
  {output 1556 {tcm_req_o[40]}}
  {output 1560 {tcm_req_o[48]}}
  {output 1563 {tcm_req_o[26]}}
  {output 1574 {tcm_req_o[58]}}
  {output 1617 {sb_req_o[116]}}
  {output 1619 {sb_req_o[113] sb_req_o[115]}}
  {output 1620 {sb_req_o[114]}}
  {output 1624 {sb_req_o[112]}}
  {output 1632 {ctq_pop_hart_o[0]}}
  {output 1645 {ctq_pop_hart_o[1]}}
  {output 1647 {sb_req_valid_o}}
  {output 1650 {ctq_pop_hart_o[2]}}
  {output 1651 {sb_req_o[110]}}
  {output 1656 {sb_req_o[111]}}
  {output 1738 {fill_req_o[108]}}
  {output 1739 {fill_req_o[107] fill_req_o[109]}}
  {output 1761 {fill_req_o[106]}}
  {output 1763 {ic_invalidate_o}}
  {output 1821 {fill_req_o[114]}}
  {output 1828 {fill_req_o[112]}}
  {output 1829 {fill_req_o[115]}}
  {output 1830 {fill_req_o[110]}}
  {output 1835 {fill_req_valid_o}}
  {output 1843 {unc_req_o[109]}}
  {output 1848 {unc_req_valid_o}}
  {output 1852 {fp_req_o[71]}}
  {output 1853 {unc_req_o[108]}}
  {output 1856 {fp_req_o[69]}}
  {output 1862 {fill_req_o[113] fill_req_o[116]}}
  {output 1865 {fp_req_o[70]}}
  {output 1873 {unc_req_o[107]}}
  {output 1881 {tcm_req_o[70]}}
  {output 1882 {tcm_req_o[68] tcm_req_o[69]}}
  {output 1884 {tcm_req_o[71]}}
  {output 1890 {unc_req_o[106]}}
  {output 1894 {tcm_req_valid_o}}
  {output 1899 {tcm_req_o[72] tcm_req_o[73] tcm_req_o[74]}}
  {output 1903 {tcm_req_o[75]}}
  {output 1914 {tcm_req_o[116]}}
  {output 1922 {tcm_req_o[115]}}
  {output 1923 {tcm_req_o[117]}}
  {output 1924 {lsu_cpl_valid_o}}
  {output 1934 {tcm_req_o[89]}}
  {output 1938 {tcm_req_o[79]}}
  {output 1939 {tcm_req_o[84] tcm_req_o[90]}}
  {output 1941 {tcm_req_o[83] tcm_req_o[103]}}
  {output 1944 {lsu_rsp_next_o}}
  {output 1946 {tcm_req_o[82]}}
  {output 1947 {tcm_req_o[88]}}
  {output 1948 {tcm_req_o[87]}}
  {output 1950 {tcm_req_o[86]}}
  {output 1951 {tcm_req_o[91]}}
  {output 1954 {tcm_req_o[76]}}
  {output 1955 {tcm_req_o[77] tcm_req_o[78]}}
  {output 1959 {tcm_req_o[112]}}
  {output 1961 {tcm_req_o[109] tcm_req_o[110]}}
  {output 1962 {tcm_req_o[107]}}
  {output 1964 {tcm_req_o[93]}}
  {output 1965 {lsu_rsp_valid_o tcm_req_o[92]}}
  {output 1967 {tcm_req_o[81]}}
  {output 1968 {tcm_req_o[80] tcm_req_o[85] unc_req_o[113]}}
  {output 1972 {lsu_cpl_o[38] tcm_req_o[108] unc_req_o[112] unc_req_o[116]}}
  {output 1973 {tcm_req_o[105] tcm_req_o[106] unc_req_o[115]}}
  {output 1974 {unc_req_o[114]}}
  {output 1976 {tcm_req_o[100]}}
  {output 1977 {tcm_req_o[96]}}
  {output 1978 {tcm_req_o[97] tcm_req_o[101]}}
  {output 1979 {tcm_req_o[95] tcm_req_o[98] tcm_req_o[102] tcm_req_o[111] tcm_req_o[114]}}
  {output 1980 {tcm_req_o[99] tcm_req_o[104] tcm_req_o[113]}}
  {output 1982 {tcm_req_o[94]}}
}
dict set idscp_budgets idscp_tcm_top {
  {input 0 {ccd_req_i[0] ccd_req_i[1] ccd_req_i[2] ccd_req_i[3] ccd_req_i[76] ccd_req_i[77]
      ccd_req_i[78] ccd_req_i[79] ccd_req_i[81] ccd_req_i[82] ccd_req_i[83] ccd_req_i[84]
      ccd_req_i[115] ccd_req_i[116] ccd_req_i[117] ccd_req_i[118] ccd_req_i[119] cci_req_i[0]
      cci_req_i[1] cci_req_i[2] cci_req_i[3] cci_req_i[4] cci_req_i[5] cci_req_i[6]
      cci_req_i[7] cci_req_i[8] cci_req_i[9] cci_req_i[10] cci_req_i[11] cci_req_i[12]
      cci_req_i[13] cci_req_i[14] cci_req_i[15] cci_req_i[16] cci_req_i[17] cci_req_i[18]
      cci_req_i[19] cci_req_i[20] cci_req_i[21] cci_req_i[22] cci_req_i[23] cci_req_i[24]
      cci_req_i[25] cci_req_i[26] cci_req_i[27] cci_req_i[28] cci_req_i[29] cci_req_i[30]
      cci_req_i[31] cci_req_i[32] cci_req_i[33] cci_req_i[34] cci_req_i[35] cci_req_i[36]
      cci_req_i[37] cci_req_i[38] cci_req_i[39] cci_req_i[40] cci_req_i[41] cci_req_i[42]
      cci_req_i[43] cci_req_i[44] cci_req_i[45] cci_req_i[46] cci_req_i[47] cci_req_i[48]
      cci_req_i[49] cci_req_i[50] cci_req_i[51] cci_req_i[52] cci_req_i[53] cci_req_i[54]
      cci_req_i[55] cci_req_i[56] cci_req_i[57] cci_req_i[58] cci_req_i[59] cci_req_i[60]
      cci_req_i[61] cci_req_i[62] cci_req_i[63] cci_req_i[64] cci_req_i[65] cci_req_i[66]
      cci_req_i[67] cci_req_i[68] cci_req_i[69] cci_req_i[70] cci_req_i[71] cci_req_i[72]
      cci_req_i[73] cci_req_i[74] cci_req_i[75] cci_req_i[76] cci_req_i[77] cci_req_i[78]
      cci_req_i[79] cci_req_i[80] cci_req_i[81] cci_req_i[82] cci_req_i[83] cci_req_i[84]
      cci_req_i[85] cci_req_i[115] cci_req_i[116] cci_req_i[117] cci_req_i[118] cci_req_i[119]
      cmpd_req_i[118] cmpd_req_i[119] cmpi_req_i[3] cmpi_req_i[4] cmpi_req_i[5] cmpi_req_i[6]
      cmpi_req_i[7] cmpi_req_i[8] cmpi_req_i[9] cmpi_req_i[10] cmpi_req_i[11] cmpi_req_i[12]
      cmpi_req_i[13] cmpi_req_i[14] cmpi_req_i[15] cmpi_req_i[16] cmpi_req_i[17] cmpi_req_i[18]
      cmpi_req_i[19] cmpi_req_i[20] cmpi_req_i[21] cmpi_req_i[22] cmpi_req_i[23] cmpi_req_i[24]
      cmpi_req_i[25] cmpi_req_i[26] cmpi_req_i[27] cmpi_req_i[28] cmpi_req_i[29] cmpi_req_i[30]
      cmpi_req_i[31] cmpi_req_i[32] cmpi_req_i[33] cmpi_req_i[34] cmpi_req_i[35] cmpi_req_i[36]
      cmpi_req_i[37] cmpi_req_i[38] cmpi_req_i[39] cmpi_req_i[40] cmpi_req_i[41] cmpi_req_i[42]
      cmpi_req_i[43] cmpi_req_i[44] cmpi_req_i[45] cmpi_req_i[46] cmpi_req_i[47] cmpi_req_i[48]
      cmpi_req_i[49] cmpi_req_i[50] cmpi_req_i[51] cmpi_req_i[52] cmpi_req_i[53] cmpi_req_i[54]
      cmpi_req_i[55] cmpi_req_i[56] cmpi_req_i[57] cmpi_req_i[58] cmpi_req_i[59] cmpi_req_i[60]
      cmpi_req_i[61] cmpi_req_i[62] cmpi_req_i[63] cmpi_req_i[64] cmpi_req_i[65] cmpi_req_i[66]
      cmpi_req_i[67] cmpi_req_i[68] cmpi_req_i[69] cmpi_req_i[70] cmpi_req_i[71] cmpi_req_i[72]
      cmpi_req_i[73] cmpi_req_i[74] cmpi_req_i[75] cmpi_req_i[76] cmpi_req_i[77] cmpi_req_i[78]
      cmpi_req_i[79] cmpi_req_i[80] cmpi_req_i[81] cmpi_req_i[82] cmpi_req_i[83] cmpi_req_i[84]
      cmpi_req_i[85] cmpi_req_i[118] cmpi_req_i[119] ext_req_i[83] ext_req_i[84] ext_req_i[118]
      ext_req_i[119] rb_req_i[13] rb_req_i[14] rb_req_i[15] rb_req_i[49] rb_req_i[50]
      rb_req_i[51] rb_req_i[52] rb_req_i[53] rb_req_i[54] rb_req_i[55] rb_req_i[56]
      rb_req_i[57] rb_req_i[58] rb_req_i[59] rb_req_i[60] rb_req_i[61] rb_req_i[62]
      rb_req_i[63] rb_req_i[64] rb_req_i[65] rb_req_i[66] rb_req_i[67] rb_req_i[68]
      rb_req_i[69] rb_req_i[70] rb_req_i[71]}}
  {input 518 {cmpd_req_i[94]}}
  {input 520 {cmpd_req_i[99] cmpd_req_i[104] cmpd_req_i[113]}}
  {input 521 {cmpd_req_i[95] cmpd_req_i[98] cmpd_req_i[102] cmpd_req_i[111] cmpd_req_i[114]}}
  {input 522 {cmpd_req_i[97] cmpd_req_i[101]}}
  {input 523 {cmpd_req_i[96]}}
  {input 524 {cmpd_req_i[100]}}
  {input 527 {cmpd_req_i[105] cmpd_req_i[106]}}
  {input 528 {cmpd_req_i[108]}}
  {input 532 {cmpd_req_i[80] cmpd_req_i[85]}}
  {input 533 {cmpd_req_i[81]}}
  {input 535 {cmpd_req_i[92]}}
  {input 536 {cmpd_req_i[93]}}
  {input 538 {cmpd_req_i[107]}}
  {input 539 {cmpd_req_i[109] cmpd_req_i[110]}}
  {input 541 {cmpd_req_i[112]}}
  {input 545 {cmpd_req_i[77] cmpd_req_i[78]}}
  {input 546 {cmpd_req_i[76]}}
  {input 549 {cmpd_req_i[91]}}
  {input 550 {cmpd_req_i[86]}}
  {input 552 {cmpd_req_i[87]}}
  {input 553 {cmpd_req_i[88]}}
  {input 554 {cmpd_req_i[82]}}
  {input 559 {cmpd_req_i[83] cmpd_req_i[103]}}
  {input 561 {cmpd_req_i[84] cmpd_req_i[90]}}
  {input 562 {cmpd_req_i[79]}}
  {input 566 {cmpd_req_i[89]}}
  {input 577 {cmpd_req_i[117]}}
  {input 578 {cmpd_req_i[115]}}
  {input 586 {cmpd_req_i[116]}}
  {input 597 {cmpd_req_i[75]}}
  {input 601 {cmpd_req_i[72] cmpd_req_i[73] cmpd_req_i[74]}}
  {input 606 {cmpd_req_valid_i}}
  {input 616 {cmpd_req_i[71]}}
  {input 618 {cmpd_req_i[68] cmpd_req_i[69]}}
  {input 619 {cmpd_req_i[70]}}
  {input 624 {cci_req_i[114]}}
  {input 628 {cci_req_i[97]}}
  {input 629 {ccd_req_i[114]}}
  {input 663 {ccd_req_i[111]}}
  {input 664 {ccd_req_i[96] ccd_req_i[99] ccd_req_i[102] ccd_req_i[104] cci_req_i[109]}}
  {input 665 {ccd_req_i[101] ccd_req_i[113]}}
  {input 678 {ccd_req_i[95] ccd_req_i[98] ccd_req_i[108]}}
  {input 679 {ccd_req_i[97] ccd_req_i[107] ccd_req_i[110]}}
  {input 680 {ccd_req_i[109]}}
  {input 681 {ccd_req_i[100]}}
  {input 683 {ccd_req_i[106] ccd_req_i[112]}}
  {input 684 {ccd_req_i[105]}}
  {input 691 {cci_req_i[106] cci_req_i[110]}}
  {input 695 {ccd_req_i[103]}}
  {input 697 {ccd_req_valid_i cci_req_i[113]}}
  {input 711 {cci_req_i[102]}}
  {input 736 {cci_req_i[112]}}
  {input 739 {cci_req_i[95]}}
  {input 740 {ccd_req_i[94] cci_req_i[98] cci_req_i[104]}}
  {input 749 {cci_req_i[107]}}
  {input 755 {cci_req_i[103]}}
  {input 756 {cci_req_i[96]}}
  {input 760 {cci_req_i[111]}}
  {input 768 {cci_req_i[101]}}
  {input 774 {cci_req_i[99]}}
  {input 777 {cci_req_i[108]}}
  {input 783 {cci_req_i[105]}}
  {input 788 {inj_i[31]}}
  {input 803 {cci_req_i[100]}}
  {input 840 {inj_i[47]}}
  {input 852 {inj_i[15]}}
  {input 854 {cci_req_valid_i}}
  {input 862 {cmpi_req_i[117]}}
  {input 868 {ccd_req_i[80] ext_req_i[96] ext_req_i[104]}}
  {input 869 {ext_req_i[99] ext_req_i[111]}}
  {input 870 {ext_req_i[102] ext_req_i[114]}}
  {input 871 {ext_req_i[101] ext_req_i[113] ext_req_valid_i}}
  {input 873 {ccd_req_i[85]}}
  {input 886 {ccd_req_i[75]}}
  {input 892 {ext_req_i[95] ext_req_i[106] ext_req_i[108]}}
  {input 893 {ext_req_i[98] ext_req_i[105] ext_req_i[107]}}
  {input 894 {ext_req_i[97] ext_req_i[110] ext_req_i[112]}}
  {input 895 {ccd_req_i[73]}}
  {input 896 {ext_req_i[100] ext_req_i[109]}}
  {input 905 {ext_req_i[81]}}
  {input 908 {ccd_req_i[69] ccd_req_i[71] ccd_req_i[72]}}
  {input 911 {ext_req_i[103]}}
  {input 912 {ccd_req_i[70]}}
  {input 915 {ccd_req_i[68]}}
  {input 917 {ccd_req_i[74]}}
  {input 925 {ext_req_i[82]}}
  {input 926 {cmpd_req_i[58]}}
  {input 937 {cmpd_req_i[26]}}
  {input 940 {cmpd_req_i[48]}}
  {input 944 {cmpd_req_i[40]}}
  {input 945 {ccd_req_i[88]}}
  {input 948 {cmpd_req_i[42] cmpd_req_i[46]}}
  {input 949 {cmpd_req_i[59]}}
  {input 950 {cmpd_req_i[39]}}
  {input 951 {cmpd_req_i[16]}}
  {input 952 {cmpd_req_i[36]}}
  {input 954 {ccd_req_i[87]}}
  {input 955 {ccd_req_i[86] cmpd_req_i[8]}}
  {input 958 {cmpd_req_i[56]}}
  {input 959 {cmpd_req_i[10] cmpd_req_i[14] cmpd_req_i[37]}}
  {input 960 {cmpd_req_i[27] cmpd_req_i[52]}}
  {input 961 {cmpd_req_i[7]}}
  {input 963 {cmpd_req_i[4]}}
  {input 964 {cmpd_req_i[43]}}
  {input 965 {cmpd_req_i[41] cmpd_req_i[55] cmpd_req_i[57]}}
  {input 969 {cmpd_req_i[24] cmpd_req_i[47]}}
  {input 970 {cmpd_req_i[5] cmpd_req_i[54]}}
  {input 971 {cmpd_req_i[20] cmpd_req_i[44] cmpd_req_i[61]}}
  {input 972 {cmpd_req_i[60] cmpd_req_i[63]}}
  {input 973 {cmpd_req_i[53]}}
  {input 974 {cci_req_i[91] cmpd_req_i[45]}}
  {input 975 {ccd_req_i[89] ccd_req_i[91] cmpd_req_i[11] cmpd_req_i[50]}}
  {input 976 {cmpd_req_i[9] cmpd_req_i[23] cmpd_req_i[25]}}
  {input 977 {ext_req_i[94]}}
  {input 978 {cmpd_req_i[51]}}
  {input 980 {cmpd_req_i[15]}}
  {input 981 {cmpd_req_i[22] cmpd_req_i[65]}}
  {input 982 {cmpd_req_i[12] cmpd_req_i[29]}}
  {input 983 {ccd_req_i[90] ccd_req_i[92] cmpd_req_i[28] cmpd_req_i[31] cmpd_req_i[49]}}
  {input 984 {cmpd_req_i[21] cmpd_req_i[62]}}
  {input 985 {ccd_req_i[93] cmpd_req_i[13]}}
  {input 987 {cmpd_req_i[18]}}
  {input 989 {cmpd_req_i[19]}}
  {input 992 {cci_req_i[86] cmpd_req_i[33]}}
  {input 994 {cmpd_req_i[17]}}
  {input 995 {cmpd_req_i[30]}}
  {input 1009 {cmpd_req_i[64]}}
  {input 1010 {cmpd_req_i[66]}}
  {input 1013 {cmpd_req_i[38]}}
  {input 1020 {cmpd_req_i[32]}}
  {input 1024 {cmpd_req_i[6]}}
  {input 1027 {cmpd_req_i[67]}}
  {input 1030 {cmpd_req_i[34]}}
  {input 1031 {cci_req_i[92]}}
  {input 1036 {cci_req_i[90]}}
  {input 1039 {cmpd_req_i[35] inj_i[22]}}
  {input 1040 {cci_req_i[89]}}
  {input 1041 {inj_i[20]}}
  {input 1046 {cci_req_i[87]}}
  {input 1047 {cci_req_i[88]}}
  {input 1049 {inj_i[25]}}
  {input 1051 {inj_i[21] inj_i[23]}}
  {input 1052 {inj_i[30]}}
  {input 1054 {rb_req_valid_i}}
  {input 1058 {inj_i[29]}}
  {input 1061 {inj_i[27]}}
  {input 1062 {inj_i[17]}}
  {input 1068 {cci_req_i[93] cci_req_i[94] inj_i[26]}}
  {input 1069 {inj_i[19]}}
  {input 1071 {inj_i[39]}}
  {input 1076 {inj_i[16] inj_i[24] inj_i[28]}}
  {input 1077 {ext_req_i[80]}}
  {input 1083 {ccd_req_i[10]}}
  {input 1087 {ccd_req_i[42] ext_req_i[85]}}
  {input 1088 {inj_i[18]}}
  {input 1090 {ext_req_i[117]}}
  {input 1092 {ccd_req_i[11]}}
  {input 1094 {ccd_req_i[9]}}
  {input 1096 {ext_req_i[86] ext_req_i[91]}}
  {input 1097 {ccd_req_i[43] ext_req_i[92] ext_req_i[93]}}
  {input 1098 {ext_req_i[89]}}
  {input 1099 {ccd_req_i[41]}}
  {input 1100 {ext_req_i[116]}}
  {input 1101 {rb_req_i[40]}}
  {input 1102 {inj_i[38]}}
  {input 1103 {inj_i[36]}}
  {input 1104 {rb_req_i[42] rb_req_i[73]}}
  {input 1106 {rb_req_i[41] rb_req_i[44]}}
  {input 1107 {rb_req_i[45] rb_req_i[46]}}
  {input 1108 {rb_req_i[43] rb_req_i[48]}}
  {input 1109 {ext_req_i[115]}}
  {input 1110 {rb_req_i[47]}}
  {input 1114 {inj_i[45]}}
  {input 1115 {ccd_req_i[8]}}
  {input 1118 {ext_req_i[87] ext_req_i[88] inj_i[43]}}
  {input 1119 {inj_i[37] inj_i[44]}}
  {input 1120 {ccd_req_i[40] inj_i[40] inj_i[42] inj_i[46]}}
  {input 1121 {rb_req_i[37]}}
  {input 1122 {ccd_req_i[7] rb_req_i[38]}}
  {input 1123 {ccd_req_i[4] inj_i[33]}}
  {input 1126 {ccd_req_i[39] inj_i[34]}}
  {input 1127 {ccd_req_i[22] ccd_req_i[36]}}
  {input 1128 {rb_req_i[39] rb_req_i[72]}}
  {input 1130 {ccd_req_i[54]}}
  {input 1131 {ext_req_i[90]}}
  {input 1132 {inj_i[6]}}
  {input 1135 {inj_i[32]}}
  {input 1136 {rb_req_i[36]}}
  {input 1138 {inj_i[11]}}
  {input 1139 {inj_i[41]}}
  {input 1140 {inj_i[13]}}
  {input 1141 {inj_i[4]}}
  {input 1142 {ccd_req_i[6] inj_i[5]}}
  {input 1143 {inj_i[14] inj_i[35]}}
  {input 1144 {inj_i[7] rb_req_i[32]}}
  {input 1145 {ccd_req_i[26]}}
  {input 1147 {ccd_req_i[38] ext_req_i[75]}}
  {input 1148 {ccd_req_i[58] ext_req_i[72] ext_req_i[73] inj_i[9]}}
  {input 1149 {ccd_req_i[5] ccd_req_i[29] ext_req_i[74]}}
  {input 1150 {ext_req_i[68] ext_req_i[71]}}
  {input 1151 {ext_req_i[69] ext_req_i[70]}}
  {input 1152 {ccd_req_i[61] inj_i[10]}}
  {input 1153 {inj_i[12]}}
  {input 1154 {ccd_req_i[37] inj_i[0]}}
  {input 1156 {ccd_req_i[25] inj_i[8]}}
  {input 1159 {ccd_req_i[16] ccd_req_i[57]}}
  {input 1161 {ccd_req_i[17]}}
  {input 1162 {ccd_req_i[48] inj_i[1] rb_req_i[5]}}
  {input 1163 {ccd_req_i[13]}}
  {input 1164 {ccd_req_i[23] ccd_req_i[49]}}
  {input 1166 {ccd_req_i[45] rb_req_i[7]}}
  {input 1167 {ccd_req_i[15] ccd_req_i[55]}}
  {input 1168 {ccd_req_i[27]}}
  {input 1169 {inj_i[3]}}
  {input 1170 {ccd_req_i[14] ccd_req_i[47]}}
  {input 1171 {ccd_req_i[59]}}
  {input 1172 {ccd_req_i[28] inj_i[2]}}
  {input 1173 {ccd_req_i[31] ccd_req_i[33] ccd_req_i[46]}}
  {input 1174 {ccd_req_i[21] rb_req_i[6]}}
  {input 1175 {ccd_req_i[24] ccd_req_i[60]}}
  {input 1176 {ccd_req_i[19] ccd_req_i[63] ccd_req_i[65]}}
  {input 1177 {ccd_req_i[53]}}
  {input 1178 {ccd_req_i[18] ccd_req_i[56] rb_req_i[2]}}
  {input 1179 {ccd_req_i[12] ccd_req_i[20] ccd_req_i[51]}}
  {input 1180 {rb_req_i[4]}}
  {input 1181 {ccd_req_i[50] rb_req_i[3]}}
  {input 1182 {ccd_req_i[44] ccd_req_i[52]}}
  {input 1184 {ccd_req_i[30] rb_req_i[8]}}
  {input 1187 {ccd_req_i[62] rb_req_i[9]}}
  {input 1192 {cmpi_req_i[101]}}
  {input 1196 {rb_req_i[33]}}
  {input 1197 {cmpi_req_i[96]}}
  {input 1203 {cmpi_req_i[114]}}
  {input 1204 {cmpi_req_i[95] cmpi_req_i[113]}}
  {input 1209 {cmpi_req_i[100] rb_req_i[10]}}
  {input 1213 {cmpi_req_i[104]}}
  {input 1215 {cmpi_req_i[105]}}
  {input 1221 {cmpi_req_i[106]}}
  {input 1222 {cmpi_req_i[97] cmpi_req_i[109]}}
  {input 1226 {ccd_req_i[34] ccd_req_i[35]}}
  {input 1227 {ccd_req_i[32]}}
  {input 1229 {ccd_req_i[66] ccd_req_i[67]}}
  {input 1230 {ccd_req_i[64]}}
  {input 1233 {cmpi_req_i[98]}}
  {input 1238 {cmpi_req_i[110]}}
  {input 1242 {cmpi_req_i[112]}}
  {input 1245 {cmpi_req_i[111]}}
  {input 1247 {cmpi_req_i[103]}}
  {input 1250 {cmpi_req_i[107]}}
  {input 1254 {cmpi_req_i[99]}}
  {input 1255 {cmpi_req_i[108]}}
  {input 1260 {cmpi_req_i[102]}}
  {input 1265 {cmpd_req_i[0] cmpd_req_i[1] cmpd_req_i[2]}}
  {input 1266 {cmpd_req_i[3]}}
  {input 1267 {rb_req_i[11]}}
  {input 1270 {rb_req_i[12]}}
  {input 1280 {cmpi_req_valid_i}}
  {input 1329 {rb_req_i[34] rb_req_i[35]}}
  {input 1331 {rb_req_i[0]}}
  {input 1336 {ext_req_i[42]}}
  {input 1338 {ext_req_i[10]}}
  {input 1351 {cmpi_req_i[1]}}
  {input 1354 {ext_req_i[43]}}
  {input 1355 {ext_req_i[55]}}
  {input 1356 {ext_req_i[11] ext_req_i[41] rb_req_i[1]}}
  {input 1357 {ext_req_i[23]}}
  {input 1358 {ext_req_i[9]}}
  {input 1360 {ext_req_i[47]}}
  {input 1362 {ext_req_i[15]}}
  {input 1363 {ext_req_i[54]}}
  {input 1365 {cmpi_req_i[2] ext_req_i[22]}}
  {input 1372 {rb_req_i[16] rb_req_i[17] rb_req_i[18] rb_req_i[19] rb_req_i[20] rb_req_i[21]
      rb_req_i[22] rb_req_i[23] resv_clear_i[1]}}
  {input 1374 {ext_req_i[44]}}
  {input 1375 {ext_req_i[12]}}
  {input 1377 {resv_clear_i[0]}}
  {input 1381 {rb_req_i[24] rb_req_i[25] rb_req_i[26] rb_req_i[27] rb_req_i[28] rb_req_i[29]
      rb_req_i[30] rb_req_i[31]}}
  {input 1391 {ext_req_i[61]}}
  {input 1400 {ext_req_i[57]}}
  {input 1402 {ext_req_i[25] ext_req_i[39]}}
  {input 1404 {ext_req_i[7]}}
  {input 1406 {ext_req_i[29]}}
  {input 1408 {ext_req_i[49]}}
  {input 1410 {ext_req_i[17] ext_req_i[45]}}
  {input 1412 {ext_req_i[13]}}
  {input 1416 {ext_req_i[50]}}
  {input 1418 {ext_req_i[18]}}
  {input 1419 {ext_req_i[58]}}
  {input 1420 {ext_req_i[26]}}
  {input 1422 {ext_req_i[38] ext_req_i[40]}}
  {input 1424 {ext_req_i[6] ext_req_i[8] ext_req_i[65]}}
  {input 1425 {ext_req_i[48]}}
  {input 1426 {ext_req_i[59]}}
  {input 1427 {ext_req_i[51]}}
  {input 1429 {ext_req_i[19]}}
  {input 1430 {ext_req_i[53]}}
  {input 1431 {ext_req_i[21]}}
  {input 1432 {ext_req_i[16]}}
  {input 1433 {ext_req_i[37]}}
  {input 1434 {ext_req_i[60]}}
  {input 1439 {ext_req_i[67]}}
  {input 1440 {ext_req_i[33]}}
  {input 1441 {ext_req_i[27]}}
  {input 1443 {ext_req_i[36]}}
  {input 1445 {ext_req_i[4]}}
  {input 1449 {ext_req_i[28] ext_req_i[46]}}
  {input 1450 {ext_req_i[5]}}
  {input 1451 {ext_req_i[14]}}
  {input 1455 {ext_req_i[35]}}
  {input 1459 {ext_req_i[56]}}
  {input 1461 {ext_req_i[24]}}
  {input 1462 {ext_req_i[52]}}
  {input 1464 {ext_req_i[20]}}
  {input 1474 {ext_req_i[63] ext_req_i[66]}}
  {input 1480 {ext_req_i[62]}}
  {input 1486 {ext_req_i[64]}}
  {input 1489 {ext_req_i[31] ext_req_i[34]}}
  {input 1495 {ext_req_i[30]}}
  {input 1501 {ext_req_i[32]}}
  {input 1542 {cmpi_req_i[93]}}
  {input 1563 {cmpi_req_i[94]}}
  {input 1565 {cmpi_req_i[91] cmpi_req_i[92]}}
  {input 1566 {cmpi_req_i[88]}}
  {input 1567 {cmpi_req_i[89]}}
  {input 1574 {cmpi_req_i[90]}}
  {input 1584 {cmpi_req_i[86]}}
  {input 1591 {cmpi_req_i[87]}}
  {input 1605 {cmpi_req_i[115]}}
  {input 1614 {cmpi_req_i[116]}}
  {input 1704 {ext_req_i[76]}}
  {input 1705 {ext_req_i[77]}}
  {input 1761 {ext_req_i[78] ext_req_i[79]}}
  {input 1796 {ext_req_i[3]}}
  {input 1797 {ext_req_i[2]}}
  {input 1799 {ext_req_i[0] ext_req_i[1]}}
  {input 1996 {cmpi_req_i[0]}}
  {output 0 {ccd_rsp_o[0] ccd_rsp_o[1] ccd_rsp_o[2] ccd_rsp_o[3] ccd_rsp_o[4] cci_rsp_o[0]
      cci_rsp_o[1] cci_rsp_o[2] cci_rsp_o[3] cci_rsp_o[4] cci_rsp_valid_o cmpi_rsp_o[0]
      cmpi_rsp_o[1] cmpi_rsp_o[2] cmpi_rsp_o[3] cmpi_rsp_o[4] cmpi_rsp_valid_o err_fw_o[0]
      err_fw_o[1] err_fw_o[2] err_fw_o[3] err_fw_o[4] err_fw_o[5] err_fw_o[6] err_fw_o[7]
      err_fw_o[8] err_fw_o[9] err_fw_o[10] err_fw_o[11] err_fw_o[12] err_fw_o[13] err_fw_o[14]
      err_fw_o[15] err_fw_o[51] err_fw_o[53] err_fw_o[54] err_fw_o[55] err_fw_o[57]
      ext_rsp_o[0] ext_rsp_o[1] ext_rsp_o[2] ext_rsp_o[3] ext_rsp_o[4] fw_window_o[13]
      fw_window_o[14] fw_window_o[15] fw_window_o[16] fw_window_o[17] fw_window_o[18]
      fw_window_o[19] fw_window_o[20] fw_window_o[21] fw_window_o[22] fw_window_o[23]
      fw_window_o[24] fw_window_o[25] fw_window_o[26] fw_window_o[27] fw_window_o[28]
      fw_window_o[29] fw_window_o[30] fw_window_o[31] fw_window_o[44] fw_window_o[45]
      fw_window_o[46] fw_window_o[47] fw_window_o[48] fw_window_o[49] fw_window_o[50]
      fw_window_o[51] fw_window_o[52] fw_window_o[53] fw_window_o[54] fw_window_o[55]
      fw_window_o[56] fw_window_o[57] fw_window_o[58] fw_window_o[59] fw_window_o[60]
      fw_window_o[61] fw_window_o[62] fw_window_o[63] rb_req_ready_o}}
  {output 228 {inj_done_o[0]}}
  {output 327 {inj_done_o[2]}}
  {output 345 {inj_done_o[1]}}
  {output 440 {cmpi_req_ready_o}}
  {output 763 {cci_req_ready_o}}
  {output 820 {ext_req_ready_o}}
  {output 833 {ccd_raw_syn_o}}
  {output 843 {cmpd_req_ready_o}}
  {output 1088 {ccd_req_ready_o}}
  {output 1137 {ccd_raw_valid_o}}
  {output 1205 {cci_raw_syn_o}}
  {output 1223 {err_fw_o[56]}}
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
  {output 1267 {ccd_raw_rdata_o[1] ccd_raw_rdata_o[4] ccd_raw_rdata_o[6]}}
  {output 1269 {ccd_raw_rdata_o[0] ccd_raw_rdata_o[5]}}
  {output 1272 {init_done_o}}
  {output 1283 {cci_rsp_o[5] cci_rsp_o[6]}}
  {output 1285 {cci_raw_rdata_o[28]}}
  {output 1295 {cci_raw_rdata_o[11] cci_raw_rdata_o[40] cmpi_rsp_o[8]}}
  {output 1298 {cci_raw_rdata_o[60]}}
  {output 1299 {ccd_raw_rdata_o[18] cci_raw_rdata_o[5]}}
  {output 1300 {ccd_raw_rdata_o[19] cci_raw_rdata_o[12] cci_raw_rdata_o[14] cci_raw_rdata_o[21]
      cci_raw_rdata_o[53] cmpi_rsp_o[20]}}
  {output 1301 {cmpi_rsp_o[21]}}
  {output 1302 {cci_raw_rdata_o[13] cci_raw_rdata_o[37]}}
  {output 1304 {cci_raw_rdata_o[17]}}
  {output 1305 {cci_raw_rdata_o[46] cmpi_rsp_o[37] cmpi_rsp_o[53]}}
  {output 1306 {cci_raw_rdata_o[0] cmpi_rsp_o[36] cmpi_rsp_o[52]}}
  {output 1307 {ccd_raw_rdata_o[3] ccd_raw_rdata_o[33] cci_raw_rdata_o[20]}}
  {output 1308 {ccd_raw_rdata_o[8] ccd_raw_rdata_o[9] cci_raw_rdata_o[27]}}
  {output 1309 {ccd_raw_rdata_o[12] ccd_raw_rdata_o[13] ccd_raw_rdata_o[14]}}
  {output 1310 {ccd_raw_rdata_o[2] ccd_raw_rdata_o[36] cci_raw_rdata_o[8] rb_rsp_o[15]
      rb_rsp_o[31]}}
  {output 1311 {cmpd_rsp_o[4] rb_rsp_o[1] rb_rsp_o[4] rb_rsp_o[5] rb_rsp_o[6] rb_rsp_o[8]
      rb_rsp_o[9] rb_rsp_o[11] rb_rsp_o[12] rb_rsp_o[13] rb_rsp_o[16] rb_rsp_o[21] rb_rsp_o[23]
      rb_rsp_o[24] rb_rsp_o[25] rb_rsp_o[27] rb_rsp_o[29]}}
  {output 1312 {ccd_raw_rdata_o[50] cci_raw_rdata_o[4] cci_raw_rdata_o[19] cmpi_rsp_o[24]
      cmpi_rsp_o[40]}}
  {output 1313 {ccd_raw_rdata_o[26] ccd_raw_rdata_o[27] cci_raw_rdata_o[15]}}
  {output 1314 {err_dtcm0_o[58] err_dtcm1_o[58] err_fw_o[58] err_itcm_o[58] err_scrub_o[58]}}
  {output 1315 {cci_raw_rdata_o[16] cci_raw_rdata_o[24]}}
  {output 1316 {ccd_raw_rdata_o[38] ccd_raw_rdata_o[51] cci_raw_rdata_o[3]}}
  {output 1317 {ccd_raw_rdata_o[58] ccd_raw_rdata_o[59]}}
  {output 1318 {cci_raw_rdata_o[33]}}
  {output 1319 {ccd_raw_rdata_o[11] ccd_raw_rdata_o[32] ccd_raw_rdata_o[37] cmpi_rsp_o[35]
      cmpi_rsp_o[51]}}
  {output 1320 {ccd_raw_rdata_o[24] ccd_raw_rdata_o[28] ccd_raw_rdata_o[29]}}
  {output 1321 {ccd_raw_rdata_o[10] ccd_raw_rdata_o[25] ccd_raw_rdata_o[30]}}
  {output 1322 {ccd_raw_rdata_o[34] cci_raw_rdata_o[43]}}
  {output 1323 {ccd_raw_rdata_o[43] cci_raw_rdata_o[36]}}
  {output 1324 {ccd_raw_rdata_o[42] cmpi_rsp_o[70]}}
  {output 1325 {ccd_raw_rdata_o[35] cci_raw_rdata_o[29] cci_raw_rdata_o[56] cmpi_rsp_o[15]}}
  {output 1326 {cmpi_rsp_o[13] rb_rsp_o[2] rb_rsp_o[3] rb_rsp_o[18] rb_rsp_o[19] rb_rsp_o[26]}}
  {output 1327 {cci_raw_rdata_o[22] cci_raw_rdata_o[61] cmpi_rsp_o[12]}}
  {output 1328 {cci_raw_rdata_o[31] cmpi_rsp_o[11]}}
  {output 1329 {ccd_raw_rdata_o[40] cci_raw_rdata_o[63] cmpi_rsp_o[22] cmpi_rsp_o[66]}}
  {output 1331 {ccd_raw_rdata_o[41] cci_raw_rdata_o[62]}}
  {output 1332 {ccd_raw_rdata_o[44] ccd_raw_rdata_o[45] ccd_raw_rdata_o[46] cci_raw_rdata_o[2]
      cci_raw_rdata_o[45] cmpi_rsp_o[19]}}
  {output 1334 {cmpi_rsp_o[68] cmpi_rsp_o[69] rb_rsp_o[7] rb_rsp_o[10] rb_rsp_o[14]
      rb_rsp_o[17] rb_rsp_o[20] rb_rsp_o[22] rb_rsp_o[28] rb_rsp_o[30] rb_rsp_o[32]}}
  {output 1335 {ccd_raw_rdata_o[16] ccd_raw_rdata_o[17] ccd_raw_rdata_o[20] ccd_raw_rdata_o[21]
      ccd_raw_rdata_o[22]}}
  {output 1336 {ccd_raw_rdata_o[56] ccd_raw_rdata_o[60] ccd_raw_rdata_o[61] ccd_raw_rdata_o[62]}}
  {output 1337 {ccd_raw_rdata_o[57] cci_raw_rdata_o[25] cci_raw_rdata_o[35]}}
  {output 1338 {cci_raw_rdata_o[9] cci_raw_rdata_o[30] cci_raw_rdata_o[44] cci_raw_rdata_o[59]}}
  {output 1339 {cmpi_rsp_o[57]}}
  {output 1340 {cmpi_rsp_o[58]}}
  {output 1342 {cci_raw_rdata_o[47]}}
  {output 1343 {cci_raw_rdata_o[32] cci_raw_rdata_o[52] cmpi_rsp_o[27] cmpi_rsp_o[28]
      cmpi_rsp_o[29] cmpi_rsp_o[43] cmpi_rsp_o[44] cmpi_rsp_o[45]}}
  {output 1346 {rb_rsp_o[0]}}
  {output 1347 {cci_raw_rdata_o[41] cmpi_rsp_o[18]}}
  {output 1348 {cci_raw_rdata_o[1]}}
  {output 1349 {cmpi_rsp_o[16] cmpi_rsp_o[17]}}
  {output 1350 {ccd_raw_rdata_o[48] ccd_raw_rdata_o[52] ccd_raw_rdata_o[53] ccd_raw_rdata_o[54]
      cci_raw_rdata_o[51]}}
  {output 1351 {ccd_raw_rdata_o[49] cci_raw_rdata_o[26] cmpi_rsp_o[65]}}
  {output 1352 {cmpi_rsp_o[10] cmpi_rsp_o[14]}}
  {output 1353 {cci_raw_rdata_o[7] cmpi_rsp_o[7] cmpi_rsp_o[9] cmpi_rsp_o[64]}}
  {output 1354 {cci_raw_rdata_o[10] cmpi_rsp_o[63]}}
  {output 1355 {cci_raw_rdata_o[23] cci_raw_rdata_o[49] cmpi_rsp_o[31] cmpi_rsp_o[47]
      cmpi_rsp_o[62]}}
  {output 1356 {cci_raw_rdata_o[6] cci_raw_rdata_o[39]}}
  {output 1357 {cci_raw_rdata_o[48] cci_raw_rdata_o[57]}}
  {output 1358 {cci_raw_rdata_o[42] cmpi_rsp_o[61]}}
  {output 1359 {cmpi_rsp_o[38] cmpi_rsp_o[54]}}
  {output 1360 {cci_raw_rdata_o[34] cmpi_rsp_o[59] cmpi_rsp_o[60]}}
  {output 1365 {cmpi_rsp_o[67]}}
  {output 1366 {cci_raw_rdata_o[54]}}
  {output 1367 {cci_raw_rdata_o[58]}}
  {output 1368 {ccd_raw_rdata_o[7]}}
  {output 1370 {cci_raw_rdata_o[18]}}
  {output 1371 {cci_raw_rdata_o[55]}}
  {output 1372 {cci_raw_rdata_o[38] cci_raw_rdata_o[50]}}
  {output 1378 {cmpi_rsp_o[34] cmpi_rsp_o[50]}}
  {output 1379 {cmpi_rsp_o[32] cmpi_rsp_o[33] cmpi_rsp_o[48] cmpi_rsp_o[49]}}
  {output 1382 {cmpi_rsp_o[30] cmpi_rsp_o[46]}}
  {output 1383 {cmpi_rsp_o[26] cmpi_rsp_o[42]}}
  {output 1384 {cmpi_rsp_o[23] cmpi_rsp_o[25] cmpi_rsp_o[39] cmpi_rsp_o[41]}}
  {output 1390 {ccd_raw_rdata_o[15]}}
  {output 1402 {ccd_raw_rdata_o[23] ccd_raw_rdata_o[55]}}
  {output 1403 {ccd_raw_rdata_o[31]}}
  {output 1404 {ccd_raw_rdata_o[63]}}
  {output 1405 {ccd_raw_rdata_o[39]}}
  {output 1413 {cmpi_rsp_o[55] cmpi_rsp_o[56]}}
  {output 1420 {rb_rsp_valid_o}}
  {output 1421 {ccd_raw_rdata_o[47]}}
  {output 1437 {cmpi_rsp_o[6]}}
  {output 1438 {cmpi_rsp_o[5]}}
  {output 1484 {ccd_rsp_o[15] ccd_rsp_o[16] ccd_rsp_o[17] ccd_rsp_o[18] ccd_rsp_o[19]
      ccd_rsp_o[20] ccd_rsp_o[21]}}
  {output 1486 {ccd_rsp_o[7] ccd_rsp_o[8] ccd_rsp_o[9] ccd_rsp_o[10] ccd_rsp_o[11]
      ccd_rsp_o[12] ccd_rsp_o[13]}}
  {output 1488 {ccd_rsp_o[39] ccd_rsp_o[40] ccd_rsp_o[41] ccd_rsp_o[42] ccd_rsp_o[43]
      ccd_rsp_o[44] ccd_rsp_o[45]}}
  {output 1499 {ccd_rsp_o[47] ccd_rsp_o[48] ccd_rsp_o[49] ccd_rsp_o[50] ccd_rsp_o[51]
      ccd_rsp_o[52] ccd_rsp_o[53]}}
  {output 1516 {ccd_rsp_o[29] ccd_rsp_o[37]}}
  {output 1517 {ccd_rsp_o[23] ccd_rsp_o[24] ccd_rsp_o[25] ccd_rsp_o[26] ccd_rsp_o[27]
      ccd_rsp_o[28] ccd_rsp_o[31] ccd_rsp_o[32] ccd_rsp_o[33] ccd_rsp_o[34] ccd_rsp_o[35]
      ccd_rsp_o[36]}}
  {output 1519 {ccd_rsp_o[61] cci_raw_valid_o cmpd_rsp_valid_o}}
  {output 1520 {ccd_rsp_o[55] ccd_rsp_o[56] ccd_rsp_o[57] ccd_rsp_o[58] ccd_rsp_o[59]
      ccd_rsp_o[60]}}
  {output 1523 {cmpd_rsp_o[3]}}
  {output 1532 {ccd_rsp_o[63] ccd_rsp_o[65] ccd_rsp_o[66] ccd_rsp_o[68] ccd_rsp_o[69]}}
  {output 1533 {ccd_rsp_o[64] ccd_rsp_o[67]}}
  {output 1534 {cmpd_rsp_o[1]}}
  {output 1535 {cmpd_rsp_o[0] cmpd_rsp_o[2]}}
  {output 1553 {ccd_rsp_o[14]}}
  {output 1557 {ccd_rsp_o[22]}}
  {output 1568 {fw_window_o[8]}}
  {output 1569 {ccd_rsp_o[30] ccd_rsp_o[38] ccd_rsp_o[46]}}
  {output 1572 {ccd_rsp_o[54]}}
  {output 1573 {ccd_rsp_o[62] ccd_rsp_o[70]}}
  {output 1609 {fw_window_o[7] fw_window_o[9]}}
  {output 1619 {fw_window_o[10] fw_window_o[11]}}
  {output 1636 {fw_window_o[4]}}
  {output 1640 {fw_window_o[2]}}
  {output 1647 {ccd_rsp_valid_o}}
  {output 1650 {fw_window_o[5]}}
  {output 1653 {fw_window_o[3]}}
  {output 1664 {ext_rsp_o[39] ext_rsp_o[40]}}
  {output 1668 {fw_window_o[12]}}
  {output 1669 {ext_rsp_o[42] ext_rsp_o[46]}}
  {output 1670 {ext_rsp_o[7]}}
  {output 1671 {ext_rsp_o[8] ext_rsp_o[43] ext_rsp_o[44]}}
  {output 1672 {ext_rsp_o[59]}}
  {output 1674 {ext_rsp_o[47] ext_rsp_o[48] ext_rsp_o[51]}}
  {output 1675 {ext_rsp_o[41] ext_rsp_o[45] ext_rsp_o[55] ext_rsp_o[65]}}
  {output 1676 {ext_rsp_o[56]}}
  {output 1677 {ext_rsp_o[57] ext_rsp_o[58] ext_rsp_o[61] ext_rsp_o[62] ext_rsp_o[63]
      ext_rsp_o[64]}}
  {output 1678 {ext_rsp_o[10] ext_rsp_o[14] ext_rsp_o[67]}}
  {output 1679 {ext_rsp_o[66] ext_rsp_o[70]}}
  {output 1680 {ext_rsp_o[33] ext_rsp_o[34] ext_rsp_o[38]}}
  {output 1681 {ext_rsp_o[11] ext_rsp_o[12] ext_rsp_o[17] ext_rsp_o[18] ext_rsp_o[22]
      ext_rsp_o[50] ext_rsp_o[54]}}
  {output 1682 {ext_rsp_o[15] ext_rsp_o[16] ext_rsp_o[19] ext_rsp_o[27]}}
  {output 1684 {ext_rsp_o[49]}}
  {output 1685 {ext_rsp_o[9] ext_rsp_o[13] ext_rsp_o[23] ext_rsp_o[52] ext_rsp_o[68]}}
  {output 1686 {ext_rsp_o[24] ext_rsp_o[31] ext_rsp_o[32] ext_rsp_o[37] ext_rsp_o[69]}}
  {output 1687 {ccd_rsp_o[5] ccd_rsp_o[6] ext_rsp_o[21] ext_rsp_o[25] ext_rsp_o[26]
      ext_rsp_o[29] ext_rsp_o[30] ext_rsp_o[35] ext_rsp_o[53]}}
  {output 1688 {ext_rsp_o[60]}}
  {output 1694 {fw_window_o[6]}}
  {output 1695 {ext_rsp_o[20] ext_rsp_o[36]}}
  {output 1698 {ext_rsp_o[28]}}
  {output 1709 {fw_window_o[1]}}
  {output 1712 {fw_window_o[0]}}
  {output 1737 {fw_window_o[41]}}
  {output 1741 {fw_window_o[40]}}
  {output 1752 {fw_window_o[33]}}
  {output 1753 {fw_window_o[42] fw_window_o[43]}}
  {output 1754 {fw_window_o[32]}}
  {output 1757 {fw_window_o[37]}}
  {output 1760 {fw_window_o[38]}}
  {output 1763 {ext_rsp_o[6] fw_window_o[39]}}
  {output 1768 {ext_rsp_o[5]}}
  {output 1778 {fw_window_o[34]}}
  {output 1780 {fw_window_o[36]}}
  {output 1783 {fw_window_o[35]}}
  {output 1794 {ext_rsp_valid_o}}
  {output 1824 {cmpd_rsp_o[33] cmpd_rsp_o[34] cmpd_rsp_o[35] cmpd_rsp_o[36] cmpd_rsp_o[37]}}
  {output 1826 {cmpd_rsp_o[11] cmpd_rsp_o[13] cmpd_rsp_o[32] cmpd_rsp_o[65] cmpd_rsp_o[66]
      cmpd_rsp_o[67] cmpd_rsp_o[68] cmpd_rsp_o[69]}}
  {output 1827 {cmpd_rsp_o[8] cmpd_rsp_o[9] cmpd_rsp_o[10] cmpd_rsp_o[12] cmpd_rsp_o[26]
      cmpd_rsp_o[27] cmpd_rsp_o[28] cmpd_rsp_o[29] cmpd_rsp_o[31] cmpd_rsp_o[43] cmpd_rsp_o[45]
      cmpd_rsp_o[59]}}
  {output 1828 {cmpd_rsp_o[7] cmpd_rsp_o[17] cmpd_rsp_o[18] cmpd_rsp_o[19] cmpd_rsp_o[20]
      cmpd_rsp_o[21] cmpd_rsp_o[24] cmpd_rsp_o[25] cmpd_rsp_o[40] cmpd_rsp_o[41] cmpd_rsp_o[42]
      cmpd_rsp_o[44] cmpd_rsp_o[51] cmpd_rsp_o[60] cmpd_rsp_o[61] cmpd_rsp_o[64]}}
  {output 1829 {cmpd_rsp_o[15] cmpd_rsp_o[16] cmpd_rsp_o[23] cmpd_rsp_o[39] cmpd_rsp_o[48]
      cmpd_rsp_o[49] cmpd_rsp_o[50] cmpd_rsp_o[52] cmpd_rsp_o[53] cmpd_rsp_o[56] cmpd_rsp_o[57]
      cmpd_rsp_o[58] cmpd_rsp_o[63]}}
  {output 1830 {cmpd_rsp_o[47] cmpd_rsp_o[55]}}
  {output 1891 {cmpd_rsp_o[70]}}
  {output 1895 {cmpd_rsp_o[38]}}
  {output 1900 {cmpd_rsp_o[14]}}
  {output 1901 {cmpd_rsp_o[22] cmpd_rsp_o[30] cmpd_rsp_o[46]}}
  {output 1902 {cmpd_rsp_o[54] cmpd_rsp_o[62]}}
  {output 2036 {cmpd_rsp_o[5] cmpd_rsp_o[6]}}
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
  {input 382 {req_i[216] req_i[219] req_i[224] req_i[231]}}
  {input 383 {req_i[221] req_i[222] req_i[233] req_i[234]}}
  {input 386 {req_i[336] req_i[339]}}
  {input 389 {req_i[96]}}
  {input 390 {req_i[111] req_i[114]}}
  {input 391 {req_i[99] req_i[102] req_i[104] req_i[351]}}
  {input 392 {req_i[101] req_i[113]}}
  {input 394 {req_i[215] req_i[218] req_i[225] req_i[226] req_i[227] req_i[228]}}
  {input 395 {req_i[217] req_i[230] req_i[232] req_i[354]}}
  {input 396 {req_i[220] req_i[229]}}
  {input 397 {req_i[341] req_i[353]}}
  {input 400 {req_i[345] req_i[350]}}
  {input 401 {req_i[95] req_i[105] req_i[106] req_i[344]}}
  {input 402 {req_i[97] req_i[108] req_i[110] req_i[112] req_i[342]}}
  {input 403 {req_i[98] req_i[107] req_i[347]}}
  {input 404 {req_i[223] req_i[352]}}
  {input 405 {req_i[100] req_i[109] req_i[338]}}
  {input 406 {req_i[348]}}
  {input 407 {req_i[335]}}
  {input 409 {req_valid_i[1] req_valid_i[2]}}
  {input 412 {req_i[103] req_i[346]}}
  {input 413 {req_i[337]}}
  {input 414 {req_i[349]}}
  {input 416 {req_i[340] req_i[343]}}
  {input 429 {req_i[214]}}
  {input 444 {req_i[94]}}
  {input 451 {req_i[334]}}
  {input 457 {req_valid_i[0]}}
  {input 485 {req_i[188]}}
  {input 508 {req_i[206]}}
  {input 510 {req_i[211]}}
  {input 511 {req_i[213]}}
  {input 514 {req_i[333]}}
  {input 515 {req_i[208]}}
  {input 517 {req_i[326]}}
  {input 518 {req_i[212]}}
  {input 519 {req_i[207] req_i[329]}}
  {input 520 {req_i[320]}}
  {input 523 {req_i[191] req_i[332]}}
  {input 524 {req_i[86] req_i[91] req_i[93] req_i[189] req_i[190]}}
  {input 525 {req_i[89] req_i[210] req_i[331]}}
  {input 526 {req_i[92] req_i[209]}}
  {input 533 {req_i[330]}}
  {input 537 {req_i[88] req_i[328]}}
  {input 538 {req_i[87]}}
  {input 544 {req_i[90]}}
  {input 546 {req_i[327]}}
  {input 564 {req_i[85]}}
  {input 576 {req_i[205]}}
  {input 603 {req_i[192] req_i[193] req_i[194] req_i[195] req_i[325]}}
  {input 612 {req_i[73] req_i[74] req_i[75]}}
  {input 614 {req_i[72]}}
  {input 615 {req_i[69] req_i[70] req_i[71]}}
  {input 617 {req_i[68] req_i[315]}}
  {input 627 {req_i[311]}}
  {input 630 {req_i[312]}}
  {input 644 {req_i[308]}}
  {input 656 {req_i[313]}}
  {input 659 {req_i[309]}}
  {input 680 {req_i[314]}}
  {input 683 {req_i[310]}}
  {input 706 {out_rsp_valid_i}}
  {input 732 {out_rsp_i[5]}}
  {input 737 {out_rsp_i[6]}}
  {input 753 {req_i[42]}}
  {input 762 {req_i[10] req_i[43]}}
  {input 763 {req_i[41] req_i[55]}}
  {input 765 {req_i[47]}}
  {input 767 {req_i[54]}}
  {input 769 {req_i[67]}}
  {input 771 {req_i[11] req_i[23] req_i[282]}}
  {input 772 {req_i[9] req_i[44]}}
  {input 774 {req_i[15] req_i[36]}}
  {input 775 {req_i[22]}}
  {input 777 {req_i[35]}}
  {input 780 {req_i[250] req_i[283]}}
  {input 781 {req_i[12] req_i[61] req_i[281]}}
  {input 783 {req_i[4]}}
  {input 785 {req_i[57]}}
  {input 786 {req_i[39]}}
  {input 789 {req_i[29] req_i[49] req_i[251]}}
  {input 790 {req_i[45] req_i[249]}}
  {input 793 {req_i[50]}}
  {input 794 {req_i[25] req_i[58]}}
  {input 795 {req_i[7]}}
  {input 796 {req_i[38] req_i[40]}}
  {input 797 {req_i[65]}}
  {input 798 {req_i[17] req_i[48] req_i[59]}}
  {input 799 {req_i[13] req_i[51]}}
  {input 800 {req_i[53]}}
  {input 801 {req_i[37]}}
  {input 802 {out_rsp_i[28] req_i[18] req_i[60]}}
  {input 803 {req_i[26]}}
  {input 804 {req_i[279]}}
  {input 805 {out_rsp_i[20] out_rsp_i[36] req_i[6] req_i[8]}}
  {input 806 {req_i[33]}}
  {input 807 {req_i[19] req_i[27]}}
  {input 809 {req_i[21]}}
  {input 810 {req_i[16] req_i[46]}}
  {input 811 {req_i[28]}}
  {input 812 {out_rsp_i[60]}}
  {input 813 {out_rsp_i[21] out_rsp_i[25] out_rsp_i[26] out_rsp_i[29] out_rsp_i[30]
      out_rsp_i[35] out_rsp_i[53] req_i[247]}}
  {input 814 {out_rsp_i[24] out_rsp_i[31] out_rsp_i[32] out_rsp_i[37] out_rsp_i[69] req_i[278]
      req_i[280]}}
  {input 815 {out_rsp_i[9] out_rsp_i[13] out_rsp_i[23] out_rsp_i[52] out_rsp_i[68] req_i[56]}}
  {input 816 {out_rsp_i[49] req_i[52]}}
  {input 818 {out_rsp_i[15] out_rsp_i[16] out_rsp_i[19] out_rsp_i[27] req_i[5] req_i[14]}}
  {input 819 {out_rsp_i[11] out_rsp_i[12] out_rsp_i[17] out_rsp_i[18] out_rsp_i[22]
      out_rsp_i[50] out_rsp_i[54] req_i[277]}}
  {input 820 {out_rsp_i[33] out_rsp_i[34] out_rsp_i[38]}}
  {input 821 {out_rsp_i[66] out_rsp_i[70]}}
  {input 822 {out_rsp_i[10] out_rsp_i[14] out_rsp_i[67] req_i[63] req_i[66]}}
  {input 823 {out_rsp_i[57] out_rsp_i[58] out_rsp_i[61] out_rsp_i[62] out_rsp_i[63]
      out_rsp_i[64] req_i[24] req_i[246] req_i[248]}}
  {input 824 {out_rsp_i[56]}}
  {input 825 {out_rsp_i[41] out_rsp_i[45] out_rsp_i[55] out_rsp_i[65] req_i[20] req_i[62]
      req_i[276]}}
  {input 826 {out_rsp_i[47] out_rsp_i[48] out_rsp_i[51]}}
  {input 827 {req_i[287]}}
  {input 828 {out_rsp_i[59] req_i[64]}}
  {input 829 {out_rsp_i[8] out_rsp_i[43] out_rsp_i[44]}}
  {input 830 {out_rsp_i[7]}}
  {input 831 {out_rsp_i[42] out_rsp_i[46] req_i[31] req_i[34] req_i[295]}}
  {input 833 {req_i[244]}}
  {input 834 {req_i[30] req_i[284]}}
  {input 835 {req_i[294]}}
  {input 836 {out_rsp_i[39] out_rsp_i[40] req_i[245] req_i[255]}}
  {input 837 {req_i[32]}}
  {input 840 {req_i[263]}}
  {input 842 {req_i[252]}}
  {input 844 {req_i[262]}}
  {input 851 {req_i[289] req_i[301]}}
  {input 852 {req_i[285]}}
  {input 854 {req_i[297]}}
  {input 855 {req_i[290]}}
  {input 858 {req_i[121]}}
  {input 860 {req_i[257] req_i[269]}}
  {input 861 {req_i[253] req_i[291]}}
  {input 862 {req_i[265] req_i[288]}}
  {input 863 {req_i[298]}}
  {input 864 {req_i[120] req_i[258]}}
  {input 869 {req_i[259] req_i[293] req_i[305]}}
  {input 872 {req_i[266] req_i[286] req_i[299]}}
  {input 873 {req_i[256] req_i[300]}}
  {input 875 {req_i[307]}}
  {input 877 {req_i[261]}}
  {input 878 {req_i[273]}}
  {input 880 {req_i[254]}}
  {input 881 {req_i[267]}}
  {input 882 {req_i[268]}}
  {input 883 {req_i[296]}}
  {input 884 {req_i[275]}}
  {input 890 {req_i[292]}}
  {input 892 {req_i[264]}}
  {input 894 {req_i[303] req_i[306]}}
  {input 897 {req_i[302]}}
  {input 899 {req_i[260]}}
  {input 900 {req_i[304]}}
  {input 903 {req_i[271] req_i[274]}}
  {input 906 {req_i[270]}}
  {input 909 {req_i[272]}}
  {input 1680 {out_req_ready_i}}
  {output 0 {out_req_o[83] out_req_o[84] out_req_o[118] out_req_o[119] rsp_o[0] rsp_o[1]
      rsp_o[2] rsp_o[3] rsp_o[4]}}
  {output 397 {req_ready_o[2]}}
  {output 565 {req_ready_o[1]}}
  {output 585 {req_ready_o[0]}}
  {output 701 {out_req_o[0] out_req_o[1]}}
  {output 703 {out_req_o[2]}}
  {output 704 {out_req_o[3]}}
  {output 739 {out_req_o[78] out_req_o[79]}}
  {output 795 {out_req_o[77]}}
  {output 796 {out_req_o[76]}}
  {output 900 {rsp_o[39]}}
  {output 901 {rsp_o[40]}}
  {output 912 {rsp_o[42] rsp_o[46]}}
  {output 913 {rsp_o[44]}}
  {output 914 {rsp_o[7] rsp_o[43]}}
  {output 916 {rsp_o[8] rsp_o[59]}}
  {output 919 {rsp_o[65]}}
  {output 922 {rsp_o[41] rsp_o[45] rsp_o[47] rsp_o[48] rsp_o[51] rsp_o[55]}}
  {output 924 {rsp_o[56]}}
  {output 926 {rsp_o[57] rsp_o[61]}}
  {output 927 {rsp_o[58] rsp_o[62]}}
  {output 928 {rsp_o[63] rsp_o[64]}}
  {output 929 {rsp_o[10] rsp_o[14]}}
  {output 930 {rsp_o[66] rsp_o[67] rsp_o[70]}}
  {output 931 {rsp_o[33] rsp_o[34] rsp_o[38]}}
  {output 933 {rsp_o[50] rsp_o[54]}}
  {output 934 {rsp_o[11] rsp_o[12] rsp_o[17] rsp_o[18] rsp_o[22]}}
  {output 936 {rsp_o[27]}}
  {output 937 {rsp_o[15] rsp_o[16] rsp_o[19]}}
  {output 940 {rsp_o[49]}}
  {output 942 {rsp_o[9] rsp_o[13] rsp_o[37] rsp_o[52]}}
  {output 943 {rsp_o[23] rsp_o[68]}}
  {output 944 {rsp_o[24] rsp_o[31] rsp_o[32]}}
  {output 945 {rsp_o[69]}}
  {output 946 {rsp_o[21] rsp_o[35] rsp_o[53]}}
  {output 947 {rsp_o[25] rsp_o[26] rsp_o[29] rsp_o[30]}}
  {output 948 {rsp_o[60]}}
  {output 962 {rsp_o[20]}}
  {output 963 {rsp_o[36]}}
  {output 968 {rsp_o[28]}}
  {output 999 {out_req_o[32] rsp_valid_o[2]}}
  {output 1005 {out_req_o[30]}}
  {output 1011 {out_req_o[31] out_req_o[34]}}
  {output 1014 {out_req_o[64]}}
  {output 1020 {out_req_o[62]}}
  {output 1026 {out_req_o[63] out_req_o[66]}}
  {output 1036 {out_req_o[20]}}
  {output 1038 {out_req_o[52]}}
  {output 1039 {out_req_o[24]}}
  {output 1041 {out_req_o[56]}}
  {output 1045 {out_req_o[35]}}
  {output 1049 {out_req_o[14]}}
  {output 1050 {out_req_o[5]}}
  {output 1051 {out_req_o[28] out_req_o[46]}}
  {output 1055 {out_req_o[4]}}
  {output 1057 {out_req_o[36]}}
  {output 1059 {out_req_o[27]}}
  {output 1060 {out_req_o[33]}}
  {output 1061 {out_req_o[67]}}
  {output 1066 {out_req_o[60]}}
  {output 1067 {out_req_o[37]}}
  {output 1068 {out_req_o[16]}}
  {output 1069 {out_req_o[21]}}
  {output 1070 {out_req_o[53]}}
  {output 1071 {out_req_o[19]}}
  {output 1073 {out_req_o[51]}}
  {output 1074 {out_req_o[59]}}
  {output 1075 {out_req_o[48]}}
  {output 1076 {out_req_o[6] out_req_o[8] out_req_o[65]}}
  {output 1078 {out_req_o[38] out_req_o[40]}}
  {output 1080 {out_req_o[26]}}
  {output 1081 {out_req_o[58]}}
  {output 1082 {out_req_o[18]}}
  {output 1084 {out_req_o[50]}}
  {output 1088 {out_req_o[13]}}
  {output 1090 {out_req_o[17] out_req_o[45]}}
  {output 1092 {out_req_o[49]}}
  {output 1094 {out_req_o[29]}}
  {output 1095 {rsp_o[5]}}
  {output 1096 {out_req_o[7]}}
  {output 1097 {rsp_o[6]}}
  {output 1098 {out_req_o[25] out_req_o[39]}}
  {output 1100 {out_req_o[57]}}
  {output 1109 {out_req_o[61]}}
  {output 1125 {out_req_o[12]}}
  {output 1126 {out_req_o[44]}}
  {output 1130 {rsp_valid_o[0]}}
  {output 1135 {out_req_o[22]}}
  {output 1137 {out_req_o[54]}}
  {output 1138 {out_req_o[15]}}
  {output 1140 {out_req_o[47]}}
  {output 1142 {out_req_o[9] rsp_valid_o[1]}}
  {output 1143 {out_req_o[23]}}
  {output 1144 {out_req_o[11] out_req_o[41]}}
  {output 1145 {out_req_o[55]}}
  {output 1146 {out_req_o[43]}}
  {output 1162 {out_req_o[10]}}
  {output 1164 {out_req_o[42]}}
  {output 1349 {out_req_o[69] out_req_o[70]}}
  {output 1350 {out_req_o[68] out_req_o[71]}}
  {output 1351 {out_req_o[74]}}
  {output 1352 {out_req_o[72] out_req_o[73]}}
  {output 1353 {out_req_o[75]}}
  {output 1369 {out_req_o[90]}}
  {output 1382 {out_req_o[87] out_req_o[88]}}
  {output 1391 {out_req_o[115]}}
  {output 1400 {out_req_o[116]}}
  {output 1402 {out_req_o[89]}}
  {output 1403 {out_req_o[92] out_req_o[93]}}
  {output 1404 {out_req_o[86] out_req_o[91]}}
  {output 1410 {out_req_o[117]}}
  {output 1413 {out_req_o[85]}}
  {output 1423 {out_req_o[80]}}
  {output 1523 {out_req_o[94]}}
  {output 1575 {out_req_o[82]}}
  {output 1589 {out_req_o[103]}}
  {output 1595 {out_req_o[81]}}
  {output 1604 {out_req_o[100] out_req_o[109]}}
  {output 1606 {out_req_o[97] out_req_o[110] out_req_o[112]}}
  {output 1607 {out_req_o[98] out_req_o[105] out_req_o[107]}}
  {output 1608 {out_req_o[95] out_req_o[106] out_req_o[108]}}
  {output 1629 {out_req_o[101] out_req_o[113] out_req_valid_o}}
  {output 1630 {out_req_o[102] out_req_o[114]}}
  {output 1631 {out_req_o[99] out_req_o[111]}}
  {output 1632 {out_req_o[96] out_req_o[104]}}
}
dict set idscp_budgets idscp_periph {
  {input 0 {cc_req_i[69] cc_req_i[70] cc_req_i[71] cc_req_i[72] cc_req_i[73] ccp_req_i[69]
      ccp_req_i[70] ccp_req_i[71] ccp_req_i[72] ccp_req_i[73] cmp_req_i[72] cmp_req_i[73]
      dbg_req_i[69] dbg_req_i[70] dbg_req_i[71] dbg_req_i[72] dbg_req_i[73] err_axim_i[11]
      err_axim_i[12] err_axim_i[13] err_axim_i[14] err_axim_i[15] err_axim_i[56] err_axim_i[57]
      err_cc_voter_i[0] err_cc_voter_i[1] err_cc_voter_i[2] err_cc_voter_i[3] err_cc_voter_i[4]
      err_cc_voter_i[5] err_cc_voter_i[6] err_cc_voter_i[7] err_cc_voter_i[8] err_cc_voter_i[9]
      err_cc_voter_i[10] err_cc_voter_i[11] err_cc_voter_i[12] err_cc_voter_i[13]
      err_cc_voter_i[14] err_cc_voter_i[15] err_cc_voter_i[16] err_cc_voter_i[17]
      err_cc_voter_i[18] err_cc_voter_i[19] err_cc_voter_i[20] err_cc_voter_i[21]
      err_cc_voter_i[22] err_cc_voter_i[23] err_cc_voter_i[24] err_cc_voter_i[25]
      err_cc_voter_i[26] err_cc_voter_i[27] err_cc_voter_i[28] err_cc_voter_i[29]
      err_cc_voter_i[30] err_cc_voter_i[31] err_cc_voter_i[32] err_cc_voter_i[33]
      err_cc_voter_i[34] err_cc_voter_i[35] err_cc_voter_i[36] err_cc_voter_i[37]
      err_cc_voter_i[38] err_cc_voter_i[39] err_cc_voter_i[40] err_cc_voter_i[41]
      err_cc_voter_i[42] err_cc_voter_i[43] err_cc_voter_i[44] err_cc_voter_i[45]
      err_cc_voter_i[46] err_cc_voter_i[47] err_cc_voter_i[48] err_cc_voter_i[49]
      err_cc_voter_i[50] err_cc_voter_i[51] err_cc_voter_i[52] err_cc_voter_i[53]
      err_cc_voter_i[54] err_cc_voter_i[55] err_cc_voter_i[56] err_cc_voter_i[57]
      err_cmp_fw_i[0] err_cmp_fw_i[1] err_cmp_fw_i[2] err_cmp_fw_i[3] err_cmp_fw_i[4]
      err_cmp_fw_i[5] err_cmp_fw_i[6] err_cmp_fw_i[7] err_cmp_fw_i[8] err_cmp_fw_i[9]
      err_cmp_fw_i[10] err_cmp_fw_i[11] err_cmp_fw_i[12] err_cmp_fw_i[13] err_cmp_fw_i[14]
      err_cmp_fw_i[15] err_cmp_fw_i[51] err_cmp_fw_i[53] err_cmp_fw_i[54] err_cmp_fw_i[55]
      err_cmp_fw_i[57] err_dc_i[7] err_dc_i[8] err_dc_i[9] err_dc_i[10] err_dc_i[11]
      err_dc_i[12] err_dc_i[13] err_dc_i[14] err_dc_i[15] err_dc_i[55] err_dc_i[56]
      err_dc_i[57] err_dc_upd_i[7] err_dc_upd_i[8] err_dc_upd_i[9] err_dc_upd_i[10]
      err_dc_upd_i[11] err_dc_upd_i[12] err_dc_upd_i[13] err_dc_upd_i[14] err_dc_upd_i[15]
      err_dc_upd_i[51] err_dc_upd_i[52] err_dc_upd_i[55] err_dc_upd_i[56] err_dc_upd_i[57]
      err_ic_i[3] err_ic_i[5] err_ic_i[6] err_ic_i[7] err_ic_i[8] err_ic_i[9] err_ic_i[10]
      err_ic_i[11] err_ic_i[12] err_ic_i[13] err_ic_i[14] err_ic_i[15] err_ic_i[16]
      err_ic_i[17] err_ic_i[18] err_ic_i[51] err_ic_i[52] err_ic_i[53] err_ic_i[55]
      err_ic_i[56] err_ic_i[57] err_rf_i[5] err_rf_i[6] err_rf_i[7] err_rf_i[8] err_rf_i[9]
      err_rf_i[10] err_rf_i[11] err_rf_i[12] err_rf_i[13] err_rf_i[14] err_rf_i[15]
      err_rf_i[51] err_rf_i[53] err_rf_i[54] err_rf_i[56] err_rf_i[57] err_tcm_fw_i[0]
      err_tcm_fw_i[1] err_tcm_fw_i[2] err_tcm_fw_i[3] err_tcm_fw_i[4] err_tcm_fw_i[5]
      err_tcm_fw_i[6] err_tcm_fw_i[7] err_tcm_fw_i[8] err_tcm_fw_i[9] err_tcm_fw_i[10]
      err_tcm_fw_i[11] err_tcm_fw_i[12] err_tcm_fw_i[13] err_tcm_fw_i[14] err_tcm_fw_i[15]
      err_tcm_fw_i[51] err_tcm_fw_i[53] err_tcm_fw_i[54] err_tcm_fw_i[55] err_tcm_fw_i[57]
      extr_req_i[0] extr_req_i[1] extr_req_i[2] extr_req_i[3] extr_req_i[4] extr_req_i[5]
      extr_req_i[6] extr_req_i[7] extr_req_i[8] extr_req_i[9] extr_req_i[10] extr_req_i[11]
      extr_req_i[12] extr_req_i[13] extr_req_i[14] extr_req_i[15] extr_req_i[16] extr_req_i[17]
      extr_req_i[18] extr_req_i[19] extr_req_i[20] extr_req_i[21] extr_req_i[22] extr_req_i[23]
      extr_req_i[24] extr_req_i[25] extr_req_i[26] extr_req_i[27] extr_req_i[28] extr_req_i[29]
      extr_req_i[30] extr_req_i[31] extr_req_i[32] extr_req_i[33] extr_req_i[34] extr_req_i[35]
      extr_req_i[36] extr_req_i[37] extr_req_i[38] extr_req_i[69] extr_req_i[70] extr_req_i[71]
      extr_req_i[72] extr_req_i[73] extw_req_i[36] extw_req_i[37] extw_req_i[38] extw_req_i[69]
      extw_req_i[70] extw_req_i[71] extw_req_i[72] extw_req_i[73] fp_req_i[0] fp_req_i[1]
      fp_req_i[2] fp_req_i[3] fp_req_i[4] fp_req_i[5] fp_req_i[6] fp_req_i[7] fp_req_i[8]
      fp_req_i[9] fp_req_i[10] fp_req_i[11] fp_req_i[12] fp_req_i[13] fp_req_i[14] fp_req_i[15]
      fp_req_i[16] fp_req_i[17] fp_req_i[18] fp_req_i[19] fp_req_i[20] fp_req_i[21]
      fp_req_i[22] fp_req_i[23] fp_req_i[24] fp_req_i[25] fp_req_i[26] fp_req_i[27]
      fp_req_i[28] fp_req_i[29] fp_req_i[30] fp_req_i[31] fp_req_i[32] fp_req_i[33]
      fp_req_i[34] fp_req_i[35] fp_req_i[37] fp_req_i[38] fp_req_i[48] fp_req_i[49]
      fp_req_i[50] fp_req_i[51] fp_req_i[52] fp_req_i[53] fp_req_i[54] fp_req_i[55]
      fp_req_i[56] fp_req_i[57] fp_req_i[58] fp_req_i[59] fp_req_i[60] fp_req_i[61]
      fp_req_i[62] fp_req_i[63] fp_req_i[64] fp_req_i[65] fp_req_i[66] fp_req_i[67]
      fp_req_i[68] fp_req_i[72] fp_req_i[73] segment_req_ready_i segment_rsp_i[25]
      segment_rsp_i[26] segment_rsp_i[27] segment_rsp_i[28] segment_rsp_i[29] segment_rsp_i[30]
      segment_rsp_i[31] segment_rsp_i[32] tcmcfg_req_ready_i}}
  {input 635 {fp_req_i[70]}}
  {input 644 {fp_req_i[69]}}
  {input 648 {fp_req_i[71]}}
  {input 850 {ctq_pop_hart_i[2]}}
  {input 855 {ctq_pop_hart_i[1]}}
  {input 868 {ctq_pop_hart_i[0]}}
  {input 949 {fp_req_i[41] fp_req_i[44]}}
  {input 950 {fp_req_i[43] fp_req_i[46]}}
  {input 955 {fp_req_i[42] fp_req_i[47]}}
  {input 956 {fp_req_i[45]}}
  {input 960 {fp_req_i[40]}}
  {input 961 {fp_req_i[36]}}
  {input 968 {fp_req_i[39]}}
  {input 994 {fp_req_valid_i}}
  {input 1045 {segment_rsp_valid_i}}
  {input 1080 {tcmcfg_rsp_valid_i}}
  {input 1097 {cmp_req_i[56]}}
  {input 1098 {cmp_req_i[55]}}
  {input 1099 {cmp_req_i[57]}}
  {input 1100 {dbg_req_i[61]}}
  {input 1101 {cmp_req_i[60] dbg_req_i[65] extr_req_i[61]}}
  {input 1102 {extr_req_i[65]}}
  {input 1103 {extr_req_i[68]}}
  {input 1104 {dbg_req_i[68]}}
  {input 1105 {extr_req_i[67]}}
  {input 1107 {dbg_req_i[67]}}
  {input 1114 {extw_req_i[61] extw_req_i[65]}}
  {input 1115 {extw_req_i[68]}}
  {input 1118 {extw_req_i[67]}}
  {input 1121 {cmp_req_i[58]}}
  {input 1126 {extr_req_i[58]}}
  {input 1128 {cmp_req_i[59] dbg_req_i[64]}}
  {input 1130 {cmp_req_i[61]}}
  {input 1131 {dbg_req_i[58]}}
  {input 1132 {cmp_req_i[64] extr_req_i[64]}}
  {input 1133 {segment_rsp_i[0]}}
  {input 1134 {cmp_req_i[65] cmp_req_i[66] extr_req_i[63]}}
  {input 1135 {cmp_req_i[68] dbg_req_i[59] dbg_req_i[66]}}
  {input 1136 {extr_req_i[57] extr_req_i[66]}}
  {input 1137 {cmp_req_i[67] dbg_req_i[57] extr_req_i[60]}}
  {input 1138 {dbg_req_i[63] extr_req_i[59]}}
  {input 1139 {extw_req_i[58]}}
  {input 1140 {extr_req_i[62]}}
  {input 1141 {dbg_req_i[62]}}
  {input 1142 {dbg_req_i[60]}}
  {input 1144 {extw_req_i[64]}}
  {input 1147 {extw_req_i[63]}}
  {input 1148 {extw_req_i[66]}}
  {input 1149 {extw_req_i[57] extw_req_i[60]}}
  {input 1150 {extw_req_i[59]}}
  {input 1153 {extw_req_i[62]}}
  {input 1154 {tcmcfg_rsp_i[0]}}
  {input 1160 {segment_rsp_i[7] segment_rsp_i[10] segment_rsp_i[14] segment_rsp_i[20]
      segment_rsp_i[22]}}
  {input 1161 {segment_rsp_i[17]}}
  {input 1164 {cmp_req_i[62]}}
  {input 1166 {cmp_req_i[63] segment_rsp_i[1] segment_rsp_i[4] segment_rsp_i[6]
      segment_rsp_i[8] segment_rsp_i[9] segment_rsp_i[11] segment_rsp_i[12] segment_rsp_i[13]
      segment_rsp_i[15] segment_rsp_i[16] segment_rsp_i[21] segment_rsp_i[23] tcmcfg_rsp_i[7]
      tcmcfg_rsp_i[10] tcmcfg_rsp_i[14] tcmcfg_rsp_i[17] tcmcfg_rsp_i[20] tcmcfg_rsp_i[22]
      tcmcfg_rsp_i[28] tcmcfg_rsp_i[30] tcmcfg_rsp_i[32]}}
  {input 1167 {extr_req_i[54]}}
  {input 1169 {extr_req_i[56]}}
  {input 1171 {extr_req_i[55]}}
  {input 1173 {dbg_req_i[54] dbg_req_i[55]}}
  {input 1174 {dbg_req_i[56] tcmcfg_rsp_i[2] tcmcfg_rsp_i[3] tcmcfg_rsp_i[18] tcmcfg_rsp_i[19]
      tcmcfg_rsp_i[26]}}
  {input 1180 {extw_req_i[54]}}
  {input 1182 {extw_req_i[56]}}
  {input 1183 {segment_rsp_i[2] segment_rsp_i[3] segment_rsp_i[5] segment_rsp_i[18]
      segment_rsp_i[19] segment_rsp_i[24]}}
  {input 1184 {extw_req_i[55]}}
  {input 1186 {err_axis_i[58] err_dc_i[58] err_dtcm0_i[58] err_dtcm1_i[58] err_ic_i[58]
      err_itcm_i[58] err_rf_i[58] err_scrub_i[58] err_tcm_fw_i[58]}}
  {input 1189 {tcmcfg_rsp_i[1] tcmcfg_rsp_i[4] tcmcfg_rsp_i[5] tcmcfg_rsp_i[6] tcmcfg_rsp_i[8]
      tcmcfg_rsp_i[9] tcmcfg_rsp_i[11] tcmcfg_rsp_i[12] tcmcfg_rsp_i[13] tcmcfg_rsp_i[16]
      tcmcfg_rsp_i[21] tcmcfg_rsp_i[23] tcmcfg_rsp_i[24] tcmcfg_rsp_i[25] tcmcfg_rsp_i[27]
      tcmcfg_rsp_i[29]}}
  {input 1190 {tcmcfg_rsp_i[15] tcmcfg_rsp_i[31]}}
  {input 1192 {cmp_req_i[52]}}
  {input 1193 {cmp_req_i[54]}}
  {input 1195 {cmp_req_i[53]}}
  {input 1197 {cmp_req_valid_i dbg_req_i[53]}}
  {input 1201 {extr_req_i[53]}}
  {input 1205 {err_cmp_fw_i[58] err_dc_upd_i[58]}}
  {input 1207 {extr_req_i[51]}}
  {input 1208 {extw_req_i[51]}}
  {input 1210 {dbg_req_i[36]}}
  {input 1211 {err_axim_i[58]}}
  {input 1212 {dbg_req_i[51]}}
  {input 1218 {extw_req_i[53]}}
  {input 1224 {cmp_req_i[51]}}
  {input 1228 {tcm_init_done_i}}
  {input 1230 {cmp_req_i[50]}}
  {input 1232 {cmp_req_i[49]}}
  {input 1237 {extr_req_i[49]}}
  {input 1238 {rc_status_i[3] rc_status_i[8]}}
  {input 1239 {dbg_req_i[49] extw_req_i[49]}}
  {input 1249 {dbg_req_i[50]}}
  {input 1253 {extr_req_i[50] rc_status_i[2]}}
  {input 1254 {extr_req_i[52]}}
  {input 1255 {dbg_req_i[52]}}
  {input 1256 {extw_req_i[52]}}
  {input 1258 {err_cc_voter_i[58]}}
  {input 1259 {cc_req_i[55] cc_req_i[56] rc_status_i[0]}}
  {input 1260 {err_axim_i[0] err_axim_i[1] err_axim_i[2] err_axim_i[3] err_axim_i[4]
      err_axim_i[5] err_axim_i[6] err_axim_i[7] err_axim_i[8] err_axim_i[9] err_axim_i[10]
      err_axim_i[16] err_axim_i[17] err_axim_i[18] err_axim_i[19] err_axim_i[20] err_axim_i[21]
      err_axim_i[22] err_axim_i[23] err_axim_i[24] err_axim_i[25] err_axim_i[26] err_axim_i[27]
      err_axim_i[28] err_axim_i[29] err_axim_i[30] err_axim_i[31] err_axim_i[32] err_axim_i[33]
      err_axim_i[34] err_axim_i[35] err_axim_i[36] err_axim_i[37] err_axim_i[38] err_axim_i[39]
      err_axim_i[40] err_axim_i[41] err_axim_i[42] err_axim_i[43] err_axim_i[44] err_axim_i[45]
      err_axim_i[46] err_axim_i[47] err_axim_i[48] err_axim_i[49] err_axim_i[50] err_axim_i[51]
      err_axis_i[0] err_axis_i[1] err_axis_i[2] err_axis_i[3] err_axis_i[4] err_axis_i[5]
      err_axis_i[6] err_axis_i[7] err_axis_i[8] err_axis_i[9] err_axis_i[10] err_axis_i[11]
      err_axis_i[12] err_axis_i[13] err_axis_i[14] err_axis_i[15] err_axis_i[16] err_axis_i[17]
      err_axis_i[18] err_axis_i[19] err_axis_i[20] err_axis_i[21] err_axis_i[22] err_axis_i[23]
      err_axis_i[24] err_axis_i[25] err_axis_i[26] err_axis_i[27] err_axis_i[28] err_axis_i[29]
      err_axis_i[30] err_axis_i[31] err_axis_i[32] err_axis_i[33] err_axis_i[34] err_axis_i[35]
      err_axis_i[36] err_axis_i[37] err_axis_i[38] err_axis_i[39] err_axis_i[40] err_axis_i[41]
      err_axis_i[42] err_axis_i[43] err_axis_i[44] err_axis_i[45] err_axis_i[46] err_axis_i[47]
      err_axis_i[48] err_axis_i[49] err_axis_i[50] err_axis_i[51] err_axis_i[52] err_axis_i[53]
      err_axis_i[54] err_axis_i[55] err_axis_i[56] err_axis_i[57] err_cmp_fw_i[16]
      err_cmp_fw_i[17] err_cmp_fw_i[18] err_cmp_fw_i[19] err_cmp_fw_i[20] err_cmp_fw_i[21]
      err_cmp_fw_i[22] err_cmp_fw_i[23] err_cmp_fw_i[24] err_cmp_fw_i[25] err_cmp_fw_i[26]
      err_cmp_fw_i[27] err_cmp_fw_i[28] err_cmp_fw_i[29] err_cmp_fw_i[30] err_cmp_fw_i[31]
      err_cmp_fw_i[32] err_cmp_fw_i[33] err_cmp_fw_i[34] err_cmp_fw_i[35] err_cmp_fw_i[36]
      err_cmp_fw_i[37] err_cmp_fw_i[38] err_cmp_fw_i[39] err_cmp_fw_i[40] err_cmp_fw_i[41]
      err_cmp_fw_i[42] err_cmp_fw_i[43] err_cmp_fw_i[44] err_cmp_fw_i[45] err_cmp_fw_i[46]
      err_cmp_fw_i[47] err_cmp_fw_i[48] err_cmp_fw_i[49] err_cmp_fw_i[50] err_dc_upd_i[0]
      err_dc_upd_i[1] err_dc_upd_i[2] err_dc_upd_i[3] err_dc_upd_i[4] err_dc_upd_i[5]
      err_dc_upd_i[6] err_dc_upd_i[16] err_dc_upd_i[17] err_dc_upd_i[18] err_dc_upd_i[19]
      err_dc_upd_i[20] err_dc_upd_i[21] err_dc_upd_i[22] err_dc_upd_i[23] err_dc_upd_i[24]
      err_dc_upd_i[25] err_dc_upd_i[26] err_dc_upd_i[27] err_dc_upd_i[28] err_dc_upd_i[29]
      err_dc_upd_i[30] err_dc_upd_i[31] err_dc_upd_i[32] err_dc_upd_i[33] err_dc_upd_i[34]
      err_dc_upd_i[35] err_dc_upd_i[36] err_dc_upd_i[37] err_dc_upd_i[38] err_dc_upd_i[39]
      err_dc_upd_i[40] err_dc_upd_i[41] err_dc_upd_i[42] err_dc_upd_i[43] err_dc_upd_i[44]
      err_dc_upd_i[45] err_dc_upd_i[46] err_dc_upd_i[47] err_dc_upd_i[48] err_dc_upd_i[49]
      err_dc_upd_i[50] err_dtcm0_i[0] err_dtcm0_i[1] err_dtcm0_i[2] err_dtcm0_i[3]
      err_dtcm0_i[4] err_dtcm0_i[5] err_dtcm0_i[6] err_dtcm0_i[7] err_dtcm0_i[8] err_dtcm0_i[9]
      err_dtcm0_i[10] err_dtcm0_i[11] err_dtcm0_i[12] err_dtcm0_i[13] err_dtcm0_i[14]
      err_dtcm0_i[15] err_dtcm0_i[16] err_dtcm0_i[17] err_dtcm0_i[18] err_dtcm0_i[19]
      err_dtcm0_i[20] err_dtcm0_i[21] err_dtcm0_i[22] err_dtcm0_i[23] err_dtcm0_i[24]
      err_dtcm0_i[25] err_dtcm0_i[26] err_dtcm0_i[27] err_dtcm0_i[28] err_dtcm0_i[29]
      err_dtcm0_i[30] err_dtcm0_i[31] err_dtcm0_i[32] err_dtcm0_i[33] err_dtcm0_i[34]
      err_dtcm0_i[35] err_dtcm0_i[36] err_dtcm0_i[37] err_dtcm0_i[38] err_dtcm0_i[39]
      err_dtcm0_i[40] err_dtcm0_i[41] err_dtcm0_i[42] err_dtcm0_i[43] err_dtcm0_i[44]
      err_dtcm0_i[45] err_dtcm0_i[46] err_dtcm0_i[47] err_dtcm0_i[48] err_dtcm0_i[49]
      err_dtcm0_i[50] err_dtcm0_i[51] err_dtcm0_i[52] err_dtcm0_i[53] err_dtcm0_i[54]
      err_dtcm0_i[55] err_dtcm0_i[56] err_dtcm0_i[57] err_dtcm1_i[0] err_dtcm1_i[1]
      err_dtcm1_i[2] err_dtcm1_i[3] err_dtcm1_i[4] err_dtcm1_i[5] err_dtcm1_i[6] err_dtcm1_i[7]
      err_dtcm1_i[8] err_dtcm1_i[9] err_dtcm1_i[10] err_dtcm1_i[11] err_dtcm1_i[12]
      err_dtcm1_i[13] err_dtcm1_i[14] err_dtcm1_i[15] err_dtcm1_i[16] err_dtcm1_i[17]
      err_dtcm1_i[18] err_dtcm1_i[19] err_dtcm1_i[20] err_dtcm1_i[21] err_dtcm1_i[22]
      err_dtcm1_i[23] err_dtcm1_i[24] err_dtcm1_i[25] err_dtcm1_i[26] err_dtcm1_i[27]
      err_dtcm1_i[28] err_dtcm1_i[29] err_dtcm1_i[30] err_dtcm1_i[31] err_dtcm1_i[32]
      err_dtcm1_i[33] err_dtcm1_i[34] err_dtcm1_i[35] err_dtcm1_i[36] err_dtcm1_i[37]
      err_dtcm1_i[38] err_dtcm1_i[39] err_dtcm1_i[40] err_dtcm1_i[41] err_dtcm1_i[42]
      err_dtcm1_i[43] err_dtcm1_i[44] err_dtcm1_i[45] err_dtcm1_i[46] err_dtcm1_i[47]
      err_dtcm1_i[48] err_dtcm1_i[49] err_dtcm1_i[50] err_dtcm1_i[51] err_dtcm1_i[52]
      err_dtcm1_i[53] err_dtcm1_i[54] err_dtcm1_i[55] err_dtcm1_i[56] err_dtcm1_i[57]
      err_ic_i[0] err_ic_i[1] err_ic_i[2] err_ic_i[4] err_ic_i[19] err_ic_i[20] err_ic_i[21]
      err_ic_i[22] err_ic_i[23] err_ic_i[24] err_ic_i[25] err_ic_i[26] err_ic_i[27]
      err_ic_i[28] err_ic_i[29] err_ic_i[30] err_ic_i[31] err_ic_i[32] err_ic_i[33]
      err_ic_i[34] err_ic_i[35] err_ic_i[36] err_ic_i[37] err_ic_i[38] err_ic_i[39]
      err_ic_i[40] err_ic_i[41] err_ic_i[42] err_ic_i[43] err_ic_i[44] err_ic_i[45]
      err_ic_i[46] err_ic_i[47] err_ic_i[48] err_ic_i[49] err_ic_i[50] err_ic_i[54]
      err_itcm_i[0] err_itcm_i[1] err_itcm_i[2] err_itcm_i[3] err_itcm_i[4] err_itcm_i[5]
      err_itcm_i[6] err_itcm_i[7] err_itcm_i[8] err_itcm_i[9] err_itcm_i[10] err_itcm_i[11]
      err_itcm_i[12] err_itcm_i[13] err_itcm_i[14] err_itcm_i[15] err_itcm_i[16] err_itcm_i[17]
      err_itcm_i[18] err_itcm_i[19] err_itcm_i[20] err_itcm_i[21] err_itcm_i[22] err_itcm_i[23]
      err_itcm_i[24] err_itcm_i[25] err_itcm_i[26] err_itcm_i[27] err_itcm_i[28] err_itcm_i[29]
      err_itcm_i[30] err_itcm_i[31] err_itcm_i[32] err_itcm_i[33] err_itcm_i[34] err_itcm_i[35]
      err_itcm_i[36] err_itcm_i[37] err_itcm_i[38] err_itcm_i[39] err_itcm_i[40] err_itcm_i[41]
      err_itcm_i[42] err_itcm_i[43] err_itcm_i[44] err_itcm_i[45] err_itcm_i[46] err_itcm_i[47]
      err_itcm_i[48] err_itcm_i[49] err_itcm_i[50] err_itcm_i[51] err_itcm_i[52] err_itcm_i[53]
      err_itcm_i[54] err_itcm_i[55] err_itcm_i[56] err_itcm_i[57] err_rf_i[0] err_rf_i[1]
      err_rf_i[2] err_rf_i[3] err_rf_i[4] err_scrub_i[0] err_scrub_i[1] err_scrub_i[2]
      err_scrub_i[3] err_scrub_i[4] err_scrub_i[5] err_scrub_i[6] err_scrub_i[7] err_scrub_i[8]
      err_scrub_i[9] err_scrub_i[10] err_scrub_i[11] err_scrub_i[12] err_scrub_i[13]
      err_scrub_i[14] err_scrub_i[15] err_scrub_i[16] err_scrub_i[17] err_scrub_i[18]
      err_scrub_i[19] err_scrub_i[20] err_scrub_i[21] err_scrub_i[22] err_scrub_i[23]
      err_scrub_i[24] err_scrub_i[25] err_scrub_i[26] err_scrub_i[27] err_scrub_i[28]
      err_scrub_i[29] err_scrub_i[30] err_scrub_i[31] err_scrub_i[32] err_scrub_i[33]
      err_scrub_i[34] err_scrub_i[35] err_scrub_i[36] err_scrub_i[37] err_scrub_i[38]
      err_scrub_i[39] err_scrub_i[40] err_scrub_i[41] err_scrub_i[42] err_scrub_i[43]
      err_scrub_i[44] err_scrub_i[45] err_scrub_i[46] err_scrub_i[47] err_scrub_i[48]
      err_scrub_i[49] err_scrub_i[50] err_scrub_i[51] err_scrub_i[52] err_scrub_i[53]
      err_scrub_i[54] err_scrub_i[55] err_scrub_i[56] err_scrub_i[57] err_tcm_fw_i[16]
      err_tcm_fw_i[17] err_tcm_fw_i[18] err_tcm_fw_i[19] err_tcm_fw_i[20] err_tcm_fw_i[21]
      err_tcm_fw_i[22] err_tcm_fw_i[23] err_tcm_fw_i[24] err_tcm_fw_i[25] err_tcm_fw_i[26]
      err_tcm_fw_i[27] err_tcm_fw_i[28] err_tcm_fw_i[29] err_tcm_fw_i[30] err_tcm_fw_i[31]
      err_tcm_fw_i[32] err_tcm_fw_i[33] err_tcm_fw_i[34] err_tcm_fw_i[35] err_tcm_fw_i[36]
      err_tcm_fw_i[37] err_tcm_fw_i[38] err_tcm_fw_i[39] err_tcm_fw_i[40] err_tcm_fw_i[41]
      err_tcm_fw_i[42] err_tcm_fw_i[43] err_tcm_fw_i[44] err_tcm_fw_i[45] err_tcm_fw_i[46]
      err_tcm_fw_i[47] err_tcm_fw_i[48] err_tcm_fw_i[49] err_tcm_fw_i[50]}}
  {input 1261 {cc_req_i[57] err_dc_i[0] err_dc_i[1] err_dc_i[2] err_dc_i[3] err_dc_i[4]
      err_dc_i[5] err_dc_i[6] err_dc_i[16] err_dc_i[17] err_dc_i[18] err_dc_i[19] err_dc_i[20]
      err_dc_i[21] err_dc_i[22] err_dc_i[23] err_dc_i[24] err_dc_i[25] err_dc_i[26]
      err_dc_i[27] err_dc_i[28] err_dc_i[29] err_dc_i[30] err_dc_i[31] err_dc_i[32]
      err_dc_i[33] err_dc_i[34] err_dc_i[35] err_dc_i[36] err_dc_i[37] err_dc_i[38]
      err_dc_i[39] err_dc_i[40] err_dc_i[41] err_dc_i[42] err_dc_i[43] err_dc_i[44]
      err_dc_i[45] err_dc_i[46] err_dc_i[47] err_dc_i[48] err_dc_i[49] err_dc_i[50]
      err_dc_i[51] err_dc_i[52] err_rf_i[52] err_tcm_fw_i[52]}}
  {input 1262 {cmp_bus_err_i[0] cmp_bus_err_i[1] err_cmp_fw_i[52] err_dc_upd_i[53]}}
  {input 1263 {cc_req_i[60]}}
  {input 1264 {err_axim_i[52] extr_req_valid_i extw_req_i[50]}}
  {input 1266 {cmp_req_i[0] cmp_req_i[1] cmp_req_i[2] cmp_req_i[3] cmp_req_i[4] cmp_req_i[5]
      cmp_req_i[6] cmp_req_i[7] cmp_req_i[8] cmp_req_i[9] cmp_req_i[10] cmp_req_i[11]
      cmp_req_i[12] cmp_req_i[13] cmp_req_i[14] cmp_req_i[15] cmp_req_i[16] cmp_req_i[17]
      cmp_req_i[18] cmp_req_i[19] cmp_req_i[20] cmp_req_i[21] cmp_req_i[22] cmp_req_i[23]
      cmp_req_i[24] cmp_req_i[25] cmp_req_i[26] cmp_req_i[27] cmp_req_i[28] cmp_req_i[29]
      cmp_req_i[30] cmp_req_i[31] cmp_req_i[32] cmp_req_i[33] cmp_req_i[34] cmp_req_i[35]
      cmp_req_i[36] cmp_req_i[37] cmp_req_i[38] cmp_req_i[39] cmp_req_i[40] cmp_req_i[41]
      cmp_req_i[42] cmp_req_i[43] cmp_req_i[44] cmp_req_i[45] cmp_req_i[46] cmp_req_i[47]
      cmp_req_i[48] cmp_req_i[69] cmp_req_i[70] cmp_req_i[71]}}
  {input 1268 {err_dc_i[53]}}
  {input 1270 {cc_req_i[68]}}
  {input 1274 {voter_count_i[0]}}
  {input 1275 {cc_req_i[64] inj_done_i[5] rc_status_i[7]}}
  {input 1276 {cc_req_i[66]}}
  {input 1277 {cc_req_i[65] ccp_req_i[55] ccp_req_i[56] err_rf_i[16] err_rf_i[17] err_rf_i[18]
      err_rf_i[19] err_rf_i[20] err_rf_i[21] err_rf_i[22] err_rf_i[23] err_rf_i[24]
      err_rf_i[25] err_rf_i[26] err_rf_i[27] err_rf_i[28] err_rf_i[29] err_rf_i[30]
      err_rf_i[31] err_rf_i[32] err_rf_i[33] err_rf_i[34] err_rf_i[35] err_rf_i[36]
      err_rf_i[37] err_rf_i[38] err_rf_i[39] err_rf_i[40] err_rf_i[41] err_rf_i[42]
      err_rf_i[43] err_rf_i[44] err_rf_i[45] err_rf_i[46] err_rf_i[47] err_rf_i[48]
      err_rf_i[49] err_rf_i[50] err_rf_i[55] err_tcm_fw_i[56] inj_done_i[6] voter_count_i[3]}}
  {input 1278 {ccp_req_i[57]}}
  {input 1279 {rc_status_i[5]}}
  {input 1280 {cc_req_i[67] ccp_req_i[60] err_dc_upd_i[54]}}
  {input 1281 {err_cmp_fw_i[56]}}
  {input 1283 {cc_req_i[58]}}
  {input 1284 {voter_count_i[1]}}
  {input 1285 {err_dc_i[54] voter_count_i[9] voter_count_i[13]}}
  {input 1286 {err_axim_i[53] err_axim_i[54] err_axim_i[55] voter_count_i[26] voter_count_i[31]}}
  {input 1287 {voter_count_i[4] voter_count_i[6] voter_count_i[12] voter_count_i[21]
      voter_count_i[22] voter_count_i[28] voter_count_i[30]}}
  {input 1288 {voter_count_i[8] voter_count_i[17] voter_count_i[18] voter_count_i[25]}}
  {input 1289 {cc_req_i[59] voter_count_i[16] voter_count_i[20] voter_count_i[27]
      voter_count_i[29]}}
  {input 1290 {voter_count_i[2] voter_count_i[24]}}
  {input 1291 {cc_req_i[61] voter_count_i[15] voter_count_i[23]}}
  {input 1292 {voter_count_i[14]}}
  {input 1293 {voter_count_i[7] voter_count_i[19]}}
  {input 1294 {voter_count_i[5]}}
  {input 1295 {voter_count_i[11]}}
  {input 1296 {extw_req_valid_i voter_count_i[10]}}
  {input 1300 {ccp_req_i[53] ccp_req_i[64] dbg_req_i[44] dbg_req_i[47]}}
  {input 1301 {ccp_req_i[65] ccp_req_i[66]}}
  {input 1302 {ccp_req_i[68] dbg_req_i[40] dbg_req_i[43] extr_req_i[42] inj_done_i[7]}}
  {input 1304 {extr_req_i[41] extr_req_i[48]}}
  {input 1305 {ccp_req_i[67] dbg_req_i[46] extr_req_i[40] extr_req_i[44]}}
  {input 1306 {extr_req_i[45]}}
  {input 1307 {ccp_req_i[59] dbg_req_i[45] extr_req_i[47]}}
  {input 1308 {dbg_req_i[42]}}
  {input 1309 {ccp_req_i[61]}}
  {input 1310 {dbg_req_valid_i extw_req_i[48]}}
  {input 1311 {dbg_req_i[48] extr_req_i[46] extw_req_i[40] extw_req_i[43] extw_req_i[45]
      extw_req_i[47]}}
  {input 1312 {extw_req_i[42] extw_req_i[44] extw_req_i[46]}}
  {input 1313 {extw_req_i[41] inj_done_i[8]}}
  {input 1314 {dbg_req_i[41]}}
  {input 1316 {extr_req_i[43]}}
  {input 1323 {extw_req_i[31]}}
  {input 1324 {extw_req_i[0]}}
  {input 1326 {cc_req_i[62]}}
  {input 1327 {ccp_req_valid_i}}
  {input 1328 {cc_req_i[63]}}
  {input 1332 {dbg_req_i[35]}}
  {input 1335 {extw_req_i[32] extw_req_i[33] extw_req_i[34] extw_req_i[35]}}
  {input 1336 {dbg_req_i[32]}}
  {input 1337 {extw_req_i[39]}}
  {input 1339 {cc_bus_err_i}}
  {input 1343 {ccp_req_i[62] ctq_pop_valid_i}}
  {input 1344 {ccp_req_i[58]}}
  {input 1345 {ccp_req_i[63]}}
  {input 1348 {cc_req_valid_i}}
  {input 1349 {extr_req_i[39]}}
  {input 1350 {cc_req_i[36] ccp_req_i[52] extw_req_i[1] extw_req_i[2] extw_req_i[3]
      extw_req_i[4] extw_req_i[5] extw_req_i[6] extw_req_i[7] extw_req_i[8] extw_req_i[9]
      extw_req_i[10] extw_req_i[11] extw_req_i[12] extw_req_i[13] extw_req_i[14] extw_req_i[15]
      extw_req_i[16] extw_req_i[17] extw_req_i[18] extw_req_i[19] extw_req_i[20] extw_req_i[21]
      extw_req_i[22] extw_req_i[23] extw_req_i[24] extw_req_i[25] extw_req_i[26] extw_req_i[27]
      extw_req_i[28] extw_req_i[29] extw_req_i[30]}}
  {input 1351 {ccp_req_i[54]}}
  {input 1353 {cc_req_i[52]}}
  {input 1355 {cc_req_i[54]}}
  {input 1356 {dbg_req_i[38]}}
  {input 1357 {cc_req_i[53] dbg_req_i[37]}}
  {input 1358 {dbg_req_i[33]}}
  {input 1359 {dbg_req_i[39]}}
  {input 1367 {dbg_req_i[34]}}
  {input 1376 {dbg_req_i[0] dbg_req_i[1] dbg_req_i[2] dbg_req_i[3] dbg_req_i[4] dbg_req_i[5]
      dbg_req_i[6] dbg_req_i[7]}}
  {input 1377 {ccp_req_i[50]}}
  {input 1378 {ccp_req_i[51]}}
  {input 1386 {cc_req_i[51]}}
  {input 1390 {ccp_req_i[49]}}
  {input 1393 {cc_req_i[0] cc_req_i[1] cc_req_i[50]}}
  {input 1395 {cc_req_i[49]}}
  {input 1400 {ccp_req_i[36]}}
  {input 1401 {cc_req_i[2] cc_req_i[3] cc_req_i[4]}}
  {input 1406 {ccp_req_i[8] ccp_req_i[10]}}
  {input 1407 {cc_req_i[5] cc_req_i[6] cc_req_i[7] cc_req_i[32] cc_req_i[38] cc_req_i[40]
      cc_req_i[41] cc_req_i[42] cc_req_i[43] ccp_req_i[35]}}
  {input 1408 {cc_req_i[8] cc_req_i[10] cc_req_i[14] cc_req_i[15] ccp_req_i[0] ccp_req_i[1]
      ccp_req_i[2] ccp_req_i[3] ccp_req_i[4] ccp_req_i[5] ccp_req_i[6] ccp_req_i[7]
      ccp_req_i[14] ccp_req_i[15] ccp_req_i[24] ccp_req_i[25]}}
  {input 1409 {cc_req_i[24] cc_req_i[25] cc_req_i[31] cc_req_i[35] dbg_req_i[8] dbg_req_i[9]
      dbg_req_i[10] dbg_req_i[11] dbg_req_i[12] dbg_req_i[13] dbg_req_i[14] dbg_req_i[15]}}
  {input 1413 {cc_req_i[33]}}
  {input 1414 {ccp_req_i[16] ccp_req_i[17] ccp_req_i[18] ccp_req_i[19] ccp_req_i[20]
      ccp_req_i[21] ccp_req_i[22] ccp_req_i[23] dbg_req_i[17] dbg_req_i[18] dbg_req_i[19]
      dbg_req_i[20] dbg_req_i[21] dbg_req_i[22]}}
  {input 1416 {cc_req_i[16] cc_req_i[17] cc_req_i[18] cc_req_i[19] cc_req_i[20] cc_req_i[21]
      cc_req_i[22] cc_req_i[23] dbg_req_i[24] dbg_req_i[25] dbg_req_i[31]}}
  {input 1417 {dbg_req_i[26] dbg_req_i[27] dbg_req_i[28] dbg_req_i[29] dbg_req_i[30]}}
  {input 1418 {ccp_req_i[26] ccp_req_i[27] ccp_req_i[28] ccp_req_i[29] ccp_req_i[30]
      dbg_req_i[16] dbg_req_i[23]}}
  {input 1420 {cc_req_i[26] cc_req_i[27] cc_req_i[28] cc_req_i[29] cc_req_i[30]}}
  {input 1421 {ccp_req_i[31] ccp_req_i[32] ccp_req_i[33] ccp_req_i[38] ccp_req_i[40]
      ccp_req_i[41] ccp_req_i[42] ccp_req_i[43] ccp_req_i[44] ccp_req_i[45] ccp_req_i[46]
      ccp_req_i[47] ccp_req_i[48]}}
  {input 1426 {ccp_req_i[9] ccp_req_i[11] ccp_req_i[12] ccp_req_i[13]}}
  {input 1427 {cc_req_i[44] cc_req_i[45] cc_req_i[46] cc_req_i[47] cc_req_i[48]}}
  {input 1428 {cc_req_i[9] cc_req_i[11] cc_req_i[12] cc_req_i[13]}}
  {input 1431 {ccp_req_i[34]}}
  {input 1433 {cc_req_i[34]}}
  {input 1443 {ccp_req_i[39]}}
  {input 1444 {cc_req_i[39]}}
  {input 1448 {ccp_req_i[37]}}
  {input 1449 {cc_req_i[37]}}
  {input 1643 {rc_status_i[4]}}
  {input 1668 {ic_check_busy_i rc_status_i[9]}}
  {input 1736 {inj_done_i[3]}}
  {input 1740 {rc_status_i[1]}}
  {input 1756 {rc_status_i[6]}}
  {input 1787 {inj_done_i[4]}}
  {input 2155 {inj_done_i[1]}}
  {input 2173 {inj_done_i[2]}}
  {input 2272 {inj_done_i[0]}}
  {output 0 {cc_irq_o[6] cc_irq_o[7] cc_irq_o[8] cc_irq_o[9] cc_irq_o[10] cc_irq_o[11]
      cc_irq_o[12] cc_irq_o[13] cc_irq_o[14] cc_irq_o[15] cmp_irq_o[2] cmp_irq_o[3]
      cmp_irq_o[4] cmp_irq_o[5] cmp_irq_o[6] cmp_irq_o[7] cmp_irq_o[8] cmp_irq_o[9]
      cmp_irq_o[10] cmp_irq_o[11] cmp_irq_o[12] cmp_irq_o[13] cmp_irq_o[14] cmp_irq_o[15]
      cmp_irq_o[21] cmp_irq_o[22] cmp_irq_o[23] cmp_irq_o[24] cmp_irq_o[25] cmp_irq_o[26]
      cmp_irq_o[27] cmp_irq_o[28] cmp_irq_o[29] cmp_irq_o[30] cmp_irq_o[31] cmp_irq_o[32]
      cmp_irq_o[33] cmp_irq_o[34] extw_rsp_o[1] extw_rsp_o[2] extw_rsp_o[3] extw_rsp_o[4]
      extw_rsp_o[5] extw_rsp_o[6] extw_rsp_o[7] extw_rsp_o[8] extw_rsp_o[9] extw_rsp_o[10]
      extw_rsp_o[11] extw_rsp_o[12] extw_rsp_o[13] extw_rsp_o[14] extw_rsp_o[15] extw_rsp_o[16]
      extw_rsp_o[17] extw_rsp_o[18] extw_rsp_o[19] extw_rsp_o[20] extw_rsp_o[21] extw_rsp_o[22]
      extw_rsp_o[23] extw_rsp_o[24] extw_rsp_o[25] extw_rsp_o[26] extw_rsp_o[27] extw_rsp_o[28]
      extw_rsp_o[29] extw_rsp_o[30] extw_rsp_o[31] extw_rsp_o[32] segment_req_o[24]
      segment_req_o[25] segment_req_o[26] segment_req_o[27] segment_req_o[28] segment_req_o[29]
      segment_req_o[30] segment_req_o[31] segment_req_o[35] segment_req_o[37] segment_req_o[38]
      segment_req_o[49] segment_req_o[50] segment_req_o[51] segment_req_o[52] segment_req_o[53]
      segment_req_o[54] segment_req_o[55] segment_req_o[56] segment_req_o[57] segment_req_o[58]
      segment_req_o[59] segment_req_o[60] segment_req_o[61] segment_req_o[62] segment_req_o[63]
      segment_req_o[64] segment_req_o[65] segment_req_o[66] segment_req_o[67] segment_req_o[68]
      segment_req_o[69] segment_req_o[70] segment_req_o[71] segment_req_o[72] segment_req_o[73]
      tcmcfg_req_o[13] tcmcfg_req_o[14] tcmcfg_req_o[15] tcmcfg_req_o[49] tcmcfg_req_o[50]
      tcmcfg_req_o[51] tcmcfg_req_o[52] tcmcfg_req_o[53] tcmcfg_req_o[54] tcmcfg_req_o[55]
      tcmcfg_req_o[56] tcmcfg_req_o[57] tcmcfg_req_o[58] tcmcfg_req_o[59] tcmcfg_req_o[60]
      tcmcfg_req_o[61] tcmcfg_req_o[62] tcmcfg_req_o[63] tcmcfg_req_o[64] tcmcfg_req_o[65]
      tcmcfg_req_o[66] tcmcfg_req_o[67] tcmcfg_req_o[68] tcmcfg_req_o[69] tcmcfg_req_o[70]
      tcmcfg_req_o[71]}}
  {output 33 {cmp_irq_o[16] cmp_irq_o[17] cmp_irq_o[35] cmp_irq_o[36]}}
  {output 35 {cc_irq_o[0] cc_irq_o[1] cc_irq_o[3] cc_irq_o[16] cc_irq_o[17] cmp_irq_o[0]
      cmp_irq_o[19]}}
  {output 36 {cmp_irq_o[1] cmp_irq_o[18] cmp_irq_o[20]}}
  {output 38 {cc_irq_o[2] cc_irq_o[4] cc_irq_o[5] cmp_irq_o[37]}}
  {output 40 {cc_irq_o[18]}}
  {output 750 {err_fatal_o err_uncorrected_o}}
  {output 1048 {fp_req_ready_o}}
  {output 1119 {tcmcfg_req_o[24] tcmcfg_req_o[25] tcmcfg_req_o[26] tcmcfg_req_o[27]
      tcmcfg_req_o[28] tcmcfg_req_o[29] tcmcfg_req_o[30] tcmcfg_req_o[31]}}
  {output 1126 {segment_req_o[13] segment_req_o[14] segment_req_o[15] segment_req_o[19]
      segment_req_o[20] segment_req_o[21] segment_req_o[22] segment_req_o[23]}}
  {output 1128 {tcmcfg_req_o[16] tcmcfg_req_o[17] tcmcfg_req_o[18] tcmcfg_req_o[19]
      tcmcfg_req_o[20] tcmcfg_req_o[21] tcmcfg_req_o[22] tcmcfg_req_o[23]}}
  {output 1140 {segment_req_o[12]}}
  {output 1144 {tcmcfg_req_o[1]}}
  {output 1150 {segment_req_o[16] segment_req_o[17] segment_req_o[18]}}
  {output 1153 {ctq_peek_o[75] ctq_peek_o[76]}}
  {output 1154 {ctq_peek_o[67] ctq_peek_o[68] ctq_peek_o[72] ctq_peek_o[73] ctq_peek_o[74]
      ctq_peek_o[77] ctq_peek_o[78] ctq_peek_o[79] ctq_peek_o[80] ctq_peek_o[82] ctq_peek_o[83]
      ctq_peek_o[84] ctq_peek_o[85] ctq_peek_o[86]}}
  {output 1156 {ctq_peek_o[69] rc_resv_clear_o[0]}}
  {output 1157 {ctq_peek_o[70] ctq_peek_o[71] ctq_peek_o[81] ctq_peek_o[87] ctq_peek_o[88]
      ctq_peek_o[89]}}
  {output 1160 {ctq_peek_o[92] ctq_peek_o[93] ctq_peek_o[94] ctq_peek_o[95]}}
  {output 1161 {rc_resv_clear_o[1]}}
  {output 1162 {segment_req_o[1] segment_req_o[2] segment_req_o[3] segment_req_o[4]
      segment_req_o[5] segment_req_o[6] segment_req_o[7] segment_req_o[8] segment_req_o[9]
      segment_req_o[10] segment_req_o[11]}}
  {output 1163 {ctq_peek_o[90] ctq_peek_o[91]}}
  {output 1166 {ctq_peek_o[104] ctq_peek_o[105] ctq_peek_o[106] ctq_peek_o[107] ctq_peek_o[108]
      ctq_peek_o[109] ctq_peek_o[110] ctq_peek_o[111] ctq_peek_o[112] ctq_peek_o[114]
      ctq_peek_o[115] ctq_peek_o[116] ctq_peek_o[117] ctq_peek_o[118] ctq_peek_o[124]
      ctq_peek_o[125] ctq_peek_o[126] ctq_peek_o[127] ctq_peek_o[129]}}
  {output 1169 {ctq_peek_o[103] ctq_peek_o[113] ctq_peek_o[119] ctq_peek_o[120] ctq_peek_o[121]
      ctq_peek_o[122] ctq_peek_o[123] ctq_peek_o[128] tcmcfg_req_o[0]}}
  {output 1170 {ctq_peek_o[8] ctq_peek_o[9] ctq_peek_o[97]}}
  {output 1171 {ctq_peek_o[0] ctq_peek_o[1] ctq_peek_o[5] ctq_peek_o[6] ctq_peek_o[7]
      ctq_peek_o[10] ctq_peek_o[11] ctq_peek_o[12] ctq_peek_o[13] ctq_peek_o[15] ctq_peek_o[16]
      ctq_peek_o[17] ctq_peek_o[18] ctq_peek_o[19] tcmcfg_req_o[34] tcmcfg_req_o[35]}}
  {output 1172 {ctq_peek_o[96]}}
  {output 1173 {ctq_peek_o[2] ctq_peek_o[99] ctq_peek_o[100]}}
  {output 1174 {ctq_peek_o[3] ctq_peek_o[4] ctq_peek_o[14] ctq_peek_o[20] ctq_peek_o[21]
      ctq_peek_o[22]}}
  {output 1175 {ctq_peek_o[101] ctq_peek_o[102]}}
  {output 1177 {ctq_peek_o[25] ctq_peek_o[26] ctq_peek_o[27] ctq_peek_o[28]}}
  {output 1179 {ctq_peek_o[98]}}
  {output 1180 {ctq_peek_o[23] ctq_peek_o[24]}}
  {output 1186 {segment_req_o[0]}}
  {output 1187 {ctq_peek_o[30]}}
  {output 1188 {ctq_peek_o[37] ctq_peek_o[38] ctq_peek_o[39] ctq_peek_o[40] ctq_peek_o[41]
      ctq_peek_o[42] ctq_peek_o[43] ctq_peek_o[44] ctq_peek_o[45] ctq_peek_o[47] ctq_peek_o[48]
      ctq_peek_o[49] ctq_peek_o[50] ctq_peek_o[51] ctq_peek_o[57] ctq_peek_o[58] ctq_peek_o[59]
      ctq_peek_o[60] ctq_peek_o[62]}}
  {output 1189 {ctq_peek_o[29]}}
  {output 1190 {ctq_peek_o[36] ctq_peek_o[46] ctq_peek_o[52] ctq_peek_o[53] ctq_peek_o[54]
      ctq_peek_o[55] ctq_peek_o[56] ctq_peek_o[61] ic_enable_o}}
  {output 1192 {ctq_peek_o[130]}}
  {output 1194 {ctq_peek_o[32] ctq_peek_o[33]}}
  {output 1196 {ctq_peek_o[35]}}
  {output 1197 {ctq_peek_o[31] ctq_peek_o[34]}}
  {output 1205 {rc_ctrl_o[7]}}
  {output 1208 {rc_ctrl_o[63]}}
  {output 1212 {rc_ctrl_o[2] rc_ctrl_o[3] rc_ctrl_o[22]}}
  {output 1213 {ctq_peek_o[63]}}
  {output 1214 {rc_ctrl_o[46] rc_ctrl_o[54] rc_ctrl_o[69]}}
  {output 1217 {rc_ctrl_o[11] rc_ctrl_o[16] rc_ctrl_o[24] rc_ctrl_o[26] rc_ctrl_o[29]
      rc_ctrl_o[45] rc_ctrl_o[52]}}
  {output 1218 {rc_ctrl_o[28] rc_ctrl_o[70]}}
  {output 1219 {rc_ctrl_o[44] rc_ctrl_o[49] rc_ctrl_o[50] rc_ctrl_o[51] rc_ctrl_o[56]
      rc_ctrl_o[58] rc_ctrl_o[60] rc_ctrl_o[62] rc_ctrl_o[64] rc_ctrl_o[68]}}
  {output 1220 {rc_ctrl_o[20]}}
  {output 1221 {rc_ctrl_o[55]}}
  {output 1223 {rc_ctrl_o[66]}}
  {output 1224 {rc_ctrl_o[41]}}
  {output 1225 {rc_ctrl_o[6]}}
  {output 1226 {rc_ctrl_o[5] rc_ctrl_o[47] rc_ctrl_o[48] rc_ctrl_o[53] rc_ctrl_o[61]
      rc_ctrl_o[67]}}
  {output 1230 {segment_req_o[34] tcmcfg_req_o[12]}}
  {output 1231 {rc_ctrl_o[43] segment_req_o[33]}}
  {output 1232 {rc_ctrl_o[65]}}
  {output 1233 {tcmcfg_req_o[11]}}
  {output 1236 {rc_ctrl_o[12] rc_ctrl_o[21] rc_ctrl_o[32]}}
  {output 1240 {rc_ctrl_o[57]}}
  {output 1241 {rc_ctrl_o[9] rc_ctrl_o[13] rc_ctrl_o[14] rc_ctrl_o[15] rc_ctrl_o[17]
      rc_ctrl_o[19] rc_ctrl_o[23] rc_ctrl_o[25] rc_ctrl_o[27] rc_ctrl_o[31] rc_ctrl_o[33]}}
  {output 1243 {ctq_peek_o[64] ctq_peek_o[131] dbg_req_ready_o}}
  {output 1244 {rc_ctrl_o[8]}}
  {output 1245 {rc_ctrl_o[42]}}
  {output 1246 {rc_ctrl_o[39] rc_ctrl_o[40]}}
  {output 1248 {rc_ctrl_o[59]}}
  {output 1250 {rc_ctrl_o[18]}}
  {output 1251 {segment_req_o[32]}}
  {output 1253 {segment_req_o[42]}}
  {output 1255 {rc_ctrl_o[10] rc_ctrl_o[30]}}
  {output 1256 {extr_rsp_o[1] extr_rsp_o[2] extr_rsp_o[3] extr_rsp_o[4] extr_rsp_o[5]
      extr_rsp_o[6] extr_rsp_o[7] extr_rsp_o[8] extr_rsp_o[9] extr_rsp_o[10] extr_rsp_o[11]
      extr_rsp_o[12] extr_rsp_o[13] extr_rsp_o[14] extr_rsp_o[15] extr_rsp_o[16] extr_rsp_o[17]
      extr_rsp_o[18] extr_rsp_o[19] extr_rsp_o[20] extr_rsp_o[21] extr_rsp_o[22] extr_rsp_o[23]
      extr_rsp_o[24] extr_rsp_o[25] extr_rsp_o[26] extr_rsp_o[27] extr_rsp_o[28] extr_rsp_o[29]
      extr_rsp_o[30] extr_rsp_o[31] extr_rsp_o[32]}}
  {output 1257 {rc_ctrl_o[4]}}
  {output 1262 {fp_rsp_o[0]}}
  {output 1267 {segment_req_o[45]}}
  {output 1270 {ctq_peek_o[133] dbg_rsp_o[1]}}
  {output 1271 {ctq_peek_o[66] dbg_rsp_o[17] dbg_rsp_o[18] segment_req_o[40]}}
  {output 1272 {dbg_rsp_o[2]}}
  {output 1274 {segment_req_o[39]}}
  {output 1276 {ctq_peek_o[65]}}
  {output 1277 {dbg_rsp_o[6]}}
  {output 1279 {segment_req_o[36]}}
  {output 1280 {dbg_rsp_o[15]}}
  {output 1281 {segment_req_o[41]}}
  {output 1283 {dbg_rsp_o[22]}}
  {output 1285 {segment_req_o[47]}}
  {output 1286 {dbg_rsp_o[12] dbg_rsp_o[16]}}
  {output 1287 {dbg_rsp_o[28] dbg_rsp_o[32] segment_req_o[48]}}
  {output 1289 {dbg_rsp_o[27] segment_req_o[46]}}
  {output 1290 {dbg_rsp_o[4] dbg_rsp_o[8]}}
  {output 1291 {dbg_rsp_o[11] fp_rsp_o[2] segment_req_o[43] segment_req_o[44] tcmcfg_req_o[10]}}
  {output 1292 {fp_rsp_o[6]}}
  {output 1293 {dbg_rsp_o[5] dbg_rsp_o[9] dbg_rsp_o[10]}}
  {output 1294 {dbg_rsp_o[13] dbg_rsp_o[14]}}
  {output 1295 {dbg_rsp_o[21]}}
  {output 1298 {dbg_rsp_o[31]}}
  {output 1299 {inj_o[105] inj_o[106]}}
  {output 1300 {dbg_rsp_o[3] dbg_rsp_o[7]}}
  {output 1301 {dbg_rsp_o[25] dbg_rsp_o[26]}}
  {output 1302 {dbg_rsp_o[20] dbg_rsp_o[24] dbg_rsp_o[29] fp_rsp_o[14] inj_o[49]}}
  {output 1303 {dbg_rsp_o[19] dbg_rsp_o[23] inj_o[98]}}
  {output 1304 {tcmcfg_req_o[33]}}
  {output 1305 {ctq_peek_o[132]}}
  {output 1307 {fp_rsp_o[10] inj_o[97] inj_o[110]}}
  {output 1310 {inj_o[96]}}
  {output 1311 {inj_o[48] inj_o[53] inj_o[59]}}
  {output 1312 {inj_o[52] inj_o[103]}}
  {output 1313 {inj_o[62] tcmcfg_req_o[9]}}
  {output 1314 {cmp_rsp_o[0] inj_o[57]}}
  {output 1315 {dbg_rsp_o[30] fp_rsp_o[26]}}
  {output 1316 {tcmcfg_req_o[8]}}
  {output 1317 {inj_o[60]}}
  {output 1318 {fp_rsp_o[4] fp_rsp_o[5]}}
  {output 1319 {fp_rsp_o[7] inj_o[143] tcmcfg_req_o[3]}}
  {output 1320 {fp_rsp_o[11] fp_rsp_o[12] fp_rsp_o[15] inj_o[100] inj_o[104] tcmcfg_req_o[4]}}
  {output 1321 {fp_rsp_o[3] fp_rsp_o[27] fp_rsp_o[29] fp_rsp_o[30] fp_rsp_o[31] inj_o[101]
      inj_o[102] inj_o[109] inj_o[135]}}
  {output 1322 {cmp_rsp_o[2] inj_o[51] inj_o[54] inj_o[78] inj_o[107] inj_o[113]
      tcmcfg_req_o[2]}}
  {output 1323 {inj_o[61] inj_o[108]}}
  {output 1325 {fp_rsp_o[13]}}
  {output 1326 {fp_rsp_o[20] fp_rsp_o[22] fp_rsp_o[23] tcmcfg_req_o[6]}}
  {output 1327 {inj_o[136] segment_req_valid_o}}
  {output 1328 {inj_o[2] inj_o[50] inj_o[73] inj_o[99] inj_o[114] inj_o[115] inj_o[127]}}
  {output 1329 {fp_rsp_o[18] inj_o[112] inj_o[120]}}
  {output 1330 {fp_rsp_o[21] fp_rsp_o[28] inj_o[119]}}
  {output 1331 {fp_rsp_o[19] inj_o[3] inj_o[129]}}
  {output 1332 {inj_o[65] inj_o[71] inj_o[125]}}
  {output 1333 {fp_rsp_o[1] inj_o[111]}}
  {output 1334 {tcmcfg_req_o[7]}}
  {output 1335 {inj_o[123] inj_o[128] inj_o[130] inj_o[131] inj_o[139]}}
  {output 1336 {cmp_rsp_o[6] inj_o[116] inj_o[124]}}
  {output 1337 {inj_o[140]}}
  {output 1338 {cmp_rsp_o[10] inj_o[1] inj_o[64] inj_o[74] tcmcfg_req_o[5]}}
  {output 1339 {fp_rsp_o[9]}}
  {output 1340 {inj_o[141]}}
  {output 1341 {inj_o[58] inj_o[68] inj_o[72] inj_o[132] inj_o[137]}}
  {output 1342 {cmp_rsp_o[14] inj_o[121]}}
  {output 1343 {inj_o[70] inj_o[134]}}
  {output 1344 {extr_req_ready_o fp_rsp_o[17] inj_o[8] inj_o[77] inj_o[117]}}
  {output 1345 {fp_rsp_o[25] inj_o[55] inj_o[75] inj_o[76]}}
  {output 1346 {inj_o[0] inj_o[133]}}
  {output 1347 {inj_o[12]}}
  {output 1348 {inj_o[10] inj_o[69]}}
  {output 1349 {cmp_rsp_o[3] cmp_rsp_o[4] cmp_rsp_o[5] inj_o[122]}}
  {output 1350 {inj_o[138]}}
  {output 1351 {cmp_rsp_o[11] cmp_rsp_o[12] cmp_rsp_o[15] inj_o[56] inj_o[66]}}
  {output 1352 {inj_o[9] inj_o[126]}}
  {output 1353 {inj_o[67]}}
  {output 1355 {fp_rsp_o[32]}}
  {output 1356 {inj_o[7] inj_o[142] tcmcfg_req_o[32]}}
  {output 1357 {inj_o[14] inj_o[35]}}
  {output 1358 {extw_req_ready_o inj_o[5] mtime_o[62]}}
  {output 1359 {cmp_rsp_o[26] inj_o[4] mtime_o[32]}}
  {output 1360 {dbg_rsp_valid_o inj_o[13]}}
  {output 1361 {inj_o[41] mtime_o[18] mtime_o[19]}}
  {output 1362 {inj_o[11]}}
  {output 1363 {cmp_rsp_o[7] inj_o[118]}}
  {output 1364 {cmp_rsp_o[9] cmp_rsp_o[27] cmp_rsp_o[29] cmp_rsp_o[30] mtime_o[4]
      tcmcfg_req_o[36]}}
  {output 1365 {cmp_rsp_o[31] fp_rsp_o[8] inj_o[32] mtime_o[50]}}
  {output 1367 {mtime_o[36]}}
  {output 1368 {dbg_rsp_o[0] inj_o[6]}}
  {output 1369 {cmp_rsp_o[20] cmp_rsp_o[23]}}
  {output 1370 {cmp_rsp_o[22]}}
  {output 1371 {mtime_o[30] prefetch_enable_o}}
  {output 1372 {inj_o[95] mtime_o[34] mtime_o[46] tcmcfg_req_o[39] tcmcfg_req_o[72]}}
  {output 1373 {cmp_rsp_o[18] cmp_rsp_o[21] cmp_rsp_o[28]}}
  {output 1374 {inj_o[34] mtime_o[29] mtime_o[47]}}
  {output 1375 {cmp_rsp_o[19]}}
  {output 1376 {cmp_rsp_o[13] mtime_o[51]}}
  {output 1377 {cmp_rsp_o[1] inj_o[33] inj_o[81] inj_o[82] inj_o[90] mtime_o[61]}}
  {output 1378 {tcmcfg_req_o[38]}}
  {output 1379 {tcmcfg_req_o[37]}}
  {output 1380 {inj_o[40] inj_o[42] inj_o[46] inj_o[83] mtime_o[53]}}
  {output 1381 {fp_rsp_o[16] inj_o[37] inj_o[44]}}
  {output 1382 {inj_o[43] mtime_o[14] mtime_o[55]}}
  {output 1383 {fp_rsp_o[24] inj_o[88] mtime_o[60] mtime_o[63]}}
  {output 1384 {mtime_o[24]}}
  {output 1386 {inj_o[45]}}
  {output 1387 {mtime_o[23]}}
  {output 1388 {cmp_rsp_o[17] cmp_rsp_o[25]}}
  {output 1390 {mtime_o[3] tcmcfg_req_o[47]}}
  {output 1391 {mtime_o[58]}}
  {output 1392 {mtime_o[49] tcmcfg_req_o[43] tcmcfg_req_o[48]}}
  {output 1393 {mtime_o[0] mtime_o[54] tcmcfg_req_o[45] tcmcfg_req_o[46]}}
  {output 1394 {mtime_o[44] tcmcfg_req_o[41] tcmcfg_req_o[44]}}
  {output 1396 {inj_o[87] mtime_o[59] tcmcfg_req_o[42] tcmcfg_req_o[73]}}
  {output 1397 {inj_o[36]}}
  {output 1398 {inj_o[38] mtime_o[38]}}
  {output 1399 {tcmcfg_req_o[40]}}
  {output 1400 {mtime_o[21] mtime_o[56]}}
  {output 1401 {mtime_o[15] mtime_o[26] mtime_o[42]}}
  {output 1402 {cmp_rsp_o[32] mtime_o[6] mtime_o[33]}}
  {output 1403 {mtime_o[13] mtime_o[40] mtime_o[48]}}
  {output 1404 {inj_o[80] mtime_o[17] mtime_o[28]}}
  {output 1405 {mtime_o[10] mtime_o[12] mtime_o[31] mtime_o[45]}}
  {output 1406 {mtime_o[25]}}
  {output 1407 {cmp_rsp_o[8] mtime_o[2] mtime_o[9]}}
  {output 1408 {mtime_o[5] mtime_o[27]}}
  {output 1409 {mtime_o[35]}}
  {output 1410 {inj_o[94] mtime_o[8] mtime_o[57]}}
  {output 1411 {inj_o[89]}}
  {output 1412 {extr_rsp_o[0] inj_o[18] inj_o[84] mtime_o[1]}}
  {output 1414 {inj_o[93]}}
  {output 1415 {mtime_o[37]}}
  {output 1416 {cmp_req_ready_o}}
  {output 1417 {mtime_o[22]}}
  {output 1418 {inj_o[91] inj_o[92]}}
  {output 1419 {extw_rsp_o[0] inj_o[85]}}
  {output 1421 {inj_o[86] mtime_o[41]}}
  {output 1423 {mtime_o[39]}}
  {output 1424 {inj_o[16] inj_o[24] inj_o[28] mtime_o[43]}}
  {output 1425 {mtime_o[16]}}
  {output 1427 {mtime_o[11]}}
  {output 1428 {cmp_rsp_o[16] cmp_rsp_o[24]}}
  {output 1429 {inj_o[39] mtime_o[7]}}
  {output 1431 {inj_o[19]}}
  {output 1432 {inj_o[26]}}
  {output 1438 {inj_o[17]}}
  {output 1439 {inj_o[27]}}
  {output 1442 {inj_o[29]}}
  {output 1444 {extr_rsp_valid_o}}
  {output 1446 {tcmcfg_req_valid_o}}
  {output 1448 {inj_o[30]}}
  {output 1449 {inj_o[21] inj_o[23] mtime_o[52]}}
  {output 1450 {ccp_rsp_o[9] ccp_rsp_o[11] ccp_rsp_o[13]}}
  {output 1451 {inj_o[25]}}
  {output 1453 {ccp_rsp_o[10] ccp_rsp_o[12] ccp_rsp_o[14] ccp_rsp_o[15]}}
  {output 1454 {ccp_rsp_o[2] ccp_rsp_o[3] ccp_rsp_o[5] ccp_rsp_o[6]}}
  {output 1455 {cc_rsp_o[1] cc_rsp_o[2] cc_rsp_o[3] cc_rsp_o[4] cc_rsp_o[5] cc_rsp_o[6]
      cc_rsp_o[7] ccp_rsp_o[1] ccp_rsp_o[4] ccp_rsp_o[7]}}
  {output 1457 {extw_rsp_valid_o}}
  {output 1459 {inj_o[20]}}
  {output 1461 {dc_invalidate_o inj_o[22]}}
  {output 1463 {mtime_o[20]}}
  {output 1479 {ccp_rsp_o[22]}}
  {output 1482 {ccp_rsp_o[23] fp_rsp_o[33]}}
  {output 1483 {ccp_rsp_o[17] ccp_rsp_o[18] ccp_rsp_o[19] ccp_rsp_o[20] ccp_rsp_o[21]}}
  {output 1485 {ccp_rsp_o[25] ccp_rsp_o[27]}}
  {output 1487 {ccp_rsp_o[31]}}
  {output 1488 {ccp_rsp_o[26] ccp_rsp_o[28] ccp_rsp_o[29] ccp_rsp_o[30]}}
  {output 1492 {fp_rsp_o[35]}}
  {output 1493 {cc_rsp_o[9] cc_rsp_o[10] cc_rsp_o[11] cc_rsp_o[12] cc_rsp_o[13] cc_rsp_o[14]
      cc_rsp_o[15]}}
  {output 1494 {dc_enable_o fp_rsp_o[34]}}
  {output 1497 {fp_rsp_valid_o}}
  {output 1514 {ccp_rsp_o[16]}}
  {output 1516 {cc_rsp_o[22] cc_rsp_o[23] ccp_rsp_o[8]}}
  {output 1517 {cc_rsp_o[17] cc_rsp_o[18] cc_rsp_o[19] cc_rsp_o[20] cc_rsp_o[21]
      cmp_rsp_valid_o}}
  {output 1530 {cc_rsp_o[31]}}
  {output 1531 {cc_rsp_o[25] cc_rsp_o[26] cc_rsp_o[27] cc_rsp_o[28] cc_rsp_o[29] cc_rsp_o[30]}}
  {output 1533 {ccp_rsp_o[24]}}
  {output 1534 {ccp_rsp_o[32]}}
  {output 1544 {cc_rsp_o[8]}}
  {output 1556 {cc_rsp_o[16]}}
  {output 1558 {ccp_req_ready_o}}
  {output 1570 {cc_rsp_o[24] cc_rsp_o[32]}}
  {output 1603 {ic_check_o}}
  {output 1610 {cc_req_ready_o}}
  {output 1629 {ccp_rsp_o[0]}}
  {output 1636 {ccp_rsp_valid_o}}
  {output 1648 {inj_o[15]}}
  {output 1649 {inj_o[63]}}
  {output 1660 {inj_o[47]}}
  {output 1670 {cc_rsp_o[0]}}
  {output 1674 {inj_o[79]}}
  {output 1711 {ic_invalidate_o}}
  {output 1712 {inj_o[31]}}
  {output 1742 {cc_rsp_valid_o}}
  {output 1909 {rc_ctrl_o[37]}}
  {output 1910 {rc_ctrl_o[1]}}
  {output 1911 {rc_ctrl_o[0]}}
  {output 1915 {rc_ctrl_o[38]}}
  {output 1985 {rc_ctrl_o[34]}}
  {output 1996 {rc_ctrl_o[71]}}
  {output 2118 {rc_ctrl_o[35]}}
  {output 2125 {rc_ctrl_o[72]}}
  {output 2188 {rc_ctrl_o[73]}}
  {output 2194 {rc_ctrl_o[36]}}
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
      req_i[74] req_i[75] req_i[76] req_i[77] req_i[78] req_i[79] req_i[80] req_i[110]
      req_i[111] req_i[112] req_i[113] req_i[114] req_i[115] req_i[116] req_i[117] req_i[118]
      req_i[119] req_i[192] req_i[196] req_i[230] req_i[231] req_i[232] req_i[233] req_i[234]
      req_i[235] req_i[236] req_i[237] req_i[238] req_i[239] req_i[240] req_i[241] req_i[242]
      req_i[243] req_i[244] req_i[245] req_i[246] req_i[247] req_i[248] req_i[249] req_i[250]
      req_i[251] req_i[252] req_i[253] req_i[254] req_i[255] req_i[256] req_i[257] req_i[258]
      req_i[259] req_i[260] req_i[261] req_i[262] req_i[263] req_i[264] req_i[265] req_i[266]
      req_i[267] req_i[268] req_i[269] req_i[270] req_i[271] req_i[272] req_i[273] req_i[274]
      req_i[275] req_i[276] req_i[277] req_i[278] req_i[279] req_i[280] req_i[281] req_i[282]
      req_i[283] req_i[284] req_i[285] req_i[286] req_i[287] req_i[288] req_i[289] req_i[290]
      req_i[291] req_i[292] req_i[293] req_i[294] req_i[295] req_i[296] req_i[297] req_i[298]
      req_i[299] req_i[300] req_i[301] req_i[302] req_i[303] req_i[304] req_i[305] req_i[306]
      req_i[307] req_i[308] req_i[309] req_i[310] req_i[311] req_i[312] req_i[313] req_i[314]
      req_i[315] req_i[317] req_i[318] req_i[319] req_i[320] req_i[351] req_i[357] req_i[358]
      req_i[359] req_i[360] req_i[361] req_i[362] req_i[363] req_i[364] req_i[365] req_i[366]
      req_i[367] req_i[368] req_i[369] req_i[370] req_i[371] req_i[372] req_i[373] req_i[374]
      req_i[375] req_i[376] req_i[377] req_i[378] req_i[379] req_i[380] req_i[381] req_i[382]
      req_i[383] req_i[384] req_i[385] req_i[386] req_i[387] req_i[388] req_i[389] req_i[390]
      req_i[391] req_i[392] req_i[393] req_i[394] req_i[395] req_i[396] req_i[397] req_i[398]
      req_i[399] req_i[400] req_i[401] req_i[402] req_i[403] req_i[404] req_i[405] req_i[406]
      req_i[407] req_i[408] req_i[409] req_i[410] req_i[411] req_i[412] req_i[413] req_i[414]
      req_i[415] req_i[416] req_i[417] req_i[418] req_i[419] req_i[420] req_i[421] req_i[422]
      req_i[423] req_i[424] req_i[425] req_i[426] req_i[427] req_i[428] req_i[429] req_i[430]
      req_i[431] req_i[432] req_i[433] req_i[434] req_i[435] req_i[436] req_i[437] req_i[438]
      req_i[439] req_i[440] req_i[471] req_i[477] req_i[478] req_i[479] req_i[552] req_i[553]
      req_i[556] req_i[557] req_i[597] req_i[598] req_i[599] req_i[600] req_i[601] req_i[602]
      req_i[603] req_i[604] req_i[605] req_i[606] req_i[607] req_i[608] req_i[609] req_i[610]
      req_i[611] req_i[612] req_i[613] req_i[614] req_i[615] req_i[616] req_i[617] req_i[618]
      req_i[619] req_i[620] req_i[621] req_i[622] req_i[623] req_i[624] req_i[625] req_i[626]
      req_i[627] req_i[628] req_i[629] req_i[630] req_i[631] req_i[632] req_i[633] req_i[634]
      req_i[635] req_i[636] req_i[637] req_i[638] req_i[639] req_i[640] req_i[641] req_i[642]
      req_i[643] req_i[644] req_i[645] req_i[646] req_i[647] req_i[648] req_i[649] req_i[650]
      req_i[651] req_i[652] req_i[653] req_i[654] req_i[655] req_i[656] req_i[657] req_i[658]
      req_i[659] req_i[660] req_i[661] req_i[662] req_i[663] req_i[664] req_i[665] req_i[666]
      req_i[667] req_i[668] req_i[669] req_i[670] req_i[671] req_i[672] req_i[673] req_i[676]
      req_i[677] req_i[710] req_i[711] req_i[717] req_i[718] req_i[719] req_i[792] req_i[793]
      req_i[796] req_i[830] req_i[831] req_i[832] req_i[833] req_i[834] req_i[835] req_i[836]
      req_i[837] req_i[838] req_i[839]}}
  {input 526 {req_i[714]}}
  {input 527 {req_i[715]}}
  {input 528 {req_i[712] req_i[716]}}
  {input 532 {req_i[713]}}
  {input 610 {req_i[706]}}
  {input 627 {req_i[707]}}
  {input 638 {req_i[473] req_i[476]}}
  {input 647 {req_i[708]}}
  {input 652 {req_valid_i[5]}}
  {input 657 {req_i[709]}}
  {input 665 {req_valid_i[3]}}
  {input 670 {req_i[470]}}
  {input 671 {req_i[475]}}
  {input 672 {req_i[472]}}
  {input 679 {req_i[474]}}
  {input 696 {req_i[354]}}
  {input 708 {req_valid_i[6]}}
  {input 721 {req_i[352]}}
  {input 722 {req_valid_i[2]}}
  {input 729 {req_i[353]}}
  {input 736 {req_i[356]}}
  {input 739 {req_i[466]}}
  {input 743 {req_i[355]}}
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
      m_r_i[74] m_r_i[75] m_r_i[76] m_r_i[77] m_r_valid_i m_w_ready_i}}
  {input 751 {req_i[350]}}
  {input 761 {req_i[467] req_i[469]}}
  {input 762 {req_i[468]}}
  {input 817 {req_i[346]}}
  {input 837 {req_i[348]}}
  {input 840 {req_i[347]}}
  {input 844 {req_i[591]}}
  {input 849 {req_i[590]}}
  {input 853 {req_valid_i[4]}}
  {input 873 {req_i[349]}}
  {input 876 {req_i[592] req_valid_i[1]}}
  {input 880 {req_i[594]}}
  {input 881 {req_i[593] req_i[595]}}
  {input 883 {req_i[596]}}
  {input 949 {req_i[586]}}
  {input 962 {req_i[587]}}
  {input 963 {req_i[588]}}
  {input 997 {req_i[589]}}
  {input 1043 {req_valid_i[0]}}
  {input 1173 {rb_req_valid_i}}
  {input 1205 {req_i[679]}}
  {input 1209 {rb_req_i[43] rb_req_i[44]}}
  {input 1211 {rb_req_i[46] req_i[197]}}
  {input 1213 {rb_req_i[48]}}
  {input 1215 {rb_req_i[47] req_i[797]}}
  {input 1217 {req_i[678] req_i[680] req_i[681] req_i[682] req_i[683] req_i[684] req_i[685]
      req_i[686] req_i[687] req_i[688] req_i[689] req_i[690] req_i[691] req_i[692] req_i[693]
      req_i[694] req_i[695] req_i[696] req_i[697] req_i[698] req_i[699] req_i[700] req_i[701]
      req_i[702] req_i[703] req_i[704] req_i[705]}}
  {input 1219 {rb_req_i[41]}}
  {input 1221 {rb_req_i[36]}}
  {input 1223 {req_i[805] req_i[814]}}
  {input 1224 {req_i[808] req_i[811]}}
  {input 1225 {req_i[804]}}
  {input 1226 {rb_req_i[39] req_i[801] req_i[806] req_i[829]}}
  {input 1227 {req_i[826]}}
  {input 1228 {req_i[807] req_i[810] req_i[822] req_i[827]}}
  {input 1229 {rb_req_i[40] req_i[812] req_i[813] req_i[816] req_i[817] req_i[821] req_i[825]
      req_i[828]}}
  {input 1230 {req_i[803] req_i[818] req_i[820] req_i[823]}}
  {input 1231 {req_i[809]}}
  {input 1232 {req_i[815] req_i[819] req_i[824]}}
  {input 1233 {rb_req_i[45]}}
  {input 1235 {req_i[802]}}
  {input 1241 {req_i[674] req_i[675]}}
  {input 1246 {req_i[198]}}
  {input 1247 {rb_req_i[42]}}
  {input 1248 {req_i[219]}}
  {input 1249 {rb_req_i[32]}}
  {input 1250 {req_i[201] req_i[205] req_i[206] req_i[213] req_i[223]}}
  {input 1251 {req_i[203] req_i[204] req_i[207] req_i[208]}}
  {input 1252 {req_i[200] req_i[216]}}
  {input 1253 {req_i[211] req_i[221] req_i[222]}}
  {input 1254 {req_i[212] req_i[225] req_i[227]}}
  {input 1255 {req_i[224] req_i[229]}}
  {input 1256 {req_i[209] req_i[210] req_i[217] req_i[220]}}
  {input 1257 {req_i[218] req_i[228]}}
  {input 1258 {req_i[199] req_i[202] req_i[214] req_i[226]}}
  {input 1265 {req_i[215]}}
  {input 1269 {rb_req_i[33]}}
  {input 1270 {rb_req_i[34] req_i[442]}}
  {input 1277 {req_i[195]}}
  {input 1278 {req_i[794]}}
  {input 1279 {req_i[194] req_i[798]}}
  {input 1281 {req_i[800]}}
  {input 1283 {req_i[441]}}
  {input 1284 {req_i[129] req_i[795]}}
  {input 1285 {req_i[161]}}
  {input 1287 {req_i[132] req_i[134]}}
  {input 1288 {req_i[128] req_i[130] req_i[131] req_i[133] req_i[135] req_i[160] req_i[162]
      req_i[163] req_i[164] req_i[165] req_i[166] req_i[167]}}
  {input 1289 {req_i[799]}}
  {input 1296 {req_i[443] req_i[444] req_i[445] req_i[446] req_i[447] req_i[448] req_i[449]
      req_i[450] req_i[451] req_i[452] req_i[453] req_i[454] req_i[455] req_i[456] req_i[457]
      req_i[458] req_i[459] req_i[460] req_i[461] req_i[462] req_i[463] req_i[464] req_i[465]}}
  {input 1303 {req_i[109]}}
  {input 1308 {req_i[92]}}
  {input 1314 {rb_req_i[0]}}
  {input 1324 {req_i[316]}}
  {input 1326 {req_i[104]}}
  {input 1328 {req_i[86]}}
  {input 1331 {req_i[193]}}
  {input 1334 {req_i[81]}}
  {input 1338 {rb_req_i[1] rb_req_i[2] rb_req_i[3] rb_req_i[4] rb_req_i[5] rb_req_i[6]
      rb_req_i[7] rb_req_i[8] rb_req_i[9] rb_req_i[10] rb_req_i[11]}}
  {input 1348 {req_i[105] req_i[720]}}
  {input 1349 {req_i[101] req_i[728] req_i[729] req_i[730] req_i[731] req_i[732] req_i[733]
      req_i[734] req_i[735]}}
  {input 1350 {rb_req_i[16] rb_req_i[17] rb_req_i[18]}}
  {input 1351 {req_i[108]}}
  {input 1352 {req_i[73]}}
  {input 1357 {req_i[726]}}
  {input 1358 {req_i[321] req_i[322] req_i[323] req_i[324] req_i[325] req_i[326] req_i[327]
      req_i[328] req_i[329] req_i[330] req_i[331] req_i[332] req_i[333] req_i[334] req_i[335]
      req_i[336] req_i[337] req_i[338] req_i[339] req_i[340]}}
  {input 1359 {req_i[341] req_i[342] req_i[343] req_i[344] req_i[345]}}
  {input 1360 {rb_req_i[12]}}
  {input 1362 {req_i[724] req_i[727]}}
  {input 1364 {req_i[97] req_i[723] req_i[725] req_i[760] req_i[761] req_i[762] req_i[763]
      req_i[764] req_i[765] req_i[766] req_i[767]}}
  {input 1365 {req_i[721]}}
  {input 1372 {req_i[136]}}
  {input 1373 {req_i[138] req_i[142] req_i[143] req_i[168] req_i[170] req_i[174] req_i[175]}}
  {input 1374 {rb_req_i[13] rb_req_i[14] rb_req_i[15] rb_req_i[19] rb_req_i[20] rb_req_i[21]
      rb_req_i[22] rb_req_i[23] req_i[152] req_i[153] req_i[159] req_i[184] req_i[185]
      req_i[191]}}
  {input 1375 {req_i[99]}}
  {input 1377 {req_i[84] req_i[87]}}
  {input 1378 {req_i[107]}}
  {input 1379 {req_i[85] req_i[722]}}
  {input 1380 {req_i[93]}}
  {input 1381 {req_i[82] req_i[144] req_i[145] req_i[146] req_i[147] req_i[148] req_i[149]
      req_i[150] req_i[151] req_i[176] req_i[177] req_i[178] req_i[179] req_i[180] req_i[181]
      req_i[182] req_i[183] req_i[745] req_i[746] req_i[747] req_i[748] req_i[749] req_i[750]}}
  {input 1382 {req_i[90] req_i[736] req_i[737] req_i[738] req_i[739] req_i[740] req_i[741]
      req_i[742] req_i[743]}}
  {input 1384 {req_i[752] req_i[753] req_i[759]}}
  {input 1385 {req_i[154] req_i[155] req_i[156] req_i[157] req_i[158] req_i[186] req_i[187]
      req_i[188] req_i[189] req_i[190] req_i[754] req_i[755] req_i[756] req_i[757] req_i[758]}}
  {input 1386 {req_i[89] req_i[106] req_i[744] req_i[751]}}
  {input 1389 {req_i[83]}}
  {input 1391 {req_i[96]}}
  {input 1392 {req_i[91] req_i[98]}}
  {input 1393 {req_i[102] req_i[137] req_i[139] req_i[140] req_i[141] req_i[169] req_i[171]
      req_i[172] req_i[173]}}
  {input 1397 {req_i[768] req_i[769] req_i[770] req_i[771] req_i[772] req_i[773] req_i[774]
      req_i[775]}}
  {input 1402 {req_i[777] req_i[778] req_i[779] req_i[780] req_i[781] req_i[782]}}
  {input 1404 {req_i[784] req_i[785] req_i[791]}}
  {input 1405 {req_i[88] req_i[786] req_i[787] req_i[788] req_i[789] req_i[790]}}
  {input 1406 {req_i[103] req_i[776] req_i[783]}}
  {input 1407 {req_i[94]}}
  {input 1408 {req_i[95]}}
  {input 1409 {req_i[100]}}
  {input 1413 {req_i[127]}}
  {input 1422 {req_i[124]}}
  {input 1424 {req_i[481]}}
  {input 1430 {req_i[120] req_i[121] req_i[122] req_i[123]}}
  {input 1433 {req_i[125]}}
  {input 1434 {req_i[480]}}
  {input 1439 {req_i[558] req_i[560]}}
  {input 1440 {req_i[126]}}
  {input 1441 {req_i[559]}}
  {input 1455 {req_i[488] req_i[489] req_i[490] req_i[491] req_i[492] req_i[493] req_i[494]
      req_i[495] req_i[496] req_i[497] req_i[498] req_i[499] req_i[500] req_i[501] req_i[502]
      req_i[503] req_i[504] req_i[505] req_i[506] req_i[507] req_i[508] req_i[509] req_i[510]}}
  {input 1458 {req_i[483]}}
  {input 1461 {req_i[482] req_i[511] req_i[512] req_i[513] req_i[514] req_i[515] req_i[516]
      req_i[517] req_i[518] req_i[519] req_i[520] req_i[521] req_i[522] req_i[523] req_i[524]
      req_i[525] req_i[526] req_i[527] req_i[528] req_i[529] req_i[530] req_i[531] req_i[532]
      req_i[533] req_i[534] req_i[535] req_i[536] req_i[537] req_i[538] req_i[539] req_i[540]
      req_i[541] req_i[542] req_i[543] req_i[544] req_i[545] req_i[546] req_i[547]}}
  {input 1462 {req_i[548] req_i[549] req_i[550] req_i[554] req_i[555]}}
  {input 1465 {req_i[551]}}
  {input 1470 {req_i[561] req_i[562] req_i[563] req_i[564] req_i[565] req_i[566] req_i[567]
      req_i[568] req_i[569] req_i[570] req_i[571] req_i[572] req_i[573] req_i[574] req_i[575]
      req_i[576] req_i[577] req_i[578] req_i[579] req_i[580] req_i[581] req_i[582] req_i[583]
      req_i[584] req_i[585]}}
  {input 1492 {req_i[484] req_i[485] req_i[487]}}
  {input 1511 {req_i[486]}}
  {output 0 {err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[56] err_o[57] m_ar_o[0]
      m_ar_o[1] m_ar_o[2] m_ar_o[3] m_ar_o[5] m_ar_o[11] m_ar_o[16] m_ar_o[19] m_ar_o[20]
      m_ar_o[21] m_ar_o[22] m_ar_o[23] m_ar_o[24] m_aw_o[0] m_aw_o[1] m_aw_o[2] m_aw_o[3]
      m_aw_o[5] m_aw_o[11] m_aw_o[16] m_aw_o[19] m_aw_o[20] m_aw_o[21] m_aw_o[22] m_aw_o[23]
      m_aw_o[24] m_b_ready_o m_r_ready_o m_w_o[0] rb_req_ready_o rb_rsp_o[25] rb_rsp_o[26]
      rb_rsp_o[27] rb_rsp_o[28] rb_rsp_o[29] rb_rsp_o[30] rb_rsp_o[31] rb_rsp_o[32] rsp_o[2]
      rsp_o[67] rsp_o[68] rsp_o[69] rsp_o[70] rsp_o[71] rsp_o[72] rsp_o[73] rsp_o[74] rsp_o[75]
      rsp_o[76] rsp_o[77] rsp_o[80] rsp_o[145] rsp_o[146] rsp_o[147] rsp_o[148] rsp_o[149]
      rsp_o[150] rsp_o[151] rsp_o[152] rsp_o[153] rsp_o[154] rsp_o[155] rsp_o[225] rsp_o[226]
      rsp_o[227] rsp_o[228] rsp_o[229] rsp_o[230] rsp_o[231] rsp_o[232] rsp_o[233] rsp_o[301]
      rsp_o[303] rsp_o[304] rsp_o[305] rsp_o[306] rsp_o[307] rsp_o[308] rsp_o[309] rsp_o[310]
      rsp_o[311] rsp_o[312] rsp_o[314] rsp_o[315] rsp_o[316] rsp_o[317] rsp_o[318] rsp_o[319]
      rsp_o[320] rsp_o[321] rsp_o[322] rsp_o[323] rsp_o[324] rsp_o[325] rsp_o[326] rsp_o[327]
      rsp_o[328] rsp_o[329] rsp_o[330] rsp_o[331] rsp_o[332] rsp_o[333] rsp_o[334] rsp_o[335]
      rsp_o[336] rsp_o[337] rsp_o[338] rsp_o[339] rsp_o[340] rsp_o[341] rsp_o[342] rsp_o[343]
      rsp_o[344] rsp_o[345] rsp_o[346] rsp_o[347] rsp_o[348] rsp_o[349] rsp_o[350] rsp_o[351]
      rsp_o[352] rsp_o[353] rsp_o[354] rsp_o[355] rsp_o[356] rsp_o[357] rsp_o[358] rsp_o[359]
      rsp_o[360] rsp_o[361] rsp_o[362] rsp_o[363] rsp_o[364] rsp_o[365] rsp_o[366] rsp_o[367]
      rsp_o[368] rsp_o[369] rsp_o[370] rsp_o[371] rsp_o[372] rsp_o[373] rsp_o[374] rsp_o[375]
      rsp_o[376] rsp_o[377] rsp_o[378] rsp_o[379] rsp_o[387] rsp_o[388] rsp_o[389] rsp_o[392]
      rsp_o[457] rsp_o[458] rsp_o[459] rsp_o[460] rsp_o[461] rsp_o[465] rsp_o[466] rsp_o[467]
      rsp_o[470] rsp_o[535] rsp_o[536] rsp_o[537] rsp_o[538] rsp_o[539] rsp_o[540] rsp_o[541]
      rsp_o[542] rsp_o[543] rsp_o[544] rsp_o[545] seg_attr_o[3] seg_attr_o[4] seg_attr_o[5]
      seg_attr_o[6] seg_attr_o[7] seg_attr_o[8] seg_attr_o[9] seg_attr_o[10] seg_attr_o[11]
      seg_attr_o[12] seg_attr_o[13] seg_attr_o[14] seg_attr_o[18] seg_attr_o[19] seg_attr_o[20]
      seg_attr_o[21] seg_attr_o[22] seg_attr_o[23] seg_attr_o[24] seg_attr_o[25] seg_attr_o[26]
      seg_attr_o[27] seg_attr_o[28] seg_attr_o[29] seg_attr_o[33] seg_attr_o[34] seg_attr_o[35]
      seg_attr_o[36] seg_attr_o[37] seg_attr_o[38] seg_attr_o[39] seg_attr_o[40] seg_attr_o[41]
      seg_attr_o[42] seg_attr_o[43] seg_attr_o[44] seg_attr_o[48] seg_attr_o[49] seg_attr_o[50]
      seg_attr_o[51] seg_attr_o[52] seg_attr_o[53] seg_attr_o[54] seg_attr_o[55] seg_attr_o[56]
      seg_attr_o[57] seg_attr_o[58] seg_attr_o[59] seg_attr_o[63] seg_attr_o[64] seg_attr_o[65]
      seg_attr_o[66] seg_attr_o[67] seg_attr_o[68] seg_attr_o[69] seg_attr_o[70] seg_attr_o[71]
      seg_attr_o[72] seg_attr_o[73] seg_attr_o[74] seg_attr_o[78] seg_attr_o[79] seg_attr_o[80]
      seg_attr_o[81] seg_attr_o[82] seg_attr_o[83] seg_attr_o[84] seg_attr_o[85] seg_attr_o[86]
      seg_attr_o[87] seg_attr_o[88] seg_attr_o[89] seg_attr_o[93] seg_attr_o[94] seg_attr_o[95]
      seg_attr_o[96] seg_attr_o[97] seg_attr_o[98] seg_attr_o[99] seg_attr_o[100]
      seg_attr_o[101] seg_attr_o[102] seg_attr_o[103] seg_attr_o[104] seg_attr_o[108]
      seg_attr_o[109] seg_attr_o[110] seg_attr_o[111] seg_attr_o[112] seg_attr_o[113]
      seg_attr_o[114] seg_attr_o[115] seg_attr_o[116] seg_attr_o[117] seg_attr_o[118]
      seg_attr_o[119] seg_attr_o[123] seg_attr_o[124] seg_attr_o[125] seg_attr_o[126]
      seg_attr_o[127] seg_attr_o[128] seg_attr_o[129] seg_attr_o[130] seg_attr_o[131]
      seg_attr_o[132] seg_attr_o[133] seg_attr_o[134] seg_attr_o[138] seg_attr_o[139]
      seg_attr_o[140] seg_attr_o[141] seg_attr_o[142] seg_attr_o[143] seg_attr_o[144]
      seg_attr_o[145] seg_attr_o[146] seg_attr_o[147] seg_attr_o[148] seg_attr_o[149]
      seg_attr_o[153] seg_attr_o[154] seg_attr_o[155] seg_attr_o[156] seg_attr_o[157]
      seg_attr_o[158] seg_attr_o[159] seg_attr_o[160] seg_attr_o[161] seg_attr_o[162]
      seg_attr_o[163] seg_attr_o[164] seg_attr_o[168] seg_attr_o[169] seg_attr_o[170]
      seg_attr_o[171] seg_attr_o[172] seg_attr_o[173] seg_attr_o[174] seg_attr_o[175]
      seg_attr_o[176] seg_attr_o[177] seg_attr_o[178] seg_attr_o[179] seg_attr_o[183]
      seg_attr_o[184] seg_attr_o[185] seg_attr_o[186] seg_attr_o[187] seg_attr_o[188]
      seg_attr_o[189] seg_attr_o[190] seg_attr_o[191] seg_attr_o[192] seg_attr_o[193]
      seg_attr_o[194] seg_attr_o[198] seg_attr_o[199] seg_attr_o[200] seg_attr_o[201]
      seg_attr_o[202] seg_attr_o[203] seg_attr_o[204] seg_attr_o[205] seg_attr_o[206]
      seg_attr_o[207] seg_attr_o[208] seg_attr_o[209] seg_attr_o[213] seg_attr_o[214]
      seg_attr_o[215] seg_attr_o[216] seg_attr_o[217] seg_attr_o[218] seg_attr_o[219]
      seg_attr_o[220] seg_attr_o[221] seg_attr_o[222] seg_attr_o[223] seg_attr_o[224]
      seg_attr_o[228] seg_attr_o[229] seg_attr_o[230] seg_attr_o[231] seg_attr_o[232]
      seg_attr_o[233] seg_attr_o[234] seg_attr_o[235] seg_attr_o[236] seg_attr_o[237]
      seg_attr_o[238] seg_attr_o[239]}}
  {output 452 {req_ready_o[3]}}
  {output 479 {req_ready_o[2]}}
  {output 501 {req_ready_o[6]}}
  {output 552 {req_ready_o[4]}}
  {output 624 {req_ready_o[1]}}
  {output 677 {req_ready_o[5]}}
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
      m_aw_o[69] m_aw_o[70] m_aw_o[71] m_aw_o[72] m_aw_o[73] m_aw_o[74] m_aw_valid_o m_w_o[1]
      m_w_o[2] m_w_o[3] m_w_o[4] m_w_o[5] m_w_o[6] m_w_o[7] m_w_o[8] m_w_o[9] m_w_o[10]
      m_w_o[11] m_w_o[12] m_w_o[13] m_w_o[14] m_w_o[15] m_w_o[16] m_w_o[17] m_w_o[18] m_w_o[19]
      m_w_o[20] m_w_o[21] m_w_o[22] m_w_o[23] m_w_o[24] m_w_o[25] m_w_o[26] m_w_o[27] m_w_o[28]
      m_w_o[29] m_w_o[30] m_w_o[31] m_w_o[32] m_w_o[33] m_w_o[34] m_w_o[35] m_w_o[36] m_w_o[37]
      m_w_o[38] m_w_o[39] m_w_o[40] m_w_o[41] m_w_o[42] m_w_o[43] m_w_o[44] m_w_o[45] m_w_o[46]
      m_w_o[47] m_w_o[48] m_w_o[49] m_w_o[50] m_w_o[51] m_w_o[52] m_w_o[53] m_w_o[54] m_w_o[55]
      m_w_o[56] m_w_o[57] m_w_o[58] m_w_o[59] m_w_o[60] m_w_o[61] m_w_o[62] m_w_o[63] m_w_o[64]
      m_w_o[65] m_w_o[66] m_w_o[67] m_w_o[68] m_w_o[69] m_w_o[70] m_w_o[71] m_w_o[72]
      m_w_valid_o}}
  {output 889 {req_ready_o[0]}}
  {output 1124 {rsp_o[193] rsp_o[194] rsp_o[195] rsp_o[196] rsp_o[197] rsp_o[198] rsp_o[199]
      rsp_o[200] rsp_o[201] rsp_o[202] rsp_o[203] rsp_o[204] rsp_o[205] rsp_o[206] rsp_o[207]
      rsp_o[208] rsp_o[209] rsp_o[210] rsp_o[211] rsp_o[212] rsp_o[213] rsp_o[214] rsp_o[215]
      rsp_o[216] rsp_o[217] rsp_o[218] rsp_o[219] rsp_o[220] rsp_o[221] rsp_o[222]}}
  {output 1148 {rsp_o[159] rsp_o[160] rsp_o[161] rsp_o[162]}}
  {output 1149 {rsp_o[163] rsp_o[164] rsp_o[165] rsp_o[166] rsp_o[167] rsp_o[168] rsp_o[169]
      rsp_o[170] rsp_o[171] rsp_o[172] rsp_o[173] rsp_o[174] rsp_o[175] rsp_o[176] rsp_o[177]
      rsp_o[178] rsp_o[179] rsp_o[180] rsp_o[181] rsp_o[182] rsp_o[183] rsp_o[184] rsp_o[185]
      rsp_o[186] rsp_o[187] rsp_o[188] rsp_o[189] rsp_o[190] rsp_o[191] rsp_o[192]}}
  {output 1150 {rsp_o[158] rsp_o[224]}}
  {output 1162 {rsp_o[156]}}
  {output 1163 {rsp_o[157]}}
  {output 1167 {rsp_o[313] rsp_o[380] rsp_o[381] rsp_o[382] rsp_o[383] rsp_o[384] rsp_o[386]}}
  {output 1168 {rsp_o[385]}}
  {output 1185 {rsp_o[223]}}
  {output 1187 {rsp_valid_o[2]}}
  {output 1195 {rsp_valid_o[4]}}
  {output 1201 {rsp_o[507]}}
  {output 1202 {rsp_o[506] rsp_o[508] rsp_o[510]}}
  {output 1203 {rsp_o[517]}}
  {output 1205 {rsp_o[523]}}
  {output 1206 {rsp_o[514] rsp_o[518] rsp_o[533]}}
  {output 1207 {rsp_o[511] rsp_o[512]}}
  {output 1208 {rsp_o[519]}}
  {output 1209 {rsp_o[515] rsp_o[530] rsp_o[534]}}
  {output 1210 {rsp_o[505] rsp_o[509] rsp_o[520] rsp_o[522] rsp_o[526]}}
  {output 1211 {rsp_o[513]}}
  {output 1212 {rsp_o[529]}}
  {output 1213 {rsp_o[521] rsp_o[525]}}
  {output 1214 {err_o[53] err_o[54] err_o[55] rsp_o[527] rsp_o[528]}}
  {output 1215 {rsp_o[531]}}
  {output 1219 {rsp_o[0] rsp_o[1]}}
  {output 1223 {rsp_o[516]}}
  {output 1225 {rsp_o[532]}}
  {output 1227 {rsp_o[503] rsp_o[524]}}
  {output 1228 {rsp_o[504]}}
  {output 1236 {err_o[52]}}
  {output 1239 {rsp_o[474] rsp_o[485]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7]
      err_o[8] err_o[9] err_o[10] err_o[16] err_o[17] err_o[18] err_o[19] err_o[20] err_o[21]
      err_o[22] err_o[23] err_o[24] err_o[25] err_o[26] err_o[27] err_o[28] err_o[29] err_o[30]
      err_o[31] err_o[32] err_o[33] err_o[34] err_o[35] err_o[36] err_o[37] err_o[38] err_o[39]
      err_o[40] err_o[41] err_o[42] err_o[43] err_o[44] err_o[45] err_o[46] err_o[47] err_o[48]
      err_o[49] err_o[50] err_o[51] rsp_o[478]}}
  {output 1241 {rsp_o[471] rsp_o[475]}}
  {output 1242 {rsp_o[472] rsp_o[476] rsp_o[482] rsp_o[486]}}
  {output 1243 {rsp_o[479] rsp_o[480]}}
  {output 1245 {rsp_o[491]}}
  {output 1246 {rsp_o[483] rsp_o[498] rsp_o[501] rsp_o[502]}}
  {output 1249 {rsp_o[473] rsp_o[487]}}
  {output 1250 {rsp_o[477] rsp_o[481] rsp_o[488]}}
  {output 1251 {rsp_o[490] rsp_o[494] rsp_o[495] rsp_o[496]}}
  {output 1252 {rsp_o[497] rsp_o[499]}}
  {output 1253 {rsp_o[489] rsp_o[493]}}
  {output 1260 {rsp_o[290]}}
  {output 1261 {rsp_o[430]}}
  {output 1263 {rsp_o[484]}}
  {output 1265 {rsp_o[500]}}
  {output 1266 {rsp_o[450]}}
  {output 1268 {rsp_o[492]}}
  {output 1270 {rsp_o[454]}}
  {output 1271 {rsp_o[451] rsp_o[453] rsp_o[455]}}
  {output 1272 {rsp_o[394]}}
  {output 1273 {rsp_o[398]}}
  {output 1276 {rsp_o[418] rsp_o[444] rsp_o[446] rsp_o[447]}}
  {output 1277 {rsp_o[295] rsp_o[434] rsp_o[438]}}
  {output 1278 {rsp_o[285] rsp_o[297]}}
  {output 1280 {rsp_o[445] rsp_o[452]}}
  {output 1281 {rsp_o[282] rsp_o[287] rsp_o[419] rsp_o[421]}}
  {output 1282 {rsp_o[294] rsp_o[423]}}
  {output 1283 {rsp_o[299]}}
  {output 1284 {rsp_o[293] rsp_o[298]}}
  {output 1285 {rsp_o[291] rsp_o[442]}}
  {output 1286 {rsp_o[390] rsp_o[391] rsp_o[412] rsp_o[415] rsp_o[426]}}
  {output 1287 {rsp_o[414]}}
  {output 1288 {rsp_o[427] rsp_o[428] rsp_o[429] rsp_o[431]}}
  {output 1289 {err_o[58] rsp_o[402] rsp_o[406]}}
  {output 1290 {rsp_o[271] rsp_o[281] rsp_o[420] rsp_o[435] rsp_o[436] rsp_o[437] rsp_o[439]}}
  {output 1293 {rsp_o[272] rsp_o[277] rsp_o[283] rsp_o[443]}}
  {output 1294 {rsp_o[278] rsp_o[286]}}
  {output 1295 {rsp_o[289] rsp_o[441] rsp_o[449]}}
  {output 1296 {rsp_o[413] rsp_o[422]}}
  {output 1297 {rsp_o[300] rsp_o[410]}}
  {output 1298 {rsp_o[280]}}
  {output 1299 {rsp_o[273] rsp_o[279] rsp_o[395] rsp_o[396]}}
  {output 1300 {rsp_o[397] rsp_o[399]}}
  {output 1302 {rsp_o[403] rsp_o[404] rsp_o[405] rsp_o[407]}}
  {output 1303 {rsp_o[433]}}
  {output 1304 {rsp_o[393]}}
  {output 1305 {rsp_o[411] rsp_o[417]}}
  {output 1306 {rsp_o[270] rsp_o[296] rsp_o[409]}}
  {output 1307 {rsp_o[292]}}
  {output 1308 {rsp_o[256] rsp_o[456]}}
  {output 1311 {rsp_o[288]}}
  {output 1314 {rsp_o[238] rsp_o[284]}}
  {output 1315 {rsp_o[401]}}
  {output 1317 {rb_rsp_o[2] rb_rsp_o[3] rb_rsp_o[5] rb_rsp_o[18] rb_rsp_o[19] rb_rsp_o[24]
      rsp_o[250] rsp_o[251] rsp_o[253] rsp_o[275]}}
  {output 1318 {rsp_o[274] rsp_o[424] rsp_o[425]}}
  {output 1319 {rsp_o[249] rsp_o[258] rsp_o[264]}}
  {output 1321 {rsp_o[262]}}
  {output 1322 {rsp_o[254] rsp_o[260]}}
  {output 1323 {rsp_o[257] rsp_o[263] rsp_o[266] rsp_o[267]}}
  {output 1324 {rsp_o[252] rsp_o[276]}}
  {output 1325 {rsp_o[255] rsp_o[261] rsp_o[268]}}
  {output 1331 {rsp_o[468] rsp_o[469]}}
  {output 1332 {rsp_o[239] rsp_o[244] rsp_o[269]}}
  {output 1333 {rsp_o[248] rsp_o[448]}}
  {output 1334 {rb_rsp_o[1] rb_rsp_o[4] rb_rsp_o[6] rb_rsp_o[8] rb_rsp_o[9] rb_rsp_o[11]
      rb_rsp_o[12] rb_rsp_o[13] rb_rsp_o[15] rb_rsp_o[16] rb_rsp_o[21] rb_rsp_o[23] rsp_o[237]
      rsp_o[240] rsp_o[242] rsp_o[246] rsp_o[432]}}
  {output 1335 {rsp_o[245] rsp_o[247] rsp_valid_o[6]}}
  {output 1339 {rb_rsp_o[17] rsp_o[440]}}
  {output 1340 {rb_rsp_o[7] rb_rsp_o[10] rb_rsp_o[14] rb_rsp_o[20] rb_rsp_o[22]}}
  {output 1344 {rsp_o[236]}}
  {output 1345 {rsp_o[243]}}
  {output 1347 {rsp_o[400]}}
  {output 1348 {rsp_o[416]}}
  {output 1349 {rsp_o[259]}}
  {output 1350 {rsp_o[265]}}
  {output 1351 {rsp_o[408]}}
  {output 1361 {rsp_o[241]}}
  {output 1367 {rb_rsp_o[0]}}
  {output 1369 {rsp_o[234] rsp_o[235]}}
  {output 1387 {rsp_o[115] rsp_o[116] rsp_o[117] rsp_o[118] rsp_o[119]}}
  {output 1389 {rsp_o[43]}}
  {output 1390 {rsp_o[63]}}
  {output 1392 {rsp_o[40] rsp_o[56]}}
  {output 1396 {rsp_o[49]}}
  {output 1402 {rsp_o[31]}}
  {output 1411 {rsp_o[121] rsp_o[122] rsp_o[123] rsp_o[124] rsp_o[125] rsp_o[126] rsp_o[127]
      rsp_valid_o[3]}}
  {output 1412 {rsp_o[113] rsp_o[114]}}
  {output 1414 {rsp_o[8]}}
  {output 1415 {rsp_o[14]}}
  {output 1416 {rsp_o[15] rsp_o[17]}}
  {output 1417 {rsp_o[24] rsp_o[46] rsp_o[59]}}
  {output 1419 {rsp_o[16] rsp_o[64]}}
  {output 1420 {rsp_o[3] rsp_o[48] rsp_o[66]}}
  {output 1421 {rsp_o[20] rsp_o[89] rsp_o[90] rsp_o[91] rsp_o[92] rsp_o[93] rsp_o[94] rsp_o[95]}}
  {output 1422 {rsp_o[39]}}
  {output 1423 {rsp_o[65]}}
  {output 1424 {rsp_o[18] rsp_o[23]}}
  {output 1425 {rsp_o[30] rsp_o[47]}}
  {output 1427 {rsp_o[11]}}
  {output 1428 {rsp_o[22] rsp_o[50]}}
  {output 1429 {rsp_o[7] rsp_o[27] rsp_o[38]}}
  {output 1430 {rsp_o[62] rsp_o[81] rsp_o[82] rsp_o[83] rsp_o[84]}}
  {output 1431 {rsp_o[85] rsp_o[86] rsp_o[87]}}
  {output 1432 {rsp_o[6] rsp_o[19]}}
  {output 1433 {rsp_o[135]}}
  {output 1434 {rsp_o[129] rsp_o[130] rsp_o[131] rsp_o[132] rsp_o[133] rsp_o[134]}}
  {output 1435 {rsp_o[55]}}
  {output 1439 {rsp_o[44]}}
  {output 1441 {rsp_o[54]}}
  {output 1443 {rsp_o[32]}}
  {output 1444 {rsp_o[25] rsp_o[34] rsp_o[36] rsp_o[462]}}
  {output 1445 {rsp_o[5]}}
  {output 1447 {rsp_o[52]}}
  {output 1448 {rsp_o[42] rsp_o[60] rsp_o[137] rsp_o[139] rsp_o[140] rsp_o[141] rsp_o[142]
      rsp_o[143]}}
  {output 1449 {rsp_o[51] rsp_o[138]}}
  {output 1451 {rsp_o[45]}}
  {output 1454 {rsp_o[28] rsp_o[33] rsp_o[463] rsp_o[464]}}
  {output 1455 {rb_rsp_valid_o rsp_o[12] rsp_o[35] rsp_o[37]}}
  {output 1458 {rsp_o[57] rsp_o[107] rsp_o[110] rsp_o[111]}}
  {output 1459 {rsp_o[61] rsp_o[105] rsp_o[106] rsp_o[108] rsp_o[109]}}
  {output 1463 {rsp_o[58]}}
  {output 1464 {rsp_o[4]}}
  {output 1465 {rsp_o[41] rsp_o[120]}}
  {output 1467 {rsp_o[53]}}
  {output 1468 {rsp_o[29]}}
  {output 1470 {rsp_o[10] rsp_valid_o[5]}}
  {output 1471 {rsp_o[13]}}
  {output 1472 {rsp_o[26]}}
  {output 1473 {rsp_o[9]}}
  {output 1476 {rsp_o[88]}}
  {output 1477 {rsp_o[103]}}
  {output 1478 {rsp_o[97] rsp_o[98] rsp_o[99] rsp_o[100] rsp_o[101] rsp_o[102]}}
  {output 1480 {rsp_o[128]}}
  {output 1487 {rsp_o[21] rsp_o[136] rsp_o[144]}}
  {output 1490 {rsp_o[96]}}
  {output 1525 {rsp_o[302]}}
  {output 1531 {rsp_o[104] rsp_o[112]}}
  {output 1603 {seg_attr_o[181]}}
  {output 1604 {seg_attr_o[16] seg_attr_o[61] seg_attr_o[136] seg_attr_o[151] seg_attr_o[226]}}
  {output 1605 {seg_attr_o[31] seg_attr_o[106]}}
  {output 1607 {seg_attr_o[121] seg_attr_o[211]}}
  {output 1608 {seg_attr_o[1] seg_attr_o[76] seg_attr_o[91] seg_attr_o[166] seg_attr_o[196]}}
  {output 1609 {seg_attr_o[46]}}
  {output 1610 {rsp_o[79]}}
  {output 1611 {rsp_o[78]}}
  {output 1614 {rsp_valid_o[0]}}
  {output 1646 {rsp_valid_o[1]}}
  {output 2149 {seg_attr_o[150]}}
  {output 2151 {seg_attr_o[15]}}
  {output 2155 {seg_attr_o[60] seg_attr_o[105]}}
  {output 2157 {seg_attr_o[30]}}
  {output 2158 {seg_attr_o[135] seg_attr_o[225]}}
  {output 2159 {seg_attr_o[180]}}
  {output 2163 {seg_attr_o[195]}}
  {output 2164 {seg_attr_o[120] seg_attr_o[122]}}
  {output 2165 {seg_attr_o[152]}}
  {output 2166 {seg_attr_o[17]}}
  {output 2167 {seg_attr_o[165] seg_attr_o[167]}}
  {output 2168 {seg_attr_o[62] seg_attr_o[197]}}
  {output 2169 {seg_attr_o[107]}}
  {output 2171 {seg_attr_o[32] seg_attr_o[75]}}
  {output 2172 {seg_attr_o[137] seg_attr_o[182]}}
  {output 2173 {seg_attr_o[227]}}
  {output 2174 {seg_attr_o[0] seg_attr_o[2] seg_attr_o[90] seg_attr_o[92] seg_attr_o[210]
      seg_attr_o[212]}}
  {output 2175 {seg_attr_o[77]}}
  {output 2176 {seg_attr_o[45] seg_attr_o[47]}}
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
  {input 1043 {rbw_rsp_valid_i}}
  {input 1056 {rbr_rsp_valid_i}}
  {input 1081 {rbw_rsp_i[0]}}
  {input 1088 {rbr_rsp_i[0]}}
  {input 1142 {rbw_req_ready_i}}
  {input 1156 {rbr_req_ready_i}}
  {input 1244 {rbr_rsp_i[1] rbr_rsp_i[2] rbr_rsp_i[3] rbr_rsp_i[4] rbr_rsp_i[5] rbr_rsp_i[6]
      rbr_rsp_i[7] rbr_rsp_i[8] rbr_rsp_i[9] rbr_rsp_i[10] rbr_rsp_i[11] rbr_rsp_i[12]
      rbr_rsp_i[13] rbr_rsp_i[14] rbr_rsp_i[15] rbr_rsp_i[16] rbr_rsp_i[17] rbr_rsp_i[18]
      rbr_rsp_i[19] rbr_rsp_i[20] rbr_rsp_i[21] rbr_rsp_i[22] rbr_rsp_i[23] rbr_rsp_i[24]
      rbr_rsp_i[25] rbr_rsp_i[26] rbr_rsp_i[27] rbr_rsp_i[28] rbr_rsp_i[29] rbr_rsp_i[30]
      rbr_rsp_i[31] rbr_rsp_i[32]}}
  {input 1358 {tcmr_rsp_valid_i}}
  {input 1370 {tcmw_rsp_valid_i}}
  {input 1403 {tcmr_rsp_i[6] tcmw_rsp_i[6]}}
  {input 1405 {tcmr_rsp_i[5] tcmw_rsp_i[5]}}
  {input 1532 {tcmr_rsp_i[28] tcmw_rsp_i[28]}}
  {input 1537 {tcmr_rsp_i[36] tcmw_rsp_i[36]}}
  {input 1538 {tcmr_rsp_i[20] tcmw_rsp_i[20]}}
  {input 1552 {tcmr_rsp_i[60] tcmw_rsp_i[60]}}
  {input 1553 {tcmr_rsp_i[25] tcmr_rsp_i[26] tcmr_rsp_i[29] tcmr_rsp_i[30] tcmw_rsp_i[25]
      tcmw_rsp_i[26] tcmw_rsp_i[29] tcmw_rsp_i[30]}}
  {input 1554 {tcmr_rsp_i[21] tcmr_rsp_i[35] tcmr_rsp_i[53] tcmw_rsp_i[21] tcmw_rsp_i[35]
      tcmw_rsp_i[53]}}
  {input 1555 {tcmr_rsp_i[69] tcmw_rsp_i[69]}}
  {input 1556 {tcmr_rsp_i[24] tcmr_rsp_i[31] tcmr_rsp_i[32] tcmw_rsp_i[24] tcmw_rsp_i[31]
      tcmw_rsp_i[32]}}
  {input 1557 {tcmr_rsp_i[23] tcmr_rsp_i[68] tcmw_rsp_i[23] tcmw_rsp_i[68]}}
  {input 1558 {tcmr_rsp_i[9] tcmr_rsp_i[13] tcmr_rsp_i[37] tcmr_rsp_i[52] tcmw_rsp_i[9]
      tcmw_rsp_i[13] tcmw_rsp_i[37] tcmw_rsp_i[52]}}
  {input 1560 {tcmr_rsp_i[49] tcmw_rsp_i[49]}}
  {input 1563 {tcmr_rsp_i[15] tcmr_rsp_i[16] tcmr_rsp_i[19] tcmw_rsp_i[15] tcmw_rsp_i[16]
      tcmw_rsp_i[19]}}
  {input 1564 {tcmr_rsp_i[27] tcmw_rsp_i[27]}}
  {input 1566 {tcmr_rsp_i[11] tcmr_rsp_i[12] tcmr_rsp_i[17] tcmr_rsp_i[18] tcmr_rsp_i[22]
      tcmw_rsp_i[11] tcmw_rsp_i[12] tcmw_rsp_i[17] tcmw_rsp_i[18] tcmw_rsp_i[22]}}
  {input 1567 {tcmr_rsp_i[50] tcmr_rsp_i[54] tcmw_rsp_i[50] tcmw_rsp_i[54]}}
  {input 1569 {tcmr_rsp_i[33] tcmr_rsp_i[34] tcmr_rsp_i[38] tcmw_rsp_i[33] tcmw_rsp_i[34]
      tcmw_rsp_i[38]}}
  {input 1570 {tcmr_rsp_i[66] tcmr_rsp_i[67] tcmr_rsp_i[70] tcmw_rsp_i[66] tcmw_rsp_i[67]
      tcmw_rsp_i[70]}}
  {input 1571 {tcmr_rsp_i[10] tcmr_rsp_i[14] tcmw_rsp_i[10] tcmw_rsp_i[14]}}
  {input 1572 {tcmr_rsp_i[63] tcmr_rsp_i[64] tcmw_rsp_i[63] tcmw_rsp_i[64]}}
  {input 1573 {tcmr_rsp_i[58] tcmr_rsp_i[62] tcmw_rsp_i[58] tcmw_rsp_i[62]}}
  {input 1574 {tcmr_rsp_i[57] tcmr_rsp_i[61] tcmw_rsp_i[57] tcmw_rsp_i[61]}}
  {input 1576 {tcmr_rsp_i[56] tcmw_rsp_i[56]}}
  {input 1578 {tcmr_rsp_i[41] tcmr_rsp_i[45] tcmr_rsp_i[47] tcmr_rsp_i[48] tcmr_rsp_i[51]
      tcmr_rsp_i[55] tcmw_rsp_i[41] tcmw_rsp_i[45] tcmw_rsp_i[47] tcmw_rsp_i[48] tcmw_rsp_i[51]
      tcmw_rsp_i[55]}}
  {input 1581 {tcmr_rsp_i[65] tcmw_rsp_i[65]}}
  {input 1584 {tcmr_rsp_i[8] tcmr_rsp_i[59] tcmw_rsp_i[8] tcmw_rsp_i[59]}}
  {input 1586 {tcmr_rsp_i[7] tcmr_rsp_i[43] tcmw_rsp_i[7] tcmw_rsp_i[43]}}
  {input 1587 {tcmr_rsp_i[44] tcmw_rsp_i[44]}}
  {input 1588 {tcmr_rsp_i[42] tcmr_rsp_i[46] tcmw_rsp_i[42] tcmw_rsp_i[46]}}
  {input 1599 {tcmr_rsp_i[40] tcmw_rsp_i[40]}}
  {input 1600 {tcmr_rsp_i[39] tcmw_rsp_i[39]}}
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
  {output 1150 {rbw_req_o[1] rbw_req_o[2] rbw_req_o[3] rbw_req_o[4] rbw_req_o[5] rbw_req_o[6]
      rbw_req_o[7] rbw_req_o[8] rbw_req_o[9] rbw_req_o[10] rbw_req_o[11] rbw_req_o[12]
      rbw_req_o[13] rbw_req_o[14] rbw_req_o[15] rbw_req_o[16] rbw_req_o[17] rbw_req_o[18]
      rbw_req_o[19] rbw_req_o[20] rbw_req_o[21] rbw_req_o[22] rbw_req_o[23] rbw_req_o[24]
      rbw_req_o[25] rbw_req_o[26] rbw_req_o[27] rbw_req_o[28] rbw_req_o[29] rbw_req_o[30]}}
  {output 1151 {rbr_req_o[39]}}
  {output 1163 {rbw_req_o[39]}}
  {output 1165 {rbw_req_o[32] rbw_req_o[33] rbw_req_o[34] rbw_req_o[35]}}
  {output 1176 {rbw_req_o[0]}}
  {output 1177 {rbw_req_o[31]}}
  {output 1184 {rbr_req_o[43]}}
  {output 1187 {rbw_req_o[41]}}
  {output 1188 {rbw_req_o[42] rbw_req_o[44] rbw_req_o[46]}}
  {output 1189 {rbr_req_o[46] rbw_req_o[40] rbw_req_o[43] rbw_req_o[45] rbw_req_o[47]}}
  {output 1190 {rbw_req_o[48]}}
  {output 1193 {rbr_req_o[47]}}
  {output 1194 {rbr_req_o[45]}}
  {output 1195 {rbr_req_o[40] rbr_req_o[44]}}
  {output 1196 {rbr_req_o[41] rbr_req_o[48]}}
  {output 1198 {rbr_req_o[42]}}
  {output 1204 {rbw_req_valid_o}}
  {output 1236 {rbr_req_valid_o rbw_req_o[50]}}
  {output 1240 {err_o[0] err_o[1] err_o[2] err_o[3] err_o[4] err_o[5] err_o[6] err_o[7]
      err_o[8] err_o[9] err_o[10] err_o[11] err_o[12] err_o[13] err_o[14] err_o[15] err_o[16]
      err_o[17] err_o[18] err_o[19] err_o[20] err_o[21] err_o[22] err_o[23] err_o[24] err_o[25]
      err_o[26] err_o[27] err_o[28] err_o[29] err_o[30] err_o[31] err_o[32] err_o[33] err_o[34]
      err_o[35] err_o[36] err_o[37] err_o[38] err_o[39] err_o[40] err_o[41] err_o[42] err_o[43]
      err_o[44] err_o[45] err_o[46] err_o[47] err_o[48] err_o[49] err_o[50] err_o[51] err_o[52]
      err_o[53] err_o[54] err_o[55] err_o[56] err_o[57]}}
  {output 1244 {rbw_req_o[52]}}
  {output 1246 {rbr_req_o[52]}}
  {output 1247 {boot_release_o rbr_req_o[50]}}
  {output 1261 {rbw_req_o[49]}}
  {output 1263 {rbr_req_o[49]}}
  {output 1282 {rbw_req_o[53]}}
  {output 1292 {rbw_req_o[51]}}
  {output 1293 {rbr_req_o[51]}}
  {output 1299 {rbr_req_o[53]}}
  {output 1314 {err_o[58]}}
  {output 1316 {rbw_req_o[55]}}
  {output 1318 {rbw_req_o[56]}}
  {output 1320 {rbw_req_o[54]}}
  {output 1329 {rbr_req_o[55]}}
  {output 1331 {rbr_req_o[56]}}
  {output 1333 {rbr_req_o[54]}}
  {output 1347 {rbw_req_o[62]}}
  {output 1350 {rbw_req_o[59]}}
  {output 1351 {rbw_req_o[57] rbw_req_o[60]}}
  {output 1352 {rbw_req_o[66]}}
  {output 1353 {rbw_req_o[63]}}
  {output 1356 {rbw_req_o[64]}}
  {output 1360 {rbr_req_o[62]}}
  {output 1361 {rbw_req_o[58]}}
  {output 1362 {rbr_req_o[59]}}
  {output 1363 {rbr_req_o[60]}}
  {output 1364 {rbr_req_o[57] rbr_req_o[66]}}
  {output 1366 {rbr_req_o[63]}}
  {output 1368 {rbr_req_o[64]}}
  {output 1374 {rbr_req_o[58]}}
  {output 1382 {rbw_req_o[67]}}
  {output 1385 {rbw_req_o[68]}}
  {output 1386 {rbw_req_o[61] rbw_req_o[65]}}
  {output 1395 {rbr_req_o[67]}}
  {output 1397 {rbr_req_o[68]}}
  {output 1398 {rbr_req_o[65]}}
  {output 1399 {rbr_req_o[61]}}
  {output 1636 {tcmr_req_o[0]}}
  {output 1642 {tcmr_req_o[1]}}
  {output 1663 {tcmw_req_o[32]}}
  {output 1666 {tcmw_req_o[30]}}
  {output 1669 {tcmw_req_o[31] tcmw_req_o[34]}}
  {output 1672 {tcmw_req_o[64]}}
  {output 1675 {tcmw_req_o[20] tcmw_req_o[62]}}
  {output 1677 {tcmw_req_o[24]}}
  {output 1678 {tcmw_req_o[63] tcmw_req_o[66]}}
  {output 1682 {tcmw_req_o[5] tcmw_req_o[14]}}
  {output 1684 {tcmw_req_o[52]}}
  {output 1685 {tcmw_req_o[56]}}
  {output 1689 {tcmw_req_o[28]}}
  {output 1690 {tcmw_req_o[16] tcmw_req_o[46]}}
  {output 1691 {tcmw_req_o[21]}}
  {output 1693 {tcmw_req_o[19] tcmw_req_o[27]}}
  {output 1694 {tcmw_req_o[33]}}
  {output 1695 {tcmw_req_o[6] tcmw_req_o[8]}}
  {output 1697 {tcmw_req_o[26]}}
  {output 1698 {tcmw_req_o[18] tcmw_req_o[60]}}
  {output 1699 {tcmw_req_o[37]}}
  {output 1700 {tcmw_req_o[53]}}
  {output 1701 {tcmw_req_o[13] tcmw_req_o[51]}}
  {output 1702 {tcmw_req_o[17] tcmw_req_o[48] tcmw_req_o[59]}}
  {output 1703 {tcmw_req_o[65]}}
  {output 1704 {tcmw_req_o[38] tcmw_req_o[40]}}
  {output 1705 {tcmw_req_o[7]}}
  {output 1706 {tcmw_req_o[25] tcmw_req_o[58]}}
  {output 1707 {tcmw_req_o[50]}}
  {output 1710 {tcmw_req_o[45]}}
  {output 1711 {tcmw_req_o[29] tcmw_req_o[49]}}
  {output 1714 {tcmw_req_o[39]}}
  {output 1715 {tcmw_req_o[57]}}
  {output 1717 {tcmw_req_o[4]}}
  {output 1719 {tcmw_req_o[12] tcmw_req_o[61]}}
  {output 1723 {tcmw_req_o[35]}}
  {output 1725 {tcmw_req_o[22]}}
  {output 1726 {tcmw_req_o[15] tcmw_req_o[36]}}
  {output 1728 {tcmw_req_o[9] tcmw_req_o[44]}}
  {output 1729 {tcmw_req_o[11] tcmw_req_o[23]}}
  {output 1731 {tcmw_req_o[67]}}
  {output 1733 {tcmw_req_o[54]}}
  {output 1735 {tcmw_req_o[47]}}
  {output 1737 {tcmw_req_o[41] tcmw_req_o[55]}}
  {output 1738 {tcmw_req_o[10] tcmw_req_o[43]}}
  {output 1747 {tcmw_req_o[42]}}
  {output 1883 {tcmw_req_o[68]}}
  {output 1885 {tcmw_req_o[69] tcmw_req_o[70] tcmw_req_o[71]}}
  {output 1886 {tcmw_req_o[72]}}
  {output 1888 {tcmw_req_o[73] tcmw_req_o[74] tcmw_req_o[75]}}
  {output 1897 {tcmr_req_o[72] tcmr_req_o[73] tcmr_req_o[74] tcmr_req_o[75]}}
  {output 1924 {tcmr_req_o[85]}}
  {output 1936 {tcmw_req_o[85]}}
  {output 1956 {tcmw_req_o[90]}}
  {output 1962 {tcmw_req_o[87]}}
  {output 1963 {tcmw_req_o[88]}}
  {output 1974 {tcmr_req_o[89] tcmw_req_o[92]}}
  {output 1975 {tcmr_req_o[90] tcmw_req_o[89]}}
  {output 1976 {tcmr_req_o[69] tcmr_req_o[70] tcmw_req_o[86] tcmw_req_o[91] tcmw_req_o[93]}}
  {output 1977 {tcmr_req_o[71]}}
  {output 1981 {tcmr_req_o[87]}}
  {output 1982 {tcmr_req_o[92]}}
  {output 1985 {tcmr_req_o[88]}}
  {output 1989 {tcmr_req_o[93]}}
  {output 1990 {tcmr_req_o[91]}}
  {output 1992 {tcmr_req_o[86]}}
  {output 2015 {tcmr_req_o[68]}}
  {output 2043 {tcmw_req_valid_o}}
  {output 2056 {tcmw_req_o[94]}}
  {output 2071 {tcmr_req_o[94]}}
  {output 2088 {tcmw_req_o[103]}}
  {output 2091 {tcmr_req_valid_o}}
  {output 2095 {tcmw_req_o[100] tcmw_req_o[109]}}
  {output 2096 {tcmr_req_o[103]}}
  {output 2097 {tcmw_req_o[98] tcmw_req_o[107]}}
  {output 2098 {tcmw_req_o[97] tcmw_req_o[108] tcmw_req_o[110] tcmw_req_o[112]}}
  {output 2099 {tcmw_req_o[95] tcmw_req_o[105] tcmw_req_o[106]}}
  {output 2104 {tcmr_req_o[100] tcmr_req_o[109]}}
  {output 2105 {tcmr_req_o[97] tcmr_req_o[110] tcmr_req_o[112]}}
  {output 2106 {tcmr_req_o[95] tcmr_req_o[98] tcmr_req_o[105] tcmr_req_o[106] tcmr_req_o[107]
      tcmr_req_o[108]}}
  {output 2108 {tcmw_req_o[101] tcmw_req_o[113]}}
  {output 2109 {tcmw_req_o[99] tcmw_req_o[102] tcmw_req_o[104]}}
  {output 2110 {tcmw_req_o[111] tcmw_req_o[114]}}
  {output 2111 {tcmw_req_o[96]}}
  {output 2117 {tcmr_req_o[101] tcmr_req_o[102] tcmr_req_o[113] tcmr_req_o[114]}}
  {output 2118 {tcmr_req_o[96] tcmr_req_o[99] tcmr_req_o[104] tcmr_req_o[111]}}
}
dict set idscp_budgets idscp_dm_top {
  {input 0 {mem_rsp_i[2] mem_rsp_i[67] mem_rsp_i[68] mem_rsp_i[69] mem_rsp_i[70] mem_rsp_i[71]
      mem_rsp_i[72] mem_rsp_i[73] mem_rsp_i[74] mem_rsp_i[75] mem_rsp_i[76] mem_rsp_i[77]
      tcm_rsp_i[0] tcm_rsp_i[1] tcm_rsp_i[2] tcm_rsp_i[3] tcm_rsp_i[4]}}
  {input 504 {hart_restart_i[1]}}
  {input 515 {hart_restart_i[0]}}
  {input 750 {paddr_i[0] paddr_i[1] paddr_i[2] paddr_i[3] paddr_i[4] paddr_i[5] paddr_i[6]
      paddr_i[7] paddr_i[8] paddr_i[9] paddr_i[10] paddr_i[11] penable_i psel_i pstrb_i[0]
      pstrb_i[1] pstrb_i[2] pstrb_i[3] pwdata_i[0] pwdata_i[1] pwdata_i[2] pwdata_i[3]
      pwdata_i[4] pwdata_i[5] pwdata_i[6] pwdata_i[7] pwdata_i[8] pwdata_i[9] pwdata_i[10]
      pwdata_i[11] pwdata_i[12] pwdata_i[13] pwdata_i[14] pwdata_i[15] pwdata_i[16]
      pwdata_i[17] pwdata_i[18] pwdata_i[19] pwdata_i[20] pwdata_i[21] pwdata_i[22]
      pwdata_i[23] pwdata_i[24] pwdata_i[25] pwdata_i[26] pwdata_i[27] pwdata_i[28]
      pwdata_i[29] pwdata_i[30] pwdata_i[31] pwrite_i}}
  {input 1067 {cmp_dbg_rsp_i[0]}}
  {input 1112 {cmp_dbg_rsp_i[38]}}
  {input 1119 {cmp_dbg_rsp_i[1]}}
  {input 1123 {cmp_dbg_rsp_i[39]}}
  {input 1125 {cmp_dbg_rsp_i[2]}}
  {input 1132 {rb_rsp_i[0]}}
  {input 1140 {rb_rsp_valid_i}}
  {input 1147 {cmp_dbg_rsp_i[37]}}
  {input 1153 {cmp_dbg_rsp_i[40]}}
  {input 1159 {cmp_dbg_rsp_i[75]}}
  {input 1165 {mem_rsp_valid_i}}
  {input 1169 {mem_rsp_i[0] mem_rsp_i[1]}}
  {input 1185 {rb_rsp_i[30]}}
  {input 1190 {cc_dbg_rsp_i[0] cc_dbg_rsp_i[1]}}
  {input 1191 {cmp_dbg_rsp_i[74]}}
  {input 1197 {rb_rsp_i[19] rb_rsp_i[23]}}
  {input 1198 {cmp_dbg_rsp_i[36] rb_rsp_i[20] rb_rsp_i[24] rb_rsp_i[29]}}
  {input 1199 {cc_dbg_rsp_i[2] rb_rsp_i[25] rb_rsp_i[26]}}
  {input 1200 {rb_rsp_i[3] rb_rsp_i[7]}}
  {input 1202 {cmp_dbg_rsp_i[35] rb_rsp_i[31]}}
  {input 1204 {cmp_dbg_rsp_i[73]}}
  {input 1205 {rb_rsp_i[21]}}
  {input 1206 {rb_rsp_i[13] rb_rsp_i[14]}}
  {input 1207 {rb_rsp_i[5] rb_rsp_i[9] rb_rsp_i[10]}}
  {input 1208 {cc_dbg_rsp_i[36]}}
  {input 1209 {rb_rsp_i[11]}}
  {input 1210 {rb_rsp_i[4] rb_rsp_i[8]}}
  {input 1211 {cc_dbg_rsp_i[35] rb_rsp_i[27]}}
  {input 1213 {rb_rsp_i[28] rb_rsp_i[32]}}
  {input 1214 {rb_rsp_i[12] rb_rsp_i[16]}}
  {input 1217 {rb_rsp_i[22]}}
  {input 1220 {rb_rsp_i[15]}}
  {input 1223 {rb_rsp_i[6]}}
  {input 1228 {rb_rsp_i[2]}}
  {input 1229 {rb_rsp_i[17] rb_rsp_i[18]}}
  {input 1230 {rb_rsp_i[1]}}
  {input 1232 {mem_rsp_i[24]}}
  {input 1235 {mem_rsp_i[32]}}
  {input 1237 {mem_rsp_i[16]}}
  {input 1247 {mem_rsp_i[21] mem_rsp_i[25]}}
  {input 1248 {mem_rsp_i[29] mem_rsp_i[31]}}
  {input 1249 {mem_rsp_i[22] mem_rsp_i[26] mem_rsp_i[27] mem_rsp_i[28]}}
  {input 1250 {mem_rsp_i[9] mem_rsp_i[13] mem_rsp_i[20]}}
  {input 1251 {mem_rsp_i[5] mem_rsp_i[19]}}
  {input 1254 {mem_rsp_i[15] mem_rsp_i[30] mem_rsp_i[33] mem_rsp_i[34]}}
  {input 1255 {mem_rsp_i[23]}}
  {input 1257 {mem_rsp_i[11] mem_rsp_i[12] rb_req_ready_i}}
  {input 1258 {mem_rsp_i[4] mem_rsp_i[8] mem_rsp_i[14] mem_rsp_i[18]}}
  {input 1259 {mem_rsp_i[3] mem_rsp_i[7]}}
  {input 1260 {mem_rsp_i[10]}}
  {input 1261 {mem_rsp_i[6] mem_rsp_i[17]}}
  {input 1268 {cmp_dbg_rsp_i[3] cmp_dbg_rsp_i[5] cmp_dbg_rsp_i[6] cmp_dbg_rsp_i[7]
      cmp_dbg_rsp_i[8] cmp_dbg_rsp_i[9] cmp_dbg_rsp_i[10] cmp_dbg_rsp_i[11] cmp_dbg_rsp_i[12]
      cmp_dbg_rsp_i[13] cmp_dbg_rsp_i[14] cmp_dbg_rsp_i[15] cmp_dbg_rsp_i[16] cmp_dbg_rsp_i[17]
      cmp_dbg_rsp_i[18] cmp_dbg_rsp_i[19] cmp_dbg_rsp_i[20] cmp_dbg_rsp_i[21] cmp_dbg_rsp_i[22]
      cmp_dbg_rsp_i[23] cmp_dbg_rsp_i[24] cmp_dbg_rsp_i[25] cmp_dbg_rsp_i[26] cmp_dbg_rsp_i[27]
      cmp_dbg_rsp_i[28] cmp_dbg_rsp_i[29] cmp_dbg_rsp_i[30] cmp_dbg_rsp_i[31] cmp_dbg_rsp_i[32]
      cmp_dbg_rsp_i[33] cmp_dbg_rsp_i[41] cmp_dbg_rsp_i[43] cmp_dbg_rsp_i[44] cmp_dbg_rsp_i[45]
      cmp_dbg_rsp_i[46] cmp_dbg_rsp_i[47] cmp_dbg_rsp_i[48] cmp_dbg_rsp_i[49] cmp_dbg_rsp_i[50]
      cmp_dbg_rsp_i[51] cmp_dbg_rsp_i[52] cmp_dbg_rsp_i[53] cmp_dbg_rsp_i[54] cmp_dbg_rsp_i[55]
      cmp_dbg_rsp_i[56] cmp_dbg_rsp_i[57] cmp_dbg_rsp_i[58] cmp_dbg_rsp_i[59] cmp_dbg_rsp_i[60]
      cmp_dbg_rsp_i[61] cmp_dbg_rsp_i[62] cmp_dbg_rsp_i[63] cmp_dbg_rsp_i[64] cmp_dbg_rsp_i[65]
      cmp_dbg_rsp_i[66] cmp_dbg_rsp_i[67] cmp_dbg_rsp_i[68] cmp_dbg_rsp_i[69] cmp_dbg_rsp_i[70]
      cmp_dbg_rsp_i[71]}}
  {input 1270 {cmp_dbg_rsp_i[4] cmp_dbg_rsp_i[34] cmp_dbg_rsp_i[42] cmp_dbg_rsp_i[72]}}
  {input 1272 {mem_rsp_i[36]}}
  {input 1273 {mem_rsp_i[35] mem_rsp_i[56]}}
  {input 1275 {mem_rsp_i[64]}}
  {input 1277 {mem_rsp_i[48]}}
  {input 1285 {mem_rsp_i[63]}}
  {input 1286 {mem_rsp_i[59] mem_rsp_i[60]}}
  {input 1287 {mem_rsp_i[53] mem_rsp_i[57]}}
  {input 1288 {mem_rsp_i[61]}}
  {input 1289 {mem_rsp_i[45]}}
  {input 1290 {mem_rsp_i[37] mem_rsp_i[41] mem_rsp_i[52] mem_rsp_i[54] mem_rsp_i[58]}}
  {input 1291 {mem_rsp_i[47] mem_rsp_i[62] mem_rsp_i[66]}}
  {input 1292 {mem_rsp_i[51]}}
  {input 1293 {mem_rsp_i[43] mem_rsp_i[44]}}
  {input 1294 {mem_rsp_i[46] mem_rsp_i[50] mem_rsp_i[65]}}
  {input 1295 {mem_rsp_i[55]}}
  {input 1297 {mem_rsp_i[49]}}
  {input 1298 {mem_rsp_i[38] mem_rsp_i[40] mem_rsp_i[42]}}
  {input 1299 {cc_dbg_rsp_i[3] cc_dbg_rsp_i[5] cc_dbg_rsp_i[6] cc_dbg_rsp_i[7] cc_dbg_rsp_i[8]
      cc_dbg_rsp_i[9] cc_dbg_rsp_i[10] cc_dbg_rsp_i[11] cc_dbg_rsp_i[12] cc_dbg_rsp_i[13]
      cc_dbg_rsp_i[14] cc_dbg_rsp_i[16] cc_dbg_rsp_i[17] cc_dbg_rsp_i[18] cc_dbg_rsp_i[19]
      cc_dbg_rsp_i[20] cc_dbg_rsp_i[21] cc_dbg_rsp_i[22] cc_dbg_rsp_i[23] cc_dbg_rsp_i[24]
      cc_dbg_rsp_i[25] cc_dbg_rsp_i[26] cc_dbg_rsp_i[27] cc_dbg_rsp_i[28] cc_dbg_rsp_i[29]
      cc_dbg_rsp_i[30] cc_dbg_rsp_i[31] cc_dbg_rsp_i[32] cc_dbg_rsp_i[33] mem_rsp_i[39]}}
  {input 1301 {cc_dbg_rsp_i[4] cc_dbg_rsp_i[34]}}
  {input 1305 {cc_dbg_rsp_i[15]}}
  {input 1310 {cc_dbg_rsp_i[37]}}
  {input 1403 {tcm_rsp_i[6]}}
  {input 1405 {tcm_rsp_i[5]}}
  {input 1501 {tcm_rsp_valid_i}}
  {input 1532 {tcm_rsp_i[28]}}
  {input 1537 {tcm_rsp_i[36]}}
  {input 1538 {tcm_rsp_i[20]}}
  {input 1552 {tcm_rsp_i[60]}}
  {input 1553 {tcm_rsp_i[25] tcm_rsp_i[26] tcm_rsp_i[29] tcm_rsp_i[30]}}
  {input 1554 {tcm_rsp_i[21] tcm_rsp_i[35] tcm_rsp_i[53]}}
  {input 1555 {tcm_rsp_i[69]}}
  {input 1556 {tcm_rsp_i[24] tcm_rsp_i[31] tcm_rsp_i[32]}}
  {input 1557 {tcm_rsp_i[23] tcm_rsp_i[68]}}
  {input 1558 {tcm_rsp_i[9] tcm_rsp_i[13] tcm_rsp_i[37] tcm_rsp_i[52]}}
  {input 1560 {tcm_rsp_i[49]}}
  {input 1563 {tcm_rsp_i[15] tcm_rsp_i[16] tcm_rsp_i[19]}}
  {input 1564 {tcm_rsp_i[27]}}
  {input 1566 {tcm_rsp_i[11] tcm_rsp_i[12] tcm_rsp_i[17] tcm_rsp_i[18] tcm_rsp_i[22]}}
  {input 1567 {tcm_rsp_i[50] tcm_rsp_i[54]}}
  {input 1569 {tcm_rsp_i[33] tcm_rsp_i[34] tcm_rsp_i[38]}}
  {input 1570 {tcm_rsp_i[66] tcm_rsp_i[67] tcm_rsp_i[70]}}
  {input 1571 {tcm_rsp_i[10] tcm_rsp_i[14]}}
  {input 1572 {tcm_rsp_i[63] tcm_rsp_i[64]}}
  {input 1573 {tcm_rsp_i[58] tcm_rsp_i[62]}}
  {input 1574 {tcm_rsp_i[57] tcm_rsp_i[61]}}
  {input 1576 {tcm_rsp_i[56]}}
  {input 1578 {tcm_rsp_i[41] tcm_rsp_i[45] tcm_rsp_i[47] tcm_rsp_i[48] tcm_rsp_i[51]
      tcm_rsp_i[55]}}
  {input 1581 {tcm_rsp_i[65]}}
  {input 1584 {tcm_rsp_i[8] tcm_rsp_i[59]}}
  {input 1586 {tcm_rsp_i[7] tcm_rsp_i[43]}}
  {input 1587 {tcm_rsp_i[44]}}
  {input 1588 {tcm_rsp_i[42] tcm_rsp_i[46]}}
  {input 1599 {tcm_rsp_i[40]}}
  {input 1600 {tcm_rsp_i[39]}}
  {input 1999 {mem_req_ready_i}}
  {input 2103 {tcm_req_ready_i}}
  {output 0 {mem_req_o[72] mem_req_o[73] mem_req_o[76] mem_req_o[110] mem_req_o[111]
      mem_req_o[112] mem_req_o[113] mem_req_o[114] mem_req_o[115] mem_req_o[116] mem_req_o[117]
      mem_req_o[118] mem_req_o[119] pready_o rb_req_o[69] rb_req_o[70] rb_req_o[71]
      rb_req_o[72] rb_req_o[73] tcm_req_o[0] tcm_req_o[1] tcm_req_o[2] tcm_req_o[3]
      tcm_req_o[76] tcm_req_o[77] tcm_req_o[78] tcm_req_o[79] tcm_req_o[81] tcm_req_o[82]
      tcm_req_o[83] tcm_req_o[84] tcm_req_o[115] tcm_req_o[116] tcm_req_o[117] tcm_req_o[118]
      tcm_req_o[119]}}
  {output 750 {prdata_o[0] prdata_o[1] prdata_o[2] prdata_o[3] prdata_o[4] prdata_o[5]
      prdata_o[6] prdata_o[7] prdata_o[8] prdata_o[9] prdata_o[10] prdata_o[11] prdata_o[12]
      prdata_o[13] prdata_o[14] prdata_o[15] prdata_o[16] prdata_o[17] prdata_o[18]
      prdata_o[19] prdata_o[20] prdata_o[21] prdata_o[22] prdata_o[23] prdata_o[24]
      prdata_o[25] prdata_o[26] prdata_o[27] prdata_o[28] prdata_o[29] prdata_o[30]
      prdata_o[31] pslverr_o}}
  {output 1082 {rb_req_o[16] rb_req_o[23]}}
  {output 1083 {rb_req_o[26] rb_req_o[27] rb_req_o[28] rb_req_o[29] rb_req_o[30]}}
  {output 1084 {rb_req_o[24] rb_req_o[25] rb_req_o[31]}}
  {output 1086 {rb_req_o[17] rb_req_o[18] rb_req_o[19] rb_req_o[20] rb_req_o[21] rb_req_o[22]}}
  {output 1091 {rb_req_o[8] rb_req_o[9] rb_req_o[10] rb_req_o[11] rb_req_o[12] rb_req_o[13]
      rb_req_o[14] rb_req_o[15]}}
  {output 1094 {mem_req_o[56] mem_req_o[63]}}
  {output 1095 {mem_req_o[66] mem_req_o[67] mem_req_o[68] mem_req_o[69] mem_req_o[70]}}
  {output 1096 {mem_req_o[64] mem_req_o[65] mem_req_o[71]}}
  {output 1098 {mem_req_o[57] mem_req_o[58] mem_req_o[59] mem_req_o[60] mem_req_o[61]
      mem_req_o[62]}}
  {output 1103 {mem_req_o[48] mem_req_o[49] mem_req_o[50] mem_req_o[51] mem_req_o[52]
      mem_req_o[53] mem_req_o[54] mem_req_o[55]}}
  {output 1114 {mem_req_o[24] mem_req_o[31]}}
  {output 1115 {mem_req_o[34] mem_req_o[35] mem_req_o[36] mem_req_o[37] mem_req_o[38]}}
  {output 1116 {mem_req_o[32] mem_req_o[33] mem_req_o[39]}}
  {output 1118 {mem_req_o[16] mem_req_o[17] mem_req_o[18] mem_req_o[19] mem_req_o[20]
      mem_req_o[21] mem_req_o[22] mem_req_o[23]}}
  {output 1119 {mem_req_o[25] mem_req_o[26] mem_req_o[27] mem_req_o[28] mem_req_o[29]
      mem_req_o[30]}}
  {output 1121 {mem_req_o[2]}}
  {output 1124 {rb_req_o[0] rb_req_o[1] rb_req_o[2] rb_req_o[3] rb_req_o[4] rb_req_o[5]
      rb_req_o[6] rb_req_o[7]}}
  {output 1133 {rb_req_o[34]}}
  {output 1135 {mem_req_o[1]}}
  {output 1136 {mem_req_o[3] mem_req_o[5] mem_req_o[40] mem_req_o[41] mem_req_o[42]
      mem_req_o[43] mem_req_o[44] mem_req_o[45] mem_req_o[46] mem_req_o[47]}}
  {output 1138 {mem_req_o[4] mem_req_o[7]}}
  {output 1141 {rb_req_o[39]}}
  {output 1142 {rb_req_o[33]}}
  {output 1143 {mem_req_o[6] rb_req_o[37]}}
  {output 1144 {rb_req_o[38]}}
  {output 1151 {mem_req_o[8] mem_req_o[9] mem_req_o[10] mem_req_o[11] mem_req_o[12]
      mem_req_o[13] mem_req_o[14] mem_req_o[15]}}
  {output 1152 {mem_req_o[0]}}
  {output 1164 {rb_req_o[32]}}
  {output 1168 {rb_req_o[35]}}
  {output 1186 {rb_req_o[41]}}
  {output 1189 {rb_req_o[48]}}
  {output 1190 {rb_req_valid_o}}
  {output 1192 {rb_req_o[42]}}
  {output 1193 {rb_req_o[45]}}
  {output 1195 {rb_req_o[46]}}
  {output 1198 {rb_req_o[40] rb_req_o[43]}}
  {output 1200 {rb_req_o[44] rb_req_o[47]}}
  {output 1211 {mem_req_o[79]}}
  {output 1216 {mem_req_o[75]}}
  {output 1219 {mem_req_o[80]}}
  {output 1221 {mem_req_o[78]}}
  {output 1222 {mem_req_o[74]}}
  {output 1225 {cmp_dbg_req_o[97]}}
  {output 1226 {cc_dbg_req_o[45] cmp_dbg_req_o[45]}}
  {output 1228 {cc_dbg_req_o[32] cc_dbg_req_o[34]}}
  {output 1230 {cc_dbg_req_o[44] cmp_dbg_req_o[32] cmp_dbg_req_o[36] cmp_dbg_req_o[38]
      cmp_dbg_req_o[47] cmp_dbg_req_o[53]}}
  {output 1231 {cc_dbg_req_o[0] cc_dbg_req_o[2] cc_dbg_req_o[3] cc_dbg_req_o[4] cc_dbg_req_o[5]
      cc_dbg_req_o[8] cc_dbg_req_o[38] cc_dbg_req_o[39] cc_dbg_req_o[41] cc_dbg_req_o[42]
      cc_dbg_req_o[43] cmp_dbg_req_o[34] cmp_dbg_req_o[39] cmp_dbg_req_o[40] cmp_dbg_req_o[41]
      cmp_dbg_req_o[42] cmp_dbg_req_o[43] cmp_dbg_req_o[44] cmp_dbg_req_o[54] cmp_dbg_req_o[55]
      cmp_dbg_req_o[56] cmp_dbg_req_o[57] cmp_dbg_req_o[58] cmp_dbg_req_o[59] cmp_dbg_req_o[60]
      cmp_dbg_req_o[61] cmp_dbg_req_o[62] cmp_dbg_req_o[63]}}
  {output 1232 {cc_dbg_req_o[1] cc_dbg_req_o[33] cc_dbg_req_o[35] cc_dbg_req_o[36]
      cc_dbg_req_o[37] cc_dbg_req_o[40]}}
  {output 1233 {cc_dbg_req_o[13] cmp_dbg_req_o[0] cmp_dbg_req_o[1] cmp_dbg_req_o[4]
      cmp_dbg_req_o[5] cmp_dbg_req_o[6] cmp_dbg_req_o[7] cmp_dbg_req_o[8] cmp_dbg_req_o[9]
      cmp_dbg_req_o[10] cmp_dbg_req_o[11] cmp_dbg_req_o[12] cmp_dbg_req_o[13] cmp_dbg_req_o[35]
      cmp_dbg_req_o[37] cmp_dbg_req_o[95]}}
  {output 1234 {cc_dbg_req_o[6] cc_dbg_req_o[7] cc_dbg_req_o[9] cc_dbg_req_o[10]
      cc_dbg_req_o[11] cc_dbg_req_o[12] cmp_dbg_req_o[2] cmp_dbg_req_o[14] cmp_dbg_req_o[15]
      cmp_dbg_req_o[16] cmp_dbg_req_o[17] cmp_dbg_req_o[18] cmp_dbg_req_o[19] cmp_dbg_req_o[20]
      cmp_dbg_req_o[21] cmp_dbg_req_o[22] cmp_dbg_req_o[23] cmp_dbg_req_o[24] cmp_dbg_req_o[25]
      cmp_dbg_req_o[26] cmp_dbg_req_o[27] cmp_dbg_req_o[28] cmp_dbg_req_o[29] cmp_dbg_req_o[30]
      cmp_dbg_req_o[33] cmp_dbg_req_o[50] cmp_dbg_req_o[52] cmp_dbg_req_o[64] cmp_dbg_req_o[65]
      cmp_dbg_req_o[66] cmp_dbg_req_o[67] cmp_dbg_req_o[68] cmp_dbg_req_o[69] cmp_dbg_req_o[70]
      cmp_dbg_req_o[71] cmp_dbg_req_o[72] cmp_dbg_req_o[73] cmp_dbg_req_o[74] cmp_dbg_req_o[75]
      cmp_dbg_req_o[76] cmp_dbg_req_o[77] cmp_dbg_req_o[78] cmp_dbg_req_o[79] cmp_dbg_req_o[80]
      cmp_dbg_req_o[84]}}
  {output 1235 {cc_dbg_req_o[14] cc_dbg_req_o[15] cc_dbg_req_o[16] cc_dbg_req_o[17]
      cc_dbg_req_o[18] cc_dbg_req_o[19] cc_dbg_req_o[20] cc_dbg_req_o[21] cc_dbg_req_o[22]
      cc_dbg_req_o[23] cc_dbg_req_o[24] cc_dbg_req_o[25] cc_dbg_req_o[26] cc_dbg_req_o[27]
      cc_dbg_req_o[28] cc_dbg_req_o[29] cc_dbg_req_o[30]}}
  {output 1236 {cmp_dbg_req_o[3]}}
  {output 1237 {cmp_dbg_req_o[85] cmp_dbg_req_o[88]}}
  {output 1238 {cc_dbg_req_o[31]}}
  {output 1239 {cmp_dbg_req_o[81] cmp_dbg_req_o[83] cmp_dbg_req_o[93] cmp_dbg_req_o[94]}}
  {output 1240 {cmp_dbg_req_o[31] cmp_dbg_req_o[51] cmp_dbg_req_o[82] cmp_dbg_req_o[86]
      cmp_dbg_req_o[87] cmp_dbg_req_o[89] cmp_dbg_req_o[90] cmp_dbg_req_o[91] cmp_dbg_req_o[92]}}
  {output 1245 {rb_req_o[52]}}
  {output 1247 {cc_dbg_req_o[47]}}
  {output 1251 {rb_req_o[50]}}
  {output 1261 {rb_req_o[49]}}
  {output 1265 {mem_req_o[82]}}
  {output 1266 {cmp_dbg_req_o[48] cmp_dbg_req_o[98]}}
  {output 1268 {mem_req_o[95] mem_req_o[99] mem_req_o[104]}}
  {output 1269 {mem_req_o[89]}}
  {output 1270 {mem_req_o[83] mem_req_o[98] mem_req_o[100] mem_req_o[103]}}
  {output 1271 {mem_req_o[92] mem_req_o[93] mem_req_o[96] mem_req_o[97] mem_req_o[101]
      mem_req_o[105] mem_req_o[108]}}
  {output 1272 {mem_req_o[87] mem_req_o[90] mem_req_o[102] mem_req_o[107]}}
  {output 1273 {mem_req_o[106]}}
  {output 1274 {cc_trig_o[132] mem_req_o[81] mem_req_o[86] mem_req_o[109]}}
  {output 1275 {mem_req_o[84]}}
  {output 1276 {cmp_dbg_req_o[46] cmp_dbg_req_o[96] mem_req_o[88] mem_req_o[91]}}
  {output 1277 {cc_trig_o[64] mem_req_o[85] mem_req_o[94]}}
  {output 1285 {mem_req_o[77]}}
  {output 1286 {cc_dbg_req_o[46]}}
  {output 1288 {rb_req_o[51]}}
  {output 1290 {rb_req_o[36]}}
  {output 1303 {rb_req_o[53]}}
  {output 1306 {cc_trig_o[268]}}
  {output 1310 {cc_trig_o[200]}}
  {output 1320 {cc_trig_o[65]}}
  {output 1322 {cc_trig_o[66]}}
  {output 1326 {rb_req_o[56]}}
  {output 1327 {rb_req_o[54] rb_req_o[55]}}
  {output 1328 {cc_trig_o[270]}}
  {output 1329 {cc_trig_o[5] cc_trig_o[19] cc_trig_o[21] cc_trig_o[22] cc_trig_o[269]}}
  {output 1330 {cc_trig_o[11] cc_trig_o[28] cc_trig_o[30]}}
  {output 1331 {cc_trig_o[9] cc_trig_o[12] cc_trig_o[13]}}
  {output 1332 {cc_trig_o[6] cc_trig_o[10]}}
  {output 1333 {cc_trig_o[24] cc_trig_o[67]}}
  {output 1340 {cc_trig_o[72] cc_trig_o[80]}}
  {output 1341 {cc_trig_o[14] cc_trig_o[81] cc_trig_o[95]}}
  {output 1343 {cc_trig_o[201]}}
  {output 1344 {cc_trig_o[0] cc_trig_o[135]}}
  {output 1345 {cc_trig_o[77] cc_trig_o[90]}}
  {output 1346 {cc_trig_o[76]}}
  {output 1347 {cc_trig_o[20] cc_trig_o[94] cc_trig_o[133] cc_trig_o[134]}}
  {output 1348 {cc_trig_o[31] cc_trig_o[79]}}
  {output 1349 {cc_trig_o[4] cc_trig_o[18] cc_trig_o[37] cc_trig_o[41] cc_trig_o[54]
      cc_trig_o[60] cc_trig_o[202]}}
  {output 1350 {cc_trig_o[7] cc_trig_o[16] cc_trig_o[27] cc_trig_o[38] cc_trig_o[43]
      cc_trig_o[44] cc_trig_o[51] cc_trig_o[62]}}
  {output 1351 {cc_trig_o[45] cc_trig_o[53] cc_trig_o[56]}}
  {output 1352 {cc_trig_o[17] cc_trig_o[25] cc_trig_o[26] cc_trig_o[42]}}
  {output 1353 {cc_trig_o[126]}}
  {output 1354 {cc_trig_o[8] cc_trig_o[15] cc_trig_o[122]}}
  {output 1355 {cc_trig_o[23] cc_trig_o[29] cc_trig_o[70] cc_trig_o[83] cc_trig_o[86]}}
  {output 1356 {cc_trig_o[3] cc_trig_o[104] cc_trig_o[149] cc_trig_o[271]}}
  {output 1357 {cc_trig_o[1] cc_trig_o[46] cc_trig_o[127] cc_trig_o[232]}}
  {output 1358 {cc_trig_o[112] cc_trig_o[113] rb_req_o[60]}}
  {output 1359 {cc_trig_o[63] cc_trig_o[118] cc_trig_o[150] rb_req_o[62]}}
  {output 1360 {cc_trig_o[32] cc_trig_o[108] cc_trig_o[214]}}
  {output 1361 {cc_trig_o[2] cc_trig_o[109]}}
  {output 1362 {cc_trig_o[52] cc_trig_o[148] cc_trig_o[166] rb_req_o[63]}}
  {output 1363 {cc_trig_o[36] cc_trig_o[111] cc_trig_o[147] cmp_trig_o[336] rb_req_o[57]}}
  {output 1364 {cc_trig_o[39] cc_trig_o[40] cc_trig_o[48] cc_trig_o[50] cc_trig_o[59]
      cc_trig_o[69] cc_trig_o[146] cc_trig_o[203] cmp_trig_o[64] cmp_trig_o[200]
      cmp_trig_o[472]}}
  {output 1365 {cc_trig_o[99] cc_trig_o[145] rb_req_o[59] rb_req_o[66]}}
  {output 1366 {cc_trig_o[57] cc_trig_o[102] cc_trig_o[137] cc_trig_o[142]}}
  {output 1367 {cc_trig_o[35] cc_trig_o[47] cc_trig_o[58] cc_trig_o[61] cc_trig_o[161]}}
  {output 1368 {cc_trig_o[49] cc_trig_o[55]}}
  {output 1369 {cc_trig_o[73] rb_req_o[58]}}
  {output 1370 {cc_trig_o[84] cc_trig_o[141]}}
  {output 1371 {cc_trig_o[34] cc_trig_o[219] cc_trig_o[264]}}
  {output 1372 {cc_trig_o[33] cc_trig_o[78] cc_trig_o[130] cc_trig_o[140] rb_req_o[64]}}
  {output 1373 {cc_trig_o[92] cc_trig_o[136]}}
  {output 1374 {cc_trig_o[131]}}
  {output 1375 {cc_trig_o[91] cc_trig_o[98] cc_trig_o[210] cc_trig_o[215] cc_trig_o[218]
      cc_trig_o[234] cmp_trig_o[132] cmp_trig_o[404]}}
  {output 1376 {cc_trig_o[93] cc_trig_o[101] cc_trig_o[115] cc_trig_o[205] cc_trig_o[213]
      cc_trig_o[224] cc_trig_o[229] cc_trig_o[246] cmp_trig_o[268]}}
  {output 1377 {cc_trig_o[85] cc_trig_o[204] cc_trig_o[211] cc_trig_o[221] cc_trig_o[223]
      cc_trig_o[227] cmp_trig_o[540]}}
  {output 1378 {cc_trig_o[71] cc_trig_o[96] cc_trig_o[169] cc_trig_o[233]}}
  {output 1379 {cc_trig_o[182] cc_trig_o[208] cc_trig_o[231] cc_trig_o[235]}}
  {output 1380 {cc_trig_o[123] cc_trig_o[198] cc_trig_o[217] cc_trig_o[228]}}
  {output 1381 {cc_trig_o[116] cc_trig_o[125] cc_trig_o[143] cc_trig_o[155] cc_trig_o[206]
      cc_trig_o[216] cc_trig_o[225] cc_trig_o[226]}}
  {output 1382 {cc_trig_o[117] cc_trig_o[128] cc_trig_o[157] cc_trig_o[179]}}
  {output 1383 {cc_trig_o[139] cc_trig_o[167] cc_trig_o[177] cc_trig_o[178] cc_trig_o[181]
      cc_trig_o[209]}}
  {output 1384 {cc_trig_o[193] cc_trig_o[220] cc_trig_o[230]}}
  {output 1385 {cc_trig_o[105] cc_trig_o[110] cc_trig_o[159] cc_trig_o[163] cc_trig_o[174]}}
  {output 1386 {cc_trig_o[165] cc_trig_o[173]}}
  {output 1387 {cc_trig_o[138] cc_trig_o[144] cc_trig_o[168] cc_trig_o[172] cc_trig_o[180]}}
  {output 1388 {cc_trig_o[156]}}
  {output 1389 {cc_trig_o[75] cc_trig_o[103] cc_trig_o[151] cc_trig_o[207] cc_trig_o[212]}}
  {output 1390 {cc_trig_o[74] cc_trig_o[124] cc_trig_o[154] cc_trig_o[158] cc_trig_o[237]
      cc_trig_o[251] cc_trig_o[256] cc_trig_o[267]}}
  {output 1391 {cc_trig_o[153] cc_trig_o[162] cc_trig_o[236] cc_trig_o[253]}}
  {output 1392 {cc_trig_o[164]}}
  {output 1393 {cc_trig_o[222] cc_trig_o[240] cc_trig_o[242] cc_trig_o[250] cc_trig_o[260]
      cc_trig_o[261] rb_req_o[67]}}
  {output 1394 {cc_trig_o[82] cc_trig_o[160] cc_trig_o[245] cc_trig_o[255] cc_trig_o[257]
      cc_trig_o[265] cc_trig_o[266]}}
  {output 1395 {cc_trig_o[88] cc_trig_o[243] cc_trig_o[247] cc_trig_o[259]}}
  {output 1396 {cc_trig_o[89] cc_trig_o[241] rb_req_o[68]}}
  {output 1397 {cc_trig_o[97] cc_trig_o[152] cc_trig_o[238] cc_trig_o[263]}}
  {output 1398 {cc_trig_o[68] cc_trig_o[87] cc_trig_o[248] cc_trig_o[249] cc_trig_o[252]
      cc_trig_o[262]}}
  {output 1399 {cc_trig_o[121] cc_trig_o[176] cc_trig_o[258] rb_req_o[65]}}
  {output 1400 {cc_trig_o[129] rb_req_o[61]}}
  {output 1401 {cc_trig_o[119] cc_trig_o[120] cc_trig_o[199]}}
  {output 1402 {cc_trig_o[171] cc_trig_o[188]}}
  {output 1403 {cc_trig_o[195]}}
  {output 1404 {cc_trig_o[107] cc_trig_o[186] cc_trig_o[191] cc_trig_o[197]}}
  {output 1405 {cc_trig_o[106] cc_trig_o[189]}}
  {output 1406 {cc_trig_o[170] cc_trig_o[185] cc_trig_o[192] cc_trig_o[239]}}
  {output 1407 {cc_trig_o[114] cc_trig_o[175] cc_trig_o[183] cc_trig_o[190] cc_trig_o[194]}}
  {output 1408 {cc_trig_o[184] cc_trig_o[187] cc_trig_o[196] cc_trig_o[254]}}
  {output 1409 {cc_trig_o[100] cc_trig_o[244]}}
  {output 1453 {cc_dbg_req_o[48]}}
  {output 1530 {cmp_trig_o[338]}}
  {output 1539 {cmp_trig_o[337]}}
  {output 1540 {cmp_trig_o[201]}}
  {output 1544 {cmp_trig_o[406]}}
  {output 1545 {cmp_trig_o[202]}}
  {output 1546 {cmp_trig_o[405]}}
  {output 1548 {cmp_trig_o[270]}}
  {output 1553 {cmp_trig_o[474]}}
  {output 1556 {cmp_trig_o[473]}}
  {output 1558 {cmp_trig_o[269]}}
  {output 1562 {cmp_trig_o[542]}}
  {output 1564 {cmp_trig_o[65]}}
  {output 1565 {cmp_trig_o[66] cmp_trig_o[541]}}
  {output 1569 {cmp_trig_o[134]}}
  {output 1578 {cmp_trig_o[133]}}
  {output 1591 {tcm_req_o[32]}}
  {output 1594 {tcm_req_o[30]}}
  {output 1597 {tcm_req_o[31] tcm_req_o[34]}}
  {output 1600 {tcm_req_o[64]}}
  {output 1601 {tcm_req_o[20]}}
  {output 1603 {tcm_req_o[62]}}
  {output 1606 {tcm_req_o[63] tcm_req_o[66]}}
  {output 1608 {tcm_req_o[24]}}
  {output 1610 {tcm_req_o[52]}}
  {output 1616 {tcm_req_o[35]}}
  {output 1617 {tcm_req_o[56]}}
  {output 1618 {tcm_req_o[28]}}
  {output 1619 {tcm_req_o[27]}}
  {output 1620 {tcm_req_o[14]}}
  {output 1622 {tcm_req_o[33]}}
  {output 1623 {tcm_req_o[21]}}
  {output 1625 {tcm_req_o[67]}}
  {output 1627 {tcm_req_o[16] tcm_req_o[60]}}
  {output 1628 {tcm_req_o[26] tcm_req_o[46] tcm_req_o[59]}}
  {output 1631 {tcm_req_o[19] tcm_req_o[53] tcm_req_o[65]}}
  {output 1636 {tcm_req_o[18]}}
  {output 1637 {tcm_req_o[58]}}
  {output 1638 {tcm_req_o[25] tcm_req_o[48]}}
  {output 1639 {tcm_req_o[13] tcm_req_o[51]}}
  {output 1640 {tcm_req_o[17] tcm_req_o[29]}}
  {output 1645 {tcm_req_o[50]}}
  {output 1646 {tcm_req_o[57]}}
  {output 1648 {tcm_req_o[45]}}
  {output 1649 {tcm_req_o[49] tcm_req_o[61]}}
  {output 1656 {tcm_req_o[22]}}
  {output 1658 {tcm_req_o[12]}}
  {output 1660 {tcm_req_o[23]}}
  {output 1664 {tcm_req_o[5] tcm_req_o[15]}}
  {output 1665 {tcm_req_o[54]}}
  {output 1666 {tcm_req_o[44]}}
  {output 1667 {tcm_req_o[4]}}
  {output 1669 {tcm_req_o[55]}}
  {output 1673 {tcm_req_o[47]}}
  {output 1675 {tcm_req_o[36]}}
  {output 1677 {tcm_req_o[6] tcm_req_o[8]}}
  {output 1681 {tcm_req_o[37]}}
  {output 1686 {tcm_req_o[38] tcm_req_o[40]}}
  {output 1687 {tcm_req_o[7]}}
  {output 1696 {tcm_req_o[39]}}
  {output 1710 {tcm_req_o[9]}}
  {output 1711 {tcm_req_o[11]}}
  {output 1719 {tcm_req_o[41]}}
  {output 1720 {tcm_req_o[10] tcm_req_o[43]}}
  {output 1729 {tcm_req_o[42]}}
  {output 1751 {cc_dbg_req_o[49]}}
  {output 1792 {mem_req_valid_o}}
  {output 1817 {tcm_req_o[70]}}
  {output 1820 {tcm_req_o[74]}}
  {output 1841 {tcm_req_o[69]}}
  {output 1844 {tcm_req_o[73]}}
  {output 1856 {tcm_req_o[68]}}
  {output 1870 {tcm_req_o[72]}}
  {output 1873 {tcm_req_o[71]}}
  {output 1883 {tcm_req_o[75]}}
  {output 1897 {tcm_req_o[85]}}
  {output 1904 {cmp_dbg_req_o[49]}}
  {output 1932 {cmp_dbg_req_o[99]}}
  {output 1954 {tcm_req_o[87]}}
  {output 1963 {tcm_req_o[88]}}
  {output 1967 {tcm_req_o[90]}}
  {output 1975 {tcm_req_o[91]}}
  {output 1977 {tcm_req_o[92]}}
  {output 1980 {tcm_req_o[80]}}
  {output 1981 {tcm_req_o[89]}}
  {output 1983 {tcm_req_o[86]}}
  {output 1986 {tcm_req_o[93]}}
  {output 1993 {cmp_trig_o[339]}}
  {output 1995 {cmp_trig_o[422]}}
  {output 1996 {cmp_trig_o[30] cmp_trig_o[425]}}
  {output 1999 {cmp_trig_o[411] cmp_trig_o[475]}}
  {output 2000 {cmp_trig_o[412] cmp_trig_o[415] cmp_trig_o[418] cmp_trig_o[421] cmp_trig_o[426]
      cmp_trig_o[431] cmp_trig_o[434]}}
  {output 2001 {cmp_trig_o[21] cmp_trig_o[25] cmp_trig_o[203] cmp_trig_o[302] cmp_trig_o[408]
      cmp_trig_o[409] cmp_trig_o[410] cmp_trig_o[416] cmp_trig_o[423] cmp_trig_o[424]
      cmp_trig_o[428] cmp_trig_o[436]}}
  {output 2002 {cmp_trig_o[3] cmp_trig_o[17] cmp_trig_o[276] cmp_trig_o[435]}}
  {output 2003 {cmp_trig_o[29] cmp_trig_o[98] cmp_trig_o[417] cmp_trig_o[419] cmp_trig_o[432]}}
  {output 2004 {cmp_trig_o[15] cmp_trig_o[24] cmp_trig_o[26] cmp_trig_o[28] cmp_trig_o[145]
      cmp_trig_o[273] cmp_trig_o[407] cmp_trig_o[479] cmp_trig_o[543]}}
  {output 2005 {cmp_trig_o[14] cmp_trig_o[16] cmp_trig_o[144] cmp_trig_o[148] cmp_trig_o[278]
      cmp_trig_o[430]}}
  {output 2006 {cmp_trig_o[18] cmp_trig_o[149]}}
  {output 2007 {cmp_trig_o[7] cmp_trig_o[27] cmp_trig_o[67] cmp_trig_o[89] cmp_trig_o[152]
      cmp_trig_o[275]}}
  {output 2008 {cmp_trig_o[8] cmp_trig_o[23] cmp_trig_o[85] cmp_trig_o[271] cmp_trig_o[272]
      cmp_trig_o[297] cmp_trig_o[300] cmp_trig_o[303] cmp_trig_o[413] cmp_trig_o[429]
      cmp_trig_o[439]}}
  {output 2009 {cmp_trig_o[20] cmp_trig_o[97] cmp_trig_o[274] cmp_trig_o[285] cmp_trig_o[289]
      cmp_trig_o[437] cmp_trig_o[438] cmp_trig_o[478] cmp_trig_o[480]}}
  {output 2010 {cmp_trig_o[0] cmp_trig_o[10] cmp_trig_o[13] cmp_trig_o[96] cmp_trig_o[146]
      cmp_trig_o[286] cmp_trig_o[476] cmp_trig_o[477] cmp_trig_o[490]}}
  {output 2011 {cmp_trig_o[2] cmp_trig_o[6] cmp_trig_o[9] cmp_trig_o[12] cmp_trig_o[75]
      cmp_trig_o[82] cmp_trig_o[83] cmp_trig_o[92] cmp_trig_o[93] cmp_trig_o[94]
      cmp_trig_o[141] cmp_trig_o[220] cmp_trig_o[420] cmp_trig_o[433] cmp_trig_o[493]}}
  {output 2012 {cmp_trig_o[84] cmp_trig_o[288] cmp_trig_o[370] cmp_trig_o[414] cmp_trig_o[484]
      cmp_trig_o[503]}}
  {output 2013 {cmp_trig_o[1] cmp_trig_o[11] cmp_trig_o[22] cmp_trig_o[81] cmp_trig_o[86]
      cmp_trig_o[143] cmp_trig_o[216] cmp_trig_o[229] cmp_trig_o[290] cmp_trig_o[291]
      cmp_trig_o[427] cmp_trig_o[443] cmp_trig_o[487]}}
  {output 2014 {cmp_trig_o[77] cmp_trig_o[78] cmp_trig_o[135] cmp_trig_o[139] cmp_trig_o[147]
      cmp_trig_o[154] cmp_trig_o[157] cmp_trig_o[212] cmp_trig_o[231] cmp_trig_o[281]
      cmp_trig_o[283] cmp_trig_o[294] cmp_trig_o[454] cmp_trig_o[486]}}
  {output 2015 {cmp_trig_o[5] cmp_trig_o[19] cmp_trig_o[71] cmp_trig_o[91] cmp_trig_o[150]
      cmp_trig_o[160] cmp_trig_o[164] cmp_trig_o[235] cmp_trig_o[343] cmp_trig_o[457]
      cmp_trig_o[483] cmp_trig_o[489] cmp_trig_o[494] cmp_trig_o[499] cmp_trig_o[502]}}
  {output 2016 {cmp_trig_o[46] cmp_trig_o[76] cmp_trig_o[88] cmp_trig_o[153] cmp_trig_o[179]
      cmp_trig_o[295] cmp_trig_o[344] cmp_trig_o[491] cmp_trig_o[492] cmp_trig_o[496]
      cmp_trig_o[504]}}
  {output 2017 {cmp_trig_o[31] cmp_trig_o[61] cmp_trig_o[137] cmp_trig_o[138] cmp_trig_o[151]
      cmp_trig_o[161] cmp_trig_o[165] cmp_trig_o[213] cmp_trig_o[277] cmp_trig_o[296]
      cmp_trig_o[481] cmp_trig_o[485]}}
  {output 2018 {cmp_trig_o[4] cmp_trig_o[95] cmp_trig_o[136] cmp_trig_o[163] cmp_trig_o[167]
      cmp_trig_o[177] cmp_trig_o[222] cmp_trig_o[225] cmp_trig_o[282] cmp_trig_o[287]
      cmp_trig_o[298] cmp_trig_o[299] cmp_trig_o[307] cmp_trig_o[341] cmp_trig_o[365]
      cmp_trig_o[500]}}
  {output 2019 {cmp_trig_o[38] cmp_trig_o[50] cmp_trig_o[80] cmp_trig_o[217] cmp_trig_o[228]
      cmp_trig_o[232] cmp_trig_o[284] cmp_trig_o[346] cmp_trig_o[353] cmp_trig_o[368]
      cmp_trig_o[371] cmp_trig_o[444] cmp_trig_o[450] cmp_trig_o[460] cmp_trig_o[463]
      cmp_trig_o[466] cmp_trig_o[467] cmp_trig_o[507]}}
  {output 2020 {cmp_trig_o[39] cmp_trig_o[62] cmp_trig_o[90] cmp_trig_o[129] cmp_trig_o[130]
      cmp_trig_o[142] cmp_trig_o[166] cmp_trig_o[181] cmp_trig_o[189] cmp_trig_o[206]
      cmp_trig_o[207] cmp_trig_o[218] cmp_trig_o[221] cmp_trig_o[292] cmp_trig_o[293]
      cmp_trig_o[354] cmp_trig_o[357] cmp_trig_o[441] cmp_trig_o[442] cmp_trig_o[447]
      cmp_trig_o[448] cmp_trig_o[453] cmp_trig_o[455] cmp_trig_o[456] cmp_trig_o[458]
      cmp_trig_o[468] cmp_trig_o[498]}}
  {output 2021 {cmp_trig_o[40] cmp_trig_o[42] cmp_trig_o[47] cmp_trig_o[68] cmp_trig_o[70]
      cmp_trig_o[118] cmp_trig_o[176] cmp_trig_o[204] cmp_trig_o[205] cmp_trig_o[219]
      cmp_trig_o[279] cmp_trig_o[310] cmp_trig_o[329] cmp_trig_o[332] cmp_trig_o[334]
      cmp_trig_o[471] cmp_trig_o[482] cmp_trig_o[501] cmp_trig_o[522]}}
  {output 2022 {cmp_trig_o[74] cmp_trig_o[79] cmp_trig_o[87] cmp_trig_o[162] cmp_trig_o[184]
      cmp_trig_o[233] cmp_trig_o[280] cmp_trig_o[301] cmp_trig_o[335] cmp_trig_o[340]
      cmp_trig_o[356] cmp_trig_o[451] cmp_trig_o[462] cmp_trig_o[488]}}
  {output 2023 {cmp_trig_o[48] cmp_trig_o[114] cmp_trig_o[156] cmp_trig_o[159] cmp_trig_o[178]
      cmp_trig_o[214] cmp_trig_o[215] cmp_trig_o[342] cmp_trig_o[358] cmp_trig_o[359]
      cmp_trig_o[449] cmp_trig_o[497]}}
  {output 2024 {cmp_trig_o[49] cmp_trig_o[53] cmp_trig_o[57] cmp_trig_o[69] cmp_trig_o[110]
      cmp_trig_o[117] cmp_trig_o[121] cmp_trig_o[125] cmp_trig_o[155] cmp_trig_o[210]
      cmp_trig_o[234] cmp_trig_o[305] cmp_trig_o[326] cmp_trig_o[349] cmp_trig_o[351]
      cmp_trig_o[505] cmp_trig_o[506]}}
  {output 2025 {cmp_trig_o[107] cmp_trig_o[112] cmp_trig_o[174] cmp_trig_o[194] cmp_trig_o[345]
      cmp_trig_o[362] cmp_trig_o[440] cmp_trig_o[464] cmp_trig_o[512]}}
  {output 2026 {cmp_trig_o[35] cmp_trig_o[108] cmp_trig_o[116] cmp_trig_o[211] cmp_trig_o[230]
      cmp_trig_o[331] cmp_trig_o[508] cmp_trig_o[509] cmp_trig_o[510] cmp_trig_o[511]}}
  {output 2027 {cmp_trig_o[41] cmp_trig_o[43] cmp_trig_o[44] cmp_trig_o[59] cmp_trig_o[60]
      cmp_trig_o[115] cmp_trig_o[126] cmp_trig_o[127] cmp_trig_o[128] cmp_trig_o[140]
      cmp_trig_o[158] cmp_trig_o[168] cmp_trig_o[173] cmp_trig_o[186] cmp_trig_o[209]
      cmp_trig_o[224] cmp_trig_o[306] cmp_trig_o[309] cmp_trig_o[328] cmp_trig_o[330]
      cmp_trig_o[363] cmp_trig_o[364] cmp_trig_o[375]}}
  {output 2028 {cmp_trig_o[45] cmp_trig_o[54] cmp_trig_o[58] cmp_trig_o[99] cmp_trig_o[103]
      cmp_trig_o[124] cmp_trig_o[171] cmp_trig_o[182] cmp_trig_o[223] cmp_trig_o[227]
      cmp_trig_o[250] cmp_trig_o[308] cmp_trig_o[313] cmp_trig_o[317] cmp_trig_o[350]
      cmp_trig_o[366] cmp_trig_o[367] cmp_trig_o[461] cmp_trig_o[469] cmp_trig_o[495]
      cmp_trig_o[523] cmp_trig_o[525]}}
  {output 2029 {cmp_trig_o[32] cmp_trig_o[36] cmp_trig_o[56] cmp_trig_o[72] cmp_trig_o[109]
      cmp_trig_o[170] cmp_trig_o[175] cmp_trig_o[180] cmp_trig_o[185] cmp_trig_o[192]
      cmp_trig_o[195] cmp_trig_o[242] cmp_trig_o[318] cmp_trig_o[321] cmp_trig_o[355]
      cmp_trig_o[402] cmp_trig_o[445] cmp_trig_o[446] cmp_trig_o[452] cmp_trig_o[465]
      cmp_trig_o[470]}}
  {output 2030 {cmp_trig_o[113] cmp_trig_o[169] cmp_trig_o[183] cmp_trig_o[193] cmp_trig_o[196]
      cmp_trig_o[197] cmp_trig_o[199] cmp_trig_o[251] cmp_trig_o[252] cmp_trig_o[352]
      cmp_trig_o[360]}}
  {output 2031 {cmp_trig_o[106] cmp_trig_o[122] cmp_trig_o[208] cmp_trig_o[257] cmp_trig_o[315]
      cmp_trig_o[320] cmp_trig_o[347] cmp_trig_o[361] cmp_trig_o[378] cmp_trig_o[397]
      cmp_trig_o[518] cmp_trig_o[534]}}
  {output 2032 {cmp_trig_o[55] cmp_trig_o[73] cmp_trig_o[111] cmp_trig_o[120] cmp_trig_o[123]
      cmp_trig_o[188] cmp_trig_o[226] cmp_trig_o[323] cmp_trig_o[324] cmp_trig_o[348]
      cmp_trig_o[369] cmp_trig_o[400] cmp_trig_o[515] cmp_trig_o[516] cmp_trig_o[521]
      cmp_trig_o[524] cmp_trig_o[526] cmp_trig_o[528] cmp_trig_o[531] cmp_trig_o[535]
      cmp_trig_o[536] cmp_trig_o[539]}}
  {output 2033 {cmp_trig_o[52] cmp_trig_o[245] cmp_trig_o[376] cmp_trig_o[459]}}
  {output 2034 {cmp_trig_o[191] cmp_trig_o[247] cmp_trig_o[304] cmp_trig_o[322] cmp_trig_o[394]
      cmp_trig_o[513] cmp_trig_o[519] cmp_trig_o[530]}}
  {output 2035 {cmp_trig_o[198] cmp_trig_o[239] cmp_trig_o[254] cmp_trig_o[267] cmp_trig_o[314]
      cmp_trig_o[333] cmp_trig_o[373] cmp_trig_o[385] cmp_trig_o[517]}}
  {output 2036 {cmp_trig_o[172] cmp_trig_o[244] cmp_trig_o[249] cmp_trig_o[262] cmp_trig_o[386]
      cmp_trig_o[389] cmp_trig_o[399] cmp_trig_o[403] cmp_trig_o[514]}}
  {output 2037 {cmp_trig_o[34] cmp_trig_o[100] cmp_trig_o[102] cmp_trig_o[131] cmp_trig_o[187]
      cmp_trig_o[238] cmp_trig_o[253] cmp_trig_o[260] cmp_trig_o[263] cmp_trig_o[264]
      cmp_trig_o[265] cmp_trig_o[312] cmp_trig_o[316] cmp_trig_o[398]}}
  {output 2038 {cmp_trig_o[190] cmp_trig_o[236] cmp_trig_o[237] cmp_trig_o[241] cmp_trig_o[248]
      cmp_trig_o[261] cmp_trig_o[319] cmp_trig_o[325] cmp_trig_o[327] cmp_trig_o[377]
      cmp_trig_o[381] cmp_trig_o[383] cmp_trig_o[388] cmp_trig_o[396] cmp_trig_o[532]}}
  {output 2039 {cmp_trig_o[51] cmp_trig_o[119] cmp_trig_o[256] cmp_trig_o[311] cmp_trig_o[372]
      cmp_trig_o[374]}}
  {output 2040 {cmp_trig_o[33] cmp_trig_o[101] cmp_trig_o[246] cmp_trig_o[391] cmp_trig_o[529]}}
  {output 2041 {cmp_trig_o[520] cmp_trig_o[533] cmp_trig_o[537] cmp_trig_o[538]}}
  {output 2042 {cmp_trig_o[104] cmp_trig_o[259] cmp_trig_o[266] cmp_trig_o[390]}}
  {output 2043 {cmp_trig_o[382] cmp_trig_o[392]}}
  {output 2045 {cmp_trig_o[63] cmp_trig_o[243] cmp_trig_o[255] cmp_trig_o[258] cmp_trig_o[387]
      cmp_trig_o[401] cmp_trig_o[527]}}
  {output 2046 {cmp_trig_o[240] cmp_trig_o[384] cmp_trig_o[393] cmp_trig_o[395]}}
  {output 2047 {cmp_trig_o[37] cmp_trig_o[105] cmp_trig_o[379] cmp_trig_o[380]}}
  {output 2049 {tcm_req_o[94]}}
  {output 2084 {tcm_req_o[100] tcm_req_o[103]}}
  {output 2086 {tcm_req_o[109]}}
  {output 2087 {tcm_req_o[97]}}
  {output 2088 {tcm_req_o[106]}}
  {output 2091 {tcm_req_valid_o}}
  {output 2093 {tcm_req_o[95]}}
  {output 2094 {tcm_req_o[108]}}
  {output 2095 {tcm_req_o[98]}}
  {output 2096 {tcm_req_o[112]}}
  {output 2097 {tcm_req_o[107]}}
  {output 2098 {tcm_req_o[102]}}
  {output 2099 {tcm_req_o[104]}}
  {output 2100 {tcm_req_o[105] tcm_req_o[110]}}
  {output 2103 {tcm_req_o[101] tcm_req_o[113]}}
  {output 2105 {tcm_req_o[114]}}
  {output 2109 {tcm_req_o[111]}}
  {output 2114 {tcm_req_o[96] tcm_req_o[99]}}
}
dict set idscp_budgets idscp_reset_sync {
}
