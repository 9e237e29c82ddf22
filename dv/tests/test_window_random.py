"""Seeded random traffic in two-frame mode at the ports."""

import os

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import share as SH
from fsymodel import stream as S

import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS
import window_traffic as WT
from scoreboard import split_packets
from test_window_cases import WINDOW_CTRL, WindowTest, frame_packets, union_flags

BUILDS = ["large", "small"]

LEAD = 24
CLASSES = 8
SEED_BASE = 5100


def kept_fields(result):
    return [[(segment.position, segment.phi) for segment in kept] for kept in result.region_lists]


class RandomTraffic(WindowTest):
    """Random two-frame traffic from the run's seed, every record and counter checked."""

    FRAMES = {"large": 400, "small": 400}
    WATCHDOG = 120_000

    async def timed_write(self, index, kind, value, closes):
        """Write between the closes of frames index-1 and index, so frame index takes it.

        The response is aimed at the first cycle after the earlier close, at the last cycle that
        the later frame still takes, or between them.
        """
        first, last = closes[index - 1] + 1, closes[index] - MB.APPLY_LEAD
        choice = self.rng.random()
        target = first if choice < 0.3 else last if choice < 0.6 else int(
            self.rng.integers(first, last + 1))
        await self.bench.wait_until(target - self.latency)
        issued = self.bench.cycle
        if kind == "window":
            cycle = await self.write_ok(WINDOW_CTRL, value)
            self.window = value
        else:
            self.track = RG.TRACK_EN if value else 0
            cycle = await self.ctrl()
        if not first <= cycle <= last:
            self.problems.append(f"{kind} write before frame {index} answered in cycle {cycle}, "
                                 f"outside cycles {first} to {last}")
        self.edges[0] += cycle == first
        self.edges[1] += cycle == last
        self.missed += cycle != target
        self.latency = cycle - issued
        return cycle

    def send_frames(self, traffic, start):
        """Schedule every frame's lane beats; return the frame numbers and the last beat."""
        numbers = []
        last = start
        for index, hits in enumerate(traffic.planes):
            start += traffic.periods[index]
            if index in traffic.skips:
                self.run.number = (self.run.number + 1) & SP.MASK32
            if index in traffic.restarts:
                self.run.number = (self.run.number - traffic.restarts[index]) & SP.MASK32
            lane = traffic.crc_lanes.get(index)

            def corrupt(plan, lane=lane):
                if lane is not None:
                    plan.frames[0][lane].bad_crc()

            sent, last = self.run.send([hits], start=start, offsets=traffic.offsets[index],
                                       edit=corrupt)
            numbers += sent
        return numbers, last

    def place_bands(self, traffic, released):
        """Drive each neighbour packet a drawn number of cycles from the frame's send cycle."""
        for index, frame in enumerate(released):
            for edge in (SH.LOWER, SH.UPPER):
                drawn = traffic.packets[index][edge]
                if drawn is None:
                    continue
                offset, lane_ok = drawn
                beats = SH.packet(frame.frame, 1 - edge, lane_ok,
                                  WT.band_vector(traffic.bands[index][edge]))
                self.ports.drive_packet(edge, beats, frame.send_cycle + offset)

    def pick_turns(self, traffic, tables, frames):
        """Windows of union frames whose pick the inner segment's seen bit changed, by the model."""
        turns = 0
        for index in range(1, len(frames)):
            released, _, result = frames[index]
            if not released.union or result.tracking_off:
                continue
            window = F.union_window(frames[index - 1][2],
                                    {"window_ctrl": traffic.window_of(index)})
            halo = SH.halo_segments(self.build, result.halos)
            rows = [F.candidates(result.region_lists[r], halo[r],
                                 lambda s, r=r: window.seen(r, s)) for r in (1, 2)]
            for inner in result.region_lists[0]:
                seen = window.seen(0, inner)
                for word in tables.roads[inner.position, inner.lo_axial >> 1]:
                    entry = F.decode_road(word)
                    if not entry["valid"]:
                        continue
                    for candidates, name in zip(rows, ("middle", "outer")):
                        start = F.window_start(entry[f"{name}_low"], inner.position,
                                               tables.road_mode)
                        plain = F.lowest_candidate(candidates, start, entry[f"{name}_len"])
                        ruled = F.lowest_candidate(candidates, start, entry[f"{name}_len"], seen)
                        turns += plain is not ruled
        return turns

    def coverage(self, expected, numbers):
        """Counts of what the run reached, by the model."""
        by_number = SP.status_by_frame(expected)
        frames = [by_number[n] for n in numbers if n in by_number]
        tally = {"unions": 0, "misses": 0, "repeat frames": 0, "repeats": 0, "at cap": 0,
                 "overflow with repeats": 0, "region overflow with union": 0,
                 "tracking off": 0, "halo repeats": 0, "tracks": 0, "released 26 apart": 0}
        for index, (released, status, result) in enumerate(frames):
            if index:
                spacing = released.release - frames[index - 1][0].release
                tally["released 26 apart"] += spacing == S.CADENCE_MIN
            tally["unions"] += released.union
            tally["misses"] += released.two_frame and not released.union
            tally["repeat frames"] += result.repeats > 0
            tally["repeats"] += result.repeats
            tally["at cap"] += status.track_count == P.TRACK_CAP
            tally["overflow with repeats"] += status.track_overflow and result.repeats > 0
            tally["region overflow with union"] += released.union and any(status.region_overflow)
            tally["tracking off"] += status.tracking_off
            tally["halo repeats"] += any(any(m.halo) for m in result.repeat_matches)
            tally["tracks"] += status.track_count
        return tally

    def diagnose(self, traffic, numbers):
        """Log the first frame whose packet differs from the model's, with what it compared."""
        expected = self.expect()
        by_number = SP.status_by_frame(expected)
        received = {number: (beat0, beat1, tracks)
                    for number, beat0, beat1, tracks in frame_packets(
                        split_packets(self.bench.beats)[0])}
        for index, number in enumerate(numbers):
            released, status, result = by_number[number]
            want = [R.pack_track(t) for t in result.tracks]
            got = received.get(number)
            if got is not None and list(got[:2]) == list(status.pack()) and got[2] == want:
                continue
            window = traffic.window_of(index)
            self.logger.error(f"first differing frame {index} ({number:#x}): WINDOW_CTRL "
                              f"{window:#x}, union {released.union}, release "
                              f"{released.release}, close {released.close}")
            self.logger.error(f"  received {got and [hex(v) for v in got[:2]]}, tracks "
                              f"{got and [hex(v) for v in got[2]]}")
            self.logger.error(f"  model {[hex(v) for v in status.pack()]}, tracks "
                              f"{[hex(v) for v in want]}")
            previous = by_number.get((number - 1) & SP.MASK32)
            if previous is not None:
                self.logger.error(f"  frame before: marks {previous[2].marks}, kept "
                                  f"{kept_fields(previous[2])}")
            self.logger.error(f"  kept {kept_fields(result)}, old {result.old_segments}, "
                              f"{len(result.tracks)} tracks")
            for match in result.repeat_matches:
                self.logger.error(f"  repeat at row {match.position}, {match.bin}, entry "
                                  f"{match.entry}, segments {match.indexes}, halo {match.halo}")
            drawn = [(t.kind, t.cells, t.phis) for t in traffic.tracks[index]]
            self.logger.error(f"  tracks drawn: {drawn}")
            return

    async def body(self):
        build = self.build
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.SEED = SEED_BASE + seed
        self.start_window()
        frames = self.FRAMES[build.name]
        traffic = WT.plan_traffic(build, self.rng, frames)
        mix = traffic.mix
        if mix.wrap:
            self.run.number = (-int(self.rng.integers(1, frames))) & SP.MASK32
        self.logger.info(f"run seed {seed}: {frames} frames, sharing "
                         f"{'on' if mix.sharing else 'off'}, skew up to {mix.skew}, "
                         f"{sum(p == S.CADENCE_MIN for p in traffic.periods)} frames "
                         f"{S.CADENCE_MIN} cycles apart, {len(traffic.writes)} writes between "
                         f"frames, noise {mix.noise}")

        # Load roads for every frame and union, then the registers
        cfg = SP.tracking_config()
        classes = [int(c) for c in self.rng.choice(P.CLASSES, CLASSES, replace=False)]
        roads = WT.traffic_roads(build, traffic, self.rng, cfg, classes)
        mode = SP.RELATIVE if mix.sharing else SP.ABSOLUTE
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(self.rng, classes),
                          road_mode=mode)
        await self.load_tables(tables, mode)
        if mix.sharing:
            await self.share_ctrl(SP.SHARE_ON)
        # Time the first write from a falling edge, as the writes between frames start
        await self.bench.wait_cycles(1)
        issued = self.bench.cycle
        await self.window_ctrl(traffic.first_window)
        self.latency = self.bench.cycle - SP.CLEAR - issued
        self.edges = [0, 0]
        self.missed = 0

        # Schedule the lanes, then the neighbours at each frame's send cycle
        numbers, last = self.send_frames(traffic, self.bench.cycle + LEAD)
        released = self.timing()
        assert [r.frame for r in released] == numbers, "the model releases other frames"
        closes = [r.close for r in released]
        if mix.sharing:
            self.place_bands(traffic, released)
        self.logger.info(f"frames {numbers[0]:#x} to {numbers[-1]:#x} scheduled, last beat in "
                         f"cycle {last}")

        # Write the registers between frames while frames are in flight
        for index, (kind, value) in sorted(traffic.writes.items()):
            await self.timed_write(index, kind, value, closes)
        self.logger.info(f"{len(traffic.writes)} writes between frames, {self.edges[0]} answered "
                         f"in the cycle after a close and {self.edges[1]} {MB.APPLY_LEAD} cycles "
                         f"before the next close, {self.missed} off their aimed cycle")
        await self.bench.wait_until(last + 1)
        await self.drain()
        readback = await self.bus.read_ok(WINDOW_CTRL)
        final = traffic.window_of(frames - 1) & P.WINDOW_CTRL_MASK
        if readback != final:
            self.problems.append(f"WINDOW_CTRL reads {readback:#x}, the last write leaves "
                                 f"{final:#x}")
        self.fail_on(self.problems)

        modes = [P.window_fields(traffic.window_of(i))[0] for i in range(frames)]
        flags = union_flags([(n, mode, False) for n, mode in zip(numbers, modes)])
        try:
            expected, _, _ = await self.check_window(frames=frames, unions=flags)
        except AssertionError:
            self.diagnose(traffic, numbers)
            raise
        tally = self.coverage(expected, numbers)
        by_number = SP.status_by_frame(expected)
        tally["pick turns"] = self.pick_turns(traffic, tables,
                                              [by_number[n] for n in numbers if n in by_number])
        self.logger.info(f"reached: {tally}")
        assert tally["unions"] and tally["repeats"], f"the run reached too little: {tally}"


