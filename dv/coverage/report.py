#!/usr/bin/env python3
"""Merge the Verilator coverage of every test run and report RTL line and branch coverage."""
import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90.0


def read_points(paths):
    # key: (file, type, line, comment, span); value: total count over all runs
    points = collections.Counter()
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as dat:
            for text in dat:
                match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                key = (fields.get("f", ""), fields.get("t", ""), int(fields.get("l", "0")),
                       fields.get("o", ""), fields.get("S", fields.get("l", "")))
                points[key] += int(match.group(2))
    return points


def span_lines(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines


def read_exclusions(path):
    # file<TAB>line<TAB>reason; every point on that line is left out
    excluded = set()
    if not os.path.exists(path):
        return excluded
    with open(path, encoding="utf-8") as table:
        for text in table:
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) < 3 or not parts[2].strip():
                sys.exit(f"exclusion without a reason: {text.strip()}")
            excluded.add((parts[0], int(parts[1])))
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="folder with one subfolder per test")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-list", required=True, help="cover points of the test plan: checker file and label on each line")
    parser.add_argument("--known", required=True, help="known-issue list: NAME REASON a line")
    parser.add_argument("--results", required=True, help="file that gets one PASS, FAIL or KNOWN line a check")
    args = parser.parse_args()

    known = {}
    with open(args.known, encoding="utf-8") as table:
        for text in table:
            if text.strip() and not text.startswith("#"):
                name, _, reason = text.strip().partition(" ")
                known[name] = reason
    verdicts = []

    def verdict(name, passed, text):
        word = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
        line = f"{word:<6} {name}: {text}" + (f" [{known[name]}]" if word == "KNOWN" else "")
        print(line)
        verdicts.append(line)
        return word == "FAIL"

    paths = sorted(glob.glob(os.path.join(args.runs, "*", "vlt-coverage.dat")))
    if not paths:
        with open(args.results, "a", encoding="utf-8") as out:
            out.write("FAIL   coverage: no coverage data; run make test first\n")
        print("FAIL   coverage: no coverage data; run make test first")
        return 1
    points = read_points(paths)
    excluded = read_exclusions(args.exclusions)

    def in_rtl(name):
        return name.startswith("rtl/") and not name.startswith("rtl/common/sim/")

    line_hit = collections.defaultdict(dict)
    branch = collections.defaultdict(lambda: [0, 0])
    cover = {}
    for (name, kind, line, comment, span), count in points.items():
        if kind == "user":
            cover[(name, comment)] = cover.get((name, comment), 0) + count
        if not in_rtl(name) or (name, line) in excluded:
            continue
        if kind in ("line", "branch"):
            for covered in span_lines(str(span)) or {line}:
                if (name, covered) in excluded:
                    continue
                line_hit[name][covered] = line_hit[name].get(covered, False) or count > 0
        if kind == "branch":
            branch[name][1] += 1
            branch[name][0] += count > 0

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(set(line_hit) | set(branch)):
        # units by their prefix, common modules by file
        if name.startswith("rtl/units/"):
            unit = re.sub(r"^rtl/units/(rbx_[a-z0-9]+?)(_[a-z0-9_]+)?\.v$", r"\1", name)
        else:
            unit = os.path.splitext(os.path.basename(name))[0]
        hits = line_hit[name]
        units[unit][0] += sum(hits.values())
        units[unit][1] += len(hits)
        units[unit][2] += branch[name][0]
        units[unit][3] += branch[name][1]

    print(f"{'unit':<16} {'lines':>14} {'branches':>14}")
    totals = [0, 0, 0, 0]
    for unit, (lh, lt, bh, bt) in sorted(units.items()):
        print(f"{unit:<16} {lh:>6}/{lt:<6} {100.0 * lh / max(lt, 1):5.1f}% {bh:>6}/{bt:<6} {100.0 * bh / max(bt, 1):5.1f}%")
        totals = [a + b for a, b in zip(totals, (lh, lt, bh, bt))]
    line_pct = 100.0 * totals[0] / max(totals[1], 1)
    branch_pct = 100.0 * totals[2] / max(totals[3], 1)
    print(f"{'total':<16} {totals[0]:>6}/{totals[1]:<6} {line_pct:5.1f}% {totals[2]:>6}/{totals[3]:<6} {branch_pct:5.1f}%")
    print(f"{len(paths)} runs merged, {len(excluded)} excluded lines")

    status = 0
    for label, what, pct in (("line", "lines", line_pct), ("branch", "branches", branch_pct)):
        status |= verdict(f"coverage_{label}", pct >= TARGET, f"{pct:.1f}% of RTL {what} (target {TARGET:.0f}%)")

    with open(args.cover_list, encoding="utf-8") as plan:
        wanted = [text.split() for text in plan if text.strip() and not text.startswith("#")]
    missed = []
    for name, label, *_ in wanted:
        if cover.get((name, label), 0) == 0:
            missed.append(f"{os.path.basename(name)} {label}")
    status |= verdict("coverage_points", not missed,
                      f"{len(wanted) - len(missed)} of {len(wanted)} cover points of the test plan hit"
                      + (f" (missed: {', '.join(missed)})" if missed else ""))
    with open(args.results, "a", encoding="utf-8") as out:
        out.write("\n".join(verdicts) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
