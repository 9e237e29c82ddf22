"""Lane errors, skew, loss and numbering at the top level."""

import os

import numpy as np
import pyuvm

from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import stream as S

import coverage_points as CV
import fsy_regs as RG

from flows import (LEAD, check, check_lane_counters, check_sector_counters, drive, irq_causes, plan_frames,
                   statuses)
from fsy_env import FsyTest
from lane_stim import PERIOD, Schedule, random_hits

BUILDS = ["large", "small"]
BUILD = os.environ.get("FSY_BUILD", "large")
LARGE_ONLY = BUILD != "large"
RECOVERY = 4


def codes(expected):
    return [status.lane_code for status in statuses(expected)]


def frame_index(expected, number):
    for index, status in enumerate(statuses(expected)):
        if status.frame == number:
            return index
    raise AssertionError(f"frame {number:#x} was not released by the model")


def recovered_within(test, expected, number, lane, frames=RECOVERY):
    """The lane is OK again within `frames` frames after frame `number`, and stays OK."""
    index = frame_index(expected, number)
    later = codes(expected)[index + 1:]
    ok_from = next((i for i, c in enumerate(later) if all(
        code == R.LANE_OK for code in c[lane:lane + 1])), None)
    assert ok_from is not None and ok_from < frames, \
        f"lane {lane} not OK within {frames} frames after {number:#x}: {later[:frames + 1]}"
    assert all(c[lane] == R.LANE_OK for c in later[ok_from:]), f"lane {lane} lost again: {later}"
    test.logger.info(f"lane {lane} OK again {ok_from + 1} frames after frame {number:#x}")


@pyuvm.test(skip=LARGE_ONLY)
class test_crc_error_trailer(FsyTest):
    async def body(self):
        plan = plan_frames(self, 16, first_number=100, seed=11)
        plan.frames[5][3].bad_crc()
        plan.frames[8][0].corrupt(7, 33)
        plan.frames[11][2].lane_id(3)
        expected, _ = check(self, await drive(self, plan))
        assert codes(expected)[5] == [0, 0, 0, R.LANE_CRC, 0, 0], codes(expected)[5]
        assert codes(expected)[8][0] == R.LANE_CRC
        assert codes(expected)[11][2] == R.LANE_CRC, codes(expected)[11]
        recovered_within(self, expected, 105, 3)
        recovered_within(self, expected, 108, 0)
        recovered_within(self, expected, 111, 2)
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


class OneFrameOff(FsyTest):
    OFFSET = -1

    async def body(self):
        plan = plan_frames(self, 14, first_number=500, seed=12)
        for index in range(5, 8):
            plan.frames[index][2].renumber(500 + index + self.OFFSET)
        expected, _ = check(self, await drive(self, plan))
        for index in range(5, 8):
            status = statuses(expected)[index]
            assert status.frame == 500 + index, status
            assert status.lane_code[2] == R.LANE_MISALIGNED, status
        recovered_within(self, expected, 507, 2)
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_lane_one_frame_late(OneFrameOff):
    OFFSET = -1


@pyuvm.test(skip=LARGE_ONLY)
class test_lane_one_frame_early(OneFrameOff):
    OFFSET = 1


@pyuvm.test(skip=LARGE_ONLY)
class test_skew_8_and_9(FsyTest):
    async def body(self):
        plan = plan_frames(self, 16, first_number=40, seed=13, period=40)
        plan.frames[3][4].shift(8)
        plan.frames[6][4].shift(9)
        plan.frames[9][1].shift(-8)
        plan.frames[12][1].shift(-9)
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        assert found[3] == [0] * 6, found[3]
        assert found[6][4] == R.LANE_LATE, found[6]
        assert found[9] == [0] * 6, found[9]
        assert found[12][1] == R.LANE_SKEWED, found[12]
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_lane_loss_and_return(FsyTest):
    async def body(self):
        plan = plan_frames(self, 16, first_number=7, seed=14)
        plan.frames[4][1].truncate(10)
        for index in range(5, 8):
            plan.frames[index][1].silence()
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        assert found[4][1] == R.LANE_LATE, found[4]
        assert found[5][1] == R.LANE_TIMEOUT, found[5]
        assert all(c[1] != R.LANE_OK for c in found[5:8]), found[5:8]
        recovered_within(self, expected, 7 + 7, 1)
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_timeout_close_keeps_latency(FsyTest):
    async def body(self):
        plan = plan_frames(self, 12, first_number=1000, seed=15)
        plan.frames[5][5].shift(5)
        plan.frames[6][5].silence()
        expected, packets = check(self, await drive(self, plan))
        released = [r for r, _, _ in expected.frames]
        assert released[6].close - released[6].anchor == 5, \
            f"the model closes frame 6 at {released[6].close}, anchor {released[6].anchor}"
        assert not released[6].late and not released[7].late
        await check_sector_counters(self, expected)


