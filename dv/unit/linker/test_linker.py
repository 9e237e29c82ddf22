# Road linker unit tests
"""Road linker and its road store against the frame model's linker."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from fsymodel import frame as model
from fsymodel import params as P
from fsymodel import share as SH

BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
WIRES = BUILD.wires
POSITIONS = BUILD.positions
BINS = BUILD.slope_bins
ROWS = 2 * POSITIONS * BINS
CLOCK_NS = 2
INIT_CYCLES = 2200
ROAD_WINDOW = 0x20000
MODE_WINDOW = 0x30000
CFG_ROAD = 2
WATCHDOG_CYCLES = 20_000
BUS_WAIT = 200
SCRUB_WAIT = 100

DATA_W = 32
CHECK_W = 7
RSEG_W = 37
LIST_W = P.SEG_CAP * RSEG_W
MATCH_INDEX_LSB = 23
MATCH_HALO_LSB = 32
MATCH_OFFSET_LSB = 35
OFFSET_W = 10
CFG_W = 53
CTL_TABLE_BANK_LSB = CFG_W
CTL_UNION_BIT = CFG_W + 2
CTL_SLOT_LSB = CFG_W + 3
TRACK_ON_BIT = 5
WINDOW_LSB = CFG_W - 5
# The receive ports give a frame's halo this many cycles after the compactor's done
HALO_DELAY = 14
# Two-frame mode, union formed, position and phi tolerance of a frame
NO_WINDOW = (False, False, 0, 0)
# A frame's repeat counts leave in these cycles after its start
REPEAT_CYCLES = range(8, 32)
HALO_W = 100
HALO_PRESENT_BIT = 99
# Refinement done at most this many cycles after start keeps a full frame's last match on time
REFINE_BUDGET = 13


def hsiao_columns(data_w=DATA_W, check_w=CHECK_W):
    """Column of every data bit, chosen as the SECDED guide's construction says."""
    columns = []
    used = set()
    row_weight = [0] * check_w
    weight = 3
    for _ in range(data_w):
        best = None
        while best is None:
            for value in range(1, 1 << check_w):
                if bin(value).count("1") != weight or value in used:
                    continue
                score = sum(row_weight[row] for row in range(check_w) if value >> row & 1)
                if best is None or score < best[0]:
                    best = (score, value)
            if best is None:
                weight += 2
        used.add(best[1])
        columns.append(best[1])
        for row in range(check_w):
            if best[1] >> row & 1:
                row_weight[row] += 1
    return columns


COLUMNS = hsiao_columns()


def encode(data):
    """Return the 39-bit codeword, check bits above the data."""
    check = 0
    for bit in range(DATA_W):
        if data >> bit & 1:
            check ^= COLUMNS[bit]
    return (check << DATA_W) | data


def row_index(bank, position, slope_bin):
    return (bank * POSITIONS + position) * BINS + slope_bin


class RoadTables:
    """Both road banks as the model sees them, and the stored codewords with their upsets."""

    def __init__(self, dut):
        self.dut = dut
        self.words = np.zeros((2, POSITIONS, BINS, P.ROAD_ENTRIES), dtype=np.uint32)
        self.state = np.zeros((2, POSITIONS, BINS, P.ROAD_ENTRIES), dtype=np.int8)
        self.written = np.zeros((2, POSITIONS, BINS), dtype=bool)
        self.stored = {}

    def ram(self, entry):
        wrapper = self.dut.u_linker.u_store.u_store.g_ram[entry].u_ram
        return wrapper.g_macros.g_row[0].g_column[0].g_macro.u_ram.u_model.mem

    def poke(self, bank, position, slope_bin, entry, codeword):
        self.ram(entry)[row_index(bank, position, slope_bin)].value = codeword
        self.stored[(bank, position, slope_bin, entry)] = codeword

    def peek(self, bank, position, slope_bin, entry):
        word = int(self.ram(entry)[row_index(bank, position, slope_bin)].value)
        self.stored[(bank, position, slope_bin, entry)] = word
        return word

    def write_row(self, bank, position, slope_bin, words):
        for entry, word in enumerate(words):
            self.words[bank, position, slope_bin, entry] = word
            self.state[bank, position, slope_bin, entry] = 0
            self.poke(bank, position, slope_bin, entry, encode(int(word)))
        self.written[bank, position, slope_bin] = True

    def upset(self, rng, bank, position, slope_bin, entry, bits):
        """Flip `bits` distinct bits of one clean stored codeword (1: SEC, 2: DED)."""
        # Writes land at the end of the time step, so start from the word last poked or read
        key = (bank, position, slope_bin, entry)
        if self.state[key]:
            return
        word = self.stored[key] if key in self.stored else self.peek(*key)
        for bit in rng.sample(range(DATA_W + CHECK_W), bits):
            word ^= 1 << bit
        self.poke(bank, position, slope_bin, entry, word)
        self.state[bank, position, slope_bin, entry] = bits

    def refresh(self, bank, position, slope_bin, entry):
        """Take a word that the bus has just written as clean."""
        self.peek(bank, position, slope_bin, entry)
        self.state[bank, position, slope_bin, entry] = 0

    def model_view(self, bank):
        return self.words[bank], self.state[bank] >= 2


def random_list(rng, count):
    """Kept region segments in ascending wire order, at distinct positions."""
    positions = sorted(rng.sample(range(POSITIONS), count))
    segments = []
    for position in positions:
        segments.append(model.RegionSegment(
            wire=2 * position + rng.randrange(2), phi=rng.randrange(16), sum=rng.randrange(8, 13),
            lo_axial=rng.randrange(BUILD.slopes), lo_stereo=rng.randrange(BUILD.slopes),
            hits_axial=rng.randrange(64), hits_stereo=rng.randrange(64)))
    return segments


def pack_segment(segment, valid=True):
    fields = ((segment.hits_stereo, 6), (segment.hits_axial, 6), (segment.lo_stereo, 4),
              (segment.lo_axial, 4), (segment.sum, 4), (segment.phi, 4), (segment.wire, 8),
              (int(valid), 1))
    word, low = 0, 0
    for value, size in fields:
        word |= (int(value) & ((1 << size) - 1)) << low
        low += size
    return word


def pack_lists(rng, lists):
    """Pack three kept lists; unused entries carry random fields with valid clear."""
    value = 0
    for region, segments in enumerate(lists):
        for index in range(P.SEG_CAP):
            if index < len(segments):
                word = pack_segment(segments[index])
            else:
                word = rng.getrandbits(RSEG_W - 1)
            value |= word << ((region * P.SEG_CAP + index) * RSEG_W)
    return value


def pack_halos(halos):
    """Pack the lower and upper halo of a frame as halo_i takes them."""
    value = 0
    for edge, halo in enumerate(halos or SH.NO_HALO):
        word = (int(halo.present) << HALO_PRESENT_BIT | int(halo.complete) << (HALO_PRESENT_BIT - 1)
                | halo.cause << SH.BAND_BITS | halo.band)
        value |= word << (HALO_W * edge)
    return value


