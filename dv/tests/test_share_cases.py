"""Directed cases of segment sharing at the ports: tolerance, review findings and errors."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import share as SH

import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS

BUILDS = ["large", "small"]

LEAD = 24
PERIOD = 32
MASK64 = (1 << 64) - 1


def frame_starts(start, count, skew=0):
    return [start + PERIOD * index + skew for index in range(count)]


def crc_fixed(header, band_beat, last):
    """The last beat with the CRC made right for the given header and band beat."""
    low = last & SP.MASK32
    return low | SH.crc(header, band_beat, low) << 32


class CaseTest(SP.ShareTest):
    """Crossing frames, their roads, and neighbour packets placed around each send cycle."""

    async def crossing_setup(self, count, crossings=(2, 5), homes=None, mode=SP.RELATIVE):
        event = SP.CrossingFrames(self.build, self.rng, count, crossings)
        tables = event.tables(self.rng, SP.tracking_config(), homes)
        await self.load_tables(tables, mode)
        return event

    def send_frames(self, planes, start=None, edit=None):
        start = self.bench.cycle + LEAD if start is None else start
        numbers, last = self.run.send(planes, start=start, edit=edit)
        return numbers, last

    def send_cycles(self):
        """The model's send cycle of every frame so far, by frame number."""
        return {released.frame: released.send_cycle for released in self.timing()}

    def place_packets(self, event, numbers, offsets, first=0, lane_ok=(SH.ALL_LANES_OK,) * 2):
        """Drive each frame's packet at its send cycle plus offsets[edge][i] (None for none).

        The band comes from neighbour frame first + i of the event. Return the arrivals per
        port as (cycle, frame number).
        """
        sends = self.send_cycles()
        arrivals = [[], []]
        for edge in SP.EDGES:
            planes = (event.lower, event.upper)[edge]
            for index, number in enumerate(numbers):
                offset = offsets[edge][index]
                if offset is None:
                    continue
                beats = SP.band_packet(self.build, planes[first + index], number, 1 - edge,
                                       lane_ok[edge])
                cycle = sends[number] + offset
                self.ports.drive_packet(edge, beats, cycle)
                arrivals[edge].append((cycle, number))
        return arrivals

    def packet_of(self, event, index, number, edge, lane_ok=SH.ALL_LANES_OK):
        planes = (event.lower, event.upper)[edge]
        return SP.band_packet(self.build, planes[index], number, 1 - edge, lane_ok)


def halos_of(expected, numbers, edge):
    by_number = SP.status_by_frame(expected)
    return [by_number[number][0].halos[edge] for number in numbers]


@pyuvm.test()
class test_share_tolerance(CaseTest):
    """Packets at K, K + 1 and K + 3 after this block's send cycle, 20 cycles and a frame early.

    Each port gets a pattern of arrival offsets from the frame's own send cycle: 12 (K) must be
    used, 13 and 15 must be counted late with the halo missing, since no cycle is left open,
    and -20 and -32 (about a frame ahead) must be used.
    """

    SEED = 61
    OFFSETS = ([12, 13, 15, -20, -32, 12, 15, -32, 12, 13, 15, -20],
               [-20, 12, -32, 12, 15, -20, 12, 12, -32, 13, 12, -32])

    async def body(self):
        self.start_share()
        count = len(self.OFFSETS[0])
        event = await self.crossing_setup(count)
        await self.share_ctrl(SP.SHARE_ON)
        numbers, last = self.send_frames(event.home)
        self.place_packets(event, numbers, self.OFFSETS)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=count)

        # Check that the model keeps the tolerance as specified
        for edge in SP.EDGES:
            halos = halos_of(expected, numbers, edge)
            used = [halo.present for halo in halos]
            want = [offset <= SH.TOLERANCE for offset in self.OFFSETS[edge]]
            self.logger.info(f"{SP.EDGE_NAMES[edge]} port: offsets {self.OFFSETS[edge]}, used {used}")
            assert used == want, f"the model uses {used}, the specification {want}"
            late = expected.stats["share"][edge]["late"]
            assert late == want.count(False), f"the model counts {late} late packets"


