#!/usr/bin/env python3
"""Line, branch and cover-point report of the tests' coverage data (make coverage).

Reads the coverage.dat of every test of the run (build/unit/<test>/coverage.dat, written by the
test builds of make test with --coverage-line and --coverage-user), merges them with
verilator_coverage --write and reports:

* line and branch coverage of the RTL (files under rtl/ only), per unit folder of rtl/ and in
  total. A line point is a statement block of Verilator's line coverage (type "line": an always
  or initial block body, an if/else-if arm, a case item); a branch point is one arm of an if or
  of a conditional operator (type "branch"). A point counts once per source position: the same
  point in several instances, parameter sets, configurations, benches and tests is hit when any
  of them hit it.
* the exclusions of the exclusion file, each with its reason; excluded points are left out of
  both counts.
* the test plan's cover points: covergroup bins and cover properties (Verilator types
  "covergroup" and "user"), bins hit / total per covergroup and in total. A cover property is
  one bin per source position, named <module>.<property>: hit when any instance of its module
  hit it. A bin exclusion of the exclusion file leaves the bin out of both counts of its
  covergroup and of the total; the report lists it with its reason.

The report fails (exit status 1) when the goal is missed: the total line or the total branch
figure below the goal (default 90 %), a cover-point bin that is neither hit nor excluded, no
cover-point bin in the data, or an excluded point or bin that a test hits (its reason does not
hold); the report is written and the failures are listed at its end. It also fails when it cannot be made: no test, a test
without its coverage.dat (a KNOWN test, whose only failure is the check its known-issue mark
names, writes none and is left out and named; a KNOWN line that is not such a failure is
refused), a data file without Verilator's header or with a line it cannot parse, a
verilator_coverage error or a disagreement with verilator_coverage's own summary, no RTL line or
branch point, or an exclusion that is malformed, names a source line that does not exist, or
names a bin that does not exist (a covergroup, coverpoint or cross, or cover property that no
source declares, or a bin that the data of its covergroup or module does not hold).

Exclusion file lines (blank lines and lines starting with # are ignored):
  <file> | <source line> | <point kinds> | <reason>          RTL line or branch points
  bin | <covergroup> | <coverpoint or cross> | <bin> | <reason>   one cover-point bin
<bin> is Verilator's bin name: h[0] for the first bin of an array bin h[] (the index counts from
the first value of the range), a_x_b for the cross bin of bins a and b. A cover property is named
'bin | cover property | <module> | <property name> | <reason>', as the property's line of
uncovered_bins.txt gives them ('cover property <module>.<name>').

Usage: coverage.py --out DIR --exclusions FILE [--goal PCT] [--verilator-coverage EXE]
                   (--results build/results.txt | --tests NAME ...) [--unit-dir build/unit]
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

# A data line: C '<key><value>...' <count>, fields separated by \x01, key and value by \x02.
DATA_RE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
HEADER = "# SystemC::Coverage-3"
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("covergroup", "user")
SUMMARY_RE = re.compile(
    r"^\s*(?P<type>\w+)\s*:\s*[\d.]+%\s*\(\s*(?P<hit>\d+)\s*/\s*(?P<total>\d+)\)")
RESULT_RE = re.compile(r"^(?P<status>PASS|FAIL|KNOWN) (?P<name>\S+)")
# A KNOWN result of make test: the test's only failure is the check its known-issue mark names,
# so it ended at its final verdict (exit status 1, no data written). Any other KNOWN line (a
# time-out, a crash recorded as KNOWN by an older make test) is refused.
KNOWN_RE = re.compile(r"^KNOWN \S+ \(exit status 1; known issue: .+\)$")


class CoverageError(Exception):
    """The report cannot be made."""


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder (merged data, report)")
    parser.add_argument("--exclusions", required=True, help="exclusion file")
    parser.add_argument("--goal", type=float, default=90.0, help="line and branch goal, percent")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--unit-dir", default="build/unit", help="folder of the test folders")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--results", help="results file of make test (PASS|FAIL <test> lines)")
    source.add_argument("--tests", nargs="*", help="test folders <unit>_<config>")
    return parser.parse_args()


def read_tests(args):
    """Returns [(test, status)], status PASS, FAIL, KNOWN (a test whose only failure is the check
    its known-issue mark names) or '' (not known)."""
    if args.tests is not None:
        return [(name, "") for name in args.tests]
    if not os.path.isfile(args.results):
        raise CoverageError(f"no test results in {args.results} (run make test first)")
    tests = []
    with open(args.results, encoding="utf-8") as results:
        for number, line in enumerate(results, 1):
            if not line.strip():
                continue
            match = RESULT_RE.match(line)
            if not match:
                raise CoverageError(f"{args.results}:{number}: cannot parse '{line.rstrip()}'")
            if match["status"] == "KNOWN" and not KNOWN_RE.match(line.rstrip("\n")):
                raise CoverageError(f"{args.results}:{number}: a KNOWN result that is not a "
                                    f"failure of its mark's check: '{line.rstrip()}'")
            tests.append((match["name"], match["status"]))
    return tests


def run_tool(command):
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise CoverageError(
            f"{' '.join(command[:3])} ... exited with status {result.returncode}:\n"
            + (result.stderr or result.stdout).strip())
    return result.stdout


def read_data(path):
    """Returns [(fields, count)] of a coverage data file."""
    points = []
    number = 0
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != HEADER:
                    raise CoverageError(f"{path}:1: not Verilator coverage data "
                                        f"(first line '{line[:60]}', expected '{HEADER}')")
                continue
            match = DATA_RE.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse '{line[:120]}'")
            fields = {}
            for item in match["key"].split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError(f"{path}:{number}: field without value '{item}'")
                fields[key] = value
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without field '{key}'")
            points.append((fields, int(match["count"])))
    if number == 0:
        raise CoverageError(f"{path}: empty (no '{HEADER}' line)")
    return points


def write_data(path, points):
    """Writes points {key fields: count} in Verilator's format."""
    with open(path, "w", encoding="utf-8") as data:
        data.write(HEADER + "\n")
        for fields, count in points:
            key = "".join(f"\x01{k}\x02{v}" for k, v in fields)
            data.write(f"C '{key}' {count}\n")


