#!/usr/bin/env python3
"""Copies the platform's RVT cell models for Verilator. The sequential cells
take their inputs through the delayed nets of $setuphold, which Verilator
ignores, so each delayed net is assigned from its pin. Nothing else changes."""

import re
import sys


def main():
    out = sys.argv[1]
    text = []
    for path in sys.argv[2:]:
        with open(path) as fh:
            for line in fh:
                text.append(line)
                match = re.match(r"\s*wire\s+(delayed_\w+(?:\s*,\s*delayed_\w+)*)\s*;", line)
                if not match:
                    continue
                for net in re.split(r"\s*,\s*", match.group(1)):
                    pin = net[len("delayed_"):]
                    if pin.endswith("__bar"):
                        continue
                    text.append(f"\tassign {net} = {pin};\n")
    with open(out, "w") as fh:
        fh.write("".join(text))


if __name__ == "__main__":
    main()
