#!/usr/bin/env python3
"""run_seu.py: campaign runner of the single-event-upset campaign (doc/seu.rst).

Runs the campaign's SEU bench (build/seu/campaign/bench/obj/Vtb, test top_seu) once for the
golden run (through the AXI subordinate, and again through the back door: the run length L of
the workload in clk_core cycles from the boot release, the total length and the back door's boot
parameters), then once per injection: for every sampled flop bit j and every time frame
f = 0..m-1 (frames of L/m cycles) one simulation with one upset at a seeded uniform cycle of
frame f; for every sampled array word one simulation in one seeded frame; every run booted
through the back door (--boot backdoor) or the AXI subordinate (--boot full).

Method (--method): fork (default) runs the injections in batches (--batch injections each): one
simulation of the golden run per batch, copied (fork) at the cycle of each of its injections; the
copy performs the upset and goes on as that injection's run, so the workload before the upset is
simulated once per batch instead of once per injection (the bench's batch mode, doc/seu.rst).
At most --jobs copies run at a time. fresh runs each injection in a simulation of its own from
the reset, --jobs at a time. Both give the same runs (--compare of a run folder of each).
Early stop (--early-stop 1, default): the golden run records its state hash at checkpoints near
the frame boundaries (checkpoints.txt); an injection run whose state matches the golden run's at
a checkpoint after its upset stops there with the golden run's results (the bench's early stop,
doc/seu.rst). --early-stop 0 runs every injection to its end and fails one that matched a
checkpoint and then ended otherwise.

Resumable: the output folder keeps golden.txt, results.tsv (one line per finished injection, with
the revision it ran on) and logs/. A new run with the same sample continues with the injections
that have no classified result yet (an unclassified one is run again); a folder of another
revision, sample, seed or boot is refused (use a new --out). --report-only writes the report of
the folder without running.

A run is classified when its log has exactly one SEU_RESULT line that parses, a final verdict line
(TEST PASSED, or TEST FAILED with only the campaign's own checks failing: ctrl_result,
ctrl_voter, sup_result, sup_voter, array_logged, array_swept) and no simulator error before it.
A crash, a time-out, an unparsed log, a missing verdict or any other failing check leaves it
unclassified, which fails the campaign.

Report (--report, also printed), per group over the sampled flop bits:
  P_e(j) = m_F(j) / m, m_F(j) = frames in which the upset of bit j caused a failure
  P_FAIL = mean of P_e(j) over the n sampled bits (the estimate of (1/N_FF) sum_j P_e(j)),
  95 % interval: normal interval of the mean of P_e over the bits; when every P_e is 0, the
  exact binomial (Clopper-Pearson) upper bound 1 - 0.025^(1/n) on the fraction of failing bits,
  which bounds P_FAIL.
Failure of a run: ctrl: any class but CLS_PASS (a control-core result change); sup: a broken
supervision rule (the bench's sup field: a result, an EMU event or record, an interrupt edge or a
watchdog time-out or reset request other than the golden run's); other groups, "before
recovery": any class but CLS_PASS; "after recovery": CLS_NOT_RECOVERED or CLS_HANG.
Arrays: per protected array the counts of logged, overwritten (and how many of those are bits of
an invalid line that the line's next fill writes), not_logged and not_read upsets.
Pass (exit status 0): every injection of the sample classified, no control-core upset changed a
result or went uncounted by the voter, no supervision-unit upset broke a supervision rule or (an
upset of a triplicated copy) went without its unit's voter event, no array upset not_logged or
not_read.
--compare DIR compares every field of the result lines of this folder's injections with those
of DIR (the same sample run with the other method or boot) but the method and the boot.
Python 3 standard library only.
"""
import argparse
import concurrent.futures
import fcntl
import hashlib
import math
import os
import random
import re
import resource
import signal
import subprocess
import sys
import threading
import time

GROUPS = ("ctrl", "cmp", "ctq", "sup", "other")
SOURCES = {0: "ITCM", 1: "DTCM", 2: "I-cache", 3: "D-cache", 4: "compute RF"}
ARRAY_CLASSES = ("logged", "overwritten", "not_logged", "not_read")
CAMPAIGN_CHECKS = ("ctrl_result", "ctrl_voter", "sup_result", "sup_voter", "array_logged",
                   "array_swept")
