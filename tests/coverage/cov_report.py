#!/usr/bin/env python3
"""Coverage verdict of make coverage from the merged Verilator data: rtl/ line
and branch figures (testbench hierarchies folded, waivers.txt exclusions
removed) as verilator_coverage reports them, and every named cover point with
the test plan's cover points of cover_points.txt. Exit 0 only if all hold.
"""
import re
import subprocess
import sys
from collections import defaultdict

LIMIT_PCT = 90.0
KINDS = ("line", "branch")


def load_points(path):
    """Coverage points of a .dat file: (fields, count) per 'C' line."""
    points = []
    with open(path, encoding="latin-1") as data:
        for text in data:
            if not text.startswith("C "):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise SystemExit(f"coverage: unparsed line in {path}: {text[:80]!r}")
            fields = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01") if kv)
            points.append((fields, int(match.group(2))))
    return points


def parse_table(path, columns):
    """Rows of a '|'-separated table file; '#' starts a comment line."""
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            cells = [cell.strip() for cell in text.split("|")]
            if len(cells) != columns or not all(cells):
                raise SystemExit(f"coverage: {path}:{number}: expected {columns} fields")
            rows.append((number, cells))
    return rows


def main():
    merged, waivers_path, map_path, out_path, tool = sys.argv[1:6]
    points = load_points(merged)
    failures = []

    # One RTL point per source position, whatever testbench hierarchy ran it
    rtl = {}
    for fields, count in points:
        if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in KINDS:
            continue
        key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields["o"])
        if key not in rtl:
            module = fields["page"].split("/", 1)[1]
            rtl[key] = [dict(fields, h=module), 0]
        rtl[key][1] += count
    if not rtl:
        raise SystemExit("coverage: no line or branch point of rtl/ in the data")

    sources = {}

    def source(path):
        if path not in sources:
            with open(path) as text:
                sources[path] = text.read().split("\n")
        return sources[path]

    # Exclusions: a line number, or a code pattern found on exactly one line
    waived = {}
    for number, (path, where, reason) in parse_table(waivers_path, 3):
        lines = source(path)
        if where.startswith("line "):
            hits = [int(where[5:])]
        else:
            hits = [idx + 1 for idx, text in enumerate(lines) if where in text]
        if len(hits) != 1:
            failures.append(f"waiver {waivers_path}:{number} matches {len(hits)} lines of {path}")
            continue
        keys = [key for key in rtl if key[0] == path and key[1] == hits[0]]
        if not keys:
            failures.append(f"waiver {waivers_path}:{number} matches no coverage point")
        for key in keys:
            waived[key] = reason
            if rtl[key][1] > 0:
                failures.append(f"waived point {path}:{key[1]} {key[3]} {key[4]} was hit "
                                f"{rtl[key][1]} times: its reason no longer holds")

    kept = {key: value for key, value in rtl.items() if key not in waived}
    with open(out_path, "w", encoding="latin-1") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in kept.values():
            body = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{body}' {count}\n")

    # Figures as verilator_coverage reports them for the kept points
    report = subprocess.run([tool, "--report", "summary", out_path], capture_output=True,
                            text=True, check=False)
    figures = {}
    for kind in KINDS:
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", report.stdout, re.M)
        if report.returncode != 0 or not match:
            raise SystemExit(f"coverage: no {kind} figure from {tool}:\n{report.stdout}"
                             f"{report.stderr}")
        figures[kind] = (int(match.group(1)), int(match.group(2)))
        own = [key for key in kept if key[3] == kind]
        if figures[kind] != (sum(kept[key][1] > 0 for key in own), len(own)):
            failures.append(f"{kind}: {tool} counts {figures[kind]}, the kept points differ")

    print("Coverage of rtl/ (all unit and top tests of the list, merged):")
    for kind in KINDS:
        hit, total = figures[kind]
        pct = 100.0 * hit / total if total else 0.0
        verdict = "ok" if total and pct >= LIMIT_PCT else "BELOW LIMIT"
        print(f"  {kind:6} {pct:5.1f}% ({hit}/{total} points), limit {LIMIT_PCT:.0f}%: {verdict}")
        if verdict != "ok":
            failures.append(f"{kind} coverage {pct:.1f}% below {LIMIT_PCT:.0f}%")
    print(f"  excluded points: {len(waived)} (tests/cases/oxbow_monitor/coverage_waivers.txt)")
    for key, reason in sorted(waived.items()):
        print(f"    {key[0]}:{key[1]} {key[3]} {key[4]}: {reason}")
    missed = sorted(key for key in kept if kept[key][1] == 0)
    print(f"  uncovered points: {len(missed)}")
    for key in missed:
        print(f"    {key[0]}:{key[1]} {key[3]} {key[4]}: {source(key[0])[key[1] - 1].strip()}")

    # Named cover points: cover properties by module, covergroup bins by name
    named = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "user" and fields.get("f", "").startswith(("rtl/", "tests/")):
            named[fields["page"].split("/", 1)[1] + "." + fields["o"]] += count
        elif kind == "covergroup":
            named[fields["h"]] += count
    mapped = set()
    print("Cover points of the test plan:")
    for number, (plan_point, name) in parse_table(map_path, 2):
        mapped.add(name)
        count = named.get(name)
        if count is None:
            failures.append(f"{map_path}:{number}: cover point {name} not in the data")
            print(f"  {plan_point:34} {name:48} MISSING")
        else:
            print(f"  {plan_point:34} {name:48} {count}")
            if count == 0:
                failures.append(f"test-plan cover point {name} ({plan_point}) never hit")
    print("Other cover points:")
    for name in sorted(set(named) - mapped):
        print(f"  {name:83} {named[name]}")
        if named[name] == 0:
            failures.append(f"cover point {name} never hit")

    for failure in failures:
        print(f"COVERAGE FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
