// idscp_cc_irq_drv: interrupt driver of the control core. Holds the interrupt lines by mip bit
// number (3 msip, 7 mtip, 11 meip, 16..31 local), raises them from a schedule or at random, and
// drops a line when the core takes it (reported by the scoreboard) or after a hold time.
// Remembers since when each line is high, so that checks use only lines stable long enough for
// the core to have seen them.
class idscp_cc_irq_drv extends idscp_dv_pkg::idscp_driver #(int);

  typedef struct {
    longint unsigned at;
    int unsigned line;
    int unsigned hold;     // 0: until taken
  } event_t;

  virtual idscp_cc_ctrl_if cvif;
  logic [31:0] lines;
  longint unsigned high_since[32];
  longint unsigned drop_at[32];
  event_t events[$];
  // Random interrupts: one of rand_mask's lines every rand_period cycles on average.
  logic [31:0] rand_mask = '0;
  int unsigned rand_period = 0;
  int unsigned num_raised = 0;

  function new(string name, virtual idscp_cc_ctrl_if cvif);
    super.new(name);
    this.cvif = cvif;
    reset();
  endfunction

  virtual function void reset();
    lines = '0;
    events.delete();
    foreach (drop_at[i]) drop_at[i] = 0;
  endfunction

  function void raise_at(int unsigned line, longint unsigned at, int unsigned hold);
    event_t e;
    e.at   = at;
    e.line = line;
    e.hold = hold;
    events.push_back(e);
  endfunction

  function void raise(int unsigned line, int unsigned hold);
    if (!lines[line]) begin
      lines[line] = 1'b1;
      high_since[line] = cvif.cycle;
      num_raised++;
    end
    drop_at[line] = (hold == 0) ? 0 : cvif.cycle + hold;
  endfunction

  // Called when the core takes interrupt `line`.
  function void taken(int unsigned line);
    lines[line] = 1'b0;
  endfunction

  // Lines that have been high for at least n cycles.
  function logic [31:0] stable_lines(int unsigned n);
    logic [31:0] s = '0;
    for (int i = 0; i < 32; i++) s[i] = lines[i] && (cvif.cycle >= high_since[i] + n);
    return s;
  endfunction

  function void drive();
    cvif.irq.msip = lines[3];
    cvif.irq.mtip = lines[7];
    cvif.irq.meip = lines[11];
    cvif.irq.local_irq = lines[31:16];
  endfunction

  virtual task run();
    drive();
    forever begin
      @(negedge cvif.clk_i);
      if (!cvif.rst_n) begin
        lines = '0;
        drive();
        continue;
      end
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (events[i].at <= cvif.cycle) begin
          raise(events[i].line, events[i].hold);
          events.delete(i);
        end
      end
      for (int i = 0; i < 32; i++) begin
        if (lines[i] && drop_at[i] != 0 && drop_at[i] <= cvif.cycle) lines[i] = 1'b0;
      end
      if (rand_period != 0 && rand_mask != 0 && $urandom_range(rand_period - 1) == 0) begin
        int unsigned l;
        do l = $urandom_range(31); while (!rand_mask[l]);
        raise(l, 0);
      end
      drive();
    end
  endtask

endclass
