#!/usr/bin/env python3
"""Copy RTL files for the prover without their concurrent assertions.

The prover's reader refuses implications and $onehot in assertions that a few
units keep outside `ifndef SYNTHESIS. Each labelled `assert property` statement
is removed up to the semicolon that ends its else clause, and a $onehot outside
an assertion is written as a call to a function added to the module.
"""

import re
import sys
from pathlib import Path

LABEL = re.compile(r"\b\w+\s*:\s*$")
ONEHOT_FUNCTION = """
  function automatic logic copy_onehot(logic [31:0] bits);
    return (bits != 0) && ((bits & (bits - 1)) == 0);
  endfunction

endmodule"""


def strip(text):
    out = []
    position = 0
    removed = 0
    while True:
        start = text.find("assert property", position)
        if start < 0:
            out.append(text[position:])
            break
        # Take the statement label with it
        head = text[position:start].rstrip()
        match = LABEL.search(head)
        if match:
            head = head[: match.start()].rstrip()
        out.append(head + "\n")
        depth = 0
        end = start
        while end < len(text):
            char = text[end]
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                break
            end += 1
        if end >= len(text):
            raise ValueError("assertion without an end")
        position = end + 1
        removed += 1
    result = "".join(out)
    onehots = len(re.findall(r"\$onehot\(", result))
    if onehots:
        result = result.replace("$onehot(", "copy_onehot(")
        result = re.sub(r"\nendmodule\b", ONEHOT_FUNCTION, result, count=1)
    return result, removed, onehots


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: strip_assertions.py OUTPUT_DIR RTL_FILE...")
    output = Path(sys.argv[1])
    output.mkdir(parents=True, exist_ok=True)
    for name in sys.argv[2:]:
        source = Path(name)
        text, removed, onehots = strip(source.read_text())
        if re.search(r"\|->|\|=>|\$onehot0|\$past|\$stable", text):
            sys.exit(f"strip_assertions: {source} still holds assertion syntax after the copy")
        (output / source.name).write_text(text)
        print(f"strip_assertions: {source.name}, {removed} assertions removed, {onehots} $onehot rewritten")


if __name__ == "__main__":
    main()
