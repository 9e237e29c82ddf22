"""Worst-case latency with segment sharing."""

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
from queue_watch import AlignerWatch
from scoreboard import split_packets

BUILDS = ["large", "small"]
BUILD = os.environ.get("FSY_BUILD", "large")

LEAD = 24
FULL_CREDIT = 6
MASK_BANK = 1
LANE_TIMEOUT = 32
LAST_BEAT = 8
SHORT_BEATS = 6
# Superlayers whose segments come from dead wires alone, so that they are the same whether their
# lanes deliver or not
MASKED = tuple(range(2, P.SUPERLAYERS))
MATCHING = 2
UPPER_CELL = 4
BAND_PATTERN = 4
BAND_CLEAR = 4 * SH.BAND


def masked_plane(rng, build):
    """Dead wires of the middle and outer superlayers, laid out as region tracks."""
    shape = TS.region_tracks(rng, build, (0, 11, 12))
    dead = TS.empty_plane(build)
    dead[list(MASKED)] = shape[list(MASKED)]
    return dead


def home_planes(rng, build, dead, count):
    """Inner tracks of each frame; the other lanes carry hits on the dead wires only."""
    planes = []
    for _ in range(count):
        hits = TS.region_tracks(rng, build, (11, 0, 0))
        hits[list(MASKED)] = dead[list(MASKED)]
        planes.append(hits)
    return planes


def free_position(build, segments):
    """A position below the upper band that holds none of the segments."""
    taken = {segment.position for segment in segments}
    return next(p for p in range(build.positions - SH.BAND) if p not in taken)


def worst_roads(build, planes, tables, cfg, classes):
    """Rows in which only the last two kept inner segments match, eight entries each.

    An entry of a matching row points at one kept middle and one kept outer segment, except entry 0,
    whose windows run from position P-1 into the upper halo. Every entry of the other rows finds its
    middle segment and no outer one. Return None when a row would be needed both ways.
    """
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    kinds = {}
    for hits in planes:
        inner, middle, outer = F.run_frame(hits, tables, cfg, tracking=False).region_lists
        if any(len(kept) != P.SEG_CAP for kept in (inner, middle, outer)):
            return None
        empty = free_position(build, outer)
        for index, segment in enumerate(inner):
            matching = index >= len(inner) - MATCHING
            row = (segment.position, segment.lo_axial >> 1)
            if kinds.setdefault(row, matching) != matching:
                return None
            for entry in range(P.ROAD_ENTRIES):
                class_id = classes[entry % len(classes)]
                if not matching:
                    word = F.encode_road(middle[entry].position, 1, empty, 1, class_id)
                elif entry == 0:
                    edge = build.positions - 1
                    word = F.encode_road(edge, 8, edge, 8, class_id)
                else:
                    word = F.encode_road(middle[entry].position, 1,
                                         outer[3 * entry % len(outer)].position, 1, class_id)
                roads[row + (entry,)] = word
    return roads


def upper_neighbour(build, hits):
    """The frame's hits with a middle and an outer segment planted alone in the lower band."""
    plane = hits.copy()
    plane[list(MASKED), :, :BAND_CLEAR] = False
    for region in (1, 2):
        SP.place_segment(plane, build, region, UPPER_CELL, BAND_PATTERN, P.PHI_CENTER)
    return plane


def late_timing(plan, groups, resume=None):
    """Give each group a time-out close and a release on the floor behind it.

    In frame T lanes 2 to 5 stop six beats short, their last beat 8 cycles after the anchor, so
    they time out 40 cycles after it and the window closes then. Lanes 0 and 1 end frame T+1 26
    cycles after T and lanes 2 to 5 stay silent, so T+1 is held by the release floor. With
    resume None lanes 2 to 5 also skip T+2, and lanes 0 and 1 start it two cycles after T's close
    at the earliest, because a header while they hold T and T+1 would overrun. Otherwise every
    lane starts T+2 `resume` cycles after T's close.
    """
    for first in groups:
        anchor = plan.frames[first][0].trailer_cycle
        close = anchor + LAST_BEAT + LANE_TIMEOUT
        for lane in range(2, P.LANES):
            cut = plan.frames[first][lane]
            keep = len(cut.beats) - SHORT_BEATS
            cut.truncate(keep)
            cut.gap_before(keep - 1, anchor + LAST_BEAT - cut.cycles[-1])
            plan.frames[first + 1][lane].silence()
        for lane in (0, 1):
            following = plan.frames[first + 1][lane]
            following.shift(anchor + S.CADENCE_MIN - following.trailer_cycle)
        header = plan.frames[first + 2][0].cycles[0]
        if resume is None:
            for lane in range(2, P.LANES):
                plan.frames[first + 2][lane].silence()
            move = max(0, close + 2 - header)
        else:
            move = close + resume - header
        for lane_frame in plan.frames[first + 2]:
            lane_frame.shift(move)