@pyuvm.test()
class test_share_late_frames(CaseTest):
    """Own packets from K + 1 to K + 8 after the send cycle, and packets two deadlines late.

    Each frame's own packet arrives at an offset from its send cycle. Offsets 13 to 20 (K + 1
    to K + 8, K + 2 most often) must be counted late and leave the halo missing, while -6, 8
    and 12 must be used. Between each deadline and the next, 1 to 28 cycles after the first,
    a packet numbered for the previous frame arrives and must be counted late. On three frames
    per port, a packet numbered for the frame two before arrives in the cycle of the deadline
    and must be counted late, and a second one after that deadline must be counted good,
    stored and freed unused. No packet may be replaced.
    """

    SEED = 74

    # Own offset, two-late delay and stale delay of each frame
    PLANS = (((-6, None, None), (13, 5, None), (-6, 1, None), (14, 8, None), (12, 5, None),
              (-6, 2, None), (15, 16, None), (16, 10, 20), (-6, 1, None), (17, 12, None),
              (14, 20, None), (-6, 3, None), (18, 24, None), (12, 6, None), (-6, 4, 10),
              (19, 14, None), (20, 18, None), (8, 1, None), (14, 10, None), (-6, 2, None),
              (16, 12, 16), (12, 8, None), (13, 16, None), (20, 12, None)),
             ((12, None, None), (14, 6, None), (-6, 1, None), (15, 10, None), (12, 4, None),
              (16, 8, 18), (-6, 3, None), (17, 14, None), (14, 22, None), (13, 7, None),
              (-6, 5, 14), (18, 12, None), (12, 4, None), (19, 16, None), (20, 24, None),
              (-6, 1, None), (14, 18, None), (8, 4, 10), (13, 8, None), (-6, 2, None),
              (20, 28, None), (14, 12, None), (12, 5, None), (15, 8, None)))

    def place_late(self, event, numbers, edge, plan):
        """Drive one port's packets and return what the rules expect of them.

        The result is the late and good counts, whether each frame's halo is used, and the
        last arrival.
        """
        sends = self.send_cycles()
        deadlines = [sends[number] + SH.TOLERANCE for number in numbers]
        arrivals = []
        late = good = 0

        def drive(number, cycle):
            beats = self.packet_of(event, numbers.index(number), number, edge)
            self.ports.drive_packet(edge, beats, cycle)
            arrivals.append(cycle)

        for index, (offset, delay, stale) in enumerate(plan):
            # Own packet, used when it arrives no later than the deadline
            drive(numbers[index], sends[numbers[index]] + offset)
            if offset > SH.TOLERANCE:
                late += 1
            else:
                good += 1

            # Previous frame's packet between this deadline and the next
            if delay is not None:
                cycle = deadlines[index] + delay
                assert index + 1 == len(plan) or cycle < deadlines[index + 1], cycle
                drive(numbers[index - 1], cycle)
                late += 1

            # Two packets of the frame two before, in the deadline's cycle and after it
            if stale is not None:
                drive(numbers[index - 2], deadlines[index])
                cycle = deadlines[index] + stale
                assert cycle < deadlines[index + 1], cycle
                drive(numbers[index - 2], cycle)
                late += 1
                good += 1

        # Check that packets keep an idle cycle between them
        arrivals.sort()
        gaps = [later - earlier for earlier, later in zip(arrivals, arrivals[1:])]
        assert min(gaps) >= 4, f"{SP.EDGE_NAMES[edge]} packets overlap: {arrivals}"
        used = [offset <= SH.TOLERANCE for offset, _, _ in plan]
        return late, good, used, arrivals[-1]

    async def body(self):
        self.start_share()
        count = len(self.PLANS[0])
        event = await self.crossing_setup(count)
        await self.share_ctrl(SP.SHARE_ON)
        numbers, last = self.send_frames(event.home)
        wants = [self.place_late(event, numbers, edge, self.PLANS[edge]) for edge in SP.EDGES]
        await self.bench.wait_until(max([last] + [want[3] for want in wants]) + 1)
        await self.drain()
        expected, _ = await self.check(frames=count)

        # Check the model's counts and halos against the rules
        for edge, (late, good, used, _) in zip(SP.EDGES, wants):
            halos = halos_of(expected, numbers, edge)
            present = [halo.present for halo in halos]
            counters = expected.stats["share"][edge]
            self.logger.info(f"{SP.EDGE_NAMES[edge]} port: {late} late and {good} good packets "
                             f"driven, model counters {counters}, halos present {present}")
            assert present == used, f"the model uses {present}, the specification {used}"
            assert [halo.cause for halo in halos] == \
                [SH.CAUSE_NONE if use else SH.CAUSE_MISSING for use in used]
            want = {"good": good, "bad": 0, "late": late, "missing": used.count(False),
                    "replaced": 0}
            assert counters == want, f"the model counts {counters}, the specification {want}"


