// idscp_axi_host_agent: SoC host on the AXI4 subordinate port of idscp_top (32-bit data).
// Blocking tasks: write and read bursts of any type (INCR, WRAP, FIXED), size and strobes;
// single register reads and writes; image loading into the TCMs with INCR bursts of up to
// 64 beats that never cross a 4 KB page; the boot release (BOOT_CTRL.release). Address and
// write-data channels are driven concurrently; one burst per channel at a time (reads and
// writes may overlap). Random back-pressure on R and B by percentage. A response that does not
// arrive within timeout cycles is an error.
class idscp_axi_host_agent extends idscp_agent;

  virtual idscp_tb_axis_if vif;

  int unsigned r_bp_pct = 0;
  int unsigned b_bp_pct = 0;
  int unsigned timeout = 20000;
  logic [idscp_axi_pkg::AxiSIdW-1:0] next_id = '0;

  int unsigned num_write_bursts = 0;
  int unsigned num_read_bursts = 0;
  int unsigned num_error_resp = 0;

  protected semaphore wr_lock;
  protected semaphore rd_lock;

  function new(string name, virtual idscp_tb_axis_if vif);
    super.new(name);
    this.vif = vif;
    wr_lock  = new(1);
    rd_lock  = new(1);
  endfunction

  virtual function void reset();
    vif.aw_valid <= 1'b0;
    vif.w_valid  <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.b_ready  <= 1'b0;
    vif.r_ready  <= 1'b0;
  endfunction

  virtual task run();
    reset();
  endtask

  protected function bit coin(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Write burst: one data word and strobe per beat (data in the lanes of the beat address as
  // AXI4 defines for a 32-bit bus). Returns the B response.
  task automatic write_burst(logic [31:0] addr, logic [31:0] data[$], logic [3:0] strb[$],
                             idscp_axi_pkg::axi_burst_e burst, logic [2:0] size,
                             output idscp_axi_pkg::axi_resp_e resp);
    idscp_axi_pkg::axis_ax_t aw;
    int unsigned n = data.size();
    int unsigned waited = 0;
    wr_lock.get();
    aw = '0;
    aw.id = next_id++;
    aw.addr = addr;
    aw.len = 8'(n - 1);
    aw.size = size;
    aw.burst = burst;
    @(vif.cb);
    vif.aw <= aw;
    vif.aw_valid <= 1'b1;
    fork
      begin
        do @(vif.cb); while (!vif.cb.aw_ready);
        vif.aw_valid <= 1'b0;
      end
      begin
        for (int unsigned i = 0; i < n; i++) begin
          idscp_axi_pkg::axis_w_t w;
          w.data = data[i];
          w.strb = strb[i];
          w.last = (i == n - 1);
          vif.w <= w;
          vif.w_valid <= 1'b1;
          do @(vif.cb); while (!vif.cb.w_ready);
        end
        vif.w_valid <= 1'b0;
      end
    join
    forever begin
      vif.b_ready <= !coin(b_bp_pct);
      @(vif.cb);
      if (vif.cb.b_valid && vif.cb.b_ready) break;
      if (++waited > timeout) begin
        idscp_report::error(name, $sformatf("no B response for the write at 0x%08h", addr));
        break;
      end
    end
    resp = vif.cb.b.resp;
    if (vif.cb.b.id !== aw.id)
      idscp_report::error(name, $sformatf("B id 0x%0h, expected 0x%0h", vif.cb.b.id, aw.id));
    vif.b_ready <= 1'b0;
    if (resp != idscp_axi_pkg::AXI_RESP_OKAY) num_error_resp++;
    num_write_bursts++;
    wr_lock.put();
  endtask

  // Read burst of len + 1 beats. Returns data and response per beat.
  task automatic read_burst(logic [31:0] addr, int unsigned n, idscp_axi_pkg::axi_burst_e burst,
                            logic [2:0] size, output logic [31:0] data[$],
                            output idscp_axi_pkg::axi_resp_e resp[$]);
    idscp_axi_pkg::axis_ax_t ar;
    int unsigned got = 0;
    int unsigned waited = 0;
    rd_lock.get();
    data.delete();
    resp.delete();
    ar = '0;
    ar.id = next_id++;
    ar.addr = addr;
    ar.len = 8'(n - 1);
    ar.size = size;
    ar.burst = burst;
    @(vif.cb);
    vif.ar <= ar;
    vif.ar_valid <= 1'b1;
    do @(vif.cb); while (!vif.cb.ar_ready);
    vif.ar_valid <= 1'b0;
    while (got < n) begin
      vif.r_ready <= !coin(r_bp_pct);
      @(vif.cb);
      if (vif.cb.r_valid && vif.cb.r_ready) begin
        data.push_back(vif.cb.r.data);
        resp.push_back(vif.cb.r.resp);
        if (vif.cb.r.resp != idscp_axi_pkg::AXI_RESP_OKAY) num_error_resp++;
        if (vif.cb.r.id !== ar.id)
          idscp_report::error(name, $sformatf("R id 0x%0h, expected 0x%0h", vif.cb.r.id, ar.id));
        if (vif.cb.r.last !== (got == n - 1))
          idscp_report::error(name, $sformatf(
                              "RLAST wrong on beat %0d of %0d at 0x%08h", got, n, addr));
        got++;
        waited = 0;
      end else if (++waited > timeout) begin
        idscp_report::error(name, $sformatf("R beat %0d of the read at 0x%08h missing", got, addr));
        break;
      end
    end
    vif.r_ready <= 1'b0;
    num_read_bursts++;
    rd_lock.put();
  endtask

  task automatic write32(logic [31:0] addr, logic [31:0] data,
                         output idscp_axi_pkg::axi_resp_e resp);
    logic [31:0] d[$];
    logic [ 3:0] s[$];
    d.push_back(data);
    s.push_back(4'hF);
    write_burst(addr, d, s, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, resp);
  endtask

  task automatic read32(logic [31:0] addr, output logic [31:0] data,
                        output idscp_axi_pkg::axi_resp_e resp);
    logic [31:0] d[$];
    idscp_axi_pkg::axi_resp_e r[$];
    read_burst(addr, 1, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, d, r);
    data = (d.size() != 0) ? d[0] : 'x;
    resp = (r.size() != 0) ? r[0] : idscp_axi_pkg::AXI_RESP_SLVERR;
  endtask

  // Loads the words [base, base + 4 * words.size()) with INCR bursts of up to 64 beats that
  // stay inside one 4 KB page. Every response must be OKAY.
  task automatic load_words(logic [31:0] base, logic [31:0] words[$]);
    int unsigned i = 0;
    idscp_axi_pkg::axi_resp_e resp;
    while (i < words.size()) begin
      logic [31:0] a = base + 4 * i;
      int unsigned page_left = (32'h1000 - (a & 32'hFFF)) / 4;
      int unsigned n = words.size() - i;
      logic [31:0] d[$];
      logic [3:0] s[$];
      if (n > 64) n = 64;
      if (n > page_left) n = page_left;
      for (int unsigned k = 0; k < n; k++) begin
        d.push_back(words[i+k]);
        s.push_back(4'hF);
      end
      write_burst(a, d, s, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, resp);
      if (resp != idscp_axi_pkg::AXI_RESP_OKAY)
        idscp_report::error(name, $sformatf("image load at 0x%08h answered %0d", a, resp));
      i += n;
    end
  endtask

  // BOOT_CTRL.release through the subordinate's own register block.
  task automatic release_boot();
    idscp_axi_pkg::axi_resp_e resp;
    write32(idscp_pkg::AxisRegBase + 32'(idscp_regmap_pkg::AXIS_BOOT_CTRL),
            32'(1) << idscp_regmap_pkg::AXIS_BOOT_RELEASE, resp);
    if (resp != idscp_axi_pkg::AXI_RESP_OKAY)
      idscp_report::error(name, $sformatf("BOOT_CTRL write answered %0d", resp));
  endtask

  virtual function void report();
    idscp_report::info(name, $sformatf(
                       "%0d write bursts, %0d read bursts, %0d error responses",
                       num_write_bursts,
                       num_read_bursts,
                       num_error_resp
                       ));
  endfunction

endclass
