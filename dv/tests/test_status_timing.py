"""STATUS field timing and spy window reads."""

import cocotb
import numpy as np
import pyuvm

from fsymodel import calo as CA
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import stream as S

from axil_pins import AxilPins
from fsy_env import FsyTest
from lane_stim import Schedule, empty_hits

BUILDS = ["large", "small"]

# Cycles before the edge r at which a STATUS read's RVALID rises
LOCK_LAG = 2
FIFO_LAG = 1
# Cycles from an overrun header that may still read as locked
OVERRUN_SHOWN = 2

# RVALID rises at the third edge after acceptance
RISE_AFTER_ACCEPT = 3
TIMEOUT = 8
LAGS = range(0, 10)
SPAN_MEASURED = 6
READ_DELAYS = (0, 0, 0, 1, 2, 3)
LOCK_MASK = 0x7F
FIFO_MASK = 0x7F
INIT_LIMIT = 2400
FRAME_PERIODS = (31, 33, 34, 35)
SPY_STATUS_WORD = 0x83000
JUDGED_BEFORE_LAST = 3


def rise(read):
    """The edge r at which RVALID rose, one before the first edge that sampled it high."""
    return read.answered - 1


# Expected state
class Timeline:
    """One STATUS field as a function of the cycle, with the bits that may read either way."""

    def __init__(self, value, either=None):
        self.value = value
        self.either = either or (lambda cycle, span: 0)

    def matches(self, cycle, seen, span):
        loose = self.either(cycle, span)
        return (seen ^ self.value(cycle)) & ~loose == 0


def lag_windows(reads, field, timeline, span):
    """Narrowest [low, high] lag windows such that every read shows the state of a cycle r - lag
    with lag in the window. A window of one lag means a fixed lag."""
    fits = []
    for read in reads:
        seen = field(read.value)
        fits.append({lag for lag in LAGS if timeline.matches(rise(read) - lag, seen, span)})
    windows = []
    for width in range(len(LAGS)):
        for low in LAGS:
            high = low + width
            if high > LAGS[-1]:
                break
            if all(any(low <= lag <= high for lag in fit) for fit in fits):
                windows.append((low, high))
        if windows:
            return windows
    return windows


def lock_trace(items, build, timeout, end):
    """Lock bits of every cycle up to `end` and the overrun headers, as the receivers judge them.

    items maps a cycle to {lane: beat}, with the cluster lane as lane 6. The cluster receiver
    hands every good completion on at once, so it never holds one.
    """
    receivers = [S.LaneReceiver(lane, build.hit_beats, timeout) for lane in range(P.LANES)]
    aligner = S.Aligner(receivers, build)
    cluster = S.LaneReceiver(CA.LANE_ID, CA.CLUSTERS, timeout)
    first = min(items)
    locks = {}
    for cycle in range(first, end + 1):
        beats = items.get(cycle, {})
        for receiver in receivers:
            receiver.step(cycle, beats.get(receiver.lane))
        aligner.step(cycle)
        cluster.step(cycle, beats.get(CA.LANE_ID))
        cluster.held.clear()
        locks[cycle] = sum(1 << index for index, receiver in enumerate(receivers + [cluster])
                           if receiver.locked)
    overruns = sorted((cycle, lane) for receiver in receivers
                      for cycle, lane, name in receiver.events if name == "overrun")
    return locks, overruns, first


def lock_timeline(locks, overruns, first, end):
    def value(cycle):
        if cycle < first:
            return 0
        return locks[min(cycle, end)]

    def either(cycle, span):
        return sum(1 << lane for header, lane in overruns if header <= cycle < header + span)
    return Timeline(value, either)


# Stimulus
def spaced(beats, first, rng, spacing):
    """[cycle, beat] items with 1 to `spacing` cycles from one beat to the next."""
    items = []
    cycle = first
    for beat in beats:
        items.append([cycle, beat])
        cycle += int(rng.integers(1, spacing + 1))
    return items