def pack_ctl(slot, bank, track_on, window=NO_WINDOW):
    two_frame, union, pos_tol, phi_tol = window
    window_bits = int(two_frame) | pos_tol << 1 | phi_tol << 3
    return ((slot << CTL_SLOT_LSB) | (int(union) << CTL_UNION_BIT) | (bank << CTL_TABLE_BANK_LSB)
            | (window_bits << WINDOW_LSB) | (int(track_on) << TRACK_ON_BIT))


def ctl_slot(ctl):
    return (ctl >> CTL_SLOT_LSB) & 7


def random_road(rng, middle, outer, hit_rate):
    """A road word whose windows often cover a kept segment."""
    def window(segments):
        length = rng.randrange(1, 9)
        if segments and rng.random() < hit_rate:
            target = rng.choice(segments).position
            low = max(0, target - rng.randrange(length))
        else:
            low = rng.randrange(POSITIONS)
        return low, length
    middle_low, middle_len = window(middle)
    outer_low, outer_len = window(outer)
    word = model.encode_road(middle_low, middle_len, outer_low, outer_len, rng.randrange(1024))
    if rng.random() < 0.15:
        word &= ~1
    return word


def match_fields(match):
    """The fields of a model match that the linker itself forms."""
    return (tuple(match.offsets), match.class_id, match.position, match.bin, match.entry)


def unpack_match(value):
    """Return the match fields, the inner, middle and outer list indexes and the halo marks."""
    value = int(value)
    entry = value & 7
    slope_bin = (value >> 3) & 7
    position = (value >> 6) & 0x7F
    class_id = (value >> 13) & 0x3FF
    indexes = tuple((value >> (MATCH_INDEX_LSB + 3 * region)) & 7 for region in range(P.REGIONS))
    offsets = []
    for index in range(P.FIT_TERMS):
        field = (value >> (MATCH_OFFSET_LSB + OFFSET_W * index)) & ((1 << OFFSET_W) - 1)
        offsets.append(field - (1 << OFFSET_W) if field >> (OFFSET_W - 1) else field)
    halo = tuple(bool(value >> (MATCH_HALO_LSB + region) & 1) for region in range(P.REGIONS))
    return (tuple(offsets), class_id, position, slope_bin, entry), indexes, halo


def list_indexes(lists, match):
    """List indexes of the inner segment and of the matched middle and outer segments.

    A halo segment is in no list and gets None.
    """
    inner, middle, outer = lists
    inner_index = next(i for i, s in enumerate(inner) if s.position == match.position)
    wire = inner[inner_index].wire
    middle_index = next((i for i, s in enumerate(middle) if s.wire == wire + match.offsets[2]),
                        None)
    outer_index = next((i for i, s in enumerate(outer) if s.wire == wire + match.offsets[4]), None)
    return inner_index, middle_index, outer_index


def near(mark, region, segment, pos_tol, phi_tol):
    return (mark[0] == region and abs(mark[1] - segment.position) <= pos_tol
            and abs(mark[2] - segment.phi) <= phi_tol)


def link_marked(lists, roads, road_ded, halo, mode, window, previous):
    """Link one frame with used marks, seen bits, the pick rule and repeats.

    previous holds the marks of the frame released before, as (region, extended position, phi).
    Return the matches, the overflow and double-bit flags, the repeat count and the frame's marks.
    """
    _, union, pos_tol, phi_tol = window

    def seen(region, segment):
        return union and any(near(mark, region, segment, pos_tol, phi_tol) for mark in previous)

    inner, middle, outer = lists
    halo = halo or [None] * P.REGIONS
    rows = (None, model.candidates(middle, halo[1]), model.candidates(outer, halo[2]))
    matches, marks = [], set()
    overflow = ded_seen = False
    repeats = 0
    for inner_index, segment in enumerate(inner):
        position, slope_bin = segment.position, segment.lo_axial >> 1
        inner_seen = seen(0, segment)
        for entry_index in range(P.ROAD_ENTRIES):
            if road_ded[position, slope_bin, entry_index]:
                ded_seen = True
                continue
            entry = model.decode_road(roads[position, slope_bin, entry_index])
            if not entry["valid"]:
                continue

            # Take the lowest candidate on the inner segment's side, else the lowest
            picks = []
            for region, name in ((1, "middle"), (2, "outer")):
                low = model.window_start(entry[name + "_low"], position, mode)
                inside = [row for row in rows[region]
                          if low <= row[0].position < low + entry[name + "_len"]]
                same_side = [row for row in inside if seen(region, row[0]) == inner_seen]
                picks.append((same_side or inside or [None])[0])
            if None in picks:
                continue
            (mid, mid_index, mid_halo, *_), (out, out_index, out_halo, *_) = picks

            repeat = inner_seen and seen(1, mid) and seen(2, out)
            if not repeat and len(matches) == P.TRACK_CAP:
                overflow = True
                continue
            marks |= {(0, segment.position, segment.phi), (1, mid.position, mid.phi),
                      (2, out.position, out.phi)}
            if repeat:
                repeats += 1
                continue
            offsets = (segment.wire - WIRES // 2, segment.phi - P.PHI_CENTER,
                       mid.wire - segment.wire, mid.phi - P.PHI_CENTER,
                       out.wire - segment.wire, out.phi - P.PHI_CENTER)
            matches.append(model.Match(offsets, entry["class_id"], position, slope_bin, entry_index,
                                       (inner_index, mid_index, out_index),
                                       halo=(False, mid_halo, out_halo)))
    return matches, overflow, ded_seen, repeats, marks


