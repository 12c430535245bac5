#!/usr/bin/env python3
"""Layout figures of one OpenROAD flow folder: pnr_report.py FLOW_FOLDER"""
import glob
import json
import os
import re
import sys

TARGET_PERIOD = 1876.0  # ps, 533 MHz
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"{path} does not exist")
    with open(path, errors="replace") as source:
        return source.read()


def find(pattern, text, what, path, flags=re.M):
    found = re.search(pattern, text, flags)
    if not found:
        raise Missing(f"{path}: no {what}")
    return found


def section(text, title, path):
    """Text of one report_metrics section, up to the next rule of equals signs."""
    found = find(rf"^finish {re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text, f"section '{title}'", path,
                 re.M | re.S)
    return found.group(1)


def number(text, path, what):
    try:
        return float(text)
    except ValueError:
        raise Missing(f"{path}: cannot read {what} from '{text}'")


def stage_folders(flow):
    folders = {}
    for kind in ("reports", "logs", "results"):
        matches = glob.glob(os.path.join(flow, kind, "*", "*", "*"))
        if len(matches) != 1:
            raise Missing(f"expected one design folder under {os.path.join(flow, kind)}, found {len(matches)}")
        folders[kind] = matches[0]
    return folders


def figures(flow, corners):
    folders = stage_folders(flow)
    reports, logs, results = folders["reports"], folders["logs"], folders["results"]
    rows = []

    # Routing
    path = os.path.join(reports, "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type:", read(path), re.M))
    metrics_path = os.path.join(logs, "5_2_route.json")
    try:
        metric = json.loads(read(metrics_path))["detailedroute__route__drc_errors"]
    except (KeyError, ValueError):
        raise Missing(f"{metrics_path}: no detailedroute__route__drc_errors")
    if metric != drc:
        raise Missing(f"{path} lists {drc} violations, {metrics_path} counts {metric}")
    rows.append(("router DRC violations", drc, drc == 0))

    path = os.path.join(reports, "6_corners.rpt")
    corner_text = read(path)
    unrouted = int(find(r"^unrouted nets (\d+)$", corner_text, "unrouted net count", path).group(1))
    rows.append(("unrouted nets", unrouted, unrouted == 0))

    # Timing per corner
    for corner in corners:
        for check in ("setup", "hold"):
            found = find(rf"^corner {corner} {check} worst slack (\S+) total negative slack (\S+)$",
                         corner_text, f"{check} figures of corner {corner}", path)
            worst = number(found.group(1), path, f"{corner} {check} worst slack")
            total = number(found.group(2), path, f"{corner} {check} total negative slack")
            rows.append((f"{corner} {check} worst slack, ps", worst, worst >= 0))
            rows.append((f"{corner} {check} total negative slack, ps", total, total >= 0))

    # Clock and ports
    path = os.path.join(results, "6_final.sdc")
    sdc = read(path)
    found = find(r"^create_clock .*-period\s+([\d.]+).*get_ports \{?(\w+)", sdc, "create_clock", path)
    period = number(found.group(1), path, "the clock period")
    clock_port = found.group(2)
    rows.append(("clock period, ps", period, period <= TARGET_PERIOD))
    netlist_path = os.path.join(results, "6_final.v")
    unbounded = port_delays(sdc, read(netlist_path), clock_port, netlist_path)
    rows.append(("ports without min and max delay", len(unbounded), not unbounded))
    if unbounded:
        print(f"{path}: no separate min and max delay on {', '.join(unbounded)}")

    path = os.path.join(reports, "6_finish.rpt")
    finish = read(path)
    found = find(r"period_min = ([\d.]+) fmax = ([\d.]+)", section(finish, "report_clock_min_period", path),
                 "minimum period", path)
    rows.append(("minimum period, ps", number(found.group(1), path, "the minimum period"), None))
    for title, label in (("max_slew_violation_count", "max slew"), ("max_cap_violation_count", "max cap")):
        found = find(rf"^{label} violation count (\d+)$", section(finish, title, path), f"{label} count", path)
        rows.append((f"{label} violations", int(found.group(1)), None))

    # The flow's own figures of the finish stage, which must agree in sign with ours
    path = os.path.join(logs, "6_report.json")
    try:
        metrics = json.loads(read(path))
    except ValueError:
        raise Missing(f"{path}: not a metrics file")
    for key, label in (("finish__timing__setup__ws", "setup"), ("finish__timing__hold__ws", "hold")):
        if not isinstance(metrics.get(key), (int, float)):
            raise Missing(f"{path}: no {key}")
        rows.append((f"flow {label} worst slack, ps", float(metrics[key]), metrics[key] >= 0))

    # Cells and area
    path = os.path.join(logs, "6_report.log")
    log = read(path)
    usage = find(r"^Cell type report:.*\n((?:  .*\n)+)", log, "cell type report", path).group(1)
    counts = {}
    for line in usage.splitlines():
        found = re.fullmatch(r"\s+(.*?)\s+(\d+)\s+[\d.]+", line)
        if not found:
            raise Missing(f"{path}: cannot read cell type line '{line.strip()}'")
        counts[found.group(1)] = int(found.group(2))
    if "Total" not in counts:
        raise Missing(f"{path}: no total in the cell type report")
    physical = sum(count for kind, count in counts.items() if re.match(r"(Fill|Tap|Endcap|Tie|Antenna)", kind))
    macros = counts.get("Macro", 0)
    rows.append(("standard cells (no fill, tap or tie cells)", counts["Total"] - macros - physical, None))
    rows.append(("macros", macros, macros > 0))
    found = find(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", log, "design area", path)
    rows.append(("design area, um^2", number(found.group(1), path, "the area"), None))
    rows.append(("utilization, %", number(found.group(2), path, "the utilization"), None))
    return rows


def port_delays(sdc, netlist, clock_port, path):
    """Ports of the top that lack a -min or a -max input or output delay."""
    module = find(r"^module \w+\s*\((.*?)\);", netlist, "top module", path, re.M | re.S).group(1)
    ports = {name.strip() for name in module.split(",") if name.strip()} - {clock_port}
    bounds = {}
    for line in sdc.splitlines():
        if not re.match(r"set_(input|output)_delay\b", line):
            continue
        kinds = {"min"} if " -min" in line else {"max"} if " -max" in line else {"min", "max"}
        for name in re.findall(r"get_ports \{?([\w]+)", line):
            bounds.setdefault(name, set()).update(kinds)
    return sorted(port for port in ports if bounds.get(port) != {"min", "max"})


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_report.py FLOW_FOLDER")
        return 2
    flow = sys.argv[1]
    corners = CORNERS
    try:
        rows = figures(flow, corners)
    except Missing as error:
        print(f"pnr {flow}: FAILED, {error}")
        return 1

    failed = [name.split(",")[0] for name, _, good in rows if good is False]
    for name, value, good in rows:
        mark = "" if good is None else "ok" if good else "FAILED"
        text = f"{value:,.1f}" if isinstance(value, float) else f"{value:,}"
        print(f"{name:44} {text:>12}  {mark}")
    if failed:
        print(f"pnr {flow}: FAILED, {', '.join(failed)}")
        return 1
    print(f"pnr {flow}: routed with no DRC violation and no negative slack at {', '.join(corners)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
