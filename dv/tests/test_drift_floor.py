"""Drift-time refinement with releases on the 24-cycle floor."""

import numpy as np
import pyuvm

from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import stream as S

import fsy_regs as RG
from lane_stim import plane_entries
from test_drift import DriftTest, capped_frames, drift_config, segment_counts

BUILDS = ["large", "small"]

FRAMES = 8
TIMEOUT_FRAME = 1
LANE_TIMEOUT = 32
CLOSE_AFTER_NEXT = 2
HEADER_AFTER_CLOSE = 2


def floor_chain(plan, first):
    """Close frame `first` on a time-out and put the frames after it on the release floor.

    Lanes 0 and 1 send frame `first` + 1 straight after `first`, so both wait in their lanes,
    and lanes 2 to 5 stop before the trailer of `first` and skip `first` + 1. Lanes 2 to 5 time
    out two cycles after lanes 0 and 1 end `first` + 1, which closes `first` and then `first` + 1
    in the next cycle. Every later frame follows two cycles after the close, one lane frame apart.
    Return the planned close.
    """
    frames = plan.frames
    anchor = frames[first][0].trailer_cycle
    period = max(len(frames[first][0].beats), S.CADENCE_MIN)

    # Send the next frame on lanes 0 and 1 at once
    for lane in (0, 1):
        following = frames[first + 1][lane]
        following.shift(anchor + period - following.trailer_cycle)
    close = anchor + period + CLOSE_AFTER_NEXT

    # Stop lanes 2 to 5 so that they time out at the close
    last_beat = close - LANE_TIMEOUT
    for lane in range(2, P.LANES):
        cut = frames[first][lane]
        keep = min(len(cut.beats) - 1, sum(cycle <= last_beat for cycle in cut.cycles))
        cut.truncate(keep)
        cut.gap_before(keep - 1, last_beat - cut.cycles[-1])
        frames[first + 1][lane].silence()

    # Start the frames after it behind the close
    move = close + HEADER_AFTER_CLOSE - frames[first + 2][0].cycles[0]
    for index in range(first + 2, len(frames)):
        for lane_frame in frames[index]:
            lane_frame.shift(move)
    return close


@pyuvm.test()
class test_drift_floor_two_frame(DriftTest):
    """Full region lists with T = 6 on every lane, two-frame mode on, releases 24 cycles apart.

    Frame 1 closes on a time-out of lanes 2 to 5, frame 2 on lanes 0 and 1 one cycle later,
    and frames 3 on follow at once, so frames 1 to 4 (1 to 7 in the small build) leave on the
    floor. Each frame's entry-list set is then written again 48 cycles after its release, the
    tightest reuse. Every record must be bit-exact with the model and leave at the latency.
    """

    SEED = 57

    async def body(self):
        rng = np.random.default_rng(self.SEED)
        roads, coefs, hits = capped_frames(self.build, rng, 4, FRAMES, [2, 3, 2, 3])
        lists = [plane_entries(rng, frame) for frame in hits]
        counts = [[LN.TIME_BEATS_MAX] * P.LANES] * FRAMES
        tables = await self.prepare(roads, coefs, hits)
        window = RG.window_ctrl()
        await self.bus.write_ok(RG.WINDOW_CTRL, window)
        self.logger.info(f"WINDOW_CTRL {window:#05x}, LANE_TIMEOUT {LANE_TIMEOUT}")

        period = max(self.build.hit_beats + LN.TIME_BEATS_MAX + 2, S.CADENCE_MIN)
        planned = {}

        def edit(plan):
            planned["close"] = floor_chain(plan, TIMEOUT_FRAME)

        self.run.send(hits, period=period, entries=lists, time_counts=counts, edit=edit)
        self.logger.info(f"{FRAMES} frames sent {period} cycles apart, time-out close of frame "
                         f"{TIMEOUT_FRAME} planned in cycle {planned['close']}")
        await self.drain()

        cfg = dict(drift_config(), window_ctrl=window)
        expected, _ = self.check_drift(tables, cfg, FRAMES)

        # Find the frames that left on the floor
        releases = [released.release for released, _, _ in expected.frames]
        gaps = [later - earlier for earlier, later in zip(releases, releases[1:])]
        unions = [int(released.union) for released, _, _ in expected.frames]
        refined, segments = segment_counts(expected)
        self.logger.info(f"release gaps {gaps}, unions {unions}, {refined} of {segments} segments refined")
        first = TIMEOUT_FRAME
        assert gaps[first:first + 3] == [S.RELEASE_FLOOR] * 3, f"release gaps {gaps}"
        assert all(unions[first:first + 4]), f"unions {unions}"
        assert refined, "no segment was refined"
