# Cluster lane receiver unit tests
"""Cluster lane receiver, buffers and deadline copy against the interface specification.

The reference below follows the specification's cluster lane, buffer and deadline rules cycle by
cycle on the specification's own cycles: a beat is at the port in cycle t, a good frame arrives in
the cycle its trailer is sampled, a bad frame is decided in the cycle of its trailer, of its framing
error or of the last cycle of its time-out, a frame's deadline in cycle t is strobed by the send
unit in cycle t + 1, and a frame released in cycle t is strobed by the aligner in cycle t + 8. Copies are compared in order, and the counter events by their totals.
"""

import random
import zlib
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

BUILDS = ["large", "small"]

HEADER_MARKER = 0xF5A1
TRAILER_MARKER = 0xF5AE
LANE_ID = 6
CLUSTERS = 16
BUFFERS = 4
CADENCE_MIN = 26
SLOTS = 8
CAUSE_NONE, CAUSE_MISSING, CAUSE_BAD = 0, 1, 2

# Field places of the packed ports
CLUSTER_W = 49
CALO_CFG_W = 21
CTL_W = 59
SLOT_LSB = 56
COPY_LIMIT = 8
RELEASE_OFFSET = 8
RELEASE_GAP = 58

EVENTS = ["crc", "timeout", "seq", "cadence", "absent", "late", "replaced"]
QUIET_OUTPUTS = ["clusters_valid_o", "locked_o"] + [f"{name}_o" for name in EVENTS]


@dataclass
class CaloCfg:
    enable: int
    e_min: int
    mom_shift: int

    def packed(self):
        return (self.e_min << 5) | (self.mom_shift << 1) | self.enable


@dataclass
class Deadline:
    frame: int
    slot: int
    ctl: int


def cluster_beat(cluster, filler):
    valid, energy, azimuth, polar = cluster
    return (valid << 63) | (filler << 48) | (energy << 32) | (azimuth << 16) | polar


def cluster_fields(beat):
    """Return a cluster beat as the 49-bit cluster word: valid, energy, azimuth and polar."""
    return ((beat >> 63) << 48) | (beat & ((1 << 48) - 1))


def header_beat(number, flags=0, marker=HEADER_MARKER, lane=LANE_ID):
    return (marker << 48) | (lane << 40) | (flags << 32) | number


def crc_of(beats):
    return zlib.crc32(b"".join(beat.to_bytes(8, "little") for beat in beats))


def frame_beats(rng, number, corrupt=None):
    """Return the 18 beats of a cluster frame, with its CRC or trailer broken when asked."""
    header = header_beat(number, rng.getrandbits(8))
    clusters = []
    for _ in range(CLUSTERS):
        cluster = (int(rng.random() < 0.7), rng.randrange(0x400), rng.getrandbits(16), rng.getrandbits(16))
        clusters.append(cluster_beat(cluster, rng.getrandbits(15)))
    crc = crc_of([header] + clusters)
    if corrupt == "crc":
        crc ^= 1 << rng.randrange(32)
    marker = TRAILER_MARKER ^ (1 << rng.randrange(16)) if corrupt == "marker" else TRAILER_MARKER
    lane = LANE_ID ^ (1 << rng.randrange(8)) if corrupt == "lane" else LANE_ID
    trailer = (marker << 48) | (lane << 40) | (rng.getrandbits(8) << 32) | crc
    return [header] + clusters + [trailer]


