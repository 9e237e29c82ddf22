"""Control path of two-frame mode at its edges."""

import copy
from collections import deque
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import stream as S

import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS
from frame_runs import FrameRun
from fsy_env import OKAY, SLVERR
from register_timeline import Timeline, sector_value
from scoreboard import Scoreboard, split_packets
from test_window_cases import (LEAD, MASK32, PERIOD, REPEATS, UNION_BIT, UNION_FRAMES, UNION_MISSES,
                               WINDOW_COUNTERS, WINDOW_CTRL, WINDOW_OFF, WINDOW_ON, WindowTest,
                               floor_timing, frame_packets, moving_track, tracks_by_frame,
                               union_flags, window_value)

BUILDS = ["large", "small"]

FULL_STROBE = 0xF
TIGHT = window_value(True, 0, 0)


# Accesses in chosen cycles

@dataclass
class Access:
    """One AXI-Lite access and the cycles of its handshakes."""

    kind: str
    address: int
    data: int = 0
    strobe: int = FULL_STROBE
    present: int = 0
    presented: int = None
    accepted: int = None
    answered: int = None
    value: int = None
    response: int = None

    @property
    def raised(self):
        """The edge at which the block raised its response valid."""
        return None if self.answered is None else self.answered - 1


class TimedBus:
    """AXI-Lite accesses presented from chosen cycles, with the cycles of their handshakes.

    It drives the channels in the bench's cycle loop, so a signal driven for cycle c is sampled
    at rising edge c, and `accepted` and `answered` are the edges of the address and response
    handshakes. One write and one read can be in flight, and the bus master must leave a
    channel alone while this bus uses it.

    The loop reads a ready at the rising edge that samples it, so the address handshake is
    taken at that edge itself and the valids drop in the next cycle. Taken in the next cycle
    instead, the slave would already have accepted the access once and accept it again.
    """

    CHANNELS = {
        "write": (("s_axil_awvalid_i", "s_axil_wvalid_i"), ("s_axil_awready_o", "s_axil_wready_o"),
                  "s_axil_bready_i", "s_axil_bvalid_o"),
        "read": (("s_axil_arvalid_i",), ("s_axil_arready_o",), "s_axil_rready_i",
                 "s_axil_rvalid_o"),
    }

    def __init__(self, test):
        self.test = test
        self.bench = test.bench
        self.dut = test.bench.dut
        self.waiting = {kind: deque() for kind in self.CHANNELS}
        self.current = dict.fromkeys(self.CHANNELS)
        self.flush = dict.fromkeys(self.CHANNELS, False)
        self.bench.on_cycle.append(self.step)
        self.monitor = cocotb.start_soon(self.handshakes())

    def detach(self):
        self.monitor.cancel()
        self.bench.on_cycle.remove(self.step)
        self.sinks()["write"].clear()
        self.sinks()["read"].clear()

    def sinks(self):
        master = self.test.bus.master
        return {"write": master.write_if.b_channel, "read": master.read_if.r_channel}

    def write_at(self, cycle, address, data, strobe=FULL_STROBE):
        access = Access("write", address, data, strobe, present=cycle)
        self.waiting["write"].append(access)
        return access

    def read_at(self, cycle, address):
        access = Access("read", address, present=cycle)
        self.waiting["read"].append(access)
        return access

    async def handshakes(self):
        """Note the edge at which each presented access is accepted."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            for kind, (valids, readies, _, _) in self.CHANNELS.items():
                access = self.current[kind]
                if access is None or access.accepted is not None:
                    continue
                if all(int(getattr(dut, name).value) for name in valids + readies):
                    access.accepted = self.bench.cycle

    async def wait(self, access, limit=400):
        start = self.bench.cycle
        while access.answered is None:
            assert self.bench.cycle - start < limit, \
                f"no answer to the {access.kind} of {access.address:#x} presented from {access.present}"
            await self.bench.wait_cycles(1)
        return access

    async def write(self, cycle, address, data, strobe=FULL_STROBE):
        return await self.wait(self.write_at(cycle, address, data, strobe))

    async def read(self, cycle, address):
        return await self.wait(self.read_at(cycle, address))

    def present(self, access):
        dut = self.dut
        if access.kind == "write":
            dut.s_axil_awaddr_i.value = access.address
            dut.s_axil_awprot_i.value = 0
            dut.s_axil_wdata_i.value = access.data
            dut.s_axil_wstrb_i.value = access.strobe
        else:
            dut.s_axil_araddr_i.value = access.address
            dut.s_axil_arprot_i.value = 0
        valids, _, ready, _ = self.CHANNELS[access.kind]
        for name in valids:
            getattr(dut, name).value = 1
        getattr(dut, ready).value = 1

    def step(self, cycle):
        dut = self.dut
        for kind, (valids, _, _, response_valid) in self.CHANNELS.items():
            # Drop the responses that the bus master's sink took in the last cycle
            if self.flush[kind]:
                self.sinks()[kind].clear()
                self.flush[kind] = False

            # Present the next access once its cycle has come
            access = self.current[kind]
            if access is None and self.waiting[kind] and self.waiting[kind][0].present <= cycle:
                access = self.current[kind] = self.waiting[kind].popleft()
                self.present(access)
                access.presented = cycle
            if access is None:
                continue

            # Wait for the address handshake, then drop the valids and take the response
            if access.accepted is None:
                continue
            if access.accepted == cycle - 1:
                for name in valids:
                    getattr(dut, name).value = 0
            if int(getattr(dut, response_valid).value):
                access.answered = cycle
                if kind == "write":
                    access.response = int(dut.s_axil_bresp_o.value)
                else:
                    access.value = int(dut.s_axil_rdata_o.value)
                    access.response = int(dut.s_axil_rresp_o.value)
                self.current[kind] = None
                self.flush[kind] = True


def sector_address(test, index):
    return test.bus.load_regs().sector_counter(index)


def allowed_values(timeline, index, access):
    """Counter values that a read may return: the model after edge a up to the rise of RVALID."""
    return {sector_value(timeline.at(cycle), index) for cycle in range(access.accepted, access.answered)}


def counter_timeline(test, expected):
    timeline = Timeline()
    RP.expected_registers(expected.frames, expected.stats, events=test.events, build=test.build,
                          ready=test.bench.ready_function(), observer=timeline.observe)
    return timeline


def received_by_number(packets):
    """Frame packets as beat tuples, by frame number; the last one wins for a repeated number."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            found[packet[0].data & MASK32] = [(b.data, b.user, int(b.last)) for b in packet]
    return found


