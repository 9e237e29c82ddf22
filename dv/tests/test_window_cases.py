"""Directed cases of two-frame hit windows at the ports."""

import copy

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import stream as S

import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS
from frame_runs import FrameRun
from fsy_env import OKAY
from scoreboard import Scoreboard, split_packets
from table_loader import TableLoader

BUILDS = ["large", "small"]

LEAD = 24
PERIOD = 32
MASK32 = 0xFFFFFFFF

# Window control register and its fields
WINDOW_CTRL = 0x058
TWO_FRAME_EN = 1 << 0
POS_TOL_SHIFT = 4
PHI_TOL_SHIFT = 8

# Sector counters of two-frame mode
UNION_FRAMES = 21
UNION_MISSES = 22
REPEATS = 23
WINDOW_COUNTERS = {"UNION_FRAMES": UNION_FRAMES, "UNION_MISSES": UNION_MISSES, "REPEATS": REPEATS}

UNION_BIT = 63
LOWER_COMPLETE_BIT = 61
REFINED_BIT = 63
DEAD_CREDIT = 0x01C
FULL_CREDIT = 6
PATTERN = 4
STRAIGHT = P.PHI_CENTER


def window_value(enable=True, pos_tol=1, phi_tol=2):
    return int(enable) * TWO_FRAME_EN | pos_tol << POS_TOL_SHIFT | phi_tol << PHI_TOL_SHIFT


WINDOW_ON = window_value()
WINDOW_OFF = 0


def plant(hits, build, region, position, phi=STRAIGHT, pattern=PATTERN, layers=None):
    """Plant a region segment whose axial cell is 2 x position."""
    return TS.place_region_segment(hits, build, region, 2 * position, pattern, phi, layers)


def plant_track(hits, build, positions, phis=(STRAIGHT,) * 3, layers=None):
    for region in range(P.REGIONS):
        plant(hits, build, region, positions[region], phis[region], layers=layers)
    return hits


def region_lists(build, hits):
    return F.run_frame(hits, F.Tables(build), SP.tracking_config(), tracking=False).region_lists


def segment_at(kept, position):
    found = [segment for segment in kept if segment.position == position]
    assert len(found) == 1, f"no single segment at position {position}: {[s.position for s in kept]}"
    return found[0]


def road_row(roads, segment, entries):
    """Write absolute-mode entries (middle low, length, outer low, length, class) into a row."""
    for index, (middle, middle_len, outer, outer_len, class_id) in enumerate(entries):
        roads[segment.position, segment.lo_axial >> 1, index] = F.encode_road(
            middle, middle_len, outer, outer_len, class_id)


def empty_roads(build):
    return np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)


def track_beat(build, segments, class_id, entry, coefs):
    """The track beat of an unrefined match of three given segments, fitted by the model."""
    inner, middle, outer = segments
    offsets = (inner.wire - build.wires // 2, inner.phi - P.PHI_CENTER,
               middle.wire - inner.wire, middle.phi - P.PHI_CENTER,
               outer.wire - inner.wire, outer.phi - P.PHI_CENTER)
    match = F.Match(offsets, class_id, inner.position, inner.lo_axial >> 1, entry)
    track = F.fit(match, coefs, np.zeros(P.CLASSES, dtype=bool))
    return R.pack_track(track)


def union_flags(frames):
    """Which frames must form a union, from (number, mode on, kept frame cleared before it).

    The kept frame is the last released frame; a reset or a discarded window clears it.
    """
    kept = None
    flags = []
    for number, mode, cleared in frames:
        if cleared:
            kept = None
        flags.append(bool(mode and kept is not None and (number - 1) & MASK32 == kept))
        kept = number
    return flags


def frame_packets(packets):
    """Received frame packets in order as (number, beat 0, beat 1, track beats)."""
    frames = []
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] != R.KIND_STATUS:
            continue
        frames.append((packet[0].data & MASK32, packet[0].data, packet[1].data,
                       [beat.data for beat in packet[R.TRACK_BEATS]]))
    return frames


def sent_packets(ports, edge):
    """Packets seen on one send port, by frame number, as (number, lane-OK bits)."""
    beats = [beat for _, beat in sorted(ports.sent[edge])]
    packets = {}
    for index in range(0, len(beats) - SH.BEATS + 1, SH.BEATS):
        number, _, lane_ok, _ = SH.parse_packet(beats[index:index + SH.BEATS])
        packets[number] = lane_ok
    return packets