def unpack_flags(value):
    value = int(value)
    return {"count": value & 0x1F, "overflow": bool(value >> 5 & 1),
            "road_sec": bool(value >> 6 & 1), "road_ded": bool(value >> 7 & 1)}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.matches = []
        self.frames = []
        self.sec_total = 0
        self.ded_total = 0
        self.cycle = 0
        self.starts = []
        self.latency = []
        self.refine_delay = lambda number: 0
        self.refine_seen = {}
        self.early = []
        self.modes = [model.ABSOLUTE, model.ABSOLUTE]
        self.repeat_log = []
        # Marks of the last frame sent, which outlive a clear as the linker's do
        self.marks = set()

    def clear(self):
        """Forget the frames seen so far, before another run on the same bench."""
        self.frames = []
        self.starts = []
        self.latency = []
        self.early = []
        self.repeat_log = []

    def repeats(self, number):
        """Repeats counted in the cycles of frame `number`'s rows."""
        start = self.starts[number]
        return sum(count for cycle, count in self.repeat_log if cycle - start in REPEAT_CYCLES)

    async def start(self):
        dut = self.dut

        # Hold reset before the first clock edge
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.watchdog(WATCHDOG_CYCLES))
        dut.start_i.value = 0
        dut.ctl_i.value = 0
        dut.list_i.value = 0
        dut.refine_done_i.value = 0
        dut.refine_ctl_i.value = 0
        dut.halo_valid_i.value = 0
        dut.halo_ctl_i.value = 0
        dut.halo_i.value = 0
        dut.cfg_req_i.value = 0
        dut.scrub_req_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        for cycle in range(INIT_CYCLES):
            await RisingEdge(dut.clk_i)
            if int(dut.init_done_o.value):
                break
        assert int(dut.init_done_o.value), "initializer not done in time"
        dut._log.info("store initialized after %d cycles", cycle)
        cocotb.start_soon(self.monitor())

    async def watchdog(self, cycles):
        """Fail the test once it runs past `cycles` clock cycles."""
        await ClockCycles(self.dut.clk_i, cycles)
        raise AssertionError(f"watchdog: the test ran past {cycles} cycles")

    async def monitor(self):
        dut = self.dut
        current = []
        first_match = None
        last_match = None
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.sec_total += int(dut.sec_count_o.value)
            self.ded_total += int(dut.ded_count_o.value)
            repeats = int(dut.repeat_count_o.value)
            if repeats:
                self.repeat_log.append((self.cycle, repeats))
            if int(dut.refine_done_i.value):
                self.refine_seen[ctl_slot(int(dut.refine_ctl_i.value))] = self.cycle
            if int(dut.match_valid_o.value):
                ctl = int(dut.ctl_o.value)
                match, indexes, halo = unpack_match(dut.match_o.value)
                current.append((int(dut.match_index_o.value), match, ctl, indexes, halo))
                start = self.starts[len(self.frames)]
                # An input is sampled here in the cycle after the design took it, so a match
                # that left on the refinement done is seen together with it
                refined = self.refine_seen.get(ctl_slot(ctl), -1)
                if not start <= refined <= self.cycle:
                    self.early.append((len(self.frames), self.cycle - start))
                if len(current) == 1:
                    first_match = self.cycle
                last_match = self.cycle
            if int(dut.done_o.value):
                start = self.starts[len(self.frames)]
                if current:
                    self.latency.append((first_match - start, last_match - start,
                                         self.cycle - start))
                else:
                    self.latency.append((None, None, self.cycle - start))
                self.frames.append((current, unpack_flags(dut.flags_o.value),
                                    int(dut.ctl_o.value)))
                current = []

    async def send_frame(self, lists_value, ctl, gap, halo_value=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        dut.ctl_i.value = ctl
        dut.list_i.value = lists_value
        self.starts.append(self.cycle)
        cocotb.start_soon(self.refine(ctl, self.refine_delay(len(self.starts) - 1)))
        cocotb.start_soon(self.halo(ctl, halo_value))
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        await ClockCycles(dut.clk_i, gap - 1)

    async def refine(self, ctl, delay):
        """Pulse the frame's refinement done `delay` cycles after its start."""
        dut = self.dut
        if delay:
            await ClockCycles(dut.clk_i, delay)
            await FallingEdge(dut.clk_i)
        dut.refine_done_i.value = 1
        dut.refine_ctl_i.value = ctl
        await FallingEdge(dut.clk_i)
        dut.refine_done_i.value = 0

    async def halo(self, ctl, value):
        """Give the frame's halos HALO_DELAY cycles after its start, held until the next."""
        dut = self.dut
        await ClockCycles(dut.clk_i, HALO_DELAY)
        await FallingEdge(dut.clk_i)
        dut.halo_valid_i.value = 1
        dut.halo_ctl_i.value = ctl
        dut.halo_i.value = value
        await FallingEdge(dut.clk_i)
        dut.halo_valid_i.value = 0

    async def drain(self, frames):
        for _ in range(200):
            if len(self.frames) >= frames:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"only {len(self.frames)} of {frames} frames done")

    async def bus(self, write, address, data=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cfg_req_i.value = ((1 << 56) | (int(write) << 55) | (CFG_ROAD << 52) |
                               (address << 32) | data)
        for _ in range(BUS_WAIT):
            await FallingEdge(dut.clk_i)
            response = int(dut.cfg_rsp_o.value)
            if response >> 33 & 1:
                dut.cfg_req_i.value = 0
                return bool(response >> 32 & 1), response & 0xFFFFFFFF
        raise AssertionError(f"no bus response at {address:#x}")

    async def set_mode(self, bank, mode):
        """Write a road bank's window mode and read it back."""
        error, _ = await self.bus(True, MODE_WINDOW + 4 * bank, mode)
        assert not error, f"window mode write to bank {bank} refused"
        error, value = await self.bus(False, MODE_WINDOW + 4 * bank)
        assert not error and value == mode, f"bank {bank} window mode reads {value:#x}"
        self.modes[bank] = mode

    async def scrub(self, ram, row):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for _ in range(SCRUB_WAIT):
            if int(dut.scrub_ready_o.value):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"scrub port not ready within {SCRUB_WAIT} cycles")
        dut.scrub_req_i.value = (1 << 16) | (ram << 12) | row
        await FallingEdge(dut.clk_i)
        dut.scrub_req_i.value = 0
        for _ in range(SCRUB_WAIT):
            response = int(dut.scrub_rsp_o.value)
            if response >> 18 & 1:
                return bool(response >> 17 & 1), bool(response >> 16 & 1), (response >> 12) & 0xF, \
                    response & 0xFFF
            await FallingEdge(dut.clk_i)
        raise AssertionError("no scrub response")


def check_frame(log, number, got, expected):
    """Compare one frame's matches, order, list indexes, flags and control with the model's."""
    matches, flags, ctl = got
    model_matches, overflow, road_ded, road_sec, frame_ctl, lists = expected
    assert ctl == frame_ctl, f"frame {number}: ctl {ctl:#x}, expected {frame_ctl:#x}"
    assert [m[0] for m in matches] == list(range(len(matches))), \
        f"frame {number}: match indexes {[m[0] for m in matches]}"
    for index, (_, _, match_ctl, _, _) in enumerate(matches):
        assert match_ctl == frame_ctl, f"frame {number}: match {index} ctl {match_ctl:#x}"
    got_matches = [m[1] for m in matches]
    want_matches = [match_fields(m) for m in model_matches]
    if got_matches != want_matches:
        for index in range(max(len(got_matches), len(want_matches))):
            left = got_matches[index] if index < len(got_matches) else None
            right = want_matches[index] if index < len(want_matches) else None
            if left != right:
                log.error("frame %d match %d: got %s, model %s", number, index, left, right)
        raise AssertionError(f"frame {number}: matches differ from the model")
    for index, (_, _, _, indexes, halo) in enumerate(matches):
        want_halo = tuple(model_matches[index].halo)
        assert halo == want_halo, f"frame {number}: match {index} halo marks {halo}, expected {want_halo}"
        # A halo segment has no list index and its field is zero
        want = tuple(0 if want_halo[region] else list_indexes(lists, model_matches[index])[region]
                     for region in range(P.REGIONS))
        assert indexes == want, \
            f"frame {number}: match {index} list indexes {indexes}, expected {want}"
    assert flags["count"] == len(model_matches), f"frame {number}: count {flags['count']}"
    assert flags["overflow"] == overflow, f"frame {number}: overflow {flags['overflow']}"
    assert flags["road_ded"] == road_ded, f"frame {number}: road_ded {flags['road_ded']}"
    assert flags["road_sec"] == road_sec, f"frame {number}: road_sec {flags['road_sec']}"


