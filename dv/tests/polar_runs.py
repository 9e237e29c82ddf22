"""Refinement tables, bin words and tracks of chosen codes for the polar-angle refinement tests."""

import copy

import numpy as np
from cocotb.triggers import Timer

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import records as R
from fsymodel import scrub as SC
from fsymodel import secded as SD
from fsymodel import share as SH
from fsymodel import stream as S

import fsy_regs as RG
import hierarchy as HY
import share_ports as SP
import track_stimulus as TS
from frame_runs import FrameRun

POLAR_CTRL = 0x05C
POLAR_EN = 1 << 0
CODE_MIN, CODE_MAX = PL.CODE_MIN, PL.CODE_MAX
SCRUB_CTRL = 0x02C
SCRUB_INTERVAL_SHIFT = 4
# Bins that cover every code: 32 bins of 2,048 codes from the lowest code
WIDE_BINS = PL.Bins(CODE_MIN, CODE_MIN, 11, 11)


def signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def table_address(bank, index):
    return MB.polar_address(bank, index // PL.BINS, index % PL.BINS)


def bins_address(bank, j):
    return MB.polar_bins_address(bank, j)


# Bins of 256 codes from -4,096 in both codes, which spread_codes fills one word a track
SPREAD_BINS = PL.Bins(-4096, -4096, 8, 8)


def spread_codes(rng=None):
    """Codes that put track t in polar bin 2t and azimuth bin t of SPREAD_BINS, a word each.

    With rng each code moves by a random amount within its bin.
    """
    codes = []
    for track in range(2 * P.SEG_CAP):
        inside = (100, 50) if rng is None else tuple(int(v) for v in rng.integers(0, 256, 2))
        codes.append((1000 + 37 * track, SPREAD_BINS.polar_base + 256 * 2 * track + inside[0],
                      SPREAD_BINS.azimuth_base + 256 * track + inside[1]))
    return codes


def word_index(polar, azimuth, bins):
    """Table word that a track of these codes reads, by the specification's table."""
    polar_bin, azimuth_bin, _, _ = spec_refine(polar, azimuth, False, bins, 0)[2]
    return PL.BINS * polar_bin + azimuth_bin


def random_table(rng, value=600, slope=1500, zero=0.0):
    """1,024 table words with V and S drawn uniformly, a share of them left zero."""
    values = rng.integers(-value, value + 1, PL.WORDS)
    slopes = rng.integers(-slope, slope + 1, PL.WORDS)
    words = PL.table_words(values, slopes)
    if zero:
        words[rng.random(PL.WORDS) < zero] = 0
    return words


def sparse_table(rng, indexes, extra=16, **limits):
    """Random words at the given indexes and at `extra` random others, zero elsewhere."""
    full = random_table(rng, **limits)
    words = PL.empty_table()
    chosen = set(int(i) for i in indexes) | set(int(i) for i in rng.integers(0, PL.WORDS, extra))
    for index in chosen:
        words[index] = full[index]
    return words


def spec_refine(polar, azimuth, saturated, bins, word):
    """The refinement as the specification's table gives it, apart from the model.

    Return (refined polar code, saturation bit, (polar bin, azimuth bin, fraction, correction)).
    """
    polar_offset = polar - bins.polar_base
    azimuth_offset = azimuth - bins.azimuth_base
    assert -(1 << 16) <= polar_offset < 1 << 16 and -(1 << 16) <= azimuth_offset < 1 << 16
    polar_bin = min(max(polar_offset >> bins.polar_shift, 0), PL.BINS - 1)
    quotient = azimuth_offset >> bins.azimuth_shift
    if quotient < 0:
        azimuth_bin, fraction = 0, 0
    elif quotient > PL.BINS - 1:
        azimuth_bin, fraction = PL.BINS - 1, (1 << bins.azimuth_shift) - 1
    else:
        azimuth_bin, fraction = quotient, azimuth_offset - (quotient << bins.azimuth_shift)
    value, slope = signed16(word), signed16(int(word) >> 16)
    correction = value + ((slope * fraction) >> bins.azimuth_shift)
    assert -(1 << 16) <= correction < 1 << 16, "the correction leaves 17 bits"
    total = polar + correction
    refined = min(max(total, CODE_MIN), CODE_MAX)
    return refined, saturated or refined != total, (polar_bin, azimuth_bin, fraction, correction)


def trailers(packets):
    """Trailer of every received frame packet, by frame number."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            found[packet[0].data & SP.MASK32] = R.Trailer.unpack(packet[-1].data)
    return found


def track_records(packets):
    """Track beats of every received frame packet, by frame number."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            found[packet[0].data & SP.MASK32] = [R.unpack_track(b.data) for b in packet[R.TRACK_BEATS]]
    return found


def latencies(expected, packets):
    """Last beat minus anchor of every received frame packet, by frame number."""
    received = {p[0].data & SP.MASK32: p[-1].cycle for p in packets
                if R.split_tuser(p[0].user)[0] == R.KIND_STATUS}
    return {released.frame: received[released.frame] - released.anchor
            for released, _, _ in expected.frames if released.frame in received}


class CodeLayout:
    """Sixteen tracks in one frame, each of its own class, with codes that the class bases give.

    Every region keeps eight segments. Inner segment i links middle segment i + e and outer
    segment i + 3e (modulo 8) for entries e = 0 and 1, so track 2i + e is fitted with class
    classes[2i + e]. The coefficient rows have zero slopes, so a track's three codes are the
    three bases of its class.
    """

    TRACKS = 2 * P.SEG_CAP

    def __init__(self, build, rng, classes=None, tries=200):
        self.build = build
        cfg = dict(P.default_config(), track_on=True)
        for _ in range(tries):
            hits = TS.region_tracks(rng, build, (P.SEG_CAP,) * P.REGIONS)
            lists = F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
            rows = {(s.position, s.lo_axial >> 1) for s in lists[0]}
            if all(len(kept) == P.SEG_CAP for kept in lists) and len(rows) == P.SEG_CAP:
                break
        else:
            raise AssertionError("no layout with eight segments in every region")
        self.hits = hits
        self.lists = lists
        if classes is None:
            classes = [int(c) for c in rng.choice(P.CLASSES, self.TRACKS, replace=False)]
        self.classes = classes
        inner, middle, outer = lists
        self.roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
        for i, segment in enumerate(inner):
            row = (segment.position, segment.lo_axial >> 1)
            for e in range(2):
                mid = middle[(i + e) % P.SEG_CAP].position
                out = outer[(i + 3 * e) % P.SEG_CAP].position
                self.roads[row + (e,)] = F.encode_road(mid, 1, out, 1, classes[2 * i + e])

    def coefs(self, codes):
        """Coefficient rows whose bases are the (momentum, polar, azimuth) codes of each track."""
        coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
        for class_id, track in zip(self.classes, codes):
            for code, value in enumerate(track):
                coefs[class_id, 7 * code] = value
        return coefs

    def tables(self, codes, **polar):
        return F.Tables(self.build, roads=self.roads, coefs=self.coefs(codes), **polar)


class UpsetSchedule:
    """A bank schedule whose frames also see upsets of stored refinement and coefficient words.

    An upset made in cycle c reaches every frame that closes from c on. Make it with no frame
    in the pipeline, and after the last bus write to its word, which would clear it.
    """

    def __init__(self, schedule):
        self.schedule = schedule
        self.upsets = []

    def __getattr__(self, name):
        # Refuse special names and the wrapped schedule itself, which a copy asks for before
        # it has set them
        if name.startswith("__") or name == "schedule":
            raise AttributeError(name)
        return getattr(self.schedule, name)

    def add(self, cycle, bank, store, index, level):
        """Upset word `index` of a store ("polar": word index, "coef": (class, word))."""
        self.upsets.append((cycle, bank, store, index, level))

    def __call__(self, close):
        cfg, tables, table_bank, mask_bank = self.schedule(close)
        for cycle, bank, store, index, level in self.upsets:
            if close >= cycle and bank == table_bank:
                errors = tables.polar_errors if store == "polar" else tables.coef_errors
                errors[index] = level
        return cfg, tables, table_bank, mask_bank


class PolarTest(SP.ShareTest):
    """Refinement tables and bin words through the bus and the model's schedule."""

    WATCHDOG = 100_000

    def start_polar(self):
        self.start_share()
        self.schedule = UpsetSchedule(self.schedule)
        self.polar_on = False

    async def polar_ctrl(self, enable, settle=SP.CLEAR):
        cycle = await self.write_ok(POLAR_CTRL, POLAR_EN if enable else 0)
        self.polar_on = enable
        self.logger.info(f"POLAR_CTRL.EN {int(enable)} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    async def scrub_ctrl(self, enable, interval=1):
        value = interval << SCRUB_INTERVAL_SHIFT | int(enable)
        return await self.write_ok(SCRUB_CTRL, value)

    async def load_polar(self, bank, words=None, bins=None, previous=None):
        """Write the table words that differ from `previous` (zero when None) and both bin words.

        Return the number of writes.
        """
        writes = 0
        if words is not None:
            words = np.asarray(words, dtype=np.uint32)
            old = PL.empty_table() if previous is None else np.asarray(previous, dtype=np.uint32)
            for index in np.flatnonzero(words != old):
                await self.write_ok(table_address(bank, int(index)), int(words[index]))
                writes += 1
        if bins is not None:
            for j, word in enumerate(bins.words()):
                await self.write_ok(bins_address(bank, j), word)
                writes += 1
        return writes

    async def load_bank(self, bank, tables, words=None, bins=None, previous=None):
        """Roads, coefficients, window mode, refinement table and bin words into a shadow bank."""
        loader = SP.RecordedLoader(self)
        await loader.load_tables(bank, tables, previous)
        await self.write_ok(SP.road_mode_address(bank), tables.road_mode)
        writes = await self.load_polar(bank, words, bins,
                                       previous.polar if previous is not None else None)
        self.logger.info(f"{loader.writes + 1} road and coefficient words and {writes} "
                         f"refinement words into bank {bank}")

    async def swap_tables(self):
        """Write CTRL.TABLE_SWAP with TRACK_EN; a later release completes it."""
        self.track = RG.TRACK_EN
        cycle = await self.ctrl(RG.TABLE_SWAP)
        self.logger.info(f"table swap answered in cycle {cycle}")
        return cycle

    async def swap_with_frame(self, hits=None):
        """Swap the table banks and release one frame so that the swap completes."""
        await self.swap_tables()
        await self.bench.wait_cycles(SP.CLEAR)
        await self.run.send_and_wait([TS.empty_plane(self.build) if hits is None else hits],
                                     tail=8)
        await self.swap_done()
        self.logger.info(f"table swap done by cycle {self.bench.cycle}")

    # Upsets of stored words
    def location(self, bank, index, store="polar"):
        """RAM model location of a refinement word index or a coefficient (class, word)."""
        if store == "polar":
            return "polar", 0, SC.polar_row(bank, index // PL.BINS, index % PL.BINS)
        class_id, word = index
        return "coef", word, SC.coef_row(bank, class_id)

    def stored(self, bank, index, store="polar"):
        return HY.stored_word(self.bench.dut, *self.location(bank, index, store))

    async def upset(self, bank, index, bits, store="polar"):
        """Flip bits of one stored word and let the model's frames see it; return the level."""
        location = self.location(bank, index, store)
        before = HY.stored_word(self.bench.dut, *location)
        HY.flip_bits(self.bench.dut, *location, bits)
        await Timer(1, unit="ps")
        level = SC.scrub_word(HY.stored_word(self.bench.dut, *location))[1]
        assert level == (SD.SINGLE if len(bits) == 1 else SD.DOUBLE), \
            f"bits {bits} of {location} give level {level}"
        self.schedule.add(self.bench.cycle, bank, store, index, level)
        self.logger.info(f"bits {list(bits)} of {store} word {index} in bank {bank} flipped in "
                         f"cycle {self.bench.cycle}, stored {before:#x}")
        return level

    async def read_words(self, bank, indexes):
        return [await self.bus.read_ok(table_address(bank, index)) for index in indexes]

    async def read_bins(self, bank):
        return [await self.bus.read_ok(bins_address(bank, j)) for j in range(2)]

    async def write_expect(self, address, value, want):
        """A bus write whose response the test and the model both know; return the response cycle."""
        response, model = await self.write(address, value)
        assert response == model == want, \
            f"write of {value:#x} to {address:#x} got {response}, the model says {model}, want {want}"
        return self.bench.cycle


class SpreadTest(PolarTest):
    """Sixteen tracks a frame, each reading its own refinement word of bank 1 under BINS."""

    BINS = SPREAD_BINS

    async def setup_spread(self, rng_codes=False):
        """Load the layout, codes and a random table into bank 1 and swap it in with EN set."""
        self.start_polar()
        self.layout = CodeLayout(self.build, self.rng)
        self.codes = spread_codes(self.rng if rng_codes else None)
        self.tables = self.layout.tables(self.codes)
        self.reads = [word_index(p, a, self.BINS) for _, p, a in self.codes]
        assert len(set(self.reads)) == len(self.reads), "two tracks read one word"
        self.words = sparse_table(self.rng, self.reads)
        assert all(self.words[self.reads]), "a track reads a zero word"
        await self.wait_init()
        await self.load_bank(1, self.tables, self.words, self.BINS)
        await self.swap_with_frame()
        await self.polar_ctrl(True)

    def reset_cycle_in_last_hits(self):
        """A cycle in the second half of the last frame's hit beats that carries no output beat.

        The bench reads the quiet outputs in the cycle in which rst_ni falls, so the reset must
        not fall on an output beat.
        """
        build = self.build
        frames, _ = S.run_lanes(self.run.lanes, build, None, copy.deepcopy(self.schedule),
                                share=SH.ShareInput())
        busy = {cycle for packet in O.run_output(frames)[0] for cycle in packet.cycles}
        hit_cycles = [cycle for cycle, _ in self.run.lanes[0][-build.hit_beats - 1:-1]]
        return next(cycle for cycle in hit_cycles[build.hit_beats // 2:] if cycle not in busy)

    def restart_after_reset(self):
        """Start a fresh frame run and model schedule for the block out of reset."""
        self.run = FrameRun(self, int(self.rng.integers(0, 1 << 32)))
        self.schedule = UpsetSchedule(MB.Schedule(self.build))
        self.events = []
        self.track = 0

    def closes(self):
        return [released.close for released in self.timing()]

    async def wait_after_close(self, close, after=1):
        """Wait until `after` cycles past a window's close."""
        await self.bench.wait_until(close + after)


class PolarLoad:
    """A refinement table and bin word in every bank that load_tables fills, for the tests of
    other features run with the refinement on.

    Mix it in ahead of a ShareTest class. The words are random over the whole table and the
    bins cover every code, so every track reads a word and most get a correction.
    """

    POLAR_BINS = WIDE_BINS
    polar_words = None

    async def load_tables(self, tables, mode, bank=1, swap=True):
        await self.wait_init()
        if self.polar_words is None:
            self.polar_words = random_table(np.random.default_rng(self.SEED + 500))
        for index in np.flatnonzero(self.polar_words):
            await self.write_ok(table_address(bank, int(index)), int(self.polar_words[index]))
        for j, word in enumerate(self.POLAR_BINS.words()):
            await self.write_ok(bins_address(bank, j), word)
        self.logger.info(f"refinement table and bin word into bank {bank}")
        return await super().load_tables(tables, mode, bank, swap)

    async def enable_polar(self, enable=True, settle=SP.CLEAR):
        cycle = await self.write_ok(POLAR_CTRL, POLAR_EN if enable else 0)
        self.logger.info(f"POLAR_CTRL.EN {int(enable)} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    def refinement_seen(self, expected, packets):
        """Tracks that the refinement changed, and frames whose trailer lacks EN."""
        changed = sum(track.polar != fitted.polar for _, _, result in expected.frames
                      for track, fitted in zip(result.tracks, result.fitted_tracks))
        off = [number for number, trailer in trailers(packets).items() if not trailer.polar_on]
        return changed, off
