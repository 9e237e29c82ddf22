# Compactor unit tests
"""Compactor against a reference of the kept-list rule, with and without a union."""

import os
from collections import deque
from dataclasses import dataclass
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fsymodel import frame as model
from fsymodel import params as P

BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
WIRES = BUILD.wires
POSITIONS = BUILD.positions
CLOCK_NS = 2
FRAME_GAP = 24
COMPACT_STEPS = 4
COUNT_MAX = 15
TOL_MAX = 3

# Field layouts, (name, low bit, width)
RSEG_CELL = (("hits_stereo", 0, 6), ("hits_axial", 6, 6), ("lo_stereo", 12, 4), ("lo_axial", 16, 4),
             ("sum", 20, 4), ("phi", 24, 4), ("valid", 28, 1))
RSEG_ENTRY = RSEG_CELL[:-1] + (("wire", 28, 8), ("valid", 36, 1))
CELL_W = 29
ENTRY_W = 37
FIELDS = ("wire", "phi", "sum", "lo_axial", "lo_stereo", "hits_axial", "hits_stereo")


@dataclass(frozen=True)
class Segment:
    wire: int
    phi: int
    sum: int
    lo_axial: int
    lo_stereo: int
    hits_axial: int
    hits_stereo: int

    @property
    def position(self):
        return self.wire // 2


def pack_record(segment, layout):
    word = 0
    for name, low, size in layout:
        value = 1 if name == "valid" else getattr(segment, name)
        word |= (value & ((1 << size) - 1)) << low
    return word


def unpack_record(word, layout):
    return {name: (word >> low) & ((1 << size) - 1) for name, low, size in layout}


def pack_planes(regions):
    """Pack every region's segments into the cell array, region-major and wire-minor."""
    value = 0
    for region, segments in enumerate(regions):
        for segment in segments:
            value |= pack_record(segment, RSEG_CELL) << (CELL_W * (region * WIRES + segment.wire))
    return value


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def is_old(segment, previous, union, pos_tol, phi_tol):
    """Old: with a union, near a segment of the previous kept list of the same region."""
    if not union:
        return False
    return any(abs(segment.position - kept.position) <= pos_tol and abs(segment.phi - kept.phi) <= phi_tol
               for kept in previous)


def compact_reference(segments, previous, union, pos_tol, phi_tol):
    """Return (kept list, count, overflow, numbers of new and old found) of one region."""
    found = sorted(segments, key=lambda segment: segment.wire)
    old = [segment for segment in found if is_old(segment, previous, union, pos_tol, phi_tol)]
    new = [segment for segment in found if segment not in old]
    kept = new[:P.SEG_CAP]
    kept += old[:P.SEG_CAP - len(kept)]
    kept.sort(key=lambda segment: segment.wire)
    return kept, min(len(found), COUNT_MAX), len(found) > P.SEG_CAP, len(new), len(old)


def release_model_lists(segments):
    """The release 1.2 frame model's compaction of one region, for frames without a union."""
    cells = SimpleNamespace(**{name: np.zeros(WIRES, dtype=np.int64) for name in
                               ("valid",) + FIELDS[1:]})
    for segment in segments:
        cells.valid[segment.wire] = 1
        for name in FIELDS[1:]:
            getattr(cells, name)[segment.wire] = getattr(segment, name)
    kept, count, overflow = model.compact(cells)
    return [Segment(*(getattr(entry, name) for name in FIELDS)) for entry in kept], count, overflow