@pyuvm.test()
class test_share_sector_restart(CaseTest):
    """The sector number restarts from 1,000,000 to 0 with both neighbours 20 cycles early.

    Frames 999,997 to 1,000,000 are followed by frames 0 to 7, and the lower neighbour also
    sends a stale packet for frame 1,000,001, which this block never releases, between frame
    1,000,000's packet and its deadline. Each packet arrives in the cycle of the previous
    frame's deadline, so frame 0's packet finds both buffers full and must take the buffer of
    the packet that the deadline uses. Packets are matched by equality, so no frame may lose a
    halo, nothing is counted as replaced, and the stale packet must be freed within two
    deadlines.
    """

    SEED = 62
    BEFORE = 4
    AFTER = 8
    EARLY = -20

    async def body(self):
        self.start_share()
        count = self.BEFORE + self.AFTER
        event = await self.crossing_setup(count)
        await self.share_ctrl(SP.SHARE_ON)
        self.run.number = 1_000_000 - self.BEFORE + 1
        start = self.bench.cycle + LEAD
        before, _ = self.send_frames(event.home[:self.BEFORE], start=start)
        self.run.number = 0
        after, last = self.send_frames(event.home[self.BEFORE:], start=start + PERIOD * self.BEFORE)
        numbers = before + after
        self.place_packets(event, numbers, ([self.EARLY] * count, [self.EARLY] * count))

        # Add the stale packet of a frame that is never released
        stale = 1_000_001
        cycle = self.send_cycles()[before[-1]] - 10
        self.ports.drive_packet(SH.LOWER, self.packet_of(event, self.BEFORE, stale, SH.LOWER), cycle)
        self.logger.info(f"frames {before[0]} to {before[-1]} then {after[0]} to {after[-1]}, "
                         f"stale packet of frame {stale} at cycle {cycle}")
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=count)

        # Check that the model loses no halo and replaces no packet
        for edge in SP.EDGES:
            halos = halos_of(expected, numbers, edge)
            counters = expected.stats["share"][edge]
            self.logger.info(f"{SP.EDGE_NAMES[edge]} halos present {[h.present for h in halos]}, "
                             f"counters {counters}")
            lost = [number for number, halo in zip(numbers, halos) if not halo.present]
            assert not lost, f"the model loses the {SP.EDGE_NAMES[edge]} halo of frames {lost}"
            assert counters["replaced"] == 0, counters
        restart = SP.status_by_frame(expected)[0][1].restart
        assert restart, "the model does not mark frame 0 as a restart"


def relative_bait(build):
    """Hits and a road that the review's finding G2 turns into a fake track.

    The inner segment lies at position 3, and the road's windows (middle L = 124, outer
    L = 122) mean positions -4 and -6 in relative mode, where the lower neighbour has its
    middle and outer segments. In the large build, middle and outer segments at positions 124
    and 122 of this sector wait for an absolute reading.
    """
    home = TS.empty_plane(build)
    lower = TS.empty_plane(build)
    SP.place_segment(home, build, 0, 6, 4, 9)
    if 2 * 124 < build.wires:
        SP.place_segment(home, build, 1, 248, 4, 8)
        SP.place_segment(home, build, 2, 244, 4, 8)
    SP.place_segment(lower, build, 1, build.wires - 8, 4, 6)
    SP.place_segment(lower, build, 2, build.wires - 12, 4, 6)
    cfg = SP.tracking_config()
    inner = F.run_frame(home, F.Tables(build), cfg, tracking=False).region_lists[0]
    assert [s.position for s in inner] == [3], f"inner segments {[s.position for s in inner]}"
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    roads[3, inner[0].lo_axial >> 1, 0] = F.encode_road(124, 1, 122, 1, 3)
    coefs = TS.random_coefficients(np.random.default_rng(3), [3])
    return home, lower, F.Tables(build, roads=roads, coefs=coefs)


@pyuvm.test()
class test_share_cleared_relative_bank(CaseTest):
    """Sharing cleared while the active road bank is in relative mode (review finding G2).

    With sharing on, the road's windows at -4 and -6 find the lower neighbour's segments and
    the frame has one track. With SHARE_CTRL cleared, the same windows lie in the halo of a
    disabled edge and find nothing, and the segments at positions 124 and 122 of this sector
    must not be matched either. Sharing is then turned on again.
    """

    SEED = 63
    FRAMES = 6
    PHASES = (SP.SHARE_ON, 0, SP.SHARE_ON)

    async def body(self):
        self.start_share()
        build = self.build
        home, lower, tables = relative_bait(build)
        await self.load_tables(tables, SP.RELATIVE)
        event = SP.CrossingFrames(build, self.rng, self.FRAMES * len(self.PHASES), crossings=(0, 0))
        phases = []
        for phase, value in enumerate(self.PHASES):
            await self.share_ctrl(value)
            numbers, last = self.send_frames([home] * self.FRAMES)
            event.lower[phase * self.FRAMES:(phase + 1) * self.FRAMES] = [lower] * self.FRAMES
            offsets = [-10] * self.FRAMES
            self.place_packets(event, numbers, (offsets, offsets), first=phase * self.FRAMES)
            phases.append(numbers)
            await self.bench.wait_until(last + 1)
            await self.drain()
        expected, _ = await self.check(frames=self.FRAMES * len(self.PHASES))

        # Check the model: one track with sharing on, none with it off, and a real bait
        by_number = SP.status_by_frame(expected)
        counts = [[by_number[n][1].track_count for n in numbers] for numbers in phases]
        self.logger.info(f"tracks per frame in the three phases {counts}")
        assert counts == [[1] * self.FRAMES, [0] * self.FRAMES, [1] * self.FRAMES], counts
        absolute = F.run_frame(home, F.Tables(build, roads=tables.roads, coefs=tables.coefs,
                                              road_mode=SP.ABSOLUTE), SP.tracking_config())
        self.logger.info(f"the same road read in absolute mode gives {len(absolute.tracks)} tracks")
        if 2 * 124 < build.wires:
            assert len(absolute.tracks) == 1, "the bait does not give a fake track in absolute mode"


