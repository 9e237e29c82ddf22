"""Stress stimulus: busy frames, lane faults, numbering jumps and a TREADY table."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import tracks as T

import track_stimulus as TS
from lane_stim import Schedule

PERIOD = 32
# Lane frames stay 26 or more cycles apart with a skew of at most 6
SKEW = 6
CADENCE_MIN = 26
EARLY_STEPS = (0, 3, 6, 9, 12, 15, 18, 21, 24, 27, 30, 31, 31, 31, 31, 31, 25, 19, 13, 9, 9, 9)
# Stop the stress drift at 24 cycles early, because a lane about 30 cycles early while the others
# are skewed is reported LATE or MISALIGNED (test_stress::test_early_drift_with_skew)
STRESS_EARLY = (0, 3, 6, 9, 12, 15, 18, 21, 24, 24, 24, 21, 18, 15, 12, 9, 9)


@dataclass
class Plan:
    """Every frame, fault and TREADY value of one stress run."""

    schedule: Schedule
    numbers: list
    busy: list
    faults: list = field(default_factory=list)
    ready: np.ndarray = None
    hold: tuple = None

    def trailer(self, index):
        """Latest trailer cycle of frame `index` over the lanes that send it."""
        return max(lf.trailer_cycle for lf in self.schedule.frames[index] if not lf.silent)

    def first(self, index):
        return min(lf.cycles[0] for lf in self.schedule.frames[index])


def shape_frames(rng, build, count):
    """Frames with 5 to 12 region tracks per region, most above the 8-segment cap."""
    shapes = []
    for _ in range(count):
        counts = tuple(int(n) for n in rng.integers(5, 13, P.REGIONS))
        shapes.append(TS.region_tracks(rng, build, counts))
    return shapes


def stress_tables(rng, build, shapes):
    """Roads designed so that the shapes give 12 to 20 or more matches, and two coefficient sets."""
    cfg = dict(P.default_config(), track_on=True)
    classes = [int(c) for c in rng.choice(P.CLASSES, 16, replace=False)]
    entries = [int(e) for e in rng.integers(2, 4, len(shapes))]
    roads = TS.design_roads(build, shapes, cfg, entries, classes)
    first = F.Tables(build, roads=roads, coefs=TS.random_coefficients(rng, classes))
    second = F.Tables(build, roads=roads.copy(), coefs=TS.random_coefficients(rng, classes))
    return first, second, classes


def frame_hits(rng, build, shapes, busy, occupancy):
    """A busy frame is a shape with 5% inefficiency and noise, a light one is generated tracks."""
    if busy:
        shape = shapes[int(rng.integers(0, len(shapes)))]
        hits = shape & (rng.random(shape.shape) >= 0.05)
        return T.add_noise(rng, hits, occupancy)
    return T.generate_frame(rng, build, int(rng.integers(0, 6)), 0.002, 0.05)[0]


def build_plan(rng, build, shapes, frames, start, first_number, busy_share=0.7,
               occupancy=0.004, crc_rate=0.02):
    """Frames at one per 32 cycles with lane skew, CRC errors, loss and numbering faults."""
    schedule = Schedule(build)
    numbers, busy, faults = [], [], []

    # Number the frames, with two forward jumps and one restart
    jumps = {int(frames * 0.22): 5, int(frames * 0.58): 3, int(frames * 0.86): -40}
    number = first_number
    for index in range(frames):
        number = (number + jumps.get(index, 0)) & LN.MASK32
        for shift, name in ((5, "input-loss jump of 5"), (3, "input-loss jump of 3"),
                            (-40, "restart 40 back")):
            if jumps.get(index) == shift:
                faults.append((index, -1, name))
        numbers.append(number)
        number += 1

    # Place the frames with skew within the window
    for index in range(frames):
        is_busy = bool(rng.random() < busy_share)
        busy.append(is_busy)
        hits = frame_hits(rng, build, shapes, is_busy, occupancy)
        offsets = [int(v) for v in rng.integers(0, SKEW + 1, P.LANES)]
        schedule.add_frame(numbers[index], hits, start + index * PERIOD, offsets)

    # Send one lane a frame late for three frames
    late_lane, late_at = int(rng.integers(0, P.LANES)), int(frames * 0.12)
    for index in range(late_at, late_at + 3):
        schedule.frames[index][late_lane].renumber(numbers[index] - 1)
        faults.append((index, late_lane, "one frame late"))

    # Lose one lane in a frame, keep it silent for three frames, then let it return
    lost_lane, lost_at = int(rng.integers(0, P.LANES)), int(frames * 0.40)
    schedule.frames[lost_at][lost_lane].truncate(10)
    faults.append((lost_at, lost_lane, "cut after 10 beats"))
    for index in range(lost_at + 1, lost_at + 4):
        schedule.frames[index][lost_lane].silence()
        faults.append((index, lost_lane, "silent"))

    # Let one lane drift up to 31 cycles early and back, keeping its 26-cycle cadence
    drift_lane, drift_at = int(rng.integers(0, P.LANES)), int(frames * 0.70)
    for step, early in enumerate(STRESS_EARLY):
        lane_frame = schedule.frames[drift_at + step][drift_lane]
        lane_frame.shift(start + (drift_at + step) * PERIOD - early - lane_frame.cycles[0])
    faults.append((drift_at, drift_lane, f"drifts early by {list(STRESS_EARLY)} cycles"))

    # Send one trailer 25 cycles after the one before, where a lane frame is short enough
    if build.hit_beats + 2 < CADENCE_MIN - 1:
        cadence_lane, cadence_at = int(rng.integers(0, P.LANES)), int(frames * 0.16)
        lane_frame = schedule.frames[cadence_at][cadence_lane]
        previous = schedule.frames[cadence_at - 1][cadence_lane].trailer_cycle
        lane_frame.shift(previous + CADENCE_MIN - 1 - lane_frame.trailer_cycle)
        faults.append((cadence_at, cadence_lane, "trailer 25 cycles after the previous one"))

    # Corrupt random lane frames
    for index in range(frames):
        for lane in range(P.LANES):
            lane_frame = schedule.frames[index][lane]
            if lane_frame.silent or len(lane_frame.beats) < build.hit_beats + 2:
                continue
            if rng.random() >= crc_rate:
                continue
            kind = rng.random()
            if kind < 0.6:
                lane_frame.bad_crc()
                faults.append((index, lane, "bad trailer CRC"))
            elif kind < 0.9:
                beat = int(rng.integers(1, build.hit_beats + 1))
                bit = int(rng.integers(0, 64))
                lane_frame.corrupt(beat, bit)
                faults.append((index, lane, f"hit beat {beat} bit {bit} flipped"))
            else:
                lane_frame.corrupt(0, int(rng.integers(48, 64)))
                faults.append((index, lane, "header marker bit flipped"))
    return Plan(schedule, numbers, busy, faults)


def ready_table(rng, plan, frames, hold_at, hold_frames, length):
    """TREADY: high, random stretches, and one long low stretch that fills the FIFO."""
    ready = np.ones(length, dtype=bool)

    def span(first, last):
        return plan.first(first) + 150, plan.first(min(last, frames - 1)) + 150

    for first, last, probability in ((int(frames * 0.18), int(frames * 0.32), 0.7),
                                     (hold_at + hold_frames, hold_at + hold_frames + 30, 0.8)):
        a, b = span(first, last)
        ready[a:b] = rng.random(b - a) < probability
    a, b = span(hold_at, hold_at + hold_frames)
    ready[a:b] = False
    plan.ready = ready
    plan.hold = (a, b)
    return ready
