"""Background scrub of the road and coefficient stores, and error log losses, at the ports."""

import os

import numpy as np
import pyuvm
from cocotb.triggers import Timer

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import regs as MR
from fsymodel import replay as RP
from fsymodel import scrub as SC
from fsymodel import secded as SD
from fsymodel import stream as S
from fsymodel import tables as TB

import coverage_points as CV
import fsy_regs as RG
import hierarchy as HY
import track_stimulus as TS
from flows import check_run_registers
from frame_runs import RunTest
from scoreboard import Scoreboard
from table_loader import TableLoader, bank_schedule

BUILDS = ["large", "small"]
SMALL = os.environ.get("FSY_BUILD") == "small"

SCRUB_INTERVAL_SHIFT = 4
SCRUB_ENABLE = 1
IRQ_CORRECTED = 1 << 4
IRQ_UNCORRECTABLE = 1 << 5
IRQ_LOG_LOST = 1 << 6
OKAY = 0

# Bus writes reach the window within this many cycles after initialization
TABLE_ACCESS_LIMIT = 64


def tracking_config():
    return dict(P.default_config(), track_on=True)


class WordWatch:
    """Cycles at which watched stored words and irq_o change, sampled every cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.cells = {}
        self.last = {}
        self.changes = {}
        self.irq_rises = []
        self.irq_last = 0
        bench.on_cycle.append(self.sample)

    def add(self, location):
        if location not in self.cells:
            self.cells[location] = HY.word_cells(self.dut, *location)
            self.changes[location] = []
        self.last[location] = self.read(location)

    def pause(self, location):
        """Stop sampling a word, to keep the cycle loop short; add() resumes it."""
        self.last.pop(location, None)

    def read(self, location):
        return sum(int(cell.value) << offset for cell, offset in self.cells[location])

    def sample(self, cycle):
        for location in list(self.last):
            value = self.read(location)
            if value != self.last[location]:
                self.changes[location].append((cycle, value))
                self.last[location] = value
        irq = int(self.dut.irq_o.value)
        if irq and not self.irq_last:
            self.irq_rises.append(cycle)
        self.irq_last = irq

    def stop(self):
        self.bench.on_cycle.remove(self.sample)


class ScrubTest(RunTest):
    """Tables in chosen banks, upsets in the RAM models and the scrubber's register."""

    def start_scrub_run(self):
        self.start_run()
        self.regs = self.bus.load_regs()
        self.loader = TableLoader(self)
        self.events = []
        self.changes = [(0, P.default_config(), F.Tables(self.build), 0, 0)]
        self.watch = WordWatch(self.bench)

    async def scrub_control(self, enable, interval=1):
        value = interval << SCRUB_INTERVAL_SHIFT | (SCRUB_ENABLE if enable else 0)
        await self.bus.write_ok(self.regs.SCRUB_CTRL, value)
        self.events.append(RP.write(self.bench.cycle, self.regs.SCRUB_CTRL, value))

    async def write_reg(self, address, value):
        await self.bus.write_ok(address, value)
        self.events.append(RP.write(self.bench.cycle, address, value))

    async def swap(self, cfg, tables, bank, ctrl=0):
        """Swap the table banks and release a frame so that the swap completes."""
        cycle = await self.loader.swap(RG.TABLE_SWAP, ctrl)
        self.changes.append((cycle + 8, cfg, tables, bank, 0))
        await self.run.send_and_wait([TS.empty_plane(self.build)], tail=8)
        await self.loader.wait_swap_done(RG.TABLE_SWAP_PENDING)
        status = await self.bus.read_ok(self.regs.STATUS)
        assert status >> 3 & 1 == bank, f"STATUS {status:#x}: table bank {bank} is not active"
        self.logger.info(f"table bank {bank} active from cycle {cycle}")

    def road_location(self, bank, position, slope_bin, entry):
        return "road", entry, SC.road_row(self.build, bank, position, slope_bin)

    def coef_location(self, bank, class_id, word):
        return "coef", word, SC.coef_row(bank, class_id)

    def flip(self, location, bits):
        HY.flip_bits(self.bench.dut, *location, bits)

    async def wait_words(self, locations, limit, label):
        """Wait until each location has changed once; return the cycle of each change."""
        start = self.bench.cycle
        while not all(self.watch.changes[location] for location in locations):
            if self.bench.cycle - start > limit:
                missing = [location for location in locations if not self.watch.changes[location]]
                raise AssertionError(f"{label}: {missing} not scrubbed within {limit} cycles")
            await self.bench.wait_cycles(16)
        return [self.watch.changes[location][0][0] for location in locations]

    async def wait_counter(self, name, value, limit, label):
        start = self.bench.cycle
        while True:
            counters = await self.bus.sector_counters()
            if counters[name] >= value:
                return self.bench.cycle, counters
            assert self.bench.cycle - start <= limit, \
                f"{label}: {name} is {counters[name]}, not {value}, after {limit} cycles"
            await self.bench.wait_cycles(64)

    async def compare_registers(self, expected):
        """Counters, IRQ_STATUS and every log entry against the register model."""
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                      build=self.build, ready=self.bench.ready_function())
        counters = await self.bus.sector_counters()
        CV.sample_ecc_counters(counters)
        problems = await check_run_registers(self, state, counters)
        for text in problems:
            self.logger.error(text)
        assert not problems, f"{len(problems)} register mismatches, first: {problems[0]}"
        return counters

    def word_bound(self, store, row):
        """Cycles until the walk has read `row` of a store, one word per period, from row 0."""
        return (row + 2) * SC.RAMS[store] * SC.row_period(1)


