# Software register header against the specification

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "ism_regs.h"
BUILDS = {"large": False, "small": True}

# Header prefixes that differ from the register name
FIELD_PREFIX = {"IRQ_STATUS": "IRQ", "IRQ_ENABLE": "IRQ", "IRQ_SET": "IRQ"}
FIELD_ALIAS = {"NUM_PORTS": "PORTS", "NUM_CLASSES": "CLASSES", "NUM_BANKS": "BANKS", "link_access_kind": "KIND"}
RESET_SYMBOL = {"ID": "ISM_ID_VALUE"}
SHARED_MASK = {"FREE_PAGES": "ISM_PAGE_COUNT_MASK", "SHARED_USE": "ISM_PAGE_COUNT_MASK",
               "UNCHARGED_PAGES": "ISM_PAGE_COUNT_MASK", "RESERVED_USE": "ISM_PAGE_COUNT_MASK"}
# Registers of parts that the specification lists as not built yet
UNBUILT = ("AUDIT_ALLOCATED",)
RANGE = re.compile(r"\[(\d+):(\d+)\]|\bbits? (\d+)\b")


# Specification tables
def simple_tables(lines):
    """Yield (start line, header cells, rows) of every reStructuredText simple table."""
    border = re.compile(r"^=+( +=+)+\s*$")
    number = 0
    while number < len(lines):
        if not border.match(lines[number]) or (number and lines[number - 1].strip()):
            number += 1
            continue
        spans = [match.span() for match in re.finditer(r"=+", lines[number])]
        start = number
        rows = []
        borders = 1
        number += 1
        while number < len(lines) and borders < 3:
            line = lines[number]
            if border.match(line):
                borders += 1
            elif line.strip():
                cells = [line[begin:end if index + 1 < len(spans) else None].strip()
                         for index, (begin, end) in enumerate(spans)]
                if cells[0] or not rows:
                    rows.append(cells)
                else:
                    rows[-1] = [" ".join(filter(None, (old, new))) for old, new in zip(rows[-1], cells)]
            number += 1
        yield start, rows[0], rows[1:]


def paragraph_before(lines, start):
    number = start - 1
    while number >= 0 and not lines[number].strip():
        number -= 1
    end = number
    while number >= 0 and lines[number].strip():
        number -= 1
    return " ".join(line.strip() for line in lines[number + 1:end + 1])


def literal_names(text):
    return re.findall(r"``(\w+)``", text)


def parse_offset(text, base=0):
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?: \+ (\w+) × \w+)?", text.strip())
    assert match, f"unparsed offset {text!r}"
    stride = int(match.group(2), 0) if match.group(2) else None
    return base + int(match.group(1), 16), stride


def field_ranges(text):
    """Yield (phrase, lsb, width) for each bit range named in a piece of prose."""
    previous = 0
    for match in RANGE.finditer(text):
        if match.group(1):
            msb, lsb = int(match.group(1)), int(match.group(2))
        else:
            msb = lsb = int(match.group(3))
        yield text[previous:match.start()], lsb, msb - lsb + 1
        previous = match.end()


