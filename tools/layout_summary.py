#!/usr/bin/env python3
"""Figures of one layout from the reports of the flow on laypnr.

Reads reports/ihp-sg13g2/rbx_BUILD/base of the flow's work folder: 6_signoff.rpt (written by the
sign-off hook), 4_async.rpt (recovery and removal after the clock tree) and 5_route_drc.rpt (the
router's DRC list). Exits 2 when a report or a section is missing or a line is not understood, and 1
when a target is missed.
"""
import os
import re
import sys
from collections import Counter

PERIOD_NS = 15.625

ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
HEADER = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError("missing report %s" % path)
    with open(path) as handle:
        return handle.read().splitlines()


def sections(lines, path):
    found = {}
    name = None
    for line in lines:
        if line.startswith("=== "):
            name = line[4:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def section(found, name, path):
    if name not in found:
        raise ReportError("%s: no section '%s'" % (path, name))
    return found[name]


def paths(lines, where, allow_empty):
    """Endpoint lines by (check, group): lists of (endpoint, slack)."""
    result = {}
    key = None
    empty = False
    for raw in lines:
        line = raw.strip()
        if not line or HEADER.match(line):
            continue
        if line == "No paths found.":
            empty = True
            continue
        match = GROUP.match(line)
        if match:
            key = (match.group(1), match.group(2))
            result.setdefault(key, [])
            continue
        match = ENDPOINT.match(line)
        if match and key is not None:
            result[key].append((match.group(1), float(match.group(5))))
            continue
        raise ReportError("%s: line not understood: %s" % (where, line))
    if not result and not (empty and allow_empty):
        raise ReportError("%s: no paths" % where)
    return result


def worst(result, check, group, where):
    key = (check, group)
    if key not in result or not result[key]:
        raise ReportError("%s: no %s paths of group %s" % (where, check, group))
    return min(slack for _, slack in result[key])


def unit_of(endpoint):
    """First instance of the path: a hierarchical netlist joins it with slashes, a flat one with dots."""
    if "/" not in endpoint:
        return "(top)"
    instance = endpoint.rsplit("/", 1)[0]
    if "/" in instance:
        return instance.split("/")[0]
    return instance.split(".")[0] if "." in instance else "(top)"


def power_total(lines, where):
    for line in lines:
        fields = line.split()
        if fields and fields[0] == "Total" and len(fields) >= 5:
            return float(fields[4])
    raise ReportError("%s: no Total line" % where)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: layout_summary.py FLOW_FOLDER BUILD SUMMARY")
    flow, build, summary = sys.argv[1:]
    reports = os.path.join(flow, "reports", "ihp-sg13g2", "rbx_" + build, "base")
    rows = []
    misses = []
    failing = Counter()
    try:
        path = os.path.join(reports, "6_signoff.rpt")
        found = sections(read(path), path)

        setup = paths(section(found, "setup worst slow", path), path + " setup worst", False)
        setup_wns = worst(setup, "max_delay/setup", "clk", path)
        setup_fail = paths(section(found, "setup failing slow", path), path + " setup failing", True)
        setup_ends = setup_fail.get(("max_delay/setup", "clk"), [])
        setup_tns = sum(slack for _, slack in setup_ends)
        for endpoint, _ in setup_ends:
            failing["setup " + unit_of(endpoint)] += 1

        hold = paths(section(found, "hold worst fast", path), path + " hold worst", False)
        hold_wns = worst(hold, "min_delay/hold", "clk", path)
        hold_fail = paths(section(found, "hold failing fast", path), path + " hold failing", True)
        hold_ends = hold_fail.get(("min_delay/hold", "clk"), [])
        for endpoint, _ in hold_ends:
            failing["hold " + unit_of(endpoint)] += 1

        asynchronous = paths(section(found, "recovery removal", path), path + " recovery", False)
        recovery = worst(asynchronous, "max_delay/setup", "asynchronous", path)
        removal = worst(asynchronous, "min_delay/hold", "asynchronous", path)
        async_fail = paths(section(found, "recovery removal failing", path),
                           path + " recovery failing", True)
        for (check, _), ends in async_fail.items():
            kind = "recovery" if check.startswith("max") else "removal"
            for endpoint, _ in ends:
                failing[kind + " " + unit_of(endpoint)] += 1

        cts_path = os.path.join(reports, "4_async.rpt")
        cts = paths(read(cts_path), cts_path, False)
        cts_recovery = worst(cts, "max_delay/setup", "asynchronous", cts_path)
        cts_removal = worst(cts, "min_delay/hold", "asynchronous", cts_path)

        area = section(found, "area", path)
        sizes = {}
        utilization = None
        for line in area:
            match = re.match(r"^(die|core) ([\d.]+) ([\d.]+)$", line)
            if match:
                sizes[match.group(1)] = (float(match.group(2)), float(match.group(3)))
                continue
            match = re.match(r"^cell_area ([\d.]+) utilization ([\d.]+)$", line)
            if match:
                utilization = (float(match.group(1)), float(match.group(2)))
                continue
            if line.strip():
                raise ReportError("%s area: line not understood: %s" % (path, line))
        if "die" not in sizes or "core" not in sizes or utilization is None:
            raise ReportError("%s: area section incomplete" % path)

        counts = {}
        for line in section(found, "instances", path):
            match = re.match(r"^(cells|macros|fill) (\d+)$", line)
            if not match:
                raise ReportError("%s instances: line not understood: %s" % (path, line))
            counts[match.group(1)] = int(match.group(2))
        if set(counts) != {"cells", "macros", "fill"}:
            raise ReportError("%s: instance section incomplete" % path)

        antenna = None
        for line in section(found, "antenna", path):
            match = re.match(r"^violations (\d+)$", line)
            if match:
                antenna = int(match.group(1))
            elif line.strip() and not line.startswith("["):
                raise ReportError("%s antenna: line not understood: %s" % (path, line))
        if antenna is None:
            raise ReportError("%s: no antenna count" % path)

        power = {}
        for corner in ("slow", "fast"):
            power[corner] = power_total(section(found, "power " + corner, path), path)

        drc_path = os.path.join(reports, "5_route_drc.rpt")
        drc = sum(1 for line in read(drc_path) if line.startswith("violation type:"))
    except ReportError as error:
        print("layout figures of %s: %s" % (build, error), file=sys.stderr)
        sys.exit(2)

    def row(name, value, target, met):
        rows.append((name, value, target, "met" if met else "MISSED"))
        if not met:
            misses.append(name)

    row("setup WNS, slow corner (ns)", "%.3f" % setup_wns, ">= 0", setup_wns >= 0)
    row("setup TNS, slow corner (ns)", "%.3f" % setup_tns, "0", len(setup_ends) == 0)
    row("setup failing endpoints", "%d" % len(setup_ends), "0", len(setup_ends) == 0)
    row("hold WNS, fast corner (ns)", "%.3f" % hold_wns, ">= 0", hold_wns >= 0)
    row("recovery worst after CTS (ns)", "%.3f" % cts_recovery, ">= 0", cts_recovery >= 0)
    row("removal worst after CTS (ns)", "%.3f" % cts_removal, ">= 0", cts_removal >= 0)
    row("recovery worst after routing (ns)", "%.3f" % recovery, ">= 0", recovery >= 0)
    row("removal worst after routing (ns)", "%.3f" % removal, ">= 0", removal >= 0)
    row("DRC violations", "%d" % drc, "0", drc == 0)
    row("antenna violations", "%d" % antenna, "0", antenna == 0)
    rows.append(("die (um)", "%.1f x %.1f" % sizes["die"], "", ""))
    rows.append(("core (um)", "%.1f x %.1f" % sizes["core"], "", ""))
    rows.append(("cell and macro area (um2)", "%.0f" % utilization[0], "", ""))
    rows.append(("utilization of the core (%)", "%.1f" % utilization[1], "", ""))
    rows.append(("cells (with taps and buffers)", "%d" % counts["cells"], "", ""))
    rows.append(("macros", "%d" % counts["macros"], "", ""))
    rows.append(("fill cells", "%d" % counts["fill"], "", ""))
    rows.append(("power, slow corner (mW)", "%.1f" % (power["slow"] * 1e3), "", ""))
    rows.append(("power, fast corner (mW)", "%.1f" % (power["fast"] * 1e3), "", ""))

    lines = ["Layout of build %s at %.3f ns (make pnr-%s)" % (build, PERIOD_NS, build), ""]
    width = max(len(name) for name, _, _, _ in rows)
    for name, value, target, verdict in rows:
        lines.append(("%-*s  %14s  %6s  %s" % (width, name, value, target, verdict)).rstrip())
    if failing:
        lines.append("")
        lines.append("Failing endpoints by unit:")
        for key, count in sorted(failing.items()):
            lines.append("  %-30s %d" % (key, count))
    lines.append("")
    lines.append("missed: " + ", ".join(misses) if misses else "every target met")
    text = "\n".join(lines) + "\n"
    with open(summary, "w") as handle:
        handle.write(text)
    print(text, end="")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
