#!/usr/bin/env python3
# Summary of a gatesyn run

import json
import re
import sys
from pathlib import Path

PATTERNS = {
    "cells": r"^cells (\d+)$",
    "registers": r"^registers (\d+)$",
    "area": r"^area ([\d.]+)$",
    "worst_slack": r"^worst slack (-?[\d.]+)$",
    "total_negative_slack": r"^total negative slack (-?[\d.]+)$",
    "estimate": r"^Note: \[FLOW-040\] (.*)$",
    "macros": r"^\s*(\d+)\s+[\d.]+\s+fakeram\w+$",
}


def main() -> int:
    log, record, summary, title = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3]), sys.argv[4]
    text = log.read_text() if log.is_file() else ""
    found = {}
    for name, pattern in PATTERNS.items():
        matches = re.findall(pattern, text, re.MULTILINE)
        if name == "macros":
            found[name] = sum(int(count) for count in matches)
        elif matches:
            found[name] = matches[0]

    problems = [f"missing {name} in {log}" for name in PATTERNS if name not in found]

    # Every constraint must apply and every port must have its delays
    problems += re.findall(r"^(?:Warning|Note): (\[SDC-00[26]\].*)$", text, re.MULTILINE)
    warnings = re.findall(r"^Warning: (.*)$", text, re.MULTILINE)
    if "== end" not in text:
        problems.append(f"{log} ends before the reports")
    try:
        run = json.loads(record.read_text())
        if run.get("end") != "pass":
            problems.append(f"run ended {run.get('end')}: {run.get('native')}")
    except (OSError, json.JSONDecodeError) as error:
        problems.append(f"run record unreadable: {error}")
    if problems:
        for problem in problems:
            print(f"synth: FAIL {problem}")
        return 1

    slack = float(found["worst_slack"])
    lines = [
        title,
        f"worst setup slack (ideal clocks, estimated wires): {slack:.1f} ps ({'met' if slack >= 0 else 'NOT met'})",
        f"total negative slack: {float(found['total_negative_slack']):.1f} ps",
        f"layout estimate: {found['estimate']}",
        f"cells: {found['cells']} ({found['registers']} registers, {found['macros']} memory macros)",
        f"area: {float(found['area']):.1f} um2",
        f"warnings: {len(warnings)}",
    ] + [f"  {warning}" for warning in warnings]
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join("synth: " + line for line in lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
