"""Calorimeter cluster matching at the ports: matching efficiency and latency."""

import numpy as np
import pyuvm

from fsymodel import calo as CA
from fsymodel import calo_table as CF
from fsymodel import calo_tracks as C
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import polar_table as PT
from fsymodel import stream as S
from fsymodel import tables as TB

import calo_truth as CTR
import fsy_regs as RG
import polar_runs as PR
import share_ports as SP
from table_loader import rows_read, subset_tables
from test_polar import (DRIFT_ON, send_all_modes, test_polar_latency_all_modes_worst,
                        test_polar_latency_share_worst, test_polar_latency_window_worst)
from test_window import WindowTest, frame_statuses


BUILDS = ["large", "small"]

# Room ahead of the first frame for a cluster frame that completes 32 cycles before its anchor
LEAD = 64
PAUSE = 200
LATENCY_TARGET = 157
LATENCY_LIMIT = 160
EARLY = 32


def cadenced(targets):
    """Completion cycles at the targets, each moved to keep the cadence after the one before."""
    cycles = []
    for target in targets:
        cycles.append(target if not cycles else max(target, cycles[-1] + CA.CADENCE_MIN))
    return cycles


class CaloLoad:
    """A prediction table in the bank that load_tables fills, and CALO_CTRL written through the
    model's schedule, for the latency tests.

    Mix it in ahead of PolarLoad. The entries have random offsets and the widest half-windows,
    so every track of a frame with qualifying clusters matches one of them.
    """

    E_MIN = 0x0100
    MOM_SHIFT = 9
    predict = None

    async def load_tables(self, tables, mode, bank=1, swap=True):
        await self.wait_init()
        if self.predict is None:
            self.predict = CTR.open_windows(np.random.default_rng(self.SEED + 600))
        loader = SP.RecordedLoader(self)
        await loader.load_predict(bank, self.predict)
        self.logger.info(f"{loader.writes} prediction table words into bank {bank}")
        return await super().load_tables(tables, mode, bank, swap)

    async def enable_calo(self, enable=True, settle=SP.CLEAR):
        value = RG.calo_ctrl(enable, self.MOM_SHIFT, self.E_MIN)
        cycle = await self.write_ok(RG.CALO["CALO_CTRL"], value)
        self.logger.info(f"CALO_CTRL {value:#x} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    def send_cluster_frames(self, numbers, cycles):
        """Send a frame of 16 qualifying clusters for each number, completing at its cycle."""
        rng = np.random.default_rng(self.SEED + 700 + len(self.bench.calo_driven))
        earliest = self.bench.cycle + CA.FRAME_BEATS + 2
        assert min(cycles) >= earliest, f"a cluster frame completes in cycle {min(cycles)}"
        for number, cycle in zip(numbers, cycles):
            self.bench.send_clusters(number, CTR.qualifying_clusters(rng, self.E_MIN),
                                     complete_at=cycle)
        self.logger.info(f"{len(numbers)} cluster frames of 16 qualifying clusters, completing "
                         f"in cycles {cycles[0]} to {cycles[-1]}")

    def matching_seen(self, expected, packets):
        """Problems with the stimulus: frames not matching every track with 16 clusters present."""
        problems = []
        received = CTR.received_frames(packets)
        for released, _, result in expected.frames:
            matching = result.matching
            if not matching.enable:
                continue
            if not (matching.present and matching.count == CA.CLUSTERS
                    and matching.matched == len(result.tracks)):
                problems.append(f"frame {released.frame:#x}: present {matching.present}, "
                                f"{matching.count} qualifying, {matching.matched} of "
                                f"{len(result.tracks)} tracks matched")
            packet = received.get(released.frame)
            if packet is not None and not packet.trailer.calo_on:
                problems.append(f"frame {released.frame:#x}: trailer without CALO_CTRL.EN")
        return problems


@pyuvm.test()
class test_calo_matching(PR.PolarTest):
    """Generated tracks matched to their own clusters at the calorimeter face.

    Each frame holds two projected tracks, drawn again until their images lie 12 wires apart in
    every superlayer, with a drift time on every hit. Each track's own cluster follows from its
    true angles, bent by its charge over momentum, with a Gaussian spread and a pion's energy.
    One own cluster in ten is dropped, and 4 to 10 noise clusters and up to 3 invalid beats
    fill the frame's 16 places. Valid clusters of a frame lie at least 200 polar or 300 azimuth
    codes apart. The roads, coefficients and refinement table are the model's fits of
    test_polar_resolution, and the prediction table is fitted to 10,000 tracks of another seed.
    Drift refinement, the polar-angle refinement and the matching are on, and each cluster
    frame completes within the input contract. Every record is checked with the model. Of the
    reported tracks whose own cluster qualifies, at least 99% must match it and at most 1%
    another cluster. The rate at which tracks without their own cluster match a noise cluster
    is printed.
    """

    SEED = 121
    FRAMES = 700
    TRACKS = 2
    SAMPLES = 20000
    TABLE_SAMPLES = 20000
    PREDICT_SAMPLES = 10000
    MINIMUM = 1000
    # 400 MeV in energy codes
    E_MIN = 400 // C.ENERGY_UNIT
    WATCHDOG = 600_000

    async def body(self):
        self.start_polar()
        build = self.build

        # Fit roads, coefficients, refinement table and prediction table on seeds of their own
        self.logger.info(f"fitting roads and coefficients to {self.SAMPLES} generated tracks")
        roads, coefs, _ = TB.generate(build, self.SAMPLES, self.SEED)
        plain = F.Tables(build, roads=roads, coefs=coefs)
        self.logger.info(f"fitting the refinement table to {self.TABLE_SAMPLES} projected tracks")
        bins, words, _ = PT.generate(build, plain, self.TABLE_SAMPLES, self.SEED + 1000)
        refined = F.Tables(build, roads=roads, coefs=coefs, polar=words, polar_bins=bins)
        self.logger.info(f"fitting the prediction table to {self.PREDICT_SAMPLES} tracks")
        fitted, samples = CF.generate(build, refined, self.PREDICT_SAMPLES, self.SEED + 2000)
        for line in CTR.fitted_lines(fitted, samples):
            self.logger.info(line)
        widest = fitted.windows.max(axis=0)
        assert all(2 * widest < C.SPACING), \
            f"half-windows up to {list(widest)} let two clusters {C.SPACING} apart share a window"

        # Draw the measured frames and load the tables that they read
        rng = np.random.default_rng(self.SEED + 1)
        frames = [C.generate_calo_frame(rng, build, self.TRACKS, plain.distance)
                  for _ in range(self.FRAMES)]
        cfg = dict(P.default_config(), track_on=True, refine_on=True)
        tables = subset_tables(build, roads, coefs,
                               rows_read([frame.hits for frame in frames], plain, cfg))
        await self.wait_init()
        await self.load_bank(1, tables, words, bins)
        loader = SP.RecordedLoader(self)
        await loader.load_predict(1, fitted.table())
        self.logger.info(f"{loader.writes} prediction table words into bank 1")
        await self.swap_with_frame()
        await self.write_ok(RG.DRIFT_CTRL, DRIFT_ON)
        await self.polar_ctrl(True)
        control = RG.calo_ctrl(True, fitted.shift, self.E_MIN)
        cycle = await self.write_ok(RG.CALO["CALO_CTRL"], control)
        self.logger.info(f"CALO_CTRL {control:#x} answered in cycle {cycle}")
        await self.bench.wait_cycles(SP.CLEAR)

        # Send the frames, each cluster frame within the input contract
        numbers, last = self.run.send([frame.hits for frame in frames],
                                      start=self.bench.cycle + LEAD,
                                      entries=[frame.entries for frame in frames])
        offsets = CTR.contract_offsets(np.random.default_rng(self.SEED + 2), self.FRAMES, EARLY)
        for number, frame, offset in zip(numbers, frames, offsets):
            self.bench.send_clusters(number, frame.clusters, offset=offset)
        dropped = sum(place is None for frame in frames for place in frame.own)
        self.logger.info(f"{self.FRAMES} frames of {self.TRACKS} tracks sent, {dropped} own "
                         f"clusters dropped, cluster frames {min(offsets)} to {max(offsets)} "
                         f"cycles from the anchor")
        await self.bench.wait_until(last + PAUSE)
        await self.drain()

        # Check every record, then judge each reported track's match
        expected, packets = await self.check(frames=self.FRAMES + 1)
        by_number = SP.status_by_frame(expected)
        figure = CTR.tally([by_number[n] for n in numbers], frames,
                           CTR.received_frames(packets), tables, self.E_MIN, fitted.table(),
                           fitted.shift)
        for line in figure.lines():
            self.logger.info(f"matching: {line}")
        for frame_number, record, place in figure.misses[:10]:
            self.logger.info(f"miss: frame {frame_number:#x}, record {record}, own cluster {place}")
        assert figure.qualifying >= self.MINIMUM, f"{figure.qualifying} tracks measured"
        assert figure.own_fraction >= 0.99, figure.lines()[1]
        assert figure.other_fraction <= 0.01, figure.lines()[1]


class CaloAllModes(CaloLoad, PR.PolarLoad, WindowTest):
    """Every mode on at the caps with 16 qualifying clusters a frame, at one frame per 32 cycles.

    The run is the one of test_polar_latency_all_modes with the matching on and a cluster frame
    for every frame, completing where cluster_targets places it. Every record must be the
    model's, every track must match, and the last beat of every frame packet must leave exactly
    L cycles after its anchor.
    """

    FRAMES = 40

    def cluster_targets(self, timing, numbers):
        raise NotImplementedError

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        numbers, last, timing = await send_all_modes(self, rng, self.enable_calo, LEAD)

        # Send the cluster frames where the test places them
        targets = self.cluster_targets(timing, numbers)
        cycles = cadenced(targets)
        assert cycles == targets, f"cluster frames off their targets: {targets} against {cycles}"
        self.send_cluster_frames(numbers, cycles)
        self.cluster_cycles = dict(zip(numbers, cycles))
        await self.bench.wait_until(max(last, max(cycles)) + 1)
        await self.drain()

        expected, packets = await self.check(frames=self.FRAMES)
        found = PR.latencies(expected, packets)
        statuses = frame_statuses(packets)
        track_counts = sorted({statuses[n].track_count for n in numbers if n in statuses})
        changed, off = self.refinement_seen(expected, packets)
        matched = sum(result.matching.matched for _, _, result in expected.frames)
        self.logger.info(f"latency over {len(found)} frames: {sorted(set(found.values()))} "
                         f"(L = {S.LATENCY}), tracks per frame {track_counts}, unions "
                         f"{sum(statuses[n].union_formed for n in numbers if n in statuses)}, "
                         f"{changed} polar codes changed, {matched} tracks matched")
        self.report_clusters(expected, timing, numbers)
        assert S.LATENCY == LATENCY_TARGET <= LATENCY_LIMIT, f"the model's L is {S.LATENCY}"
        assert track_counts == [P.TRACK_CAP], f"tracks per frame {track_counts}"
        assert changed and not off, (changed, off)
        self.fail_on(self.cluster_problems(expected, packets))
        assert set(found.values()) == {S.LATENCY}, f"latencies {sorted(set(found.values()))}"

    def report_clusters(self, expected, timing, numbers):
        offsets = [self.cluster_cycles[n] - timing[n].anchor for n in numbers]
        self.logger.info(f"cluster frames completed {min(offsets)} to {max(offsets)} cycles "
                         f"from the anchor")

    def cluster_problems(self, expected, packets):
        return self.matching_seen(expected, packets)


@pyuvm.test()
class test_calo_latency_all_modes(CaloAllModes):
    """Every mode on at the caps, matching included, one frame per 32 cycles: one constant L.

    The frames of test_polar_latency_all_modes, with six time beats on every lane frame and
    drift refinement, sharing at K = 12 on both edges, two-frame mode and the polar-angle
    refinement with a random word in every bin, and CALO_CTRL enabling the matching with a
    table of open windows. Each frame's cluster frame holds 16 qualifying clusters and
    completes at a random point of the input contract, 32 cycles before the anchor to the
    anchor. Every frame has 16 tracks, every track must match, every record must be the model's
    and every frame must leave exactly L = 157 cycles after its anchor.
    """

    SEED = 122

    def cluster_targets(self, timing, numbers):
        offsets = CTR.contract_offsets(np.random.default_rng(self.SEED + 1), len(numbers), EARLY)
        return [timing[n].anchor + offset for n, offset in zip(numbers, offsets)]


@pyuvm.test()
class test_calo_latency_cluster_timing(CaloAllModes):
    """Cluster frames from the early end of the input contract to the deadline and one past it.

    The run is the one of test_calo_latency_all_modes. The cluster frames complete 32 cycles
    before their anchors, then step up to the anchor, then past it in steps of 8 cycles to the
    frame's cluster deadline, twice at the deadline itself, once a cycle after it, and then
    step down to 32 cycles before the anchor again. A frame whose cluster frame completes no
    later than its deadline must match with its clusters present. The frame one cycle late must
    have its clusters absent with cause missing, and CALO_LATE must count its frame. Every frame
    must leave exactly L cycles after its anchor.
    """

    SEED = 123
    FRAMES = 36

    def plan(self, deadline_offset):
        """Offsets from the anchor; deadline_offset + 1 is the late frame."""
        rise = [-EARLY, -EARLY] + list(range(-EARLY + 6, 0, 6)) + [0, 0]
        past = list(range(8, deadline_offset, 8)) + [deadline_offset] * 2 + [deadline_offset + 1]
        fall = list(range(deadline_offset + 1 - 6, -EARLY, -6)) + [-EARLY]
        offsets = rise + past + fall
        return (offsets + [-EARLY] * self.FRAMES)[:self.FRAMES]

    def cluster_targets(self, timing, numbers):
        reaches = {timing[n].deadline - timing[n].anchor for n in numbers}
        assert len(reaches) == 1, f"deadlines at {sorted(reaches)} cycles after the anchors"
        self.reach = reaches.pop()
        self.offsets = self.plan(self.reach)
        self.logger.info(f"cluster deadline {self.reach} cycles after every anchor, offsets "
                         f"{self.offsets}")
        return [timing[n].anchor + offset for n, offset in zip(numbers, self.offsets)]

    def report_clusters(self, expected, timing, numbers):
        super().report_clusters(expected, timing, numbers)
        by_number = SP.status_by_frame(expected)
        for offset in sorted(set(self.offsets)):
            states = {(by_number[n][2].matching.present, by_number[n][2].matching.cause)
                      for n, o in zip(numbers, self.offsets) if o == offset}
            self.logger.info(f"offset {offset:+d}: clusters present and cause {sorted(states)}")

    def cluster_problems(self, expected, packets):
        problems = []
        by_number = SP.status_by_frame(expected)
        received = CTR.received_frames(packets)
        late = 0
        for number, cycle in self.cluster_cycles.items():
            released, _, result = by_number[number]
            offset = cycle - released.anchor
            trailer = received[number].trailer if number in received else None
            if offset > self.reach:
                late += 1
                if result.matching.present or result.matching.cause != CA.CAUSE_MISSING:
                    problems.append(f"frame {number:#x}: clusters {offset} cycles after the "
                                    f"anchor, the model has them present")
                if trailer is not None and (trailer.calo_present or trailer.matched):
                    problems.append(f"frame {number:#x}: trailer {trailer} for a late frame")
            elif not (result.matching.present and result.matching.matched == len(result.tracks)):
                problems.append(f"frame {number:#x}: clusters {offset} cycles after the anchor "
                                f"are not used")
        if late != 1 or expected.stats["sector"]["calo_late"] != 1:
            problems.append(f"{late} late cluster frames, the model counts "
                            f"{expected.stats['sector']['calo_late']}")
        return problems


class CaloWorst(CaloLoad):
    """The matching on for the tightest frames, with 16 qualifying clusters for every frame.

    Each cluster frame completes OFFSET cycles from its frame's anchor, or as soon after the
    one before as the cadence allows, and never after the anchor.
    """

    OFFSET = -EARLY

    async def prepare(self):
        shapes, tables = await super().prepare()
        await self.enable_calo()
        return shapes, tables

    def send_groups(self, shapes):
        planes, numbers, last = super().send_groups(shapes)
        timing = {released.frame: released for released in self.timing()}
        earliest = self.bench.cycle + CA.FRAME_BEATS + 2
        targets = [max(timing[n].anchor + self.OFFSET, earliest) for n in numbers]
        cycles = cadenced(targets)
        late = [n for n, cycle in zip(numbers, cycles) if cycle > timing[n].anchor]
        assert not late, f"cluster frames of {[hex(n) for n in late]} after their anchors"
        self.send_cluster_frames(numbers, cycles)
        offsets = [cycle - timing[n].anchor for n, cycle in zip(numbers, cycles)]
        self.logger.info(f"cluster frames {min(offsets)} to {max(offsets)} cycles from the anchor")
        return planes, numbers, max(last, max(cycles))

    async def check(self, **options):
        expected, packets = await super().check(**options)
        matched = sum(result.matching.matched for _, _, result in expected.frames)
        self.logger.info(f"{matched} tracks matched over {len(expected.frames)} frames")
        self.fail_on(self.matching_seen(expected, packets))
        return expected, packets


@pyuvm.test()
class test_calo_latency_share_worst(CaloWorst, test_polar_latency_share_worst):
    """The tightest frames of the sharing latency test with both refinements and the matching on.

    Groups of a frame released 40 cycles after its anchor by a time-out close and one held 38
    cycles by the release floor, both behind an input-loss gap, run between ordinary frames
    with 16 matches from the last two inner segments and both neighbours' packets at K. Every
    cluster frame holds 16 qualifying clusters and completes 32 cycles before its anchor, so
    a frame released 40 cycles late keeps its clusters buffered longest. Every frame must leave
    at L with no late frame, every track must match and every record must be the model's.
    """

    SEED = 124


@pyuvm.test()
class test_calo_latency_window_worst(CaloWorst, test_polar_latency_window_worst):
    """The same tightest frames with two-frame mode on and cluster frames at the anchor.

    Every frame but those behind a gap forms a union. Every frame must leave at L with no late
    frame, every track must match and every record must be the model's.
    """

    SEED = 125
    OFFSET = 0


@pyuvm.test()
class test_calo_latency_all_modes_worst(CaloWorst, test_polar_latency_all_modes_worst):
    """The tightest frames with every mode on, drift refinement, time beats and matching included.

    The run is the one of test_polar_latency_all_modes_worst, with the cluster frames of
    test_calo_latency_share_worst. Every frame must leave at L with no late frame, every track
    must match and every record must be the model's.
    """

    SEED = 126
