#!/usr/bin/env python3
"""Rename the black boxes of a unit's netlist between synthesis and layout names."""

import re
import sys

# One box per set of parameters, listed in the boxes file as "// BOX: MODULE #(.P(V), ...)"
BOX_LINE = re.compile(r"^// (\S+): (\w+) #\((.*)\)$")
PARAM = re.compile(r"\.(\w+)\((\d*)'s?([bodh])([0-9a-fA-F_]+)\)")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def layout_names(boxes_file):
    """Map each parameterized box to the name of its hardened block, MODULE_p1v1_p2v2."""
    names = {}
    with open(boxes_file) as handle:
        for line in handle:
            match = BOX_LINE.match(line.strip())
            if not match:
                continue
            box, module, params = match.groups()
            values = []
            for name, _, base, digits in PARAM.findall(params):
                values.append(f"{name.lower()}{int(digits.replace('_', ''), BASES[base.lower()])}")
            if not values:
                sys.exit(f"name_blocks: FAIL, no parameter read in {line.strip()!r}")
            names[box] = f"{module}_{'_'.join(values)}"
    return names


def main():
    if len(sys.argv) != 5 or sys.argv[1] not in ("layout", "synthesis"):
        sys.exit("usage: name_blocks.py layout|synthesis BOXES NETLIST OUTPUT")
    direction, boxes_file, netlist, output = sys.argv[1:]
    names = layout_names(boxes_file)
    if direction == "synthesis":
        names = {new: old for old, new in names.items()}

    # Rename the cell of every instance of a box, which opens a line of the netlist
    text = open(netlist).read()
    count = 0
    for old, new in names.items():
        text, found = re.subn(rf"^(\s*){re.escape(old)}(\s)", rf"\g<1>{new}\g<2>", text, flags=re.M)
        count += found
    open(output, "w").write(text)
    print(f"name_blocks: {count} instances of {len(names)} parameterized blocks renamed for {direction}")


if __name__ == "__main__":
    main()