def lane_events(rng, build, lane, start, end, timeout):
    """One lane's lone headers, partial frames, frames with a good or bad trailer and stray beats."""
    calo = lane == CA.LANE_ID
    items = []
    cycle = start + int(rng.integers(0, 12))
    number = 0x100 * (lane + 1)
    kinds = ("header", "partial", "frame", "stray", "bad_crc", "wrong_id")
    while True:
        kind = kinds[int(rng.choice(len(kinds), p=(0.25, 0.15, 0.2, 0.15, 0.15, 0.1)))]
        number += 1
        if calo:
            frame = CA.cluster_frame(number, [])
        else:
            frame = LN.lane_frame(number, lane, empty_hits(build)[lane])
        if kind == "header":
            beats = frame[:1]
        elif kind == "wrong_id":
            beats = [LN.header_beat(number, (lane + 1) % (CA.LANE_ID + 1))]
        elif kind == "partial":
            beats = frame[:int(rng.integers(2, 5))]
        elif kind == "bad_crc":
            beats = frame[:-1] + [frame[-1] ^ 1]
        elif kind == "stray":
            beats = frame + [int(rng.integers(1 << 47))]
        else:
            beats = frame
        spacing = timeout - 1 if kind == "partial" else 2
        placed = spaced(beats, cycle, rng, spacing)
        if kind == "stray":
            placed[-1][0] = placed[-2][0] + int(rng.integers(1, timeout))
        if placed[-1][0] >= end:
            return items
        items += placed
        cycle = placed[-1][0] + int(rng.integers(1, timeout + 10))


def overrun_rounds(rng, build, start, rounds, fast_lane):
    """Lanes other than `fast_lane` send frames with 1 to 3 cycles between beats, together, while
    `fast_lane` sends frames back to back, so that it holds two completions before a window
    opens and its next header is an overrun."""
    lanes = [[] for _ in range(P.LANES)]
    plane = empty_hits(build)
    cycle = start
    number = 0x800
    for _ in range(rounds):
        gaps = [int(g) for g in rng.integers(1, 4, build.hit_beats + 2)]
        cycles = list(np.cumsum([0] + gaps[:-1]) + cycle)
        for lane in range(P.LANES):
            if lane != fast_lane:
                beats = LN.lane_frame(number, lane, plane[lane])
                lanes[lane] += [[int(c), b] for c, b in zip(cycles, beats)]
        cycle = int(cycles[-1]) + int(rng.integers(1, 4))
        number += 1
    beat_cycle = start + int(rng.integers(0, 4))
    fast_number = 0x800
    while beat_cycle + build.hit_beats + 1 < cycle:
        beats = LN.lane_frame(fast_number, fast_lane, plane[fast_lane])
        lanes[fast_lane] += [[beat_cycle + i, b] for i, b in enumerate(beats)]
        beat_cycle += len(beats)
        fast_number += 1
    return lanes, cycle


def regular_frames(build, first_number, start, periods):
    """Sector frames of empty planes on all six lanes, the header of frame k at start plus
    the first k periods."""
    schedule = Schedule(build)
    plane = empty_hits(build)
    cycle = start
    for index, period in enumerate(periods):
        schedule.add_frame(first_number + index, plane, cycle)
        cycle += period
    return schedule.lanes()


def frame_packets(beats):
    """(frame number, beat count, cycle of the last beat) of every frame packet sent."""
    packets = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat.last:
            kind = R.split_tuser(current[0].user)[0]
            if kind == R.KIND_STATUS:
                packets.append((current[0].data & LN.MASK32, len(current), beat.cycle))
            current = []
    return packets


