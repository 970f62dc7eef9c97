#!/usr/bin/env python3

import argparse
import os
import re
import sys

# The requirement's count of keys at every size.
REQUIRED_KEYS = 50
LABELS = ("import", "sign first", "sign second")

CYCLES = re.compile(r"^core cycles: (import|sign first|sign second) (\d+) (\d+) jobs, "
                    r"(\d+) to (\d+), charged (\d+)$")
VERDICT = re.compile(r"^core: (\d+) passed, (\d+) failed$")


def read_log(path, totals, problems):
    if not os.path.exists(path):
        problems.append("%s: missing" % path)
        return
    verdicts = []
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = CYCLES.match(line)
            if match:
                label, bits = match.group(1), int(match.group(2))
                jobs, low, high, charge = (int(field) for field in match.groups()[2:])
                entry = totals.setdefault((bits, label), {"jobs": 0, "cycles": set(),
                                                          "charges": set()})
                entry["jobs"] += jobs
                entry["cycles"].update((low, high))
                entry["charges"].add(charge)
            match = VERDICT.match(line)
            if match:
                verdicts.append((int(match.group(1)), int(match.group(2))))
    if len(verdicts) != 1 or verdicts[0][1] != 0:
        problems.append("%s: no passing verdict" % path)


def wall_seconds(path):
    try:
        with open(path[:-len(".log")] + ".time") as handle:
            return float(handle.read().split()[-3])
    except (OSError, ValueError, IndexError):
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--keys", action="append", default=[], metavar="BITS:COUNT",
                        help="keys asked for at a size")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    asked = {int(bits): int(count) for bits, count in (field.split(":") for field in args.keys)}

    totals = {}
    problems = []
    for path in args.logs:
        read_log(path, totals, problems)

    # runs
    for path in args.logs:
        seconds = wall_seconds(path)
        print("run %-40s %s" % (path, "%.0f s" % seconds if seconds is not None else "no time"))

    # cycles by size
    print("%-6s %-12s %5s %12s %12s" % ("bits", "job", "jobs", "cycles", "charged"))
    for bits in sorted(asked):
        for label in LABELS:
            entry = totals.get((bits, label))
            if entry is None:
                problems.append("%d bits: no %s completed" % (bits, label))
                continue
            cycles = sorted(entry["cycles"])
            charges = sorted(entry["charges"])
            shown = ("%d" % cycles[0]) if len(cycles) == 1 else "%d to %d" % (cycles[0], cycles[-1])
            print("%-6d %-12s %5d %12s %12s" % (bits, label, entry["jobs"], shown,
                                                ",".join("%d" % charge for charge in charges)))
            if len(cycles) != 1 or len(charges) != 1 or cycles != charges:
                problems.append("%d bits: %s cycles not equal to one charge" % (bits, label))
            if entry["jobs"] != asked[bits]:
                problems.append("%d bits: %d of %d %s jobs completed" % (bits, entry["jobs"],
                                                                        asked[bits], label))
        if asked[bits] < REQUIRED_KEYS:
            problems.append("%d bits: %d keys asked, fewer than %d" % (bits, asked[bits],
                                                                      REQUIRED_KEYS))

    for problem in problems:
        print("test-core-keys-full: " + problem)
    if problems:
        sys.exit(1)
    print("test-core-keys-full: every import and half equal to the cost function, keys %s" %
          " and ".join("%d at %d bits" % (asked[bits], bits) for bits in sorted(asked)))


if __name__ == "__main__":
    main()
