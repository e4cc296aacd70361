#!/usr/bin/env python3
# ============================================================================
# report.py : coverage figures, run verdicts and cover points
# ============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

# Reason of a large-build run left out because the small build runs its test
SMALL_TWIN = "Runs in Verilator on the small build with the same seed"

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------


def read_points(path):
    """Sums every point over instances and runs, keyed by its place in the source."""
    points = defaultdict(int)
    users = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            count = int(match.group(2))
            kind = fields.get("t", "")
            if fields.get("page", "").startswith("v_user"):
                users[fields.get("o", "")] += count
                continue
            if kind not in ("line", "branch"):
                continue
            place = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[place] += count
    return points, users


def read_exclusions(path):
    rules = []
    pattern = re.compile(r'(\S+)\s+(\*|ifndef:\w+|(\d+)(?:-(\d+))?="([^"]+)")\s+(\S.*)')
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = pattern.fullmatch(line)
            if not match:
                sys.exit(f"{path}:{number}: not <file> <*|ifndef:MACRO|N[-M]=\"text\"> <reason>")
            glob, lines, first, last, marker, reason = match.groups()
            rules.append({"glob": glob, "lines": lines, "marker": marker, "reason": reason,
                          "first": int(first) if first else None,
                          "last": int(last or first) if first else None,
                          "macro": lines.split(":", 1)[1] if lines.startswith("ifndef:") else None,
                          "used": 0})
    return rules


def guarded_lines(path, macro):
    """Lines inside every `ifndef MACRO block of a file, nested blocks included."""
    inside = set()
    depth = 0
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        word = text.split()
        if depth == 0 and word[:2] == ["`ifndef", macro]:
            depth = 1
        elif depth > 0 and word[:1] in (["`ifdef"], ["`ifndef"]):
            depth += 1
        elif depth > 0 and word[:1] == ["`endif"]:
            depth -= 1
        if depth > 0:
            inside.add(number)
    return inside


def check_markers(rules, failures):
    for rule in rules:
        if rule["marker"] is None:
            continue
        files = [path for path in Path(".").glob(rule["glob"])]
        if len(files) != 1:
            failures.append(f"exclusion {rule['glob']} names no single file")
            continue
        lines = files[0].read_text(errors="replace").splitlines()
        if rule["first"] > len(lines) or rule["marker"] not in lines[rule["first"] - 1]:
            failures.append(f"exclusion {rule['glob']}:{rule['lines']} is stale, "
                            f"line {rule['first']} no longer holds the text")
            rule["stale"] = True


def excluded(rules, path, line, count=True, guards={}):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["glob"]) or rule.get("stale"):
            continue
        if rule["macro"]:
            key = (path, rule["macro"])
            if key not in guards:
                guards[key] = guarded_lines(path, rule["macro"])
            hit = line in guards[key]
        elif rule["first"] is not None:
            hit = rule["first"] <= line <= rule["last"]
        else:
            hit = True
        if hit:
            rule["used"] += count
            return True
    return False


def read_runs(path):
    runs = []
    with open(path, encoding="utf-8") as text:
        for line in text:
            fields = line.split()
            if fields:
                runs.append(dict(zip(("key", "kind", "name", "build", "seed"), fields)))
    return runs


def read_not_run(path):
    entries = {}
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            fields = line.split("#", 1)[0].split(None, 3)
            if not fields:
                continue
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: not <test> <build> <seed> <reason>")
            entries[tuple(fields[:3])] = fields[3].strip()
    return entries


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for line in open(path, encoding="utf-8"):
            line = line.split("#", 1)[0].split()
            if len(line) >= 4:
                known[tuple(line[:3])] = " ".join(line[3:])
    return known

# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------


