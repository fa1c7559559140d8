#!/usr/bin/env python3
# Mutant draw

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REMOVED = ROOT / "dv" / "mutants" / "removed.tsv"
FILELIST = ROOT / "rtl" / "ism_large.f"
NOT_UNITS = {"ism_sram_1rw", "ism_sram_1r1w", "ism_sync", "ism_clock_gate", "ism_check_enable",
             "ism_look_back"}
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test"]
HEADER = [
    "# Deliberate test bugs: each row is a one-line fault that the named test must catch.",
    "# Rows are applied to a copy of the RTL by dv/mutants/run.py, never to the design itself.",
    "# Drawn by dv/mutants/draw.py; later draws only add rows.",
]

SKIP_WORDS = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|typedef|import|function|endfunction|"
    r"task|endtask|genvar|for\s*\(\s*genvar|end|begin|else\s*begin|endcase|default|always\w*|"
    r"initial|logic|wire|reg|\)|`)\b"
)
SKIP_ANYWHERE = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|\$error|\$fatal|\$display)\b|\|->|\|=>|##")
CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|_state|state_|valid|ready|accept|grant|request|_req\b|stall|busy")
DECLARATION = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$")


# Fault operators, tried in a fixed order that rotates with the row
def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[: start + 1] + "!(" + text[start + 1 : index] + ")" + text[index:]
    return None


def swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def swap_equal(text):
    match = re.search(r"==|!=", text)
    if not match or text[match.start() - 1 : match.start()] in "=!<>":
        return None
    new = "!=" if match.group() == "==" else "=="
    return text[: match.start()] + new + text[match.end() :]


def off_by_one(text):
    for pattern in (r"'\((\d+)\)", r"'d(\d+)\b", r"(?<=[+-] )(\d+)\b"):
        match = re.search(pattern, text)
        if match:
            value = str(int(match.group(1)) + 1)
            return text[: match.start(1)] + value + text[match.end(1) :]
    for old, new in ((" < ", " <= "), (" >= ", " > "), (" > ", " >= ")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def drop_term(text):
    term = r"!?[A-Za-z_][\w.]*(\[[^\[\]]*\])*"
    matches = list(re.finditer(r"\s*(&&|\|\|)\s*" + term + r"(?=\s*[);])", text))
    if not matches:
        return None
    match = matches[-1]
    return text[: match.start()] + text[match.end() :]


def stuck_value(text):
    match = re.match(r"^(assign\s+)?([\w.\[\]:+\-' ]+?)\s*(<=|=)\s*(.+);$", text)
    if not match or match.group(4).strip() in ("'0", "1'b0", "'1", "1'b1"):
        return None
    return text[: match.start(4)] + "'0;"


def flip_bit(text):
    match = re.search(r"1'b[01]", text)
    if not match:
        return None
    return text[: match.start()] + ("1'b0" if match.group() == "1'b1" else "1'b1") + text[match.end() :]


OPERATORS = [invert_condition, swap_and_or, swap_equal, off_by_one, drop_term, stuck_value, flip_bit]


def unit_files() -> list[Path]:
    files = []
    for line in FILELIST.read_text().splitlines():
        line = line.split("//")[0].strip()
        stem = Path(line).stem
        if line and not line.startswith("+") and stem not in NOT_UNITS and not stem.endswith("_pkg"):
            files.append(ROOT / line)
    return files


def candidates(path: Path) -> list[tuple[int, str, str]]:
    """Lines of a unit that hold logic, with their kind."""
    found = []
    conditions: list[bool] = []
    in_module = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.split("//")[0].strip()

        # Leave out simulation-only and formal-only text
        if re.match(r"^`ifn?def\b", text):
            conditions.append(bool(re.match(r"^`ifndef\b|^`ifdef\s+(FORMAL|SIMULATION)\b", text)))
        elif text.startswith("`endif") and conditions:
            conditions.pop()
        if text.startswith("module"):
            in_module = True
        if not in_module or any(conditions) or not text or SKIP_WORDS.match(text) or SKIP_ANYWHERE.search(text):
            continue
        if DECLARATION.match(text) or text.startswith("."):
            continue
        kind = "control" if CONTROL.search(text) else "data"
        found.append((number, kind, text))
    return found


def test_for(path: Path) -> tuple[str, str]:
    """The unit test folder that exercises a file, or the top-level tests."""
    name = path.stem.removeprefix("ism_")
    unit_dir = ROOT / "dv" / "unit"
    for test in sorted(unit_dir.glob(f"*/test_{name}.py")):
        return test.parent.name, str(test.relative_to(ROOT))
    first = name.split("_")[0]
    if (unit_dir / first).is_dir():
        return first, f"dv/unit/{first}"
    for test in sorted(unit_dir.glob("*/*.py")):
        if re.search(rf"\b{path.stem}\b", test.read_text()):
            return test.parent.name, f"dv/unit/{test.parent.name}"
    return "top", "dv/tests"


def shuffled(keys: list[str], count: int) -> list[str]:
    # Draw with shuf on a fixed random source, as `yes` gives it
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"y\n" * 1_000_000)
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
        )
    return result.stdout.split()