def road_word(rng, build, class_id):
    """A valid road entry with random windows."""
    return F.encode_road(int(rng.integers(0, build.positions)), int(rng.integers(1, 9)),
                         int(rng.integers(0, build.positions)), int(rng.integers(1, 9)), class_id)


@pyuvm.test()
class test_scrub_single_bit(ScrubTest):
    """Single-bit upsets found by the scrubber are written back, counted, logged and interrupt.

    One road word and one coefficient word are upset in the inactive bank 0 (bank 1 active),
    then one of each in bank 0 after it is made active again. The scrubber runs at interval 1
    and the test reads the RAM models until each word is rewritten. Each must hold the
    corrected codeword, SCRUB_SEC must count it, the log must hold a kind 1 or kind 2 entry
    with the RAM index and row, IRQ_STATUS bit 4 must be set and irq_o must rise.
    """

    SEED = 31

    async def body(self):
        self.start_scrub_run()
        build = self.build
        dut = self.bench.dut
        await self.wait_init()
        await self.scrub_control(False)
        await self.write_reg(self.regs.IRQ_ENABLE, IRQ_CORRECTED | IRQ_UNCORRECTABLE | IRQ_LOG_LOST)
        assert not int(dut.irq_o.value), "irq_o is high before any error"
        await self.swap(P.default_config(), F.Tables(build), 1)

        # Write data words into bank 0 while it is the shadow bank
        cases = {
            "inactive": [(self.road_location(0, 1, 2, 5), road_word(self.rng, build, 17), [4]),
                         (self.coef_location(0, 9, 4), 0x1234ABCD, [35])],
            "active": [(self.road_location(0, 5, 1, 2), road_word(self.rng, build, 40), [20]),
                       (self.coef_location(0, 30, 10), 0x00007FF1, [0])],
        }
        for words in cases.values():
            for (store, ram, row), data, _ in words:
                if store == "road":
                    position, slope_bin = divmod(row, build.slope_bins)
                    address = self.loader.road_address(0, position, slope_bin, ram)
                else:
                    address = self.loader.coef_address(0, row, ram)
                await self.loader.write(address, data)

        corrected = 0
        for phase, words in cases.items():
            if phase == "active":
                await self.swap(P.default_config(), F.Tables(build), 0)

            # Upset the words and let the scrubber find them
            for location, data, bits in words:
                want = SD.codeword(data)
                assert HY.stored_word(dut, *location) == want, f"{location} does not hold the written word"
                self.flip(location, bits)
            await Timer(1, unit="ps")
            for location, data, bits in words:
                self.watch.add(location)
                self.logger.info(f"{phase} bank: bit {bits} of {location} upset, word "
                                 f"{self.watch.last[location]:#x}")
            await self.scrub_control(True)
            limit = max(self.word_bound(location[0], location[2]) for location, _, _ in words)
            cycles = await self.wait_words([location for location, _, _ in words], limit, phase)
            await self.scrub_control(False)

            # Check the rewritten words and the responses to bus reads
            for (location, data, bits), cycle in zip(words, cycles):
                stored = HY.stored_word(dut, *location)
                left, level = SC.scrub_word(SD.flip(SD.codeword(data), *bits))
                history = self.watch.changes[location]
                self.logger.info(f"{phase} bank: {location} rewritten in cycle {cycle} to {stored:#x}, "
                                 f"{len(history)} change(s)")
                assert level == SD.SINGLE and stored == left, \
                    f"{location} holds {stored:#x} after the scrub, the model says {left:#x}"
                assert len(history) == 1, f"{location} changed {len(history)} times: {history}"
                store, ram, row = location
                self.events.append(RP.scrub_error(cycle, store, ram, row, False))
            corrected += len(words)
            counters = await self.bus.sector_counters()
            irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
            self.logger.info(f"{phase} bank: SCRUB_SEC {counters['SCRUB_SEC']}, IRQ_STATUS {irq:#x}, "
                             f"irq_o rose in cycles {self.watch.irq_rises}")
            assert counters["SCRUB_SEC"] == corrected and counters["SCRUB_DED"] == 0, counters
            assert irq & IRQ_CORRECTED and int(dut.irq_o.value), f"IRQ_STATUS {irq:#x}, irq_o low"
        first_fix = min(change[0][0] for change in self.watch.changes.values())
        assert self.watch.irq_rises and self.watch.irq_rises[0] >= first_fix, \
            f"irq_o rose in {self.watch.irq_rises}, first word rewritten in {first_fix}"
        self.watch.stop()

        # Check the records of the swap frames, then counters, interrupt and log
        await self.drain()
        expected, _ = self.check_stream(bank_schedule(self.changes))
        await self.compare_registers(expected)


