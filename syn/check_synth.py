#!/usr/bin/env python3
"""Check the timing of a synthesized netlist."""

import os
import re
import sys

# A tenth of the 1,667 ps clock period
MARGIN_PS = 167.0

# Endpoints that the thin-path report lists at most
THIN_LIMIT = 1000000

NUMBER = r"(-?\d+(?:\.\d+)?)"


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    while lines and not lines[-1].strip():
        lines.pop()
    if not lines:
        raise ReportError(f"{path} is empty")
    return path, lines


def read_figure(folder, name, label):
    """Read a report of one line such as 'worst slack 200.6'."""
    path, lines = read_lines(folder, name)
    match = re.fullmatch(re.escape(label) + " " + NUMBER, lines[0].strip())
    if len(lines) != 1 or not match:
        raise ReportError(f"{path}: expected one line '{label} NUMBER', found {lines[0]!r}")
    return float(match.group(1))


def read_thin(folder):
    """Read the endpoints of the thin-path report as (slack, endpoint, start)."""
    path, lines = read_lines(folder, "thin.rpt")
    if lines == ["no path is found"]:
        return []
    endpoint = re.compile(r"Endpoint (\S+), slack " + NUMBER + r", from (\S+)")
    thin = []
    for number, line in enumerate(lines, 1):
        match = endpoint.fullmatch(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        slack = float(match.group(2))
        if slack > MARGIN_PS:
            raise ReportError(f"{path}:{number}: slack {slack} is above the {MARGIN_PS} ps bound of the report")
        thin.append((slack, match.group(1), match.group(3)))
    return thin


def read_first_path(folder):
    """Read the endpoint and slack of the first path of the timing report, the worst one."""
    path, lines = read_lines(folder, "timing.rpt")
    match = re.fullmatch(r"Endpoint (\S+), slack " + NUMBER, lines[0])
    if not match:
        raise ReportError(f"{path}:1: cannot parse {lines[0]!r}")
    return match.group(1), float(match.group(2))


def read_cells(folder, top):
    """Read the cell counts of a flat netlist: cells, flip-flops, macros and area."""
    path, lines = read_lines(folder, "cells.rpt")
    headers = [line for line in lines if line.startswith("===")]
    if headers != [f"=== {top} ==="]:
        raise ReportError(f"{path}: expected the one module {top} of a flat netlist, found {headers}")
    total = None
    counted = 0
    flops = 0
    macros = {}
    area = None
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or text.startswith("===") or text.startswith("of which used for sequential"):
            continue
        if re.fullmatch(r"\d+\s+- port(?: bit)?s", text):
            continue
        match = re.fullmatch(r"Chip area for module '\\?(\S+)': " + NUMBER, text)
        if match and match.group(1) == top:
            area = float(match.group(2))
            continue
        match = re.fullmatch(r"(\d+)\s+" + NUMBER + r" cells", text)
        if match and total is None:
            total = int(match.group(1))
            continue
        match = re.fullmatch(r"(\d+)\s+" + NUMBER + r"\s+(\S+)", text)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        count, cell = int(match.group(1)), match.group(3)
        counted += count
        if "DFF" in cell:
            flops += count
        if cell.startswith("fake"):
            macros[cell] = macros.get(cell, 0) + count
    if total is None or area is None:
        raise ReportError(f"{path}: no cell total or no chip area of {top}")
    if counted != total:
        raise ReportError(f"{path}: the cell lines add up to {counted}, not to the total of {total}")
    return total, flops, macros, area


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_synth.py REPORT_FOLDER TOP")
    folder, top = sys.argv[1], sys.argv[2]
    print(f"synth: reading the timing and cell reports of {top} in {folder}")
    try:
        worst = read_figure(folder, "worst.rpt", "worst slack")
        wns = read_figure(folder, "wns.rpt", "wns")
        tns = read_figure(folder, "tns.rpt", "tns")
        first_end, first_slack = read_first_path(folder)
        thin = read_thin(folder)
        area = read_figure(folder, "area.rpt", "area")
        cells, flops, macros, cell_area = read_cells(folder, top)

        # Cross-check the reports, since each is a separate timing
        if abs(worst) >= 1e29:
            raise ReportError("no path of the design is timed")
        if abs(wns - min(worst, 0.0)) > 0.001:
            raise ReportError(f"wns {wns} disagrees with the worst slack {worst}")
        if abs(first_slack - worst) > 0.001:
            raise ReportError(f"the first path of timing.rpt has slack {first_slack}, not the worst {worst}")
        if thin and abs(min(slack for slack, _, _ in thin) - worst) > 0.001:
            raise ReportError(f"the thinnest endpoint of thin.rpt disagrees with the worst slack {worst}")
        if worst <= MARGIN_PS and not thin:
            raise ReportError(f"thin.rpt lists no endpoint, but the worst slack is {worst}")
        if abs(area - cell_area) > 0.01:
            raise ReportError(f"area.rpt gives {area}, cells.rpt {cell_area}")
    except ReportError as error:
        print(f"synth: FAIL, {error}")
        return 1

    # Print the figures
    under = [entry for entry in sorted(thin) if entry[0] < MARGIN_PS]
    count = f"{len(under)}" if len(thin) < THIN_LIMIT else f"at least {len(under)}"
    macro_text = ", ".join(f"{count_} {cell}" for cell, count_ in sorted(macros.items())) or "no macros"
    print(f"synth: worst slack {worst:+.1f} ps at {first_end}, total negative slack {tns:.1f} ps")
    print(f"synth: {count} endpoints under {MARGIN_PS:.0f} ps")
    for slack, end, start in under[:10]:
        print(f"synth:   {slack:+8.1f} ps  {end}  from {start}")
    print(f"synth: {flops} flip-flops, {cells} cells, area {area:.0f} um2, {macro_text}")

    if worst < 0 or under:
        print(f"synth: FAIL, the clock needs at least {MARGIN_PS:.0f} ps left on every endpoint")
        return 1
    print(f"synth: timing met with at least {MARGIN_PS:.0f} ps left on every endpoint")
    return 0


if __name__ == "__main__":
    sys.exit(main())
