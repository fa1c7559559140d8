#!/usr/bin/env python3
"""Summarize the assembled timing of the routed units and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = (("setup", "max"), ("hold", "min"))
NUMBER = r"-?[0-9.]+"

LINE_FORMS = {
    "layouts": r"layouts (\S+)",
    "included": r"included (.+)",
    "parameters": r"parameters (\w+) (\S+) (same|differs) (\S+)",
    "instance": r"instance (\w+) (\S+) (netlist|box)",
    "glue_cells": r"glue_cells (\d+)",
    "top_nets": r"top_nets (\d+)",
    "cells": r"cells (\d+)",
    "clock": r"clock (\w+) (\S+) units (\d+)",
    "boundary_pins": r"boundary_pins (\d+)",
    "insertion": rf"insertion (\w+) (\w+) (\S+) mean ({NUMBER}) min ({NUMBER}) max ({NUMBER}) "
    rf"registers (\d+) latency ({NUMBER})",
    "target": rf"target (\w+) (\w+) ({NUMBER})",
    "worst": rf"worst (\w+) (setup|hold) ({NUMBER})",
    "into": r"into (\w+) (setup|hold) (\w+)",
    "seconds": r"seconds (\w+) (\d+)",
}


class ReportError(Exception):
    pass


def read_report(path: Path, corner: str) -> dict:
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    fields: dict = {kind: [] for kind in LINE_FORMS}
    for line in path.read_text().splitlines():
        kind = line.split(" ", 1)[0]
        match = re.fullmatch(LINE_FORMS[kind], line) if kind in LINE_FORMS else None
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        fields[kind].append(match.groups())
    for kind in LINE_FORMS:
        if not fields[kind] and kind != "parameters":
            raise ReportError(f"{path.name} has no {kind} line")
    for check, _ in CHECKS:
        if not any(row[:2] == (corner, check) for row in fields["worst"]):
            raise ReportError(f"{path.name} has no worst {check} slack at {corner}")
    return fields


def read_reports(out: Path) -> dict:
    """Take the design from the first corner's report and the timing from each."""
    reports = [read_report(out / f"report_{corner}.txt", corner) for corner in CORNERS]
    fields = reports[0]
    for other in reports[1:]:
        for kind in ("insertion", "target", "worst", "into", "seconds"):
            fields[kind] += other[kind]
        if other["instance"] != fields["instance"]:
            raise ReportError("the corners' reports list different instances")
    return fields


def owner(point: str, instances: list[str]) -> str:
    """Name the unit instance, glue or port that a path point belongs to."""
    if "/" not in point:
        return "port"
    for instance in instances:
        if point.startswith(instance + "/"):
            return instance
    return "glue"


def read_paths(path: Path, instances: list[str]) -> list[tuple]:
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        checks = json.loads(path.read_text())["checks"]
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path.name} cannot be read: {error}") from error
    paths = []
    for check in checks:
        try:
            start, end, slack = check["startpoint"], check["endpoint"], float(check["slack"]) * 1e12
        except (KeyError, TypeError, ValueError) as error:
            raise ReportError(f"{path.name}: a path lacks {error}") from error
        start_instance = start.rsplit("/", 1)[0] if "/" in start else start
        end_instance = end.rsplit("/", 1)[0] if "/" in end else end
        paths.append((slack, start_instance, end_instance, owner(start, instances), owner(end, instances)))
    return sorted(paths)


def pair_table(out: Path, fields: dict, instances: list[str], module_of: dict, path_count: int, keep,
               ports: bool = False) -> list[str]:
    """List the worst path of each pair of start and end module, worst first."""
    lines = [f"{'corner':6} {'check':5} {'slack':>8}  {'from':22} {'to':22} start instance -> end instance"]
    for corner in CORNERS:
        for check, _ in CHECKS:
            if ports:
                names = [f"ports_{corner}_{check}.json"]
            else:
                names = [f"into_{module}_{corner}_{check}.json" for c, k, module in fields["into"] if (c, k) == (corner, check)]
                if not names:
                    raise ReportError(f"no paths into the units were reported at {corner} {check}")
            paths = sorted(path for name in names for path in read_paths(out / name, instances))
            if not paths:
                raise ReportError(f"no path across a unit boundary at {corner} {check}")
            pairs = set()
            for slack, start, end, start_owner, end_owner in paths:
                pair = (module_of.get(start_owner, start_owner), module_of.get(end_owner, end_owner))
                if pair in pairs or not keep(pair):
                    continue
                pairs.add(pair)
                lines.append(f"{corner:6} {check:5} {slack:8.1f}  {pair[0]:22} {pair[1]:22} {start} -> {end}")
                if len(pairs) == path_count:
                    break
    return lines