def model_packet(expected, number):
    for released, status, result in expected.frames:
        if released.frame == number:
            return [(b.data, b.user, int(b.last)) for b in R.result_packet(status, result)]
    return None


class ControlTest(WindowTest):
    """Window tests that time their register accesses to the cycle."""

    WATCHDOG = 60_000

    def record(self, access):
        """Enter a timed write in the model's schedule and events; check its response."""
        cycle = access.answered
        want = self.schedule.write(cycle, access.address, access.data, access.strobe)
        self.events.append(RP.write(cycle, access.address, access.data, access.strobe))
        assert access.response == want, \
            f"write of {access.data:#x} to {access.address:#x} got {access.response}, the model " \
            f"says {want}"

    def send_timed(self, planes, start=None, edit=None, period=PERIOD):
        """Send frames; return their numbers, each frame's trailer cycle and the last beat."""
        trailers = []

        def capture(plan):
            if edit is not None:
                edit(plan)
            trailers.extend(lane_frames[0].trailer_cycle for lane_frames in plan.frames)

        start = self.bench.cycle + LEAD if start is None else start
        numbers, last = self.run.send(planes, start=start, period=period, edit=capture)
        return numbers, trailers, last

    async def calibrate(self, bus, address, value):
        """Time one write presented in an idle cycle; return its cycles from present to answer."""
        access = await bus.write(self.bench.cycle + 2, address, value)
        self.record(access)
        latency = access.answered - access.presented
        self.logger.info(f"timed write presented in cycle {access.presented}, accepted in "
                         f"{access.accepted}, answered in {access.answered}")
        await self.bench.wait_cycles(4)
        return latency


# WINDOW_CTRL written around a release

