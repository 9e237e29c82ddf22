"""Random lane timing around closes and hand-overs."""

import os

import numpy as np
import pyuvm

from fsymodel import params as P
from fsymodel import records as R
from fsymodel import share as SH

import fsy_regs as RG
import lane_timing as LT
from flows import check_sector_counters, lane_stats
from fsy_env import FsyTest
from scoreboard import Scoreboard, split_packets
from share_ports import SHARE_CTRL, SharePorts, check_sends

BUILDS = ["large", "small"]

# Runs of each test; FSY_LANE_TIMING_RUNS sets another count for a longer hunt
RUNS = int(os.environ.get("FSY_LANE_TIMING_RUNS", "0"))
SLOTS = 100
LEAD = 24
SEED_BASE = 7300
FIRST_NUMBER = 0x5000
COUNTER_NAMES = ("crc", "timeout", "sequence", "cadence", "overrun", "late", "skewed", "misaligned")
# Cycles shown before and after the close of the first frame that differs
BEFORE, AFTER = 60, 30


def describe_packet(beats):
    """A frame packet or gap record in a few words."""
    kind = R.split_tuser(beats[0][1])[0]
    if kind in (R.KIND_GAP_FIFO, R.KIND_GAP_INPUT):
        first, last = R.unpack_gap(beats[0][0])
        return f"{'input-loss' if kind == R.KIND_GAP_INPUT else 'FIFO'} gap {first:#x} to {last:#x}"
    if len(beats) < 2:
        return f"{len(beats)} beat {beats[0][0]:#018x}"
    status = R.Status.unpack(beats[0][0], beats[1][0])
    seq = "".join(str(int(bit)) for bit in status.lane_seq)
    return (f"frame {status.frame:#x} codes {status.lane_code} seq {seq}{' restart' if status.restart else ''} "
            f"segments {status.sl_count}")