class Reference:
    """The specification's cluster receiver, buffers and deadline copy, one cycle at a time."""

    def __init__(self, timeout):
        self.timeout = timeout
        self.state = "HUNT"
        self.idle = 0
        self.place = 0
        self.number = 0
        self.message = []
        self.previous = None
        self.last_trailer = None
        self.buffers = []
        self.serial = 0
        self.past = []
        self.bad_since = False
        self.slot_bad = {}
        self.slots = {}
        self.copies = []
        self.locked = []
        self.events = Counter()
        self.rules = Counter()

    def start(self, beat):
        self.state = "RECEIVE"
        self.place = 0
        self.number = beat & 0xFFFFFFFF
        self.message = [beat]

    @staticmethod
    def good_header(beat):
        return beat >> 48 == HEADER_MARKER and (beat >> 40) & 0xFF == LANE_ID

    def receive(self, cycle, beat):
        """Take one cycle of the lane and return the good arrival and whether a bad frame was decided."""
        arrival, bad = None, False
        if beat is None:
            if self.state != "HUNT":
                self.idle += 1
                if self.idle >= self.timeout:
                    if self.state == "RECEIVE":
                        self.events["timeout"] += 1
                        bad = True
                    self.state = "HUNT"
        else:
            self.idle = 0
            if self.state == "HUNT":
                if self.good_header(beat):
                    self.start(beat)
            elif self.state == "RECEIVE" and self.place < CLUSTERS:
                self.message.append(beat)
                self.place += 1
            elif self.state == "RECEIVE":
                if self.last_trailer is not None and cycle - self.last_trailer < CADENCE_MIN:
                    self.events["cadence"] += 1
                self.last_trailer = cycle
                good = (
                    beat >> 48 == TRAILER_MARKER
                    and (beat >> 40) & 0xFF == LANE_ID
                    and beat & 0xFFFFFFFF == crc_of(self.message)
                )
                if good:
                    if self.previous is not None and self.number != (self.previous + 1) & 0xFFFFFFFF:
                        self.events["seq"] += 1
                    self.previous = self.number
                    arrival = (self.number, [cluster_fields(b) for b in self.message[1:]])
                    self.state = "IDLE"
                else:
                    self.events["crc"] += 1
                    bad = True
                    self.state = "HUNT"
            elif self.good_header(beat):
                self.start(beat)
            else:
                self.events["crc"] += 1
                bad = True
                self.state = "HUNT"
        self.locked.append(self.state != "HUNT")
        return arrival, bad

    def find(self, number, skip=None):
        for stored in self.buffers:
            if stored is not skip and stored["number"] == number:
                return stored
        return None

    def store(self, number, clusters):
        self.serial += 1
        return {"number": number, "clusters": clusters, "serial": self.serial, "seen": 0}

    def cycle(self, cycle, beat, deadline, release_slot=None):
        arrival, bad = self.receive(cycle, beat)
        used, written, rule_two = None, None, False

        # Give a released frame the bad decisions since the previous release
        self.bad_since |= bad
        if release_slot is not None:
            self.slot_bad[release_slot] = self.bad_since
            self.bad_since = False

        # Apply the arrival rules with the deadline of the same cycle
        if arrival is not None:
            number, clusters = arrival
            if number in self.past[:2]:
                self.events["late"] += 1
                self.rules["late"] += 1
            elif deadline is not None and deadline.frame == number:
                used, rule_two = clusters, True
                self.rules["at once"] += 1
            elif (same := self.find(number)) is not None:
                self.buffers[self.buffers.index(same)] = written = self.store(number, clusters)
                self.events["replaced"] += 1
                self.rules["same number"] += 1
            elif len(self.buffers) < BUFFERS:
                written = self.store(number, clusters)
                self.buffers.append(written)
                self.rules["free"] += 1
            else:
                held = self.find(deadline.frame) if deadline is not None else None
                if held is not None:
                    used = held["clusters"]
                    self.buffers[self.buffers.index(held)] = written = self.store(number, clusters)
                    self.rules["deadline's buffer"] += 1
                else:
                    earliest = min(self.buffers, key=lambda stored: stored["serial"])
                    self.buffers[self.buffers.index(earliest)] = written = self.store(number, clusters)
                    self.events["replaced"] += 1
                    self.rules["earliest"] += 1

        if deadline is None:
            return

        # Copy the frame's clusters and free its buffer
        held = self.find(deadline.frame, skip=written)
        if held is not None and (used is None or rule_two):
            if used is None:
                used = held["clusters"]
                self.rules["stored"] += 1
            self.buffers.remove(held)

        # Free every frame at the fourth deadline since its arrival
        for stored in list(self.buffers):
            stored["seen"] += 1
            if stored["seen"] >= BUFFERS:
                self.buffers.remove(stored)
                self.rules["aged"] += 1

        cfg = self.slots[deadline.slot]
        if used is not None:
            cause = CAUSE_NONE
        elif self.slot_bad.get(deadline.slot, False):
            cause = CAUSE_BAD
        else:
            cause = CAUSE_MISSING
        self.rules[f"cause {cause}"] += 1
        if cfg.enable and used is None:
            self.events["absent"] += 1
        self.copies.append((cycle, deadline, cfg, used, cause))
        self.past = [deadline.frame] + self.past[:1]


