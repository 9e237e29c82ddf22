"""Time beats, entry lists and refinement frames."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import banks as MB
from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import regs as MR
from fsymodel import spy as MS

from frame_runs import LEAD, FrameRun
from lane_stim import LaneFrame, Schedule

DRIFT_CTRL = MR.DRIFT_CTRL
TIME_EN = P.TIME_EN
REFINE_EN = P.REFINE_EN
ENTRY_PLACES = LN.ENTRY_PLACES
PLACES_PER_BEAT = LN.ENTRIES_PER_BEAT
TIME_BEATS_MAX = LN.TIME_BEATS_MAX
DRIFT_BINS = 16
REFERENCE_ORDER = DR.REFERENCE_ORDER

entry = LN.entry_word
time_flags = LN.time_flags
nominal_address = MB.nominal_address
distance_address = MB.distance_address
spy_entry_address = MS.entries_address


def nominal_word(crossings):
    assert all(-16 <= int(value) <= 15 for value in crossings), crossings
    return DR.pack_nominal(crossings)


def distance_words(table):
    assert all(0 <= int(value) < 16 for value in table), table
    return [DR.pack_distance(table, j) for j in range(MB.DISTANCE_WORDS)]


def spy_words(places):
    """The twelve spy window words of one lane's entry list."""
    padded = list(places) + [0] * (ENTRY_PLACES - len(places))
    return [padded[2 * j] | padded[2 * j + 1] << 16 for j in range(ENTRY_PLACES // 2)]


@dataclass
class TimedFrame:
    """One sector frame with the entry places and time beat count of every lane.

    A lane whose `count` is None sends as many time beats as its places need, and a lane
    whose `flags` is None sends T and its complement.
    """

    hits: np.ndarray
    places: list = field(default_factory=lambda: [[] for _ in range(P.LANES)])
    count: list = field(default_factory=lambda: [None] * P.LANES)
    flags: list = field(default_factory=lambda: [None] * P.LANES)

    def beats(self, lane):
        count = self.count[lane]
        return LN.beats_for_entries(len(self.places[lane])) if count is None else count


class TimedSchedule(Schedule):
    """Sector frames whose lane frames carry time beats."""

    def add_timed(self, number, frame, start, offsets=None):
        offsets = offsets or [0] * P.LANES
        lane_frames = []
        for lane in range(P.LANES):
            beats = LN.lane_frame(number, lane, frame.hits[lane], frame.flags[lane],
                                  frame.places[lane], frame.beats(lane))
            first = start + offsets[lane]
            lane_frames.append(LaneFrame(lane, number & LN.MASK32, beats,
                                         [first + i for i in range(len(beats))]))
        self.frames.append(lane_frames)
        return lane_frames


def plain_frame(hits, flags=0):
    """A frame without time beats whose headers carry `flags`."""
    return TimedFrame(hits, count=[0] * P.LANES, flags=[flags] * P.LANES)


# Segments and their entries

@dataclass
class SuperlayerSegment:
    """The axial or stereo half of a kept region segment, as refinement sees it."""

    superlayer: int
    cell: int
    pattern: int
    vector: int
    wires: list

    def hit_wire(self, layer):
        return self.wires[layer] if self.vector >> layer & 1 else None

    def timed_layers(self, limit=P.LAYERS):
        """Hit layers in the reference order."""
        return [layer for layer in REFERENCE_ORDER if self.vector >> layer & 1][:limit]


def halves(segment, region, shift):
    """Axial and stereo superlayer segments of a kept region segment."""
    cell = segment.wire + segment.phi - P.PHI_CENTER
    full = [[segment.wire + int(shift[segment.lo_axial, l]) for l in range(P.LAYERS)],
            [cell + int(shift[segment.lo_stereo, l]) for l in range(P.LAYERS)]]
    return (SuperlayerSegment(2 * region, segment.wire, segment.lo_axial, segment.hits_axial,
                              full[0]),
            SuperlayerSegment(2 * region + 1, cell, segment.lo_stereo, segment.hits_stereo,
                              full[1]))


def frame_segments(hits, tables, cfg):
    """Kept region lists and the superlayer segments of each lane, by the model."""
    result = F.run_frame(hits, tables, cfg, tracking=False)
    lanes = [[] for _ in range(P.LANES)]
    for region, kept in enumerate(result.region_lists):
        for segment in kept:
            axial, stereo = halves(segment, region, tables.shift)
            lanes[axial.superlayer].append(axial)
            lanes[stereo.superlayer].append(stereo)
    return result.region_lists, lanes


def segment_entries(segments, rng, per_segment=1, skip=()):
    """Entries for the first hit layers of each segment in the reference order.

    Each (layer, wire) is named once, with a random bin; segments in `skip` get none.
    """
    named = set()
    places = []
    for segment in segments:
        if segment in skip:
            continue
        for layer in segment.timed_layers(per_segment):
            key = (layer, segment.wires[layer])
            if key in named:
                continue
            named.add(key)
            places.append(entry(layer, segment.wires[layer], int(rng.integers(0, DRIFT_BINS))))
    return places


def noise_entries(hits, lane, rng, count, avoid=()):
    """Valid entries naming wires of the lane that hold no hit."""
    wires = hits.shape[-1]
    places = []
    while len(places) < count:
        layer = int(rng.integers(0, P.LAYERS))
        wire = int(rng.integers(0, wires))
        if hits[lane, layer, wire] or (layer, wire) in avoid:
            continue
        places.append(entry(layer, wire, int(rng.integers(0, DRIFT_BINS))))
    return places


# Roads and coefficients for directed tracks

def link_rows(build, frames_lists, links, classes):
    """Roads with one-position windows from (inner, middle, outer) list indexes per frame.

    `links[f]` lists the index triples of frame f in road entry order. Rows shared by
    several frames take the union of their entries, up to eight.
    """
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    used = {}
    for lists, triples in zip(frames_lists, links):
        inner, middle, outer = lists
        for i, m, o in triples:
            segment = inner[i]
            row = (segment.position, segment.lo_axial >> 1)
            entries = used.setdefault(row, [])
            key = (middle[m].position, outer[o].position)
            if key in [k for k, _ in entries]:
                continue
            assert len(entries) < P.ROAD_ENTRIES, f"road row {row} is full"
            class_id = classes[len(entries) % len(classes)]
            entries.append((key, F.encode_road(key[0], 1, key[1], 1, class_id)))
    for (position, slope_bin), entries in used.items():
        for index, (_, word) in enumerate(entries):
            roads[position, slope_bin, index] = word
    return roads


def sensitive_coefficients(rng, classes, base=400, low=1024, high=3072):
    """Coefficients of 1/4 to 3/4 of a code per 1/16 cell, so that a correction shows."""
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    for class_id in classes:
        for code in range(P.CODES):
            coefs[class_id, 7 * code] = rng.integers(-base, base + 1)
            size = rng.integers(low, high + 1, P.FIT_TERMS)
            sign = rng.choice((-1, 1), P.FIT_TERMS)
            coefs[class_id, 7 * code + 1: 7 * code + 7] = size * sign
    return coefs


# Frame runs with time beats

class DriftRun(FrameRun):
    """A frame run whose sector frames are TimedFrames; keeps every lane's places by number."""

    def __init__(self, test, first_number=0):
        super().__init__(test, first_number)
        self.places = {}

    def send_timed(self, frames, start=None, period=32, offsets=None, edit=None):
        """Schedule TimedFrames `period` cycles apart; return (numbers, last cycle, lane frames)."""
        start = self.bench.cycle + LEAD if start is None else start
        plan = TimedSchedule(self.build)
        numbers = []
        for index, frame in enumerate(frames):
            plan.add_timed(self.number, frame, start + index * period, offsets)
            self.places[self.number] = [list(frame.places[lane]) + [0] * (
                ENTRY_PLACES - len(frame.places[lane])) for lane in range(P.LANES)]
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
        return numbers, last, plan.frames


# Directed layouts of one track

def track_layout(build, rng, tables, cfg, tries=200):
    """One region segment in each region, linked by one road; return (hits, lists, lanes)."""
    shift = tables.shift
    for _ in range(tries):
        hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
        for region in range(P.REGIONS):
            cell = int(rng.integers(16, build.wires - 16))
            pattern = int(rng.integers(0, build.slopes))
            phi = int(rng.integers(5, 12))
            for superlayer, start in ((2 * region, cell), (2 * region + 1, cell + phi - P.PHI_CENTER)):
                for layer in range(P.LAYERS):
                    hits[superlayer, layer, start + int(shift[pattern, layer])] = True
        lists, lanes = frame_segments(hits, tables, cfg)
        if all(len(kept) == 1 for kept in lists):
            return hits, lists, lanes
    raise RuntimeError("no layout with one region segment per region")


def edge_layout(build, tables, cfg):
    """A track whose inner segments use wire 0 and whose outer segments use wire W-1.

    Pattern 4 (offsets 0, 0, 0, -1, -1, -1) at cell 1 hits wire 0 in layers 3 to 5, and at
    cell W-1 hits the last wire in layers 0 to 2.
    """
    shift = tables.shift
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    cells = (1, build.wires // 2, build.wires - 1)
    for region, cell in enumerate(cells):
        for superlayer in (2 * region, 2 * region + 1):
            for layer in range(P.LAYERS):
                hits[superlayer, layer, cell + int(shift[4, layer])] = True
    lists, lanes = frame_segments(hits, tables, cfg)
    assert all(len(kept) == 1 for kept in lists), f"edge layout keeps {[len(k) for k in lists]}"
    inner, outer = lanes[0][0], lanes[4][0]
    assert 0 in [inner.hit_wire(l) for l in range(P.LAYERS)], f"inner wires {inner.wires}"
    assert build.wires - 1 in [outer.hit_wire(l) for l in range(P.LAYERS)], \
        f"outer wires {outer.wires}"
    return hits, lists, lanes
