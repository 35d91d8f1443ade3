#!/usr/bin/env python3
"""run_seu.py: campaign runner of the single-event-upset campaign (doc/seu.rst).

Runs the SEU bench (build/bench/seu_server_main/obj/Vtb, test top_seu) once without upset (the
golden run, which gives the run length L in clk_core cycles from the boot release), then once
per injection: for every sampled bit j of the sample file and every time frame f = 0..m-1
(frames of L/m cycles), one simulation with one upset at a seeded uniform cycle of frame f.
Simulations run in parallel (--jobs), each independent (a fresh process). A run that crashes,
times out or prints no SEU_RESULT line is counted as unclassified and fails the campaign.

Report (--report, also printed), per group (ctrl, cmp, ctq, other) over the sampled flop bits:
  P_e(j) = m_F(j) / m, m_F(j) = frames in which the upset of bit j caused a failure
  P_FAIL = mean of P_e(j) over the n sampled bits (the estimate of (1/N_FF) sum_j P_e(j)),
  95 % interval: normal interval of the mean of P_e over the bits; when every P_e is 0, the
  exact binomial (Clopper-Pearson) upper bound 1 - 0.025^(1/n) on the fraction of failing bits,
  which bounds P_FAIL.
Failure of a run: ctrl: any class but CLS_PASS (a control-core result change); other groups,
"before recovery": any class but CLS_PASS; "after recovery": CLS_NOT_RECOVERED or CLS_HANG.
Arrays: logged / not_read / not_logged per array, not_logged fails the campaign.
Exit status 0 only when no control-core upset changed a result or went uncounted by the voter,
no array upset went unlogged and every run was classified.
Python 3 standard library only.
"""
import argparse
import concurrent.futures
import math
import os
import random
import re
import subprocess
import sys

GROUPS = ("ctrl", "cmp", "ctq", "other")
SOURCES = {0: "ITCM", 1: "DTCM", 2: "I-cache", 3: "D-cache", 4: "compute RF"}
Z95 = 1.959964


def run_sim(binary, args, log, timeout):
    """Runs one simulation; returns (exit status or 'timeout', output text)."""
    try:
        p = subprocess.run([binary] + args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           timeout=timeout, text=True, errors="replace")
        out, rc = p.stdout, p.returncode
    except subprocess.TimeoutExpired as e:
        out = e.stdout.decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        rc = "timeout"
    with open(log, "w") as f:
        f.write(out)
    return rc, out


def parse_kv(line):
    return dict(kv.split("=", 1) for kv in line.split()[1:] if "=" in kv)


