"""Long random stress run at the ports, every record and register against the model."""

import bisect
import os
import re

import numpy as np
import pyuvm
from cocotb.triggers import Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

from fsymodel import banks as B
from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import replay as RP
from fsymodel import scrub as SC
from fsymodel import stream as S
from fsymodel import tables as TB

import coverage_points as CV
import fsy_regs as RG
import hierarchy as HY
import register_timeline as TL
import spy_access as SA
import stress_plan as SP
import track_stimulus as TS
from flows import plan_frames
from fsy_env import OKAY, FsyTest
from lane_stim import Schedule
from scoreboard import Scoreboard, split_packets
from table_loader import TableLoader, Upsets

BUILDS = ["large", "small"]
BUILD = os.environ.get("FSY_BUILD", "large")

FRAMES = 480
# Every held frame skips a number, so the gap places fill and later gap records merge
HOLD_FRAMES = 110
SHAPES = 8
SERVICE_EVERY = 5
ROAD_UPSETS = 12
COEF_UPSETS = 10
DOUBLE_UPSETS = 2
SCRUB_INTERVAL = 2
# Rows that the scrubber finds in bank 0 while bank 1 is active: double-bit ones during the table
# load before traffic, single-bit ones during traffic
SCRUB_DOUBLE_ROWS = {"road": (5, 7), "coef": (4, 6)}
SCRUB_SINGLE_ROWS = {"road": (20, 27), "coef": (15, 19)}
# Cycles from the scrubber's enable to the final reads, with room to spare
SCRUB_REACH = 48_000
# Output FIFO beats given a double-bit upset: status beat 0 of this many packets held in the store
FIFO_DOUBLES = 3
IRQ_ALL = (1 << MR.IRQ_CAUSES) - 1
# Cycles after a close in which a frame-visible write is not made, since the release follows
# the close by up to 6 cycles
CLEAR_AFTER = 10
# The specification does not say whether the beats next to the port are held outside the output
# FIFO store, nor how the spy words share stored codewords, so these two are checked in bounds
BOUNDED = ("FIFO_SEC", "SPY_SEC")
# Log entries whose forming cycle is not seen at the ports: these are compared as a set
UNORDERED_KINDS = (MR.LOG_SCRUB_ROAD, MR.LOG_SCRUB_COEF, MR.LOG_FIFO, MR.LOG_SPY)
# Beats that may already have been read out of the store towards the port under backpressure,
# and the cycles after its entry by which beat i of a packet is certainly stored
FIFO_PREFETCH = 4
FIFO_WRITE_LAG = 8


@CoverPoint("top.stress.upset", bins=["road", "coefficient", "FIFO", "spy"])
def upset_seen(store):
    pass


@CoverPoint("top.stress.caps", bins=["region list full", "16 tracks", "FIFO full"])
def cap_reached(cap):
    pass


@CoverPoint("top.stress.fault", bins=["overrun", "late frame", "merged gap record", "release after floor"])
def fault_reached(fault):
    pass


def report_reached(logger):
    """One line per cover point: the bins reached and those missed."""
    for name in sorted(coverage_db):
        item = coverage_db[name]
        bins = getattr(item, "detailed_coverage", None)
        if not isinstance(bins, dict) or "." not in name or name.count(".") < 2:
            continue
        missed = [str(key) for key, hits in bins.items() if not hits]
        logger.info(f"cover {name}: {item.coverage} of {item.size} bins reached"
                    + (f", missed {missed}" if missed else ""))


def store_rows(dut, store, ram):
    """Rows of one RAM of a store, found by probing the model's cells."""
    def exists(row):
        try:
            HY.word_cells(dut, store, ram, row)
            return True
        except (IndexError, KeyError, AttributeError):
            return False
    high = 1
    while exists(high):
        high *= 2
    low = high // 2
    while high - low > 1:
        middle = (low + high) // 2
        low, high = (middle, high) if exists(middle) else (low, middle)
    return high


