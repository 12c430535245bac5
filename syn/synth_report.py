#!/usr/bin/env python3
"""Cells, flip-flops and macros of the flow's synthesis, builds side by side: synth_report.py BUILD=FLOW_DIR..."""
import glob
import re
import sys


def fail(message):
    print("synth: " + message)
    sys.exit(1)


def flat_counts(flow_dir, build):
    reports = glob.glob("%s/reports/*/mq_decoder_%s/*/synth_stat.txt" % (flow_dir, build))
    if len(reports) != 1:
        fail("%s: expected one synth_stat.txt under %s/reports, found %d" % (build, flow_dir, len(reports)))
    total = None
    cells = {}
    with open(reports[0]) as handle:
        for line in handle:
            match = re.match(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", line)
            if not match:
                continue
            if match.group(2) == "cells":
                total = int(match.group(1))
            elif total is not None:
                cells[match.group(2)] = int(match.group(1))
    if total is None or sum(cells.values()) != total:
        fail("%s: the cell list of %s does not add up to its total" % (build, reports[0]))
    return cells


def unit_table(flow_dir, build):
    """Rows of the table that syn/units.tcl prints, from the run's log."""
    rows = {}
    inside = False
    try:
        with open("%s/units.log" % flow_dir) as handle:
            for line in handle:
                fields = line.split()
                if fields == ["unit", "cells", "flops"]:
                    inside = True
                elif inside and fields and fields[0] == "total":
                    return rows
                elif inside and len(fields) == 3:
                    rows[fields[0]] = (int(fields[1]), int(fields[2]))
    except OSError:
        pass
    fail("%s: no unit table in %s/units.log" % (build, flow_dir))


def macro_bits(name):
    match = re.search(r"_(\d+)x(\d+)$", name)
    return int(match.group(1)) * int(match.group(2))


def number(value):
    return "{:,}".format(value)


builds = []
for argument in sys.argv[1:]:
    build, _, flow_dir = argument.partition("=")
    if not flow_dir:
        sys.exit(__doc__)
    builds.append((build, flat_counts(flow_dir, build), unit_table(flow_dir, build)))
if not builds:
    sys.exit(__doc__)

# Flat synthesis
rows = []
for build, cells, _ in builds:
    macros = {name: count for name, count in cells.items() if name.startswith("fake")}
    standard = sum(cells.values()) - sum(macros.values())
    flops = sum(count for name, count in cells.items() if name.startswith("DFF"))
    capacity = sum(count * macro_bits(name) for name, count in macros.items())
    rows.append((standard, flops, macros, capacity))
names = sorted(set(name for row in rows for name in row[2]))

print("%-22s" % "flat synthesis" + "".join("%12s" % build for build, _, _ in builds))
print("%-22s" % "standard cells" + "".join("%12s" % number(row[0]) for row in rows))
print("%-22s" % "flip-flops" + "".join("%12s" % number(row[1]) for row in rows))
print("%-22s" % "macros" + "".join("%12s" % number(sum(row[2].values())) for row in rows))
for name in names:
    print("%-22s" % ("  " + name) + "".join("%12s" % number(row[2].get(name, 0)) for row in rows))
print("%-22s" % "macro kbit" + "".join("%12.1f" % (row[3] / 1000.0) for row in rows))

# Units with the hierarchy kept
units = []
for _, _, table in builds:
    units += [unit for unit in table if unit not in units]
print()
print("%-22s" % "unit cells / flops" + "".join("%18s" % build for build, _, _ in builds))
for unit in units:
    line = "%-22s" % unit
    for _, _, table in builds:
        line += "%18s" % ("%s / %s" % tuple(number(value) for value in table[unit]) if unit in table else "-")
    print(line)
print("%-22s" % "total" + "".join("%18s" % number(sum(cells for cells, _ in table.values())) for _, _, table in builds))