class Spec:
    def __init__(self, text):
        lines = text.splitlines()
        self.sizes = {"large": {}, "small": {}}
        self.registers = {}
        self.fields = []
        self.positional = []
        self.resets = []
        self.active_offset = None
        self._parse(lines, text)

    def _register(self, name, offset, stride):
        self.registers[name] = (offset, stride)

    def _parse(self, lines, text):
        for start, header, rows in simple_tables(lines):
            context = paragraph_before(lines, start)
            columns = [cell.split(" ")[0] for cell in header]
            if columns[:3] == ["Parameter", "Large", "Small"]:
                for row in rows:
                    name = row[0].strip("`")
                    for build, cell in zip(("large", "small"), row[1:3]):
                        if cell.replace(",", "").isdigit():
                            self.sizes[build][name] = int(cell.replace(",", ""))
            elif columns[:2] == ["Offset", "Name"]:
                self._register_table(columns, rows, context)
            elif columns[:2] in (["Bit", "Name"], ["Bits", "Name"]):
                owner = next(name for name in literal_names(context) if name in self.registers)
                for row in rows:
                    for _, lsb, width in field_ranges("bit " + row[0] if ":" not in row[0] else f"[{row[0]}]"):
                        self.fields.append((owner, row[1].strip("`"), lsb, width))
            elif columns[:2] == ["Register", "Bits"]:
                for row in rows:
                    owner = row[0].strip("`")
                    msb, _, lsb = row[1].partition(":")
                    lsb = int(lsb or msb)
                    width = int(msb) - lsb + 1
                    named = re.match(r"``(\w+)``:", row[2])
                    if named:
                        self.fields.append((owner, named.group(1), lsb, width))
                    else:
                        self.positional.append((owner, lsb, width))
        self._prose(text)

    def _register_table(self, columns, rows, context):
        base = 0
        counted = re.search(r"at (0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) ×", context)
        if counted:
            base = int(counted.group(1), 16)
        for row in rows:
            cells = dict(zip(columns, row))
            name = cells["Name"].strip("`")
            offset, stride = parse_offset(cells["Offset"], base)
            if counted:
                stride = int(counted.group(2), 16)
            self._register(name, offset, stride)
            if "Reset" in cells:
                self.resets.append((name, cells["Reset"]))
            description = cells.get("Description", "")
            for bit, field in re.findall(r"[Bb]it (\d+) ``(\w+)``", description):
                self.fields.append((name, field, int(bit), 1))
            for _, lsb, width in field_ranges(re.sub(r"[Bb]it \d+ ``\w+``", "", description)):
                self.positional.append((name, lsb, width))
            if "low bits" in description:
                self.positional.append((name, 0, None))

    def _prose(self, text):
        text = " ".join(text.split())
        for match in re.finditer(r"``(\w+)`` holds ([^.]+)\.", text):
            owner = match.group(1)
            if owner not in self.registers:
                continue
            for phrase, lsb, width in field_ranges(re.sub(r"\([^)]*\)", "", match.group(2))):
                names = [name for name in literal_names(phrase) if not name.isupper() or name.startswith("NUM_")
                         or name not in self.registers]
                if names:
                    self.fields.append((owner, FIELD_ALIAS.get(names[-1], names[-1]), lsb, width))
                else:
                    self.positional.append((owner, lsb, width))
        plus = re.search(r"active copy at that offset plus (0x[0-9A-Fa-f]+)", text)
        assert plus, "active copy offset not found in the specification"
        self.active_offset = int(plus.group(1), 16)
        build = re.search(r"It reads (0x[0-9A-Fa-f]+) in the large build and (0x[0-9A-Fa-f]+) in the small", text)
        assert build, "BUILD values not found in the specification"
        self.build_values = {"large": int(build.group(1), 16), "small": int(build.group(2), 16)}


# Header
def header_symbols(text, small):
    """Evaluate the object-like defines of one build, and keep the function-like ones as lambdas."""
    defines = {}
    active = [True]
    for line in text.splitlines():
        line = re.sub(r"/\*.*?\*/", "", line).strip()
        if line.startswith("#ifdef"):
            active.append(active[-1] and (line.split()[1] == "ISM_BUILD_SMALL") == small)
        elif line.startswith("#else"):
            active[-1] = not active[-1] and active[-2]
        elif line.startswith("#endif"):
            active.pop()
        elif active[-1] and line.startswith("#define "):
            match = re.match(r"#define (\w+)(\((\w+(?:, *\w+)*)\))? *(.*)", line)
            name, parameters, body = match.group(1), match.group(3), match.group(4)
            if body:
                defines[name] = (parameters.replace(" ", "").split(",") if parameters else None, body)
    values = {}

    def expand(body, depth=0):
        assert depth < 20, f"define loop in {body}"

        def call(match):
            name = match.group(1)
            parameters, inner = defines[name]
            arguments = split_arguments(body, match)
            for parameter, argument in zip(parameters, arguments):
                inner = re.sub(rf"\b{parameter}\b", f"({argument})", inner)
            return f"({expand(inner, depth + 1)})"

        while True:
            match = next((found for found in re.finditer(r"\b(ISM_\w+)\(", body)
                          if defines.get(found.group(1), (None,))[0]), None)
            if not match:
                break
            arguments_end = closing_paren(body, match.end() - 1)
            body = body[:match.start()] + call(match) + body[arguments_end + 1:]
        body = re.sub(r"\b(ISM_\w+)\b", lambda found: f"({expand(defines[found.group(1)][1], depth + 1)})"
                      if found.group(1) in defines else found.group(1), body)
        return body

    def evaluate(body):
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expand(body))
        assert re.fullmatch(r"[0-9A-Fa-fx()+\-*<>| ]*", expression), f"cannot evaluate {body!r}"
        return eval(expression)  # noqa: S307

    for name, (parameters, body) in defines.items():
        if parameters:
            values[name] = lambda *arguments, body=body, parameters=parameters: evaluate(
                _bind(body, parameters, arguments))
        else:
            values[name] = evaluate(body)
    return values


