"""Third window beside a queued one."""

import numpy as np
import pyuvm

from fsymodel import params as P

from flows import LEAD, check_lane_counters, check_sector_counters
from lane_stim import PERIOD, Schedule, random_hits
from queue_watch import FIRST, QueuedWindowTest, model_queued

BUILDS = ["small"]

SKEWED_GROUP = (3, 4, 5)
# A lane frame of the small build is 14 beats, so a lane that hunts at an opening can complete
# 14 cycles later


def skewed_group_plan(test, count, skew, seed):
    """Frames at one per 32 cycles, with lanes 3 to 5 sending each frame `skew` cycles late."""
    rng = np.random.default_rng(seed)
    plan = Schedule(test.build)
    offsets = [skew if lane in SKEWED_GROUP else 0 for lane in range(P.LANES)]
    start = test.bench.cycle + LEAD
    for index in range(count):
        plan.add_frame(FIRST + index, random_hits(rng, test.build, tracks=(1, 3)),
                       start + index * PERIOD, offsets)
    return plan


@pyuvm.test()
class test_queued_third_window(QueuedWindowTest):
    """Lanes 3 to 5 send every frame 14 cycles behind lanes 0 to 2, with LANE_TIMEOUT 8.

    Each lane unlocks 8 cycles after its trailer, so each half of a frame opens and closes a
    window of its own and windows close 14 and 18 cycles apart. Releases keep to the 24-cycle
    floor, so from the fourth window on each window closes before the previous frame leaves and
    is queued. Frame 403's first half completes while frame 402's second half is queued, so it
    waits in its lanes until the hand-over and shares one window with the second half. The
    aligner's closes and hand-overs, the records and the counters must match the model.
    """

    LANE_TIMEOUT = 8

    async def body(self):
        plan = skewed_group_plan(self, 12, 14, seed=41)
        self.logger.info("lanes 3 to 5 send 14 cycles behind lanes 0 to 2, LANE_TIMEOUT 8")
        expected, queued, _ = await self.run_plan(plan)
        assert model_queued(expected), "the model queues no window"
        assert queued, "the aligner queues no window"
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)