class WindowTest(SP.ShareTest):
    """Frames with tracks that straddle or repeat across frames, checked with the model."""

    WATCHDOG = 40_000

    def start_window(self):
        self.start_share()
        self.window = WINDOW_OFF

    async def window_ctrl(self, value, settle=SP.CLEAR):
        cycle = await self.write_ok(WINDOW_CTRL, value)
        self.window = value
        self.logger.info(f"WINDOW_CTRL {value:#05x} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    async def write_near(self, trailer, lead, address, value):
        """Write a register `lead` cycles after a close; the response must reach the next frame."""
        await self.bench.wait_until(trailer + lead)
        cycle = await self.write_ok(address, value)
        assert trailer < cycle <= trailer + PERIOD - MB.APPLY_LEAD - 2, \
            f"write of {address:#x} answered in cycle {cycle}, the frame closed at {trailer}"
        return cycle

    async def repeated_events(self):
        """Load roads for EVENTS events of three tracks a region, each sent in two or three frames."""
        build = self.build
        planes = []
        for _ in range(self.EVENTS):
            event = TS.region_tracks(self.rng, build, (3, 3, 3))
            planes += [event] * int(self.rng.integers(2, 4))
        unions = [a | b for a, b in zip([TS.empty_plane(build)] + planes, planes)]
        classes = [int(c) for c in self.rng.choice(P.CLASSES, 4, replace=False)]
        roads = TS.design_roads(build, unions, SP.tracking_config(), [2] * len(unions), classes)
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(self.rng, classes))
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.window_ctrl(WINDOW_ON)
        return planes

    async def stream(self, planes, edit=None, entries=None, start=None):
        start = self.bench.cycle + LEAD if start is None else start
        numbers, last = self.run.send(planes, start=start, edit=edit, entries=entries)
        self.logger.info(f"frames {numbers[0]:#x} to {numbers[-1]:#x} sent, last beat in cycle {last}")
        await self.bench.wait_until(last + 1)
        await self.drain()
        return numbers

    async def read_window_counters(self):
        regs = self.bus.load_regs()
        return {name: await self.bus.read_ok(regs.sector_counter(k))
                for name, k in WINDOW_COUNTERS.items()}

    async def check_window(self, frames=None, unions=None, label="", **options):
        """Records, ports and registers, then status bit 63 and the window counters.

        unions, when given, is the union flag that every received frame packet must carry, in
        order, worked out from the frame numbers and the mode alone.
        """
        expected, packets = await self.check(frames=frames, label=label, **options)
        received = frame_packets(packets)
        problems = []

        # Check status bit 63 against the union rule
        flags = [bool(beat1 >> UNION_BIT & 1) for _, _, beat1, _ in received]
        self.logger.info(f"{label}union bits {[int(f) for f in flags]} on frames "
                         f"{[hex(n) for n, _, _, _ in received]}")
        if unions is not None and flags != list(unions):
            problems.append(f"{label}union bits {[int(f) for f in flags]}, the rule gives "
                            f"{[int(f) for f in unions]}")

        # Check the window counters against the register model
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                      build=self.build, ready=self.bench.ready_function())
        model = state.registers.sector_counters
        got = await self.read_window_counters()
        if len(model) <= REPEATS:
            problems.append(f"{label}the register model has {len(model)} sector counters, "
                            f"no REPEATS")
        else:
            want = {name: model[k] for name, k in WINDOW_COUNTERS.items()}
            self.logger.info(f"{label}window counters {got}, model {want}")
            if got != want:
                problems.append(f"{label}window counters {got}, the model says {want}")
            if unions is not None and want["UNION_FRAMES"] != sum(unions):
                problems.append(f"{label}the model counts {want['UNION_FRAMES']} unions, the rule "
                                f"gives {sum(unions)}")
        self.fail_on(problems)
        return expected, packets, received

    def place_packets(self, neighbours, numbers, offset=-8, lane_ok=None):
        """Good neighbour packets of both edges `offset` cycles from each frame's send cycle.

        neighbours holds the lower and upper neighbours' planes of each frame, and lane_ok maps
        (edge, frame index) to the lane-OK bits of a packet.
        """
        sends = {released.frame: released.send_cycle for released in self.timing()}
        lane_ok = lane_ok or {}
        for edge in SP.EDGES:
            planes = neighbours[edge]
            for index, number in enumerate(numbers):
                bits = lane_ok.get((edge, index), SH.ALL_LANES_OK)
                beats = SP.band_packet(self.build, planes[index], number, 1 - edge, bits)
                self.ports.drive_packet(edge, beats, sends[number] + offset)


def tracks_by_frame(received):
    return [len(tracks) for _, _, _, tracks in received]


# Review finding H1 and its mirror

def h1_layout(build, rng):
    """Frames, roads and expected track beats of the pick rule cases.

    Track A has inner 10, middle 27 and outer 40. In the first case a new track B (inner 16)
    puts its middle segment at 25, inside A's middle window 24..28 and below A's 27. In the
    mirror case B' (inner 14) has windows 26..30 and 39..43 that hold A's 27 and 40 below its
    own 29 and 42. Frames: empty, A, A+B, empty, empty, A, A+B', empty, empty.
    """
    a = plant_track(TS.empty_plane(build), build, (10, 27, 40), (STRAIGHT, 6, STRAIGHT))
    b = plant_track(TS.empty_plane(build), build, (16, 25, 46), (STRAIGHT, 12, STRAIGHT))
    mirror = plant_track(TS.empty_plane(build), build, (14, 29, 42), (STRAIGHT, 12, 10))
    empty = TS.empty_plane(build)
    planes = [empty, a, a | b, empty, empty, a, a | mirror, empty, empty]

    classes = [int(c) for c in rng.choice(P.CLASSES, 3, replace=False)]
    coefs = TS.random_coefficients(rng, classes)
    roads = empty_roads(build)
    first = region_lists(build, a | b)
    second = region_lists(build, a | mirror)
    road_row(roads, segment_at(first[0], 10), [(24, 5, 38, 5, classes[0])])
    road_row(roads, segment_at(first[0], 16), [(25, 1, 46, 1, classes[1])])
    road_row(roads, segment_at(second[0], 14), [(26, 5, 39, 5, classes[2])])
    tables = F.Tables(build, roads=roads, coefs=coefs)

    # Work out the beats of B and B' with their own segments and with A's
    own_b = [segment_at(first[r], p) for r, p in enumerate((16, 25, 46))]
    own_mirror = [segment_at(second[r], p) for r, p in enumerate((14, 29, 42))]
    taken = [own_mirror[0], segment_at(second[1], 27), segment_at(second[2], 40)]
    want = {2: track_beat(build, own_b, classes[1], 0, coefs),
            6: track_beat(build, own_mirror, classes[2], 0, coefs)}
    wrong = track_beat(build, taken, classes[2], 0, coefs)
    assert wrong != want[6], "B' fits the same with A's segments, so the case cannot tell them apart"
    return planes, tables, want


