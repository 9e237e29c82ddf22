"""Spy buffer captures on request and on a selected frame summary bit."""

import bisect
from dataclasses import dataclass

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import replay as RP
from fsymodel import spy as MS
from fsymodel import stream as S

import fsy_regs as RG
import spy_access as SA
import track_stimulus as TS
from frame_runs import RunTest, statuses_by_frame
from fsy_env import OKAY
from table_loader import TableLoader, bank_schedule

BUILDS = ["large", "small"]

SLVERR = 2
SPY_HITS_LANES = range(P.LANES)
IRQ_ALL = (1 << MR.IRQ_CAUSES) - 1
LANE_ERROR = 1 << 0
# Read the spy state this long after the close of the first frame that a re-arm reaches, so
# that the frames up to it have been summarized and the next lane error is still far off
SETTLED = 190
QUIET = 300


def same_capture(one, other):
    plain = [{key: ({k: np.asarray(v).tolist() for k, v in value.items()} if isinstance(value, dict)
                    else value) for key, value in capture.items()} for capture in (one, other)]
    return plain[0] == plain[1]


class SpyTest(RunTest):
    """Frames of region tracks and noise; captures checked word by word against the model."""

    def frames(self, count, overflow=False):
        counts = (10, 9, 12) if overflow else (3, 2, 4)
        frames = []
        for _ in range(count):
            hits = TS.region_tracks(self.rng, self.build, counts, inefficiency=0.05)
            frames.append(hits | (self.rng.random(hits.shape) < 0.003))
        return frames

    async def read_capture(self):
        """Every word of the frozen capture, by the model's addresses."""
        capture = {"frame": await self.spy.frame(), "status": await self.spy.status_beats(),
                   "hits": await self.spy.hit_beats(SPY_HITS_LANES),
                   "segments": {s: await self.spy.segments(s) for s in range(P.SUPERLAYERS)},
                   "regions": {r: await self.spy.region_list(r) for r in range(P.REGIONS)}}
        return capture

    def compare_full(self, capture, expected):
        """Compare a full capture with the model's capture of the same frame."""
        self.compare_capture(capture, expected)
        for released, status, result in expected.frames:
            if released.frame != capture["frame"]:
                continue
            want = MS.capture(released, status, result)
            for lane in SPY_HITS_LANES:
                rows = [row for row, (got, model) in
                        enumerate(zip(capture["hits"][lane], want.hit_beats[lane])) if got != model]
                if rows:
                    self.problems.append(f"frame {released.frame:#x} lane {lane}: spy hit rows {rows} "
                                         f"differ from the model")
            return
        self.problems.append(f"frozen frame {capture['frame']:#x} is not a released frame")

    async def nothing_frozen_reads_zero(self):
        """Spy window words read zero while nothing is frozen."""
        macro = SA.macros()
        addresses = [macro("FSY_SPY_STATUS_WORD", k) for k in range(4)]
        addresses += [macro("FSY_SPY_HIT_WORD", row, lane, half)
                      for row in (0, self.build.hit_beats - 1) for lane in (0, 5) for half in (0, 1)]
        addresses += [macro("FSY_SPY_SEGMENT_WORD", s, j) for s in (0, 5) for j in range(2)]
        addresses += [macro("FSY_SPY_LIST_WORD", r, e, 0) for r in range(P.REGIONS) for e in (0, 7)]
        values = {a: await self.bus.read_ok(a) for a in addresses}
        nonzero = {hex(a): hex(v) for a, v in values.items() if v}
        assert not nonzero, f"spy words read non-zero with nothing frozen: {nonzero}"


