#!/usr/bin/env bash
# Record of the sources of the netlist that make gls simulates (dv/gls/gls.mk).
#
#   netlist.sh inputs <top>                      the synthesis inputs of <top>, "<sha256>  <path>"
#   netlist.sh record <top> <netlist> <record> <before>
#   netlist.sh check <top> <netlist> <record>
#
# The inputs are the files that syn/config.mk gives the synthesis of <top>: lint/tops.txt, the
# RTL lists of <top> there and every file they name, the include files of rtl/common, the design
# configuration syn/config.mk and the constraints syn/idscp.sdc. record writes <record> after a
# synthesis: the top, the time, the revision whose inputs the netlist is of (git describe --always,
# with -dirty when an input differs from that revision's files), the SHA-256 of the netlist and of
# every input; it fails when the inputs differ from <before> (the inputs taken when the synthesis
# started). check fails unless <record> exists, names <top>, and the netlist and every input are
# those it records: a netlist without its record, replaced after its synthesis, or of other sources
# is refused, with the inputs that differ. check prints the revision of the record.
set -euo pipefail

die() {
  echo "gls: $*" >&2
  exit 1
}

inputs() {
  local top=$1 lists list files
  lists=$(awk -v t="$top" '$1 == t { for (i = 2; i <= NF; i++) print $i }' lint/tops.txt)
  [ -n "$lists" ] || die "top $top is not listed in lint/tops.txt"
  files="lint/tops.txt"
  for list in $lists; do
    [ -f "$list" ] || die "RTL list $list of $top missing"
    # The file lines of a list, as syn/config.mk reads them (lines starting with + are options).
    files="$files $list $(grep -v '^+' "$list" | xargs)"
  done
  files="$files $(find rtl/common -maxdepth 1 -name '*.svh' | sort | xargs) syn/config.mk"
  files="$files syn/idscp.sdc"
  # shellcheck disable=SC2086
  sha256sum $files || die "cannot read an input of $top"
}

case "${1:-}" in
  inputs)
    [ $# -eq 2 ] || die "usage: netlist.sh inputs <top>"
    inputs "$2"
    ;;
  record)
    [ $# -eq 5 ] || die "usage: netlist.sh record <top> <netlist> <record> <before>"
    top=$2 netlist=$3 record=$4 before=$5
    [ -s "$netlist" ] || die "netlist $netlist missing after the synthesis"
    now=$(inputs "$top")
    if ! diff -q <(echo "$now") "$before" > /dev/null; then
      die "inputs of $top changed during the synthesis:" \
        "$(diff <(echo "$now") "$before" | sed -n 's/^< [0-9a-f]*  //p' | xargs)"
    fi
    revision=$(git describe --always 2> /dev/null) || die "git describe failed"
    files=$(echo "$now" | sed 's/^[0-9a-f]*  //' | xargs)
    # shellcheck disable=SC2086
    if ! git diff --quiet HEAD -- $files ||
      [ -n "$(git ls-files --others --exclude-standard -- $files)" ]; then
      revision="$revision-dirty"
    fi
    {
      echo "top $top"
      echo "revision $revision"
      echo "recorded $(date -u +%Y-%m-%dT%H:%M:%SZ)"
      echo "netlist $(sha256sum "$netlist" | cut -d ' ' -f 1)"
      echo "$now"
    } > "$record.tmp"
    mv "$record.tmp" "$record"
    ;;
  check)
    [ $# -eq 4 ] || die "usage: netlist.sh check <top> <netlist> <record>"
    top=$2 netlist=$3 record=$4
    [ -s "$netlist" ] || die "netlist $netlist missing"
    [ -s "$record" ] || die "netlist $netlist has no record of its sources ($record);" \
      "synthesize it with make gls GLS_SYNTH=1"
    [ "$(sed -n 's/^top //p' "$record")" = "$top" ] || die "$record is not a record of $top"
    revision=$(sed -n 's/^revision //p' "$record")
    [ -n "$revision" ] || die "$record names no revision"
    [ "$(sed -n 's/^netlist //p' "$record")" = "$(sha256sum "$netlist" | cut -d ' ' -f 1)" ] ||
      die "netlist $netlist is not the one synthesized at $revision ($record);" \
        "synthesize it with make gls GLS_SYNTH=1"
    now=$(inputs "$top")
    recorded=$(grep -E '^[0-9a-f]{64}  ' "$record" || true)
    if [ "$now" != "$recorded" ]; then
      changed=$( (diff <(echo "$now") <(echo "$recorded") || true) |
        sed -n 's/^[<>] [0-9a-f]*  //p' | sort -u | xargs)
      die "netlist $netlist was synthesized at $revision from other sources than these" \
        "(differing: $changed); synthesize it with make gls GLS_SYNTH=1"
    fi
    echo "$revision"
    ;;
  *)
    die "usage: netlist.sh inputs|record|check ..."
    ;;
esac
