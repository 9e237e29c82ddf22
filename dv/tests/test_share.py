"""Segment sharing on one block: crossing tracks, latency at the caps and reset."""

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import share as SH
from fsymodel import stream as S

import share_ports as SP
from frame_runs import FrameRun
from fsy_env import OKAY
from scoreboard import Scoreboard, split_packets
from test_tracks import capped_frames

BUILDS = ["large", "small"]

LEAD = 24
PERIOD = 32
BAND_SHIFT = 8


def frame_starts(start, count, skew=0, period=PERIOD):
    return [start + period * index + skew for index in range(count)]


@pyuvm.test()
class test_share_crossing_tracks(SP.ShareTest):
    """Random events with tracks across both edges, sharing on, off and on for one edge.

    Each frame has two to five tracks whose inner region segment lies near an edge and whose
    middle and outer segments lie at home or in the neighbour's band, besides generated tracks
    and noise in all three sectors. The roads are written for relative windows. The neighbours
    send the model's packets of their own frames, each neighbour skewed by -20 to +6 cycles
    with lane jitter and a 3-cycle link, so every packet is in time. Between packets the data
    lines carry header-like words without valid. The three phases run with
    SHARE_CTRL at 7, 0 and 5 (send and the upper edge only). Records, send ports, share
    counters, sector and lane counters, interrupt causes and the error log are checked.
    """

    SEED = 51
    FRAMES = 16
    PHASES = (SP.SHARE_ON, 0, SH.SEND_EN | SH.RECV_UPPER_EN)

    async def body(self):
        self.start_share()
        build = self.build
        cfg = SP.tracking_config()
        total = self.FRAMES * len(self.PHASES)
        event = SP.CrossingFrames(build, self.rng, total)
        tables = event.tables(self.rng, cfg)
        await self.load_tables(tables, SP.RELATIVE)
        self.ports.idle = SP.header_noise
        self.logger.info(f"{len(event.plan.targets)} crossing tracks planted in {total} frames")

        for phase, value in enumerate(self.PHASES):
            await self.share_ctrl(value)
            chosen = slice(phase * self.FRAMES, (phase + 1) * self.FRAMES)
            start = self.bench.cycle + LEAD
            numbers, last = self.run.send(event.home[chosen], start=start)

            # Let each neighbour run on its own skew
            skews = [int(v) for v in self.rng.integers(-20, 7, 2)]
            lanes = [SP.neighbour_lanes(build, planes[chosen], frame_starts(start, self.FRAMES, skew),
                                        numbers, jitter=2, rng=self.rng)
                     for planes, skew in zip((event.lower, event.upper), skews)]
            arrivals = self.drive_neighbours(*lanes)
            self.logger.info(f"phase {phase}: SHARE_CTRL {value:#x}, frames {numbers[0]:#x} to "
                             f"{numbers[-1]:#x}, neighbour skews {skews}, "
                             f"{len(arrivals[0])} and {len(arrivals[1])} packets")
            await self.bench.wait_until(last + 1)
            await self.drain()

        expected, _ = await self.check(frames=total)

        # Check that the plan put every packet in time
        late = [released.frame for released, _, _ in expected.frames
                if any(halo.cause for halo in released.halos)]
        tracks = sum(status.track_count for _, status, _ in expected.frames)
        self.logger.info(f"{tracks} tracks in {total} frames, frames with an incomplete halo "
                         f"{[hex(n) for n in late]}")
        assert not late, f"the model finds incomplete halos in frames {late[:4]}"
        assert tracks >= total, f"only {tracks} tracks in {total} frames"

        # Count the tracks through the halo in each phase
        crossing = [0] * len(self.PHASES)
        for index, (released, _, result) in enumerate(expected.frames):
            crossing[index // self.FRAMES] += SP.halo_tracks(build, result, released.halos, tables,
                                                             SP.RELATIVE)
        self.logger.info(f"tracks through a halo segment per phase {crossing}")
        assert crossing[0] > 0 and crossing[2] > 0 and crossing[1] == 0, crossing


