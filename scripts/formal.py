#!/usr/bin/env python3
# Proof runner
"""Run every task of every formal/**/*.sby file with SymbiYosys.

Each task runs from the repository root in its own folder under the output
folder. A task passes only when SymbiYosys reports PASS; a failure, an
undecided result, an error and a time-out all fail. The last line printed is
``N passed, N failed``.
"""

import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def sby_lines(*args):
    """Return the output lines of an sby query."""
    return subprocess.check_output(["sby", *args], text=True, cwd=REPO).splitlines()


def task_settings(sby_file, task):
    """Return the mode, depth and engine of one task."""
    settings = {"mode": "?", "depth": "20", "engine": "?"}
    section = ""
    for line in sby_lines("--dumpcfg", str(sby_file), *([task] if task else [])):
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif section == "options" and line.split()[:1] in (["mode"], ["depth"]):
            key, value = line.split(None, 1)
            settings[key] = value
        elif section == "engines" and line and settings["engine"] == "?":
            settings["engine"] = line
    return settings


def describe(settings):
    """Describe what a passing task shows."""
    mode, depth, engine = settings["mode"], settings["depth"], settings["engine"]
    if mode == "prove" and engine.startswith("abc pdr"):
        return f"prove, unbounded ({engine})"
    if mode == "prove":
        return f"prove, k-induction depth {depth} ({engine})"
    if mode == "bmc":
        return f"bmc, depth {depth} ({engine})"
    return f"{mode}, depth {depth} ({engine})"


def expected_length(settings):
    """Rank a task by how long its kind of proof usually runs, longest first."""
    mode, engine = settings["mode"], settings["engine"]
    depth = int(settings["depth"]) if settings["depth"].isdigit() else 0
    if mode == "prove" and engine.startswith("abc pdr"):
        return (0, 0)
    return ({"prove": 1, "bmc": 2, "cover": 3}.get(mode, 1), -depth)


def run_task(sby_file, task, settings, out, timeout):
    """Run one task and return whether it passed."""
    name = sby_file.relative_to(REPO).with_suffix("").as_posix().replace("/", "_")
    workdir = out / (f"{name}_{task}" if task else name)
    label = f"{sby_file.relative_to(REPO)} {task or '(single task)'}"
    say(f"run   {label}: {describe(settings)}")
    started = time.monotonic()
    workdir.parent.mkdir(parents=True, exist_ok=True)
    log = workdir.parent / f"{workdir.name}.log"
    command = ["sby", "-f", "-d", str(workdir), str(sby_file), *([task] if task else [])]
    with open(log, "w") as handle:
        # Give sby its own process group, since a time-out must also stop the
        # solvers it started, which otherwise run on after the check
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=REPO,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
            status_file = workdir / "status"
            status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = "TIMEOUT"
    seconds = time.monotonic() - started
    passed = status == "PASS"
    say(f"{'ok' if passed else 'FAIL':5} {label}: {status}, {describe(settings)}, {seconds:.0f} s")
    if not passed:
        say(f"        log {log.relative_to(REPO) if log.is_relative_to(REPO) else log}")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", default=str(REPO / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds a task")
    args = parser.parse_args()

    files = sorted((REPO / "formal").glob("**/*.sby"))
    if not files:
        say("no proof found under formal/: the proofs cannot run")
        say("0 passed, 1 failed")
        return 1
    runs = []
    for sby_file in files:
        tasks = sby_lines("--dumptasks", str(sby_file))
        runs += [(sby_file, task) for task in tasks] or [(sby_file, "")]

    # Start the unbounded and the deepest proofs first, so that the longest
    # task does not begin last and hold the check open on one core
    runs = [(sby_file, task, task_settings(sby_file, task)) for sby_file, task in runs]
    runs.sort(key=lambda run: expected_length(run[2]))

    out = Path(args.out).resolve()
    say(f"{len(runs)} proof tasks from {len(files)} files, {args.jobs} at a time")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda run: run_task(*run, out, args.timeout), runs))

    passed = sum(results)
    failed = len(results) - passed
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