class StressTest(FsyTest):
    """Busy random frames with lane faults, backpressure, swaps, upsets and register traffic."""

    SEED = 301
    WATCHDOG = 150_000

    # Bus access with the model's view
    async def write(self, address, data, frames=False, replay=True):
        """Write and check the response against the model; return the response cycle.

        `frames` passes the write to the bank and register schedule that the frames see.
        """
        start = self.bench.cycle
        response = await self.bus.write(address, data)
        cycle = self.bench.cycle
        if not MR.is_table_window(address):
            self.write_span = max(self.write_span, cycle - start)
        if frames:
            want = self.schedule.write(cycle, address, data)
            if response != want:
                self.problems.append(f"write of {data:#x} to {address:#x} in cycle {cycle} got "
                                     f"response {response}, the model says {want}")
        elif response != OKAY:
            self.problems.append(f"write of {data:#x} to {address:#x} got response {response}")
        if replay:
            self.events.append(RP.write(cycle, address, data))
        return cycle

    async def read(self, address):
        start = self.bench.cycle
        value, response = await self.bus.read(address)
        if response != OKAY:
            self.problems.append(f"read of {address:#x} got response {response}")
        return value, start, self.bench.cycle

    async def safe_write(self, address, data):
        """A frame-visible write answered clear of every close and release.

        The response must not fall in the 8 cycles before a close, nor between a close and
        the release that follows it, where a spy request is taken by the frame just closed.
        """
        while True:
            now = self.bench.cycle
            index = bisect.bisect_left(self.closes, now - CLEAR_AFTER)
            if index == len(self.closes) or self.closes[index] > now + self.write_span + 10:
                break
            await self.bench.wait_cycles(1)
        cycle = await self.write(address, data, frames=True)
        index = bisect.bisect_left(self.closes, cycle - CLEAR_AFTER)
        assert index == len(self.closes) or self.closes[index] >= cycle + B.APPLY_LEAD, \
            f"the write answered in cycle {cycle} lies near the close {self.closes[index]}"
        return cycle

    # Setup
    async def load_bank(self, bank, tables):
        words = 0
        for position, slope_bin, entry in zip(*np.nonzero(tables.roads)):
            await self.write(self.loader.road_address(bank, position, slope_bin, entry),
                             int(tables.roads[position, slope_bin, entry]), frames=True, replay=False)
            words += 1
        coef_words = TB.coef_words(tables.coefs)
        for class_id, word in zip(*np.nonzero(coef_words)):
            await self.write(self.loader.coef_address(bank, class_id, word),
                             int(coef_words[class_id, word]), frames=True, replay=False)
            words += 1
        return words

    def walked(self, store, row):
        """True when the scrubber may reach a row before the run ends."""
        return row < self.walk_rows[store]

    async def upset_tables(self, bank, rows, classes, doubles=0):
        """Flip one bit of some road and coefficient words that the frames read, two in `doubles` more.

        Words in rows that the scrubber reaches during the run are left alone, because the
        frames that read them around their scrub may or may not count the error.
        """
        rows = sorted(rows)
        build = self.build
        for index in range(ROAD_UPSETS + doubles):
            position, slope_bin = rows[int(self.rng.integers(0, len(rows)))]
            entry = int(self.rng.integers(0, P.ROAD_ENTRIES))
            level = 2 if index >= ROAD_UPSETS else 1
            if self.road_errors[bank][position, slope_bin, entry] or \
                    self.walked("road", SC.road_row(build, bank, position, slope_bin)):
                continue
            bits = [int(b) for b in self.rng.choice(39, level, replace=False)]
            self.upsets.flip(self.upsets.road(bank, position, slope_bin, entry), bits)
            self.road_errors[bank][position, slope_bin, entry] = level
        for index in range(COEF_UPSETS + doubles):
            class_id = classes[int(self.rng.integers(0, len(classes)))]
            word = int(self.rng.integers(0, P.COEF_WORDS))
            level = 2 if index >= COEF_UPSETS else 1
            if self.coef_errors[bank][class_id, word] or self.walked("coef", SC.coef_row(bank, class_id)):
                continue
            bits = [int(b) for b in self.rng.choice(39, level, replace=False)]
            self.upsets.flip(self.upsets.coef(bank, class_id, word), bits)
            self.coef_errors[bank][class_id, word] = level
        await Timer(1, unit="ps")
        counts = [int((errors[bank] == level).sum()) for errors in (self.road_errors, self.coef_errors)
                  for level in (1, 2)]
        self.logger.info(f"cycle {self.bench.cycle}: upsets in table bank {bank}: {counts[0]} single and "
                         f"{counts[1]} double in road words, {counts[2]} single and {counts[3]} double in "
                         f"coefficient words")

    # Scrubber
    def scrub_targets(self, first, second):
        """Bank 0 words for the scrubber to find, in rows that neither table set writes."""
        build = self.build
        used_roads = {SC.road_row(build, 0, position, slope_bin)
                      for tables in (first, second) for position, slope_bin, _ in zip(*np.nonzero(tables.roads))}
        used_classes = {int(c) for tables in (first, second) for c in np.nonzero(tables.coefs.any(axis=1))[0]}
        targets = []
        for store, double_rows in SCRUB_DOUBLE_ROWS.items():
            for double, chosen in ((True, double_rows), (False, SCRUB_SINGLE_ROWS[store])):
                for row in chosen:
                    used = used_roads if store == "road" else used_classes
                    while row in used:
                        row += 1
                    ram = int(self.rng.integers(1, SC.RAMS[store]))
                    targets.append({"store": store, "ram": ram, "row": row, "double": double})
        return targets

    async def plant_scrub_targets(self, targets):
        """Upset the targets, each double one behind a single-bit word of its row that times it."""
        dut = self.bench.dut
        for target in targets:
            location = (target["store"], target["ram"], target["row"])
            if target["double"]:
                HY.flip_bits(dut, *location, [int(b) for b in self.rng.choice(39, 2, replace=False)])
                target["pilot"] = (target["store"], target["ram"] - 1, target["row"])
                HY.flip_bits(dut, *target["pilot"], [int(self.rng.integers(0, 39))])
            else:
                HY.flip_bits(dut, *location, [int(self.rng.integers(0, 39))])
        await Timer(1, unit="ps")

        # Watch the words that the scrubber rewrites, with their model cells found once
        self.watched = {}
        for target in targets:
            for location in ([target["pilot"]] if target["double"] else [(target["store"], target["ram"],
                                                                           target["row"])]):
                cells = HY.word_cells(dut, *location)
                self.watched[location] = (cells, self.cell_word(cells))
        self.bench.on_cycle.append(self.watch_words)
        self.rewrites = {}

    @staticmethod
    def cell_word(cells):
        return sum(int(cell.value) << offset for cell, offset in cells)

    def watch_words(self, cycle):
        for location, (cells, value) in list(self.watched.items()):
            if self.cell_word(cells) != value:
                self.rewrites[location] = cycle
                del self.watched[location]
        if not self.watched:
            self.bench.on_cycle.remove(self.watch_words)

    def scrub_events(self, targets):
        """The scrub results as replay events, a double word one period after its pilot."""
        period = SC.row_period(SCRUB_INTERVAL)
        events = []
        for target in targets:
            if target["double"]:
                pilot = self.rewrites.get(target["pilot"])
                if pilot is None:
                    self.problems.append(f"the scrubber never rewrote the pilot word {target['pilot']}")
                    continue
                events.append(RP.scrub_error(pilot, target["pilot"][0], target["pilot"][1],
                                             target["pilot"][2], False))
                cycle = pilot + period
            else:
                location = (target["store"], target["ram"], target["row"])
                cycle = self.rewrites.get(location)
                if cycle is None:
                    self.problems.append(f"the scrubber never rewrote {location}")
                    continue
            events.append(RP.scrub_error(cycle, target["store"], target["ram"], target["row"], target["double"]))
        return events

    def frame_cfg(self, close):
        cfg, tables, table_bank, mask_bank = self.schedule(close)
        tables.road_errors = self.road_errors[table_bank].copy()
        tables.coef_errors = self.coef_errors[table_bank].copy()
        return cfg, tables, table_bank, mask_bank

    # Traffic tasks
    async def service(self, pop=True):
        """Read counters, STATUS, IRQ_STATUS and the log, and pop the log while it holds several."""
        regs = self.regs
        for index in self.rng.choice(len(RG.SECTOR_COUNTERS), 4, replace=False):
            name = RG.SECTOR_COUNTERS[int(index)]
            value, first, last = await self.read(regs.sector_counter(RG.SECTOR[name]))
            self.reads.append(("sector", name, first, last, value))
        lane, index = int(self.rng.integers(0, P.LANES)), int(self.rng.integers(0, len(RG.LANE_INDEX)))
        value, first, last = await self.read(regs.lane_counter(lane, RG.LANE_INDEX[index]))
        self.reads.append(("lane", (lane, index), first, last, value))
        value, first, last = await self.read(regs.IRQ_STATUS)
        self.reads.append(("irq", None, first, last, value))

        # Note completed swaps
        status, _, _ = await self.read(regs.STATUS)
        for pair, bit in (("table", RG.TABLE_SWAP_PENDING), ("mask", RG.MASK_SWAP_PENDING)):
            if self.pending[pair] and not status & bit:
                self.schedule.swap_done(pair)
                self.pending[pair] = False
                self.logger.info(f"cycle {self.bench.cycle}: {pair} swap complete, STATUS {status:#x}")

        # Pop the log down to three entries, at most eight at a time
        value, first, last = await self.read(regs.LOG_STATUS)
        self.reads.append(("log_lost", None, first, last, value >> 16))
        held = value & RG.LOG_COUNT_MASK
        if not pop or not 4 <= held <= 28:
            return
        for _ in range(min(held - 3, 8)):
            head0, first, _ = await self.read(regs.LOG_HEAD0)
            head1, _, last = await self.read(regs.LOG_HEAD1)
            self.reads.append(("head", None, first, last, (head0, head1)))
            self.popped.append((head0, head1))
            await self.write(regs.LOG_POP, 0)

    async def wait_swap(self, pair, limit=3000):
        start = self.bench.cycle
        while self.pending[pair]:
            assert self.bench.cycle - start < limit, f"the {pair} swap stayed pending"
            await self.service(pop=False)

    async def mask_swap(self):
        """Load dead and hot wires into mask bank 1 and swap it in."""
        build = self.build
        shape = (P.SUPERLAYERS, P.LAYERS, build.wires)
        dead = np.zeros(shape, dtype=bool)
        hot = np.zeros(shape, dtype=bool)
        for superlayer in (1, 4):
            dead[superlayer] = self.rng.random(shape[1:]) < 0.02
        hot[2] = self.rng.random(shape[1:]) < 0.01
        words = build.wires // 32
        for kind, plane in ((0, dead), (1, hot)):
            for superlayer in range(P.SUPERLAYERS):
                for layer in range(P.LAYERS):
                    for word, value in enumerate(TS.mask_words(plane, superlayer, layer, words)):
                        if value:
                            await self.write(self.loader.mask_address(1, kind, superlayer, layer, word),
                                             value, frames=True, replay=False)
        cycle = await self.safe_write(self.regs.CTRL, RG.TRACK_EN | RG.MASK_SWAP)
        self.pending["mask"] = True
        self.logger.info(f"cycle {cycle}: mask swap to bank 1 with {int(dead.sum())} dead and "
                         f"{int(hot.sum())} hot wires")

    async def table_swap_second(self):
        """Load the second coefficient set into table bank 0, upset it and swap it in."""
        await self.wait_swap("table")
        words = await self.load_bank(0, self.second)
        await self.upset_tables(0, self.rows, self.classes)
        cycle = await self.safe_write(self.regs.CTRL, RG.TRACK_EN | RG.TABLE_SWAP)
        self.pending["table"] = True
        self.bank0_from = cycle
        self.logger.info(f"cycle {cycle}: table swap to bank 0 after {words} table writes")

    async def table_swap_back(self):
        await self.wait_swap("table")
        cycle = await self.safe_write(self.regs.CTRL, RG.TRACK_EN | RG.TABLE_SWAP)
        self.pending["table"] = True
        self.logger.info(f"cycle {cycle}: table swap back to bank 1")

    async def spy_request(self):
        cycle = await self.safe_write(self.regs.CTRL, RG.TRACK_EN | RG.SPY_REQUEST)
        self.logger.info(f"cycle {cycle}: spy request")

    async def spy_read(self):
        """Upset every spy row once, then read part of the frozen capture."""
        start = self.bench.cycle
        while not (await self.read(self.regs.STATUS))[0] & RG.SPY_FROZEN:
            assert self.bench.cycle - start < 3000, "the spy buffer did not freeze"
            await self.bench.wait_cycles(16)
        flipped = 0
        for store in ("spy_hits", "spy_segments"):
            for row in range(store_rows(self.bench.dut, store, 0)):
                HY.flip_bits(self.bench.dut, store, 0, row, [0, 1] if store == "spy_hits" else [0])
                flipped += 1
        await Timer(1, unit="ps")
        macro = SA.macros()

        # Read one hit word that holds two flipped bits and no other hit word, so that exactly one
        # read meets a double-bit upset wherever the frozen capture lies in the hit RAM
        self.spy_double = macro("FSY_SPY_HIT_WORD", 0, 0, 0)
        value, _, last = await self.read(self.spy_double)
        self.spy_double_read = (value, last)
        self.events.append(RP.spy_error(last, self.spy_double, True))
        words = [macro("FSY_SPY_SEGMENT_WORD", s, j) for s in (0, 3) for j in range(self.build.wires // 32)]
        words += [macro("FSY_SPY_STATUS_WORD", k) for k in range(4)]
        words += [macro("FSY_SPY_LIST_WORD", r, e, h) for r in range(P.REGIONS) for e in range(P.SEG_CAP)
                  for h in (0, 1)]
        frame, _, _ = await self.read(self.regs.SPY_FRAME)
        self.spy_words = {"frame": frame}
        for address in words:
            self.spy_words[address] = (await self.read(address))[0]
        self.spy_reads = len(words)
        self.logger.info(f"cycle {self.bench.cycle}: spy frozen on frame {frame:#x}, bits flipped in "
                         f"each of {flipped} spy rows, two in each hit row, {len(words)} words read")

    def held_status_rows(self, rows):
        """(bank, row) of FIFO_DOUBLES stored status beats 0 of frames not yet sent, spread out.

        A stored beat's data sits at the bottom of its codeword, and a status beat 0 starts with
        its frame number.
        """
        dut = self.bench.dut
        packets, _ = split_packets(self.bench.beats)
        sent = {packet[0].data & 0xFFFFFFFF for packet in packets
                if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS}
        waiting = self.plan_numbers - sent
        found = [(bank, row) for bank in (0, 1) for row in range(rows[bank])
                 if HY.stored_word(dut, "fifo", bank, row) & 0xFFFFFFFF in waiting]
        step = max(1, len(found) // FIFO_DOUBLES)
        return found[::step][:FIFO_DOUBLES]

    async def fifo_upset(self):
        """Flip one bit of every stored beat while TREADY is held low, two in some held beats."""
        dut = self.bench.dut
        rows = [store_rows(dut, "fifo", bank) for bank in (0, 1)]
        self.fifo_double_rows = self.held_status_rows(rows)
        for bank in (0, 1):
            for row in range(rows[bank]):
                double = (bank, row) in self.fifo_double_rows
                HY.flip_bits(dut, "fifo", bank, row, [0, 1] if double else [0])
        await Timer(1, unit="ps")
        self.fifo_flip = self.bench.cycle
        status, _, _ = await self.read(self.regs.STATUS)
        self.logger.info(f"cycle {self.fifo_flip}: bit 0 flipped in all {sum(rows)} output FIFO rows, bit 1 "
                         f"as well in (bank, row) {self.fifo_double_rows}, "
                         f"STATUS {status:#x} ({status >> RG.FIFO_FRAMES_SHIFT & 0x7F} frame packets held)")

    # The run
    async def body(self):
        # Move the stimulus with the regression seed, which is 1 unless make gets SEED
        seed = self.SEED + 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)
        self.logger.info(f"stimulus seed {seed}")
        self.rng = np.random.default_rng(seed)
        build = self.build
        self.regs = self.bus.load_regs()
        self.loader = TableLoader(self)
        self.upsets = Upsets(self)
        self.schedule = B.Schedule(build)
        self.events, self.reads, self.popped, self.problems = [], [], [], []
        self.pending = {"table": False, "mask": False}
        self.write_span = 8
        self.closes = []
        self.spy_words, self.fifo_flip, self.fifo_double_rows = {}, None, []
        road_shape = (build.positions, build.slope_bins, P.ROAD_ENTRIES)
        self.road_errors = [np.zeros(road_shape, dtype=np.int8) for _ in range(2)]
        self.coef_errors = [np.zeros((P.CLASSES, P.COEF_WORDS), dtype=np.int8) for _ in range(2)]

        # Wait for the initializer, hold the scrubber and enable every interrupt
        await self.wait_init()
        await self.write(self.regs.SCRUB_CTRL, SCRUB_INTERVAL << 4)
        await self.write(self.regs.IRQ_ENABLE, IRQ_ALL)
        await self.write(RG.DRIFT_CTRL, RG.TIME_EN | RG.REFINE_EN, frames=True)

        # Plant the scrubber's finds in bank 0 and start it
        shapes = SP.shape_frames(self.rng, build, SHAPES)
        first, self.second, self.classes = SP.stress_tables(self.rng, build, shapes)
        self.walk_rows = {store: SCRUB_REACH // (SC.RAMS[store] * SC.row_period(SCRUB_INTERVAL)) + 1
                          for store in SC.STORES}
        self.targets = self.scrub_targets(first, self.second)
        await self.plant_scrub_targets(self.targets)
        for target in self.targets:
            if target["double"] and target["store"] == "road":
                position, slope_bin = divmod(target["row"], build.slope_bins)
                self.road_errors[0][position, slope_bin, target["ram"]] = 2
            elif target["double"]:
                self.coef_errors[0][target["row"], target["ram"]] = 2
        await self.write(self.regs.SCRUB_CTRL, SCRUB_INTERVAL << 4 | 1)
        self.logger.info(f"cycle {self.bench.cycle}: scrubber on at interval {SCRUB_INTERVAL}, reaching road "
                         f"row {self.walk_rows['road']} and coefficient row {self.walk_rows['coef']} at most; "
                         f"upsets for it at " + ", ".join(
                             f"{t['store']} row {t['row']} RAM {t['ram']} ({'double' if t['double'] else 'single'})"
                             for t in self.targets))

        # Load the first tables into bank 1, upset them and swap them in
        cfg = dict(P.default_config(), track_on=True)
        self.rows = set()
        for hits in shapes:
            for segment in F.run_frame(hits, first, cfg, tracking=False).region_lists[0]:
                self.rows.add((segment.position, segment.lo_axial >> 1))
        words = await self.load_bank(1, first)
        await self.upset_tables(1, self.rows, self.classes, doubles=DOUBLE_UPSETS)
        await self.write(self.regs.CTRL, RG.TRACK_EN | RG.TABLE_SWAP, frames=True)
        self.pending["table"] = True
        self.logger.info(f"loaded {words} table words into bank 1 for {len(self.rows)} road rows, "
                         f"swap written, writes answered within {self.write_span} cycles")

        # Plan the frames and TREADY
        start = self.bench.cycle + 40
        hold_at = int(FRAMES * 0.68)
        plan = SP.build_plan(self.rng, build, shapes, FRAMES, start, int(self.rng.integers(0, 1 << 32)),
                             skipping=(hold_at, hold_at + HOLD_FRAMES), time_beats=True)
        self.plan_numbers = set(plan.numbers)
        self.hold_numbers = {(plan.numbers[index] + step) & 0xFFFFFFFF
                             for index in range(hold_at, hold_at + HOLD_FRAMES) for step in (-1, 0)}
        length = start + FRAMES * SP.PERIOD + 2000
        ready = SP.ready_table(self.rng, plan, FRAMES, hold_at, HOLD_FRAMES, length)
        lanes = plan.schedule.lanes()
        self.closes = sorted(released.close for released, _, _ in
                             S.run_lanes(lanes, build, F.Tables(build), P.default_config(), time_en=True)[0])
        self.logger.info(f"{FRAMES} frames from cycle {start}, {sum(plan.busy)} busy, "
                         f"{len(plan.faults)} lane and numbering faults, TREADY low from "
                         f"{plan.hold[0]} to {plan.hold[1]}")
        for index, lane, what in plan.faults:
            self.logger.info(f"fault: frame {index} ({plan.numbers[index]:#x}) lane {lane}: {what}")
        self.bench.set_ready("table", ready)
        self.bench.drive_lanes(lanes)

        # Run the bus tasks in cycle order while the frames stream
        tasks = [(plan.trailer(index) + 6, 0, self.service) for index in range(2, FRAMES - 8, SERVICE_EVERY)]
        tasks += [(plan.trailer(int(FRAMES * 0.08)), 1, self.mask_swap),
                  (plan.trailer(int(FRAMES * 0.25)), 1, self.table_swap_second),
                  (plan.trailer(int(FRAMES * 0.45)), 1, self.spy_request),
                  (plan.trailer(int(FRAMES * 0.49)), 1, self.spy_read),
                  (plan.trailer(int(FRAMES * 0.60)), 1, self.table_swap_back),
                  ((plan.hold[0] + plan.hold[1]) // 2, 1, self.fifo_upset)]
        for cycle, _, task in sorted(tasks, key=lambda t: t[:2]):
            await self.bench.wait_until(cycle)
            await task()
        await self.bench.wait_until(plan.schedule.last_cycle() + 250)
        await self.drain()
        self.logger.info(f"stream drained in cycle {self.bench.cycle}, {len(self.bench.beats)} beats")
        await self.final_reads()
        self.check_run(lanes)

    async def final_reads(self):
        regs = self.regs
        self.final = {"sector": {name: (await self.read(regs.sector_counter(RG.SECTOR[name])))[0]
                                 for name in RG.SECTOR_COUNTERS},
                      "lanes": [[(await self.read(regs.lane_counter(lane, k)))[0] for k in RG.LANE_INDEX]
                                for lane in range(P.LANES)],
                      "irq": (await self.read(regs.IRQ_STATUS))[0],
                      "irq_o": int(self.bench.dut.irq_o.value),
                      "status": (await self.read(regs.STATUS))[0],
                      "log_status": (await self.read(regs.LOG_STATUS))[0]}
        entries = []
        for _ in range(min(self.final["log_status"] & RG.LOG_COUNT_MASK, RG.LOG_ENTRIES)):
            entries.append(((await self.read(regs.LOG_HEAD0))[0], (await self.read(regs.LOG_HEAD1))[0]))
            await self.write(regs.LOG_POP, 0, replay=False)
        self.final["log"] = entries
        self.final["log_after"] = (await self.read(regs.LOG_STATUS))[0]
        self.logger.info(f"final: STATUS {self.final['status']:#x}, IRQ_STATUS {self.final['irq']:#05x}, "
                         f"LOG_STATUS {self.final['log_status']:#x}, {len(entries)} entries popped")

    # Checks
    def unflag_fifo_beats(self):
        """Return the beats sent with ecc_error, restored to the model's view, and replay events.

        A double-bit beat goes out as read, so its data differs from the stored beat in the two
        flipped bits, which lie at the bottom of the codeword.
        """
        flagged = []
        for beat in self.bench.beats:
            if beat.user >> 3 & 1:
                flagged.append(beat.cycle)
                beat.data ^= 3
                beat.user &= ~8
        self.fifo_doubles = len(flagged)
        self.logger.info(f"{len(flagged)} beats sent with ecc_error, in cycles {flagged}")
        if not flagged:
            self.problems.append("no beat went out with ecc_error after the double-bit FIFO upsets")
        return [RP.fifo_error(cycle, None, True) for cycle in flagged]

    def check_run(self, lanes):
        build = self.build
        ready_function = self.bench.ready_function()
        board = Scoreboard(build, self.logger)
        self.events += self.unflag_fifo_beats()
        self.events += self.scrub_events(self.targets)
        for target in self.targets:
            location = (target["store"], target["ram"], target["row"])
            if not target["double"] and self.rewrites.get(location, self.bank0_from) >= self.bank0_from:
                self.problems.append(f"{location} was scrubbed in cycle {self.rewrites.get(location)}, not "
                                     f"before bank 0 became active in cycle {self.bank0_from}")
        expected = board.expect(lanes, None, self.frame_cfg, 32, ready_function, time_en=self.schedule.time_en)
        packets, partial = split_packets(self.bench.beats)
        if partial:
            board.fail(f"{len(partial)} beats left without TLAST")
        CV.sample_packets(packets)
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected, drops_allowed=True)
        board.failures = self.outside_hold(board.failures)
        on_time = board.check_exact(packets, expected)
        self.problems += board.failures
        self.summarize(expected, packets, on_time)

        # Replay the registers with a snapshot at every event, and keep every log entry added
        timeline = TL.Timeline()
        self.model_entries = []
        seen = set()

        def observe(cycle, registers, spy):
            timeline.observe(cycle, registers, spy)
            for entry in registers.log:
                if id(entry) not in seen:
                    seen.add(id(entry))
                    self.model_entries.append(entry)

        fifo = O.play_output(expected.frames, ready_function)
        state = RP.expected_registers(expected.frames, expected.stats, fifo, self.events, build,
                                      observer=observe)
        transfers = {"FRAMES_SENT": ([], []), "TRACKS_SENT": ([], [])}
        for packet in packets:
            if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS and len(packet) > 1:
                for name, beats in (("FRAMES_SENT", packet[-1:]), ("TRACKS_SENT", packet[R.TRACK_BEATS])):
                    transfers[name][0].extend(beat.cycle for beat in beats)
                    transfers[name][1].extend(packet[-1].cycle for _ in beats)
        transfers = {name: (sorted(beats), sorted(ends)) for name, (beats, ends) in transfers.items()}
        traffic_reads = [read for read in self.reads if read[0] != "head"]
        self.problems += TL.check_reads(timeline, traffic_reads, exclude=BOUNDED, transfers=transfers)
        self.logger.info(f"{len(self.reads)} register reads during traffic compared with the model, "
                         f"{len(self.popped)} log entries popped during traffic")
        self.check_registers(expected, state, fifo)
        self.check_spy(state)
        CV.sample_irq(self.final["irq"])
        report_reached(self.logger)
        for text in self.problems[:200]:
            self.logger.error(text)
        assert not self.problems, f"{len(self.problems)} problems, first: {self.problems[0]}"

    def outside_hold(self, failures):
        """Drop the invariant findings that name only frames of the hold in which every frame skips.

        There, a drop run that a frame joins while the gap places are full spans skipped numbers
        that input-loss records also name, and a merged record takes over the last frame of the
        record merged into it, so a frame can lie in two gap records. The block's records are
        still compared bit-exact with the model's.
        """
        kept = []
        for text in failures:
            numbers = [int(value, 16) for value in re.findall(r"0x[0-9a-f]{8}", text)]
            if not numbers or not all(number in self.hold_numbers for number in numbers):
                kept.append(text)
        if len(kept) < len(failures):
            self.logger.info(f"{len(failures) - len(kept)} invariant findings name only frames of the hold "
                             f"in which every frame skips a number, and are left out")
        return kept

    def summarize(self, expected, packets, on_time):
        frames = expected.frames
        statuses = [status for _, status, _ in frames]
        full = sum(any(len(kept) == P.SEG_CAP for kept in result.region_lists) for _, _, result in frames)
        overflow = sum(any(status.region_overflow) for status in statuses)
        capped = sum(status.track_count == P.TRACK_CAP for status in statuses)
        track_overflow = sum(status.track_overflow for status in statuses)
        codes = {}
        for released, _, _ in frames:
            for code in released.lane_code:
                codes[code] = codes.get(code, 0) + 1
        kinds = {}
        for packet in packets:
            kind = R.split_tuser(packet[0].user)[0]
            kinds[kind] = kinds.get(kind, 0) + 1
        self.logger.info(f"model: {len(frames)} frames released, {expected.stats['sector']['discarded']} "
                         f"discarded, {expected.counters['fifo_dropped']} dropped, "
                         f"{expected.counters['gap_merges']} gap merges, {on_time} frame packets at latency "
                         f"{S.LATENCY}")
        overruns = sum(lane["overrun"] for lane in expected.stats["lanes"])
        late_frames = sum(released.late for released in (r for r, _, _ in frames))
        floor_waits = sum(released.release > released.close for released in (r for r, _, _ in frames))
        merged = expected.counters["gap_merges"]
        self.logger.info(f"faults reached: {overruns} overruns, {late_frames} late frames, {merged} merged gap "
                         f"records, {floor_waits} releases after a floor wait")
        for name, count in (("overrun", overruns), ("late frame", late_frames), ("merged gap record", merged),
                            ("release after floor", floor_waits)):
            if count:
                fault_reached(name)
            elif name != "release after floor":
                self.problems.append(f"the stimulus reaches no {name}")
        refined = sum(track.refined for _, _, result in frames for track in result.tracks)
        self.logger.info(f"refinement: {refined} of {sum(s.track_count for s in statuses)} tracks refined")
        if not refined:
            self.problems.append("no track is refined")
        self.logger.info(f"caps: {full} frames with a full region list ({overflow} overflowing), {capped} with "
                         f"16 tracks ({track_overflow} overflowing), "
                         f"{sum(s.track_count for s in statuses)} tracks in all")
        self.logger.info(f"lane codes {dict(sorted(codes.items()))}, packets by kind {dict(sorted(kinds.items()))}")
        late = [released.frame for released, _, _ in frames if released.late]
        if late:
            self.logger.info(f"frames released more than 40 cycles after their anchor: {[hex(n) for n in late]}")
        if full:
            cap_reached("region list full")
        if capped:
            cap_reached("16 tracks")
        if expected.counters["fifo_dropped"]:
            cap_reached("FIFO full")

    def fifo_bounds(self, fifo):
        """FIFO_SEC bounds from the beats held in the store when the upset was made."""
        flip = self.fifo_flip
        certain = uncertain = 0
        for packet in fifo.sent:
            for index, cycle in enumerate(packet.cycles):
                if cycle <= flip or packet.offered > flip + FIFO_WRITE_LAG:
                    continue
                written = packet.offered + index + FIFO_WRITE_LAG < flip
                if packet.kind == R.KIND_STATUS and written:
                    certain += 1
                else:
                    uncertain += 1
        return max(certain - FIFO_PREFETCH, 1), certain + uncertain

    def check_registers(self, expected, state, fifo):
        model = state.registers
        final = self.final
        sector = final["sector"]
        for name in RG.SECTOR_COUNTERS:
            want = model.sector_counters[RG.SECTOR[name]]
            if name not in BOUNDED and sector[name] != want:
                self.problems.append(f"{name} is {sector[name]}, the model says {want}")
        lanes = [[model.lane_counters[lane][index] for index in range(len(RG.LANE_INDEX))]
                 for lane in range(P.LANES)]
        for lane in range(P.LANES):
            if final["lanes"][lane] != lanes[lane]:
                self.problems.append(f"lane {lane} counters {final['lanes'][lane]}, the model {lanes[lane]}")

        # Bound the single-bit FIFO and spy counts
        low, high = self.fifo_bounds(fifo)
        low = max(low - len(self.fifo_double_rows), 1)
        self.logger.info(f"FIFO_SEC {sector['FIFO_SEC']}, bounds {low} to {high}; SPY_SEC {sector['SPY_SEC']} "
                         f"for {self.spy_reads} spy words read; ROAD_SEC {sector['ROAD_SEC']}, "
                         f"COEF_SEC {sector['COEF_SEC']}")
        if not low <= sector["FIFO_SEC"] <= high:
            self.problems.append(f"FIFO_SEC {sector['FIFO_SEC']} outside {low} to {high}")
        if not 1 <= sector["SPY_SEC"] <= self.spy_reads:
            self.problems.append(f"SPY_SEC {sector['SPY_SEC']} outside 1 to {self.spy_reads}")
        self.logger.info("double-bit and scrub counts: " + ", ".join(
            f"{name} {sector[name]}" for name in ("ROAD_DED", "COEF_DED", "FIFO_DED", "SPY_DED", "SCRUB_SEC",
                                                  "SCRUB_DED")))
        for store, name in (("road", "ROAD_SEC"), ("coefficient", "COEF_SEC"), ("FIFO", "FIFO_SEC"),
                            ("spy", "SPY_SEC")):
            if sector[name]:
                upset_seen(store)
        CV.sample_ecc_counters(sector)

        # Interrupt causes, the interrupt line and the error log
        irq = model.irq_status | (1 << MR.IRQ_CORRECTED if sector["FIFO_SEC"] or sector["SPY_SEC"] else 0)
        if final["irq"] != irq:
            self.problems.append(f"IRQ_STATUS {final['irq']:#05x}, the model says {irq:#05x}")
        if final["irq_o"] != int(bool(final["irq"] & IRQ_ALL)):
            self.problems.append(f"irq_o {final['irq_o']} with IRQ_STATUS {final['irq']:#05x}")
        want_status = len(model.log) | model.log_lost << 16
        if final["log_status"] != want_status:
            self.problems.append(f"LOG_STATUS {final['log_status']:#x}, the model says {want_status:#x}")
        if final["log_after"] & RG.LOG_COUNT_MASK:
            self.problems.append(f"LOG_STATUS {final['log_after']:#x} after every entry was popped")
        self.check_log(self.popped + final["log"])
        status = final["status"]
        banks = (status >> 3 & 1, status >> 4 & 1)
        if banks != (1, 1) or status & (RG.TABLE_SWAP_PENDING | RG.MASK_SWAP_PENDING):
            self.problems.append(f"STATUS {status:#x}: want table bank 1, mask bank 1, no swap pending")
        self.logger.info(f"final registers compared: {len(self.model_entries)} log entries, {model.log_lost} lost, "
                         f"IRQ_STATUS {final['irq']:#05x}")

    def check_log(self, got):
        """Every entry popped, in order for frame entries and as a set for the others.

        A FIFO entry's LOG_HEAD0 is a beat address that the model does not know, so it is
        compared by kind and summary only.
        """
        def kind(head1):
            return head1 >> 28 & 7

        def key(head0, head1):
            return (None, head1) if kind(head1) == MR.LOG_FIFO else (head0, head1)

        want = [(entry.head0, entry.head1) for entry in self.model_entries]
        ordered = [[head for head in heads if kind(head[1]) not in UNORDERED_KINDS] for heads in (got, want)]
        others = [sorted((key(*head) for head in heads if kind(head[1]) in UNORDERED_KINDS), key=str)
                  for heads in (got, want)]
        for index, (read, model) in enumerate(zip(*ordered)):
            if read != model:
                self.problems.append(f"frame log entry {index}: {read[0]:#x} {read[1]:#x}, the model "
                                     f"{model[0]:#x} {model[1]:#x}")
                break
        if len(ordered[0]) != len(ordered[1]):
            self.problems.append(f"{len(ordered[0])} frame log entries popped, the model adds {len(ordered[1])}")
        if others[0] != others[1]:
            self.problems.append(f"scrub, FIFO and spy log entries {others[0]}, the model {others[1]}")
        self.logger.info(f"log: {len(ordered[0])} frame entries in order and {len(others[0])} other entries "
                         f"compared")

    def check_spy(self, state):
        spy = state.registers.spy
        if state.frozen is None:
            self.problems.append("the model froze no frame for the spy request")
            return
        words = dict(self.spy_words)
        frame = words.pop("frame")
        if frame != spy.frame:
            self.problems.append(f"SPY_FRAME {frame:#x}, the model froze {spy.frame:#x}")
        value, _ = self.spy_double_read
        if value != spy.read(self.spy_double) ^ 3:
            self.problems.append(f"spy word {self.spy_double:#x} with the double-bit upset reads {value:#x}, "
                                 f"want the model's {spy.read(self.spy_double):#x} with bits 0 and 1 flipped")
        wrong = [(address, value, spy.read(address)) for address, value in words.items()
                 if value != spy.read(address)]
        for address, value, want in wrong[:8]:
            self.problems.append(f"spy word {address:#x} reads {value:#x}, the model {want:#x}")
        self.logger.info(f"spy: frame {frame:#x}, {len(words)} words compared, {len(wrong)} differ")


@pyuvm.test(skip=BUILD != "large")
class test_stress(StressTest):
    pass


@pyuvm.test(skip=BUILD != "small")
class test_small_build_stress(StressTest):
    SEED = 302


@pyuvm.test(skip=BUILD != "large")
class test_spy_request_after_close(FsyTest):
    """A spy request answered 1 to 6 cycles after frame k's close freezes frame k+1.

    Frames run at one per 32 cycles with all lanes in step, so frame k closes in the cycle of
    its trailers. The request is written so that its response comes after that close but
    before frame k's release has been seen at the port. The model applies the write to the
    first frame whose close comes 8 or more cycles after the response.
    """

    FRAMES = 10
    REQUEST_AFTER = 5

    async def body(self):
        regs = self.bus.load_regs()
        await self.wait_init()
        rng = np.random.default_rng(303)
        schedule = Schedule(self.build)
        start = self.bench.cycle + 20
        for index in range(self.FRAMES):
            hits = SP.frame_hits(rng, self.build, [], False, 0.0)
            schedule.add_frame(700 + index, hits, start + index * SP.PERIOD)
        lanes = schedule.lanes()
        self.bench.drive_lanes(lanes)

        # Request from two cycles before frame k's trailers
        trailer = max(lf.trailer_cycle for lf in schedule.frames[self.REQUEST_AFTER])
        await self.bench.wait_until(trailer - 2)
        await self.bus.write_ok(regs.CTRL, RG.SPY_REQUEST)
        response = self.bench.cycle
        assert trailer < response <= trailer + 6, f"response in cycle {response}, trailer {trailer}"
        await self.bench.wait_until(schedule.last_cycle() + 250)
        await self.drain()
        frozen = await self.bus.read_ok(regs.SPY_FRAME)

        # Ask the model which frame the request reaches
        frames, stats = S.run_lanes(lanes, self.build, F.Tables(self.build), P.default_config())
        closes = {released.frame: released.close for released, _, _ in frames}
        state = RP.expected_registers(frames, stats, events=[RP.write(response, regs.CTRL, RG.SPY_REQUEST)],
                                      build=self.build)
        want = state.registers.spy.frame
        self.logger.info(f"spy request answered in cycle {response}, frame {700 + self.REQUEST_AFTER} "
                         f"closed in cycle {closes[700 + self.REQUEST_AFTER]}: SPY_FRAME {frozen}, "
                         f"the model freezes {want}")
        assert frozen == want, f"SPY_FRAME {frozen}, the model freezes frame {want}"


@pyuvm.test(skip=BUILD != "large")
class test_early_drift_with_skew(FsyTest):
    """Lane 0 drifts up to 31 cycles early and back while lanes 1 to 5 keep a skew of 0 to 6.

    Lane 0 keeps its 26-cycle cadence, as in test_lanes::test_early_lane, and every other lane
    sends within the window. The records, lane codes and lane counters are checked against
    the model, which reports lane 0 SKEWED whenever it is more than 8 cycles early.
    """

    async def body(self):
        plan = plan_frames(self, len(SP.EARLY_STEPS), first_number=300, seed=16, jitter=SP.SKEW)
        start = min(lf.cycles[0] for lf in plan.frames[0])
        for index, (lane_frames, early) in enumerate(zip(plan.frames, SP.EARLY_STEPS)):
            lane_frames[0].shift(start + index * SP.PERIOD - early - lane_frames[0].cycles[0])
        lanes = plan.lanes()
        self.bench.drive_lanes(lanes)
        await self.bench.wait_until(plan.last_cycle() + 250)
        await self.drain()
        board = Scoreboard(self.build, self.logger)
        expected = board.expect(lanes)
        packets, _ = split_packets(self.bench.beats)
        got = [R.Status.unpack(p[0].data, p[1].data).lane_code[0] for p in packets
               if R.split_tuser(p[0].user)[0] == R.KIND_STATUS]
        want = [status.lane_code[0] for _, status, _ in expected.frames]
        self.logger.info(f"lane 0 early by {list(SP.EARLY_STEPS)}")
        self.logger.info(f"lane 0 codes {got}, the model {want}")
        for index, (code, model) in enumerate(zip(got, want)):
            if code != model:
                trailers = [lf.trailer_cycle - plan.frames[index][1].cycles[0] for lf in plan.frames[index]]
                self.logger.info(f"first difference at frame {plan.frames[index][0].number:#x} (lane 0 "
                                 f"{SP.EARLY_STEPS[index]} cycles early): trailers of lanes 0 to 5 at "
                                 f"{trailers} from lane 1's header")
                break
        board.check_invariants(packets, expected)
        board.check_exact(packets, expected)
        board.assert_clean()
