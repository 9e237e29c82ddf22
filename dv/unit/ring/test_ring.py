"""Segment sharing over a ring of three blocks."""

import time

import cocotb
import numpy as np
import pyuvm

from fsymodel import ring as RING

import ring_env as RE

BUILDS = ["small"]


@pyuvm.test()
class test_ring_crossing(RE.RingTest):
    """One generated event stream over the ring, every record bit-exact, crossing tracks found.

    Every event holds three tracks that cross an edge, drawn by the ring generator with their
    images at least 12 wires apart. Each block gets its own sector's lane frames at one frame
    per 32 cycles, relative roads with halo windows in bank 1 and sharing on both edges. The
    blocks' anchors are 0, 3 and 6 cycles apart and every link adds the wrapper's delay, so each
    packet arrives within the specification's K. The records, the send ports and the share
    counters of every block must equal the model's, and at least 99% of the eligible crossing
    tracks must be reported by the block that owns their inner segment.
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
        cfg = RE.sharing_config()
        words = int((tables.roads != 0).sum())
        drawn = time.process_time() - started
        self.logger.info(f"{self.FRAMES} events of {self.TRACKS} tracks, {words} road words, link delay "
                         f"{link}, block skew {self.SKEW}, stimulus in {drawn:.0f} s of CPU")

        # Load every block and enable sharing
        loads = [cocotb.start_soon(RE.load_block(block, tables)) for block in self.blocks]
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