@dataclass
class Frame:
    slot: int
    union: bool
    pos_tol: int
    phi_tol: int
    regions: list
    expected: list = None
    ctl: int = 0
    start_cycle: int = 0


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng([seed, WIRES])
        self.previous = [[] for _ in range(P.REGIONS)]
        self.pending = deque()
        self.cycle = 0
        self.slot = 0
        self.errors = []
        self.checked = 0
        self.stats = dict.fromkeys(("union frames", "old found", "old kept", "old dropped", "partly filled",
                                    "new dropped", "overflows", "saturated counts", "empty regions"), 0)
        self.tolerances = set()

    async def reset(self):
        dut = self.dut
        # Hold reset before the first clock edge, because the start state is random
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        self.idle_inputs()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())
        await self.reset_pulse()

    async def reset_pulse(self):
        self.dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.previous = [[] for _ in range(P.REGIONS)]
        await FallingEdge(self.dut.clk_i)

    def idle_inputs(self):
        dut = self.dut
        dut.start_i.value = 0
        dut.slot_i.value = 0
        dut.bank_i.value = 0
        dut.union_i.value = 0
        dut.pos_tol_i.value = 0
        dut.phi_tol_i.value = 0
        dut.rseg_i.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if read(dut.rst_ni) and read(dut.done_o):
                self.check()

    def mismatch(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error(text)

    def check(self):
        dut = self.dut
        if not self.pending:
            self.mismatch(f"cycle {self.cycle}: done with no frame started")
            return
        frame = self.pending.popleft()
        where = f"frame slot {frame.slot} started in cycle {frame.start_cycle}"
        steps = self.cycle - frame.start_cycle
        if steps != COMPACT_STEPS:
            self.mismatch(f"{where}: done after {steps} cycles, not {COMPACT_STEPS}")
        if read(dut.ctl_o) != frame.ctl:
            self.mismatch(f"{where}: frame control {read(dut.ctl_o):#x}, started with {frame.ctl:#x}")
        lists = read(dut.list_o)
        flags = read(dut.flags_o)
        for region, (kept, count, overflow, _, _) in enumerate(frame.expected):
            got_count = flags >> (4 * region) & 0xF
            got_overflow = flags >> (4 * P.REGIONS + region) & 1
            if (got_count, got_overflow) != (count, int(overflow)):
                self.mismatch(f"{where} region {region}: count {got_count} overflow {got_overflow}, "
                              f"expected {count} and {int(overflow)}")
            for slot in range(P.SEG_CAP):
                word = lists >> (ENTRY_W * (region * P.SEG_CAP + slot)) & ((1 << ENTRY_W) - 1)
                got = unpack_record(word, RSEG_ENTRY)
                if slot >= len(kept):
                    if got["valid"]:
                        self.mismatch(f"{where} region {region} slot {slot}: valid entry at wire "
                                      f"{got['wire']}, expected {len(kept)} entries")
                    continue
                want = {name: getattr(kept[slot], name) for name in FIELDS} | {"valid": 1}
                if got != want:
                    self.mismatch(f"{where} region {region} slot {slot}: {got}, expected {want}")
        self.checked += 1

    def segment(self, wire, phi):
        values = self.rng.integers(0, [16, 16, 16, 64, 64])
        return Segment(int(wire), int(phi), *(int(value) for value in values))

    def plane(self, previous, pos_tol, phi_tol):
        """One region's segments: some near the previous kept list, the rest anywhere."""
        rng = self.rng
        taken = {}
        for kept in previous:
            if rng.random() < 0.8:
                position = kept.position + int(rng.integers(-pos_tol - 1, pos_tol + 2))
                phi = int(np.clip(kept.phi + rng.integers(-phi_tol - 1, phi_tol + 2), 0, P.PHI_OFFSETS - 1))
                if 0 <= position < POSITIONS and position not in taken:
                    taken[position] = phi
        density = rng.choice(["empty", "sparse", "cap", "dense", "full"], p=[0.03, 0.3, 0.4, 0.2, 0.07])
        if density == "empty":
            return []
        count = {"sparse": rng.integers(1, 6), "cap": rng.integers(3, 11), "dense": rng.integers(12, 24),
                 "full": rng.integers(24, POSITIONS // 2)}[density]
        free = [position for position in range(POSITIONS) if position not in taken]
        # Favour the ends of the plane now and then
        if rng.random() < 0.2:
            ends = [position for position in (0, 1, POSITIONS - 2, POSITIONS - 1) if position in free]
            for position in ends:
                taken[position] = int(rng.integers(0, P.PHI_OFFSETS))
            free = [position for position in free if position not in taken]
        for position in rng.choice(free, size=min(int(count), len(free)), replace=False):
            taken[int(position)] = int(rng.integers(0, P.PHI_OFFSETS))
        return [self.segment(2 * position + int(rng.integers(0, 2)), phi) for position, phi in taken.items()]

    def draw_frame(self, union=None):
        rng = self.rng
        if union is None:
            union = bool(rng.random() < 0.7)
        pos_tol, phi_tol = (int(value) for value in rng.integers(0, TOL_MAX + 1, size=2))
        regions = [self.plane(self.previous[region], pos_tol, phi_tol) for region in range(P.REGIONS)]
        return Frame(self.slot, union, pos_tol, phi_tol, regions)

    def expect(self, frame):
        frame.expected = [compact_reference(frame.regions[region], self.previous[region], frame.union,
                                            frame.pos_tol, frame.phi_tol) for region in range(P.REGIONS)]
        self.previous = [result[0] for result in frame.expected]
        self.tolerances.add((frame.pos_tol, frame.phi_tol))
        self.stats["union frames"] += int(frame.union)
        for kept, count, overflow, new, old in frame.expected:
            kept_old = len(kept) - min(new, P.SEG_CAP)
            self.stats["old found"] += old
            self.stats["old kept"] += kept_old
            self.stats["old dropped"] += old - kept_old
            self.stats["partly filled"] += int(0 < kept_old < old)
            self.stats["new dropped"] += max(new - P.SEG_CAP, 0)
            self.stats["overflows"] += int(overflow)
            self.stats["saturated counts"] += int(count == COUNT_MAX)
            self.stats["empty regions"] += int(new + old == 0)

    async def run_frame(self, frame, gap=FRAME_GAP):
        """Start one frame and hold its segments until the next start."""
        dut = self.dut
        self.expect(frame)
        dut.slot_i.value = frame.slot
        dut.bank_i.value = frame.slot & 1
        dut.union_i.value = int(frame.union)
        dut.pos_tol_i.value = frame.pos_tol
        dut.phi_tol_i.value = frame.phi_tol
        dut.rseg_i.value = pack_planes(frame.regions)
        dut.start_i.value = 1
        await Timer(1, unit="ps")
        frame.ctl = read(dut.ctl_in_o)
        frame.start_cycle = self.cycle
        self.pending.append(frame)
        self.slot = (self.slot + 1) % 8
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        for _ in range(gap - 1):
            await FallingEdge(dut.clk_i)

    async def drain(self):
        for _ in range(4 * FRAME_GAP):
            if not self.pending:
                break
            await FallingEdge(self.dut.clk_i)
        if self.pending:
            self.mismatch(f"{len(self.pending)} frames never finished")

    def finish(self):
        self.log.info(f"checked {self.checked} frames: " +
                      ", ".join(f"{name} {value}" for name, value in self.stats.items()))
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def start_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def test_union_random(dut):
    """Random planes at the full frame rate, union on and off, every pair of tolerances."""
    bench = await start_bench(dut, 11)
    frames = 480
    for index in range(frames):
        await bench.run_frame(bench.draw_frame())
        if (index + 1) % 80 == 0:
            bench.log.info(f"{index + 1} of {frames} frames started, {bench.checked} checked, "
                           f"{len(bench.errors)} mismatches")
    await bench.drain()
    bench.finish()
    stats = bench.stats
    assert len(bench.tolerances) == (TOL_MAX + 1) ** 2, f"tolerance pairs seen: {sorted(bench.tolerances)}"
    for name in ("old kept", "old dropped", "partly filled", "new dropped", "overflows", "saturated counts",
                 "empty regions"):
        assert stats[name] > 0, f"no case of {name} was reached"


@cocotb.test()
async def test_without_union(dut):
    """Without a union the lists are the release 1.2 model's, whatever the tolerances."""
    bench = await start_bench(dut, 22)
    frames = 160
    for index in range(frames):
        frame = bench.draw_frame(union=False)
        for region, segments in enumerate(frame.regions):
            kept, count, overflow, _, _ = compact_reference(segments, [], False, 0, 0)
            if release_model_lists(segments) != (kept, count, overflow):
                bench.mismatch(f"frame {index} region {region}: the reference and the release model differ")
        await bench.run_frame(frame)
        if (index + 1) % 40 == 0:
            bench.log.info(f"{index + 1} of {frames} frames started, {bench.checked} checked")
    await bench.drain()
    bench.finish()
    assert bench.stats["old found"] == 0


@cocotb.test()
async def test_union_spacing(dut):
    """Frames at irregular spacing, and union frames that repeat the previous frame's segments."""
    bench = await start_bench(dut, 33)
    frames = 120
    previous = None
    for index in range(frames):
        frame = bench.draw_frame()
        if index % 3 == 2:
            frame.regions = previous.regions
            frame.union = True
        previous = frame
        await bench.run_frame(frame, gap=FRAME_GAP + int(bench.rng.choice([0, 0, 1, 5, 17])))
        if (index + 1) % 40 == 0:
            bench.log.info(f"{index + 1} of {frames} frames started, {bench.checked} checked")
    await bench.drain()
    bench.finish()
    assert bench.stats["old kept"] > 0


@cocotb.test()
async def test_reset_forgets_list(dut):
    """After a reset the previous kept list is empty, so a union frame finds nothing old."""
    bench = await start_bench(dut, 44)
    old_before_reset = 0
    for round_index in range(6):
        for _ in range(4):
            await bench.run_frame(bench.draw_frame(union=True))
        await bench.drain()
        frame = bench.draw_frame(union=True)
        for region in range(P.REGIONS):
            result = compact_reference(frame.regions[region], bench.previous[region], True, frame.pos_tol,
                                       frame.phi_tol)
            old_before_reset += result[4]
        await bench.reset_pulse()
        await bench.run_frame(frame)
        await bench.drain()
        bench.log.info(f"round {round_index + 1} of 6: {bench.checked} frames checked")
    bench.finish()
    assert old_before_reset > 0, "no frame after a reset would have had old segments without it"


def boundary_cases(bench):
    """Pairs of (previous planes, planes, pos_tol, phi_tol, name) at the cap, the ends and the groups.

    Each previous plane holds at most 8 segments, so it becomes the kept list in full.
    """
    last = POSITIONS - 1
    group = 16

    def plane(items):
        return [bench.segment(2 * position + side, phi) for position, phi, side in items]

    def spread(positions, phi, side=0):
        return [(position, phi, side) for position in positions]

    cases = []

    # Exactly at the cap, one over, and one old beside seven new
    cases.append(([[], [], []],
                  [plane(spread(range(0, 16, 2), 3)), plane(spread(range(0, 18, 2), 3)),
                   plane(spread(range(1, 17, 2), 3, side=1))],
                  0, 0, "8 and 9 new, none old"))
    cases.append(([plane(spread([20], 5)), plane(spread([20], 5)), plane(spread([40], 5))],
                  [plane(spread(range(0, 14, 2), 5) + spread([20], 5)),
                   plane(spread(range(0, 16, 2), 5) + spread([20], 5)),
                   plane(spread(range(30, 37, 1), 5) + spread([40], 5))],
                  0, 0, "old one kept beside 7 new, dropped beside 8 new"))

    # Every position occupied, so counts saturate and every group is full
    previous_all = [plane(spread(range(0, POSITIONS, 16), phi)) for phi in (0, 7, 15)]
    cases.append((previous_all,
                  [plane(spread(range(POSITIONS), 0)), plane(spread(range(POSITIONS), 7)),
                   plane(spread(range(POSITIONS), 12))],
                  TOL_MAX, 0, "every position, old near the kept list and new elsewhere, or all new"))

    # Full first group old, exactly 8 new in the next group, so no room is left
    previous_group = [plane(spread(range(0, group, 2), 2)) for _ in range(P.REGIONS)]
    cases.append((previous_group,
                  [plane(spread(range(group), 2) + spread(range(group, group + 8), 9)),
                   plane(spread(range(group), 2) + spread(range(group, group + 7), 9)),
                   plane(spread(range(group), 2) + spread(range(group + 1, group + 9), 9))],
                  1, 0, "full old group below 8, 7 and 8 new"))

    # New segments above the old ones across group boundaries, the room split over groups
    previous_low = [plane(spread(range(0, 2 * group, 4), 4)) for _ in range(P.REGIONS)]
    cases.append((previous_low,
                  [plane(spread(range(0, 2 * group, 2), 4) + spread([group - 1, group + 1, 2 * group - 1,
                                                                     2 * group + 1, last], 11)),
                   plane(spread(range(0, 2 * group, 2), 4) + spread([last - 2, last - 1, last], 11)),
                   plane(spread(range(1, 2 * group, 2), 4))],
                  1, 0, "old ones filling the room around new ones at group edges"))

    # Both ends of the positions and of the phi offsets, with no wrap of either
    previous_ends = [plane([(0, 0, 0), (last, P.PHI_OFFSETS - 1, 1)]) for _ in range(P.REGIONS)]
    cases.append((previous_ends,
                  [plane([(0, 0, 1), (1, 3, 0), (last, P.PHI_OFFSETS - 1, 0), (last - 3, 12, 1)]),
                   plane([(0, P.PHI_OFFSETS - 1, 0), (last, 0, 1), (last - 4, P.PHI_OFFSETS - 1, 0),
                          (4, 0, 1)]),
                   plane([(2, 2, 0), (last - 2, 13, 1)])],
                  TOL_MAX, TOL_MAX, "first and last positions and phi offsets"))

    # Zero segments, with and without a previous list
    cases.append(([plane(spread(range(0, 16, 2), 1))] * P.REGIONS, [[], [], []], TOL_MAX, TOL_MAX,
                  "no segments"))

    # Counts of 15 and 16 found, one under and at the saturation, all old
    previous_count = [plane(spread(range(0, 64, 8), 6)) for _ in range(P.REGIONS)]
    cases.append((previous_count,
                  [plane(spread(range(0, 60, 4), 6)), plane(spread(range(0, 64, 4), 6)),
                   plane(spread(range(0, 56, 4), 6))],
                  3, 0, "15, 16 and 14 found, all old"))
    return cases


@cocotb.test()
async def test_boundaries(dut):
    """Directed kept lists at the cap, at both ends, across groups and at count saturation."""
    bench = await start_bench(dut, 55)
    cases = boundary_cases(bench)
    for index, (previous, regions, pos_tol, phi_tol, name) in enumerate(cases):
        await bench.run_frame(Frame(bench.slot, False, 0, 0, previous))
        await bench.run_frame(Frame(bench.slot, True, pos_tol, phi_tol, regions))
        await bench.drain()
        bench.log.info(f"case {index + 1} of {len(cases)}, {name}: {bench.checked} frames checked, "
                       f"{len(bench.errors)} mismatches")
    bench.finish()
    stats = bench.stats
    for name in ("old kept", "old dropped", "partly filled", "new dropped", "overflows", "saturated counts",
                 "empty regions"):
        assert stats[name] > 0, f"no case of {name} was reached"
