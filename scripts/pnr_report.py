#!/usr/bin/env python3
"""Layout results per unit"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIGNOFF_FIELDS = ("cells", "macros", "area_um2", "utilization_pct", "unrouted_nets")

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
POINT_LINE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
VIOLATIONS_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
PEAK_MEMORY = re.compile(r"^Elapsed time: .*Peak memory: (\d+)KB\.", re.MULTILINE)
CLOCK_DELAY_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+-?\d+(?:\.\d+)?\s+clock network delay \((\w+)\)\s*$")
PATH_TYPE_LINE = re.compile(r"^Path Type: (min|max)\s*$")
PORT_SIDES = ("in", "out")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in SIGNOFF_FIELDS:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: unparsed value: {line!r}") from None
    missing = [field for field in SIGNOFF_FIELDS if field not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_worst_path(path):
    worst = None
    start = end = None
    for line in read_text(path).splitlines():
        point = POINT_LINE.match(line)
        if point:
            if point.group(1) == "Startpoint":
                start = point.group(2)
            else:
                end = point.group(2)
            continue
        if "slack" in line:
            match = SLACK_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed slack line: {line!r}")
            slack = float(match.group(1))
            if worst is None or slack < worst[0]:
                worst = (slack, start, end)
    if worst is None:
        raise ReportError(f"{path}: no path")
    return worst


def read_unit_holds(reports):
    holds = {}
    for path in sorted(reports.glob("6_signoff_hold_*_*.rpt")):
        corner, unit = path.stem.removeprefix("6_signoff_hold_").split("_", 1)
        holds.setdefault(unit, {})[corner] = read_worst_path(path)
    return holds


def read_port_paths(path, side):
    """Worst paths of a port report, each with the clock delay on its port side"""
    paths = []
    for block in re.split(r"(?m)^(?=Startpoint: )", read_text(path)):
        if not block.startswith("Startpoint: "):
            continue
        kind = slack = None
        delays = []
        for line in block.splitlines():
            if match := PATH_TYPE_LINE.match(line):
                kind = "setup" if match.group(1) == "max" else "hold"
            elif match := CLOCK_DELAY_LINE.match(line):
                delays.append((float(match.group(1)), match.group(2)))
            elif match := SLACK_LINE.match(line):
                slack = float(match.group(1))
        if kind is None or slack is None or len(delays) != 2:
            raise ReportError(f"{path}: unparsed path: {block.splitlines()[0]!r}")
        port, register = (delays[0], delays[1]) if side == "in" else (delays[1], delays[0])
        paths.append({"check": kind, "slack": slack, "port": port, "register": register})
    return paths


def read_ports(reports):
    ports = {}
    for corner in CORNERS:
        for side in PORT_SIDES:
            ports[(side, corner)] = read_port_paths(reports / f"6_signoff_ports_{side}_{corner}.rpt", side)
    return ports


def port_summary(ports, corner):
    words = []
    for side, name in (("in", "inputs"), ("out", "outputs")):
        paths = ports[(side, corner)]
        if not paths:
            words.append(f"no {name}")
            continue
        delays = [path["port"][0] for path in paths]
        kinds = sorted({path["port"][1] for path in paths})
        slacks = {
            check: min((path["slack"] for path in paths if path["check"] == check), default=None)
            for check in CHECKS
        }
        slack_words = ", ".join(
            f"{check} {slack:.1f}" for check, slack in slacks.items() if slack is not None
        )
        words.append(
            f"{name} at clock {min(delays):.1f} to {max(delays):.1f} ps ({'/'.join(kinds)}), {slack_words}"
        )
    return "; ".join(words)


def port_faults(ports):
    faults = []
    for (side, corner), paths in ports.items():
        for path in paths:
            if path["port"][1] == "ideal" and path["register"][1] == "propagated":
                faults.append(
                    f"{side}put port {path['check']} path at {corner} timed against an ideal clock"
                )
                break
    return faults


def read_drc_count(log):
    counts = VIOLATIONS_LINE.findall(read_text(log))
    if not counts:
        raise ReportError(f"{log}: no violation count from the router")
    return int(counts[-1])


def read_run_time(folder):
    path = folder / "flow.seconds"
    text = read_text(path).strip()
    if not text.isdigit():
        raise ReportError(f"{path}: unparsed run time {text!r}")
    return int(text)


def read_peak_memory(logs):
    peaks = [
        int(kilobytes)
        for log in sorted(logs.glob("*.log"))
        for kilobytes in PEAK_MEMORY.findall(log.read_text(errors="replace"))
    ]
    if not peaks:
        raise ReportError(f"{logs}: no stage log gives its peak memory")
    return max(peaks) / 2**20


def last_stage(logs):
    stages = sorted(log.stem for log in logs.glob("*.log"))
    return stages[-1] if stages else "none"


def read_equivalence(folder):
    status = folder / "equiv.rc"
    text = read_text(status).strip()
    if not text.isdigit():
        raise ReportError(f"{status}: unparsed exit code {text!r}")
    return int(text)


def unit_result(folder, unit, flow_variant, proved_apart):
    reports = folder / "reports" / "asap7" / unit / flow_variant
    logs = folder / "logs" / "asap7" / unit / flow_variant
    if not (reports / "6_signoff.rpt").is_file():
        raise ReportError(f"no sign-off report, the flow reached {last_stage(logs)}")
    figures = read_signoff(reports / "6_signoff.rpt")
    paths = {}
    for corner in CORNERS:
        for check in CHECKS:
            paths[(check, corner)] = read_worst_path(reports / f"6_signoff_{check}_{corner}.rpt")
    unit_holds = read_unit_holds(reports)
    ports = read_ports(reports)
    drc = read_drc_count(logs / "5_2_route.log")
    run_time = read_run_time(folder)
    peak_memory = read_peak_memory(logs)
    equivalence = None if proved_apart else read_equivalence(folder)

    faults = []
    for (check, corner), (slack, start, end) in paths.items():
        if slack < 0:
            faults.append(f"{check} slack {slack:.1f} ps at {corner} from {start} to {end}")
    faults.extend(port_faults(ports))
    if drc:
        faults.append(f"{drc} router DRC violations")
    if figures["unrouted_nets"]:
        faults.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    if equivalence:
        faults.append(f"routed netlist not proved equal to the RTL (exit {equivalence})")
    return figures, paths, unit_holds, ports, drc, run_time, peak_memory, equivalence, faults


def equivalence_word(equivalence):
    if equivalence is None:
        return "units"
    return "pass" if equivalence == 0 else "fail"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr-dir", required=True, type=Path, help="folder of the build folders")
    parser.add_argument("--build", choices=("small", "large"), default="small", help="build whose units to read")
    parser.add_argument("--flow-variant", default="base")
    parser.add_argument(
        "--proved-apart",
        default="",
        help="units whose routed netlist is not proved, since make equiv-units proves their parts",
    )
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    proved_apart = set(args.proved_apart.split())

    header = (
        f"{'unit':<20} {'cells':>7} {'macros':>6} {'area um2':>10} {'util %':>6} "
        f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
        f"{'DRC':>4} {'unrouted':>8} {'equiv':>6} {'time s':>7} {'peak GB':>7}"
    )
    print(f"pnr: {args.build} build")
    print(header)
    failed = []
    for unit in args.units:
        try:
            figures, paths, unit_holds, ports, drc, run_time, peak_memory, equivalence, faults = unit_result(
                args.pnr_dir / args.build / unit, unit, args.flow_variant, unit in proved_apart
            )
        except ReportError as error:
            print(f"{unit:<20} error: {error}")
            failed.append(unit)
            continue
        print(
            f"{unit:<20} {int(figures['cells']):>7} {int(figures['macros']):>6} "
            f"{figures['area_um2']:>10.1f} {figures['utilization_pct']:>6.1f} "
            f"{paths[('setup', 'WC')][0]:>9.1f} {paths[('hold', 'WC')][0]:>8.1f} "
            f"{paths[('setup', 'BC')][0]:>9.1f} {paths[('hold', 'BC')][0]:>8.1f} "
            f"{drc:>4} {int(figures['unrouted_nets']):>8} "
            f"{equivalence_word(equivalence):>6} {run_time:>7.0f} {peak_memory:>7.1f}"
        )
        for corner in CORNERS:
            print(f"  {unit}: ports at {corner}: {port_summary(ports, corner)}")
        for inner, corners in unit_holds.items():
            for corner, (slack, start, end) in sorted(corners.items(), reverse=True):
                print(f"  {unit}: worst hold into {inner} at {corner}: {slack:.1f} ps from {start} to {end}")
        if equivalence is None:
            print(f"  {unit}: routed netlist not proved, its units are proved by make equiv-units")
        for fault in faults:
            print(f"  {unit}: {fault}")
        if faults:
            failed.append(unit)

    if failed:
        print(f"pnr: {args.build} build: {len(failed)} of {len(args.units)} units fail: {' '.join(failed)}")
        return 1
    print(f"pnr: {args.build} build: all {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
