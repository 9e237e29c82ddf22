"""Superlayer and region segments at the ports: documents' pattern, caps, efficiency, dead wires."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import runs

import fsy_regs as RG
import spy_access as SA
import track_stimulus as TS
from frame_runs import RunTest, status_of
from table_loader import TableLoader, bank_schedule

TRACKS = 5000
TRACKS_PER_FRAME = 20
INEFFICIENCY = 0.05
DEAD_SUPERLAYER = 2
DEAD_FRACTION = 0.10


@pyuvm.test()
class test_documents_pattern(RunTest):
    """The documents' example in region 0 at thresholds 4 and 8 gives exactly one region segment.

    Region segments are seen in the status record's region counts and the spy buffer's region
    lists. The frame is also repeated in all three regions at once.
    """

    async def body(self):
        self.start_run()
        cfg = P.default_config()
        alone = TS.documents_pattern(self.build, 0)
        everywhere = alone | TS.documents_pattern(self.build, 1) | TS.documents_pattern(self.build, 2)
        captures = [await self.spy_frame(alone, (0, 1), range(P.REGIONS), status=True),
                    await self.spy_frame(everywhere, range(P.SUPERLAYERS), range(P.REGIONS), True)]
        await self.drain()
        expected, packets = self.check_stream(cfg, frames=2)

        # One region segment in region 0, both at the ports and in the model
        for capture, regions in zip(captures, ((0,), (0, 1, 2))):
            number = capture["frame"]
            status = status_of(packets, number)
            want = [1 if r in regions else 0 for r in range(P.REGIONS)]
            self.logger.info(f"frame {number:#x}: region counts {status.region_count}, "
                             f"superlayer counts {status.sl_count}")
            assert status.region_count == want, f"region counts {status.region_count}, want {want}"
            self.compare_capture(capture, expected)
            for region in regions:
                entries = [e for e in capture["regions"][region] if e["valid"]]
                assert len(entries) == 1, f"region {region} list holds {len(entries)} entries"
                segment = F.RegionSegment(entries[0]["wire"], entries[0]["phi"], entries[0]["sum"],
                                          entries[0]["lo_axial"], entries[0]["lo_stereo"],
                                          entries[0]["hits_axial"], entries[0]["hits_stereo"])
                table = self.build.default_shift_table()
                axial, stereo = F.wire_list(segment, table, table)
                one_based = ([0 if w is None else w + 1 for w in axial],
                             [0 if w is None else w + 1 for w in stereo])
                self.logger.info(f"region {region} segment {entries[0]}: axial wires {one_based[0]}, "
                                 f"stereo wires {one_based[1]}")
                assert tuple(one_based[0]) == TS.DOCUMENTS_AXIAL, one_based
                assert tuple(one_based[1]) == TS.DOCUMENTS_STEREO, one_based
        self.assert_no_problems()


@pyuvm.test()
class test_region_caps_full_rate(RunTest):
    """Every frame finds 8 to 20 region segments per region at one frame per 32 cycles.

    The status records are checked bit-exact with the model (counts saturating at 15, overflow
    above 8), the spy captures one frame in mid-run to show the 8 kept segments of each region,
    and REGION_OVERFLOWS and the overflow interrupt cause follow.
    """

    FRAMES = 40
    SEED = 7

    async def body(self):
        self.start_run()
        cfg = P.default_config()
        counts = [(8, 8, 8), (9, 9, 9), (15, 16, 20), (20, 20, 20), (8, 15, 9)]
        counts += [tuple(int(c) for c in self.rng.integers(8, 21, 3))
                   for _ in range(self.FRAMES - len(counts))]
        frames = [TS.region_tracks(self.rng, self.build, c) for c in counts]
        regs = self.bus.load_regs()
        await self.wait_init()
        await self.bus.write_ok(regs.IRQ_STATUS, 0x7FF)
        await self.spy.arm()

        # Request a capture while the frames stream
        numbers, last = self.run.send(frames, period=32)
        await self.bench.wait_until(last - 32 * (self.FRAMES // 2))
        await self.spy.request()
        await self.spy.wait_frozen()
        capture = {"frame": await self.spy.frame(), "segments": {},
                   "regions": {r: await self.spy.region_list(r) for r in range(P.REGIONS)},
                   "status": await self.spy.status_beats()}
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, packets = self.check_stream(cfg, frames=self.FRAMES)
        self.compare_capture(capture, expected)

        # Every frame reached the cap in every region
        overflowing = 0
        for released, status, result in expected.frames:
            assert all(len(kept) == P.SEG_CAP for kept in result.region_lists), \
                f"frame {released.frame:#x} does not fill every region list"
            overflowing += any(status.region_overflow)
        got = [status_of(packets, n) for n in numbers]
        self.logger.info(f"region counts received: {[s.region_count for s in got]}")
        self.logger.info(f"spy captured frame {capture['frame']:#x}, "
                         f"{sum(s.region_overflow.count(True) for s in got)} region overflows")
        counters = await self.bus.sector_counters()
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        assert counters["REGION_OVERFLOWS"] == overflowing, \
            f"REGION_OVERFLOWS {counters['REGION_OVERFLOWS']}, model {overflowing}"
        assert irq & SA.IRQ_OVERFLOW, f"IRQ_STATUS {irq:#x} lacks the overflow cause"
        self.assert_no_problems()


class EfficiencyRun(RunTest):
    """Spaced straight tracks, one spy capture per frame, found tracks read from the spy."""

    WATCHDOG = 600_000

    async def measure(self, tracks, superlayers, label):
        """Send every frame of `tracks` with a spy request; return found flags and fakes."""
        found = np.zeros(tracks.keep.shape[:-1], dtype=bool)
        fakes = np.zeros(len(superlayers), dtype=int)
        self.captures = getattr(self, "captures", [])
        for index in range(tracks.frames):
            capture = await self.spy_frame(tracks.hits[index], superlayers)
            self.captures.append(capture)
            for position, superlayer in enumerate(superlayers):
                flags, fake = tracks.classify(index, position, capture["segments"][superlayer])
                found[index, position] = flags
                fakes[position] += fake
            if (index + 1) % 50 == 0:
                self.logger.info(f"{label}: {index + 1} of {tracks.frames} frames read")
        return found, fakes


@pyuvm.test()
class test_efficiency(EfficiencyRun):
    """5,000 generated tracks per superlayer at 5% inefficiency, threshold 4, default settings.

    Each frame holds 20 tracks in every superlayer, each in its own 12-wire bin, drawn by the
    model's generator with hexagonal stagger over the build's slope range. A spy request ahead
    of every frame freezes its capture, and the six segment bitmaps are read from the spy window.
    A track is found when the RTL's bitmap has a segment within one cell of its layer-0 wire, as
    the model's efficiency run counts. The misses of each superlayer must lie in the central
    binomial 99% interval around the documents' 11.15 of 5,000. Status records and bitmaps are
    also checked bit-exact with the model.
    """

    SEED = 11

    async def body(self):
        self.start_run()
        cfg = P.default_config()
        frames = TRACKS // TRACKS_PER_FRAME
        tracks = TS.SpacedTracks(self.rng, self.build, frames, TRACKS_PER_FRAME,
                                 range(P.SUPERLAYERS), INEFFICIENCY)
        found, fakes = await self.measure(tracks, list(range(P.SUPERLAYERS)), "efficiency")
        await self.drain()
        expected, _ = self.check_stream(cfg, frames=frames)
        for capture in self.captures:
            self.compare_capture(capture, expected)

        # Misses per superlayer against the interval
        low, high = runs.binomial_interval(TRACKS, runs.EXPECTED_MISSES * TRACKS / 5000)
        short = (tracks.layers_hit() < 4).sum(axis=(0, 2))
        misses = (~found).sum(axis=(0, 2))
        self.logger.info(f"efficiency: {TRACKS} tracks per superlayer, inefficiency "
                         f"{INEFFICIENCY}, binomial 99% interval around 11.15: [{low}, {high}]")
        outside = []
        for superlayer in range(P.SUPERLAYERS):
            inside = low <= misses[superlayer] <= high
            self.logger.info(f"superlayer {superlayer}: misses {misses[superlayer]} (tracks with "
                             f"fewer than 4 layers {short[superlayer]}), fake segments "
                             f"{fakes[superlayer]}, {'inside' if inside else 'OUTSIDE'}")
            if not inside:
                outside.append(superlayer)
        self.assert_no_problems()
        assert not outside, f"misses outside [{low}, {high}] in superlayers {outside}"


@pyuvm.test()
class test_dead_wires(EfficiencyRun):
    """10% of one superlayer's wires dead and masked: efficiency within 1% of the clean run.

    The same 5,000 generated tracks (20 a frame, 5% inefficiency) cross superlayer 2 twice, first
    with clean masks and then with a dead mask loaded through the mask window into bank 1 and
    swapped in. Found tracks and fake segments are read from the spy's segment bitmap of every
    frame as in test_efficiency; fake segments per frame are printed for both runs.
    """

    SEED = 12

    async def body(self):
        self.start_run()
        cfg = P.default_config()
        build = self.build
        frames = TRACKS // TRACKS_PER_FRAME
        tracks = TS.SpacedTracks(self.rng, build, frames, TRACKS_PER_FRAME, [DEAD_SUPERLAYER],
                                 INEFFICIENCY)
        dead = runs.dead_map(build, DEAD_SUPERLAYER, DEAD_FRACTION, self.SEED + 1000)
        clean_tables = F.Tables(build)
        dead_tables = F.Tables(build, dead=dead)

        # Clean run on mask bank 0
        clean_found, clean_fakes = await self.measure(tracks, [DEAD_SUPERLAYER], "clean run")

        # Dead run on mask bank 1
        loader = TableLoader(self)
        await self.wait_init()
        await loader.load_masks(1, dead=dead)
        swap_cycle = await loader.swap(RG.MASK_SWAP)
        self.logger.info(f"{int(dead.sum())} dead wires loaded in {loader.writes} writes, "
                         f"mask swap written at cycle {swap_cycle}")
        dead_found, dead_fakes = await self.measure(tracks, [DEAD_SUPERLAYER], "dead run")
        await self.drain()
        schedule = bank_schedule([(0, cfg, clean_tables, 0, 0),
                                  (swap_cycle, cfg, dead_tables, 0, 1)])
        expected, _ = self.check_stream(schedule, frames=2 * frames)
        for capture in self.captures:
            self.compare_capture(capture, expected)

        # Efficiency and fakes of both runs
        total = tracks.keep.shape[0] * tracks.keep.shape[2]
        clean_eff = clean_found.sum() / total
        dead_eff = dead_found.sum() / total
        self.logger.info(f"dead wires: {int(dead.sum())} of {dead[DEAD_SUPERLAYER].size} wires of "
                         f"superlayer {DEAD_SUPERLAYER} dead and masked, {total} tracks")
        self.logger.info(f"segment efficiency clean {clean_eff:.4f}, dead {dead_eff:.4f}, "
                         f"difference {clean_eff - dead_eff:+.4f}")
        self.logger.info(f"fake segments per frame: clean {clean_fakes[0] / frames:.3f}, "
                         f"dead {dead_fakes[0] / frames:.3f}")
        self.assert_no_problems()
        assert abs(clean_eff - dead_eff) <= 0.01, \
            f"efficiency {dead_eff:.4f} with dead wires, {clean_eff:.4f} clean"


@pyuvm.test()
class test_steep_track_filter(RunTest):
    """A steep track with two missing layers keeps its segment at the default bleed width 2.

    Each case is a track near the steepest slope with four layers hit, chosen so that the model
    loses it at bleed width 1. The frames run at bleed 2 (reset value), then 1, then 3, and
    the status records are checked bit-exact; the case's superlayer count must be 1 at widths
    2 and 3 and 0 at width 1.
    """

    SEED = 13
    CASES = 3

    async def body(self):
        self.start_run()
        regs = self.bus.load_regs()
        cases = [TS.steep_filter_case(self.build, self.rng) for _ in range(self.CASES)]
        changes = []
        sent = []
        for bleed in (2, 1, 3):
            value = bleed | P.default_config()["filter_min"] << 4
            await self.bus.write_ok(regs.FILTER, value)
            cfg = dict(P.default_config(), bleed=bleed)
            changes.append((self.bench.cycle, cfg, None, 0, 0))
            numbers = await self.run.send_and_wait([hits for hits, _, _ in cases], tail=8)
            sent.append((bleed, numbers))
        await self.drain()
        schedule = bank_schedule([(c, cfg, F.Tables(self.build), t, m) for c, cfg, _, t, m in changes])
        expected, packets = self.check_stream(schedule, frames=3 * self.CASES)

        # The case's segment survives at widths 2 and 3 only
        for bleed, numbers in sent:
            for (hits, superlayer, wire), number in zip(cases, numbers):
                count = status_of(packets, number).sl_count[superlayer]
                self.logger.info(f"bleed {bleed}: track at wire {wire} of superlayer {superlayer}, "
                                 f"superlayer count {count}")
                assert count == (0 if bleed == 1 else 1), \
                    f"bleed {bleed}: superlayer {superlayer} count {count}"


@pyuvm.test()
class test_tied_patterns_pair(RunTest):
    """Pairs whose lowest tied slopes differ by more than the tolerance still pair.

    Each case has missing layers that make several patterns tie, so that lo_axial and
    lo_stereo differ by more than the slope tolerance while the widened ranges overlap. The
    region count must be 1 and the spy's region list must hold the model's segment.
    """

    SEED = 14
    CASES = 3
    TOLERANCE = 1

    async def body(self):
        self.start_run()

        # Run at tolerance 1, where the cases' lowest slopes lie too far apart to pair
        regs = self.bus.load_regs()
        await self.bus.write_ok(regs.SLOPE_TOL, self.TOLERANCE)
        cfg = dict(P.default_config(), slope_tol=self.TOLERANCE)
        captures = []
        for _ in range(self.CASES):
            hits, region, segment = TS.tied_patterns_case(self.build, self.rng, self.TOLERANCE)
            self.logger.info(f"region {region}: model segment {segment}")
            capture = await self.spy_frame(hits, regions=(region,), status=True)
            captures.append((capture, region))
        await self.drain()
        expected, packets = self.check_stream(cfg, frames=self.CASES)
        for capture, region in captures:
            self.compare_capture(capture, expected)
            count = status_of(packets, capture["frame"]).region_count[region]
            assert count == 1, f"frame {capture['frame']:#x}: region {region} count {count}"
        self.assert_no_problems()