@pyuvm.test()
class test_share_swap_window_mode(CaseTest):
    """Table swaps between an absolute and a relative bank with frames in flight, sharing on.

    Both banks hold the same road words and coefficients; bank 1 is absolute and bank 0
    relative, so every difference in the records comes from the window mode, which must swap
    with the roads. The swap to bank 0 is answered 12 to 24 cycles after frame k's trailer,
    so frame k stays absolute and frame k+1 is the first relative frame; the swap back is
    answered the same way after frame j.
    """

    SEED = 64
    FRAMES = 10
    SWAP_AFTER = 4

    async def swap_near(self, trailer, lead):
        await self.bench.wait_until(trailer + lead)
        return await self.ctrl(RG.TABLE_SWAP)

    async def stream_with_swap(self, event, first):
        """Stream FRAMES frames with packets and swap after frame k; return (numbers, response)."""
        chosen = slice(first, first + self.FRAMES)
        numbers, last = self.send_frames(event.home[chosen])
        offsets = [-8] * self.FRAMES
        self.place_packets(event, numbers, (offsets, offsets), first=first)
        trailer = last - PERIOD * (self.FRAMES - 1 - self.SWAP_AFTER)
        response = await self.swap_near(trailer, 12)
        assert trailer + 12 <= response <= trailer + PERIOD - 8, \
            f"swap answered in cycle {response}, frame k closes at {trailer}"
        await self.bench.wait_until(last + 1)
        await self.drain()
        await self.swap_done()
        return numbers, response

    async def body(self):
        self.start_share()
        build = self.build
        event = SP.CrossingFrames(build, self.rng, 2 * self.FRAMES + 2)
        tables = event.tables(self.rng, SP.tracking_config())
        await self.load_tables(tables, SP.ABSOLUTE)
        await self.share_ctrl(SP.SHARE_ON)

        # Complete the first swap, then load the relative bank
        numbers, last = self.send_frames(event.home[-2:])
        self.place_packets(event, numbers, ([-8, -8], [-8, -8]), first=2 * self.FRAMES)
        await self.bench.wait_until(last + 1)
        await self.drain()
        await self.swap_done()
        await self.load_tables(tables, SP.RELATIVE, bank=0, swap=False)

        # Swap to the relative bank and back with frames in flight
        to_relative, first_swap = await self.stream_with_swap(event, 0)
        to_absolute, second_swap = await self.stream_with_swap(event, self.FRAMES)
        self.logger.info(f"swaps answered in cycles {first_swap} and {second_swap}")
        expected, _ = await self.check(frames=2 * self.FRAMES + 2)

        # Check that the model swaps the mode with the bank
        by_number = SP.status_by_frame(expected)
        split = self.SWAP_AFTER + 1
        banks = [[by_number[n][1].table_bank for n in numbers] for numbers in (to_relative, to_absolute)]
        want = [[1] * split + [0] * (self.FRAMES - split), [0] * split + [1] * (self.FRAMES - split)]
        tracks = [[by_number[n][1].track_count for n in numbers] for numbers in (to_relative, to_absolute)]
        self.logger.info(f"table bank per frame {banks}, tracks per frame {tracks}")
        assert banks == want, f"the model's banks {banks}, want {want}"


@pyuvm.test()
class test_share_late_release_halo(CaseTest):
    """A late release after a time-out close, with both neighbours 20 cycles early (G3).

    In frame F, lanes 2 to 5 stop four beats before their trailers and stay silent through
    frame F+1, so F's window closes when they time out and F+1 waits on the release floor.
    F keeps only its inner segments, and all its tracks use halo segments. F's deadline comes
    late, and F+2's packets arrive a few cycles after it, while F's window tests still run.
    The frame's window tests must read F's own halo.
    """

    SEED = 65
    FRAMES = 9
    LATE = 3
    EARLY = -20

    async def body(self):
        self.start_share()
        build = self.build
        event = SP.CrossingFrames(build, self.rng, self.FRAMES, crossings=(5, 7))
        homes = [planes.copy() for planes in event.home]
        for index in (self.LATE, self.LATE + 1):
            homes[index][2:] = False
        await self.load_tables(event.tables(self.rng, SP.tracking_config(), homes), SP.RELATIVE)
        await self.share_ctrl(SP.SHARE_ON)

        def silence(plan):
            for lane in range(2, P.LANES):
                frame = plan.frames[self.LATE][lane]
                frame.truncate(len(frame.beats) - 4)
                plan.frames[self.LATE + 1][lane].silence()

        start = self.bench.cycle + LEAD
        numbers, last = self.send_frames(event.home, start=start, edit=silence)
        lanes = [SP.neighbour_lanes(build, planes, frame_starts(start, self.FRAMES, self.EARLY), numbers)
                 for planes in (event.lower, event.upper)]
        arrivals = self.drive_neighbours(*lanes)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check()

        # Check that the model has the finding's timing
        late = SP.status_by_frame(expected)[numbers[self.LATE]]
        released, status, result = late
        following = [cycle for cycle, number in arrivals[SH.LOWER] if number == numbers[self.LATE + 2]]
        self.logger.info(f"frame F {released.frame:#x}: anchor {released.anchor}, release "
                         f"{released.release}, deadline {released.deadline}, lane codes "
                         f"{status.lane_code}, {status.track_count} tracks, halos "
                         f"{[h.present for h in released.halos]}; F+2's lower packet at {following}")
        assert released.release - released.anchor >= 20, "frame F is not released late"
        assert all(h.present for h in released.halos), "frame F has no halo"
        assert status.track_count > 0, "frame F has no track through its halo"
        assert following and 0 < following[0] - released.deadline <= 10, \
            "F+2's packet does not arrive just after F's deadline"