@pyuvm.test()
class test_spy_request(SpyTest):
    """Captures frozen by SPY_REQUEST, with frames at full rate from reset on.

    The spy is armed in the first cycles after reset, before the initializer is done, while
    frames stream at one per 32 cycles. Once STATUS.INIT_DONE is set, every spy word reads
    zero, and a request freezes the next released frame: SPY_FRAME, STATUS, the interrupt and
    every captured word (raw hits, segment bitmaps, region lists, status beats) are checked
    against the model. Later frames leave the capture alone. A second request captures a frame
    with a hot mask in use and a CRC error on lane 4: the hits are those before the mask and
    zero on lane 4. Writes to the spy window get SLVERR.
    """

    SEED = 31
    STREAM = 90

    async def body(self):
        self.start_run()
        regs = self.bus.load_regs()
        cfg = P.default_config()
        await self.spy.arm()
        await self.bus.write_ok(regs.IRQ_ENABLE, SA.IRQ_SPY_FROZEN)
        _, last = self.run.send(self.frames(self.STREAM), period=32)
        await self.wait_init()
        status = await self.spy.status()
        self.logger.info(f"initializer done in cycle {self.bench.cycle}, STATUS {status:#x}")
        assert status & SA.STATUS_SPY_ARMED and not status & SA.STATUS_SPY_FROZEN, f"STATUS {status:#x}"
        assert not int(self.bench.dut.irq_o.value), "irq_o high before any freeze"
        await self.nothing_frozen_reads_zero()

        # Request during the stream, well clear of any release
        phase = (self.bench.cycle - last) % 32
        await self.bench.wait_cycles((10 - phase) % 32 or 32)
        await self.spy.request()
        requested = self.bench.cycle
        await self.spy.wait_frozen()
        status = await self.spy.status()
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        self.logger.info(f"request answered in cycle {requested}, STATUS {status:#x}, "
                         f"IRQ_STATUS {irq:#x}, irq_o {int(self.bench.dut.irq_o.value)}")
        assert not status & SA.STATUS_SPY_ARMED, f"STATUS {status:#x}: still armed after the freeze"
        assert irq & SA.IRQ_SPY_FROZEN and int(self.bench.dut.irq_o.value) == 1
        first = await self.read_capture()
        await self.bench.wait_until(last + 1)
        again = await self.read_capture()
        assert same_capture(again, first), "the frozen capture changed while later frames passed"
        for address in (SA.macros()("FSY_SPY_HIT_WORD", 0, 0, 0), SA.macros()("FSY_SPY_STATUS_WORD", 0)):
            response = await self.bus.write(address, 0x1234)
            assert response == SLVERR, f"a write to spy word {address:#x} got response {response}"
        await self.drain()

        # Second capture with a hot mask and a CRC error on lane 4
        hot = np.zeros((P.SUPERLAYERS, P.LAYERS, self.build.wires), dtype=bool)
        hot[1, :, 32:64] = True
        hot[2, 3, :] = True
        loader = TableLoader(self)
        await loader.load_masks(1, hot=hot)
        swap = await loader.swap(RG.MASK_SWAP)
        await self.spy.arm()
        await self.spy.request()
        numbers, _ = self.run.send(self.frames(3), edit=lambda plan: plan.frames[0][4].bad_crc())
        await self.spy.wait_frozen()
        second = await self.read_capture()
        assert second["frame"] == numbers[0], f"SPY_FRAME {second['frame']:#x}, want {numbers[0]:#x}"
        await self.drain()

        masked = F.Tables(self.build, hot=hot)
        schedule = bank_schedule([(0, cfg, F.Tables(self.build), 0, 0), (swap, cfg, masked, 0, 1)])
        expected, _ = self.check_stream(schedule, frames=self.STREAM + 3)
        by_frame = statuses_by_frame(expected)
        self.logger.info(f"first capture frame {first['frame']:#x} (released after cycle {requested}), "
                         f"second {second['frame']:#x} with lane codes "
                         f"{by_frame[second['frame']][0].lane_code}")
        released_after = [r.frame for r, _, _ in expected.frames if r.release > requested]
        assert first["frame"] == released_after[0], \
            f"SPY_FRAME {first['frame']:#x}, the first frame released after the request is {released_after[0]:#x}"
        self.compare_full(first, expected)
        self.compare_full(second, expected)
        assert not any(second["hits"][4]), "lane 4 hits were not zero-filled"
        self.assert_no_problems()


