"""Output FIFO: backpressure, drops, gap records and upsets in the stored beats."""

import numpy as np
import pyuvm
from cocotb.triggers import Timer

import hierarchy

from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import stream as S

import coverage_points as CV
import fsy_regs as RG
from flows import check, check_sector_counters, plan_frames, statuses
from fsy_env import FsyTest

FIFO_FRAMES = 64


def kinds(packets):
    return [R.split_tuser(p[0].user)[0] for p in packets]


def describe(packets):
    out = []
    for packet in packets:
        kind = R.split_tuser(packet[0].user)[0]
        if kind == R.KIND_STATUS:
            out.append(f"frame {packet[0].data & 0xFFFFFFFF:#x}")
        else:
            first, last = R.unpack_gap(packet[0].data)
            out.append(f"gap{kind} {first:#x}..{last:#x}")
    return out


def hold_until(plan, index, extra=S.LATENCY + 40):
    """The cycle by which frame `index` of the plan has reached the output FIFO."""
    return max(lf.trailer_cycle for lf in plan.frames[index]) + extra


class HoldTest(FsyTest):
    """Hold TREADY low over a stretch of frames, then drain."""

    async def hold_and_check(self, plan, hold_end, probe=None):
        start = self.bench.cycle
        self.bench.set_ready("windows", [(start, hold_end)])
        lanes = plan.lanes()
        self.bench.drive_lanes(lanes)
        if probe is not None:
            await self.bench.wait_until(probe)
            regs = self.bus.load_regs()
            status = await self.bus.read_ok(regs.STATUS)
            held = status >> RG.FIFO_FRAMES_SHIFT & 0x7F
            self.logger.info(f"STATUS {status:#x}: {held} frame packets held in cycle {probe}")
        await self.bench.wait_until(max(c for items in lanes for c, _ in items) + 250)
        await self.drain()
        expected, packets = check(self, lanes, drops=True)
        self.logger.info(f"stream: {describe(packets[:3])} ... "
                         f"{describe(packets[FIFO_FRAMES - 2:FIFO_FRAMES + 4])}")
        irq = await self.bus.read_ok(self.bus.load_regs().IRQ_STATUS)
        CV.sample_irq(irq)
        if expected.counters["fifo_dropped"]:
            assert irq & 1 << 2, f"IRQ_STATUS {irq:#x} lacks the FIFO drop cause"
        counters = await check_sector_counters(self, expected, ["FIFO_DROPPED", "GAP_MERGES",
                                                                "FRAMES_RELEASED"])
        self.logger.info(f"LATE_FRAMES {counters['LATE_FRAMES']} after backpressure, "
                         f"FRAMES_SENT {counters['FRAMES_SENT']}")
        if probe is not None:
            assert held == FIFO_FRAMES, f"STATUS shows {held} frame packets held, expected {FIFO_FRAMES}"
        return expected, packets


@pyuvm.test()
class test_backpressure_drops(HoldTest):
    async def body(self):
        plan = plan_frames(self, 80, first_number=4000, seed=61, tracks=(0, 2))
        expected, packets = await self.hold_and_check(plan, hold_until(plan, 69),
                                                      probe=hold_until(plan, 66))
        found = kinds(packets)
        assert found[:FIFO_FRAMES] == [R.KIND_STATUS] * FIFO_FRAMES
        numbers = [p[0].data & 0xFFFFFFFF for p in packets[:FIFO_FRAMES]]
        assert numbers == list(range(4000, 4000 + FIFO_FRAMES)), "the first 64 frames were not kept"
        gap = packets[FIFO_FRAMES]
        assert R.split_tuser(gap[0].user)[0] == R.KIND_GAP_FIFO, describe(packets[60:70])
        first, last = R.unpack_gap(gap[0].data)
        assert first == 4000 + FIFO_FRAMES and last >= 4000 + 69, (first, last)
        following = packets[FIFO_FRAMES + 1]
        assert following[0].data & 0xFFFFFFFF == last + 1, "the first accepted frame does not follow"
        self.logger.info(f"dropped {first:#x}..{last:#x}, first accepted {last + 1:#x}")