@pyuvm.test()
class test_share_degraded_neighbour(CaseTest):
    """Neighbour frames with a zero-filled middle or outer superlayer (review finding G4).

    The upper neighbour loses lane 2 (middle axial) in one frame and lane 5 (outer stereo) in
    another, and the lower neighbour lane 4 (outer axial), each by a CRC error, and still send
    good packets with those lane-OK bits clear. Each such halo is used, but must be marked
    incomplete: status bit clear, summary cause degraded (3), a log entry and interrupt cause
    11, with irq_o high while the cause is enabled.
    """

    SEED = 66
    FRAMES = 10
    LOSSES = {SH.UPPER: ((3, 2), (7, 5)), SH.LOWER: ((5, 4),)}

    async def body(self):
        self.start_share()
        build = self.build
        event = await self.crossing_setup(self.FRAMES)
        await self.write_ok(self.regs.IRQ_ENABLE, SP.IRQ_HALO)
        await self.share_ctrl(SP.SHARE_ON)
        start = self.bench.cycle + LEAD
        numbers, last = self.send_frames(event.home, start=start)

        def corrupt(losses):
            def edit(plan):
                for index, lane in losses:
                    plan.frames[index][lane].bad_crc()
            return edit

        lanes = [SP.neighbour_lanes(build, planes, frame_starts(start, self.FRAMES, -6), numbers,
                                    edit=corrupt(self.LOSSES[edge]))
                 for edge, planes in ((SH.LOWER, event.lower), (SH.UPPER, event.upper))]
        self.drive_neighbours(*lanes)
        await self.bench.wait_until(last + 1)
        await self.drain()
        irq = int(self.bench.dut.irq_o.value)
        expected, _ = await self.check(frames=self.FRAMES)

        # Check the degraded halos in the model and the interrupt line
        for edge, losses in self.LOSSES.items():
            halos = halos_of(expected, numbers, edge)
            for index, lane in losses:
                halo = halos[index]
                self.logger.info(f"{SP.EDGE_NAMES[edge]} halo of frame {numbers[index]:#x} "
                                 f"(lane {lane} lost): {halo}")
                assert halo.present and not halo.complete and halo.cause == SH.CAUSE_DEGRADED
        assert irq == 1, "irq_o is low with cause 11 enabled and set"


def broken(kind, beats, last_cycle):
    """[cycle, beat] items of a packet broken in one way, its last beat due in `last_cycle`."""
    header, band_beat, last = beats
    cycles = [last_cycle - 2, last_cycle - 1, last_cycle]
    if kind == "crc_header":
        header ^= 1 << 3
    elif kind == "crc_band":
        band_beat ^= 1 << 17
    elif kind == "crc_last":
        last ^= 1 << 45
    elif kind == "marker":
        header ^= 1 << 48
        last = crc_fixed(header, band_beat, last)
    elif kind == "edge":
        header ^= 1 << 40
        last = crc_fixed(header, band_beat, last)
    elif kind == "gap_after_header":
        cycles = [last_cycle - 3, last_cycle - 1, last_cycle]
    elif kind == "gap_after_band":
        cycles = [last_cycle - 3, last_cycle - 2, last_cycle]
    elif kind != "good":
        raise ValueError(kind)
    return list(zip(cycles, (header, band_beat & MASK64, last)))


@pyuvm.test()
class test_share_bad_packets(CaseTest):
    """CRC errors in each beat, a wrong marker, a wrong edge and gaps between beats.

    The lower port gets one broken packet in place of a frame's packet, between good frames,
    so each such frame has no lower halo, with the cause bad. The upper port gets broken
    packets followed by the good packet of the same frame, which is then used. Every broken
    packet is counted bad, and the beats after a wrong header are taken as headers again.
    """

    SEED = 67
    LOWER = ("good", "crc_header", "good", "crc_band", "crc_last", "good", "marker", "edge",
             "good", "gap_after_header", "gap_after_band", "good")
    UPPER = ("crc_last", "good", "gap_after_band", "good", "marker", "good", "edge", "good",
             "crc_header", "good", "crc_band", "good")

    async def body(self):
        self.start_share()
        count = len(self.LOWER)
        event = await self.crossing_setup(count)
        await self.share_ctrl(SP.SHARE_ON)
        numbers, last = self.send_frames(event.home)
        sends = self.send_cycles()
        for index, number in enumerate(numbers):
            lower = self.packet_of(event, index, number, SH.LOWER)
            self.ports.drive(SH.LOWER, broken(self.LOWER[index], lower, sends[number] - 4))
            upper = self.packet_of(event, index, number, SH.UPPER)
            if self.UPPER[index] != "good":
                self.ports.drive(SH.UPPER, broken(self.UPPER[index], upper, sends[number] - 16))
            self.ports.drive_packet(SH.UPPER, upper, sends[number] - 4)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=count)

        # Check the halo causes in the model
        lower = halos_of(expected, numbers, SH.LOWER)
        upper = halos_of(expected, numbers, SH.UPPER)
        causes = [halo.cause for halo in lower]
        want = [SH.CAUSE_NONE if kind == "good" else SH.CAUSE_BAD for kind in self.LOWER]
        self.logger.info(f"lower causes {causes}, bad packets counted "
                         f"{[expected.stats['share'][e]['bad'] for e in SP.EDGES]}")
        assert causes == want, f"the model's lower causes {causes}, want {want}"
        assert all(halo.present for halo in upper), "the model drops an upper halo"