async def run_frames(bench, tables, rng, frames, make_frame, gaps):
    """Send frames, then compare every frame with the model and the repeat reference.

    Return each frame's expected matches, overflow, repeat count and window.
    """
    expected = []
    repeats_expected = []
    sec_expected = 0
    ded_expected = 0
    for number in range(frames):
        lists, bank, track_on, upsets, *rest = make_frame(number)
        halos = rest[0] if rest else None
        window = rest[1] if len(rest) > 1 else NO_WINDOW
        inner, middle, outer = lists
        for segment in inner:
            key = (bank, segment.position, segment.lo_axial >> 1)
            if not tables.written[key]:
                tables.write_row(*key, [random_road(rng, middle, outer, 0.7)
                                        for _ in range(P.ROAD_ENTRIES)])
        for segment, entry, bits in upsets(inner):
            tables.upset(rng, bank, segment.position, segment.lo_axial >> 1, entry, bits)
        roads, road_ded = tables.model_view(bank)
        road_sec = False
        repeats, marks = 0, set()
        if track_on:
            halo = SH.halo_segments(BUILD, halos)
            matches, overflow, ded_seen, repeats, marks = link_marked(
                lists, roads, road_ded, halo, bench.modes[bank], window, bench.marks)

            # Without a union the reference is the model's linker
            if not window[1]:
                plain = model.link(lists, roads, road_ded, WIRES, halo=halo,
                                   mode=bench.modes[bank])
                assert ([(match_fields(m), m.halo) for m in matches], overflow, ded_seen) == \
                    ([(match_fields(m), m.halo) for m in plain[0]], plain[1], plain[2]), \
                    f"frame {number}: the repeat reference differs from the model without a union"
            for segment in inner:
                states = tables.state[bank, segment.position, segment.lo_axial >> 1]
                road_sec |= bool((states == 1).any())
                sec_expected += int((states == 1).sum())
                ded_expected += int((states >= 2).sum())
        else:
            matches, overflow, ded_seen = [], False, False
        bench.marks = marks
        ctl = pack_ctl(number % 8, bank, track_on, window)
        expected.append((matches, overflow, ded_seen, road_sec, ctl, lists))
        repeats_expected.append(repeats)
        await bench.send_frame(pack_lists(rng, lists), ctl, gaps(number), pack_halos(halos))
        if number % 10 == 9:
            bench.dut._log.info("sent %d of %d frames", number + 1, frames)
    await bench.drain(frames)
    await ClockCycles(bench.dut.clk_i, 2)
    for number, (got, want) in enumerate(zip(bench.frames, expected)):
        check_frame(bench.dut._log, number, got, want)
        got_repeats = bench.repeats(number)
        assert got_repeats == repeats_expected[number], \
            f"frame {number}: {got_repeats} repeats, expected {repeats_expected[number]}"
    logged = sum(count for _, count in bench.repeat_log)
    assert logged == sum(repeats_expected), \
        f"{logged} repeats counted in all, expected {sum(repeats_expected)}"
    total = sum(len(want[0]) for want in expected)
    bench.dut._log.info("%d frames, %d matches, %d overflows and %d repeats agree with the model",
                        frames, total, sum(want[1] for want in expected), sum(repeats_expected))
    first_match = max((f for f, _, _ in bench.latency if f is not None), default=None)
    last_match = max((m for _, m, _ in bench.latency if m is not None), default=None)
    bench.dut._log.info("latest first match %s, latest last match %s and latest done %d cycles "
                        "after start", first_match, last_match, max(d for _, _, d in bench.latency))
    assert not bench.early, f"matches before their frame's refinement done: {bench.early[:5]}"
    assert bench.sec_total == sec_expected, f"SEC count {bench.sec_total}, expected {sec_expected}"
    assert bench.ded_total == ded_expected, f"DED count {bench.ded_total}, expected {ded_expected}"
    return [(want[0], want[1], repeats) for want, repeats in zip(expected, repeats_expected)]


@cocotb.test()
async def random_frames(dut):
    """Random kept lists and roads, both banks, SEC and DED upsets, tracking off now and then.

    Each frame's refinement done comes 0 to 20 cycles after its start, and no match may leave
    before it.
    """
    rng = random.Random(101)
    refine_rng = random.Random(102)
    bench = Bench(dut)
    bench.refine_delay = lambda number: refine_rng.randrange(REFINE_BUDGET + 8)
    await bench.start()
    tables = RoadTables(dut)

    def make_frame(number):
        lists = [random_list(rng, rng.randrange(P.SEG_CAP + 1)) for _ in range(P.REGIONS)]
        bank = rng.randrange(2)
        track_on = rng.random() > 0.1

        def upsets(inner):
            chosen = []
            for segment in inner:
                if rng.random() < 0.2:
                    chosen.append((segment, rng.randrange(P.ROAD_ENTRIES), rng.choice((1, 1, 2))))
            return chosen
        return lists, bank, track_on, upsets

    await run_frames(bench, tables, rng, 120, make_frame,
                     lambda number: rng.choice((24, 24, 25, 28, 32, 40)))


# Matching entries of each inner row; the last plan puts all 16 matches in the last two rows
SIXTEEN_PLAN = [[8, 8], [6, 6, 6], [8] * 8, [8], [4] * 4, [2] * 8, [0] * 6 + [8, 8]]


def sixteen_frames(rng, tables):
    """Frame maker for SIXTEEN_PLAN, every match through one wide road."""
    wide = model.encode_road(0, 8, 0, 8, 5)

    def make_frame(number):
        row_entries = SIXTEEN_PLAN[number % len(SIXTEEN_PLAN)]
        inner = random_list(rng, len(row_entries))
        middle = [model.RegionSegment(2 * rng.randrange(8), rng.randrange(16), 8, 0, 0, 0, 0)]
        outer = [model.RegionSegment(2 * rng.randrange(8) + 1, rng.randrange(16), 8, 0, 0, 0, 0)]
        for segment, entries in zip(inner, row_entries):
            key = (0, segment.position, segment.lo_axial >> 1)
            words = [wide if entry < entries else 0 for entry in range(P.ROAD_ENTRIES)]
            tables.write_row(*key, words)
        return [inner, middle, outer], 0, True, lambda inner: []
    return make_frame