class Exclusion:
    """One exclusion: file | source line text | point kinds | reason."""

    def __init__(self, origin, path, text, kinds, reason):
        self.origin = origin
        self.path = path
        self.text = text
        self.kinds = kinds
        self.reason = reason
        self.lines = set()
        self.points = 0
        self.hit = 0

    def matches(self, path, line, kind):
        return path == self.path and line in self.lines and (
            "*" in self.kinds or kind in self.kinds)


class BinExclusion:
    """One cover-point bin exclusion: bin | covergroup | coverpoint or cross | bin | reason."""

    def __init__(self, origin, group, item, name, reason):
        self.origin = origin
        self.group = group
        self.item = item
        self.name = name
        self.reason = reason
        self.points = 0
        self.hit = 0

    def key_name(self):
        """The point name that coverage.py gives the bin (see main)."""
        if self.group == COVER_PROPERTY:
            return f"{self.item}.{self.name}"
        return f"{self.group}.{self.item}.{self.name}"

    def prefix(self):
        """The start of the point names of the bin's module (cover property) or of its
        coverpoint or cross (covergroup)."""
        if self.group == COVER_PROPERTY:
            return f"{self.item}."
        return f"{self.group}.{self.item}."

    def label(self):
        return f"{self.group} {self.item} {self.name}"


COVER_PROPERTY = "cover property"
SOURCE_DIRS = ("rtl", "dv")
SOURCE_EXTS = (".sv", ".svh")


def read_sources():
    """Returns the text of every SystemVerilog source of rtl/ and dv/."""
    texts = []
    for top in SOURCE_DIRS:
        for folder, _dirs, names in os.walk(top):
            for name in sorted(names):
                if name.endswith(SOURCE_EXTS):
                    with open(os.path.join(folder, name), encoding="utf-8") as source:
                        texts.append(source.read())
    return texts


def check_declared(exclusion, sources):
    """Fails unless a source declares the covergroup and its coverpoint or cross label, or the
    module and its cover property."""
    if exclusion.group == COVER_PROPERTY:
        module = re.compile(rf"^\s*module\s+{re.escape(exclusion.item)}\b", re.M)
        name = re.escape(exclusion.name)
        declared = re.compile(rf"(\bIDSCP_COVER\(\s*{name}\s*,)|(\b{name}\s*:\s*cover\b)")
        texts = [text for text in sources if module.search(text)]
        if not texts:
            raise CoverageError(f"{exclusion.origin}: no module {exclusion.item} in rtl/ or dv/")
        if not any(declared.search(text) for text in texts):
            raise CoverageError(f"{exclusion.origin}: module {exclusion.item} has no cover "
                                f"property {exclusion.name}")
        return
    group = re.compile(rf"\bcovergroup\s+{re.escape(exclusion.group)}\b(.*?)\bendgroup\b",
                       re.S)
    label = re.compile(rf"\b{re.escape(exclusion.item)}\s*:\s*(coverpoint|cross)\b")
    bodies = [m.group(1) for text in sources for m in group.finditer(text)]
    if not bodies:
        raise CoverageError(f"{exclusion.origin}: no covergroup {exclusion.group} in rtl/ or dv/")
    if not any(label.search(body) for body in bodies):
        raise CoverageError(f"{exclusion.origin}: covergroup {exclusion.group} has no coverpoint "
                            f"or cross {exclusion.item}")