@pyuvm.test()
class test_scrub_double_bit(ScrubTest):
    """A double-bit upset found by the scrubber is counted and logged and stays in place.

    Bank 0 holds the roads of two directed tracks (frame X and frame Z) and is active with
    tracking on. Two bits are flipped in the road entry that X matches; once the scrubber
    has reported it, two bits are flipped in a coefficient word of the class that Z uses. Each
    must count SCRUB_DED, add a kind 1 or kind 2 entry with summary bit 1, set interrupt cause
    5, and stay in the RAM model as it was. X and Z then run and carry road_ded and coef_ded
    exactly as the model gives for the upset tables; a clean frame between them carries none.
    """

    SEED = 32
    X_CLASS = 40
    Z_CLASS = 12

    async def body(self):
        self.start_scrub_run()
        build = self.build
        dut = self.bench.dut
        cfg = tracking_config()
        await self.wait_init()
        await self.scrub_control(False)

        # Directed tracks whose road rows sit early in bank 0
        frame_x = TS.directed_track(TS.empty_plane(build), build, (2, 60, 90), (4, 6, 6), (8, 9, 7))
        frame_z = TS.directed_track(TS.empty_plane(build), build, (8, 70, 100), (2, 6, 6), (8, 7, 9))
        frame_clean = TS.directed_track(TS.empty_plane(build), build, (40, 80, 110), (6, 6, 6),
                                        (8, 8, 8))
        roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
        keys = []
        for hits, class_id in ((frame_x, self.X_CLASS), (frame_z, self.Z_CLASS), (frame_clean, 3)):
            inner, middle, outer = F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
            key = (inner[0].position, inner[0].lo_axial >> 1, 1)
            roads[key] = F.encode_road(middle[0].position, 1, outer[0].position, 1, class_id)
            keys.append(key)
        coefs = TS.random_coefficients(self.rng, [self.X_CLASS, self.Z_CLASS, 3])
        tables = F.Tables(build, roads=roads, coefs=coefs)
        self.logger.info(f"road keys (position, bin, entry) of X, Z and the clean frame: {keys}")

        # Load bank 0 through a swap to bank 1 and back, tracking on
        await self.swap(cfg, F.Tables(build), 1, RG.TRACK_EN)
        await self.loader.load_tables(0, tables)
        await self.swap(cfg, tables, 0, RG.TRACK_EN)
        await self.run.send_and_wait([frame_x, frame_clean, frame_z], tail=8)

        # Double-bit upset in X's road entry, found by the scrubber
        road = self.road_location(0, *keys[0])
        coef_word = int(TB.coef_words(coefs)[self.Z_CLASS, 3])
        coef = self.coef_location(0, self.Z_CLASS, 3)
        upset_tables = F.Tables(build, roads=roads, coefs=coefs)
        found = []
        for index, (location, bits, want) in enumerate(((road, [3, 17], int(roads[keys[0]])),
                                                        (coef, [5, 33], coef_word))):
            before = HY.stored_word(dut, *location)
            assert before == SD.codeword(want), f"{location} holds {before:#x}, not the loaded word"
            self.flip(location, bits)
            await Timer(1, unit="ps")
            upset = HY.stored_word(dut, *location)
            await self.scrub_control(True)
            cycle, counters = await self.wait_counter(
                "SCRUB_DED", index + 1, self.word_bound(location[0], location[2]), f"upset {location}")
            await self.scrub_control(False)
            left, level = SC.scrub_word(upset)
            stored = HY.stored_word(dut, *location)
            self.logger.info(f"double-bit upset in {location} reported by cycle {cycle}: word "
                             f"{stored:#x}, SCRUB_DED {counters['SCRUB_DED']}, SCRUB_SEC "
                             f"{counters['SCRUB_SEC']}")
            assert level == SD.DOUBLE and stored == left == upset, \
                f"{location} holds {stored:#x}, the scrubber must leave {upset:#x}"
            assert counters["SCRUB_SEC"] == 0, counters
            found.append(cycle)
            self.events.append(RP.scrub_error(cycle - 4, location[0], location[1], location[2], True))
        upset_tables.road_ded[keys[0]] = True
        upset_tables.coef_ded[self.Z_CLASS] = True
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        assert irq & IRQ_UNCORRECTABLE, f"IRQ_STATUS {irq:#x} lacks the uncorrectable cause"

        # Frames that read the upset words afterwards are flagged, the clean one is not
        upset_from = self.bench.cycle
        self.changes.append((upset_from, cfg, upset_tables, 0, 0))
        numbers = await self.run.send_and_wait([frame_x, frame_clean, frame_z], tail=8)
        await self.drain()
        self.watch.stop()
        expected, packets = self.check_stream(bank_schedule(self.changes))
        flags = {released.frame: (status.road_ded, status.coef_ded)
                 for released, status, _ in expected.frames}
        self.logger.info(f"road_ded and coef_ded of X, the clean frame and Z after the upsets: "
                         f"{[flags[n] for n in numbers]}")
        assert [flags[n] for n in numbers] == [(True, False), (False, False), (False, True)], \
            "the model flags other frames"
        await self.compare_registers(expected)


