# Refinement unit tests

import os
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import tracks as T

TOPLEVEL = "fsy_drift_refine"
BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
CLOCK_NS = 2
BANKS = 2
SLOTS = 8
RESET_CYCLES = 4

# Frame schedule in cycles
FRAME_CYCLES = 32
LIST_DELAY = BUILD.slopes + 16
DONE_DELAY = 12
FIRST_RELEASE = 4
WATCHDOG_CYCLES = 2000

# Packed widths
ENTRY_W = 16
ENTRY_PLACES = 24
LANE_W = ENTRY_W * ENTRY_PLACES
ENTRY_VALID_BIT = 15
RSEG_W = 37
SHIFT_W = 3 * P.LAYERS
NOMINAL_W = 5 * P.LAYERS
DISTANCE_W = 64
CORR_W = 6
CORR_FIELD_W = CORR_W + 1
RSEG_CORR_W = 2 * CORR_FIELD_W
INDEX_W = 3
CFG_W = 52
CTL_TABLE_BANK_LSB = CFG_W
CTL_MASK_BANK_LSB = CFG_W + 1
# The union flag lies between the banks and the slot
CTL_SLOT_LSB = CFG_W + 3


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def pack_fields(fields):
    """Pack (value, width) pairs, the first one lowest."""
    word, low = 0, 0
    for value, width in fields:
        word |= (int(value) & ((1 << width) - 1)) << low
        low += width
    return word


def pack_cfg(cfg):
    fields = [(cfg["share_ctrl"], 3), (cfg["refine_on"], 1), (cfg["track_on"], 1),
              (cfg["slope_tol"], 4), (cfg["filter_min"], 3), (cfg["bleed"], 2),
              (cfg["dead_credit"], 3)]
    fields += [(value, 4) for value in cfg["region_min"]]
    fields += [(value, 3) for value in cfg["sl_min"]]
    return pack_fields(fields)


def pack_ctl(cfg, slot, mask_bank, table_bank):
    return (slot << CTL_SLOT_LSB | mask_bank << CTL_MASK_BANK_LSB
            | table_bank << CTL_TABLE_BANK_LSB | pack_cfg(cfg))


def pack_segment(segment, valid=True):
    return pack_fields([(segment.hits_stereo, 6), (segment.hits_axial, 6), (segment.lo_stereo, 4),
                        (segment.lo_axial, 4), (segment.sum, 4), (segment.phi, 4),
                        (segment.wire, 8), (int(valid), 1)])


def pack_lists(rng, lists):
    """Pack three kept lists; entries past a list's end carry random fields with valid clear."""
    value = 0
    for region, segments in enumerate(lists):
        for index in range(P.SEG_CAP):
            if index < len(segments):
                word = pack_segment(segments[index])
            else:
                word = int(rng.integers(0, 1 << (RSEG_W - 1)))
            value |= word << ((region * P.SEG_CAP + index) * RSEG_W)
    return value


def pack_entries(rng, entries):
    """Pack six lanes' entry lists; unused places carry random fields with valid clear."""
    value = 0
    for lane in range(P.LANES):
        words = list(entries[lane]) if entries is not None and entries[lane] else []
        for place in range(ENTRY_PLACES):
            if place < len(words):
                word = int(words[place])
            else:
                word = int(rng.integers(0, 1 << ENTRY_VALID_BIT))
            value |= word << (lane * LANE_W + place * ENTRY_W)
    return value


def pack_patterns(rows, pack, width):
    """Pack one row per pattern of each bank, bank 0's patterns lowest."""
    value = 0
    for bank, table in enumerate(rows):
        for slope in range(BUILD.slopes):
            value |= pack(table[slope]) << ((bank * BUILD.slopes + slope) * width)
    return value


def pack_shift(tables):
    return pack_patterns([t.shift for t in tables], P.pack_shift_pattern, SHIFT_W)


def pack_nominal(tables):
    return pack_patterns([t.nominal for t in tables], DR.pack_nominal, NOMINAL_W)


def pack_distance(tables):
    value = 0
    for bank, table in enumerate(tables):
        word = DR.pack_distance(table.distance, 0) | DR.pack_distance(table.distance, 1) << 32
        value |= word << (bank * DISTANCE_W)
    return value


def corr_field(correction):
    assert -(1 << (CORR_W - 1)) <= correction.value < 1 << (CORR_W - 1), \
        f"model correction {correction.value} does not fit the port"
    return int(correction.refined) << CORR_W | (correction.value & ((1 << CORR_W) - 1))


