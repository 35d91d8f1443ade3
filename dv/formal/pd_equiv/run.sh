#!/usr/bin/env bash
# SAT proof (Yosys sat -prove) that the fetch buffer's issue predecode equals the compute
# pipeline's decode (idscp_fv_pd_equiv.sv), in all eight combinations of ZbEn, HpmEn and CboEn
# (Cfg.zb_ext, Cfg.zihpm, Cfg.wb_dcache). Then a check that the proof is not vacuous: with one
# rule of the predecode dropped (the rs2 check of rev8) it must find a counterexample.
# Run by hand from the repository root: dv/formal/pd_equiv/run.sh (outside make formal and CI).
# Logs in build/formal/pd_equiv/. Exit status 0 when every step gives its expected result.
set -u
yosys=${YOSYS:-yosys}
out=build/formal/pd_equiv
mkdir -p "$out"
pkgs="rtl/pkg/idscp_cfg_pkg.sv rtl/pkg/idscp_mbist_pkg.sv rtl/pkg/idscp_pkg.sv"
pkgs="$pkgs rtl/pkg/idscp_riscv_pkg.sv"
rest="rtl/cmp_pipeline/idscp_cp_pkg.sv rtl/cmp_pipeline/idscp_cp_rvc_expand.sv"
rest="$rest rtl/cmp_pipeline/idscp_cp_decode.sv dv/formal/pd_equiv/idscp_fv_pd_equiv.sv"
fail=0

# prove <log> <cmp_pkg file> <zb> <hpm> <cbo>: 0 when the proof succeeds.
prove() {
  TMPDIR=/tmp "$yosys" -q -l "$1" -p "read_slang -D SYNTHESIS -I rtl/common $pkgs $2 $rest \
    -G ZbEn=$3 -G HpmEn=$4 -G CboEn=$5 --top idscp_fv_pd_equiv; \
    hierarchy -top idscp_fv_pd_equiv; proc; flatten; opt -fast; \
    sat -prove ok_o 1 -verify -show-inputs" > /dev/null 2>&1
}

for zb in 0 1; do
  for hpm in 0 1; do
    for cbo in 0 1; do
      log=$out/zb${zb}_hpm${hpm}_cbo${cbo}.log
      if prove "$log" rtl/pkg/idscp_cmp_pkg.sv $zb $hpm $cbo &&
        grep -q "SAT proof finished - no model found: SUCCESS" "$log"; then
        echo "PASS ZbEn=$zb HpmEn=$hpm CboEn=$cbo: no counterexample"
      else
        echo "FAIL ZbEn=$zb HpmEn=$hpm CboEn=$cbo: see $log"
        fail=1
      fi
    done
  done
done

# Planted fault: rev8 without its rs2 check.
mut=$out/idscp_cmp_pkg_mutant.sv
sed 's/pd\.sr_ok = (rs2 == Rs2ZbRev8);/pd.sr_ok = 1'"'"'b1;/' rtl/pkg/idscp_cmp_pkg.sv > "$mut"
if cmp -s "$mut" rtl/pkg/idscp_cmp_pkg.sv; then
  echo "FAIL planted fault: the rev8 rule was not found in idscp_cmp_pkg.sv"
  fail=1
else
  log=$out/mutant_rev8.log
  if ! prove "$log" "$mut" 1 0 0 && grep -q 'SAT proof finished - model found: FAIL' "$log"; then
    echo "PASS planted fault (rev8 rs2 check dropped): counterexample found"
  else
    echo "FAIL planted fault (rev8 rs2 check dropped): no counterexample, see $log"
    fail=1
  fi
fi
exit $fail
