"""Lane completing again while queued."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import stream as S

from flows import LEAD, check_lane_counters, check_sector_counters
from lane_stim import PERIOD, Schedule, random_hits
from queue_watch import FIRST, QueuedWindowTest

BUILDS = ["small"]

# Send lane 2 a whole small-build lane frame behind the others, so that it is not locked when their
# window opens and its completion misses that window
AGAIN_LANE = 2
OFFSETS = (0, 0, 14, 1, 0, 2)
TAKEN_CODES = (R.LANE_OK, R.LANE_CRC, R.LANE_MISALIGNED, R.LANE_SKEWED)


def split_plan(test, count, seed):
    """Frames at one per 32 cycles with the lane offsets of OFFSETS."""
    rng = np.random.default_rng(seed)
    plan = Schedule(test.build)
    start = test.bench.cycle + LEAD
    for index in range(count):
        plan.add_frame(FIRST + index, random_hits(rng, test.build, tracks=(1, 3)),
                       start + index * PERIOD, list(OFFSETS))
    return plan


def lanes_again(frames, plan, dropped=None):
    """(lane, trailer, close, hand-over) of each lane that completes between a queued close and its hand-over.

    The lane frame `dropped` is left out, since its header overruns and its trailer completes nothing.
    """
    trailers = [sorted(f[lane].trailer_cycle for f in plan.frames
                       if not f[lane].silent and f[lane] is not dropped)
                for lane in range(P.LANES)]
    found = []
    for released, _, _ in frames:
        if released.handover <= released.close:
            continue
        for lane, code in enumerate(released.lane_code):
            later = [t for t in trailers[lane] if t > released.close]
            if code in TAKEN_CODES and later and later[0] <= released.handover:
                found.append((lane, later[0], released.close, released.handover))
    return found


class LaneAgainTest(QueuedWindowTest):
    """Lane 2 sends 14 cycles behind the others, with LANE_TIMEOUT 8.

    Each group of lanes closes a window of its own, releases keep to the 24-cycle floor, and
    a window that takes lane 2's skewed completion is queued until one cycle after lane 2's
    next trailer. HEADER_DELAY, when set, moves lane 2's next frame so that its header comes
    that many cycles after the hand-over.
    """

    LANE_TIMEOUT = 8
    HEADER_DELAY = None
    OVERRUN = False
    CASES = None

    def planned_case(self, plan):
        """The first lane-again case of the model on the plan."""
        frames, _ = S.run_lanes(plan.lanes(), self.build, F.Tables(self.build), P.default_config(),
                                self.LANE_TIMEOUT)
        cases = lanes_again(frames, plan)
        assert cases, "the model finds no lane that completes again while queued"
        return cases[0]

    def move_header(self, plan, case):
        """Send the lane's frame after `case` with its header HEADER_DELAY cycles after the hand-over."""
        lane, trailer, _, handover = case
        following = next(f[lane] for f in plan.frames if f[lane].cycles[0] > trailer)
        following.shift(handover + self.HEADER_DELAY - following.cycles[0])
        self.logger.info(f"lane {lane} sends the header of frame {following.number} in cycle "
                         f"{following.cycles[0]}, {self.HEADER_DELAY} after the hand-over")
        return following

    def check_case(self, counters):
        """Check the model's counters of lane 2."""

    async def body(self):
        plan = split_plan(self, 14, seed=43)
        case = self.planned_case(plan)
        moved = self.move_header(plan, case) if self.HEADER_DELAY is not None else None
        expected, queued, start = await self.run_plan(plan)

        # Log every lane-again case of the run
        cases = lanes_again(expected.frames, plan, moved if self.OVERRUN else None)
        for lane, trailer, close, handover in cases:
            self.logger.info(f"lane {lane} completes in cycle {trailer - start}, its completion waits in "
                             f"the window closed in cycle {close - start} until cycle {handover - start}")
        assert case in cases, f"the planned case {case} is gone"
        assert self.CASES is None or len(cases) == self.CASES, f"{len(cases)} cases, planned {self.CASES}"
        assert queued, "the aligner queues no window"
        self.check_case(expected.stats["lanes"][AGAIN_LANE])
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_queued_lane_completes_again(LaneAgainTest):
    """Lane 2 completes one cycle before its queued completion is handed over, three times."""

    CASES = 3

    def check_case(self, counters):
        assert not counters["overrun"] and not counters["cadence"], f"lane {AGAIN_LANE} counts {counters}"


@pyuvm.test()
class test_queued_header_at_handover_overrun(LaneAgainTest):
    """Lane 2's next header in the hand-over cycle finds two completions and is an overrun."""

    HEADER_DELAY = 0
    OVERRUN = True

    def check_case(self, counters):
        assert counters["overrun"] == 1, f"lane {AGAIN_LANE} counts {counters}"


@pyuvm.test()
class test_queued_header_after_handover(LaneAgainTest):
    """Lane 2's next header one cycle after the hand-over finds one completion and starts a frame.

    Its trailer then comes 15 cycles after the previous one, which counts a cadence error.
    """

    HEADER_DELAY = 1

    def check_case(self, counters):
        assert not counters["overrun"] and counters["cadence"] == 1, f"lane {AGAIN_LANE} counts {counters}"
