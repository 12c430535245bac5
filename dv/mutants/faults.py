#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutation table.

  faults.py candidates FILE...    print file:line:class for every line that can take a fault
  faults.py pick CONTROL DATA [FILE:LINE:CLASS...]  take rows from shuffled candidates on stdin
  faults.py unit-test FILE        print the smallest unit test whose bench holds FILE
  faults.py fault FILE LINE SEED  print the old text and the new text
"""
import glob
import os
import random
import re
import sys

# Lines that only declare, connect or steer the preprocessor
DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|always|initial|mq_\w+)\b")
SKIP = re.compile(r"^(`|\.|#\(|\)|for\s*\()|\bfor\s*\(")

# Names that mark a line as control logic when they are assigned
CONTROL_NAME = re.compile(
    r"(valid|ready|state|_en\b|_en_|enable|busy|done|start|stall|fire|req|ack|grant|_we\b|"
    r"\bwe\b|last|full|empty|idle|pending|active|accept|push|pop|hold|stop|abort|phase|"
    r"issue|take|step_ok|wait|flush|kick|go\b)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|while)\b|^\?|^:|^else\b")
LVALUE = re.compile(r"(\{[^{}]*\}|[A-Za-z_][\w.]*(\s*\[[^\[\]]*\])*)\s*$")
RESET = re.compile(r"^if\s*\(\s*!\s*rst_n\s*\)")
CASE_LABEL = re.compile(r"^[\w', ]+:\s*(?!=)")
ASSIGNED = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*)")

# Fixed operator list: swaps here, then dropped ~ and !, constant flips, index plus one and a dropped OR term
SWAPS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("<=", "<"), ("<", "<="), (">=", ">"), (">", ">="),
    ("+", "-"), ("-", "+"), ("&", "|"), ("|", "&"),
]
SKIPPED_TOKENS = ["===", "!==", "<<<", ">>>", "<<", ">>", "~&", "~|", "~^", "^~", "+:", "-:", "**"]


def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        text = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            elif line.startswith("//", index):
                break
            else:
                text += line[index]
                index += 1
        code.append(text)
    return code


def is_assignment(code, position):
    """A <= is a non-blocking assignment when an lvalue alone stands before it."""
    prefix = code[:position].rstrip()
    match = LVALUE.search(prefix)
    if not match:
        return False
    before = prefix[:match.start()].rstrip()
    return before == "" or before.endswith((";", "begin", "else", ")", ":"))


def part_select_depth(code, position):
    """True when position sits in a [a:b] range select."""
    depth = 0
    for index in range(position - 1, -1, -1):
        char = code[index]
        if char == "]":
            depth += 1
        elif char == "[":
            if depth == 0:
                closing = code.find("]", position)
                inside = code[index + 1:closing if closing >= 0 else len(code)]
                return ":" in inside
            depth -= 1
    return False


def replication_count(code, position):
    """True when position sits in the count of a {(N) {...}} replication."""
    depth = 0
    for index in range(position - 1, -1, -1):
        char = code[index]
        if char == ")":
            depth += 1
        elif char == "(":
            if depth == 0:
                return code[:index].rstrip().endswith("{")
            depth -= 1
    return False


def operator_sites(code):
    """Every (position, old token, new token) the fixed operator list allows on a line."""
    sites = []
    index = 0
    while index < len(code):
        skipped = next((token for token in SKIPPED_TOKENS if code.startswith(token, index)), None)
        if skipped:
            index += len(skipped)
            continue
        if code[index] == "'":
            literal = re.match(r"'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+", code[index:])
            if literal:
                index += len(literal.group(0))
                continue
        swap = next((pair for pair in SWAPS if code.startswith(pair[0], index)), None)
        if swap:
            old, new = swap
            previous = code[:index].rstrip()[-1:]
            unary = previous in ("", "(", "=", ",", "?", ":", "{", "&", "|", "!", "~", "+", "-")
            if old == "<=" and is_assignment(code, index):
                pass
            elif old in ("+", "-", "&", "|") and unary:
                pass
            elif old in ("+", "-") and (part_select_depth(code, index) or replication_count(code, index)):
                pass
            else:
                sites.append((index, old, new))
            index += len(old)
            continue
        if code[index] in "~!" and not code.startswith("!=", index):
            sites.append((index, code[index], ""))
        index += 1

    # constant flips
    for match in re.finditer(r"\b1'b([01])\b", code):
        sites.append((match.start(), match.group(0), "1'b" + ("0" if match.group(1) == "1" else "1")))

    # index plus one on a single-element select
    for match in re.finditer(r"\b([A-Za-z_]\w*)\[([^\[\]:]+)\]", code):
        sites.append((match.start(), match.group(0), "%s[%s + 1]" % (match.group(1), match.group(2))))

    # dropping the last term of an OR
    for match in re.finditer(r"\s*(\|\||\|)\s*[~!]?([A-Za-z_][\w.]*(\[[^\[\]]*\])*|\([^()]*\))(?=\s*($|[);,?:|]))", code):
        if match.start() > 0 and code[:match.start()].rstrip()[-1:] not in ("", "(", "=", ","):
            sites.append((match.start(), match.group(0), ""))
    return sites


def classify(lines):
    """file line -> class for every line that holds an operator from the list."""
    code = strip_comments(lines)
    result = {}
    control_until_semicolon = False
    control_until_balanced = 0
    continuing = False
    reset_depth = 0
    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if RESET.match(stripped):
            reset_depth = 1 if stripped.endswith("begin") else 0
            reset_line = True
        elif reset_depth > 0:
            reset_depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            reset_line = reset_depth > 0
        else:
            reset_line = False
        if not stripped or "\t" in lines[number - 1]:
            continuing = continuing and not stripped.endswith(";")
            continue
        control = False
        if control_until_balanced > 0:
            control = True
        elif continuing:
            control = control_until_semicolon
        else:
            if CONDITION.search(CASE_LABEL.sub("", stripped)):
                control = True
            else:
                target = ASSIGNED.match(CASE_LABEL.sub("", stripped))
                control = bool(target and CONTROL_NAME.search(target.group(2).lower())) or \
                    "state_" in stripped
                control_until_semicolon = control
        depth = stripped.count("(") - stripped.count(")")
        if re.match(r"^(end\s+)?(else\s+)?(if|case|casez)\b", stripped) and depth > 0:
            control_until_balanced = depth
        elif control_until_balanced > 0:
            control_until_balanced = max(0, control_until_balanced + depth)
        continuing = not stripped.endswith((";", "begin", "end")) and not stripped.endswith(":") \
            and control_until_balanced == 0 and not DECLARATION.match(stripped)
        if DECLARATION.match(stripped) or SKIP.search(stripped) or RESET.match(stripped):
            continue
        if re.search(r"\b(posedge|negedge)\b", stripped):
            continue
        # Reset values of datapath registers are mostly overwritten before use, so
        # only the control ones are drawn.
        if reset_line and not control:
            continue
        if operator_sites(text):
            result[number] = "control" if control else "data"
    return result


def module_header_lines(lines):
    """Lines of the module header (parameters and ports), which never take a fault."""
    header = set()
    inside = False
    for number, text in enumerate(strip_comments(lines), start=1):
        if re.match(r"^\s*module\b", text):
            inside = True
        if inside:
            header.add(number)
            if re.search(r"\);\s*$", text):
                inside = False
    return header


def candidates(paths):
    for path in paths:
        with open(path) as handle:
            lines = handle.read().split("\n")
        header = module_header_lines(lines)
        for number, kind in sorted(classify(lines).items()):
            if number not in header:
                print("%s:%d:%s" % (path, number, kind))


def fault(path, number, seed):
    with open(path) as handle:
        lines = handle.read().split("\n")
    line = lines[number - 1]
    code = strip_comments(lines)[number - 1]
    sites = operator_sites(code)
    if not sites:
        sys.exit("%s:%d has no operator from the list" % (path, number))
    # a constant flip only where the line offers nothing else
    operators = [site for site in sites if not site[1].startswith("1'b")] or sites
    position, old, new = random.Random("%s:%d:%s" % (path, number, seed)).choice(operators)
    mutated = line[:position] + new + line[position + len(old):]
    print("%s\t%s" % (line.strip(), mutated.strip()))


def pick(want_control, want_data, taken):
    """Take shuffled file:line:class rows from stdin, spread evenly over the files."""
    rows = [line.strip().split(":") for line in sys.stdin if line.strip()]
    per_file = {}
    for name, number, kind in taken:
        per_file[(name, kind)] = per_file.get((name, kind), 0) + 1
    taken = {(name, number) for name, number, kind in taken}
    want = {"control": want_control, "data": want_data}
    chosen = []
    # each pass allows one more row per file and class
    cap = 1
    while any(want.values()) and cap <= len(rows):
        for name, number, kind in rows:
            if want[kind] == 0 or (name, number) in taken:
                continue
            if per_file.get((name, kind), 0) >= cap:
                continue
            per_file[(name, kind)] = per_file.get((name, kind), 0) + 1
            taken.add((name, number))
            want[kind] -= 1
            chosen.append((name, number, kind))
        cap += 1
    for row in chosen:
        print(":".join(row))


def instances(path):
    with open(path) as handle:
        text = "\n".join(strip_comments(handle.read().split("\n")))
    return set(re.findall(r"^\s*(mq_\w+)\s*(?:#|\w+\s*\()", text, re.M))


def unit_test(path):
    """Smallest unit test whose bench holds the module of path, by instance closure."""
    module = path.rsplit("/", 1)[-1][:-2]
    best = None
    with open("dv/tests.list") as handle:
        rows = [line.split(None, 2) for line in handle if line.strip() and not line.startswith("#")]
    for name, kind, command in rows:
        if kind != "unit":
            continue
        match = re.search(r"(?:unit-|dv/unit/)([\w-]+)", command)
        if not match:
            continue
        parts = match.group(1).split("-")
        folders = ["-".join(parts[:count]) for count in range(len(parts), 0, -1)]
        folder = next(("dv/unit/" + item for item in folders if os.path.isdir("dv/unit/" + item)), None)
        if not folder:
            continue
        pending = set()
        for bench in glob.glob(folder + "/*.sv"):
            pending |= instances(bench)
        closure = set()
        while pending:
            item = pending.pop()
            if item in closure:
                continue
            closure.add(item)
            if os.path.exists("rtl/%s.v" % item):
                pending |= instances("rtl/%s.v" % item)
        if module in closure and (best is None or len(closure) < best[0]):
            best = (len(closure), name)
    if best:
        print(best[1])


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif len(sys.argv) >= 4 and sys.argv[1] == "pick":
        pick(int(sys.argv[2]), int(sys.argv[3]), [row.split(":") for row in sys.argv[4:]])
    elif len(sys.argv) == 3 and sys.argv[1] == "unit-test":
        unit_test(sys.argv[2])
    elif len(sys.argv) == 5 and sys.argv[1] == "fault":
        fault(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    else:
        sys.exit(__doc__)