def lints(tree: Path) -> bool:
    """Lint every top-level hierarchy of the file list within a tree laid out as the repository.

    Each module is elaborated with the parameters of its instances, so an elaboration check that a
    fault trips fails here as it would in the build."""
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Werror-USERERROR", "-Wno-lint", "-Wno-style", "-Wno-MULTITOP",
         "-Mdir", str(tree / "build" / "lint_mutant"), "-f", str(FILELIST.relative_to(ROOT))],
        cwd=tree, capture_output=True, text=True,
    )
    return result.returncode == 0


def compiles(path: Path, number: int | None = None, new: str = "") -> bool:
    """Lint a file's unit in a scratch copy, with the fault in place if one is given."""
    relative = str(path.relative_to(ROOT))
    with tempfile.TemporaryDirectory() as scratch:
        copy = Path(scratch)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        if number is not None:
            target = copy / relative
            lines = target.read_text().splitlines(keepends=True)
            lines[number - 1] = replace_line(lines[number - 1], new)
            target.write_text("".join(lines))
        return lints(copy)


def replace_line(line: str, new: str) -> str:
    indent = line[: len(line) - len(line.lstrip())]
    comment = ""
    if "//" in line:
        comment = "  //" + line.split("//", 1)[1].rstrip("\n")
    return indent + new + comment + "\n"


def read_table(path: Path = TABLE, columns: list[str] = COLUMNS) -> list[dict]:
    if not path.is_file():
        return []
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        values = line.split("\t")
        if values[0] == "id":
            continue
        rows.append(dict(zip(columns, values)))
    return rows


def read_removed() -> list[dict]:
    return read_table(REMOVED, COLUMNS + ["reason"])


def main() -> int:
    parser = argparse.ArgumentParser(description="Draw RTL mutants into the table")
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half in control logic")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--kind", choices=["control", "data"], help="draw all rows of this kind")
    parser.add_argument("--units", help="comma-separated units to draw from, as in the unit column")
    args = parser.parse_args()

    rows = read_table()
    if rows and not args.add:
        print(f"draw: {TABLE.relative_to(ROOT)} exists; use --add to draw more rows")
        return 1

    # Gather lines not drawn before
    removed = read_removed()
    used = {(row["file"], int(row["line"])) for row in rows}
    pools: dict[str, dict[str, tuple[Path, int, str]]] = {"control": {}, "data": {}}
    units = set(args.units.split(",")) if args.units else None
    for path in unit_files():
        if units is not None and test_for(path)[0] not in units:
            continue
        if not path.is_file():
            print(f"draw: missing {path.relative_to(ROOT)}")
            return 1
        if not compiles(path):
            print(f"draw: {path.relative_to(ROOT)} does not lint as it stands")
            return 1
        relative = str(path.relative_to(ROOT))
        for number, kind, text in candidates(path):
            if (relative, number) not in used:
                pools[kind][f"{relative}:{number}"] = (path, number, text)
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines to draw from")

    # Number on from every row ever drawn, removed ones included
    next_id = max((int(row["id"]) for row in rows + removed), default=0) + 1
    added = []
    if args.kind:
        shares = ((args.kind, args.count),)
    else:
        shares = (("control", args.count - args.count // 2), ("data", args.count // 2))
    for kind, share in shares:
        taken = 0
        for key in shuffled(sorted(pools[kind]), len(pools[kind])):
            if taken == share:
                break
            path, number, text = pools[kind][key]
            for offset in range(len(OPERATORS)):
                operator = OPERATORS[(next_id + offset) % len(OPERATORS)]
                new = operator(text)
                if new is None or new == text or not compiles(path, number, new):
                    continue
                unit, test = test_for(path)
                row = [str(next_id), str(path.relative_to(ROOT)), str(number), unit, kind, operator.__name__,
                       text, new, test]
                print(f"draw: {next_id} {row[1]}:{number} {operator.__name__}")
                added.append(row)
                next_id += 1
                taken += 1
                break
        if taken < share:
            print(f"draw: only {taken} of {share} {kind} lines took a fault")
            return 1

    # Append to the table, writing the header on the first draw
    with TABLE.open("a") as table:
        if not rows:
            table.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(value.replace("\t", " ") for value in row) + "\n")
    print(f"draw: wrote {len(added)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
