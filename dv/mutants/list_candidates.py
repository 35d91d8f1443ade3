#!/usr/bin/env python3
"""Candidate lines of the mutation check: the logic statements of rtl/.

Prints one line per candidate, tab-separated: unit folder, class (control or datapath), file
(relative to the repository), line number, and the line's text without its indentation.

A candidate is a line of a module (or of a package function) that holds an assignment, a
condition (if, else if, case selector), a case item or the continuation of one of these. Not
candidates: comments, the file header, declarations (ports, parameters, signals, types),
packages' type definitions and constants, instance connections, generate conditions and loops,
begin/end lines, assertions and the simulation-only checkers between `ifndef SYNTHESIS and
`endif, the ASAP7 macro branch (not simulated), and rtl/pkg/idscp_cfg_pkg.sv (configuration
values and their elaboration checks). A line must be unique in its file (the table finds a line
by its text when the file has moved).

Class: a statement whose target (the assigned name, or the names of a condition or of a case
selector) contains one of the control words below (FSM state, handshakes, valid/ready,
counters, arbitration, hazards, enables) is control; every other statement is datapath (ALU,
address, ECC, data alignment, muxes).

Usage: python3 dv/mutants/list_candidates.py [rtl]
"""

import collections
import os
import re
import sys

CONTROL_WORDS = {
    'state', 'st', 'fsm', 'next', 'nxt', 'valid', 'vld', 'ready', 'rdy', 'req', 'gnt', 'grant',
    'ack', 'busy', 'cnt', 'count', 'counter', 'ctr', 'stall', 'flush', 'kill', 'hazard', 'ptr',
    'full', 'empty', 'pend', 'pending', 'credit', 'credits', 'hold', 'fire', 'push', 'pop', 'done',
    'start', 'stop', 'run', 'halt', 'lock', 'wait', 'arb', 'owner', 'turn', 'last', 'first',
    'outstanding', 'inflight', 'idle', 'active', 'en', 'enable', 'we', 're', 'retry', 'replay',
    'timeout', 'starve', 'issue', 'retire', 'commit', 'redirect', 'advance', 'accept', 'hit',
    'miss', 'bypass', 'fwd', 'forward', 'block', 'blocked', 'go', 'step', 'resume', 'claim',
    'complete', 'seq', 'phase', 'beat', 'beats', 'level', 'head', 'tail', 'occ', 'avail', 'free',
    'alloc', 'release', 'cancel', 'abort', 'rst', 'reset', 'init', 'mode', 'timed', 'expired',
    'act', 'started', 'issued', 'sent', 'quiesce', 'quiesced', 'drain', 'drained', 'take',
    'stalled', 'wake', 'wfi', 'event'
}

SKIP_FILES = {'rtl/pkg/idscp_cfg_pkg.sv'}

DECL_WORDS = {
    'logic', 'wire', 'reg', 'bit', 'byte', 'int', 'integer', 'shortint', 'longint', 'localparam',
    'parameter', 'typedef', 'input', 'output', 'inout', 'genvar', 'module', 'endmodule',
    'package', 'endpackage', 'import', 'export', 'function', 'endfunction', 'task', 'endtask',
    'struct', 'enum', 'union', 'interface', 'endinterface', 'modport', 'automatic', 'static',
    'const', 'var', 'initial', 'final', 'property', 'endproperty', 'sequence', 'endsequence',
    'generate', 'endgenerate', 'string', 'real', 'type', 'signed', 'unsigned'
}

KEYWORDS = DECL_WORDS | {
    'assign', 'always', 'always_comb', 'always_ff', 'always_latch', 'if', 'else', 'case',
    'casez', 'casex', 'unique', 'unique0', 'priority', 'endcase', 'begin', 'end', 'for',
    'foreach', 'while', 'do', 'return', 'default', 'assert', 'assume', 'cover', 'posedge',
    'negedge', 'or', 'and', 'not'
}

STRUCTURAL = re.compile(
    r'^(end\b.*|else\s*(begin)?(\s*:\s*\w+)?|begin(\s*:\s*\w+)?|'
    r'always_comb(\s+begin)?(\s*:\s*\w+)?|always_latch.*|always_ff\b.*|always\s*@.*|'
    r'default\s*:\s*(begin)?(\s*:\s*\w+)?|for\s*\(.*|foreach\b.*|initial\b.*|final\b.*)$')
ASSERTION = re.compile(r'\b(assert|assume|cover|\$error|\$fatal|\$warning|\$display)\b')
DECL_TYPE = re.compile(r'^(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*'
                       r'(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$')
