#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================
"""Draws lines with shuf from the listed units and picks each line's fault
from a fixed list of operators. New rows are appended to the table; rows
already in it are never redrawn or changed."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("not_dropped", r"!(?=[a-z_(])", ""),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor_to_bitand", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|busy|lock|enable|_q\b|count|full|empty")
SKIP = re.compile(r"^\s*(//|assert|a_\w+\s*:|`|localparam|parameter|input|output|typedef|logic\b|import|for\b)")


def candidates(path):
    rows = []
    in_assert_block = False
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if text.strip().startswith("`ifndef SYNTHESIS"):
            in_assert_block = True
        if in_assert_block:
            if text.strip().startswith("`endif"):
                in_assert_block = False
            continue
        if SKIP.search(text) or "//" in text:
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, text):
                rows.append((number, text, name, pattern, replacement))
                break
    return rows


def added_lines(path, since):
    """Line numbers of path that were added or changed after commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"],
                                   capture_output=True).returncode != 0:
        return None
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def shuf(lines, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt"], input=b"\0" * 65536, capture_output=True, check=True)
    random_file = Path("/tmp/mutant_random_source.bin")
    random_file.write_bytes(source.stdout)
    result = subprocess.run(["shuf", f"--random-source={random_file}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control rows to add, default half of --count")
    parser.add_argument("--data", type=int, help="data rows to add, default half of --count")
    parser.add_argument("--seed", default="soapwort")
    parser.add_argument("--since", help="draw only lines added after this commit")
    args = parser.parse_args()
    wanted = {"control": args.control if args.control is not None else args.count // 2,
              "data": args.data if args.data is not None else args.count // 2}

    units = [row for row in csv.reader(open(args.units), delimiter="\t")
             if row and not row[0].startswith("#")]
    table = Path(args.table)
    existing = list(csv.reader(open(table), delimiter="\t")) if table.exists() else []
    taken = {(row[1], row[2]) for row in existing[1:]}

    pools = {"control": [], "data": []}
    for unit, test, *files in units:
        for path in files:
            fresh = added_lines(path, args.since) if args.since else None
            for number, text, name, pattern, replacement in candidates(path):
                if (path, str(number)) in taken:
                    continue
                if args.since and fresh is not None and number not in fresh:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                pools[kind].append("\t".join([unit, test, path, str(number), name]))

    drawn = []
    for kind in ("control", "data"):
        picked = shuf(pools[kind], f"{args.seed}-{kind}-{len(existing)}")
        drawn += [(kind, line) for line in picked[: wanted[kind]]]

    rows = existing if existing else [["id", "file", "line", "unit", "class", "operator",
                                       "old", "new", "test"]]
    # Ids of rows that left the table are not given out again
    next_id = max([int(row[0][1:]) for row in rows[1:]], default=0) + 1
    for kind, line in drawn:
        unit, test, path, number, name = line.split("\t")
        text = Path(path).read_text().splitlines()[int(number) - 1]
        pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
        mutated = re.sub(pattern, replacement, text, count=1)
        rows.append([f"M{next_id:02d}", path, number, unit, kind, name, text.strip(),
                     mutated.strip(), test])
        next_id += 1

    with open(table, "w", newline="") as handle:
        csv.writer(handle, delimiter="\t", lineterminator="\n").writerows(rows)
    print(f"{len(drawn)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
