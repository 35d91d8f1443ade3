#!/usr/bin/env python3
"""gen_seu_targets.py: target list and injector cases of the single-event-upset campaign.

Reads the Yosys JSON netlist of idscp_top (read_slang -D SYNTHESIS, proc, flatten; see
dv/seu/seu.mk) and writes, into the build folder:

  targets.tsv          one line per target variable: index, group, kind, width, depth,
                       EMU source, SystemVerilog path below the DUT instance
  groups.txt           flop bits and array bits per group (the N_FF of each core)
  idscp_seu_cases.svh  the injector's cases (one per target of the samples, selected by its
                       index), included in dv/seu/idscp_seu_injector.sv
  sample_<name>.txt    a fixed-seed sample of (target, bit, word) for a test or the campaign

Targets, from the flop cells ($dff, $adff, $aldff: one cell per driven variable, struct field
or unpacked element, named "$driver$<path>") and the memories of the netlist:

  ff      a whole packed variable: forced to its value with one bit inverted for one clk_core
          cycle, then released (the variable keeps the inverted bit until its next load)
  ffsel   a struct field or an element of a variable (packed or unpacked, which the netlist
          does not tell): the bit is inverted by a hierarchical write (deposit); Verilator
          5.052 restores an unpacked element's pre-force value at its release, so force is
          not used there
  ffmem   a flop array that is not a protected array (FIFO storage, BTB, MSHR): deposit into
          one word
  array   a protected array (TCM, cache tag and data RAMs, compute register files): deposit
          into one word; the EMU must log it when the word is read

Groups: ctrl (u_cc, every idscp_tmr_reg copy), cmp (u_cmp), ctq (u_periph.u_ctq), other.
Python 3 standard library only.
"""
import argparse
import json
import random
import re
import sys

GROUPS = ("ctrl", "cmp", "ctq", "other")
FLOP_CELLS = ("$dff", "$adff", "$aldff", "$dffe", "$adffe")
# Protected arrays: source file of the storage, EMU source (err_src_e) by path.
PROTECTED_SRC = ("idscp_ram_1p.sv", "idscp_ram_1r1w.sv", "idscp_cp_regfile.sv")
EMU_SRC = (
    (re.compile(r"^u_tcm\.u_itcm\."), 0),
    (re.compile(r"^u_tcm\.gen_dtcm_bank"), 1),
    (re.compile(r"^u_cmp\.u_fetch\.u_ic\."), 2),
    (re.compile(r"^u_cmp\.u_dc\."), 3),
    (re.compile(r"\.u_rf\.mem_q$"), 4),
)
# Hold time of a force in ns: from 0.1 ns after a rising clk_core edge to 0.1 ns before the
# next one (clk_core period 2.5 ns).
FORCE_HOLD_NS = 2.3
# TCM words sampled from the start of each lane or bank (4 KB).
TCM_FOOTPRINT_WORDS = 1024


def group_of(path):
    if path.startswith("u_cc."):
        return "ctrl"
    if path.startswith("u_cmp."):
        return "cmp"
    if path.startswith("u_periph.u_ctq."):
        return "ctq"
    return "other"


def emu_src_of(path):
    for rx, src in EMU_SRC:
        if rx.search(path):
            return src
    return -1


def sv_ok(path):
    """Only names that SystemVerilog can reference hierarchically."""
    return re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*(\[\d+\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[\d+\])*)*",
                        path) is not None and "genblk" not in path


def extract(netlist, top):
    mod = netlist["modules"][top]
    bit2net = {}
    for name, net in mod["netnames"].items():
        for i, b in enumerate(net["bits"]):
            if isinstance(b, int):
                bit2net.setdefault(b, []).append((name, i))
    targets = []
    regfiles = {}
    skipped = []
    for cname, cell in sorted(mod["cells"].items()):
        if cell["type"] not in FLOP_CELLS:
            continue
        name = cname[len("$driver$"):] if cname.startswith("$driver$") else cname
        q = cell["connections"]["Q"]
        src = cell["attributes"].get("src", "")
        off = 0
        part = re.fullmatch(r"(.*)\[(\d+):(\d+)\]", name)
        if part:
            # A part of a vector (one cell per slice): inject by bit offset into the vector.
            name, off = part.group(1), int(part.group(3))
        if not sv_ok(name):
            skipped.append(name)
            continue
        m = re.fullmatch(r"(.*\.u_rf\.mem_q)\[(\d+)\]", name)
        if m and "idscp_cp_regfile.sv" in src:
            # Register file of a compute hart: one array of 32 words (x0 has no flops).
            regfiles[m.group(1)] = len(q)
            continue
        cands = [(n, i) for n, i in bit2net.get(q[0], [])
                 if n == name or name.startswith(n + ".") or name.startswith(n + "[")]
        if cands:
            root, _ = max(cands, key=lambda c: len(c[0]))
        else:
            root = None
        if root == name and not part:
            kind = "ff"
        else:
            kind = "ffsel"
        targets.append({"kind": kind, "path": name, "width": len(q), "depth": 1, "src": -1,
                        "off": off})
    for path, width in sorted(regfiles.items()):
        targets.append({"kind": "array", "path": path, "width": width, "depth": 32, "src": 4})
    for name, mem in sorted(mod.get("memories", {}).items()):
        srcfile = mem["attributes"].get("src", "")
        if not sv_ok(name):
            skipped.append(name)
            continue
        kind = "array" if any(s in srcfile for s in PROTECTED_SRC) else "ffmem"
        targets.append({"kind": kind, "path": name, "width": mem["width"], "depth": mem["size"],
                        "src": emu_src_of(name) if kind == "array" else -1})
    for i, t in enumerate(targets):
        t["index"] = i
        t["group"] = group_of(t["path"])
    return targets, skipped


