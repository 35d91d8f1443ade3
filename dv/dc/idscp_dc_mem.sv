// dc_mem: byte-addressed reference memory with the history of every byte, so that a load can be
// checked against every value that was current while it was in flight.
class dc_mem;
  typedef struct {
    longint t;
    byte unsigned v;
  } hent_t;
  byte unsigned cur[int unsigned];
  hent_t hist[int unsigned][$];

  function byte unsigned init_byte(int unsigned a);
    int unsigned x;
    x = a * 32'h9E37_79B1;
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x[7:0];
  endfunction

  function byte unsigned rd(int unsigned a);
    if (cur.exists(a)) return cur[a];
    return init_byte(a);
  endfunction

  // Write performed so that it is current from cycle t on.
  function void wr(int unsigned a, byte unsigned v, longint t);
    hent_t e;
    e.t = t;
    e.v = v;
    hist[a].push_back(e);
    cur[a] = v;
  endfunction

  function dword_t rd_dw(int unsigned a);
    dword_t d;
    for (int i = 0; i < 8; i++) d[8*i+:8] = rd({a[31:3], 3'b000} + i);
    return d;
  endfunction

  // Every value of byte a that was current at some cycle of [lo, hi].
  function void window(int unsigned a, longint lo, longint hi, ref byte unsigned vals[$]);
    byte unsigned v0;
    if (lo > hi) return;
    v0 = init_byte(a);
    if (hist.exists(a)) begin
      foreach (hist[a][i]) begin
        if (hist[a][i].t <= lo) v0 = hist[a][i].v;
        else if (hist[a][i].t <= hi) vals.push_back(hist[a][i].v);
      end
    end
    vals.push_back(v0);
  endfunction
endclass
