#!/usr/bin/env python3
"""Apply mutants from the table to copies of the tree and run the test named in each row."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADER_LINES = 3
MAX_WAIVERS = 2

# A failing test shows a message raised while the simulation ran, or a failed count from its
# checker. A build error shows neither, so it is never taken for a kill.
VERILATOR_RUNTIME = r"^\[\d+\] %(Error|Fatal)|^%(Error|Fatal): .*Verilog \$(stop|fatal)"
FAILED_COUNT = r"\b[1-9]\d* failed\b"


def read_rows(table):
    lines = table.read_text().splitlines()
    if len(lines) < HEADER_LINES or not lines[0].startswith("# Deliberate test bugs"):
        sys.exit(f"mutants: {table} has no header")
    rows = []
    for line in lines[HEADER_LINES:]:
        fields = line.split("\t")
        if len(fields) != 8:
            sys.exit(f"mutants: {table}: cannot parse row: {line}")
        rows.append(dict(zip(["id", "unit", "file", "line", "old", "new", "kind", "test"], fields)))
    return rows


def read_names(path):
    if not path.exists():
        sys.exit(f"mutants: {path} is missing")
    return [line.split("\t") for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=lambda folder, names: [name for name in names
                                                  if Path(folder) == ROOT and name in (".git", "build")])


def locate(row, tree):
    """Return the file's lines and the index of the row's old line, which must be there once."""
    path = tree / row["file"]
    if not path.exists():
        raise RuntimeError(f"{row['id']}: {row['file']} is missing")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise RuntimeError(f"{row['id']}: old text found {len(matches)} times in {row['file']}: "
                               f"{row['old']}")
        number = matches[0]
    return lines, number


def apply(row, tree):
    """Replace the row's old line by its new one, keeping the indentation."""
    path = tree / row["file"]
    lines, number = locate(row, tree)
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + ("\n" if text.endswith("\n") else "")
    path.write_text("".join(lines))


def run_test(tree, test, log, timeout, runtime_mark):
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS")}
    start = time.monotonic()
    try:
        with log.open("w") as output:
            result = subprocess.run(["make", "-C", str(tree), test, "BUILD=build"], stdout=output,
                                    stderr=subprocess.STDOUT, timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        return "timeout", time.monotonic() - start
    if result.returncode == 0:
        return "survived", time.monotonic() - start
    text = log.read_text(errors="replace")
    patterns = [VERILATOR_RUNTIME, FAILED_COUNT] + ([runtime_mark] if runtime_mark else [])
    if any(re.search(pattern, text, re.MULTILINE) for pattern in patterns):
        return "killed", time.monotonic() - start
    return "no build", time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table", type=Path)
    parser.add_argument("--joined", type=Path, default=ROOT / "mutants/joined.txt")
    parser.add_argument("--waivers", type=Path, default=ROOT / "mutants/waivers.tsv")
    parser.add_argument("--known", type=Path, default=ROOT / "mutants/known_survivors.tsv",
                        help="survivors still without a test, each also in the known issues")
    parser.add_argument("--ids", nargs="*", help="run these rows only")
    parser.add_argument("--work", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--runtime-mark", default=os.environ.get("SIM_RUNTIME_MARK", ""),
                        help="regular expression of the simulator's run-time messages")
    args = parser.parse_args()

    joined = {fields[0] for fields in read_names(args.joined)}
    waivers = {}
    for fields in read_names(args.waivers):
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants: {args.waivers}: a waiver needs an id and a reason: {fields}")
        waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    known = {}
    for fields in read_names(args.known) if args.known.exists() else []:
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants: {args.known}: a known survivor needs an id and a reason: {fields}")
        known[fields[0]] = fields[1]
    table = read_rows(args.table)
    if args.ids:
        ids = [name for item in args.ids for name in item.split(",") if name]
        missing = sorted(set(ids) - {row["id"] for row in table})
        if missing:
            sys.exit(f"mutants: no such row: {' '.join(missing)}")
        rows = [row for row in table if row["id"] in ids]
    else:
        rows = [row for row in table if row["unit"] in joined]
    if not rows:
        sys.exit("mutants: no row of a joined unit to run")
    if not args.runtime_mark:
        sys.exit("mutants: the simulator's run-time message pattern is not set")
    try:
        for row in rows:
            locate(row, ROOT)
    except RuntimeError as error:
        sys.exit(f"mutants: {error}")
    args.work.mkdir(parents=True, exist_ok=True)

    # BASELINE
    # Each test must pass unmutated, and its time sets the time-out of its mutants.
    limits = {}
    for test in sorted({row["test"] for row in rows}):
        tree = args.work / f"baseline_{test}"
        copy_tree(tree)
        outcome, seconds = run_test(tree, test, args.work / f"baseline_{test}.log", 1800,
                                    args.runtime_mark)
        if outcome != "survived":
            sys.exit(f"mutants: {test} fails without a mutant ({outcome}), "
                     f"see {args.work}/baseline_{test}.log")
        limits[test] = max(120.0, 4 * seconds)

    # MUTANTS
    def one(row):
        tree = args.work / row["id"]
        copy_tree(tree)
        apply(row, tree)
        outcome, _ = run_test(tree, row["test"], args.work / f"{row['id']}.log",
                              limits[row["test"]], args.runtime_mark)
        if outcome == "killed":
            shutil.rmtree(tree)
        return row, outcome

    try:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            results = list(pool.map(one, rows))
    except RuntimeError as error:
        sys.exit(f"mutants: {error}")

    failed = 0
    with (args.work / "results.tsv").open("w") as report:
        for row, outcome in results:
            waived = outcome == "survived" and row["id"] in waivers
            listed = outcome == "survived" and row["id"] in known
            stale = outcome == "killed" and row["id"] in known
            failed += (outcome != "killed" and not waived and not listed) or stale
            note = f"waived: {waivers[row['id']]}" if waived else ""
            note = f"known survivor: {known[row['id']]}" if listed else note
            note = "killed, take it off the known survivors" if stale else note
            report.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}\t{note}\n")
            print(f"{row['id']} {row['unit']:8} {row['kind']:8} {outcome} {note}".rstrip())
    print(f"mutants: {len(results) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
