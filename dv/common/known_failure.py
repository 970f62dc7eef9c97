#!/usr/bin/env python3
import os
import re
import sys


def check(lines, runtime_mark, message, checks):
    if not message or not checks.isdigit():
        return "has no listed message and count of failed checks"
    mark = re.compile(runtime_mark)
    listed = re.compile(r"ERROR at cycle \d+: (?:%s)$" % message)
    verdict = re.compile(r"^(ERROR|FATAL): \S+: \S+: (FAIL|\d+ errors)$")
    closing = re.compile(r"\b\d+ passed, (\d+) failed$")

    # MESSAGES
    # A message raised in the run is the line above the simulator's mark, and only the test's own
    # verdict may be one.
    found = verdicts = 0
    counts = []
    for number, line in enumerate(lines):
        if mark.search(line):
            continue
        if number + 1 < len(lines) and mark.search(lines[number + 1]):
            if not verdict.search(line):
                return f"raised another message: {line}"
            verdicts += 1
        elif listed.search(line):
            found += 1
        elif "ERROR" in line or "FATAL" in line:
            return f"failed otherwise: {line}"
        elif closing.search(line):
            counts.append(int(closing.search(line).group(1)))

    # COUNTS
    if len(counts) != 1 or verdicts != 1:
        return "did not reach its closing line and verdict"
    if counts[0] != int(checks) or found != int(checks):
        return f"failed {counts[0]} checks, {found} of them as listed, against {checks} listed"
    return None


def main():
    log, message, checks = sys.argv[1:4]
    with open(log, errors="replace") as text:
        lines = text.read().splitlines()
    reason = check(lines, os.environ["SIM_RUNTIME_MARK"], message, checks)
    if reason:
        print(reason)
        sys.exit(1)


if __name__ == "__main__":
    main()
