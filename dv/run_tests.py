#!/usr/bin/env python3
# Test runner
"""Run the cocotb test modules on the simulator or on Verilator.

Top-level modules are dv/tests/test_*.py with the toplevel fsy_top. Unit
modules are dv/unit/<unit>/test_*.py; the file dv/unit/<unit>/toplevel names
their toplevel, and SystemVerilog files in that folder join the sources. A
module runs on the large build; a module-level ``BUILDS = ["large", "small"]``
adds the small build, and ``TOPLEVEL = "name"`` overrides the toplevel.
A module that sets ``GATE_LEVEL = True`` runs only with ``--netlist``, on that
netlist with the cells' simulation models in place of the build's RTL.
``--tests module::first,second`` runs only those test functions of a module,
in one simulation.

Each run reads the cocotb results file. A run fails when a test failed, when
the simulator exited with an error or a failed assertion, and when it wrote
no results. A test marked ``expect_fail=True`` counts as passed while it
fails and as failed when it passes, as cocotb records it, and the summary says
how many of the passed tests failed as expected. The property checks in
formal/<unit>/*_checks.sv, which bind themselves to their unit, join every
run. The last line printed is ``N passed, N failed``.
"""

import argparse
import ast
import concurrent.futures
import functools
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import filelist  # noqa: E402

BUILD_LISTS = {"large": "rtl/fsy_large.f", "small": "rtl/fsy_small.f"}
MODEL_LIST = "rtl/sim/fsy_sim_models.f"
CHECKS = REPO / "formal"
TOP_TESTS = REPO / "dv" / "tests"
UNIT_TESTS = REPO / "dv" / "unit"
SIM_ERROR = re.compile(r"^\s*(\[\d+\]\s*)?(ERROR:|%Error|FATAL:|%Fatal)", re.M)
PUBLIC_ACCESS = """`verilator_config
public_flat_rw -module "*" -var "mem"
public_flat_rw -module "{top}" -var "*_i"
public_flat_rw -module "{top}" -var "*_ni"
public_flat_rd -module "{top}" -var "*_o"
public_flat_rd -module "fsy_aligner" -var "close_o"
public_flat_rd -module "fsy_aligner" -var "handover_o"
"""
EXPECTED_FAIL = re.compile(r"cocotb\.regression\s+\S+?\.(\w+) (?:passed|xfailed): (?:failed|errored) as expected")
UNEXPECTED_PASS = "passed but we expected a failure"

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


@dataclass
class Module:
    name: str
    folder: Path
    toplevel: str
    builds: list
    extra_sources: list = field(default_factory=list)
    gate_level: bool = False

    @property
    def label(self):
        if self.folder == TOP_TESTS:
            return self.name
        return f"{self.folder.name}.{self.name}"


@dataclass
class Outcome:
    label: str
    build: str
    passed: int = 0
    failed: int = 0
    expected_failures: int = 0
    cpu: float = 0.0
    notes: list = field(default_factory=list)


def module_constants(path):
    """Return the module-level constants TOPLEVEL, BUILDS and GATE_LEVEL of a test file."""
    constants = {}
    tree = ast.parse(path.read_text(), filename=str(path))
    for node in tree.body:
        if isinstance(node, ast.Assign) and len(node.targets) == 1:
            target = node.targets[0]
            if isinstance(target, ast.Name) and target.id in ("TOPLEVEL", "BUILDS", "GATE_LEVEL"):
                constants[target.id] = ast.literal_eval(node.value)
    return constants


