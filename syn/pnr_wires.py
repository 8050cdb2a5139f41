#!/usr/bin/env python3
"""Wires of a cut rest that pass from an input straight to an output, taken out of its ports."""
import json
import sys

netlist, top, script, wires = sys.argv[1:]
module = json.load(open(netlist))["modules"][top]


def bit_names(name):
    """Names of the bits of a port as the timer gives them"""
    net = module["netnames"][name]
    width, offset = len(net["bits"]), net.get("offset", 0)
    if width == 1 and offset == 0:
        return [name]
    order = range(width - 1, -1, -1) if net.get("upto") else range(width)
    return [f"{name}[{offset + i}]" for i in order]


inputs, outputs = {}, {}
for name, port in module["ports"].items():
    side = inputs if port["direction"] == "input" else outputs
    side[name] = port["bits"]
source = {bit: (name, index) for name, bits in inputs.items() for index, bit in enumerate(bits)}

# An output whose every bit is an input of the rest is a wire between the sub-units or ports of
# the unit, so it leaves the partition with the wires between partitions
straight = {name: bits for name, bits in outputs.items() if all(bit in source for bit in bits)}
used = set()
for cell in module["cells"].values():
    for bits in cell["connections"].values():
        used.update(bits)
for name, bits in outputs.items():
    if name not in straight:
        used.update(bits)
unused = [name for name, bits in inputs.items() if not used.intersection(bits)]


def escaped(name):
    return name.replace("[", "\\[").replace("]", "\\]")


with open(script, "w") as file:
    for name in list(straight) + unused:
        file.write(f"delete -port w:{escaped(name)}\n")
with open(wires, "w") as file:
    for name, bits in straight.items():
        for out, bit in zip(bit_names(name), bits):
            driver, index = source[bit]
            file.write(f"wire {out} {bit_names(driver)[index]}\n")
print(f"pnr_wires: {len(straight)} outputs and {len(unused)} inputs of {top} are straight wires")
