"""Polar-angle refinement at the ports: resolution, latency, enable changes and reset."""

import copy
import os

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import polar_table as PT
from fsymodel import records as R
from fsymodel import share as SH
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

import code_truth as CT
import fsy_regs as RG
import polar_runs as PR
import share_ports as SP
import track_stimulus as TS
from drift_stim import link_rows
from fsy_env import OKAY
from lane_stim import plane_entries
from scoreboard import Scoreboard, split_packets
from table_loader import rows_read, subset_tables
from test_share_latency import late_timing, test_share_latency_worst
from test_window import (BAND_SHIFT, WindowTest, alternating_layouts, frame_statuses,
                         test_window_latency_worst)

BUILDS = ["large", "small"]

LEAD = 24
PAUSE = 200
LATENCY_TARGET = 157
LATENCY_LIMIT = 160
DRIFT_ON = RG.TIME_EN | RG.REFINE_EN


def polar_figure(found):
    """RMS of the received polar code against the truth, in 0.01 degree."""
    return float(found.rms()[1])


def frame_beats(packets):
    """Track beats of every received frame packet, by frame number."""
    beats = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            beats[packet[0].data & SP.MASK32] = [beat.data for beat in packet[R.TRACK_BEATS]]
    return beats


# The large build misses the 1.5 limit against the azimuth-0 figure, a listed known issue
@pyuvm.test(expect_fail=os.environ.get("FSY_BUILD", "large") == "large")
class test_polar_resolution(PR.PolarTest):
    """The polar code's resolution with the refinement, 1,002 projected tracks sent three times.

    Each frame holds one generated track of the projected geometry, polar 8 to 40 degrees and
    azimuth uniform within +-20 degrees, with a drift time on every hit and drift refinement
    on. Roads and coefficients come from the generator's tables and the refinement table from
    the model's fit to 20,000 tracks of another seed. The tracks go with POLAR_CTRL.EN clear,
    then set, then the same tracks generated at azimuth 0 go with it clear. Every record is
    checked with the model. The polar code's RMS error against the truth with the refinement
    on must be at most half of the figure with it off, and at most 1.5 times the figure of the
    tracks at azimuth 0; the momentum and azimuth codes must be the same on and off. The test
    prints all three figures.
    """

    SEED = 91
    TRACKS = 1002
    SAMPLES = 20000
    TABLE_SAMPLES = 20000
    WATCHDOG = 400_000

    async def body(self):
        self.start_polar()
        build = self.build
        self.logger.info(f"fitting roads and coefficients to {self.SAMPLES} generated tracks")
        roads, coefs, _ = TB.generate(build, self.SAMPLES, self.SEED)
        plain = F.Tables(build, roads=roads, coefs=coefs)
        self.logger.info(f"fitting the refinement table to {self.TABLE_SAMPLES} projected tracks")
        bins, words, _ = PT.generate(build, plain, self.TABLE_SAMPLES, self.SEED + 1000)

        # Draw the measured tracks, and the same tracks at azimuth 0
        projected, flat = [], []
        for frames, azimuth in ((projected, None), (flat, 0.0)):
            rng = np.random.default_rng(self.SEED + 1)
            frames += [T.generate_timed_frame(rng, build, tracks=1, distance=plain.distance,
                                              projected=True, azimuth=azimuth)
                       for _ in range(self.TRACKS)]
        same = all((a.tracks[0].momentum, a.tracks[0].polar) == (b.tracks[0].momentum,
                                                                 b.tracks[0].polar)
                   for a, b in zip(projected, flat))
        assert same, "the tracks at azimuth 0 are not the measured tracks"
        cfg = dict(P.default_config(), track_on=True, refine_on=True)
        hits = [frame.hits for frame in projected + flat]
        tables = subset_tables(build, roads, coefs, rows_read(hits, plain, cfg))

        # Load bank 1 and swap it in with drift refinement on
        await self.wait_init()
        await self.load_bank(1, tables, words, bins)
        await self.swap_with_frame()
        await self.write_ok(RG.DRIFT_CTRL, DRIFT_ON)
        await self.bench.wait_cycles(SP.CLEAR)

        # Send the three passes
        passes = []
        for label, frames, enable in (("off", projected, False), ("on", projected, True),
                                      ("azimuth 0, off", flat, False)):
            await self.polar_ctrl(enable)
            numbers, last = self.run.send([frame.hits for frame in frames],
                                          start=self.bench.cycle + LEAD,
                                          entries=[frame.entries for frame in frames])
            passes.append((label, frames, numbers))
            self.logger.info(f"{len(frames)} frames sent with POLAR_CTRL.EN {int(enable)} ({label})")
            await self.bench.wait_until(last + PAUSE)
        await self.drain()

        # Check every record, then compare the codes with the truth
        expected, packets = await self.check(frames=3 * self.TRACKS + 1)
        beats = frame_beats(packets)
        by_number = {frame[0].frame: frame for frame in expected.frames}
        found = {}
        for label, frames, numbers in passes:
            found[label] = CT.code_errors([by_number[n] for n in numbers], frames, beats, tables)
            figures = found[label].rms()
            self.logger.info(f"refinement {label}: {found[label].records} records, "
                             f"{len(found[label].errors)} tracks found; RMS momentum "
                             f"{figures[0]:.2f} MeV, polar {figures[1]:.2f}, azimuth "
                             f"{figures[2]:.2f} (0.01 degree)")
        off, on, flat_off = (polar_figure(found[label]) for label, _, _ in passes)
        self.logger.info(f"polar RMS error: refinement off {off:.2f}, on {on:.2f}, tracks at "
                         f"azimuth 0 with it off {flat_off:.2f} (0.01 degree); on/off "
                         f"{on / off:.3f}, on/azimuth 0 {on / flat_off:.3f}")

        # Compare the momentum and azimuth codes of each record on and off
        differ = 0
        for first, second in zip(passes[0][2], passes[1][2]):
            a = [R.unpack_track(beat) for beat in beats[first]]
            b = [R.unpack_track(beat) for beat in beats[second]]
            keys = ("momentum", "azimuth", "road_address", "refined")
            differ += len(a) != len(b) or any(
                tuple(x[k] for k in keys) != tuple(y[k] for k in keys) for x, y in zip(a, b))
        assert not differ, f"{differ} frames differ on and off in other than the polar code"
        count = len(found["on"].errors)
        assert count == len(found["off"].errors) >= 0.9 * self.TRACKS, f"{count} tracks found"
        assert on <= 0.5 * off, f"polar RMS {on:.2f} with the refinement, above half of {off:.2f}"
        assert on <= 1.5 * flat_off, \
            f"polar RMS {on:.2f} with the refinement, above 1.5 times {flat_off:.2f} at azimuth 0"


