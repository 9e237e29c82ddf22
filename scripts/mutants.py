#!/usr/bin/env python3
# Mutation draw and run
"""Draw one-line mutants of RTL units and check that the tests kill them.

draw: picks lines with shuf, seeded by a committed file, half in control
logic and half in the datapath, applies one operator of a fixed list to each,
and writes the rows into the table of the mutants document.

run: for each row, copies rtl/ to build/mutants/<id>/, applies the one-line
change, checks that the copy builds, runs the row's test on it and records
killed, survived or no-build in the table. A build error or a wall-clock
time-out is no kill; a failed test, the cycle watchdog included, is.
"""

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import filelist  # noqa: E402

COLUMNS = ["ID", "Unit", "File", "Line", "Original", "Mutant", "Test", "Result"]
CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority|else)\b|state|valid|ready|_en\b|_en_|enable|start|last|stall|flush|busy|full|empty|sel"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|\*|/\*)|\b(logic|wire|localparam|parameter|input|output|import|typedef|module|endmodule|function|"
    r"assert|assume|cover|property|genvar|for)\b"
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


def candidates(path):
    """Return the control and datapath lines of a file that a mutation fits."""
    control, datapath = [], []
    in_always = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if re.search(r"\balways_(ff|comb|latch)\b", line):
            in_always = True
        elif re.match(r"^\s*(assign|endmodule)\b", line) or re.match(r"^  \w+\s+\w+\s*\($", line):
            in_always = False
        if SKIP_LINE.search(line) or "``" in line or not mutations(line):
            continue
        (control if is_control(line, in_always) else datapath).append(number)
    return control, datapath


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


def write_table(path, rows):
    """Replace the list-table of the document with the rows."""
    text = path.read_text()
    start = text.index(".. list-table::")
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
    start = text.index(".. list-table::")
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
    rows = []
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
            more_control, more_datapath = candidates(REPO / name)
            control += [f"{name}:{n}" for n in more_control]
            datapath += [f"{name}:{n}" for n in more_datapath]
        half = per_unit // 2
        picked = shuffle(control, half, args.seed_file) + shuffle(datapath, per_unit - half, args.seed_file)
        print(f"draw  {unit}: {len(control)} control and {len(datapath)} datapath lines, {len(picked)} picked")
        for place in picked:
            name, number = place.rsplit(":", 1)
            line = (REPO / name).read_text().splitlines()[int(number) - 1]
            choices = mutations(line)
            operator, new = choices[(len(rows) + int(number)) % len(choices)]
            rows.append(
                {
                    "ID": f"M{len(rows) + 1:02d}",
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
    print(f"draw  {len(rows)} rows written to {args.table}")
    return 0


# Run
def builds(root, log):
    """Check with Verilator that the copy still parses and elaborates."""
    sources = root / "check.f"
    options, files = filelist.read_list(root, "rtl/sim/fsy_sim_models.f")
    more_options, more_files = filelist.read_list(root, "rtl/fsy_large.f")
    filelist.write_list(options + more_options, files + more_files, sources)
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTITOP",
               "-f", str(sources)]
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode == 0


def run_test(command, test, root, timeout, log):
    """Run one test module on an RTL copy; return passed, failed or timeout."""
    full = command + [f"TESTS={test}", f"RTL_ROOT={root}", f"BUILD_DIR={root / 'build'}",
                      "BUILD=large", f"TIMEOUT={timeout}"]
    with open(log, "w") as handle:
        code = subprocess.run(full, stdout=handle, stderr=subprocess.STDOUT, cwd=REPO,
                              stdin=subprocess.DEVNULL).returncode
    text = Path(log).read_text(errors="replace")
    if "time-out after" in text:
        return "timeout"
    if "no results file" in text:
        return "no-results"
    return "passed" if code == 0 else "failed"


def run(args):
    table = Path(args.table)
    rows = read_table(table)
    if args.units:
        chosen = [r for r in rows if r["Unit"] in args.units]
    else:
        chosen = rows
    if not chosen:
        print("mutants: no rows to run")
        return 1
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Check each test on the unchanged RTL
    baseline = {}
    for test in sorted({r["Test"] for r in chosen}):
        root = out / "baseline"
        shutil.rmtree(root, ignore_errors=True)
        shutil.copytree(REPO / "rtl", root / "rtl")
        baseline[test] = run_test(args.command, test, root, args.timeout, out / f"baseline_{test}.log")
        print(f"base  {test}: {baseline[test]}")

    for row in chosen:
        root = out / row["ID"]
        shutil.rmtree(root, ignore_errors=True)
        shutil.copytree(REPO / "rtl", root / "rtl")
        target = root / row["File"]
        lines = target.read_text().splitlines(keepends=True)
        number = int(row["Line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["Original"]:
            row["Result"] = "stale"
        elif baseline[row["Test"]] != "passed":
            row["Result"] = "test fails unmutated"
        else:
            indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
            lines[number] = indent + row["Mutant"] + "\n"
            target.write_text("".join(lines))
            if not builds(root, root / "build.log"):
                row["Result"] = "no-build"
            else:
                outcome = run_test(args.command, row["Test"], root, args.timeout, root / "test.log")
                row["Result"] = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
        print(f"run   {row['ID']} {row['Unit']} {row['File']}:{row['Line']} {row['Result']}")

    write_table(table, rows)
    killed = sum(r["Result"] == "killed" for r in chosen)
    print(f"{killed} killed, {len(chosen) - killed} not killed")
    return 0 if killed == len(chosen) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command_name", required=True)

    draw_parser = commands.add_parser("draw", help="draw the mutants into the table")
    draw_parser.add_argument("units", nargs="+", help="UNIT:TEST:FILE[,FILE], files relative to the repository")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed-file", default=str(REPO / "scripts" / "mutants.seed"))
    draw_parser.add_argument("--table", default=str(REPO / "doc" / "mutants.rst"))

    run_parser = commands.add_parser("run", help="run the table's mutants")
    run_parser.add_argument("--table", default=str(REPO / "doc" / "mutants.rst"))
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--out", default=str(REPO / "build" / "mutants"))
    run_parser.add_argument("command", nargs="+", help="test command, such as: make test")

    args = parser.parse_args()
    return draw(args) if args.command_name == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