@cocotb.test()
async def overflow_at_sixteen(dut):
    """Frames with 16 matches, with more, and with all 16 in the last two rows, 24 cycles apart."""
    rng = random.Random(202)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    plan = SIXTEEN_PLAN

    await run_frames(bench, tables, rng, 2 * len(plan), sixteen_frames(rng, tables),
                     lambda number: 24)
    overflows = [flags["overflow"] for _, flags, _ in bench.frames]
    counts = [flags["count"] for _, flags, _ in bench.frames]
    dut._log.info("counts %s, overflows %s", counts, overflows)
    assert max(counts) == P.TRACK_CAP and any(overflows)


@cocotb.test()
async def bus_and_scrub(dut):
    """Window writes and reads, range errors, corrected reads and scrub write-back."""
    rng = random.Random(303)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)

    # Write and read back words in both banks
    written = {}
    for _ in range(40):
        bank, position, slope_bin, entry = (rng.randrange(2), rng.randrange(POSITIONS),
                                            rng.randrange(BINS), rng.randrange(P.ROAD_ENTRIES))
        address = ROAD_WINDOW + 0x8000 * bank + 4 * (64 * position + 8 * slope_bin + entry)
        data = rng.getrandbits(32)
        error, _ = await bench.bus(True, address, data)
        assert not error, f"write error at {address:#x}"
        written[(bank, position, slope_bin, entry)] = (address, data & 0x7FFFFFFF)
    for key, (address, data) in written.items():
        error, value = await bench.bus(False, address)
        assert not error and value == data, f"read {value:#x} at {address:#x}, expected {data:#x}"
        stored = tables.peek(*key)
        assert stored == encode(data), f"stored word {stored:#x} at {address:#x}"
    dut._log.info("%d window writes read back", len(written))

    # Read corrected data after a single upset
    for key, (address, data) in list(written.items())[:10]:
        tables.upset(rng, *key, 1)
        error, value = await bench.bus(False, address)
        assert not error and value == data, f"corrected read {value:#x} at {address:#x}"

    # Refuse addresses outside the build
    if BUILD.name == "small":
        for position, slope_bin in ((64, 0), (0, 4), (127, 7)):
            address = ROAD_WINDOW + 4 * (64 * position + 8 * slope_bin)
            error, value = await bench.bus(False, address)
            assert error and value == 0, f"read at {address:#x} not refused"
            error, _ = await bench.bus(True, address, 1)
            assert error, f"write at {address:#x} not refused"
        dut._log.info("out-of-range window addresses refused")

    # Scrub: correct a single upset, leave a double one
    for index, (key, (address, data)) in enumerate(list(written.items())[:16]):
        bank, position, slope_bin, entry = key
        row = row_index(bank, position, slope_bin)
        if index >= 10:
            tables.upset(rng, *key, 2 if index % 2 else 1)
        corrected, uncorrectable, ram, got_row = await bench.scrub(entry, row)
        assert (ram, got_row) == (entry, row), f"scrub response names {ram}/{got_row}"
        stored = tables.peek(*key)
        if index >= 10 and index % 2:
            assert uncorrectable and not corrected, f"scrub of {address:#x}: no double error"
            assert stored != encode(data), "double upset rewritten"
        else:
            assert corrected and not uncorrectable, f"scrub of {address:#x}: no single error"
            assert stored == encode(data), f"scrub left {stored:#x} at {address:#x}"
    dut._log.info("scrub corrected singles and left doubles")

    # A clean word scrubs without error
    key, (address, data) = list(written.items())[20]
    corrected, uncorrectable, _, _ = await bench.scrub(key[3], row_index(*key[:3]))
    assert not corrected and not uncorrectable

    # Bus writes against scrubs keep the bus data
    for key in written:
        tables.refresh(*key)
    for round_index in range(20):
        key, (address, _) = list(written.items())[rng.randrange(len(written))]
        tables.upset(rng, *key, 1)
        data = rng.getrandbits(31)
        cocotb.start_soon(bench.scrub(key[3], row_index(*key[:3])))
        await ClockCycles(dut.clk_i, rng.randrange(4))
        error, _ = await bench.bus(True, address, data)
        assert not error
        await ClockCycles(dut.clk_i, 12)
        error, value = await bench.bus(False, address)
        assert not error and value == data, f"round {round_index}: read {value:#x}, wrote {data:#x}"
        tables.refresh(*key)
        assert tables.stored[key] == encode(data), f"round {round_index}: stored word differs"
    dut._log.info("bus writes survive concurrent scrubs")


@cocotb.test()
async def refine_hold_sixteen(dut):
    """The frames of the sixteen plan with refinement done at start and at the budget.

    A frame's matches wait for its refinement done. With the done REFINE_BUDGET cycles after
    start, the last match of every frame must leave no later than the latest last match with
    the done at start, which is the frame with all 16 matches in its last two rows.
    """
    rng = random.Random(404)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    frames = 2 * len(SIXTEEN_PLAN)
    latest = {}
    for delay in (0, REFINE_BUDGET):
        bench.clear()
        bench.refine_delay = lambda number, delay=delay: delay
        dut._log.info("refinement done %d cycles after start", delay)
        await run_frames(bench, tables, rng, frames, sixteen_frames(rng, tables), lambda number: 24)
        firsts = [first for first, _, _ in bench.latency if first is not None]
        lasts = [last for _, last, _ in bench.latency if last is not None]
        latest[delay] = max(lasts)
        dut._log.info("first match %d to %d and last match %d to %d cycles after start",
                      min(firsts), max(firsts), min(lasts), max(lasts))
        assert min(firsts) > delay, f"a match left {min(firsts)} cycles after start"
        await ClockCycles(dut.clk_i, 40)
    assert latest[REFINE_BUDGET] <= latest[0], \
        f"latest last match {latest[REFINE_BUDGET]} with the hold, {latest[0]} without"


def random_halo(rng, edge):
    """A halo of one edge: present most of the time, each band field filled at random."""
    band = 0
    for region in SH.BAND_REGIONS:
        for j in range(SH.BAND):
            if rng.random() < 0.4:
                value = 1 << 5 | rng.randrange(2) << 4 | rng.randrange(16)
                band |= value << (SH.FIELD_BITS * SH.field_index(region, j))
    present = rng.random() < 0.8
    complete = present and rng.random() < 0.7
    if not present:
        cause = rng.choice((SH.CAUSE_NONE, SH.CAUSE_MISSING, SH.CAUSE_BAD))
    else:
        cause = SH.CAUSE_NONE if complete else SH.CAUSE_DEGRADED
    return SH.Halo(present=present, complete=complete, cause=cause, band=band, edge=edge)


def edge_list(rng, count):
    """Kept region segments in ascending wire order, mostly next to the sector's edges."""
    near = list(range(12)) + list(range(POSITIONS - 12, POSITIONS))
    pool = near if rng.random() < 0.7 else list(range(POSITIONS))
    positions = sorted(rng.sample(pool, min(count, len(pool))))
    return [model.RegionSegment(
        wire=2 * position + rng.randrange(2), phi=rng.randrange(16), sum=rng.randrange(8, 13),
        lo_axial=rng.randrange(BUILD.slopes), lo_stereo=rng.randrange(BUILD.slopes),
        hits_axial=rng.randrange(64), hits_stereo=rng.randrange(64)) for position in positions]