@pyuvm.test()
class test_window_ctrl_at_release(ControlTest):
    """WINDOW_CTRL answered in each cycle from 10 before a close to 8 after it, and at 12.

    A track moves one position a frame, so each value gives the frame its own records: the
    default tolerances make it a repeat, zero tolerances report it as a new track, and with
    the mode off there is no union. The side of the close that each frame took is found by
    running the model with the write on either side. A write answered 8 or more cycles before
    the close must reach the frame and one answered after it must not. In the cycles between,
    the frame must take the old or the new value as a whole.
    """

    SEED = 101
    OFFSETS = (-12, -10, -9, -8, -7, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12)
    SEQUENCE = (TIGHT, WINDOW_OFF, WINDOW_ON, WINDOW_OFF, TIGHT, WINDOW_ON)
    FIRST = 2

    def schedule_with(self, base, writes, sides):
        """The base schedule plus each write moved to the given side of its frame's close."""
        schedule = copy.deepcopy(base)
        for (_, close, value, _), side in zip(writes, sides):
            schedule.write(close - MB.APPLY_LEAD if side else close + 1, WINDOW_CTRL, value)
        return schedule

    def find_side(self, base, writes, sides, index, lanes, number, got):
        """The sides of write `index` whose model records of its frame equal the block's."""
        outcomes = {}
        for side in (True, False):
            trial = sides + [side] + [False] * (len(writes) - index - 1)
            expected = self.expect(lanes=lanes, schedule=self.schedule_with(base, writes, trial))
            outcomes[side] = model_packet(expected, number)
        return [side for side in (True, False) if outcomes[side] == got], \
            outcomes[True] == outcomes[False]

    async def body(self):
        self.start_window()
        build = self.build
        count = self.FIRST + len(self.OFFSETS) + 1
        planes, roads = moving_track(build, count)
        coefs = TS.random_coefficients(self.rng, range(4))
        await self.load_tables(F.Tables(build, roads=roads, coefs=coefs), SP.ABSOLUTE)
        await self.window_ctrl(WINDOW_ON)
        bus = TimedBus(self)
        latency = await self.calibrate(bus, WINDOW_CTRL, WINDOW_ON)
        base = copy.deepcopy(self.schedule)

        # Send the track and time one write to each frame from the third on
        numbers, closes, last = self.send_timed(planes)
        writes = []
        for index, offset in enumerate(self.OFFSETS):
            frame = self.FIRST + index
            value = self.SEQUENCE[index % len(self.SEQUENCE)]
            access = bus.write_at(closes[frame] + offset - latency, WINDOW_CTRL, value)
            writes.append((frame, closes[frame], value, access))
        await self.bench.wait_until(last + 1)
        await self.drain()
        bus.detach()

        # Check the writes' responses and the cycles they hit
        problems = []
        released = {r.frame: r for r in self.timing()}
        for index, (frame, close, value, access) in enumerate(writes):
            if access.response != OKAY:
                problems.append(f"WINDOW_CTRL {value:#x} got response {access.response}")
            if access.answered - close != self.OFFSETS[index]:
                problems.append(f"write {index} answered {access.answered - close} cycles from the "
                                f"close of frame {frame}, aimed at {self.OFFSETS[index]}")
            if released[numbers[frame]].close != close:
                problems.append(f"frame {numbers[frame]:#x} closes in cycle "
                                f"{released[numbers[frame]].close}, not at its trailer {close}")
        self.fail_on(problems)

        # Find the side of the close that each frame took and compare it with the rule
        packets, _ = split_packets(self.bench.beats)
        received = received_by_number(packets)
        sides = []
        for index, (frame, close, value, access) in enumerate(writes):
            lanes = [[item for item in items if item[0] <= close] for items in self.run.lanes]
            matched, same = self.find_side(base, writes, sides, index, lanes, numbers[frame],
                                           received.get(numbers[frame]))
            rule = MB.applies(access.answered, close)
            offset = access.answered - close
            if same:
                problems.append(f"frame {numbers[frame]:#x}: the old and new WINDOW_CTRL give the "
                                f"same records, so the stimulus cannot tell them apart")
            if not matched:
                problems.append(f"frame {numbers[frame]:#x}: records match neither the old nor the "
                                f"new WINDOW_CTRL of a write answered {offset:+d} cycles from its "
                                f"close")
                sides.append(bool(rule))
                continue
            side = matched[0]
            sides.append(side)
            want = {True: "must reach it", False: "must not reach it", None: "may reach it"}[rule]
            self.logger.info(f"WINDOW_CTRL {value:#05x} answered {offset:+d} cycles from the close of "
                             f"frame {numbers[frame]:#x}: the frame took the "
                             f"{'new' if side else 'old'} value, and the write {want}")
            if rule is not None and side != rule:
                problems.append(f"WINDOW_CTRL {value:#05x} answered {offset:+d} cycles from the close "
                                f"of frame {numbers[frame]:#x} {'reached' if side else 'missed'} "
                                f"that frame, but a write answered "
                                f"{'after the close' if offset > 0 else '8 or more cycles before it'} "
                                f"{want}")
        for text in problems:
            self.logger.error(text)

        # Check every record and counter with each write on the side that its frame took
        self.schedule = self.schedule_with(base, writes, sides)
        self.events += [RP.write(access.answered, WINDOW_CTRL, value) for _, _, value, access in writes]
        values = [WINDOW_ON] * count
        for (frame, _, value, _), side in zip(writes, sides):
            for index in range(frame if side else frame + 1, count):
                values[index] = value
        unions = union_flags([(n, bool(v & RG.TWO_FRAME_EN), False) for n, v in zip(numbers, values)])
        _, _, frames = await self.check_window(frames=count, unions=unions)
        self.logger.info(f"tracks per frame {tracks_by_frame(frames)}, WINDOW_CTRL per frame "
                         f"{[hex(v) for v in values]}")
        self.fail_on(problems)


# Two-frame mode for exactly one frame

