# Line and branch coverage report

import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
# The bound cover module holds the test plan cover points that reach into several units
COVER_MODULE = ROOT / "dv" / "tb" / "ism_tb_cover.sv"
TARGET = 90.0
RECORD = re.compile(r"C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.{10,})$")


def fail(message):
    print(f"coverage: FAILED: {message}", flush=True)
    sys.exit(1)


def merge(data):
    # Merge every run of the last test session with the simulator's own tool
    runs = sorted(data.glob("*.dat"))
    if not runs:
        fail(f"no coverage data in {data}, run make test COVERAGE=1 first")
    tool = shutil.which("verilator_coverage")
    if not tool:
        fail("verilator_coverage is not installed")
    merged = data / "merged" / "coverage.dat"
    merged.parent.mkdir(exist_ok=True)
    print(f"coverage: merging {len(runs)} runs into {merged}", flush=True)
    for command in ([tool, "--write", str(merged), *map(str, runs)],
                    [tool, "--annotate", str(merged.parent / "annotated"), str(merged)]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode:
            fail(f"{command[1]} of verilator_coverage failed")
    return merged


def read_points(merged):
    """Return the line and branch points of the RTL, summed over instances and builds."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    for number, text in enumerate(merged.read_text().splitlines(), 1):
        if text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            fail(f"{merged}:{number}: unparsed line {text[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        count = int(match[2])
        path = Path(fields["f"])
        kind = fields["t"]
        if path == COVER_MODULE and kind == "user":
            covers[f"{fields['o']} ({path.relative_to(ROOT)}:{fields['l']})"] += count
            continue
        if path.parent != RTL:
            continue
        name = str(path.relative_to(ROOT))
        if kind == "line":
            # A point without a line list, such as an empty else, stands on its own line
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    lines[name][line] += count
        elif kind == "branch":
            branches[name][(int(fields["l"]), int(fields["n"]), fields["o"])] += count
        elif kind == "user":
            covers[f"{fields['o']} ({name}:{fields['l']})"] += count
        else:
            fail(f"{merged}:{number}: unexpected point type {kind}")
    return lines, branches, covers


def read_exclusions(path):
    # Each exclusion names a file and a line or range, and gives its reason
    exclusions = defaultdict(list)
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            fail(f"{path}:{number}: expected a file, a line or range and a reason")
        name, first, last, _ = match.groups()
        if not (ROOT / name).is_file():
            fail(f"{path}:{number}: no file {name}")
        exclusions[name].append((int(first), int(last or first), number))
    return exclusions


def excluded(exclusions, name, line):
    return any(first <= line <= last for first, last, _ in exclusions.get(name, ()))


def main():
    data, exclusion_file = Path(sys.argv[1]), Path(sys.argv[2])
    exclusions = read_exclusions(exclusion_file)
    lines, branches, covers = read_points(merge(data))
    if not lines:
        fail(f"no RTL line points in the data of {data}")

    # Refuse an exclusion that no longer covers any point
    for name, ranges in exclusions.items():
        for first, last, number in ranges:
            if not any(first <= line <= last for line in lines[name]):
                fail(f"{exclusion_file}:{number}: {name} has no coverage point in lines {first}-{last}")

    # Count what was hit in each file, leaving out the exclusions
    rows = []
    # List every RTL file, since a file of continuous assignments and instances alone has no point
    files = {str(path.relative_to(ROOT)) for path in RTL.glob("*.sv")}
    for name in sorted(files | set(lines) | set(branches)):
        line_hits = [count > 0 for line, count in lines[name].items() if not excluded(exclusions, name, line)]
        branch_hits = [count > 0 for (line, *_), count in branches[name].items()
                       if not excluded(exclusions, name, line)]
        rows.append((name, sum(line_hits), len(line_hits), sum(branch_hits), len(branch_hits)))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def cell(hit, total):
        return f"{hit:>6}/{total:<6} " + (f"{percent(hit, total):5.1f}%" if total else "     -")

    print(f"{'File':36} {'Lines':^20} {'Branches':^20}")
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        if line_total or branch_total:
            print(f"{name:36} {cell(line_hit, line_total)} {cell(branch_hit, branch_total)}")
        else:
            print(f"{name:36} no point in the data (no procedural code, or never simulated)")
    line_hit, line_total, branch_hit, branch_total = (sum(row[i] for row in rows) for i in range(1, 5))
    line_percent, branch_percent = percent(line_hit, line_total), percent(branch_hit, branch_total)
    print(f"{'Total':36} {cell(line_hit, line_total)} {cell(branch_hit, branch_total)}")

    # List the cover properties that no run reached
    missed = [point for point, count in sorted(covers.items()) if count == 0]
    for point in missed:
        print(f"coverage: cover property not reached: {point}")

    # A figure under the target is reported but does not fail the run
    met = min(line_percent, branch_percent) >= TARGET and not missed
    print(f"coverage: target {'met' if met else 'MISSED'}: lines {line_percent:.1f}% and branches"
          f" {branch_percent:.1f}% against {TARGET:.0f}%, {len(covers) - len(missed)} of {len(covers)} cover"
          f" properties reached, {sum(len(ranges) for ranges in exclusions.values())} exclusions")


if __name__ == "__main__":
    main()
