#!/usr/bin/env python3
"""Check the reports of one routed build and fail on any miss."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_pnr.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    failures = []

    # Read the sign-off figures written after the final extraction
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        sys.exit(f"check_pnr: FAIL, {signoff} is missing")
    figures = {}
    line_form = re.compile(r"^(setup_slack|hold_slack) (\w+) (-?\d+(?:\.\d+)?)$|^(routed|wiring_faults) (\d+)$")
    for line in signoff.read_text().splitlines():
        match = line_form.match(line.strip())
        if not match:
            failures.append(f"unparsed line in {signoff.name}: {line!r}")
            continue
        if match.group(1):
            figures[(match.group(1), match.group(2))] = float(match.group(3))
        else:
            figures[(match.group(4), None)] = int(match.group(5))

    # Slack at both corners
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            value = figures.get((kind, corner))
            if value is None:
                failures.append(f"no {kind} for corner {corner}")
                continue
            print(f"check_pnr: {kind} {corner} {value:+.1f} ps")
            if value < 0:
                failures.append(f"{kind} {corner} is negative ({value:+.1f} ps)")

    # Every net routed
    for key, wanted in (("routed", 1), ("wiring_faults", 0)):
        value = figures.get((key, None))
        if value is None:
            failures.append(f"no {key} figure")
            continue
        print(f"check_pnr: {key} {value}")
        if value != wanted:
            failures.append(f"{key} is {value}, expected {wanted}")

    # Router DRC violations left after the last iteration
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        failures.append(f"{drc} is missing")
    else:
        lines = [line for line in drc.read_text().splitlines() if line.strip()]
        violations = sum(1 for line in lines if line.startswith("violation type"))
        print(f"check_pnr: router DRC violations {violations}")
        if violations:
            failures.append(f"{violations} router DRC violations in {drc.name}")
        elif lines:
            failures.append(f"{drc.name} is not empty but names no violation type")

    for failure in failures:
        print(f"check_pnr: {failure}")
    if failures:
        sys.exit("check_pnr: FAIL")
    print("check_pnr: PASS")


if __name__ == "__main__":
    main()
