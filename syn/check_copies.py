#!/usr/bin/env python3
"""Check that a netlist keeps the registers of redundant copies apart."""

import re
import sys
from collections import Counter

# Operand hop bits of one PE: activation byte, weight byte and four control flags
PE_HOP_BITS = 20

# Lane control copies of the depthwise stream, one per lane quarter and parity
CTL_COPIES = 8

# Columns of the spare pair at the right edge of the array
SPARE_COLUMNS = 2

# Repair map copies, one per PE class, and the bits of a copy and of its load register
MAP_COPIES = 4
MAP_COPY_BITS = 6
MAP_LOAD_BITS = 1 + MAP_COPY_BITS

# Register groups held by the netlist of each module that the check reads
UNIT_GROUPS = {
    "top": ("pe", "map", "chain", "dw_lane", "dw_ctl"),
    "array": ("pe", "map"),
    "feed": ("chain",),
    "dw": ("dw_lane", "dw_ctl"),
    "dw_stream": ("dw_ctl",),
}


def ctl_copy(lane, lanes):
    """Lane control copy that drives a depthwise lane, by lane quarter and parity."""
    return (lane // (lanes // 4)) * 2 + lane % 2


def main():
    if len(sys.argv) not in (3, 4) or (len(sys.argv) == 4 and sys.argv[3] not in UNIT_GROUPS):
        sys.exit(f"usage: check_copies.py NETLIST N [{'|'.join(UNIT_GROUPS)}]")
    netlist, size = sys.argv[1], int(sys.argv[2])
    unit = sys.argv[3] if len(sys.argv) == 4 else "top"
    groups = UNIT_GROUPS[unit]

    # Count flip-flops by the register group they belong to
    flop = re.compile(r"^\s*\S*DFF\S*\s+\\?(\S+)")
    pe_hop = re.compile(r"(?:u_array\.|^)g_row\[(\d+)\]\.g_col\[(\d+)\]\.u_pe\.u_(act|wgt|ctrl)_hop\.")
    chain = re.compile(r"(?:u_feed\.|^)g_chain_row\[(\d+)\]\.g_chain_par\[(\d+)\]\.u_(act|wgt)_chain\.")
    dw_lane = re.compile(r"g_lane\[(\d+)\]\.u_lane\.(win|wgt|prod|acc)_r")
    dw_ctl = re.compile(r"(?:u_stream\.|^)g_ctl_copy\[(\d+)\]\.u_ctl_(read|lane)\.")
    map_reg = re.compile(r"(?:u_array\.|^)u_map\.g_class\[(\d+)\]\.u_map_(copy|load)\.")
    pe_counts = Counter()
    map_counts = Counter()
    chain_counts = Counter()
    dw_counts = Counter()
    ctl_counts = Counter()
    flops = 0
    with open(netlist) as handle:
        for line in handle:
            match = flop.match(line)
            if not match:
                continue
            flops += 1
            # Drop the escapes that layout writes before the brackets of flattened names
            name = match.group(1).replace("\\", "")
            hop = pe_hop.search(name)
            if hop:
                pe_counts[(int(hop.group(1)), int(hop.group(2)))] += 1
            lane = chain.search(name)
            if lane:
                chain_counts[(lane.group(3), int(lane.group(1)), int(lane.group(2)))] += 1
            copy = dw_lane.search(name)
            if copy:
                dw_counts[(copy.group(2), int(copy.group(1)))] += 1
            held = map_reg.search(name)
            if held:
                map_counts[(held.group(2), int(held.group(1)))] += 1
            control = dw_ctl.search(name)
            if control:
                ctl_counts[(control.group(2), int(control.group(1)))] += 1
    print(f"check_copies: {flops} flip-flops read from {netlist}")
    if flops == 0:
        sys.exit("check_copies: FAIL, no flip-flop found")

    failures = 0
    checked = 0

    # Every PE of the physical array, spare pair included, keeps all its hop bits
    if "pe" in groups:
        for row in range(size):
            for col in range(size + SPARE_COLUMNS):
                checked += 1
                if pe_counts[(row, col)] != PE_HOP_BITS:
                    print(f"check_copies: PE ({row}, {col}) has {pe_counts[(row, col)]} hop flip-flops, expected {PE_HOP_BITS}")
                    failures += 1

    # Every repair map copy and every load register of a class keeps all its bits
    if "map" in groups:
        for kind, bits in (("copy", MAP_COPY_BITS), ("load", MAP_LOAD_BITS)):
            for index in range(MAP_COPIES):
                checked += 1
                if map_counts[(kind, index)] != bits:
                    print(f"check_copies: map {kind} register of class {index} has {map_counts[(kind, index)]} flip-flops, expected {bits}")
                    failures += 1

    # Both chain lanes of a row or column keep the same registers
    if "chain" in groups:
        for kind in ("act", "wgt"):
            for index in range(size):
                checked += 1
                even = chain_counts[(kind, index, 0)]
                odd = chain_counts[(kind, index, 1)]
                if even == 0 or even != odd:
                    print(f"check_copies: {kind} chain lanes of {index} have {even} and {odd} flip-flops")
                    failures += 1

    # Every depthwise lane keeps its own window, weight, product and result registers
    # A top level built without the depthwise engine holds neither group
    depthwise = unit != "top" or bool(dw_counts)
    if not depthwise:
        print("check_copies: no depthwise lane in the netlist, the build leaves the engine out")
    if "dw_lane" in groups and depthwise:
        for kind in ("win", "wgt", "prod", "acc"):
            first = dw_counts[(kind, 0)]
            for index in range(size):
                checked += 1
                if first == 0 or dw_counts[(kind, index)] != first:
                    print(f"check_copies: depthwise lane {index} has {dw_counts[(kind, index)]} {kind} flip-flops, lane 0 has {first}")
                    failures += 1

    # Every lane control copy of the depthwise stream that drives a lane keeps both of its stages
    # Below 32 lanes some copies drive no lane, and layout may remove them.
    if "dw_ctl" in groups and depthwise:
        used = sorted({ctl_copy(lane, size) for lane in range(size)})
        unused = [index for index in range(CTL_COPIES) if index not in used]
        if unused:
            print(f"check_copies: depthwise control copies {unused} drive no lane at N = {size} and are not checked")
        for kind in ("read", "lane"):
            first = ctl_counts[(kind, used[0])]
            for index in used:
                checked += 1
                if first == 0 or ctl_counts[(kind, index)] != first:
                    print(f"check_copies: depthwise control copy {index} has {ctl_counts[(kind, index)]} {kind} flip-flops, copy {used[0]} has {first}")
                    failures += 1
    print(f"check_copies: {checked - failures} of {checked} register groups kept apart")
    if failures:
        sys.exit("check_copies: FAIL")
    print("check_copies: PASS")


if __name__ == "__main__":
    main()
