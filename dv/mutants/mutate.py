#!/usr/bin/env python3
# Mutant operators and table handling
"""Apply the fixed list of one-line fault operators.

draw:   read candidate lines (unit, file:line:text) on stdin, already shuffled by shuf,
        and print table rows for the first COUNT lines that an operator applies to,
        half of them control lines and half datapath lines.
apply:  copy a tree and apply one row of the table to the copy.
refresh: follow rows whose text moved to another line, and retire rows whose text is gone.
miter:  write a module that runs a module and its mutant side by side from reset and asserts equal outputs.
"""
import json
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


def draw(count, first_id, control=None, table=None):
    rows = []
    control = (count + 1) // 2 if control is None else control
    per_kind = {"control": control, "data": count - control}
    taken = {"control": 0, "data": 0}

    # Skip lines that already carry a row, and the lines of retired rows, which would give the same fault
    drawn = set()
    retired = set()
    if table and Path(table).exists():
        for raw in Path(table).read_text().split("\n"):
            fields = raw.split("\t")
            if len(fields) >= 6 and re.match(r"M\d+$", fields[0]):
                drawn.add((fields[2], fields[5]))
            gone = re.match(r"# removed M\d+: (\S+) line (\d+),", raw)
            if gone:
                retired.add((gone.group(1), gone.group(2)))
    for raw in sys.stdin:
        unit, rest = raw.rstrip("\n").split("\t", 1)
        path, line, text = rest.split(":", 2)
        if (path, text.strip()) in drawn or (path, line) in retired:
            continue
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


def locate(lines, line, old):
    """Index of the line that holds the old text: the stated line, else the nearest line with the same text."""
    index = int(line) - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def apply(root, copy, path, line, old, new):
    shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git"), dirs_exist_ok=True)
    target = Path(copy) / path
    if not target.exists():
        print(f"mutant: {path} is gone")
        return 2
    lines = target.read_text().split("\n")
    index = locate(lines, line, old)
    if index is None:
        print(f"mutant: the text of {path}:{line} is gone")
        return 2
    if index != int(line) - 1:
        print(f"mutant: the text of {path}:{line} moved to line {index + 1}")
    lines[index] = lines[index].replace(old, new)
    target.write_text("\n".join(lines))
    return 0


def refresh(table):
    """Renumber moved rows, retire rows whose text is gone, and print the units that lost rows."""
    lost = []
    out = []
    for raw in Path(table).read_text().split("\n"):
        fields = raw.split("\t")
        if raw.startswith("#") or len(fields) < 8 or not re.match(r"M\d+$", fields[0]):
            out.append(raw)
            continue
        ident, unit, path, line, old = fields[0], fields[1], fields[2], fields[3], fields[5]
        source = Path(path)
        index = locate(source.read_text().split("\n"), line, old) if source.exists() else None
        if index is None:
            out.append(f"# removed {ident}: {path} line {line}, its text is gone from the RTL")
            print(f"refresh: {ident} retired, the text of {path}:{line} is gone", file=sys.stderr)
            lost.append((unit, fields[4]))
            continue
        if index != int(line) - 1:
            print(f"refresh: {ident} follows its text from line {line} to {index + 1}", file=sys.stderr)
            fields[3] = str(index + 1)
        out.append("\t".join(fields))
    Path(table).write_text("\n".join(out))
    for unit in sorted({unit for unit, _ in lost}):
        kinds = [kind for name, kind in lost if name == unit]
        print(f"{unit}\t{len(kinds)}\t{kinds.count('control')}")


def miter(ports_json, module):
    ports = json.loads(Path(ports_json).read_text())["modules"][module]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    outputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "output"]
    print("// Mutant equivalence miter\n")
    print("module nbl_equiv_miter (")
    print(",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs))
    print(");")
    for name, width in outputs:
        print(f"  logic [{width - 1}:0] gold_{name};")
        print(f"  logic [{width - 1}:0] gate_{name};")
    for instance, kind in (("gold", module), ("gate", f"{module}_mutant")):
        links = [f".{name}({name})" for name, _ in inputs] + [f".{name}({instance}_{name})" for name, _ in outputs]
        print(f"  {kind} {instance} (\n      " + ",\n      ".join(links) + "\n  );")
    print("\n  // Start both copies in reset")
    print("  logic started = 1'b0;")
    print("  always_ff @(posedge clk[0]) started <= 1'b1;")
    print("  always_comb if (!started) assume (!rst_n);")
    same = " &&\n      ".join(f"gold_{name} == gate_{name}" for name, _ in outputs)
    print(f"  always_comb if (started) assert (\n      {same});")
    print("endmodule")


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(int(sys.argv[2]), int(sys.argv[3]), int(sys.argv[4]) if len(sys.argv) > 4 and sys.argv[4] else None,
             sys.argv[5] if len(sys.argv) > 5 else None)
    elif sys.argv[1] == "apply":
        sys.exit(apply(*sys.argv[2:8]))
    elif sys.argv[1] == "refresh":
        refresh(sys.argv[2])
    elif sys.argv[1] == "miter":
        miter(sys.argv[2], sys.argv[3])
