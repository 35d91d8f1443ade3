#!/usr/bin/env python3
"""Runner of the mutation check (make mutants).

The table dv/mutants/mutants.tsv lists deliberate one-line faults of the RTL. For each entry the
runner copies the tree needed to build into build/mutants/<id>/tree, applies the fault to the
copy (never to the repository), and runs the named test in the named configuration there with
the Makefile's own rules (its build folder is inside the copy). Results:

  KILLED      the test failed with a failure message (a mismatch, an assertion, $fatal, or the
              testbench's cycle watchdog)
  SURVIVED    the test passed
  EQUIVALENT  the entry is marked equivalent and its eqy proof passes
  ERROR       build error, wall-clock time-out, stale table line, or a failure without a
              failure message (a crash); never a kill

Commands (run from the repository root):
  ids                      the entry ids
  tests                    the test ids <test>.<config> the entries name
  check                    every entry's old text is found (on its line or once in its file)
  baseline <test ids>      each test passed on the unmutated RTL (build/unit/<t>_<c>/result)
  run <id>                 one entry; writes build/mutants/<id>/status
  try <id> <test>.<config> one entry against another test (to find the smallest test that kills
                           it); writes build/mutants/<id>.<test>.<config>/status
  summary                  table of results; exits 1 unless every entry is KILLED, EQUIVALENT
                           or one of at most two waived survivors
"""

import os
import re
import shutil
import subprocess
import sys

TABLE = 'dv/mutants/mutants.tsv'
OUT = 'build/mutants'
COLUMNS = ['id', 'file', 'line', 'class', 'test', 'config', 'old', 'new', 'comment']
CONFIGS = ('bringup_min', 'server_main')
CLASSES = ('control', 'datapath')
# What a test build needs from the repository (the Makefile includes syn/synth.mk).
COPY_ITEMS = ['Makefile', 'rtl', 'dv', 'lint', 'sw', 'syn', '.verible-format']
MAX_WAIVED = 2
EQUIVALENT = 'equivalent'
# Output of a failing test: the testbenches' verdict, Verilator's assertion and $fatal/$error
# reports.
FAIL_MESSAGE = re.compile(r'TEST FAILED|^%Error|^%Fatal|[Aa]ssertion .*failed', re.M)


def fail(msg):
    print(f'mutants: {msg}')
    sys.exit(1)


def load_table(path=TABLE):
    entries = []
    seen = set()
    with open(path, encoding='utf-8') as f:
        for number, line in enumerate(f, start=1):
            line = line.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            cols = line.split('\t')
            if cols[0] == 'id':
                if cols != COLUMNS:
                    fail(f'{path}:{number}: header must be {" ".join(COLUMNS)}')
                continue
            if len(cols) == len(COLUMNS) - 1:
                cols.append('')  # empty comment
            if len(cols) != len(COLUMNS):
                fail(f'{path}:{number}: {len(cols)} columns, expected {len(COLUMNS)}')
            e = dict(zip(COLUMNS, cols))
            e['path'] = os.path.join('rtl', e['file'])
            if e['id'] in seen:
                fail(f'{path}:{number}: duplicate id {e["id"]}')
            seen.add(e['id'])
            if not e['line'].isdigit():
                fail(f'{path}:{number}: line must be a number')
            e['line'] = int(e['line'])
            if e['class'] not in CLASSES:
                fail(f'{path}:{number}: class must be one of {CLASSES}')
            if e['config'] not in CONFIGS:
                fail(f'{path}:{number}: config must be one of {CONFIGS}')
            if e['old'] == e['new']:
                fail(f'{path}:{number}: old and new text are the same')
            if e['test'] != EQUIVALENT and not os.path.isdir(f'dv/unit/{e["test"]}'):
                fail(f'{path}:{number}: no test dv/unit/{e["test"]}')
            e['waived'] = e['comment'].startswith('WAIVED')
            entries.append(e)
    if not entries:
        fail(f'{path}: no entries')
    return entries