@pyuvm.test(skip=SMALL)
class test_scrub_full_pass(ScrubTest):
    """Every word of both banks of both stores is scrubbed within one full pass.

    The pass time is the specification's: one stored word of each store every interval x 16
    cycles, walking both banks, which at interval 1 is the larger store's word count x 16
    cycles. Single-bit upsets are placed in every RAM of the first and last row of each bank
    and of two random rows, in both stores. After one pass time, with a margin of two periods,
    every word must be corrected and counted in SCRUB_SEC.
    """

    SEED = 33
    WATCHDOG = 500_000

    async def body(self):
        self.start_scrub_run()
        build = self.build
        dut = self.bench.dut
        await self.wait_init()
        await self.scrub_control(False)

        # Upset every RAM of a few rows in each bank of each store
        locations = []
        for store in SC.STORES:
            rows = SC.store_rows(build, store)
            half = rows // 2
            chosen = {0, half - 1, half, rows - 1}
            chosen |= {int(row) for row in self.rng.integers(0, rows, 2)}
            for row in sorted(chosen):
                for ram in range(SC.RAMS[store]):
                    locations.append((store, ram, row))
        for location in locations:
            assert HY.stored_word(dut, *location) == SD.codeword(0), f"{location} is not initialized"
            self.flip(location, [int(self.rng.integers(0, 39))])
        await Timer(1, unit="ps")

        # Run one pass time at interval 1
        pass_time = SC.pass_cycles(build, 1) + 2 * SC.row_period(1)
        start = self.bench.cycle
        await self.scrub_control(True)
        self.logger.info(f"{len(locations)} words upset, scrubbing from cycle {start} for "
                         f"{pass_time} cycles")
        await self.bench.wait_cycles(pass_time)
        await self.scrub_control(False)
        left = [location for location in locations if HY.stored_word(dut, *location) != SD.codeword(0)]
        counters = await self.bus.sector_counters()
        CV.sample_ecc_counters(counters)
        status = await self.bus.read_ok(self.regs.LOG_STATUS)
        by_store = {store: sum(1 for location in left if location[0] == store) for store in SC.STORES}
        self.logger.info(f"after {pass_time} cycles: {len(locations) - len(left)} of {len(locations)} "
                         f"words corrected, left per store {by_store}, SCRUB_SEC "
                         f"{counters['SCRUB_SEC']}, LOG_STATUS {status:#x}")
        assert counters["SCRUB_SEC"] == len(locations) - len(left), counters
        assert not left, f"{len(left)} words not scrubbed in one pass time, first {left[:4]}"


# Output FIFO beats: 64 packets of the largest size and the gap places
FIFO_BEATS = S.FIFO_BEATS
LOG_FIFO_HEAD1 = 1 << 31 | MR.LOG_FIFO << 28 | 2


