# Segment path unit tests
"""Finder, suppressor, pairer and compactor against the frame model."""

import os
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from fsymodel import frame as model
from fsymodel import params as P
from fsymodel import tracks

BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
WIRES = BUILD.wires
SLOPES = BUILD.slopes
FRAME_GAP = 24
CLOCK_NS = 2
SHIFT_BASE = 0x01000

# Field layouts, (name, low bit, width)
PATTERN_CELL = (("hits", 0, 6), ("count", 6, 3))
SEG_CELL = (("hits", 0, 6), ("hi", 6, 4), ("lo", 10, 4), ("count", 14, 3), ("valid", 17, 1))
RSEG_CELL = (("hits_stereo", 0, 6), ("hits_axial", 6, 6), ("lo_stereo", 12, 4), ("lo_axial", 16, 4),
             ("sum", 20, 4), ("phi", 24, 4), ("valid", 28, 1))
RSEG_ENTRY = RSEG_CELL[:-1] + (("axial_wire", 28, 8), ("valid", 36, 1))


def width(layout):
    return max(low + size for _, low, size in layout)


def unpack(value, count, layout):
    """Split a packed array of `count` records into a dict of field arrays."""
    record = width(layout)
    total = count * record
    value = int(value) & ((1 << total) - 1)
    raw = np.frombuffer(value.to_bytes((total + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:total].reshape(count, record).astype(np.int64)
    return {name: bits[:, low:low + size] @ (1 << np.arange(size)) for name, low, size in layout}


def pack_planes(planes):
    """Pack (superlayers, layers, wires) bits, wire fastest, into one integer."""
    flat = np.asarray(planes, dtype=np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(flat, bitorder="little").tobytes(), "little")


def pack_fields(values, size):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << size) - 1)) << (size * index)
    return word


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


