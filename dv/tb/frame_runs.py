"""Frame sequences for the segment, track and spy tests, kept for one model run."""

import numpy as np

from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import records as R

import coverage_points as CV
import spy_access as SA
from fsy_env import FsyTest
from lane_stim import Schedule
from scoreboard import Scoreboard, split_packets

LEAD = 8


class FrameRun:
    """Every lane beat a test drives, so that one model run covers the whole test."""

    def __init__(self, test, first_number=0):
        self.test = test
        self.build = test.build
        self.lanes = [[] for _ in range(P.LANES)]
        self.number = first_number & LN.MASK32
        self.trailers = []

    @property
    def bench(self):
        return self.test.bench

    def send(self, frames_hits, start=None, period=32, offsets=None, edit=None, entries=None,
             time_counts=None, flags=None):
        """Schedule frames `period` cycles apart from `start`; return their frame numbers.

        `edit` gets the schedule before it is driven, to corrupt or move lane frames. entries
        and time_counts give each frame's six lane entry lists and T (see Schedule.add_frame).
        """
        start = self.bench.cycle + LEAD if start is None else start
        plan = Schedule(self.build)
        numbers = []
        for index, hits in enumerate(frames_hits):
            plan.add_frame(self.number, hits, start + index * period, offsets,
                           entries=entries[index] if entries is not None else None,
                           time_counts=time_counts[index] if time_counts is not None else None,
                           flags=flags)
            numbers.append(self.number)
            self.number = (self.number + 1) & LN.MASK32
        if edit is not None:
            edit(plan)
        lanes = plan.lanes()
        self.bench.drive_lanes(lanes)
        for lane, items in enumerate(lanes):
            self.lanes[lane].extend(items)
        last = max(c for items in lanes for c, _ in items)
        self.trailers.append(last)
        return numbers, last

    async def send_and_wait(self, frames_hits, period=32, tail=0, edit=None):
        numbers, last = self.send(frames_hits, period=period, edit=edit)
        await self.bench.wait_until(last + 1 + tail)
        return numbers

    def check(self, cfg, tables=None, ready=None, label="", time_en=False):
        """Model every driven beat and check the stream bit-exact with latency; return expected."""
        board = Scoreboard(self.build, self.test.logger)
        expected = board.expect(self.lanes, tables, cfg, ready=ready, time_en=time_en,
                                calo=self.bench.calo_samples())
        packets, partial = split_packets(self.bench.beats)
        if partial:
            board.fail(f"{label}{len(partial)} beats left without TLAST")
        CV.sample_packets(packets)
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected, label=label)
        on_time = board.check_exact(packets, expected, label=label)
        board.assert_clean()
        return expected, packets, on_time


def statuses_by_frame(expected):
    return {released.frame: (status, result) for released, status, result in expected.frames}


def status_of(packets, number):
    """The received status record of a frame number."""
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS and packet[0].data & 0xFFFFFFFF == number:
            return R.Status.unpack(packet[0].data, packet[1].data)
    raise AssertionError(f"no status record of frame {number:#x}")


class RunTest(FsyTest):
    """Base of the segment, track and spy tests: one FrameRun, the spy and a problem list."""

    SEED = 1

    def start_run(self):
        self.rng = np.random.default_rng(self.SEED)
        self.run = FrameRun(self, int(self.rng.integers(0, 1 << 32)))
        self.spy = SA.Spy(self)
        self.problems = []
        self.initialized = False

    def check_stream(self, cfg, tables=None, frames=None, time_en=False):
        expected, packets, on_time = self.run.check(cfg, tables, time_en=time_en)
        if frames is not None:
            assert on_time == frames, f"{on_time} of {frames} frames left at the latency"
        return expected, packets

    async def spy_frame(self, hits, superlayers=(), regions=(), status=False):
        """Send one frame with a spy request ahead of it; return what the spy holds."""
        # Wait for the initializer, because the spy ignores frames released before it is done
        if not self.initialized:
            waited = await self.wait_init()
            self.initialized = True
            self.logger.info(f"STATUS.INIT_DONE after {waited} cycles of polling, spy captures start")
        await self.spy.arm()
        await self.spy.request()
        numbers, _ = self.run.send([hits])
        await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        assert frozen == numbers[0], f"SPY_FRAME {frozen:#x}, the requested frame is {numbers[0]:#x}"
        capture = {"frame": frozen,
                   "segments": {s: await self.spy.segments(s) for s in superlayers},
                   "regions": {r: await self.spy.region_list(r) for r in regions}}
        if status:
            capture["status"] = await self.spy.status_beats()
        return capture

    def compare_capture(self, capture, expected):
        status, result = statuses_by_frame(expected)[capture["frame"]]
        for superlayer, bitmap in capture["segments"].items():
            wrong = SA.bitmap_difference(bitmap, result.segments.valid[superlayer])
            if wrong:
                self.problems.append(f"frame {capture['frame']:#x} superlayer {superlayer}: spy "
                                     f"segment bitmap differs from the model at cells {wrong[:8]}")
        for region, entries in capture["regions"].items():
            self.problems.extend(SA.check_region_list(entries, result.region_lists[region], region,
                                                      f"frame {capture['frame']:#x} "))
        if "status" in capture and capture["status"] != status.pack():
            self.problems.append(f"frame {capture['frame']:#x}: spy status "
                                 f"{[hex(v) for v in capture['status']]}, model "
                                 f"{[hex(v) for v in status.pack()]}")

    def assert_no_problems(self):
        for text in self.problems[:20]:
            self.logger.error(text)
        assert not self.problems, f"{len(self.problems)} mismatches, first: {self.problems[0]}"