@pyuvm.test()
class test_restart_while_dropping(HoldTest):
    async def body(self):
        plan = plan_frames(self, 84, first_number=1000, seed=62, tracks=(0, 2))
        for index in range(72, 84):
            for lane_frame in plan.frames[index]:
                lane_frame.renumber(10 + index - 72)
        expected, packets = await self.hold_and_check(plan, hold_until(plan, 78))
        gaps = [(R.unpack_gap(p[0].data), bool(p[0].user >> 2 & 1)) for p in packets
                if R.split_tuser(p[0].user)[0] == R.KIND_GAP_FIFO]
        self.logger.info(f"FIFO gap records {[(hex(a), hex(b), m) for (a, b), m in gaps]}")
        assert gaps[0] == ((1000 + FIFO_FRAMES, 1071), False), gaps
        assert gaps[1][0][0] == 10 and not gaps[1][1], gaps
        assert any(s.restart for s in statuses(expected))


@pyuvm.test()
class test_hold_64_with_gaps(HoldTest):
    async def body(self):
        plan = plan_frames(self, 112, first_number=0, seed=63, tracks=(0, 1))
        for index, lane_frames in enumerate(plan.frames):
            for lane_frame in lane_frames:
                lane_frame.renumber(2 * index)
        expected, packets = await self.hold_and_check(plan, hold_until(plan, 110),
                                                      probe=hold_until(plan, 67))
        frames_first = [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_STATUS]
        numbers = [p[0].data & 0xFFFFFFFF for p in frames_first[:FIFO_FRAMES]]
        assert numbers == [2 * i for i in range(FIFO_FRAMES)], "the first 64 frames were not kept"
        input_gaps = [p for p in packets[:2 * FIFO_FRAMES]
                      if R.split_tuser(p[0].user)[0] == R.KIND_GAP_INPUT]
        assert len(input_gaps) >= FIFO_FRAMES - 1, f"{len(input_gaps)} input-loss gaps kept"
        merged = [p for p in packets if p[0].user >> 2 & 1]
        self.logger.info(f"{len(merged)} merged gap records, {expected.counters['gap_merges']} "
                         f"merges in the model")
        assert merged and expected.counters["gap_merges"], "the gap queue never filled"


@pyuvm.test()
class test_drop_run_closed_without_input(HoldTest):
    async def body(self):
        plan = plan_frames(self, 66, first_number=77, seed=64, tracks=(0, 1))
        expected, packets = await self.hold_and_check(plan, hold_until(plan, 65, 600))
        assert kinds(packets)[-1] == R.KIND_GAP_FIFO, describe(packets[-3:])
        assert R.unpack_gap(packets[-1][0].data) == (77 + 64, 77 + 65), describe(packets[-3:])


# Frames after the held 64 that each bring an input-loss gap, and the idle
# cycles ahead of the last frames
SPACED_FRAMES = 70
TAIL_FRAMES = 5
TAIL_PAUSE = 400


def gap_places_plan(test, base):
    """Frame numbers that fill the frame slots, then the gap places and queue."""
    numbers = list(range(base, base + FIFO_FRAMES))
    numbers += [base + FIFO_FRAMES - 1 + 2 * k for k in range(1, SPACED_FRAMES + 1)]
    tail = numbers[-1] + 2
    numbers += list(range(tail, tail + TAIL_FRAMES))
    plan = plan_frames(test, len(numbers), first_number=base, seed=65, tracks=(0, 1))
    for index, number in enumerate(numbers):
        for lane_frame in plan.frames[index]:
            lane_frame.renumber(number)
            if index >= len(numbers) - TAIL_FRAMES:
                lane_frame.shift(TAIL_PAUSE)
    return plan, tail


def entry_cycles(frames):
    """Cycle each released frame packet enters the output FIFO, by frame number."""
    entries, beats = {}, {}
    for released, _, result in frames:
        count = R.packet_beats(len(result.tracks))
        entries[released.frame] = O.due_cycle(released) - count + 1 - S.ENTRY_LEAD
        beats[released.frame] = count
    return entries, beats