class Frame:
    """One frame's stimulus and the model's expected results."""

    def __init__(self, hits, dead, cfg, bank, slot, table):
        self.hits = hits
        self.dead = dead
        self.cfg = cfg
        self.bank = bank
        self.slot = slot
        self.counts, self.vectors = model.find(hits, dead, table, cfg["dead_credit"])
        self.segments = model.suppress(self.counts, self.vectors, np.array(cfg["sl_min"]))
        self.sl_count = [min(int(n), 127) for n in self.segments.valid.sum(axis=-1)]
        self.cells = []
        self.lists = []
        for region in range(P.REGIONS):
            axial, stereo = (self.superlayer(2 * region), self.superlayer(2 * region + 1))
            cells = model.pair(axial, stereo, cfg["slope_tol"], cfg["region_min"][region])
            self.cells.append(cells)
            self.lists.append(model.compact(cells))

    def superlayer(self, index):
        return model.Segments(*(getattr(self.segments, name)[index] for name in
                                ("count", "lo", "hi", "hits", "passed", "valid")))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.tables = [BUILD.default_shift_table(), BUILD.default_shift_table()]
        self.pattern_queue = [deque() for _ in range(P.SUPERLAYERS)]
        self.pattern_next = [0] * P.SUPERLAYERS
        self.seg_queue = deque()
        self.pair_queue = deque()
        self.list_queue = deque()
        self.started = {}
        self.latency = {}
        self.errors = []
        self.checked = {"patterns": 0, "segments": 0, "pairs": 0, "lists": 0}
        self.seen = {"segments": 0, "saturated counts": 0, "region segments": 0,
                     "overflows": 0, "edge segments": 0, "tied slopes": 0}

    async def reset(self):
        dut = self.dut
        # Hold reset before the first clock edge, because the start state is random
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.start_i.value = 0
        dut.cfg_valid_i.value = 0
        dut.cfg_write_i.value = 0
        dut.cfg_addr_i.value = 0
        dut.cfg_wdata_i.value = 0
        self.drive_frame_inputs(np.zeros((6, 6, WIRES), bool), np.zeros((6, 6, WIRES), bool),
                                P.default_config() | {"sl_min": [4] * 6}, 0, 0)
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(2):
            await FallingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())

    def drive_frame_inputs(self, hits, dead, cfg, bank, slot):
        dut = self.dut
        dut.hits_i.value = pack_planes(hits)
        dut.dead_i.value = pack_planes(dead)
        dut.slot_i.value = slot
        dut.mask_bank_i.value = bank
        dut.sl_min_i.value = pack_fields(cfg["sl_min"], 3)
        dut.region_min_i.value = pack_fields(cfg["region_min"], 4)
        dut.dead_credit_i.value = cfg["dead_credit"]
        dut.slope_tol_i.value = cfg["slope_tol"]

    async def table_access(self, write, address, data=0):
        """One window access; return (error, read data)."""
        dut = self.dut
        dut.cfg_valid_i.value = 1
        dut.cfg_write_i.value = int(write)
        dut.cfg_addr_i.value = address
        dut.cfg_wdata_i.value = data
        for _ in range(8):
            await FallingEdge(dut.clk_i)
            if read(dut.cfg_ready_o):
                dut.cfg_valid_i.value = 0
                result = (read(dut.cfg_error_o), read(dut.cfg_rdata_o))
                await FallingEdge(dut.clk_i)
                assert not read(dut.cfg_ready_o), "a held request was taken twice"
                return result
        raise AssertionError(f"no response to the table access at {address:#x}")

    async def load_table(self, bank, table):
        for slope in range(SLOPES):
            error, _ = await self.table_access(True, SHIFT_BASE + 0x100 * bank + 4 * slope,
                                               P.pack_shift_pattern(table[slope]))
            assert not error, f"table write to bank {bank} pattern {slope} was refused"
        self.tables[bank] = np.array(table, dtype=np.int8)

    async def run_frame(self, hits, dead, cfg, bank, slot):
        """Start one frame and queue its expected results."""
        expected = self.queue_frame(hits, dead, cfg, bank, slot)
        self.dut.start_i.value = 1
        self.started[slot] = self.now()
        await FallingEdge(self.dut.clk_i)
        self.dut.start_i.value = 0
        for _ in range(FRAME_GAP - 1):
            await FallingEdge(self.dut.clk_i)
        return expected

    def queue_frame(self, hits, dead, cfg, bank, slot):
        """Drive one frame's inputs and queue its expected results."""
        expected = Frame(hits, dead, cfg, bank, slot, self.tables[bank])
        valid = expected.segments.valid
        self.seen["segments"] += int(valid.sum())
        self.seen["saturated counts"] += sum(count == 127 for count in expected.sl_count)
        self.seen["edge segments"] += int(valid[:, [0, 1, WIRES - 2, WIRES - 1]].sum())
        self.seen["tied slopes"] += int((valid & (expected.segments.lo != expected.segments.hi)).sum())
        for kept, count, overflow in expected.lists:
            self.seen["region segments"] += count
            self.seen["overflows"] += int(overflow)
        for queue in self.pattern_queue:
            queue.append(expected)
        for queue in (self.seg_queue, self.pair_queue, self.list_queue):
            queue.append(expected)
        self.drive_frame_inputs(hits, dead, cfg, bank, slot)
        self.started[slot] = self.now()
        return expected

    async def drain(self):
        for _ in range(80):
            if not (self.seg_queue or self.pair_queue or self.list_queue):
                break
            await FallingEdge(self.dut.clk_i)
        assert not (self.seg_queue or self.pair_queue or self.list_queue), \
            "frames still waiting for their results"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def mismatch(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def compare(self, where, got, expected, mask=None):
        got = np.asarray(got)
        expected = np.asarray(expected).astype(np.int64)
        differ = got != expected
        if mask is not None:
            differ &= mask
        if differ.any():
            index = int(np.flatnonzero(differ)[0])
            self.mismatch(f"{where}: {int(differ.sum())} cells differ, first at {index}: "
                          f"got {int(got.flat[index])}, expected {int(expected.flat[index])}")

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            valid = read(dut.pattern_valid_o)
            if valid:
                self.check_patterns(valid)
            if read(dut.seg_done_o):
                self.check_segments()
            if read(dut.pair_done_o):
                self.check_pairs()
            if read(dut.done_o):
                self.check_lists()

    def check_patterns(self, valid):
        dut = self.dut
        record = width(PATTERN_CELL) * WIRES
        indexes = read(dut.pattern_index_o)
        lasts = read(dut.pattern_last_o)
        patterns = read(dut.pattern_o)
        for sl in range(P.SUPERLAYERS):
            if not valid >> sl & 1:
                continue
            queue = self.pattern_queue[sl]
            if not queue:
                self.mismatch(f"superlayer {sl}: pattern with no frame started")
                continue
            expected = queue[0]
            slope = self.pattern_next[sl]
            index = indexes >> (4 * sl) & 0xF
            last = lasts >> sl & 1
            if index != slope or last != (slope == SLOPES - 1):
                self.mismatch(f"superlayer {sl}: pattern {index} last {last}, expected {slope}")
            cells = unpack(patterns >> (record * sl), WIRES, PATTERN_CELL)
            where = f"frame slot {expected.slot} superlayer {sl} pattern {slope}"
            self.compare(where + " count", cells["count"], expected.counts[sl, slope])
            self.compare(where + " hits", cells["hits"], expected.vectors[sl, slope])
            self.checked["patterns"] += 1
            if slope == SLOPES - 1:
                queue.popleft()
                self.pattern_next[sl] = 0
            else:
                self.pattern_next[sl] = slope + 1

    def check_segments(self):
        dut = self.dut
        if not self.seg_queue:
            self.mismatch("suppressor done with no frame started")
            return
        expected = self.seg_queue.popleft()
        self.note_latency("suppressor", expected.slot)
        record = width(SEG_CELL) * WIRES
        segments = read(dut.seg_o)
        counts = read(dut.count_o)
        slots = read(dut.seg_slot_o)
        for sl in range(P.SUPERLAYERS):
            cells = unpack(segments >> (record * sl), WIRES, SEG_CELL)
            model_segments = expected.superlayer(sl)
            where = f"frame slot {expected.slot} superlayer {sl}"
            self.compare(where + " valid", cells["valid"], model_segments.valid)
            self.compare(where + " count", cells["count"], model_segments.count)
            self.compare(where + " lo", cells["lo"], model_segments.lo)
            self.compare(where + " hi", cells["hi"], model_segments.hi)
            self.compare(where + " hits", cells["hits"], model_segments.hits)
            self.compare(where + " segment count", counts >> (7 * sl) & 0x7F, expected.sl_count[sl])
            self.compare(where + " slot", slots >> (3 * sl) & 7, expected.slot)
        self.checked["segments"] += 1

    def check_pairs(self):
        dut = self.dut
        if not self.pair_queue:
            self.mismatch("pairer done with no frame started")
            return
        expected = self.pair_queue.popleft()
        self.note_latency("pairer", expected.slot)
        record = width(RSEG_CELL) * WIRES
        value = read(dut.rseg_o)
        for region in range(P.REGIONS):
            cells = unpack(value >> (record * region), WIRES, RSEG_CELL)
            model_cells = expected.cells[region]
            where = f"frame slot {expected.slot} region {region}"
            self.compare(where + " valid", cells["valid"], model_cells.valid)
            for name in ("phi", "sum", "lo_axial", "lo_stereo", "hits_axial", "hits_stereo"):
                self.compare(f"{where} {name}", cells[name], getattr(model_cells, name),
                             mask=model_cells.valid)
        self.checked["pairs"] += 1

    def check_lists(self):
        dut = self.dut
        if not self.list_queue:
            self.mismatch("compactor done with no frame started")
            return
        expected = self.list_queue.popleft()
        self.note_latency("compactor", expected.slot)
        record = width(RSEG_ENTRY) * P.SEG_CAP
        value = read(dut.list_o)
        flags = read(dut.flags_o)
        self.compare(f"frame slot {expected.slot} compactor slot", read(dut.slot_o), expected.slot)
        for region in range(P.REGIONS):
            entries = unpack(value >> (record * region), P.SEG_CAP, RSEG_ENTRY)
            kept, count, overflow = expected.lists[region]
            where = f"frame slot {expected.slot} region {region}"
            valid = np.zeros(P.SEG_CAP, dtype=bool)
            valid[:len(kept)] = True
            self.compare(where + " list valid", entries["valid"], valid)
            for name, field in (("axial_wire", "wire"), ("phi", "phi"), ("sum", "sum"),
                                ("lo_axial", "lo_axial"), ("lo_stereo", "lo_stereo"),
                                ("hits_axial", "hits_axial"), ("hits_stereo", "hits_stereo")):
                want = np.zeros(P.SEG_CAP, dtype=np.int64)
                want[:len(kept)] = [getattr(segment, field) for segment in kept]
                self.compare(f"{where} list {name}", entries[name], want, mask=valid)
            self.compare(where + " count", flags >> (4 * region) & 0xF, count)
            self.compare(where + " overflow", flags >> (12 + region) & 1, int(overflow))
        self.checked["lists"] += 1

    @staticmethod
    def now():
        return int(get_sim_time(unit="ns")) // CLOCK_NS

    def note_latency(self, stage, slot):
        cycles = self.now() - self.started[slot]
        seen = self.latency.setdefault(stage, cycles)
        if seen != cycles:
            self.mismatch(f"{stage} latency {cycles} cycles, earlier {seen}")


def random_config(rng):
    return {
        "sl_min": [int(v) for v in rng.integers(4, 7, P.SUPERLAYERS)],
        "region_min": [int(v) for v in rng.integers(6, 13, P.REGIONS)],
        "dead_credit": int(rng.choice([0, 1, 2, 3, 7])),
        "slope_tol": int(rng.integers(0, 4)),
    }


def random_planes(rng, table, tracks_per_region, noise, dead_rate, inefficiency):
    """Planted pairs from the model's track generator, noise, dead wires."""
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, WIRES), dtype=bool)
    for region in range(P.REGIONS):
        count = int(rng.integers(0, tracks_per_region + 1))
        x0, slope = tracks.draw_segments(rng, BUILD, count, margin=-3)
        for track in range(count):
            wires = tracks.layer_wires(x0[track], slope[track])
            tracks.plant(hits[2 * region], wires, rng, inefficiency)
            shift = int(rng.integers(-9, 9))
            tracks.plant(hits[2 * region + 1], wires + shift, rng, inefficiency)
        # Add a few segments of the frame's own table, reaching the edges
        for _ in range(int(rng.integers(0, 3))):
            cell = int(rng.choice([0, 1, 2, WIRES - 3, WIRES - 2, WIRES - 1, rng.integers(0, WIRES)]))
            pattern = table[int(rng.integers(0, len(table)))]
            for sl in (2 * region, 2 * region + 1):
                tracks.plant(hits[sl], cell + pattern.astype(int), rng, inefficiency)
                cell += int(rng.integers(-8, 8))
    tracks.add_noise(rng, hits, noise)
    dead = rng.random(hits.shape) < dead_rate
    if rng.random() < 0.5:
        edge = [0, 1, WIRES - 2, WIRES - 1]
        dead[:, :, edge] |= rng.random((P.SUPERLAYERS, P.LAYERS, len(edge))) < 0.5
    return hits & ~dead, dead


