#!/usr/bin/env python3
"""Sequential miter of a unit and its mutated copy: a bounded run from reset and one induction step"""

import json
import os
import re
import resource
import subprocess
import sys
from pathlib import Path


def read_rows(table, mutant):
    names = None
    rows = []
    for line in Path(table).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if names is None:
            names = fields
        elif fields[0] == mutant:
            row = dict(zip(names, fields + [""] * (len(names) - len(fields))))
            row["settle"] = int(row["settle"])
            rows.append(row)
    return rows


def read_side(side, row):
    top = row["top"]
    sources = " ".join(f"{side}/{name}" for name in row["files"].split())
    lines = [f"read_verilog -sv -I {side}/include {sources}"]
    params = " ".join(f"-set {p.replace('=', ' ')}" for p in row["parameters"].split())
    if params:
        lines.append(f"chparam {params} {top}")
    lines += [f"hierarchy -top {top}", "proc"]
    # A cut module (the RAM) becomes ports of the unit: its inputs are compared like outputs and its
    # outputs are free inputs shared by both copies.
    cut = row["cut"].split()
    lines += [f"blackbox *{name}*" for name in cut]
    lines += ["flatten", f"hierarchy -top {top}"]
    lines += [f"expose -evert t:*{name}*" for name in cut]
    lines += ["memory -nomap", "memory_map", "opt_clean"]
    lines += ["select -assert-none t:$dlatch", "expose -dff"]
    return lines


def ports(work, name, row):
    script = read_side(str(work / "gold"), row)[:-1]
    script += [f"write_json {work}/{name}_unit.json", "expose -dff", f"write_json {work}/{name}_ports.json"]
    subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True)
    unit = json.loads((work / f"{name}_unit.json").read_text())["modules"][row["top"]]["ports"]
    module = json.loads((work / f"{name}_ports.json").read_text())["modules"][row["top"]]
    port_list = [(port_name, port["direction"], len(port["bits"])) for port_name, port in module["ports"].items()]

    # registers without reset
    free_bits = set()
    for cell in module["cells"].values():
        if cell["type"] in ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce"):
            free_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    free = {port_name for port_name, port in module["ports"].items()
            if port_name not in unit and free_bits.intersection(port["bits"])}
    return port_list, set(unit), free