def judge(run, folder):
    base = Path(folder) / run["key"]
    rc_file = base.with_suffix(".rc")
    log_file = base.with_suffix(".log")
    if not rc_file.exists() or not log_file.exists():
        return False, "no exit code or log"
    rc = rc_file.read_text().strip()
    if rc != "0":
        return False, "wall-clock time-out" if rc == "124" else f"exit {rc}"
    if not base.with_suffix(".dat").exists():
        return False, "no coverage data"
    lines = [line.strip() for line in log_file.read_text(errors="replace").splitlines()]
    # Verilator closes every log with its own report lines, which start with "- "
    lines = [line for line in lines if line and not line.startswith("- ")]
    if run["kind"] == "top":
        wanted = "TEST PASSED " + run["name"]
        if not any(line == wanted or line.startswith(wanted + " ") for line in lines):
            return False, "no " + wanted + " line"
        return True, ""
    match = re.fullmatch(r"(\d+) passed, 0 failed", lines[-1] if lines else "")
    if not match or int(match.group(1)) < 1:
        return False, "closing line is not N passed, 0 failed"
    return True, lines[-1]

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):7.1f}%" if total else f"{'-':>8}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--run-dir", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--known-unhit", default="")
    parser.add_argument("--not-run", default="")
    parser.add_argument("--model-dir", default="")
    parser.add_argument("--group-data", action="append", default=[], metavar="NAME=FILE")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--uncovered", default="")
    args = parser.parse_args()

    failures = []
    notes = []

    # Models
    if args.model_dir:
        print(f"{'model':<34} {'time/s':>6}  result")
        for rc_file in sorted(Path(args.model_dir).glob("*.rc")):
            time_file = rc_file.with_suffix(".time")
            seconds = time_file.read_text().strip() if time_file.exists() else "-"
            rc = rc_file.read_text().strip()
            print(f"{rc_file.stem:<34} {seconds:>6}  {'built' if rc == '0' else 'FAILED, exit ' + rc}")
        print()

    # Runs
    known = read_known(args.known)
    not_run = read_not_run(args.not_run) if args.not_run else {}
    listed = set()
    skipped = 0
    print(f"{'run':<34} {'build':<6} {'seed':<6} {'time/s':>6}  {'result':<8} detail")
    for run in read_runs(args.runs):
        entry = (run["name"], run["build"] if run["kind"] == "top" else "unit", run["seed"])
        listed.add(entry)
        seconds = "-"
        if entry in not_run:
            state, detail = "not run", not_run[entry]
            skipped += 1
        else:
            ok, detail = judge(run, args.run_dir)
            time_file = Path(args.run_dir) / (run["key"] + ".time")
            seconds = time_file.read_text().strip() if time_file.exists() else "-"
            state = "pass" if ok else "FAIL"
            if not ok and entry in known:
                state, detail = "known", known[entry]
            elif not ok:
                failures.append(f"run {run['key']} failed ({detail})")
        print(f"{run['name']:<34} {entry[1]:<6} {run['seed']:<6} {seconds:>6}  {state:<8} {detail}")
    for entry in sorted(set(not_run) - listed):
        failures.append(f"not-run entry {' '.join(entry)} matches no run of the test list")

    # A large-build run left out for its small-build twin needs that twin to run
    for (name, build, seed), reason in sorted(not_run.items()):
        if build != "large" or SMALL_TWIN not in reason:
            continue
        twin = (name, "small", seed)
        if twin not in listed or twin in not_run or twin in known:
            failures.append(f"run {name} large {seed} is left out for a small-build run "
                            "that does not run in Verilator or is a known failure")
    print(f"{skipped} runs not run in Verilator, each shown above with its reason")
    print()

    # Points of the RTL
    points, users = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    check_markers(rules, failures)
    sources = sorted(str(path) for path in Path(args.rtl).rglob("*.sv"))
    per_file = {source: {"line": [0, 0], "branch": [0, 0]} for source in sources}
    dropped = defaultdict(int)
    uncovered = []
    for (path, line, column, kind, comment), count in sorted(points.items()):
        if not path.startswith(args.rtl.rstrip("/") + "/"):
            continue
        if excluded(rules, path, line):
            dropped[path] += 1
            continue
        figures = per_file.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
        figures[kind][1] += 1
        if count > 0:
            figures[kind][0] += 1
        else:
            uncovered.append(f"{path}:{line}:{column} {kind} {comment}")

    if args.uncovered:
        Path(args.uncovered).write_text("\n".join(uncovered) + "\n")

    # Per unit, one unit per folder of the RTL
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    print(f"{'unit':<10} {'line':>8} {'points':>11} {'branch':>8} {'points':>11}")
    for path, figures in sorted(per_file.items()):
        if figures["line"][1] + figures["branch"][1] == 0:
            if dropped[path] == 0 and not excluded(rules, path, 0, count=False):
                failures.append(f"{path} has no coverage points and no exclusion")
            continue
        unit = Path(path).relative_to(args.rtl).parts[0]
        unit = unit if len(Path(path).relative_to(args.rtl).parts) > 1 else "package"
        for kind in ("line", "branch"):
            units[unit][kind][0] += figures[kind][0]
            units[unit][kind][1] += figures[kind][1]
            units["overall"][kind][0] += figures[kind][0]
            units["overall"][kind][1] += figures[kind][1]
    for unit in sorted(units, key=lambda name: (name == "overall", name)):
        line_hit, line_all = units[unit]["line"]
        branch_hit, branch_all = units[unit]["branch"]
        print(f"{unit:<10} {figure(line_hit, line_all)} {line_hit:>5}/{line_all:<5} "
              f"{figure(branch_hit, branch_all)} {branch_hit:>5}/{branch_all:<5}")
    print()

    # The same points, hit by the runs of each build alone
    counted = {place for place in points
               if place[0].startswith(args.rtl.rstrip("/") + "/")
               and not excluded(rules, place[0], place[1], count=False)}
    print(f"{'runs':<10} {'line':>8} {'points':>11} {'branch':>8} {'points':>11}")
    for item in args.group_data:
        name, _, path = item.partition("=")
        if not Path(path).exists():
            group_runs = [(run["name"], run["build"] if run["kind"] == "top" else "unit", run["seed"])
                          for run in read_runs(args.runs)
                          if (run["build"] if run["kind"] == "top" else "unit") == name]
            if group_runs and all(entry in not_run for entry in group_runs):
                print(f"{name:<10} every run of the group is listed as not run")
            else:
                failures.append(f"no coverage data for the {name} runs")
            continue
        hit = {place for place, count in read_points(path)[0].items() if count > 0 and place in counted}
        row = []
        for kind in ("line", "branch"):
            total = sum(1 for place in counted if place[3] == kind)
            found = sum(1 for place in hit if place[3] == kind)
            row.append(f"{figure(found, total)} {found:>5}/{total:<5}")
        print(f"{name:<10} {row[0]} {row[1]}")
    overall = units["overall"]
    for kind, goal in (("line", LINE_GOAL), ("branch", BRANCH_GOAL)):
        hit, total = overall[kind]
        if total == 0:
            failures.append(f"no {kind} points measured")
        elif percent(hit, total) < goal:
            failures.append(f"{kind} coverage {percent(hit, total):.1f}% is below {goal:.0f}%")
    print()

    # Exclusions
    print("exclusions applied")
    for rule in rules:
        where = rule["glob"] + ("" if rule["first"] is None else f":{rule['first']}")
        if rule["first"] is not None and rule["last"] != rule["first"]:
            where += f"-{rule['last']}"
        if rule["macro"]:
            where += " ifndef " + rule["macro"]
        print(f"  {where:<44} {rule['used']:>5} points  {rule['reason']}")
        if rule["used"] == 0 and rule["first"] is not None:
            failures.append(f"exclusion {where} matches no point")
    print()

    # Cover points, with those no test reaches yet listed apart
    unhit_known = {}
    if args.known_unhit and Path(args.known_unhit).exists():
        for line in Path(args.known_unhit).read_text().splitlines():
            words = line.split("#")[0].split(None, 1)
            if words:
                unhit_known[words[0]] = words[1] if len(words) > 1 else "no reason given"
    names = re.findall(r"^\s*(c_\w+)\s*:\s*$", Path(args.cover_source).read_text(), re.M)
    print(f"{'cover point':<28} {'hits':>10}")
    for name in names:
        hits = [count for label, count in users.items() if label == name or label.endswith("." + name)]
        if not hits:
            print(f"{name:<28} {'missing':>10}")
            failures.append(f"cover point {name} is not in the coverage data")
            continue
        note = f"  known: {unhit_known[name]}" if name in unhit_known else ""
        print(f"{name:<28} {sum(hits):>10}{note}")
        if sum(hits) == 0 and name not in unhit_known:
            failures.append(f"cover point {name} was not hit")
        elif sum(hits) > 0 and name in unhit_known:
            notes.append(f"cover point {name} is listed as not reached but was hit")
    if not names:
        failures.append(f"no cover point found in {args.cover_source}")
    print()

    for note in notes:
        print("note: " + note)
    for failure in failures:
        print("FAIL: " + failure)
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
