"""Stress stimulus: busy frames, lane faults, numbering jumps and a TREADY table."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import tracks as T

import track_stimulus as TS
from lane_stim import Schedule, plane_entries

PERIOD = 32
# Lane frames stay 26 or more cycles apart with a skew of at most 6
SKEW = 6
CADENCE_MIN = 26
EARLY_STEPS = (0, 3, 6, 9, 12, 15, 18, 21, 24, 27, 30, 31, 31, 31, 31, 31, 25, 19, 13, 9, 9, 9)
# Stop the stress drift at 24 cycles early, because a lane about 30 cycles early while the others
# are skewed is reported LATE or MISALIGNED (test_stress::test_early_drift_with_skew)
STRESS_EARLY = (0, 3, 6, 9, 12, 15, 18, 21, 24, 24, 24, 21, 18, 15, 12, 9, 9)
LANE_TIMEOUT = 32
STALL_STEP = 12
# The stalled lanes of the late frame time out this long after the anchor, past the frame's FIFO
# entry cycle, so that the frame is late whatever the pipeline
LATE_CLOSE = 152
LATE_SILENT = 5
# Time beats move a trailer later, so a lane's skew plus its T stays within the window
WINDOW = 8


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
        lane_frames = self.schedule.frames[index]
        sent = [lf for lf in lane_frames if not lf.silent] or lane_frames
        return max(lf.trailer_cycle for lf in sent)

    def first(self, index):
        return min(lf.cycles[0] for lf in self.schedule.frames[index])


def stall(lane_frame, last):
    """Send the header and hit beats up to cycle `last`, at most STALL_STEP apart where the frame
    has beats enough, then stop short of the trailer."""
    start = lane_frame.cycles[0]
    count = min(max(1, -(-(last - start) // STALL_STEP)), len(lane_frame.cycles) - 2)
    assert (last - start) / count < LANE_TIMEOUT, "stalled beats would time out"
    lane_frame.cycles = [start + (i * (last - start)) // count for i in range(len(lane_frame.cycles))]
    lane_frame.truncate(1 + count)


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


def add_time_beats(rng, schedule, kept, start):
    """Give whole, untouched lane frames 0 to 6 time beats with entries of their own hits.

    A lane frame gets at most as many time beats as fit before the lane's next header and as
    keep its trailer within the window of the sector frame's start. Return the count per T.
    """
    build = schedule.build
    length = build.hit_beats + 2
    counts = [0] * 7
    for lane in range(P.LANES):
        sent = [(index, lane_frame) for index, frames in enumerate(schedule.frames)
                for lane_frame in frames[lane:lane + 1] if not lane_frame.silent]
        for position, (index, lane_frame) in enumerate(sent):
            cycles = lane_frame.cycles
            whole = len(cycles) == length and cycles[-1] - cycles[0] == length - 1
            if not whole or (index, lane) in kept:
                continue
            room = 6
            if position + 1 < len(sent):
                room = min(room, sent[position + 1][1].cycles[0] - cycles[-1] - 1)
            skew = cycles[0] - (start + index * PERIOD)
            room = min(room, WINDOW - skew)
            if room <= 0:
                continue
            count = int(rng.integers(0, room + 1))
            hits = schedule.hits[index]
            entries = plane_entries(rng, hits)[lane][:4 * count]
            lane_frame.beats = LN.lane_frame(lane_frame.number, lane, hits[lane], entries=entries,
                                             time_count=count)
            lane_frame.cycles = [cycles[0] + i for i in range(len(lane_frame.beats))]
            counts[count] += 1
    return counts


def build_plan(rng, build, shapes, frames, start, first_number, busy_share=0.7,
               occupancy=0.004, crc_rate=0.02, skipping=(), time_beats=False):
    """Frames at one per 32 cycles with lane skew, CRC errors, loss and numbering faults.

    Frames whose index lies in the range `skipping` each skip one frame number, so that every
    one brings an input-loss gap record. With `time_beats` lane frames carry 0 to 6 time beats.
    """
    schedule = Schedule(build)
    schedule.hits = []
    numbers, busy, faults = [], [], []
    kept = set()

    # Number the frames, with two forward jumps, one restart and a run of skips
    jumps = {int(frames * 0.22): 5, int(frames * 0.58): 3, int(frames * 0.86): -40}
    if skipping:
        for index in range(*skipping):
            jumps[index] = jumps.get(index, 0) + 1
        faults.append((skipping[0], -1, f"one number skipped by each frame up to frame {skipping[1] - 1}"))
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
        schedule.add_frame(numbers[index], hits, start + index * PERIOD, offsets,
                           time_counts=[0] * P.LANES if time_beats else None)
        schedule.hits.append(hits)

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

    # Run one lane two frames ahead while the others stall in a frame, so its third header overruns
    ahead_lane, ahead_at = int(rng.integers(0, P.LANES)), int(frames * 0.34)
    lane_frames = schedule.frames
    first = lane_frames[ahead_at][ahead_lane].trailer_cycle
    second = lane_frames[ahead_at + 1][ahead_lane]
    second.shift(first + CADENCE_MIN - second.trailer_cycle)
    third = lane_frames[ahead_at + 2][ahead_lane]
    third.shift(second.trailer_cycle + 1 - third.cycles[0])
    for lane in range(P.LANES):
        kept.update((ahead_at + step, lane) for step in range(3))
        if lane == ahead_lane:
            continue
        stall(lane_frames[ahead_at][lane], second.trailer_cycle + 2 - LANE_TIMEOUT)
        lane_frames[ahead_at + 1][lane].silence()
        lane_frames[ahead_at + 2][lane].silence()
    faults.append((ahead_at, ahead_lane, "two frames ahead while the other lanes stall, third header "
                                         "overruns"))

    # Let the other lanes stall in a frame until they time out 152 cycles after one lane's trailer.
    # Silence the frames whose headers would come before that time-out, because the lane alone
    # would overrun on them
    alone_lane, alone_at = int(rng.integers(0, P.LANES)), int(frames * 0.52)
    anchor = lane_frames[alone_at][alone_lane].trailer_cycle
    for lane in range(P.LANES):
        kept.update((alone_at + step, lane) for step in range(LATE_SILENT + 1))
        for step in range(2, LATE_SILENT + 1):
            lane_frames[alone_at + step][lane].silence()
        if lane != alone_lane:
            stall(lane_frames[alone_at][lane], anchor + LATE_CLOSE - LANE_TIMEOUT)
            lane_frames[alone_at + 1][lane].silence()
    faults.append((alone_at, alone_lane, f"alone while the other lanes time out {LATE_CLOSE} cycles "
                                         f"after its trailer, so this frame and the next, which closes "
                                         f"in the cycle after, are late"))

    # Send one trailer 25 cycles after the one before, where a lane frame is short enough
    if build.hit_beats + 2 < CADENCE_MIN - 1:
        cadence_lane, cadence_at = int(rng.integers(0, P.LANES)), int(frames * 0.16)
        lane_frame = schedule.frames[cadence_at][cadence_lane]
        previous = schedule.frames[cadence_at - 1][cadence_lane].trailer_cycle
        lane_frame.shift(previous + CADENCE_MIN - 1 - lane_frame.trailer_cycle)
        faults.append((cadence_at, cadence_lane, "trailer 25 cycles after the previous one"))

    # Add time beats ahead of the corruption, which must hit the final beats
    if time_beats:
        counts = add_time_beats(rng, schedule, kept, start)
        faults.append((0, -1, f"lane frames with T = 0 to 6: {counts}"))

    # Corrupt random lane frames
    for index in range(frames):
        for lane in range(P.LANES):
            lane_frame = schedule.frames[index][lane]
            if lane_frame.silent or len(lane_frame.cycles) < build.hit_beats + 2 or (index, lane) in kept:
                continue
            if rng.random() >= crc_rate:
                continue
            kind = rng.random()
            if kind < 0.6:
                lane_frame.bad_crc()
                faults.append((index, lane, "bad trailer CRC"))
            elif kind < 0.9:
                beat = int(rng.integers(1, len(lane_frame.beats) - 1))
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
