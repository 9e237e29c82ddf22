"""Hit time windows spanning two frames at the ports."""

import copy

import numpy as np
import pyuvm

from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import share as SH
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

import code_truth as CT
import fsy_regs as RG
import share_ports as SP
import split_tracks as ST
import track_stimulus as TS
from drift_stim import link_rows
from scoreboard import split_packets
from table_loader import rows_read, subset_tables
from test_share_latency import WorstCase, upper_neighbour

BUILDS = ["large", "small"]

LEAD = 24
PAUSE = 200
BAND_SHIFT = 8


async def set_window(test, value):
    """Write WINDOW_CTRL through the bus and the model's schedule; return the response cycle."""
    cycle = await test.write_ok(RG.WINDOW_CTRL, value)
    test.logger.info(f"WINDOW_CTRL {value:#x} answered in cycle {cycle}")
    await test.bench.wait_cycles(SP.CLEAR)
    return cycle


def frame_statuses(packets):
    """Received status records by frame number."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] != R.KIND_STATUS:
            continue
        status = R.Status.unpack(packet[0].data, packet[1].data)
        found[packet[0].data & SP.MASK32] = status
    return found


def latencies(expected, packets):
    received = {p[0].data & SP.MASK32: p[-1].cycle for p in packets
                if R.split_tuser(p[0].user)[0] == R.KIND_STATUS}
    return {released.frame: received[released.frame] - released.anchor
            for released, _, _ in expected.frames if released.frame in received}


def pool_tracks(build, seed):
    """Region tracks in the order that the table generation of `seed` draws them."""
    rng = np.random.default_rng(seed)
    while True:
        yield T.draw_region_track(rng, build)


def union_planes(planes):
    """Each frame's hits with the frame before it, as a union would hold them."""
    return [planes[0]] + [planes[index] | planes[index - 1] for index in range(1, len(planes))]


class WindowTest(SP.ShareTest):
    """Tables, DRIFT_CTRL and WINDOW_CTRL written through the model's schedule."""

    WATCHDOG = 400_000

    async def setup_run(self, tables, drift=0, window=None):
        self.start_share()
        await self.load_tables(tables, SP.ABSOLUTE)
        if drift:
            cycle = await self.write_ok(RG.DRIFT_CTRL, drift)
            self.logger.info(f"DRIFT_CTRL {drift:#x} answered in cycle {cycle}")
            await self.bench.wait_cycles(SP.CLEAR)
        if window is not None:
            await set_window(self, window)

    async def checked(self, frames=None):
        """Check records, counters and registers with the model; return the failure apart.

        A test prints its own figures before it raises the failure, so that a counter mismatch
        does not hide them.
        """
        # Keep a fresh schedule, because a model run applies the recorded writes as it goes
        schedule = copy.deepcopy(self.schedule)
        try:
            expected, packets = await self.check(frames=frames)
            return expected, packets, None
        except AssertionError as failure:
            packets, _ = split_packets(self.bench.beats)
            return self.expect(schedule=schedule), packets, failure

    def judge(self, tables, events, expected, numbers, packets, chosen):
        by_number = SP.status_by_frame(expected)
        frames = [by_number[number] for number in numbers]
        return ST.tally(self.build, tables, events, frames, CT.track_beats(packets), chosen)

    def unions(self, packets, numbers):
        statuses = frame_statuses(packets)
        return sum(statuses[number].union_formed for number in numbers if number in statuses)


