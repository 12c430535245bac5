#!/usr/bin/env python3
"""Flip-flop bits of every register of the peeler, from the netlist written before mapping."""
import json
import sys

FLOPS = ("$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$dffsr")


def main():
    design = json.load(open(sys.argv[1]))
    total = 0
    rows = []
    for module_name, module in design["modules"].items():
        names = {}
        for net_name, net in module.get("netnames", {}).items():
            if net.get("hide_name"):
                continue
            for bit in net["bits"]:
                if isinstance(bit, int):
                    names.setdefault(bit, net_name)
        groups = {}
        for cell in module.get("cells", {}).values():
            if cell["type"] in FLOPS:
                for bit in cell["connections"]["Q"]:
                    name = names.get(bit, "(unnamed)")
                    groups[name] = groups.get(name, 0) + 1
            elif cell["type"] == "$mem_v2":
                params = cell["parameters"]
                bits = int(params["WIDTH"], 2) * int(params["SIZE"], 2)
                name = params["MEMID"].strip("\\") + " (array)"
                groups[name] = groups.get(name, 0) + bits
        for memory_name, memory in module.get("memories", {}).items():
            # constant tables of case statements are no registers
            if memory_name.startswith("$auto$proc_rom"):
                continue
            bits = int(memory["width"]) * int(memory["size"])
            groups[memory_name.strip("\\") + " (array)"] = bits
        short = module_name.split("\\")[-1].split("$")[0] if "$" in module_name else module_name
        for name, bits in groups.items():
            rows.append((short, name, bits))
            total += bits
    print("%-24s %-40s %6s" % ("module", "register", "bits"))
    for short, name, bits in sorted(rows, key=lambda row: (row[0], -row[2])):
        print("%-24s %-40s %6d" % (short, name, bits))
    print("%-24s %-40s %6d" % ("total", "", total))


if __name__ == "__main__":
    main()
