#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""The simulator command comes from the environment, set by the Makefile:
SIM_RUN, a template with {files}, {top}, {seed}, {args}, {log} and {status}.
The simulator writes "refused" to the status file when the copy does not
compile and "ran <exit code>" when it ran. A mutant is killed when its test
fails. A build error or a wall-clock time-out is not a kill."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def unit_runs(root):
    runs = {}
    for line in (root / "dv/unit.list").read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) == 4:
            runs[words[0]] = (words[1], words[2], words[3], "")
    return runs


def resolve(test, units):
    kind, _, rest = test.partition(":")
    if kind == "unit":
        return units[rest]
    name, build, seed = rest.split(":")
    return (f"rtl/sw_psn_{build}.f -f dv/tb_psn.f", "tb_psn", seed,
            f"+TEST={name} +seed={seed}")


def run_one(row, root, work, units, run_template, timeout, proof_timeout):
    ident, path, line = row["id"], row["file"], int(row["line"])
    copy = work / ident
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(root / folder, copy / folder)
    source = (copy / path).read_text().splitlines()
    if line > len(source) or source[line - 1].strip() != row["old"]:
        # The line may have moved: take it where its text is unique
        matches = [n for n, text in enumerate(source, 1) if text.strip() == row["old"]]
        if len(matches) != 1:
            return ident, "line-gone", ""
        line = matches[0]
    indent = source[line - 1][: len(source[line - 1]) - len(source[line - 1].lstrip())]
    source[line - 1] = indent + row["new"]
    (copy / path).write_text("\n".join(source) + "\n")
    files, top, seed, args = resolve(row["test"], units)
    log = copy / "run.log"
    status = copy / "run.status"
    command = run_template.format(files=files, top=top, seed=seed, args=args, log=log,
                                  status=status)
    try:
        result = subprocess.run(command, shell=True, cwd=copy, timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "timeout", str(log)
    words = status.read_text().split() if status.exists() else []
    if words[:1] == ["refused"]:
        return ident, "no-build", str(log)
    if words[:1] != ["ran"]:
        return ident, "no-status", str(log)
    text = log.read_text(errors="replace") if log.exists() else ""
    passed = result.returncode == 0 and ("TEST PASSED" in text or " 0 failed" in text)
    if not passed:
        return ident, "killed", str(log)

    # A survivor counts only when its equivalence proof passes again
    proof = root / "dv/mutants/eqy" / ident / "run.sh"
    if proof.exists():
        proof_log = copy / "proof.log"
        try:
            with open(proof_log, "w") as handle:
                done = subprocess.run(["bash", str(proof), str(copy / "eqy")], cwd=root,
                                      stdout=handle, stderr=subprocess.STDOUT,
                                      timeout=proof_timeout)
        except subprocess.TimeoutExpired:
            return ident, "undecided", str(proof_log)
        return ident, "proved" if done.returncode == 0 else "survived", str(proof_log)
    return ident, "survived", str(log)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waived.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=3600)
    args = parser.parse_args()

    run_template = os.environ.get("SIM_RUN")
    if not run_template:
        print("SIM_RUN is not set: no simulator command to run mutants with")
        return 2
    root = Path.cwd()
    rows = list(csv.DictReader(open(args.table), delimiter="\t"))
    if not rows:
        print(f"{args.table} holds no mutants")
        return 2
    waived = {}
    if Path(args.waivers).exists():
        for line in Path(args.waivers).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    units = unit_runs(root)
    work = root / args.work
    # Top-level runs take longest, so they start first
    order = sorted(range(len(rows)), key=lambda index: rows[index]["test"].startswith("unit:"))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(lambda index: run_one(rows[index], root, work, units, run_template,
                                                   args.timeout, args.proof_timeout),
                             order))
    results = [None] * len(rows)
    for index, result in zip(order, done):
        results[index] = result
    failed = 0
    counts = {}
    for (ident, outcome, log), row in zip(results, rows):
        note = ""
        if outcome == "survived" and ident in waived:
            outcome, note = "waived", waived[ident]
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome in ("survived", "undecided", "timeout", "no-build", "no-status", "line-gone"):
            failed += 1
        print(f"{ident}  {outcome:9s}  {row['unit']:10s} {row['file']}:{row['line']}  {row['test']}  {note}")
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    if len(waived) > 2:
        print("more than two waived mutants")
        failed += 1
    good = counts.get("killed", 0) + counts.get("proved", 0) + counts.get("waived", 0)
    print(f"{good} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
