#!/usr/bin/env python3
"""Write the eqcheck job of a routed netlist against its RTL reference."""

import argparse
import sys
from pathlib import Path

# Findings of gatesyn ref that leave a value of the reference unknown. The job refuses such a
# reference instead of running under golden_x: dont_care, so that no unknown can pass.
UNKNOWN_KINDS = {"x", "z", "undriven", "full_case", "parallel_case"}


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--clocks", required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, required=True)
    parser.add_argument("--findings", type=Path, required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    args = parser.parse_args()

    # Read the reference findings, which must exist even when empty
    if not args.findings.is_file():
        print(f"eqcheck_job: no findings file {args.findings}", file=sys.stderr)
        return 1
    kinds = set()
    unknowns = []
    for line in args.findings.read_text().splitlines():
        if line.strip():
            kind = line.split()[0]
            kinds.add(kind)
            if kind in UNKNOWN_KINDS:
                unknowns.append(line.strip())
    if "stop" in kinds:
        print("eqcheck_job: the reference was not written (finding stop)", file=sys.stderr)
        return 1
    if unknowns:
        print(f"eqcheck_job: the reference of {args.top} holds an unknown value, which the job "
              f"does not let pass; remove it from the RTL ({args.findings}):", file=sys.stderr)
        for finding in unknowns:
            print(f"eqcheck_job:   {finding}", file=sys.stderr)
        return 1

    clocks = args.clocks.split()
    libraries = ", ".join(f"'{lib}'" for lib in args.libs)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/routed.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: [{', '.join(repr(clock) for clock in clocks)}]",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
        "report_json: report.json",
    ]
    # With two clocks the pulse guards cannot run, so crossings stay unchecked
    if len(clocks) > 1:
        lines.append("control_rule: off")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
