// idscp_top_image: a program image read from the objcopy Verilog hex format (@byte-address
// lines followed by hex bytes). Bytes are kept by 32-bit address.
class idscp_top_image;

  string path;
  bit [7:0] bytes[word_t];

  function new(string path);
    this.path = path;
  endfunction

  // Returns 0 when the file is missing, empty or malformed.
  function bit load();
    int fd;
    string tok;
    word_t addr = '0;
    int unsigned v;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      idscp_report::error("image", $sformatf("cannot open %s (build the programs first)", path));
      return 1'b0;
    end
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.len() == 0) continue;
      if (tok[0] == "@") begin
        if ($sscanf(tok.substr(1, tok.len() - 1), "%h", v) != 1) begin
          idscp_report::error("image", $sformatf("%s: bad address token %s", path, tok));
          $fclose(fd);
          return 1'b0;
        end
        addr = v;
      end else begin
        if ($sscanf(tok, "%h", v) != 1 || tok.len() != 2) begin
          idscp_report::error("image", $sformatf("%s: bad data token %s", path, tok));
          $fclose(fd);
          return 1'b0;
        end
        bytes[addr] = 8'(v);
        addr++;
      end
    end
    $fclose(fd);
    if (bytes.num() == 0) begin
      idscp_report::error("image", $sformatf("%s holds no data", path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Word runs of the image inside [lo, hi): start address and length of each run, and the
  // words of all runs concatenated (bytes the image does not hold are 0).
  function void word_runs(word_t lo, word_t hi, ref word_t starts[$], ref int unsigned lens[$],
                          ref word_t words[$]);
    word_t by_addr[word_t];
    word_t prev = '0;
    bit first = 1'b1;
    foreach (bytes[a]) begin
      if (a >= lo && a < hi) begin
        word_t wa = {a[31:2], 2'b00};
        word_t v = by_addr.exists(wa) ? by_addr[wa] : '0;
        v[8*a[1:0]+:8] = bytes[a];
        by_addr[wa] = v;
      end
    end
    starts.delete();
    lens.delete();
    words.delete();
    foreach (by_addr[wa]) begin
      if (first || wa != prev + 4) begin
        starts.push_back(wa);
        lens.push_back(0);
      end
      lens[lens.size()-1]++;
      words.push_back(by_addr[wa]);
      prev  = wa;
      first = 1'b0;
    end
  endfunction

endclass
