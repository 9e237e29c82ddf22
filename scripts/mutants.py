#!/usr/bin/env python3
# Mutation draw and run
"""Draw one-line mutants of RTL units and check that the tests kill them.

draw: picks lines with shuf, seeded by a committed file, half in control
logic and half in the datapath, applies one operator of a fixed list to each,
and writes the rows into the table of the mutants document.

run: for each row, copies the committed rtl/ to build/mutants/<id>/, finds
the row's original text at or nearest its line, applies the one-line change,
runs the row's test on it and records killed, survived, no-build or line gone
in the table. A copy on which the simulator starts no test does not build. A
build error or a wall-clock time-out is no kill; a failed test, the cycle
watchdog included, is. A test written module::name[,name] runs only those
test functions of the module, and every run stops at its first failure.

equiv: tries to prove one row's mutant equal to its original module with eqy
and marks the row equivalent when it succeeds. A run keeps that mark while
the row's line exists, and counts the row as settled. A row marked waived
in the table is kept in the same way; at most two may be.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import filelist  # noqa: E402

COLUMNS = ["ID", "Unit", "File", "Line", "Original", "Mutant", "Test", "Result"]
# Results that a run keeps without a simulation while the row's line exists
SETTLED = ("equivalent", "waived")
MAX_WAIVED = 2
CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority|else)\b|state|valid|ready|_en\b|_en_|enable|start|last|stall|flush|busy|full|empty|\bsel_|_sel\b|"
    r"<= 1'b[01];"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|\*|/\*)|\b(logic|wire|localparam|parameter|input|output|import|typedef|module|endmodule|function|"
    r"assert|assume|cover|property|genvar|for|rst_ni)\b"
)


# Operators
# Each takes a line and returns the mutated line, or None where it does not apply.
def swap(old, new):
    pattern = re.compile(re.escape(old))

    def apply(line):
        return pattern.sub(new, line, count=1) if pattern.search(line) else None

    return apply


def compare_in_condition(old, new):
    pattern = re.compile(r"(?<![<>=!])" + re.escape(old) + r"(?![<>=])")

    def apply(line):
        start = line.find("if (")
        if start < 0:
            return None
        head, condition = line[: start + 4], line[start + 4:]
        if not pattern.search(condition):
            return None
        return head + pattern.sub(new, condition, count=1)

    return apply


def spaced(old, new):
    pattern = re.compile(r"(?<=\s)" + re.escape(old) + r"(?=\s)")

    def apply(line):
        if old in ("<", ">") and "if (" not in line and "assign" not in line and "?" not in line:
            return None
        return pattern.sub(new, line, count=1) if pattern.search(line) else None

    return apply


def invert_condition(line):
    match = re.search(r"\bif \((.*)\)(\s*begin)?\s*$", line)
    if not match:
        return None
    return line[: match.start(1)] + "!(" + match.group(1) + ")" + line[match.end(1):]


def constant_off_by_one(line):
    match = re.search(r"(\d+)'d(\d+)", line)
    if not match:
        return None
    width, value = int(match.group(1)), int(match.group(2))
    changed = value + 1 if value + 1 < (1 << width) else value - 1
    return line[: match.start()] + f"{width}'d{changed}" + line[match.end():]


def reset_value_bit(line):
    match = re.search(r"<=\s*'0\s*;", line)
    if match:
        return line[: match.start()] + "<= 1;" + line[match.end():]
    match = re.search(r"<=\s*(\d+)'b([01]+)\s*;", line)
    if match:
        bits = match.group(2)
        flipped = bits[:-1] + ("1" if bits[-1] == "0" else "0")
        return line[: match.start()] + f"<= {match.group(1)}'b{flipped};" + line[match.end():]
    return None


OPERATORS = [
    ("== to !=", swap(" == ", " != ")),
    ("!= to ==", swap(" != ", " == ")),
    ("< to <=", compare_in_condition(" < ", " <= ")),
    ("<= to <", compare_in_condition(" <= ", " < ")),
    ("> to >=", spaced(">", ">=")),
    ("+ to -", spaced("+", "-")),
    ("- to +", spaced("-", "+")),
    ("& to |", spaced("&", "|")),
    ("| to &", spaced("|", "&")),
    ("&& to ||", spaced("&&", "||")),
    ("|| to &&", spaced("||", "&&")),
    ("^ to &", spaced("^", "&")),
    ("invert condition", invert_condition),
    ("constant off by one", constant_off_by_one),
    ("reset value bit", reset_value_bit),
    ("drop inversion", swap("~", "")),
]


def mutations(line):
    """Return the (name, new line) pairs that the operators give for a line."""
    found = []
    for name, operator in OPERATORS:
        new = operator(line)
        if new is not None and new != line:
            found.append((name, new))
    return found


def is_control(line, in_always):
    if CONTROL_WORDS.search(line):
        return True
    return not in_always and line.lstrip().startswith("assign") and bool(CONTROL_WORDS.search(line.split("=")[0]))


def committed_text(name):
    """Return the text of a file as committed at HEAD."""
    return subprocess.run(["git", "show", f"HEAD:{name}"], cwd=REPO, capture_output=True, text=True,
                          check=True).stdout


def candidates(name):
    """Return the control and datapath lines of a file that a mutation fits."""
    control, datapath = [], []
    in_always = False
    macro_depth = 0
    reset_indent = None
    for number, line in enumerate(committed_text(name).splitlines(), start=1):
        # Track the reset branch by its indent, which the formatter keeps
        indent = len(line) - len(line.lstrip())
        if re.search(r"\bif \(!rst_ni\)", line):
            reset_indent = indent
            continue
        if reset_indent is not None and indent <= reset_indent and line.strip().startswith("end"):
            reset_indent = None

        # Skip the continuation lines of assertion macros
        if macro_depth > 0 or line.lstrip().startswith("`"):
            macro_depth = max(0, macro_depth + line.count("(") - line.count(")"))
            continue
        if re.search(r"\balways_(ff|comb|latch)\b", line):
            in_always = True
        elif re.match(r"^\s*(assign|endmodule)\b", line) or re.match(r"^  \w+\s+\w+\s*\($", line):
            in_always = False
        if SKIP_LINE.search(line) or "``" in line or not mutations(line):
            continue
        # Draw reset values of control state only: a data register's reset
        # value is a don't-care while its valid bit is low
        if reset_indent is not None and not is_control(line, in_always):
            continue
        (control if is_control(line, in_always) else datapath).append(number)
    return control, datapath


def changed_lines(name, since):
    """Return the line numbers of a file that differ at HEAD from commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "HEAD", "--", name], cwd=REPO, capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def shuffle(items, count, seed_file):
    """Pick count items with shuf, seeded by the committed file."""
    if not items or count <= 0:
        return []
    text = "\n".join(items) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}", "-n", str(count)],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[:-1]