async def start_bench(dut):
    bench = Bench(dut)
    await bench.reset()
    dut._log.info(f"{BUILD.name} build, {WIRES} wires, {SLOPES} patterns")
    return bench


def report(bench):
    bench.log.info(f"checked {bench.checked}")
    bench.log.info(f"stimulus held {bench.seen}")
    bench.log.info("latency from start: " + ", ".join(f"{stage} {cycles} cycles"
                                                      for stage, cycles in bench.latency.items()))


@cocotb.test()
async def test_reference_pattern(dut):
    """The reference documents' pattern gives one region segment in every region."""
    bench = await start_bench(dut)
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, WIRES), dtype=bool)
    axial = (66, 66, 0, 0, 65, 65)
    stereo = (70, 70, 0, 69, 0, 69)
    for region in range(P.REGIONS):
        for layer in range(P.LAYERS):
            if axial[layer]:
                hits[2 * region, layer, axial[layer] - 1] = True
            if stereo[layer]:
                hits[2 * region + 1, layer, stereo[layer] - 1] = True
    dead = np.zeros_like(hits)
    cfg = P.default_config()
    expected = await bench.run_frame(hits, dead, cfg, 0, 0)
    await bench.drain()
    for region in range(P.REGIONS):
        kept, count, overflow = expected.lists[region]
        assert count == 1 and not overflow, f"region {region}: {count} region segments"
        dut._log.info(f"region {region}: segment at wire {kept[0].wire}, phi {kept[0].phi}, "
                      f"sum {kept[0].sum}")
    report(bench)