def wrapper_of(path):
    """RAM wrapper instance of an array's storage (the ports that access it)."""
    return path[:-len(".g_flops.mem_q")] if path.endswith(".g_flops.mem_q") else path[:-6]


def write_cases(all_targets, used, fname):
    # Cases only for the targets of the samples: a forceable variable costs simulation speed
    # (Verilator adds a force enable and value to it and to every read of it; with every flop
    # variable of the complex forceable a run was about 4.7 times slower).
    targets = [t for t in all_targets if t["index"] in used]
    maxw = max([t["width"] for t in targets] + [1])
    out = []
    out.append("// idscp_seu_cases.svh: GENERATED by dv/seu/gen_seu_targets.py at build time from")
    out.append("// the Yosys netlist of idscp_top; do not edit. Included in idscp_seu_injector.")
    out.append("// SEU_DUT is the hierarchical name of the DUT instance.")
    out.append(f"// Cases for the {len(targets)} targets of the samples (of {len(all_targets)}).")
    out.append(f"localparam int unsigned SeuNumTargets = {len(all_targets)};")
    out.append(f"localparam int unsigned SeuMaxWidth = {maxw};")
    out.append(f"logic [SeuMaxWidth-1:0] seu_v;")
    out.append("")
    out.append("// Inverts bit b of word w of target t (see the kinds in the generator).")
    out.append("task automatic seu_flip(int unsigned t, int unsigned b, int unsigned w,")
    out.append("                        output bit found);")
    out.append("  found = 1'b1;")
    out.append("  case (t)")
    for t in targets:
        p = "`SEU_DUT." + t["path"]
        w = t["width"]
        i = t["index"]
        if t["kind"] == "ff":
            out.append(f"    {i}: begin")
            out.append("      seu_v = '0;")
            out.append(f"      seu_v[{w-1}:0] = {p};")
            out.append("      seu_v[b] = ~seu_v[b];")
            out.append(f"      force {p} = type({p})'(seu_v[{w-1}:0]);")
            out.append(f"      #{FORCE_HOLD_NS};")
            out.append(f"      release {p};")
            out.append("    end")
        elif t["kind"] == "ffsel" and t.get("off", 0):
            o = t["off"]
            out.append(f"    {i}: {p}[b+{o}] = ~{p}[b+{o}];")
        elif t["kind"] == "ffsel":
            if w == 1:
                out.append(f"    {i}: {p} = ~{p};")
            else:
                out.append(f"    {i}: {p}[b] = ~{p}[b];")
        else:
            if w == 1:
                out.append(f"    {i}: {p}[w] = ~{p}[w];")
            else:
                out.append(f"    {i}: {p}[w][b] = ~{p}[w][b];")
    out.append("    default: found = 1'b0;")
    out.append("  endcase")
    out.append("endtask")
    out.append("")
    out.append("// Accesses of word w of protected array t at the coming clock edge, sampled at")
    out.append("// the falling edge (the ports are stable then): rd = a read, wr = a write.")
    out.append("function automatic void seu_access(int unsigned t, int unsigned w, output bit rd,")
    out.append("                                   output bit wr);")
    out.append("  rd = 1'b0;")
    out.append("  wr = 1'b0;")
    out.append("  case (t)")
    for t in targets:
        if t["kind"] != "array":
            continue
        wp = "`SEU_DUT." + wrapper_of(t["path"])
        i = t["index"]
        if t["path"].endswith(".u_rf.mem_q"):
            # A register is read when an instruction of its hart issues with the register as an
            # enabled, not bypassed source: the issue stage checks the parity exactly then
            # (idscp_cp_issue); the read ports themselves follow every decoded field.
            hart = re.search(r"g_hart\[(\d+)\]", t["path"]).group(1)
            iss = "`SEU_DUT." + t["path"].split(".g_hart[")[0] + ".u_issue"
            out.append(f"    {i}: begin")
            out.append(f"      rd = {iss}.x_o.valid && !{iss}.inject_i &&")
            out.append(f"           (32'({iss}.x_o.hidx) == {hart}) && !{iss}.head.fetch_error &&")
            out.append(f"           (({iss}.head_dec.rs1_en && !{iss}.bypass_a &&")
            out.append(f"             (32'({iss}.head_dec.rs1) == w)) ||")
            out.append(f"            ({iss}.head_dec.rs2_en && !{iss}.bypass_b &&")
            out.append(f"             (32'({iss}.head_dec.rs2) == w)));")
            out.append(f"      wr = {wp}.we_i && (32'({wp}.waddr_i) == w);")
            out.append("    end")
        elif "idscp_ram_1r1w" in t.get("srcfile", "") or ".u_dc." in t["path"]:
            out.append(f"    {i}: begin")
            out.append(f"      rd = {wp}.re_i && (32'({wp}.raddr_i) == w);")
            out.append(f"      wr = {wp}.we_i && (32'({wp}.waddr_i) == w);")
            out.append("    end")
        else:
            out.append(f"    {i}: begin")
            out.append(f"      rd = {wp}.req_i && !{wp}.we_i && (32'({wp}.addr_i) == w);")
            out.append(f"      wr = {wp}.req_i && {wp}.we_i && (32'({wp}.addr_i) == w);")
            out.append("    end")
    out.append("    default: ;")
    out.append("  endcase")
    out.append("endfunction")
    with open(fname, "w") as f:
        f.write("\n".join(out) + "\n")