# A lane drifts early by at most 6 cycles a frame, because its frames keep their 26-cycle cadence
EARLY_STEPS = [0, 3, 6, 9, 12, 15, 18, 21, 24, 27, 30, 31, 31, 31, 31, 31, 25, 19, 13, 9, 9, 9]


@pyuvm.test()
class test_early_lane(FsyTest):
    async def body(self):
        plan = plan_frames(self, len(EARLY_STEPS), first_number=300, seed=16)
        for lane_frame_set, early in zip(plan.frames, EARLY_STEPS):
            lane_frame_set[0].shift(-early)
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        for index, (frame_codes, early) in enumerate(zip(found, EARLY_STEPS)):
            want = R.LANE_SKEWED if early > 8 else R.LANE_OK
            assert frame_codes == [want] + [R.LANE_OK] * 5, (index, early, frame_codes)
        self.logger.info(f"lane 0 early by {EARLY_STEPS}: codes {[c[0] for c in found]}")
        await check_lane_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_hunting_lane_no_latency(FsyTest):
    async def body(self):
        plan = plan_frames(self, 12, first_number=60, seed=17)
        for lane_frame_set in plan.frames:
            lf = lane_frame_set[2]
            lf.beats[0] &= ~(0xFFFF << 48)
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        assert all(c[2] == R.LANE_ABSENT for c in found), found
        assert not any(r.late for r, _, _ in expected.frames)


@pyuvm.test(skip=LARGE_ONLY)
class test_three_three_split(FsyTest):
    async def body(self):
        plan = plan_frames(self, 12, first_number=900, seed=18)
        for lane in (3, 4, 5):
            plan.frames[4][lane].renumber(950)
        for lane in (0, 1, 2):
            plan.frames[7][lane].renumber(1100)
        for lane in (3, 4, 5):
            plan.frames[7][lane].renumber(1200)
        for index in range(8, 12):
            for lane_frame in plan.frames[index]:
                lane_frame.renumber(1100 + index - 7)
        expected, _ = check(self, await drive(self, plan))
        found = statuses(expected)
        assert found[4].frame == 904 and found[4].lane_code == [0, 0, 0, 5, 5, 5], found[4]
        assert found[7].frame == 1100 and found[7].lane_code == [0, 0, 0, 5, 5, 5], found[7]
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


# A large lane frame is 26 beats long, so trailers 25 cycles apart exist only on the small build
@pyuvm.test(skip=BUILD != "small")
class test_cadence_violation(FsyTest):
    async def body(self):
        plan = plan_frames(self, 10, first_number=20, seed=19)
        for lane_frame in plan.frames[5]:
            lane_frame.shift(-7)
        expected, _ = check(self, await drive(self, plan))
        assert all(s["cadence"] == 1 for s in expected.stats["lanes"]), expected.stats["lanes"]
        assert codes(expected)[5] == [0] * 6
        await check_lane_counters(self, expected)
        irq = await self.bus.read_ok(self.bus.load_regs().IRQ_STATUS)
        CV.sample_irq(irq)
        assert irq & 1 << 10, f"IRQ_STATUS {irq:#x} lacks the cadence cause"


