"""Random frames end to end, bit-exact against the model at constant latency."""

import os

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel.stream import LATENCY
from fsymodel import tables as TB

import coverage_points as CV
import fsy_regs as RG
from flows import check_run_registers, register_model
from fsy_env import FsyTest
from lane_stim import regular_schedule
from scoreboard import Scoreboard, split_packets

BUILDS = ["large", "small"]
BUILD = os.environ.get("FSY_BUILD", "large")

FRAMES = 120
ROAD_SAMPLES = 600
RANDOM_READY_FRAMES = 40
READY_PROBABILITY = 0.6


class RandomFramesBase(FsyTest):
    """Random frames with noise and tracks, tracking on with a loaded road subset.

    After the stream, the sector counters, IRQ_STATUS and every error log entry are compared with
    the register model, which logs only the frames whose summary is not zero.
    """

    SEED = 101
    FRAMES = FRAMES

    async def load_tables(self, frames_hits, cfg):
        """Generate roads and coefficients, write those the frames can read into bank 1, swap."""
        regs = self.bus.load_regs()
        roads, coefs, _ = TB.generate(self.build, ROAD_SAMPLES, self.SEED)
        full = F.Tables(self.build, roads=roads, coefs=coefs)

        # Find the road rows and classes that the frames read
        rows = set()
        for hits in frames_hits:
            result = F.run_frame(hits, full, cfg)
            for segment in result.region_lists[0]:
                rows.add((segment.position, segment.lo_axial >> 1))
        loaded_roads = np.zeros_like(roads)
        classes = set()
        for position, slope_bin in rows:
            loaded_roads[position, slope_bin] = roads[position, slope_bin]
            for word in roads[position, slope_bin]:
                entry = F.decode_road(word)
                if entry["valid"]:
                    classes.add(entry["class_id"])
        loaded_coefs = np.zeros_like(coefs)
        for class_id in classes:
            loaded_coefs[class_id] = coefs[class_id]
        tables = F.Tables(self.build, roads=loaded_roads, coefs=loaded_coefs)

        # Write bank 1 and swap it in at the first release
        await self.wait_init()
        writes = 0
        for position, slope_bin in sorted(rows):
            for entry, word in enumerate(roads[position, slope_bin]):
                if word:
                    await self.bus.write_ok(regs.road_word(1, position, slope_bin, entry), int(word))
                    writes += 1
        words = TB.coef_words(coefs)
        for class_id in sorted(classes):
            for index, word in enumerate(words[class_id]):
                if word:
                    await self.bus.write_ok(regs.coef_word(1, class_id, index), int(word))
                    writes += 1
        await self.bus.write_ok(regs.CTRL, RG.TRACK_EN | RG.TABLE_SWAP)
        self.logger.info(f"loaded {len(rows)} road rows and {len(classes)} classes in {writes} writes")
        return tables

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        build = self.build
        cfg = P.default_config()
        cfg["track_on"] = True
        plan = regular_schedule(rng, build, self.FRAMES, 0, first_number=int(rng.integers(0, 1 << 32)),
                                jitter=4, tracks=(0, 5), occupancy=0.002)
        frames_hits = []
        for lane_frames in plan.frames:
            frames_hits.append(np.stack([LN.beats_to_plane(lf.beats[1:-1], build.wires)
                                         for lf in lane_frames]))
        tables = await self.load_tables(frames_hits, cfg)

        # Drive the frames from a little ahead of now
        start = self.bench.cycle + 20
        for lane_frames in plan.frames:
            for lf in lane_frames:
                lf.shift(start)
        lanes = plan.lanes()
        self.bench.drive_lanes(lanes)

        # Hold TREADY high, then random over the last frames
        switch = plan.frames[self.FRAMES - RANDOM_READY_FRAMES][0].cycles[0] + LATENCY
        ready = np.ones(plan.last_cycle() + 2 * LATENCY, dtype=bool)
        ready[switch:] = rng.random(len(ready) - switch) < READY_PROBABILITY
        self.bench.set_ready("table", ready)
        self.logger.info(f"driving {self.FRAMES} frames from cycle {start}")
        await self.bench.wait_until(plan.last_cycle() + 200)
        await self.drain()

        # Check the stream against the model
        counters = await self.bus.sector_counters()
        status = await self.bus.read_ok(self.bus.load_regs().STATUS)
        self.logger.info(f"STATUS {status:#x}, counters {counters}")
        board = Scoreboard(build, self.logger)
        expected = board.expect(lanes, tables, lambda cycle: (cfg, tables, 1, 0),
                                ready=self.bench.ready_function())
        packets, partial = split_packets(self.bench.beats)
        assert not partial, "a packet was left without TLAST"
        CV.sample_packets(packets)
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected)
        on_time = board.check_exact(packets, expected, latency_until=switch)
        tracks = sum(status.track_count for _, status, _ in expected.frames)
        self.logger.info(f"{len(expected.frames)} frames, {tracks} tracks, {on_time} on time")
        board.assert_clean()
        steady = sum(1 for r, _, _ in expected.frames if r.anchor + LATENCY < switch)
        assert on_time == steady, f"only {on_time} of {steady} frames left at the latency"
        assert counters["FRAMES_RELEASED"] == self.FRAMES, counters
        assert counters["FRAMES_SENT"] == self.FRAMES, counters
        assert counters["TRACKS_SENT"] == tracks, counters
        assert counters["LATE_FRAMES"] == 0, counters

        # Check the counters, interrupt causes and error log against the register model
        state = register_model(self, expected, ready=self.bench.ready_function())
        logged = sum(1 for summary in state.summaries if summary)
        self.logger.info(f"the model logs {logged} of {len(state.summaries)} frames")
        problems = await check_run_registers(self, state, counters)
        for text in problems[:10]:
            self.logger.error(text)
        assert not problems, f"{len(problems)} register mismatches, first: {problems[0]}"


@pyuvm.test(skip=BUILD != "large")
class test_random_frames(RandomFramesBase):
    pass


@pyuvm.test(skip=BUILD != "small")
class test_small_build_frames(RandomFramesBase):
    SEED = 202
