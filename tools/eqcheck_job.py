#!/usr/bin/env python3
"""Write the eqcheck job of a routed netlist against its RTL reference."""

import argparse
import sys
from pathlib import Path

# Findings of gatesyn ref that let an unknown of the reference take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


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
    for line in args.findings.read_text().splitlines():
        if line.strip():
            kinds.add(line.split()[0])
    stops = [kind for kind in kinds if kind == "stop"]
    if stops:
        print("eqcheck_job: the reference was not written (finding stop)", file=sys.stderr)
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
        "golden_x: dont_care" if kinds & DONT_CARE_KINDS else "golden_x: free",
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
