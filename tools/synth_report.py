#!/usr/bin/env python3
# Synthesis report
"""Read the results of tools/synth.tcl and write report.txt beside them.

The run fails on a tool error, a constraint that did not apply, negative setup
slack, a latch, a cell that no library holds, a macro outside the given list,
or a report section that cannot be read. It also reads reset.txt, the reset
release timing of syn/reset_release.tcl, and fails on negative recovery or
removal slack, a released reset pin left untimed, or a missing section.
"""

import argparse
import gzip
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

SECTIONS = ["results", "wns", "tns", "paths", "ends", "estimate", "memories", "self", "reset"]
RESET_SECTIONS = ["recovery", "removal", "pins"]
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg", "supply0",
            "supply1", "tri", "wand", "wor"}
WORST_PATHS = 10


class ReportError(Exception):
    pass


def read_text(path):
    path = Path(path)
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    if path.suffix == ".gz":
        with gzip.open(path, "rt", errors="replace") as handle:
            return handle.read()
    return path.read_text(errors="replace")


def read_libraries(paths):
    """Return {cell: (area, kind)} with kind ff, latch or logic."""
    cells = {}
    header = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", re.M)
    for path in paths:
        text = read_text(path)
        starts = list(header.finditer(text))
        if not starts:
            raise ReportError(f"{path}: no cell found")
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            body = text[match.end():end]
            area = re.search(r"\barea\s*:\s*([\d.eE+-]+)", body)
            if area is None:
                raise ReportError(f"{path}: cell {match.group(1)} has no area")
            if re.search(r"^\s*ff\s*\(", body, re.M) or re.search(r"^\s*ff_bank\s*\(", body, re.M):
                kind = "ff"
            elif re.search(r"^\s*latch\s*\(", body, re.M) or re.search(r"^\s*latch_bank\s*\(", body, re.M):
                kind = "latch"
            else:
                kind = "logic"
            cells.setdefault(match.group(1), (float(area.group(1)), kind))
    return cells


def read_netlist(path):
    """Return {module: [(type, instance)]} of a structural netlist."""
    modules = {}
    current = None
    in_header = False
    statement = ""
    instance = re.compile(r"^\s*([\w$]+|\\\S+)\s+(?:#\s*\(.*?\)\s*)?([\w$]+|\\\S+)\s*\(", re.S)
    for line in read_text(path).splitlines():
        line = re.sub(r"//.*", "", line)
        line = re.sub(r"/\*.*?\*/", "", line)
        if not line.strip():
            continue
        if current is None:
            match = re.match(r"^\s*module\s+([\w$]+|\\\S+)", line)
            if match:
                current = match.group(1).lstrip("\\")
                modules[current] = []
                statement = ""
                in_header = ";" not in line
            continue
        if in_header:
            in_header = ";" not in line
            continue
        if re.match(r"^\s*endmodule\b", line):
            current = None
            continue
        statement += " " + line
        if ";" not in line:
            continue
        head = statement.strip()
        statement = ""
        first = head.split()[0]
        if first in KEYWORDS or first.startswith("`"):
            continue
        match = instance.match(head)
        if match is None:
            raise ReportError(f"netlist: statement not understood: {head[:120]}")
        modules[current].append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    if not modules:
        raise ReportError("netlist: no module found")
    return modules


def unit_key(instance):
    return re.sub(r"\[\d+\]", "[*]", instance)


def summarise(modules, top, library):
    """Count the cells of the top with their areas, by unit below the top."""
    if top not in modules:
        raise ReportError(f"netlist: top module {top} is missing")
    memo = {}
    unknown = Counter()

    def walk(name, stack=()):
        if name in memo:
            return memo[name]
        if name in stack:
            raise ReportError(f"netlist: module {name} instantiates itself")
        counts = Counter()
        area = 0.0
        for cell, _ in modules[name]:
            if cell in modules:
                sub_counts, sub_area = walk(cell, stack + (name,))
                counts.update(sub_counts)
                area += sub_area
            elif cell in library:
                counts[cell] += 1
                area += library[cell][0]
            else:
                unknown[cell] += 1
        memo[name] = (counts, area)
        return memo[name]

    total_counts, total_area = walk(top)
    units = defaultdict(lambda: [0, 0.0, ""])
    for cell, name in modules[top]:
        if cell in modules:
            counts, area = walk(cell)
            key = unit_key(name)
            module = re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", cell)
            units[key][0] += sum(counts.values())
            units[key][1] += area
            units[key][2] = module
        elif cell in library:
            units["(top level)"][0] += 1
            units["(top level)"][1] += library[cell][0]
            units["(top level)"][2] = top
    return total_counts, total_area, units, unknown


def split_sections(text, names=SECTIONS):
    sections = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"^=== section (\w+)$", line)
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    if "end" not in sections:
        raise ReportError("reports end early: the end marker is missing")
    for name in names:
        if name not in sections:
            raise ReportError(f"report section {name} is missing")
    return sections


def field(lines, pattern, section):
    for line in lines:
        match = re.match(pattern, line.strip())
        if match:
            return match.group(1)
    raise ReportError(f"report section {section}: no line matches {pattern}")