@pyuvm.test()
class test_window_pick_follows_inner(WindowTest):
    """A re-found track and a new track whose windows overlap (review finding H1 and mirror).

    In the union, A's inner segment is seen, so its row must take A's old middle segment and
    A is a repeat, while B's middle segment, lower in the same window, belongs to B alone. In
    the mirror case B' is new and must take its own segments above A's old ones. The frame
    after each pair re-finds both tracks and reports neither.
    """

    SEED = 81
    TRACKS = [0, 1, 1, 0, 0, 1, 1, 0, 0]

    async def body(self):
        self.start_window()
        planes, tables, want = h1_layout(self.build, self.rng)
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.window_ctrl(WINDOW_ON)
        numbers = await self.stream(planes)
        unions = union_flags([(n, True, False) for n in numbers])
        expected, _, received = await self.check_window(frames=len(planes), unions=unions)

        # Check the track records of the two cases
        counts = tracks_by_frame(received)
        self.logger.info(f"tracks per frame {counts}, expected {self.TRACKS}")
        problems = []
        if counts != self.TRACKS:
            problems.append(f"tracks per frame {counts}, want {self.TRACKS}")
        for index, beat in want.items():
            tracks = received[index][3]
            self.logger.info(f"frame {numbers[index]:#x}: track beats {[hex(t) for t in tracks]}, "
                             f"own segments give {beat:#018x}")
            if tracks != [beat]:
                problems.append(f"frame {numbers[index]:#x}: track beats "
                                f"{[hex(t) for t in tracks]}, the new track with its own "
                                f"segments is {beat:#018x}")
        self.fail_on(problems)


# Review finding H3

def floor_timing(plan, first, short=6, last_beat=8):
    """Close frame `first` on a time-out and hold the next frame on the release floor.

    Lanes 2 to 5 of the frame stop `short` beats before their trailer, with their last beat
    `last_beat` cycles after the anchor, so the window closes when they time out. Lanes 0 and
    1 complete the next frame CADENCE_MIN cycles after the anchor, and lanes 2 to 5 skip it.
    """
    anchor = plan.frames[first][0].trailer_cycle
    for lane in range(2, P.LANES):
        cut = plan.frames[first][lane]
        keep = len(cut.beats) - short
        cut.truncate(keep)
        cut.gap_before(keep - 1, anchor + last_beat - cut.cycles[-1])
        plan.frames[first + 1][lane].silence()
    for lane in (0, 1):
        following = plan.frames[first + 1][lane]
        following.shift(anchor + S.CADENCE_MIN - following.trailer_cycle)


INNER_POSITIONS = (4, 10, 16, 22, 28, 34, 40, 46)
MIDDLE_DEAD = 30
OUTER_DEAD = 52


@pyuvm.test()
class test_window_floor_last_inner(WindowTest):
    """A re-found track on the eighth inner segment, releases 24 cycles apart (finding H3).

    Frame T holds eight inner segments, and only the row of the last one matches, through
    middle and outer segments made of dead wires. T closes on a time-out of lanes 2 to 5 and
    T+1, with the same inner hits, is released on the floor 24 cycles after T. T reports the
    track, and T+1 and the empty frame after it re-find it as repeats.
    """

    SEED = 82

    async def body(self):
        self.start_window()
        build = self.build
        inner = TS.empty_plane(build)
        for position in INNER_POSITIONS:
            plant(inner, build, 0, position)
        dead = TS.empty_plane(build)
        plant(dead, build, 1, MIDDLE_DEAD)
        plant(dead, build, 2, OUTER_DEAD)

        # Load the roads, the dead wires and the full credit
        lists = region_lists(build, inner)
        assert [s.position for s in lists[0]] == list(INNER_POSITIONS), lists[0]
        class_id = int(self.rng.integers(0, P.CLASSES))
        roads = empty_roads(build)
        road_row(roads, lists[0][-1], [(MIDDLE_DEAD, 1, OUTER_DEAD, 1, class_id)])
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(self.rng, [class_id]))
        await self.load_tables(tables, SP.ABSOLUTE)
        await SP.RecordedLoader(self).load_masks(1, dead=dead)
        await self.write_ok(DEAD_CREDIT, FULL_CREDIT)
        await self.ctrl(RG.MASK_SWAP)
        await self.window_ctrl(WINDOW_ON)

        # Send T and T+1 on the floor, then two empty frames
        start = self.bench.cycle + LEAD
        numbers, _ = self.run.send([inner, inner], start=start, edit=lambda plan: floor_timing(plan, 0))
        anchor = start + build.hit_beats + 1
        later = await self.stream([TS.empty_plane(build)] * 2, start=anchor + 2 * PERIOD)
        numbers += later
        released = {r.frame: r for r in self.timing()}
        gap = released[numbers[1]].release - released[numbers[0]].release
        self.logger.info(f"T released {released[numbers[0]].release - released[numbers[0]].anchor} "
                         f"cycles after its anchor, T+1 {gap} cycles after T")
        assert gap == S.RELEASE_FLOOR, f"T+1 released {gap} cycles after T"

        unions = union_flags([(n, True, False) for n in numbers])
        _, _, received = await self.check_window(frames=len(numbers), unions=unions)
        counts = tracks_by_frame(received)
        self.logger.info(f"tracks per frame {counts}")
        assert counts == [1, 0, 0, 0], f"tracks per frame {counts}, the track is reported once in T"


# Review finding H4