@pyuvm.test()
class test_share_buffer_replacement(CaseTest):
    """A duplicate packet, a second copy with another band, and both buffers full.

    The lower port gets, per frame: a duplicate of the frame's packet, a second packet of the
    frame with another band (the later one must be used), two stale packets ahead of a frame's
    own packet (which then replaces the earlier stale one), and a frame whose own early packet
    is replaced by a stale one arriving into full buffers (the frame then has no lower halo).
    Two more cases fall in a deadline's own cycle: a frame's own packet arriving beside two
    stale ones, which is used at once and evicts nothing, and a stale packet arriving into
    full buffers, which takes the buffer of the frame's own packet while the deadline still
    uses that packet. Only frame 7 loses its lower halo, and seven packets are replaced.
    """

    SEED = 68
    FRAMES = 16
    STALE = 0x5A5A0000

    async def body(self):
        self.start_share()
        event = await self.crossing_setup(self.FRAMES)
        await self.share_ctrl(SP.SHARE_ON)
        numbers, last = self.send_frames(event.home)
        sends = self.send_cycles()
        stale = iter(range(self.STALE, self.STALE + 16))
        upper = [-6] * self.FRAMES
        self.place_packets(event, numbers, ([None] * self.FRAMES, upper))

        def lower(index, offset, band_index=None, number=None):
            frame = numbers[index]
            beats = self.packet_of(event, index if band_index is None else band_index,
                                   frame if number is None else number, SH.LOWER)
            self.ports.drive_packet(SH.LOWER, beats, sends[frame] + offset)

        # Lay out the cases frame by frame
        lower(0, -6)
        lower(1, -24)
        lower(1, -6)
        lower(2, -24)
        lower(2, -6, band_index=self.FRAMES - 1)
        lower(3, -6)
        lower(4, -28, number=next(stale))
        lower(4, -16, number=next(stale))
        lower(4, -6)
        lower(5, -6)
        lower(6, -6)
        lower(7, -28)
        lower(7, -16, number=next(stale))
        lower(7, -8, number=next(stale))
        lower(8, -6)
        lower(9, -6)
        lower(10, -6)
        lower(11, -6)
        lower(12, -28, number=next(stale))
        lower(12, -16, number=next(stale))
        lower(12, SH.TOLERANCE)
        lower(13, -6)
        lower(14, -24)
        lower(14, -10, number=next(stale))
        lower(14, SH.TOLERANCE, number=next(stale))
        lower(15, -6)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=self.FRAMES)

        # Check the model's outcome of each case
        halos = halos_of(expected, numbers, SH.LOWER)
        present = [halo.present for halo in halos]
        counters = expected.stats["share"][SH.LOWER]
        self.logger.info(f"lower halos present {present}, counters {counters}")
        second = SP.band_packet(self.build, event.lower[self.FRAMES - 1], numbers[2], SH.UPPER)
        assert halos[2].band == SH.parse_packet(second)[3], "the model does not use the later copy"
        assert present[4] and not present[7], "the model's full-buffer outcomes differ"
        assert present[12] and present[14], "the model's outcomes in a deadline's cycle differ"
        assert present == [index != 7 for index in range(self.FRAMES)], present
        assert counters["replaced"] == 7 and counters["missing"] == 1, counters


