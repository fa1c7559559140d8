#!/usr/bin/env python3
# Mutant runs

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

sys.path.insert(0, str(Path(__file__).resolve().parent))

from draw import ROOT, lints, read_table, replace_line  # noqa: E402

HERE = ROOT / "dv" / "mutants"
CI_UNITS = HERE / "ci_units.txt"
WAIVERS = HERE / "waivers.tsv"
OUT = ROOT / "build" / "mutants"
MAX_WAIVERS = 2
COPY_SKIP = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build", "obj_dir")


def read_list(path: Path) -> list[list[str]]:
    if not path.is_file():
        return []
    rows = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            rows.append([value.strip() for value in line.split("\t")])
    return rows


def locate(lines: list[str], number: int, old: str) -> int | None:
    """Line index of the old text, at its row or, if the file moved, where it now stands alone."""
    def text(line):
        return line.split("//")[0].strip()
    if 0 < number <= len(lines) and text(lines[number - 1]) == old:
        return number - 1
    matches = [index for index, line in enumerate(lines) if text(line) == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - (number - 1)))


def run_mutant(row: dict, timeout: int) -> dict:
    identity = row["id"]
    work = OUT / identity
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    tree = work / "tree"
    log = work / "pytest.log"
    result = {"id": identity, "unit": row["unit"], "test": row["test"], "seconds": 0}
    started = time.monotonic()

    # Copy the repository and plant the fault in the copy
    shutil.copytree(ROOT, tree, ignore=COPY_SKIP)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        result["status"] = "line gone"
        shutil.rmtree(tree, ignore_errors=True)
        return result
    lines[index] = replace_line(lines[index], row["new"])
    target.write_text("".join(lines))
    result["line"] = index + 1
    if not lints(tree, row["file"]):
        result["status"] = "build error"
        shutil.rmtree(tree, ignore_errors=True)
        return result

    # Run the named test against the copy
    junit = work / "junit.xml"
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", f"--junitxml={junit}", row["test"]]
    environment = dict(os.environ, SIM_JOBS="1")
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=tree, stdout=output, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    result["seconds"] = round(time.monotonic() - started)

    if code is None:
        result["status"] = "timeout"
    elif code == 0:
        result["status"] = "survived"
    elif code == 1:
        result["status"] = "build error" if _build_failed(junit) else "killed"
    elif code == 5:
        result["status"] = "no tests"
    else:
        result["status"] = f"pytest exit {code}"

    # Keep the log, drop the copy
    shutil.rmtree(tree, ignore_errors=True)
    return result


def _build_failed(junit: Path) -> bool:
    if not junit.is_file():
        return True
    for failure in ElementTree.parse(junit).getroot().iter():
        if failure.tag in ("failure", "error") and "build of" in (failure.get("message") or ""):
            return True
    return False


def main() -> int:
    parser = argparse.ArgumentParser(description="Run mutants against their tests")
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--ci", action="store_true", help="rows of the units listed in ci_units.txt")
    group.add_argument("--all", action="store_true", help="every row")
    group.add_argument("--ids", help="comma-separated row ids")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    args = parser.parse_args()

    rows = read_table()
    if not rows:
        print("mutants: FAIL no table; draw it with dv/mutants/draw.py")
        return 1
    if args.ci:
        units = {values[0] for values in read_list(CI_UNITS)}
        selected = [row for row in rows if row["unit"] in units]
        print(f"mutants: units in CI: {', '.join(sorted(units)) or 'none'}")
    elif args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in rows if row["id"] in wanted]
    else:
        selected = rows
    if not selected:
        print("mutants: FAIL no rows selected")
        return 1

    # Waivers: at most two, each with its reason
    waivers = {}
    for values in read_list(WAIVERS):
        if len(values) < 2 or not values[1]:
            print(f"mutants: FAIL waiver {values[0]} has no reason")
            return 1
        waivers[values[0]] = values[1]
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: FAIL {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    print(f"mutants: running {len(selected)} rows, {args.jobs} at a time, {args.timeout} s each at most")
    OUT.mkdir(parents=True, exist_ok=True)
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda row: run_mutant(row, args.timeout), selected):
            note = f" (waived: {waivers[result['id']]})" if result["id"] in waivers else ""
            print(f"mutants: {result['id']:>3} {result['unit']:<8} {result['status']:<12} "
                  f"{result['seconds']:>4} s  {result['test']}{note}", flush=True)
            results.append(result)

    # Report every row; anything but a kill fails unless waived
    report = OUT / "report.tsv"
    with report.open("w") as table:
        table.write("id\tunit\tstatus\tseconds\ttest\n")
        for result in results:
            table.write(f"{result['id']}\t{result['unit']}\t{result['status']}\t{result['seconds']}\t{result['test']}\n")
    killed = sum(result["status"] == "killed" for result in results)
    open_rows = [result["id"] for result in results if result["status"] != "killed" and result["id"] not in waivers]
    print(f"mutants: {killed} of {len(results)} killed, report {report.relative_to(ROOT)}")
    if open_rows:
        print(f"mutants: FAIL not killed and not waived: {', '.join(open_rows)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