@pyuvm.test()
class test_window_share_lane_ok(WindowTest):
    """Lane-OK bits of a union on the send ports, and a degraded halo received (finding H4).

    With the mode on, lane 3 is zero-filled in frame 2 only, so frame 3's union lacks frame
    2's half of superlayer 3 and its packets must clear that lane-OK bit. With the mode off
    the same loss in frame 8 leaves frame 9's bit set. The lower neighbour's packet of frame
    4 has the lane-OK bit of superlayer 4 clear, so frame 4's lower halo is degraded.
    """

    SEED = 83
    FRAMES = 6
    LOST_LANE = 3
    LOST_FRAME = 2
    DEGRADED_FRAME = 4
    DEGRADED_SUPERLAYER = 4

    async def phase(self, event, first, window, loss):
        await self.window_ctrl(window)
        chosen = slice(first, first + self.FRAMES)

        def corrupt(plan):
            plan.frames[loss][self.LOST_LANE].bad_crc()

        start = self.bench.cycle + LEAD
        numbers, last = self.run.send(event.home[chosen], start=start, edit=corrupt)
        bits = SH.ALL_LANES_OK & ~(1 << (self.DEGRADED_SUPERLAYER - 2))
        self.place_packets((event.lower[chosen], event.upper[chosen]), numbers,
                           lane_ok={(SH.LOWER, self.DEGRADED_FRAME): bits})
        await self.bench.wait_until(last + 1)
        await self.drain()
        return numbers

    async def body(self):
        self.start_window()
        event = SP.CrossingFrames(self.build, self.rng, 2 * self.FRAMES)
        await self.load_tables(event.tables(self.rng, SP.tracking_config()), SP.RELATIVE)
        await self.share_ctrl(SP.SHARE_ON)
        on = await self.phase(event, 0, WINDOW_ON, self.LOST_FRAME)
        off = await self.phase(event, self.FRAMES, WINDOW_OFF, self.LOST_FRAME)
        unions = union_flags([(n, True, False) for n in on] + [(n, False, False) for n in off])
        _, _, received = await self.check_window(frames=2 * self.FRAMES, unions=unions)

        # Work out each frame's lane-OK bits from the lane codes and the union
        own = [SH.ALL_LANES_OK & ~(1 << (self.LOST_LANE - 2) if index % self.FRAMES == self.LOST_FRAME
                                   else 0) for index in range(2 * self.FRAMES)]
        want = {}
        for index, number in enumerate(on + off):
            want[number] = own[index] & own[index - 1] if unions[index] else own[index]
        problems = []
        for edge in SP.EDGES:
            got = sent_packets(self.ports, edge)
            self.logger.info(f"{SP.EDGE_NAMES[edge]} send port lane-OK bits "
                             f"{[(hex(n), got.get(n)) for n in on + off]}")
            for number, bits in want.items():
                if got.get(number) != bits:
                    problems.append(f"{SP.EDGE_NAMES[edge]} packet of frame {number:#x}: lane-OK "
                                    f"bits {got.get(number)}, want {bits:#x}")

        # Check the degraded lower halo of frame 4
        beat1 = received[self.DEGRADED_FRAME][2]
        if beat1 >> LOWER_COMPLETE_BIT & 1:
            problems.append(f"frame {on[self.DEGRADED_FRAME]:#x}: lower halo complete with a "
                            f"lane-OK bit clear")
        self.fail_on(problems)


# A new track on the previous frame's segments

@pyuvm.test()
class test_window_new_track_suppressed(WindowTest):
    """A new track within the tolerances of every segment that the frame before marked.

    Track A (inner 10, middle 26, outer 42) is reported in F-1. In F a new track N at 11, 25
    and 43 joins it, one position from each of A's segments. With the mode off F reports
    both; with the mode on both are repeats and F reports nothing, as the specification
    states for such a track.
    """

    SEED = 84

    async def body(self):
        self.start_window()
        build = self.build
        a = plant_track(TS.empty_plane(build), build, (10, 26, 42))
        new = plant_track(TS.empty_plane(build), build, (11, 25, 43))
        both = region_lists(build, a | new)
        classes = [int(c) for c in self.rng.choice(P.CLASSES, 2, replace=False)]
        roads = empty_roads(build)
        road_row(roads, segment_at(both[0], 10), [(26, 1, 42, 1, classes[0])])
        road_row(roads, segment_at(both[0], 11), [(25, 1, 43, 1, classes[1])])
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(self.rng, classes))
        await self.load_tables(tables, SP.ABSOLUTE)
        empty = TS.empty_plane(build)

        off = await self.stream([empty, a, a | new, empty])
        await self.window_ctrl(WINDOW_ON)
        on = await self.stream([empty, a, a | new, empty])
        unions = union_flags([(n, False, False) for n in off] + [(n, True, False) for n in on])
        _, _, received = await self.check_window(frames=len(off) + len(on), unions=unions)
        counts = tracks_by_frame(received)
        self.logger.info(f"tracks per frame, mode off then on: {counts}")
        assert counts == [0, 1, 2, 0, 0, 1, 0, 0], f"tracks per frame {counts}"


# Frames without a union

@pyuvm.test()
class test_window_no_union(WindowTest):
    """Unions across the wrap of the frame number, and none after a gap, a restart or a repeat.

    With the mode on, frames 0xFFFFFFFD to 1 form unions (the first has no kept frame), frame
    3 follows an input-loss gap, frame 1 then restarts the count and frame 2 is sent twice.
    With the mode off nothing is counted. Status bit 63 must be set on exactly the frames
    with a union, and UNION_FRAMES and UNION_MISSES must count them.
    """

    SEED = 85
    ON = ((0xFFFFFFFD, 5), (3, 2), (1, 2), (2, 2))
    OFF = ((4, 3),)

    async def body(self):
        self.start_window()
        build = self.build
        await self.window_ctrl(WINDOW_ON)
        numbers = []
        for mode, groups in ((True, self.ON), (False, self.OFF)):
            if not mode:
                await self.window_ctrl(WINDOW_OFF)
            for first, count in groups:
                self.run.number = first
                planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(count)]
                numbers += [(n, mode, False) for n in await self.stream(planes)]
        unions = union_flags(numbers)
        self.logger.info(f"frames {[hex(n) for n, _, _ in numbers]}, unions {unions}")
        await self.check_window(frames=len(numbers), unions=unions)


# Register changes in flight

def moving_track(build, frames):
    """One track that moves one position per frame in every region, and rows for it."""
    planes = []
    roads = empty_roads(build)
    for index in range(frames):
        positions = (4 + index, 20 + index, 36 + index)
        hits = plant_track(TS.empty_plane(build), build, positions)
        planes.append(hits)
        inner = region_lists(build, hits)[0][0]
        road_row(roads, inner, [(19 + index, 3, 35 + index, 3, index % 4)])
    return planes, roads


