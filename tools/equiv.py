#!/usr/bin/env python3
# Equivalence check with eqcheck
"""Prove a synthesized or routed netlist equal to the RTL with eqcheck.

gatesyn writes the reference, a flat word-level reading of the RTL with the
RAM macros as library cells, and eqcheck compares the netlist with it, led by
the stages of the synthesis that made the netlist. Only exit code 0 passes.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

EXIT_MEANING = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "the netlist was refused",
    4: "the job, a library or the reference was refused",
    5: "eqcheck could not run",
}

# Findings of the reference that leave a value open
OPEN_KINDS = ("x", "z", "undriven", "full_case", "parallel_case", "latch")

INSTANCE = re.compile(r"^\s*(\\?\S+)\s+(\\?\S+)\s*\(\s*\)\s*;\s*$")


def say(text):
    print(f"equiv: {text}", flush=True)


def read_sources(path):
    """Split an expanded file list into gatesyn options and files."""
    options, files = [], []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            options += [f"-I{folder}" for folder in line[len("+incdir+"):].split("+") if folder]
        elif line.startswith("+define+"):
            options += [f"-D{name}" for name in line[len("+define+"):].split("+") if name]
        else:
            files.append(line)
    return options, files


def box_names(boxes):
    """Map each black box written with parameters to the name that the reference gives it."""
    names = {}
    for line in Path(boxes).read_text().splitlines():
        match = re.match(r"^//\s*(\S+):\s*(\S+\s*#\(.*\))\s*$", line)
        if match:
            names[match.group(2)] = match.group(1)
    return names


def copy_netlist(source, target, names):
    """Copy the netlist for the checker.

    Instances without pins, such as fill and tap cells, are left out. They have no function
    and no Liberty model, and the job sets no_guess, under which eqcheck refuses an instance
    of a type that nothing defines. A black box with parameters is renamed to the box of the
    reference that has those parameters, because eqcheck takes no parameters on an instance.
    """
    dropped = {}
    renamed = 0
    with open(source) as reader, open(target, "w") as writer:
        for line in reader:
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "endmodule"):
                dropped[match.group(1)] = dropped.get(match.group(1), 0) + 1
                continue
            for text, name in names.items():
                if line.lstrip().startswith(text + " "):
                    line = line.replace(text, name, 1)
                    renamed += 1
                    break
            writer.write(line)
    return dropped, renamed


def count_cells(netlist):
    """Count the cell instances of a netlist: each line that opens a connection list."""
    pattern = re.compile(r"^\s*(\\?[A-Za-z_]\S*)\s+(\\?\S+)\s*\(")
    skip = {"module", "input", "output", "inout", "wire", "assign", "reg"}
    count = 0
    with open(netlist) as reader:
        for line in reader:
            match = pattern.match(line)
            if match and match.group(1) not in skip:
                count += 1
    return count


def top_ports(reference, top):
    """The port names of the top module of the reference."""
    text = Path(reference).read_text(errors="replace")
    start = re.search(rf"^module\s+\\?{re.escape(top)}\s*\(", text, re.M)
    if start is None:
        return set()
    body = text[start.end():text.find("endmodule", start.end())]
    return set(re.findall(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\\?\w+)", body, re.M))


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", required=True, help="expanded file list of the RTL and macro models")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True, help="the --stages folder of the synthesis")
    parser.add_argument("--libs", required=True, help="Liberty files, cells first")
    parser.add_argument("--macros", default="", help="macro modules, black boxes in the reference")
    parser.add_argument("--params", default="", help="NAME=VALUE parameters of the top")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--work", required=True)
    parser.add_argument("--budget", type=int, default=3600, help="wall-clock seconds of the search")
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    work = Path(args.work).resolve()
    netlist = Path(args.netlist).resolve()
    stages = Path(args.stages).resolve()
    libs = [str(Path(lib).resolve()) for lib in args.libs.split()]
    for path in [netlist, stages, Path(args.sources), *map(Path, libs)]:
        if not path.exists():
            say(f"{path} is missing")
            return 1

    # Lay out the inputs one folder below the working folder
    inputs = work / "in"
    shutil.rmtree(inputs, ignore_errors=True)
    inputs.mkdir(parents=True)
    for name in ("report.json", "eqcheck.log", "result.txt"):
        (work / name).unlink(missing_ok=True)
    shutil.copytree(stages, inputs / "stages")

    # Write the reference
    options, files = read_sources(args.sources)
    boxes = [word for macro in args.macros.split() for word in ("--blackbox", macro)]
    parameters = [f"-G{parameter}" for parameter in args.params.split()]
    command = ["gatesyn", "ref", "--top", args.top, *[w for lib in libs for w in ("--lib", lib)],
               *parameters, *boxes, "-o", "in/ref.v", "--findings", "in/findings.txt", *options, *files]
    say("writing the reference")
    with open(work / "ref.log", "w") as log:
        code = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0 or not (inputs / "ref.v").is_file():
        say(f"the reference was not written (exit {code}, see {work / 'ref.log'})")
        return 1
    findings = (inputs / "findings.txt").read_text().splitlines()
    open_values = [line for line in findings if line.split(" ", 1)[0] in OPEN_KINDS]
    stops = [line for line in findings if line.startswith("stop")]
    if stops:
        say(f"the reference stopped: {stops[0]}")
        return 1
    for line in open_values:
        say(f"reference finding: {line}")

    # Copy the netlist
    names = box_names(inputs / "ref.v.boxes")
    dropped, renamed = copy_netlist(netlist, inputs / "netlist.v", names)
    for cell, count in sorted(dropped.items()):
        say(f"left out {count} instances of {cell}, which has no pins")
    if renamed:
        say(f"renamed {renamed} black boxes with parameters to the reference's names")
    cells = count_cells(inputs / "netlist.v")
    say(f"top {args.top} {args.params}, netlist {netlist} with {cells} cells")

    # Write the job
    clocks = [args.clock] if args.clock in top_ports(inputs / "ref.v", args.top) else []
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        "hints: ['in/stages']",
        "no_guess: true",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (work / "job.yaml").write_text("\n".join(job) + "\n")
    say(f"clocks {clocks or 'none'}, budget {args.budget} s, {args.threads} threads")

    # Run the check
    started = time.monotonic()
    with open(work / "run.log", "w") as log:
        code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - started
    verdict = EXIT_MEANING.get(code, f"unknown exit code {code}")
    for line in (work / "run.log").read_text(errors="replace").splitlines()[-5:]:
        say(f"| {line}")
    summary = {"top": args.top, "netlist": str(netlist), "cells": cells, "exit": code,
               "verdict": verdict, "seconds": round(seconds), "open_findings": open_values,
               "left_out": dropped}
    (work / "result.json").write_text(json.dumps(summary, indent=2) + "\n")
    say(f"{args.top}: {verdict} (exit {code}) after {seconds:.0f} s, {cells} cells")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
