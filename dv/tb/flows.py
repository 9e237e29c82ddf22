"""Drive a lane schedule, collect the stream and check it against the model."""

import copy
import itertools

import numpy as np

from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import replay as RP

import coverage_points as CV
import fsy_regs as RG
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
          ready=None, label="", time_en=False, calo=None):
    """Check the collected stream against the model; return (expected, packets).

    time_en is DRIFT_CTRL.TIME_EN as the receivers take it, a bool or a function of the cycle.
    calo defaults to every cluster beat the bench drove.
    """
    board = Scoreboard(test.build, test.logger)
    cfg = cfg if cfg is not None else P.default_config()
    if ready is None:
        ready = test.bench.ready_function() if test.bench.ready_mode[0] in ("always", "windows") \
            else None
    calo = test.bench.calo_samples() if calo is None else calo
    expected = board.expect(lanes, tables, cfg, timeout, ready, time_en=time_en, calo=calo)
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


async def set_drift(test, time_en=False, refine_en=False):
    """Write DRIFT_CTRL; return the cycle of the response."""
    value = (RG.TIME_EN if time_en else 0) | (RG.REFINE_EN if refine_en else 0)
    await test.bus.write_ok(RG.DRIFT_CTRL, value)
    return test.bench.cycle


async def set_polar(test, enable=True):
    """Write POLAR_CTRL; return the cycle of the response."""
    await test.bus.write_ok(RG.POLAR_CTRL, RG.POLAR_EN if enable else 0)
    return test.bench.cycle


def step_function(changes, initial=False):
    """A function of the cycle from [(first cycle, value)]: the value of the latest change."""
    changes = sorted(changes)

    def value(cycle):
        chosen = initial
        for first, setting in changes:
            if cycle >= first:
                chosen = setting
        return chosen
    return value


def statuses(expected):
    """The model's status records in release order."""
    return [status for _, status, _ in expected.frames]


def lane_stats(stats):
    """The model's counters of the six hit lanes and, as lane 6, the cluster lane."""
    return stats["lanes"] + ([stats["calo"]] if "calo" in stats else [])


async def check_lane_counters(test, expected, lanes=range(P.LANES)):
    """Lane counters equal the model's; lane 6 is the cluster lane."""
    names = ("crc", "timeout", "sequence", "cadence", "overrun", "late", "skewed", "misaligned")
    for lane in lanes:
        got = await test.bus.lane_counters(lane)
        want = [lane_stats(expected.stats)[lane][name] for name in names]
        assert got == want, f"lane {lane} counters {dict(zip(names, got))}, model {dict(zip(names, want))}"


async def check_sector_counters(test, expected, names=None):
    """Sector counters equal the model's."""
    got = await test.bus.sector_counters()
    sector = expected.stats["sector"]
    model = {"FRAMES_RELEASED": sector["released"], "FRAMES_DISCARDED": sector["discarded"],
             "INPUT_GAPS": sector["input_gaps"], "RESTARTS": sector["restarts"],
             "LATE_FRAMES": sector["late_frames"],
             "FIFO_DROPPED": expected.counters["fifo_dropped"],
             "GAP_MERGES": expected.counters["gap_merges"],
             "UNION_FRAMES": sector["union_frames"], "UNION_MISSES": sector["union_misses"],
             "REPEATS": sector["repeats"],
             "POLAR_SEC": sum(result.polar_sec_words for _, _, result in expected.frames),
             "POLAR_DED": sum(result.polar_ded_words for _, _, result in expected.frames),
             "CALO_ABSENT": sector["calo_absent"], "CALO_LATE": sector["calo_late"],
             "CALO_REPLACED": sector["calo_replaced"],
             "TRACKS_MATCHED": sector["tracks_matched"]}
    # Accept either count for a frame whose lateness the specification leaves open
    open_late = sum(1 for released, _, _ in expected.frames if released.late_unspecified)
    for name in names or model:
        if name == "LATE_FRAMES" and open_late:
            low = model[name] - open_late
            assert low <= got[name] <= model[name], \
                f"LATE_FRAMES is {got[name]}, the model says {low} to {model[name]}"
            continue
        assert got[name] == model[name], f"{name} is {got[name]}, the model says {model[name]}"
    return got


def lateness_choices(frames, limit=4):
    """The model's frames, then each way to keep its frames of unspecified lateness on time.

    Whether a frame released more than 40 cycles after its anchor is late is not specified, so
    the registers may follow any of these. At most `limit` such frames are varied.
    """
    open_late = [index for index, (released, _, _) in enumerate(frames)
                 if released.late and released.late_unspecified][:limit]
    yield frames
    for kept in itertools.product((False, True), repeat=len(open_late)):
        if all(kept):
            continue
        choice = list(frames)
        for index, late in zip(open_late, kept):
            released, status, result = frames[index]
            released = copy.copy(released)
            released.late = late
            choice[index] = (released, status, result)
        yield choice


def register_model(test, expected, ready=None):
    """Replay a checked run into the register model; return its RunState."""
    return RP.expected_registers(expected.frames, expected.stats, build=test.build, ready=ready)