def halo_targets(segments, halos, region):
    """Positions of a region's kept segments and of every filled band field, present or not."""
    targets = [segment.position for segment in segments]
    for edge, halo in enumerate(halos):
        for j in range(SH.BAND):
            if SH.band_field(halo.band, region, j) >> 5:
                targets.append(SH.halo_position(BUILD, edge, j))
    return targets


def halo_road(rng, inner_position, mode, middle_targets, outer_targets):
    """A road word whose windows often cover a target, given as the bank's mode encodes it."""
    def window(targets):
        length = rng.randrange(1, 9)
        if targets and rng.random() < 0.8:
            start = rng.choice(targets) - rng.randrange(length)
        else:
            start = rng.randrange(-SH.BAND - 8, POSITIONS + SH.BAND)
        if mode == model.RELATIVE and -64 <= start - inner_position < 64:
            low = start % 128
        elif mode == model.ABSOLUTE and 0 <= start < 128:
            low = start
        else:
            low = rng.randrange(128)
        return low, length
    middle_low, middle_len = window(middle_targets)
    outer_low, outer_len = window(outer_targets)
    word = model.encode_road(middle_low, middle_len, outer_low, outer_len, rng.randrange(1024))
    if rng.random() < 0.1:
        word &= ~1
    return word


def halo_frames(rng, tables, bench):
    """Frame maker with random halos and every inner row written for the frame's own targets."""
    def make_frame(number):
        inner = edge_list(rng, rng.randrange(P.SEG_CAP + 1))
        middle = edge_list(rng, rng.randrange(P.SEG_CAP + 1))
        outer = edge_list(rng, rng.randrange(P.SEG_CAP + 1))
        halos = (random_halo(rng, SH.LOWER), random_halo(rng, SH.UPPER))
        bank = rng.randrange(2)
        middle_targets = halo_targets(middle, halos, 1)
        outer_targets = halo_targets(outer, halos, 2)
        for segment in inner:
            words = [halo_road(rng, segment.position, bench.modes[bank], middle_targets,
                               outer_targets) for _ in range(P.ROAD_ENTRIES)]
            tables.write_row(bank, segment.position, segment.lo_axial >> 1, words)
        track_on = rng.random() > 0.05
        return [inner, middle, outer], bank, track_on, lambda inner: [], halos
    return make_frame


def halo_match_count(bench):
    """Matches through a halo segment in the frames seen so far."""
    return sum(1 for matches, _, _ in bench.frames for match in matches if any(match[4]))


@cocotb.test()
async def halo_absolute(dut):
    """Random halos of both edges with both banks in absolute mode, 24 to 32 cycles apart."""
    rng = random.Random(505)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    await run_frames(bench, tables, rng, 100, halo_frames(rng, tables, bench),
                     lambda number: rng.choice((24, 24, 28, 32)))
    through = halo_match_count(bench)
    dut._log.info("%d matches through a halo segment", through)
    assert through > 0, "no match reached the halo"


