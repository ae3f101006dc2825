#!/usr/bin/env python3
# Mutant operators and table handling
"""Apply the fixed list of one-line fault operators.

draw:   read candidate lines (unit, file:line:text) on stdin, already shuffled by shuf,
        and print table rows for the first COUNT lines that an operator applies to,
        half of them control lines and half datapath lines.
apply:  copy a tree and apply one row of the table to the copy.
"""
import re
import shutil
import sys
from pathlib import Path

# Ordered operators: pattern, replacement, kind
OPERATORS = [
    (r"==", "!=", "control"),
    (r"!=", "==", "control"),
    (r"&&", "||", "control"),
    (r"\|\|", "&&", "control"),
    (r"(?<![<>=!])<=(?!=)", "<", "control"),
    (r"(?<![<>=!-])<(?![<=])", "<=", "control"),
    (r"(?<![<>=-])>(?![>=])", ">=", "control"),
    (r"if \(!", "if (", "control"),
    (r"if \((?!!)", "if (!", "control"),
    (r"1'b1", "1'b0", "control"),
    (r"1'b0", "1'b1", "control"),
    (r"(?<![+])\+(?![+:])", "-", "data"),
    (r"(?<![-])-(?![-:>])", "+", "data"),
    (r"\^", "|", "data"),
    (r"(?<![&])&(?![&])", "|", "data"),
    (r"\[0\]", "[1]", "data"),
    (r"'d1\b", "'d2", "data"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|busy|pending|done|last|stall|flush|count|first)\b")
ASSIGN = re.compile(r"(<=|=)")


def line_kind(text):
    return "control" if CONTROL_WORDS.search(text) else "data"


def mutate(text, kind):
    code = text.split("//")[0]
    # Mutate only the condition or the right-hand side, never the assignment itself
    offset = 0
    limit = len(code)
    if "if (" in code:
        # Keep to the condition of the if
        offset = code.index("if (") + 3
        depth = 0
        for position in range(offset, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                limit = position + 1
                break
    else:
        assign = re.search(r"\s(<=|=)\s", code)
        if assign is None:
            return None
        offset = assign.end()
    ordered = [op for op in OPERATORS if op[2] == kind] + [op for op in OPERATORS if op[2] != kind]
    for pattern, replacement, _ in ordered:
        match = re.search(pattern, code[offset:limit])
        if match:
            start, end = match.start() + offset, match.end() + offset
            return text[:start] + replacement + text[end:]
    return None


def draw(count, first_id):
    rows = []
    per_kind = {"control": (count + 1) // 2, "data": count // 2}
    taken = {"control": 0, "data": 0}
    for raw in sys.stdin:
        unit, rest = raw.rstrip("\n").split("\t", 1)
        path, line, text = rest.split(":", 2)
        kind = line_kind(text)
        if taken[kind] >= per_kind[kind]:
            continue
        new = mutate(text, kind)
        if new is None or new == text:
            continue
        taken[kind] += 1
        rows.append((f"M{first_id + len(rows):02d}", unit, path, line, kind, text.strip(), new.strip()))
        if sum(taken.values()) >= count:
            break
    for row in rows:
        print("\t".join(row))


def apply(root, copy, path, line, old, new):
    shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git"), dirs_exist_ok=True)
    target = Path(copy) / path
    lines = target.read_text().split("\n")
    index = int(line) - 1
    if lines[index].strip() != old:
        print(f"mutant: line {path}:{line} no longer matches the table")
        return 2
    lines[index] = lines[index].replace(old, new)
    target.write_text("\n".join(lines))
    return 0


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(int(sys.argv[2]), int(sys.argv[3]))
    elif sys.argv[1] == "apply":
        sys.exit(apply(*sys.argv[2:8]))