def describe(field):
    value = field & ((1 << CORR_W) - 1)
    if value >> (CORR_W - 1):
        value -= 1 << CORR_W
    return f"{value:+d}{' refined' if field >> CORR_W & 1 else ''}"


def bank_tables():
    """Bank 0 at the reset defaults, bank 1 with other nominal crossings and distances."""
    first = F.Tables(BUILD)
    second = F.Tables(BUILD, nominal=(-first.nominal).astype(np.int8),
                      distance=np.minimum(first.distance + 1, 15).astype(np.int8))
    return [first, second]


@dataclass
class Frame:
    number: int
    slot: int
    bank: int
    ctl: int
    entries: int
    lists: int
    counts: list
    expected: list
    refined: int
    release: int = 0
    list_done: int = 0
    done: int = None


def plan_frames(rng, tables):
    """Frames with timed tracks and noise, one with refinement off and one without entries."""
    shapes = [
        dict(tracks=4, refine=True, timed=True),
        dict(tracks=8, refine=True, timed=True),
        dict(tracks=8, refine=False, timed=True),
        dict(tracks=8, refine=True, timed=True, inefficiency=0.15),
        dict(tracks=6, refine=True, timed=False),
        dict(tracks=8, refine=True, timed=True),
        dict(tracks=0, refine=True, timed=True),
    ]
    frames = []
    for number, shape in enumerate(shapes):
        bank = number % BANKS
        table = tables[bank]
        timed = T.generate_timed_frame(rng, BUILD, tracks=shape["tracks"], occupancy=0.003,
                                       inefficiency=shape.get("inefficiency", 0.0),
                                       distance=table.distance, timed=shape["timed"])
        entries = timed.entries if shape["timed"] else None
        cfg = P.default_config()
        cfg["refine_on"] = shape["refine"]
        result = F.run_frame(timed.hits, table, cfg, tracking=False, entries=entries)

        # Pad every region to eight indexes
        expected = []
        for region in range(P.REGIONS):
            pairs = list(result.corrections[region])
            pairs += [(DR.UNREFINED, DR.UNREFINED)] * (P.SEG_CAP - len(pairs))
            expected.append([corr_field(axial) | corr_field(stereo) << CORR_FIELD_W
                             for axial, stereo in pairs])
        refined = sum(axial.refined + stereo.refined
                      for pairs in result.corrections for axial, stereo in pairs)

        slot = number % SLOTS
        frames.append(Frame(
            number=number, slot=slot, bank=bank,
            ctl=pack_ctl(cfg, slot, bank, 1 - bank),
            entries=pack_entries(rng, entries),
            lists=pack_lists(rng, result.region_lists),
            counts=[len(kept) for kept in result.region_lists],
            expected=expected, refined=refined,
            release=FIRST_RELEASE + number * FRAME_CYCLES))
        frames[-1].list_done = frames[-1].release + LIST_DELAY
    return frames


def read_order(region):
    """Index 7 first, in the cycle of done, then the others rotated by region."""
    others = [(region + step) % (P.SEG_CAP - 1) for step in range(P.SEG_CAP - 1)]
    return [P.SEG_CAP - 1] + others


def read_word(slot, indexes):
    return slot, sum(index << (INDEX_W * region) for region, index in enumerate(indexes))