def normalize(text):
    return " ".join(text.split())


def read_exclusions(path):
    """Returns ([line and branch exclusions], [bin exclusions])."""
    exclusions = []
    bin_exclusions = []
    sources = None
    with open(path, encoding="utf-8") as table:
        for number, raw in enumerate(table, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            origin = f"{path}:{number}"
            if parts[0] == "bin":
                if len(parts) != 5 or not all(parts):
                    raise CoverageError(
                        f"{origin}: expected 'bin | <covergroup> | <coverpoint or cross> | <bin>"
                        " | <reason>'")
                exclusion = BinExclusion(origin, *parts[1:])
                if any(e.key_name() == exclusion.key_name() for e in bin_exclusions):
                    raise CoverageError(f"{origin}: bin {exclusion.label()} excluded twice")
                if sources is None:
                    sources = read_sources()
                check_declared(exclusion, sources)
                bin_exclusions.append(exclusion)
                continue
            if len(parts) != 4 or not all(parts):
                raise CoverageError(
                    f"{origin}: expected '<file> | <source line> | <point kinds> | <reason>'")
            source, text, kinds, reason = parts
            if not source.startswith("rtl/"):
                raise CoverageError(f"{origin}: {source} is not an RTL file")
            if not os.path.isfile(source):
                raise CoverageError(f"{origin}: no file {source}")
            exclusion = Exclusion(origin, source, normalize(text),
                                  {kind.strip() for kind in kinds.split(",")}, reason)
            with open(source, encoding="utf-8") as rtl:
                for line_number, rtl_line in enumerate(rtl, 1):
                    if normalize(rtl_line) == exclusion.text:
                        exclusion.lines.add(str(line_number))
            if not exclusion.lines:
                raise CoverageError(f"{origin}: no line '{exclusion.text}' in {source}")
            exclusions.append(exclusion)
    return exclusions, bin_exclusions


def folder_of(path):
    parts = path.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else "rtl"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f} % ({hit}/{total})" if total else "    - (0/0)"