def discover():
    """Find every test module and its toplevel and builds."""
    modules = []
    for path in sorted(TOP_TESTS.glob("test_*.py")):
        constants = module_constants(path)
        modules.append(
            Module(
                name=path.stem,
                folder=path.parent,
                toplevel=constants.get("TOPLEVEL", "fsy_top"),
                builds=list(constants.get("BUILDS", ["large"])),
                gate_level=bool(constants.get("GATE_LEVEL", False)),
            )
        )
    for folder in sorted(p for p in UNIT_TESTS.glob("*") if p.is_dir()):
        tests = sorted(folder.glob("test_*.py"))
        if not tests:
            continue
        toplevel_file = folder / "toplevel"
        default_top = toplevel_file.read_text().split()[0] if toplevel_file.is_file() else None
        extra = sorted(folder.glob("*.sv"))
        for path in tests:
            constants = module_constants(path)
            toplevel = constants.get("TOPLEVEL", default_top)
            if toplevel is None:
                raise SystemExit(f"run_tests: {folder.name}: no toplevel file and no TOPLEVEL in {path.name}")
            modules.append(
                Module(
                    name=path.stem,
                    folder=folder,
                    toplevel=toplevel,
                    builds=list(constants.get("BUILDS", ["large"])),
                    extra_sources=extra,
                )
            )
    return modules


def select(modules, wanted, build, netlist=None):
    """Return the (module, build) runs that the options ask for.

    Gate-level modules run only on a netlist, and only they do.
    """
    modules = [m for m in modules if m.gate_level == bool(netlist)]
    if wanted:
        names = set(wanted)
        chosen = [
            m
            for m in modules
            if {m.name, m.name.removeprefix("test_"), m.label, m.folder.name} & names
        ]
        unknown = names - {n for m in chosen for n in (m.name, m.name.removeprefix("test_"), m.label, m.folder.name)}
        if unknown:
            raise SystemExit(f"run_tests: no test module named {', '.join(sorted(unknown))}")
    else:
        chosen = modules
    runs = []
    for module in chosen:
        for name in ("large", "small"):
            if name in module.builds and build in ("all", name):
                runs.append((module, name))
    return runs


def parse_tests(text):
    """Return the wanted modules, each with its chosen test functions or None for all.

    A word names a module, or some of its tests as module::first,second.
    Words are separated by spaces, and module names also by commas.
    """
    wanted = {}
    for word in text.split():
        if "::" in word:
            module, _, names = word.partition("::")
            if module not in wanted or wanted[module] is not None:
                wanted[module] = (wanted.get(module) or []) + [n for n in names.split(",") if n]
        else:
            for module in filter(None, word.split(",")):
                wanted[module] = None
    return wanted


def chosen_tests(module, wanted):
    """Return the test functions to run of a module, or None for all of them."""
    aliases = {module.name, module.name.removeprefix("test_"), module.label, module.folder.name}
    names = [wanted[alias] for alias in aliases if alias in wanted]
    if not names or any(n is None for n in names):
        return None
    return sorted({n for group in names for n in group})


@functools.cache
def cocotb_config(option):
    """Return one answer of cocotb's configuration tool."""
    return subprocess.check_output([sys.executable, "-m", "cocotb_tools.config", option], text=True).strip()


def cocotb_env(module, build, results, seed, rtl_root):
    """Return the environment of one cocotb run."""
    libpython = cocotb_config("--libpython")
    entry = cocotb_config("--pygpi-entry-point")
    python_path = [str(module.folder), str(REPO / "dv" / "tb"), str(REPO / "dv" / "model"), str(REPO / "dv")]
    if os.environ.get("PYTHONPATH"):
        python_path.append(os.environ["PYTHONPATH"])
    env = dict(os.environ)
    env.update(
        COCOTB_TEST_MODULES=module.name,
        COCOTB_TOPLEVEL=module.toplevel,
        COCOTB_RESULTS_FILE=str(results),
        COCOTB_RANDOM_SEED=str(seed),
        PYGPI_PYTHON_BIN=sys.executable,
        GPI_USERS=f"{libpython};{entry}",
        PYTHONPATH=os.pathsep.join(python_path),
        FSY_BUILD=build,
        FSY_RTL_ROOT=str(rtl_root),
    )
    return env