@pyuvm.test()
class test_window_ctrl_in_flight(WindowTest):
    """WINDOW_CTRL written while frames stream, each write answered between two closes.

    A track moves one position a frame, so the tolerances decide whether its segments are
    old and seen. The value changes after frames 3, 6, 9 and 12, to off, to zero tolerances,
    to the widest tolerances and back. Each frame must use the value in force at its release.
    """

    SEED = 86
    FRAMES = 16
    CHANGES = ((3, WINDOW_OFF), (6, window_value(True, 0, 0)), (9, window_value(True, 3, 3)),
               (12, WINDOW_ON))

    async def body(self):
        self.start_window()
        build = self.build
        planes, roads = moving_track(build, self.FRAMES)
        coefs = TS.random_coefficients(self.rng, range(4))
        await self.load_tables(F.Tables(build, roads=roads, coefs=coefs), SP.ABSOLUTE)
        await self.window_ctrl(WINDOW_ON)

        start = self.bench.cycle + LEAD
        numbers, last = self.run.send(planes, start=start)
        trailers = [last - PERIOD * (self.FRAMES - 1 - index) for index in range(self.FRAMES)]
        for index, value in self.CHANGES:
            cycle = await self.write_near(trailers[index], 10, WINDOW_CTRL, value)
            self.logger.info(f"WINDOW_CTRL {value:#05x} answered in cycle {cycle}, frame {index} "
                             f"closed at {trailers[index]}")
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Work out each frame's snapshot from the writes
        modes = []
        value = WINDOW_ON
        for index in range(self.FRAMES):
            for change, new in self.CHANGES:
                if index == change + 1:
                    value = new
            modes.append(bool(value & TWO_FRAME_EN))
        unions = union_flags([(n, mode, False) for n, mode in zip(numbers, modes)])
        await self.check_window(frames=self.FRAMES, unions=unions)


# Masks, zero-filled lanes and refinement under a union

def split_segment(build, superlayer, cell, layers):
    hits = TS.empty_plane(build)
    table = build.default_shift_table()
    TS.plant_wires(hits, superlayer, TS.pattern_wires(table, cell, PATTERN), layers)
    return hits


@pyuvm.test()
class test_window_mask_swap(WindowTest):
    """A mask swap between F-1 and F: F's hot mask removes a hit that came in F-1.

    A segment of superlayer 1 has layers 0 and 1 in F-1 and layers 2 and 3 in F, so only the
    union reaches the minimum of 4. Bank 1 marks F-1's layer-0 wire hot, and MASK_SWAP is
    answered between F-1's close and F's, so F runs on bank 1 and loses the segment, while the
    same pair on bank 0 before it finds it.
    """

    SEED = 87
    SUPERLAYER = 1
    CELL = 40

    async def body(self):
        self.start_window()
        build = self.build
        early = split_segment(build, self.SUPERLAYER, self.CELL, (0, 1))
        late = split_segment(build, self.SUPERLAYER, self.CELL, (2, 3))
        hot = TS.empty_plane(build)
        hot[self.SUPERLAYER, 0] = early[self.SUPERLAYER, 0]
        await self.wait_init()
        await SP.RecordedLoader(self).load_masks(1, hot=hot)
        await self.window_ctrl(WINDOW_ON)
        empty = TS.empty_plane(build)

        # Send the pair on bank 0, then again with the swap between its frames
        control = await self.stream([empty, early, late])
        start = self.bench.cycle + LEAD
        numbers, last = self.run.send([empty, early, late], start=start)
        await self.write_near(last - PERIOD, 10, self.regs.CTRL, RG.MASK_SWAP)
        await self.bench.wait_until(last + 1)
        await self.drain()
        await TableLoader(self).wait_swap_done(RG.MASK_SWAP_PENDING)
        self.schedule.swap_done("mask")

        frames = control + numbers
        unions = union_flags([(n, True, False) for n in frames])
        _, _, received = await self.check_window(frames=len(frames), unions=unions)
        counts = [R.Status.unpack(beat0, beat1).sl_count[self.SUPERLAYER]
                  for _, beat0, beat1, _ in received]
        banks = [R.Status.unpack(beat0, beat1).mask_bank for _, beat0, beat1, _ in received]
        self.logger.info(f"superlayer {self.SUPERLAYER} segments per frame {counts}, mask banks "
                         f"{banks}")
        assert counts[2] == 1 and counts[5] == 0, f"segments per frame {counts}"
        assert banks == [0, 0, 0, 0, 0, 1], f"mask banks {banks}"


@pyuvm.test()
class test_window_zero_filled_lanes(WindowTest):
    """A lane zero-filled in F-1 or in F adds nothing of that frame to the union.

    A segment of superlayer 2 has layers 0 to 2 in F-1 and 3 to 5 in F. The pair is sent four
    times: whole, with lane 2 lost in F-1, with lane 2 lost in F, and once more with the whole
    segment in F-1 and lane 2 lost in F. F finds the segment in the first and last pair only,
    and keeps its own lane codes.
    """

    SEED = 88
    LANE = 2
    CELL = 60
    # (F-1 layers, lane lost in F-1, lane lost in F, segments found in F)
    PAIRS = (((0, 1, 2), False, False, 1), ((0, 1, 2), True, False, 0),
             ((0, 1, 2), False, True, 0), (tuple(range(P.LAYERS)), False, True, 1))

    async def body(self):
        self.start_window()
        build = self.build
        await self.window_ctrl(WINDOW_ON)
        empty = TS.empty_plane(build)
        planes = []
        losses = []
        for layers, lost_before, lost_after, _ in self.PAIRS:
            base = len(planes)
            planes += [split_segment(build, self.LANE, self.CELL, layers),
                       split_segment(build, self.LANE, self.CELL, (3, 4, 5)), empty]
            losses += [base] * lost_before + [base + 1] * lost_after

        def corrupt(plan):
            for index in losses:
                plan.frames[index][self.LANE].bad_crc()

        numbers = await self.stream(planes, edit=corrupt)
        unions = union_flags([(n, True, False) for n in numbers])
        _, _, received = await self.check_window(frames=len(numbers), unions=unions)
        problems = []
        for pair, (_, _, lost_after, found) in enumerate(self.PAIRS):
            status = R.Status.unpack(received[3 * pair + 1][1], received[3 * pair + 1][2])
            code = R.LANE_CRC if lost_after else R.LANE_OK
            self.logger.info(f"pair {pair}: superlayer {self.LANE} segments {status.sl_count[self.LANE]}, "
                             f"lane code {status.lane_code[self.LANE]}")
            if status.sl_count[self.LANE] != found or status.lane_code[self.LANE] != code:
                problems.append(f"pair {pair}: {status.sl_count[self.LANE]} segments and lane code "
                                f"{status.lane_code[self.LANE]}, want {found} and {code}")
        self.fail_on(problems)


