"""Drive a lane schedule, collect the stream and check it against the model."""

import numpy as np

from fsymodel import params as P
from fsymodel import records as R

import coverage_points as CV
from lane_stim import regular_schedule
from scoreboard import Scoreboard, split_packets

LEAD = 20


def plan_frames(test, count, first_number=0, seed=1, jitter=0, hits=None, **options):
    """A regular schedule of `count` frames starting a little ahead of the bench."""
    rng = np.random.default_rng(seed)
    options.setdefault("tracks", (0, 3))
    options.setdefault("occupancy", 0.002)
    return regular_schedule(rng, test.build, count, test.bench.cycle + LEAD, first_number,
                            jitter=jitter, hits=hits, **options)


async def drive(test, plan, tail=250):
    """Drive every beat of the plan and wait until the stream drains."""
    lanes = plan.lanes()
    test.bench.drive_lanes(lanes)
    last = max((c for items in lanes for c, _ in items), default=test.bench.cycle)
    test.logger.info(f"driving {len(plan.frames)} sector frames, cycles "
                     f"{min(c for items in lanes for c, _ in items)} to {last}")
    await test.bench.wait_until(last + tail)
    await test.drain()
    return lanes


def check(test, lanes, cfg=None, timeout=32, exact=True, drops=False, beats=None, tables=None,
          ready=None, label=""):
    """Check the collected stream against the model; return (expected, packets)."""
    board = Scoreboard(test.build, test.logger)
    cfg = cfg if cfg is not None else P.default_config()
    if ready is None:
        ready = test.bench.ready_function() if test.bench.ready_mode[0] in ("always", "windows") \
            else None
    expected = board.expect(lanes, tables, cfg, timeout, ready)
    packets, partial = split_packets(test.bench.beats if beats is None else beats)
    if partial:
        board.fail(f"{label}{len(partial)} beats left without TLAST")
    CV.sample_packets(packets)
    board.check_packets_formed(packets)
    board.check_invariants(packets, expected, drops_allowed=drops, label=label)
    if exact:
        board.check_exact(packets, expected, label=label)
    board.assert_clean()
    return expected, packets


def statuses(expected):
    """The model's status records in release order."""
    return [status for _, status, _ in expected.frames]


async def check_lane_counters(test, expected, lanes=range(P.LANES)):
    """Lane counters equal the model's."""
    names = ("crc", "timeout", "sequence", "cadence", "overrun", "late", "skewed", "misaligned")
    for lane in lanes:
        got = await test.bus.lane_counters(lane)
        want = [expected.stats["lanes"][lane][name] for name in names]
        assert got == want, f"lane {lane} counters {dict(zip(names, got))}, model {dict(zip(names, want))}"


async def check_sector_counters(test, expected, names=None):
    """Sector counters equal the model's."""
    got = await test.bus.sector_counters()
    sector = expected.stats["sector"]
    model = {"FRAMES_RELEASED": sector["released"], "FRAMES_DISCARDED": sector["discarded"],
             "INPUT_GAPS": sector["input_gaps"], "RESTARTS": sector["restarts"],
             "LATE_FRAMES": sector["late_frames"],
             "FIFO_DROPPED": expected.counters["fifo_dropped"],
             "GAP_MERGES": expected.counters["gap_merges"]}
    for name in names or model:
        assert got[name] == model[name], f"{name} is {got[name]}, the model says {model[name]}"
    return got


ERROR_CODES = {R.LANE_CRC, R.LANE_TIMEOUT, R.LANE_LATE, R.LANE_SKEWED, R.LANE_MISALIGNED,
               R.LANE_OVERRUN}


def summary(released, status):
    """Frame summary word of the error log and spy trigger."""
    bits = [any(code in ERROR_CODES for code in status.lane_code), released.gap is not None,
            status.restart, any(status.lane_seq), any(status.region_overflow),
            status.track_overflow, False, status.road_ded, False, status.coef_ded, released.late]
    return sum(int(bit) << index for index, bit in enumerate(bits))


def irq_causes(expected):
    """Interrupt causes that the model's frames and counters raise (ECC and spy aside)."""
    frames = expected.frames
    lanes = expected.stats["lanes"]
    logged = sum(1 for released, status, _ in frames if summary(released, status))
    causes = [
        any(code in ERROR_CODES for r, _, _ in frames for code in r.lane_code),
        any(r.gap is not None for r, _, _ in frames),
        expected.counters["fifo_dropped"] > 0,
        any(any(s.region_overflow) or s.track_overflow for _, s, _ in frames),
        False, False,
        logged > 32,
        False,
        any(r.late for r, _, _ in frames),
        any(any(s.lane_seq) or s.restart for _, s, _ in frames),
        any(lane["cadence"] for lane in lanes),
    ]
    return sum(int(bit) << index for index, bit in enumerate(causes))
