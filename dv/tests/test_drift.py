"""Time beats, drift-time refinement and the corrected fit at the ports."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

import fsy_regs as RG
import track_stimulus as TS
from flows import set_drift, step_function
from frame_runs import RunTest
from lane_stim import mixed_entries, plane_entries
from table_loader import TableLoader, bank_schedule, rows_read, subset_tables

BUILDS = ["large", "small"]


def drift_config(refine=True):
    return dict(P.default_config(), track_on=True, refine_on=refine)


def timed_frames(build, seed, frames, per_frame, samples, occupancy=0.001, inefficiency=0.05):
    """Tables from the model's generator and TimedFrames of the same generated tracks.

    The tracks of the frames are the first tracks that the table generation drew, so their
    roads exist.
    """
    roads, coefs, _ = TB.generate(build, samples, seed)
    rng = np.random.default_rng(seed)
    drawn = [T.draw_region_track(rng, build) for _ in range(frames * per_frame)]
    noise = np.random.default_rng(seed + 1)
    timed = [T.generate_timed_frame(noise, build, occupancy=occupancy, inefficiency=inefficiency,
                                    drawn=drawn[index * per_frame:(index + 1) * per_frame])
             for index in range(frames)]
    return roads, coefs, timed


def capped_frames(build, rng, patterns, repeats, entries):
    """Frames with at least 8 region segments per region and 16 or more matches each."""
    shapes = [TS.region_tracks(rng, build, (10, 11, 12)) for _ in range(patterns)]
    classes = [int(c) for c in rng.choice(P.CLASSES, 12, replace=False)]
    roads = TS.design_roads(build, shapes, drift_config(), entries, classes)
    coefs = TS.random_coefficients(rng, classes)
    return roads, coefs, [shapes[i % patterns] for i in range(repeats)]


def refined_tracks(expected):
    return sum(track.refined for _, _, result in expected.frames for track in result.tracks)


def segment_counts(expected):
    """(refined, all) superlayer segments of the kept region segments."""
    corrections = [c for _, _, result in expected.frames for pairs in result.corrections
                   for pair in pairs for c in pair]
    return sum(c.refined for c in corrections), len(corrections)


class DriftTest(RunTest):
    """Loads roads and coefficients into bank 1, swaps them in with tracking on, sets DRIFT_CTRL.

    The swap is taken by the first frame, since a swap without a release stays pending.
    """

    async def prepare(self, roads, coefs, frames_hits, time_en=True, refine_en=True):
        """Load the rows the frames read; return the model tables."""
        self.start_run()
        cfg = drift_config(refine_en)
        full = subset_tables(self.build, roads, coefs,
                             rows_read(frames_hits, F.Tables(self.build), cfg))
        loader = TableLoader(self)
        waited = await self.wait_init()
        await loader.load_tables(1, full)
        swap = await loader.swap(RG.TABLE_SWAP, RG.TRACK_EN)
        self.drift_written = await set_drift(self, time_en, refine_en)
        self.logger.info(f"INIT_DONE after {waited} cycles, {loader.writes} table words in bank 1, "
                         f"swap at cycle {swap}, DRIFT_CTRL time {int(time_en)} refine "
                         f"{int(refine_en)} at cycle {self.drift_written}")
        return full

    def check_drift(self, tables, cfg, frames, time_en=True):
        expected, packets, on_time = self.run.check(lambda close: (cfg, tables, 1, 0), tables,
                                                    time_en=time_en)
        assert on_time == frames, f"{on_time} of {frames} frames left at the latency"
        return expected, packets


@pyuvm.test()
class test_drift_random(DriftTest):
    """Generated tracks with time beats, T drawn from 0 to 6 on every lane of every frame.

    Each lane sends the first 4T entries of the generated list, and free places hold entries
    that name no hit or repeat a hit with another bin. Refinement and tracking are on; every
    record must be bit-exact with the model and leave at the latency.
    """

    SEED = 51
    FRAMES = 40

    async def body(self):
        roads, coefs, timed = timed_frames(self.build, self.SEED, self.FRAMES, 4, 1500, 0.002)
        rng = np.random.default_rng(self.SEED)
        lists, counts = zip(*(mixed_entries(rng, self.build, frame) for frame in timed))
        hits = [frame.hits for frame in timed]
        tables = await self.prepare(roads, coefs, hits)
        self.run.send(hits, entries=lists, time_counts=counts)
        await self.drain()
        expected, _ = self.check_drift(tables, drift_config(), self.FRAMES)
        refined, segments = segment_counts(expected)
        tracks = sum(status.track_count for _, status, _ in expected.frames)
        histogram = np.bincount(np.ravel(counts), minlength=7).tolist()
        self.logger.info(f"T per lane frame 0 to 6: {histogram}; {refined} of {segments} segments "
                         f"refined; {refined_tracks(expected)} of {tracks} tracks refined")
        assert refined and refined < segments, "the run needs refined and unrefined segments"
        assert refined_tracks(expected), "no track had all six segments refined"


@pyuvm.test()
class test_drift_resolution(DriftTest):
    """The layer-0 resolution of refined segments, 1,002 generated tracks with a time on every hit.

    The lanes carry the generator's entries with T as small as they allow, the records are
    checked bit-exact, and the RMS layer-0 error of the refined estimate must be at most half
    that of the cell position, over every superlayer segment of a kept region segment that
    lies within one cell of its track.
    """

    SEED = 52
    FRAMES = 334
    PER_FRAME = 3

    async def body(self):
        roads, coefs, timed = timed_frames(self.build, self.SEED, self.FRAMES, self.PER_FRAME,
                                           1500, occupancy=0.0, inefficiency=0.0)
        hits = [frame.hits for frame in timed]
        lists = [frame.entries for frame in timed]
        untimed = sum(len(frame.track_hits[s]) > LN.ENTRY_PLACES for frame in timed
                      for s in range(P.SUPERLAYERS))
        assert not untimed, f"{untimed} lane frames cannot time every track hit"
        tables = await self.prepare(roads, coefs, hits)
        self.run.send(hits, entries=lists)
        await self.drain()
        expected, _ = self.check_drift(tables, drift_config(), self.FRAMES)
        estimates = []
        for (released, _, result), frame in zip(expected.frames, timed):
            estimates += T.layer0_estimates(result, frame.images)
        refined = T.rms(e.refined_error for e in estimates)
        cells = T.rms(e.unrefined_error for e in estimates)
        share = sum(e.is_refined for e in estimates)
        self.logger.info(f"{self.FRAMES * self.PER_FRAME} tracks, {len(estimates)} segments "
                         f"({share} refined): RMS layer-0 error {refined:.4f} cell refined, "
                         f"{cells:.4f} cell unrefined, ratio {refined / cells:.3f}; "
                         f"{refined_tracks(expected)} refined tracks sent")
        assert len(estimates) >= self.FRAMES * self.PER_FRAME, "too few segments found"
        assert refined <= 0.5 * cells, f"refined RMS {refined:.4f} above half of {cells:.4f}"


@pyuvm.test()
class test_drift_off_gives_the_unrefined_fit(DriftTest):
    """Refinement off, then time beats off, each give the records of the unrefined fit.

    The same frames go three times: with time beats and REFINE_EN clear, then without time
    beats and TIME_EN clear but REFINE_EN set, then with both set. The first two passes must
    give the records of the unrefined fit and the third must differ in some track.
    """

    SEED = 53
    FRAMES = 24
    PAUSE = 120

    async def body(self):
        roads, coefs, timed = timed_frames(self.build, self.SEED, self.FRAMES, 4, 1500, 0.002)
        hits = [frame.hits for frame in timed]
        lists = [frame.entries for frame in timed]
        tables = await self.prepare(roads, coefs, hits, time_en=True, refine_en=False)
        changes = [(0, drift_config(False), tables, 1, 0)]
        time_changes = [(0, True)]

        self.run.send(hits, entries=lists)
        await self.bench.wait_until(self.run.trailers[-1] + self.PAUSE)
        written = await set_drift(self, time_en=False, refine_en=True)
        changes.append((written + 1, drift_config(True), tables, 1, 0))
        time_changes.append((written + 1, False))
        self.logger.info(f"pass 1 sent with REFINE_EN clear, DRIFT_CTRL {RG.REFINE_EN:#x} at "
                         f"cycle {written}")

        self.run.send(hits)
        await self.bench.wait_until(self.run.trailers[-1] + self.PAUSE)
        written = await set_drift(self, time_en=True, refine_en=True)
        changes.append((written + 1, drift_config(True), tables, 1, 0))
        time_changes.append((written + 1, True))
        self.logger.info(f"pass 2 sent with TIME_EN clear, both set at cycle {written}")

        self.run.send(hits, entries=lists)
        await self.drain()
        expected, _ = self.run.check(bank_schedule(changes), tables,
                                     time_en=step_function(time_changes))[:2]
        frames = expected.frames
        assert len(frames) == 3 * self.FRAMES, f"{len(frames)} frames released"

        def records(index):
            _, status, result = frames[index]
            beat0, beat1 = status.pack()
            return beat0 >> 32, beat1, [R.pack_track(t) for t in result.tracks]

        passes = [[records(p * self.FRAMES + i) for i in range(self.FRAMES)] for p in range(3)]
        assert passes[0] == passes[1], "refinement off and time beats off disagree"
        assert not any(t >> 63 for _, _, tracks in passes[0] for t in tracks)
        differ = sum(a != b for a, b in zip(passes[0], passes[2]))
        self.logger.info(f"passes 1 and 2 equal, pass 3 differs in {differ} of {self.FRAMES} frames")
        assert differ, "refinement changed no record"


@pyuvm.test()
class test_old_format_flags(DriftTest):
    """A sender of the old format sets flag bits, which TIME_EN clear leaves ignored.

    Every lane sends 26-beat frames (14 in the small build) with flags 0x03, which would read as
    T = 3 under TIME_EN. With TIME_EN clear every frame must be received with all lane codes
    OK and its records bit-exact.
    """

    SEED = 54
    FRAMES = 16

    async def body(self):
        roads, coefs, timed = timed_frames(self.build, self.SEED, self.FRAMES, 3, 1500)
        hits = [frame.hits for frame in timed]
        tables = await self.prepare(roads, coefs, hits, time_en=False, refine_en=True)
        self.run.send(hits, flags=0x03)
        await self.drain()
        expected, _ = self.check_drift(tables, drift_config(), self.FRAMES, time_en=False)
        codes = [released.lane_code for released, _, _ in expected.frames]
        assert codes == [[R.LANE_OK] * P.LANES] * self.FRAMES, codes
        counters = await self.bus.lane_counters(0)
        assert counters[0] == 0, f"lane 0 counts {counters[0]} CRC errors"
        self.logger.info(f"{self.FRAMES} frames with flags 0x03 received, all lanes OK")


@pyuvm.test()
class test_drift_full_rate(DriftTest):
    """Six lanes of back-to-back frames with T = 6 at one frame per 32 cycles, at the caps.

    Every frame fills all three region lists and has 16 matches or more, and each lane carries
    24 entries. With refinement on, the last beat of every frame packet must leave exactly L
    cycles after its anchor.
    """

    SEED = 55
    FRAMES = 48

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        roads, coefs, hits = capped_frames(self.build, rng, 4, self.FRAMES, [2, 3, 2, 3])
        lists = [plane_entries(rng, frame) for frame in hits]
        counts = [[LN.TIME_BEATS_MAX] * P.LANES] * self.FRAMES
        tables = await self.prepare(roads, coefs, hits)
        self.run.send(hits, entries=lists, time_counts=counts)
        await self.drain()
        expected, packets = self.check_drift(tables, drift_config(), self.FRAMES)
        latencies = set()
        for released, status, result in expected.frames:
            assert status.track_count == P.TRACK_CAP, f"frame {released.frame:#x}: {status.track_count} tracks"
            assert all(len(kept) == P.SEG_CAP for kept in result.region_lists)
        for packet in packets:
            if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
                number = packet[0].data & LN.MASK32
                anchor = next(r.anchor for r, _, _ in expected.frames if r.frame == number)
                latencies.add(packet[-1].cycle - anchor)
        refined, segments = segment_counts(expected)
        beats = len(self.run.lanes[0]) // self.FRAMES
        self.logger.info(f"{beats}-beat lane frames, latencies {sorted(latencies)}, {refined} of "
                         f"{segments} segments and {refined_tracks(expected)} tracks refined")
        assert latencies == {S.LATENCY}, f"latencies {sorted(latencies)}"


@pyuvm.test()
class test_spy_entries(DriftTest):
    """The spy buffer captures the entry lists of a requested frame, empty past 4T."""

    SEED = 56

    async def body(self):
        self.start_run()
        rng = np.random.default_rng(self.SEED)
        frames = [T.generate_timed_frame(rng, self.build, 3, 0.01) for _ in range(2)]
        lists, counts = zip(*(mixed_entries(rng, self.build, frame) for frame in frames))
        await self.wait_init()
        await set_drift(self, True, True)
        captured = []
        for frame, entries, count in zip(frames, lists, counts):
            await self.spy.arm()
            await self.spy.request()
            numbers, _ = self.run.send([frame.hits], entries=[entries], time_counts=[count])
            await self.spy.wait_frozen()
            assert await self.spy.frame() == numbers[0]
            captured.append((numbers[0], await self.spy.entries()))
        await self.drain()
        expected, _, _ = self.run.check(dict(P.default_config(), refine_on=True), time_en=True)
        by_frame = {released.frame: released for released, _, _ in expected.frames}
        for number, entries in captured:
            want = by_frame[number].entries
            for lane in range(P.LANES):
                assert entries[lane] == want[lane], (f"frame {number:#x} lane {lane}: spy "
                                                     f"{entries[lane]}, model {want[lane]}")
        self.logger.info(f"entry lists of {len(captured)} frames read from the spy window, T "
                         f"{[list(c) for c in counts]}")