class LogTest(RunTest):
    """Bursts of uncorrectable output FIFO beats against the error log."""

    def fifo_cells(self):
        if not hasattr(self, "cells"):
            dut = self.bench.dut
            self.cells = [HY.word_cells(dut, "fifo", *HY.fifo_location(address))
                          for address in range(FIFO_BEATS)]
        return self.cells

    def flip_fifo(self, bits):
        """Flip `bits` of every stored FIFO beat, one deposit per model cell."""
        for cells in self.fifo_cells():
            for index, (cell, offset) in enumerate(cells):
                end = cells[index + 1][1] if index + 1 < len(cells) else None
                mask = sum(1 << (bit - offset) for bit in bits
                           if bit >= offset and (end is None or bit < end))
                if mask:
                    cell.value = int(cell.value) ^ mask

    async def ded_burst(self, count, logged_frame=False):
        """Hold `count` frames in the FIFO, upset two bits of every beat, then send them.

        With `logged_frame`, a frame after an input-loss gap enters the FIFO while the burst
        leaves, so that its log entry is formed among the FIFO entries.
        """
        numbers, last = self.run.send([TS.empty_plane(self.build)] * count)
        hold_end = last + S.LATENCY + 60
        if logged_frame:
            self.run.number += 1
            entry = hold_end + 8
            self.run.send([TS.empty_plane(self.build)],
                          start=entry - S.LATENCY + 4 - (self.build.hit_beats + 1))
        self.bench.set_ready("windows", [(self.bench.cycle, hold_end)])
        await self.bench.wait_until(hold_end - 10)
        self.flip_fifo([0, 1])
        await Timer(1, unit="ps")
        self.logger.info(f"bits 0 and 1 of every stored beat flipped in cycle {self.bench.cycle}, "
                         f"{count} frames held")
        await self.bench.wait_until(hold_end + 20)
        await self.drain()
        return numbers

    def check_beats(self):
        """Received beats against the model: flagged beats carry exactly the two flipped bits."""
        board = Scoreboard(self.build, self.logger)
        expected = board.expect(self.run.lanes, ready=self.bench.ready_function())
        want = [beat for packet in expected.sent for beat in packet.beats]
        got = self.bench.beats
        assert len(got) == len(want), f"{len(got)} beats received, the model sends {len(want)}"
        flagged = []
        for index, (beat, model) in enumerate(zip(got, want)):
            if beat.user >> 3 & 1:
                assert beat.data == model.data ^ 3 and beat.user == model.user | 8 \
                    and beat.last == model.last, f"beat {index}: {beat}, model {model}"
                flagged.append(index)
            else:
                assert (beat.data, beat.user, beat.last) == (model.data, model.user, model.last), \
                    f"beat {index}: {beat}, model {model}"

        # Check that the flagged beats form one burst; beats already read out of the store
        # ahead of the upset leave clean
        self.logger.info(f"beats {flagged[0]} to {flagged[-1]} of {len(got)} flagged")
        assert len(flagged) >= 8 and flagged == list(range(flagged[0], flagged[0] + len(flagged))), \
            f"flagged beats {flagged} do not form a burst of 8 or more"
        return expected, [got[index] for index in flagged]

    async def compare_log(self, expected, flagged):
        """Counters, IRQ_STATUS and log against the register model with one event per flagged beat.

        The FIFO beat address is internal, so a kind 3 entry is checked for its kind, summary,
        range and that no address repeats. When a FIFO entry is formed against its beat's
        transfer is not specified, so FIFO entries may sit anywhere between the frame entries.
        """
        events = [RP.fifo_error(beat.cycle, None, True) for beat in flagged]
        state = RP.expected_registers(expected.frames, expected.stats, events=events,
                                      build=self.build, ready=self.bench.ready_function())
        model = state.registers
        regs = self.bus.load_regs()
        counters = await self.bus.sector_counters()
        problems = [f"{name} is {value}, the model says {model.sector_counters[RG.SECTOR[name]]}"
                    for name, value in counters.items()
                    if value != model.sector_counters[RG.SECTOR[name]]]
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        if irq != model.irq_status:
            problems.append(f"IRQ_STATUS {irq:#05x}, the model says {model.irq_status:#05x}")
        status = await self.bus.read_ok(regs.LOG_STATUS)
        want_status = model.read(MR.LOG_STATUS)[0]
        self.logger.info(f"{len(flagged)} beats flagged, LOG_STATUS {status:#x}, the model says "
                         f"{want_status:#x}, IRQ_STATUS {irq:#05x}")
        if status != want_status:
            problems.append(f"LOG_STATUS {status:#x}: {status & 0x3F} held, {status >> 16} lost; "
                            f"the model says {want_status & 0x3F} held, {want_status >> 16} lost")
        # Pop the entries; frame entries keep their order, FIFO entries may fall between them
        got = []
        for _ in model.log:
            got.append((await self.bus.read_ok(regs.LOG_HEAD0), await self.bus.read_ok(regs.LOG_HEAD1)))
            await self.bus.write_ok(regs.LOG_POP, 0)
        fifo = [head for head in got if head[1] >> 28 & 7 == MR.LOG_FIFO]
        others = [head for head in got if head[1] >> 28 & 7 != MR.LOG_FIFO]
        want_fifo = sum(1 for entry in model.log if entry.kind == MR.LOG_FIFO)
        want_others = [(entry.head0, entry.head1) for entry in model.log if entry.kind != MR.LOG_FIFO]
        if len(fifo) != want_fifo or others != want_others:
            shown = [(hex(a), hex(b)) for a, b in others]
            model_shown = [(hex(a), hex(b)) for a, b in want_others]
            problems.append(f"log holds {len(fifo)} FIFO entries and {shown}, the model "
                            f"{want_fifo} and {model_shown}")
        addresses = [head0 for head0, _ in fifo]
        for head0, head1 in fifo:
            if head1 != LOG_FIFO_HEAD1 or head0 >= FIFO_BEATS:
                problems.append(f"FIFO entry LOG_HEAD0 {head0:#x} LOG_HEAD1 {head1:#x}, want "
                                f"LOG_HEAD1 {LOG_FIFO_HEAD1:#x} and a beat address")
        if len(set(addresses)) != len(addresses):
            problems.append(f"FIFO entries repeat a beat address: {[hex(a) for a in addresses]}")
        head1 = await self.bus.read_ok(regs.LOG_HEAD1)
        if head1 & RG.LOG_VALID:
            problems.append(f"LOG_HEAD1 {head1:#x} after every expected entry was popped")
        for text in problems:
            self.logger.error(text)
        assert not problems, f"{len(problems)} log mismatches, first: {problems[0]}"


@pyuvm.test(skip=SMALL)
class test_log_fifo_burst_with_room(LogTest):
    """Eight frames held in the FIFO leave with two bits upset in every stored beat, log empty.

    Each beat read from the store goes out with ecc_error and counts FIFO_DED, and a frame after
    an input-loss gap enters the FIFO while they leave. With 32 places free, every flagged beat
    must add its own kind 3 entry, the frame its kind 0 entry, and none may be lost.
    """

    SEED = 34

    async def body(self):
        self.start_run()
        await self.ded_burst(8, logged_frame=True)
        expected, flagged = self.check_beats()
        await self.compare_log(expected, flagged)


@pyuvm.test(skip=SMALL)
class test_log_fifo_burst_full(LogTest):
    """The same burst with three places left in the log loses exactly the entries that do not fit.

    29 frames, each after an input-loss gap, fill the log first (one kind 0 entry each). The
    burst then adds three kind 3 entries, LOG_STATUS counts every other flagged beat as lost
    and interrupt cause 6 is set.
    """

    SEED = 35
    ROOM = 3

    async def body(self):
        self.start_run()

        # Fill the log; the first frame after reset has no expected number, so it brings no gap
        await self.run.send_and_wait([TS.empty_plane(self.build)], tail=2)
        for _ in range(MR.LOG_DEPTH - self.ROOM):
            self.run.number += 1
            await self.run.send_and_wait([TS.empty_plane(self.build)], tail=2)
        await self.drain()
        await self.ded_burst(8)
        expected, flagged = self.check_beats()
        await self.compare_log(expected, flagged)


