// tb_dc_ctq: fast-page context-queue pop of the load-store unit (DUT idscp_dc_top).
// Plays the compute pipeline for fast-page accesses only (requests in X, commit or kill in W with
// a hart flush of the younger requests, parked completions) and models the context queue: per
// hart a list of words and a destination flag, shown on ctq_peek_i as word[0], word[1] and their
// avail bits; a pulse on ctq_pop_valid_o removes the hart's first word at the clock edge. The
// fast-page bus responder keeps one slot per hart, like the queue's: it answers a pop with the
// hart's first word once one is available (removing it), a status read with the word count and
// a heartbeat write with zero; each response (fp_rsp_t) names its hart, and the responder picks
// at random among the harts whose answer is due, so responses to different harts come in any
// order (a pop waiting for a word delays no other hart).
// Expected results come from the model, evaluated when the request is in M: a pop by a hart that
// is not a destination faults (cause 5); otherwise it reads the first word, or the second when the
// hart's previous pop is answered from the peek in W; DONE with that word when it is available,
// else PARKED with the bus path. Phases: back-to-back pops of one hart, an empty queue with a word
// arriving later, interleaved harts, killed pops, a hart that is not a destination, status reads
// and heartbeat writes, one hart parked on an empty queue while the other harts' fast-page
// accesses complete (responses out of request order), random traffic with arriving words.
// Checked per cycle: at most one fast-page request per hart outstanding (the load-store unit's
// rule the queue's responder relies on), every response delivered to its hart's parked access.
`include "idscp_tb_cfg.svh"

module tb_dc_ctq;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned OpPop = 0;
  localparam int unsigned OpStatus = 1;
  localparam int unsigned OpHeartbeat = 2;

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
  logic        [          N-1:0] hart_flush;
  logic        [          N-1:0] idle;
  seg_attr_t   [NumSegments-1:0] seg_attr;
  logic                          fp_req_valid;
  rb_req_t                       fp_req;
  logic                          fp_rsp_valid;
  fp_rsp_t                       fp_rsp;
  ctq_peek_t   [          N-1:0] ctq_peek;
  logic                          ctq_pop_valid;
  hart_id_t                      ctq_pop_hart;
  logic        [          N-1:0] unused_bus_err;
  err_event_t  [            2:0] unused_err;
  logic        [            5:0] unused_valid;
  tcm_req_t                      unused_tcm_req;
  mem_req_t    [            2:0] unused_mem_req;
  rb_req_t                       unused_rb_req;
  logic        [            2:0] unused_misc;

  for (genvar s = 0; s < NumSegments; s++) begin : g_seg
    assign seg_attr[s] = '{axi_base: 12'(s), cacheable: 1'b0, device: 1'b1, cmp_enable: 1'b0};
  end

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
      .hart_flush_i        (hart_flush),
      .idle_o              (idle),
      .epoch_i             ('0),
      .restart_i           ('0),
      .seg_attr_i          (seg_attr),
      .fw_window_i         ('0),
      .dc_enable_i         (1'b1),
      .prefetch_enable_i   (1'b0),
      .dc_invalidate_i     (1'b0),
      .ic_invalidate_o     (unused_misc[0]),
      .ic_invalidate_busy_i(1'b0),
      .tcm_req_valid_o     (unused_valid[0]),
      .tcm_req_ready_i     (1'b1),
      .tcm_req_o           (unused_tcm_req),
      .tcm_rsp_valid_i     (1'b0),
      .tcm_rsp_i           ('0),
      .fill_req_valid_o    (unused_valid[1]),
      .fill_req_ready_i    (1'b1),
      .fill_req_o          (unused_mem_req[0]),
      .fill_rsp_valid_i    (1'b0),
      .fill_rsp_i          ('0),
      .sb_req_valid_o      (unused_valid[2]),
      .sb_req_ready_i      (1'b1),
      .sb_req_o            (unused_mem_req[1]),
      .sb_rsp_valid_i      (1'b0),
      .sb_rsp_i            ('0),
      .unc_req_valid_o     (unused_valid[3]),
      .unc_req_ready_i     (1'b1),
      .unc_req_o           (unused_mem_req[2]),
      .unc_rsp_valid_i     (1'b0),
      .unc_rsp_i           ('0),
      .rb_req_valid_o      (unused_valid[4]),
      .rb_req_ready_i      (1'b1),
      .rb_req_o            (unused_rb_req),
      .rb_rsp_valid_i      (1'b0),
      .rb_rsp_i            ('0),
      .fp_req_valid_o      (fp_req_valid),
      .fp_req_ready_i      (1'b1),
      .fp_req_o            (fp_req),
      .fp_rsp_valid_i      (fp_rsp_valid),
      .fp_rsp_i            (fp_rsp),
      .ctq_peek_i          (ctq_peek),
      .ctq_pop_valid_o     (ctq_pop_valid),
      .ctq_pop_hart_o      (ctq_pop_hart),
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
  // Model state
  // ------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned kind;
    bit          kill;  // answered with commit 0 in W (then replayed)
    int unsigned id;
  } op_t;

  typedef struct {
    bit          valid;
    int unsigned h;
    op_t         op;
    bit          dropped;     // flushed: no response, or commit 0
    bit          exp_set;
    lsu_status_e exp_status;
    word_t       exp_word;
  } rec_t;

  word_t       qw          [N] [$];
  bit          qdest       [N];
  op_t         prog        [N] [$];
  bit          parked      [N];
  word_t       park_word   [N];
  bit          park_word_ok[N];
  rec_t        xs;
  rec_t        ms;
  rec_t        ws;
  bit          pop_exp;
  int unsigned pop_exp_h;
  bit          pop_seen;
  int unsigned pop_seen_h;
  int unsigned rr;
  int unsigned issue_pct;
  int unsigned op_id;
  int unsigned next_word;
  longint      cyc;
  int unsigned n_err;
  int unsigned n_done;
  int unsigned n_park;
  int unsigned n_fault;
  int unsigned n_kill;
  int unsigned n_second;
  typedef struct {
    int unsigned h;
    bit          write;
    addr_t       addr;
    longint      t;
  } fp_item_t;
  fp_item_t fp_wait[$];
  int unsigned n_ooo;  // responses that overtook an older request of another hart

  function automatic void fail(string msg);
    n_err++;
    if (n_err <= 20) $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  function automatic word_t new_word();
    next_word++;
    return 32'hC700_0000 ^ (next_word * 32'h0001_0003);
  endfunction

  function automatic void add_words(int unsigned h, int unsigned n);
    repeat (n) qw[h].push_back(new_word());
  endfunction

  function automatic void add_op(int unsigned h, int unsigned kind, bit kill);
    op_t o;
    o.kind = kind;
    o.kill = kill;
    o.id   = op_id++;
    prog[h].push_back(o);
  endfunction

  function automatic addr_t op_addr(op_t o);
    case (o.kind)
      OpPop: return FastPageBase + 32'(idscp_regmap_pkg::FP_CTQ_POP);
      OpStatus: return FastPageBase + 32'(idscp_regmap_pkg::FP_CTQ_STATUS);
      default: return FastPageBase + 32'(idscp_regmap_pkg::FP_HEARTBEAT);
    endcase
  endfunction

  function automatic void drive_peek();
    for (int h = 0; h < N; h++) begin
      ctq_peek[h].dest = qdest[h];
      ctq_peek[h].avail = {qw[h].size() > 1, qw[h].size() > 0};
      ctq_peek[h].word[0] = (qw[h].size() > 0) ? qw[h][0] : 32'hDEAD_0000;
      ctq_peek[h].word[1] = (qw[h].size() > 1) ? qw[h][1] : 32'hDEAD_0001;
    end
  endfunction

  // Requests of hart h in M (and this cycle's X, which is not issued for h) are flushed and go
  // back to the front of its program, after first.
  function automatic void flush_younger(int unsigned h, bit requeue_w);
    op_t back[$];
    if (requeue_w) back.push_back(ws.op);
    if (ms.valid && (ms.h == h) && !ms.dropped) begin
      ms.dropped = 1;
      back.push_back(ms.op);
    end
    hart_flush[h] = 1'b1;
    for (int i = back.size() - 1; i >= 0; i--) begin
      back[i].kill = 0;
      prog[h].push_front(back[i]);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle: start of cycle (after the edge), then sample before the next edge
  // ------------------------------------------------------------------------------------------
  task automatic cycle_start();
    bit found;
    int unsigned h;
    lsu_req_valid = 0;
    lsu_req = '0;
    hart_flush = '0;
    lsu_commit_valid = 0;
    lsu_commit = '0;
    fp_rsp_valid = 0;
    fp_rsp = '0;
    // Pop at the last edge: the queue removes the hart's first word
    if (pop_seen) begin
      if (qw[pop_seen_h].size() == 0) fail("pop of an empty queue");
      else void'(qw[pop_seen_h].pop_front());
    end
    // Fast-page bus responder: one answer per cycle, to a random hart among those whose answer
    // is due (a pop is due once its hart has a word).
    begin
      int due[$];
      foreach (fp_wait[i]) begin
        fp_item_t c;
        c = fp_wait[i];
        if (c.t > cyc) continue;
        if (!c.write && c.addr[10:0] != idscp_regmap_pkg::FP_CTQ_STATUS && qw[c.h].size() == 0)
          continue;
        due.push_back(i);
      end
      if (due.size() != 0) begin
        int k;
        fp_item_t it;
        k  = due[$urandom_range(due.size()-1)];
        it = fp_wait[k];
        if (k != 0) n_ooo++;
        fp_rsp_valid = 1;
        fp_rsp.hart  = hart_id_t'(it.h + 1);
        if (it.write) fp_rsp.rdata = '0;
        else if (it.addr[10:0] == idscp_regmap_pkg::FP_CTQ_STATUS)
          fp_rsp.rdata = 32'(qw[it.h].size());
        else fp_rsp.rdata = qw[it.h].pop_front();
        park_word[it.h] = fp_rsp.rdata;
        park_word_ok[it.h] = 1;
        fp_wait.delete(k);
      end
    end
    drive_peek();
    // Stages advance
    ws = ms;
    ms = xs;
    xs.valid = 0;
    xs.dropped = 0;
    xs.exp_set = 0;
    // W: answer the response
    if (lsu_rsp_valid) begin
      lsu_commit_valid = 1;
      lsu_commit.hart  = lsu_rsp.hart;
      if (!ws.valid || (lsu_rsp.hart != hart_id_t'(ws.h + 1))) begin
        fail($sformatf("response of hart %0d without a request", lsu_rsp.hart));
      end else if (ws.dropped) begin
        lsu_commit.commit = 0;
      end else if (ws.op.kill) begin
        lsu_commit.commit = 0;
        n_kill++;
        flush_younger(ws.h, 1);
      end else begin
        lsu_commit.commit = 1;
        if (lsu_rsp.status != ws.exp_status) begin
          fail($sformatf(
               "op %0d hart %0d kind %0d: status %s, expected %s",
               ws.op.id,
               ws.h + 1,
               ws.op.kind,
               lsu_rsp.status.name(),
               ws.exp_status.name()
               ));
        end else begin
          case (lsu_rsp.status)
            LSU_DONE: begin
              n_done++;
              if (lsu_rsp.rdata != ws.exp_word) begin
                fail($sformatf(
                     "op %0d hart %0d: pop data %08h, expected %08h",
                     ws.op.id,
                     ws.h + 1,
                     lsu_rsp.rdata,
                     ws.exp_word
                     ));
              end
              pop_exp   = 1;
              pop_exp_h = ws.h;
            end
            LSU_PARKED: begin
              n_park++;
              parked[ws.h] = 1;
              park_word_ok[ws.h] = 0;
              flush_younger(ws.h, 0);
            end
            default: begin
              n_fault++;
              if (lsu_rsp.cause != idscp_riscv_pkg::EXC_LOAD_ACCESS) begin
                fail($sformatf("fault cause %0d", lsu_rsp.cause));
              end
              flush_younger(ws.h, 0);
            end
          endcase
        end
      end
    end else if (ws.valid && !ws.dropped) begin
      fail($sformatf("op %0d hart %0d: no response in W", ws.op.id, ws.h + 1));
    end
    // M: expected result from the model
    if (ms.valid && !ms.dropped) begin
      ms.exp_set = 1;
      if (ms.op.kind != OpPop) begin
        ms.exp_status = LSU_PARKED;
      end else if (!qdest[ms.h]) begin
        ms.exp_status = LSU_FAULT;
      end else begin
        int unsigned idx;
        idx = (ws.valid && !ws.dropped && (ws.h == ms.h) && (ws.op.kind == OpPop) &&
               qdest[ws.h] && (ws.exp_status == LSU_DONE)) ? 1 : 0;
        if (idx == 1) n_second++;
        if (qw[ms.h].size() > idx) begin
          ms.exp_status = LSU_DONE;
          ms.exp_word   = qw[ms.h][idx];
        end else begin
          ms.exp_status = LSU_PARKED;
        end
      end
    end
    // X: round-robin over harts with work that are not parked or flushed in this cycle
    if (($urandom % 100) < issue_pct) begin
      found = 0;
      for (int i = 1; i <= N && !found; i++) begin
        h = (rr + i) % N;
        if (parked[h] || hart_flush[h] || (prog[h].size() == 0)) continue;
        found = 1;
        rr = h;
        xs.valid = 1;
        xs.h = h;
        xs.op = prog[h][0];
        lsu_req_valid = 1;
        lsu_req.hart = hart_id_t'(h + 1);
        lsu_req.op = (xs.op.kind == OpHeartbeat) ? LSU_STORE : LSU_LOAD;
        lsu_req.size = 2'd2;
        lsu_req.addr = op_addr(xs.op);
        lsu_req.wdata = 32'h1;
      end
    end
  endtask

  task automatic cycle_sample();
    pop_seen   = ctq_pop_valid;
    pop_seen_h = int'(ctq_pop_hart) - 1;
    if (ctq_pop_valid !== pop_exp) begin
      fail($sformatf("ctq_pop_valid %0d, expected %0d", ctq_pop_valid, pop_exp));
    end else if (pop_exp && (pop_seen_h != pop_exp_h)) begin
      fail($sformatf("ctq_pop_hart %0d, expected %0d", ctq_pop_hart, pop_exp_h + 1));
    end
    pop_exp = 0;
    if (xs.valid) begin
      if (lsu_req_ready) void'(prog[xs.h].pop_front());
      else xs.valid = 0;
    end
    if (fp_req_valid) begin
      fp_item_t it;
      foreach (fp_wait[i]) begin
        if (fp_wait[i].h == int'(fp_req.hart) - 1) begin
          fail($sformatf(
               "second fast-page request of hart %0d while one is outstanding", fp_req.hart));
        end
      end
      it.h = int'(fp_req.hart) - 1;
      it.write = fp_req.write;
      it.addr = fp_req.addr;
      it.t = cyc + 2 + ($urandom % 4);
      fp_wait.push_back(it);
    end
    if (lsu_cpl_valid) begin
      int unsigned h;
      h = int'(lsu_cpl.hart) - 1;
      if (!parked[h]) fail($sformatf("completion of hart %0d, not parked", h + 1));
      else if (!park_word_ok[h])
        fail($sformatf("completion of hart %0d before its bus response", h + 1));
      else if (lsu_cpl.fault || (lsu_cpl.rdata != park_word[h]))
        fail($sformatf(
             "completion of hart %0d: fault %0d data %08h, expected %08h",
             h + 1,
             lsu_cpl.fault,
             lsu_cpl.rdata,
             park_word[h]
             ));
      parked[h] = 0;
    end
  endtask

  task automatic run_until_idle(int unsigned limit, string what);
    longint t0;
    bit busy;
    t0 = cyc;
    forever begin
      @(posedge clk);
      busy = 0;
      for (int h = 0; h < N; h++) busy |= parked[h] || (prog[h].size() != 0);
      busy |= xs.valid || ms.valid || ws.valid || (fp_wait.size() != 0);
      if (!busy && (idle == {N{1'b1}})) break;
      if (cyc - t0 > limit) begin
        fail($sformatf("%s did not finish in %0d cycles", what, limit));
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;
      #1;
      cycle_start();
      #7;
      cycle_sample();
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  initial begin : main
    int unsigned h2;
    xs.valid = 0;
    xs.dropped = 0;
    ms = xs;
    ws = xs;
    void'($urandom(32'd909));
    rst_n = 0;
    lsu_req_valid = 0;
    lsu_req = '0;
    lsu_commit_valid = 0;
    lsu_commit = '0;
    hart_flush = '0;
    fp_rsp_valid = 0;
    fp_rsp = '0;
    issue_pct = 100;
    for (int h = 0; h < N; h++) qdest[h] = 1;
    drive_peek();
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1;
    h2 = N - 1;
    // Back-to-back pops of one hart, then one more on the empty queue (a word arrives later)
    add_words(0, 6);
    for (int i = 0; i < 7; i++) add_op(0, OpPop, 0);
    repeat (40) @(posedge clk);
    if (!parked[0]) fail("pop of an empty queue did not park");
    add_words(0, 1);
    run_until_idle(500, "back-to-back pops");
    if (n_second < 4) fail($sformatf("only %0d pops read word[1]", n_second));
    // Interleaved harts, some pops killed
    for (int h = 0; h < N; h++) begin
      add_words(h, 8);
      for (int i = 0; i < 8; i++) add_op(h, OpPop, ($urandom % 100) < 25);
    end
    run_until_idle(2000, "interleaved and killed pops");
    // Not a destination: the pop faults; status read and heartbeat write take the bus
    qdest[h2] = 0;
    add_words(h2, 2);
    add_op(h2, OpPop, 0);
    add_op(h2, OpStatus, 0);
    add_op(h2, OpHeartbeat, 0);
    add_op(0, OpStatus, 0);
    run_until_idle(500, "not a destination, status, heartbeat");
    qdest[h2] = 1;
    qw[h2].delete();
    // Hart 1 parks on an empty queue; the other harts' pops, status reads and heartbeats complete
    // meanwhile (their responses overtake hart 1's), then hart 1's word arrives.
    if (N >= 2) begin
      int unsigned ooo0;
      ooo0 = n_ooo;
      qw[0].delete();
      add_op(0, OpPop, 0);
      repeat (10) @(posedge clk);
      for (int h = 1; h < N; h++) begin
        add_words(h, 4);
        for (int i = 0; i < 4; i++) begin
          add_op(h, OpStatus, 0);
          add_op(h, OpPop, 0);
          add_op(h, OpHeartbeat, 0);
        end
      end
      for (int t = 0; t < 400; t++) begin
        bit busy;
        @(posedge clk);
        busy = 0;
        for (int h = 1; h < N; h++) busy |= parked[h] || (prog[h].size() != 0);
        if (!busy) break;
      end
      for (int h = 1; h < N; h++) begin
        if (prog[h].size() != 0 || parked[h]) begin
          fail($sformatf("hart %0d did not finish while hart 1 was parked", h + 1));
        end
      end
      if (!parked[0]) fail("hart 1's pop of an empty queue did not stay parked");
      if (n_ooo == ooo0) fail("no response overtook hart 1's waiting pop");
      add_words(0, 1);
      run_until_idle(500, "hart 1 parked while the others run");
    end
    // Random traffic, words arriving over time, issue gaps
    issue_pct = 70;
    for (int h = 0; h < N; h++) begin
      for (int i = 0; i < 60; i++) begin
        int unsigned r;
        r = $urandom % 100;
        add_op(h, (r < 80) ? OpPop : ((r < 90) ? OpStatus : OpHeartbeat), ($urandom % 100) < 15);
      end
    end
    for (int t = 0; t < 3000; t++) begin
      @(posedge clk);
      #0.5;
      if (($urandom % 100) < 20) add_words($urandom % N, 1 + $urandom % 3);
    end
    for (int h = 0; h < N; h++) add_words(h, 8);
    run_until_idle(5000, "random traffic");
    $display("pops DONE %0d (word[1] %0d), parked %0d, faults %0d, killed %0d, out of order %0d",
             n_done, n_second, n_park, n_fault, n_kill, n_ooo);
    if (n_fault == 0) fail("no not-destination fault");
    if (n_err == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d error(s)", n_err);
      $fatal(1, "tb_dc_ctq failed");
    end
  end

  initial begin
    #(64'd10 * 64'd200_000);
    $display("TEST FAILED: global cycle limit");
    $fatal(1, "tb_dc_ctq timeout");
  end

endmodule
