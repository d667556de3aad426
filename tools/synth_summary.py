#!/usr/bin/env python3
"""Summary of one gatesyn run of tools/synth.tcl: area by unit and the failing endpoints.

usage: tools/synth_summary.py OUTDIR BUILD TOP

Every line of the reports must be understood, and every report must be there, or the summary
fails with status 1.
"""

import re
import sys
from collections import OrderedDict
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?"
SKIPPED = re.compile(r"^(# generated-by: .*|\s*)$")


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path}: report empty")
    return [line for line in text.splitlines() if not SKIPPED.match(line)]


def parse_cells(path):
    """Cells, registers and area of each module, macros apart."""
    modules = OrderedDict()
    current = None
    hierarchy = False
    patterns = [
        (re.compile(r"^=== design hierarchy ===$"), "hierarchy"),
        (re.compile(r"^=== (\S+) ===$"), "module"),
        (re.compile(r"^\s*([0-9]+)\s+-\s+(ports|port bits|submodules)$"), "skip"),
        (re.compile(r"^\s*([0-9]+)\s+-\s+(\S+)$"), "submodule"),
        (re.compile(rf"^\s*([0-9]+)\s+({NUMBER})\s+cells$"), "total"),
        (re.compile(rf"^\s*([0-9]+)\s+({NUMBER})\s+(\S+)$"), "cell"),
        (re.compile(rf"^\s*Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})$"), "area"),
        (re.compile(rf"^\s*of which used for sequential elements: ({NUMBER}) \(.*\)$"), "skip"),
    ]
    for line in lines_of(path):
        for pattern, kind in patterns:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: line not understood: {line!r}")
        if kind == "hierarchy":
            hierarchy = True
            current = None
        elif kind == "module":
            current = modules.setdefault(
                match.group(1),
                {"cells": 0, "area": 0.0, "registers": 0, "macros": 0, "macro_area": 0.0,
                 "submodules": {}},
            )
        elif kind == "submodule" and current is not None:
            current["submodules"][match.group(2)] = int(match.group(1))
        elif kind == "cell" and current is not None:
            count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
            if cell.startswith("RM_"):
                current["macros"] += count
                current["macro_area"] += area
            elif re.match(r"^sg13g2_(s?dfr|dll|dlh)", cell):
                current["registers"] += count
        elif kind == "total" and current is not None:
            current["cells"] = int(match.group(1))
            current["area"] = float(match.group(2))
    if not hierarchy and len(modules) > 1:
        raise ReportError(f"{path}: design hierarchy section missing")
    if not modules:
        raise ReportError(f"{path}: no module found")
    return modules


def parse_results(path):
    values = {}
    for line in lines_of(path):
        match = re.match(rf"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory)"
                         rf" ({NUMBER}|none)(?: s| MB)?$", line)
        if match:
            values[match.group(1)] = match.group(2)
        elif not line.startswith("slacks are by ideal clocks"):
            raise ReportError(f"{path}: line not understood: {line!r}")
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


def parse_endpoints(path):
    ends = []
    pattern = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
    text = path.read_text() if path.is_file() else None
    if text is None:
        raise ReportError(f"{path}: report missing")
    if not text.strip():
        raise ReportError(f"{path}: report empty")
    for line in text.splitlines():
        if SKIPPED.match(line) or line == "no path is found":
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}: line not understood: {line!r}")
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


def parse_estimate(path):
    """Paths of the layout estimate, as (start, end, slack)."""
    paths = []
    known = re.compile(r"^(Module \S+: period |Figures |Times count |Cells have no names |"
                       r"Operators that were built whole|\s+arrival\s+load\s+slew\s+pins\s+cell$|"
                       r"\s+[0-9.]+\s)")
    pattern = re.compile(rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
                         rf"is needed at {NUMBER}, slack ({NUMBER})$")
    for line in lines_of(path):
        match = pattern.match(line)
        if match:
            paths.append((match.group(1), match.group(2), float(match.group(3))))
        elif not known.match(line):
            raise ReportError(f"{path}: line not understood: {line!r}")
    if not paths:
        raise ReportError(f"{path}: no path")
    return sorted(paths, key=lambda path: path[2])