class BusRaceTest(ScrubTest):
    """Bus accesses to the words of one store timed against their scrub."""

    STORE = "road"
    SPACING = 5
    ACCESSES = ([("same", offset) for offset in range(-24, 4)]
                + [("neighbour", offset) for offset in (-12, -10, -8)]
                + [("read", offset) for offset in (-12, -10, -8, -4)])

    def walk_location(self, word):
        """Store, RAM and row of a word counted in walk order from row 0 of bank 0."""
        row, ram = divmod(word, SC.RAMS[self.STORE])
        return self.STORE, ram, row

    def walk_address(self, word):
        _, ram, row = self.walk_location(word)
        if self.STORE == "road":
            position, slope_bin = divmod(row, self.build.slope_bins)
            return self.loader.road_address(0, position, slope_bin, ram)
        return self.loader.coef_address(0, row, ram)

    def word_data(self, word, tag):
        """Data for a word: a valid road entry, or a coefficient pair that word 10 can hold."""
        if self.STORE == "road":
            return road_word(self.rng, self.build, tag)
        data = int(self.rng.integers(0, 1 << 32))
        return data & 0xFFFF if word % P.COEF_WORDS == P.COEF_WORDS - 1 else data

    async def body(self):
        self.start_scrub_run()
        build = self.build
        dut = self.bench.dut
        rams = SC.RAMS[self.STORE]
        await self.wait_init()
        await self.scrub_control(False)
        await self.swap(P.default_config(), F.Tables(build), 1)

        # Words in walk order from row 2: two locators, then one trial word every SPACING words
        location, address = self.walk_location, self.walk_address
        locators = [2 * rams, 3 * rams]
        first = 5 * rams
        trials = []
        accesses = [self.ACCESSES[i] for i in self.rng.permutation(len(self.ACCESSES))]
        for index, (kind, offset) in enumerate(accesses):
            word = first + index * self.SPACING
            neighbour = word - 1 if word % rams else word + 1
            trials.append({"word": word, "offset": offset, "kind": kind, "neighbour": neighbour,
                           "old": self.word_data(word, 100 + index),
                           "new": self.word_data(word, 300 + index)})

        # Write the old words, upset every target word and watch them all
        old = {word: self.word_data(word, 7) for word in locators}
        for trial in trials:
            old[trial["word"]] = trial["old"]
            if trial["kind"] == "neighbour":
                old[trial["neighbour"]] = self.word_data(trial["neighbour"], 500)
        for word, data in old.items():
            await self.loader.write(address(word), data)
        upset = locators + [trial["word"] for trial in trials]
        for word in upset:
            self.flip(location(word), [int(self.rng.integers(0, 39))])
        await Timer(1, unit="ps")
        for word in old:
            self.watch.add(location(word))

        # Find the walk's position and pace from the locators
        await self.scrub_control(True)
        found = await self.wait_words([location(word) for word in locators],
                                      self.word_bound(self.STORE, 4), "locators")
        pace = (found[1] - found[0]) / (locators[1] - locators[0])
        self.logger.info(f"locator words scrubbed in cycles {found}, {pace:g} cycles per word")
        assert pace > 0, f"locators scrubbed in cycles {found}"

        # Start each access at its offset from the predicted scrub cycle, sampling only the
        # words of this access and the one before
        for word in old:
            self.watch.pause(location(word))
        previous = []
        for trial in trials:
            predicted = found[0] + round(pace * (trial["word"] - locators[0]))
            trial["predicted"] = predicted
            await self.bench.wait_until(predicted - 2 * SC.row_period(1) - 30)
            current = [location(trial["word"]), location(trial["neighbour"])]
            for word_location in current:
                if word_location in self.watch.cells:
                    self.watch.add(word_location)
            await self.bench.wait_until(predicted + trial["offset"])
            trial["started"] = self.bench.cycle
            if trial["kind"] == "read":
                value, response = await self.bus.read(address(trial["word"]))
                trial["result"] = (value, response)
            else:
                target = trial["word"] if trial["kind"] == "same" else trial["neighbour"]
                response = await self.bus.write(address(target), trial["new"])
                trial["result"] = response
            trial["done"] = self.bench.cycle
            for word_location in previous:
                self.watch.pause(word_location)
            previous = current
        last = trials[-1]["predicted"] + 4 * SC.row_period(1)
        await self.bench.wait_until(last)
        await self.scrub_control(False)
        self.watch.stop()

        # Check the words left in the RAM models and the scrub write-backs seen
        problems = []
        seen = [(found[0], locators[0]), (found[1], locators[1])]
        orders = {"bus first": 0, "scrub first": 0}
        closest = None
        for trial in trials:
            word = trial["word"]
            history = self.watch.changes[location(word)]
            corrected = SD.codeword(trial["old"])
            fixes = [cycle for cycle, value in history if value == corrected]
            if fixes:
                seen.append((fixes[0], word))
            stored = HY.stored_word(dut, *location(word))
            line = (f"word {word} {trial['kind']}: offset {trial['offset']:+d}, access cycles "
                    f"{trial['started']} to {trial['done']}, scrub write-back {fixes[:1]}, "
                    f"changes {[(c, hex(v)) for c, v in history]}")
            self.logger.info(line)
            if trial["kind"] == "read":
                value, response = trial["result"]
                if (value, response) != (trial["old"], OKAY):
                    problems.append(f"{line}: read {value:#x} response {response}, want {trial['old']:#x}")
                if stored != corrected:
                    problems.append(f"{line}: holds {stored:#x}, want {corrected:#x}")
                continue
            if trial["result"] != OKAY:
                problems.append(f"{line}: write response {trial['result']}")
            if trial["kind"] == "same":
                want = SC.after_bus_write(trial["new"])
                writes = [cycle for cycle, value in history if value == want]
                if fixes and writes:
                    orders["scrub first"] += 1
                    gap = writes[0] - fixes[0]
                    closest = gap if closest is None else min(closest, gap)
                elif writes:
                    orders["bus first"] += 1
                if stored != want:
                    problems.append(f"{line}: holds {stored:#x}, the bus wrote {want:#x}")
            else:
                beside = HY.stored_word(dut, *location(trial["neighbour"]))
                if stored != corrected or beside != SC.after_bus_write(trial["new"]):
                    problems.append(f"{line}: holds {stored:#x} and {beside:#x} beside it, want "
                                    f"{corrected:#x} and {SC.after_bus_write(trial['new']):#x}")
        self.logger.info(f"write orders {orders}, closest bus write after a scrub write-back "
                         f"{closest} cycles")
        for text in problems:
            self.logger.error(text)
        assert not problems, f"{len(problems)} races went wrong, first: {problems[0]}"
        assert orders["bus first"] and orders["scrub first"], f"the sweep missed an order: {orders}"

        # Check the counters and log against the scrub write-backs seen
        for cycle, word in sorted(seen):
            self.events.append(RP.scrub_error(cycle, *location(word), False))
        await self.drain()
        expected, _ = self.check_stream(bank_schedule(self.changes))
        counters = await self.compare_registers(expected)
        self.logger.info(f"SCRUB_SEC {counters['SCRUB_SEC']} for {len(seen)} write-backs seen")



