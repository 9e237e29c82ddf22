"""Queue of the aligner seen at its ports and by the model."""

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import stream as S

from flows import check, drive
from fsy_env import FsyTest

FIRST = 400


class AlignerWatch:
    """Cycles of the aligner's close and hand-over pulses, sampled at its ports."""

    def __init__(self, bench):
        self.aligner = bench.dut.u_aligner
        self.closes = []
        self.handovers = []

    def __call__(self, cycle):
        if int(self.aligner.close_o.value):
            self.closes.append(cycle)
        if int(self.aligner.handover_o.value):
            self.handovers.append(cycle)

    def queued(self):
        """(close, hand-over) of every close that was not handed over in its own cycle."""
        waits = []
        pending = list(self.handovers)
        for close in self.closes:
            handover = next(h for h in pending if h >= close)
            pending.remove(handover)
            if handover != close:
                waits.append((close, handover))
        return waits


def model_queued(expected):
    """(previous frame, queued frame) of every window that the model hands over after its close.

    The previous frame is None when no frame was released before, as for a window queued behind
    a discarded one.
    """
    released = [r for r, _, _ in expected.frames]
    return [(before, after) for before, after in zip([None] + released, released)
            if after.handover > after.close]


class QueuedWindowTest(FsyTest):
    """Drive a plan with one LANE_TIMEOUT, log both views of the queue and compare with the model."""

    LANE_TIMEOUT = 32

    async def run_plan(self, plan):
        """Drive the plan; return the model's run, the queued closes seen at the aligner and the start."""
        regs = self.bus.load_regs()
        await self.bus.write_ok(regs.LANE_TIMEOUT, self.LANE_TIMEOUT)
        watch = AlignerWatch(self.bench)
        self.bench.on_cycle.append(watch)
        lanes = await drive(self, plan)
        self.bench.on_cycle.remove(watch)
        start = min(c for items in lanes for c, _ in items)

        # Place the aligner's pulses on the model's cycles by the last close, because the model lists
        # released frames only and a discarded window may close first
        model = S.run_lanes(lanes, self.build, F.Tables(self.build), P.default_config(), self.LANE_TIMEOUT)[0]
        offset = watch.closes[-1] - model[-1][0].close
        queued = [(close - offset, handover - offset) for close, handover in watch.queued()]

        # Log the queue as the model and the aligner see it
        try:
            expected, _ = check(self, lanes, timeout=self.LANE_TIMEOUT)
        finally:
            self.logger.info(f"aligner: {len(queued)} closes queued, (close, hand-over) from the first "
                             f"beat {self.relative(queued, start)}, pulses {offset} cycles behind the model")
        for before, after in model_queued(expected):
            behind = "a discarded window" if before is None else \
                f"frame {before.frame:#x} leaving in cycle {before.release - start}"
            self.logger.info(f"model: frame {after.frame:#x} closes in cycle {after.close - start} behind "
                             f"{behind}, hand-over in cycle {after.handover - start}")
        for released, status, _ in expected.frames:
            self.logger.info(f"frame {status.frame:#x}: close {released.close - start}, release "
                             f"{released.release - start}, anchor {released.anchor - start}, "
                             f"codes {status.lane_code}")

        # Compare the queue with the model's hand-overs
        planned = [(after.close, after.handover) for _, after in model_queued(expected)]
        assert queued == planned, (f"aligner queue {self.relative(queued, start)}, model "
                                   f"{self.relative(planned, start)}")
        return expected, queued, start

    @staticmethod
    def relative(pairs, start):
        return [(close - start, handover - start) for close, handover in pairs]
