#!/usr/bin/env python3
# ============================================================================
# equiv.py : eqcheck run of a netlist against its RTL
# ============================================================================

import argparse
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time

# Findings of gatesyn ref under which an x of the reference must be read as
# a don't-care, as gatesyn help ref says
X_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}

MACRO_NAME = re.compile(r"\bRM_IHPSG13_\w+")


def fail(message):
    print(f"equiv: FAIL: {message}")
    sys.exit(1)


def run(command, log_path, cwd=None):
    with open(log_path, "w") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        return subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd)


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def top_inputs(reference, top):
    # Port declarations of the top module of the flat reference
    inputs = set()
    in_top = False
    with open(reference) as handle:
        for line in handle:
            if line.startswith("module "):
                in_top = re.match(rf"module\s+\\?{re.escape(top)}\b", line) is not None
            elif in_top and line.startswith("endmodule"):
                break
            elif in_top:
                match = re.match(r"\s*input\s+(?:\[[^\]]*\]\s*)?\\?(\S+?)\s*;", line)
                if match:
                    inputs.add(match.group(1))
    return inputs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="RTL file list")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", default="", help="stages folder of the synthesis run")
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", required=True, help="standard cell Liberty")
    parser.add_argument("--macro-dir", required=True, help="SRAM macro folder of the PDK")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--clocks", default="clk tck", help="clock ports, kept where the top has them")
    parser.add_argument("--wall", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--reset", action="append", default=[],
                        help="NAME=VALUE held for one clock before both designs are compared")
    args = parser.parse_args()

    for path in (args.list, args.netlist, args.lib):
        if not os.path.isfile(path):
            fail(f"no file {path}")
    if args.stages and not os.path.isdir(args.stages):
        fail(f"no stages folder {args.stages}")

    # ------------------------------------------------------------------------
    # Inputs one folder below the real working folder
    # ------------------------------------------------------------------------

    work = os.path.realpath(args.work)
    shutil.rmtree(work, ignore_errors=True)
    inputs = os.path.join(work, "in")
    os.makedirs(inputs)
    shutil.copyfile(args.netlist, os.path.join(inputs, "net.v"))
    if args.stages:
        shutil.copytree(args.stages, os.path.join(inputs, "stages"), symlinks=False)

    # Macros of the netlist, compared at their pins
    with open(args.netlist) as handle:
        macros = sorted(set(MACRO_NAME.findall(handle.read())))
    libraries = [os.path.realpath(args.lib)]
    for macro in macros:
        views = glob.glob(os.path.join(args.macro_dir, "lib", f"{macro}_slow_*.lib"))
        if len(views) != 1:
            fail(f"no single slow Liberty view of macro {macro}")
        libraries.append(os.path.realpath(views[0]))

    # ------------------------------------------------------------------------
    # Reference
    # ------------------------------------------------------------------------

    reference = os.path.join(inputs, "ref.v")
    findings_path = os.path.join(inputs, "findings.txt")
    command = ["gatesyn", "ref", "--top", args.top, "-o", reference,
               "--findings", findings_path]
    for library in libraries:
        command += ["--lib", library]
    for define in args.define:
        command += ["-D", define]
    command += ["-f", args.list]
    if run(command, os.path.join(work, "ref.log")) != 0 or not os.path.isfile(reference):
        fail(f"gatesyn ref wrote no reference, see {work}/ref.log")

    findings = []
    with open(findings_path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "stop":
                fail(f"gatesyn ref stopped: {line.strip()}")
            if words and words[0] in X_FINDINGS:
                findings.append(line.strip())

    resets = []
    for entry in args.reset:
        name, _, value = entry.partition("=")
        if value not in ("0", "1") or name not in top_inputs(reference, args.top):
            fail(f"--reset {entry}: not an input of {args.top} with the value 0 or 1")
        resets.append((name, value))

    clocks = [clock for clock in args.clocks.split() if clock in top_inputs(reference, args.top)]
    if not clocks:
        fail(f"the reference of {args.top} has none of the clocks {args.clocks}")

    # ------------------------------------------------------------------------
    # Job file
    # ------------------------------------------------------------------------

    def job_lines(golden_x):
        lines = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/net.v', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{args.top}'",
            f"verilog_design2_top: '{args.top}'",
            f"liberty_files: {quoted(libraries)}",
            f"mode: {'reset' if resets else 'replace'}",
            f"golden_x: {golden_x}",
            "coarse_cells: true",
            f"clock: {quoted(clocks)}",
        ]
        # A named reset compares both designs from that reset only, which
        # pairs nothing by name and so also covers registers that a retiming
        # added or removed.
        if resets:
            pairs = ", ".join(f"{name}: {value}" for name, value in resets)
            lines += [f"reset: {{{pairs}}}", "reset_cycles: 1"]
        # Several clocks need the control rule off, which leaves glitches
        # and crossings unchecked.
        if len(clocks) > 1:
            lines.append("control_rule: off")
        if args.stages:
            lines.append("hints: ['in/stages']")
        lines += [
            f"budget_wall_s: {args.wall}",
            f"threads: {args.threads}",
            "report_json: report.json",
            "log_file: eqcheck.log",
        ]
        return lines

    def prove(golden_x):
        with open(os.path.join(work, "job.yaml"), "w") as handle:
            handle.write("\n".join(job_lines(golden_x)) + "\n")
        for name in ("report.json", "eqcheck.log"):
            if os.path.exists(os.path.join(work, name)):
                os.remove(os.path.join(work, name))
        start = time.monotonic()
        exit_code = run(["eqcheck", "--config", "job.yaml"],
                        os.path.join(work, f"run_{golden_x}.log"), cwd=work)
        return exit_code, time.monotonic() - start

    # ------------------------------------------------------------------------
    # Run and verdict
    # ------------------------------------------------------------------------

    # The netlist must first match whatever an x of the reference holds. Only
    # where the reference has x and that proof fails is the x let take any
    # value, as gatesyn help ref advises.
    golden_x = "free"
    exit_code, seconds = prove(golden_x)
    if exit_code != 0 and findings:
        golden_x = "dont_care"
        exit_code, seconds = prove(golden_x)

    try:
        with open(os.path.join(work, "report.json")) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        fail(f"exit {exit_code} after {seconds:.0f} s and no readable report: {error}")

    comparison = report.get("comparison") or {}
    counted = report.get("counted") or {}
    print(f"top                {args.top}")
    print(f"netlist            {args.netlist}")
    print(f"stages             {args.stages or 'none'}")
    print(f"clocks             {' '.join(clocks)}")
    print(f"reset              {' '.join(f'{n}={v}' for n, v in resets) or 'none, every power-up'}")
    print(f"macros             {' '.join(macros) or 'none'}")
    print(f"x findings         {len(findings)}, golden_x {golden_x}")
    for finding in findings:
        print(f"  {finding}")
    print(f"verdict            {report.get('verdict')} (exit {exit_code}, {seconds:.0f} s)")
    print(f"compare points     {comparison.get('compare_points_compared')} of "
          f"{comparison.get('compare_points_comparable')} ({counted.get('outputs_compared')} "
          f"outputs, {counted.get('box_pins_compared')} macro pins)")
    print(f"registers          {counted.get('stores')}")
    print(f"claim              {report.get('claim')}")
    if report.get("why"):
        print(f"why                {report.get('why')}")

    if exit_code != 0:
        fail({1: "not equivalent", 2: "no answer (undecided or over budget)",
              3: "netlist refused", 4: "job, library or reference refused",
              5: "the checker could not run"}.get(exit_code, f"exit {exit_code}"))
    if report.get("verdict") != "EQUIVALENT" or report.get("end") != "pass":
        fail(f"exit 0 but the report says {report.get('verdict')}, {report.get('end')}")
    compared = comparison.get("compare_points_compared") or 0
    if compared == 0 or compared != comparison.get("compare_points_comparable"):
        fail("not every compare point was compared")
    print("equiv: PASS")


if __name__ == "__main__":
    main()