@pyuvm.test()
class test_scrub_bus_race(BusRaceTest):
    """Bus writes and reads of road words in the cycles around their scrub read and write-back.

    Bank 0 is the shadow bank. Road words ahead of the walk are written and upset in one bit.
    Two locator words give the walk's position and pace, and each further word then gets a bus
    access started at a cycle swept from 24 cycles before to 3 after the cycle predicted for
    its scrub, in random order: a write of new data to the word, a write to another word of the
    same row, or a read. In every order a written word must end as the bus write's codeword and the upset word
    beside it as its corrected codeword, and a read must return the corrected data with OKAY.
    SCRUB_SEC and the log must count exactly the words whose write-back the RAM model showed.
    """

    SEED = 36


@pyuvm.test()
class test_scrub_coef_bus_race(BusRaceTest):
    """The same sweep of bus writes and reads on coefficient words of the shadow bank.

    A coefficient row is a class, whose 11 words are walked one RAM after the other, so the
    locators and trial words are counted in rows of 11. Word 10 holds only coefficient 20, so
    its data keeps the upper half zero.
    """

    SEED = 38
    STORE = "coef"


class FrameRaceTest(ScrubTest):
    """Frames whose table reads sweep across the scrub of the words they read.

    Bank 0 is active with tracking on, and frame j reads row FIRST_ROW + j of the road store with
    one track. Every word that the frames read in STORE carries a single-bit upset, and two locator
    words give the walk's position and pace. Frame j is sent so that its anchor lies one row's scrub
    time less DRIFT j cycles after the predicted scrub of its first word, so that the reads sweep
    across the whole scrub of their rows for any pipeline delay up to the latency. Every record must
    stay bit-exact at the latency, every upset word must be corrected and counted once in SCRUB_SEC,
    and the store's pipeline count must fall strictly between none and all of the words read.
    Because the log overflows here, its entries are not compared.
    """

    FRAMES = 36
    FIRST_ROW = 8
    STORE = "road"
    COUNTER = "ROAD_SEC"
    QUIET_COUNTERS = ()
    DRIFT = 8

    def classes(self):
        raise NotImplementedError

    def race_coefficients(self):
        return TS.random_coefficients(self.rng, self.classes())

    def row_words(self, index, middle, outer):
        """Road entries of frame index's row, given its middle and outer positions."""
        raise NotImplementedError

    def scrubbed_row(self, index, key):
        """Row of STORE that frame index reads."""
        raise NotImplementedError

    async def body(self):
        self.start_scrub_run()
        build = self.build
        dut = self.bench.dut
        cfg = tracking_config()
        await self.wait_init()
        await self.scrub_control(False)

        # One frame per road row, the inner segment's key giving the row
        roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
        frames, rows = [], []
        for index in range(self.FRAMES):
            position, slope_bin = divmod(self.FIRST_ROW + index, build.slope_bins)
            hits = TS.directed_track(TS.empty_plane(build), build, (2 * position, 60, 90),
                                     (2 * slope_bin, 6, 6), (8, 8, 8))
            inner, middle, outer = F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
            key = (inner[0].position, inner[0].lo_axial >> 1)
            assert key == (position, slope_bin), f"frame {index} reads row {key}, not {(position, slope_bin)}"
            roads[key] = self.row_words(index, middle[0].position, outer[0].position)
            frames.append(hits)
            rows.append(self.scrubbed_row(index, key))
        tables = F.Tables(build, roads=roads, coefs=self.race_coefficients())
        await self.swap(cfg, F.Tables(build), 1, RG.TRACK_EN)
        await self.loader.load_tables(0, tables)
        await self.swap(cfg, tables, 0, RG.TRACK_EN)

        # Upset every word the frames read and two locator words
        store = self.STORE
        per_row = SC.RAMS[store]
        locators = [(store, 0, 2), (store, 0, 3)]
        words = [(store, ram, row) for row in rows for ram in range(per_row)]
        for location in locators + words:
            self.flip(location, [int(self.rng.integers(0, 39))])
        await Timer(1, unit="ps")
        for location in locators:
            self.watch.add(location)
        await self.scrub_control(True)
        found = await self.wait_words(locators, self.word_bound(store, 4), "locators")
        self.watch.stop()
        pace = (found[1] - found[0]) / per_row
        self.logger.info(f"locator words scrubbed in cycles {found}, {pace:g} cycles per word")

        # Send each frame ahead of its row's predicted scrub by DRIFT cycles more than the last
        anchors = []
        row_cycles = per_row * SC.row_period(1)
        for index, (hits, row) in enumerate(zip(frames, rows)):
            scrub = found[0] + round(pace * (row - locators[0][2]) * per_row)
            anchor = scrub + row_cycles - self.DRIFT * index
            self.run.send([hits], start=anchor - build.hit_beats - 1)
            anchors.append(anchor)
        self.logger.info(f"{self.FRAMES} frames anchored from cycle {anchors[0]} to {anchors[-1]}")
        await self.bench.wait_until(max(anchors + [scrub]) + 4 * row_cycles)
        await self.scrub_control(False)
        await self.drain()

        # Check records, corrected words and counters
        expected, _ = self.check_stream(bank_schedule(self.changes), frames=2 + self.FRAMES)
        tracks = sum(status.track_count for _, status, _ in expected.frames)
        left = [location for location in locators + words
                if SC.scrub_word(HY.stored_word(dut, *location))[1] != SD.NONE]
        counters = await self.bus.sector_counters()
        CV.sample_ecc_counters(counters)
        self.logger.info(f"{self.FRAMES} frames with {tracks} tracks, SCRUB_SEC {counters['SCRUB_SEC']} "
                         f"for {len(locators) + len(words)} upset words, {self.COUNTER} "
                         f"{counters[self.COUNTER]} of {len(words)} words read, {len(left)} words left upset")
        assert tracks == self.FRAMES, f"{tracks} tracks in {self.FRAMES} frames"
        assert not left, f"{len(left)} words left upset, first {left[:4]}"
        assert counters["SCRUB_SEC"] == len(locators) + len(words), counters
        for name in self.QUIET_COUNTERS:
            assert counters[name] == 0, counters
        assert 0 < counters[self.COUNTER] < len(words), \
            f"{self.COUNTER} {counters[self.COUNTER]}: the reads did not meet the scrub of their rows"


