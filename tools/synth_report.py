#!/usr/bin/env python3
# Summary of a gatesyn run

import argparse
import json
import re
import sys
from pathlib import Path

SECTIONS = ["report_results", "report_units", "report_endpoints", "report_checks", "report_design_area",
            "report_cell_usage", "report_estimate", "end"]
RESULTS = {
    "cells": r"^cells (\d+)$",
    "registers": r"^registers (\d+)$",
    "area": r"^area ([\d.]+)$",
    "worst_slack": r"^worst slack (-?[\d.]+)$",
    "total_negative_slack": r"^total negative slack (-?[\d.]+)$",
}
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
MACRO = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(fake\w+)$")
MESSAGE = re.compile(r"^(Note|Warning): ")
ENDPOINT_COUNT = 20


def split_sections(text: str) -> dict[str, list[str]]:
    sections: dict[str, list[str]] = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"^== (\w+)$", line)
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    return sections


def parse_endpoint(line: str, problems: list[str], where: str):
    match = ENDPOINT.match(line)
    if not match:
        problems.append(f"{where}: cannot parse '{line}'")
        return None
    return {"endpoint": match.group(1), "slack": float(match.group(2)), "from": match.group(3) or "-"}


def parse_units(lines: list[str], problems: list[str]) -> list[dict]:
    units = []
    for line in lines:
        if not line.strip() or MESSAGE.match(line):
            continue
        if line.startswith("unit "):
            units.append({"unit": line.split(" ", 1)[1], "path": None})
            continue
        if not units or units[-1]["path"] is not None:
            problems.append(f"report_units: line outside a unit '{line}'")
            continue
        units[-1]["path"] = parse_endpoint(line, problems, f"report_units {units[-1]['unit']}")
    for unit in units:
        if unit["path"] is None:
            problems.append(f"report_units: no timed endpoint for {unit['unit']}")
    return units


def top_instances(top: Path) -> list[str]:
    """Instance names in the top-level RTL, each of which must head a unit group."""
    text = re.sub(r"//.*", "", top.read_text())
    return sorted(set(re.findall(r"^\s*\)?\s*(u_\w+)\s*\(", text, re.MULTILINE)))


def main() -> int:
    parser = argparse.ArgumentParser(description="Check a synthesis log and write its summary")
    parser.add_argument("log", type=Path)
    parser.add_argument("record", type=Path)
    parser.add_argument("summary", type=Path)
    parser.add_argument("title")
    parser.add_argument("--top-rtl", type=Path, required=True, help="top-level RTL whose instances must be reported")
    parser.add_argument("--seconds", type=int, required=True, help="wall-clock time of the synthesis run")
    args = parser.parse_args()

    print(f"synth: reading {args.log}", flush=True)
    text = args.log.read_text() if args.log.is_file() else ""
    sections = split_sections(text)
    problems = [f"missing section {name} in {args.log}" for name in SECTIONS if name not in sections]

    # Totals of the run
    found = {}
    results = "\n".join(sections.get("report_results", []))
    for name, pattern in RESULTS.items():
        match = re.search(pattern, results, re.MULTILINE)
        if match:
            found[name] = match.group(1)
        else:
            problems.append(f"report_results: missing {name}")
    estimate = re.search(r"^Note: \[FLOW-040\] (.*)$", text, re.MULTILINE)
    if not estimate:
        problems.append("missing the layout estimate (FLOW-040)")

    # Worst endpoint of every unit, and every unit of the top present
    units = parse_units(sections.get("report_units", []), problems)
    heads = set()
    for unit in units:
        instances = [part for part in unit["unit"].split(".") if part.startswith("u_")]
        if len(instances) == 1:
            heads.add(instances[0])
    for instance in top_instances(args.top_rtl):
        if instance not in heads:
            problems.append(f"report_units: no group for the top-level instance {instance}")

    # Worst endpoints of the design
    endpoints = []
    for line in sections.get("report_endpoints", []):
        if line.strip() and not MESSAGE.match(line):
            path = parse_endpoint(line, problems, "report_endpoints")
            if path:
                endpoints.append(path)
    if "report_endpoints" in sections and len(endpoints) != ENDPOINT_COUNT:
        problems.append(f"report_endpoints: {len(endpoints)} endpoints, expected {ENDPOINT_COUNT}")

    # Memory macros by kind
    macros: dict[str, list[float]] = {}
    for line in sections.get("report_cell_usage", []):
        match = MACRO.match(line)
        if match:
            count, area = macros.setdefault(match.group(3), [0, 0.0])
            macros[match.group(3)] = [count + int(match.group(1)), area + float(match.group(2))]
    if "report_cell_usage" in sections and not macros:
        problems.append("report_cell_usage: no memory macro found")

    # Every constraint must apply and every port must have its delays
    problems += re.findall(r"^(?:Warning|Note): (\[SDC-00[26]\].*)$", text, re.MULTILINE)

    # An input left open is taken as a constant and can remove whole units from the netlist
    problems += re.findall(r"^Warning: (\[WIR-004\].*)$", text, re.MULTILINE)
    warnings = re.findall(r"^Warning: (.*)$", text, re.MULTILINE)
    try:
        run = json.loads(args.record.read_text())
        if run.get("end") != "pass":
            problems.append(f"run ended {run.get('end')}: {run.get('native')}")
    except (OSError, json.JSONDecodeError) as error:
        problems.append(f"run record unreadable: {error}")
    if problems:
        for problem in problems:
            print(f"synth: FAIL {problem}")
        return 1

    slack = float(found["worst_slack"])
    macro_count = sum(count for count, _ in macros.values())
    lines = [
        args.title,
        f"wall-clock time of synthesis and reports: {args.seconds} s",
        f"worst setup slack (ideal clocks, estimated wires): {slack:.1f} ps ({'met' if slack >= 0 else 'NOT met'})",
        f"total negative slack: {float(found['total_negative_slack']):.1f} ps",
        f"layout estimate: {estimate.group(1)}",
        f"cells: {found['cells']} ({found['registers']} registers, {macro_count} memory macros)",
        f"area: {float(found['area']):.1f} um2, memory macros included",
    ]
    lines += [f"  {name}: {count} macros, {area:.1f} um2" for name, (count, area) in sorted(macros.items())]

    lines += ["", "Worst setup slack by unit (ps)", f"{'slack':>10}  {'unit':<40} endpoint"]
    for unit in units:
        path = unit["path"]
        lines.append(f"{path['slack']:>10.1f}  {unit['unit']:<40} {path['endpoint']}")

    lines += ["", f"{ENDPOINT_COUNT} worst endpoints (ps)", f"{'slack':>10}  endpoint <- start"]
    lines += [f"{path['slack']:>10.1f}  {path['endpoint']} <- {path['from']}" for path in endpoints]

    lines += ["", f"warnings: {len(warnings)}"] + [f"  {warning}" for warning in warnings]
    args.summary.write_text("\n".join(lines) + "\n")
    print("\n".join("synth: " + line for line in lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