class LaneTimingTest(FsyTest):
    """Runs of random lane timing, each after a reset, compared with the model record by record.

    Each run draws its LANE_TIMEOUT, SHARE_CTRL.SEND_EN and the rates of its lane traffic (see
    lane_timing.LaneTraffic), drives 100 slots of lane frames, drains the stream and compares
    every record, every share packet, the lane counters and the sector counters with the model.
    """

    TIME_BEATS = False
    DEFAULT_RUNS = {"large": 9, "small": 12}

    async def body(self):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        runs = RUNS or self.DEFAULT_RUNS[self.build.name]
        self.bench.watchdog = self.bench.cycle + 12_000 * runs
        self.ports = SharePorts(self.bench)
        failed = []
        for run in range(runs):
            if run:
                await self.bench.reset()
            if await self.one_run(seed, run):
                failed.append(run)
        self.logger.info(f"{runs - len(failed)} of {runs} runs agree with the model")
        assert not failed, f"runs {failed} of seed {seed} disagree with the model"

    async def one_run(self, seed, run):
        """Drive and check one run; return its problems."""
        bench, bus = self.bench, self.bus
        regs = bus.load_regs()
        rng = np.random.default_rng([SEED_BASE, seed, run, int(self.TIME_BEATS)])
        mix = LT.draw_mix(rng, self.build, self.TIME_BEATS)
        label = f"seed {seed} run {run}: "
        self.logger.info(f"{label}{mix.describe()}")

        # Set the lane time-out, the share send port and the time beats
        await bus.write_ok(regs.LANE_TIMEOUT, mix.timeout)
        await bus.write_ok(SHARE_CTRL, SH.SEND_EN if mix.share else 0)
        await bus.write_ok(RG.DRIFT_CTRL, RG.TIME_EN if mix.time_beats else 0)

        # Place the lane frames with the model running along and drive them
        start = bench.cycle + LEAD
        traffic = LT.LaneTraffic(self.build, rng, mix, SLOTS, start, FIRST_NUMBER)
        lanes = traffic.run()
        aimed = sum(1 for sent in traffic.sent for frame in sent if frame.aim)
        placed = sum(len(sent) for sent in traffic.sent)
        first_beat = len(bench.beats)
        bench.drive_lanes(lanes)
        last = max(cycle for items in lanes for cycle, _ in items)
        self.logger.info(f"{label}{placed} lane frames in cycles {start} to {last}, {aimed} headers placed "
                         f"next to a close or hand-over")
        await bench.wait_until(last + 2 * mix.timeout + 200)
        await self.drain(idle=200)

        # Compare records, share packets and counters with the model
        cfg = dict(P.default_config(), share_ctrl=SH.SEND_EN if mix.share else 0)
        board = Scoreboard(self.build, self.logger)
        expected = board.expect(lanes, None, cfg, mix.timeout, bench.ready_function(), time_en=mix.time_beats,
                                calo=[])
        packets, partial = split_packets(bench.beats[first_beat:])
        if partial:
            board.fail(f"{label}{len(partial)} beats left without TLAST")
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected, label=label)
        board.check_exact(packets, expected, label=label)
        problems = list(board.failures)
        problems += check_sends(self.ports, expected.frames, start=start, label=label)
        problems += await self.counter_problems(expected, label)
        self.tally(label, traffic, expected)
        if problems:
            for text in problems[:12]:
                self.logger.error(text)
            self.report_case(seed, run, traffic, expected, packets, problems)
        return problems

    async def counter_problems(self, expected, label):
        """Lane and sector counters against the model."""
        problems = []
        for lane in range(P.LANES):
            got = dict(zip(COUNTER_NAMES, await self.bus.lane_counters(lane)))
            want = {name: lane_stats(expected.stats)[lane][name] for name in COUNTER_NAMES}
            differ = {name: (got[name], want[name]) for name in COUNTER_NAMES if got[name] != want[name]}
            if differ:
                problems.append(f"{label}lane {lane} counters (block, model): {differ}")
        try:
            await check_sector_counters(self, expected)
        except AssertionError as error:
            problems.append(f"{label}{error}")
        return problems

    def tally(self, label, traffic, expected):
        """Log what the run reached in the model."""
        released = [r for r, _, _ in expected.frames]
        queued = sum(1 for r in released if r.handover > r.close)
        lanes = expected.stats["lanes"]
        counts = {name: sum(lane[name] for lane in lanes) for name in COUNTER_NAMES}
        aims = {}
        for sent in traffic.sent:
            for frame in sent:
                if frame.aim:
                    key = frame.aim.split(" +")[0].split(" -")[0]
                    aims[key] = aims.get(key, 0) + 1
        self.logger.info(f"{label}model: {len(released)} frames, {queued} queued, "
                         f"{expected.stats['sector']['discarded']} discarded, lane events {counts}, aims {aims}")

    def report_case(self, seed, run, traffic, expected, packets, problems):
        """Log a short case: the first differing record and the lane frames around its close."""
        start = traffic.start
        want = expected.sent
        got = [[(b.data, b.user, int(b.last)) for b in packet] for packet in packets]
        index = next((i for i, (a, b) in enumerate(zip(got, want))
                      if a != [(x.data, x.user, int(x.last)) for x in b.beats]), None)
        if index is None and len(got) != len(want):
            index = min(len(got), len(want))
        lines = [f"case: run {run} of make test TESTS=test_lane_timing::{type(self).__name__} "
                 f"BUILD={self.build.name} SEED={seed}, cycles counted from cycle {start}"]
        released = [r for r, _, _ in expected.frames]
        if index is not None:
            block = describe_packet(got[index]) if index < len(got) else "nothing"
            model = describe_packet([(x.data, x.user, int(x.last)) for x in want[index].beats]) \
                if index < len(want) else "nothing"
            lines.append(f"  packet {index}: block gave {block}")
            lines.append(f"  packet {index}: model expects {model}")
            number = want[index].frame if index < len(want) else None
            focus = next((r for r in released if r.frame == number), None)
            close = focus.close if focus is not None else packets[index][0].cycle - 157
        else:
            events = [e for e in expected.stats["events"] if e[1] is not None]
            close = events[0][0] if events else start
            lines.append(f"  every record agrees: {problems[0]}")

        # Show the model's windows and the lane frames near the close
        low, high = close - BEFORE, close + AFTER
        for r in released:
            if low <= r.close <= high + 40:
                lines.append(f"  model frame {r.frame:#x}: close {r.close - start}, hand-over {r.handover - start}, "
                             f"release {r.release - start}, anchor {r.anchor - start}, codes {r.lane_code}")
        for cycle, lane, name in expected.stats["events"]:
            if lane is not None and low <= cycle <= high:
                lines.append(f"  model lane {lane} counts {name} in cycle {cycle - start}")
        for lane, frames in enumerate(traffic.headers_near(low, high)):
            edges = ", ".join(f"{frame.number:#x} {frame.kind} header {frame.cycles[0] - start} trailer "
                              f"{frame.cycles[-1] - start}{' (' + frame.aim + ')' if frame.aim else ''}"
                              for frame in frames)
            lines.append(f"  lane {lane}: {edges or 'no header'}")
        for line in lines:
            self.logger.error(line)


@pyuvm.test()
class test_lane_timing(LaneTimingTest):
    """Lane frames without time beats."""


@pyuvm.test()
class test_lane_timing_time_beats(LaneTimingTest):
    """Lane frames with 0 to 6 time beats each, under DRIFT_CTRL.TIME_EN."""

    TIME_BEATS = True
