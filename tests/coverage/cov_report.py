#!/usr/bin/env python3
"""Coverage verdict of one block from its merged Verilator data: line and branch
points of the rtl/<block>/ and rtl/common/ files of its file list (folded over
the bench hierarchies, waived points removed), each at least 90 %; every waiver
has a reason and matches only points never hit; every named cover point is in
the data and hit. Usage: cov_report.py merged.dat rtl/<block>.f cover_points.txt
coverage_waivers.txt. Exit 0 only if all hold.
"""
import os
import re
import sys
from collections import defaultdict

LIMIT_PCT = 90.0
KINDS = ("line", "branch")


def table(path, columns):
    """Rows of a '|'-separated table; '#' lines and blank lines are skipped."""
    rows = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            cells = [cell.strip() for cell in line.split("|")]
            if len(cells) != columns or not all(cells):
                sys.exit(f"coverage: {path}:{number}: unparsed line (expected {columns} fields)")
            rows.append((number, cells))
    return rows


def main():
    merged, file_list, points_path, waivers_path = sys.argv[1:5]
    block = os.path.basename(file_list)[: -len(".f")]
    with open(file_list, encoding="utf-8") as text:
        files = {line.strip() for line in text
                 if line.strip().startswith((f"rtl/{block}/", "rtl/common/"))}
    if not files:
        sys.exit(f"coverage: no rtl/{block}/ or rtl/common/ file in {file_list}")

    root = os.getcwd() + os.sep

    def own_source(path):
        # Sources named through build.args carry the absolute repository path
        path = path[len(root):] if path.startswith(root) else path
        return path in files or path.startswith(f"tests/{block}/")

    # Points: code points keyed by source position, whatever hierarchy ran them
    code = defaultdict(int)
    named = defaultdict(int)
    with open(merged, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            try:
                fields = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01") if kv)
                kind, count = fields["t"], int(match.group(2))
            except (AttributeError, ValueError, KeyError):
                sys.exit(f"coverage: {merged}:{number}: unparsed line {line[:80]!r}")
            if kind in KINDS and fields.get("f") in files:
                code[(fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields["o"])] += count
            elif kind in ("user", "covergroup") and not own_source(fields.get("f", "")):
                continue  # another block's instance in the bench (its own report counts it)
            elif kind == "user":
                named[fields["page"].split("/", 1)[-1] + "." + fields["o"]] += count
            elif kind == "covergroup":
                named[fields["h"]] += count
    failures = []

    # Waivers: '<file> | line N or a code pattern on exactly one line | <reason>'
    waived = {}
    for number, (path, where, reason) in table(waivers_path, 3):
        where_at = f"{waivers_path}:{number}"
        if path not in files:
            failures.append(f"waiver {where_at}: {path} is not a file of {file_list}")
            continue
        with open(path, encoding="utf-8") as text:
            lines = text.read().split("\n")
        if where.startswith("line ") and where[5:].isdigit():
            hits = [int(where[5:])]
        else:
            hits = [index + 1 for index, line in enumerate(lines) if where in line]
        if len(hits) != 1:
            failures.append(f"waiver {where_at} matches {len(hits)} lines of {path}")
            continue
        keys = [key for key in code if key[0] == path and key[1] == hits[0]]
        if not keys:
            failures.append(f"waiver {where_at} matches no coverage point")
        for key in keys:
            waived[key] = reason
            if code[key] > 0:
                failures.append(f"waived point {path}:{key[1]} {key[3]} was hit {code[key]} "
                                f"times: the reason of {where_at} no longer holds")

    print(f"Coverage of {block} ({len(files)} files of {file_list}, all runs merged):")
    for kind in KINDS:
        kept = [key for key in code if key[3] == kind and key not in waived]
        hit = sum(code[key] > 0 for key in kept)
        pct = 100.0 * hit / len(kept) if kept else 0.0
        verdict = "ok" if kept and pct >= LIMIT_PCT else "BELOW LIMIT"
        print(f"  {kind:6} {pct:5.1f}% ({hit}/{len(kept)} points), limit {LIMIT_PCT:.0f}%: {verdict}")
        if verdict != "ok":
            failures.append(f"{kind} coverage {pct:.1f}% ({hit}/{len(kept)}) under {LIMIT_PCT:.0f}%")
        for key in sorted(key for key in kept if code[key] == 0):
            print(f"    not hit: {key[0]}:{key[1]} {kind} {key[4]}")
    print(f"  excluded points: {len(waived)} ({waivers_path})")
    for key, reason in sorted(waived.items()):
        print(f"    {key[0]}:{key[1]} {key[3]}: {reason}")

    # Cover points: '<test-plan point> | <coverage point>'; every named point must be hit
    listed = set()
    print(f"Cover points of the test plan ({points_path}):")
    for number, (plan_point, name) in table(points_path, 2):
        listed.add(name)
        count = named.get(name)
        print(f"  {plan_point:34} {name:48} {'MISSING' if count is None else count}")
        if count is None:
            failures.append(f"{points_path}:{number}: cover point {name} not in the data")
        elif count == 0:
            failures.append(f"cover point {name} ({plan_point}) never hit")
    print("Other cover points:")
    for name in sorted(set(named) - listed):
        print(f"  {name:83} {named[name]}")
        if named[name] == 0:
            failures.append(f"cover point {name} never hit")
    plan_points = {cells[0] for _, cells in table(points_path, 2)}
    print(f"  {len(plan_points)} test-plan points over {len(listed)} coverage points, "
          f"{len(set(named) - listed)} other cover points")

    for failure in failures:
        print(f"COVERAGE FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
