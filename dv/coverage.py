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
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
KNOWN_MISSES = ROOT / "dv" / "coverage_known_misses.txt"
TARGET = 90.0
RECORD = re.compile(r"C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.{10,})$")
KNOWN_MISS = re.compile(r"(lines|branches|cover)\s+(\S+)\s+(\S.{10,})$")
PLAN_COVER = re.compile(r"^\s+\* - ``(c_\w+)``\s*$")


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


def read_known_misses(path):
    # Each known miss names the total line or branch figure, or a cover point, and gives its reason
    known = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = KNOWN_MISS.match(text)
        if not match:
            fail(f"{path}:{number}: expected lines total, branches total or cover <name>, and a reason")
        kind, name, reason = match.groups()
        if kind != "cover" and name != "total":
            fail(f"{path}:{number}: the line and branch targets apply to the total, not to {name}")
        if (kind, name) in known:
            fail(f"{path}:{number}: {kind} {name} listed twice")
        known[(kind, name)] = (number, reason)
    return known


def plan_cover_points():
    # Take the cover point names from the first column of the test plan's cover point table
    lines = TEST_PLAN.read_text().splitlines()
    titles = [number for number in range(len(lines) - 1)
              if lines[number] and set(lines[number + 1]) == {"-"} and len(lines[number + 1]) == len(lines[number])]
    section = [number for number in titles if lines[number] == "Cover points"]
    if not section:
        fail(f"{TEST_PLAN.relative_to(ROOT)} has no Cover points section")
    end = next((number for number in titles if number > section[0]), len(lines))
    names = [match[1] for text in lines[section[0]:end] if (match := PLAN_COVER.match(text))]
    if not names:
        fail(f"no cover point names in the Cover points table of {TEST_PLAN.relative_to(ROOT)}")
    return names


def excluded(exclusions, name, line):
    return any(first <= line <= last for first, last, _ in exclusions.get(name, ()))


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: coverage.py <data folder> <exclusion file> [<known-miss file>]")
    data, exclusion_file = Path(sys.argv[1]), Path(sys.argv[2])
    known_file = Path(sys.argv[3]) if len(sys.argv) == 4 else KNOWN_MISSES
    if not known_file.is_file():
        fail(f"no known-miss file {known_file}")
    exclusions = read_exclusions(exclusion_file)
    known = read_known_misses(known_file)
    planned = plan_cover_points()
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

    # Cover points by name, where a test plan point that no run counted is not reached
    by_name = defaultdict(list)
    for point, count in sorted(covers.items()):
        by_name[point.split(" (", 1)[0]].append((point, count))
    for name in planned:
        by_name.setdefault(name, [(f"{name} (in no run's data)", 0)])

    # A miss is known when the known-miss list names it
    misses = []
    if line_percent < TARGET:
        misses.append(("lines", "total", f"lines {line_percent:.1f}% under {TARGET:.0f}%"))
    if branch_percent < TARGET:
        misses.append(("branches", "total", f"branches {branch_percent:.1f}% under {TARGET:.0f}%"))
    for name, points in sorted(by_name.items()):
        if not sum(count for _, count in points):
            misses.append(("cover", name, "cover property not reached: " + ", ".join(point for point, _ in points)))
    unknown = []
    for kind, name, text in misses:
        entry = known.get((kind, name))
        if entry:
            print(f"coverage: known miss: {text} ({known_file}:{entry[0]}: {entry[1]})")
        else:
            print(f"coverage: MISSED: {text}")
            unknown.append(text)

    # A listed miss that was met is stale, so that the list cannot hide a later regression
    missed = {(kind, name) for kind, name, _ in misses}
    stale = []
    for (kind, name), (number, _) in sorted(known.items(), key=lambda item: item[1][0]):
        if kind == "cover" and name not in by_name:
            fail(f"{known_file}:{number}: no cover point {name} in the data or the test plan")
        if (kind, name) not in missed:
            print(f"coverage: STALE: {known_file}:{number} lists {kind} {name}, which is met")
            stale.append(f"{kind} {name}")

    reached = sum(1 for points in by_name.values() if sum(count for _, count in points))
    print(f"coverage: lines {line_percent:.1f}% and branches {branch_percent:.1f}% against {TARGET:.0f}%, "
          f"{reached} of {len(by_name)} cover points reached, "
          f"{sum(len(ranges) for ranges in exclusions.values())} exclusions, {len(misses) - len(unknown)} known misses")
    if unknown or stale:
        fail(f"target missed: {len(unknown)} misses not listed in {known_file}, {len(stale)} listed misses met")
    print("coverage: target met apart from the known misses" if misses else "coverage: target met")

if __name__ == "__main__":
    main()