# Table
def cell(text):
    return f"``{text}``" if text else ""


def table_start(text):
    """Return where the list-table of the rows, the one headed ID, begins."""
    match = re.search(r"^\.\. list-table::\n(   :.*\n)*\n   \* - ID$", text, re.M)
    if not match:
        raise SystemExit("mutants: the document holds no table headed ID")
    return match.start()


def write_table(path, rows):
    """Replace the list-table of the document with the rows."""
    text = path.read_text()
    start = table_start(text)
    end = text.find("\n\n", text.find("   * - ", start))
    body = ["   * - " + "\n     - ".join(COLUMNS)]
    for row in rows:
        cells = [row["ID"], row["Unit"], cell(row["File"]), row["Line"], cell(row["Original"]),
                 cell(row["Mutant"]), cell(row["Test"]), row["Result"]]
        body.append("\n".join(line.rstrip() for line in ("   * - " + "\n     - ".join(str(c) for c in cells)).splitlines()))
    head = text[:start] + ".. list-table::\n   :header-rows: 1\n\n"
    tail = text[end:] if end >= 0 else "\n"
    path.write_text(head + "\n".join(body) + tail)


def read_table(path):
    """Return the rows of the document's list-table."""
    text = path.read_text()
    start = table_start(text)
    rows, current = [], None
    for line in text[start:].splitlines()[1:]:
        if line.startswith("   * - "):
            current = [line[7:]]
            rows.append(current)
        elif line.rstrip() == "     -" and current is not None:
            current.append("")
        elif line.startswith("     - ") and current is not None:
            current.append(line[7:])
        elif line.strip() and not line.startswith("   :") and current is not None:
            break
    result = []
    for values in rows[1:]:
        values = [v.strip().removeprefix("``").removesuffix("``") for v in values]
        values += [""] * (len(COLUMNS) - len(values))
        result.append(dict(zip(COLUMNS, values)))
    return result


