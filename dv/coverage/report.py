#!/usr/bin/env python3
"""Line and branch coverage per RTL file from a merged lcov file, with cover counts of the test logs."""
import argparse
import glob
import os
import re
import sys

LIMIT = 90.0


def read_info(path, root):
    lines = {}
    branches = {}
    current = None
    with open(path) as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                current = os.path.relpath(os.path.abspath(os.path.join(root, text[3:])), root)
                lines.setdefault(current, {})
                branches.setdefault(current, {})
            elif text.startswith("DA:") and current:
                number, count = text[3:].split(",")[:2]
                number = int(number)
                lines[current][number] = max(lines[current].get(number, 0), int(count))
            elif text.startswith("BRDA:") and current:
                number, block, branch, count = text[5:].split(",", 3)
                key = (int(number), block, branch)
                taken = 0 if count == "-" else int(count)
                branches[current][key] = branches[current].get(key, 0) + taken
            elif text == "end_of_record":
                current = None
    return lines, branches


EXCLUSION = re.compile(r"(\S+)\s+(\d+)(?:-(\d+))?\s+`([^`]+)`(?:\s+`([^`]+)`)?\s+(\S.*)")


def read_exclusions(path):
    exclusions = []
    errors = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.fullmatch(text)
            if not match:
                errors.append(f"{path}:{number}: expected FILE FIRST[-LAST] `TEXT` [`TEXT`] REASON")
                continue
            file, first, last, first_text, last_text, reason = match.groups()
            first = int(first)
            last = int(last or first)
            if last < first or (last > first) != (last_text is not None):
                errors.append(f"{path}:{number}: a range names the text of its first and last line, one line only its own")
                continue
            marks = [(first, first_text)] + ([(last, last_text)] if last_text else [])
            exclusions.append((file, first, last, marks, reason, number))
    return exclusions, errors


def check_marks(path, exclusions, root):
    """Each exclusion's text must still be on its line, or the RTL has moved under it."""
    errors = []
    moved = set()
    for file, _, _, marks, _, number in exclusions:
        try:
            with open(os.path.join(root, file), errors="replace") as source:
                lines = source.read().splitlines()
        except OSError:
            errors.append(f"{path}:{number}: {file} cannot be read")
            moved.add(number)
            continue
        for line, text in marks:
            now = lines[line - 1].strip() if line <= len(lines) else ""
            if text in now:
                continue
            held = f"`{now}`" if now else "nothing"
            found = [str(index) for index, held in enumerate(lines, 1) if text in held][:4]
            where = f", and `{text}` is now on line {', '.join(found)}" if found else f", and `{text}` is nowhere in {file}"
            errors.append(f"{path}:{number}: {file}:{line} should hold `{text}` but holds {held}{where}")
            moved.add(number)
    return errors, moved


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_counts(log_folder, tests):
    covers = {}
    stats = {}
    for name in tests:
        path = os.path.join(log_folder, name + ".log")
        if not os.path.exists(path):
            continue
        with open(path, errors="replace") as log:
            for text in log:
                found = re.match(r"(COVER|STAT) (\S+): (.*)", text)
                if not found:
                    continue
                for key, value in re.findall(r"(\w+)=([-\d./]+)", found.group(3)):
                    table = covers if found.group(1) == "COVER" else stats
                    table.setdefault(key, {})[name] = value
    return covers, stats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--tests", default="")
    parser.add_argument("--root", default=".")
    arguments = parser.parse_args()

    root = os.path.abspath(arguments.root)
    lines, branches = read_info(arguments.info, root)
    exclusions, errors = read_exclusions(arguments.exclusions)
    # An exclusion whose line moved is not applied.
    mark_errors, moved = check_marks(arguments.exclusions, exclusions, root)
    errors += mark_errors
    exclusions = [exclusion for exclusion in exclusions if exclusion[-1] not in moved]

    # Exclusions
    used = set()
    for file, first, last, _, _, number in exclusions:
        if file not in lines:
            errors.append(f"{arguments.exclusions}:{number}: {file} has no coverage data")
            continue
        for line in list(lines[file]):
            if first <= line <= last:
                del lines[file][line]
                used.add(number)
        for key in list(branches[file]):
            if first <= key[0] <= last:
                del branches[file][key]
                used.add(number)
    for _, first, last, _, _, number in exclusions:
        if number not in used:
            errors.append(f"{arguments.exclusions}:{number}: lines {first}-{last} hold no coverage point")

    # Per file
    sources = sorted(os.path.relpath(path, root) for path in glob.glob(os.path.join(root, "rtl", "*.v")))
    listed = set()
    for listing in glob.glob(os.path.join(root, "rtl", "*.f")) + glob.glob(os.path.join(root, "dv", "unit", "*", "files.f")):
        with open(listing) as names:
            listed.update(name.strip() for name in names if name.strip().endswith(".v"))
    rows = []
    for file in sources:
        if file not in lines:
            # A build top that only instantiates the core has no statement to count.
            if file in listed:
                lines[file] = {}
                branches[file] = {}
            else:
                errors.append(f"{file} is in no file list of the coverage builds")
                continue
        line_hit = sum(1 for count in lines[file].values() if count > 0)
        branch_hit = sum(1 for count in branches[file].values() if count > 0)
        rows.append((file, line_hit, len(lines[file]), branch_hit, len(branches[file])))

    print(f"{'file':32} {'lines':>17} {'branches':>17}")
    for file, line_hit, line_total, branch_hit, branch_total in rows:
        if line_total == 0 and branch_total == 0:
            print(f"{file:32} {'no statements':>17}")
            continue
        print(f"{file:32} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f} %"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f} %")
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    print(f"{'total':32} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f} %"
          f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f} %")

    # Least covered, by the lower of the two figures
    print("\nleast covered:")
    measured = [row for row in rows if row[2] or row[4]]
    ranked = sorted(measured, key=lambda row: (min(percent(row[1], row[2]), percent(row[3], row[4])), row[0]))
    for file, hit, total, taken, points in ranked[:10]:
        print(f"  {file:32} lines {percent(hit, total):5.1f} %, branches {percent(taken, points):5.1f} %")

    # Cover counts printed by the testbenches
    covers, stats = cover_counts(arguments.logs, arguments.tests.split())
    print("\ncover counts of the test logs:")
    for key in sorted(covers):
        for name, value in sorted(covers[key].items()):
            print(f"  COVER {key:32} {value:>8}  {name}")
    for key in ("first_waits", "logical_errors", "logical_ahead", "dropped", "fallback"):
        values = stats.get(key, {})
        total = sum(int(float(value)) for value in values.values())
        hits = sorted(name for name, value in values.items() if float(value) > 0)
        print(f"  STAT  {key:32} {total:>8}  in {len(hits)} of {len(values)} tests")

    for error in errors:
        print("ERROR " + error)

    lines_percent = percent(line_hit, line_total)
    branches_percent = percent(branch_hit, branch_total)
    print(f"coverage: lines {lines_percent:.1f} %, branches {branches_percent:.1f} %")
    if errors:
        return 1
    if lines_percent < LIMIT or branches_percent < LIMIT:
        print(f"coverage below {LIMIT:.0f} %")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
