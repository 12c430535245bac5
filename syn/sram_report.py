#!/usr/bin/env python3
"""Lists the RAM wrapper instances of an elaborated design, their logical bits and their macros."""
import collections
import json
import re
import sys

# Macro cells are named after their shape, for example fakeregfile_128x64.
MACRO_SHAPE = re.compile(r"^fake\w*?_(\d+)x(\d+)$")


def load_modules(json_path, top):
    with open(json_path) as handle:
        modules = json.load(handle)["modules"]
    if top not in modules:
        sys.exit(f"{top} is not in {json_path}")
    return modules


def wrapper_instances(modules, top):
    """Yields (path, module) for every mq_ram_* instance below top.

    With --keep-hierarchy every instance gets its own module, named after the
    original one with a '$' suffix.
    """
    pending = [(top, "")]
    while pending:
        module, path = pending.pop()
        for cell, body in sorted(modules[module]["cells"].items()):
            kind = body["type"]
            if kind not in modules:
                continue
            if kind.split("$")[0].startswith("mq_ram_"):
                yield path + cell, kind
            else:
                pending.append((kind, path + cell + "."))


def flat_macros(json_path, top):
    """Returns {cell name: cell type} of the macro cells in a flattened design."""
    module = load_modules(json_path, top)[top]
    return {name: body["type"] for name, body in module["cells"].items() if not body["type"].startswith("$")}


def macros_below(macros, path):
    counts = collections.Counter()
    for name, kind in macros.items():
        if name.startswith(path + "."):
            counts[kind] += 1
    return counts


def shape_of(cell):
    match = MACRO_SHAPE.match(cell)
    if not match:
        sys.exit(f"macro cell {cell} does not name its shape as DEPTHxWIDTH")
    return int(match.group(1)), int(match.group(2))


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: sram_report.py LOGICAL.json MAPPED.json KEPT.json TOP")
    logical_path, mapped_path, kept_path, top = sys.argv[1:]
    logical = load_modules(logical_path, top)
    mapped = flat_macros(mapped_path, top)
    kept = flat_macros(kept_path, top)
    if not set(kept) <= set(mapped):
        sys.exit(f"{kept_path} has macros that {mapped_path} does not have")

    # Each row counts the macros that the wrapper maps to and, apart, those
    # that synthesis keeps. A RAM whose read data nothing uses is removed.
    rows = []
    assigned = 0
    for name, kind in wrapper_instances(logical, top):
        wrapper = kind.split("$")[0]
        memories = list(logical[kind].get("memories", {}).values())
        if len(memories) != 1:
            sys.exit(f"{name}: expected one memory inside {wrapper}, found {len(memories)}")
        depth = memories[0]["size"]
        width = memories[0]["width"]
        macros = macros_below(mapped, name)
        if not macros:
            sys.exit(f"{name}: maps to no macro")
        assigned += sum(macros.values())
        capacity = sum(count * shape_of(cell)[0] * shape_of(cell)[1] for cell, count in macros.items())
        if capacity < depth * width:
            sys.exit(f"{name}: {capacity} bits of macros for {depth * width} logical bits")
        removed = not macros_below(kept, name)
        if not removed and macros_below(kept, name) != macros:
            sys.exit(f"{name}: synthesis keeps only part of its macros")
        rows.append((name, wrapper, depth, width, macros, capacity, removed))

    if not rows:
        sys.exit(f"{top} has no mq_ram_* instance")
    if assigned != len(mapped):
        sys.exit(f"{len(mapped) - assigned} macros of {mapped_path} sit outside every RAM wrapper")

    def macro_text(macros):
        return ", ".join(f"{count} x {'x'.join(map(str, shape_of(cell)))}" for cell, count in sorted(macros.items()))

    rows.sort()
    name_width = max(len("instance"), *(len(row[0]) for row in rows))
    wrapper_width = max(len("wrapper"), *(len(row[1]) for row in rows))
    macro_width = max(len("macros"), *(len(macro_text(row[4])) for row in rows))
    print(f"SRAM of {top}")
    print(f"{'instance':<{name_width}}  {'wrapper':<{wrapper_width}} {'depth':>7} x {'width':<5} {'bits':>9}"
          f"  {'macros':<{macro_width}} {'capacity':>9}")
    total_bits = 0
    total_capacity = 0
    total_macros = collections.Counter()
    for name, wrapper, depth, width, macros, capacity, removed in rows:
        bits = depth * width
        total_bits += bits
        note = "  removed by synthesis, read data unused" if removed else ""
        if not removed:
            total_capacity += capacity
            total_macros.update(macros)
        print(f"{name:<{name_width}}  {wrapper:<{wrapper_width}} {depth:>7} x {width:<5} {bits:>9}"
              f"  {macro_text(macros):<{macro_width}} {capacity:>9}{note}")
    macro_count = sum(total_macros.values())
    print(f"logical {total_bits / 1000:.1f} kbit in {len(rows)} RAM wrappers")
    print(f"kept by synthesis {macro_count} macros ({macro_text(total_macros)}), "
          f"{total_capacity / 1000:.1f} kbit of capacity")


if __name__ == "__main__":
    main()