def entry(entries, ident):
    for e in entries:
        if e['id'] == ident:
            return e
    fail(f'no entry {ident} in {TABLE}')
    return None


def test_id(e):
    return f'{e["test"]}.{e["config"]}'


def locate(e, root='.'):
    """Line index (0-based) of the entry's old text, and a note; raise ValueError if stale."""
    path = os.path.join(root, e['path'])
    if not os.path.isfile(path):
        raise ValueError(f'{e["path"]} does not exist')
    with open(path, encoding='utf-8') as f:
        lines = f.read().split('\n')
    n = e['line'] - 1
    if 0 <= n < len(lines) and lines[n].count(e['old']) == 1:
        return lines, n, f'line {e["line"]}'
    hits = [i for i, text in enumerate(lines) if e['old'] in text]
    total = sum(text.count(e['old']) for text in lines)
    if total == 1:
        return lines, hits[0], f'moved from line {e["line"]} to line {hits[0] + 1}'
    if total == 0:
        raise ValueError(f'{e["path"]}: old text not found (stale table)')
    raise ValueError(f'{e["path"]}: old text found {total} times (stale table)')


def cmd_check(entries):
    bad = 0
    for e in entries:
        try:
            _, _, note = locate(e)
            print(f'{e["id"]}: {e["path"]} {note}')
        except ValueError as err:
            print(f'{e["id"]}: ERROR {err}')
            bad += 1
    if bad:
        fail(f'{bad} stale entries in {TABLE}')
    print(f'mutants: {len(entries)} entries found')


def cmd_baseline(entries, ids):
    bad = 0
    for t in ids:
        unit, cfg = t.split('.')
        result = f'build/unit/{unit}_{cfg}/result'
        text = open(result).read().strip() if os.path.isfile(result) else 'no result'
        print(f'baseline: {text}')
        if not text.startswith('PASS'):
            bad += 1
    if bad:
        fail(f'{bad} of the named tests fail on the unmutated RTL; a kill would mean nothing')


def write_status(d, e, status, detail):
    with open(os.path.join(d, 'status'), 'w') as f:
        f.write(f'{e["id"]}\t{status}\t{detail}\n')
    print(f'mutant {e["id"]}: {status} ({detail})')


def classify(result_text, run_log):
    if result_text.startswith('PASS'):
        return 'SURVIVED', 'test passed'
    m = re.search(r'\((.*)\)', result_text)
    reason = m.group(1) if m else result_text
    if 'build failed' in reason or 'program build' in reason:
        return 'ERROR', reason
    if reason == 'exit status 124':
        return 'ERROR', 'wall-clock time-out of the test run'
    log = open(run_log, errors='replace').read() if os.path.isfile(run_log) else ''
    hit = FAIL_MESSAGE.search(log)
    if hit:
        line = log[hit.start():].split('\n', 1)[0].strip()
        return 'KILLED', f'{reason}: {line[:120]}'
    return 'ERROR', f'{reason} without a failure message'


def clean_env():
    env = dict(os.environ)
    for k in ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL', 'MAKEOVERRIDES'):
        env.pop(k, None)
    return env


def copy_tree(tree, with_programs):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for item in COPY_ITEMS:
        if os.path.exists(item):
            subprocess.run(['cp', '-a', item, os.path.join(tree, item)], check=True)
    if with_programs and os.path.isdir('build/sw'):
        os.makedirs(os.path.join(tree, 'build'), exist_ok=True)
        subprocess.run(['cp', '-a', 'build/sw', os.path.join(tree, 'build', 'sw')], check=True)


def apply_fault(e, tree):
    lines, n, note = locate(e, tree)
    lines[n] = lines[n].replace(e['old'], e['new'], 1)
    with open(os.path.join(tree, e['path']), 'w', encoding='utf-8') as f:
        f.write('\n'.join(lines))
    return n, note


