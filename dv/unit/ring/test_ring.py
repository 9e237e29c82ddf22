"""Segment sharing over a ring of three blocks."""

import time

import cocotb
import numpy as np
import pyuvm

from fsymodel import polar as PL
from fsymodel import records as R
from fsymodel import ring as RING

import fsy_regs as RG
import ring_env as RE
from table_loader import TableLoader

BUILDS = ["small"]

# Refinement bins that cover every code, and the range of the random table words
POLAR_BINS = PL.Bins(PL.CODE_MIN, PL.CODE_MIN, 11, 11)
POLAR_VALUE = 600
POLAR_SLOPE = 1500


async def load_polar_block(block, tables, words):
    """Load the refinement table and bin word with the roads, swap them in and set POLAR_CTRL.EN."""
    await TableLoader(block).load_polar(1, words, POLAR_BINS)
    await RE.load_block(block, tables)
    await block.bus.write_ok(RG.POLAR_CTRL, RG.POLAR_EN)


def trailer_problems(packets, index):
    """Frame packets of a block whose last beat is not a trailer with EN set."""
    problems = []
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] != R.KIND_STATUS:
            continue
        last = packet[-1]
        if R.split_tuser(last.user)[0] != R.KIND_STATUS or last.data != R.Trailer(True).pack():
            problems.append(f"block {index}: frame {packet[0].data & 0xFFFFFFFF:#x} ends with "
                            f"{last}")
    return problems


@pyuvm.test()
class test_ring_crossing(RE.RingTest):
    """One generated event stream over the ring, every record bit-exact, crossing tracks found.

    Every event holds three tracks that cross an edge, drawn by the ring generator with their
    images at least 12 wires apart. Each block gets its own sector's lane frames at one frame
    per 32 cycles, relative roads with halo windows in bank 1 and sharing on both edges, and the
    polar-angle refinement on with a random word in every bin. The blocks' anchors are 0, 3 and
    6 cycles apart and every link adds the wrapper's delay, so each packet arrives within the
    specification's K. The records, trailers included, the send ports and the share counters
    of every block must equal the model's, every frame packet must end with a trailer carrying
    the enable, and at least 99% of the eligible crossing tracks must be reported by the block
    that owns their inner segment.
    """

    SEED = 31
    FRAMES = 360
    TRACKS = 3
    CROSSING = 1.0
    APART = 12
    ROAD_SAMPLES = 10_000
    SKEW = (0, 3, 6)
    MIN_ELIGIBLE = 1000
    MIN_FRACTION = 0.99

    async def body(self):
        started = time.process_time()
        build = self.build
        rng = np.random.default_rng(self.SEED)
        link = int(cocotb.top.link_delay_o.value)

        # Draw the events and the relative roads
        events = RE.spaced_events(rng, build, self.FRAMES, self.TRACKS, self.CROSSING, self.APART)
        tables = RING.relative_tables(build, self.ROAD_SAMPLES, self.SEED)
        tables.polar = PL.table_words(rng.integers(-POLAR_VALUE, POLAR_VALUE + 1, PL.WORDS),
                                      rng.integers(-POLAR_SLOPE, POLAR_SLOPE + 1, PL.WORDS))
        tables.polar_bins = POLAR_BINS
        cfg = dict(RE.sharing_config(), polar_on=True)
        words = int((tables.roads != 0).sum())
        drawn = time.process_time() - started
        self.logger.info(f"{self.FRAMES} events of {self.TRACKS} tracks, {words} road words, link delay "
                         f"{link}, block skew {self.SKEW}, stimulus in {drawn:.0f} s of CPU")

        # Load every block and enable sharing and the refinement
        loads = [cocotb.start_soon(load_polar_block(block, tables, tables.polar))
                 for block in self.blocks]
        for load in loads:
            await load
        loaded = time.process_time()

        # Send each sector's frames to its block
        start = self.env.benches[0].cycle + 16
        first = int(rng.integers(0, 1 << 32))
        numbers = None
        for block in self.blocks:
            run = block.start_run(first)
            numbers, _ = run.send([event.plane(block.index) for event in events],
                                  start=start + self.SKEW[block.index])
        await RE.drain(self.blocks)
        simulated = time.process_time()
        self.logger.info(f"frames sent from cycle {start}, drained at cycle "
                         f"{self.env.benches[0].cycle}, {simulated - loaded:.0f} s of CPU")

        # Check every block against the ring model
        checker = RE.RingCheck(self.blocks, tables, cfg, link, self.logger)
        checker.run_model()
        checker.check_records(frames=self.FRAMES)
        checker.check_packets()
        await checker.check_counters()
        for block, packets in zip(self.blocks, checker.packets):
            for text in trailer_problems(packets, block.index)[:5]:
                checker.fail(text)
        results = [{released.frame: result for released, _, result in frames}
                   for frames, _ in checker.runs]
        figure = RE.crossing_figure(build, events, numbers, results, checker.reported_matches(), cfg)
        self.logger.info(figure.summary())
        for number, owner, edge, segments in figure.missed[:10]:
            self.logger.info(f"missed: frame {number:#x}, owner block {owner}, edge {edge}, "
                             f"segments (wire, p) {segments}")
        self.logger.info(f"CPU time {time.process_time() - started:.0f} s: tables and stimulus "
                         f"{loaded - started:.0f} s with the loads, frames {simulated - loaded:.0f} s, "
                         f"model and checks {time.process_time() - simulated:.0f} s")
        checker.assert_clean()
        figure.assert_meets(self.MIN_ELIGIBLE, self.MIN_FRACTION)