INSTANCE = re.compile(r'^(\w+)\s*(#\s*\(|\w+\s*(\[[^\]]*\])?\s*\()')
LABEL_ONLY = re.compile(r'^\w+\s*:$')
IDENT = re.compile(r'[A-Za-z_]\w*')


def strip_comment(line, in_block):
    """Remove // and /* */ comments; return (code, still_in_block_comment)."""
    out = []
    i = 0
    in_str = False
    while i < len(line):
        if in_block:
            j = line.find('*/', i)
            if j < 0:
                return ''.join(out), True
            i = j + 2
            in_block = False
            continue
        c = line[i]
        if in_str:
            out.append(c)
            if c == '"':
                in_str = False
            i += 1
            continue
        if c == '"':
            in_str = True
            out.append(c)
            i += 1
            continue
        if line.startswith('//', i):
            break
        if line.startswith('/*', i):
            in_block = True
            i += 2
            continue
        out.append(c)
        i += 1
    return ''.join(out), in_block


def paren_delta(code):
    return code.count('(') - code.count(')')


def top_level_colon(code):
    """Index of a case-item colon (not '::', not in brackets, not after '?' or '='), or -1."""
    depth = 0
    i = 0
    while i < len(code):
        c = code[i]
        if c in '([{':
            depth += 1
        elif c in ')]}':
            depth -= 1
        elif c in '?=':
            return -1
        elif c == ':' and depth == 0:
            if code.startswith('::', i):
                i += 2
                continue
            if i > 0 and code[i - 1] == ':':
                i += 1
                continue
            return i
        i += 1
    return -1


def words_of(text):
    words = set()
    for ident in IDENT.findall(text):
        if ident in KEYWORDS:
            continue
        for part in ident.lower().split('_'):
            if part:
                words.add(part)
    return words


def assign_target(code):
    """Assigned name of a statement (assign x = ..., x <= ..., x = ...), or None."""
    m = re.match(r'^(assign\s+)?([\w\.\[\]\s:\'+\-{},]+?)\s*(<=|=)(?!=)', code)
    if not m:
        return None
    target = m.group(2)
    if IDENT.match(target.strip()) and target.strip().split()[0] in ('if', 'return', 'case'):
        return None
    # The last field of a struct member, else the base name; indices are not part of it.
    target = re.sub(r'\[[^\]]*\]', '', target)
    return target.split('.')[-1] if '.' in target else target


def classify(text):
    return 'control' if words_of(text) & CONTROL_WORDS else 'datapath'