@pyuvm.test()
class test_share_latency_caps(SP.ShareTest):
    """One frame per 32 cycles at both caps with sharing on and packets at the deadline.

    Every frame keeps 8 region segments per region and has 16 or more matches. The first entry
    of each row has absolute windows from position P-1 that reach the upper halo. Both
    neighbours' packets arrive exactly K = 12 cycles after this block's own send cycle, so
    they are used. The last beat of every frame packet must leave exactly L cycles after the
    frame's anchor.
    """

    SEED = 52
    FRAMES = 40

    async def body(self):
        self.start_share()
        build = self.build
        tables, frames = capped_frames(build, self.rng, 4, self.FRAMES, [2, 3, 2, 3])
        # Let the first entry of every row reach the upper halo
        class_id = F.decode_road(tables.roads[tables.roads != 0][0])["class_id"]
        reach = F.encode_road(build.positions - 1, 8, build.positions - 1, 8, class_id)
        for position, slope_bin in zip(*tables.roads.any(axis=-1).nonzero()):
            row = tables.roads[position, slope_bin]
            row[1:] = row[:-1].copy()
            row[0] = reach
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.share_ctrl(SP.SHARE_ON)

        # Move the upper neighbour's tracks toward its lower edge, into its band
        upper = []
        for hits in frames:
            moved = np.zeros_like(hits)
            moved[..., :-BAND_SHIFT] = hits[..., BAND_SHIFT:]
            upper.append(moved)

        # Place each neighbour packet at the frame's own deadline
        numbers, last = self.run.send(frames, start=self.bench.cycle + LEAD)
        timing = {released.frame: released for released in self.timing()}
        for index, number in enumerate(numbers):
            deadline = timing[number].send_cycle + SH.TOLERANCE
            for edge, planes in ((SH.LOWER, frames), (SH.UPPER, upper)):
                neighbour = planes[(index + 1 + edge) % len(frames)]
                beats = SP.band_packet(build, neighbour, number, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets = await self.check(frames=self.FRAMES)
        latencies = {}
        for packet in packets:
            number = packet[0].data & SP.MASK32
            for released, status, result in expected.frames:
                if released.frame == number:
                    latencies[number] = packet[-1].cycle - released.anchor
        counts = [status.track_count for _, status, _ in expected.frames]
        complete = sum(all(status.halo_complete) for _, status, _ in expected.frames)
        crossing = sum(SP.halo_tracks(build, result, released.halos, tables, SP.ABSOLUTE)
                       for released, _, result in expected.frames)
        self.logger.info(f"latency over {len(latencies)} frames: {sorted(set(latencies.values()))} "
                         f"(L = {S.LATENCY}), tracks per frame {sorted(set(counts))}, "
                         f"{complete} frames with both halos complete, {crossing} tracks through "
                         f"the upper halo")
        assert all(count == P.TRACK_CAP for count in counts), f"track counts {counts}"
        assert all(len(kept) == P.SEG_CAP for _, _, result in expected.frames
                   for kept in result.region_lists)
        assert complete == self.FRAMES, f"{complete} of {self.FRAMES} frames with both halos"
        assert crossing > 0, "no track goes through the upper halo"
        assert set(latencies.values()) == {S.LATENCY}, f"latencies {sorted(set(latencies.values()))}"


@pyuvm.test()
class test_share_frames_26_apart(SP.ShareTest):
    """Bursts of frames with trailers 26 cycles apart and tracks across the edges, sharing on.

    Consecutive deadlines then lie 26 cycles apart, so each frame's window tests must keep its
    own halo while the next frame's packets arrive and its deadline comes. Bursts of six frames
    alternate with pauses that keep the average at one frame per 32 cycles. Each neighbour sends
    on the same bursts with its own skew of -20 to +6 cycles.
    """

    SEED = 54
    BURSTS = 4
    BURST = 6
    SPACING = 26

    async def body(self):
        self.start_share()
        build = self.build
        total = self.BURSTS * self.BURST
        event = SP.CrossingFrames(build, self.rng, total, crossings=(4, 6))
        tables = event.tables(self.rng, SP.tracking_config())
        await self.load_tables(tables, SP.RELATIVE)
        await self.share_ctrl(SP.SHARE_ON)
        skews = [int(v) for v in self.rng.integers(-20, 7, 2)]
        for burst in range(self.BURSTS):
            chosen = slice(burst * self.BURST, (burst + 1) * self.BURST)
            start = self.bench.cycle + LEAD
            numbers, last = self.run.send(event.home[chosen], start=start, period=self.SPACING)
            lanes = [SP.neighbour_lanes(build, planes[chosen],
                                        frame_starts(start, self.BURST, skew, self.SPACING), numbers)
                     for planes, skew in zip((event.lower, event.upper), skews)]
            self.drive_neighbours(*lanes)
            await self.bench.wait_until(last + (PERIOD - self.SPACING) * self.BURST)
        await self.drain()
        expected, _ = await self.check(frames=total)

        # Check that every frame had both halos and that tracks went through them
        missing = [released.frame for released, _, _ in expected.frames
                   if not all(halo.present for halo in released.halos)]
        crossing = sum(SP.halo_tracks(build, result, released.halos, tables, SP.RELATIVE)
                       for released, _, result in expected.frames)
        self.logger.info(f"neighbour skews {skews}, frames without a halo {missing}, "
                         f"{crossing} tracks through a halo segment")
        assert not missing, f"the model misses halos in frames {missing[:4]}"
        assert crossing > 0, "no track goes through a halo segment"


@pyuvm.test()
class test_share_reset_mid_traffic(SP.ShareTest):
    """A reset while packets go out and come in, with sharing on.

    Before the reset the lower neighbour also sends the packet of the first frame number that
    follows the reset, and a packet is driven on the lower port during the reset. The send
    ports must stay low in reset, a SHARE_CTRL read presented in reset must be accepted in the
    first cycle after it and read zero, and after it the buffers must be empty: the first
    frame finds no lower packet (missing) while later frames use theirs.
    """

    SEED = 53
    BEFORE = 8
    AFTER = 8

    async def body(self):
        self.start_share()
        bench = self.bench
        build = self.build
        event = SP.CrossingFrames(build, self.rng, self.BEFORE + self.AFTER)
        await self.share_ctrl(SP.SHARE_ON)

        # Send frames and neighbour packets up to the reset
        start = bench.cycle + LEAD
        numbers, _ = self.run.send(event.home[:self.BEFORE], start=start)
        lanes = [SP.neighbour_lanes(build, planes[:self.BEFORE], frame_starts(start, self.BEFORE, -10),
                                    numbers) for planes in (event.lower, event.upper)]
        self.drive_neighbours(*lanes)
        after_first = (numbers[-1] + 40) & SP.MASK32
        timing = self.timing()
        reset_at = timing[-2].send_cycle - 1
        early = SP.band_packet(build, event.lower[self.BEFORE], after_first, SH.UPPER)
        self.ports.drive_packet(SH.LOWER, early, reset_at - 12)
        out = bench.plan_reset(reset_at, 5)
        self.ports.drive_packet(SH.LOWER, SP.band_packet(build, event.lower[self.BEFORE + 1],
                                                          after_first + 1, SH.UPPER), out - 3)
        self.logger.info(f"reset from cycle {reset_at} to {out - 2}, out of reset at {out}, "
                         f"packet of frame {after_first:#x} at cycle {reset_at - 12}")

        # Present a SHARE_CTRL read across the reset release
        before_lanes = [list(items) for items in self.run.lanes]
        before_share = self.ports.share_input(end=reset_at - 1)
        before_schedule = self.schedule
        accepted, data = await bench.read_across_reset(SP.SHARE_CTRL)
        self.logger.info(f"SHARE_CTRL read presented in reset accepted in cycle {accepted}, "
                         f"answer {data}")
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()

        # Run a fresh block after the reset
        self.run = FrameRun(self, after_first)
        self.schedule = MB.Schedule(build, init_done=False)
        self.events = []
        self.track = 0
        await self.share_ctrl(SP.SHARE_ON)
        start = bench.cycle + LEAD
        after, last = self.run.send(event.home[self.BEFORE:], start=start)
        lanes = [SP.neighbour_lanes(build, planes[self.BEFORE:], frame_starts(start, self.AFTER, -10),
                                    after) for planes in (event.lower, event.upper)]
        self.drive_neighbours(*lanes, keep=lambda edge, number: not (edge == SH.LOWER
                                                                      and number == after[0]))
        await bench.wait_until(last + 1)
        await self.drain()

        assert accepted == out, f"read accepted in cycle {accepted}, first cycle out of reset is {out}"
        assert data == (0, OKAY), f"SHARE_CTRL after reset reads {data}"

        # Check the records and packets out before the reset
        board = Scoreboard(build, self.logger)
        early_expected = self.expect(before_lanes, before_share, before_schedule)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early_expected, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        for index in missing:
            released = early_expected.frames[index][0]
            assert released.anchor + S.LATENCY >= reset_at - 20, \
                f"frame {released.frame:#x} due well before the reset is missing"
        problems = list(board.failures)
        problems += SP.check_sends(self.ports, early_expected.frames, end=reset_at - 1,
                                   label="before reset: ")
        self.logger.info(f"before reset: {len(delivered)} frames delivered, {len(missing)} lost")
        if problems:
            self.fail_on(problems)

        # Check the block after the reset
        expected, _ = await self.check(beats=[b for b in bench.beats if b.cycle >= out],
                                       share=self.ports.share_input(start=out), start=out,
                                       label="after reset: ")
        first = SP.status_by_frame(expected)[after[0]][0]
        lower = first.halos[SH.LOWER]
        assert not lower.present and lower.cause == SH.CAUSE_MISSING, \
            f"the model gives frame {after[0]:#x} the lower halo {lower}"