Z95 = 1.959964
RESULT_FIELDS = ("group", "target", "bit", "word", "frame", "cycle", "class", "cc_change",
                 "voter", "restarts", "sweep", "array", "written", "first_check", "checks", "emu",
                 "sup", "sup_voter", "irq", "stop", "work", "cycles", "boot", "method", "path")
# Fields that may differ between two run folders of the same sample (--compare).
COMPARE_SKIP = ("boot", "method")


class CampaignError(Exception):
    """The campaign cannot go on (refused folder, golden run failed)."""


# Simulations running now: a stopped runner (SIGTERM, SIGINT) ends them with itself.
RUNNING = set()
RUNNING_LOCK = threading.Lock()
STOPPING = threading.Event()


def run_sim(binary, args, log, timeout):
    """Runs one simulation; returns (exit status or 'timeout', output text)."""
    p = subprocess.Popen([binary] + args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True, errors="replace", start_new_session=True)
    with RUNNING_LOCK:
        RUNNING.add(p)
    try:
        out, _ = p.communicate(timeout=timeout)
        rc = p.returncode
    except subprocess.TimeoutExpired:
        kill_group(p)
        out, _ = p.communicate()
        rc = "timeout"
    finally:
        with RUNNING_LOCK:
            RUNNING.discard(p)
    with open(log, "w") as f:
        f.write(out or "")
    return rc, out or ""


def kill_group(p):
    """Ends a simulation and the copies it made (its process group)."""
    try:
        os.killpg(p.pid, signal.SIGKILL)
    except OSError:
        p.kill()


def stop(signum, frame):
    """Ends the running simulations; their injections stay to be run (nothing is written)."""
    STOPPING.set()
    with RUNNING_LOCK:
        for p in RUNNING:
            kill_group(p)
    print(f"seu: stopped (signal {signum}); a new run continues", flush=True)
    os._exit(3)


def parse_kv(line):
    return dict(kv.split("=", 1) for kv in line.split()[1:] if "=" in kv)


def verdict_problem(rc, out, allowed):
    """None when the log ends with its verdict and every failing check is one of allowed; else
    the reason."""
    if rc == "timeout":
        return "wall-clock time-out"
    if not isinstance(rc, int) or rc < 0:
        return f"crashed (status {rc})"
    lines = [ln for ln in out.splitlines() if not ln.startswith("- ")]
    idx = [i for i, ln in enumerate(lines) if ln.startswith("TEST PASSED")
           or ln.startswith("TEST FAILED: ")]
    if not idx:
        return f"no final verdict line (status {rc})"
    last = idx[-1]
    tail = lines[last + 1:]
    simulator_end = re.compile(r"^(\[[^]]*\] )?%Fatal: |^%Error: .*Verilog \$stop$"
                               r"|^Aborting\.\.\.$")
    if any(not simulator_end.match(ln) for ln in tail):
        return "output after the final verdict line"
    if lines[last].startswith("TEST PASSED") and rc != 0:
        return f"TEST PASSED with status {rc}"
    if lines[last].startswith("TEST FAILED") and rc != 1:
        return f"TEST FAILED with status {rc}"
    for ln in lines[:last]:
        if re.search(r"%(Error|Fatal|Warning)", ln):
            return "simulator error or assertion: " + ln.strip()[:160]
        m = re.match(r"^\[[^]]*\] ERROR +\S+: check (\w+): ", ln)
        if re.match(r"^\[[^]]*\] ERROR ", ln) and (m is None or m.group(1) not in allowed):
            return "failing check: " + ln.strip()[:160]
    return None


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