@pyuvm.test()
class test_window_split_tracks(WindowTest):
    """Tracks whose drift times spread their hits over two frames, with the mode on and off.

    Each track has a time uniform within its frame and each hit a drift time of one frame at
    half a cell, so most tracks leave part of their hits to the next frame. The time entries
    carry the same drift times and refinement is on. The events go once with two-frame mode on
    (D_pos 1, D_phi 2) and once with it off. Every record is checked with the model. With the
    mode on at least 99% of the split tracks that the tables can report must be reported, and
    at most 1% in two frames. The figure with the mode off is printed beside it.
    """

    SEED = 61
    SAMPLES = {"large": 8000, "small": 3000}
    PER_FRAME = {"large": 2, "small": 1}
    TRACKS = {"large": 1150, "small": 1150}
    MINIMUM = 1000

    async def body(self):
        build = self.build
        cfg = SP.tracking_config()
        self.logger.info(f"fitting tables to {self.SAMPLES[build.name]} generated tracks")
        roads, coefs, _ = TB.generate(build, self.SAMPLES[build.name], self.SEED)
        distance = DR.default_tables(build)[1]
        events = ST.split_events(build, np.random.default_rng(self.SEED + 1),
                                 pool_tracks(build, self.SEED), self.TRACKS[build.name],
                                 self.PER_FRAME[build.name], distance)
        planes = list(events.hits)
        rows = rows_read(planes + union_planes(planes), F.Tables(build), cfg)
        tables = subset_tables(build, roads, coefs, rows)
        eligible = ST.eligible(build, tables, cfg, events.tracks)
        split = [track for track in eligible if track.split]
        self.logger.info(f"{len(events.tracks)} tracks in {events.frames} frames, "
                         f"{sum(t.split for t in events.tracks)} split, {len(eligible)} reported "
                         f"by the model when sent alone, {len(split)} of them split")
        assert len(split) >= self.MINIMUM, f"only {len(split)} split tracks that roads cover"

        # Send the events with the mode on, then off
        await self.setup_run(tables, RG.TIME_EN | RG.REFINE_EN, RG.window_ctrl())
        numbers_on, last = self.run.send(planes, start=self.bench.cycle + LEAD,
                                         entries=events.entries)
        await self.bench.wait_until(last + PAUSE)
        await set_window(self, RG.window_ctrl(enable=False))
        numbers_off, last = self.run.send(planes, start=self.bench.cycle + LEAD,
                                          entries=events.entries)
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Check every record, then judge the tracks
        expected, packets, failure = await self.checked(frames=2 * events.frames)
        on = self.judge(tables, events, expected, numbers_on, packets, split)
        off = self.judge(tables, events, expected, numbers_off, packets, split)
        self.logger.info(on.line("two-frame mode on"))
        self.logger.info(off.line("two-frame mode off"))
        unions = (self.unions(packets, numbers_on), self.unions(packets, numbers_off))
        self.logger.info(f"unions formed: {unions[0]} of {events.frames} frames with the mode "
                         f"on, {unions[1]} with it off; {on.ambiguous + off.ambiguous} records "
                         f"fitted by more than one segment triple")
        for track in on.missed[:10]:
            self.logger.info(f"missed with the mode on: frame {track.frame}, time "
                             f"{track.time:.3f}, {track.late_hits} late hits, layer-0 wires "
                             f"{track.layer0()}")
        if failure is not None:
            raise failure
        assert unions == (events.frames - 1, 0), f"unions {unions}"
        assert on.fraction >= 0.99, on.line("two-frame mode on")
        assert on.twice_fraction <= 0.01, on.line("two-frame mode on")


def slot_roads(build, events, cfg, rng, classes=8):
    """One road entry per track, windows of three positions around its middle and outer segments."""
    plain = F.Tables(build)
    class_ids = [int(c) for c in rng.choice(P.CLASSES, classes, replace=False)]
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    for track in events.tracks:
        plane = TS.empty_plane(build)
        for hit in track.hits:
            plane[hit.superlayer, hit.layer, hit.wire] = True
        lists = F.run_frame(plane, plain, cfg, tracking=False).region_lists
        assert all(len(kept) == 1 for kept in lists), f"a slot track gives {[len(k) for k in lists]}"
        inner, middle, outer = (kept[0] for kept in lists)
        assert track.owns((inner, middle, outer)), "a slot track's segments lie off it"
        row = roads[inner.position, inner.lo_axial >> 1]
        word = F.encode_road(max(middle.position - 1, 0), 3, max(outer.position - 1, 0), 3,
                             class_ids[inner.position % classes])
        if word in row:
            continue
        free = np.flatnonzero(row == 0)
        assert free.size, f"road row {inner.position}, {inner.lo_axial >> 1} is full"
        row[free[0]] = word
    return F.Tables(build, roads=roads, coefs=TS.random_coefficients(rng, class_ids))


