#!/usr/bin/env python3
# Known test failures

import argparse
import re
import sys

KNOWN = "doc/known_issues.rst"

# The word of an entry that lets the testbench's own checks fail
CHECKS = "checks"

ENTRY = re.compile(r"^\* ``(coverage test|test) ([^`\s]+)``(.*)$")
ALLOWED = re.compile(r"^ may fail ``([^`]+)``")
LABEL = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")

# Error messages of the simulator and of Verilator, with the scope of each
SIM_MESSAGE = re.compile(r"^(ERROR|FATAL): (.*)$")
SIM_SCOPE = re.compile(r"^\s+Time: \S+\s+Scope: (\S+)\s*$")
VERILATOR_MESSAGE = re.compile(r"^(?:\[[^\]]*\] )?%(Error|Fatal)(?:-[A-Z0-9_]+)?: (.*)$")
VERILATOR_ASSERT = re.compile(r"^\S+:\d+: Assertion failed in (\S+): (.*)$")
VERILATOR_STOP = re.compile(r"^\S+:\d+: Verilog \$stop$")

# Lines that the log capture writes where it left out the middle of a long log
CAPPED = re.compile(r"^\[(?:logcap|coverage): \d+ bytes (?:of output )?left out here\]$")

# The closing error by which the top-level testbench makes Verilator exit non-zero
CHECK_TOTAL = re.compile(r"^\d+ checks failed$")

# Failed checks that no entry can allow, since the test did not run to its end
NEVER_KNOWN = re.compile(r"watchdog|unknown test", re.I)


class EntryError(Exception):
    pass


def read_entries(path=KNOWN, kinds=("test",)):
    """Read the known failures of the given kinds as {name: (labels, checks allowed)}."""
    entries = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = ENTRY.match(line.rstrip("\n"))
            if not match or match.group(1) not in kinds:
                continue
            where = f"{path}:{number}"
            allowed = ALLOWED.match(match.group(3))
            if not allowed:
                raise EntryError(f"{where}: the entry of {match.group(2)} does not say what may fail "
                                 f"(``{match.group(1)} NAME`` may fail ``LABEL ... {CHECKS}``)")
            words = allowed.group(1).split()
            bad = [word for word in words if not LABEL.match(word)]
            if bad:
                raise EntryError(f"{where}: {' '.join(bad)} is neither an assertion label nor {CHECKS}")
            if match.group(2) in entries:
                raise EntryError(f"{where}: {match.group(2)} is listed twice")
            entries[match.group(2)] = (set(words) - {CHECKS}, CHECKS in words)
    return entries


def read_errors(lines):
    """List the errors of a log as (scope, message), and the lines that could not be read."""
    errors = []
    unread = []
    index = 0
    while index < len(lines):
        line = lines[index]
        sim = SIM_MESSAGE.match(line)
        verilator = VERILATOR_MESSAGE.match(line)
        if sim:
            scope = SIM_SCOPE.match(lines[index + 1]) if index + 1 < len(lines) else None
            if scope:
                text = re.sub(r"^\S+:\d+: ", "", sim.group(2))
                errors.append((scope.group(1), text))
                index += 2
                continue
            unread.append(line)
        elif verilator:
            failed = VERILATOR_ASSERT.match(verilator.group(2))
            if failed:
                errors.append((failed.group(1), failed.group(2)))
            elif not (VERILATOR_STOP.match(verilator.group(2)) and errors):
                unread.append(line)
        elif "%Error" in line or "%Fatal" in line or line.startswith(("ERROR", "FATAL")):
            unread.append(line)
        index += 1
    return errors, unread


def judge(entry, log_path, exit_status, expect=None):
    """Decide whether a failing run is the known failure of its entry: (known, reason)."""
    labels, checks_allowed = entry
    if expect:
        labels = labels | {expect}
    if exit_status == "time-out":
        return False, "timed out"
    if exit_status not in (0, 1):
        return False, f"ended with exit {exit_status}, a crash"
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if any(CAPPED.match(line) for line in lines):
        return False, "its log was cut short, so not every error can be read"
    summaries = [SUMMARY.match(line) for line in lines]
    summaries = [match for match in summaries if match]
    if not summaries:
        return False, "the testbench did not reach its summary line"
    failed_checks = int(summaries[-1].group(2))
    errors, unread = read_errors(lines)
    if unread:
        return False, f"cannot read the error line {unread[0]!r}"

    # Sort the errors into named assertions, failed checks and the rest
    fired = {}
    check_errors = 0
    others = []
    for scope, text in errors:
        name = re.split(r"::|\.", scope)[-1]
        if NEVER_KNOWN.search(text):
            return False, f"it did not run to its end ({text})"
        if name == "check" or CHECK_TOTAL.match(text):
            check_errors += 1
        elif name in labels:
            fired[name] = fired.get(name, 0) + 1
        else:
            others.append(f"{scope}: {text}")
    if others:
        return False, f"{len(others)} errors that its entry does not name, the first {others[0]}"
    if (failed_checks or check_errors) and not checks_allowed:
        return False, f"{failed_checks} failed checks, which its entry does not allow"
    parts = [f"{name} fired {count} time{'s' if count > 1 else ''}" for name, count in sorted(fired.items())]
    if failed_checks:
        parts.append(f"{failed_checks} checks failed")
    if not parts:
        return False, "it failed without a failed check or an assertion"
    return True, ", ".join(parts) + ", as its entry allows"


def main():
    parser = argparse.ArgumentParser(description="Judge a failing run against its known-failure entry")
    parser.add_argument("name", nargs="?")
    parser.add_argument("log", nargs="?")
    parser.add_argument("exit_status", nargs="?", help="exit status of the run, or time-out")
    parser.add_argument("--expect", help="assertion label that the test expects to fire")
    parser.add_argument("--known", default=KNOWN)
    parser.add_argument("--list", action="store_true", help="check the entries and print their names")
    args = parser.parse_args()
    try:
        entries = read_entries(args.known)
    except EntryError as error:
        print(f"FAIL {error}")
        return 1
    if args.list:
        print("\n".join(sorted(entries)))
        return 0
    if args.exit_status is None:
        parser.error("give NAME LOG EXIT_STATUS, or --list")
    if args.name not in entries:
        print(f"FAIL not listed in {args.known}")
        return 1
    status = "time-out" if args.exit_status in ("time-out", "124") else int(args.exit_status)
    known, reason = judge(entries[args.name], args.log, status, args.expect)
    print(("KNOWN " if known else "FAIL ") + reason)
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main())