def expected_copy(cfg, used, cause):
    """Pack the copy as calo_frame_t: cfg, present, cause, count, qualify and the clusters."""
    clusters = used if used is not None else [0] * CLUSTERS
    qualify = 0
    for index, cluster in enumerate(clusters):
        if cluster >> 48 and (cluster >> 32) & 0xFFFF >= cfg.e_min:
            qualify |= 1 << index
    value = cfg.packed()
    value = (value << 1) | int(used is not None)
    value = (value << 2) | cause
    value = (value << 5) | bin(qualify).count("1")
    value = (value << CLUSTERS) | qualify
    for cluster in reversed(clusters):
        value = (value << CLUSTER_W) | cluster
    return value


class Plan:
    """A lane stream and a deadline schedule on the specification's cycles."""

    def __init__(self):
        self.beats = {}
        self.deadlines = {}
        self.releases = {}

    def send(self, first, beats, gaps=()):
        """Put beats on the lane from cycle first, skipping the cycles in gaps, and return the last."""
        cycle = first
        for beat in beats:
            while cycle in gaps:
                cycle += 1
            assert cycle not in self.beats, f"two beats in cycle {cycle}"
            self.beats[cycle] = beat
            cycle += 1
        return cycle - 1

    def send_ending(self, last, beats):
        """Put consecutive beats on the lane so that the last one is in cycle last."""
        return self.send(last - len(beats) + 1, beats)

    def deadline(self, rng, cycle, frame, cfg=None):
        index = len(self.deadlines)
        slot = index % SLOTS
        ctl = (rng.getrandbits(CTL_W) & ~(7 << SLOT_LSB)) | (slot << SLOT_LSB)
        if cfg is None:
            cfg = CaloCfg(int(rng.random() < 0.8), rng.randrange(0x400), rng.randrange(16))
        self.releases[cycle - RELEASE_GAP + RELEASE_OFFSET] = (slot, cfg, ctl)
        self.deadlines[cycle] = Deadline(frame, slot, ctl)



class Bench:
    def __init__(self, dut, seed, timeout=32):
        self.dut = dut
        self.rng = random.Random(seed)
        self.timeout = timeout
        self.reference = Reference(timeout)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        for port in ["valid_i", "data_i", "now_i", "release_i", "release_ctl_i", "release_calo_i",
                     "deadline_i", "deadline_ctl_i", "deadline_frame_i"]:
            getattr(dut, port).value = 0
        dut.timeout_i.value = self.timeout
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

        # Check the outputs before the first edge out of reset, where the counters already take
        # the events, so that a reset leaves every count at zero
        shown = {name: int(getattr(dut, name).value) for name in QUIET_OUTPUTS}
        assert not any(shown.values()), f"outputs out of reset: {shown}"
        dut._log.info("no copy, lock or event out of reset")

    async def run(self, plan, cycles):
        """Drive the plan cycle by cycle, step the reference and check what the unit gives."""
        dut, reference = self.dut, self.reference
        copies, events, locked = [], Counter(), []
        for cycle in range(cycles):
            beat = plan.beats.get(cycle)
            dut.valid_i.value = int(beat is not None)
            dut.data_i.value = beat if beat is not None else self.rng.getrandbits(64)
            dut.now_i.value = cycle & 0xFFFF
            release = plan.releases.get(cycle)
            dut.release_i.value = int(release is not None)
            if release is not None:
                slot, cfg, ctl = release
                dut.release_ctl_i.value = ctl
                dut.release_calo_i.value = cfg.packed()
                reference.slots[slot] = cfg
            strobe = plan.deadlines.get(cycle - 1)
            dut.deadline_i.value = int(strobe is not None)
            if strobe is not None:
                dut.deadline_ctl_i.value = strobe.ctl
                dut.deadline_frame_i.value = strobe.frame
            released = plan.releases.get(cycle + RELEASE_OFFSET)
            reference.cycle(cycle, beat, plan.deadlines.get(cycle),
                            None if released is None else released[0])
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            if int(dut.clusters_valid_o.value):
                copies.append((cycle, int(dut.clusters_ctl_o.value), int(dut.clusters_o.value)))
            for name in EVENTS:
                events[name] += int(getattr(dut, f"{name}_o").value)
            locked.append(int(dut.locked_o.value))
        self.check(copies, events, locked)

    def check(self, copies, events, locked):
        reference = self.reference
        assert len(copies) == len(reference.copies), f"{len(copies)} copies, expected {len(reference.copies)}"
        for (cycle, ctl, value), (deadline_cycle, deadline, cfg, used, cause) in zip(copies, reference.copies):
            assert 0 < cycle - deadline_cycle <= COPY_LIMIT, f"copy of the deadline in {deadline_cycle} in {cycle}"
            assert ctl == deadline.ctl, f"frame {deadline.frame}: ctl {ctl:#x}, expected {deadline.ctl:#x}"
            expected = expected_copy(cfg, used, cause)
            assert value == expected, (
                f"frame {deadline.frame} at {deadline_cycle}: copy {value:#x}, expected {expected:#x} "
                f"(present {used is not None}, cause {cause})"
            )
        for name in EVENTS:
            assert events[name] == reference.events[name], f"{name}: {events[name]}, expected {reference.events[name]}"
        # The unit shows a cycle's lane state after the next edge
        for cycle in range(1, len(locked)):
            assert locked[cycle] == reference.locked[cycle - 1], f"locked in cycle {cycle}"
        self.dut._log.info("%d copies, events %s", len(copies), dict(reference.events))
        self.dut._log.info("rules %s", dict(reference.rules))


