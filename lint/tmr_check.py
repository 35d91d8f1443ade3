#!/usr/bin/env python3
"""Checks a synthesized, flattened netlist (Yosys JSON) for surviving triplication.

Every flip-flop of the module must either drive a bit of a copy_a_q, copy_b_q or copy_c_q
register of an idscp_tmr_reg instance, or be a synchronizer stage of a clock or reset crossing:
a flop of an instance of idscp_sync or idscp_reset_sync (the synchronizer stages of
idscp_cdc_handshake are idscp_sync instances). Such a flop is recognised by both its source
(the flop cell's src attribute names idscp_sync.sv or idscp_reset_sync.sv only) and its output
net (<instance>.meta_q or <instance>.sync_q); the synchronizer flops are listed by instance path
with their count, so that a reviewer sees every single-copy flop. Every triplicated register bit
must have all three copies as separate flip-flops.
Prints the counts; exits 1 on any other flop, on a missing copy, or on a netlist without flops.
Usage: tmr_check.py NETLIST.json TOP
"""
import json
import os
import re
import sys

COPY_RE = re.compile(r"^(?P<inst>.*)\.copy_(?P<copy>[abc])_q$")
# Synchronizer stage variables of the crossing cells, by the cell's source file.
SYNC_CELLS = {
    "idscp_sync.sv": ("idscp_sync", re.compile(r"^(?P<inst>.*)\.(meta_q|sync_q)$")),
    "idscp_reset_sync.sv": ("idscp_reset_sync", re.compile(r"^(?P<inst>.*)\.sync_q$")),
}


def sync_owner(cell, bit_names):
    """(instance path, cell module) of a synchronizer flop, else None."""
    srcs = [s for s in cell["attributes"].get("src", "").split("|") if s]
    files = {os.path.basename(s.split(":", 1)[0]) for s in srcs}
    if len(files) != 1 or next(iter(files)) not in SYNC_CELLS:
        return None
    module, name_re = SYNC_CELLS[next(iter(files))]
    for name in bit_names:
        match = name_re.match(name)
        if match:
            return (match["inst"], module)
    return None


def main():
    netlist_path, top = sys.argv[1], sys.argv[2]
    with open(netlist_path, encoding="utf-8") as netlist_file:
        module = json.load(netlist_file)["modules"][top]
    # Net bit id -> (instance, bit index, copy) for the bits of the copy registers, and every
    # name of each bit.
    copy_bits = {}
    bit_names = {}
    for name, net in module["netnames"].items():
        name = name.lstrip("\\")
        match = COPY_RE.match(name)
        for index, bit in enumerate(net["bits"]):
            bit_names.setdefault(bit, []).append(name)
            if match:
                copy_bits[bit] = (match["inst"], index, match["copy"])
    flops = 0
    stray = []
    copies = {}
    syncs = {}
    for name, cell in module["cells"].items():
        if "DFF" not in cell["type"].upper():
            continue
        flops += 1
        q_bit = cell["connections"]["Q"][0]
        owner = copy_bits.get(q_bit)
        if owner is not None:
            copies.setdefault(owner[:2], set()).add(owner[2])
            continue
        sync = sync_owner(cell, sorted(bit_names.get(q_bit, [])))
        if sync is not None:
            syncs[sync] = syncs.get(sync, 0) + 1
            continue
        where = cell["attributes"].get("src", "?")
        net = ", ".join(sorted(bit_names.get(q_bit, []))[:3]) or "unnamed"
        stray.append(f"{name} (drives {net}; {where})")
    incomplete = [key for key, found in copies.items() if found != {"a", "b", "c"}]
    sync_flops = sum(syncs.values())
    print(f"tmr: {top}: {flops} flops, {len(copies)} triplicated bits, {sync_flops} "
          f"synchronizer flops, {len(stray)} flops outside a triplicated register or a "
          f"synchronizer, {len(incomplete)} bits with a missing copy")
    for (inst, cell_module), count in sorted(syncs.items()):
        print(f"tmr: synchronizer flops: {inst} ({cell_module}): {count}")
    for name in stray[:20]:
        print(f"tmr: flop outside a triplicated register: {name}")
    if len(stray) > 20:
        print(f"tmr: ... and {len(stray) - 20} more")
    for inst, index in incomplete[:20]:
        print(f"tmr: {inst}[{index}] lost a copy")
    if flops == 0 or stray or incomplete:
        sys.exit(1)


if __name__ == "__main__":
    main()