@pyuvm.test()
class test_window_one_frame(ControlTest):
    """The mode on for exactly one frame at a time, across the wrap and repeated numbers.

    Frame 0 follows 0xFFFFFFFF, frame 1 is sent three times, and a jump of 2^31 restarts the
    count. The mode is turned on for one frame and off for the next, each write answered
    between two closes, so a union forms only where the frame before carries the number
    before, whatever the mode was then.
    """

    SEED = 102
    NUMBERS = (0xFFFFFFFD, 0xFFFFFFFE, 0xFFFFFFFF, 0x0, 0x1, 0x1, 0x1, 0x2, 0x3, 0x4,
               0x80000005, 0x80000006, 0x80000007)
    MODES = (0, 0, 0, 1, 0, 1, 0, 1, 0, 0, 1, 1, 0)
    UNIONS = (0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0)

    async def body(self):
        self.start_window()
        build = self.build
        planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in self.NUMBERS]

        def renumber(plan):
            for lane_frames, number in zip(plan.frames, self.NUMBERS):
                for lane_frame in lane_frames:
                    lane_frame.renumber(number)

        # Send the frames and switch the mode between closes
        _, closes, last = self.send_timed(planes, edit=renumber)
        for index in range(1, len(self.NUMBERS)):
            if self.MODES[index] != self.MODES[index - 1]:
                value = WINDOW_ON if self.MODES[index] else WINDOW_OFF
                cycle = await self.write_near(closes[index - 1], 10, WINDOW_CTRL, value)
                self.logger.info(f"WINDOW_CTRL {value:#05x} answered in cycle {cycle}, "
                                 f"{cycle - closes[index - 1]} after the close before frame "
                                 f"{self.NUMBERS[index]:#x}")
        await self.bench.wait_until(last + 1)
        await self.drain()

        unions = union_flags([(n, bool(m), False) for n, m in zip(self.NUMBERS, self.MODES)])
        assert unions == [bool(u) for u in self.UNIONS], f"the union rule gives {unions}"
        expected, _, _ = await self.check_window(frames=len(self.NUMBERS), unions=unions)
        sector = expected.stats["sector"]
        assert (sector["union_frames"], sector["union_misses"]) == (3, 2), sector


# Late releases

@pyuvm.test()
class test_window_late_release(ControlTest):
    """Unions and WINDOW_CTRL writes around a time-out close and the queued window after it.

    In each round frame T closes when lanes 2 to 5 time out and is released at that close.
    T+1, sent on lanes 0 and 1 only, closes one cycle later, is queued and is released on the
    floor 24 cycles after T. A WINDOW_CTRL write answered after T+1's close and before its
    release must not reach T+1, as a write answered after a close never does. In the third
    round T+1 restarts the count, so it forms no union and the frame after it does.
    """

    SEED = 103
    # (WINDOW_CTRL before, written value, cycles from T+1's close to the response, restart T+1)
    ROUNDS = ((WINDOW_ON, WINDOW_OFF, 3, False), (WINDOW_OFF, WINDOW_ON, 12, False),
              (WINDOW_ON, TIGHT, 20, True), (TIGHT, WINDOW_OFF, 22, False))
    RESTART_BACK = 40

    async def body(self):
        self.start_window()
        build = self.build
        bus = TimedBus(self)
        latency = None
        frames = []
        for before, value, after_close, restart in self.ROUNDS:
            if self.window != before:
                await self.window_ctrl(before)
            if latency is None:
                latency = await self.calibrate(bus, WINDOW_CTRL, before)
            planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(3)]
            restart_number = (self.run.number - self.RESTART_BACK) & MASK32

            def edit(plan):
                floor_timing(plan, 1)
                if restart:
                    for lane in (0, 1):
                        plan.frames[2][lane].renumber(restart_number)

            start = self.bench.cycle + LEAD
            numbers, _ = self.run.send(planes, start=start, edit=edit)
            if restart:
                numbers[2] = restart_number
                self.run.number = (restart_number + 1) & MASK32

            # Time the write after T+1's close and before its release
            released = {r.frame: r for r in self.timing()}
            queued = released[numbers[2]]
            timeout_close = released[numbers[1]]
            target = queued.close + after_close
            assert target < queued.release, \
                f"write aimed at cycle {target}, T+1 closes in {queued.close} and is released in " \
                f"{queued.release}"
            access = await bus.write(target - latency, WINDOW_CTRL, value)
            self.record(access)
            self.logger.info(f"T {numbers[1]:#x} closed in cycle {timeout_close.close} and released "
                             f"in {timeout_close.release}, T+1 {numbers[2]:#x} closed in "
                             f"{queued.close}, handed over in {queued.handover} and released in "
                             f"{queued.release}, WINDOW_CTRL {value:#05x} answered in "
                             f"{access.answered}")
            assert access.answered == target, f"write answered in cycle {access.answered}, aimed at {target}"
            self.window = value

            # Send two more frames once the queued window is handed over
            later = await self.stream([TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(2)],
                                      start=queued.release + PERIOD)
            numbers += later
            modes = [before, before, before, value, value]
            frames += [(n, bool(m & RG.TWO_FRAME_EN), False) for n, m in zip(numbers, modes)]
        bus.detach()

        # Name each frame whose union bit departs from the rule before the full check
        unions = union_flags(frames)
        self.logger.info(f"frames {[hex(n) for n, _, _ in frames]}, unions {[int(u) for u in unions]}")
        packets, _ = split_packets(self.bench.beats)
        got = [bool(beat1 >> UNION_BIT & 1) for _, _, beat1, _ in frame_packets(packets)]
        for (number, mode, _), union, bit in zip(frames, unions, got):
            if bit != union:
                self.logger.error(f"frame {number:#x}: union bit {int(bit)}, the rule gives "
                                  f"{int(union)} with two-frame mode {'on' if mode else 'off'} in "
                                  f"its snapshot")
        await self.check_window(unions=unions)


