#!/usr/bin/env python3
# Equivalence proof of a surviving mutant

import argparse
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from draw import FILELIST, ROOT, read_table, replace_line  # noqa: E402
from run import OUT, locate  # noqa: E402

EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
SYNTHESIS = """read_slang --unroll-limit=1000000 -D SYNTHESIS --top {top} {files}
hierarchy -top {top}
proc
flatten
opt_clean
memory -nomap
memory_map
opt_clean
expose -evert-dff
techmap
opt -fast
abc -g AND
opt_clean
write_blif {netlist}
"""


def sources() -> list[str]:
    return [line.strip() for line in FILELIST.read_text().splitlines()
            if line.strip() and not line.startswith(("+", "//", "#"))]


def hierarchy_files(top: str, root: Path = ROOT) -> list[str]:
    """Files of the modules under a top, and every package, by the rule of one module a file."""
    files = {Path(name).stem: name for name in sources()}
    found = [name for stem, name in files.items() if stem.endswith("_pkg")]
    pending = [top]
    while pending:
        module = pending.pop()
        if module not in files or files[module] in found:
            continue
        found.append(files[module])
        text = re.sub(r"//.*", "", (root / files[module]).read_text())
        pending += [name for name in re.findall(r"^\s*(ism_\w+)\s*(?:#|\w+\s*\()", text, re.MULTILINE)
                    if name in files]
    return found


def digest(top: str) -> str:
    """Fingerprint of the elaborated logic under a top; a proof holds only while it is unchanged.

    Source locations and generated names are left out, so an edit that only moves lines keeps it."""
    files = " ".join(str(ROOT / name) for name in hierarchy_files(top))
    with tempfile.TemporaryDirectory() as scratch:
        design = Path(scratch) / "design.il"
        script = (f"read_slang --unroll-limit=1000000 -D SYNTHESIS --top {top} {files}; hierarchy -top {top}; "
                  f"proc; flatten; opt_clean; setattr -unset src; rename -enumerate; write_rtlil {design}")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if result.returncode != 0 or not design.is_file():
            raise RuntimeError(f"elaboration of {top} failed: {result.stderr.strip()[-300:]}")
        text = "\n".join(line for line in design.read_text().splitlines() if "attribute \\src" not in line)
    return hashlib.sha256(text.encode()).hexdigest()[:16]


def read_equivalent() -> dict[str, dict]:
    rows = {}
    if EQUIVALENT.is_file():
        for line in EQUIVALENT.read_text().splitlines():
            values = line.split("\t")
            if line.startswith("#") or not line.strip() or values[0] == "id":
                continue
            rows[values[0]] = {"top": values[1], "digest": values[2], "reason": values[3]}
    return rows


def prove(row: dict, top: str, timeout: int) -> tuple[bool, str]:
    """Cut every register into an input and an output on both sides, then check the logic between."""
    work = OUT / f"prove-{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    files = hierarchy_files(top)
    for side in ("gold", "gate"):
        for name in files:
            (work / side / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(ROOT / name, work / side / name)
    target = work / "gate" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]), row["old"])
    if index is None or row["file"] not in files:
        return False, f"line not found under {top}"
    lines[index] = replace_line(lines[index], row["new"])
    target.write_text("".join(lines))

    # Map both sides to gates, then compare them
    print(f"prove: {row['id']} mapping gold and gate under {top} in {work}", flush=True)
    processes = []
    for side in ("gold", "gate"):
        script = work / f"{side}.ys"
        script.write_text(SYNTHESIS.format(top=top, files=" ".join(f"{side}/{name}" for name in files),
                                           netlist=f"{side}.blif"))
        processes.append(subprocess.Popen(["yosys", "-ql", f"{side}.log", script.name], cwd=work))
    for process in processes:
        try:
            if process.wait(timeout=timeout) != 0:
                return False, f"mapping failed, see {work}"
        except subprocess.TimeoutExpired:
            process.kill()
            return False, "mapping timed out"
    print(f"prove: {row['id']} comparing the netlists", flush=True)
    try:
        check = subprocess.run(["yosys-abc", "-c", "cec gold.blif gate.blif"], cwd=work, capture_output=True,
                               text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "comparison timed out"
    (work / "cec.log").write_text(check.stdout + check.stderr)
    if check.returncode == 0 and "Networks are equivalent" in check.stdout:
        return True, "equivalent"
    return False, f"not proved, see {work / 'cec.log'}"


def main() -> int:
    parser = argparse.ArgumentParser(description="Prove surviving mutants equivalent to the design")
    parser.add_argument("--ids", required=True, help="comma-separated row ids")
    parser.add_argument("--top", required=True, help="module whose hierarchy holds the line, with its real parameters")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] in args.ids.split(",")]
    if not rows:
        print("prove: FAIL no rows selected")
        return 1
    failed = 0
    for row in rows:
        proved, text = prove(row, args.top, args.timeout)
        print(f"prove: {row['id']} {text}; top {args.top}, RTL digest {digest(args.top)}")
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