@pyuvm.test()
class test_window_new_tracks(WindowTest):
    """Five new tracks a frame, each wholly within its frame, with noise.

    A frame's tracks take every other slot of ten across the sector, so a union holds ten
    region segments per region, five old and five new, and the compactor must keep the new ones.
    The events go with the mode on and then off. With the mode on at least 99% of the tracks
    must be reported and at most 1% twice. Fake tracks per frame are printed for both passes.
    """

    SEED = 62
    FRAMES = 200
    PER_FRAME = 5
    OCCUPANCY = 0.002

    async def body(self):
        build = self.build
        cfg = SP.tracking_config()
        rng = np.random.default_rng(self.SEED)
        events = ST.slot_events(build, rng, self.FRAMES, self.PER_FRAME,
                                DR.default_tables(build)[1], self.OCCUPANCY)
        tables = slot_roads(build, events, cfg, rng)
        eligible = ST.eligible(build, tables, cfg, events.tracks)
        self.logger.info(f"{len(events.tracks)} tracks in {events.frames} frames, "
                         f"{len(eligible)} reported by the model when sent alone")
        assert len(eligible) == len(events.tracks), "the roads miss some tracks"

        # Send the events with the mode on, then off
        planes = list(events.hits)
        await self.setup_run(tables, RG.TIME_EN | RG.REFINE_EN, RG.window_ctrl())
        numbers_on, last = self.run.send(planes, start=self.bench.cycle + LEAD,
                                         entries=events.entries)
        await self.bench.wait_until(last + PAUSE)
        await set_window(self, RG.window_ctrl(enable=False))
        numbers_off, last = self.run.send(planes, start=self.bench.cycle + LEAD,
                                          entries=events.entries)
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Check every record, then judge the tracks
        expected, packets, failure = await self.checked(frames=2 * events.frames)
        on = self.judge(tables, events, expected, numbers_on, packets, events.tracks)
        off = self.judge(tables, events, expected, numbers_off, packets, events.tracks)
        self.logger.info(on.line("two-frame mode on"))
        self.logger.info(off.line("two-frame mode off"))
        statuses = frame_statuses(packets)
        overflowing = sum(any(statuses[n].region_overflow) for n in numbers_on if n in statuses)
        self.logger.info(f"frames with a region overflow with the mode on: {overflowing} of "
                         f"{events.frames}, unions {self.unions(packets, numbers_on)}")
        for track in on.missed[:10]:
            self.logger.info(f"missed with the mode on: frame {track.frame}, layer-0 wires "
                             f"{track.layer0()}")
        if failure is not None:
            raise failure
        assert on.fraction >= 0.99, on.line("two-frame mode on")
        assert on.twice_fraction <= 0.01, on.line("two-frame mode on")


