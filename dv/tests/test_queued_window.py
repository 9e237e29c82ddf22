"""Queued windows in the aligner."""

import os

import numpy as np
import pyuvm

from fsymodel import stream as S
from fsymodel import params as P

from flows import LEAD, check_lane_counters, check_sector_counters
from lane_stim import PERIOD, Schedule, random_hits
from queue_watch import FIRST, QueuedWindowTest

BUILDS = ["large", "small"]
BUILD = os.environ.get("FSY_BUILD", "large")

STALL_LAST_BEAT = 8


def timeout_plan(test, count, group, header_after_close, seed):
    """Lanes 2 to 5 stall in frame `group` and time out, lanes 0 and 1 run ahead.

    Lanes 0 and 1 end frame `group` + 1 26 cycles after `group` and hold both until lanes 2 to 5
    time out, which closes `group` and then `group` + 1 in the next cycle, behind the frame in
    flight. Lanes 2 to 5 skip `group` + 1. Every lane starts `group` + 2 `header_after_close`
    cycles after the planned close, because a header while lanes 0 and 1 hold two completions
    would overrun. Return the plan and the planned close.
    """
    rng = np.random.default_rng(seed)
    plan = Schedule(test.build)
    start = test.bench.cycle + LEAD
    for index in range(count):
        plan.add_frame(FIRST + index, random_hits(rng, test.build, tracks=(1, 3)), start + index * PERIOD)
    frames = plan.frames
    anchor = frames[group][0].trailer_cycle
    last_beat = anchor + max(STALL_LAST_BEAT, S.CADENCE_MIN + 2 - test.LANE_TIMEOUT)
    close = last_beat + test.LANE_TIMEOUT

    # Spread a few beats of the group's frame on lanes 2 to 5 up to their last beat
    for lane in range(2, P.LANES):
        cut = frames[group][lane]
        first = cut.cycles[0]
        keep = 2 + (last_beat - first) // (test.LANE_TIMEOUT - 1)
        cut.truncate(keep)
        cut.cycles = [first + index * (last_beat - first) // (keep - 1) for index in range(keep)]
        frames[group + 1][lane].silence()

    # Send the next frame on lanes 0 and 1 at the cadence limit
    for lane in (0, 1):
        ahead = frames[group + 1][lane]
        ahead.shift(anchor + S.CADENCE_MIN - ahead.trailer_cycle)

    # Start the frame after at once behind the close
    move = close + header_after_close - frames[group + 2][0].cycles[0]
    for index in range(group + 2, count):
        for lane_frame in frames[index]:
            lane_frame.shift(move)
    return plan, close


class TimeoutQueueTest(QueuedWindowTest):
    """A window queued after lanes time out, with the next completions as early as allowed."""

    GROUP = 4
    HEADER_AFTER_CLOSE = 2

    def edit(self, plan):
        """Add errors to the plan."""

    def check_header(self, frames, expected, window, handover, start):
        """Check the first header after the close against the queued window."""

    async def body(self):
        group = self.GROUP
        plan, close = timeout_plan(self, 10, group, self.HEADER_AFTER_CLOSE, seed=42 + self.LANE_TIMEOUT)
        self.edit(plan)
        frames = plan.frames
        again = frames[group + 2][0].trailer_cycle
        self.logger.info(f"LANE_TIMEOUT {self.LANE_TIMEOUT}: lanes 0 and 1 end frame {FIRST + group + 1} "
                         f"in cycle {frames[group + 1][0].trailer_cycle} and frame {FIRST + group + 2} "
                         f"in cycle {again}, close of frame {FIRST + group} planned in cycle {close}")
        expected, queued, start = await self.run_plan(plan)

        # Find the hand-over of the window after the time-outs
        assert queued, "the aligner queues no window"
        window = next(r for r, _, _ in expected.frames if r.frame == FIRST + group + 1)
        handover = next(h for c, h in queued if c == window.close)
        self.logger.info(f"frame {window.frame:#x} closes in cycle {window.close - start} and is handed over "
                         f"in cycle {handover - start}, lane 0 ends frame {FIRST + group + 2} in cycle "
                         f"{again - start}, {again - handover} cycles after the hand-over")
        assert again > handover, "lane 0 completes again before the hand-over"
        self.check_header(frames, expected, window, handover, start)
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_queued_after_timeout(TimeoutQueueTest):
    """LANE_TIMEOUT 40, the longest hold of the queued window's completions."""

    LANE_TIMEOUT = 40


@pyuvm.test()
class test_queued_after_timeout_crc(TimeoutQueueTest):
    """LANE_TIMEOUT 16, lane 1's early frame with a CRC error, so lane 1 hunts until the next one."""

    LANE_TIMEOUT = 16

    def edit(self, plan):
        plan.frames[self.GROUP + 1][1].bad_crc()


@pyuvm.test()
class test_queued_after_discard(TimeoutQueueTest):
    """The first window after reset holds only CRC errors and the next one closes a cycle later.

    Lanes 0 and 1 end the first frame with a CRC error and the second one 26 cycles later, and
    lanes 2 to 5 time out in the first frame. The first window takes the two CRC completions and,
    with no expected number, releases nothing, and the second window closes in the next cycle on
    the two good ones. The second window waits for the discard, so it is queued and handed over
    5 cycles after the first window's hand-over, 4 cycles after its own close, and released then.
    """

    GROUP = 0
    LANE_TIMEOUT = 16

    def edit(self, plan):
        for lane in (0, 1):
            plan.frames[self.GROUP][lane].bad_crc()

    async def body(self):
        plan, close = timeout_plan(self, 6, self.GROUP, self.HEADER_AFTER_CLOSE, seed=61)
        self.edit(plan)
        self.logger.info(f"LANE_TIMEOUT {self.LANE_TIMEOUT}: frame {FIRST} ends with CRC errors on lanes 0 and 1, "
                         f"frame {FIRST + 1} ends on them in cycle {plan.frames[1][0].trailer_cycle}, time-out "
                         f"close planned in cycle {close}")
        expected, queued, start = await self.run_plan(plan)
        discarded = expected.stats["sector"]["discarded"]
        assert discarded == 1, f"{discarded} windows discarded"

        # Check the hand-over against the discarded window's, one cycle before the close
        first = expected.frames[0][0]
        want = [(first.close, first.close - 1 + S.HANDOVER_DELAY)]
        self.logger.info(f"frame {first.frame:#x} closes in cycle {first.close - start}, is handed over "
                         f"in {first.handover - start} and released in {first.release - start}")
        assert queued == want, f"the aligner queues {self.relative(queued, start)}, the rule gives " \
                               f"{self.relative(want, start)}"
        assert first.release == first.handover, "the frame is not released at its hand-over"
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_queued_header_at_handover(TimeoutQueueTest):
    """LANE_TIMEOUT 24, every lane's next header in the cycle of the queued window's hand-over.

    Lanes 0 and 1 still count their queued completion there, which is one, so the header starts
    a frame and no lane overruns.
    """

    LANE_TIMEOUT = 24
    HEADER_AFTER_CLOSE = S.HANDOVER_DELAY

    def check_header(self, frames, expected, window, handover, start):
        header = frames[self.GROUP + 2][0].cycles[0]
        self.logger.info(f"lanes 0 and 1 send the header of frame {FIRST + self.GROUP + 2} in cycle "
                         f"{header - start}, the hand-over is in cycle {handover - start}")
        assert header == handover, f"header in cycle {header - start}, hand-over in {handover - start}"
        overruns = [lane["overrun"] for lane in expected.stats["lanes"]]
        assert not any(overruns), f"the model counts overruns {overruns}"


@pyuvm.test()
class test_queued_header_at_queued_close(TimeoutQueueTest):
    """LANE_TIMEOUT 32, lanes 0 and 1 send their next header in the cycle in which the queued window closes.

    This is the earliest header that no overrun stops, since the header is judged before the
    close of its cycle and counts the one completion that the close queues. Lane 0 then completes
    again 9 cycles after the hand-over on the small build and 21 on the large build. Lanes 2 to 5
    start one cycle later, because their headers in that cycle would keep the window from opening.
    """

    LANE_TIMEOUT = 32

    def edit(self, plan):
        for lane in (0, 1):
            plan.frames[self.GROUP + 2][lane].shift(-1)

    def check_header(self, frames, expected, window, handover, start):
        header = frames[self.GROUP + 2][0].cycles[0]
        self.logger.info(f"lanes 0 and 1 send the header of frame {FIRST + self.GROUP + 2} in cycle "
                         f"{header - start}, the queued window closes in cycle {window.close - start}")
        assert header == window.close, f"header in cycle {header - start}, close in {window.close - start}"
        overruns = [lane["overrun"] for lane in expected.stats["lanes"]]
        assert not any(overruns), f"the model counts overruns {overruns}"