@cocotb.test()
async def test_table_window(dut):
    """Table writes and reads, the reset contents and out-of-range patterns."""
    bench = await start_bench(dut)
    for bank in range(2):
        for slope in range(SLOPES):
            error, data = await bench.table_access(False, SHIFT_BASE + 0x100 * bank + 4 * slope)
            assert not error and data == P.pack_shift_pattern(P.DEFAULT_PATTERNS[slope]), \
                f"bank {bank} pattern {slope} reads {data:#x} after reset"
    rng = np.random.default_rng(11)
    table = rng.integers(-4, 4, (SLOPES, P.LAYERS))
    await bench.load_table(1, table)
    for slope in range(SLOPES):
        error, data = await bench.table_access(False, SHIFT_BASE + 0x100 + 4 * slope)
        assert not error and data == P.pack_shift_pattern(table[slope]), \
            f"bank 1 pattern {slope} reads {data:#x}, wrote {P.pack_shift_pattern(table[slope]):#x}"
        error, data = await bench.table_access(False, SHIFT_BASE + 4 * slope)
        assert data == P.pack_shift_pattern(P.DEFAULT_PATTERNS[slope]), "bank 0 changed"
    # Check the holes of the window: patterns past S (small build only, since the
    # large build fills the pattern rows), distance words past the second, the
    # unused rows above
    holes = [SHIFT_BASE + 0x88, SHIFT_BASE + 0xC0, SHIFT_BASE + 0x1FC]
    if SLOPES < 16:
        holes += [SHIFT_BASE + 4 * SLOPES, SHIFT_BASE + 0x40 + 4 * SLOPES]
    for address in holes:
        error, _ = await bench.table_access(True, address, 0x3FFFF)
        assert error, f"a write to {address:#x}, past the table, was accepted"
    dut._log.info("table window reads back every written pattern")


