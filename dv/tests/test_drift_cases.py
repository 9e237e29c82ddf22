"""Directed cases of drift-time refinement at the ports."""

import copy

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import stream as S

import drift_stim as DS
import fsy_regs as RG
import track_stimulus as TS
from flows import check_lane_counters
from frame_runs import RunTest, statuses_by_frame, status_of
from fsy_env import OKAY
from scoreboard import Expected, Scoreboard, split_packets
from table_loader import TableLoader

BUILDS = ["large", "small"]

SLVERR = 2
DRIFT_ON = DS.TIME_EN | DS.REFINE_EN
# Keep headers and closes this far from a DRIFT_CTRL or swap response, so that every frame
# falls clearly on one side of the register rule
CLEAR = 16


def tracking_config():
    return dict(P.default_config(), track_on=True)


class RecordedLoader(TableLoader):
    """A table loader whose writes also go to the test's model schedule."""

    async def write(self, address, value):
        response, want = await self.test.write(address, int(value))
        assert response == want == OKAY, \
            f"table write to {address:#x} got {response}, the model says {want}"
        self.writes += 1


class DriftTest(RunTest):
    """Tracks from directed layouts with time entries, checked record by record with the model.

    Every register and table write goes to the model's bank schedule as well, which then gives
    each frame its registers and banks and each header its TIME_EN.
    """

    def start_drift(self):
        self.start_run()
        self.run = DS.DriftRun(self, int(self.rng.integers(0, 1 << 32)))
        self.schedule = MB.Schedule(self.build)
        self.track = 0
        self.tables = F.Tables(self.build)
        self.cfg = tracking_config()
        self.regs = self.bus.load_regs()

    async def write(self, address, value):
        """Write through the bus and the model; return (response, the model's response)."""
        response = await self.bus.write(address, value)
        want = self.schedule.write(self.bench.cycle, address, value)
        return response, want

    async def write_ok(self, address, value):
        response, want = await self.write(address, value)
        assert response == want == OKAY, \
            f"write of {value:#x} to {address:#x} got {response}, the model says {want}"
        return self.bench.cycle

    async def ctrl(self, bits=0):
        """Write CTRL with TRACK_EN as the test keeps it; return the response cycle."""
        return await self.write_ok(self.regs.CTRL, self.track | bits)

    async def drift_ctrl(self, value):
        cycle = await self.write_ok(DS.DRIFT_CTRL, value)
        self.logger.info(f"DRIFT_CTRL {value:#x} answered in cycle {cycle}")
        return cycle

    async def swap_done(self, pair):
        """Wait for the block's pending bit to clear, then complete the swap in the model."""
        bit = RG.TABLE_SWAP_PENDING if pair == "table" else RG.MASK_SWAP_PENDING
        await TableLoader(self).wait_swap_done(bit)
        self.schedule.swap_done(pair)
        return self.bench.cycle

    async def load_tracks(self, frames_lists, links, classes=None):
        """Roads of the links and sensitive coefficients into bank 1, swapped in with TRACK_EN."""
        classes = classes or [int(c) for c in self.rng.choice(P.CLASSES, 4, replace=False)]
        roads = DS.link_rows(self.build, frames_lists, links, classes)
        coefs = DS.sensitive_coefficients(self.rng, classes)
        self.tables = F.Tables(self.build, roads=roads, coefs=coefs)
        loader = RecordedLoader(self)
        await self.wait_init()
        await loader.load_tables(1, self.tables)
        # Leave the swap pending, since only the first frame's release completes it
        self.track = RG.TRACK_EN
        swap = await self.ctrl(RG.TABLE_SWAP)
        self.logger.info(f"{loader.writes} table words loaded into bank 1, swap answered in "
                         f"cycle {swap}")
        return swap

    def expect(self, lanes=None, schedule=None):
        """Model every driven beat under the recorded writes."""
        schedule = schedule or self.schedule
        frames, stats = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build,
                                    None, schedule, time_en=schedule.time_en)
        sent, counters = O.run_output(frames, self.bench.ready_function())
        self.logger.info(f"model: {len(frames)} frames released, "
                         f"{stats['sector']['discarded']} discarded")
        return Expected(frames, stats, sent, counters)

    def check(self, frames=None, lanes=None, beats=None, schedule=None, label=""):
        """Check the stream bit-exact and at the latency; return (expected, packets)."""
        board = Scoreboard(self.build, self.logger)
        expected = self.expect(lanes, schedule)
        packets, partial = split_packets(self.bench.beats if beats is None else beats)
        if partial:
            board.fail(f"{label}{len(partial)} beats left without TLAST")
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected, label=label)
        on_time = board.check_exact(packets, expected, label=label)
        board.assert_clean()
        if frames is not None:
            assert on_time >= frames, f"{on_time} frames left at the latency, want {frames}"
        return expected, packets

    def places(self, lanes, fill=None, count=None):
        """Entry places of every lane: the segments' entries, then noise up to `fill` places."""
        places = []
        for lane in range(P.LANES):
            own = DS.segment_entries(lanes[lane], self.rng, per_segment=2)
            if fill is not None and len(own) < fill:
                own += DS.noise_entries(self.hits, lane, self.rng, fill - len(own))
            places.append(own[:count or DS.ENTRY_PLACES])
        return places

    def timed(self, hits, places, count=None):
        return DS.TimedFrame(hits, places, list(count) if count is not None else [None] * P.LANES)

    async def read_spy_entries(self):
        return [[await self.bus.read_ok(DS.spy_entry_address(lane, j))
                 for j in range(DS.ENTRY_PLACES // 2)] for lane in range(P.LANES)]


def track_codes(expected):
    """Track beats of every frame by frame number, from the model."""
    return {released.frame: [R.pack_track(track) for track in result.tracks]
            for released, status, result in expected.frames}


def lane_codes(expected, number):
    return statuses_by_frame(expected)[number][0].lane_code


@pyuvm.test()
class test_time_header_bit_error(DriftTest):
    """A single-bit error in T, then one in its complement, on lane 2 with TIME_EN set.

    Old-format frames with flag bits 0x03 run first with TIME_EN clear. Then frames with two
    time beats follow. In one frame T is turned into 3 on lane 2, which would read the trailer
    and the next header as time beats, and in a later frame the complement is hit. A third
    frame on lane 5 carries T = 7 with a matching complement. Each such lane frame is lost
    (CRC code, the receiver hunts) and the lane's next frame is clean.
    """

    SEED = 31
    LANE = 2
    T_FRAME = 3
    COMPLEMENT_FRAME = 7
    SEVEN_FRAME = 5

    async def body(self):
        self.start_drift()
        self.hits, lists, lanes = DS.track_layout(self.build, self.rng, self.tables, self.cfg)
        await self.load_tracks([lists], [[(0, 0, 0)]])

        # Send old-format frames with flag bits set
        self.logger.info("four frames of the old format with flags 0x03 and TIME_EN clear")
        self.run.send_timed([DS.plain_frame(self.hits, 0x03) for _ in range(4)])
        await self.drain()

        # Corrupt T, its complement and a T of 7
        await self.drift_ctrl(DRIFT_ON)
        frames = [self.timed(self.hits, self.places(lanes, fill=8), [2] * P.LANES)
                  for _ in range(10)]
        frames[self.T_FRAME].flags[self.LANE] = DS.time_flags(2) ^ 1 << 0
        frames[self.COMPLEMENT_FRAME].flags[self.LANE] = DS.time_flags(2) ^ 1 << 5
        frames[self.SEVEN_FRAME].flags[5] = 7
        await self.bench.wait_cycles(CLEAR)
        numbers, _, _ = self.run.send_timed(frames)
        self.logger.info(f"frames {numbers[0]:#x} to {numbers[-1]:#x}, lane {self.LANE} T hit in "
                         f"{numbers[self.T_FRAME]:#x}, complement in "
                         f"{numbers[self.COMPLEMENT_FRAME]:#x}, lane 5 T = 7 in "
                         f"{numbers[self.SEVEN_FRAME]:#x}")
        await self.drain()

        expected, _ = self.check()

        # Check that the model loses exactly the hit lane frames
        for index, lane in ((self.T_FRAME, self.LANE), (self.COMPLEMENT_FRAME, self.LANE),
                            (self.SEVEN_FRAME, 5)):
            lost = lane_codes(expected, numbers[index])
            after = lane_codes(expected, numbers[index + 1])
            assert lost[lane] == R.LANE_CRC, f"model codes {lost} of frame {numbers[index]:#x}"
            assert after[lane] == R.LANE_OK, f"model codes {after} of frame {numbers[index + 1]:#x}"
        await check_lane_counters(self, expected)
        self.logger.info(f"lane counters equal the model's, lane {self.LANE} "
                         f"{expected.stats['lanes'][self.LANE]}")


@pyuvm.test()
class test_short_frame_after_long(DriftTest):
    """Frames with T = 2, 0 and 1 after frames with T = 6 in the same lane buffers.

    The long frames put entries for every hit of the inner axial segment at places 8 and
    up, and noise below. The short frames carry only noise on lane 0, so the segment's only
    entries are stale ones and it must stay unrefined. The other lanes time their own
    segments in every frame.
    """

    SEED = 32

    def long_frame(self, lanes):
        places = []
        for lane in range(P.LANES):
            stale = [DS.entry(layer, lanes[lane][0].wires[layer], int(self.rng.integers(1, 16)))
                     for layer in lanes[lane][0].timed_layers()]
            noise = DS.noise_entries(self.hits, lane, self.rng, 8)
            places.append(noise + stale + DS.noise_entries(self.hits, lane, self.rng,
                                                           16 - len(stale)))
        return self.timed(self.hits, places, [6] * P.LANES)

    def short_frame(self, lanes, count):
        places = []
        for lane in range(P.LANES):
            room = DS.PLACES_PER_BEAT * count
            own = [] if lane == 0 else DS.segment_entries(lanes[lane], self.rng, per_segment=2)
            noise = DS.noise_entries(self.hits, lane, self.rng, room)
            places.append((own + noise)[:room])
        return self.timed(self.hits, places, [count] * P.LANES)

    async def body(self):
        self.start_drift()
        self.hits, lists, lanes = DS.track_layout(self.build, self.rng, self.tables, self.cfg)
        await self.load_tracks([lists], [[(0, 0, 0)]])
        await self.drift_ctrl(DRIFT_ON)
        await self.bench.wait_cycles(CLEAR)

        # Alternate runs of long frames with runs of short ones
        frames, kinds = [], []
        for count in (2, 0, 1, 2):
            for _ in range(4):
                frames.append(self.long_frame(lanes))
                kinds.append(6)
            for _ in range(4):
                frames.append(self.short_frame(lanes, count))
                kinds.append(count)
        numbers, _, _ = self.run.send_timed(frames)
        self.logger.info(f"{len(frames)} frames, time beats {kinds}")
        await self.drain()

        expected, _ = self.check()

        # Check that the model leaves the segment unrefined in every short frame
        tracks = {released.frame: result.tracks for released, _, result in expected.frames}
        for number, kind in zip(numbers, kinds):
            assert len(tracks[number]) == 1, f"frame {number:#x}: {len(tracks[number])} tracks"
            refined = tracks[number][0].refined
            assert refined == (kind == 6), f"frame {number:#x} (T = {kind}): model refined {refined}"


@pyuvm.test()
class test_first_track_last_segments(DriftTest):
    """Track 0 links inner segment 0 with middle and outer segment 7 at both caps.

    Every region keeps 8 segments and each frame has 17 matches, so 16 tracks and the track
    overflow. Track 0's segments are written last by the refinement, so a fitter that does not
    wait takes the corrections that the slot held before. The same hits repeat with new drift
    bins in every frame, so every frame's corrections differ from the one before.
    """

    SEED = 33
    FRAMES = 10

    def capped_hits(self, tries=50):
        for _ in range(tries):
            hits = TS.region_tracks(self.rng, self.build, (10, 11, 12))
            lists, lanes = DS.frame_segments(hits, self.tables, self.cfg)
            if all(len(kept) == P.SEG_CAP for kept in lists):
                return hits, lists, lanes
        raise RuntimeError("no frame that fills every region list")

    async def body(self):
        self.start_drift()
        self.hits, lists, lanes = self.capped_hits()
        last = P.SEG_CAP - 1
        links = [(0, last, last)] + [(i, (i + e + 1) % P.SEG_CAP, (i + 2 * e + 1) % P.SEG_CAP)
                                     for i in range(P.SEG_CAP) for e in range(2)]
        await self.load_tracks([lists], [links])
        await self.drift_ctrl(DRIFT_ON)
        await self.bench.wait_cycles(CLEAR)

        # Send the same hits with new bins in every frame
        frames = []
        for _ in range(self.FRAMES):
            places = [DS.segment_entries(lanes[lane], self.rng, per_segment=3)[:DS.ENTRY_PLACES]
                      for lane in range(P.LANES)]
            frames.append(self.timed(self.hits, places, [DS.TIME_BEATS_MAX] * P.LANES))
        numbers, _, _ = self.run.send_timed(frames)
        await self.drain()

        expected, _ = self.check(frames=self.FRAMES)

        # Check that the model's track 0 changes from frame to frame
        first = [track_codes(expected)[number][0] for number in numbers]
        changed = sum(a != b for a, b in zip(first, first[1:]))
        statuses = [statuses_by_frame(expected)[number][0] for number in numbers]
        self.logger.info(f"track 0 beats {[hex(beat) for beat in first[:4]]}..., changed in "
                         f"{changed} of {self.FRAMES - 1} frame steps")
        assert all(s.track_count == P.TRACK_CAP and s.track_overflow for s in statuses)
        assert changed == self.FRAMES - 1, "the model's track 0 repeats between frames"


class EntryCase:
    """One frame of the entry corner cases, its label and the layer that must time lane 0."""

    def __init__(self, label, frame, layer):
        self.label, self.frame, self.layer = label, frame, layer


@pyuvm.test()
class test_entry_corners(DriftTest):
    """Entries that name no hit, duplicates, layers 6 and 7, wires past the edge and the edges.

    Each frame edits lane 0's entries for the inner axial segment and times the other lanes
    as usual. A frame with a CRC error in a time beat of lane 1, lane 4 late and lane 5
    skewed follows; its entry lists are read from the spy buffer and must be empty on those
    lanes, and the next frame must be clean.
    """

    SEED = 34

    def case_frames(self, lanes, edge_lanes):
        segment = lanes[0][0]
        wire = segment.wires
        cases = []

        def frame(lane0, hits=None, source=lanes):
            places = self.places(source)
            places[0] = lane0
            return self.timed(self.hits if hits is None else hits, places)

        def binned():
            return int(self.rng.integers(0, DS.DRIFT_BINS))

        # An entry for a layer whose hit is missing, then one for layer 3
        missing, missing_lanes = self.missing
        gap = missing_lanes[0][0].wires
        cases.append(EntryCase("layer 2 not hit", frame(
            [DS.entry(2, gap[2], binned()), DS.entry(3, gap[3], binned())], missing,
            missing_lanes), 3))

        # Invalid entry first, then two valid entries for one wire
        cases.append(EntryCase("duplicates", frame(
            [DS.entry(2, wire[2], 15, valid=False), DS.entry(2, wire[2], 3),
             DS.entry(2, wire[2], 12), DS.entry(3, wire[3], 7)]), 2))

        # Layers 6 and 7 on the wires of layers 2 and 3
        cases.append(EntryCase("layers 6 and 7", frame(
            [DS.entry(6, wire[2], 9), DS.entry(7, wire[3], 11), DS.entry(1, wire[1], 4),
             DS.entry(4, wire[4], 13)]), 1))

        # Wires of W or more on the small build; the large build's field holds no such wire
        if self.build.wires < 256:
            cases.append(EntryCase("wires past the edge", frame(
                [DS.entry(2, wire[2] + self.build.wires, 6),
                 DS.entry(3, wire[3] + self.build.wires, 8), DS.entry(5, wire[5], 2)]), 5))

        # Entries on the first and the last wire
        edge_hits, edge_segments = edge_lanes
        inner, outer = edge_segments[0][0], edge_segments[4][0]
        first_layer = next(l for l in DS.REFERENCE_ORDER if inner.hit_wire(l) == 0)
        last_layer = next(l for l in DS.REFERENCE_ORDER if outer.hit_wire(l) == self.build.wires - 1)
        places = self.places(edge_segments)
        places[0] = [DS.entry(first_layer, 0, 10)]
        places[4] = [DS.entry(last_layer, self.build.wires - 1, 14)]
        cases.append(EntryCase("first and last wire", self.timed(edge_hits, places), first_layer))
        return cases

    def broken_frame(self, lanes):
        places = self.places(lanes, fill=12)
        return self.timed(self.hits, places, [3] * P.LANES)

    async def body(self):
        self.start_drift()
        self.hits, lists, lanes = DS.track_layout(self.build, self.rng, self.tables, self.cfg)
        edge = DS.edge_layout(self.build, self.tables, self.cfg)
        missing = self.hits.copy()
        missing[0, 2, lanes[0][0].wires[2]] = False
        missing_lists, missing_lanes = DS.frame_segments(missing, self.tables, self.cfg)
        self.missing = (missing, missing_lanes)
        await self.load_tracks([lists, edge[1], missing_lists], [[(0, 0, 0)]] * 3)
        await self.drift_ctrl(DRIFT_ON)
        await self.bench.wait_cycles(CLEAR)

        # Send the corner cases between plain timed frames
        cases = self.case_frames(lanes, (edge[0], edge[2]))
        frames = []
        for case in cases:
            frames += [self.timed(self.hits, self.places(lanes)), case.frame]
        numbers, last, _ = self.run.send_timed(frames)
        case_numbers = numbers[1::2]
        self.logger.info("cases " + ", ".join(f"{c.label} in {n:#x}"
                                             for c, n in zip(cases, case_numbers)))
        await self.bench.wait_until(last + 2 * CLEAR)

        # Break three lanes of one frame, spying on it
        await self.ctrl(RG.SPY_ARM)
        await self.ctrl(RG.SPY_REQUEST)
        start = self.bench.cycle + 40

        def edit(plan):
            broken = plan.frames[0]
            broken[1].corrupt(1 + self.build.hit_beats + 1, 17)
            broken[4].shift(12)
            broken[5].shift(-12)

        broken, _, _ = self.run.send_timed([self.broken_frame(lanes)], start=start, edit=edit)
        clean, _, _ = self.run.send_timed([self.timed(self.hits, self.places(lanes))
                                           for _ in range(3)], start=start + 64)
        waited = await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        self.logger.info(f"spy frozen on frame {frozen:#x} after {waited} cycles, broken frame "
                         f"{broken[0]:#x}")
        entries = await self.read_spy_entries()
        await self.drain()

        expected, _ = self.check()
        for case, number in zip(cases, case_numbers):
            result = statuses_by_frame(expected)[number][1]
            timed = result.corrections[0][0][0]
            self.logger.info(f"{case.label}: model track {R.pack_track(result.tracks[0]):#018x}, "
                             f"lane 0 timed by layer {timed.layer}, c = {timed.value}")
            assert len(result.tracks) == 1, f"{case.label}: {len(result.tracks)} tracks"
            assert timed.layer == case.layer, f"{case.label}: the model times layer {timed.layer}"
        codes = lane_codes(expected, broken[0])
        self.logger.info(f"model lane codes of the broken frame {codes}")
        assert codes[1] == R.LANE_CRC and codes[4] == R.LANE_LATE and codes[5] == R.LANE_SKEWED, \
            f"the stimulus gives lane codes {codes}"
        assert all(c == R.LANE_OK for c in lane_codes(expected, clean[0])), \
            f"model codes of the frame after {lane_codes(expected, clean[0])}"
        assert frozen == broken[0], f"SPY_FRAME {frozen:#x}, the request reached {broken[0]:#x}"
        check_spy_entries(self, expected, frozen, entries)
        self.assert_no_problems()


def model_entry_lists(expected, number):
    """The model's six entry lists of a released frame."""
    for released, _, _ in expected.frames:
        if released.frame == number:
            return released.entries
    raise AssertionError(f"frame {number:#x} was not released by the model")


def check_spy_entries(test, expected, number, words):
    """Compare the spy entry words of every lane with the model's lists."""
    lists = model_entry_lists(expected, number)
    for lane in range(P.LANES):
        want = DS.spy_words(lists[lane])
        if words[lane] != want:
            test.problems.append(f"frame {number:#x} lane {lane}: spy entries "
                                 f"{[hex(w) for w in words[lane]]}, model {[hex(w) for w in want]}")
    test.logger.info(f"spy entry lists of frame {number:#x} compared on {P.LANES} lanes")


@pyuvm.test()
class test_mask_swap_in_flight(DriftTest):
    """A mask swap with frames in flight, bank 1 holding other crossings and distances.

    Frame k closes 12 to 24 cycles before the swap's response, so it refines with bank 0 and
    frame k+1 with bank 1. While the swap is pending, writes to either bank's nominal and
    distance windows get SLVERR. Once it completes, bank 0 takes new values, and a swap back
    answered just after frame j's close leaves frame j on bank 1.
    """

    SEED = 35
    FRAMES = 8
    SWAP_AFTER = 3

    def bank_values(self):
        nominal = self.rng.integers(-12, 12, (self.build.slopes, P.LAYERS))
        distance = np.sort(self.rng.integers(0, 16, DS.DRIFT_BINS))
        return nominal, distance

    async def write_bank(self, bank, nominal, distance):
        for pattern in range(self.build.slopes):
            await self.write_ok(DS.nominal_address(bank, pattern), DS.nominal_word(nominal[pattern]))
        for word, value in enumerate(DS.distance_words(distance)):
            await self.write_ok(DS.distance_address(bank, word), value)
        self.logger.info(f"nominal crossings and distance table written into mask bank {bank}")

    async def probe_writes(self, banks):
        """Write both windows of each bank; return [(response, the model's response)]."""
        responses = []
        for bank in banks:
            responses.append(await self.write(DS.nominal_address(bank, 0), 0))
            responses.append(await self.write(DS.distance_address(bank, 1), 0))
        return responses

    async def swap_near(self, trailer, lead):
        await self.bench.wait_until(trailer + lead)
        return await self.ctrl(RG.MASK_SWAP)

    def frames(self, lanes):
        return [self.timed(self.hits, self.places(lanes, fill=8)) for _ in range(self.FRAMES)]

    async def body(self):
        self.start_drift()
        self.hits, lists, lanes = DS.track_layout(self.build, self.rng, self.tables, self.cfg)
        await self.load_tracks([lists], [[(0, 0, 0)]])
        await self.write_bank(1, *self.bank_values())
        await self.drift_ctrl(DRIFT_ON)
        await self.bench.wait_cycles(CLEAR)

        # Swap to bank 1 with frame k in flight
        numbers_one, last, _ = self.run.send_timed(self.frames(lanes))
        trailer_k = last - 32 * (self.FRAMES - 1 - self.SWAP_AFTER)
        swap_one = await self.swap_near(trailer_k, 12)
        assert trailer_k + 12 <= swap_one <= trailer_k + 24, \
            f"swap answered in cycle {swap_one}, frame k closes near {trailer_k}"

        # Probe both banks while the swap drains
        refused = await self.probe_writes((0, 1))
        probed = self.bench.cycle
        pending = await self.bus.read_ok(self.regs.STATUS)
        self.logger.info(f"swap to bank 1 answered in cycle {swap_one}, window writes up to cycle "
                         f"{probed} got {refused}, STATUS then {pending:#x}")
        assert pending & RG.MASK_SWAP_PENDING, \
            f"STATUS {pending:#x}: the swap completed before cycle {probed}, within the probe"
        assert all(got == want == SLVERR for got, want in refused), \
            f"nominal and distance writes while pending got {refused}"

        # Wait for the drain, then write new values into bank 0
        done = await self.swap_done("mask")
        status = await self.bus.read_ok(self.regs.STATUS)
        assert status >> 4 & 1 == 1, f"STATUS {status:#x}: mask bank 1 is not active"
        active = await self.probe_writes((1,))
        assert all(got == want == SLVERR for got, want in active), \
            f"writes to the active bank 1 got {active}"
        await self.write_bank(0, *self.bank_values())
        self.logger.info(f"mask swap seen done in cycle {done}")
        await self.drain()

        # Swap back, answered just after frame j's close
        numbers_two, last, _ = self.run.send_timed(self.frames(lanes))
        trailer_j = last - 32 * (self.FRAMES - 1 - self.SWAP_AFTER)
        swap_two = await self.swap_near(trailer_j, -2)
        assert trailer_j < swap_two <= trailer_j + 6, \
            f"swap answered in cycle {swap_two}, frame j closes near {trailer_j}"
        await self.drain()
        await self.swap_done("mask")

        expected, packets = self.check()
        frame_k = [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_STATUS
                   and p[0].data & 0xFFFFFFFF == numbers_one[self.SWAP_AFTER]][0]
        self.logger.info(f"frame k's last beat in cycle {frame_k[-1].cycle}, swap seen done in "
                         f"cycle {done}")
        assert done <= frame_k[-1].cycle + 24, \
            f"the swap stayed pending until cycle {done}, after frame k left in {frame_k[-1].cycle}"
        banks = [status_of(packets, n).mask_bank for n in numbers_one + numbers_two]
        split = self.SWAP_AFTER + 1
        want = [0] * split + [1] * (self.FRAMES - split) + [1] * split + [0] * (self.FRAMES - split)
        self.logger.info(f"mask bank per frame {banks}")
        assert banks == want, f"mask banks {banks}, want {want}"


@pyuvm.test()
class test_spy_entry_lists(DriftTest):
    """The spy buffer's entry lists of a frame at one frame per 32 cycles.

    Most lanes send six time beats, so their lane frames are back to back. Lane 3 alternates
    six and one time beats and lane 5 six and none, so the frozen frame has stale places on
    both. A request answered just after frame k's close freezes frame k+1, and the capture is
    read back while frames keep coming.
    """

    SEED = 36
    FRAMES = 24
    REQUEST_AFTER = 4

    def frames(self):
        frames = []
        for index in range(self.FRAMES):
            hits = np.zeros((P.SUPERLAYERS, P.LAYERS, self.build.wires), dtype=bool)
            hits |= self.rng.random(hits.shape) < 0.01
            count = [DS.TIME_BEATS_MAX] * P.LANES
            count[3] = DS.TIME_BEATS_MAX if index % 2 == 0 else 1
            count[5] = DS.TIME_BEATS_MAX if index % 2 == 0 else 0
            places = [[int(v) for v in self.rng.integers(0, 1 << 16, 4 * count[lane])]
                      for lane in range(P.LANES)]
            frames.append(self.timed(hits, places, count))
        return frames

    async def body(self):
        self.start_drift()
        self.cfg = P.default_config()
        await self.wait_init()
        await self.drift_ctrl(DRIFT_ON)
        await self.ctrl(RG.SPY_ARM)
        await self.bench.wait_cycles(CLEAR)

        # Stream at full rate and request just after frame k's close
        numbers, _, plan = self.run.send_timed(self.frames())
        trailer_k = max(lf.trailer_cycle for lf in plan[self.REQUEST_AFTER])
        await self.bench.wait_until(trailer_k + 1)
        answered = await self.ctrl(RG.SPY_REQUEST)
        waited = await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        self.logger.info(f"request answered in cycle {answered}, frame k closed near {trailer_k}, "
                         f"frozen on {frozen:#x} after {waited} cycles")

        # Read the capture back while frames keep coming
        words = await self.read_spy_entries()
        self.logger.info(f"entry words read back by cycle {self.bench.cycle}")
        await self.drain()

        expected, _ = self.check()
        assert frozen == numbers[self.REQUEST_AFTER + 1], \
            f"SPY_FRAME {frozen:#x}, the request reached {numbers[self.REQUEST_AFTER + 1]:#x}"
        check_spy_entries(self, expected, frozen, words)
        self.assert_no_problems()


@pyuvm.test()
class test_reset_with_time_beats(DriftTest):
    """A reset in the time beats of a frame, with refinement on and tracks flowing.

    A DRIFT_CTRL read is presented while the block is in reset and every lane sends a header
    in the first cycle after it. DRIFT_CTRL must read zero, so those frames are of the old
    format with their flag bits ignored, until TIME_EN is written again.
    """

    SEED = 37
    BEFORE = 8
    AFTER = 4

    async def body(self):
        self.start_drift()
        bench = self.bench
        self.hits, lists, lanes = DS.track_layout(self.build, self.rng, self.tables, self.cfg)
        await self.load_tracks([lists], [[(0, 0, 0)]])
        await self.drift_ctrl(DRIFT_ON)
        await bench.wait_cycles(CLEAR)

        # Plan the reset in the time beats of the last frame, in a cycle without an output beat,
        # because the bench reads the quiet outputs in the cycle in which rst_ni falls
        frames = [self.timed(self.hits, self.places(lanes, fill=24)) for _ in range(self.BEFORE)]
        numbers, _, plan = self.run.send_timed(frames)
        schedule = copy.deepcopy(self.schedule)
        model, _ = S.run_lanes(self.run.lanes, self.build, None, schedule, time_en=schedule.time_en)
        busy = {cycle for packet in O.run_output(model)[0] for cycle in packet.cycles}
        time_beats = plan[-1][0].cycles[self.build.hit_beats + 3:-1]
        reset_at = next(cycle for cycle in time_beats if cycle not in busy)
        out = bench.plan_reset(reset_at, 5)
        release = out - 2
        self.logger.info(f"reset from cycle {reset_at} to {release}, out of reset at {out}")

        # Send old-format frames from the first cycle out of reset
        before = [list(items) for items in self.run.lanes]
        before_schedule = self.schedule
        self.run = DS.DriftRun(self, int(self.rng.integers(0, 1 << 32)))
        self.schedule = MB.Schedule(self.build, init_done=False)
        self.track = 0
        after_numbers, _, _ = self.run.send_timed(
            [DS.plain_frame(self.hits, DS.time_flags(3)) for _ in range(self.AFTER)], start=out)

        # Present a DRIFT_CTRL read before the block leaves reset
        accepted, data = await bench.read_across_reset(DS.DRIFT_CTRL)
        self.logger.info(f"DRIFT_CTRL read presented in reset accepted in cycle {accepted}, "
                         f"answer {data}")
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()
        await self.drain()

        # Turn time beats on again and send timed frames
        await self.drift_ctrl(DS.TIME_EN)
        await bench.wait_cycles(CLEAR)
        timed_numbers, _, _ = self.run.send_timed(
            [self.timed(self.hits, self.places(lanes, fill=16)) for _ in range(self.AFTER)])
        await self.drain()

        assert accepted == out, f"read accepted in cycle {accepted}, first cycle out of reset is {out}"
        assert data == (0, OKAY), f"DRIFT_CTRL after reset reads {data}"

        # Check the frames out before the reset, then a fresh block after it
        board = Scoreboard(self.build, self.logger)
        lanes = [[item for item in items if item[0] < reset_at] for items in before]
        early = self.expect(lanes, before_schedule)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        for index in missing:
            released = early.frames[index][0]
            assert released.anchor + S.LATENCY >= reset_at - 20, \
                f"frame {released.frame:#x} due well before the reset is missing"
        board.assert_clean()
        self.logger.info(f"before reset: {len(delivered)} frames delivered, {len(missing)} lost "
                         f"in flight")
        expected, _ = self.check(beats=[b for b in bench.beats if b.cycle >= out],
                                 label="after reset: ")
        codes = [statuses_by_frame(expected)[n][0].lane_code for n in after_numbers + timed_numbers]
        assert all(code == R.LANE_OK for frame in codes for code in frame), \
            f"the model's lane codes after reset {codes}"