async def check_run_registers(test, state, counters):
    """Sector counters, IRQ_STATUS and the error log against the register model; return the problems.

    `counters` holds the sector counters as read. Every log entry is popped, from the block and
    from the model alike.
    """
    seen = await read_run_registers(test)
    return compare_run_registers(test, state, counters, seen)


async def read_run_registers(test):
    """IRQ_STATUS, LOG_STATUS and every log entry of the block, popped; return them as a dict."""
    bus = test.bus
    regs = bus.load_regs()
    irq = await bus.read_ok(regs.IRQ_STATUS)
    status = await bus.read_ok(regs.LOG_STATUS)

    # Pop every entry that the block holds
    heads = []
    for _ in range(min(status & RG.LOG_COUNT_MASK, RG.LOG_ENTRIES)):
        heads.append((await bus.read_ok(regs.LOG_HEAD0), await bus.read_ok(regs.LOG_HEAD1)))
        await bus.write_ok(regs.LOG_POP, 0)

    # Check that the popped log reads empty
    after = (await bus.read_ok(regs.LOG_STATUS), await bus.read_ok(regs.LOG_HEAD1))
    return {"irq": irq, "status": status, "heads": heads, "after": after}


def compare_run_registers(test, state, counters, seen):
    """Compare what read_run_registers saw with a register model; return the problems.

    The model's log is popped as the block's was.
    """
    model = state.registers
    problems = []

    # Compare the sector counters and the interrupt causes
    for name, value in counters.items():
        want = model.sector_counters[RG.SECTOR[name]]
        if value != want:
            problems.append(f"{name} is {value}, the model says {want}")
    irq = seen["irq"]
    if irq != model.irq_status:
        problems.append(f"IRQ_STATUS {irq:#05x}, the model says {model.irq_status:#05x}")

    # Compare the log level and lost count
    status = seen["status"]
    want_status, _ = model.read(MR.LOG_STATUS)
    test.logger.info(f"LOG_STATUS {status:#x}, the model says {want_status:#x}, IRQ_STATUS {irq:#05x}")
    if status != want_status:
        problems.append(f"LOG_STATUS {status:#x}, the model says {want_status:#x}")

    # Compare every entry that the block or the model held
    entries = min(max(len(seen["heads"]), len(model.log)), RG.LOG_ENTRIES)
    for index in range(entries):
        head = seen["heads"][index] if index < len(seen["heads"]) else (0, 0)
        want = (model.read(MR.LOG_HEAD0)[0], model.read(MR.LOG_HEAD1)[0])
        if head != want:
            problems.append(f"log entry {index}: LOG_HEAD0 {head[0]:#x} LOG_HEAD1 {head[1]:#x}, "
                            f"the model says {want[0]:#x} {want[1]:#x}")
        model.write(MR.LOG_POP, 0)

    # Check that the popped log read empty
    status, head1 = seen["after"]
    if status & RG.LOG_COUNT_MASK or head1 & RG.LOG_VALID:
        problems.append(f"after {len(seen['heads'])} pops LOG_STATUS {status:#x}, LOG_HEAD1 {head1:#x}")
    test.logger.info(f"{entries} error log entries popped and compared with the model")
    return problems


ERROR_CODES = {R.LANE_CRC, R.LANE_TIMEOUT, R.LANE_LATE, R.LANE_SKEWED, R.LANE_MISALIGNED,
               R.LANE_OVERRUN}


def summary(released, status, result=None):
    """Frame summary word of the error log and spy trigger.

    The refinement table's bits and the cause of absent clusters come from `result` when it
    is given.
    """
    bits = [any(code in ERROR_CODES for code in status.lane_code), released.gap is not None,
            status.restart, any(status.lane_seq), any(status.region_overflow),
            status.track_overflow, False, status.road_ded, False, status.coef_ded, released.late]
    word = sum(int(bit) << index for index, bit in enumerate(bits))
    if result is not None:
        word |= (RG.SUMMARY_POLAR_SEC if result.polar_sec else 0) | \
            (RG.SUMMARY_POLAR_DED if result.polar_ded else 0)
        word |= result.matching.summary_cause << MR.SUM_CALO
    return word


def irq_causes(expected):
    """Interrupt causes that the model's frames and counters raise (ECC and spy aside)."""
    frames = expected.frames
    lanes = lane_stats(expected.stats)
    logged = sum(1 for released, status, result in frames if summary(released, status, result))
    causes = [
        any(code in ERROR_CODES for r, _, _ in frames for code in r.lane_code),
        any(r.gap is not None for r, _, _ in frames),
        expected.counters["fifo_dropped"] > 0,
        any(any(s.region_overflow) or s.track_overflow for _, s, _ in frames),
        False, False,
        logged > 32,
        False,
        any(r.late for r, _, _ in frames),
        any(s.restart for _, s, _ in frames) or any(lane["sequence"] for lane in lanes),
        any(lane["cadence"] for lane in lanes),
        False,
        any(result.matching.summary_cause for _, _, result in frames),
    ]
    return sum(int(bit) << index for index, bit in enumerate(causes))