def number(text, section):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"report section {section}: {text!r} is no number") from error


def unit_of(name, units):
    """Name the top-level unit that a pin or register belongs to."""
    head = re.split(r"[./]", name, maxsplit=1)[0]
    for key in units:
        if unit_key(head) == key.split(".")[0] and key != "(top level)":
            return key
    return "(top level)" if "/" in name or "$" in name else "(port)"


def parse_paths(lines):
    paths = []
    endpoint = None
    for line in lines:
        match = re.match(r"^Endpoint (\S+), slack (\S+)", line)
        if match:
            endpoint = (match.group(1), match.group(2))
            continue
        match = re.match(r"^Startpoint ([^,\s]+)", line)
        if match and endpoint is not None:
            paths.append((endpoint[1], match.group(1), endpoint[0]))
            endpoint = None
    return paths


def parse_sta_path(lines, section):
    """Return (slack, start, end, corner) of the first path of an OpenSTA report."""
    start = end = corner = None
    for line in lines:
        text = line.strip()
        match = re.match(r"^Startpoint: (\S+)", text)
        if match and start is None:
            start = match.group(1)
        match = re.match(r"^Endpoint: (\S+)", text)
        if match and end is None:
            end = match.group(1)
        match = re.match(r"^Corner: (\S+)", text)
        if match and corner is None:
            corner = match.group(1)
        match = re.match(r"^(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text)
        if match:
            return number(match.group(1), section), start, end, corner
    return None


def read_reset_timing(path):
    """Return the figures and worst paths of the reset release timing."""
    sections = split_sections(read_text(path), RESET_SECTIONS)
    pins = sections["pins"]
    figures = {}
    for key in ("released pins", "tied pins", "synchronizer pins", "tree buffers", "untimed recovery",
                "untimed removal", "worst recovery", "worst removal"):
        value = field(pins, rf"^{key} (\S+)$", "pins")
        figures[key] = None if value == "INF" else number(value, "pins")
    paths = {name: parse_sta_path(sections[name], name) for name in ("recovery", "removal")}
    return figures, paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--exit-code", type=int, required=True)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--reset-exit-code", type=int, required=True)
    parser.add_argument("--reset-seconds", type=int, required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", default="")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    out = Path(args.dir)
    lines = [f"Synthesis of {args.top}, {args.build} build, slow corner (ASAP7 RVT SS)",
             f"Run time: {args.seconds} s, and {args.reset_seconds} s for the reset release timing"]
    failures = []
    try:
        if args.exit_code != 0:
            failures.append(f"synthesis ended with exit code {args.exit_code}")
        log = read_text(out / "synth.log")
        for entry in log.splitlines():
            if entry.startswith("ERROR"):
                failures.append(f"tool error: {entry}")
            elif "[SDC-" in entry:
                failures.append(f"constraint not applied: {entry}")
        estimate_note = [entry for entry in log.splitlines() if "[FLOW-040]" in entry]
        if not estimate_note:
            raise ReportError("synth.log has no FLOW-040 summary")
        if "no path is timed" in estimate_note[-1]:
            failures.append("no path is timed")
        out_of_reach = any("[FLOW-042]" in entry for entry in log.splitlines())

        sections = split_sections(read_text(out / "reports.txt"))
        results = sections["results"]
        cells = int(number(field(results, r"^cells (\S+)$", "results"), "results"))
        registers = int(number(field(results, r"^registers (\S+)$", "results"), "results"))
        area = number(field(results, r"^area (\S+)$", "results"), "results")
        worst = field(results, r"^worst slack (\S+)$", "results")
        if worst == "none":
            failures.append("no path is timed")
        wns = number(field(sections["wns"], r"^wns (\S+)$", "wns"), "wns")
        tns = number(field(sections["tns"], r"^tns (\S+)$", "tns"), "tns")
        paths = parse_paths(sections["paths"])
        if not paths:
            raise ReportError("report section paths holds no path")
        estimates = [number(match.group(1), "estimate") for line in sections["estimate"]
                     for match in [re.search(r"slack (-?[\d.]+)$", line)] if match]
        if not estimates:
            raise ReportError("report section estimate holds no path")
        memories = [line for line in sections["memories"] if line.strip()]
        self_check = field(sections["self"], r"^self-check (\S+)", "self")
        reset_count = int(number(field(sections["reset"], r"^reset pins (\S+)$", "reset"), "reset"))
        reset_paths = parse_paths(sections["reset"])
        reset_worst = number(reset_paths[0][0], "reset") if reset_paths else None
        if reset_worst is not None and reset_worst < 0:
            failures.append(f"negative recovery slack in synthesis: {reset_worst:.1f} ps "
                            f"from {reset_paths[0][1]} to {reset_paths[0][2]}")

        if args.reset_exit_code != 0:
            failures.append(f"reset release timing ended with exit code {args.reset_exit_code}")
        figures, release_paths = read_reset_timing(out / "reset.txt")
        released = int(figures["released pins"] or 0)
        if released and not reset_paths:
            failures.append("no reset pin is timed in synthesis")
        for check in ("recovery", "removal"):
            untimed = int(figures[f"untimed {check}"] or 0)
            worst_check = figures[f"worst {check}"]
            if untimed:
                failures.append(f"{untimed} released reset pins have no {check} check")
            if released and (worst_check is None or release_paths[check] is None):
                failures.append(f"the reset release has no {check} path")
            elif worst_check is not None and worst_check < 0:
                failures.append(f"negative {check} slack of the reset release: {worst_check:.1f} ps")

        library = read_libraries(args.libs)
        modules = read_netlist(out / "netlist.v")
        counts, netlist_area, units, unknown = summarise(modules, args.top, library)
        macros = set(args.macros.split())
        flops = sum(n for cell, n in counts.items() if library[cell][1] == "ff")
        latches = {cell: n for cell, n in counts.items() if library[cell][1] == "latch"}
        used_macros = {cell: n for cell, n in counts.items() if cell.startswith("fakeram")}
        cell_count = sum(counts.values())

        worst_value = None if worst == "none" else number(worst, "results")
        if wns < 0 or (worst_value is not None and worst_value < 0):
            failures.append(f"negative setup slack: worst {worst} ps, WNS {wns:.1f} ps, TNS {tns:.1f} ps")
        if latches:
            failures.append("latches: " + ", ".join(f"{cell} x{n}" for cell, n in sorted(latches.items())))
        if unknown:
            failures.append("cells that no library holds (unmapped or black boxes): "
                            + ", ".join(f"{cell} x{n}" for cell, n in sorted(unknown.items())))
        stray = sorted(set(used_macros) - macros)
        if stray:
            failures.append("macros outside the list: " + ", ".join(stray))
        if cell_count != cells:
            failures.append(f"the netlist holds {cell_count} cells, the tool reports {cells}")

        lines += [
            "",
            "| Quantity | Value |",
            "| --- | --- |",
            f"| Worst setup slack (ideal clock, wires by fan-out) | {worst} ps |",
            f"| Setup WNS | {wns:.1f} ps |",
            f"| Setup TNS | {tns:.1f} ps |",
            f"| Worst slack by the layout estimate | {min(estimates):.1f} ps |",
            f"| Clock out of reach (FLOW-042) | {'yes' if out_of_reach else 'no'} |",
            "| Hold | not timed in synthesis |",
            f"| Reset pins (set and reset, tied ones included) | {reset_count:,} |",
            f"| Worst recovery slack in synthesis (ideal clock, reset net counted as buffered) | "
            f"{'none' if reset_worst is None else f'{reset_worst:.1f} ps'} |",
            f"| Reset pins released by a net, tied off, and cut at the synchronizer | {released:,}, "
            f"{int(figures['tied pins'] or 0):,} and {int(figures['synchronizer pins'] or 0):,} |",
            f"| Buffers of the modelled reset trees (fan-out 16, no wires) | {int(figures['tree buffers'] or 0):,} |",
            f"| Cells | {cell_count:,} |",
            f"| Flip-flops | {flops:,} (tool: {registers:,} registers) |",
            f"| Area | {netlist_area:,.1f} um2 (tool: {area:,.1f}) |",
            f"| Tool self-check of its steps | {self_check} |",
            "",
            "Worst paths:",
            "",
            "| Slack (ps) | Start unit | End unit | Start | End |",
            "| --- | --- | --- | --- | --- |",
        ]
        for slack, start, end in paths[:WORST_PATHS]:
            lines.append(f"| {slack} | {unit_of(start, units)} | {unit_of(end, units)} | {start} | {end} |")
        lines += ["", "Reset release (OpenSTA, modelled buffer tree, ideal clock, slow and fast corners):", "",
                  "| Check | Slack (ps) | Corner | Start | End |", "| --- | --- | --- | --- | --- |"]
        if reset_paths:
            slack, start, end = reset_paths[0]
            lines.append(f"| recovery, synthesis | {slack} | WC | {start} | {end} |")
        for check in ("recovery", "removal"):
            path = release_paths[check]
            if path is None:
                lines.append(f"| {check} | none | | | |")
            else:
                lines.append(f"| {check} | {path[0]:.1f} | {path[3]} | {path[1]} | {path[2]} |")
        lines += ["", "Area by unit:", "", "| Unit | Module | Cells | Area (um2) | Share |",
                  "| --- | --- | --- | --- | --- |"]
        for key, (count, unit_area, module) in sorted(units.items(), key=lambda item: -item[1][1]):
            share = 100.0 * unit_area / netlist_area if netlist_area else 0.0
            lines.append(f"| {key} | {module} | {count:,} | {unit_area:,.1f} | {share:.1f}% |")
        lines += ["", "Macros:", "", "| Macro | Count |", "| --- | --- |"]
        for cell, n in sorted(used_macros.items()):
            lines.append(f"| {cell} | {n} |")
        if not used_macros:
            lines.append("| (none) | 0 |")
    except ReportError as error:
        failures.append(f"report not read: {error}")

    lines += ["", "Checks:"]
    lines += [f"  FAIL {failure}" for failure in failures] or ["  every check passed"]
    lines.append("Result: " + ("FAIL" if failures else "PASS"))
    text = "\n".join(lines) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
