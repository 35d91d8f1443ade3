// tb_dc_wb_race: a store update of a write-back line beside a load that finds an uncorrectable
// word in the same clean line (DUT idscp_dc_top, server-main; unit chapter, sections Write-back
// segments and Errors). The chapter: a double-bit data error found by a load in a clean line
// invalidates the way and the load replays as a miss; a store to a write-back segment is
// acknowledged when its update is done: on a hit its bytes are merged into the line, which
// becomes dirty (dirty implies valid); on a miss they go to the eviction buffer. Either way the
// store reaches memory with the line's write-back.
// Plays the compute pipeline (requests in X, commit 1 for every response, completions always
// accepted) and the memory behind the fill port (line fills of four beats, critical doubleword
// first, ten cycles after the request; write-back bursts performed at their fourth beat and
// acknowledged five cycles later; data of a byte never written a function of its address).
// For each offset d of a sweep, on a line of its own in the write-back segment: the line is
// filled clean by a load of hart 1, word 5 (third doubleword) gets a double-bit error in its
// data RAM row, hart 2 stores a word to word 0, hart 4 loads a warm line of another set in the d
// cycles after it and hart 3 loads word 5 in the next cycle (for one d the store's update
// lookup follows that load's lookup by one cycle). Then hart 1 loads word 0.
// Check wb_race_store: no store update writes its row and sets the dirty bit of a way that is not
// valid (the store would be lost: acknowledged, not in the cache, never written back); the run
// ends at the first such cycle, before the unit's own dirty-implies-valid assertion samples the
// state. With +continue it goes on, and the load of word 0 shows the outcome (check
// wb_race_store: the value read is the store's).
`include "idscp_tb_cfg.svh"

module tb_dc_wb_race;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned Sets = Cfg.dc_bytes / (Cfg.dc_ways * 32);
  localparam addr_t WbBase = 32'h5000_0000;  // segment 5: cacheable, write-back
  localparam addr_t Warm = WbBase + 32'h0000_0800;  // the filler loads' line
  localparam int unsigned Steps = 10;

  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                          lsu_req_valid;
  logic                          lsu_req_ready;
  lsu_req_t                      lsu_req;
  logic                          lsu_rsp_valid;
  lsu_rsp_t                      lsu_rsp;
  logic                          lsu_commit_valid;
  lsu_commit_t                   lsu_commit;
  logic                          lsu_cpl_valid;
  lsu_cpl_t                      lsu_cpl;
  logic        [          N-1:0] idle;
  seg_attr_t   [NumSegments-1:0] seg_attr;
  logic                          fill_req_valid;
  mem_req_t                      fill_req;
  logic                          fill_rsp_valid;
  mem_rsp_t                      fill_rsp;
  logic        [          N-1:0] unused_bus_err;
  err_event_t  [            2:0] unused_err;
  logic        [            6:0] unused_valid;
  tcm_req_t                      unused_tcm_req;
  mem_req_t    [            1:0] unused_mem_req;
  rb_req_t     [            1:0] unused_rb_req;
  logic        [            5:0] unused_misc;

  // Segment 5 cacheable write-back, every other segment closed.
  for (genvar s = 0; s < NumSegments; s++) begin : g_seg
    assign seg_attr[s] = '{
            axi_base: 12'(s),
            cacheable: (s == 5),
            device: 1'b0,
            cmp_enable: (s == 5),
            excl: 1'b0,
            wb: (s == 5)
        };
  end

  // Every response is committed in its cycle.
  assign lsu_commit_valid = lsu_rsp_valid;
  assign lsu_commit = '{hart: lsu_rsp.hart, commit: 1'b1};

  idscp_dc_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lsu_req_valid_i     (lsu_req_valid),
      .lsu_req_ready_o     (lsu_req_ready),
      .lsu_req_i           (lsu_req),
      .lsu_req_slot_i      (1'b0),
      .lsu_rsp_valid_o     (lsu_rsp_valid),
      .lsu_rsp_o           (lsu_rsp),
      .lsu_rsp_next_o      (),
      .lsu_commit_valid_i  (lsu_commit_valid),
      .lsu_commit_i        (lsu_commit),
      .lsu_cpl_valid_o     (lsu_cpl_valid),
      .lsu_cpl_ready_i     (1'b1),
      .lsu_cpl_o           (lsu_cpl),
      .hart_flush_i        ('0),
      .idle_o              (idle),
      .epoch_i             ('0),
      .restart_i           ('0),
      .resv_clear_i        ('0),
      .seg_attr_i          (seg_attr),
      .fw_window_i         ('0),
      .dc_enable_i         (1'b1),
      .prefetch_enable_i   (1'b0),
      .dc_invalidate_i     (1'b0),
      .dc_clean_all_i      (1'b0),
      .dc_flush_all_i      (1'b0),
      .dc_maint_busy_o     (unused_misc[3]),
      .scrub_enable_i      (1'b0),
      .scrub_interval_i    (16'h0),
      .ic_invalidate_o     (unused_misc[0]),
      .ic_invalidate_busy_i(1'b0),
      .tcm_req_valid_o     (unused_valid[0]),
      .tcm_req_ready_i     (1'b1),
      .tcm_req_o           (unused_tcm_req),
      .tcm_rsp_valid_i     (1'b0),
      .tcm_rsp_i           ('0),
      .fill_req_valid_o    (fill_req_valid),
      .fill_req_ready_i    (1'b1),
      .fill_req_o          (fill_req),
      .fill_rsp_valid_i    (fill_rsp_valid),
      .fill_rsp_i          (fill_rsp),
      .sb_req_valid_o      (unused_valid[2]),
      .sb_req_ready_i      (1'b1),
      .sb_req_o            (unused_mem_req[0]),
      .sb_rsp_valid_i      (1'b0),
      .sb_rsp_i            ('0),
      .unc_req_valid_o     (unused_valid[3]),
      .unc_req_ready_i     (1'b1),
      .unc_req_o           (unused_mem_req[1]),
      .unc_rsp_valid_i     (1'b0),
      .unc_rsp_i           ('0),
      .rb_req_valid_o      (unused_valid[4]),
      .rb_req_ready_i      (1'b1),
      .rb_req_o            (unused_rb_req[0]),
      .rb_rsp_valid_i      (1'b0),
      .rb_rsp_i            ('0),
      .fp_req_valid_o      (unused_valid[5]),
      .fp_req_ready_i      (1'b1),
      .fp_req_o            (unused_rb_req[1]),
      .fp_rsp_valid_i      (1'b0),
      .fp_rsp_i            ('0),
      .ctq_peek_i          ('0),
      .ctq_pop_valid_o     (unused_valid[6]),
      .ctq_pop_hart_o      (),
      .inj_data_i          ('0),
      .inj_tag_i           ('0),
      .inj_data_done_o     (unused_misc[1]),
      .inj_tag_done_o      (unused_misc[2]),
      .bus_err_irq_o       (unused_bus_err),
      .err_o               (unused_err[0]),
      .err_upd_o           (unused_err[1]),
      .fw_err_o            (unused_err[2])
  );

  // ------------------------------------------------------------------------------------------
  // Reporting
  // ------------------------------------------------------------------------------------------
  longint      cyc;
  int unsigned n_err;
  bit          cont;

  always @(posedge clk) cyc <= rst_n ? cyc + 1 : 0;

  function automatic void fail(string msg);
    n_err++;
    if (n_err <= 20) $display("[%0d] ERROR wb_race: %s", cyc, msg);
  endfunction

  function automatic void finish();
    if (n_err == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d error(s)", n_err);
      $fatal(1, "tb_dc_wb_race failed");
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Memory behind the fill port
  // ------------------------------------------------------------------------------------------
  logic [7:0] mem[addr_t];

  function automatic logic [7:0] mem_rd8(addr_t a);
    if (mem.exists(a)) return mem[a];
    return a[7:0] ^ a[15:8] ^ 8'h5A;
  endfunction

  function automatic dword_t mem_rd64(addr_t a);
    dword_t v;
    for (int k = 0; k < 8; k++) v[8*k+:8] = mem_rd8({a[31:3], 3'b000} + k);
    return v;
  endfunction

  function automatic word_t mem_rd32(addr_t a);
    word_t v;
    for (int k = 0; k < 4; k++) v[8*k+:8] = mem_rd8(a + k);
    return v;
  endfunction

  typedef struct {
    longint   t;
    mem_rsp_t rsp;
  } rsp_item_t;
  rsp_item_t  rsp_q  [$];
  int unsigned wb_beats;
  mem_req_t    wb_req [4];
  int unsigned n_wb;

  always @(posedge clk) begin
    if (rst_n && fill_req_valid) begin
      if (!fill_req.write) begin
        for (int i = 0; i < 4; i++) begin
          rsp_item_t it;
          addr_t a;
          a = {fill_req.addr[31:5], 5'b0} + 8 * ((fill_req.addr[4:3] + i) % 4);
          it.t = cyc + 10 + i;
          it.rsp = '0;
          it.rsp.src = MEM_SRC_DC;
          it.rsp.hart = fill_req.hart;
          it.rsp.epoch = fill_req.epoch;
          it.rsp.tag = fill_req.tag;
          it.rsp.rdata = mem_rd64(a);
          it.rsp.last = (i == 3);
          rsp_q.push_back(it);
        end
      end else begin
        wb_req[wb_beats] = fill_req;
        wb_beats++;
        if (wb_beats == 4) begin
          rsp_item_t it;
          for (int b = 0; b < 4; b++)
          for (int k = 0; k < 8; k++)
          if (wb_req[b].wstrb[k]) mem[wb_req[0].addr+8*b+k] = wb_req[b].wdata[8*k+:8];
          it.t = cyc + 5;
          it.rsp = '0;
          it.rsp.src = MEM_SRC_DC;
          it.rsp.tag = wb_req[0].tag;
          it.rsp.write = 1'b1;
          it.rsp.last = 1'b1;
          rsp_q.push_back(it);
          wb_beats = 0;
          n_wb++;
        end
      end
    end
  end

  // One response per cycle, the earliest due first.
  always @(posedge clk) begin
    int pick;
    #1;
    fill_rsp_valid = 1'b0;
    fill_rsp = '0;
    pick = -1;
    foreach (rsp_q[i])
    if ((rsp_q[i].t <= cyc) && ((pick < 0) || (rsp_q[i].t < rsp_q[pick].t))) pick = i;
    if (pick >= 0) begin
      fill_rsp_valid = 1'b1;
      fill_rsp = rsp_q[pick].rsp;
      rsp_q.delete(pick);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Completions of parked requests and W responses
  // ------------------------------------------------------------------------------------------
  bit       cpl_seen[N];
  word_t    cpl_data[N];
  bit       rsp_seen[N];
  lsu_rsp_t rsp_last[N];

  always @(posedge clk) begin
    if (rst_n && lsu_cpl_valid) begin
      cpl_seen[lsu_cpl.hart-1] <= 1'b1;
      cpl_data[lsu_cpl.hart-1] <= lsu_cpl.rdata;
    end
    if (rst_n && lsu_rsp_valid) begin
      rsp_seen[lsu_rsp.hart-1] <= 1'b1;
      rsp_last[lsu_rsp.hart-1] <= lsu_rsp;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Check: a store update's dirty-bit write into a way cleared in the same cycle
  // ------------------------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && u_dut.u_array.up_gnt_o && u_dut.u_array.up_twr_i && u_dut.u_array.up_tdirty_i
        && !u_dut.u_array.valid_d[u_dut.u_array.up_idx][u_dut.u_array.up_way_w]) begin
      fail($sformatf(
           {
             "check wb_race_store: the store update of hart %0d writes its row and the ",
             "dirty bit into way %0d of set %0d, which is not valid (valid bit %0d now, ",
             "cleared after the update's lookup by a load's double-bit error): the ",
             "acknowledged store is lost"
           },
           u_dut.u_stupd.g_q.hart,
           u_dut.u_array.up_way_w,
           u_dut.u_array.up_idx,
           u_dut.u_array.valid_q[u_dut.u_array.up_idx][u_dut.u_array.up_way_w]
           ));
      if (!cont) finish();
    end
  end

  // ------------------------------------------------------------------------------------------
  // Directed sequence
  // ------------------------------------------------------------------------------------------
  // Presents one request in the next cycle in which lsu_req_ready is high.
  task automatic issue(int unsigned h, lsu_op_e op, addr_t a, word_t wd);
    @(posedge clk);
    #1;
    while (!lsu_req_ready) begin
      @(posedge clk);
      #1;
    end
    lsu_req_valid = 1'b1;
    lsu_req = '0;
    lsu_req.hart = hart_id_t'(h);
    lsu_req.op = op;
    lsu_req.size = 2'd2;
    lsu_req.addr = a;
    lsu_req.wdata = wd;
    @(posedge clk);
    #1;
    lsu_req_valid = 1'b0;
  endtask

  // Load of hart h (1..N); returns its data (W response or completion).
  task automatic load(int unsigned h, addr_t a, output word_t v);
    cpl_seen[h-1] = 1'b0;
    rsp_seen[h-1] = 1'b0;
    issue(h, LSU_LOAD, a, '0);
    for (int i = 0; (i < 2000) && !rsp_seen[h-1]; i++) @(posedge clk);
    if (rsp_last[h-1].status == LSU_DONE) begin
      v = rsp_last[h-1].rdata;
      return;
    end
    for (int i = 0; (i < 3000) && !cpl_seen[h-1]; i++) @(posedge clk);
    if (!cpl_seen[h-1]) fail($sformatf("load of %08h by hart %0d never completed", a, h));
    v = cpl_data[h-1];
  endtask

  // Way of the line l in its set's data RAM row (its word 1 as the memory holds it), or -1.
  function automatic int line_way(addr_t l, output int unsigned bank, output int unsigned row);
    int unsigned s;
    logic [8*39-1:0] r;
    s = (l / 32) % Sets;
    bank = s % 2;
    row = s / 2;
    for (int w = 0; w < Cfg.dc_ways; w++) begin
      r = ram_rd(bank, w, row);
      if (r[39+:32] == mem_rd32(l + 4)) return w;
    end
    return -1;
  endfunction

  function automatic logic [8*39-1:0] ram_rd(int unsigned b, int unsigned w, int unsigned r);
    case ({
      b[0], w[0]
    })
      2'b00:   return u_dut.u_array.g_bank[0].g_way[0].u_data_ram.g_flops.mem_q[r];
      2'b01:   return u_dut.u_array.g_bank[0].g_way[1].u_data_ram.g_flops.mem_q[r];
      2'b10:   return u_dut.u_array.g_bank[1].g_way[0].u_data_ram.g_flops.mem_q[r];
      default: return u_dut.u_array.g_bank[1].g_way[1].u_data_ram.g_flops.mem_q[r];
    endcase
  endfunction

  function automatic void ram_flip(int unsigned b, int unsigned w, int unsigned r, int unsigned k);
    case ({
      b[0], w[0]
    })
      2'b00:   u_dut.u_array.g_bank[0].g_way[0].u_data_ram.g_flops.mem_q[r][k] ^= 1'b1;
      2'b01:   u_dut.u_array.g_bank[0].g_way[1].u_data_ram.g_flops.mem_q[r][k] ^= 1'b1;
      2'b10:   u_dut.u_array.g_bank[1].g_way[0].u_data_ram.g_flops.mem_q[r][k] ^= 1'b1;
      default: u_dut.u_array.g_bank[1].g_way[1].u_data_ram.g_flops.mem_q[r][k] ^= 1'b1;
    endcase
  endfunction

  initial begin : main
    word_t v;
    addr_t l;
    word_t sv;
    int way;
    int unsigned bank;
    int unsigned row;
    cont = $test$plusargs("continue");
    rst_n = 1'b0;
    lsu_req_valid = 1'b0;
    lsu_req = '0;
    fill_rsp_valid = 1'b0;
    fill_rsp = '0;
    wb_beats = 0;
    n_wb = 0;
    n_err = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("tb_dc_wb_race: %0d harts, D-cache %0d bytes %0d-way", N, Cfg.dc_bytes, Cfg.dc_ways);
    if (!Cfg.wb_dcache || (N < 4)) begin
      fail("needs the write-back D-cache and four compute harts");
      finish();
    end
    load(4, Warm, v);
    repeat (30) @(posedge clk);
    for (int d = 0; d < Steps; d++) begin
      l  = WbBase + 32'h1000 + 32'h40 * d;
      sv = 32'hACE0_0000 | (d << 8) | d;
      load(1, l + 20, v);
      repeat (30) @(posedge clk);
      way = line_way(l, bank, row);
      if (way < 0) begin
        fail($sformatf("line %08h not found in the data RAMs", l));
        continue;
      end
      // Double-bit error in word 5: two data bits of its codeword
      ram_flip(bank, way, row, 39 * 5 + 4);
      ram_flip(bank, way, row, 39 * 5 + 9);
      rsp_seen[2] = 1'b0;
      rsp_seen[3] = 1'b0;
      cpl_seen[2] = 1'b0;
      issue(2, LSU_STORE, l + 0, sv);
      for (int j = 0; j < d; j++) issue(4, LSU_LOAD, Warm + 4 * (j % 8), '0);
      issue(3, LSU_LOAD, l + 20, '0);
      for (int i = 0; (i < 3000) && !(rsp_seen[2] && cpl_seen[2]); i++) @(posedge clk);
      repeat (200) @(posedge clk);
      load(1, l + 0, v);
      $display(
          "[%0d] step d=%0d: line %08h way %0d, word 0 reads %08h (store %08h), %0d write-backs",
          cyc, d, l, way, v, sv, n_wb);
      if (v != sv)
        fail($sformatf(
             "check wb_race_store: d=%0d: word 0 of line %08h reads %08h after the store %08h",
             d,
             l,
             v,
             sv
             ));
      repeat (20) @(posedge clk);
    end
    finish();
  end

  initial begin
    #(64'd10 * 64'd400_000);
    fail("global cycle limit");
    finish();
  end

endmodule