# Draw
def draw(args):
    """Add rows to the table; rows already drawn stay and their lines are not drawn again."""
    rows = read_table(Path(args.table))
    taken = {(r["File"], r["Original"]) for r in rows}
    specs = []
    for spec in args.units:
        try:
            unit, test, files = spec.split(":", 2)
        except ValueError:
            raise SystemExit(f"mutants: unit {spec!r} is not UNIT:TEST:FILE[,FILE]")
        specs.append((unit, test, files.split(",")))
    per_unit = max(1, args.count // len(specs))
    for unit, test, files in specs:
        control, datapath = [], []
        for name in files:
            lines = committed_text(name).splitlines()
            more_control, more_datapath = candidates(name)
            if args.since:
                fresh = changed_lines(name, args.since)
                more_control = [n for n in more_control if n in fresh]
                more_datapath = [n for n in more_datapath if n in fresh]
            control += [f"{name}:{n}" for n in more_control if (name, lines[n - 1].strip()) not in taken]
            datapath += [f"{name}:{n}" for n in more_datapath if (name, lines[n - 1].strip()) not in taken]
        half = per_unit // 2
        picked = shuffle(control, half, args.seed_file) + shuffle(datapath, per_unit - half, args.seed_file)
        print(f"draw  {unit}: {len(control)} control and {len(datapath)} datapath lines, {len(picked)} picked")
        for place in picked:
            name, number = place.rsplit(":", 1)
            line = committed_text(name).splitlines()[int(number) - 1]
            choices = mutations(line)
            operator, new = choices[(len(rows) + int(number)) % len(choices)]
            rows.append(
                {
                    "ID": f"M{max([int(r['ID'][1:]) for r in rows], default=0) + 1:02d}",
                    "Unit": unit,
                    "File": name,
                    "Line": number,
                    "Original": line.strip(),
                    "Mutant": new.strip(),
                    "Test": test,
                    "Result": "",
                }
            )
            print(f"      {rows[-1]['ID']} {name}:{number} {operator}")
    write_table(Path(args.table), rows)
    print(f"draw  the table holds {len(rows)} rows")
    return 0


# Run
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def copy_rtl(root, commit):
    """Copy the rtl/ folder of a commit to root."""
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", commit, "rtl"], cwd=REPO, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(root)], input=archive.stdout, check=True)


def find_line(lines, original, number):
    """Return the index of the line holding original nearest to number, or None."""
    places = [i for i, line in enumerate(lines) if line.strip() == original]
    return min(places, key=lambda i: abs(i - number)) if places else None


def run_test(command, test, root, timeout, log):
    """Run one test module, or some tests of it, on an RTL copy.

    Returns passed, failed, timeout or no-start, and the CPU seconds of the
    run. A run that writes no results after its first test started was
    stopped by the simulator, which counts as a failure.
    """
    module, _, names = test.partition("::")
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if names:
        choice = "|".join(re.escape(name.strip()) for name in names.split(","))
        env["COCOTB_TEST_FILTER"] = rf"\.({choice})$"

    # Stop at the first failure, since one failure kills the row
    env["COCOTB_MAX_FAILURES"] = "1"
    full = command + [f"TESTS={module}", f"RTL_ROOT={root}", f"BUILD_DIR={root / 'build'}",
                      "BUILD=large", "JOBS=1", f"TIMEOUT={timeout}"]
    with open(log, "w") as handle:
        process = subprocess.Popen(full, stdout=handle, stderr=subprocess.STDOUT, cwd=REPO,
                                   stdin=subprocess.DEVNULL, env=env)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = code = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    text = Path(log).read_text(errors="replace")
    if "time-out after" in text:
        return "timeout", cpu
    if code == 0:
        return "passed", cpu
    started = list((root / "build").glob("test/*/large/*/run.log"))
    if not any("cocotb.regression" in p.read_text(errors="replace") and " running " in
               p.read_text(errors="replace") for p in started):
        return "no-start", cpu
    return "failed", cpu


def run_row(row, args, baseline, out):
    """Apply one row to its own copy and run its test; return the result."""
    started = time.monotonic()
    cpu = 0.0
    root = out / row["ID"]
    copy_rtl(root, args.commit)
    target = root / row["File"]
    lines = target.read_text().splitlines(keepends=True) if target.is_file() else []
    index = find_line(lines, row["Original"], int(row["Line"]) - 1)
    if index is None:
        result = "line gone"
    elif row["Result"] in SETTLED:
        result = row["Result"]
    elif baseline[row["Test"]] != "passed":
        result = "test fails unmutated"
    else:
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["Mutant"] + "\n"
        target.write_text("".join(lines))
        outcome, cpu = run_test(args.command, row["Test"], root, args.timeout, root / "test.log")
        result = {"failed": "killed", "passed": "survived", "no-start": "no-build"}.get(outcome, outcome)
    moved = "" if index is None or index == int(row["Line"]) - 1 else f" (now line {index + 1})"
    say(f"run   {row['ID']} {row['Unit']} {row['File']}:{row['Line']}{moved} {result}, "
        f"{time.monotonic() - started:.0f} s, cpu {cpu:.0f} s")
    return result, cpu


def run(args):
    table = Path(args.table)
    rows = read_table(table)
    units = {u for text in args.units for u in text.split(",") if u}
    chosen = [r for r in rows if r["Unit"] in units] if units else rows
    unknown = units - {r["Unit"] for r in rows}
    if unknown:
        print(f"mutants: no rows for {', '.join(sorted(unknown))}")
        return 1
    if not chosen:
        print("mutants: no rows to run")
        return 1
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    jobs = max(1, args.jobs)
    args.commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=REPO, capture_output=True, text=True,
                                 check=True).stdout.strip()
    print(f"mutants: {len(chosen)} rows on the RTL of commit {args.commit[:12]}, {jobs} at a time")

    # Check each test on the unchanged RTL
    def check(test):
        root = out / ("baseline_" + re.sub(r"\W", "_", test))
        copy_rtl(root, args.commit)
        result, cpu = run_test(args.command, test, root, args.timeout, root / "test.log")
        say(f"base  {test}: {result}, cpu {cpu:.0f} s")
        return test, result, cpu

    # Queue a test's rows as soon as its check ends, so that no core waits for
    # the slowest check. Checks of the tests with the most rows go first.
    rows_of = {}
    for row in chosen:
        rows_of.setdefault(row["Test"] if row["Result"] not in SETTLED else None, []).append(row)
    tests = sorted((t for t in rows_of if t is not None), key=lambda t: (-len(rows_of[t]), t))
    baseline = {}
    row_futures = {}
    queue_lock = threading.Lock()

    def check_and_queue(test):
        test, result, cpu = check(test)
        baseline[test] = result
        with queue_lock:
            for row in rows_of[test]:
                row_futures[row["ID"]] = pool.submit(run_row, row, args, baseline, out)
        return cpu

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        with queue_lock:
            for row in rows_of.get(None, []):
                row_futures[row["ID"]] = pool.submit(run_row, row, args, baseline, out)
        checks = [pool.submit(check_and_queue, test) for test in tests]
        cpu = sum(future.result() for future in checks)
        ran = [row_futures[row["ID"]].result() for row in chosen]
    results = [result for result, _ in ran]
    cpu += sum(seconds for _, seconds in ran)
    # Write the results into the table as it stands now
    found = dict(zip((r["ID"] for r in chosen), results))
    rows = read_table(table)
    for row in rows:
        row["Result"] = found.get(row["ID"], row["Result"])
    write_table(table, rows)
    killed = sum(r == "killed" for r in results)
    settled = sum(r in SETTLED for r in results)
    waived = sum(row["Result"] == "waived" for row in rows)
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows are waived, at most {MAX_WAIVED} may be")
    for name in ("waived", "survived", "no-build", "line gone", "timeout", "test fails unmutated"):
        count = sum(r == name for r in results)
        if count:
            print(f"mutants: {count} {name}")
    print(f"mutants: {killed} of {len(chosen)} killed and {settled} proved equivalent or waived in "
          f"{time.monotonic() - started:.0f} s, cpu {cpu:.0f} s")
    return 0 if killed + settled == len(chosen) and waived <= MAX_WAIVED else 1