def sample(targets, per_group, arrays, seed):
    """Bits drawn uniformly over the flop bits of each group (a bit of a wide target is as
    likely as a bit of a narrow one), and words of the protected arrays."""
    rng = random.Random(seed)
    rows = []
    for g in GROUPS:
        pool = [t for t in targets if t["group"] == g and t["kind"] != "array"]
        total = sum(t["width"] * t["depth"] for t in pool)
        if total == 0 or per_group == 0:
            continue
        picks = sorted(rng.sample(range(total), min(per_group, total)))
        k = 0
        acc = 0
        for t in pool:
            n = t["width"] * t["depth"]
            while k < len(picks) and picks[k] < acc + n:
                off = picks[k] - acc
                rows.append((g, t["index"], off % t["width"], off // t["width"]))
                k += 1
            acc += n
    # Protected arrays: round robin over the EMU sources (ITCM, DTCM, I-cache, D-cache, compute
    # register files), a random array of the source, a random bit and word. TCM words are drawn
    # from the first TCM_FOOTPRINT_WORDS words of each lane or bank (the workload's footprint:
    # firmware code, data, stacks and mailbox page); cache and register-file words from the
    # whole array.
    by_src = {}
    for t in targets:
        if t["kind"] == "array":
            by_src.setdefault(t["src"], []).append(t)
    srcs = sorted(by_src)
    for j in range(arrays if srcs else 0):
        t = rng.choice(by_src[srcs[j % len(srcs)]])
        depth = t["depth"] if t["src"] > 1 else min(t["depth"], TCM_FOOTPRINT_WORDS)
        rows.append(("array", t["index"], rng.randrange(t["width"]), rng.randrange(depth)))
    return rows


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("netlist", help="Yosys JSON netlist of the top")
    ap.add_argument("--top", default="idscp_top")
    ap.add_argument("--out", required=True, help="output folder")
    ap.add_argument("--sample", action="append", default=[],
                    help="name:bits_per_group:array_words:seed (repeatable)")
    args = ap.parse_args()
    with open(args.netlist) as f:
        netlist = json.load(f)
    targets, skipped = extract(netlist, args.top)
    with open(f"{args.out}/targets.tsv", "w") as f:
        f.write("# GENERATED by dv/seu/gen_seu_targets.py; index group kind width depth emu_src"
                " path\n")
        for t in targets:
            f.write(f"{t['index']}\t{t['group']}\t{t['kind']}\t{t['width']}\t{t['depth']}\t"
                    f"{t['src']}\t{t['path']}\n")
    with open(f"{args.out}/groups.txt", "w") as f:
        f.write("# GENERATED by dv/seu/gen_seu_targets.py; group targets flop_bits array_bits\n")
        for g in GROUPS:
            ts = [t for t in targets if t["group"] == g]
            ff = sum(t["width"] * t["depth"] for t in ts if t["kind"] != "array")
            ar = sum(t["width"] * t["depth"] for t in ts if t["kind"] == "array")
            f.write(f"{g}\t{len(ts)}\t{ff}\t{ar}\n")
        f.write(f"# names without a SystemVerilog hierarchical form (not injected): "
                f"{len(skipped)}\n")
        for s in skipped:
            f.write(f"#   {s}\n")
    used = set()
    for spec in args.sample:
        name, bits, words, seed = spec.split(":")
        rows = sample(targets, int(bits), int(words), int(seed))
        with open(f"{args.out}/sample_{name}.txt", "w") as f:
            f.write(f"# GENERATED by dv/seu/gen_seu_targets.py (seed {seed}); group target bit"
                    " word\n")
            for r in rows:
                f.write(f"{r[0]} {r[1]} {r[2]} {r[3]}\n")
                used.add(r[1])
    write_cases(targets, used, f"{args.out}/idscp_seu_cases.svh")
    return 0


if __name__ == "__main__":
    sys.exit(main())
