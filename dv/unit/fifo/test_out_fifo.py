"""Output FIFO unit tests.

The reference below follows the output FIFO rules of the interface specification: frame packets
held until their last beat leaves, whole-packet drops, drop runs over consecutive numbers, gap
places, the gap queue of four with merging, and SECDED on stored beats. A packet enters in the
cycle its first beat is offered. Within one cycle the arriving beat comes first, on the state at the
start of the cycle, so a packet that leaves in that cycle still holds its place. Then the leaving
packet frees its place: a frame packet closes the open run, and a gap record lets the oldest
waiting record take its place. An input-loss gap record closes an open run, since the frame that
follows it never continues the run. A frame that would close a run whose record must wait is
dropped, so that no frame passes a waiting record.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

FRAMES = 64
GAPS = 2 * FRAMES
QUEUE = 4
TRACK_CAP = 16
PACKET_MAX = 2 + TRACK_CAP + 2
PLACES_PER_FRAME = PACKET_MAX + GAPS // FRAMES
BEATS = FRAMES * PLACES_PER_FRAME
BUILDS = ["large", "small"]
MASK32 = (1 << 32) - 1

# A packet enters three cycles before its first beat is due, so a beat waits far less than this
STALL_LIMIT = 64

STATUS, TRACK, GAP_FIFO, GAP_INPUT = 0, 1, 2, 3

# Stored word layout of one beat (data, kind, merged, last, boundary copies, check bits)
KIND_BIT = 64
LAST_BIT = 67
LAST_COPY_BIT = 68
RAM_MACRO_ROWS = 256


def tuser(kind, merged=False, ecc=False):
    return kind | (int(merged) << 2) | (int(ecc) << 3)


def pack_beat(data, user, last):
    return (int(last) << 68) | (user << 64) | data


class Beat:
    def __init__(self, data, kind, last, merged=False, role="beat"):
        self.data = data
        self.kind = kind
        self.last = last
        self.merged = merged
        self.role = role
        self.ecc = False
        self.address = None

    def user(self):
        return tuser(self.kind, self.merged, self.ecc)

    def __repr__(self):
        return f"Beat({self.data:#018x}, kind {self.kind}, last {int(self.last)}, merged {int(self.merged)})"


def frame_packet(number, tracks, rng):
    """Two status beats, the track beats, the match beat and the trailer, which alone has TLAST."""
    beats = [Beat((rng.getrandbits(32) << 32) | (number & MASK32), STATUS, False)]
    beats.append(Beat(rng.getrandbits(61), STATUS, False))
    for _ in range(tracks):
        beats.append(Beat(rng.getrandbits(63), TRACK, False))
    beats.append(Beat(rng.getrandbits(4 * tracks), STATUS, False))
    beats.append(Beat(rng.getrandbits(32), STATUS, True, role="frame"))
    return beats


def gap_packet(first, last):
    return [Beat(((last & MASK32) << 32) | (first & MASK32), GAP_INPUT, True, role="gap")]


class FifoModel:
    """Cycle reference of the output FIFO rules."""

    def __init__(self, frames=FRAMES):
        self.frames_max = frames
        self.gaps_max = 2 * frames
        self.frames = 0
        self.gaps = 0
        self.queue = []
        self.run = None
        self.in_packet = False
        self.keep = False
        self.expected = deque()
        self.placed = 0
        self.drops = 0
        self.merges = 0

    def place(self, beat):
        beat.address = self.placed % (self.frames_max * PLACES_PER_FRAME)
        self.placed += 1
        self.expected.append(beat)

    def form(self, kind, first, last):
        if not self.queue and self.gaps < self.gaps_max:
            self.gaps += 1
            self.place(Beat(((last & MASK32) << 32) | first, kind, True, role="gap"))
        elif len(self.queue) < QUEUE:
            self.queue.append([kind, first, last, False])
        else:
            self.queue[-1][2] = last
            self.queue[-1][3] = True
            self.merges += 1

    def close_run(self):
        first, last = self.run
        self.run = None
        self.form(GAP_FIFO, first, last)

    def step(self, beat, departed):
        """Advance one cycle with the arriving beat (or None) and the role of the beat that left."""
        if beat is not None:
            self.arrive(beat)
        if departed == "frame":
            self.frames -= 1
            if self.run is not None:
                self.close_run()
        elif departed == "gap":
            self.gaps -= 1
            if self.queue:
                kind, first, last, merged = self.queue.pop(0)
                self.gaps += 1
                self.place(Beat(((last & MASK32) << 32) | first, kind, True, merged, role="gap"))

    def arrive(self, beat):
        if self.in_packet:
            if self.keep:
                self.place(Beat(beat.data, beat.kind, beat.last, role=beat.role))
            self.in_packet = not beat.last
            return
        self.in_packet = not beat.last
        if beat.kind == GAP_INPUT:
            if self.run is not None:
                self.close_run()
            self.form(GAP_INPUT, beat.data & MASK32, beat.data >> 32)
            return
        number = beat.data & MASK32
        if self.run is not None and number != (self.run[1] + 1) & MASK32:
            self.close_run()
        accept = (
            self.frames < self.frames_max
            and not self.queue
            and not (self.run is not None and self.gaps >= self.gaps_max)
        )
        self.keep = accept
        if accept:
            if self.run is not None:
                self.close_run()
            self.frames += 1
            self.place(Beat(beat.data, beat.kind, beat.last, role=beat.role))
        else:
            self.drops += 1
            if self.run is not None:
                self.run[1] = number
            else:
                self.run = [number, number]


class Bench:
    def __init__(self, dut, seed, check_order=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = FifoModel()
        self.pending = deque()
        self.ready_rate = 1.0
        self.ready_hold = None
        self.cycle = 0
        self.counts = dict(dropped=0, merge=0, sec=0, ded=0, frame_sent=0, track_sent=0)
        self.ded_addresses = []
        self.delivered = []
        self.errors = 0
        self.first_error = None
        self.stalled = 0
        self.check_order = check_order

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.check_order_i.value = int(self.check_order)
        dut.beat_valid_i.value = 0
        dut.beat_i.value = 0
        dut.m_axis_tready_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await Timer(5, unit="ns")
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def send(self, packets, idle=(0, 0)):
        for packet in packets:
            for beat in packet:
                self.pending.append(beat)
            for _ in range(self.rng.randint(*idle)):
                self.pending.append(None)

    def fail(self, text):
        self.errors += 1
        if self.first_error is None:
            self.first_error = f"cycle {self.cycle}: {text}"
        if self.errors <= 10:
            self.dut._log.error(f"cycle {self.cycle}: {text}")

    async def tick(self):
        """Drive one cycle, check the output beat and advance the reference."""
        dut = self.dut
        beat = self.pending.popleft() if self.pending else None
        if beat is None:
            dut.beat_valid_i.value = 0
        else:
            dut.beat_valid_i.value = 1
            dut.beat_i.value = pack_beat(beat.data, tuser(beat.kind, beat.merged), beat.last)
        ready = self.ready_hold if self.ready_hold is not None else self.rng.random() < self.ready_rate
        dut.m_axis_tready_i.value = int(ready)
        await Timer(1, unit="ps")

        frames = int(dut.frames_o.value)
        if frames != self.model.frames:
            self.fail(f"frames_o {frames}, expected {self.model.frames}")
        for name in self.counts:
            self.counts[name] += int(getattr(dut, f"{name}_o").value)
        if int(dut.ded_o.value):
            self.ded_addresses.append(int(dut.ded_addr_o.value))

        departed = None
        transfer = ready and int(dut.m_axis_tvalid_o.value)
        if transfer:
            data = int(dut.m_axis_tdata_o.value)
            user = int(dut.m_axis_tuser_o.value)
            last = int(dut.m_axis_tlast_o.value)
            if not self.model.expected:
                self.fail(f"unexpected beat {data:#x} user {user}")
            else:
                want = self.model.expected.popleft()
                got = (data, user, last)
                if got != (want.data, want.user(), int(want.last)):
                    self.fail(f"beat {data:#018x} user {user} last {last}, expected {want}")
                departed = want.role if want.role != "beat" else None
                self.delivered.append(want)
        self.model.step(beat, departed)

        # Count cycles with TREADY high in which an expected beat does not leave
        if transfer or not self.model.expected:
            self.stalled = 0
        elif ready:
            self.stalled += 1
            if self.stalled > STALL_LIMIT:
                self.fail(f"no beat left for {STALL_LIMIT} cycles with TREADY high, "
                          f"{len(self.model.expected)} expected")

        # Stop at the first cycle with a mismatch, since the reference no longer follows the FIFO
        if self.errors:
            raise AssertionError(f"{self.errors} mismatches, first at {self.first_error}")
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    async def run_until_sent(self, limit=200000):
        while self.pending and self.cycle < limit:
            await self.tick()

    async def drain(self, limit=200000):
        self.ready_hold = None
        self.ready_rate = 1.0
        idle = 0
        while idle < 20 and self.cycle < limit:
            await self.tick()
            busy = self.pending or self.model.expected or int(self.dut.m_axis_tvalid_o.value)
            idle = 0 if busy else idle + 1

    def finish(self):
        model = self.model
        log = self.dut._log
        frames = sum(1 for b in self.delivered if b.role == "frame")
        tracks = sum(1 for b in self.delivered if b.kind == TRACK)
        log.info(
            f"{self.cycle} cycles, {frames} frame packets and {tracks} track beats delivered, "
            f"{model.drops} drops, {model.merges} merges"
        )
        assert not model.expected, f"{len(model.expected)} expected beats never left"
        checks = dict(
            dropped=model.drops,
            merge=model.merges,
            frame_sent=frames,
            track_sent=tracks,
        )
        for name, value in checks.items():
            if self.counts[name] != value:
                self.fail(f"{name}_o counted {self.counts[name]}, expected {value}")
        assert self.errors == 0, f"{self.errors} mismatches, first at {self.first_error}"


def stream(rng, count, first=0, gap_rate=0.1, tracks=(0, 16)):
    """Frame packets with consecutive numbers and occasional input-loss gaps."""
    packets = []
    number = first
    for _ in range(count):
        if rng.random() < gap_rate:
            skip = rng.randint(1, 5)
            packets.append(gap_packet(number, number + skip - 1))
            number += skip
        packets.append(frame_packet(number, rng.randint(*tracks), rng))
        number += 1
    return packets, number


@cocotb.test()
async def test_order_random_ready(dut):
    """Packets with random spacing and a random ready keep their order and content."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    packets, _ = stream(bench.rng, 300, first=0x1000)
    bench.send(packets, idle=(0, 10))
    for rate in (0.9, 0.5, 0.25):
        bench.ready_rate = rate
        dut._log.info(f"ready rate {rate}")
        for _ in range(2000):
            await bench.tick()
    await bench.run_until_sent()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_hold_64(dut):
    """With ready low exactly 64 frame packets are held and the rest form one drop run."""
    bench = Bench(dut, seed=12)
    await bench.reset()
    bench.ready_hold = False
    packets, _ = stream(bench.rng, 70, first=500, gap_rate=0.0)
    bench.send(packets, idle=(1, 3))
    await bench.run_until_sent()
    for _ in range(50):
        await bench.tick()
    dut._log.info(f"held {int(dut.frames_o.value)} frame packets, {bench.model.drops} dropped")
    assert int(dut.frames_o.value) == FRAMES
    assert bench.model.drops == 6
    await bench.drain()
    gaps = [b for b in bench.delivered if b.role == "gap"]
    assert len(gaps) == 1 and gaps[0].data == ((569 << 32) | 564), f"gap records {gaps}"
    assert [b.data & MASK32 for b in bench.delivered if b.kind == STATUS and not b.last][:1] == [500]
    bench.finish()