@pyuvm.test()
class test_window_random_traffic(RandomTraffic):
    """Random two-frame traffic on the run's seed, compared with the model record by record.

    Each frame draws new tracks (past the region cap in bursts), sends some tracks of the
    frame before again, in place or moved by less or more than the tolerances, splits some
    tracks' hits over two frames, and adds noise. WINDOW_CTRL (mode, D_pos, D_phi) and
    TRACK_EN are written between frames while frames are in flight, with their responses
    aimed at both ends of the cycles that the register rule allows. Trailers come 26 to 38
    cycles apart with lane skew, and some seeds turn sharing on with neighbour bands that
    last over frames. Every record, status bit 63 by the union rule and the window counters must
    equal the model's.
    """


@pyuvm.test(skip=True)
class test_window_random_soak(RandomTraffic):
    """The same traffic over more frames; it runs only when named."""

    FRAMES = {"large": 1200, "small": 1200}
    WATCHDOG = 600_000



# Lane timing of the soak run (seed 13, large build) that tripped an aligner assertion, from
# the trailer of lane 0 in the first frame
WRAP_TRAILER = 65508
WRAP_OFFSETS = ([1, 3, 3, 7, 5, 5], [7, 7, 3, 7, 7, 5], [4, 4, 2, 0, 6, 3], [3, 2, 0, 1, 7, 6])
WRAP_PERIODS = (0, 26, 36, 30)


@pyuvm.test()
class test_completions_across_cycle_wrap(WindowTest):
    """Four frames with lane skew whose second frame completes around cycle 65,536.

    After reset the block stays idle until the first frame, and the lanes of the second frame
    complete in cycles 65,537 to 65,541 with the 26-cycle spacing of the random run that found
    the case. Every record must equal the model's, and no assertion may fail.
    """

    SEED = 93
    WATCHDOG = 70_000

    async def body(self):
        self.start_window()
        build = self.build
        await self.window_ctrl(P.window_ctrl())
        start = WRAP_TRAILER - build.hit_beats - 1
        numbers = []
        for period, offsets in zip(WRAP_PERIODS, WRAP_OFFSETS):
            start += period
            sent, last = self.run.send([TS.region_tracks(self.rng, build, (2, 2, 2))],
                                       start=start, offsets=offsets)
            numbers += sent
        released = self.timing()
        self.logger.info(f"frames {numbers[0]:#x} to {numbers[-1]:#x}, closes "
                         f"{[r.close for r in released]}, reset left in cycle "
                         f"{self.out_of_reset}")
        await self.bench.wait_until(last + 1)
        await self.drain()
        await self.check_window(frames=len(numbers))