@pyuvm.test()
class test_spy_trigger(SpyTest):
    """Captures frozen by the first frame whose summary has a SPY_TRIGGER bit set.

    With SPY_TRIGGER on the lane error bit, clean frames pass and the frame with a CRC error
    on lane 2 is frozen. Re-armed with SPY_TRIGGER on the region overflow bit, a frame with a
    lane error and the next one with lane_seq do not freeze it, and the first frame with a
    region overflow does. Each capture is checked word by word against the model.
    """

    SEED = 32

    async def body(self):
        self.start_run()
        regs = self.bus.load_regs()
        cfg = P.default_config()
        await self.wait_init()

        # Lane error trigger
        await self.bus.write_ok(regs.SPY_TRIGGER, 1 << 0)
        await self.spy.arm()
        numbers_a = await self.run.send_and_wait(self.frames(6), tail=8,
                                                 edit=lambda plan: plan.frames[3][2].bad_crc())
        await self.spy.wait_frozen()
        first = await self.read_capture()

        # Region overflow trigger
        await self.bus.write_ok(regs.SPY_TRIGGER, 1 << 4)
        await self.spy.arm()
        frames = self.frames(3) + self.frames(2, overflow=True)
        numbers_b = await self.run.send_and_wait(frames, tail=8,
                                                 edit=lambda plan: plan.frames[0][5].bad_crc())
        await self.spy.wait_frozen()
        second = await self.read_capture()
        await self.drain()

        expected, _ = self.check_stream(cfg, frames=11)
        summaries = {released.frame: MR.frame_summary(released, result)
                     for released, _, result in expected.frames}
        self.logger.info(f"summaries of the first run {[hex(summaries[n]) for n in numbers_a]}, "
                         f"frozen {first['frame']:#x}")
        self.logger.info(f"summaries of the second run {[hex(summaries[n]) for n in numbers_b]}, "
                         f"frozen {second['frame']:#x}")
        want_a = next(n for n in numbers_a if summaries[n] & 1)
        want_b = next(n for n in numbers_b if summaries[n] & 1 << 4)
        assert want_a == numbers_a[3] and want_b == numbers_b[3], "the stimulus misses its trigger frames"
        assert any(summaries[n] for n in numbers_b[:3]), "no other summary bit ahead of the overflow"
        assert first["frame"] == want_a, f"SPY_FRAME {first['frame']:#x}, want {want_a:#x}"
        assert second["frame"] == want_b, f"SPY_FRAME {second['frame']:#x}, want {want_b:#x}"
        assert R.LANE_CRC == R.Status.unpack(*first["status"]).lane_code[2]
        self.compare_full(first, expected)
        self.compare_full(second, expected)
        self.assert_no_problems()


@dataclass
class RearmCase:
    name: str
    crc: tuple
    request: int
    rearm_after: int
    offset: int
    freeze: int


@dataclass
class TriggerCase:
    name: str
    before: int
    written: int
    offset: int


