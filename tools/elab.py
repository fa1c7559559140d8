#!/usr/bin/env python3
# Elaboration check with gatesyn lint

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

# Log lines that gatesyn lint prints on a clean run
KNOWN_LINES = [
    re.compile(r"^generated-by: gatesyn "),
    re.compile(r"^Note: \[BASE-00[89]\] "),
]

# Warnings outside the rules asked for are reported but do not fail; rule findings (LINT) always fail
WARNING = re.compile(r"^(?:Warning: \[(?P<code>[A-Z]+-\d+)\] .*|Note: \[(?P<more>[A-Z]+-\d+)\] \d+ more like these)$")


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    record = out / "record.json"
    log = out / "gatesyn_lint.log"
    lists = out / "list_"
    record.unlink(missing_ok=True)
    for stale in out.glob("list_*.txt"):
        stale.unlink()

    # Run the rules for hand-written RTL with no latch outside the clock gate
    command = [
        "gatesyn", "--run-record", str(record),
        "lint", "--top", args.top, "--rules", "chip", "--no-latches",
        "--blackbox", "ism_clock_gate", "--lists", str(lists),
        "-f", args.filelist,
    ]
    print("elab: " + " ".join(command), flush=True)
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write_text(result.stdout)

    problems = []
    warnings = []
    for line in result.stdout.splitlines():
        if not line.strip() or any(pattern.match(line) for pattern in KNOWN_LINES):
            continue
        warning = WARNING.match(line)
        if warning and not (warning.group("code") or warning.group("more")).startswith("LINT"):
            warnings.append(line)
            continue
        problems.append(f"log: {line}")

    # Read the run record
    try:
        summary = json.loads(record.read_text())
    except (OSError, json.JSONDecodeError) as error:
        summary = {}
        problems.append(f"record: unreadable ({error})")
    if summary:
        if summary.get("end") != "pass" or summary.get("exit_code") != 0:
            problems.append(f"record: end {summary.get('end')}, exit {summary.get('exit_code')}")
        checks = {check.get("name"): check.get("state") for check in summary.get("checks", [])}
        if checks.get("lint_rules") != "pass":
            problems.append(f"record: lint_rules {checks.get('lint_rules')}")
    if result.returncode != 0:
        problems.append(f"exit code {result.returncode}")

    # Check the lists: no latch, some registers
    latches = _read(out / "list_latch.txt")
    if latches is None:
        problems.append("missing latch list")
    elif latches.strip():
        problems += [f"latch: {line}" for line in latches.splitlines()]
    registers = _count(_read(out / "list_seq.txt"))
    if registers is None:
        problems.append("register count unreadable")
    elif registers == 0:
        problems.append("no registers elaborated")

    for warning in warnings:
        print(f"elab: warning {warning}")
    for problem in problems:
        print(f"elab: FAIL {problem}")
    if problems:
        print(f"elab: {args.top} from {args.filelist} failed, log {log}")
        return 1
    print(f"elab: {args.top} from {args.filelist} passed with {registers} register words, no latch, "
          f"loop, undriven or multiply driven net, {_warning_count(warnings)} other warnings (listed above)")
    return 0


def _warning_count(warnings: list[str]) -> int:
    more = [int(m.group(1)) for line in warnings if (m := re.search(r"\] (\d+) more like these$", line))]
    return len(warnings) - len(more) + sum(more)


def _read(path: Path):
    try:
        return path.read_text()
    except OSError:
        return None


def _count(text):
    match = re.fullmatch(r"\s*(\d+) objects\.\s*", text or "")
    return int(match.group(1)) if match else None


if __name__ == "__main__":
    sys.exit(main())
