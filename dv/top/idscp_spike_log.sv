// idscp_spike_log: reader of a Spike --log-commits file of one hart.
// Line format: "core <n>: <priv> 0x<pc> (0x<insn>) [x<r> 0x<value>] [c<csr>_<name> 0x<value>]
// [mem 0x<addr> [0x<store data>]]". Records of Spike's boot ROM (0x1000..0x1FFF) are skipped.
// Trapping instructions do not appear in the log. load() returns 0 for a missing or empty file
// or a line it cannot parse.
class idscp_spike_log;

  typedef struct {
    word_t pc;
    word_t insn;
    bit    rd_we;
    int    rd;
    word_t rd_value;
    bit    mem_valid;
    bit    mem_write;
    word_t mem_addr;
    word_t mem_data;
    int    line;
  } entry_t;

  localparam word_t BootRomLo = 32'h0000_1000;
  localparam word_t BootRomHi = 32'h0000_2000;

  string path;
  entry_t entries[$];
  int unsigned next = 0;

  function new(string path);
    this.path = path;
  endfunction

  protected static function void split(string s, ref string toks[$]);
    string cur = "";
    toks.delete();
    for (int i = 0; i < s.len(); i++) begin
      byte c = s[i];
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (cur.len() != 0) toks.push_back(cur);
        cur = "";
      end else begin
        cur = {cur, string'(c)};
      end
    end
    if (cur.len() != 0) toks.push_back(cur);
  endfunction

  protected static function bit hex(string t, output word_t v);
    int unsigned u;
    if (t.len() < 3 || t.substr(0, 1) != "0x") return 1'b0;
    if ($sscanf(t.substr(2, t.len() - 1), "%h", u) != 1) return 1'b0;
    v = u;
    return 1'b1;
  endfunction

  function bit load();
    int fd;
    string line;
    string toks[$];
    int n = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      idscp_report::error("spike", $sformatf("commit log %s missing", path));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      entry_t e;
      int k;
      string it;
      n++;
      split(line, toks);
      if (toks.size() == 0) continue;
      if (toks[0] != "core") continue;  // other Spike output
      if (toks.size() < 5 || !hex(toks[3], e.pc) || toks[4].len() < 5) begin
        idscp_report::error("spike", $sformatf("%s:%0d: cannot parse '%s'", path, n, line));
        $fclose(fd);
        return 1'b0;
      end
      it = toks[4];
      if (!hex(it.substr(1, it.len() - 2), e.insn)) begin
        idscp_report::error("spike", $sformatf("%s:%0d: bad instruction field", path, n));
        $fclose(fd);
        return 1'b0;
      end
      e.rd_we = 1'b0;
      e.rd = 0;
      e.rd_value = '0;
      e.mem_valid = 1'b0;
      e.mem_write = 1'b0;
      e.mem_addr = '0;
      e.mem_data = '0;
      e.line = n;
      k = 5;
      while (k < toks.size()) begin
        string t = toks[k];
        word_t v;
        if (t == "mem") begin
          if (k + 1 >= toks.size() || !hex(toks[k+1], e.mem_addr)) begin
            idscp_report::error("spike", $sformatf("%s:%0d: bad memory field", path, n));
            $fclose(fd);
            return 1'b0;
          end
          e.mem_valid = 1'b1;
          k += 2;
          if (k < toks.size() && hex(toks[k], v)) begin
            e.mem_write = 1'b1;
            e.mem_data  = v;
            k++;
          end
        end else if (t[0] == "x" && k + 1 < toks.size()) begin
          int r;
          if ($sscanf(t.substr(1, t.len() - 1), "%d", r) != 1 || !hex(toks[k+1], v)) begin
            idscp_report::error("spike", $sformatf("%s:%0d: bad register field", path, n));
            $fclose(fd);
            return 1'b0;
          end
          e.rd_we = 1'b1;
          e.rd = r;
          e.rd_value = v;
          k += 2;
        end else if (t[0] == "c" && k + 1 < toks.size()) begin
          k += 2;  // CSR write: not part of the retire record
        end else begin
          idscp_report::error("spike", $sformatf("%s:%0d: unknown field %s", path, n, t));
          $fclose(fd);
          return 1'b0;
        end
      end
      if (e.pc >= BootRomLo && e.pc < BootRomHi) continue;
      entries.push_back(e);
    end
    $fclose(fd);
    if (entries.size() == 0) begin
      idscp_report::error("spike", $sformatf("commit log %s holds no record", path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void rewind();
    next = 0;
  endfunction

  function bit at_end();
    return next >= entries.size();
  endfunction

endclass