async def start(dut, tables):
    # Hold reset before the first clock edge, because the start state is random
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    for name in ("release_i", "release_ctl_i", "entries_i", "list_done_i", "list_ctl_i", "list_i",
                 "corr_read_i", "corr_slot_i", "corr_index_i"):
        getattr(dut, name).value = 0
    dut.shift_i.value = pack_shift(tables)
    dut.nominal_i.value = pack_nominal(tables)
    dut.distance_i.value = pack_distance(tables)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class Reader:
    """Queued correction reads, one a cycle, each checked in the cycle after it."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = []
        self.pending = None
        self.last = None
        self.checked = 0
        self.errors = []

    def add(self, frame, label):
        orders = [read_order(region) for region in range(P.REGIONS)]
        for step in range(P.SEG_CAP):
            indexes = [orders[region][step] for region in range(P.REGIONS)]
            self.queue.append((frame, indexes, label))

    def sample(self, cycle):
        """Check the read of the previous cycle, or that corr_o held when there was none."""
        if self.pending is None and self.last is None:
            return
        value = read(self.dut.corr_o)
        if self.pending is None:
            if value != self.last:
                self.errors.append(f"cycle {cycle}: corr_o changed from {self.last:#x} to {value:#x} "
                                   "with no read")
            self.last = value
            return
        frame, indexes, label = self.pending
        for region, index in enumerate(indexes):
            got = value >> (RSEG_CORR_W * region) & ((1 << RSEG_CORR_W) - 1)
            want = frame.expected[region][index]
            self.checked += 1
            if got != want:
                mask = (1 << CORR_FIELD_W) - 1
                self.errors.append(
                    f"frame {frame.number} slot {frame.slot} region {region} index {index} ({label}): "
                    f"axial {describe(got & mask)}, stereo {describe(got >> CORR_FIELD_W)}, "
                    f"model axial {describe(want & mask)}, stereo {describe(want >> CORR_FIELD_W)}")
        self.pending = None
        self.last = value

    def drive(self):
        """Issue the next queued read in this cycle, if any."""
        if not self.queue:
            self.dut.corr_read_i.value = 0
            return
        frame, indexes, label = self.queue.pop(0)
        slot, word = read_word(frame.slot, indexes)
        self.dut.corr_read_i.value = 1
        self.dut.corr_slot_i.value = slot
        self.dut.corr_index_i.value = word
        self.pending = (frame, indexes, label)

    @property
    def idle(self):
        return not self.queue and self.pending is None


@cocotb.test()
async def test_corrections_at_done(dut):
    """Every index of every region reads the model's corrections from the cycle of done_o.

    Seven frames are released 32 cycles apart, each with its compactor done one finder cycle
    per pattern plus 16 cycles after its release, as at the top level. The frames alternate
    between the two table banks, with the other bank as the road bank, and cover refinement
    off, a frame without entries and an empty frame. In the cycle of each done_o all three
    regions read index 7, written last, and then the other seven indexes in the following
    cycles, one region index order per region. After the last frame every slot is read again.
    """
    rng = np.random.default_rng(SEED + 33)
    tables = bank_tables()
    frames = plan_frames(rng, tables)
    for frame in frames:
        dut._log.info(f"frame {frame.number}: slot {frame.slot}, bank {frame.bank}, kept {frame.counts}, "
                      f"{frame.refined} superlayer segments refined by the model")
    await start(dut, tables)

    releases = {frame.release: frame for frame in frames}
    list_dones = {frame.list_done: frame for frame in frames}
    waiting = list(frames)
    reader = Reader(dut)
    reread = False
    for cycle in range(WATCHDOG_CYCLES):
        await FallingEdge(dut.clk_i)
        reader.sample(cycle)

        # Match done_o to the oldest frame and read from this cycle on
        if read(dut.done_o):
            assert waiting, f"cycle {cycle}: done_o with no frame outstanding"
            frame = waiting.pop(0)
            frame.done = cycle
            assert cycle == frame.list_done + DONE_DELAY, \
                f"frame {frame.number}: done_o in cycle {cycle - frame.list_done} after the compactor's done"
            ctl = read(dut.ctl_o)
            assert ctl == frame.ctl, f"frame {frame.number}: ctl_o {ctl:#x}, expected {frame.ctl:#x}"
            reader.add(frame, "at done")
            dut._log.info(f"frame {frame.number}: done_o in cycle {DONE_DELAY} after the compactor's done, "
                          "reading from this cycle")

        # Drive the release and the compactor's done
        dut.release_i.value = int(cycle in releases)
        if cycle in releases:
            frame = releases[cycle]
            dut.release_ctl_i.value = frame.ctl
            dut.entries_i.value = frame.entries
        dut.list_done_i.value = int(cycle in list_dones)
        if cycle in list_dones:
            frame = list_dones[cycle]
            dut.list_ctl_i.value = frame.ctl
            dut.list_i.value = frame.lists
        reader.drive()

        # Read every slot again once the last frame is read
        if not waiting and reader.idle and not reread:
            reread = True
            dut._log.info("all frames done, reading every slot again")
            for frame in frames:
                reader.add(frame, "after the last frame")
        elif reread and reader.idle:
            break
    else:
        raise AssertionError(f"watchdog: {len(waiting)} frames without done_o after {WATCHDOG_CYCLES} cycles")

    # Two more cycles with no read, to check that corr_o holds
    for _ in range(2):
        await FallingEdge(dut.clk_i)
        reader.sample(cycle)

    for error in reader.errors[:20]:
        dut._log.error(error)
    assert not reader.errors, f"{len(reader.errors)} of {reader.checked} corrections differ from the model"
    dut._log.info(f"{reader.checked} corrections of {len(frames)} frames match the model, "
                  "index 7 read in the cycle of done_o")
