// idscp_irq_agent: asynchronous external interrupt sources on irq_i.
// Level requests (held for a random time, then released) and edge pulses (a few nanoseconds),
// at times with no relation to either clock (picosecond steps). Lines at or above num_lines are
// held low. pulse() and set_level() are for directed use; run() produces random activity on the
// lines of active_mask while enabled.
class idscp_irq_agent extends idscp_agent;

  virtual idscp_tb_irq_if vif;

  int unsigned num_lines = 64;
  logic [63:0] active_mask = '0;
  bit enabled = 1'b0;
  int unsigned num_levels = 0;
  int unsigned num_pulses = 0;

  function new(string name, virtual idscp_tb_irq_if vif, int unsigned num_lines);
    super.new(name);
    this.vif = vif;
    this.num_lines = num_lines;
  endfunction

  virtual function void reset();
    vif.irq = '0;
  endfunction

  task automatic set_level(int unsigned line, bit value);
    if (line < num_lines) vif.irq[line] = value;
  endtask

  // Pulse of width_ps picoseconds on one line.
  task automatic pulse(int unsigned line, int unsigned width_ps);
    if (line >= num_lines) return;
    vif.irq[line] = 1'b1;
    #(width_ps * 1ps);
    vif.irq[line] = 1'b0;
    num_pulses++;
  endtask

  // Random mode: a line takes no new request until QuietPs after the end of its last one. Two
  // changes of one line within a clock cycle, the first in the time step of a clock edge, are
  // taken by the interrupt controller's synchronizer otherwise than its assertion expects (the
  // simulation has no metastability); a level overlapping a later request of its line made such
  // pairs. The draws of the disabled loop are unchanged.
  localparam int unsigned QuietPs = 6000;
  realtime free_at[64];

  virtual task run();
    vif.irq = '0;
    foreach (free_at[i]) free_at[i] = 0;
    forever begin
      int unsigned line;
      #((1000 + $urandom % 20000) * 1ps);
      if (!enabled || active_mask == '0) continue;
      line = $urandom % num_lines;
      if (!active_mask[line] || $realtime < free_at[line]) continue;
      if ($urandom % 2) begin
        fork
          automatic int unsigned l = line;
          automatic int unsigned hold = 5000 + $urandom % 50000;
          begin
            free_at[l] = $realtime + (hold + QuietPs) * 1ps;
            vif.irq[l] = 1'b1;
            #(hold * 1ps);
            vif.irq[l] = 1'b0;
          end
        join_none
        num_levels++;
      end else begin
        automatic int unsigned width = 3000 + $urandom % 4000;
        free_at[line] = $realtime + (width + QuietPs) * 1ps;
        pulse(line, width);
      end
    end
  endtask

  virtual function void report();
    idscp_report::info(name, $sformatf("%0d level requests, %0d edge pulses", num_levels, num_pulses
                       ));
  endfunction

endclass
