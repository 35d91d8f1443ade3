// idscp_cmp_mem_sys: the memory image behind every port of the compute core (ITCM, DTCM,
// registers, fast page, external memory) and the injected faults. An injected range answers
// with error or, for reads, with poison; the same ranges are entered as access-fault ranges of
// the reference model's memory, so that the model and the responders agree. Hold ranges make the
// memory-port responders answer a request to them only after a given number of cycles (a slow
// device or memory); each records how many requests it held. Also holds the LR/SC reservation of
// each compute hart (the TCM data responder executes atomics here).
class idscp_cmp_mem_sys;

  typedef struct {
    logic [31:0] base;
    logic [31:0] size;
    bit poison;
  } fault_t;

  typedef struct {
    logic [31:0] base;
    logic [31:0] size;
    int unsigned cycles;
    int unsigned hits;
  } hold_t;

  idscp_cfg_pkg::cfg_t cfg;
  idscp_ref_pkg::idscp_ref_mem img;
  fault_t faults[$];
  hold_t holds[$];
  bit resv_valid[int unsigned];
  logic [31:0] resv_addr[int unsigned];
  // Every byte address written by a port of the design (final image comparison).
  bit written[logic [31:0]];

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    img = new(cfg);
  endfunction

  // Adds a fault range (fetch, load and store; poison applies to reads only).
  function void add_fault(logic [31:0] base, logic [31:0] size, bit poison);
    fault_t f;
    f.base   = base;
    f.size   = size;
    f.poison = poison;
    faults.push_back(f);
  endfunction

  // Adds a hold range: a memory-port request whose address falls in it is answered after cycles
  // cycles (instead of the random latency); returns the range's index.
  function int unsigned add_hold(logic [31:0] base, logic [31:0] size, int unsigned cycles);
    hold_t r;
    r.base   = base;
    r.size   = size;
    r.cycles = cycles;
    r.hits   = 0;
    holds.push_back(r);
    return holds.size() - 1;
  endfunction

  // Latency of a held request at addr (counted as a hit), 0 when no hold range covers it.
  function int unsigned hold_of(logic [31:0] addr);
    foreach (holds[i]) begin
      if (addr - holds[i].base < holds[i].size) begin
        holds[i].hits++;
        return holds[i].cycles;
      end
    end
    return 0;
  endfunction

  // 0: no fault, 1: error, 2: poison, for the bytes [addr, addr + n).
  function int unsigned fault_of(logic [31:0] addr, int unsigned n, bit is_read);
    foreach (faults[i]) begin
      for (int unsigned b = 0; b < n; b++) begin
        if ((addr + b) - faults[i].base < faults[i].size) begin
          return (faults[i].poison && is_read) ? 2 : 1;
        end
      end
    end
    return 0;
  endfunction

  function void write_dword(logic [31:0] addr, logic [63:0] data, logic [7:0] be);
    img.write_dword(addr, data, be);
    for (int unsigned i = 0; i < 8; i++) begin
      if (be[i]) written[{addr[31:3], 3'b000}+i] = 1'b1;
    end
  endfunction

  // Reservation bookkeeping: any write to the granule clears every reservation on it.
  function void clear_resv_on_write(logic [31:0] addr);
    foreach (resv_valid[h]) begin
      if (resv_valid[h] && resv_addr[h][31:2] == addr[31:2]) resv_valid[h] = 1'b0;
    end
  endfunction

  function void clear_resv(int unsigned hart);
    resv_valid[hart] = 1'b0;
  endfunction

endclass