# Equivalence
def equiv(args):
    """Try to prove one row's mutant equal to its original module with eqy."""
    rows = {r["ID"]: r for r in read_table(Path(args.table))}
    if args.id not in rows:
        print(f"mutants: no row {args.id}")
        return 1
    row = rows[args.id]
    commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=REPO, capture_output=True, text=True,
                            check=True).stdout.strip()
    folder = (Path(args.out) / f"equiv_{row['ID']}").resolve()
    copy_rtl(folder, commit)
    gold = folder / row["File"]
    lines = gold.read_text().splitlines(keepends=True)
    index = find_line(lines, row["Original"], int(row["Line"]) - 1)
    if index is None:
        print(f"equiv {row['ID']}: line gone")
        return 1

    # Write the mutated module beside the copy
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["Mutant"] + "\n"
    gate = folder / "gate" / gold.name
    gate.parent.mkdir()
    gate.write_text("".join(lines))

    # Read the packages and the module on each side, with every other module of the build and the RAM
    # models as black boxes, which both sides share
    _, files = filelist.read_list(folder, "rtl/fsy_large.f")
    packages = " ".join(str(f) for f in files if str(f).endswith("_pkg.sv"))
    top = gold.stem
    others = [f for f in list(files) + sorted((folder / "rtl" / "sim").glob("*.sv"))
              if not str(f).endswith("_pkg.sv") and Path(f).stem != top]
    library = " ".join(str(f) for f in others)
    boxes = " ".join(f"--blackboxed-module {Path(f).stem}" for f in others)
    sides = []
    for side, path in (("gold", gold), ("gate", gate)):
        sides.append(f"[{side}]\nread_slang -D SYNTHESIS -I {folder / 'rtl'} {packages} {library} {path} "
                     f"--top {top} {boxes}\nprep -top {top}\n")
    config = folder / f"{row['ID']}.eqy"
    # Prove the partitions with the SMT solver, since the plain SAT strategy
    # takes minutes on each large unchanged partition
    config.write_text("\n".join(sides) + "\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    shown = folder.relative_to(REPO) if folder.is_relative_to(REPO) else folder
    print(f"equiv {row['ID']}: {top}, line {index + 1}, proof in {shown}")
    code = subprocess.run(["eqy", "-f", str(config), "-d", str(folder / "work"), "-j", str(args.jobs)],
                          cwd=folder, stdout=subprocess.DEVNULL).returncode
    print(f"equiv {row['ID']}: {'equivalent' if code == 0 else 'not proved'}")
    if code == 0:
        row["Result"] = "equivalent"
        write_table(Path(args.table), list(rows.values()))
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command_name", required=True)

    draw_parser = commands.add_parser("draw", help="draw the mutants into the table")
    draw_parser.add_argument("units", nargs="+", help="UNIT:TEST:FILE[,FILE], files relative to the repository")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--since", help="draw only lines new or changed since this commit")
    draw_parser.add_argument("--seed-file", default=str(REPO / "scripts" / "mutants.seed"))
    draw_parser.add_argument("--table", default=str(REPO / "doc" / "mutants.rst"))

    run_parser = commands.add_parser("run", help="run the table's mutants")
    run_parser.add_argument("--table", default=str(REPO / "doc" / "mutants.rst"))
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--out", default=str(REPO / "build" / "mutants"))
    run_parser.add_argument("--jobs", type=int, default=4, help="rows run at a time")
    run_parser.add_argument("command", nargs="+", help="test command, such as: make test")

    equiv_parser = commands.add_parser("equiv", help="prove a row's mutant equivalent with eqy")
    equiv_parser.add_argument("id", help="row ID, such as M14")
    equiv_parser.add_argument("--table", default=str(REPO / "doc" / "mutants.rst"))
    equiv_parser.add_argument("--out", default=str(REPO / "build" / "mutants"))
    equiv_parser.add_argument("--jobs", type=int, default=4)

    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv}[args.command_name](args)


if __name__ == "__main__":
    sys.exit(main())
