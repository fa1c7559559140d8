#!/usr/bin/env python3
# Object cache for simulator builds

import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

CACHE = Path(os.environ.get("MUTANT_OBJECT_CACHE", Path(__file__).resolve().parents[2] / "build" / "mutants" / "objects"))


def local_headers(path: Path, seen: set[Path]) -> bytes:
    """Text of the build folder's headers that a source includes, directly or through another."""
    text = b""
    for name in re.findall(rb'^\s*#\s*include\s+"([^"]+)"', path.read_bytes(), re.MULTILINE):
        header = Path(name.decode())
        if header.is_file() and header.resolve() not in seen:
            seen.add(header.resolve())
            text += name + b"\0" + header.read_bytes() + local_headers(header, seen)
    return text


def forced_headers(command: list[str], seen: set[Path]) -> bytes:
    """Text behind each -include, where the name stands for a precompiled header (Vtop__pch.h.fast)."""
    text = b""
    for index, word in enumerate(command[:-1]):
        if word != "-include":
            continue
        name = Path(command[index + 1])
        header = name if name.is_file() else name.with_suffix("")
        if not header.is_file():
            return b""
        seen.add(header.resolve())
        text += str(header).encode() + b"\0" + header.read_bytes() + local_headers(header, seen)
    return text


def main() -> int:
    command = sys.argv[1:]
    if "-c" not in command:
        return subprocess.call(command)
    # The source is the last word once the output option is taken out
    words = [word for index, word in enumerate(command) if word != "-o" and command[index - 1] != "-o"]
    source = Path(words[-1])
    output = Path(command[command.index("-o") + 1]) if "-o" in command else Path(source.stem + ".o")
    if not source.is_file() or "-include" in command and not forced_headers(command, set()):
        return subprocess.call(command)

    # Key on the command without its output name, the source and every header of the build folder it reads
    seen: set[Path] = set()
    key = "\0".join(words).encode() + source.read_bytes() + forced_headers(command, seen) + local_headers(source, seen)
    digest = hashlib.sha256(key).hexdigest()
    entry = CACHE / digest
    depend = output.with_suffix(".d")
    if (entry / "object.o").is_file():
        shutil.copyfile(entry / "object.o", output)
        if (entry / "object.d").is_file():
            depend.write_text((entry / "object.d").read_text().replace("@OUTPUT@", str(output)))
        return 0

    # Compile, then store the object under a private name and move it in at once
    code = subprocess.call(command)
    if code == 0:
        staging = CACHE / f"{digest}.{os.getpid()}"
        staging.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(output, staging / "object.o")
        if depend.is_file():
            text = depend.read_text()
            (staging / "object.d").write_text(text.replace(f"{output}:", "@OUTPUT@:", 1))
        try:
            staging.rename(entry)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)
    return code


if __name__ == "__main__":
    sys.exit(main())