def write_sources(module, build, folder, rtl_root, netlist=None, cell_models=()):
    """Write the expanded source list of one run and return its path."""
    options, sources = filelist.read_list(rtl_root, MODEL_LIST)
    if netlist:
        path = folder / "sources.f"
        cells = [Path(c).resolve() for c in cell_models]
        filelist.write_list(options, cells + sources + [Path(netlist).resolve()], path)
        return path
    build_options, build_sources = filelist.read_list(rtl_root, BUILD_LISTS[build])
    checks = sorted(CHECKS.glob("*/*_checks.sv"))
    path = folder / "sources.f"
    filelist.write_list(options + build_options, sources + build_sources + checks + module.extra_sources, path)
    return path


def read_results(results, outcome, log):
    """Count the passed and failed tests of a cocotb results file.

    The results file records a test that failed as expected like a passed
    one, so the log names the expected failures.
    """
    if not results.is_file():
        outcome.failed += 1
        outcome.notes.append("no results file")
        return
    try:
        cases = ElementTree.parse(results).getroot().iter("testcase")
    except ElementTree.ParseError as error:
        outcome.failed += 1
        outcome.notes.append(f"unreadable results file ({error})")
        return
    expected = set(EXPECTED_FAIL.findall(log.read_text(errors="replace"))) if log.is_file() else set()
    count = 0
    for case in cases:
        count += 1
        name = case.get("name")
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            outcome.failed += 1
            if failure.get("message") == UNEXPECTED_PASS:
                outcome.notes.append(f"{name} FAIL: passed, but it is marked expect_fail")
            else:
                outcome.notes.append(f"{name} FAIL")
        elif case.find("skipped") is not None:
            outcome.notes.append(f"{name} skipped")
        else:
            outcome.passed += 1
            if name in expected:
                outcome.expected_failures += 1
                outcome.notes.append(f"{name} failed as expected")
    if count == 0:
        outcome.failed += 1
        outcome.notes.append("results file holds no test")


def run_logged(command, log, env, timeout, cwd):
    """Run a command into a log file.

    Returns its exit code, or None on time-out, and the CPU seconds (user and
    system) of the command and the children it waited for.
    """
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        handle.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            stdout=handle,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            env=env,
            cwd=cwd,
        )
        expired = threading.Event()

        def stop():
            expired.set()
            process.kill()

        timer = threading.Timer(timeout, stop) if timeout else None
        if timer:
            timer.start()

        # Reap the process here rather than through Popen, to read its CPU time
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
        cpu = usage.ru_utime + usage.ru_stime
        if expired.is_set():
            handle.write(f"run_tests: stopped after {timeout} s\n")
            return None, cpu
        return process.returncode, cpu


