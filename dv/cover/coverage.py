#!/usr/bin/env python3
"""Merge the coverage files of a coverage run and report lines, branches and cover points."""

import argparse
import importlib.util
import re
import subprocess
import sys
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER = ROOT / "dv" / "cover"
TARGET = 90.0
HOLES_SHOWN = 8


def load_units():
    spec = importlib.util.spec_from_file_location("mutants", ROOT / "dv" / "mutants" / "mutants.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return {name: patterns for name, (patterns, _) in module.UNITS.items()}


def unit_of(path, units):
    if not path.startswith("rtl/") or path.startswith("rtl/chk/"):
        return None
    for name, patterns in units.items():
        if any(fnmatch(path, pattern) for pattern in patterns):
            return name
    return "top"


def read_points(path):
    """Yield (fields, count) for every point of a merged coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            if line.startswith("C "):
                raise SystemExit(f"coverage: cannot parse '{line[:80]}'")
            continue
        # The database also holds the command line of each build, which has no fields.
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item]
        fields = dict(items)
        if "f" in fields and "l" in fields:
            yield fields, int(match.group(2))


def span_lines(fields):
    lines = []
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_list(path, fields):
    """Entries of a committed list, each with its reason as the last field."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split(None, fields)
        if len(parts) != fields + 1:
            raise SystemExit(f"{path.name}:{number}: needs {fields} fields and a reason")
        entries.append((number, parts))
    return entries


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for n in numbers:
        if spans and n == spans[-1][1] + 1:
            spans[-1][1] = n
        else:
            spans.append([n, n])
    return spans


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=Path)
    options = parser.parse_args()

    merged = options.build / "merged.dat"
    inputs = sorted(p for p in options.build.rglob("*.dat") if p != merged)
    if not inputs:
        print("FAIL coverage: no coverage files under", options.build)
        return 1
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in inputs],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(options.build / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    units = load_units()
    lines = defaultdict(int)  # (file, line) -> hits
    branches = defaultdict(int)  # (file, line, kind, span) -> hits
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        path = fields["f"]
        path = str(Path(path).resolve().relative_to(ROOT)) if Path(path).is_absolute() else path
        kind = fields.get("t", "")
        if kind == "user" and path.startswith("dv/cover/"):
            covers[fields["o"]] += count
        elif unit_of(path, units) and kind == "line":
            for number in span_lines(fields):
                lines[(path, number)] += count
        elif unit_of(path, units) and kind == "branch":
            branches[(path, int(fields["l"]), fields["o"], fields.get("S", ""))] += count

    # EXCLUSIONS
    failed = 0
    for number, line in enumerate((COVER / "exclusions.txt").read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", fields[0])
        if len(fields) != 3 or not match or not fields[2]:
            raise SystemExit(f"exclusions.txt:{number}: needs 'file:lines | first line | reason'")
        site = fields[0]
        path, first, last = match.group(1), int(match.group(2)), int(match.group(3) or match.group(2))
        # The text of the first line must still match, so an entry never drifts onto
        # other code when the file changes.
        source = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
        if first > len(source) or source[first - 1].strip() != fields[1]:
            print(f"FAIL coverage exclusion {site}: the line no longer reads '{fields[1]}'")
            failed += 1
            continue
        found = 0
        for table in (lines, branches):
            for key in [k for k in table if k[0] == path and first <= k[1] <= last]:
                if table[key]:
                    print(f"FAIL coverage exclusion {site}: the excluded line {key[1]} was reached")
                    failed += 1
                del table[key]
                found += 1
        if not found:
            print(f"FAIL coverage exclusion {site}: no coverage point there")
            failed += 1

    known = {}
    for _, (unit, metric, _, reason) in read_list(COVER / "known_misses.txt", 3):
        known[(unit, metric)] = reason

    # FIGURES PER UNIT
    def figures(table, unit):
        keys = [k for k in table if unit in ("block", unit_of(k[0], units))]
        return sum(1 for k in keys if table[k]), len(keys)

    report = []
    for unit in list(units) + ["top", "block"]:
        for metric, table in (("lines", lines), ("branches", branches)):
            hit, total = figures(table, unit)
            share = 100.0 * hit / total if total else 0.0
            figure = f"{metric} {hit}/{total} ({share:.1f}%)"
            listed = known.get((unit, metric))
            if total and share >= TARGET and listed:
                print(f"UNEXPECTED PASS coverage {unit} {figure}, listed as a known miss")
                failed += 1
            elif total and share >= TARGET:
                print(f"PASS coverage {unit} {figure}")
            elif listed:
                print(f"KNOWN FAIL coverage {unit} {figure}: {listed}")
            else:
                print(f"FAIL coverage {unit} {figure}, target {TARGET:.0f}%")
                failed += 1

        # holes, largest first
        missed = defaultdict(set)
        for table in (lines, branches):
            for key, count in table.items():
                if not count and unit_of(key[0], units) == unit:
                    missed[key[0]].add(key[1])
        holes = [(b - a + 1, f"{path}:{a}-{b}" if b > a else f"{path}:{a}")
                 for path, numbers in missed.items() for a, b in ranges(numbers)]
        holes.sort(key=lambda h: (-h[0], h[1]))
        if unit != "block":
            report.append(f"{unit}: " + (", ".join(h[1] for h in holes[:HOLES_SHOWN]) or "none"))
    (options.build / "holes.txt").write_text("\n".join(report) + "\n")

    # COVER POINTS
    declared = []
    for path in sorted(COVER.glob("*.sv")):
        declared += re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", path.read_text(), re.M)
    for name in declared:
        listed = known.get(("cover", name))
        if covers.get(name, 0) and listed:
            print(f"UNEXPECTED PASS cover {name}, listed as a known miss")
            failed += 1
        elif covers.get(name, 0):
            print(f"PASS cover {name} ({covers[name]} hits)")
        elif listed:
            print(f"KNOWN FAIL cover {name}: {listed}")
        else:
            state = "not hit" if name in covers else "missing from the coverage files"
            print(f"FAIL cover {name}: {state}")
            failed += 1

    print(f"coverage: {len(inputs)} coverage files, holes in {options.build / 'holes.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
