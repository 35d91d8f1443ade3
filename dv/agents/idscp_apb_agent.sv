// idscp_apb_agent: APB4 requester on the debug port of idscp_top.
// access() performs one transfer (setup phase, access phase until PREADY) and returns PRDATA
// and PSLVERR. expect_all_error() issues random reads and writes and requires every transfer to
// complete with PSLVERR = 1 (the behaviour of the port while the debug module is not part of
// the build). A transfer without PREADY within timeout cycles is an error.
class idscp_apb_agent extends idscp_agent;

  virtual idscp_tb_apb_if vif;

  int unsigned timeout = 1000;
  int unsigned num_transfers = 0;
  int unsigned num_slverr = 0;

  function new(string name, virtual idscp_tb_apb_if vif);
    super.new(name);
    this.vif = vif;
  endfunction

  virtual function void reset();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
  endfunction

  virtual task run();
    reset();
  endtask

  task automatic access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         output logic [31:0] rdata, output logic slverr);
    int unsigned waited = 0;
    @(vif.cb);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    @(vif.cb);
    vif.penable <= 1'b1;
    do begin
      @(vif.cb);
      if (++waited > timeout) begin
        idscp_report::error(name, $sformatf("no PREADY for the access at 0x%03h", addr));
        break;
      end
    end while (vif.cb.pready !== 1'b1);
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    num_transfers++;
    if (slverr === 1'b1) num_slverr++;
  endtask

  task automatic expect_all_error(int unsigned n);
    logic [31:0] rdata;
    logic slverr;
    for (int unsigned i = 0; i < n; i++) begin
      bit write = $urandom % 2;
      logic [11:0] addr = 12'($urandom) & 12'hFFC;
      access (write, addr, $urandom, 4'($urandom), rdata, slverr);
      void'(idscp_report::check(
          slverr === 1'b1,
          name,
          $sformatf(
              "%s at 0x%03h completed with PSLVERR %b, expected 1",
              write ? "write" : "read",
              addr,
              slverr)
      ));
    end
  endtask

  virtual function void report();
    idscp_report::info(name, $sformatf("%0d transfers, %0d with PSLVERR", num_transfers, num_slverr
                       ));
  endfunction

endclass