def scan_file(path):
    with open(path, encoding='utf-8') as f:
        lines = f.read().split('\n')
    in_block = False
    # One (skip, simulation-only) pair per open `ifdef/`ifndef: skip is True while the branch
    # holds no candidates.
    skip_stack = []
    macro_depth = 0  # open parentheses of a macro call spanning lines
    skip_depth = 0  # open parentheses of a skipped construct (instance, module header)
    skip_until_semicolon = False  # typedef, declarations spanning lines
    brace_depth = 0  # open braces of a skipped typedef
    in_module_header = False
    in_function = False
    is_package = False
    case_selectors = []
    stmt_class = None  # class of the statement a continuation line belongs to
    out = []
    for number, raw in enumerate(lines, start=1):
        code, in_block = strip_comment(raw, in_block)
        code = code.strip()
        if not code:
            continue
        # Preprocessor.
        m = re.match(r'^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)', code)
        if m:
            kind, name = m.group(1), m.group(2)
            if kind in ('ifdef', 'ifndef'):
                skip = (kind == 'ifndef' and name == 'SYNTHESIS') or \
                       (kind == 'ifdef' and name == 'IDSCP_ASAP7_MACROS')
                skip_stack.append((skip, kind == 'ifndef' and name == 'SYNTHESIS'))
            elif kind == 'else' and skip_stack:
                # The other branch of the ASAP7 macro choice is simulated; the other branch of a
                # simulation-only block is synthesis-only.
                skip_stack[-1] = (skip_stack[-1][1], skip_stack[-1][1])
            elif kind == 'endif' and skip_stack:
                skip_stack.pop()
            continue
        if any(skip for skip, _ in skip_stack):
            continue
        if macro_depth > 0:
            macro_depth += paren_delta(code)
            continue
        if code.startswith('`'):
            macro_depth = max(0, paren_delta(code))
            continue
        if skip_depth > 0:
            skip_depth += paren_delta(code)
            if skip_depth <= 0:
                skip_depth = 0
                in_module_header = False
            continue
        if skip_until_semicolon:
            brace_depth += code.count('{') - code.count('}')
            if code.endswith(';') and brace_depth <= 0:
                skip_until_semicolon = False
            continue
        first = IDENT.match(code)
        first_word = first.group(0) if first else ''
        if first_word == 'package':
            is_package = True
            continue
        if first_word == 'module':
            in_module_header = True
            skip_depth = max(0, paren_delta(code))
            # "module x #(" opens the parameter list; the port list follows.
            if skip_depth == 0 and not code.endswith(';'):
                skip_depth = 1 if '(' in code else 0
            continue
        if in_module_header:
            # Between the parameter list and the port list: ") (".
            skip_depth = max(0, paren_delta(code))
            if code.endswith(');') and skip_depth == 0:
                in_module_header = False
            continue
        if first_word in ('function', 'task'):
            in_function = True
            stmt_class = None
            continue
        if first_word in ('endfunction', 'endtask'):
            in_function = False
            continue
        if is_package and not in_function:
            continue
        if first_word in ('typedef', 'localparam', 'parameter') or \
                (first_word in DECL_WORDS and not code.endswith(';')):
            brace_depth = code.count('{') - code.count('}')
            if not code.endswith(';') or brace_depth > 0:
                skip_until_semicolon = True
            stmt_class = None
            continue
        if first_word in DECL_WORDS or DECL_TYPE.match(code):
            stmt_class = None
            continue
        if ASSERTION.search(code) or LABEL_ONLY.match(code):
            stmt_class = None
            continue
        if code.startswith('.') or code.startswith(')') and paren_delta(code) < 0 and \
                stmt_class is None:
            continue
        if first_word and first_word not in KEYWORDS and INSTANCE.match(code) and \
                not re.match(r'^[\w\.\[\]]+\s*(<=|=)', code):
            skip_depth = max(0, paren_delta(code))
            if skip_depth == 0 and code.endswith('#('):
                skip_depth = 1
            stmt_class = None
            continue
        if re.match(r'^(unique0?\s+|priority\s+)?case[zx]?\s*\(', code):
            sel = re.sub(r'^(unique0?\s+|priority\s+)?case[zx]?\s*', '', code)
            case_selectors.append(classify(sel))
            out.append((classify(sel), number, code))
            stmt_class = None
            continue
        if code.startswith('endcase'):
            if case_selectors:
                case_selectors.pop()
            stmt_class = None
            continue
        if STRUCTURAL.match(code):
            stmt_class = None
            continue
        # Generate conditions (labelled blocks): structure, not logic.
        if re.match(r'^(end\s+)?(else\s+)?if\b', code) and re.search(r'begin\s*:\s*\w+$', code):
            stmt_class = None
            continue
        if not IDENT.search(code):
            continue
        cls = None
        if stmt_class is not None:
            cls = stmt_class  # continuation of a statement
        else:
            body = code
            cond = ''
            m = re.match(r'^(end\s+)?(else\s+)?if\s*(\(.*)$', code)
            if m:
                cond = m.group(3)
                body = ''
            elif case_selectors and top_level_colon(code) >= 0:
                idx = top_level_colon(code)
                label, body = code[:idx], code[idx + 1:].strip()
                if body in ('', 'begin') or body.startswith('begin'):
                    cls = case_selectors[-1] if not (words_of(label) & CONTROL_WORDS) \
                        else 'control'
                    body = ''
            elif code.startswith('else '):
                body = code[5:].strip()
            if cls is None:
                target = assign_target(body) if body else None
                if body.startswith('return'):
                    target = body
                names = (target or '') + ' ' + cond
                if not names.strip():
                    names = body
                cls = classify(names)
        out.append((cls, number, code))
        ends = code.endswith(';') or re.search(r'\bbegin(\s*:\s*\w+)?$', code) or \
            code.endswith(':')
        stmt_class = None if ends else cls
    counts = collections.Counter(text for _, _, text in out)
    return [(c, n, t) for c, n, t in out if counts[t] == 1 and
            sum(line.count(t) for line in lines) == 1]


def main():
    root = sys.argv[1] if len(sys.argv) > 1 else 'rtl'
    for unit in sorted(os.listdir(root)):
        folder = os.path.join(root, unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith('.sv'):
                continue
            rel = os.path.join(root, unit, name)
            if rel in SKIP_FILES:
                continue
            for cls, number, text in scan_file(rel):
                print(f'{unit}\t{cls}\t{rel}\t{number}\t{text}')


if __name__ == '__main__':
    main()