@cocotb.test()
async def test_arrival_rules(dut):
    """Each arrival rule, late frames, age freeing and a deadline in the arrival cycle."""
    bench = Bench(dut, 1)
    await bench.start()
    rng, plan = bench.rng, Plan()
    first, period = 300, 40
    frames = [(0xFFFFFFFE + k) & 0xFFFFFFFF for k in range(14)]
    for k, frame in enumerate(frames):
        plan.deadline(rng, first + period * k, frame, CaloCfg(1, 0x100 + 16 * k, k))

    def deadline(k):
        return first + period * k

    dut._log.info("frame 0 early and used from a buffer, frame 1 in its deadline cycle, frame 2 a cycle late")
    plan.send_ending(deadline(0) - 60, frame_beats(rng, frames[0]))
    plan.send_ending(deadline(1), frame_beats(rng, frames[1]))
    plan.send_ending(deadline(2) + 1, frame_beats(rng, frames[2]))

    dut._log.info("frame 4 twice before its deadline, the second replacing the first")
    plan.send_ending(deadline(3) - 10, frame_beats(rng, frames[4]))
    plan.send_ending(deadline(4) - 10, frame_beats(rng, frames[4]))

    dut._log.info("frame 2 again three deadlines on is stored, a stray number beside it")
    plan.send_ending(deadline(5) + 5, frame_beats(rng, frames[2]))
    plan.send_ending(deadline(5) + 25, frame_beats(rng, 0x0BAD_0000))

    dut._log.info("frames 7 and 8 fill the buffers, and a stray in frame 7's deadline cycle takes its buffer")
    plan.send_ending(deadline(6) + 4, frame_beats(rng, frames[7]))
    plan.send_ending(deadline(6) + 22, frame_beats(rng, frames[8]))
    plan.send_ending(deadline(7), frame_beats(rng, 0x1234_5678))

    dut._log.info("a stray between deadlines with every buffer full replaces the earliest arrival")
    plan.send_ending(deadline(7) + 30, frame_beats(rng, 0x0BAD_F00D))

    dut._log.info("frame 12 in frame 9's deadline cycle and frame 13 after it are kept to their deadlines")
    plan.send_ending(deadline(9), frame_beats(rng, frames[12]))
    plan.send_ending(deadline(9) + 30, frame_beats(rng, frames[13]))
    plan.send_ending(deadline(10) + 30, frame_beats(rng, frames[11]))
    await bench.run(plan, deadline(14) + 20)
    rules = bench.reference.rules
    for rule in ["late", "at once", "same number", "free", "deadline's buffer", "earliest", "stored", "aged"]:
        assert rules[rule] > 0, f"rule {rule} not reached"