def _bind(body, parameters, arguments):
    for parameter, argument in zip(parameters, arguments):
        body = re.sub(rf"\b{parameter}\b", f"({argument})", body)
    return body


def closing_paren(text, opening):
    depth = 0
    for position in range(opening, len(text)):
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        if depth == 0:
            return position
    raise ValueError(f"unbalanced parentheses in {text!r}")


def split_arguments(text, match):
    inner = text[match.end():closing_paren(text, match.end() - 1)]
    parts, depth, current = [], 0, ""
    for character in inner:
        if character == "," and depth == 0:
            parts.append(current)
            current = ""
            continue
        depth += {"(": 1, ")": -1}.get(character, 0)
        current += character
    return parts + [current]


# Comparison
def reset_of(text, build, sizes):
    text = text.strip()
    if "/" in text:
        text = text.split("/")[0 if build == "large" else 1]
    text = text.strip().strip("`")
    if text in sizes:
        return sizes[text]
    match = re.match(r"0x[0-9A-Fa-f]+|\d+$", text)
    return int(match.group(0), 0) if match else None


def mismatches(build):
    spec = Spec(SPEC.read_text())
    symbols = header_symbols(HEADER.read_text(), BUILDS[build])
    sizes = spec.sizes[build]
    found = []

    def expect(symbol, value, what):
        if symbol not in symbols:
            found.append(f"{symbol} missing ({what} is {value:#x})")
        elif symbols[symbol] != value:
            found.append(f"{symbol} is {symbols[symbol]:#x}, the specification gives {value:#x} for {what}")

    # Build sizes and constants
    for name in ("NUM_PORTS", "NUM_CLASSES", "NUM_QUEUES", "NUM_BANKS", "PAGES_PER_BANK", "NUM_PAGES"):
        expect(f"ISM_{name}", sizes[name], name)
    expect("ISM_ACTIVE_OFFSET", spec.active_offset, "the active copy offset")

    # Offsets and strides
    for name, (offset, stride) in spec.registers.items():
        symbol = f"ISM_{name}"
        value = symbols.get(symbol)
        if value is None:
            found.append(f"{symbol} missing (offset {offset:#06x})")
        elif stride is None:
            if callable(value):
                found.append(f"{symbol} takes an index, the specification lists one register")
            elif value != offset:
                found.append(f"{symbol} is {value:#06x}, the specification gives {offset:#06x}")
        elif not callable(value):
            found.append(f"{symbol} takes no index, the specification gives a stride of {stride:#x}")
        elif (value(0), value(1) - value(0)) != (offset, stride):
            found.append(f"{symbol} is {value(0):#06x} + {value(1) - value(0):#x} × index, the specification "
                         f"gives {offset:#06x} + {stride:#x} × index")

    # Named fields: a one-bit field is a bit value, a wider one a mask with a shift unless it starts at 0
    for owner, name, lsb, width in spec.fields:
        prefix = f"ISM_{FIELD_PREFIX.get(owner, owner)}_{name}"
        mask = ((1 << width) - 1) << lsb
        if width == 1 and prefix in symbols:
            expect(prefix, mask, f"{owner}.{name}")
            continue
        expect(prefix + "_MASK", mask, f"the mask of {owner}.{name}")
        if lsb or prefix + "_SHIFT" in symbols:
            expect(prefix + "_SHIFT", lsb, f"the shift of {owner}.{name}")

    # Unnamed ranges: some mask of the register must cover exactly that range
    for owner, lsb, width in spec.positional:
        if width is None:
            masks = [value for symbol, value in symbols.items()
                     if symbol.startswith(f"ISM_{owner}_") and symbol.endswith("_MASK") and not callable(value)]
            if not any(value & 1 for value in masks):
                found.append(f"ISM_{owner}: no mask for the field in the low bits")
            continue
        mask = ((1 << width) - 1) << lsb
        candidates = {symbol for symbol in symbols if symbol.startswith(f"ISM_{owner}_")}
        if owner in SHARED_MASK:
            candidates.add(SHARED_MASK[owner])
        if not any(symbols.get(symbol) == mask for symbol in candidates):
            found.append(f"ISM_{owner}: no mask {mask:#010x} for bits [{lsb + width - 1}:{lsb}]")

    # Reset values that the header gives
    for name, text in spec.resets:
        value = spec.build_values[build] if name == "BUILD" else reset_of(text, build, sizes)
        symbol = RESET_SYMBOL.get(name, f"ISM_{name}_RESET")
        if name == "CLASS_PROFILE":
            scheduled = re.search(r"(0x[0-9A-Fa-f]+) for classes 6 and 7, (0x[0-9A-Fa-f]+) for the", text)
            assert scheduled, f"unparsed CLASS_PROFILE reset {text!r}"
            expect("ISM_CLASS_PROFILE_RESET_SCHEDULED", int(scheduled.group(1), 16), "the class 6 and 7 reset")
            expect("ISM_CLASS_PROFILE_RESET_BEST_EFFORT", int(scheduled.group(2), 16), "the other classes' reset")
        elif symbol in symbols and value is not None:
            expect(symbol, value, f"the reset of {name}")
    return spec, found