class WorstCase(SP.ShareTest):
    """Groups of late releases at the caps between ordinary frames, checked with the model."""

    FRAMES = 21
    GROUPS = (3, 9, 15)
    RESUME = None
    CRC_LANES = ()
    CRC_RESUME_DELAY = 0

    async def prepare(self):
        """Draw frames whose rows do not clash, and load their mask, roads and registers."""
        self.start_share()
        build = self.build
        rng = self.rng
        cfg = dict(SP.tracking_config(), dead_credit=FULL_CREDIT)

        # Draw frames whose rows do not clash
        dead = masked_plane(rng, build)
        classes = [int(c) for c in rng.choice(P.CLASSES, 8, replace=False)]
        for _ in range(50):
            shapes = home_planes(rng, build, dead, 3)
            roads = worst_roads(build, shapes, F.Tables(build, dead=dead), cfg, classes)
            if roads is not None:
                break
        assert roads is not None, "no inner layouts with separate matching rows"
        tables = F.Tables(build, dead=dead, roads=roads, coefs=TS.random_coefficients(rng, classes))

        # Load the mask, roads and registers
        await self.wait_init()
        loader = SP.RecordedLoader(self)
        await loader.load_masks(MASK_BANK, dead=dead)
        self.logger.info(f"{loader.writes} dead mask words into bank {MASK_BANK}")
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.ctrl(RG.MASK_SWAP)
        await self.write_ok(self.regs.DEAD_CREDIT, FULL_CREDIT)
        await self.share_ctrl(SP.SHARE_ON)
        return shapes, tables

    def send_groups(self, shapes):
        """Send the run with an input-loss gap ahead of T and T+1 of each group."""
        planes = [shapes[index % len(shapes)] for index in range(self.FRAMES)]
        gaps = {index for first in self.GROUPS for index in (first, first + 1)}
        first_number = self.run.number
        numbers = []
        for index in range(self.FRAMES):
            skipped = sum(1 for gap in gaps if gap <= index)
            numbers.append((first_number + index + skipped) & SP.MASK32)

        def edit(plan):
            for index, lane_frames in enumerate(plan.frames):
                for lane_frame in lane_frames:
                    lane_frame.renumber(numbers[index])
            late_timing(plan, self.GROUPS, self.RESUME)
            for first in self.GROUPS:
                for lane in self.CRC_LANES:
                    plan.frames[first + 1][lane].bad_crc()
                for lane_frames in plan.frames[first + 2:]:
                    for lane_frame in lane_frames:
                        lane_frame.shift(self.CRC_RESUME_DELAY)

        _, last = self.run.send(planes, start=self.bench.cycle + LEAD, edit=edit)
        self.run.number = (numbers[-1] + 1) & SP.MASK32
        return planes, numbers, last

    async def body(self):
        build = self.build
        shapes, tables = await self.prepare()
        planes, numbers, last = self.send_groups(shapes)

        # Place both neighbours' packets at each frame's deadline
        index_of = {number: index for index, number in enumerate(numbers)}
        uppers = [upper_neighbour(build, hits) for hits in planes]
        for released in self.timing():
            index = index_of[released.frame]
            deadline = released.send_cycle + SH.TOLERANCE
            for edge, neighbour in ((SH.LOWER, planes[index]), (SH.UPPER, uppers[index])):
                beats = SP.band_packet(build, neighbour, released.frame, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Report each frame's release distance and latency before the checks
        expected = self.expect()
        packets, _ = split_packets(self.bench.beats)
        received = {packet[0].data & SP.MASK32: packet[-1].cycle
                    for packet in packets if len(packet) >= 2}
        by_number = SP.status_by_frame(expected)
        latencies = {}
        inner_matches = {}
        for released, status, result in expected.frames:
            latency = None
            if released.frame in received:
                latency = received[released.frame] - released.anchor
            latencies[released.frame] = latency
            matches, _, _ = F.link(result.region_lists, tables.roads, tables.road_uncorrectable(),
                                   build.wires, None, SH.halo_segments(build, released.halos),
                                   SP.ABSOLUTE)
            inner_matches[released.frame] = [sum(1 for m in matches if m.indexes[0] == i)
                                             for i in range(P.SEG_CAP)]
            through_halo = sum(1 for m in matches if any(m.halo))
            measured = "no packet received"
            if latency is not None:
                measured = f"last beat at anchor + {latency}"
            self.logger.info(f"frame {released.frame:#x}: anchor {released.anchor}, release "
                             f"{released.release} (anchor + {released.release - released.anchor}), "
                             f"gap {released.gap is not None}, lane codes {status.lane_code}, "
                             f"matches per inner segment {inner_matches[released.frame]} "
                             f"({through_halo} through the halo), {measured}")
        for first in self.GROUPS:
            tight, held = (by_number[numbers[index]][0] for index in (first, first + 1))
            self.logger.info(f"group at frame {tight.frame:#x}: release - anchor "
                             f"{tight.release - tight.anchor} after the time-out close, then "
                             f"{held.release - held.anchor} on the release floor")

        # Check records, send ports, counters and log against the model
        await self.check()

        # Check that the stimulus has the intended shape
        for released, status, result in expected.frames:
            per_inner = inner_matches[released.frame]
            assert not released.late, f"the model makes frame {released.frame:#x} late"
            assert status.track_count == P.TRACK_CAP, \
                f"frame {released.frame:#x}: {status.track_count} tracks"
            want = [0] * (P.SEG_CAP - MATCHING) + [P.ROAD_ENTRIES] * MATCHING
            assert per_inner == want, f"frame {released.frame:#x}: matches per inner {per_inner}"
            assert all(len(kept) == P.SEG_CAP for kept in result.region_lists)
            assert all(halo.complete for halo in released.halos)
        for first in self.GROUPS:
            tight, held = (by_number[numbers[index]][0] for index in (first, first + 1))
            assert tight.release - tight.anchor == S.RELEASE_RESERVE, tight
            assert held.release - held.anchor == S.RELEASE_RESERVE - 2, held
            assert tight.gap is not None and held.gap is not None

        # Check that no frame was late
        counters = await self.bus.sector_counters()
        found = sorted({latency for latency in latencies.values() if latency is not None})
        self.logger.info(f"LATE_FRAMES {counters['LATE_FRAMES']}, latencies {found} "
                         f"(L = {S.LATENCY})")
        assert counters["LATE_FRAMES"] == 0, counters["LATE_FRAMES"]
        assert set(latencies.values()) == {S.LATENCY}, f"latencies {found}"


@pyuvm.test()
class test_share_latency_worst(WorstCase):
    """The tightest frames for the latency, with sharing on and packets at the deadline.

    Each group has a frame T released 40 cycles after its anchor by a time-out close and the
    frame after it held 38 cycles by the release floor, both with an input-loss gap, between
    ordinary frames at one per 32 cycles. Lanes 2 to 5 carry hits on dead wires only, and a dead
    credit of 6 gives the middle and outer regions their segments from the mask, so every frame
    keeps 8 segments in each region. Only the last two kept inner segments match, 8 entries each,
    and both neighbours' packets arrive exactly K = 12 cycles after this block's send cycle. Every
    frame must leave at L with no late frame.
    """

    SEED = 81


@pyuvm.test()
class test_share_latency_resume_after_timeout(WorstCase):
    """The same groups with every lane starting T+2 two cycles after T's time-out close.

    Lanes 2 to 5 hunt from the close, so T+1's window opens in the next cycle with lanes 0 and 1
    alone, before the headers lock lanes 2 to 5, and T+1 is released on the floor. T+2 then has
    every lane and a release 21 cycles (large build) or 33 cycles (small build) after its anchor.
    """

    SEED = 82
    RESUME = 2


@pyuvm.test()
class test_share_queued_window_crc(WorstCase):
    """A queued window whose every lane ends its frame with a CRC error.

    The run is the worst case's with one group, in which lanes 0 and 1 also end T+1 with a bad
    CRC and hunt, and every frame from T+2 on starts 8 cycles later. Lanes 2 to 5 time out in T,
    so T+1's window opens and closes in the cycle after T's close and waits while T is decided,
    with no lane locked and none holding a further completion. That state must raise no aligner
    assertion. Records, send ports, counters and log must match the model, T+1 must close one
    cycle after T and carry CRC on lanes 0 and 1.
    """

    SEED = 84
    FRAMES = 9
    GROUPS = (3,)
    CRC_LANES = (0, 1)
    CRC_RESUME_DELAY = 8

    async def body(self):
        build = self.build
        shapes, _ = await self.prepare()
        planes, numbers, last = self.send_groups(shapes)

        # Place both neighbours' packets at each frame's deadline
        # T+1 has no lane OK, so the model releases it under T's number plus one, and the frames
        # are matched by their order.
        released = self.timing()
        assert len(released) == len(numbers), f"the model releases {len(released)} frames"
        for index, frame in enumerate(released):
            deadline = frame.send_cycle + SH.TOLERANCE
            upper = upper_neighbour(build, planes[index])
            for edge, neighbour in ((SH.LOWER, planes[index]), (SH.UPPER, upper)):
                beats = SP.band_packet(build, neighbour, frame.frame, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Check records, send ports, counters and log against the model
        expected, _ = await self.check()

        # Check that each group's T+1 closed behind T with its lanes in error
        for first in self.GROUPS:
            tight = expected.frames[first][0]
            held, status, _ = expected.frames[first + 1]
            self.logger.info(f"frame {held.frame:#x}: close {held.close}, frame {tight.frame:#x} "
                             f"close {tight.close}, lane codes {status.lane_code}")
            assert held.close == tight.close + 1, \
                f"frame {held.frame:#x} closes {held.close - tight.close} cycles after {tight.frame:#x}"
            assert all(status.lane_code[lane] == R.LANE_CRC for lane in self.CRC_LANES), \
                f"frame {held.frame:#x}: lane codes {status.lane_code}"


def varied_neighbours(build, hits, index):
    """Both neighbours' planes for frame `index`, with bands that change from frame to frame.

    The lower neighbour's upper band holds one middle and one outer segment whose position and
    phi follow the index. The upper neighbour adds a pair at band position 7 to the worst case's
    planted pair. Neither lies in a road window, so the matches stay those of the worst case.
    """
    phi = P.PHI_CENTER - 1 + index % 3
    lower = hits.copy()
    lower[list(MASKED), :, -BAND_CLEAR:] = False
    upper = upper_neighbour(build, hits)
    for region in (1, 2):
        SP.place_segment(lower, build, region, build.wires - 2 * SH.BAND + 2 * (index % SH.BAND),
                         BAND_PATTERN, phi)
        SP.place_segment(upper, build, region, 2 * SH.BAND - 2, BAND_PATTERN, phi)
    return lower, upper


@pyuvm.test()
class test_share_spy_halo_on_floor(WorstCase):
    """Spy captures of frames whose halos arrive while the next frame's rows are written.

    The run is the worst case's, with the spy armed throughout and neighbour bands that differ
    from frame to frame. SPY_REQUEST freezes frame T of the first group, then a frame from T+2
    on in each of the other two, and the frame after every target is released on the 24-cycle
    floor. Frame T+1 closes one cycle after T, so no request can reach it alone. Each capture's
    halo rows and SPY_FRAME must match the model's halos and number of the requested frame.
    """

    SEED = 83
    FRAMES = 26
    GROUPS = (3, 11, 19)

    def spy_targets(self, released):
        """Indexes of the frames to freeze, one per group.

        The frame after the target must follow on the floor.
        """
        targets = []
        for first, offset in zip(self.GROUPS, (0, 2, 3)):
            for index in range(first + offset, first + 6):
                following = released[index + 1].release - released[index].release
                if following == S.RELEASE_FLOOR:
                    targets.append(index)
                    break
            else:
                raise AssertionError(f"no frame to freeze after frame {released[first].frame:#x}")
        return targets

    async def body(self):
        build = self.build
        shapes, _ = await self.prepare()
        await self.ctrl(RG.SPY_ARM)
        planes, numbers, last = self.send_groups(shapes)

        # Place both neighbours' packets at each frame's deadline
        released = self.timing()
        assert [r.frame for r in released] == numbers, "the model releases other frames"
        for index, frame in enumerate(released):
            deadline = frame.send_cycle + SH.TOLERANCE
            lower, upper = varied_neighbours(build, planes[index], index)
            for edge, neighbour in ((SH.LOWER, lower), (SH.UPPER, upper)):
                beats = SP.band_packet(build, neighbour, frame.frame, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        for index in range(1, len(released)):
            frame, before = released[index], released[index - 1]
            self.logger.info(f"frame {frame.frame:#x}: close {frame.close}, release "
                             f"{frame.release} (anchor + {frame.release - frame.anchor}, "
                             f"{frame.release - before.release} after its predecessor)")

        # Freeze each target with a request between its predecessor's close and its own
        targets = self.spy_targets(released)
        captures = []
        for index in targets:
            opens, closes = released[index - 1].close, released[index].close
            await self.bench.wait_until(opens + 1)
            answered = await self.ctrl(RG.SPY_REQUEST)
            self.logger.info(f"SPY_REQUEST for frame {numbers[index]:#x} answered in cycle "
                             f"{answered}, between closes {opens} and {closes}")
            assert opens < answered <= closes - MB.APPLY_LEAD, \
                f"SPY_REQUEST answered in cycle {answered}, outside {opens} to {closes}"
            waited = await self.spy.wait_frozen()
            frozen = await self.spy.frame()
            words = await SP.read_spy_halos(self.bus)
            self.logger.info(f"spy frozen on {frozen:#x} after {waited} cycles, halo rows read "
                             f"by cycle {self.bench.cycle}")
            captures.append((index, frozen, words))
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Check records, send ports, counters and log against the model
        expected, _ = await self.check()

        # Check that the targets have the intended timing and bands
        by_number = SP.status_by_frame(expected)
        model = [by_number[number][0] for number in numbers]
        first = self.GROUPS[0]
        assert model[first].release - model[first].anchor == S.RELEASE_RESERVE, model[first]
        for index in targets:
            for edge in SP.EDGES:
                halo = model[index].halos[edge]
                others = [model[k].halos[edge].band for k in (index - 1, index + 1)]
                assert halo.complete and halo.band, f"frame {numbers[index]:#x}: {halo}"
                assert halo.band not in others, \
                    f"frame {numbers[index]:#x}: {SP.EDGE_NAMES[edge]} band as a neighbour frame's"

        # Compare each capture with the model's halos of its frame
        problems = []
        for index, frozen, words in captures:
            target = numbers[index]
            want = [SP.halo_words(halo) for halo in model[index].halos]
            self.logger.info(f"frame {target:#x}: spy halo rows "
                             f"{[[hex(w) for w in row] for row in words]}, model "
                             f"{[[hex(w) for w in row] for row in want]}")
            if frozen != target:
                problems.append(f"SPY_FRAME {frozen:#x}, the request reached {target:#x}")
            if words != want:
                problems.append(f"frame {target:#x}: spy halo rows {words}, the model {want}")
        self.fail_on(problems)


@pyuvm.test()
class test_share_spy_request_after_queued_close(test_share_spy_halo_on_floor):
    """A spy request answered 5 cycles after the close of a window that the aligner queued.

    The run and checks are the halo test's. Frame T+2 of each group closes in the cycle in which
    T+1 is released on the floor in the small build and 3 cycles after that release in the large
    build, so in both builds its window is queued and handed over 5 cycles after that release.
    SPY_REQUEST is answered 5 cycles after T+2's close, so it must freeze T+3, and each capture's
    halo rows and SPY_FRAME must be those of T+3. The aligner's queue must be the model's.
    The groups lie 9 frames apart, so that the halo rows of one capture are read before the
    request of the next group is due.
    """

    FRAMES = 29
    GROUPS = (3, 12, 21)

    def spy_targets(self, released):
        """The frame after each group's T+2."""
        targets = []
        for first in self.GROUPS:
            before, closed = released[first + 1], released[first + 2]
            self.logger.info(f"frame {closed.frame:#x} closes {closed.close - before.release} "
                             f"cycles after frame {before.frame:#x} is released and is handed over "
                             f"{closed.handover - before.release} cycles after it")
            assert closed.handover > closed.close, f"frame {closed.frame:#x} is not queued"
            targets.append(first + 3)
        return targets

    async def body(self):
        watch = AlignerWatch(self.bench)
        self.bench.on_cycle.append(watch)
        await super().body()
        self.bench.on_cycle.remove(watch)

        # Compare the aligner's queue with the model's, placed by the first close
        released = self.timing()
        offset = watch.closes[0] - released[0].close
        seen = [(close - offset, handover - offset) for close, handover in watch.queued()]
        planned = [(frame.close, frame.handover) for frame in released if frame.handover > frame.close]
        self.logger.info(f"queued (close, hand-over): aligner {seen}, model {planned}")
        assert seen == planned, f"aligner queue {seen}, model {planned}"