def interval(pe):
    n = len(pe)
    if n == 0:
        return (float("nan"), float("nan"), float("nan"))
    mean = sum(pe) / n
    if all(x == 0 for x in pe):
        return (0.0, 0.0, 1.0 - 0.025 ** (1.0 / n))
    var = sum((x - mean) ** 2 for x in pe) / (n - 1) if n > 1 else 0.0
    half = Z95 * math.sqrt(var / n)
    return (mean, max(0.0, mean - half), min(1.0, mean + half))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--bin", required=True)
    ap.add_argument("--out", required=True, help="folder of the run logs")
    ap.add_argument("--sample", required=True)
    ap.add_argument("--targets", required=True)
    ap.add_argument("--groups", required=True)
    ap.add_argument("--frames", type=int, default=10)
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--seed", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--limit", type=int, default=0,
                    help="at most this many sampled bits or words per group (0: all)")
    ap.add_argument("--report", required=True)
    ap.add_argument("plusargs", nargs="*")
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    base = ["+test=top_seu", "+verilator+coverage+file+/dev/null"] + args.plusargs

    kinds = {}
    for line in open(args.targets):
        if line.startswith("#") or not line.strip():
            continue
        f = line.rstrip("\n").split("\t")
        kinds[int(f[0])] = (f[2], int(f[5]), f[6])
    nff = {}
    for line in open(args.groups):
        if line.startswith("#") or not line.strip():
            continue
        g, _, ff, ar = line.split()[:4]
        nff[g] = (int(ff), int(ar))

    rc, out = run_sim(args.bin, base + ["+seu_golden"], f"{args.out}/golden.log", args.timeout)
    m = re.search(r"^SEU_GOLDEN cycles=(\d+) class=(\w+)", out, re.M)
    if rc != 0 or not m or m.group(2) != "CLS_PASS":
        print(f"seu: golden run failed (status {rc}), see {args.out}/golden.log")
        return 1
    length = int(m.group(1))
    frame_len = length // args.frames
    print(f"seu: golden run {length} cycles, {args.frames} frames of {frame_len} cycles")

    rows = []
    for line in open(args.sample):
        if line.startswith("#") or not line.strip():
            continue
        g, t, b, w = line.split()
        rows.append((g, int(t), int(b), int(w)))
    if args.limit:
        kept = {}
        rows = [r for r in rows if kept.setdefault(r[0], []).append(r) or
                len(kept[r[0]]) <= args.limit]
    rng = random.Random(args.seed)
    jobs = []
    for k, (g, t, b, w) in enumerate(rows):
        frames = range(args.frames) if g != "array" else [rng.randrange(args.frames)]
        for f in frames:
            cyc = f * frame_len + rng.randrange(max(1, frame_len))
            jobs.append((k, g, t, b, w, f, cyc))

    def one(job):
        k, g, t, b, w, f, cyc = job
        plus = base + [f"+seu_target={t}", f"+seu_bit={b}", f"+seu_word={w}", f"+seu_group={g}",
                       f"+seu_frame={f}", f"+seu_cycle={cyc}", f"+seu_run_cycles={length}"]
        rc, out = run_sim(args.bin, plus, f"{args.out}/inj_{k}_{f}.log", args.timeout)
        m = re.search(r"^SEU_RESULT .*$", out, re.M)
        return job, rc, (parse_kv(m.group(0)) if m else None)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        for n, res in enumerate(ex.map(one, jobs), 1):
            results.append(res)
            if n % 50 == 0 or n == len(jobs):
                print(f"seu: {n}/{len(jobs)} injections run", flush=True)

    lines = []
    fail = False
    unclassified = [r for r in results if r[2] is None]
    lines.append(f"SEU campaign: golden run {length} cycles, m = {args.frames} frames, "
                 f"{len(jobs)} injections, {len(unclassified)} unclassified")
    if unclassified:
        fail = True
        for job, rc, _ in unclassified[:20]:
            lines.append(f"  unclassified: bit {job[:5]} frame {job[5]} status {rc}")
    for g in GROUPS:
        bits = {}
        for job, rc, kv in results:
            if job[1] != g or kv is None:
                continue
            cls = kv["class"]
            before = cls != "CLS_PASS"
            after = cls in ("CLS_NOT_RECOVERED", "CLS_HANG")
            e = bits.setdefault(job[0], {"before": 0, "after": 0, "n": 0, "novoter": 0})
            e["n"] += 1
            e["before"] += before
            e["after"] += after
            if g == "ctrl" and int(kv["voter"]) == 0:
                e["novoter"] += 1
        n = len(bits)
        inj = sum(e["n"] for e in bits.values())
        ff, _ = nff.get(g, (0, 0))
        lines.append(f"group {g}: N_FF {ff}, {n} sampled bits, {inj} injections")
        if g == "ctrl":
            pe = [e["before"] / args.frames for e in bits.values()]
            est, lo, hi = interval(pe)
            nv = sum(e["novoter"] for e in bits.values())
            lines.append(f"  P_FAIL {est:.5f} (95 % interval {lo:.5f} .. {hi:.5f}); "
                         f"result changes {sum(e['before'] for e in bits.values())}; "
                         f"upsets not counted by the voter {nv}")
            if est != 0 or nv != 0:
                fail = True
        else:
            for tag in ("before", "after"):
                pe = [e[tag] / args.frames for e in bits.values()]
                est, lo, hi = interval(pe)
                lines.append(f"  P_FAIL {tag} recovery {est:.5f} (95 % interval {lo:.5f} .. "
                             f"{hi:.5f})")
        counts = {}
        for job, rc, kv in results:
            if job[1] == g and kv is not None:
                counts[kv["class"]] = counts.get(kv["class"], 0) + 1
        lines.append("  classes: " + ", ".join(f"{c} {v}" for c, v in sorted(counts.items())))
    arr = {}
    for job, rc, kv in results:
        if job[1] != "array" or kv is None:
            continue
        src = SOURCES.get(kinds.get(job[2], ("", -1, ""))[1], "?")
        a = arr.setdefault(src, {"logged": 0, "not_read": 0, "not_logged": 0})
        a[kv["array"]] = a.get(kv["array"], 0) + 1
        if kv["array"] == "not_logged":
            fail = True
    for src, a in sorted(arr.items()):
        lines.append(f"array {src}: logged {a['logged']}, not read {a['not_read']}, "
                     f"not logged {a['not_logged']}")
    lines.append("SEU campaign " + ("FAILED" if fail else "PASSED"))
    with open(args.report, "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
