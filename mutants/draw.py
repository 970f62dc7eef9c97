#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""
import argparse
import glob
import random
import re
import subprocess
import tempfile
from pathlib import Path

HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that is planted in a copy of the tree",
    "# to show that its test fails. No row is ever applied to the product.",
    "id\tunit\tfile\tline\told\tnew\tkind\ttest",
]

# Operators in a fixed order: name, pattern, replacement.
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("invert_condition", r"\bif \((.*)\) begin$", r"if (!(\1)) begin"),
    ("one_to_zero", r"1'b1\b", "1'b0"),
    ("zero_to_one", r"1'b0\b", "1'b1"),
    ("ones_to_zeros", r"'1\b", "'0"),
    ("off_by_one", r"(\b[A-Z][A-Z0-9_]* - )1\b", r"\g<1>2"),
]

# A fault is in control logic when it changes a decision or a handshake, state or sequencing signal.
DECISIONS = {"eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and", "lt_to_le", "gt_to_ge", "ge_to_gt",
             "invert_condition"}
CONTROL = re.compile(r"valid|ready|enable|\ben\b|_en\b|state|done|pending|busy|start|last|first|"
                     r"count|ptr|grant|req|advance|flush|full|empty|reset|issue|skip|stall")
SKIP = re.compile(
    r"^\s*(//|\.|`|input|output|parameter|localparam|typedef|logic|import|module|function|assert|cover|assume|else \$)"
)


def candidates(path):
    """Yield (line number, text) of the lines that some operator can change."""
    in_assertions = False
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if "// ASSERTIONS" in text:
            in_assertions = True
        if in_assertions or SKIP.match(text) or re.search(r"property|rst_ni|\bfor \(", text):
            continue
        code = text.split("//")[0].rstrip()
        if code and any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield number, code


def mutate(code, rng):
    applicable = [op for op in OPERATORS if re.search(op[1], code)]
    name, pattern, replacement = rng.choice(applicable)
    new = re.sub(pattern, replacement, code, count=1)
    kind = "control" if name in DECISIONS or CONTROL.search(code) else "data"
    return new, kind


def shuffled(lines, seed):
    """Order the lines with shuf, from a byte stream fixed by the seed."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 20))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(lines),
                                capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="mutants/table.tsv")
    parser.add_argument("--units", default="mutants/units.tsv")
    parser.add_argument("--count", type=int, default=30, help="rows to add, half in control logic")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*", help="units to draw from (default: all)")
    args = parser.parse_args()

    table = Path(args.table)
    rows = [line.split("\t") for line in table.read_text().splitlines()[len(HEADER):]] \
        if table.exists() else []
    taken = {(row[2], row[4]) for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)

    # unit files, then every line an operator applies to
    pool = {}
    for line in Path(args.units).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        unit, test, patterns = line.split("\t")
        if args.only and unit not in args.only:
            continue
        for pattern in patterns.split():
            for path in sorted(glob.glob(pattern)):
                if path.endswith("_pkg.sv"):
                    continue
                for number, code in candidates(path):
                    if (path, code.strip()) not in taken:
                        pool[f"{path}:{number}"] = (unit, test, path, number, code)
    if not pool:
        raise SystemExit("draw: no line to draw from")

    # half control, half data, each drawn in shuf order
    rng = random.Random(args.seed)
    drawn = {"control": [], "data": []}
    for key in shuffled(sorted(pool), args.seed):
        unit, test, path, number, code = pool[key]
        new, kind = mutate(code, rng)
        if len(drawn[kind]) < (args.count + (kind == "control")) // 2:
            drawn[kind].append((unit, path, number, code.strip(), new.strip(), kind, test))

    has_header = table.exists() and table.read_text().startswith(HEADER[0])
    with table.open("a") as out:
        if not has_header:
            out.write("\n".join(HEADER) + "\n")
        for index, row in enumerate(drawn["control"] + drawn["data"]):
            out.write("\t".join([f"M{next_id + index:03d}"] + [str(field) for field in row]) + "\n")
    print(f"draw: {len(drawn['control'])} control and {len(drawn['data'])} data rows added to {table}")


if __name__ == "__main__":
    main()