def test_spec_tables_parsed():
    spec, _ = mismatches("large")
    print(f"parsed {len(spec.registers)} registers, {len(spec.fields)} named fields, "
          f"{len(spec.positional)} unnamed ranges, {len(spec.resets)} reset values")
    for name in ("ID", "COMMIT_STATUS", "IRQ_SET", "PAGE_CAPTURE", "BANK_FREE", "FLUSH_STATUS", "CLASS_PROFILE",
                 "RESERVATION", "INGRESS_SHARED", "CYCLES_WAKING", "DEPTH"):
        assert name in spec.registers, f"{name} not found in the specification's tables"
    owners = {owner for owner, *_ in spec.fields}
    for name in ("BUILD", "COMMIT", "COMMIT_STATUS", "STATUS", "IRQ_STATUS", "LINK_CAPTURE", "LINK_INJECT",
                 "PAGE_CAPTURE", "SWEEP_STATUS", "FLUSH_STATUS", "CLASS_PROFILE", "PRESSURE", "PORT"):
        assert name in owners, f"no fields of {name} found in the specification"


def split_unbuilt(found):
    unbuilt = [message for message in found if any(re.match(rf"ISM_{name}\b", message) for name in UNBUILT)]
    return [message for message in found if message not in unbuilt], unbuilt


@pytest.mark.parametrize("build", ["large", "small"])
def test_header(build):
    _, found = mismatches(build)
    found, unbuilt = split_unbuilt(found)
    print(f"{build} build: {len(found)} mismatches, {len(unbuilt)} in registers of parts not built yet")
    for message in found:
        print(message)
    assert not found, f"{len(found)} mismatches:\n" + "\n".join(found)


@pytest.mark.parametrize("build", ["large", "small"])
def test_header_unbuilt_registers(build):
    _, found = mismatches(build)
    _, unbuilt = split_unbuilt(found)
    for message in unbuilt:
        print(message)
    assert not unbuilt, f"{len(unbuilt)} mismatches:\n" + "\n".join(unbuilt)
