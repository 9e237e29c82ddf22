#!/usr/bin/env python3
# Coverage report
"""Merge the Verilator coverage of a regression and report it for rtl/.

Every coverage.dat under the data folder is merged with verilator_coverage,
which also writes the merged data in lcov form. Line points (DA) and branch
points (BRDA) of the RTL count; the simulation models in rtl/sim/ do not. A
point on an excluded line is left out. The exclusions file holds one entry a
line, a path with an optional line or line range and then the reason:

    rtl/fsy_example.sv:120-124  reason for leaving these lines out

The report fails when line or branch coverage is below the target, when an
exclusion has no reason or matches no point, and when there is no data.
"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
ENTRY = re.compile(r"^(?P<path>\S+?)(?::(?P<first>\d+)(?:-(?P<last>\d+))?)?\s+(?P<reason>\S.*)$")


def read_exclusions(path):
    """Return the exclusions as (file, first, last, text) and any format errors."""
    exclusions = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = ENTRY.match(text)
        if not match:
            errors.append(f"{path.name}:{number}: an exclusion needs a path and a reason")
            continue
        first = int(match["first"]) if match["first"] else 1
        last = int(match["last"]) if match["last"] else (first if match["first"] else 10**9)
        exclusions.append((match["path"], first, last, text))
    return exclusions, errors


def rtl_path(source):
    """Return the repository path of an RTL source, or None for other files."""
    path = Path(source)
    if not path.is_absolute():
        path = (REPO / path).resolve()
    try:
        relative = path.relative_to(REPO).as_posix()
    except ValueError:
        return None
    if not relative.startswith("rtl/") or relative.startswith("rtl/sim/"):
        return None
    return relative


def read_info(path):
    """Return the line and branch hit counts of an lcov file by RTL file and line."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = rtl_path(text[3:])
        elif current is None:
            continue
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] += int(count)
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            branches[current][key] += 0 if count == "-" else int(count)
    return lines, branches


def excluded(exclusions, file, line, used):
    for index, (path, first, last, _) in enumerate(exclusions):
        if path == file and first <= line <= last:
            used.add(index)
            return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--data", required=True, help="folder searched for coverage.dat files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True, help="folder for the merged data")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    data = sorted(Path(args.data).glob("**/coverage.dat"))
    if not data:
        print("coverage: no coverage data found: the report cannot run")
        return 1
    print(f"coverage: merging {len(data)} data files")
    merged = out / "merged.dat"
    info = out / "merged.info"
    subprocess.run(
        ["verilator_coverage", "--write", str(merged), "--write-info", str(info), *map(str, data)],
        check=True,
    )

    exclusions, errors = read_exclusions(Path(args.exclusions))
    lines, branches = read_info(info)
    if not lines:
        errors.append("no RTL line points in the merged data")
    used = set()
    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = []
    missed_lines = []
    missed_branches = []
    for file in sorted(set(lines) | set(branches)):
        file_hit = file_total = 0
        for line, count in sorted(lines[file].items()):
            if excluded(exclusions, file, line, used):
                continue
            file_total += 1
            file_hit += count > 0
            if count == 0:
                missed_lines.append(f"{file}:{line}")
        branch_hit = branch_total = 0
        for (line, block, branch), count in sorted(branches[file].items()):
            if excluded(exclusions, file, line, used):
                continue
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                missed_branches.append(f"{file}:{line} {branch}")
        totals["line"][0] += file_hit
        totals["line"][1] += file_total
        totals["branch"][0] += branch_hit
        totals["branch"][1] += branch_total
        per_file.append((file, file_hit, file_total, branch_hit, branch_total))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"coverage: {'file':40} {'lines':>16} {'branches':>16}")
    for file, hit, total, branch_hit, branch_total in per_file:
        print(
            f"coverage: {file:40} {hit:6}/{total:<6}{percent(hit, total):5.1f}% "
            f"{branch_hit:6}/{branch_total:<6}{percent(branch_hit, branch_total):5.1f}%"
        )
    (out / "missed_lines.txt").write_text("\n".join(missed_lines) + "\n")
    (out / "missed_branches.txt").write_text("\n".join(missed_branches) + "\n")
    print(f"coverage: missed lines listed in {out / 'missed_lines.txt'}, missed branch arms in "
          f"{out / 'missed_branches.txt'}")

    for index, (_, _, _, text) in enumerate(exclusions):
        if index not in used:
            errors.append(f"exclusion matches no point: {text}")
    failed = bool(errors)
    for error in errors:
        print(f"coverage: {error}")
    for kind, (hit, total) in totals.items():
        value = percent(hit, total)
        state = "ok" if value >= args.target else "BELOW TARGET"
        failed |= value < args.target
        print(f"coverage: {kind} coverage of rtl/ {hit}/{total} = {value:.1f}% (target {args.target:.0f}%) {state}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
