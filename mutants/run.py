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


def copy_tree(destination, build=None):
    """Copy the tree without its history and build folder. A mutant's copy takes the build folder
    of its test's baseline, whose case files, fixtures and models do not depend on the RTL. The
    times of the files are kept, so make remakes only what the mutated file feeds."""
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=lambda folder, names: [name for name in names
                                                  if Path(folder) == ROOT and name in (".git", "build")])
    if build is not None and build.exists():
        shutil.copytree(build, destination / "build", symlinks=True)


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


def mutate(row, source, destination):
    """Write the row's file from the tree at source into destination, with the old line replaced
    by the new one and its indentation kept."""
    lines, number = locate(row, source)
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + ("\n" if text.endswith("\n") else "")
    destination.write_text("".join(lines))


def apply(row, tree):
    mutate(row, tree, tree / row["file"])


def clean_environment():
    return {key: value for key, value in os.environ.items()
            if key not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS")}


def processor_seconds(path):
    """User and system seconds of a command that /usr/bin/time wrote, or None if unreadable."""
    try:
        fields = path.read_text().split()
        return float(fields[-2]) + float(fields[-1])
    except (OSError, ValueError, IndexError):
        return None


def run_test(tree, test, log, timeout, runtime_mark):
    """Return the outcome, the wall seconds and the processor seconds of one test run."""
    start = time.monotonic()
    timing = log.with_suffix(".time")
    timing.unlink(missing_ok=True)
    command = ["/usr/bin/time", "-f", "%e %U %S", "-o", str(timing),
               "make", "-C", str(tree), test, "BUILD=build"]
    try:
        with log.open("w") as output:
            result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=clean_environment())
    except subprocess.TimeoutExpired:
        return "timed out", time.monotonic() - start, None
    seconds = time.monotonic() - start
    processor = processor_seconds(timing)
    if result.returncode == 0:
        return "survived", seconds, processor
    text = log.read_text(errors="replace")
    patterns = [VERILATOR_RUNTIME, FAILED_COUNT] + ([runtime_mark] if runtime_mark else [])
    if any(re.search(pattern, text, re.MULTILINE) for pattern in patterns):
        return "killed", seconds, processor
    return "no build", seconds, processor


def run_proof(target, build, log, timeout):
    """Run a row's proof target on the unmutated tree. Only exit 0 within the time-out is a proof,
    and the target itself must end with a pass line."""
    try:
        with log.open("w") as output:
            result = subprocess.run(["make", "-C", str(ROOT), target, f"BUILD={build}"],
                                    stdout=output, stderr=subprocess.STDOUT, timeout=timeout,
                                    env=clean_environment())
    except subprocess.TimeoutExpired:
        return "proof timed out"
    return "proved" if result.returncode == 0 else "proof failed"


def read_notes(path, what):
    notes = {}
    for fields in read_names(path) if path.exists() else []:
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants: {path}: {what} needs an id and a second field: {fields}")
        notes[fields[0]] = fields[1]
    return notes


def cpu_text(processor):
    return "processor time not read" if processor is None else f"{processor:.0f} s processor"


