#!/usr/bin/env python3
# Mutant runs

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

sys.path.insert(0, str(Path(__file__).resolve().parent))

from draw import ROOT, read_table, replace_line  # noqa: E402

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
    """Line index of the old text, at its row or, if the line moved, the nearest line that holds it.

    Runs of spaces count as one, because the formatter realigns a statement when its neighbours change."""
    def text(line):
        return " ".join(line.split("//")[0].split())
    old = " ".join(old.split())
    if 0 < number <= len(lines) and text(lines[number - 1]) == old:
        return number - 1
    matches = [index for index, line in enumerate(lines) if text(line) == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - (number - 1)))


def parse_test(test: str) -> tuple[str, str | None]:
    """A pytest node id, and the one cocotb test case to keep where the node runs several."""
    node, _, rest = test.partition(" testcase=")
    return node.strip(), (rest.strip() or None)


def test_environment(testcase: str | None) -> dict:
    environment = dict(os.environ, SIM_JOBS="1")
    # Compile the simulator runtime once for all copies
    environment["OBJCACHE"] = f"{sys.executable} {HERE / 'objcache.py'}"
    environment["MUTANT_OBJECT_CACHE"] = str(OUT / "objects")
    # Compile the design without optimization, because each copy runs one short test
    environment["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
    environment.pop("COCOTB_TEST_FILTER", None)
    if testcase:
        # The runners take the filter from the environment over their own test-case list
        environment["COCOTB_TEST_FILTER"] = rf"(^|\.){re.escape(testcase)}$"
    return environment


def cocotb_cases_in(results: Path) -> dict[str, bool]:
    """The test cases of one results file, and whether each failed."""
    cases: dict[str, bool] = {}
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError:
        return cases
    for case in root.iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        name = case.get("name", "")
        cases[name] = cases.get(name, False) or failed
    return cases


def cocotb_cases(tree: Path) -> dict[str, bool]:
    """Every cocotb test case that ran in a copy, and whether it failed."""
    cases: dict[str, bool] = {}
    for results in (tree / "build").rglob("*.xml"):
        for name, failed in cocotb_cases_in(results).items():
            cases[name] = cases.get(name, False) or failed
    return cases


def plant(row: dict, tree: Path) -> tuple[str | None, int | None]:
    """Copy the repository and plant the fault in the copy; gives a status if it cannot.

    A fault that does not build is found by the test run, where no simulation then starts."""
    shutil.copytree(ROOT, tree, ignore=COPY_SKIP)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        return "line gone", None
    lines[index] = replace_line(lines[index], row["new"])
    target.write_text("".join(lines))
    return None, index + 1


def run_pytest(tree: Path, nodes: list[str], testcase: str | None, junit: Path, log: Path, timeout: int,
               stop_first: bool = True) -> int | None:
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={junit}", *nodes]
    if stop_first:
        command.insert(3, "-x")
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=tree, stdout=output, stderr=subprocess.STDOUT,
                                   env=test_environment(testcase), start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_mutant(row: dict, timeout: int) -> dict:
    identity = row["id"]
    work = OUT / identity
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    tree = work / "tree"
    node, testcase = parse_test(row["test"])
    result = {"id": identity, "unit": row["unit"], "test": row["test"], "seconds": 0}
    started = time.monotonic()

    status, line = plant(row, tree)
    if line is not None:
        result["line"] = line
    if status:
        result["status"] = status
        shutil.rmtree(tree, ignore_errors=True)
        return result

    # Run the named test against the copy
    code = run_pytest(tree, [node], testcase, work / "junit.xml", work / "pytest.log", timeout)
    result["seconds"] = round(time.monotonic() - started)
    cases = cocotb_cases(tree)
    if code is None:
        result["status"] = "timeout"
    elif code == 5:
        result["status"] = "no tests"
    elif code not in (0, 1):
        result["status"] = f"pytest exit {code}"
    elif testcase and testcase not in cases:
        result["status"] = "not run"
    elif code == 0:
        result["status"] = "survived"
    elif not cases:
        # No simulation ran, so the failure was the build
        result["status"] = "build error"
    else:
        result["status"] = "killed"

    # Keep the log, drop the copy
    shutil.rmtree(tree, ignore_errors=True)
    return result


def find_killer(row: dict | None, candidates: list[str], timeout: int) -> dict:
    """Run one mutant, or the clean design where no row is given, against candidate tests in turn.

    Candidates share one copy, so a build is made once. A mutant stops at the first candidate that
    kills it; the clean design runs them all, to show that each passes and how long it takes."""
    identity = row["id"] if row else f"clean-{os.getpid()}"
    work = OUT / f"find-{identity}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    tree = work / "tree"
    if row:
        status, _ = plant(row, tree)
    else:
        shutil.copytree(ROOT, tree, ignore=COPY_SKIP)
        status = None
    result = {"id": identity, "status": status, "runs": []}
    if status:
        shutil.rmtree(tree, ignore_errors=True)
        return result
    for number, candidate in enumerate(candidates):
        node, testcase = parse_test(candidate)
        before = cocotb_cases(tree)
        started = time.monotonic()
        code = run_pytest(tree, [node], testcase, work / f"junit-{number}.xml", work / f"pytest-{number}.log",
                          timeout)
        seconds = round(time.monotonic() - started)
        cases = {name: failed for name, failed in cocotb_cases(tree).items()}
        if code is None:
            outcome = "timeout"
        elif code == 0:
            outcome = "passed" if not testcase or testcase in cases else "not run"
        elif code == 1 and cases != before and (not testcase or testcase in cases):
            outcome = "failed"
        else:
            outcome = f"pytest exit {code}"
        result["runs"].append(f"{candidate}: {outcome} in {seconds} s")
        print(f"mutants: {identity:>5} {candidate}: {outcome} in {seconds} s", flush=True)
        if row and outcome == "failed":
            result["status"] = "killed"
            result["killer"] = candidate
            break
    result["status"] = result["status"] or ("survived" if row else "ran")
    shutil.rmtree(tree, ignore_errors=True)
    return result


def current_digest(top: str) -> str | None:
    """Digest of the logic under a proof's top, or none where it cannot be elaborated."""
    from prove import digest
    try:
        return digest(top)
    except RuntimeError as error:
        print(f"mutants: {error}")
        return None


def main() -> int:
    parser = argparse.ArgumentParser(description="Run mutants against their tests")
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--ci", action="store_true", help="rows of the units listed in ci_units.txt")
    group.add_argument("--all", action="store_true", help="every row")
    group.add_argument("--ids", help="comma-separated row ids")
    parser.add_argument("--find", nargs="+", metavar="TEST",
                        help="with --ids, run each row against these tests in turn until one fails; a test is a "
                             "pytest node id, with ' testcase=NAME' after it to run one cocotb test case alone")
    group.add_argument("--clean", action="store_true", help="with --find, run the tests on the unchanged design")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    args = parser.parse_args()
    if args.clean:
        if not args.find:
            print("mutants: FAIL --clean needs --find")
            return 1
        result = find_killer(None, args.find, args.timeout)
        failed = [run for run in result["runs"] if ": passed in " not in run]
        print(f"mutants: unchanged design: {len(result['runs']) - len(failed)} of {len(result['runs'])} tests passed")
        return 1 if failed else 0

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
    broad = [row["id"] for row in selected if "::" not in parse_test(row["test"])[0]]
    if broad and not args.find:
        print(f"mutants: FAIL rows that name a folder or file, not one test: {', '.join(broad)}")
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

    if args.find:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for result in pool.map(lambda row: find_killer(row, args.find, args.timeout), selected):
                print(f"mutants: {result['id']:>3} {result['status']}"
                      f"{' by ' + result['killer'] if result.get('killer') else ''}", flush=True)
        return 0

    # Waived rows, and rows proved equivalent on the RTL as it stands, are reported but not run in CI
    stale = set()
    if args.ci:
        from prove import read_equivalent
        proofs = read_equivalent()
        for row in selected:
            if row["id"] in waivers:
                print(f"mutants: {row['id']:>3} {row['unit']:<8} {'waived':<12} not run: {waivers[row['id']]}")
            elif row["id"] in proofs and current_digest(proofs[row["id"]]["top"]) == proofs[row["id"]]["digest"]:
                print(f"mutants: {row['id']:>3} {row['unit']:<8} {'equivalent':<12} not run: "
                      f"{proofs[row['id']]['reason']}")
            elif row["id"] in proofs:
                stale.add(row["id"])
        selected = [row for row in selected
                    if row["id"] not in waivers and (row["id"] not in proofs or row["id"] in stale)]

    # Start the top-level rows first, since their builds take longest
    selected.sort(key=lambda row: (not row["test"].startswith("dv/tests/"), int(row["id"])))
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
        for identity in sorted(stale & set(open_rows), key=int):
            print(f"mutants: row {identity} was proved equivalent on other RTL; run dv/mutants/prove.py again")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