@cocotb.test()
async def halo_relative(dut):
    """Random halos with bank 0 in relative and bank 1 in absolute mode, then the modes swapped."""
    rng = random.Random(606)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    for modes in ((model.RELATIVE, model.ABSOLUTE), (model.ABSOLUTE, model.RELATIVE)):
        bench.clear()
        for bank, mode in enumerate(modes):
            await bench.set_mode(bank, mode)
        dut._log.info("window modes %s", modes)
        await run_frames(bench, tables, rng, 100, halo_frames(rng, tables, bench),
                         lambda number: rng.choice((24, 24, 28, 32)))
        lower = sum(1 for matches, _, _ in bench.frames for match in matches
                    if min(match[1][0][2], match[1][0][4]) + match[1][0][0] + WIRES // 2 < 0)
        dut._log.info("%d matches through a halo segment, %d of them through the lower halo",
                      halo_match_count(bench), lower)
        assert lower > 0, "no match reached the lower halo"
        await ClockCycles(dut.clk_i, 40)


@cocotb.test()
async def window_mode_words(dut):
    """Window mode words: reset value, bit 0 only, both banks apart, and refused addresses."""
    bench = Bench(dut)
    await bench.start()
    for bank in range(2):
        error, value = await bench.bus(False, MODE_WINDOW + 4 * bank)
        assert not error and value == 0, f"bank {bank} window mode resets to {value:#x}"
    error, _ = await bench.bus(True, MODE_WINDOW + 4, 0xFFFFFFFF)
    assert not error
    for bank, want in ((0, 0), (1, 1)):
        error, value = await bench.bus(False, MODE_WINDOW + 4 * bank)
        assert not error and value == want, f"bank {bank} window mode reads {value:#x}"
    error, _ = await bench.bus(True, MODE_WINDOW + 4, 0xFFFFFFFE)
    assert not error
    error, value = await bench.bus(False, MODE_WINDOW + 4)
    assert not error and value == 0, f"bit 0 clear reads {value:#x}"
    for address in (MODE_WINDOW + 8, MODE_WINDOW + 0x100, MODE_WINDOW + 0x8000):
        error, value = await bench.bus(False, address)
        assert error and value == 0, f"read at {address:#x} not refused"
        error, _ = await bench.bus(True, address, 1)
        assert error, f"write at {address:#x} not refused"
    for bank in range(2):
        await bench.set_mode(bank, model.RELATIVE)
    dut._log.info("window mode words read back and stray addresses refused")


def segment(position, phi, lo_axial=0):
    """A kept region segment at an even wire."""
    return model.RegionSegment(wire=2 * position, phi=phi, sum=8, lo_axial=lo_axial, lo_stereo=0,
                               hits_axial=0x3F, hits_stereo=0x3F)


def scripted_frames(tables, script):
    """Frame maker for a script of frames in bank 0, each with its lists, road rows and window.

    An inner segment without a row in its frame gets an empty row.
    """
    def make_frame(number):
        lists, rows, window = script[number]
        for inner in lists[0]:
            key = (inner.position, inner.lo_axial >> 1)
            words = rows.get(key, [])
            tables.write_row(0, *key, words + [0] * (P.ROAD_ENTRIES - len(words)))
        return lists, 0, True, lambda inner: [], None, window
    return make_frame


def check_script(dut, results, tracks, repeats, overflows=None):
    """Compare the reference's outcome of a script with the outcome it was written for."""
    got = ([len(matches) for matches, _, _ in results], [count for _, _, count in results])
    dut._log.info("tracks %s and repeats %s per frame", *got)
    assert got == (tracks, repeats), f"the reference gives {got}, the script {(tracks, repeats)}"
    if overflows is not None:
        assert [overflow for _, overflow, _ in results] == overflows


def road(middle_low, middle_len, outer_low, outer_len, class_id):
    return model.encode_road(middle_low, middle_len, outer_low, outer_len, class_id)


@cocotb.test()
async def union_pick_rule(dut):
    """A re-found track whose window also holds a new segment below its old one, and the mirror.

    Track A (inner 20, middle 47, outer 60) is reported first. The next frame holds A again and a
    new track B whose middle segment at 45 lies in A's middle window 44 to 48, so A must take its
    old segment and be a repeat. Then a new track C takes its new middle segment at 48 over B's
    old one at 45, and without the union the same frame reports both with the lowest picks.
    """
    rng = random.Random(707)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    window_on = (True, True, 1, 2)
    rows = {(20, 0): [road(44, 5, 58, 5, 11)], (30, 0): [road(43, 4, 50, 4, 12)],
            (36, 0): [road(44, 5, 58, 5, 13)]}
    third = [[segment(30, 9), segment(36, 2)], [segment(45, 12), segment(48, 1)],
             [segment(52, 3), segment(61, 0)]]
    script = [
        ([[segment(20, 5)], [segment(47, 6)], [segment(60, 7)]], rows, (True, False, 1, 2)),
        ([[segment(20, 5), segment(30, 9)], [segment(45, 12), segment(47, 6)],
          [segment(52, 3), segment(60, 7)]], rows, window_on),
        (third, rows, window_on),
        (third, rows, NO_WINDOW),
    ]
    results = await run_frames(bench, tables, rng, len(script), scripted_frames(tables, script),
                               lambda number: 32)
    check_script(dut, results, [1, 1, 1, 2], [0, 1, 1, 0])
    middle_offsets = [[match.offsets[2] for match in matches] for matches, _, _ in results]
    assert middle_offsets == [[54], [30], [24], [30, 18]], f"middle offsets {middle_offsets}"


@cocotb.test()
async def union_repeat_chain(dut):
    """A track found in three frames in a row is reported in the first only.

    Its segments move by one position or phi offset a frame, within tolerances of 1. In the
    fourth frame the inner segment moves by two positions and the track is reported again.
    """
    rng = random.Random(808)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    window_on = (True, True, 1, 1)
    rows = {(position, 1): [road(30, 8, 47, 8, 21)] for position in (10, 11, 12, 14)}
    script = [
        ([[segment(10, 4, 2)], [segment(33, 8)], [segment(50, 10)]], rows, window_on),
        ([[segment(11, 5, 2)], [segment(34, 8)], [segment(50, 11)]], rows, window_on),
        ([[segment(12, 5, 2)], [segment(35, 9)], [segment(51, 11)]], rows, window_on),
        ([[segment(14, 5, 2)], [segment(35, 9)], [segment(51, 11)]], rows, window_on),
    ]
    results = await run_frames(bench, tables, rng, len(script), scripted_frames(tables, script),
                               lambda number: rng.choice((24, 28)))
    check_script(dut, results, [1, 0, 0, 1], [0, 1, 1, 0])


@cocotb.test()
async def union_repeats_at_cap(dut):
    """Repeats take no track place, and a match dropped by the cap marks nothing.

    The first frame reports 16 tracks from three inner rows. The next frame repeats those 16
    matches, around 16 new tracks and 8 matches past the cap. The third frame holds only the
    inner segment whose matches were dropped, and reports them as tracks.
    """
    rng = random.Random(909)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    window_on = (True, True, 0, 0)
    wide = road(36, 8, 52, 8, 5)
    rows = {(2, 0): [wide] * 8, (4, 0): [wide] * 7, (8, 0): [wide] * 8, (12, 0): [wide] * 8,
            (16, 0): [wide] * 8, (20, 0): [wide]}
    middle = [segment(40, 3), segment(42, 3)]
    outer = [segment(56, 3), segment(57, 3)]
    script = [
        ([[segment(2, 1), segment(4, 2), segment(20, 3)], middle[:1], outer[:1]], rows, window_on),
        ([[segment(2, 1), segment(4, 2), segment(8, 4), segment(12, 5), segment(16, 6),
           segment(20, 3)], middle, outer], rows, window_on),
        ([[segment(16, 6)], middle, outer], rows, window_on),
    ]
    results = await run_frames(bench, tables, rng, len(script), scripted_frames(tables, script),
                               lambda number: 40)
    check_script(dut, results, [16, 16, 8], [0, 16, 0], [False, True, False])


@cocotb.test()
async def union_eighth_row(dut):
    """Frames 24 cycles apart whose track is re-found on the eighth inner segment.

    The marks of a frame's last row must be written before the next frame's seen stage.
    """
    rng = random.Random(1010)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    inner = [segment(position, position % 16) for position in (3, 9, 15, 21, 27, 33, 39, 45)]
    lists = [inner, [segment(50, 7)], [segment(58, 8)]]
    rows = {(45, 0): [road(48, 4, 56, 4, 9)]}
    script = [(lists, rows, (True, False, 1, 2))] + [(lists, rows, (True, True, 1, 2))] * 3
    results = await run_frames(bench, tables, rng, len(script), scripted_frames(tables, script),
                               lambda number: 24)
    check_script(dut, results, [1, 0, 0, 0], [0, 1, 1, 1])


@cocotb.test()
async def union_tolerances(dut):
    """Every position and phi tolerance, with each segment moved by up to one past it.

    Each pair of frames reports a track and then finds it again with its three segments moved.
    The second frame's match is a repeat exactly when every move is within the tolerances.
    """
    rng = random.Random(1111)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    script = []
    wanted = []
    for pos_tol in range(4):
        for phi_tol in range(4):
            for _ in range(3):
                base = [rng.randrange(4, 16), rng.randrange(24, 36), rng.randrange(44, 56)]
                phis = [rng.randrange(4, 12) for _ in range(3)]
                moved, moved_phis, within = [], [], True
                for region in range(P.REGIONS):
                    step = rng.randrange(-pos_tol - 1, min(pos_tol + 1, 3) + 1)
                    turn = rng.randrange(-phi_tol - 1, phi_tol + 2)
                    moved.append(base[region] + step)
                    moved_phis.append(phis[region] + turn)
                    within &= abs(step) <= pos_tol and abs(turn) <= phi_tol
                rows = {(base[0], 0): [road(base[1] - 4, 8, base[2] - 4, 8, 30)],
                        (moved[0], 0): [road(base[1] - 4, 8, base[2] - 4, 8, 31)]}
                first = [[segment(base[r], phis[r])] for r in range(P.REGIONS)]
                second = [[segment(moved[r], moved_phis[r])] for r in range(P.REGIONS)]
                window = (True, True, pos_tol, phi_tol)
                script += [(first, rows, (False, False, pos_tol, phi_tol)),
                           (second, rows, window)]
                wanted.append(within)
    results = await run_frames(bench, tables, rng, len(script), scripted_frames(tables, script),
                               lambda number: rng.choice((24, 28, 32)))
    got = [repeats == 1 for _, _, repeats in results[1::2]]
    assert got == wanted, "the reference's repeats differ from the moves within the tolerances"
    for number, (matches, _, repeats) in enumerate(results):
        assert len(matches) + repeats == 1, f"frame {number}: {len(matches)} tracks, {repeats} repeats"
    dut._log.info("%d of %d pairs repeated", sum(wanted), len(wanted))


def moved_segments(rng, segments, keep, spread, fresh):
    """Segments that come back with probability keep, moved by up to spread, then the fresh ones."""
    kept = {}
    for old in segments:
        if rng.random() < keep:
            position = min(max(old.position + rng.randrange(-spread, spread + 1), 0), POSITIONS - 1)
            phi = min(max(old.phi + rng.randrange(-3, 4), 0), 15)
            kept[position] = model.RegionSegment(
                2 * position + rng.randrange(2), phi, old.sum, old.lo_axial, old.lo_stereo,
                old.hits_axial, old.hits_stereo)
    for new in fresh():
        kept.setdefault(new.position, new)
    return [kept[position] for position in sorted(kept)][:P.SEG_CAP]


def union_frames(rng, tables, bench):
    """Frame maker whose segments mostly come back moved a little, with halos and random windows."""
    previous = [[], [], []]

    def moved(segments):
        return moved_segments(rng, segments, 0.7, 2, lambda: edge_list(rng, rng.randrange(4)))

    def make_frame(number):
        lists = [moved(segments) for segments in previous]
        previous[:] = lists
        inner, middle, outer = lists
        halos = (random_halo(rng, SH.LOWER), random_halo(rng, SH.UPPER))
        bank = rng.randrange(2)
        middle_targets = halo_targets(middle, halos, 1)
        outer_targets = halo_targets(outer, halos, 2)
        for inner_segment in inner:
            words = [halo_road(rng, inner_segment.position, bench.modes[bank], middle_targets,
                               outer_targets) for _ in range(P.ROAD_ENTRIES)]
            tables.write_row(bank, inner_segment.position, inner_segment.lo_axial >> 1, words)
        two_frame = rng.random() < 0.9
        window = (two_frame, two_frame and rng.random() < 0.9, rng.randrange(4), rng.randrange(4))
        track_on = rng.random() > 0.05
        return lists, bank, track_on, lambda inner: [], halos, window
    return make_frame


@cocotb.test()
async def union_random(dut):
    """Random frames whose segments come back moved, with halos, both window modes and unions."""
    rng = random.Random(1212)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    await bench.set_mode(0, model.RELATIVE)
    results = await run_frames(bench, tables, rng, 150, union_frames(rng, tables, bench),
                               lambda number: rng.choice((24, 24, 28, 32)))
    repeats = sum(count for _, _, count in results)
    dut._log.info("%d repeats in %d frames", repeats, len(results))
    assert repeats > 0, "no repeat in the run"


def dense_union_frames(rng, tables, bench):
    """Frame maker with full lists that come back moved, dense halos and eight matching entries.

    Every frame has a union and the widest tolerances that its random draw allows, so that most
    rows hold repeats beside new matches and the 16-track cap is reached in most frames.
    """
    previous = [edge_list(rng, P.SEG_CAP) for _ in range(P.REGIONS)]

    def moved(segments):
        return moved_segments(rng, segments, 0.85, 3, lambda: edge_list(rng, P.SEG_CAP))

    def dense_halo(edge):
        halo = random_halo(rng, edge)
        band = halo.band
        for region in SH.BAND_REGIONS:
            for j in range(SH.BAND):
                if rng.random() < 0.5:
                    value = 1 << 5 | rng.randrange(2) << 4 | rng.randrange(16)
                    band |= value << (SH.FIELD_BITS * SH.field_index(region, j))
        return SH.Halo(present=halo.present, complete=halo.complete, cause=halo.cause, band=band,
                       edge=edge)

    def make_frame(number):
        lists = [moved(segments) for segments in previous]
        previous[:] = lists
        inner, middle, outer = lists
        halos = (dense_halo(SH.LOWER), dense_halo(SH.UPPER))
        bank = rng.randrange(2)
        middle_targets = halo_targets(middle, halos, 1)
        outer_targets = halo_targets(outer, halos, 2)
        for inner_segment in inner:
            words = [halo_road(rng, inner_segment.position, bench.modes[bank], middle_targets,
                               outer_targets) | 1 for _ in range(P.ROAD_ENTRIES)]
            tables.write_row(bank, inner_segment.position, inner_segment.lo_axial >> 1, words)
        window = (True, number > 0, rng.choice((1, 2, 3, 3)), rng.choice((1, 2, 3, 3)))
        return lists, bank, True, lambda inner: [], halos, window
    return make_frame


@cocotb.test()
async def union_dense_at_floor(dut):
    """Full lists, dense halos and eight matching entries a row, every frame 24 cycles apart.

    Most rows mix repeats with new matches and most frames reach the 16-track cap, so repeats
    that take a place, marks of dropped matches and marks that miss the next seen stage show.
    """
    rng = random.Random(1313)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    await bench.set_mode(0, model.RELATIVE)
    results = await run_frames(bench, tables, rng, 120, dense_union_frames(rng, tables, bench),
                               lambda number: 24)
    repeats = sum(count for _, _, count in results)
    capped = sum(1 for _, overflow, _ in results if overflow)
    dut._log.info("%d repeats, %d frames past the cap in %d frames", repeats, capped, len(results))
    assert repeats > 100 and capped > 10, "the stimulus reaches too few repeats or caps"


@cocotb.test()
async def union_marks_cleared_by_reset(dut):
    """A reset between two frames clears the marks, so a union after it finds nothing seen.

    Frame 0 reports one track. The linker is reset, and frame 1 holds the same three segments
    with its union flag set. With the marks cleared the match is reported again and is no repeat.
    """
    rng = random.Random(1414)
    bench = Bench(dut)
    await bench.start()
    tables = RoadTables(dut)
    rows = {(20, 0): [road(44, 5, 58, 5, 11)]}
    track = [[segment(20, 5)], [segment(47, 6)], [segment(60, 7)]]
    script = [(track, rows, (True, False, 1, 2))]
    results = await run_frames(bench, tables, rng, 1, scripted_frames(tables, script),
                               lambda number: 32)
    check_script(dut, results, [1], [0])

    dut._log.info("reset between the frames")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for cycle in range(INIT_CYCLES):
        await RisingEdge(dut.clk_i)
        if int(dut.init_done_o.value):
            break
    assert int(dut.init_done_o.value), "initializer not done in time after the reset"
    dut._log.info("store initialized again after %d cycles", cycle)

    bench.clear()
    bench.marks = set()
    script = [(track, rows, (True, True, 1, 2))]
    results = await run_frames(bench, tables, rng, 1, scripted_frames(tables, script),
                               lambda number: 32)
    check_script(dut, results, [1], [0])
