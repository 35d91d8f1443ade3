#!/usr/bin/env python3
"""Checks a synthesized, flattened netlist (Yosys JSON) for surviving triplication.

Every flip-flop of the module must drive a bit of a copy_a_q, copy_b_q or copy_c_q register
of an idscp_tmr_reg instance, and every such register bit must have all three copies as
separate flip-flops. Prints the counts; exits 1 on any flop outside a triplicated register,
on a missing copy, or on a netlist without flops.
Usage: tmr_check.py NETLIST.json TOP
"""
import json
import re
import sys

COPY_RE = re.compile(r"^(?P<inst>.*)\.copy_(?P<copy>[abc])_q$")


def main():
    netlist_path, top = sys.argv[1], sys.argv[2]
    with open(netlist_path, encoding="utf-8") as netlist_file:
        module = json.load(netlist_file)["modules"][top]
    # Net bit id -> (instance, bit index, copy) for the bits of the copy registers.
    copy_bits = {}
    for name, net in module["netnames"].items():
        match = COPY_RE.match(name.lstrip("\\"))
        if match:
            for index, bit in enumerate(net["bits"]):
                copy_bits[bit] = (match["inst"], index, match["copy"])
    flops = 0
    stray = []
    copies = {}
    for name, cell in module["cells"].items():
        if "DFF" not in cell["type"].upper():
            continue
        flops += 1
        owner = copy_bits.get(cell["connections"]["Q"][0])
        if owner is None:
            stray.append(name)
        else:
            copies.setdefault(owner[:2], set()).add(owner[2])
    incomplete = [key for key, found in copies.items() if found != {"a", "b", "c"}]
    print(f"tmr: {top}: {flops} flops, {len(copies)} triplicated bits, "
          f"{len(stray)} flops outside a triplicated register, {len(incomplete)} bits "
          f"with a missing copy")
    for name in stray[:20]:
        print(f"tmr: flop outside a triplicated register: {name}")
    for inst, index in incomplete[:20]:
        print(f"tmr: {inst}[{index}] lost a copy")
    if flops == 0 or stray or incomplete:
        sys.exit(1)


if __name__ == "__main__":
    main()