@pyuvm.test()
class test_gap_places_full(FsyTest):
    async def body(self):
        bench = self.bench
        base = 3000
        plan, tail = gap_places_plan(self, base)
        lanes = plan.lanes()

        # Find the FIFO entry cycles of every frame in the model
        frames, _ = S.run_lanes(lanes, self.build, F.Tables(self.build), P.default_config())
        entries, beats = entry_cycles(frames)
        last_spaced = tail - 2

        # Drain the 64 frames, then move only the queued gap records into their places
        drain_start = entries[last_spaced] + 4
        held_beats = sum(beats[n] for n in range(base, base + FIFO_FRAMES))
        refill_start = entries[tail] + 2
        release = entries[tail + 2] + 8
        assert drain_start + held_beats < entries[tail] - 1, "the pause does not hold the drain"
        assert refill_start + S.GAP_QUEUE < entries[tail + 1], "the refill overlaps a frame"
        table = np.zeros(release, dtype=bool)
        table[drain_start:drain_start + held_beats] = True
        table[refill_start:refill_start + S.GAP_QUEUE] = True
        self.logger.info(f"TREADY high for {held_beats} cycles from {drain_start}, for "
                         f"{S.GAP_QUEUE} cycles from {refill_start} and from {release} on")

        # Check that the model drops frames tail+1 and tail+2 with no frame packet held
        fifo = O.play_output(frames, lambda cycle: cycle >= len(table) or bool(table[cycle]))
        dropped = {p.frame: p.offered for p in fifo.dropped}
        assert tail + 1 in dropped and tail + 2 in dropped, "the model accepts the run's frames"
        order = [(p.kind, p.first, p.last, p.frame) for p in fifo.sent]
        place = order.index((R.KIND_GAP_FIFO, tail, tail + 2, None))
        assert order[place + 1] == (R.KIND_STATUS, None, None, tail + 3), order[place - 2:place + 3]
        held = [p for p in fifo.sent if p.kind == R.KIND_STATUS
                and p.offered < dropped[tail + 1] <= p.cycles[-1]]
        assert not held, f"{len(held)} frame packets held when frame {tail + 1:#x} is offered"
        self.logger.info(f"model: frame {tail + 1:#x} offered in cycle {dropped[tail + 1]} with "
                         f"no frame packet held is dropped into run {tail:#x}..{tail + 2:#x}, "
                         f"{fifo.counters['gap_merges']} merges")

        # Drive the frames and read the frame packets held after frame tail+1 is dropped
        bench.set_ready("table", table)
        bench.drive_lanes(lanes)
        await bench.wait_until(dropped[tail + 1] + 2)
        regs = self.bus.load_regs()
        status = await self.bus.read_ok(regs.STATUS)
        count = status >> RG.FIFO_FRAMES_SHIFT & 0x7F
        self.logger.info(f"STATUS {status:#x}: {count} frame packets held in cycle {bench.cycle}")
        assert bench.cycle < entries[tail + 2], "the STATUS read ended after the next frame"
        await bench.wait_until(max(c for items in lanes for c, _ in items) + 250)
        await self.drain()

        # Check the records against the model and the invariants
        expected, packets = check(self, lanes, drops=True, ready=bench.ready_function())
        gaps = [(p[0].data & 0xFFFFFFFF, p[0].data >> 32) for p in packets
                if R.split_tuser(p[0].user)[0] != R.KIND_STATUS]
        self.logger.info(f"{len(gaps)} gap records, {expected.counters['gap_merges']} merges, "
                         f"stream around the run: {describe(packets[-TAIL_FRAMES - 3:])}")
        found = [i for i, p in enumerate(packets) if R.split_tuser(p[0].user)[0] == R.KIND_GAP_FIFO
                 and R.unpack_gap(p[0].data)[0] == tail]
        assert found, f"no FIFO gap record starts at frame {tail:#x}"
        assert R.unpack_gap(packets[found[0]][0].data) == (tail, tail + 2), \
            describe(packets[found[0]:found[0] + 2])
        assert packets[found[0] + 1][0].data & 0xFFFFFFFF == tail + 3, \
            describe(packets[found[0]:found[0] + 2])
        assert count == 0, f"STATUS shows {count} frame packets held, the model none"
        await check_sector_counters(self, expected, ["FIFO_DROPPED", "GAP_MERGES", "INPUT_GAPS",
                                                     "FRAMES_RELEASED"])