def main():
    args = parse_args()
    os.makedirs(args.out, exist_ok=True)
    # Nothing of an earlier report stays behind if this one fails.
    for name in ("report.txt", "merged.dat", "rtl.dat", "uncovered.txt", "uncovered_bins.txt"):
        if os.path.exists(os.path.join(args.out, name)):
            os.remove(os.path.join(args.out, name))
    shutil.rmtree(os.path.join(args.out, "annotated"), ignore_errors=True)
    tests = read_tests(args)
    if not tests:
        raise CoverageError("no test in the run")
    missing = []
    files = []
    known_without_data = []
    for name, status in tests:
        data = os.path.join(args.unit_dir, name, "coverage.dat")
        if os.path.isfile(data):
            files.append(data)
        elif status == "KNOWN":
            # A test whose only failure is its known-issue mark's check ends at its verdict
            # without writing its data: named in the report as left out of the figures.
            known_without_data.append(name)
        else:
            missing.append(f"{name} ({status or 'no result'}, no {data})")
    if missing:
        raise CoverageError("tests without coverage data:\n  " + "\n  ".join(missing))
    failed = [name for name, status in tests if status == "FAIL"]

    # Every input line must parse; the merge must keep every point and every count.
    inputs = {}
    for data in files:
        for fields, count in read_data(data):
            key = tuple(sorted(fields.items()))
            inputs[key] = inputs.get(key, 0) + count
    merged = os.path.join(args.out, "merged.dat")
    run_tool([args.verilator_coverage, "--write", merged] + files)
    points = read_data(merged)
    merged_sum = {}
    for fields, count in points:
        key = tuple(sorted(fields.items()))
        merged_sum[key] = merged_sum.get(key, 0) + count
    if merged_sum != inputs:
        raise CoverageError(f"{merged} differs from the sum of the {len(files)} data files "
                            f"({len(merged_sum)} points, {len(inputs)} in the inputs)")
    exclusions, bin_exclusions = read_exclusions(args.exclusions)

    # Code points by source position; cover points by covergroup (or cover property).
    code = {}
    covers = {}
    for fields, count in points:
        kind = fields["t"]
        if kind in CODE_TYPES and fields["f"].startswith("rtl/"):
            key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), kind,
                   fields.get("o", ""))
            entry = code.setdefault(key, [0, fields.get("S", "")])
            entry[0] += count
        elif kind in COVER_TYPES:
            if kind == "covergroup":
                group = fields.get("page", "").split("/", 1)[-1].replace("__vlAnonCG_", "")
                name = fields.get("h", "").replace("__vlAnonCG_", "")
            else:
                # One bin per source position: Verilator's module name (page v_user/<module>,
                # with __<suffix> for a parameter set) and the property's name.
                group = COVER_PROPERTY
                module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
                if not module or not fields.get("o"):
                    raise CoverageError(f"cover property without module or name: {fields}")
                name = f"{module}.{fields['o']}"
            key = (fields["f"], fields["l"], fields.get("n", ""), name)
            covers.setdefault(group, {}).setdefault(key, 0)
            covers[group][key] += count
    if not code:
        raise CoverageError("no line or branch point of rtl/ in the data "
                            "(builds without --coverage-line?)")

    # Apply the bin exclusions: a bin of a covergroup, or of a module's cover properties, in the
    # data must exist in it; a covergroup or module that no test of the run has in its data
    # (declared, checked when the file was read) is only listed.
    excluded_bins = {}
    names = {group: [key[3] for key in bins] for group, bins in covers.items()}
    for exclusion in bin_exclusions:
        bins = covers.get(exclusion.group, {})
        matching = [key for key in bins if key[3] == exclusion.key_name()]
        present = any(name.startswith(exclusion.prefix())
                      for name in names.get(exclusion.group, []))
        if present and not matching:
            raise CoverageError(f"{exclusion.origin}: no bin {exclusion.label()} in the data "
                                f"(bins of {exclusion.group} {exclusion.item} are named as in "
                                "uncovered_bins.txt)")
        for key in matching:
            exclusion.points += 1
            exclusion.hit += 1 if bins[key] else 0
            excluded_bins[(exclusion.group, key)] = bins.pop(key)

    # Apply the exclusions.
    kept = {}
    for key, (count, lines) in code.items():
        path, line, _col, kind, comment = key
        exclusion = next((e for e in exclusions if e.matches(path, str(line), comment)), None)
        if exclusion is None:
            kept[key] = (count, lines)
        else:
            exclusion.points += 1
            exclusion.hit += 1 if count else 0

    # Figures per folder and in total.
    folders = {}
    for (path, _line, _col, kind, _comment), (count, _lines) in kept.items():
        for scope in (folder_of(path), "total"):
            entry = folders.setdefault(scope, {"line": [0, 0], "branch": [0, 0]})
            entry[kind][1] += 1
            entry[kind][0] += 1 if count else 0

    # Cross-check with verilator_coverage's summary of the same points.
    rtl_data = os.path.join(args.out, "rtl.dat")
    write_data(rtl_data, [
        ((("f", path), ("l", str(line)), ("n", str(col)), ("t", kind),
          ("page", f"v_{kind}/{path}"), ("o", comment), ("S", lines or str(line)),
          ("h", path)), count)
        for (path, line, col, kind, comment), (count, lines) in sorted(kept.items())])
    summary = {}
    for line in run_tool([args.verilator_coverage, "--report", "summary", rtl_data]).splitlines():
        match = SUMMARY_RE.match(line)
        if match:
            summary[match["type"]] = (int(match["hit"]), int(match["total"]))
    for kind in CODE_TYPES:
        if summary.get(kind) != tuple(folders["total"][kind]):
            raise CoverageError(
                f"verilator_coverage --report summary gives {kind} {summary.get(kind)}, "
                f"this report {tuple(folders['total'][kind])}")
    run_tool([args.verilator_coverage, "--annotate", os.path.join(args.out, "annotated"),
              "--annotate-all", "--annotate-points", rtl_data])

    # Report.
    out = []
    out.append(f"coverage of {len(tests)} tests ({len(files)} data files)"
               + (f"; {len(failed)} failed, their data included: {' '.join(failed)}"
                  if failed else ""))
    if known_without_data:
        out.append("left out of the figures: failing tests of known issues that wrote no data: "
                   + " ".join(known_without_data))
    out.append("")
    out.append("line and branch coverage of rtl/ (a point counts once per source position)")
    out.append(f"  {'folder':<20} {'lines (statement blocks)':<28} {'branches':<28}")
    for scope in sorted(s for s in folders if s != "total") + ["total"]:
        entry = folders[scope]
        out.append(f"  {scope:<20} {figure(*entry['line']):<28} {figure(*entry['branch']):<28}")
    total = folders["total"]
    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    missed = [name for name, value in (("lines", line_pct), ("branches", branch_pct))
              if value < args.goal]
    below = [scope for scope in sorted(folders) if scope != "total" and any(
        percent(*folders[scope][k]) < args.goal for k in CODE_TYPES if folders[scope][k][1])]
    out.append("")
    out.append(f"exclusions ({args.exclusions}): {len(exclusions)}")
    for exclusion in exclusions:
        state = f"{exclusion.points} points"
        if exclusion.points == 0:
            state = "no point in this run's data"
        elif exclusion.hit:
            state += f", {exclusion.hit} of them hit: the reason does not hold"
        out.append(f"  {exclusion.path}:{','.join(sorted(exclusion.lines, key=int))} "
                   f"[{','.join(sorted(exclusion.kinds))}] {state}: {exclusion.reason}")
    out.append("")
    out.append(f"bin exclusions ({args.exclusions}): {len(bin_exclusions)}")
    for exclusion in bin_exclusions:
        state = "excluded"
        if exclusion.points == 0:
            state = "no point in this run's data"
        elif exclusion.hit:
            state = f"{exclusion.hit} of {exclusion.points} points hit: the reason does not hold"
        out.append(f"  {exclusion.label()} [{state}]: {exclusion.reason}")
    out.append("")
    out.append("cover points of the test plan (covergroup and cover-property bins hit / total, "
               "excluded bins left out)")
    cover_hit = cover_total = 0
    for group in sorted(covers):
        bins = covers[group]
        hit = sum(1 for count in bins.values() if count)
        cover_hit += hit
        cover_total += len(bins)
        excluded = sum(1 for g, _key in excluded_bins if g == group)
        out.append(f"  {group:<20} {figure(hit, len(bins))}"
                   + (f", {excluded} excluded" if excluded else ""))
    if not covers:
        out.append("  none in the data")
    out.append(f"  {'total':<20} {figure(cover_hit, cover_total)}"
               + (f", {len(excluded_bins)} excluded" if excluded_bins else ""))
    wrong = [e for e in exclusions if e.hit] + [e for e in bin_exclusions if e.hit]
    if wrong:
        out.append(f"  exclusions whose reason does not hold: {len(wrong)} (listed above)")
    out.append("")
    uncovered = sorted(key for key, (count, _lines) in kept.items() if not count)
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as listing:
        for path, line, col, kind, comment in uncovered:
            listing.write(f"{path}:{line}:{col} {kind} {comment}\n")
    with open(os.path.join(args.out, "uncovered_bins.txt"), "w", encoding="utf-8") as listing:
        for group in sorted(covers):
            for (_path, _line, _col, name), count in sorted(covers[group].items()):
                if not count:
                    listing.write(f"{group} {name}\n")
    out.append(f"uncovered points: {args.out}/uncovered.txt ({len(uncovered)}), annotated "
               f"sources: {args.out}/annotated/, uncovered bins: {args.out}/uncovered_bins.txt")
    failures = [f"{name} {value:.1f} % below the goal of {args.goal:g} %"
                for name, value in (("lines", line_pct), ("branches", branch_pct))
                if value < args.goal]
    if not cover_total:
        failures.append("no cover-point bin in the data")
    elif cover_hit < cover_total:
        failures.append(f"{cover_total - cover_hit} cover-point bins neither hit nor excluded "
                        "(uncovered_bins.txt)")
    if wrong:
        failures.append(f"{len(wrong)} exclusions hit, their reasons do not hold: "
                        + "; ".join(e.origin for e in wrong))
    out.append(f"goal {args.goal:g} % of lines and branches: "
               + ("met" if not missed else "missed (" + ", ".join(missed) + ")")
               + (f"; folders below it: {' '.join(below)}" if below else ""))
    out.append(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
               f"cover points {figure(cover_hit, cover_total).strip()}"
               f" ({len(excluded_bins)} bins excluded): "
               + ("goal met" if not failures else "FAILED"))
    for failure in failures:
        out.append(f"  {failure}")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as report:
        report.write(text)
    sys.stdout.write(text)
    if failures:
        print(f"coverage: FAILED: goal missed ({len(failures)}; {args.out}/report.txt)",
              file=sys.stderr)
        return 1
    return 0

if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: FAILED: {error}", file=sys.stderr)
        sys.exit(1)
