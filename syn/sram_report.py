#!/usr/bin/env python3
"""Lists the RAM wrapper instances of an elaborated design and their logical bits."""
import json
import sys


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: sram_report.py DESIGN.json TOP")
    json_path, top = sys.argv[1:]
    with open(json_path) as handle:
        modules = json.load(handle)["modules"]
    if top not in modules:
        sys.exit(f"{top} is not in {json_path}")

    # With --keep-hierarchy every instance gets its own module, named after
    # the original one with a '$' suffix.
    rows = []
    pending = [(top, "")]
    while pending:
        module, path = pending.pop()
        for cell, body in sorted(modules[module]["cells"].items()):
            kind = body["type"]
            if kind not in modules:
                continue
            wrapper = kind.split("$")[0]
            if not wrapper.startswith("mq_ram_"):
                pending.append((kind, path + cell + "."))
                continue
            memories = list(modules[kind].get("memories", {}).values())
            if len(memories) != 1:
                sys.exit(f"{path}{cell}: expected one memory inside {wrapper}, found {len(memories)}")
            rows.append((path + cell, wrapper, memories[0]["size"], memories[0]["width"]))

    if not rows:
        sys.exit(f"{top} has no mq_ram_* instance")
    rows.sort()
    name_width = max(len("instance"), *(len(row[0]) for row in rows))
    wrapper_width = max(len("wrapper"), *(len(row[1]) for row in rows))
    print(f"SRAM of {top}")
    print(f"{'instance':<{name_width}}  {'wrapper':<{wrapper_width}} {'depth':>7} x {'width':<5} {'bits':>9}")
    total = 0
    for name, wrapper, depth, width in rows:
        bits = depth * width
        total += bits
        print(f"{name:<{name_width}}  {wrapper:<{wrapper_width}} {depth:>7} x {width:<5} {bits:>9}")
    print(f"{'total':<{name_width}}  {len(rows):>3} RAMs {'':>{wrapper_width + 4}} {total:>9} ({total / 1000:.1f} kbit)")


if __name__ == "__main__":
    main()
