#!/usr/bin/env python3
# =============================================================================
# report.py : line and branch coverage of the RTL from annotated sources
# =============================================================================
"""Reads the sources that verilator_coverage --annotate wrote and counts the
coverage points on RTL lines, less the excluded lines of exclusions.txt."""
import argparse
import fnmatch
import pathlib
import re
import sys

POINT = re.compile(r"^([ %~])(\d{6})\s")


def load_exclusions(path):
    rules = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, text, reason = (field.strip() for field in line.split("|", 2))
        if not reason:
            sys.exit(f"coverage: exclusion without a reason: {line}")
        rules.append((pattern, text))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("annotated")
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    rules = load_exclusions(pathlib.Path(args.exclusions))
    rtl_names = {p.name for p in pathlib.Path(args.rtl).rglob("*.sv")}
    annotated = pathlib.Path(args.annotated)
    files = sorted(p for p in annotated.iterdir() if p.name in rtl_names)
    if not files:
        sys.exit("coverage: no annotated RTL files, nothing was measured")

    total = covered = excluded = 0
    rows = []
    misses = []
    for path in files:
        file_total = file_covered = 0
        for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
            match = POINT.match(line)
            if not match:
                continue
            source = line[8:]
            if any(fnmatch.fnmatch(path.name, pattern) and text in source for pattern, text in rules):
                excluded += 1
                continue
            file_total += 1
            if match.group(1) != "%":
                file_covered += 1
            else:
                misses.append(f"{path.name}:{number}: {source.strip()}")
        total += file_total
        covered += file_covered
        if file_total:
            rows.append((path.name, file_covered, file_total))

    pathlib.Path(args.uncovered).write_text("\n".join(misses) + "\n")
    for name, hit, count in rows:
        print(f"{name:32s} {hit:6d} / {count:6d}  {100.0 * hit / count:6.1f}%")
    percent = 100.0 * covered / total
    print(f"coverage: {covered} of {total} line and branch points of the RTL, {percent:.1f}%,"
          f" {excluded} excluded, goal {args.goal:.0f}%")
    print(f"coverage: uncovered points listed in {args.uncovered}")
    return 0 if percent >= args.goal else 3


if __name__ == "__main__":
    sys.exit(main())
