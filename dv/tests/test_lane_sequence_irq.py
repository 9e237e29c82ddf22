"""Lane sequence interrupt of a completion discarded as late."""

import pyuvm

from fsymodel import records as R
from fsymodel import stream as S

import fsy_regs as RG
import share_ports as SP
from lane_stim import random_hits

BUILDS = ["large", "small"]

FIRST = 2000
LEAD = 24
LATE_START = 12
IRQ_SEQUENCE = 1 << 9
IRQ_ALL = 0x1FFF
# The cause must be set long before the frame's summary is formed, so it is cleared this many
# cycles after it rose
CLEAR_AFTER = 6


class IrqWatch:
    """Cycles in which irq_o rises, sampled at the port every cycle."""

    def __init__(self, bench):
        self.port = bench.dut.irq_o
        self.level = 0
        self.rises = []
        bench.on_cycle.append(self)

    def __call__(self, cycle):
        level = int(self.port.value)
        if level and not self.level:
            self.rises.append(cycle)
        self.level = level

    def rise_after(self, cycle):
        return next((rise for rise in self.rises if rise > cycle), None)


class SequenceIrqTest(SP.ShareTest):
    """Lane LANE sends frame n + 2 in place of n + 1, 12 cycles behind the other lanes.

    IRQ_ENABLE holds cause 9 alone. Frame n goes on all six lanes and IRQ_STATUS is cleared.
    Frame n + 1 closes with the lane LATE, so its completion is discarded as late, and its
    sequence error must still set cause 9 and raise irq_o. Then frame n + 2 on all six lanes
    gives the lane a sequence error on a completion that its window takes. Cause 9 is cleared
    a few cycles after irq_o rises, and the frame's summary, whose lane_seq is set, must not
    set it again. irq_o must rise the same number of cycles after both counted errors.
    """

    LANE = 0
    SEED = 83

    def sequence_events(self, expected):
        return [cycle for cycle, lane, name in expected.stats["events"]
                if lane == self.LANE and name == "sequence"]

    async def clear_irq(self, bits):
        cycle = await self.write_ok(self.regs.IRQ_STATUS, bits)
        self.logger.info(f"IRQ_STATUS {bits:#x} written, answered in cycle {cycle}")
        return cycle

    async def send(self, hits, edit=None):
        start = self.bench.cycle + LEAD
        numbers, last = self.run.send([hits], start=start, edit=edit)
        await self.bench.wait_until(last + 1)
        return numbers[0], start

    async def body(self):
        lane = self.LANE
        self.start_share()
        watch = IrqWatch(self.bench)
        await self.write_ok(self.regs.IRQ_ENABLE, IRQ_SEQUENCE)
        self.run.number = FIRST
        hits = [random_hits(self.rng, self.build, tracks=(1, 3)) for _ in range(3)]

        # Send frame n on all lanes and clear every cause
        await self.send(hits[0])
        await self.drain()
        cleared = await self.clear_irq(IRQ_ALL)
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        assert irq == 0 and not int(self.bench.dut.irq_o.value), f"IRQ_STATUS {irq:#x} after the clear"

        # Send frame n + 1 with the lane late and out of sequence
        def late_lane(plan):
            frame = plan.frames[0][lane]
            frame.renumber(FIRST + 2)
            frame.shift(LATE_START)

        number, start = await self.send(hits[1], edit=late_lane)
        self.logger.info(f"frame {number} from cycle {start}, lane {lane} sends frame {FIRST + 2} "
                         f"{LATE_START} cycles later")
        await self.drain()
        expected = self.expect()
        late = next(r for r, _, _ in expected.frames if r.frame == number)
        counted = self.sequence_events(expected)
        self.logger.info(f"model: frame {number} closes in cycle {late.close}, codes {late.lane_code}, "
                         f"lane {lane} sequence errors counted in cycles {counted}")
        assert late.lane_code[lane] == R.LANE_LATE, f"the model gives lane {lane} code {late.lane_code[lane]}"
        assert len(counted) == 1 and counted[0] > late.close, \
            f"the model counts lane {lane}'s sequence errors in {counted}, close in {late.close}"
        assert not late.lane_seq[lane], "the model sets lane_seq for the discarded completion"
        rise = watch.rise_after(cleared)
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        self.logger.info(f"irq_o rose in cycle {rise}, IRQ_STATUS {irq:#x}")
        assert irq & IRQ_SEQUENCE and int(self.bench.dut.irq_o.value), \
            f"IRQ_STATUS {irq:#x}, irq_o {int(self.bench.dut.irq_o.value)} after the late completion"
        late_delay = rise - counted[0]

        # Send frame n + 2 on all lanes, which repeats the lane's number
        cleared = await self.clear_irq(IRQ_ALL)
        number, start = await self.send(hits[2])
        taken = max(self.run.lanes[lane])[0]
        await self.bench.wait_until(taken + late_delay + CLEAR_AFTER)
        rise = watch.rise_after(cleared)
        assert rise is not None, f"irq_o did not rise within {late_delay + CLEAR_AFTER} cycles of " \
                                 f"lane {lane}'s completion in cycle {taken}"
        cleared = await self.clear_irq(IRQ_SEQUENCE)
        await self.drain()
        expected = self.expect()
        frame = next(r for r, _, _ in expected.frames if r.frame == number)
        counted = self.sequence_events(expected)
        self.logger.info(f"model: frame {number} closes in cycle {frame.close}, released in "
                         f"{frame.release}, lane_seq {frame.lane_seq}, lane {lane} sequence errors "
                         f"counted in cycles {counted}; irq_o rose in cycle {rise}")
        assert frame.lane_seq[lane] and counted[-1] == taken, \
            f"the model counts lane {lane}'s sequence errors in {counted}"
        assert cleared < S.entry_cycle(frame.anchor, R.packet_beats(0)), \
            f"cause 9 cleared in cycle {cleared}, after frame {number}'s summary"
        taken_delay = rise - taken
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        assert not irq & IRQ_SEQUENCE and not int(self.bench.dut.irq_o.value), \
            f"IRQ_STATUS {irq:#x} after frame {number}'s summary, cause 9 cleared in cycle {cleared}"

        # Compare the delays from the count to irq_o
        self.logger.info(f"irq_o rises {late_delay} cycles after the late completion's sequence "
                         f"error and {taken_delay} after the taken one's")
        assert late_delay == taken_delay, \
            f"irq_o rises {late_delay} cycles after a late completion's sequence error, " \
            f"{taken_delay} after a taken one's"
        await self.check()


@pyuvm.test()
class test_sequence_irq_late_lane0(SequenceIrqTest):
    LANE = 0


@pyuvm.test()
class test_sequence_irq_late_lane1(SequenceIrqTest):
    LANE = 1


@pyuvm.test()
class test_sequence_irq_late_lane2(SequenceIrqTest):
    LANE = 2


@pyuvm.test()
class test_sequence_irq_late_lane3(SequenceIrqTest):
    LANE = 3


@pyuvm.test()
class test_sequence_irq_late_lane4(SequenceIrqTest):
    LANE = 4


@pyuvm.test()
class test_sequence_irq_late_lane5(SequenceIrqTest):
    LANE = 5