def read_tsv_kv(path):
    """Lines of key=value fields separated by tabs."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.rstrip("\n")
            if not line:
                continue
            fields = dict(kv.split("=", 1) for kv in line.split("\t") if "=" in kv)
            if "key" not in fields or "status" not in fields or "revision" not in fields:
                raise CampaignError(f"{path}:{number}: cannot parse '{line[:120]}'")
            rows.append(fields)
    return rows


def read_targets(path):
    kinds = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        f = line.rstrip("\n").split("\t")
        kinds[int(f[0])] = (f[2], int(f[5]), f[6])
    return kinds


def read_groups(path):
    nff = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        g, _, ff, ar = line.split()[:4]
        nff[g] = (int(ff), int(ar))
    return nff


def golden(args, base, plan):
    """The golden run of the folder (kept in golden.txt); returns its fields."""
    path = os.path.join(args.out, "golden.txt")
    if os.path.exists(path):
        fields = dict(kv.split("=", 1) for kv in open(path).read().split())
        for k, v in plan.items():
            if fields.get(k) != v:
                raise CampaignError(
                    f"{args.out} holds a campaign of {k} {fields.get(k)}, this one has {v}: "
                    f"use another SEU_RUN_DIR (--out) or remove the folder")
        return fields
    plus = base + ["+seu_golden"] + (["+seu_boot=full"] if args.boot == "full" else [])
    rc, out = run_sim(args.bin, plus, os.path.join(args.out, "golden.log"), args.timeout)
    problem = verdict_problem(rc, out, ())
    m = re.search(r"^SEU_GOLDEN (.*)$", out, re.M)
    if problem or not m:
        raise CampaignError(f"golden run failed ({problem or 'no SEU_GOLDEN line'}), see "
                            f"{args.out}/golden.log")
    kv = parse_kv("SEU_GOLDEN " + m.group(1))
    if kv.get("class") != "CLS_PASS" or not kv.get("work", "0").isdigit() or \
            int(kv["work"]) == 0:
        raise CampaignError(f"golden run: {m.group(0)}")
    fields = dict(plan)
    for k in ("work", "cycles", "boot_id", "irq"):
        fields[k] = kv[k]
    # The checkpoints of the early stop: the golden run once more, booted as the injections are
    # and in a simulation of its own as they are (+seu_record), which must be the golden run.
    plus = base + (["+seu_boot=full"] if args.boot == "full" else
                   [f"+seu_boot_id={fields['boot_id']}"]) + [
        f"+seu_run_cycles={fields['work']}", f"+seu_total_cycles={fields['cycles']}",
        f"+seu_golden_irq={fields['irq']}", "+seu_record"]
    rc, out = run_sim(args.bin, plus, os.path.join(args.out, "checkpoints.log"), args.timeout)
    problem = verdict_problem(rc, out, ())
    ckpts = [parse_kv("SEU_CHECKPOINT " + m.group(1))
             for m in re.finditer(r"^SEU_CHECKPOINT (.*)$", out, re.M)]
    if problem or not ckpts or \
            any(any(k not in c for k in ("cycle", "hash", "irq")) for c in ckpts):
        raise CampaignError(f"checkpoint run failed ({problem or 'no or unparsed checkpoints'}), "
                            f"see {args.out}/checkpoints.log")
    with open(os.path.join(args.out, "checkpoints.txt"), "w") as f:
        f.write("# cycle hash irq: the golden run's checkpoints (dv/seu/run_seu.py)\n")
        for c in ckpts:
            f.write(f"{c['cycle']} {c['hash']} {c['irq']}\n")
    fields["checkpoints"] = str(len(ckpts))
    with open(path, "w") as f:
        f.write(" ".join(f"{k}={v}" for k, v in fields.items()) + "\n")
    return fields


def plan_jobs(args, length):
    """The injections of the sample: (key, group, target, bit, word, frame, cycle), the groups'
    bits interleaved (a partial campaign covers every group)."""
    rows = []
    for line in open(args.sample):
        if line.startswith("#") or not line.strip():
            continue
        g, t, b, w = line.split()
        rows.append((g, int(t), int(b), int(w)))
    by_group = {}
    for k, r in enumerate(rows):
        by_group.setdefault(r[0], []).append((k, r))
    if args.limit:
        by_group = {g: v[:args.limit] for g, v in by_group.items()}
    frame_len = length // args.frames
    rng = random.Random(args.seed)
    jobs = []
    for k, (g, t, b, w) in enumerate(rows):
        frames = range(args.frames) if g != "array" else [rng.randrange(args.frames)]
        for f in frames:
            cyc = f * frame_len + rng.randrange(max(1, frame_len))
            jobs.append((f"{k}:{f}:{t}:{b}:{w}:{cyc}", g, t, b, w, f, cyc, k))
    kept = {k for v in by_group.values() for k, _ in v}
    jobs = [j for j in jobs if j[7] in kept]
    order = {}
    for g, v in by_group.items():
        for pos, (k, _) in enumerate(v):
            order[k] = (pos, GROUPS.index(g) if g in GROUPS else len(GROUPS))
    jobs.sort(key=lambda j: (order[j[7]], j[5]))
    return [j[:7] for j in jobs]


def report(args, jobs, results, revision):
    kinds = read_targets(args.targets)
    nff = read_groups(args.groups)
    lines = []
    fail = False
    done = {r["key"]: r for r in results if r["status"] == "ok"}
    unclassified = [r for r in results if r["status"] != "ok" and r["key"] not in done]
    missing = [j for j in jobs if j[0] not in done] if jobs is not None else []
    lines.append(f"SEU campaign of revision {revision}: {len(done)} injections classified"
                 + (f" of {len(jobs)}" if jobs is not None else "")
                 + f", {len(unclassified)} unclassified")
    if unclassified:
        fail = True
        for r in unclassified[:20]:
            lines.append(f"  unclassified: injection {r['key']}: {r.get('reason', '?')}")
    if jobs is not None and missing:
        fail = True
        lines.append(f"  incomplete: {len(missing)} injections not run yet")
    for g in GROUPS:
        bits = {}
        counts = {}
        for r in done.values():
            if r["group"] != g:
                continue
            cls = r["class"]
            counts[cls] = counts.get(cls, 0) + 1
            e = bits.setdefault(r["key"].split(":")[0],
                                {"before": 0, "after": 0, "n": 0, "novoter": 0, "sup": 0})
            e["n"] += 1
            e["before"] += cls != "CLS_PASS"
            e["after"] += cls in ("CLS_NOT_RECOVERED", "CLS_HANG")
            if g == "ctrl" and int(r["voter"]) == 0:
                e["novoter"] += 1
            if g == "sup":
                e["sup"] += r["sup"] != "ok"
                e["novoter"] += r["sup_voter"] == "missed"
                for rule in r["sup"].split(","):
                    if rule != "ok":
                        counts[f"rule {rule}"] = counts.get(f"rule {rule}", 0) + 1
        n = len(bits)
        inj = sum(e["n"] for e in bits.values())
        ff, _ = nff.get(g, (0, 0))
        stops = sum(1 for r in done.values() if r["group"] == g and r["stop"] != "-")
        lines.append(f"group {g}: N_FF {ff}, n = {n} sampled bits, {inj} injections ({stops} "
                     "matched the golden run at a checkpoint)")
        if n == 0:
            continue
        if g == "ctrl":
            pe = [e["before"] / args.frames for e in bits.values()]
            est, lo, hi = interval(pe)
            nv = sum(e["novoter"] for e in bits.values())
            changes = sum(e["before"] for e in bits.values())
            lines.append(f"  P_FAIL {est:.5f} (95 % interval {lo:.5f} .. {hi:.5f}); "
                         f"result changes {changes}; upsets not counted by the voter {nv}")
            if changes or nv:
                fail = True
        elif g == "sup":
            pe = [e["sup"] / args.frames for e in bits.values()]
            est, lo, hi = interval(pe)
            nv = sum(e["novoter"] for e in bits.values())
            broken = sum(e["sup"] for e in bits.values())
            lines.append(f"  P_FAIL {est:.5f} (95 % interval {lo:.5f} .. {hi:.5f}); upsets that "
                         f"broke a supervision rule {broken}; copy upsets without a voter event "
                         f"{nv}")
            if broken or nv:
                fail = True
        else:
            for tag in ("before", "after"):
                pe = [e[tag] / args.frames for e in bits.values()]
                est, lo, hi = interval(pe)
                lines.append(f"  P_FAIL {tag} recovery {est:.5f} (95 % interval {lo:.5f} .. "
                             f"{hi:.5f})")
        lines.append("  classes: " + ", ".join(f"{c} {v}" for c, v in sorted(counts.items())))
    arr = {}
    for r in done.values():
        if r["group"] != "array":
            continue
        kind = kinds.get(int(r["target"]), ("", -1, r.get("path", "?")))
        name = f"{SOURCES.get(kind[1], '?')} {kind[2]}"
        a = arr.setdefault(name, {c: 0 for c in ARRAY_CLASSES + ("fill",)})
        if r["array"] not in ARRAY_CLASSES:
            fail = True
            lines.append(f"  injection {r['key']}: unknown array class {r['array']}")
            continue
        a[r["array"]] += 1
        a["fill"] += r["array"] == "overwritten" and r["written"] == "fill"
        if r["array"] in ("not_logged", "not_read"):
            fail = True
    total = sum(sum(a[c] for c in ARRAY_CLASSES) for a in arr.values())
    lines.append(f"arrays: {total} upsets (classes: doc/seu.rst, Classification of an array "
                 "upset); pass: each logged or overwritten")
    for name, a in sorted(arr.items()):
        lines.append(f"  {name}: logged {a['logged']}, overwritten {a['overwritten']} ("
                     f"{a['fill']} in an invalid line, written by its next fill), not_logged "
                     f"{a['not_logged']}, not_read {a['not_read']}")
    cost = os.path.join(args.out, "cost.txt")
    if os.path.exists(cost):
        lines.append("cost (cost.txt, one line per runner invocation):")
        lines.extend("  " + ln.rstrip("\n") for ln in open(cost) if ln.strip())
    lines.append("SEU campaign " + ("FAILED" if fail else "PASSED"))
    with open(args.report, "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if fail else 0


def compare(args, results):
    other = read_tsv_kv(os.path.join(args.compare, "results.tsv"))
    mine = {r["key"]: r for r in results if r["status"] == "ok"}
    theirs = {r["key"]: r for r in other if r["status"] == "ok"}
    common = sorted(set(mine) & set(theirs), key=lambda k: [int(x) for x in k.split(":")])
    fields = [f for f in RESULT_FIELDS if f not in COMPARE_SKIP]
    differ = {k: [f for f in fields if mine[k].get(f) != theirs[k].get(f)] for k in common}
    differ = {k: v for k, v in differ.items() if v}
    groups = sorted({mine[k]["group"] for k in common})
    print(f"compare {args.out} with {args.compare}: {len(common)} injections in both (groups "
          f"{', '.join(groups)}; {len(mine)} and {len(theirs)} classified), {len(differ)} with a "
          f"difference in the fields {', '.join(fields)}")
    for k, v in list(differ.items())[:40]:
        print(f"  {k}: " + ", ".join(f"{f} {mine[k].get(f)} / {theirs[k].get(f)}" for f in v))
    return 1 if differ or not common else 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--bin")
    ap.add_argument("--out", required=True, help="run folder (results, logs, golden run)")
    ap.add_argument("--dir", help="folder of the target list and sample (+seu_dir)")
    ap.add_argument("--sample")
    ap.add_argument("--targets", required=True)
    ap.add_argument("--groups", required=True)
    ap.add_argument("--revision", help="git describe of the tree the bench was built from")
    ap.add_argument("--frames", type=int, default=10)
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--seed", type=int, default=2)
    ap.add_argument("--boot", choices=("backdoor", "full"), default="backdoor")
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--limit", type=int, default=0,
                    help="at most this many sampled bits or words per group (0: all)")
    ap.add_argument("--report", required=True)
    ap.add_argument("--report-only", action="store_true")
    ap.add_argument("--compare", help="run folder of the same sample with the other method or "
                    "boot")
    ap.add_argument("--method", choices=("fork", "fresh"), default="fork")
    ap.add_argument("--batch", type=int, default=100, help="injections per batch (fork)")
    ap.add_argument("--early-stop", type=int, choices=(0, 1), default=1,
                    help="1: stop a run at a checkpoint where it matches the golden run; 0: run "
                    "it to its end and check that it ends as the match says")
    ap.add_argument("plusargs", nargs="*")
    args = ap.parse_args()
    results_path = os.path.join(args.out, "results.tsv")
    try:
        results = read_tsv_kv(results_path)
        if args.report_only or args.compare:
            if not results:
                raise CampaignError(f"no results in {results_path}")
            revs = sorted({r["revision"] for r in results})
            if len(revs) != 1:
                raise CampaignError(f"{results_path} mixes revisions: {', '.join(revs)}")
            if args.compare:
                return compare(args, results)
            return report(args, None, results, revs[0])
        for opt in ("bin", "dir", "sample", "revision"):
            if not getattr(args, opt):
                raise CampaignError(f"--{opt} missing")
        os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
        # One runner per folder (make seu also holds the campaign's lock).
        lock = open(os.path.join(args.out, "lock"), "w")
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except OSError:
            raise CampaignError(f"another runner works in {args.out}")
        revs = {r["revision"] for r in results}
        if revs - {args.revision}:
            raise CampaignError(f"{results_path} holds results of revision "
                                f"{', '.join(sorted(revs - {args.revision}))}, the bench is of "
                                f"{args.revision}: use another SEU_RUN_DIR or remove the folder")
        base = ["+test=top_seu", "+verilator+coverage+file+/dev/null",
                f"+seu_dir={args.dir}"] + args.plusargs
        base_golden = list(base)
        with open(args.sample, "rb") as f:
            sample_hash = hashlib.sha1(f.read()).hexdigest()[:12]
        plan = {"revision": args.revision, "sample": sample_hash,
                "seed": str(args.seed), "frames": str(args.frames), "boot": args.boot,
                "method": args.method, "early_stop": str(args.early_stop)}
        gold = golden(args, base_golden, plan)
        base += [f"+seu_checkpoints={os.path.join(args.out, 'checkpoints.txt')}",
                 f"+seu_early_stop={args.early_stop}"]
        length = int(gold["work"])
        jobs = plan_jobs(args, length)
        done = {r["key"] for r in results if r["status"] == "ok"}
        todo = [j for j in jobs if j[0] not in done]
        print(f"seu: revision {args.revision}, golden run: workload {length} cycles, run "
              f"{gold['cycles']} cycles, {args.frames} frames of {length // args.frames} cycles; "
              f"{len(jobs)} injections, {len(jobs) - len(todo)} done, {len(todo)} to run "
              f"({args.boot} boot)", flush=True)
    except CampaignError as e:
        print(f"seu: {e}")
        return 2

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    boot_args = ["+seu_boot=full"] if args.boot == "full" else \
        [f"+seu_boot_id={gold['boot_id']}"]
    golden_args = [f"+seu_run_cycles={length}", f"+seu_total_cycles={gold['cycles']}",
                   f"+seu_golden_irq={gold['irq']}"]

    def log_of(key):
        return os.path.join(args.out, "logs", f"inj_{key.replace(':', '_')}.log")

    def classify(job, rc, out):
        """The result row of an injection from its simulation's status and output."""
        key, g = job[0], job[1]
        found = re.findall(r"^SEU_RESULT .*$", out, re.M)
        problem = verdict_problem(rc, out, CAMPAIGN_CHECKS)
        kv = parse_kv(found[0]) if len(found) == 1 else {}
        if problem is None and len(found) != 1:
            problem = f"{len(found)} SEU_RESULT lines"
        if problem is None and any(f not in kv for f in RESULT_FIELDS):
            problem = "SEU_RESULT line without " + \
                ", ".join(f for f in RESULT_FIELDS if f not in kv)
        row = {"key": key, "revision": args.revision}
        if problem is None:
            row["status"] = "ok"
            row.update({f: kv[f] for f in RESULT_FIELDS})
        else:
            row.update({"status": "unclassified", "group": g, "reason": problem})
        return row

    def one(job):
        """fresh: one injection in a simulation of its own."""
        key, g, t, b, w, f, cyc = job
        plus = base + boot_args + golden_args + [
            f"+seu_target={t}", f"+seu_bit={b}", f"+seu_word={w}", f"+seu_group={g}",
            f"+seu_frame={f}", f"+seu_cycle={cyc}"]
        rc, out = run_sim(args.bin, plus, log_of(key), args.timeout)
        return [classify(job, rc, out)]

    def batch(number, chunk):
        """fork: the injections of chunk as copies of one golden run (the bench's batch mode)."""
        chunk = sorted(chunk, key=lambda j: j[6])
        path = os.path.join(args.out, f"batch_{number}.txt")
        with open(path, "w") as f:
            for key, g, t, b, w, fr, cyc in chunk:
                f.write(f"{key} {g} {t} {b} {w} {fr} {cyc} {log_of(key)}\n")
        plus = base + boot_args + golden_args + [
            f"+seu_batch={path}", f"+seu_jobs={args.jobs}", f"+seu_job_timeout={args.timeout}"]
        # The batch's wall-clock limit: its copies, jobs at a time, and its own run.
        limit = args.timeout * (2 + (len(chunk) + args.jobs - 1) // args.jobs)
        rc, out = run_sim(args.bin, plus, os.path.join(args.out, f"batch_{number}.log"), limit)
        ends = {m.group(1): int(m.group(2))
                for m in re.finditer(r"^SEU_CHILD key=(\S+) pid=\d+ status=(-?\d+)$", out, re.M)}
        problem = verdict_problem(rc, out, ())
        rows = []
        for job in chunk:
            key = job[0]
            if problem is not None:
                rows.append({"key": key, "revision": args.revision, "status": "unclassified",
                             "group": job[1], "reason": f"batch {number} failed: {problem}"})
                continue
            if key not in ends:
                rows.append({"key": key, "revision": args.revision, "status": "unclassified",
                             "group": job[1], "reason": "no end of its copy recorded"})
                continue
            st = ends[key]
            crc = st if st < 256 else ("timeout" if st == 256 + signal.SIGALRM else -(st - 256))
            try:
                with open(log_of(key), errors="replace") as f:
                    out_j = f.read()
            except OSError:
                out_j = ""
            rows.append(classify(job, crc, out_j))
        return rows

    if args.method == "fork":
        chunks = [todo[i:i + args.batch] for i in range(0, len(todo), args.batch)]
        tasks = [(batch, (n, c)) for n, c in enumerate(chunks)]
        workers = 1
    else:
        tasks = [(one, (j,)) for j in todo]
        workers = args.jobs
    appended = 0
    wall0 = time.monotonic()
    cpu0 = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(results_path, "a") as res, \
            concurrent.futures.ThreadPoolExecutor(max_workers=workers) as ex:
        for fut in concurrent.futures.as_completed([ex.submit(fn, *a) for fn, a in tasks]):
            for row in fut.result():
                # One line per finished injection, written at once (a stopped runner loses none).
                res.write("\t".join(f"{k}={str(v).replace(chr(9), ' ')}" for k, v in row.items())
                          + "\n")
                res.flush()
                os.fsync(res.fileno())
                results.append(row)
                appended += 1
                if appended % 25 == 0 or appended == len(todo):
                    print(f"seu: {appended}/{len(todo)} injections run", flush=True)
    if todo:
        cpu1 = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = (cpu1.ru_utime + cpu1.ru_stime) - (cpu0.ru_utime + cpu0.ru_stime)
        wall = time.monotonic() - wall0
        line = (f"method {args.method}, {len(todo)} injections, jobs {args.jobs}: {wall:.0f} s of "
                f"wall clock, {cpu:.0f} CPU seconds, {cpu / len(todo):.2f} CPU seconds and "
                f"{wall / len(todo):.2f} s of wall clock per injection")
        print(f"seu: {line}", flush=True)
        with open(os.path.join(args.out, "cost.txt"), "a") as f:
            f.write(line + "\n")
    return report(args, jobs, results, args.revision)


if __name__ == "__main__":
    sys.exit(main())
