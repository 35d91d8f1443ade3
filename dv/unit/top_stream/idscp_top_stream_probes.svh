// idscp_top_stream_probes: probe of the top-level test top_stream (idscp_top_stream_test).
// Included in the module tb_top_tests, whose harness instance is u_tb. It watches the allocations
// and frees of the D-cache's MSHR entries and hands the life of each entry (cycles from its
// allocation to its free) to the test; it only watches, and only while top_stream runs
// (stream_test is set by make_test()).

localparam idscp_cfg_pkg::cfg_t StreamCfg = `IDSCP_TB_CFG;

idscp_top_stream_test stream_test = null;
longint unsigned stream_mshr_cyc = 0;
longint unsigned stream_mshr_alloc[StreamCfg.mshrs];

// An entry's life: from its allocation cycle A (valid from A + 1) to the cycle of its free, in
// which its last beat arrives or its waiting line moves (an entry may be allocated again in that
// cycle). Values before the clock edge.
always @(posedge u_tb.clk_core) begin
  stream_mshr_cyc++;
  if (stream_test != null) begin
    for (int unsigned i = 0; i < StreamCfg.mshrs; i++) begin
      if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.valid_q[i]
          && u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.free_here[i]) begin
        stream_test.note_mshr_life(stream_mshr_cyc - stream_mshr_alloc[i]);
      end
      if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.alloc_i
          && (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.free_idx_o == i)) begin
        stream_mshr_alloc[i] = stream_mshr_cyc;
      end
    end
  end
end

// +stream_dctrace: one line per cycle inside a straight-line sequence with the D-cache events of
// that cycle (X acceptance and replay grant, W response, MSHR allocation, free, fill beats, fill
// requests, the pending prefetch); it only watches.
bit stream_dctrace = $test$plusargs("stream_dctrace");

always @(posedge u_tb.clk_core) begin
  if (stream_test != null && stream_dctrace && (stream_test.in_line.or() != 0)) begin
    string s;
    s = $sformatf("DCT %0d", stream_test.obs_cyc);
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.lsu_req_valid_i) begin
      s = {
        s,
        $sformatf(
            " X:h%0d/%03h%s",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.lsu_req_i.hart,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.lsu_req_i.addr[11:0],
            u_tb.u_dut.u_cmp.u_dc.u_lsu.lsu_req_ready_o ? "" : "!"
        )
      };
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.rp_gnt_o) begin
      s = {s, $sformatf(" RP:h%0d", u_tb.u_dut.u_cmp.u_dc.u_lsu.rp_req_i.hart)};
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_valid_q) begin
      s = {
        s,
        $sformatf(
            " W:%s h%0d/%03h %s src%0d m%0d bh%0d",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_kind_q.name(),
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_req_q.hart,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_req_q.addr[11:0],
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_status.name(),
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_src_q,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.ms_match_i,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_beat_hit
        )
      };
      if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_status != idscp_cmp_pkg::LSU_DONE)
        s = {s, $sformatf("/%s", u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.w_state.name())};
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.ms_alloc) begin
      s = {
        s,
        $sformatf(
            " A%0d:%s h%0d L%03h",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.ms_free_idx,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.demand_alloc ? "dem" :
                        u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.pf_alloc ? "pf" :
                        u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.pend_alloc ? "pend" : "st",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.ms_alloc_hidx + 1,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.ms_alloc_line[9:0]
        )
      };
    end else if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.trig_cand) begin
      s = {
        s,
        $sformatf(
            " PFno:L%03h room%0d wait%0d sp%0d",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.pf_line_o[9:0],
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.room,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.mshr_waiting_i,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.space_q
        )
      };
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.pend_valid_q) begin
      s = {
        s,
        $sformatf(
            " P:h%0d L%03h",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.pend_hidx_q + 1,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_wstage.u_prefetch.pend_line_q[9:0]
        )
      };
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.free_here != '0) begin
      s = {s, $sformatf(" F:%b", u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.free_here)};
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.fill_req_valid_o
        && u_tb.u_dut.u_cmp.u_dc.u_lsu.fill_req_ready_i) begin
      s = {s, $sformatf(" RQ%0d", u_tb.u_dut.u_cmp.u_dc.u_lsu.fill_req_o.tag)};
    end
    if (u_tb.u_dut.u_cmp.u_dc.u_lsu.fill_rsp_valid_i) begin
      s = {
        s,
        $sformatf(
            " B%0d.%0d%s",
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.rsp_idx,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.rsp_dword,
            u_tb.u_dut.u_cmp.u_dc.u_lsu.fill_rsp_i.last ? "L" : ""
        )
      };
    end
    s = {s, $sformatf(" v%b", u_tb.u_dut.u_cmp.u_dc.u_lsu.u_mshr.valid_q)};
    $display("%s", s);
  end
end