@pyuvm.test(skip=LARGE_ONLY)
class test_four_lanes_lost(FsyTest):
    async def body(self):
        plan = plan_frames(self, 12, first_number=70, seed=20)
        for lane in range(4):
            plan.frames[5][lane].truncate(1)
            for index in range(6, 12):
                plan.frames[index][lane].shift(2)
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        assert found[5] == [R.LANE_TIMEOUT] * 4 + [0, 0], found[5]
        assert found[6] == [0] * 6 and found[7] == [0] * 6, found[6:8]
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_all_lanes_crc(FsyTest):
    async def body(self):
        plan = plan_frames(self, 10, first_number=5000, seed=21)
        for lane_frame in plan.frames[4]:
            lane_frame.bad_crc()
        expected, _ = check(self, await drive(self, plan))
        status = statuses(expected)[4]
        assert status.frame == 5004 and status.lane_code == [R.LANE_CRC] * 6, status
        await check_sector_counters(self, expected)


@pyuvm.test(skip=LARGE_ONLY)
class test_number_wrap(FsyTest):
    async def body(self):
        plan = plan_frames(self, 10, first_number=0xFFFFFFFA, seed=22)
        for index in range(5, 10):
            for lane_frame in plan.frames[index]:
                lane_frame.renumber(0xFFFFFFFA + index + 4)
        expected, packets = check(self, await drive(self, plan))
        gaps = [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_GAP_INPUT]
        assert len(gaps) == 1 and R.unpack_gap(gaps[0][0].data) == (0xFFFFFFFF, 0x2), \
            [hex(p[0].data) for p in gaps]
        assert not any(s.restart for s in statuses(expected))
        await check_sector_counters(self, expected)


# Overrun case: the stalled lanes time out 30 cycles after the ahead lane's first trailer
OVERRUN_TIMEOUT = 20
OVERRUN_AT = 4
STALL_STEP = 12