class StatusTest(FsyTest):
    """Base test: the pin-level AXI4-Lite port, STATUS read back to back."""

    WATCHDOG = 30_000
    STREAM = 0

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.start()
        bench.watchdog = self.WATCHDOG
        self.rng = np.random.default_rng([cocotb.RANDOM_SEED, self.STREAM])
        self.port = AxilPins(bench, self.logger, self.rng)
        self.port.start()
        self.problems = []
        self.logger.info(f"{type(self).__name__}: {self.build.name} build, seed {cocotb.RANDOM_SEED}")
        self.out_of_reset = await bench.reset()
        try:
            await self.body()
            await self.port.idle()
        finally:
            self.port.check_all_answered()
        failures = self.port.summary() + self.problems
        assert not bench.errors, f"{len(bench.errors)} bench errors, first: {bench.errors[0]}"
        assert not failures, f"{len(failures)} failures: " + " | ".join(failures[:12])
        self.drop_objection()

    def fail(self, text):
        if len(self.problems) < 40:
            self.logger.error(text)
        self.problems.append(text)

    async def write(self, address, value):
        write = await self.port.finish(self.port.write(address, value), 40)
        assert write.response == 0, f"{write.name()} got response {write.response}"
        return write

    async def poll(self, address, until, limit=80):
        """Read `address` back to back, each read 0 to 3 cycles after the last, until the read
        accepted at or after cycle `until`."""
        port = self.port
        reads = []
        while port.sampled < until:
            delay = int(self.rng.choice(READ_DELAYS))
            read = await port.finish(port.read(address, at=port.next_cycle() + delay), limit)
            reads.append(read)
        return reads

    async def wait_init(self):
        port = self.port
        while True:
            read = await port.finish(port.read(MR.STATUS), 40)
            if read.value & MR.INIT_DONE:
                return
            if port.sampled > self.out_of_reset + INIT_LIMIT:
                raise AssertionError("STATUS.INIT_DONE not set in time")

    def check_latency(self, reads):
        for read in reads:
            if rise(read) - read.accepted != RISE_AFTER_ACCEPT:
                self.fail(f"STATUS read accepted at edge {read.accepted}: RVALID rose at edge "
                          f"{rise(read)}, not {RISE_AFTER_ACCEPT} edges later")

    def check_field(self, reads, name, field, timeline, lag, span):
        """Check every read against the field's state at r - lag; log the lags that fit."""
        wrong = 0
        for read in reads:
            cycle = rise(read) - lag
            seen = field(read.value)
            if not timeline.matches(cycle, seen, span):
                wrong += 1
                self.fail(f"{name}: STATUS read accepted at edge {read.accepted}, RVALID rose at edge "
                          f"{rise(read)}, reads {seen:#x}, the state of cycle r - {lag} = {cycle} "
                          f"is {timeline.value(cycle):#x} (cycles {cycle - 2} to {cycle + 2}: "
                          f"{[hex(timeline.value(c)) for c in range(cycle - 2, cycle + 3)]})")
        windows = lag_windows(reads, field, timeline, SPAN_MEASURED)
        shown = ", ".join(f"r - {high}" if low == high else f"r - {high} to r - {low}"
                          for low, high in windows) or "none within r - 9 to r"
        self.logger.info(f"{name}: {len(reads)} reads, {wrong} differ from cycle r - {lag}; the "
                         f"reads fit the state of {shown}")
        return windows


# Tests
@pyuvm.test()
class test_status_lock_timing(StatusTest):
    """STATUS bits 13:8 and 14 follow the lanes' lock state.

    With LANE_TIMEOUT at 8, each hit lane and the cluster lane get lone headers, partial
    frames that time out in RECEIVE, frames that time out in IDLE, frames with a bad trailer,
    frames followed by a stray beat (a framing error) and headers with another lane's id, at
    random times. Then five hit lanes send frames together with 1 to 3 cycles between beats
    while the sixth sends frames back to back, so that its headers overrun. STATUS is read
    back to back with 0 to 3 idle cycles between reads, so the reads fall on every phase.
    Each read must give the lock state of the receivers (model receivers and aligner) in
    cycle r - 2, r the edge at which RVALID rises, where a lane whose good header at h is
    an overrun may read as locked in cycles h and h + 1.
    """

    STREAM = 1
    QUIET = 1200
    ROUNDS = 12

    async def body(self):
        bench, build, rng = self.bench, self.build, self.rng
        await self.write(MR.LANE_TIMEOUT, TIMEOUT)

        # Lock and time out every lane
        start = bench.cycle + 30
        end = start + self.QUIET
        items = {}
        lanes = [lane_events(rng, build, lane, start, end, TIMEOUT) for lane in range(P.LANES + 1)]

        # Overrun two lanes in turn
        fast_start = end + TIMEOUT + 40
        first, after = overrun_rounds(rng, build, fast_start, self.ROUNDS, 5)
        second, after = overrun_rounds(rng, build, after + TIMEOUT + 40, self.ROUNDS, 2)
        for lane in range(P.LANES):
            lanes[lane] += first[lane] + second[lane]
        for lane, lane_items in enumerate(lanes):
            for cycle, beat in lane_items:
                items.setdefault(cycle, {})[lane] = beat
        bench.drive_lanes(lanes[:P.LANES])
        bench.drive_calo(lanes[CA.LANE_ID])
        last = max(items)
        self.logger.info(f"lane events from cycle {start} to {end}, overrun rounds from "
                         f"{fast_start} to {after}, last beat in cycle {last}")

        # Read STATUS throughout
        reads = await self.poll(MR.STATUS, last + 3 * TIMEOUT)
        self.check_latency(reads)
        horizon = max(rise(read) for read in reads)
        locks, overruns, begin = lock_trace(items, build, TIMEOUT, horizon)
        self.logger.info(f"{len(reads)} STATUS reads; the receivers overrun at "
                         f"{[(cycle, lane) for cycle, lane in overruns]}")
        if len({lane for _, lane in overruns}) < 2:
            self.fail(f"the stimulus gave overruns on lanes {sorted({l for _, l in overruns})}, "
                      f"not on two lanes")
        timeline = lock_timeline(locks, overruns, begin, horizon)
        changes = sum(1 for c in range(begin + 1, horizon) if locks[c] != locks[c - 1])
        self.logger.info(f"{changes} cycles in which a lock bit changes")

        # Check each read against the state of r - LOCK_LAG
        windows = self.check_field(reads, "lock bits 14:8", lambda v: v >> 8 & LOCK_MASK,
                                   timeline, LOCK_LAG, OVERRUN_SHOWN)
        for lane in range(P.LANES + 1):
            lane_timeline = Timeline(lambda c, lane=lane: timeline.value(c) >> lane & 1,
                                     lambda c, s, lane=lane: timeline.either(c, s) >> lane & 1)
            lane_windows = lag_windows(reads, lambda v, lane=lane: v >> (8 + lane) & 1,
                                       lane_timeline, SPAN_MEASURED)
            self.logger.info(f"{'cluster lane' if lane == CA.LANE_ID else f'lane {lane}'}: reads "
                             f"fit lags {lane_windows}")

        # Measure how long an overrun header reads as locked
        lag = windows[0][0] if len(windows) == 1 and windows[0][0] == windows[0][1] else LOCK_LAG
        shown = {}
        for header, lane in overruns:
            for read in reads:
                offset = rise(read) - lag - header
                if -1 <= offset < SPAN_MEASURED:
                    shown.setdefault(offset, set()).add(read.value >> (8 + lane) & 1)
        self.logger.info(f"overrun headers at h read as locked (1) or not (0) in cycle h + k, "
                         f"k: {dict(sorted((k, sorted(v)) for k, v in shown.items()))}")