@cocotb.test()
async def test_causes(dut):
    """Bad frames decided in and after a release cycle, and time-outs in RECEIVE and IDLE."""
    bench = Bench(dut, 2, timeout=10)
    await bench.start()
    rng, plan = bench.rng, Plan()
    first, period = 200, 40
    frames = list(range(500, 512))
    for k, frame in enumerate(frames):
        plan.deadline(rng, first + period * k, frame)

    def release(k):
        return first + period * k - RELEASE_GAP

    dut._log.info("a CRC error in a release cycle, a wrong marker a cycle after the next one")
    plan.send_ending(release(0), frame_beats(rng, frames[0], "crc"))
    plan.send_ending(release(1) + 1, frame_beats(rng, frames[1], "marker"))

    dut._log.info("a good frame, then a beat in IDLE that is no header: a framing error")
    end = plan.send_ending(release(3) - 5, frame_beats(rng, frames[3]))
    plan.send(end + 3, [0x1234])

    dut._log.info("a header and five clusters, then silence: a time-out in RECEIVE")
    plan.send(release(4) - 30, frame_beats(rng, frames[4])[:6])

    dut._log.info("a good frame and silence: a time-out in IDLE, which decides nothing")
    plan.send_ending(release(6) - 30, frame_beats(rng, frames[6]))

    dut._log.info("a time-out in RECEIVE whose last cycle is a release cycle")
    plan.send_ending(release(7) - 10, frame_beats(rng, frames[7])[:4])

    dut._log.info("a wrong lane id in a trailer and a header on another lane id, ignored in HUNT")
    plan.send_ending(release(8) - 8, frame_beats(rng, frames[8], "lane"))
    plan.send(release(9) - 30, [header_beat(frames[9], lane=5)])
    plan.send_ending(release(9) - 2, frame_beats(rng, frames[9]))

    dut._log.info("trailers closer than 26 cycles and a sequence jump")
    end = plan.send_ending(release(10) - 20, frame_beats(rng, frames[10] + 7))
    plan.send(end + 1, frame_beats(rng, frames[10]))
    await bench.run(plan, first + 13 * period)
    events = bench.reference.events
    for name in ["crc", "timeout", "seq", "cadence", "absent"]:
        assert events[name] > 0, f"no {name} event"
    rules = bench.reference.rules
    assert rules[f"cause {CAUSE_BAD}"] >= 4 and rules[f"cause {CAUSE_MISSING}"] > 0


def random_plan(rng, deadlines=220):
    """Return a plan of frames aimed at random deadlines, with repeats, strays and faults."""
    plan = Plan()
    frame = rng.getrandbits(32)
    cycle = 150
    deadline_cycles = []
    for _ in range(deadlines):
        cycle += rng.choice([24, 26, 32, 32, 40, 48, 64])
        if rng.random() < 0.03:
            frame = rng.getrandbits(32)
        plan.deadline(rng, cycle, frame)
        deadline_cycles.append((cycle, frame))
        frame = (frame + 1) & 0xFFFFFFFF

    lane_free = 0
    for deadline_cycle, number in deadline_cycles:
        # Fill the buffers now and then with a burst whose last frame lands on or just after the deadline
        if rng.random() < 0.2:
            numbers = [number, rng.getrandbits(32), (number + 1) & 0xFFFFFFFF, rng.getrandbits(32), rng.getrandbits(32)]
            last = deadline_cycle + rng.choice([0, 0, 3])
            first = last - len(numbers) * (CLUSTERS + 2) + 1
            if first > lane_free:
                for sent in numbers:
                    lane_free = plan.send(first, frame_beats(rng, sent)) + 1
                    first = lane_free
                continue
        for _ in range(rng.choice([0, 1, 1, 2])):
            kind = rng.random()
            if kind < 0.2:
                number_sent = rng.getrandbits(32)
            elif kind < 0.3:
                number_sent = (number - rng.choice([1, 2, 3])) & 0xFFFFFFFF
            elif kind < 0.5:
                number_sent = (number + rng.choice([1, 2, 3])) & 0xFFFFFFFF
            else:
                number_sent = number
            corrupt = rng.choice([None] * 12 + ["crc", "marker", "lane"])
            beats = frame_beats(rng, number_sent, corrupt)
            if rng.random() < 0.05:
                beats = beats[: rng.randrange(1, 17)]
            target = deadline_cycle + rng.choice([-100, -60, -32, -20, -5, -1, 0, 0, 1, 2, 10])
            start = max(target - len(beats) + 1, lane_free)
            gaps = {start + 1 + rng.randrange(len(beats))} if rng.random() < 0.2 else set()
            lane_free = plan.send(start, beats, gaps) + 1 + (rng.randrange(40) if rng.random() < 0.1 else 0)
            if rng.random() < 0.03:
                plan.send(lane_free, [rng.getrandbits(64)])
                lane_free += 1
    return plan


@cocotb.test()
async def test_random_traffic(dut):
    """Random frames, numbers and faults near the deadlines against the reference."""
    bench = Bench(dut, 3, timeout=24)
    await bench.start()
    dut._log.info("frames aimed at their deadlines with offsets, repeats, strays and faults")
    plan = random_plan(bench.rng)
    await bench.run(plan, max(max(plan.beats), max(plan.deadlines)) + 50)
    rules = bench.reference.rules
    for rule in ["late", "at once", "same number", "free", "deadline's buffer", "earliest", "stored", "aged"]:
        assert rules[rule] > 0, f"rule {rule} not reached"