FANOUT_HIGH = 8


def parse_depth(path):
    """The worst path of each failing group, cell by cell, as dictionaries."""
    lines = lines_of(path)
    header = re.match(r"^groups ([0-9]+)$", lines[0])
    if not header:
        raise ReportError(f"{path}: line not understood: {lines[0]!r}")
    paths = []
    current = None
    patterns = [
        (re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$"), "end"),
        (re.compile(r"^Startpoint (\S+), rising edge of clk$"), "start"),
        (re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"), "skip"),
        (re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+input delay and latency$"), "skip"),
        (re.compile(rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+([0-9]+)\s+{NUMBER}\s+{NUMBER}\s+\S+ \(port\) \S+$"),
         "port"),
        (re.compile(rf"^\s+({NUMBER})\s+{NUMBER} [v^]\s+([0-9]+)\s+{NUMBER}\s+{NUMBER}\s+"
                    r"(\S+) -> \S+ \((\S+)\) \S+$"), "cell"),
        (re.compile(rf"^\s+{NUMBER}\s+arrival at \S+ \(\S+\)$"), "skip"),
        (re.compile(rf"^\s+{NUMBER}\s+required$"), "skip"),
        (re.compile(rf"^\s+({NUMBER})\s+slack \((violated|met)\)$"), "slack"),
    ]
    for line in lines[1:]:
        for pattern, kind in patterns:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: line not understood: {line!r}")
        if kind == "end":
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None,
                       "stages": [], "closed": False}
            paths.append(current)
        elif current is None or current["closed"]:
            if kind != "skip":
                raise ReportError(f"{path}: line outside a path: {line!r}")
        elif kind == "start":
            current["start"] = match.group(1)
        elif kind == "cell":
            current["stages"].append((float(match.group(1)), int(match.group(2)), match.group(3)))
        elif kind == "slack":
            current["closed"] = True
    if len(paths) != int(header.group(1)):
        raise ReportError(f"{path}: {len(paths)} paths for {header.group(1)} groups")
    for entry in paths:
        if entry["start"] is None or not entry["closed"]:
            raise ReportError(f"{path}: path to {entry['end']} is incomplete")
        # The launching register's clock-to-output is no level of logic.
        stages = entry["stages"]
        if stages and stages[0][2].endswith("/CLK"):
            stages = stages[1:]
        entry["levels"] = len(stages)
        entry["fanout"] = max([stage[1] for stage in stages], default=0)
        delays = sorted(stage[0] for stage in stages)
        median = delays[len(delays) // 2] if delays else 0.0
        # A path fails by fan-out or wire load when its slow high fan-out stages alone, measured
        # against the median stage of the path, account for the miss. Otherwise it has too many
        # levels for the clock.
        excess = sum(max(0.0, stage[0] - median) for stage in stages if stage[1] >= FANOUT_HIGH)
        entry["excess"] = excess
        entry["cause"] = "fan-out" if excess >= -entry["slack"] else "depth"
    return paths


def group_of(name):
    """A register or port without bit indexes, cell suffix or pin."""
    name = re.sub(r"/[A-Za-z0-9_]+$", "", name)
    name = re.sub(r"\$_.*$", "", name)
    return re.sub(r"\[[0-9]+\]", "", name)


def parse_instances(path, top):
    """Module of each instance in the top module of the netlist."""
    instances = {}
    inside = False
    if not path.is_file():
        raise ReportError(f"{path}: netlist missing")
    with path.open() as netlist:
        for line in netlist:
            if re.match(rf"^module {re.escape(top)}\b", line):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = re.match(r"^\s*(rbx_[\w$]+)\s+(\S+)\s*\($", line)
                if match:
                    instances[match.group(2).lstrip("\\")] = match.group(1)
    if not inside:
        raise ReportError(f"{path}: module {top} missing")
    return instances


def unit_of(name, instances):
    """The kept unit that an endpoint lies in, from its first level."""
    if "/" not in name:
        return "rbx_top"
    head = name.split("/")[0]
    if head not in instances:
        raise ReportError(f"endpoint {name}: instance {head} not in the netlist")
    return instances[head]


def main():
    if len(sys.argv) != 4:
        print(__doc__.strip())
        return 2
    out, build, top = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    try:
        instances = parse_instances(out / f"{top}.v", top)
        modules = parse_cells(out / "cells.txt")
        results = parse_results(out / "results.txt")
        failing = parse_endpoints(out / "failing.txt")
        worst = parse_endpoints(out / "endpoints.txt")
        estimate = parse_estimate(out / "estimate.txt")
        depth = parse_depth(out / "depth.txt")
    except ReportError as error:
        print(f"synthesis summary: {error}", file=sys.stderr)
        return 1
    if not worst:
        print(f"synthesis summary: {out / 'endpoints.txt'}: no timed endpoint", file=sys.stderr)
        return 1

    by_unit = {}
    for end, slack, start in failing:
        try:
            unit = unit_of(end, instances)
        except ReportError as error:
            print(f"synthesis summary: {error}", file=sys.stderr)
            return 1
        count, low = by_unit.get(unit, (0, 0.0))
        by_unit[unit] = (count + 1, min(low, slack))

    rows = []
    rows.append(f"build {build}: {results['cells']} cells, {results['registers']} registers, "
                f"area {float(results['area']):.0f} um2")
    rows.append(f"  worst slack by the layout estimate: {estimate[0][2]:.3f} ns")
    rows.append(f"  worst slack with ideal clocks and wire loads by fan-out, before repair: "
                f"{results['worst slack']} ns (total {results['total negative slack']} ns, "
                f"{len(failing)} failing endpoints)")
    rows.append("")
    # A unit kept in several copies (one per uplink channel) has one row per module. Its cells are
    # those of one copy, and its failing endpoints are those of every copy.
    copies = modules.get(top, {}).get("submodules", {})
    rows.append(f"{'unit':<14}{'copies':>7}{'cells':>9}{'registers':>11}{'logic um2':>12}{'macros':>8}"
                f"{'macro um2':>12}{'failing':>9}{'worst ns':>10}")
    rows[-1] += "   (cells to macro um2: one copy; failing and worst: before repair)"
    names = [name for name in modules if name != "design hierarchy"]
    for name in sorted(names, key=lambda n: (n == "rbx_top", n)):
        module = modules[name]
        count, low = by_unit.get(name, (0, None))
        rows.append(f"{name:<14}{copies.get(name, 1):>7}{module['cells'] - module['macros']:>9}"
                    f"{module['registers']:>11}"
                    f"{module['area'] - module['macro_area']:>12.0f}{module['macros']:>8}"
                    f"{module['macro_area']:>12.0f}{count:>9}"
                    f"{'' if low is None else f'{low:.3f}':>10}")
    rows.append("")
    rows.append("worst paths of the layout estimate:")
    for start, end, slack in estimate[:5]:
        rows.append(f"  {slack:8.3f}  {end}  from {start}")
    rows.append("worst endpoints before repair:")
    for end, slack, start in worst[:10]:
        rows.append(f"  {slack:8.3f}  {end}  from {start}")
    groups = {group_of(end) for end, _, _ in failing}
    if len(groups) != len(depth):
        print(f"synthesis summary: {len(depth)} paths in depth.txt for {len(groups)} failing groups",
              file=sys.stderr)
        return 1
    counts = {"depth": 0, "fan-out": 0}
    for entry in depth:
        counts[entry["cause"]] += 1
    rows.append("")
    rows.append(f"worst path of each failing group before repair ({counts['depth']} by logic depth, "
                f"{counts['fan-out']} by fan-out or wire load):")
    rows.append(f"  {'slack':>8}{'levels':>8}{'fan-out':>9}  {'cause':<9}group, from")
    for entry in sorted(depth, key=lambda entry: entry["slack"]):
        rows.append(f"  {entry['slack']:8.3f}{entry['levels']:>8}{entry['fanout']:>9}  "
                    f"{entry['cause']:<9}{group_of(entry['end'])}, from {entry['start']}")
    (out / "summary.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