def timed_release(test):
    """The model's released frames so far, without neighbours, with the headers' TIME_EN."""
    schedule = copy.deepcopy(test.schedule)
    frames, _ = S.run_lanes(test.run.lanes, test.build, None, schedule, time_en=schedule.time_en,
                            share=SH.ShareInput())
    return [released for released, _, _ in frames]


def timed_caps(build, rng, layouts, frames):
    """Entry lists and T = 6 on every lane of frames alternating between two layouts."""
    entries = [plane_entries(rng, layouts[index % 2]) for index in range(frames)]
    counts = [[LN.TIME_BEATS_MAX] * P.LANES] * frames
    return entries, counts


async def send_all_modes(test, rng, enable_more=None, lead=LEAD):
    """Load and enable every mode, then send the every-mode run at one frame per 32 cycles.

    The frames alternate between two layouts of eight region segments per region, every lane
    carries T = 6 time beats, and each neighbour packet comes at its frame's deadline.
    enable_more, when given, is awaited after the polar-angle refinement is enabled, and the
    first frame starts `lead` cycles from now. Return the frame numbers, the last input cycle
    and the released frames by number.
    """
    build = test.build
    cfg = SP.tracking_config()
    layouts = alternating_layouts(build, rng)
    lists = [F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
             for hits in layouts]
    assert all(len(kept) == P.SEG_CAP for frame in lists for kept in frame)
    links = [[(i, i, i), (i, (i + 1) % P.SEG_CAP, (i + 2) % P.SEG_CAP)]
             for i in range(P.SEG_CAP)]
    classes = [int(c) for c in rng.choice(P.CLASSES, 6, replace=False)]
    roads = link_rows(build, lists, [sum(links, [])] * 2, classes)

    # Put a first entry that reaches the upper halo ahead of every row
    reach = F.encode_road(build.positions - 1, 8, build.positions - 1, 8, classes[0])
    for position, slope_bin in zip(*roads.any(axis=-1).nonzero()):
        row = roads[position, slope_bin]
        row[1:] = row[:-1].copy()
        row[0] = reach
    tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(rng, classes))
    await test.setup_run(tables, DRIFT_ON, RG.window_ctrl())
    await test.share_ctrl(SP.SHARE_ON)
    await test.enable_polar()
    if enable_more is not None:
        await enable_more()

    # Send the frames with time beats and each neighbour packet at the frame's deadline
    frames = [layouts[index % 2] for index in range(test.FRAMES)]
    entries, counts = timed_caps(build, rng, layouts, test.FRAMES)
    upper = []
    for hits in layouts:
        moved = np.zeros_like(hits)
        moved[..., :-BAND_SHIFT] = hits[..., BAND_SHIFT:]
        upper.append(moved)
    numbers, last = test.run.send(frames, start=test.bench.cycle + lead, entries=entries,
                                  time_counts=counts)
    timing = {released.frame: released for released in timed_release(test)}
    for index, number in enumerate(numbers):
        deadline = timing[number].send_cycle + SH.TOLERANCE
        for edge, planes in ((SH.LOWER, layouts), (SH.UPPER, upper)):
            beats = SP.band_packet(build, planes[(index + 1 + edge) % 2], number, 1 - edge)
            test.ports.drive_packet(edge, beats, deadline)
    return numbers, last, timing