def cmd_run(entries, ident, other=None):
    e = dict(entry(entries, ident))
    d = os.path.join(OUT, e['id'])
    if other:
        e['test'], e['config'] = other.split('.')
        d = os.path.join(OUT, f'{e["id"]}.{other}')
    os.makedirs(d, exist_ok=True)
    for name in ('status', 'make.log', 'mutant.diff'):
        if os.path.exists(os.path.join(d, name)):
            os.remove(os.path.join(d, name))
    tree = os.path.join(d, 'tree')
    unit = e['test']
    with_programs = unit != EQUIVALENT and os.path.isfile(f'dv/unit/{unit}/programs')
    try:
        copy_tree(tree, with_programs)
        n, note = apply_fault(e, tree)
    except (ValueError, OSError, subprocess.CalledProcessError) as err:
        write_status(d, e, 'ERROR', str(err))
        return
    with open(os.path.join(d, 'mutant.diff'), 'w') as f:
        subprocess.run(['diff', '-u', e['path'], os.path.join(tree, e['path'])], stdout=f)
    if unit == EQUIVALENT:
        run_proof(e, d, tree, note)
        return
    jobs = os.environ.get('MUTANT_BUILD_JOBS', '2')
    verilator = os.environ.get('VERILATOR', 'verilator')
    args = ['make', '-C', tree, '--no-print-directory', f'test.{test_id(e)}',
            f'VERILATOR={verilator} --build-jobs {jobs} --verilate-jobs 1']
    for var in ('BUILD_TIMEOUT', 'TEST_TIMEOUT', 'SEED'):
        if os.environ.get(var):
            args.append(f'{var}={os.environ[var]}')
    if with_programs:
        args.append(f'SPIKE={os.path.abspath("build/venv/bin/spike")}')
    with open(os.path.join(d, 'make.log'), 'w') as log:
        subprocess.run(args, stdout=log, stderr=subprocess.STDOUT, env=clean_env())
    unit_dir = os.path.join(tree, 'build', 'unit', f'{unit}_{e["config"]}')
    result = os.path.join(unit_dir, 'result')
    if not os.path.isfile(result):
        write_status(d, e, 'ERROR', 'the test left no result')
        return
    status, detail = classify(open(result).read().strip(), os.path.join(unit_dir, 'run.log'))
    write_status(d, e, status, f'{note}; {detail}')
    if os.environ.get('MUTANT_KEEP') != '1':
        # Keep the logs; the objects and the program copy are large.
        for sub in (os.path.join(tree, 'build', 'sw'), os.path.join(tree, 'build', 'bench')):
            shutil.rmtree(sub, ignore_errors=True)
        for root, dirs, _ in os.walk(os.path.join(tree, 'build')):
            if 'obj' in dirs:
                shutil.rmtree(os.path.join(root, 'obj'), ignore_errors=True)
                dirs.remove('obj')


def write_file_list(lists, root, path):
    """Command file for read_slang: the RTL lists' entries with absolute paths under root."""
    with open(path, 'w') as out:
        for lst in lists:
            with open(os.path.join(root, lst)) as f:
                for line in f:
                    line = line.split('#', 1)[0].strip()
                    if line.startswith('+incdir+'):
                        out.write(f'+incdir+{os.path.abspath(os.path.join(root, line[8:]))}\n')
                    elif line:
                        out.write(os.path.abspath(os.path.join(root, line)) + '\n')


