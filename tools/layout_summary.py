#!/usr/bin/env python3
"""Figures of one layout from the reports of the flow on laypnr.

Reads reports/ihp-sg13g2/rbx_BUILD/base of the flow's work folder: 6_signoff.rpt (written by the
sign-off hook), 4_async.rpt (recovery and removal after the clock tree) and 5_route_drc.rpt (the
router's DRC list). Setup and hold are judged at both corners, for the path groups, for every port
and for the paths through set and clear arcs, as the constraints leave them timed. Exits 2 when a
report or a section is missing or a line is not understood, and 1 when a target is missed.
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


CORNERS = ("slow", "fast")
CHECKS = (("setup", "max_delay/setup"), ("hold", "min_delay/hold"))
FIGURES = [(check, corner) for check, _ in CHECKS for corner in CORNERS]


def slack_field(text, where):
    """A slack of the port or decision lines: a number, none (no path) or unconstrained."""
    if text in ("none", "unconstrained"):
        return text
    try:
        return float(text)
    except ValueError:
        raise ReportError("%s: slack not understood: %s" % (where, text))


def slack_figures(fields, where):
    """Four slacks in the order setup slow, setup fast, hold slow, hold fast."""
    if len(fields) != len(FIGURES):
        raise ReportError("%s: %d slacks, %d expected" % (where, len(fields), len(FIGURES)))
    return dict(zip(FIGURES, (slack_field(field, where) for field in fields)))


def register_group(pin):
    """Register name without its pin, cell suffix and bit index, or the port name of an input."""
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
    return re.sub(r"(\\?\[\d+\\?\])+$", "", name)


def reset_source(start, first):
    """The domain that a reset-arc path starts from: its register, or a port and the register it clears."""
    if "/" in start:
        return register_group(start)
    return "%s via %s" % (start, register_group(first))


def reset_arcs(lines, where):
    """Worst slack, sources, endpoint units, failing paths and timed endpoints of one reset-arc section."""
    worst = None
    sources = {}
    units = {}
    failing = []
    timed = None
    for raw in lines:
        line = raw.strip()
        if not line:
            continue
        fields = line.split()
        try:
            if fields[0] == "limit":
                raise ReportError("%s: the path search reached its limit, the list may be short" % where)
            if fields[0] == "source" and len(fields) == 5:
                sources[fields[1]] = (float(fields[2]), int(fields[3]), int(fields[4]))
                continue
            if fields[0] == "unit" and len(fields) == 6 and fields[1] in sources:
                units[(fields[1], fields[2])] = (float(fields[3]), int(fields[4]), int(fields[5]))
                continue
            if fields[0] in ("worst", "arc") and len(fields) == 6:
                path = (float(fields[1]),) + tuple(fields[2:])
                if fields[0] == "worst":
                    worst = path[0]
                else:
                    failing.append(path)
                continue
            if fields[0] == "timed" and len(fields) == 2:
                timed = int(fields[1])
                continue
        except ValueError:
            pass
        raise ReportError("%s: line not understood: %s" % (where, line))
    if timed is None:
        raise ReportError("%s: no count of timed endpoints" % where)
    if (worst is None) != (timed == 0) or sum(count for _, count, _ in sources.values()) != timed:
        raise ReportError("%s: worst path, sources and count disagree" % where)
    for name, (_, count, bad) in sources.items():
        shares = [value for (source, _), value in units.items() if source == name]
        if sum(value[1] for value in shares) != count or sum(value[2] for value in shares) != bad:
            raise ReportError("%s: units of source %s disagree with it" % (where, name))
    # a slack that rounds to -0.000 still fails
    if sum(bad for _, _, bad in sources.values()) != len(failing) or any(path[0] > 0 for path in failing):
        raise ReportError("%s: failing list and sources disagree" % where)
    return worst, sources, units, failing, timed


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

        timing = {}
        for check, kind in CHECKS:
            for corner in CORNERS:
                name = "%s worst %s" % (check, corner)
                result = paths(section(found, name, path), "%s %s" % (path, name), False)
                wns = worst(result, kind, "clk", path)
                name = "%s failing %s" % (check, corner)
                result = paths(section(found, name, path), "%s %s" % (path, name), True)
                ends = result.get((kind, "clk"), [])
                for endpoint, _ in ends:
                    failing["%s %s %s" % (check, corner, unit_of(endpoint))] += 1
                timing[(check, corner)] = (wns, sum(slack for _, slack in ends), len(ends))

        ports = {}
        for line in section(found, "ports", path):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2 + len(FIGURES) or fields[1] not in ("in", "out"):
                raise ReportError("%s ports: line not understood: %s" % (path, line))
            ports[fields[0]] = slack_figures(fields[2:], "%s port %s" % (path, fields[0]))
        if not ports:
            raise ReportError("%s: no ports" % path)

        decision = {}
        if build.endswith("2"):
            for line in section(found, "reference decision", path):
                fields = line.split()
                if not fields:
                    continue
                decision[fields[0]] = slack_figures(fields[1:], "%s reference decision" % path)
            if not decision:
                raise ReportError("%s: no reference decision paths" % path)

        header = section(found, "reset arcs", path)
        settings = dict(line.split(None, 1) for line in header if line.strip())
        if settings.get("enabled") != "1":
            raise ReportError("%s: reset arcs were not timed (enabled %s)"
                              % (path, settings.get("enabled", "missing")))
        if not settings.get("pins", "").isdigit():
            raise ReportError("%s: no count of set and clear pins" % path)
        arcs = {}
        crossings = {}
        for check, _ in CHECKS:
            for corner in CORNERS:
                name = "reset arcs %s %s" % (check, corner)
                arcs[(check, corner)] = reset_arcs(section(found, name, path), "%s %s" % (path, name))
                for slack, start, first, last, endpoint in arcs[(check, corner)][3]:
                    key = (reset_source(start, first), unit_of(last), unit_of(endpoint))
                    entry = crossings.setdefault(key, {})
                    count, low = entry.get((check, corner), (0, 0.0))
                    entry[(check, corner)] = (count + 1, min(low, slack))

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
        if os.path.exists(summary):
            os.remove(summary)
        sys.exit(2)

    def row(name, value, target, met):
        rows.append((name, value, target, "met" if met else "MISSED"))
        if not met:
            misses.append(name)

    for check, corner in FIGURES:
        wns, tns, count = timing[(check, corner)]
        row("%s WNS, %s corner (ns)" % (check, corner), "%.3f" % wns, ">= 0", wns >= 0)
        row("%s TNS, %s corner (ns)" % (check, corner), "%.3f" % tns, "0", count == 0)
        row("%s failing endpoints, %s" % (check, corner), "%d" % count, "0", count == 0)
    port_misses = []
    for check, corner in FIGURES:
        numbers = [(figures[(check, corner)], name) for name, figures in ports.items()
                   if isinstance(figures[(check, corner)], float)]
        bad = sorted(name for name, figures in ports.items()
                     if figures[(check, corner)] == "unconstrained"
                     or (isinstance(figures[(check, corner)], float) and figures[(check, corner)] < 0))
        value = "%.3f" % min(numbers)[0] if numbers else "none"
        row("ports, worst %s %s (ns)" % (check, corner), value, ">= 0", not bad)
        port_misses.extend("%s %s %s" % (name, check, corner) for name in bad)
    for name, figures in sorted(decision.items()):
        for check, corner in FIGURES:
            value = figures[(check, corner)]
            # none: the lock registers reach no register of that unit in one clock
            met = value == "none" or (isinstance(value, float) and value >= 0)
            text = "%.3f" % value if isinstance(value, float) else value
            row("reference decision %s, %s %s (ns)" % (name, check, corner), text, ">= 0", met)
    for check, corner in FIGURES:
        low, _, _, ends, timed = arcs[(check, corner)]
        value = "%.3f" % low if low is not None else "none"
        row("reset arcs, %s %s (ns)" % (check, corner), value, ">= 0", not ends)
        row("reset arcs failing, %s %s" % (check, corner), "%d of %d" % (len(ends), timed), "0",
            not ends)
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
    if port_misses:
        lines.append("")
        lines.append("Ports that miss or have a path without a constraint:")
        for name in port_misses:
            lines.append("  " + name)
    lines.append("")
    lines.append("Reset arcs by source and endpoint unit (worst slack in ns, failing of timed endpoints;")
    lines.append("setup slow, setup fast, hold slow, hold fast):")
    keys = sorted(set(key for figure in FIGURES for key in arcs[figure][2]))
    for key in keys:
        cells = []
        for figure in FIGURES:
            if key in arcs[figure][2]:
                low, count, bad = arcs[figure][2][key]
                cells.append("%.3f %d of %d" % (low, bad, count))
            else:
                cells.append("-")
        lines.append("  %s -> %s: %s" % (register_group(key[0]), key[1], "; ".join(cells)))
    if crossings:
        lines.append("")
        lines.append("Failing reset arcs by source, cleared unit and endpoint unit")
        lines.append("(failing endpoints and worst slack in ns, setup slow, setup fast, hold slow, hold fast):")
        for key in sorted(crossings):
            cells = []
            for figure in FIGURES:
                count, low = crossings[key].get(figure, (0, 0.0))
                cells.append("%d %.3f" % (count, low) if count else "-")
            lines.append("  %s -> %s -> %s: %s" % (key + ("; ".join(cells),)))
    lines.append("")
    lines.append("missed: " + "; ".join(misses) if misses else "every target met")
    text = "\n".join(lines) + "\n"
    with open(summary, "w") as handle:
        handle.write(text)
    print(text, end="")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
