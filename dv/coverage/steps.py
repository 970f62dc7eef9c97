#!/usr/bin/env python3
"""Print the slowest steps of a build folder from the time files kept beside their logs."""
import argparse
import sys
from pathlib import Path

# Each time file ends in a line of wall, user and system seconds. A mutant row's file may hold
# user and system seconds only. Files of the CI targets are the targets' own totals.
SKIP = {"ci"}


def read_time(path):
    """Return (wall, processor) of a time file, wall None when not kept, or None if unreadable."""
    try:
        lines = [line for line in path.read_text().splitlines() if line.strip()]
        fields = [float(field) for field in lines[-1].split()]
    except (OSError, ValueError, IndexError):
        return None
    if len(fields) == 3:
        return fields[0], fields[1] + fields[2]
    if len(fields) == 2:
        return None, fields[0] + fields[1]
    return None


def kind(name):
    if name.startswith("mutants/"):
        return "mutant test"
    if name.startswith("coverage/"):
        return "Verilator build" if name.endswith("/build") else "Verilator run"
    return "simulator run"


def steps(build):
    """Every timed step under build, without the copies of the tree that the mutants leave."""
    found = []
    unread = []
    for path in sorted(build.rglob("*.time")):
        relative = path.relative_to(build)
        if relative.parts[0] in SKIP:
            continue
        if relative.parts[0] == "mutants" and len(relative.parts) > 2:
            continue
        name = str(relative.with_suffix(""))
        figures = read_time(path)
        if figures is None:
            unread.append(name)
            continue
        found.append((name, kind(name), figures[0], figures[1]))
    return found, unread


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, nargs="?", default=Path("build"))
    parser.add_argument("--top", type=int, default=20, help="number of steps listed")
    args = parser.parse_args()
    if not args.build.is_dir():
        sys.exit(f"steps: no build folder {args.build}")
    found, unread = steps(args.build)
    if not found:
        sys.exit(f"steps: no time file under {args.build}")

    # SLOWEST STEPS
    found.sort(key=lambda step: step[3], reverse=True)
    print(f"{'step':54} {'kind':16} {'wall s':>8} {'processor s':>12}")
    for name, what, wall, processor in found[:args.top]:
        wall_text = "-" if wall is None else f"{wall:.0f}"
        print(f"{name:54} {what:16} {wall_text:>8} {processor:12.0f}")

    # TOTALS BY KIND
    print()
    totals = {}
    for _, what, _, processor in found:
        count, seconds = totals.get(what, (0, 0.0))
        totals[what] = (count + 1, seconds + processor)
    for what, (count, seconds) in sorted(totals.items(), key=lambda item: -item[1][1]):
        print(f"{what:16} {count:4} steps {seconds:9.0f} s processor")
    print(f"{'all':16} {len(found):4} steps {sum(step[3] for step in found):9.0f} s processor")
    for name in unread:
        print(f"steps: {name}.time unreadable")
    sys.exit(1 if unread else 0)


if __name__ == "__main__":
    main()
