#!/usr/bin/env python3
# =============================================================================
# mutate.py : line classes, fault operators and table access
# =============================================================================
import csv
import re
import sys

COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "result"]

# Lines that carry no logic of their own
SKIP = re.compile(
    r"^\s*($|//|`|module\b|endmodule|import\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|typedef\b|package\b|endpackage|function\b|"
    r"endfunction|begin\b|end\b|else\s*(begin)?\s*$|always_(ff|comb)\b|"
    r"case\b|unique\b|endcase|default\s*:\s*begin|for\s*\(|genvar\b|\.\w+\s*\(|\)|"
    r"\w+\s+#?\(?\s*$|logic\b[^=]*;\s*$)"
)
CONTROL_NAME = re.compile(
    r"state|valid|ready|busy|full|empty|count|ptr|sel|grant|req|ack|enable|"
    r"stall|hold|occupied|pending|last|first|start|done|parity|owner|gen|turn|"
    r"drop|head|tail|step|phase"
)
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")

OPERATORS = {
    "invert-condition": (re.compile(r"\bif \((.*)\)(\s*begin)?\s*$"), r"if (!(\1))\2"),
    "swap-equality": (re.compile(r"(?<![=!<>])(==|!=)(?!=)"), None),
    "swap-add-sub": (re.compile(r" ([+-]) "), None),
    "off-by-one": (re.compile(r"(?<![\w'.])(\d+)(?![\w'.])|(?<='d)(\d+)"), None),
    "stuck-bit": (re.compile(r"^(\s*[\w\[\]\.:+ ]+\s*<?=\s*)(.+);\s*$"), r"\1(\2) | 1'b1;"),
    "swap-and-or": (re.compile(r"(&&|\|\|)"), None),
    "drop-reset": (None, None),
}


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def reset_lines(lines):
    """Line numbers of assignments inside a reset branch."""
    inside = False
    result = set()
    for number, text in enumerate(lines, 1):
        if RESET_IF.search(text):
            inside = True
            continue
        if inside and re.match(r"^\s*end\b", text):
            inside = False
        if inside and "<=" in text:
            result.add(number)
    return result


def operators_for(text, in_reset):
    names = []
    for name, (pattern, _) in OPERATORS.items():
        if name == "drop-reset":
            if in_reset:
                names.append(name)
        elif name == "stuck-bit":
            match = pattern.search(text)
            # A literal right-hand side with bit 0 set would give an identical mutant
            literal = match and re.fullmatch(r"\d*'b?[01]*1|'1", match.group(2).strip())
            if not in_reset and match and not literal and not text.strip().startswith("if"):
                names.append(name)
        elif pattern.search(text):
            names.append(name)
    return names


def mutate(text, name):
    pattern, replacement = OPERATORS[name]
    if name == "drop-reset":
        return ""
    if name == "swap-equality":
        return pattern.sub(lambda m: "!=" if m.group(1) == "==" else "==", text, count=1)
    if name == "swap-add-sub":
        return pattern.sub(lambda m: " - " if m.group(1) == "+" else " + ", text, count=1)
    if name == "swap-and-or":
        return pattern.sub(lambda m: "||" if m.group(1) == "&&" else "&&", text, count=1)
    if name == "off-by-one":
        return pattern.sub(lambda m: str(int(m.group(0)) + 1), text, count=1)
    return pattern.sub(replacement, text, count=1)


def assertion_lines(lines):
    """Line numbers of assertion macros, continuation lines included."""
    result = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        if depth == 0 and "`SN_" not in text:
            continue
        result.add(number)
        depth += text.count("(") - text.count(")")
        depth = max(depth, 0)
    return result


def candidates(paths):
    for path in paths:
        lines = read_lines(path)
        resets = reset_lines(lines)
        checks = assertion_lines(lines)
        for number, text in enumerate(lines, 1):
            in_reset = number in resets
            if not in_reset and SKIP.match(text):
                continue
            if number in checks or not operators_for(text, in_reset):
                continue
            control = in_reset or re.search(r"\bif\b|\?", text) or CONTROL_NAME.search(
                text.split("=")[0])
            print(f"{path}:{number}:{'control' if control else 'data'}")


def ops(path, line):
    lines = read_lines(path)
    for name in operators_for(lines[line - 1], line in reset_lines(lines)):
        print(name)


def row(unit, path, line, name, test):
    old = read_lines(path)[line - 1]
    table = "dv/mutants/table.csv"
    with open(table) as handle:
        count = sum(1 for _ in csv.DictReader(handle))
    writer = csv.writer(sys.stdout, lineterminator="\n")
    writer.writerow([f"m{count + 1:02d}", unit, path, line, name, old, mutate(old, name), test, ""])


def load(table):
    with open(table) as handle:
        return list(csv.DictReader(handle))


def list_rows(table):
    for entry in load(table):
        print(entry["id"], entry["test"], entry["result"].split(":")[0] or "-")


def apply(table, ident, root):
    entry = next(e for e in load(table) if e["id"] == ident)
    path = f"{root}/{entry['file']}"
    lines = read_lines(path)
    number = int(entry["line"])
    if lines[number - 1] != entry["old"]:
        matches = [i for i, text in enumerate(lines, 1) if text == entry["old"]]
        if len(matches) != 1:
            print(f"{ident}: line gone from {entry['file']}")
            sys.exit(3)
        number = matches[0]
    lines[number - 1] = entry["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


USAGE = """usage:
  mutate.py candidates FILE...
  mutate.py ops FILE LINE
  mutate.py row UNIT FILE LINE OPERATOR TEST
  mutate.py list TABLE
  mutate.py apply TABLE ID ROOT"""


def main():
    if len(sys.argv) < 3:
        sys.exit(USAGE)
    command, args = sys.argv[1], sys.argv[2:]
    if command == "candidates":
        candidates(args)
    elif command == "ops":
        ops(args[0], int(args[1]))
    elif command == "row":
        row(args[0], args[1], int(args[2]), args[3], args[4])
    elif command == "list":
        list_rows(args[0])
    elif command == "apply":
        apply(*args)
    else:
        sys.exit(USAGE)


if __name__ == "__main__":
    main()