class OverrunScenario(FsyTest):
    """Lane 0 runs two frames ahead while lanes 1 to 5 stall inside frame 4."""

    async def overrun_plan(self, lanes_send_frame_6=False):
        """Return the plan and the cycle of lane 0's overrunning header.

        With `lanes_send_frame_6` lanes 1 to 5 send frame 6 on time instead of staying silent.
        """
        regs = self.bus.load_regs()
        await self.bus.write_ok(regs.LANE_TIMEOUT, OVERRUN_TIMEOUT)
        plan = plan_frames(self, 10, first_number=700, seed=23)
        frames = plan.frames
        first = frames[OVERRUN_AT][0].trailer_cycle
        second = first + S.CADENCE_MIN
        timeout_at = second + 4

        # Send frames 5 and 6 on lane 0 right behind frame 4
        frames[OVERRUN_AT + 1][0].shift(second - frames[OVERRUN_AT + 1][0].trailer_cycle)
        frames[OVERRUN_AT + 2][0].shift(second + 1 - frames[OVERRUN_AT + 2][0].cycles[0])

        # Stall lanes 1 to 5 inside frame 4 until they time out
        last = timeout_at - OVERRUN_TIMEOUT
        for lane in range(1, len(frames[0])):
            lane_frame = frames[OVERRUN_AT][lane]
            start = lane_frame.cycles[0]
            count = -(-(last - start) // STALL_STEP)
            lane_frame.cycles = [start + (i * (last - start)) // count
                                 for i in range(len(lane_frame.cycles))]
            lane_frame.truncate(1 + count)
            frames[OVERRUN_AT + 1][lane].silence()
            if not lanes_send_frame_6:
                frames[OVERRUN_AT + 2][lane].silence()
        self.logger.info(f"lane 0 trailers in cycles {first} and {second}, overrunning header in "
                         f"cycle {second + 1}, lanes 1 to 5 time out in cycle {timeout_at}")
        return plan, second + 1

    async def check_overrun_counters(self, expected):
        regs = self.bus.load_regs()
        assert [s["overrun"] for s in expected.stats["lanes"]] == [1, 0, 0, 0, 0, 0]
        counter = RG.LANE_INDEX[RG.LANE_COUNTER_NAMES.index("OVERRUN")]
        overruns = await self.bus.read_ok(regs.lane_counter(0, counter))
        self.logger.info(f"lane 0 overrun counter {overruns}")
        assert overruns == 1, f"lane 0 counts {overruns} overruns"
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_overrun(OverrunScenario):
    """A lane that runs two frames ahead overruns on the next good header.

    Lane 0 sends frames 4, 5 and 6 with trailers 26 cycles apart and the header of frame 6 in
    the cycle after the trailer of frame 5. Lanes 1 to 5 send the header and a few hit beats of
    frame 4 and stay silent otherwise, so they stay locked and no window opens until they time
    out (LANE_TIMEOUT 20) three cycles after that header. Lane 0 then holds two completions,
    so the header of frame 6 is an overrun: the frame is dropped, lane 0 counts one overrun and
    hunts, and it rejoins on the header of frame 7. Frames 4 and 5 come out with lane 0 OK,
    frame 7 follows an input-loss gap naming frame 6, and both early frames keep the latency.
    The OVERRUN lane code itself is never seen in a status record here, because lane 0 hands
    over a completion at every later close, so the pending code stays noted to the end.
    """

    async def body(self):
        plan, _ = await self.overrun_plan()
        expected, packets = check(self, await drive(self, plan), timeout=OVERRUN_TIMEOUT)
        found = statuses(expected)
        numbers = [status.frame for status in found]
        self.logger.info(f"released frames {numbers}, lane codes {[s.lane_code for s in found]}")
        assert numbers == [700, 701, 702, 703, 704, 705, 707, 708, 709], numbers
        assert found[4].lane_code == [R.LANE_OK] + [R.LANE_TIMEOUT] * 5, found[4]
        assert found[5].lane_code == [R.LANE_OK] + [R.LANE_ABSENT] * 5, found[5]
        assert all(code == R.LANE_OK for code in found[6].lane_code), found[6]
        assert all(found[6].lane_seq), found[6]
        released = [r for r, _, _ in expected.frames]
        assert not any(r.late for r in released), [(r.frame, r.anchor, r.release) for r in released]
        gaps = [R.unpack_gap(p[0].data) for p in packets
                if R.split_tuser(p[0].user)[0] == R.KIND_GAP_INPUT]
        assert gaps == [(706, 706)], gaps
        await self.check_overrun_counters(expected)


@pyuvm.test()
class test_pending_code_outlives_close(OverrunScenario):
    """The sector frame whose lane data an overrun lost carries the OVERRUN code.

    This is test_overrun with lanes 1 to 5 sending frame 6 on time and lane 0's frame 7
    silenced. The close of frame 5 comes after the overrun, but lane 0 hands over its frame 5
    completion there, so the pending code stays noted. At the close of frame 6 lane 0 hunts
    with no completion, so the frame reports OVERRUN for lane 0 and the close clears the code.
    Frame 7 then has lane 0 ABSENT, and lane 0 rejoins on frame 8.
    """

    async def body(self):
        plan, overrun_cycle = await self.overrun_plan(lanes_send_frame_6=True)
        plan.frames[OVERRUN_AT + 3][0].silence()
        expected, packets = check(self, await drive(self, plan), timeout=OVERRUN_TIMEOUT)
        found = statuses(expected)
        released = [r for r, _, _ in expected.frames]
        numbers = [status.frame for status in found]
        self.logger.info(f"released frames {numbers}, lane 0 codes {[s.lane_code[0] for s in found]}, "
                         f"closes {[r.close for r in released]}")
        assert numbers == list(range(700, 710)), numbers
        assert released[5].close > overrun_cycle, \
            f"frame 705 closes in cycle {released[5].close}, before the overrun in {overrun_cycle}"

        # Check the close with a completion, the report and the clear
        assert found[5].lane_code == [R.LANE_OK] + [R.LANE_ABSENT] * 5, found[5]
        assert found[6].lane_code == [R.LANE_OVERRUN] + [R.LANE_OK] * 5, found[6]
        assert found[7].lane_code == [R.LANE_ABSENT] + [R.LANE_OK] * 5, found[7]
        assert found[8].lane_code == [R.LANE_OK] * 6 and found[8].lane_seq[0], found[8]
        assert not any(r.late for r in released), [(r.frame, r.anchor, r.release) for r in released]
        gaps = [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_GAP_INPUT]
        assert not gaps, [R.unpack_gap(p[0].data) for p in gaps]
        await self.check_overrun_counters(expected)


# Lane that catches up a frame: its trailer moves 6 cycles earlier a frame, then lands on a close
CATCH_UP_EARLY = (6, 12, 18, 24, 30)
# (trailer of the ahead frame after the close, next header after that trailer)
AFTER_CLOSE_CASES = ((-1, 2), (0, 1), (0, 2), (1, 1), (1, 2))
CATCH_UP_FRAMES = 10


def catch_up_plan(test, seed, pause):
    """Episodes in which one lane catches up a frame and lands its trailer on a close.

    With `pause` the other lanes send nothing for the two frames after the close. Return the
    plan and, per episode, the lane, the index k of the frame whose close takes the lane's
    older completion, the planned close and the cycle of the next header.
    """
    build = test.build
    rng = np.random.default_rng(seed)
    cases = AFTER_CLOSE_CASES
    start = test.bench.cycle + LEAD
    plan = Schedule(build)
    for index in range(2 + CATCH_UP_FRAMES * len(cases)):
        plan.add_frame(800 + index, random_hits(rng, build, tracks=(1, 3)), start + index * PERIOD)

    episodes = []
    frames = plan.frames
    for number, (d, h) in enumerate(cases):
        lane = number % P.LANES
        k = 2 + CATCH_UP_FRAMES * number + len(CATCH_UP_EARLY)

        # Move the lane's trailers earlier until frame k ends 30 cycles early
        for step, early in enumerate(CATCH_UP_EARLY):
            frames[k - len(CATCH_UP_EARLY) + 1 + step][lane].shift(-early)

        # Land frame k+1 on the close and send frame k+2 right behind it
        close = frames[k][(lane + 1) % P.LANES].trailer_cycle
        ahead = frames[k + 1][lane]
        ahead.shift(close + d - ahead.trailer_cycle)
        frames[k + 2][lane].shift(ahead.trailer_cycle + h - frames[k + 2][lane].cycles[0])
        if pause:
            for other in range(P.LANES):
                if other != lane:
                    frames[k + 1][other].silence()
                    frames[k + 2][other].silence()
        episodes.append((lane, k, close, frames[k + 2][lane].cycles[0]))
    return plan, episodes


class HeaderAfterCloseTest(FsyTest):
    """A lane one frame ahead sends a good header just after a close took one of its two completions.

    The lane's trailers move 6 cycles earlier a frame until its frame k ends 30 cycles early.
    Its frame k+1 then ends 1 cycle before, in, or 1 cycle after the close of window k, which
    takes frame k, and the header of frame k+2 follows 1 or 2 cycles after that trailer, so it
    comes 1 to 3 cycles after the close. The lane then holds at most one completion, so that
    header is no overrun and frame k+2 is received and handed over. Records, lane codes and
    every lane counter are checked against the model, which must count no overrun.
    """

    PAUSE = False
    SEED = 24

    async def body(self):
        plan, episodes = catch_up_plan(self, self.SEED, self.PAUSE)
        for lane, k, close, header in episodes:
            self.logger.info(f"lane {lane}: frame {800 + k + 1} ends in cycle "
                             f"{plan.frames[k + 1][lane].trailer_cycle}, close of frame {800 + k} "
                             f"planned in cycle {close}, next header in cycle {header}")
        expected, _ = check(self, await drive(self, plan))

        # Check that the model closes as planned, counts no overrun and takes the frame
        released = {r.frame: r for r, _, _ in expected.frames}
        for lane, k, close, header in episodes:
            window = released[800 + k]
            assert window.close == close, f"frame {800 + k} closes in cycle {window.close}, planned {close}"
            code = released[800 + k + 2].lane_code[lane]
            want = R.LANE_OK if self.PAUSE else R.LANE_SKEWED
            self.logger.info(f"lane {lane}: header {header - close} cycles after the close, frame "
                             f"{800 + k + 2} lane code {code}")
            assert code == want, f"frame {800 + k + 2} lane {lane} code {code}, want {want}"
        overruns = [lane["overrun"] for lane in expected.stats["lanes"]]
        assert not any(overruns), f"the model counts overruns {overruns}"
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_header_after_close_with_two_held(HeaderAfterCloseTest):
    """The other lanes send on, so the ahead frames are SKEWED."""


@pyuvm.test()
class test_header_after_close_lane_alone(HeaderAfterCloseTest):
    """The other lanes send nothing for frames k+1 and k+2, so the lane is alone and both are OK.

    Frame k+1 can then have an anchor ahead of frame k's, and its packet must still follow
    frame k's in the stream.
    """

    PAUSE = True
    SEED = 26


# Cycles a lane frame of the large build leaves idle at one frame per 32 cycles
SPACING_SLACK = PERIOD - S.CADENCE_MIN
JUMPS = range(9, 24)
JUMP_EARLY_FRAMES = 4


def jump_plan(test, jumps, stretch, seed):
    """Frames at one per 32 cycles in which one lane jumps `jump` cycles earlier for four frames.

    With `stretch` the other lanes stretch their frame at the jump so that the lane's trailers
    stay 26 cycles apart. They pause after the header, because a pause ahead of it would time
    out the small build's lanes. Return the plan and, per jump, the lane and the indexes of the
    early frames.
    """
    build = test.build
    rng = np.random.default_rng(seed)
    plan = Schedule(build)
    cycle = test.bench.cycle + LEAD
    number = 0
    cases = []
    for jump in jumps:
        lane = jump % P.LANES
        early = []
        for step in range(2 + JUMP_EARLY_FRAMES + 2):
            is_early = 2 <= step < 2 + JUMP_EARLY_FRAMES
            pause = max(0, jump - SPACING_SLACK) if step == 2 and stretch else 0
            cycle += pause
            offsets = [0] * P.LANES
            if is_early:
                offsets[lane] = -jump
                early.append(number)
            lane_frames = plan.add_frame(2000 + number, random_hits(rng, build, tracks=(1, 3)), cycle,
                                         offsets)

            # Stretch the other lanes' frame after its header
            for other, lane_frame in enumerate(lane_frames):
                if pause and other != lane:
                    lane_frame.shift(-pause)
                    lane_frame.gap_before(1, pause)
            cycle += PERIOD
            number += 1
        cases.append((jump, lane, early))
    return plan, cases


class JumpTest(FsyTest):
    """A lane that jumps 9 to 23 cycles earlier in one step is SKEWED until it steps back."""

    STRETCH = True
    JUMPS = JUMPS

    async def body(self):
        plan, cases = jump_plan(self, self.JUMPS, self.STRETCH, seed=25)
        expected, _ = check(self, await drive(self, plan))
        found = codes(expected)
        for jump, lane, early in cases:
            spacing = (plan.frames[early[0]][lane].trailer_cycle
                       - plan.frames[early[0] - 1][lane].trailer_cycle)
            seen = [found[index][lane] for index in range(early[0] - 1, early[-1] + 2)]
            self.logger.info(f"lane {lane} {jump} cycles early for frames {early[0]} to {early[-1]}, "
                             f"trailers {spacing} cycles apart at the jump: codes {seen}")
            for index in range(early[0] - 1, early[-1] + 3):
                want = [R.LANE_OK] * P.LANES
                if index in early:
                    want[lane] = R.LANE_SKEWED
                assert found[index] == want, f"jump {jump}: frame {index} codes {found[index]}, want {want}"
        await check_lane_counters(self, expected)
        await check_sector_counters(self, expected)


@pyuvm.test()
class test_early_jump(JumpTest):
    """The other lanes wait at the jump, so the jumping lane keeps its trailers 26 cycles apart."""


# A small-build lane frame is 14 beats long, so a lane can jump up to 18 cycles at one frame per 32
@pyuvm.test(skip=BUILD != "small")
class test_early_jump_cadence_error(JumpTest):
    """The jump itself brings trailers 14 to 23 cycles apart, counted as a cadence error."""

    STRETCH = False
    JUMPS = range(9, 19)


# A locked lane times out after LANE_TIMEOUT cycles without a beat, so the longest legal gap is one less
DEFAULT_TIMEOUT = next(register.reset for register in MR.REGISTERS if register.name == "LANE_TIMEOUT")
LONGEST_GAP = DEFAULT_TIMEOUT - 1
GAP_SKEW = (0, 2, 1, 3, 0, 1)
GAPPED_LANES = ((0, 1, 4), (2, 3, 5))
ALTERNATE_PAIRS = 8
LONGEST_ROUNDS = 4
EDGE_FRAMES = 2
GAP_FIRST_NUMBER = 0x2400


def gap_steps(beats):
    """Per sector frame: trailer spacing, whether the gapped lanes send it gapped, and those lanes.

    The alternating phase pairs a gapped frame that ends 2 x PERIOD - CADENCE_MIN cycles after the
    previous one with an ungapped frame CADENCE_MIN cycles after it. Each round of the longest-gap
    phase opens with a frame that holds LONGEST_GAP idle cycles, follows it with frames at
    CADENCE_MIN, ungapped and gapped in turn, and ends with the spacing that brings the round back
    to one frame per PERIOD. A gapped frame holds all the slack of its spacing between two of its
    beats, and an ungapped frame idles that long ahead of its header.
    """
    edge = [(PERIOD, False, ())] * EDGE_FRAMES
    alternate = [(2 * PERIOD - S.CADENCE_MIN, True, GAPPED_LANES[0]),
                 (S.CADENCE_MIN, False, GAPPED_LANES[0])] * ALTERNATE_PAIRS

    # Size a round so that its last spacing keeps the cadence
    first = beats + LONGEST_GAP
    count = 2
    while PERIOD * count - first - S.CADENCE_MIN * (count - 2) < S.CADENCE_MIN:
        count += 1
    last = PERIOD * count - first - S.CADENCE_MIN * (count - 2)
    spacings = [first] + [S.CADENCE_MIN] * (count - 2) + [last]
    longest = [(spacing, index % 2 == 0, GAPPED_LANES[1]) for index, spacing in enumerate(spacings)]
    return edge + alternate + longest * LONGEST_ROUNDS + edge


def gap_plan(test, seed):
    """Legal frames with the longest gaps; return the plan and the steps it was built from."""
    build = test.build
    beats = build.hit_beats + 2
    rng = np.random.default_rng(seed)
    steps = gap_steps(beats)
    plan = Schedule(build)
    trailer = test.bench.cycle + LEAD + beats
    for index, (spacing, gapped, gapped_lanes) in enumerate(steps):
        trailer += spacing if index else 0
        slack = spacing - beats if index else 0
        lane_frames = plan.add_frame(GAP_FIRST_NUMBER + index, random_hits(rng, build, tracks=(1, 3)), 0)

        # Place the frame's beats and move its slack inside the frame on the gapped lanes
        for lane, lane_frame in enumerate(lane_frames):
            end = trailer + GAP_SKEW[lane]
            lane_frame.cycles = [end - beats + 1 + i for i in range(beats)]
            if gapped and lane in gapped_lanes and slack:
                position = (1, beats // 2, beats - 1)[(index + lane) % 3]
                lane_frame.shift(-slack)
                lane_frame.gap_before(position, slack)
    return plan, steps


def check_gap_plan(test, plan):
    """Assert that the plan keeps the input contract; return its longest gap and closest trailers."""
    for lane, items in enumerate(plan.lanes()):
        cycles = [cycle for cycle, _ in items]
        idle = max(b - a - 1 for a, b in zip(cycles, cycles[1:]))
        assert idle <= LONGEST_GAP, f"lane {lane} idles {idle} cycles"
        trailers = [lane_frames[lane].trailer_cycle for lane_frames in plan.frames]
        spacing = min(b - a for a, b in zip(trailers, trailers[1:]))
        assert spacing >= S.CADENCE_MIN, f"lane {lane} trailers {spacing} cycles apart"
    inside = max(b - a - 1 for lane_frames in plan.frames for lane_frame in lane_frames
                 for a, b in zip(lane_frame.cycles, lane_frame.cycles[1:]))
    ends = [max(lane_frame.trailer_cycle for lane_frame in lane_frames) for lane_frames in plan.frames]
    for lane_frames in plan.frames:
        spread = max(f.trailer_cycle for f in lane_frames) - min(f.trailer_cycle for f in lane_frames)
        assert spread <= S.SKEW_WINDOW, f"frame {lane_frames[0].number:#x} completes over {spread} cycles"
    assert ends[-1] - ends[0] == PERIOD * (len(ends) - 1), "the plan is not one frame per PERIOD"
    closest = min(b - a for a, b in zip(ends, ends[1:]))
    return inside, closest, ends


@pyuvm.test()
class test_longest_legal_gaps(FsyTest):
    """Frames with the longest legal gaps, at the default LANE_TIMEOUT and without a register write.

    Three lanes send their frames gapped and ungapped in turn while the other three send every frame
    ungapped, first with gaps that keep a strict alternation at one frame per PERIOD, then with a gap
    of LANE_TIMEOUT - 1 cycles. Trailers on a lane come as close as CADENCE_MIN cycles, so windows
    close that close together too. No lane may time out or be zero-filled, every record and counter must
    equal the model's, and every frame packet must end L cycles after the frame's last input beat.
    """

    async def body(self):
        plan, steps = gap_plan(self, seed=27)
        inside, closest, ends = check_gap_plan(self, plan)
        gaps = sorted({spacing - (self.build.hit_beats + 2) for spacing, gapped, _ in steps[1:] if gapped})
        self.logger.info(f"{len(plan.frames)} frames, gaps inside a frame of {gaps} cycles, longest "
                         f"{inside}, closest trailers {closest} cycles apart, LANE_TIMEOUT {DEFAULT_TIMEOUT}")
        expected, packets = check(self, await drive(self, plan), timeout=DEFAULT_TIMEOUT)

        # Check the model's view of the stimulus
        found = statuses(expected)
        numbers = [status.frame for status in found]
        assert numbers == [GAP_FIRST_NUMBER + i for i in range(len(plan.frames))], numbers
        released = [r for r, _, _ in expected.frames]
        assert not any(r.late for r in released), [(r.frame, r.anchor, r.release) for r in released]
        assert [r.anchor for r in released] == ends, "the model anchors frames away from their last beat"
        lane_events = [(lane, name, count) for lane, stats in enumerate(expected.stats["lanes"])
                       for name, count in stats.items() if count]
        assert not lane_events, f"the model counts lane events {lane_events}"

        # Check codes and latency of every received frame packet
        problems = []
        last_beat = dict(zip(numbers, ends))
        frames = [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_STATUS]
        for packet in frames:
            status = R.Status.unpack(packet[0].data, packet[1].data)
            latency = packet[-1].cycle - last_beat.get(status.frame, packet[-1].cycle)
            if any(code != R.LANE_OK for code in status.lane_code):
                problems.append(f"frame {status.frame:#x} lane codes {status.lane_code}")
            if latency != S.LATENCY:
                problems.append(f"frame {status.frame:#x} latency {latency}")
        self.logger.info(f"{len(frames)} frame packets of {len(packets)} received, {len(problems)} problems")
        assert len(frames) == len(plan.frames) and not problems, problems[:8]

        # Check counters and interrupt causes
        await check_lane_counters(self, expected)
        counters = await check_sector_counters(self, expected)
        assert counters["LATE_FRAMES"] == 0 and counters["INPUT_GAPS"] == 0, counters
        irq = await self.bus.read_ok(self.bus.load_regs().IRQ_STATUS)
        self.logger.info(f"IRQ_STATUS {irq:#x}, model causes {irq_causes(expected):#x}")
        assert irq == irq_causes(expected) == 0, f"IRQ_STATUS {irq:#x}"