def summarize(out: Path, fields: dict, path_count: int, status: int, title: str) -> tuple[list[str], list[str]]:
    failures = []
    if status != 0:
        failures.append(f"the timing run exited with code {status}")
    instances = [row[1] for row in fields["instance"] if row[2] == "netlist"]
    boxes: dict = {}
    for module, name, kind in fields["instance"]:
        if kind == "box":
            boxes.setdefault(module, []).append(name)
    if boxes:
        failures.append("units left without a routed netlist: " + ", ".join(sorted(boxes)))
    worst = {(corner, check): float(slack) for corner, check, slack in fields["worst"]}
    for (corner, check), slack in worst.items():
        if slack < 0:
            failures.append(f"{check} slack {slack:.1f} ps at {corner}")

    lines = [title]
    lines.append(f"layouts               {fields['layouts'][0][0]}")
    modules = sorted({row[0] for row in fields["instance"] if row[2] == "netlist"})
    lines.append(f"routed units          {len(modules)} modules, {len(instances)} instances")
    lines.append("left as boxes         " + (", ".join(f"{module} ({len(names)})" for module, names in sorted(boxes.items())) or "none"))
    lines.append(f"cells                 {int(fields['cells'][0][0]):,}, of which {int(fields['glue_cells'][0][0]):,} in the glue")
    lines.append(f"top-level nets        {int(fields['top_nets'][0][0]):,}, no parasitics at the top level")
    lines.append(f"unit boundary pins    {int(fields['boundary_pins'][0][0]):,}")
    for corner in CORNERS:
        lines.append(f"worst slack {corner}        setup {worst[(corner, 'setup')]:.1f} ps, hold {worst[(corner, 'hold')]:.1f} ps")
    lines.append("run time              " + ", ".join(f"{corner} {seconds} s" for corner, seconds in fields["seconds"]))
    lines.append("result                " + ("pass" if not failures else "fail: " + "; ".join(failures)))

    # Clock balance by module, as every instance of a module has the same tree
    lines += ["", "Clock balance (ps): each unit's clock pin takes the latency that brings its mean insertion delay",
              "to the target, and the glue registers and port delays take the target"]
    for corner, clock, target in fields["target"]:
        lines.append(f"target {corner} {clock:10} {float(target):7.1f}")
    lines.append(f"{'corner':6} {'clock':10} {'module':24} {'mean':>7} {'min':>7} {'max':>7} {'latency':>8} {'registers':>9}")
    seen = set()
    module_of = {row[1]: row[0] for row in fields["instance"]}
    for corner, clock, instance, mean, least, most, registers, latency in fields["insertion"]:
        key = (corner, clock, module_of.get(instance, instance))
        if key in seen:
            continue
        seen.add(key)
        lines.append(f"{corner:6} {clock:10} {key[2]:24} {float(mean):7.1f} {float(least):7.1f} {float(most):7.1f} "
                     f"{float(latency):8.1f} {int(registers):9}")

    differing = [row for row in fields["parameters"] if row[2] == "differs"]
    lines += ["", "Instances timed with a layout of other parameter values (value/laid out)"]
    lines += [f"{module:24} {name:40} {values}" for module, name, _, values in differing] or ["none"]

    lines += ["", f"Worst path across a unit boundary between registers for each pair of start and end module, at",
              f"most {path_count} for each corner and check, from the {10 * path_count} worst endpoints into each module "
              "and into the glue (ps)"]
    lines += pair_table(out, fields, instances, module_of, path_count, lambda pair: True)
    lines += ["", f"Worst path across a unit boundary at the top-level ports for each pair of start and end module, at",
              f"most {path_count} for each corner and check, from the {10 * path_count} worst endpoints of each clock (ps)"]
    lines += pair_table(out, fields, instances, module_of, path_count, lambda pair: "port" in pair, ports=True)

    lines += ["", "Worst path of each corner and check (ps)"]
    lines.append(f"{'corner':6} {'check':5} {'slack':>8}  {'from':22} {'to':22} start instance -> end instance")
    for corner in CORNERS:
        for check, _ in CHECKS:
            paths = read_paths(out / f"worst_{corner}_{check}.json", instances)
            if not paths:
                raise ReportError(f"no path at {corner} {check}")
            slack, start, end, start_owner, end_owner = paths[0]
            # The paths give four digits of the slack in seconds
            if abs(slack - worst[(corner, check)]) > max(1.0, 1e-3 * abs(slack)):
                raise ReportError(f"the worst {check} path at {corner} ({slack:.1f} ps) is not the worst slack")
            pair = (module_of.get(start_owner, start_owner), module_of.get(end_owner, end_owner))
            lines.append(f"{corner:6} {check:5} {slack:8.1f}  {pair[0]:22} {pair[1]:22} {start} -> {end}")

    lines += ["", "Not counted: the glue cells are not placed and no net of the top level has parasitics, so the",
              "wires between units and through the glue take no wire delay. On a net that crosses a unit pin, the",
              "wire within each unit loads the driver as capacitance, but no resistance joins the two sides at the",
              "pin, so the wire delay from the driver to loads in another unit or the glue is not counted either.",
              "The top-level clock tree is stood for by the latencies above. The glue was synthesized without the",
              "loads of the unit inputs, so no net is buffered for them, and a glue cell that feeds every slice",
              "drives the input wires of all 16 alone."]
    return lines, failures


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--status", type=int, required=True)
    parser.add_argument("--paths", type=int, required=True)
    parser.add_argument("--title", required=True)
    parser.add_argument("--summary", type=Path, required=True)
    args = parser.parse_args()

    # Errors that the timing runs stopped on
    errors = []
    for corner in CORNERS:
        log = args.out / f"laypnr_{corner}.log"
        if log.is_file():
            errors += [line for line in log.read_text().splitlines() if line.startswith("assembly: error:")]

    try:
        fields = read_reports(args.out)
        lines, failures = summarize(args.out, fields, args.paths, args.status, args.title)
    except ReportError as error:
        lines = [args.title, f"result                fail: {error}"]
        if args.status != 0:
            lines[-1] += f"; the run exited with code {args.status}"
        failures = [str(error)]
    lines += errors
    args.summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