@pyuvm.test()
class test_status_fifo_timing(StatusTest):
    """STATUS bits 22:16 count the frame packets in the output FIFO.

    After initialization, 24 frames of empty planes are sent on all six lanes, 31 to 35 cycles
    apart. The first six pass with TREADY high, so each packet stays in the FIFO for a few
    cycles. TREADY is then held low for twelve frame periods, and after that it is high in
    a random half of the cycles until the FIFO is empty. STATUS is read back to back with 0 to
    3 idle cycles between reads. A packet of n beats enters at t_anchor + 157 - n - 2, and each
    read must count the packets that entered at or before edge r - 1 and whose last beat was
    not transferred at or before it, r the edge at which RVALID rises.
    """

    STREAM = 2
    FRAMES = 24
    OPEN = 6
    HELD = 12

    async def body(self):
        bench, build, rng = self.bench, self.build, self.rng
        await self.wait_init()
        self.logger.info(f"INIT_DONE read by edge {self.port.sampled}")

        # Send frames, with TREADY low and then random
        start = bench.cycle + 40
        periods = [int(p) for p in rng.choice(FRAME_PERIODS, self.FRAMES)]
        lanes = regular_frames(build, 0x40, start, periods)
        bench.drive_lanes(lanes)
        anchors = [bench.anchor_of(0x40 + index) for index in range(self.FRAMES)]
        low = anchors[self.OPEN - 1] + S.LATENCY + 1
        high = low + self.HELD * 33
        ready = np.ones(high + 2000, dtype=bool)
        ready[low:high] = False
        ready[high:] = rng.random(len(ready) - high) < 0.5
        bench.set_ready("table", ready)
        self.logger.info(f"frames 0x40 to {0x40 + self.FRAMES - 1:#x} complete in cycles "
                         f"{anchors[0]} to {anchors[-1]}, TREADY low from {low} to {high}")

        # Read STATUS until every packet has left
        reads = await self.poll(MR.STATUS, anchors[-1] + S.LATENCY + 20)
        while len(frame_packets(bench.beats)) < self.FRAMES and bench.cycle < len(ready):
            reads += await self.poll(MR.STATUS, self.port.sampled + 40)
        reads += await self.poll(MR.STATUS, self.port.sampled + 20)
        self.check_latency(reads)

        # Find the entry and leaving cycles of every packet
        packets = frame_packets(bench.beats)
        numbers = [number for number, _, _ in packets]
        if numbers != [0x40 + index for index in range(self.FRAMES)]:
            self.fail(f"frame packets {[hex(n) for n in numbers]}")
            return
        spans = []
        for (number, beats, last), anchor in zip(packets, anchors):
            spans.append((S.entry_cycle(anchor, beats), last))
        for index, (number, beats, last) in enumerate(packets[:self.OPEN]):
            if last != anchors[index] + S.LATENCY:
                self.fail(f"frame {number:#x} ends in cycle {last}, not {S.LATENCY} cycles after "
                          f"its anchor {anchors[index]}")
        self.logger.info(f"{len(reads)} STATUS reads; packets of {packets[0][1]} beats, in the FIFO "
                         f"from and until cycles {spans}")

        def count(cycle):
            return sum(1 for entry, last in spans if entry <= cycle < last)

        most = max(count(c) for c in range(spans[0][0], spans[-1][1]))
        self.logger.info(f"up to {most} frame packets in the FIFO")
        self.check_field(reads, "frame packets 22:16", lambda v: v >> 16 & FIFO_MASK,
                         Timeline(count), FIFO_LAG, 0)