# Counter reads timed to the cycle

@pyuvm.test()
class test_window_counter_timing(ControlTest):
    """UNION_FRAMES, UNION_MISSES and REPEATS read in every phase around the frames.

    Reads of the three counters run back to back through frames with unions, misses and
    repeats. UNION_FRAMES and UNION_MISSES count a frame 11 edges after its release, and a
    read accepted at edge a returns the count after one edge from a up to the edge at which
    its RVALID rises. A frame's repeats must all be counted when its status record leaves.
    Then COUNTER_CLEAR raises its response at edges from two before to fourteen after a
    release, and the clear wins over the union counted at its edge. Last, COUNTER_CLEAR
    raises its response 2 to 5 edges after a frame packet's last beat, and the clear wins over
    the FRAMES_SENT count 3 edges after the beat.
    """

    SEED = 104
    EVENTS = 5
    GAP_AFTER = 6
    CLEAR_EDGES = (-2, -1, 0, 1, 2, 6, 10, 11, 12, 13, 14)
    CLEAR_READ = 20
    # Keep each clear and its read clear of the next frame's, since the block holds a write
    # back while a read is answered
    CLEAR_PERIOD = 2 * PERIOD
    SENT_EDGES = (2, 3, 4, 5)
    SENT_COUNT_EDGE = 3

    async def poll(self, bus, addresses, until):
        """Read the addresses in turn until `until`, with pauses of 0 to 4 cycles between reads.

        The reads take a fixed number of cycles, so vary the pause to spread their phases
        against the 32-cycle frame period.
        """
        reads = []
        index = 0
        while self.bench.cycle < until:
            address = addresses[index % len(addresses)]
            reads.append(await bus.read(self.bench.cycle + 1 + index % 5, address))
            index += 1
        return reads

    def check_reads(self, reads, timeline, expected, packets, repeats=True):
        """Compare every timed read with the specification's bounds; return the problems."""
        problems = []
        checked = 0
        names = {sector_address(self, k): (name, k) for name, k in WINDOW_COUNTERS.items()}
        left = {}
        for packet in packets:
            if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
                left.setdefault(packet[0].data & MASK32, packet[1].cycle)
        for access in reads:
            name, index = names[access.address]
            if access.response != OKAY:
                problems.append(f"{name} read got response {access.response}")
                continue
            if index in (UNION_FRAMES, UNION_MISSES):
                allowed = allowed_values(timeline, index, access)
            elif repeats:
                low = sum(result.repeats for released, _, result in expected.frames
                          if left.get(released.frame, access.accepted + 1) <= access.accepted)
                high = sum(result.repeats for released, _, result in expected.frames
                           if released.release <= access.answered - 1)
                allowed = set(range(low, high + 1))
            else:
                continue
            checked += 1
            if access.value not in allowed:
                self.logger.error(f"{name} read {access.value} accepted in cycle {access.accepted} "
                                  f"and answered in {access.answered}, allowed {sorted(allowed)}")
                problems.append(f"{name} read {access.value} accepted in cycle {access.accepted} and "
                                f"answered in {access.answered}, the specification allows "
                                f"{sorted(allowed)}")
        self.logger.info(f"{checked} timed counter reads checked, {len(problems)} outside the "
                         f"specification")
        return problems

    def release_table(self, expected, reads, timeline):
        """Log, per frame, the last read that missed its union count and the first that held it."""
        for released, _, _ in expected.frames:
            if not released.two_frame:
                continue
            index = UNION_FRAMES if released.union else UNION_MISSES
            name = "UNION_FRAMES" if released.union else "UNION_MISSES"
            target = sector_value(timeline.at(released.release + S.UNION_COUNT_DELAY), index)
            near = [a for a in reads if a.address == sector_address(self, index)
                    and released.release - 4 <= a.accepted <= released.release + 40]
            missed = [a.accepted - released.release for a in near if a.value < target]
            held = [a.accepted - released.release for a in near if a.value >= target]
            last_missed = f"{max(missed):+d}" if missed else "none"
            first_held = f"{min(held):+d}" if held else "none"
            self.logger.info(f"frame {released.frame:#x} released in cycle {released.release}: the "
                             f"last {name} read that missed its count was accepted at release "
                             f"{last_missed}, the first that held it at release {first_held}")

    async def body(self):
        self.start_window()
        build = self.build

        # Build events that repeat over two or three frames, with roads for their unions
        planes = await self.repeated_events()
        bus = TimedBus(self)

        # Skip one number so that a frame misses its union, and poll the counters throughout
        numbers = [(self.run.number + i + int(i >= self.GAP_AFTER)) & MASK32 for i in range(len(planes))]

        def renumber(plan):
            for lane_frames, number in zip(plan.frames, numbers):
                for lane_frame in lane_frames:
                    lane_frame.renumber(number)

        start = self.bench.cycle + LEAD
        _, last = self.run.send(planes, start=start, edit=renumber)
        self.run.number = (numbers[-1] + 1) & MASK32
        addresses = [sector_address(self, k) for k in (UNION_FRAMES, UNION_MISSES, REPEATS)]
        reads = await self.poll(bus, addresses, last + S.LATENCY + 40)
        await self.drain()
        unions = union_flags([(n, True, False) for n in numbers])
        expected, packets, _ = await self.check_window(frames=len(numbers), unions=unions,
                                                       schedule=copy.deepcopy(self.schedule))
        timeline = counter_timeline(self, expected)
        self.release_table(expected, reads, timeline)
        problems = self.check_reads(reads, timeline, expected, packets)

        # Clear the counters at edges around the union count of empty frames
        latency = await self.calibrate(bus, WINDOW_CTRL, WINDOW_ON)
        empty = [TS.empty_plane(build)] * (len(self.CLEAR_EDGES) + 1)
        more, closes, last = self.send_timed(empty, period=self.CLEAR_PERIOD)
        numbers += more
        clears = []
        checks = []
        for index, edge in enumerate(self.CLEAR_EDGES):
            release = closes[index + 1]
            clear = await bus.write(release + edge + 1 - latency, self.regs.CTRL,
                                    self.track | RG.COUNTER_CLEAR)
            clears.append((release, edge, clear))
            checks.append(await bus.read(release + self.CLEAR_READ, sector_address(self, UNION_FRAMES)))
        await self.bench.wait_until(last + 1)
        await self.drain()

        # Place the clear's edge against FRAMES_SENT, which counts a last beat 3 edges after it
        more, closes, last = self.send_timed([TS.empty_plane(build)] * (len(self.SENT_EDGES) + 1),
                                             period=self.CLEAR_PERIOD)
        numbers += more
        sent = []
        for index, edge in enumerate(self.SENT_EDGES):
            beat = closes[index] + S.LATENCY
            clear = await bus.write(beat + edge + 1 - latency, self.regs.CTRL,
                                    self.track | RG.COUNTER_CLEAR)
            read = await bus.read(beat + self.CLEAR_READ, sector_address(self, RG.SECTOR["FRAMES_SENT"]))
            sent.append((beat, edge, clear, read))
        await self.bench.wait_until(last + 1)
        await self.drain()
        bus.detach()
        last_beats = {b.cycle for b in self.bench.beats if b.last}
        for beat, edge, clear, read in sent:
            want = int(edge < self.SENT_COUNT_EDGE)
            self.logger.info(f"COUNTER_CLEAR raised at last beat {clear.raised - beat:+d}: FRAMES_SENT "
                             f"read {read.value}, the specification gives {want}")
            if beat not in last_beats or clear.raised - beat != edge:
                problems.append(f"no frame packet ended in cycle {beat}, or the clear missed its edge")
            elif read.value != want:
                problems.append(f"COUNTER_CLEAR raised {edge} cycles after a packet's last beat left "
                                f"FRAMES_SENT at {read.value}, the specification gives {want}")
            clears.append((beat, edge, clear))

        # Replay each clear at the edge at which its response was raised. The frames' schedule
        # leaves the clears out, since CTRL keeps its datapath bit and a write this near a close
        # has no side that the model could take.
        for release, edge, clear in clears:
            if clear.raised - release != edge:
                problems.append(f"COUNTER_CLEAR raised {clear.raised - release} cycles from a release, "
                                f"aimed at {edge}")
            if clear.response != OKAY:
                problems.append(f"COUNTER_CLEAR got response {clear.response}")
            self.events.append(RP.write(clear.raised, clear.address, clear.data))
        expected, packets = await self.check(registers=False, label="clears: ")
        timeline = counter_timeline(self, expected)
        for (release, edge, clear), read in zip(clears[:len(checks)], checks):
            want = int(edge < S.UNION_COUNT_DELAY)
            self.logger.info(f"COUNTER_CLEAR raised at release {clear.raised - release:+d}: "
                             f"UNION_FRAMES read {read.value} "
                             f"{read.accepted - release} cycles after the release, the union counted "
                             f"at release +{S.UNION_COUNT_DELAY} gives {want}")
        problems += self.check_reads(checks, timeline, expected, packets, repeats=False)

        # Check the union bits and the window counters at the end
        received = frame_packets(packets)
        flags = [bool(beat1 >> UNION_BIT & 1) for _, _, beat1, _ in received]
        want = union_flags([(n, True, False) for n in numbers])
        if flags != want:
            problems.append(f"union bits {[int(f) for f in flags]}, the rule gives {[int(f) for f in want]}")
        got = await self.read_window_counters()
        final = timeline.at(self.bench.cycle)
        model = {name: sector_value(final, k) for name, k in WINDOW_COUNTERS.items()}
        self.logger.info(f"window counters after the clears {got}, model {model}")
        if got != model:
            problems.append(f"window counters after the clears {got}, the model says {model}")
        self.fail_on(problems)