@pyuvm.test()
class test_window_refine_old_hits(WindowTest):
    """Refinement on, with hits of F-1 in the segments of a track that F finds.

    Every superlayer of track 1 has layers 0 to 2 in F-1 and 3 to 5 in F, each hit with a time
    entry in its own frame, so F refines every segment from its own layers 3 to 5 and the
    track beat sets bit 63. Track 2 is the same except that superlayer 5 has all its hits in
    F-1, which leaves that segment without an entry in F and clears bit 63.
    """

    SEED = 89
    TRACKS = (((10, 26, 42), False), ((14, 30, 46), True))

    def entries(self, hits):
        lists = []
        for lane in range(P.LANES):
            layer, wire = np.nonzero(hits[lane])
            lists.append([LN.entry_word(int(l), int(w), int(self.rng.integers(0, 16)))
                          for l, w in zip(layer, wire)][:LN.ENTRY_PLACES])
        return lists

    async def body(self):
        self.start_window()
        build = self.build
        planes = []
        roads = empty_roads(build)
        classes = [int(c) for c in self.rng.choice(P.CLASSES, 2, replace=False)]
        for index, (positions, old_stereo) in enumerate(self.TRACKS):
            before = plant_track(TS.empty_plane(build), build, positions, layers=(0, 1, 2))
            after = plant_track(TS.empty_plane(build), build, positions, layers=(3, 4, 5))
            if old_stereo:
                before[5] = plant_track(TS.empty_plane(build), build, positions)[5]
                after[5] = False
            inner = region_lists(build, before | after)[0][0]
            road_row(roads, inner, [(positions[1], 1, positions[2], 1, classes[index])])
            planes += [before, after, TS.empty_plane(build)]
        tables = F.Tables(build, roads=roads, coefs=TS.random_coefficients(self.rng, classes))
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.write_ok(RG.DRIFT_CTRL, RG.TIME_EN | RG.REFINE_EN)
        await self.window_ctrl(WINDOW_ON)

        numbers = await self.stream(planes, entries=[self.entries(hits) for hits in planes])
        unions = union_flags([(n, True, False) for n in numbers])
        _, _, received = await self.check_window(frames=len(numbers), unions=unions)
        counts = tracks_by_frame(received)
        refined = [[bool(t >> REFINED_BIT & 1) for t in tracks] for _, _, _, tracks in received]
        self.logger.info(f"tracks per frame {counts}, refined bits {refined}")
        assert counts == [0, 1, 0, 0, 1, 0], f"tracks per frame {counts}"
        assert refined[1] == [True] and refined[4] == [False], f"refined bits {refined}"


# Spy capture of a union

@pyuvm.test()
class test_window_spy_union(WindowTest):
    """The spy buffer's raw hit rows of a frame with a union hold the union of both frames.

    The request is answered after F-1's close, so it reaches F. Every hit row of every lane
    must equal the OR of the two frames' hit beats, and the captured status must set bit 63.
    """

    SEED = 90

    async def body(self):
        self.start_window()
        build = self.build
        await self.wait_init()
        await self.window_ctrl(WINDOW_ON)
        await self.ctrl(RG.SPY_ARM)
        planes = [TS.region_tracks(self.rng, build, (3, 3, 3)) for _ in range(3)]
        start = self.bench.cycle + LEAD
        numbers, last = self.run.send(planes, start=start)
        await self.write_near(last - 2 * PERIOD, 10, self.regs.CTRL, RG.SPY_REQUEST)
        await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        rows = await self.spy.hit_beats()
        status = await self.spy.status_beats()
        await self.bench.wait_until(last + 1)
        await self.drain()
        unions = union_flags([(n, True, False) for n in numbers])
        await self.check_window(frames=len(numbers), unions=unions)

        # Compare the capture with the union of the test's own planes
        union = planes[0] | planes[1]
        problems = []
        if frozen != numbers[1]:
            problems.append(f"SPY_FRAME {frozen:#x}, the request reached {numbers[1]:#x}")
        for lane in range(P.LANES):
            want = LN.plane_to_beats(union[lane])
            if rows[lane] != want:
                wrong = [row for row, (a, b) in enumerate(zip(rows[lane], want)) if a != b]
                problems.append(f"lane {lane}: spy hit rows {wrong[:6]} differ from the union")
        if not status[1] >> UNION_BIT & 1:
            problems.append(f"spy status beat 1 {status[1]:#018x} has bit 63 clear")
        self.logger.info(f"spy frozen on {frozen:#x}, {len(problems)} differences from the union")
        self.fail_on(problems)


# Reset in mid-traffic