@pyuvm.test()
class test_scrub_frame_race(FrameRaceTest):
    """Frame reads of road rows in the cycles in which the scrubber corrects them.

    All 36 frames fit one class, and the eight entries of each row carry the upsets, the seven
    past the first with a middle window that no segment fills. The anchors lie 128 - 8j cycles
    after the scrub of each row's first word.
    """

    SEED = 37
    CLASS = 5

    def classes(self):
        return [self.CLASS]

    def row_words(self, index, middle, outer):
        decoy = F.encode_road((middle + 9) % self.build.positions, 1, outer, 1, self.CLASS)
        return [F.encode_road(middle, 1, outer, 1, self.CLASS)] + [decoy] * (P.ROAD_ENTRIES - 1)

    def scrubbed_row(self, index, key):
        return SC.road_row(self.build, 0, *key)


@pyuvm.test()
class test_scrub_coef_frame_race(FrameRaceTest):
    """Frame reads of coefficient classes in the cycles in which the scrubber corrects them.

    Each of the 36 frames has one track of its own class, the classes follow each other in walk
    order, and the 11 words of each class carry the upsets. The anchors lie 176 - 12j cycles
    after the scrub of each class's first word. No road word is upset, so ROAD_SEC stays zero.
    """

    SEED = 39
    FIRST_CLASS = 8
    STORE = "coef"
    COUNTER = "COEF_SEC"
    QUIET_COUNTERS = ("ROAD_SEC",)
    DRIFT = 12

    def classes(self):
        return [self.FIRST_CLASS + index for index in range(self.FRAMES)]

    def row_words(self, index, middle, outer):
        words = [0] * P.ROAD_ENTRIES
        words[0] = F.encode_road(middle, 1, outer, 1, self.FIRST_CLASS + index)
        return words

    def scrubbed_row(self, index, key):
        return SC.coef_row(0, self.FIRST_CLASS + index)