@pyuvm.test()
class test_spy_read_timing(StatusTest):
    """A spy window read returns the capture in force at a cycle between its acceptance and its
    response.

    After initialization, each round writes CTRL.SPY_REQUEST, sends one frame of empty planes
    on all lanes, and reads spy status word 0 (the frame number) back to back with 0 to 3 idle
    cycles between reads around the frame's judgement at t_anchor + 154, when its trailer beat
    enters the FIFO and the frame is frozen. It then writes CTRL.SPY_ARM, which unfreezes the
    buffer at the edge at which BVALID rises, while the reads go on. Each read must return
    the frozen frame's number or zero, whichever was in force at some cycle from its
    acceptance to its response, the first edge that samples RVALID high.
    """

    STREAM = 3
    ROUNDS = 12

    async def body(self):
        bench, build, rng, port = self.bench, self.build, self.rng, self.port
        await self.wait_init()
        changes = []
        reads = []
        for round_index in range(self.ROUNDS):
            number = 0x200 + round_index

            # Freeze the next frame
            await self.write(MR.CTRL, MR.SPY_REQUEST)
            start = bench.cycle + 20
            bench.drive_lanes(regular_frames(build, number, start, [0]))
            anchor = bench.anchor_of(number)
            judged = anchor + S.LATENCY - JUDGED_BEFORE_LAST
            changes.append((judged, number))
            await bench.wait_until(judged - 24 - int(rng.integers(0, 4)))
            reads += await self.poll(SPY_STATUS_WORD, judged + 16)

            # Unfreeze it while reading
            at = port.next_cycle() + 12 + int(rng.integers(0, 4))
            arm = port.write(MR.CTRL, MR.SPY_ARM, at=at)
            reads += await self.poll(SPY_STATUS_WORD, at + 16)
            await port.finish(arm, 40)
            changes.append((rise(arm), 0))
            self.logger.info(f"round {round_index}: frame {number:#x} judged in cycle {judged}, "
                             f"SPY_ARM accepted at edge {arm.accepted}, BVALID rose at edge "
                             f"{rise(arm)}")

        # Check each read against the captures from its acceptance to its response
        def capture(cycle):
            value = 0
            for at, number in changes:
                if at <= cycle:
                    value = number
            return value

        latencies = sorted({read.answered - read.accepted for read in reads})
        wrong = 0
        near = 0
        for read in reads:
            allowed = {capture(c) for c in range(read.accepted, read.answered + 1)}
            near += len(allowed) > 1
            if read.value not in allowed:
                wrong += 1
                self.fail(f"spy read accepted at edge {read.accepted}, answered at edge "
                          f"{read.answered}, returned {read.value:#x}, expected "
                          f"{' or '.join(hex(v) for v in sorted(allowed))}")
        self.logger.info(f"{len(reads)} spy reads, latency {latencies} cycles, {near} across a "
                         f"freeze or an arm, {wrong} wrong")

        # Log the reads around each change
        for at, number in changes[:6]:
            around = [(read.accepted - at, read.answered - at, read.value)
                      for read in reads if read.accepted - 8 <= at <= read.answered + 8]
            self.logger.info(f"capture {number:#x} from cycle {at}: reads (accepted, answered "
                             f"relative to it, value) {around}")