@pyuvm.test()
class test_share_next_packet_kept(CaseTest):
    """A frame's packet in its deadline's cycle, beside the next frame's early packet and a stale one.

    For frames 2 and 6 at the lower port and frame 4 at the upper port, the next frame's
    packet arrives 40 cycles before its send cycle, after the previous deadline, and a stale
    packet for a frame never released follows it. The frame's own packet then arrives in its
    deadline's cycle with both buffers full. It is used at once and must evict nothing, so the
    next frame keeps its halo and no packet is counted as replaced.
    """

    SEED = 72
    FRAMES = 10
    TARGETS = ((2, 6), (4,))
    STALE = 0x3C3C0000

    async def body(self):
        self.start_share()
        event = await self.crossing_setup(self.FRAMES)
        await self.share_ctrl(SP.SHARE_ON)
        numbers, last = self.send_frames(event.home)
        offsets = ([-6] * self.FRAMES, [-6] * self.FRAMES)
        for edge, targets in zip(SP.EDGES, self.TARGETS):
            for index in targets:
                offsets[edge][index] = SH.TOLERANCE
                offsets[edge][index + 1] = -40
        self.place_packets(event, numbers, offsets)

        # Put a stale packet behind each early one
        sends = self.send_cycles()
        stale = iter(range(self.STALE, self.STALE + 4))
        for edge, targets in zip(SP.EDGES, self.TARGETS):
            for index in targets:
                beats = self.packet_of(event, self.FRAMES - 1 - index, next(stale), edge)
                self.ports.drive_packet(edge, beats, sends[numbers[index]] - 2)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=self.FRAMES)

        # Check that the model keeps every halo
        for edge in SP.EDGES:
            halos = halos_of(expected, numbers, edge)
            counters = expected.stats["share"][edge]
            present = [halo.present for halo in halos]
            self.logger.info(f"{SP.EDGE_NAMES[edge]} halos present {present}, counters {counters}")
            assert all(present), f"the model loses {SP.EDGE_NAMES[edge]} halos: {present}"
            assert counters["replaced"] == 0, counters
            assert counters["good"] == self.FRAMES + len(self.TARGETS[edge]), counters


@pyuvm.test()
class test_share_full_before_first_deadline(CaseTest):
    """Both buffers full before the first deadline after reset, with a packet numbered 0 stored.

    Frames 100 to 105 are sent. Before frame 100's deadline the lower port gets frame 100's
    packet, then a packet numbered 0 and a stale packet, so the stale one replaces frame 100's
    packet, the earlier arrival, and frame 100 has no lower halo. Frame 101's packet then
    replaces the packet numbered 0, which is still held. The upper port gets the packet
    numbered 0 first, which the stale packet replaces. The deadline strobe still shows frame
    number 0 from reset, which must not steer a placement outside a deadline.
    """

    SEED = 73
    FRAMES = 6
    FIRST = 100
    STALE = 0x77
    ORDERS = ((FIRST, 0, STALE), (0, FIRST, STALE))
    OFFSETS = (-30, -20, -10)

    async def body(self):
        self.start_share()
        event = await self.crossing_setup(self.FRAMES)
        await self.share_ctrl(SP.SHARE_ON)
        self.run.number = self.FIRST
        numbers, last = self.send_frames(event.home)
        offsets = [None] + [-6] * (self.FRAMES - 1)
        self.place_packets(event, numbers, (offsets, offsets))

        # Fill both buffers ahead of the first deadline
        first = self.send_cycles()[numbers[0]]
        for edge, order in zip(SP.EDGES, self.ORDERS):
            for index, (number, offset) in enumerate(zip(order, self.OFFSETS)):
                beats = self.packet_of(event, index, number, edge)
                self.ports.drive_packet(edge, beats, first + offset)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=self.FRAMES)

        # Check the model's outcome at each port
        for edge in SP.EDGES:
            halos = halos_of(expected, numbers, edge)
            counters = expected.stats["share"][edge]
            present = [halo.present for halo in halos]
            self.logger.info(f"{SP.EDGE_NAMES[edge]} halos present {present}, counters {counters}")
            assert present == [edge == SH.UPPER or index > 0 for index in range(self.FRAMES)], present
            assert counters["replaced"] == (2 if edge == SH.LOWER else 1), counters


@pyuvm.test()
class test_share_disabled_edge(CaseTest):
    """Packets at a disabled edge: counted, buffered and freed, but never used.

    With SHARE_CTRL at 3 (send and the lower edge), the upper port still gets good packets,
    a broken one and a late one. The frames have no upper halo, no upper cause and no missing
    count, while the good, bad and late packets are counted. The upper edge is then enabled
    and its halos are used again.
    """

    SEED = 69
    FRAMES = 8

    async def body(self):
        self.start_share()
        build = self.build
        event = await self.crossing_setup(2 * self.FRAMES)
        offsets = [-6] * self.FRAMES
        phases = []
        for phase, value in enumerate((SH.SEND_EN | SH.RECV_LOWER_EN, SP.SHARE_ON)):
            await self.share_ctrl(value)
            first = phase * self.FRAMES
            numbers, last = self.send_frames(event.home[first:first + self.FRAMES])
            upper = list(offsets)
            upper[2] = 15
            self.place_packets(event, numbers, (offsets, upper), first=first)
            sends = self.send_cycles()
            beats = self.packet_of(event, first + 5, numbers[5], SH.UPPER)
            self.ports.drive(SH.UPPER, broken("crc_band", beats, sends[numbers[5]] - 20))
            phases.append(numbers)
            await self.bench.wait_until(last + 1)
            await self.drain()
        expected, _ = await self.check(frames=2 * self.FRAMES)

        # Check the model: the disabled edge has no halo and no cause
        off = halos_of(expected, phases[0], SH.UPPER)
        on = halos_of(expected, phases[1], SH.UPPER)
        self.logger.info(f"upper halos disabled {[(h.present, h.cause) for h in off]}, enabled "
                         f"{[(h.present, h.cause) for h in on]}")
        assert not any(h.present or h.cause for h in off)
        assert [h.present for h in on] == [i != 2 for i in range(self.FRAMES)]