# Output FIFO beats: 64 packets of the largest size and the gap places
FIFO_BEATS = S.FIFO_BEATS


async def flip_all(dut, bits):
    """Flip `bits` of every stored beat of the output FIFO; return the beats touched.

    Each bit is flipped in its own time step, because a write to a memory word
    is only seen by the next read of it after the simulator applies it.
    """
    for bit in bits:
        for address in range(FIFO_BEATS):
            bank, row = hierarchy.fifo_location(address)
            hierarchy.flip_bits(dut, "fifo", bank, row, [bit])
        await Timer(1, unit="ps")
    return FIFO_BEATS


@pyuvm.test()
class test_fifo_upsets(FsyTest):
    async def body(self):
        regs = self.bus.load_regs()
        bench = self.bench

        # Single-bit upsets in every stored beat change nothing
        plan = plan_frames(self, 10, first_number=50, seed=71, tracks=(1, 4))
        hold_end = hold_until(plan, 9, S.LATENCY + 60)
        bench.set_ready("windows", [(bench.cycle, hold_end)])
        lanes = plan.lanes()
        bench.drive_lanes(lanes)
        await bench.wait_until(hold_end - 10)
        rows = await flip_all(bench.dut, [0])
        self.logger.info(f"flipped bit 0 of all {rows} stored beats in cycle {bench.cycle}")
        await bench.wait_until(max(c for items in lanes for c, _ in items) + 250)
        await self.drain()
        expected, packets = check(self, lanes)
        stored = sum(len(p) for p in packets)
        counters = await self.bus.sector_counters()
        self.logger.info(f"FIFO_SEC {counters['FIFO_SEC']} for {stored} beats held")
        assert 0 < counters["FIFO_SEC"] <= stored and counters["FIFO_DED"] == 0, counters
        CV.ecc_event("FIFO", "single")

        # Double-bit upsets send the beat as read with the error bit
        first_beat = len(bench.beats)
        plan = plan_frames(self, 10, first_number=60, seed=72, tracks=(1, 4))
        hold_end = hold_until(plan, 9, S.LATENCY + 60)
        bench.set_ready("windows", bench.ready_mode[1] + [(bench.cycle, hold_end)])
        more = plan.lanes()
        bench.drive_lanes(more)
        await bench.wait_until(hold_end - 10)
        await flip_all(bench.dut, [0, 1])
        self.logger.info(f"flipped bits 0 and 1 of all stored beats in cycle {bench.cycle}")
        await bench.wait_until(max(c for items in more for c, _ in items) + 250)
        await self.drain()
        beats = bench.beats[first_beat:]
        flagged = [b for b in beats if b.user >> 3 & 1]
        merged = [a + b for a, b in zip(lanes, more)]
        want = [b for p in check_model(self, merged)
                for b in p.beats if p.frame is None or p.frame >= 60]

        assert len(beats) == len(want), f"{len(beats)} beats received, model {len(want)}"
        for got, model in zip(beats, want):
            if got.user >> 3 & 1:
                assert bin(got.data ^ model.data).count("1") <= 2, (got, model)
                assert got.user & 7 == model.user & 7 and got.last == model.last, (got, model)
            else:
                assert (got.data, got.user, got.last) == (model.data, model.user, model.last), \
                    (got, model)
        counters = await self.bus.sector_counters()
        self.logger.info(f"{len(flagged)} beats flagged, FIFO_DED {counters['FIFO_DED']}")
        assert flagged and counters["FIFO_DED"] == len(flagged), counters
        CV.ecc_event("FIFO", "double")
        head1 = await self.bus.read_ok(regs.LOG_HEAD1)
        assert head1 >> 31 and head1 >> 28 & 7 == 3, f"LOG_HEAD1 {head1:#x} is not a FIFO entry"
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        CV.sample_irq(irq)
        assert irq & (1 << 4) and irq & (1 << 5), f"IRQ_STATUS {irq:#x} lacks the ECC causes"


def check_model(test, lanes):
    """The model's packets for the whole input, TREADY held as the bench held it."""
    from scoreboard import Scoreboard
    board = Scoreboard(test.build, test.logger)
    return board.expect(lanes,
                        ready=test.bench.ready_function()).sent
