#!/usr/bin/env python3
"""Standard cells and flip-flops of every instance of a mapped netlist, from its Yosys JSON."""
import json
import sys


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: area_report.py NETLIST.json TOP")
    with open(sys.argv[1]) as file:
        modules = json.load(file)["modules"]
    top = next((name for name in modules if name == sys.argv[2] or name.endswith("\\" + sys.argv[2])), None)
    if top is None:
        sys.exit(f"area: no module {sys.argv[2]} in {sys.argv[1]}")

    rows = []

    def walk(name, path, depth):
        cells = flops = 0
        children = []
        for instance, cell in modules[name]["cells"].items():
            kind = cell["type"]
            if kind in modules and not modules[kind].get("attributes", {}).get("blackbox"):
                children.append((instance, kind))
            elif "_ASAP7_" in kind:
                cells += 1
                flops += kind.startswith("DFF")
        row = [path, depth, cells, flops, cells, flops]
        rows.append(row)
        for instance, kind in sorted(children):
            below = walk(kind, instance, depth + 1)
            row[4] += below[0]
            row[5] += below[1]
        return row[4], row[5]

    total = walk(top, sys.argv[2], 0)
    print(f"{'instance':<40} {'own':>7} {'flops':>6} {'total':>7} {'flops':>6}")
    for path, depth, cells, flops, all_cells, all_flops in rows:
        print(f"{'  ' * depth + path:<40} {cells:>7} {flops:>6} {all_cells:>7} {all_flops:>6}")
    if total[0] == 0:
        sys.exit("area: no standard cell found")


if __name__ == "__main__":
    main()
