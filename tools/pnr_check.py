#!/usr/bin/env python3
"""Read the reports of a layout run and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_json(path: Path) -> dict:
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics: dict, key: str, source: Path) -> float:
    if key not in metrics:
        raise ReportError(f"{source.name} has no {key}")
    return float(metrics[key])


def read_final_checks(path: Path, corners: list[str]) -> tuple[dict, int, int]:
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    nets = unrouted = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 4:
            slack[(words[1], words[2])] = float(words[3])
        elif words[0] == "nets" and len(words) == 2:
            nets = int(words[1])
        elif words[0] == "unrouted_nets" and len(words) == 2:
            unrouted = int(words[1])
        elif words[0] != "unrouted":
            raise ReportError(f"{path.name}: unparsed line '{line}'")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path.name} has no {check} slack at corner {corner}")
    if nets is None or unrouted is None:
        raise ReportError(f"{path.name} has no net counts")
    return slack, nets, unrouted


def read_times(path: Path) -> dict:
    if not path.is_file():
        raise ReportError(f"missing {path}")
    times = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+)_seconds (\d+)", line.strip())
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        times[match.group(1)] = int(match.group(2))
    for step in ("synthesis", "layout"):
        if step not in times:
            raise ReportError(f"{path.name} has no {step} time")
    return times


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--flow-log", type=Path, required=True)
    parser.add_argument("--synth-log", type=Path, required=True)
    parser.add_argument("--times", type=Path, required=True)
    parser.add_argument("--corners", required=True)
    parser.add_argument("--title", required=True)
    parser.add_argument("--summary", type=Path, required=True)
    args = parser.parse_args()
    corners = args.corners.split()

    misses = []
    try:
        # Read the figures of the final and route stages
        final_path = args.logs / "6_report.json"
        route_path = args.logs / "5_2_route.json"
        final = read_json(final_path)
        route = read_json(route_path)
        cells = metric(final, "finish__design__instance__count__stdcell", final_path)
        macros = metric(final, "finish__design__instance__count__macros", final_path)
        area = metric(final, "finish__design__instance__area", final_path)
        utilization = metric(final, "finish__design__instance__utilization", final_path)
        drc = metric(route, "detailedroute__route__drc_errors", route_path)
        antenna = metric(route, "detailedroute__antenna__violating__nets", route_path)
        errors = metric(final, "finish__flow__errors__count", final_path)
        slack, nets, unrouted = read_final_checks(args.reports / "6_final_checks.rpt", corners)
        times = read_times(args.times)

        # Check that the router's own report agrees with its count
        drc_report = args.reports / "5_route_drc.rpt"
        if not drc_report.is_file():
            raise ReportError(f"missing report {drc_report}")
        drc_listed = len(re.findall(r"^\s*violation type", drc_report.read_text(), re.MULTILINE))
        if not args.flow_log.is_file() or not args.synth_log.is_file():
            raise ReportError("missing flow or synthesis log")
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"pnr_check: FAIL, {error}")
        return 1

    # Collect every miss
    if drc > 0 or drc_listed > 0:
        misses.append(f"{int(max(drc, drc_listed))} router DRC violations")
    if antenna > 0:
        misses.append(f"{int(antenna)} nets with antenna violations")
    if unrouted > 0:
        misses.append(f"{unrouted} of {nets} signal nets without a wire")
    if errors > 0:
        misses.append(f"{int(errors)} flow errors")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            misses.append(f"negative {check} slack at {corner}: {value:.1f} ps")

    lines = [
        args.title,
        f"standard cells        {int(cells)}",
        f"macros                {int(macros)}",
        f"area                  {area:.1f} um2",
        f"utilization           {100 * utilization:.1f}%",
        f"signal nets           {nets}, {unrouted} unrouted",
        f"router DRC            {int(drc)}",
        f"antenna nets          {int(antenna)}",
    ]
    for corner in corners:
        lines.append(f"worst slack {corner:<9} setup {slack[(corner, 'setup')]:.1f} ps, "
                     f"hold {slack[(corner, 'hold')]:.1f} ps")
    lines.append(f"run time              synthesis {times['synthesis']} s, layout {times['layout']} s")
    lines.append("result                " + ("pass" if not misses else "FAIL: " + "; ".join(misses)))
    args.summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