class Runner:
    def __init__(self, args):
        self.args = args
        self.out = Path(args.out).resolve() / args.sim
        self.rtl_root = Path(args.rtl_root).resolve()
        self.compile_locks = {}
        self.build_cpu = {}
        self.lock = threading.Lock()

    def run(self, module, build, tests=None):
        folder = self.out / build / module.label
        folder.mkdir(parents=True, exist_ok=True)
        log = folder / "run.log"
        log.write_text("")
        results = folder / "results.xml"
        results.unlink(missing_ok=True)
        outcome = Outcome(module.label, build)
        started = time.monotonic()
        say(f"run   {module.label} [{build}] toplevel {module.toplevel}" + (f", tests {','.join(tests)}" if tests else ""))
        try:
            sources = write_sources(module, build, folder, self.rtl_root, self.args.netlist,
                                    self.args.cell_models.split())
        except filelist.ListError as error:
            outcome.failed += 1
            outcome.notes.append(str(error))
            return self.report(outcome, started, log)
        env = cocotb_env(module, build, results, self.args.seed, self.rtl_root)
        if tests:
            env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(re.escape(name) for name in tests) + r")$"
        if self.args.sim == "verilator":
            binary = self.verilate(module, build, sources)
            if binary is None:
                outcome.failed += 1
                outcome.notes.append("Verilator build failed (see the build log beside the run)")
                return self.report(outcome, started, log)
            command = [binary, f"+verilator+seed+{self.args.seed}", "+verilator+rand+reset+2"]
        else:
            fields = {"files": sources, "top": module.toplevel, "seed": self.args.seed}
            command = shlex.split(self.args.sim_run.format(**fields))
            if self.args.random_start:
                command += shlex.split(self.args.random_start.format(**fields))
        code, outcome.cpu = run_logged(command, log, env, self.args.timeout, folder)
        read_results(results, outcome, log)
        if code is None:
            outcome.failed += 1
            outcome.notes.append(f"time-out after {self.args.timeout} s")
        elif code != 0:
            outcome.failed += 1
            outcome.notes.append(f"simulator exit code {code}")
        elif SIM_ERROR.search(log.read_text(errors="replace")):
            outcome.failed += 1
            outcome.notes.append("simulator reported an error or a failed assertion")
        return self.report(outcome, started, log)

    def verilate(self, module, build, sources):
        """Build one Verilator model per toplevel, build and source set."""
        key_text = module.toplevel + build + sources.read_text() + self.args.verilator_flags + PUBLIC_ACCESS
        digest = hashlib.sha1(key_text.encode())
        # Key the model on the sources' contents, so an edited file rebuilds it
        for line in sources.read_text().splitlines():
            path = Path(line.strip())
            if line.strip() and not line.startswith("+") and path.is_file():
                digest.update(path.read_bytes())
        key = digest.hexdigest()[:12]
        with self.lock:
            lock = self.compile_locks.setdefault(key, threading.Lock())
        folder = self.out / build / f"model_{module.toplevel}_{key}"
        binary = folder / "Vtop"
        with lock:
            if binary.is_file():
                return binary
            folder.mkdir(parents=True, exist_ok=True)
            log = folder / "build.log"
            log.write_text("")
            say(f"build {module.toplevel} [{build}] with Verilator")
            lib_dir = cocotb_config("--lib-dir")
            share = cocotb_config("--share")

            # Open to the testbench only the toplevel's ports and the RAM models'
            # arrays. A signal that VPI may write is evaluated again on every
            # step, so --public-flat-rw made the top-level runs several times slower.
            access = folder / "public.vlt"
            access.write_text(PUBLIC_ACCESS.format(top=module.toplevel))
            command = [
                "verilator", "--cc", "--exe", "--vpi", access,
                "--prefix", "Vtop", "-o", "Vtop", "-Mdir", folder,
                "--assert", "--timing", "--timescale", "1ns/1ps",
                "--x-initial", "unique", "--x-assign", "unique",
                "-Wno-fatal", "-Wno-lint", "-Wno-style",
                "--top-module", module.toplevel,
                "-LDFLAGS", f"-Wl,-rpath,{lib_dir} -L{lib_dir} -lcocotbvpi_verilator",
                *shlex.split(self.args.verilator_flags),
                "-f", sources,
                Path(share) / "lib" / "verilator" / "verilator.cpp",
            ]
            code, self.build_cpu[key] = run_logged(command, log, None, None, folder)
            if code != 0:
                return None
            if not self.share_runtime(folder, log, key):
                return None
            make = ["make", "-C", folder, "-f", "Vtop.mk", f"-j{self.args.build_jobs}"]
            code, cpu = run_logged(make, log, None, None, folder)
            self.build_cpu[key] += cpu
            say(f"built {module.toplevel} [{build}], cpu {self.build_cpu[key]:.0f} s")
            if code != 0:
                return None
            return binary

    def share_runtime(self, folder, log, key):
        """Give a model the Verilator runtime objects that an earlier model built.

        The runtime takes about half a minute of CPU and is the same for every
        model built with the same compile commands. The copies are newer than
        the model's makefile, so make does not build them again.
        """
        (folder / "runtime.mk").write_text("runtime-objects:\n\t@echo $(VK_GLOBAL_OBJS)\n")
        listing = subprocess.run(["make", "-s", "-C", folder, "-f", "Vtop.mk", "-f", "runtime.mk", "runtime-objects"],
                                 capture_output=True, text=True)
        objects = listing.stdout.split()
        if listing.returncode != 0 or not objects:
            with open(log, "a") as handle:
                handle.write(f"run_tests: cannot list the runtime objects\n{listing.stderr}")
            return False
        commands = subprocess.run(["make", "-n", "-B", "-C", folder, "-f", "Vtop.mk", *objects],
                                  capture_output=True, text=True).stdout
        digest = hashlib.sha1(commands.replace(str(folder), "").encode()).hexdigest()[:12]
        shared = self.out / "runtime" / digest
        with self.lock:
            lock = self.compile_locks.setdefault("runtime_" + digest, threading.Lock())
        with lock:
            if (shared / "complete").is_file():
                for name in objects:
                    shutil.copy(shared / name, folder / name)
                say(f"reuse the Verilator runtime {digest} for {folder.name}")
                return True

            # Build the runtime alone first, so that models waiting on it start sooner
            make = ["make", "-C", folder, "-f", "Vtop.mk", f"-j{self.args.build_jobs}", *objects]
            code, cpu = run_logged(make, log, None, None, folder)
            self.build_cpu[key] += cpu
            if code != 0:
                return False
            shared.mkdir(parents=True, exist_ok=True)
            for name in objects:
                shutil.copy(folder / name, shared / name)
            (shared / "complete").write_text("\n".join(objects) + "\n")
            return True

    def report(self, outcome, started, log):
        seconds = time.monotonic() - started
        state = "FAIL" if outcome.failed else "ok"
        say(
            f"{state:5} {outcome.label} [{outcome.build}] "
            f"{outcome.passed} passed, {outcome.failed} failed, {seconds:.0f} s, cpu {outcome.cpu:.0f} s"
        )
        for note in outcome.notes:
            say(f"        {note}")
        if outcome.failed:
            say(f"        log {os.path.relpath(log)}")
        return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--sim", default="verilator", help="simulator name; verilator is built in")
    parser.add_argument("--sim-run", default="", help="simulator command with {files}, {top} and {seed}")
    parser.add_argument("--random-start", default="", help="options for a random initial state")
    parser.add_argument("--build", default="all", choices=["all", "large", "small"])
    parser.add_argument("--tests", default="", help="modules to run by name, or module::test[,test], space separated")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds a module")
    parser.add_argument("--verilator-flags", default="", help="more Verilator build options")
    parser.add_argument("--rtl-root", default=str(REPO), help="root of the rtl/ folder to simulate")
    parser.add_argument("--out", default=str(REPO / "build" / "test"))
    parser.add_argument("--list", action="store_true", help="print the runs and stop")
    parser.add_argument("--netlist", help="gate-level netlist to run the gate-level modules on")
    parser.add_argument("--cell-models", default="", help="simulation models of the netlist's cells")
    args = parser.parse_args()

    if args.sim != "verilator" and not args.sim_run:
        parser.error(f"no command known for the simulator {args.sim!r}")

    wanted = parse_tests(args.tests)
    if args.netlist and not Path(args.netlist).is_file():
        parser.error(f"netlist {args.netlist} is missing")
    runs = select(discover(), wanted, args.build, args.netlist)
    if args.list:
        for module, build in runs:
            tests = chosen_tests(module, wanted)
            print(f"{module.label} [{build}] toplevel {module.toplevel}"
                  + (f", tests {','.join(tests)}" if tests else ""))
        return 0
    if not runs:
        say("no test module to run: the regression cannot run")
        say("0 passed, 1 failed")
        return 1

    say(f"{len(runs)} runs on {args.sim}, seed {args.seed}, {args.jobs} at a time")
    runner = Runner(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda run: runner.run(*run, chosen_tests(run[0], wanted)), runs))

    passed = sum(o.passed for o in outcomes)
    failed = sum(o.failed for o in outcomes)
    expected = sum(o.expected_failures for o in outcomes)
    cpu = sum(o.cpu for o in outcomes) + sum(runner.build_cpu.values())
    say(f"CPU time of the runs and builds: {cpu:.0f} s")
    if expected:
        say(f"{expected} of the passed tests are marked expect_fail and failed as expected")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