@pyuvm.test()
class test_polar_latency_all_modes(PR.PolarLoad, WindowTest):
    """Every mode on at the caps, one frame per 32 cycles: one constant L on every frame.

    The frames of the window latency test alternate between two layouts of eight region
    segments per region, so every union keeps eight per region and every frame has 16 tracks,
    with both neighbours' packets exactly K = 12 cycles after the send cycle. Here every lane
    also carries T = 6 time beats whose entries name its hits, DRIFT_CTRL enables time beats and
    refinement, WINDOW_CTRL two-frame mode, SHARE_CTRL sharing on both edges and POLAR_CTRL the
    refinement, with a refinement word for every bin. Every record must be the model's, and
    the last beat of every frame packet must leave exactly L = 157 cycles after its anchor.
    """

    SEED = 92
    FRAMES = 40

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        numbers, last, _ = await send_all_modes(self, rng)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets = await self.check(frames=self.FRAMES)
        found = PR.latencies(expected, packets)
        statuses = frame_statuses(packets)
        counts = sorted({statuses[n].track_count for n in numbers if n in statuses})
        changed, off = self.refinement_seen(expected, packets)
        refined = sum(track.refined for _, _, result in expected.frames for track in result.tracks)
        self.logger.info(f"latency over {len(found)} frames: {sorted(set(found.values()))} "
                         f"(L = {S.LATENCY}), tracks per frame {counts}, unions "
                         f"{sum(statuses[n].union_formed for n in numbers if n in statuses)}, "
                         f"{refined} tracks drift-refined, {changed} polar codes changed")
        assert S.LATENCY == LATENCY_TARGET <= LATENCY_LIMIT, f"the model's L is {S.LATENCY}"
        assert counts == [P.TRACK_CAP], f"tracks per frame {counts}"
        assert refined and changed and not off, (refined, changed, off)
        assert set(found.values()) == {S.LATENCY}, f"latencies {sorted(set(found.values()))}"


class PolarWorst(PR.PolarLoad):
    """The refinement on for the tightest frames, and a check that it changed codes."""

    async def prepare(self):
        shapes, tables = await super().prepare()
        await self.enable_polar()
        return shapes, tables

    async def check(self, **options):
        expected, packets = await super().check(**options)
        changed, off = self.refinement_seen(expected, packets)
        self.logger.info(f"{changed} polar codes changed by the refinement, {len(off)} frames "
                         f"without EN in their trailer")
        assert changed and not off, (changed, off)
        return expected, packets


@pyuvm.test()
class test_polar_latency_share_worst(PolarWorst, test_share_latency_worst):
    """The sharing latency test's tightest frames with the refinement on.

    Groups of a frame released 40 cycles after its anchor by a time-out close and one held 38
    cycles by the release floor, both behind an input-loss gap, run between ordinary frames at
    the caps with both neighbours' packets at the deadline. With POLAR_CTRL.EN set and a word
    in every bin, every frame must leave at L with no late frame and every record must be the
    model's.
    """

    SEED = 93


@pyuvm.test()
class test_polar_latency_window_worst(PolarWorst, test_window_latency_worst):
    """The same tightest frames with two-frame mode and the refinement on.

    Every frame but those behind a gap forms a union. Every frame must leave at L with no late
    frame and every record must be the model's.
    """

    SEED = 94


# Time beats on lanes 0 and 1 of a group's time-out frame, few enough that the frame after the
# held one still ends before the next ordinary frame starts
GROUP_TIME_BEATS = 3