def alternating_layouts(build, rng):
    """Two frames of eight region segments per region, B's between A's.

    Each region segment has its own pattern and a phi offset of 3 to 5. In a union of both the
    stereo segment of the next region segment down then lies below the phi offsets, so every
    axial segment pairs with its own stereo segment as it does in its layout alone.
    """
    step = max(6, (build.wires - 32) // 16 & ~1)
    layouts = [TS.empty_plane(build), TS.empty_plane(build)]
    for region in range(P.REGIONS):
        for index in range(P.SEG_CAP):
            for shape, hits in enumerate(layouts):
                cell = 16 + 2 * index * step + shape * step
                TS.place_region_segment(hits, build, region, cell,
                                        int(rng.integers(0, build.slopes)),
                                        int(rng.integers(3, 6)))
    return layouts


@pyuvm.test()
class test_window_latency_caps(WindowTest):
    """One frame per 32 cycles at both caps with the mode and sharing on.

    Frames alternate between two layouts of eight region segments per region, B's between A's
    and more than D_pos positions from them, so every union holds sixteen segments per region and the compactor keeps the eight
    new ones. Each kept inner segment matches its own middle and outer segments twice and the
    first entry of every row reaches the upper halo, so every frame has 16 tracks. Both
    neighbours' packets arrive exactly K = 12 cycles after the block's send cycle. The last beat
    of every frame packet must leave exactly L cycles after the frame's anchor.
    """

    SEED = 63
    FRAMES = 40

    async def body(self):
        build = self.build
        cfg = SP.tracking_config()
        rng = np.random.default_rng(self.SEED)
        layouts = alternating_layouts(build, rng)
        lists = [F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
                 for hits in layouts]
        assert all(len(kept) == P.SEG_CAP for frame in lists for kept in frame), \
            f"kept per region {[[len(k) for k in frame] for frame in lists]}"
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
        await self.setup_run(tables, window=RG.window_ctrl())
        await self.share_ctrl(SP.SHARE_ON)

        # Place each neighbour packet at the frame's own deadline
        frames = [layouts[index % 2] for index in range(self.FRAMES)]
        upper = []
        for hits in layouts:
            moved = np.zeros_like(hits)
            moved[..., :-BAND_SHIFT] = hits[..., BAND_SHIFT:]
            upper.append(moved)
        numbers, last = self.run.send(frames, start=self.bench.cycle + LEAD)
        timing = {released.frame: released for released in self.timing()}
        for index, number in enumerate(numbers):
            deadline = timing[number].send_cycle + SH.TOLERANCE
            for edge, planes in ((SH.LOWER, layouts), (SH.UPPER, upper)):
                beats = SP.band_packet(build, planes[(index + 1 + edge) % 2], number, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets = await self.check(frames=self.FRAMES)
        found = latencies(expected, packets)
        statuses = frame_statuses(packets)
        counts = sorted({statuses[n].track_count for n in numbers if n in statuses})
        kept = sorted({min(statuses[n].region_count) for n in numbers if n in statuses})
        self.logger.info(f"latency over {len(found)} frames: {sorted(set(found.values()))} "
                         f"(L = {S.LATENCY}), tracks per frame {counts}, fewest region segments "
                         f"found {kept}, unions {self.unions(packets, numbers)}")
        assert self.unions(packets, numbers) == self.FRAMES - 1
        assert counts == [P.TRACK_CAP], f"tracks per frame {counts}"
        assert kept[0] >= P.SEG_CAP, f"fewest region segments found {kept[0]}"
        assert set(found.values()) == {S.LATENCY}, f"latencies {sorted(set(found.values()))}"


@pyuvm.test()
class test_window_latency_worst(WorstCase):
    """The tightest frames of the sharing latency test with two-frame mode on.

    The run is the one of the sharing latency test: groups of a frame released 40 cycles after
    its anchor by a time-out close and one held 38 cycles by the release floor, both behind an
    input-loss gap, between ordinary frames at caps, with both neighbours' packets at the
    deadline. WINDOW_CTRL enables the mode, so every frame but those behind a gap forms a
    union. Every frame must leave at L with no late frame.
    """

    SEED = 84

    async def prepare(self):
        shapes, tables = await super().prepare()
        await set_window(self, RG.window_ctrl())
        return shapes, tables

    async def body(self):
        build = self.build
        shapes, _ = await self.prepare()
        planes, numbers, last = self.send_groups(shapes)

        # Place both neighbours' packets at each frame's deadline
        index_of = {number: index for index, number in enumerate(numbers)}
        for released in self.timing():
            index = index_of[released.frame]
            deadline = released.send_cycle + SH.TOLERANCE
            for edge, neighbour in ((SH.LOWER, planes[index]),
                                    (SH.UPPER, upper_neighbour(build, planes[index]))):
                beats = SP.band_packet(build, neighbour, released.frame, 1 - edge)
                self.ports.drive_packet(edge, beats, deadline)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets = await self.check()
        found = latencies(expected, packets)
        by_number = SP.status_by_frame(expected)
        statuses = frame_statuses(packets)
        for first in self.GROUPS:
            tight, held = (by_number[numbers[index]][0] for index in (first, first + 1))
            self.logger.info(f"group at frame {tight.frame:#x}: release - anchor "
                             f"{tight.release - tight.anchor}, then {held.release - held.anchor}, "
                             f"latencies {found.get(tight.frame)} and {found.get(held.frame)}")
            assert tight.release - tight.anchor == S.RELEASE_RESERVE, tight
            assert held.release - held.anchor == S.RELEASE_RESERVE - 2, held
        unions = sum(statuses[n].union_formed for n in numbers if n in statuses)
        counters = await self.bus.sector_counters()
        self.logger.info(f"LATE_FRAMES {counters['LATE_FRAMES']}, latencies "
                         f"{sorted(set(found.values()))} (L = {S.LATENCY}), unions {unions} of "
                         f"{len(numbers)} frames")
        assert unions == len(numbers) - 1 - 2 * len(self.GROUPS), f"{unions} unions"
        assert counters["LATE_FRAMES"] == 0, counters["LATE_FRAMES"]
        assert set(found.values()) == {S.LATENCY}, f"latencies {sorted(set(found.values()))}"


def group_layouts(build, rng, groups):
    """Planes of three track groups, one region segment per track and region.

    Cells are spread evenly over the sector. The first two groups take them in turn and the
    last group takes the highest, so its inner segments follow every other group's.
    """
    first, second, last = groups
    owners = []
    while len(owners) < first + second:
        for group, count in ((0, first), (1, second)):
            if owners.count(group) < count:
                owners.append(group)
    owners += [2] * last
    step = (build.wires - 16) // len(owners) & ~1
    planes = [TS.empty_plane(build) for _ in groups]
    for slot, group in enumerate(owners):
        for region in range(P.REGIONS):
            TS.place_region_segment(planes[group], build, region, 8 + step * slot,
                                    int(rng.integers(0, build.slopes)), int(rng.integers(6, 11)))
    return planes


@pyuvm.test()
class test_window_repeats_at_cap(WindowTest):
    """Repeats beside a frame at the 16-track cap, and a track over three frames reported once.

    Each round sends E, X, Y, Z, Z, Z: E is empty, X has three tracks of one road entry, Y four
    tracks of four entries (16 matches) and Z one track. The inner segments of X and Y
    interleave, so in Y's frame the three repeats of X come between Y's matches, and in Z's
    first frame Y's 16 repeats come ahead of Z's match. Repeats take no track place and set no
    overflow, so the frames report 0, 3, 16, 1, 0 and 0 tracks with no overflow, and Z's hits,
    present in three frames running, are reported in the first only. Two rounds run back to back.
    """

    SEED = 64
    ROUNDS = 2
    GROUPS = (3, 4, 1)
    WANT_TRACKS = [0, 3, 16, 1, 0, 0]

    async def body(self):
        build = self.build
        cfg = SP.tracking_config()
        rng = np.random.default_rng(self.SEED)
        x_plane, y_plane, z_plane = group_layouts(build, rng, self.GROUPS)
        lists = [F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
                 for hits in (x_plane, y_plane, z_plane)]
        for count, frame in zip(self.GROUPS, lists):
            assert all(len(kept) == count for kept in frame), \
                f"kept per region {[len(k) for k in frame]}, want {count}"
        y_links = [(i, (i + e) % 4, (i + 2 * e) % 4) for i in range(4) for e in range(4)]
        classes = [int(c) for c in rng.choice(P.CLASSES, 6, replace=False)]
        roads = link_rows(build, lists, [[(i, i, i) for i in range(3)], y_links, [(0, 0, 0)]],
                          classes)
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(rng, classes))
        await self.setup_run(tables, window=RG.window_ctrl())

        empty = TS.empty_plane(build)
        frames = [empty, x_plane, y_plane, z_plane, z_plane, z_plane] * self.ROUNDS
        before = await self.bus.sector_counters()
        numbers, last = self.run.send(frames, start=self.bench.cycle + LEAD)
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, packets, failure = await self.checked(frames=len(frames))
        after = await self.bus.sector_counters()
        statuses = frame_statuses(packets)
        got = [statuses[n].track_count for n in numbers]
        overflows = [(any(statuses[n].region_overflow), statuses[n].track_overflow)
                     for n in numbers]
        repeats = after["REPEATS"] - before["REPEATS"]
        z_row = (lists[2][0][0].position, lists[2][0][0].lo_axial >> 1)
        beats = CT.track_beats(packets)
        z_frames = [index for index, number in enumerate(numbers)
                    if any((R.unpack_track(b)["position"], R.unpack_track(b)["bin"]) == z_row
                           for b in beats.get(number, []))]
        self.logger.info(f"tracks per frame {got}, want {self.WANT_TRACKS * self.ROUNDS}; region "
                         f"and track overflow {overflows}; REPEATS +{repeats}; Z reported in "
                         f"frames {z_frames}")

        if failure is not None:
            raise failure

        # Repeats: X in Y's frame, Y in Z's first, Z in the two after, and Z again in round 2's E
        want_repeats = self.ROUNDS * (3 + 16 + 1 + 1) + (self.ROUNDS - 1)
        assert got == self.WANT_TRACKS * self.ROUNDS, f"tracks per frame {got}"
        assert not any(any(flags) for flags in overflows), f"overflow flags {overflows}"
        assert repeats == want_repeats, f"REPEATS +{repeats}, want {want_repeats}"
        assert z_frames == [3 + 6 * r for r in range(self.ROUNDS)], f"Z reported in {z_frames}"