# Reserved bits of WINDOW_CTRL

@pyuvm.test()
class test_window_ctrl_reserved(ControlTest):
    """WINDOW_CTRL with its reserved bits written as ones, and writes without every strobe.

    Reserved bits read as zero and are ignored, so 0xFFFFFFFF turns the mode on with both
    tolerances at 3 and reads back as 0x331. A write with only some strobes gets SLVERR and
    changes nothing. The moving track then runs under the all-ones word and under the word
    with every bit but TWO_FRAME_EN set.
    """

    SEED = 105
    FRAMES = 6
    # (data, byte strobes, response, value read back after it)
    WRITES = ((0xFFFFFFFF, FULL_STROBE, OKAY, 0x331), (0xFFFFFCCE, FULL_STROBE, OKAY, 0x000),
              (0x00000331, 0x1, SLVERR, 0x000), (0x00000331, 0x3, SLVERR, 0x000),
              (0x00000211, FULL_STROBE, OKAY, 0x211), (0x00000000, 0x2, SLVERR, 0x211),
              (0xFFFFFFFF, FULL_STROBE, OKAY, 0x331))

    async def body(self):
        self.start_window()
        build = self.build
        planes, roads = moving_track(build, 2 * self.FRAMES)
        coefs = TS.random_coefficients(self.rng, range(4))
        await self.load_tables(F.Tables(build, roads=roads, coefs=coefs), SP.ABSOLUTE)
        bus = TimedBus(self)

        # Write each word and read it back
        problems = []
        for data, strobe, response, readback in self.WRITES:
            access = await bus.write(self.bench.cycle + 1, WINDOW_CTRL, data, strobe)
            self.record(access)
            value = await bus.read(self.bench.cycle + 1, WINDOW_CTRL)
            model, _ = self.schedule.registers.read(WINDOW_CTRL)
            self.logger.info(f"WINDOW_CTRL {data:#010x} with strobes {strobe:#x}: response "
                             f"{access.response}, reads {value.value:#x}, the model reads {model:#x}")
            if (access.response, value.value) != (response, readback) or model != readback:
                problems.append(f"WINDOW_CTRL {data:#010x} with strobes {strobe:#x}: response "
                                f"{access.response} and read {value.value:#x}, want {response} and "
                                f"{readback:#x}")
        self.fail_on(problems)

        # Run the track under the all-ones word, then with only the enable bit clear
        numbers = await self.stream(planes[:self.FRAMES])
        off = await bus.write(self.bench.cycle + 1, WINDOW_CTRL, 0xFFFFFFFE)
        self.record(off)
        await self.bench.wait_cycles(SP.CLEAR)
        numbers += await self.stream(planes[self.FRAMES:])
        bus.detach()
        modes = [True] * self.FRAMES + [False] * self.FRAMES
        unions = union_flags([(n, m, False) for n, m in zip(numbers, modes)])
        _, _, frames = await self.check_window(frames=len(numbers), unions=unions)
        self.logger.info(f"tracks per frame {tracks_by_frame(frames)}")


