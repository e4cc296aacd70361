#!/usr/bin/env python3
# ============================================================================
# select_runs.py : small-build coverage runs that add no point
# ============================================================================

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from report import read_points  # noqa: E402

MARK_BEGIN = "# >>> runs that add no point (written by dv/coverage/select_runs.py)"
MARK_END = "# <<< runs that add no point"


def read_runs(path):
    runs = []
    for text in Path(path).read_text().splitlines():
        fields = text.split()
        if len(fields) == 5:
            runs.append(dict(key=fields[0], kind=fields[1], name=fields[2], build=fields[3],
                             seed=fields[4]))
    return runs


def rtl_points(path):
    points, users = read_points(path)
    hit = {place for place, count in points.items() if count > 0 and "/rtl/" in "/" + place[0]}
    hit |= {("user", name) for name, count in users.items() if count > 0}
    return hit


def run_seconds(folder, key):
    try:
        return max(1, int((folder / f"{key}.time").read_text().split()[0]))
    except (OSError, ValueError, IndexError):
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coverage-dir", required=True, help="coverage folder of a full run")
    parser.add_argument("--commit", required=True, help="commit that the full run measured")
    parser.add_argument("--not-run", required=True, help="not_run list to rewrite")
    args = parser.parse_args()

    folder = Path(args.coverage_dir)
    run_dir = folder / "run"
    runs = read_runs(folder / "runs.txt")

    # Every run that wrote data counts. Only small-build top-level runs can be
    # left out, the unit and large-build runs stay as they are.
    data = {}
    for run in runs:
        dat = run_dir / f"{run['key']}.dat"
        if (run_dir / f"{run['key']}.rc").exists() and dat.exists():
            if (run_dir / f"{run['key']}.rc").read_text().strip() != "0":
                sys.exit(f"select_runs: run {run['key']} failed, so its points are not taken")
            data[run["key"]] = rtl_points(dat)
    if not data:
        sys.exit("select_runs: no run wrote coverage data")

    candidates = [run for run in runs if run["kind"] == "top" and run["build"] == "small"
                  and run["key"] in data]
    kept = {key for key in data if key not in {run["key"] for run in candidates}}
    goal = set().union(*data.values())
    have = set().union(*(data[key] for key in kept)) if kept else set()

    # Greedy cover, most new points per second first
    pending = {run["key"]: run for run in candidates}
    while have != goal:
        best, best_rate = None, 0.0
        for key in pending:
            gain = len(data[key] - have)
            if gain == 0:
                continue
            seconds = run_seconds(run_dir, key)
            if seconds is None:
                sys.exit(f"select_runs: run {key} has no time")
            if gain / seconds > best_rate:
                best, best_rate = key, gain / seconds
        if best is None:
            sys.exit("select_runs: the runs cannot reach every point")
        kept.add(best)
        have |= data[best]
        del pending[best]

    left = sorted(pending.values(), key=lambda run: run["key"])
    saved = sum(run_seconds(run_dir, run["key"]) or 0 for run in left)
    block = [MARK_BEGIN,
             "#",
             f"# Each run below adds no RTL line, branch or cover point to the runs",
             f"# kept, in a full make coverage of commit {args.commit}. They save",
             f"# {saved} s of the model's run time there.",
             *(f"{run['name']:<32} small {run['seed']}  Adds no point beyond the runs kept "
               f"(select_runs.py, commit {args.commit})" for run in left),
             MARK_END]

    path = Path(args.not_run)
    text = path.read_text().splitlines()
    if MARK_BEGIN in text:
        first = text.index(MARK_BEGIN)
        last = text.index(MARK_END)
        text = text[:first] + block + text[last + 1:]
    else:
        text = text + [""] + block
    path.write_text("\n".join(text) + "\n")
    print(f"select_runs: {len(kept)} runs kept, {len(left)} left out, {saved} s saved, "
          f"{len(goal)} points")


if __name__ == "__main__":
    main()