class SpyRuleTest(SpyTest):
    """Spy writes timed against frame closes, every spy read checked against the model's replay."""

    def start_rule_run(self):
        self.start_run()
        self.regs = self.bus.load_regs()
        self.events = []
        self.reads = []
        self.closes = {}
        self.entries = {}
        self.plans = {}
        self.sent = 0

    async def write(self, address, data):
        response = await self.bus.write(address, data)
        cycle = self.bench.cycle
        assert response == OKAY, f"write of {data:#x} to {address:#x} got response {response}"
        self.events.append(RP.write(cycle, address, data))
        return cycle

    async def measure_write(self):
        """Cycles from the start of an idle register write to its response."""
        spans = set()
        for _ in range(3):
            await self.bench.wait_cycles(1)
            start = self.bench.cycle
            await self.write(self.regs.IRQ_ENABLE, SA.IRQ_SPY_FROZEN)
            spans.add(self.bench.cycle - start)
        assert len(spans) == 1, f"idle register writes took {sorted(spans)} cycles"
        self.write_span = spans.pop()
        self.logger.info(f"an idle register write is answered {self.write_span} cycles after it starts")

    async def write_at(self, address, data, response):
        """Start a write so that its response comes in cycle `response`."""
        await self.bench.wait_until(response - self.write_span)
        cycle = await self.write(address, data)
        assert cycle == response, f"write to {address:#x} answered in cycle {cycle}, aimed at {response}"
        return cycle

    def send_burst(self, count, crc=()):
        """Send frames with a CRC error on one lane of each frame in `crc`; return numbers and closes."""
        def edit(plan):
            for index in crc:
                plan.frames[index][(2 + index) % P.LANES].bad_crc()

        numbers, last = self.run.send(self.frames(count), edit=edit)
        self.sent += count

        # Take the close and FIFO entry cycles from the model
        frames, _ = S.run_lanes(self.run.lanes, self.build, F.Tables(self.build), P.default_config())
        self.closes.update({released.frame: released.close for released, _, _ in frames})
        self.entries.update({released.frame: S.entry_cycle(released.anchor, 2 + status.track_count)
                             for released, status, _ in frames})
        return numbers, [self.closes[number] for number in numbers], last

    def all_words(self):
        macro = SA.macros()
        words = [macro("FSY_SPY_HIT_WORD", row, lane, half) for row in range(self.build.hit_beats)
                 for lane in range(P.LANES) for half in (0, 1)]
        words += [macro("FSY_SPY_SEGMENT_WORD", s, j) for s in range(P.SUPERLAYERS)
                  for j in range(self.build.wires // 32)]
        words += [macro("FSY_SPY_LIST_WORD", r, e, h) for r in range(P.REGIONS) for e in range(P.SEG_CAP)
                  for h in (0, 1)]
        return words + [macro("FSY_SPY_STATUS_WORD", k) for k in range(4)]

    def some_words(self):
        macro = SA.macros()
        return [macro("FSY_SPY_HIT_WORD", 0, 1, 0), macro("FSY_SPY_HIT_WORD", self.build.hit_beats - 1, 4, 1),
                macro("FSY_SPY_SEGMENT_WORD", 2, 0), macro("FSY_SPY_LIST_WORD", 0, 0, 0),
                macro("FSY_SPY_STATUS_WORD", 0), macro("FSY_SPY_STATUS_WORD", 2)]

    async def look(self, label, words, planned=None):
        """Read the spy state and `words` of the spy window, then clear every interrupt cause.

        `planned` is the frame that the stimulus means to have frozen, checked on the model.
        """
        regs = self.regs
        self.plans[label] = planned
        seen = {}
        for name, address in (("STATUS", regs.STATUS), ("SPY_FRAME", regs.SPY_FRAME),
                              ("IRQ_STATUS", regs.IRQ_STATUS)):
            first = self.bench.cycle
            seen[name] = await self.bus.read_ok(address)
            self.reads.append((label, name, first, self.bench.cycle, seen[name]))
        self.reads.append((label, "irq_o", self.bench.cycle, self.bench.cycle, int(self.bench.dut.irq_o.value)))
        for address in words:
            first = self.bench.cycle
            value = await self.bus.read_ok(address)
            self.reads.append((label, address, first, self.bench.cycle, value))
        await self.write(regs.IRQ_STATUS, IRQ_ALL)
        self.logger.info(f"{label}: STATUS {seen['STATUS']:#x}, SPY_FRAME {seen['SPY_FRAME']:#x}, "
                         f"IRQ_STATUS {seen['IRQ_STATUS']:#05x}, {len(words)} spy words read by cycle "
                         f"{self.bench.cycle}")

    def replay(self):
        """The model's spy and interrupt state at every cycle with an event."""
        frames, stats = S.run_lanes(self.run.lanes, self.build, F.Tables(self.build), P.default_config())
        snapshots = []

        def observe(cycle, registers, spy):
            state = (registers.irq_status, spy.armed, spy.frozen, spy.frame, spy.words)
            if snapshots and snapshots[-1][0] == cycle:
                snapshots[-1] = (cycle, state)
            else:
                snapshots.append((cycle, state))

        RP.expected_registers(frames, stats, events=self.events, build=self.build, observer=observe)
        return snapshots

    def check_reads(self):
        """Compare every read with the model over the cycles of the read."""
        snapshots = self.replay()
        cycles = [cycle for cycle, _ in snapshots]
        reset = (0, False, False, 0, {})

        def states(first, last):
            begin = bisect.bisect_right(cycles, first) - 1
            end = bisect.bisect_right(cycles, last)
            held = [reset] if begin < 0 else []
            return held + [state for _, state in snapshots[max(begin, 0):end]]

        def expect(what, state):
            irq, armed, frozen, frame, words = state
            if what == "STATUS":
                return int(armed) | int(frozen) << 1
            if what == "SPY_FRAME":
                return frame
            if what == "IRQ_STATUS":
                return irq
            if what == "irq_o":
                return int(bool(irq & SA.IRQ_SPY_FROZEN))
            return words.get(what, 0) if frozen else 0

        def shown(what, value):
            if what == "STATUS":
                return f"armed {value & 1}, frozen {value >> 1}"
            return f"{value:#x}"

        labels = []
        for label, *_ in self.reads:
            if label not in labels:
                labels.append(label)
        for label in labels:
            reads = [read for read in self.reads if read[0] == label]
            wrong_words = 0
            for _, what, first, last, value in reads:
                got = (value >> 5 & 3) if what == "STATUS" else value
                wants = [expect(what, state) for state in states(first, last)]
                if got in wants:
                    continue
                if isinstance(what, int):
                    wrong_words += 1
                    if wrong_words <= 4:
                        self.problems.append(f"{label}: spy word {what:#x} reads {got:#x}, the model "
                                             f"{wants[-1]:#x}")
                    continue
                self.problems.append(f"{label}: {what} {shown(what, got)}, the model "
                                     f"{shown(what, wants[-1])}")
            if wrong_words:
                self.problems.append(f"{label}: {wrong_words} spy words differ from the model")

            # Check that the stimulus froze the frame it was planned for
            planned = self.plans.get(label)
            model = states(reads[0][2], reads[0][2])[-1]
            self.logger.info(f"{label}: the model is {'armed' if model[1] else 'not armed'}, "
                             f"{'frozen' if model[2] else 'not frozen'}, SPY_FRAME {model[3]:#x}, "
                             f"IRQ_STATUS {model[0]:#05x}")
            if planned is not None:
                assert model[2] and model[3] == planned, \
                    f"{label}: the stimulus means frame {planned:#x} to freeze, the model froze {model[3]:#x}"

    def finish(self):
        # Report the spy reads before the records, whose check stops at its first failure
        for text in self.problems:
            self.logger.error(text)
        self.check_stream(P.default_config(), frames=self.sent)
        self.logger.info(f"{self.sent} frames bit-exact at the latency")
        assert not self.problems, \
            f"{len(self.problems)} spy reads differ from the model, first: {self.problems[0]}"


REARM_CASES = (
    RearmCase("frozen by a lane error, re-armed 1 cycle after the next close", (1, 2, 12), None, 2, 1, 12),
    RearmCase("frozen by a lane error, re-armed 4 cycles after the third close after it", (1, 4, 14), None,
              4, 4, 14),
    RearmCase("armed, re-armed 3 cycles after the close of a frame with a lane error", (2, 12), None, 2, 3, 12),
    RearmCase("armed, re-armed 8 cycles after the close after a frame with a lane error", (2, 13), None, 3, 8,
              13),
    RearmCase("frozen by a request, re-armed 2 cycles after the close of a later frame with a lane error",
              (3, 13), 1, 3, 2, 13),
    RearmCase("requested for a frame, re-armed 6 cycles after its close", (12,), 2, 2, 6, 12),
)


@pyuvm.test()
class test_spy_rearm_after_close(SpyRuleTest):
    """CTRL.SPY_ARM answered 1 to 8 cycles after a close reaches only the frames that close after it.

    SPY_TRIGGER selects the lane error bit and frames run at one per 32 cycles. In each case a
    lane error or a request freezes frame k, or would with the spy armed, and the re-arm is
    answered after the close of frame k or a later frame j, before that frame has been
    summarized. The frames that closed before the re-arm are judged under the old arming, so a
    lane error among them freezes nothing once frame k has frozen, and the re-arm then arms the
    spy again from the next frame. Well after that frame, STATUS, SPY_FRAME, IRQ_STATUS and
    some spy words are read. A lane error ten frames on then freezes the spy, and its capture
    is read word by word. Every read is compared with the model over the cycles of the read.
    """

    SEED = 33

    async def body(self):
        self.start_rule_run()
        regs = self.regs
        await self.wait_init()
        await self.measure_write()
        await self.write(regs.SPY_TRIGGER, LANE_ERROR)

        for index, case in enumerate(REARM_CASES):
            label = f"case {index + 1}"
            self.logger.info(f"{label}: {case.name}")
            if case.request is None:
                await self.write(regs.CTRL, RG.SPY_ARM)
            numbers, closes, last = self.send_burst(case.freeze + 1, case.crc)

            # Request ahead of its frame, re-arm after a close
            if case.request is not None:
                await self.write_at(regs.CTRL, RG.SPY_REQUEST, closes[case.request] - 16)
            close = closes[case.rearm_after]
            response = await self.write_at(regs.CTRL, RG.SPY_ARM, close + case.offset)
            self.logger.info(f"{label}: frame {numbers[case.rearm_after]:#x} closed in cycle {close}, "
                             f"SPY_ARM answered in cycle {response}")

            # Read the state that the re-arm left
            await self.bench.wait_until(closes[case.rearm_after + 1] + SETTLED)
            await self.look(f"{label} after the re-arm", self.some_words())
            assert self.bench.cycle < closes[case.freeze], \
                f"{label}: the reads ran into the close of frame {numbers[case.freeze]:#x}"

            # Read the capture of the next lane error
            await self.bench.wait_until(last + QUIET)
            await self.look(f"{label} at the end", self.all_words(), planned=numbers[case.freeze])

        self.check_reads()
        self.finish()


def first_reached(offset):
    """Frames after the written one that a write answered `offset` cycles after its close passes."""
    return -(-(offset + 8) // 32)


TRIGGER_CASES = (
    TriggerCase("SPY_TRIGGER set 1 cycle after the close", 0, LANE_ERROR, 1),
    TriggerCase("SPY_TRIGGER set 20 cycles after the close", 0, LANE_ERROR, 20),
    TriggerCase("SPY_TRIGGER set 70 cycles after the close", 0, LANE_ERROR, 70),
    TriggerCase("SPY_TRIGGER set 130 cycles after the close", 0, LANE_ERROR, 130),
    TriggerCase("SPY_TRIGGER cleared 4 cycles after the close", LANE_ERROR, 0, 4),
    TriggerCase("SPY_TRIGGER cleared 100 cycles after the close", LANE_ERROR, 0, 100),
)


@pyuvm.test()
class test_spy_trigger_after_close(SpyRuleTest):
    """SPY_TRIGGER written between a frame's close and its summary applies from a later close.

    With the spy armed, a frame with a CRC error on one lane closes, and SPY_TRIGGER is written
    so that its response comes 1 to 130 cycles after that close. Every frame up to the first
    one that the write reaches also has a lane error. When the write selects the lane error
    bit, the frame that closed before it and those that closed before the write's response must
    not freeze the spy, and the first frame the write reaches must. When the write clears the
    bit, the frame that closed before it must still freeze. SPY_FRAME, STATUS, IRQ_STATUS and
    the whole capture are compared with the model.
    """

    SEED = 34
    WRITTEN = 2

    async def body(self):
        self.start_rule_run()
        regs = self.regs
        await self.wait_init()
        await self.measure_write()

        for index, case in enumerate(TRIGGER_CASES):
            label = f"case {index + 1}"
            reached = self.WRITTEN + first_reached(case.offset)
            frozen = reached if case.written else self.WRITTEN
            self.logger.info(f"{label}: {case.name}, lane errors in frames {self.WRITTEN} to {reached}")
            await self.write(regs.SPY_TRIGGER, case.before)
            await self.write(regs.CTRL, RG.SPY_ARM)
            numbers, closes, last = self.send_burst(reached + 2, range(self.WRITTEN, reached + 1))

            # Write SPY_TRIGGER after the close
            close = closes[self.WRITTEN]
            response = await self.write_at(regs.SPY_TRIGGER, case.written, close + case.offset)
            self.logger.info(f"{label}: frame {numbers[self.WRITTEN]:#x} closed in cycle {close}, "
                             f"SPY_TRIGGER {case.written:#x} answered in cycle {response}")

            await self.bench.wait_until(last + QUIET)
            await self.look(f"{label} at the end", self.all_words(), planned=numbers[frozen])

        self.check_reads()
        self.finish()


# Responses of a command after the close of the frame with the lane error; each lies 1 to 24
# cycles after some close and before that frame's packet enters the output FIFO
ON_THE_WAY_OFFSETS = (3, 37, 70, 100, 131)
# Cycles kept clear of a frame's FIFO entry, around which the block judges the frame
JUDGE_MARGIN = 10


class OnTheWayTest(SpyRuleTest):
    """A command answered after the close of a frame that a lane error freezes, before its summary."""

    COMMAND = RG.SPY_ARM
    ERROR_AT = 2

    def planned(self, numbers, reached):
        raise NotImplementedError

    async def look_between(self, label, frozen, reached):
        """Read STATUS and SPY_FRAME while frame `frozen` is held and `reached` is not yet judged.

        The model judges a frame at its release, the block at its summary, so these reads are
        checked against the specification instead, clear of both FIFO entries.
        """
        first = self.entries[frozen] + JUDGE_MARGIN
        last = self.entries[reached] - JUDGE_MARGIN
        await self.bench.wait_until(first)
        status = await self.bus.read_ok(self.regs.STATUS)
        frame = await self.bus.read_ok(self.regs.SPY_FRAME)
        if self.bench.cycle > last:
            self.logger.info(f"{label}: reads between the freeze and the next judgement ran to cycle "
                             f"{self.bench.cycle}, past {last}, not compared")
            return
        shown = (status >> 5 & 1, status >> 6 & 1)
        self.logger.info(f"{label}: between the freeze of {frozen:#x} and the judgement of {reached:#x}: "
                         f"armed {shown[0]}, frozen {shown[1]}, SPY_FRAME {frame:#x}")
        if shown != (0, 1) or frame != frozen:
            self.problems.append(f"{label}: after frame {frozen:#x} froze, before frame {reached:#x} is "
                                 f"judged: armed {shown[0]}, frozen {shown[1]}, SPY_FRAME {frame:#x}; "
                                 f"want armed 0, frozen 1, SPY_FRAME {frozen:#x}")

    async def body(self):
        self.start_rule_run()
        regs = self.regs
        await self.wait_init()
        await self.measure_write()
        await self.write(regs.SPY_TRIGGER, LANE_ERROR)
        name = "SPY_ARM" if self.COMMAND == RG.SPY_ARM else "SPY_REQUEST"

        for index, offset in enumerate(ON_THE_WAY_OFFSETS):
            label = f"case {index + 1}"
            reached = self.ERROR_AT + first_reached(offset)
            await self.write(regs.CTRL, RG.SPY_ARM)
            numbers, closes, last = self.send_burst(reached + 12, self.crc(reached))
            close = closes[self.ERROR_AT]
            assert close + offset < self.entries[numbers[self.ERROR_AT]] - JUDGE_MARGIN, \
                f"{label}: {name} {offset} cycles after the close is not ahead of the summary"

            # Answer the command after the close, ahead of the frozen frame's summary
            response = await self.write_at(regs.CTRL, self.COMMAND, close + offset)
            self.logger.info(f"{label}: frame {numbers[self.ERROR_AT]:#x} with a lane error closed in "
                             f"cycle {close}, {name} answered in cycle {response}, first reaching "
                             f"frame {numbers[reached]:#x}")
            await self.look_between(label, numbers[self.ERROR_AT], numbers[reached])

            # Read the state the command left, then the capture at the end
            await self.bench.wait_until(closes[reached] + SETTLED)
            await self.look(f"{label} after the command", self.some_words())
            await self.bench.wait_until(last + QUIET)
            await self.look(f"{label} at the end", self.all_words(), planned=self.planned(numbers, reached))

        self.check_reads()
        self.finish()


@pyuvm.test()
class test_spy_freeze_given_up_for_rearm(OnTheWayTest):
    """A capture frozen by a lane error is given up for a re-arm answered before its summary.

    The spy is armed with SPY_TRIGGER on the lane error bit, and frame k has a lane error.
    SPY_ARM is answered 3 to 131 cycles after frame k's close, so frame k is judged under the
    old arming and freezes, and the re-arm is on its way to the first frame j that it reaches.
    Between the freeze and the judgement of frame j, STATUS shows the buffer frozen and
    SPY_FRAME names frame k. Frame j gives the capture up and the buffer is armed again, which
    a lane error ten frames on proves by freezing. Every other read is compared with the model.
    """

    SEED = 35
    FREEZE = 10

    def crc(self, reached):
        return (self.ERROR_AT, reached + self.FREEZE)

    def planned(self, numbers, reached):
        return numbers[reached + self.FREEZE]


@pyuvm.test()
class test_spy_request_on_the_way(OnTheWayTest):
    """A request on its way while a lane error freezes an earlier frame freezes its own frame.

    The spy is armed with SPY_TRIGGER on the lane error bit, and frame k has a lane error.
    SPY_REQUEST is answered 3 to 131 cycles after frame k's close, while the buffer is still
    armed, so it changes nothing at once. Frame k freezes at its summary, and STATUS and
    SPY_FRAME show it until the first frame j that the request reaches is judged. That frame
    re-arms the buffer and freezes, so SPY_FRAME ends on frame j with its capture. Every other
    read is compared with the model.
    """

    SEED = 36
    COMMAND = RG.SPY_REQUEST

    def crc(self, reached):
        return (self.ERROR_AT,)

    def planned(self, numbers, reached):
        return numbers[reached]


# Responses of an arm or request after a close, each before the next close
GAP_OFFSETS = (1, 6, 12, 20)


@pyuvm.test()
class test_spy_arm_shown_at_once(SpyRuleTest):
    """STATUS shows an arm or request that finds the buffer not armed before the next close.

    The buffer starts idle after the initializer and is then frozen by a lane error, and that
    frame summarized, before each case. SPY_ARM or SPY_REQUEST is answered 1 to 20 cycles after a close, and STATUS is read at
    once, ending before the next close: it must show SPY_ARMED set and SPY_FROZEN clear, and the
    spy words must read zero. In half of the cases the frame that closed just before the command
    has a lane error, which must not freeze the buffer because that frame is judged unarmed.
    A request then freezes the first frame it reaches. Every read is compared with the model.
    """

    SEED = 37

    async def gap_read(self, label, response, next_close):
        """Read STATUS and a few spy words from the cycle after the command's response."""
        status_first = self.bench.cycle
        status = await self.bus.read_ok(self.regs.STATUS)
        self.reads.append((label, "STATUS", status_first, self.bench.cycle, status))
        status_last = self.bench.cycle

        # Read spy words only while a read still ends before the next close, since the model
        # judges the next frame at its release and the block at its summary
        for address in self.some_words()[:3]:
            if self.bench.cycle + 2 * (status_last - status_first) >= next_close:
                break
            first = self.bench.cycle
            value = await self.bus.read_ok(address)
            self.reads.append((label, address, first, self.bench.cycle, value))
        self.logger.info(f"{label}: command answered in cycle {response}, STATUS {status:#x} read in "
                         f"cycles {status_first} to {status_last}, next close {next_close}")
        assert status_last < next_close, f"{label}: the STATUS read ran into the next close"
        if (status >> 5 & 3) != 1:
            self.problems.append(f"{label}: STATUS {status:#x} in the gap after the command, want "
                                 f"SPY_ARMED set and SPY_FROZEN clear")

    async def body(self):
        self.start_rule_run()
        regs = self.regs
        await self.wait_init()
        await self.measure_write()

        # Arm the idle buffer between two closes
        await self.write(regs.SPY_TRIGGER, LANE_ERROR)
        numbers, closes, last = self.send_burst(4)
        response = await self.write_at(regs.CTRL, RG.SPY_ARM, closes[1] + 5)
        await self.gap_read("idle", response, closes[2])
        await self.bench.wait_until(last + QUIET)

        cases = [(command, offset, offset % 2 == 0) for command in (RG.SPY_ARM, RG.SPY_REQUEST)
                 for offset in GAP_OFFSETS]
        for index, (command, offset, error_before) in enumerate(cases):
            label = f"case {index + 1}"
            name = "SPY_ARM" if command == RG.SPY_ARM else "SPY_REQUEST"

            # Freeze the buffer on frame 0, then command after the close of frame 6, which comes
            # after frame 0's summary
            await self.write(regs.CTRL, RG.SPY_ARM)
            crc = (0, 6) if error_before else (0,)
            numbers, closes, last = self.send_burst(9, crc)
            assert closes[6] > self.entries[numbers[0]] + JUDGE_MARGIN, f"{label}: frame 0 not yet summarized"
            response = await self.write_at(regs.CTRL, command, closes[6] + offset)
            self.logger.info(f"{label}: {name} {offset} cycles after the close of frame {numbers[6]:#x}"
                             + (", which has a lane error" if error_before else ""))
            await self.gap_read(label, response, closes[7])

            # Read the state well after the frames closed before the command
            await self.bench.wait_until(last + QUIET)
            planned = numbers[7] if command == RG.SPY_REQUEST else None
            await self.look(f"{label} at the end", self.some_words(), planned=planned)
            if command == RG.SPY_ARM:
                await self.write(regs.CTRL, RG.SPY_REQUEST)
                numbers, _, last = self.send_burst(2)
                await self.bench.wait_until(last + QUIET)
                await self.look(f"{label} after a request", self.some_words(), planned=numbers[0])

        self.check_reads()
        self.finish()