# Resets around a release

@pyuvm.test()
class test_window_reset_at_release(ControlTest):
    """A reset asserted in cycles around a release with the mode on.

    Frames k-1 and k are sent and rst_ni falls at an offset from k's close. An access is
    presented across the reset and must be accepted in the first cycle after it: a
    WINDOW_CTRL write that turns the mode on, or a read of WINDOW_CTRL that returns zero
    followed by the write. The frames after the reset start at k when the offset leaves k
    unreleased by the block's internal strobe or not, so a kept frame that survived the reset
    would give the first of them a union. It must form none, and the next ones must.
    """

    SEED = 106
    # (offset of the reset from k's close, first frame after the reset less k)
    RESETS = ((-2, 0), (-1, 0), (0, 0), (1, 0), (2, 1), (8, 0), (9, 1), (10, 1))
    BEFORE = 2
    AFTER = 3
    HOLD = 5
    MISS_MARGIN = 20

    def check_before(self, segment, lanes, reset_at):
        """Frames of a segment out before its reset: in order and bit-exact with the model."""
        board = Scoreboard(self.build, self.logger)
        lanes = [[item for item in items if item[0] < reset_at] for items in lanes]
        early = self.expect(lanes, SH.ShareInput(), copy.deepcopy(segment["schedule"]))
        packets, _ = split_packets([b for b in self.bench.beats if segment["out"] <= b.cycle < reset_at])
        label = f"before the reset at {reset_at}: "
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label=label)
        for index in missing:
            released = early.frames[index][0]
            if released.anchor + S.LATENCY < reset_at - self.MISS_MARGIN:
                board.fail(f"{label}frame {released.frame:#x} due in cycle "
                           f"{released.anchor + S.LATENCY} is missing")
        model = [released.union for released, _, _ in early.frames]
        rule = union_flags([(released.frame, True, index == 0 and segment["after_reset"])
                            for index, (released, _, _) in enumerate(early.frames)])
        if model != rule:
            board.fail(f"{label}the model's unions {model}, the rule gives {rule}")
        board.assert_clean()
        return len(delivered)

    async def body(self):
        self.start_window()
        bench = self.bench
        build = self.build
        await self.window_ctrl(WINDOW_ON)
        segment = {"out": 0, "schedule": copy.deepcopy(self.schedule), "after_reset": False}
        problems = []
        for round_index, (offset, step) in enumerate(self.RESETS):
            # Send k-1 and k and plan the reset from k's close
            planes = [TS.region_tracks(self.rng, build, (2, 2, 2)) for _ in range(self.BEFORE)]
            numbers, closes, _ = self.send_timed(planes)
            reset_at = closes[-1] + offset
            out = bench.plan_reset(reset_at, self.HOLD)
            for cycle in [cycle for cycle in bench.schedule if cycle >= reset_at]:
                del bench.schedule[cycle]
            before = (segment, self.run.lanes)

            # Present an access across the reset and send frames from k on
            self.run = FrameRun(self, numbers[-1] + step)
            self.schedule = MB.Schedule(build, init_done=False)
            self.events = []
            self.window = WINDOW_OFF
            segment = {"out": out, "schedule": None, "after_reset": True}
            bus = TimedBus(self)
            read_first = round_index % 2 == 1
            first = bus.read_at(bench.release_at, WINDOW_CTRL) if read_first else \
                bus.write_at(bench.release_at, WINDOW_CTRL, WINDOW_ON)
            start = out + (LEAD if read_first else 0)
            after, last = self.run.send([TS.region_tracks(self.rng, build, (2, 2, 2))
                                         for _ in range(self.AFTER)], start=start)
            await bus.wait(first)
            await bench.wait_cycles(2)
            bus.detach()
            delivered = self.check_before(*before, reset_at)
            self.logger.info(f"reset {offset:+d} from the close of {numbers[-1]:#x} in cycle "
                             f"{reset_at}, out in {out}, {delivered} frames delivered before it; "
                             f"{first.kind} of WINDOW_CTRL accepted in cycle {first.accepted}, "
                             f"answered {first.value if read_first else first.response}; frames "
                             f"{[hex(n) for n in after]} sent from cycle {start}")
            if first.accepted != out:
                problems.append(f"reset {offset:+d}: {first.kind} accepted in cycle {first.accepted}, "
                                f"the first cycle out of reset is {out}")
            if read_first:
                if (first.value, first.response) != (0, OKAY):
                    problems.append(f"reset {offset:+d}: WINDOW_CTRL read {first.value:#x} "
                                    f"({first.response}) in the first cycle after reset")
                await self.window_ctrl(WINDOW_ON, settle=0)
            else:
                self.record(first)
                self.window = WINDOW_ON
            segment["schedule"] = copy.deepcopy(self.schedule)
            await bench.wait_until(last + 1)
            await self.drain()

            # Check the fresh block: no union for the first frame after the reset
            unions = union_flags([(n, True, index == 0) for index, n in enumerate(after)])
            await self.check_window(unions=unions, lanes=self.run.lanes,
                                    schedule=copy.deepcopy(self.schedule),
                                    beats=[b for b in bench.beats if b.cycle >= out], start=out,
                                    label=f"after reset {offset:+d}: ")
        self.fail_on(problems)