@pyuvm.test()
class test_share_ctrl_in_flight(CaseTest):
    """SHARE_CTRL written while frames stream, each write answered between two closes.

    The value changes after frames 3, 6, 9 and 12 of a steady stream, to send only, receive
    only, nothing and everything. Each frame takes the value in force at its release, for its
    packets on the send ports and for its halos, and neighbour packets keep coming throughout.
    """

    SEED = 70
    FRAMES = 16
    CHANGES = ((3, SH.SEND_EN), (6, SH.RECV_LOWER_EN | SH.RECV_UPPER_EN), (9, 0), (12, SP.SHARE_ON))

    async def body(self):
        self.start_share()
        event = await self.crossing_setup(self.FRAMES)
        await self.share_ctrl(SP.SHARE_ON)
        start = self.bench.cycle + LEAD
        numbers, last = self.send_frames(event.home, start=start)
        offsets = [-8] * self.FRAMES
        self.place_packets(event, numbers, (offsets, offsets))
        trailers = [last - PERIOD * (self.FRAMES - 1 - index) for index in range(self.FRAMES)]
        for index, value in self.CHANGES:
            await self.bench.wait_until(trailers[index] + 10)
            cycle = await self.write_ok(SP.SHARE_CTRL, value)
            self.logger.info(f"SHARE_CTRL {value:#x} answered in cycle {cycle}, frame {index} "
                             f"closed at {trailers[index]}")
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, _ = await self.check(frames=self.FRAMES)

        # Check the snapshots the model gives each frame
        by_number = SP.status_by_frame(expected)
        values = [by_number[number][0].share_ctrl for number in numbers]
        want = []
        value = SP.SHARE_ON
        for index in range(self.FRAMES):
            for change, new in self.CHANGES:
                if index == change + 1:
                    value = new
            want.append(value)
        self.logger.info(f"SHARE_CTRL per frame {values}")
        assert values == want, f"the model's snapshots {values}, want {want}"


@pyuvm.test()
class test_share_spy_halos(CaseTest):
    """The spy buffer's capture of a frame's two halos.

    The first capture is of a frame whose lower packet has the lane-OK bit of superlayer 2
    clear (present, degraded) and whose upper packet is good. The second, with the upper edge
    disabled, is of a frame without a lower packet (missing) while an upper packet still
    arrives. The halo rows at 0x85000 must hold the band vectors as received, or zero, and the
    present, complete and cause bits of the model's halos.
    """

    SEED = 71
    FRAMES = 4
    TARGET = 2

    async def capture(self, event, first, value, lower_ok, lower_offset):
        await self.share_ctrl(value)
        await self.ctrl(RG.SPY_ARM)
        chosen = slice(first, first + self.FRAMES)
        numbers, last = self.send_frames(event.home[chosen])
        lower = [-8] * self.FRAMES
        lower[self.TARGET] = lower_offset
        self.place_packets(event, numbers, (lower, [-8] * self.FRAMES), first=first,
                           lane_ok=(lower_ok, SH.ALL_LANES_OK))

        # Request the spy for the target frame, well before its close
        trailer = last - PERIOD * (self.FRAMES - 1 - self.TARGET)
        await self.bench.wait_until(trailer - PERIOD + 12)
        await self.ctrl(RG.SPY_REQUEST)
        await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        words = await SP.read_spy_halos(self.bus)
        await self.bench.wait_until(last + 1)
        await self.drain()
        return numbers, frozen, words

    async def body(self):
        self.start_share()
        event = await self.crossing_setup(2 * self.FRAMES)
        await self.wait_init()
        degraded = SH.ALL_LANES_OK & ~1
        first = await self.capture(event, 0, SP.SHARE_ON, degraded, -8)
        second = await self.capture(event, self.FRAMES, SH.SEND_EN | SH.RECV_LOWER_EN,
                                    SH.ALL_LANES_OK, None)
        expected, _ = await self.check(frames=2 * self.FRAMES)

        # Compare each capture with the model's halos of its frame
        by_number = SP.status_by_frame(expected)
        problems = []
        for numbers, frozen, words in (first, second):
            target = numbers[self.TARGET]
            want = [SP.halo_words(halo) for halo in by_number[target][0].halos]
            self.logger.info(f"spy frozen on {frozen:#x} (want {target:#x}): halo rows "
                             f"{[[hex(w) for w in row] for row in words]}, model "
                             f"{[[hex(w) for w in row] for row in want]}")
            if frozen != target:
                problems.append(f"SPY_FRAME {frozen:#x}, the request reached {target:#x}")
            if words != want:
                problems.append(f"frame {target:#x}: spy halo rows {words}, the model {want}")
        if problems:
            self.fail_on(problems)
