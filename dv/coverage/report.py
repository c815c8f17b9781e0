#!/usr/bin/env python3
# =============================================================================
# report.py : line and branch coverage of the RTL per unit
# =============================================================================
import argparse
import fnmatch
import math
import pathlib
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
PROCEDURAL = re.compile(r"^\s*(always|always_ff|always_comb|always_latch)\b", re.MULTILINE)
# A return, alone or as the body of a case item
RETURN = re.compile(r"^\s*(?:[^:;]+:\s*)?return\b")
KINDS = ("line", "branch")
COVER = "user"
COVER_MACRO = re.compile(r"`SN_COVER\(\s*(\w+)\s*,")
PLURAL = {"line": "lines", "branch": "branches"}
BELOW_GOAL = 3


def fail(message):
    sys.exit(f"coverage: {message}")


def floor_percent(hit, count):
    return math.floor(1000.0 * hit / count) / 10.0


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def load_exclusions(path):
    if not path.is_file():
        fail(f"no exclusion file {path}")
    rules = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|", 2)]
        if len(fields) != 3 or not fields[0] or not fields[1]:
            fail(f"unparsed exclusion: {line}")
        if not fields[2]:
            fail(f"exclusion without a reason: {line}")
        rules.append(fields)
    return rules


def load_known(path):
    """Cover points allowed to have no hit, as (file under rtl, cover) with a reason."""
    if not path.is_file():
        fail(f"no known-issue file {path}")
    known = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|", 2)]
        if len(fields) != 3 or not fields[0] or not re.fullmatch(r"\w+", fields[1]):
            fail(f"unparsed known issue: {line}")
        if not fields[2]:
            fail(f"known issue without a reason: {line}")
        known[(fields[0], fields[1])] = fields[2]
    return known


