#!/usr/bin/env python3
"""Count the tile's flops by the clock gate that drives them."""
import json
import sys

# Load the reduced tile netlist
with open(sys.argv[1]) as handle:
    module = json.load(handle)["modules"]["bn_tile"]

# Collect every name of every bit
names = {}
for name, net in module["netnames"].items():
    for bit in net["bits"]:
        names.setdefault(bit, []).append(name)

# Map each gated clock bit to its gate instance
gates = {}
for name, cell in module["cells"].items():
    if cell["type"].startswith("ICG"):
        gates[cell["connections"]["GCLK"][0]] = name.removesuffix(".u_icg")

# Count flops per clock source and how many of them belong to the router
counts = {}
for cell in module["cells"].values():
    if "FF" not in cell["type"]:
        continue
    clock = cell["connections"]["C"][0]
    source = gates.get(clock, "ungated:" + min(names.get(clock, [str(clock)]), key=len))
    router = any(n.startswith("u_router.") for n in names.get(cell["connections"]["Q"][0], []))
    total, in_router = counts.get(source, (0, 0))
    counts[source] = (total + 1, in_router + int(router))

for source, (total, in_router) in sorted(counts.items()):
    print(f"{source} {total} {in_router}")