@pyuvm.test()
class test_polar_latency_all_modes_worst(PolarWorst, test_window_latency_worst):
    """The tightest frames with every mode on, drift refinement included.

    The run is the one of test_polar_latency_window_worst, with sharing, two-frame mode and the
    refinement on, and DRIFT_CTRL also enables time beats and drift refinement. Ordinary frames
    carry time beats whose entries name their first 24 hits on every lane. In each group the
    time-out frame keeps three time beats on lanes 0 and 1, and the held frame and the one after
    it carry none there, because their lane frames are placed back to back. Every frame must
    leave at L with no late frame, every record must be the model's, and the refinement must
    change codes.
    """

    SEED = 97

    async def prepare(self):
        shapes, tables = await super().prepare()
        cycle = await self.write_ok(RG.DRIFT_CTRL, DRIFT_ON)
        self.logger.info(f"DRIFT_CTRL {DRIFT_ON:#x} answered in cycle {cycle}")
        await self.bench.wait_cycles(SP.CLEAR)
        return shapes, tables

    def timing(self, lanes=None):
        schedule = copy.deepcopy(self.schedule)
        frames, _ = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build, None,
                                schedule, time_en=schedule.time_en, share=SH.ShareInput())
        return [released for released, _, _ in frames]

    def send_groups(self, shapes):
        """Send the worst case's groups with time beats on every lane that has room for them."""
        planes = [shapes[index % len(shapes)] for index in range(self.FRAMES)]
        rng = np.random.default_rng(self.SEED + 1)
        entries = [plane_entries(rng, hits) for hits in planes]
        short = GROUP_TIME_BEATS * LN.ENTRIES_PER_BEAT
        for first in self.GROUPS:
            for lane in (0, 1):
                entries[first][lane] = entries[first][lane][:short]
                entries[first + 1][lane] = []
                entries[first + 2][lane] = []

        # Number the frames around each group's two input-loss gaps
        gaps = {index for first in self.GROUPS for index in (first, first + 1)}
        first_number = self.run.number
        numbers = [(first_number + index + sum(1 for gap in gaps if gap <= index)) & SP.MASK32
                   for index in range(self.FRAMES)]

        def edit(plan):
            for index, lane_frames in enumerate(plan.frames):
                for lane_frame in lane_frames:
                    lane_frame.renumber(numbers[index])
            late_timing(plan, self.GROUPS, self.RESUME)

        _, last = self.run.send(planes, start=self.bench.cycle + LEAD, edit=edit, entries=entries)
        self.run.number = (numbers[-1] + 1) & SP.MASK32
        timed = sum(1 for frame in entries for lane in frame if lane)
        self.logger.info(f"{self.FRAMES} frames, {timed} lane frames with time beats")
        return planes, numbers, last

    async def check(self, **options):
        expected, packets = await super().check(**options)
        segments = sum(axial.refined + stereo.refined for _, _, result in expected.frames
                       for pairs in result.corrections or () for axial, stereo in pairs)
        self.logger.info(f"{segments} segment views drift-refined over {len(expected.frames)} "
                         f"frames")
        assert segments, "no segment was drift-refined"
        return expected, packets


