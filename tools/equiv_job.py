#!/usr/bin/env python3
"""Write the eqcheck job for a netlist against its reference."""
import os
import sys


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: equiv_job.py WORKDIR TOP [STAGES] LIB...")
    workdir, top = sys.argv[1], sys.argv[2]
    rest = sys.argv[3:]
    stages = None
    if rest and not rest[0].endswith(".lib"):
        stages = rest.pop(0)
    libs = rest

    def quoted(items):
        return "[" + ", ".join("'%s'" % item for item in items) + "]"

    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        "verilog_design1_top: '%s'" % top,
        "verilog_design2_top: '%s'" % top,
        "liberty_files: %s" % quoted(libs),
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        "budget_wall_s: %d" % int(os.environ.get("EQUIV_BUDGET", "3600")),
        "threads: %d" % int(os.environ.get("EQUIV_THREADS", "2")),
    ]
    # EQUIV_RESET names the reset inputs, held low for EQUIV_RESET_CYCLES ticks before the compare
    resets = os.environ.get("EQUIV_RESET", "").split()
    if resets:
        lines.append("reset: {%s}" % ", ".join("%s: 0" % name for name in resets))
        lines.append("reset_cycles: %d" % int(os.environ.get("EQUIV_RESET_CYCLES", "3")))
        # EQUIV_UNSET: what registers that the reset leaves unset may start as
        if os.environ.get("EQUIV_UNSET"):
            lines.append("unset_registers: %s" % os.environ["EQUIV_UNSET"])
    if stages:
        lines.append("hints: ['%s']" % stages)
    with open(workdir + "/job.yaml", "w") as job:
        job.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