@pyuvm.test()
class test_window_reset_mid_traffic(WindowTest):
    """A reset in the middle of frame k with the mode on, and a WINDOW_CTRL write across it.

    The write is presented while the block is in reset and must be accepted in the first
    cycle after. The first window after the reset has CRC errors on every lane and is
    discarded, and the frames after it continue the numbers from frame k, so neither the reset
    nor the discarded window may leave a kept frame: the first of them has no union.
    """

    SEED = 91
    BEFORE = 8
    AFTER = 5

    async def body(self):
        self.start_window()
        bench = self.bench
        build = self.build
        await self.window_ctrl(WINDOW_ON)

        # Plan the reset in the hit beats of frame k
        planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(self.BEFORE)]
        start = bench.cycle + LEAD
        plan = {}
        numbers, _ = self.run.send(planes, start=start,
                                   edit=lambda schedule: plan.setdefault("frames", schedule.frames))
        reset_at = plan["frames"][-1][0].cycles[4]
        out = bench.plan_reset(reset_at, 5)
        self.logger.info(f"reset from cycle {reset_at} to {out - 2}, out of reset at {out}")

        # Drop the beats of frame k from the reset on, so that the lanes are free for the next frames
        for cycle in [cycle for cycle in bench.schedule if cycle >= reset_at]:
            del bench.schedule[cycle]

        # Send a frame of CRC errors from the first cycle out of reset, then frames from k on
        before_lanes = [list(items) for items in self.run.lanes]
        before_schedule = self.schedule
        self.run = FrameRun(self, numbers[-1] - 1)
        self.schedule = MB.Schedule(build, init_done=False)
        self.events = []

        def all_crc(schedule):
            for lane_frame in schedule.frames[0]:
                lane_frame.bad_crc()

        after_planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(self.AFTER + 1)]
        after, last = self.run.send(after_planes, start=out, edit=all_crc)

        accepted, response = await bench.write_across_reset(WINDOW_CTRL, WINDOW_ON)
        self.logger.info(f"WINDOW_CTRL write presented in reset accepted in cycle {accepted}, "
                         f"response {response}")
        await bench.wait_cycles(2)
        self.bus.master.write_if.b_channel.clear()
        assert accepted == out, f"write accepted in cycle {accepted}, first cycle out of reset is {out}"
        assert response is not None and response[1] == OKAY, f"write response {response}"
        self.schedule.write(response[0], WINDOW_CTRL, WINDOW_ON)
        self.events.append(RP.write(response[0], WINDOW_CTRL, WINDOW_ON))
        await bench.wait_until(last + 1)
        await self.drain()

        # Check the frames out before the reset
        board = Scoreboard(build, self.logger)
        lanes = [[item for item in items if item[0] < reset_at] for items in before_lanes]
        early = self.expect(lanes, SH.ShareInput(), before_schedule)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        for index in missing:
            released = early.frames[index][0]
            assert released.anchor + S.LATENCY >= reset_at - 20, \
                f"frame {released.frame:#x} due well before the reset is missing"
        board.assert_clean()
        flags = [bool(data[2] >> UNION_BIT & 1) for data in frame_packets(packets)]
        self.logger.info(f"before reset: {len(delivered)} frames delivered, union bits {flags}")
        assert flags == union_flags([(n, True, False) for n in numbers])[:len(flags)], flags

        # Check the fresh block after it
        unions = union_flags([(n, True, index == 0) for index, n in enumerate(after[1:])])
        expected, _, _ = await self.check_window(
            unions=unions, lanes=self.run.lanes, beats=[b for b in bench.beats if b.cycle >= out],
            start=out, label="after reset: ")
        discarded = expected.stats["sector"]["discarded"]
        assert discarded == 1, f"the model discards {discarded} windows after the reset"


# The REPEATS counter

@pyuvm.test()
class test_window_repeats_counter(WindowTest):
    """REPEATS, UNION_FRAMES and UNION_MISSES over frames whose tracks last two or three frames.

    Each event of three tracks a region is sent in two or three consecutive frames, so its
    tracks are reported once and repeated after that. The counters must equal the model's.
    """

    SEED = 92
    EVENTS = 6

    async def body(self):
        self.start_window()
        build = self.build
        planes = await self.repeated_events()

        numbers = await self.stream(planes)
        flags = union_flags([(n, True, False) for n in numbers])
        expected, _, received = await self.check_window(frames=len(numbers), unions=flags)
        self.logger.info(f"tracks per frame {tracks_by_frame(received)}")
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                      build=build, ready=self.bench.ready_function())
        repeats = state.registers.sector_counters[REPEATS]
        assert repeats > 0, "the model counts no repeats, so the stimulus does not test REPEATS"


# A frame that the output FIFO drops

FIFO_FRAMES = 64
HOLD_MARGIN = 8


def describe_stream(packets):
    """Packets in order as frame numbers and gap ranges."""
    out = []
    for packet in packets:
        kind = R.split_tuser(packet[0].user)[0]
        if kind == R.KIND_STATUS:
            out.append(f"frame {packet[0].data & MASK32:#x}")
        else:
            first, last = R.unpack_gap(packet[0].data)
            merged = " merged" if packet[0].user >> 2 & 1 else ""
            out.append(f"gap{kind}{merged} {first:#x}..{last:#x}")
    return out