def run_proof(e, d, tree, note):
    """Equivalence of the mutated design with the original: dv/mutants/eqy/<id>.eqy.

    The proof reads the RTL lists named on its "# rtl_lists:" line: @GOLD_F@ stands for a
    command file of the repository's files, @GATE_F@ for the same files in the mutated copy."""
    proof = f'dv/mutants/eqy/{e["id"]}.eqy'
    if not os.path.isfile(proof):
        write_status(d, e, 'ERROR', f'{proof} missing')
        return
    text = open(proof).read()
    m = re.search(r'^# rtl_lists:(.*)$', text, re.M)
    if not m:
        write_status(d, e, 'ERROR', f'{proof}: no "# rtl_lists:" line')
        return
    work = os.path.join(d, 'eqy')
    os.makedirs(work, exist_ok=True)
    lists = m.group(1).split()
    gold_f = os.path.abspath(os.path.join(work, 'gold.f'))
    gate_f = os.path.abspath(os.path.join(work, 'gate.f'))
    write_file_list(lists, '.', gold_f)
    write_file_list(lists, tree, gate_f)
    text = text.replace('@GOLD_F@', gold_f).replace('@GATE_F@', gate_f)
    cfg = os.path.join(work, f'{e["id"]}.eqy')
    with open(cfg, 'w') as f:
        f.write(text)
    out = os.path.join(work, 'run')
    shutil.rmtree(out, ignore_errors=True)
    jobs = os.environ.get('MUTANT_BUILD_JOBS', '2')
    with open(os.path.join(d, 'make.log'), 'w') as log:
        rc = subprocess.run(['eqy', '-f', '-j', jobs, '-d', out, cfg], stdout=log,
                            stderr=subprocess.STDOUT, env=clean_env()).returncode
    if rc == 0:
        write_status(d, e, 'EQUIVALENT', f'{note}; eqy proof {proof} passed')
    else:
        write_status(d, e, 'SURVIVED', f'{note}; eqy proof {proof} failed (rc {rc})')


def cmd_summary(entries):
    counts = {'KILLED': 0, 'SURVIVED': 0, 'WAIVED': 0, 'EQUIVALENT': 0, 'ERROR': 0}
    print(f'==== mutants ({OUT}/<id>/status)')
    for e in entries:
        path = os.path.join(OUT, e['id'], 'status')
        if os.path.isfile(path):
            _, status, detail = open(path).read().rstrip('\n').split('\t', 2)
        else:
            status, detail = 'ERROR', 'no status (not run)'
        shown = status
        if status == 'SURVIVED' and e['waived']:
            shown = 'WAIVED'
        counts[shown] += 1
        where = e['test'] if e['test'] == EQUIVALENT else test_id(e)
        print(f'{e["id"]} {shown:<10} {e["class"]:<8} {where:<24} {e["file"]}: {detail}')
    if counts['EQUIVALENT']:
        print(f'mutants: {counts["EQUIVALENT"]} proved equivalent by eqy')
    total = len(entries)
    print(f'mutants: {counts["KILLED"]} killed, {counts["SURVIVED"]} survived, '
          f'{counts["WAIVED"]} waived, {counts["ERROR"]} errors of {total}')
    ok = counts['SURVIVED'] == 0 and counts['ERROR'] == 0 and counts['WAIVED'] <= MAX_WAIVED
    waivers = sum(1 for e in entries if e['waived'])
    if waivers > MAX_WAIVED:
        print(f'mutants: {waivers} waivers in {TABLE}, at most {MAX_WAIVED} allowed')
        ok = False
    sys.exit(0 if ok else 1)


def main():
    if len(sys.argv) < 2:
        fail(__doc__)
    command = sys.argv[1]
    entries = load_table()
    if command == 'ids':
        print(' '.join(e['id'] for e in entries))
    elif command == 'tests':
        print(' '.join(sorted({test_id(e) for e in entries if e['test'] != EQUIVALENT})))
    elif command == 'check':
        cmd_check(entries)
    elif command == 'baseline':
        cmd_baseline(entries, sys.argv[2:])
    elif command == 'run' and len(sys.argv) == 3:
        cmd_run(entries, sys.argv[2])
    elif command == 'try' and len(sys.argv) == 4:
        cmd_run(entries, sys.argv[2], sys.argv[3])
    elif command == 'summary':
        cmd_summary(entries)
    else:
        fail(f'unknown command: {" ".join(sys.argv[1:])}')


if __name__ == '__main__':
    main()