def plural(count, word):
    return f"{count} {word}" if count == 1 else f"{count} {word}s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table", type=Path)
    parser.add_argument("--joined", type=Path, default=ROOT / "mutants/joined.txt")
    parser.add_argument("--waivers", type=Path, default=ROOT / "mutants/waivers.tsv")
    parser.add_argument("--known", type=Path, default=ROOT / "mutants/known_survivors.tsv",
                        help="survivors still without a test, each also in the known issues")
    parser.add_argument("--proofs", type=Path, default=ROOT / "mutants/proofs.tsv",
                        help="rows with an equivalence proof, each with the make target that runs it")
    parser.add_argument("--ids", nargs="*", help="run these rows only")
    parser.add_argument("--write", nargs=2, metavar=("ID", "FILE"),
                        help="write the mutated file of one row to FILE and stop")
    parser.add_argument("--work", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--proof-timeout", type=float, default=1800.0)
    parser.add_argument("--runtime-mark", default=os.environ.get("SIM_RUNTIME_MARK", ""),
                        help="regular expression of the simulator's run-time messages")
    args = parser.parse_args()

    table = read_rows(args.table)
    by_id = {row["id"]: row for row in table}

    # ONE MUTATED FILE
    if args.write:
        name, destination = args.write
        if name not in by_id:
            sys.exit(f"mutants: no such row: {name}")
        try:
            mutate(by_id[name], ROOT, Path(destination))
        except RuntimeError as error:
            sys.exit(f"mutants: {error}")
        return

    joined = {fields[0] for fields in read_names(args.joined)}
    waivers = read_notes(args.waivers, "a waiver")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    known = read_notes(args.known, "a known survivor")
    proofs = read_notes(args.proofs, "a proof")
    unknown = sorted((set(waivers) | set(known) | set(proofs)) - set(by_id))
    if unknown:
        sys.exit(f"mutants: waivers, known survivors or proofs name no row: {' '.join(unknown)}")
    if args.ids:
        ids = [name for item in args.ids for name in item.split(",") if name]
        missing = sorted(set(ids) - set(by_id))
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
    def baseline(test):
        tree = args.work / f"baseline_{test}"
        copy_tree(tree)
        outcome, seconds, processor = run_test(tree, test, args.work / f"baseline_{test}.log",
                                               1800, args.runtime_mark)
        verdict = "passed" if outcome == "survived" else outcome
        print(f"mutants: {test} without a mutant {verdict} in {seconds:.0f} s "
              f"({cpu_text(processor)})", flush=True)
        return test, outcome, seconds

    limits = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, outcome, seconds in pool.map(baseline, sorted({row["test"] for row in rows})):
            if outcome != "survived":
                sys.exit(f"mutants: {test} fails without a mutant ({outcome}), "
                         f"see {args.work}/baseline_{test}.log")
            # The baselines run before the rest of CI loads the machine, and a mutant that keeps
            # a testbench running to its cycle watchdog takes far longer than a pass, so the
            # time-out is generous.
            limits[test] = max(900.0, 6 * seconds)

    # MUTANTS
    # A survivor with a proof runs the proof, which reads the unmutated tree and writes its own
    # mutated copy of the row's file.
    def one(row):
        tree = args.work / row["id"]
        copy_tree(tree, args.work / f"baseline_{row['test']}" / "build")
        apply(row, tree)
        outcome, seconds, processor = run_test(tree, row["test"], args.work / f"{row['id']}.log",
                                               limits[row["test"]], args.runtime_mark)
        times[row["id"]] = (seconds, processor)
        if outcome == "killed":
            shutil.rmtree(tree)
        if outcome == "survived" and row["id"] in proofs:
            outcome = run_proof(proofs[row["id"]], args.work / f"proof_{row['id']}",
                                args.work / f"proof_{row['id']}.log", args.proof_timeout)
        print(f"mutants: {row['id']} {outcome} in {seconds:.0f} s ({cpu_text(processor)})",
              flush=True)
        return row, outcome

    times = {}
    try:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            results = list(pool.map(one, rows))
    except RuntimeError as error:
        sys.exit(f"mutants: {error}")

    # REPORT
    # Only a failure seen while the test ran is a kill, and only a proof that ran and passed is an
    # equivalence. A build error, a time-out or a failed proof leaves the row unresolved.
    counts = {"killed": 0, "proved": 0, "waived": 0, "survivor": 0, "not run": 0}
    problems = []
    with (args.work / "results.tsv").open("w") as report:
        for row, outcome in results:
            name = row["id"]
            note = ""
            if outcome == "killed":
                counts["killed"] += 1
                for listing, path in ((waivers, args.waivers), (known, args.known),
                                      (proofs, args.proofs)):
                    if name in listing:
                        note = f"killed, take it off {path.name}"
                        problems.append(f"{name} is killed and still in {path.name}")
            elif outcome == "proved":
                counts["proved"] += 1
                note = f"proved equivalent by make {proofs[name]}"
                if name in waivers:
                    note += f", take it off {args.waivers.name}"
                    problems.append(f"{name} is proved and still waived")
            elif outcome in ("no build", "timed out"):
                counts["not run"] += 1
                note = "the test did not run to a verdict, which is no kill"
                problems.append(f"{name}: {outcome}, see {args.work}/{name}.log")
            elif name in waivers:
                counts["waived"] += 1
                note = f"waived: {waivers[name]}"
            else:
                counts["survivor"] += 1
                note = f"known survivor: {known[name]}" if name in known else "not waived"
                if outcome != "survived":
                    note = f"{outcome} (see {args.work}/proof_{name}.log), {note}"
                problems.append(f"{name} survives its test and is not waived")
            seconds, processor = times[name]
            report.write(f"{name}\t{row['unit']}\t{row['test']}\t{outcome}\t{seconds:.0f}\t"
                         f"{cpu_text(processor)}\t{note}\n")
            print(f"{name} {row['unit']:8} {row['kind']:8} {outcome} {note}".rstrip())

    for problem in problems:
        print(f"mutants: {problem}")
    summary = (f"mutants: {plural(len(results), 'row')}, {counts['killed']} killed, "
               f"{counts['proved']} proved equivalent, {counts['waived']} waived, "
               f"{plural(counts['survivor'], 'survivor')}")
    if counts["not run"]:
        summary += f", {counts['not run']} without a verdict (build error or time-out)"
    print(summary)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