def load_points(path, rtl):
    """Sums the hits of each point of the RTL over instances and benches."""
    if not path.is_file():
        fail(f"no coverage data {path}")
    points = {}
    covers = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            fail(f"unparsed line {path}:{number}: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if "f" not in fields or "l" not in fields or not fields["l"].isdigit():
            fail(f"point without a file or line at {path}:{number}")

        source = pathlib.Path(fields["f"]).resolve()
        if not source.is_relative_to(rtl):
            continue
        kind = fields.get("t", "")
        if kind == COVER:
            if not fields.get("o"):
                fail(f"cover point without a name at {fields['f']}:{fields['l']}")
            key = (source.relative_to(rtl).as_posix(), fields["o"])
            covers[key] = covers.get(key, 0) + int(match.group(2))
            continue
        if kind not in KINDS:
            fail(f"point of type '{kind}' at {fields['f']}:{fields['l']}, only line and branch are counted")

        key = (source.relative_to(rtl).as_posix(), int(fields["l"]), fields.get("n", ""),
               kind, fields.get("o", ""))
        hits, spans = points.get(key, (0, fields.get("S", "")))
        points[key] = (hits + int(match.group(2)), spans)
    return points, covers


def span_lines(spans, line):
    """Source lines that a point counts, as in 45,52 or 180-182."""
    lines = {line}
    for part in filter(None, spans.split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or not (last or first).isdigit():
            fail(f"unparsed line range '{spans}' of a point at line {line}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True, help="cover points known to have no hit")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--units", help="comma-separated units under --rtl, all by default")
    args = parser.parse_args()

    rtl = pathlib.Path(args.rtl).resolve()
    rules = load_exclusions(pathlib.Path(args.exclusions))
    known = load_known(pathlib.Path(args.known))
    points, covers = load_points(pathlib.Path(args.data), rtl)
    if not points:
        fail(f"no points of {args.rtl}/ in {args.data}, nothing was measured")

    units = sorted(p.name for p in rtl.iterdir() if p.is_dir())
    if args.units:
        wanted = args.units.split(",")
        for unit in wanted:
            if unit not in units:
                fail(f"no unit {args.rtl}/{unit}")
        units = wanted

    # Source lines of every measured file
    sources = {}
    for name in sorted({key[0] for key in points}):
        path = rtl / name
        if not path.is_file():
            fail(f"no source {args.rtl}/{name} for its coverage points")
        sources[name] = path.read_text(errors="replace").splitlines()

    # Every file with procedural code must have points, or its unit was not run
    errors = []
    for unit in units:
        for path in sorted((rtl / unit).rglob("*.sv")):
            name = path.relative_to(rtl).as_posix()
            text = path.read_text(errors="replace")
            if name not in sources and PROCEDURAL.search(text):
                errors.append(f"coverage: no data for {args.rtl}/{name}")

    # Cover points named in the RTL, each to be hit at least once
    declared = []
    for unit in units:
        for path in sorted((rtl / unit).rglob("*.sv")):
            name = path.relative_to(rtl).as_posix()
            for cover in COVER_MACRO.findall(path.read_text(errors="replace")):
                declared.append((name, cover))
                if (name, cover) not in covers:
                    errors.append(f"coverage: no data for cover point {cover} of {args.rtl}/{name}")

    # Sort the points
    counts = {unit: {kind: [0, 0] for kind in KINDS} for unit in units}
    rule_hits = [0] * len(rules)
    misses, returns, excluded = [], [], []
    for (name, line, _column, kind, comment), (hits, spans) in sorted(points.items()):
        unit = name.split("/", 1)[0]
        if unit not in counts:
            continue
        lines = sources[name]
        counted = span_lines(spans, line)
        if max(counted) > len(lines):
            fail(f"point beyond the end of {args.rtl}/{name} at line {line}, the data is stale")
        text = lines[line - 1].strip()
        where = f"{args.rtl}/{name}:{line}: {kind} {comment}: {text}"

        matched = [index for index, (pattern, needle, _reason) in enumerate(rules)
                   if fnmatch.fnmatch(pathlib.Path(name).name, pattern) and needle in text]
        if matched:
            rule_hits[matched[0]] += 1
            excluded.append(f"{where} ({hits} hits)")
            continue

        # Verilator 5.052 never counts a point whose lines hold a return in a
        # function, even when it runs (an if arm or a case item), so such a
        # point without hits is left out of the figures and listed on its own
        if hits == 0 and any(RETURN.match(lines[number - 1]) for number in counted):
            returns.append(where)
            continue

        counts[unit][kind][1] += 1
        if hits:
            counts[unit][kind][0] += 1
        else:
            misses.append(where)

    # Table
    def cells(hit, count):
        if not count:
            return f"{'-':>10s} {'-':>7s} {'-':>6s}"
        return f"{hit:10d} {count:7d} {floor_percent(hit, count):5.1f}%"

    below = []
    print(f"{'unit':10s} {'lines hit':>10s} {'of':>7s} {'':>6s}  {'branches hit':>12s} {'of':>7s}")
    total = {kind: [0, 0] for kind in KINDS}
    for unit in units:
        row = counts[unit]
        if not any(row[kind][1] for kind in KINDS):
            continue
        for kind in KINDS:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
            if row[kind][1] and 100.0 * row[kind][0] / row[kind][1] < args.goal:
                below.append(f"{unit} {PLURAL[kind]}")
        print(f"{unit:10s} {cells(*row['line'])}    {cells(*row['branch'])}")
    print(f"{'total':10s} {cells(*total['line'])}    {cells(*total['branch'])}")
    # A cover point listed as a known issue may go without hits, and no other
    cover_misses, known_misses = [], []
    for name, cover in declared:
        if covers.get((name, cover), 0) == 0:
            where = f"{args.rtl}/{name}: cover {cover}"
            if (name, cover) in known:
                known_misses.append(f"{where} ({known[(name, cover)]})")
            else:
                cover_misses.append(where)
    declared_anywhere = {key for key in known if (rtl / key[0]).is_file()
                  and key[1] in COVER_MACRO.findall((rtl / key[0]).read_text(errors="replace"))}
    for name, cover in sorted(set(known) - declared_anywhere):
        errors.append(f"coverage: known issue names cover point {cover} of {args.rtl}/{name},"
                      f" which the RTL does not declare")
    for name, cover in sorted(set(known) & set(declared)):
        if covers.get((name, cover), 0):
            print(f"coverage: known cover point {cover} of {args.rtl}/{name} was hit,"
                  f" so its line of {args.known} can go")
    print()
    print(f"{'unit':10s} {'covers hit':>10s} {'of':>7s}")
    for unit in units:
        mine = [key for key in declared if key[0].split("/", 1)[0] == unit]
        if mine:
            hit = sum(1 for key in mine if covers.get(key, 0))
            print(f"{unit:10s} {hit:10d} {len(mine):7d}")
    if cover_misses:
        below.append("cover points without hits that known_issue.txt does not list")

    for kind in KINDS:
        if not total[kind][1]:
            errors.append(f"coverage: no {kind} points in the measured units")
        elif 100.0 * total[kind][0] / total[kind][1] < args.goal:
            below.append(f"total {PLURAL[kind]}")

    # Listing of misses, left-out returns and exclusions
    listing = ["# Cover points without hits"] + cover_misses
    listing += ["", "# Cover points without hits, known issues"] + known_misses
    listing += ["", "# Points without hits"] + misses
    listing += ["", "# Points without hits over a return in a function, left out"] + returns
    listing += ["", "# Excluded points"] + excluded
    pathlib.Path(args.uncovered).write_text("\n".join(listing) + "\n")

    # Summary
    print(f"coverage: a point is covered when it is hit at least once, goal {args.goal:.0f}%"
          f" of the lines and of the branches of every unit and of the total, and every cover point")
    print(f"coverage: {len(returns)} points without hits over a return in a function left out,"
          f" because Verilator 5.052 never counts them")
    for (pattern, needle, reason), hits in zip(rules, rule_hits):
        print(f"coverage: {hits} points excluded in {pattern} at '{needle}': {reason}")
    print(f"coverage: {len(misses)} points without hits, listed with the rest in {args.uncovered}")
    print(f"coverage: {len(cover_misses) + len(known_misses)} of {len(declared)} cover points"
          f" without hits, a cover point counting as hit when any instance hits it")
    for miss in known_misses:
        print(f"coverage: known issue, no hit on {miss}")
    for error in errors:
        print(error)
    if errors:
        return 1
    if below:
        print(f"coverage: below the goal: {', '.join(below)}")
        return BELOW_GOAL
    print(f"coverage: every unit and the total at or above {args.goal:.0f}%")
    if known_misses:
        print(f"coverage: KNOWN, {len(known_misses)} cover points without hits are known issues")
    return 0


if __name__ == "__main__":
    sys.exit(main())