@pyuvm.test()
class test_polar_enable_in_flight(PR.SpreadTest):
    """POLAR_CTRL.EN changed while frames are in the pipeline: each frame uses its snapshot.

    Frames of 16 tracks go at one per 32 cycles, and the enable is written just after the close
    of chosen frames, so that up to five earlier frames are still on their way. The trailer of
    every frame must carry the enable of its snapshot, its tracks must be refined exactly when
    it is set, and every record must be the model's.
    """

    SEED = 95
    PATTERN = (1, 1, 0, 0, 1, 0, 1, 1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 0, 1, 1, 0)

    async def body(self):
        await self.setup_spread(rng_codes=True)
        frames = len(self.PATTERN)
        numbers, last = self.run.send([self.layout.hits] * frames, start=self.bench.cycle + LEAD)
        closes = self.closes()[-frames:]
        state = True
        for index, enable in enumerate(self.PATTERN):
            if bool(enable) == state:
                continue
            assert index > 0, "the pattern must start with the enable set"
            await self.wait_after_close(closes[index - 1])
            answered = await self.polar_ctrl(bool(enable), settle=0)
            assert answered + MB.APPLY_LEAD <= closes[index], \
                f"POLAR_CTRL answered in cycle {answered}, frame {index} closes in {closes[index]}"
            state = bool(enable)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets = await self.check(frames=frames + 1)
        found = PR.trailers(packets)
        by_number = SP.status_by_frame(expected)
        problems = []
        for index, (number, enable) in enumerate(zip(numbers, self.PATTERN)):
            _, _, result = by_number[number]
            changed = sum(t.polar != f.polar for t, f in zip(result.tracks, result.fitted_tracks))
            if found[number].polar_on != bool(enable):
                problems.append(f"frame {index}: trailer {found[number]}, EN {enable}")
            if bool(changed) != bool(enable):
                problems.append(f"frame {index}: {changed} tracks changed with EN {enable}")
        self.logger.info(f"trailer enables {[int(found[n].polar_on) for n in numbers]}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_reset_in_traffic(PR.SpreadTest):
    """A reset in mid-traffic with the refinement on, and an access in the first cycle after it.

    Frames of 16 tracks run with the refinement on and bank 1 loaded when rst_ni falls in the
    lanes of a frame. A POLAR_CTRL read is presented while the block is in reset and must be
    accepted in the first cycle after it and read zero. The frames delivered before the reset
    must be the model's. After it the bin words of both banks and the words read before must
    read zero, frames must carry EN clear in their trailers, and with EN set again and roads
    and coefficients reloaded, but no refinement words, the tracks must keep their fitted codes.
    """

    SEED = 96
    BEFORE = 8
    AFTER = 4
    WATCHDOG = 60_000

    async def body(self):
        await self.setup_spread(rng_codes=True)
        bench = self.bench
        build = self.build

        # Plan the reset in the hit beats of the last frame, in a cycle without an output beat,
        # because the bench reads the quiet outputs in the cycle in which rst_ni falls
        numbers, _ = self.run.send([self.layout.hits] * self.BEFORE, start=bench.cycle + LEAD)
        reset_at = self.reset_cycle_in_last_hits()
        out = bench.plan_reset(reset_at, 5)
        self.logger.info(f"reset from cycle {reset_at} to {out - 2}, out of reset at {out}")

        # Present a POLAR_CTRL read across the reset release
        before_lanes = [list(items) for items in self.run.lanes]
        before_schedule = self.schedule
        accepted, data = await bench.read_across_reset(PR.POLAR_CTRL)
        self.logger.info(f"POLAR_CTRL read presented in reset accepted in cycle {accepted}, "
                         f"answer {data}")
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()

        # Run a fresh block: EN clear first, then set with roads and coefficients only
        self.restart_after_reset()
        await self.wait_init()
        bins = [await self.read_bins(bank) for bank in range(2)]
        words = await self.read_words(1, self.reads[:4])
        after_clear, _ = self.run.send([self.layout.hits] * 2, start=bench.cycle + LEAD)
        loader = SP.RecordedLoader(self)
        await loader.load_tables(1, self.tables)
        await self.swap_with_frame(self.layout.hits)
        await self.polar_ctrl(True)
        after_set = await self.run.send_and_wait([self.layout.hits] * self.AFTER, tail=8)
        await self.drain()

        assert accepted == out, f"read accepted in cycle {accepted}, first cycle out of reset is {out}"
        assert data == (0, OKAY), f"POLAR_CTRL after reset reads {data}"
        assert bins == [[0, 0], [0, 0]] and words == [0] * 4, f"bin words {bins}, words {words}"

        # Check the records out before the reset, then the block after it
        board = Scoreboard(build, self.logger)
        early = self.expect(before_lanes, SH.ShareInput(), before_schedule)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        for index in missing:
            released = early.frames[index][0]
            assert released.anchor + S.LATENCY >= reset_at - 20, \
                f"frame {released.frame:#x} due well before the reset is missing"
        board.assert_clean()
        early_trailers = PR.trailers(packets)
        sent = [n for n in numbers if n in early_trailers]
        on_before = sum(early_trailers[n].polar_on for n in sent)
        self.logger.info(f"before reset: {len(delivered)} frames delivered, {len(sent)} of the "
                         f"refined frames with EN in {on_before} trailers, {len(missing)} lost in "
                         f"flight")
        expected, after = await self.check(beats=[b for b in bench.beats if b.cycle >= out],
                                           share=self.ports.share_input(start=out), start=out,
                                           label="after reset: ")
        found = PR.trailers(after)
        by_number = SP.status_by_frame(expected)
        assert [found[n].polar_on for n in after_clear] == [False] * 2, "EN after reset"
        assert all(found[n].polar_on for n in after_set), "EN set again"
        tracks = [(t, f) for n in after_set for t, f in zip(by_number[n][2].tracks,
                                                            by_number[n][2].fitted_tracks)]
        assert tracks and all(t == f for t, f in tracks), "a track changed with a zeroed table"
        assert sent and on_before == len(sent), "a frame before the reset lacks EN"