@pyuvm.test()
class test_window_fifo_drop(WindowTest):
    """Frame F-1 dropped by the output FIFO still marks its track for F and F+1.

    With the mode on and TREADY low, 64 empty frames fill the FIFO, so F-1, which holds track
    A, is dropped. TREADY rises a few cycles after F-1 is offered, so F is accepted. F holds A
    again and a new track B, and F+1 holds A. A is a repeat in F and F+1 and is reported in
    no frame, B is reported in F and repeated in F+1, and one FIFO gap record names F-1
    alone, between F-2 and F.
    """

    SEED = 93
    WATCHDOG = 60_000
    A = (10, 26, 42)
    B = (18, 34, 50)
    REPEATS_BY_FRAME = (0, 1, 2)

    async def body(self):
        self.start_window()
        bench = self.bench
        build = self.build

        # Load one row for each track
        a = plant_track(TS.empty_plane(build), build, self.A)
        b = plant_track(TS.empty_plane(build), build, self.B)
        both = region_lists(build, a | b)
        classes = [int(c) for c in self.rng.choice(P.CLASSES, 2, replace=False)]
        coefs = TS.random_coefficients(self.rng, classes)
        roads = empty_roads(build)
        for track, class_id in zip((self.A, self.B), classes):
            road_row(roads, segment_at(both[0], track[0]), [(track[1], 1, track[2], 1, class_id)])
        await self.load_tables(F.Tables(build, roads=roads, coefs=coefs), SP.ABSOLUTE)
        await self.window_ctrl(WINDOW_ON)
        beats = [track_beat(build, [segment_at(both[r], p) for r, p in enumerate(track)],
                             class_id, 0, coefs)
                 for track, class_id in zip((self.A, self.B), classes)]
        self.logger.info(f"track A beat {beats[0]:#018x}, track B beat {beats[1]:#018x}")

        # Send the filling frames, then F-1, F and F+1
        empty = TS.empty_plane(build)
        planes = [empty] * FIFO_FRAMES + [a, a | b, a]
        hold_start = bench.cycle
        numbers, last = self.run.send(planes, start=hold_start + LEAD)
        dropped, following = numbers[FIFO_FRAMES], numbers[FIFO_FRAMES + 1]

        # Raise TREADY a few cycles after the model drops F-1
        frames, _ = S.run_lanes(self.run.lanes, build, None, copy.deepcopy(self.schedule),
                                time_en=self.schedule.time_en, share=SH.ShareInput())
        held = O.play_output(frames, lambda cycle: cycle < hold_start)
        offered = {packet.frame: packet.offered for packet in held.dropped}
        assert dropped in offered, "the model keeps F-1 with TREADY held low"
        hold_end = offered[dropped] + HOLD_MARGIN
        fifo = O.play_output(frames, lambda cycle: not hold_start <= cycle < hold_end)
        entries = {packet.frame: packet.offered for packet in fifo.sent
                   if packet.kind == R.KIND_STATUS}
        lost = [packet.frame for packet in fifo.dropped]
        assert lost == [dropped], f"the model drops {[hex(n) for n in lost]}, not F-1 alone"
        assert entries[following] > hold_end, "F is offered before TREADY rises"
        bench.set_ready("windows", [(hold_start, hold_end)])
        self.logger.info(f"frames {numbers[0]:#x} to {numbers[-1]:#x} sent, F-1 is {dropped:#x} "
                         f"offered in cycle {offered[dropped]}, TREADY low from {hold_start} to "
                         f"{hold_end}, F offered in cycle {entries[following]}")

        await bench.wait_until(max(last, hold_end) + 1)
        await self.drain()

        # Check every record, gap record and register against the model
        expected, packets = await self.check(drops=True)
        received = frame_packets(packets)
        model = {released.frame: result for released, _, result in expected.frames}
        problems = []

        # Check the model's track of F-1 and repeats of F-1, F and F+1
        tail = [model[n] for n in numbers[FIFO_FRAMES:]]
        model_tracks = [R.pack_track(t) for t in tail[0].tracks]
        repeats = tuple(result.repeats for result in tail)
        self.logger.info(f"model: F-1 tracks {[hex(t) for t in model_tracks]}, repeats of F-1, F "
                         f"and F+1 {repeats}, {expected.counters['fifo_dropped']} dropped")
        if model_tracks != [beats[0]]:
            problems.append(f"the model's F-1 tracks {[hex(t) for t in model_tracks]}, not track A")
        if repeats != self.REPEATS_BY_FRAME:
            problems.append(f"the model repeats {repeats} in F-1, F and F+1, "
                            f"want {self.REPEATS_BY_FRAME}")

        # Check the stream around the drop
        stream = describe_stream(packets)
        self.logger.info(f"stream around the drop: {stream[FIFO_FRAMES - 2:]}")
        want = [f"frame {numbers[FIFO_FRAMES - 1]:#x}",
                f"gap{R.KIND_GAP_FIFO} {dropped:#x}..{dropped:#x}",
                f"frame {following:#x}", f"frame {numbers[-1]:#x}"]
        if stream[FIFO_FRAMES - 1:] != want:
            problems.append(f"stream ends {stream[FIFO_FRAMES - 1:]}, want {want}")
        if [n for n, _, _, _ in received] != numbers[:FIFO_FRAMES] + numbers[FIFO_FRAMES + 1:]:
            problems.append("frame packets received are not every frame but F-1")

        # Check the union bits and the track records of F and F+1
        rule = union_flags([(n, True, False) for n in numbers])
        flags = [bool(beat1 >> UNION_BIT & 1) for _, _, beat1, _ in received]
        kept_rule = rule[:FIFO_FRAMES] + rule[FIFO_FRAMES + 1:]
        if flags != kept_rule:
            problems.append(f"union bits {[int(f) for f in flags]}, the rule gives "
                            f"{[int(f) for f in kept_rule]}")
        if len(flags) > FIFO_FRAMES and not flags[FIFO_FRAMES]:
            problems.append(f"frame F {following:#x}: status beat 1 bit 63 clear")
        counts = tracks_by_frame(received)
        tracks = {n: t for n, _, _, t in received}
        self.logger.info(f"union bits of F and F+1 {[int(f) for f in flags[FIFO_FRAMES:]]}, tracks of F "
                         f"{[hex(t) for t in tracks.get(following, [])]}, of F+1 "
                         f"{[hex(t) for t in tracks.get(numbers[-1], [])]}")
        if counts != [0] * FIFO_FRAMES + [1, 0]:
            problems.append(f"tracks per frame {counts[FIFO_FRAMES - 2:]} at the end, "
                            f"want [0, 0, 1, 0]")
        if tracks.get(following) != [beats[1]]:
            problems.append(f"frame F {following:#x}: track beats "
                            f"{[hex(t) for t in tracks.get(following, [])]}, want track B "
                            f"{beats[1]:#018x}")
        if any(beats[0] in t for t in tracks.values()):
            problems.append("track A is reported although F-1 marked it")

        # Check the counters against the rule
        counters = await self.bus.sector_counters()
        window = {name: counters[name] for name in WINDOW_COUNTERS}
        want = {"UNION_FRAMES": sum(rule), "UNION_MISSES": len(rule) - sum(rule),
                "REPEATS": sum(self.REPEATS_BY_FRAME)}
        self.logger.info(f"window counters {window}, FIFO_DROPPED {counters['FIFO_DROPPED']}, "
                         f"the rule gives {want} and 1")
        if window != want:
            problems.append(f"window counters {window}, the rule gives {want}")
        if counters["FIFO_DROPPED"] != 1:
            problems.append(f"FIFO_DROPPED is {counters['FIFO_DROPPED']}, F-1 alone was dropped")
        self.fail_on(problems)