@cocotb.test()
async def test_gap_places_and_merge(dut):
    """Gap records fill their 128 places, wait in the queue of four, then merge."""
    bench = Bench(dut, seed=13)
    await bench.reset()
    bench.ready_hold = False
    packets, number = stream(bench.rng, 64, first=0, gap_rate=0.0, tracks=(0, 2))
    bench.send(packets, idle=(0, 1))
    # Alternate dropped frames and input-loss gaps so that every run closes at once
    pattern = []
    for _ in range(80):
        pattern.append(frame_packet(number, 1, bench.rng))
        pattern.append(gap_packet(number + 1, number + 1))
        number += 2
    bench.send(pattern, idle=(0, 2))
    await bench.run_until_sent()
    for _ in range(20):
        await bench.tick()
    dut._log.info(f"{bench.model.gaps} gap places used, {bench.model.merges} merges so far")
    assert bench.model.gaps == GAPS
    assert bench.model.merges > 0
    # Release the output, then send a further run of frames
    bench.ready_hold = None
    bench.ready_rate = 0.6
    more, _ = stream(bench.rng, 40, first=number, gap_rate=0.2)
    bench.send(more, idle=(0, 4))
    await bench.run_until_sent()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_restart_and_overflow(dut):
    """Frame numbers that jump or restart and long ready stalls, against the reference."""
    bench = Bench(dut, seed=14, check_order=False)
    await bench.reset()
    rng = bench.rng
    number = 0xFFFFFFF0
    for block in range(12):
        packets = []
        for _ in range(rng.randint(10, 60)):
            choice = rng.random()
            if choice < 0.05:
                number = rng.getrandbits(32)
            elif choice < 0.12:
                skip = rng.randint(1, 4)
                packets.append(gap_packet(number, (number + skip - 1) & MASK32))
                number += skip
            packets.append(frame_packet(number & MASK32, rng.randint(0, 16), rng))
            number = (number + 1) & MASK32
        bench.send(packets, idle=(0, 6))
        bench.ready_hold = False if block % 3 == 1 else None
        bench.ready_rate = rng.choice([0.05, 0.3, 0.8, 1.0])
        dut._log.info(f"block {block}: ready {'low' if bench.ready_hold is False else bench.ready_rate}")
        await bench.run_until_sent()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_full_store(dut):
    """64 full packets and 128 gap records fill every store place, then leave in order."""
    bench = Bench(dut, seed=18)
    await bench.reset()
    bench.ready_hold = False
    rng = bench.rng
    number = 0x2000
    packets = []
    # Every other frame number missing, so each full packet has its input-loss record
    for _ in range(FRAMES):
        packets.append(gap_packet(number, number))
        packets.append(frame_packet(number + 1, TRACK_CAP, rng))
        number += 2
    # Dropped frames each closed by an input-loss record fill the remaining gap places
    for _ in range((GAPS - FRAMES) // 2):
        packets.append(frame_packet(number, 1, rng))
        packets.append(gap_packet(number + 1, number + 1))
        number += 2
    bench.send(packets, idle=(0, 1))
    await bench.run_until_sent()
    for _ in range(20):
        await bench.tick()
    placed = bench.model.placed
    dut._log.info(f"{bench.model.frames} frame packets and {bench.model.gaps} gap records in "
                  f"{placed} of {BEATS} places, {bench.model.drops} dropped")
    assert bench.model.frames == FRAMES and bench.model.gaps == GAPS
    assert placed == BEATS, f"{placed} beats placed"
    assert int(dut.frames_o.value) == FRAMES
    # Records formed now wait in the queue and merge, and frames are dropped
    more = []
    for _ in range(QUEUE + 2):
        more.append(frame_packet(number, 2, rng))
        more.append(gap_packet(number + 1, number + 1))
        number += 2
    bench.send(more, idle=(0, 1))
    await bench.run_until_sent()
    assert bench.model.merges > 0
    bench.ready_hold = None
    bench.ready_rate = 0.8
    tail, _ = stream(rng, 30, first=number, gap_rate=0.2)
    bench.send(tail, idle=(0, 4))
    await bench.run_until_sent()
    await bench.drain()
    bench.finish()


def ram_word(dut, address):
    """Return the macro word handle and bit offset that hold ring beat address."""
    bank = address & 1
    row = address >> 1
    tile = row // RAM_MACRO_ROWS
    store = dut.u_dut.u_store
    ram = store.g_bank[bank].u_ram.g_macros.g_row[tile].g_column[0].g_macro.u_ram.u_model
    return ram.mem[row % RAM_MACRO_ROWS]


def flip(dut, address, bits):
    word = ram_word(dut, address)
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value


@cocotb.test()
async def test_ecc_upsets(dut):
    """Single-bit upsets change nothing; double-bit upsets flag the beat and keep the frame count."""
    bench = Bench(dut, seed=15)
    await bench.reset()
    bench.ready_hold = False
    packets, number = stream(bench.rng, 12, first=7000, gap_rate=0.0, tracks=(2, 6))
    bench.send(packets, idle=(2, 2))
    await bench.run_until_sent()
    for _ in range(20):
        await bench.tick()
    stored = list(bench.model.expected)[8:]
    single = stored[1]
    double = stored[5]
    boundary = next(b for b in stored[8:] if b.role == "frame")
    dut._log.info(f"single at {single.address}, double at {double.address}, boundary at {boundary.address}")
    flip(dut, single.address, [17])
    flip(dut, double.address, [3, 40])
    flip(dut, boundary.address, [LAST_BIT, LAST_COPY_BIT])
    double.data ^= (1 << 3) | (1 << 40)
    double.ecc = True
    boundary.last = not boundary.last
    boundary.ecc = True
    bench.check_order = False
    dut.check_order_i.value = 0
    await bench.drain()
    more, _ = stream(bench.rng, 20, first=number)
    bench.send(more, idle=(0, 3))
    bench.ready_rate = 0.7
    await bench.run_until_sent()
    await bench.drain()
    dut._log.info(f"sec {bench.counts['sec']}, ded {bench.counts['ded']} at {bench.ded_addresses}")
    assert bench.counts["sec"] == 1
    assert bench.counts["ded"] == 2
    assert bench.ded_addresses == [double.address, boundary.address]
    assert int(dut.frames_o.value) == 0
    bench.finish()


async def hold_full_then_offer(bench, offset):
    """Fill 64 frame packets, then offer one more `offset` cycles after the first one leaves."""
    dut = bench.dut
    bench.ready_hold = False
    packets, number = stream(bench.rng, FRAMES, first=900, gap_rate=0.0, tracks=(1, 3))
    bench.send(packets, idle=(1, 1))
    await bench.run_until_sent()
    for _ in range(30):
        await bench.tick()
    assert int(dut.frames_o.value) == FRAMES
    extra = frame_packet(number, 2, bench.rng)
    bench.ready_hold = True
    # Find the cycle in which the first packet's last beat is transferred
    while not (bench.model.expected[0].role == "frame" and int(dut.m_axis_tvalid_o.value)):
        await bench.tick()
    for _ in range(offset):
        await bench.tick()
        bench.ready_hold = False
    bench.send([extra])
    await bench.tick()
    bench.ready_hold = False
    await bench.run_until_sent()
    return number


@cocotb.test()
async def test_leave_and_enter(dut):
    """A packet whose last beat leaves in the cycle another enters still holds its place."""
    bench = Bench(dut, seed=16)
    await bench.reset()
    number = await hold_full_then_offer(bench, 0)
    dut._log.info(f"frame {number} offered as the first packet left: {bench.model.drops} dropped")
    assert bench.model.drops == 1
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_enter_after_leave(dut):
    """A packet offered the cycle after a packet left takes the freed place."""
    bench = Bench(dut, seed=17)
    await bench.reset()
    number = await hold_full_then_offer(bench, 1)
    dut._log.info(f"frame {number} offered a cycle after the first packet left: {bench.model.drops} dropped")
    assert bench.model.drops == 0
    await bench.drain()
    bench.finish()
