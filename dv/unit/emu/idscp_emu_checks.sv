// idscp_emu_checks: check and coverage bookkeeping of the EMU bench. Every comparison is counted
// in its category; a mismatch is reported through idscp_report (at most MaxReports lines per
// category). Coverage points are counted by name. report() prints both tables and fails the test
// for a declared category without any check and for a declared coverage point never hit.
class idscp_emu_checks;

  localparam int unsigned MaxReports = 5;

  string name;
  int unsigned checks[string];
  int unsigned mismatches[string];
  int unsigned hits[string];
  string required_cats[$];
  string required_cover[$];

  function new(string name);
    this.name = name;
  endfunction

  function void require_category(string cat);
    required_cats.push_back(cat);
    if (!checks.exists(cat)) checks[cat] = 0;
  endfunction

  function void require_cover(string point);
    required_cover.push_back(point);
    if (!hits.exists(point)) hits[point] = 0;
  endfunction

  function bit check(bit ok, string cat, string detail);
    if (!checks.exists(cat)) checks[cat] = 0;
    checks[cat]++;
    if (ok) return 1'b1;
    if (!mismatches.exists(cat)) mismatches[cat] = 0;
    mismatches[cat]++;
    if (mismatches[cat] <= MaxReports) begin
      idscp_report::error(name, {cat, ": ", detail});
    end else begin
      idscp_report::num_errors++;
    end
    return 1'b0;
  endfunction

  function void hit(string point);
    if (!hits.exists(point)) hits[point] = 0;
    hits[point]++;
  endfunction

  function void report();
    foreach (checks[cat]) begin
      int unsigned bad;
      bad = mismatches.exists(cat) ? mismatches[cat] : 0;
      $display("CHECKS %-28s %9d checks %6d mismatches", cat, checks[cat], bad);
    end
    foreach (hits[point]) $display("COVER  %-28s %9d hits", point, hits[point]);
    foreach (required_cats[i]) begin
      if (checks[required_cats[i]] == 0) begin
        idscp_report::error(name, {"category without any check: ", required_cats[i]});
      end
    end
    foreach (required_cover[i]) begin
      if (hits[required_cover[i]] == 0) begin
        idscp_report::error(name, {"coverage point never hit: ", required_cover[i]});
      end
    end
  endfunction

endclass