@cocotb.test()
async def test_random_frames(dut):
    """Random superlayers at the full frame rate, both banks, random thresholds."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(2024)
    await bench.load_table(1, rng.integers(-4, 4, (SLOPES, P.LAYERS)))
    frames = 160
    for number in range(frames):
        bank = int(rng.integers(0, 2))
        cfg = random_config(rng)
        hits, dead = random_planes(rng, bench.tables[bank], tracks_per_region=6,
                                   noise=float(rng.choice([0.0, 0.01, 0.03])),
                                   dead_rate=float(rng.choice([0.0, 0.02, 0.1])),
                                   inefficiency=0.05)
        await bench.run_frame(hits, dead, cfg, bank, number % 8)
        if number % 8 == 7:
            dut._log.info(f"{number + 1} of {frames} frames started, {bench.checked['lists']} "
                          f"checked, {len(bench.errors)} mismatches")
    await bench.drain()
    report(bench)


@cocotb.test()
async def test_caps_and_saturation(dut):
    """Region overflow, count saturation and a full alternating superlayer."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(77)
    table = bench.tables[0]

    # Fill every even wire so all of them survive
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, WIRES), dtype=bool)
    hits[:, :, 0::2] = True
    cfg = P.default_config() | {"sl_min": [6] * P.SUPERLAYERS, "region_min": [0] * P.REGIONS,
                                "slope_tol": 15}
    await bench.run_frame(hits, np.zeros_like(hits), cfg, 0, 1)

    # Many region segments per region
    for number in range(6):
        hits, dead = random_planes(rng, table, tracks_per_region=30, noise=0.0,
                                   dead_rate=0.0, inefficiency=0.0)
        cfg = random_config(rng) | {"slope_tol": 3}
        await bench.run_frame(hits, dead, cfg, 0, 2 + number)

    # Dead-wire credit only
    dead = np.zeros((P.SUPERLAYERS, P.LAYERS, WIRES), dtype=bool)
    dead[:, :, WIRES // 2 - 4:WIRES // 2 + 4] = True
    dead[:, :, :3] = True
    dead[:, :, -3:] = True
    for credit in (0, 2, 7):
        cfg = P.default_config() | {"dead_credit": credit}
        await bench.run_frame(np.zeros_like(dead), dead, cfg, 0, credit)
    await bench.drain()
    report(bench)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A reset during a frame drops it, restores the tables and the next frame is exact."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(5)
    await bench.load_table(1, rng.integers(-4, 4, (SLOPES, P.LAYERS)))
    for cycles_before_reset in (3, SLOPES + 3, SLOPES + 8, SLOPES + 12):
        hits, dead = random_planes(rng, bench.tables[1], tracks_per_region=8, noise=0.01,
                                   dead_rate=0.02, inefficiency=0.05)
        bench.queue_frame(hits, dead, random_config(rng), 1, 3)
        dut.start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        for _ in range(cycles_before_reset):
            await FallingEdge(dut.clk_i)

        # Reset with the frame in flight, after which none of its results may appear
        dut.rst_ni.value = 0
        await FallingEdge(dut.clk_i)
        for queue in bench.pattern_queue + [bench.seg_queue, bench.pair_queue, bench.list_queue]:
            queue.clear()
        bench.pattern_next = [0] * P.SUPERLAYERS
        for _ in range(2):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        bench.tables = [BUILD.default_shift_table(), BUILD.default_shift_table()]

        # Read the table in the first cycle after reset
        error, data = await bench.table_access(False, SHIFT_BASE + 0x100)
        assert not error and data == P.pack_shift_pattern(P.DEFAULT_PATTERNS[0]), \
            f"bank 1 pattern 0 reads {data:#x} after reset"
        for _ in range(2 * FRAME_GAP):
            await FallingEdge(dut.clk_i)
        assert not bench.errors, f"after a reset {cycles_before_reset} cycles into a frame: " \
            f"{bench.errors[0]}"

        # Run the next frame on the restored bank
        hits, dead = random_planes(rng, bench.tables[1], tracks_per_region=8, noise=0.01,
                                   dead_rate=0.02, inefficiency=0.05)
        await bench.run_frame(hits, dead, random_config(rng), 1, 4)
        await bench.drain()
        await bench.load_table(1, rng.integers(-4, 4, (SLOPES, P.LAYERS)))
        dut._log.info(f"reset {cycles_before_reset} cycles into a frame: next frame exact")
    report(bench)