def wire_name(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def pin(name):
    return f"\\{name} " if re.search(r"[^A-Za-z0-9_]", name) else name


def wrapper(port_list, unit, free, row):
    inputs = [(n, w) for n, d, w in port_list if d == "input"]
    outputs = [(n, w) for n, d, w in port_list if d == "output" and n in unit]
    registers = [(n, w) for n, d, w in port_list if d == "output" and n not in unit]
    held = dict(h.split(":", 1) for h in row["hold"].split(";") if h.strip())
    unknown = set(held) - {n for n, _ in registers}
    if unknown:
        raise SystemExit(f"hold names no register of {row['top']}: {' '.join(sorted(unknown))}")
    settle = row["settle"]

    text = ["module miter ("]
    text.append(",\n".join(f"    input wire [{w - 1}:0] {wire_name(n)}" for n, w in inputs))
    text.append(");\n")

    text.append("  reg miter_first = 1'b1;")
    text.append("  always @(posedge clk) miter_first <= 1'b0;")
    text.append("  reg [4:0] miter_since = 5'd0;")
    text.append("  always @(posedge clk) miter_since <= miter_since + {4'd0, miter_since != 5'd31};\n")

    # from reset: reset in the first clock only; step: reset released
    text.append("`ifdef STEP")
    text.append("  always @(*) assume (rst_n);")
    text.append("  wire unit_rst_n = 1'b1;")
    text.append("`else")
    text.append("  wire unit_rst_n = !miter_first;")
    text.append("`endif\n")

    for side in ("gold", "gate"):
        for n, w in outputs + registers:
            text.append(f"  wire [{w - 1}:0] {side}_{wire_name(n)};")
        pins = [f".{pin(n)}({'unit_rst_n' if n == 'rst_n' else wire_name(n)})" for n, _ in inputs]
        pins += [f".{pin(n)}({side}_{wire_name(n)})" for n, _ in outputs + registers]
        text.append(f"  miter_{side} {side} (\n      " + ",\n      ".join(pins) + "\n  );\n")

    # state relation: every register equal, a held register only while its condition holds
    state = []
    for n, _ in registers:
        equal = f"gold_{wire_name(n)} == gate_{wire_name(n)}"
        state.append(f"(!({held[n]}) || {equal})" if n in held else f"({equal})")
    if row["invariant"].strip():
        state.append(f"({row['invariant']})")
    text.append("  wire state_equal = " + " &&\n      ".join(state or ["1'b1"]) + ";\n")

    text.append("  always @(*) begin")
    # A register without reset powers up with the same free value in both copies.
    for n in sorted(free):
        text.append(f"    if (miter_first) assume (gold_{wire_name(n)} == gate_{wire_name(n)});")
    for n, _ in outputs:
        text.append(f"    assert (gold_{wire_name(n)} == gate_{wire_name(n)});")
    text.append("`ifdef STEP")
    text.append("    if (miter_first) assume (state_equal);")
    text.append("    else assert (state_equal);")
    text.append("`else")
    text.append(f"    if (miter_since >= 5'd{settle}) assert (state_equal);")
    text.append("`endif")
    text.append("  end\n")
    text.append("endmodule")
    return "\n".join(text) + "\n"


def job(work, name, row, free):
    script = []
    for side in ("gold", "gate"):
        script += read_side(str(work / side), row)
        script += [f"rename {row['top']} miter_{side}", f"design -stash {side}"]
    script += ["design -copy-from gold miter_gold", "design -copy-from gate miter_gate"]
    script += [f"reset: read_verilog -sv -formal {work}/{name}.sv",
               f"step: read_verilog -sv -formal -D STEP {work}/{name}.sv",
               "prep -top miter", "flatten", "setundef -anyseq", "reset: techmap", "reset: setundef -anyseq"]
    options = ["reset: mode bmc", f"reset: depth {row['settle'] + 2}", "step: mode bmc", "step: depth 2",
               f"timeout {os.environ.get('MITER_TIMEOUT', '900')}"]
    # ABC stalls on some modules that Bitwuzla decides, so both run and the first to finish decides.
    # ABC is left out where a register has no reset, because it would start it at zero in both copies.
    engines = ["reset: smtbmc bitwuzla", "step: smtbmc bitwuzla"]
    if not free:
        engines.insert(0, "reset: abc bmc3")
    return "\n".join(["[tasks]", "reset", "step", "", "[options]", *options, "", "[engines]", *engines,
                      "", "[script]", *script]) + "\n"


def prove(work, name, row):
    try:
        port_list, unit, free = ports(work, name, row)
    except subprocess.CalledProcessError:
        print(f"{name} {row['top']} {row['parameters'] or '-'}: ERROR, the module could not be read for the miter")
        return False
    (work / f"{name}.sv").write_text(wrapper(port_list, unit, free, row))
    (work / f"{name}.sby").write_text(job(work, name, row, free))
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, stdout=subprocess.DEVNULL)
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    seconds = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime

    statuses = []
    for task in ("reset", "step"):
        status_file = work / f"{name}_{task}" / "status"
        statuses.append(status_file.read_text().split()[0] if status_file.exists() else "ERROR")
    print(f"{name} {row['top']} {row['parameters'] or '-'}: from reset {statuses[0]} "
          f"({row['settle'] + 2} clocks), step {statuses[1]}, {seconds:.1f} CPU s")
    return statuses == ["PASS", "PASS"]


def main():
    mutant, work, table = sys.argv[1], Path(sys.argv[2]).resolve(), sys.argv[3]
    rows = read_rows(table, mutant)
    if not rows:
        print(f"no miter row {mutant} in {table}")
        return 2
    passed = [prove(work, f"{mutant}_{index}", row) for index, row in enumerate(rows)]
    return 0 if all(passed) else 1


if __name__ == "__main__":
    sys.exit(main())
