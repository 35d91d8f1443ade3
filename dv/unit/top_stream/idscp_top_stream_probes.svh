// idscp_top_stream_probes: probe of the top-level test top_stream (idscp_top_stream_test).
// Included in the module tb_top_tests, whose harness instance is u_tb. It watches the valid bits
// of the D-cache's MSHR entries and hands the life of each entry (cycles from its allocation to
// its free) to the test; it only watches, and only while top_stream runs (stream_test is set by
// make_test()).

localparam idscp_cfg_pkg::cfg_t StreamCfg = `IDSCP_TB_CFG;

idscp_top_stream_test stream_test = null;
logic [StreamCfg.mshrs-1:0] stream_mshr_prev = '0;
longint unsigned stream_mshr_age[StreamCfg.mshrs];

always @(posedge u_tb.clk_core) begin
  if (stream_test != null) begin
    for (int unsigned i = 0; i < StreamCfg.mshrs; i++) begin
      if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.valid_q[i]) begin
        stream_mshr_age[i] = stream_mshr_prev[i] ? stream_mshr_age[i] + 1 : 1;
      end else if (stream_mshr_prev[i]) begin
        stream_test.note_mshr_life(stream_mshr_age[i]);
      end
    end
    stream_mshr_prev = u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.valid_q;
  end
end

