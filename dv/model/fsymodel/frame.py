"""Frame algorithm: hits to segments, region segments, tracks."""

from dataclasses import dataclass, field

import numpy as np

from . import calo as CA
from . import drift as DR
from . import params as P
from . import polar as PL
from . import records as R
from . import share as SH


def shifted(array, offset):
    """Return out[..., w] = array[..., w + offset], zero outside the wires."""
    out = np.zeros_like(array)
    if offset > 0:
        out[..., :-offset] = array[..., offset:]
    elif offset < 0:
        out[..., -offset:] = array[..., :offset]
    else:
        out[...] = array
    return out


def apply_mask(hits, dead, hot):
    """Remove hot and dead wires' hits; return (hits, dead bits)."""
    hits = np.asarray(hits, dtype=bool)
    dead = np.broadcast_to(np.asarray(dead, dtype=bool), hits.shape)
    hot = np.broadcast_to(np.asarray(hot, dtype=bool), hits.shape)
    return hits & ~hot & ~dead, dead.copy()


def noise_filter(hits, bleed, minimum):
    """Keep a hit when at least `minimum` layers have a hit within `bleed` wires.

    hits has shape (..., layers, wires) and may carry leading dimensions.
    """
    spread = np.zeros_like(hits)
    for delta in range(-bleed, bleed + 1):
        spread |= shifted(hits, delta)
    layers_near = spread.sum(axis=-2, dtype=np.int8)
    return hits & (layers_near >= minimum)[..., None, :]


def find(hits, dead, table, credit):
    """Shift and sum every pattern.

    Return counts (..., slopes, wires) and layer-hit vectors of the same shape.
    """
    slopes = table.shape[-2]
    shape = hits.shape[:-2] + (slopes, hits.shape[-1])
    counts = np.zeros(shape, dtype=np.int8)
    vectors = np.zeros(shape, dtype=np.int8)
    for slope in range(slopes):
        real = np.zeros(hits.shape[:-2] + hits.shape[-1:], dtype=np.int8)
        dead_bits = np.zeros_like(real)
        for layer in range(P.LAYERS):
            offset = int(table[slope, layer])
            hit = shifted(hits[..., layer, :], offset)
            real += hit
            vectors[..., slope, :] |= hit.astype(np.int8) << layer
            dead_bits += shifted(dead[..., layer, :], offset)
        counts[..., slope, :] = real + np.minimum(dead_bits, credit)
    return counts, vectors


@dataclass
class Segments:
    """Suppressor output per cell: (..., wires) arrays."""

    count: np.ndarray
    lo: np.ndarray
    hi: np.ndarray
    hits: np.ndarray
    passed: np.ndarray
    valid: np.ndarray


def suppress(counts, vectors, minimum):
    """Best slope range per cell, threshold, neighbour suppression."""
    slopes = counts.shape[-2]
    best = counts.max(axis=-2)
    reach = counts == best[..., None, :]
    lo = reach.argmax(axis=-2)
    hi = slopes - 1 - reach[..., ::-1, :].argmax(axis=-2)
    hits = np.take_along_axis(vectors, lo[..., None, :], axis=-2)[..., 0, :]
    minimum = np.asarray(minimum)[..., None]
    passed = best >= minimum

    # Judge every cell on the unsuppressed counts
    right_pass = shifted(passed, 1)
    left_pass = shifted(passed, -1)
    by_right = right_pass & (shifted(best, 1) >= best)
    by_left = left_pass & (shifted(best, -1) > best)
    valid = passed & ~by_right & ~by_left
    return Segments(best, lo.astype(np.int8), hi.astype(np.int8),
                    hits, passed, valid)


@dataclass
class RegionCells:
    """Pairer output per axial cell: (..., wires) arrays."""

    valid: np.ndarray
    phi: np.ndarray
    sum: np.ndarray
    lo_axial: np.ndarray
    lo_stereo: np.ndarray
    hits_axial: np.ndarray
    hits_stereo: np.ndarray


def pair(axial, stereo, tolerance, minimum):
    """Pair axial and stereo survivors over the 16 phi offsets."""
    best_sum = np.full(axial.count.shape, -1, dtype=np.int16)
    best_phi = np.zeros(axial.count.shape, dtype=np.int8)
    lo_stereo = np.zeros_like(axial.lo)
    hits_stereo = np.zeros_like(axial.hits)
    total_a = axial.count.astype(np.int16)
    for phi in range(P.PHI_OFFSETS):
        delta = phi - P.PHI_CENTER
        valid_s = shifted(stereo.valid, delta)
        lo_s = shifted(stereo.lo, delta)
        hi_s = shifted(stereo.hi, delta)
        total = total_a + shifted(stereo.count, delta)
        ok = (axial.valid & valid_s
              & (axial.lo <= hi_s + tolerance)
              & (lo_s <= axial.hi + tolerance)
              & (total >= minimum))

        # Keep the first offset that reaches the best sum
        better = ok & (total > best_sum)
        best_sum = np.where(better, total, best_sum)
        best_phi = np.where(better, phi, best_phi)
        lo_stereo = np.where(better, lo_s, lo_stereo)
        hits_stereo = np.where(better, shifted(stereo.hits, delta),
                               hits_stereo)
    valid = best_sum >= 0
    return RegionCells(valid, best_phi, np.maximum(best_sum, 0),
                       axial.lo.copy(), lo_stereo, axial.hits.copy(),
                       hits_stereo)


@dataclass
class RegionSegment:
    wire: int
    phi: int
    sum: int
    lo_axial: int
    lo_stereo: int
    hits_axial: int
    hits_stereo: int

    @property
    def position(self):
        return self.wire >> 1


def compact(cells, old=None):
    """Return (kept list, saturated count, overflow) for one region.

    old, a function of a RegionSegment, marks the segments that the union
    found again; the new ones are kept first.
    """
    wires = np.flatnonzero(cells.valid)
    found = [RegionSegment(int(w), int(cells.phi[w]), int(cells.sum[w]),
                           int(cells.lo_axial[w]), int(cells.lo_stereo[w]),
                           int(cells.hits_axial[w]),
                           int(cells.hits_stereo[w]))
             for w in wires]
    if old is None:
        kept = found[: P.SEG_CAP]
    else:
        new = [s for s in found if not old(s)][: P.SEG_CAP]
        fill = [s for s in found if old(s)][: P.SEG_CAP - len(new)]
        kept = sorted(new + fill, key=lambda s: s.wire)
    return kept, min(len(found), 15), len(found) > P.SEG_CAP


@dataclass(frozen=True)
class Mark:
    """A region segment that a match used, in the extended positions."""

    region: int
    position: int
    phi: int


def within(position, phi, marks, pos_tol, phi_tol):
    """True when a mark lies within the position and phi tolerances."""
    return any(abs(position - m.position) <= pos_tol
               and abs(phi - m.phi) <= phi_tol for m in marks)


@dataclass
class Window:
    """What frame F compares with frame F-1 when F's union was formed."""

    pos_tol: int
    phi_tol: int
    kept_lists: list
    marks: list

    def old(self, region, segment):
        marks = [Mark(region, s.position, s.phi)
                 for s in self.kept_lists[region]]
        return within(segment.position, segment.phi, marks, self.pos_tol,
                      self.phi_tol)

    def seen(self, region, segment):
        marks = [m for m in self.marks if m.region == region]
        return within(segment.position, segment.phi, marks, self.pos_tol,
                      self.phi_tol)


def union_window(previous, cfg):
    """The Window of a frame with a union, given F-1's FrameResult."""
    _, pos_tol, phi_tol = P.window_fields(cfg.get("window_ctrl", 0))
    return Window(pos_tol, phi_tol, previous.region_lists, previous.marks)


def wire_list(segment, table_axial, table_stereo):
    """Return 0-based wires per layer (None where no hit) of a region segment."""
    stereo_cell = segment.wire + segment.phi - P.PHI_CENTER
    axial = [segment.wire + int(table_axial[segment.lo_axial, layer])
             if segment.hits_axial >> layer & 1 else None
             for layer in range(P.LAYERS)]
    stereo = [stereo_cell + int(table_stereo[segment.lo_stereo, layer])
              if segment.hits_stereo >> layer & 1 else None
              for layer in range(P.LAYERS)]
    return axial, stereo


# Road entry fields: (name, low bit, width)
ROAD_FIELDS = (("valid", 0, 1), ("middle_low", 1, 7), ("middle_len", 8, 3),
               ("outer_low", 11, 7), ("outer_len", 18, 3), ("class_id", 21, 10))


def decode_road(word):
    """Split a 32-bit road word; lengths are stored minus one."""
    entry = {name: (int(word) >> low) & ((1 << width) - 1)
             for name, low, width in ROAD_FIELDS}
    entry["middle_len"] += 1
    entry["outer_len"] += 1
    return entry


def encode_road(middle_low, middle_len, outer_low, outer_len, class_id):
    """Build a valid 32-bit road word."""
    values = {"valid": 1, "middle_low": middle_low,
              "middle_len": middle_len - 1, "outer_low": outer_low,
              "outer_len": outer_len - 1, "class_id": class_id}
    word = 0
    for name, low, width in ROAD_FIELDS:
        assert 0 <= values[name] < (1 << width), name
        word |= values[name] << low
    return word


@dataclass
class Match:
    offsets: tuple
    class_id: int
    position: int
    bin: int
    entry: int
    indexes: tuple = (0, 0, 0)
    corrections: tuple = (0,) * P.FIT_TERMS
    refined: bool = False
    halo: tuple = (False, False, False)

    @property
    def road_address(self):
        return (self.position << 6) | (self.bin << 3) | self.entry


def lowest_in_window(segments, low, length):
    """Return the index of the kept segment with the lowest position in the window."""
    for index, segment in enumerate(segments):
        if low <= segment.position < low + length:
            return index
    return None


# Road bank window modes
ABSOLUTE = 0
RELATIVE = 1
LOW_BITS = 7


def window_start(low, position, mode):
    """Start of a road window for an inner segment at `position`."""
    if mode == ABSOLUTE:
        return low
    delta = (low - position) % (1 << LOW_BITS)
    if delta >= 1 << (LOW_BITS - 1):
        delta -= 1 << LOW_BITS
    return position + delta


def candidates(kept, halo, seen=None):
    """Rows (segment, index, halo, seen) of the lower halo, kept list and
    upper halo.

    A kept segment's index is its place in the kept list and a halo
    segment's its band position. seen, a function of a segment, gives its
    seen bit.
    """
    lower, upper = halo if halo is not None else ([], [])
    seen = seen or (lambda segment: False)
    return ([(s, s.band_position, True, seen(s)) for s in lower]
            + [(s, index, False, seen(s)) for index, s in enumerate(kept)]
            + [(s, s.band_position, True, seen(s)) for s in upper])


def lowest_candidate(rows, low, length, inner_seen=None):
    """The row with the lowest position in the window, or None.

    With inner_seen given, a row whose seen bit equals it is taken first.
    """
    inside = [row for row in rows if low <= row[0].position < low + length]
    if inner_seen is not None:
        preferred = [row for row in inside if row[3] == inner_seen]
        inside = preferred or inside
    return inside[0] if inside else None


@dataclass
class Linking:
    """Road linker results of one frame."""

    matches: list
    overflow: bool
    road_ded: bool
    repeats: list = field(default_factory=list)
    marks: list = field(default_factory=list)


def link(lists, roads, road_ded, wires, corrections=None, halo=None,
         mode=ABSOLUTE):
    """Road linker. Return (matches, overflow, road double-bit flag).

    corrections, from drift.refine_lists, gives each match its fit offset
    corrections and refined flag. halo, from share.halo_segments, gives per
    region the lower and upper halo segments, and mode is the table bank's
    window mode.
    """
    linking = link_frame(lists, roads, road_ded, wires, corrections, halo,
                         mode)
    return linking.matches, linking.overflow, linking.road_ded


def link_frame(lists, roads, road_ded, wires, corrections=None, halo=None,
               mode=ABSOLUTE, window=None):
    """Road linker with two-frame mode; return a Linking.

    window, a Window, gives the seen bits of a frame with a union. Repeats
    are kept apart from the matches, and both mark their segments.
    """
    inner, middle, outer = lists
    halo = halo or [None] * P.REGIONS
    seen = [(lambda s, r=region: window.seen(r, s)) if window else None
            for region in range(P.REGIONS)]
    middle_rows = candidates(middle, halo[1], seen[1])
    outer_rows = candidates(outer, halo[2], seen[2])
    linking = Linking([], False, False)
    matches = linking.matches
    marked = {}
    for inner_index, segment in enumerate(inner):
        position, slope_bin = segment.position, segment.lo_axial >> 1
        inner_seen = bool(window and window.seen(0, segment))
        for entry_index in range(P.ROAD_ENTRIES):
            if road_ded[position, slope_bin, entry_index]:
                linking.road_ded = True
                continue
            entry = decode_road(roads[position, slope_bin, entry_index])
            if not entry["valid"]:
                continue
            mid_row = lowest_candidate(
                middle_rows, window_start(entry["middle_low"], position, mode),
                entry["middle_len"], inner_seen)
            out_row = lowest_candidate(
                outer_rows, window_start(entry["outer_low"], position, mode),
                entry["outer_len"], inner_seen)
            if mid_row is None or out_row is None:
                continue
            (mid, mid_index, mid_halo, mid_seen), \
                (out, out_index, out_halo, out_seen) = mid_row, out_row
            repeat = inner_seen and mid_seen and out_seen
            if not repeat and len(matches) == P.TRACK_CAP:
                linking.overflow = True
                continue
            for region, used in enumerate((segment, mid, out)):
                marked[Mark(region, used.position, used.phi)] = True
            indexes = (inner_index, mid_index, out_index)
            marks = (False, mid_halo, out_halo)

            # Halo segments carry no corrections
            pairs = [corrections[region][index]
                     if corrections and not marks[region] else
                     (DR.UNREFINED, DR.UNREFINED)
                     for region, index in enumerate(indexes)]
            offsets = (segment.wire - wires // 2,
                       segment.phi - P.PHI_CENTER,
                       mid.wire - segment.wire,
                       mid.phi - P.PHI_CENTER,
                       out.wire - segment.wire,
                       out.phi - P.PHI_CENTER)
            match = Match(
                offsets, entry["class_id"], position, slope_bin, entry_index,
                indexes, DR.fit_corrections(pairs),
                all(a.refined and s.refined for a, s in pairs), marks)
            (linking.repeats if repeat else matches).append(match)
    linking.marks = list(marked)
    return linking


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value)), not -top - 1 <= value <= top


@dataclass
class Track:
    momentum: int
    polar: int
    azimuth: int
    road_address: int
    saturated: bool
    coef_error: bool
    refined: bool = False


def fit_offsets(match):
    """The six 14-bit fit offsets in 1/16 cell, corrections included."""
    offsets = []
    for cells, correction in zip(match.offsets, match.corrections):
        value = DR.SUBCELL * cells + correction
        assert -(1 << 13) <= value < 1 << 13, value
        offsets.append(value)
    return offsets


def fit(match, coefs, coef_ded):
    """Linearized fit of one match against its coefficient class row."""
    if coef_ded[match.class_id]:
        return Track(0, 0, 0, match.road_address, False, True, match.refined)
    row = [int(value) for value in coefs[match.class_id]]
    offsets = fit_offsets(match)
    codes = []
    any_saturated = False
    for code in range(P.CODES):
        acc = row[code * 7] << P.FIT_SCALE
        for term in range(P.FIT_TERMS):
            acc += row[code * 7 + 1 + term] * offsets[term]
        value, saturated = saturate((acc + (1 << (P.FIT_SCALE - 1)))
                                    >> P.FIT_SCALE, P.CODE_BITS)
        codes.append(value)
        any_saturated |= saturated
    return Track(*codes, match.road_address, any_saturated, False,
                 match.refined)


@dataclass
class Tables:
    """Everything a frame reads besides its hits."""

    build: P.Build
    shift: np.ndarray = None
    dead: np.ndarray = None
    hot: np.ndarray = None
    roads: np.ndarray = None
    road_ded: np.ndarray = None
    coefs: np.ndarray = None
    coef_ded: np.ndarray = None
    road_errors: np.ndarray = None
    coef_errors: np.ndarray = None
    nominal: np.ndarray = None
    distance: np.ndarray = None
    road_mode: int = ABSOLUTE
    polar: np.ndarray = None
    polar_bins: PL.Bins = None
    polar_errors: np.ndarray = None
    predict: list = None

    def __post_init__(self):
        b = self.build
        plane = (P.SUPERLAYERS, P.LAYERS, b.wires)
        if self.shift is None:
            self.shift = b.default_shift_table()
        if self.nominal is None or self.distance is None:
            nominal, distance = DR.default_tables(b)
            self.nominal = nominal if self.nominal is None else self.nominal
            self.distance = distance if self.distance is None \
                else self.distance
        if self.dead is None:
            self.dead = np.zeros(plane, dtype=bool)
        if self.hot is None:
            self.hot = np.zeros(plane, dtype=bool)
        road_shape = (b.positions, b.slope_bins, P.ROAD_ENTRIES)
        if self.roads is None:
            self.roads = np.zeros(road_shape, dtype=np.uint32)
        if self.road_ded is None:
            self.road_ded = np.zeros(road_shape, dtype=bool)
        if self.coefs is None:
            self.coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
        if self.coef_ded is None:
            self.coef_ded = np.zeros(P.CLASSES, dtype=bool)
        if self.road_errors is None:
            self.road_errors = np.zeros(road_shape, dtype=np.int8)
        if self.coef_errors is None:
            self.coef_errors = np.zeros((P.CLASSES, P.COEF_WORDS),
                                        dtype=np.int8)
        if self.polar is None:
            self.polar = PL.empty_table()
        if self.polar_bins is None:
            self.polar_bins = PL.Bins()
        if self.polar_errors is None:
            self.polar_errors = np.zeros(PL.WORDS, dtype=np.int8)
        if self.predict is None:
            self.predict = CA.empty_table()

    def road_uncorrectable(self):
        """Road entries that read with a double-bit error."""
        return self.road_ded | (self.road_errors >= 2)

    def coef_uncorrectable(self):
        """Classes with a double-bit error in any of their words."""
        return self.coef_ded | (self.coef_errors >= 2).any(axis=1)


def segment_stage(hits, tables, cfg):
    """Mask, filter, find and suppress; hits may carry leading dimensions.

    hits has shape (..., superlayers, layers, wires).
    """
    real, dead = apply_mask(hits, tables.dead, tables.hot)
    real = noise_filter(real, cfg["bleed"], cfg["filter_min"])
    counts, vectors = find(real, dead, tables.shift, cfg["dead_credit"])
    return suppress(counts, vectors, cfg["sl_min"])


def region_stage(segments, cfg):
    """Pair superlayers 2r and 2r+1; returns RegionCells with a region axis."""
    def pick(sl):
        return Segments(*(getattr(segments, name)[..., sl, :] for name in
                          ("count", "lo", "hi", "hits", "passed", "valid")))
    cells = [pair(pick(2 * r), pick(2 * r + 1), cfg["slope_tol"],
                  cfg["region_min"][r]) for r in range(P.REGIONS)]
    return RegionCells(*(np.stack([getattr(c, name) for c in cells], axis=-2)
                         for name in ("valid", "phi", "sum", "lo_axial",
                                      "lo_stereo", "hits_axial",
                                      "hits_stereo")))


@dataclass
class FrameResult:
    """Everything a frame contributes to its records."""

    sl_count: list
    region_lists: list
    region_count: list
    region_overflow: list
    tracks: list = field(default_factory=list)
    track_overflow: bool = False
    road_ded: bool = False
    coef_ded: bool = False
    tracking_off: bool = False
    segments: Segments = None
    cells: RegionCells = None
    road_sec_words: int = 0
    road_ded_words: int = 0
    coef_sec_words: int = 0
    coef_ded_words: int = 0
    corrections: list = None
    halos: tuple = None
    union: bool = False
    old_segments: list = None
    marks: list = field(default_factory=list)
    repeat_matches: list = field(default_factory=list)
    polar_on: bool = False
    fitted_tracks: list = field(default_factory=list)
    polar_reads: list = field(default_factory=list)
    polar_sec_words: int = 0
    polar_ded_words: int = 0
    matching: CA.Matching = field(default_factory=CA.Matching)

    @property
    def repeats(self):
        return len(self.repeat_matches)

    @property
    def road_sec(self):
        return self.road_sec_words > 0

    @property
    def coef_sec(self):
        return self.coef_sec_words > 0

    @property
    def polar_sec(self):
        return self.polar_sec_words > 0

    @property
    def polar_ded(self):
        return self.polar_ded_words > 0

    @property
    def trailer(self):
        matching = self.matching
        return R.Trailer(self.polar_on, self.polar_ded, matching.enable, matching.present,
                         matching.cause, matching.count, matching.mask)

    @property
    def match_beat(self):
        return self.matching.match_beat()

    def match_clusters(self, register, table, control):
        """Match the tracks with a ClusterRegister; fill `matching`."""
        self.matching = CA.match_frame(self.tracks, register, table, control,
                                       not self.tracking_off)
        return self.matching


def count_reads(result, tables, matches):
    """Count the road and coefficient words a frame reads with an error.

    Every entry of the row of each kept inner segment is read; each fitted
    track reads all the words of its class.
    """
    road_ded = tables.road_uncorrectable()
    for segment in result.region_lists[0]:
        row = (segment.position, segment.lo_axial >> 1)
        result.road_ded_words += int(road_ded[row].sum())
        result.road_sec_words += int(((tables.road_errors[row] == 1)
                                      & ~road_ded[row]).sum())
    for match in matches:
        class_id = match.class_id
        words = tables.coef_errors[class_id]
        doubles = int((words >= 2).sum())
        if tables.coef_ded[class_id] and not doubles:
            doubles = 1
        result.coef_ded_words += doubles
        result.coef_sec_words += int((words == 1).sum())


def frame_slice(stages, index):
    """The (Segments, RegionCells) of frame `index` of batched stages."""
    segments, cells = stages
    return (Segments(*(getattr(segments, name)[index]
                       for name in segments.__dataclass_fields__)),
            RegionCells(*(getattr(cells, name)[index]
                          for name in cells.__dataclass_fields__)))


def run_frames(hits, tables, cfg, entries=None):
    """run_frame on a batch of frames (frames, superlayers, layers, wires).

    The mask, filter, finder, suppressor and pairer run on the whole batch
    at once. entries, when given, holds each frame's entry lists.
    """
    hits = np.asarray(hits, dtype=bool)
    segments = segment_stage(hits, tables, cfg)
    stages = (segments, region_stage(segments, cfg))
    return [run_frame(frame_hits, tables, cfg,
                      entries=None if entries is None else entries[index],
                      stages=frame_slice(stages, index))
            for index, frame_hits in enumerate(hits)]


def run_frame(hits, tables, cfg, tracking=True, entries=None, halos=None,
              road_mode=None, previous=None, stages=None):
    """Run one frame (superlayers, layers, wires) through the whole datapath.

    entries holds the six lanes' entry lists handed over at release; the
    frame is refined when cfg["refine_on"] is set. halos holds the frame's
    lower and upper share.Halo, and road_mode overrides the table bank's
    window mode. previous, the FrameResult of frame F-1, is given when F's
    union was formed, and hits is then the union. With cfg["polar_on"] set
    the fitted tracks (kept in result.fitted_tracks) are refined with the
    tables' polar table and bin word. stages, the (Segments, RegionCells)
    of these hits, skips the stages up to the pairer.
    """
    window = None if previous is None else union_window(previous, cfg)
    wires = tables.build.wires
    if stages is None:
        segments = segment_stage(hits, tables, cfg)
        cells = region_stage(segments, cfg)
    else:
        segments, cells = stages
    sl_count = [min(int(n), 127) for n in segments.valid.sum(axis=-1)]
    lists, counts, overflows = [], [], []
    for region in range(P.REGIONS):
        region_cells = RegionCells(*(getattr(cells, name)[region] for name in
                                     cells.__dataclass_fields__))
        old = (lambda s, r=region: window.old(r, s)) if window else None
        kept, count, overflow = compact(region_cells, old)
        lists.append(kept)
        counts.append(count)
        overflows.append(overflow)
    result = FrameResult(sl_count, lists, counts, overflows,
                         segments=segments, cells=cells, halos=halos,
                         union=window is not None)
    result.old_segments = [[bool(window and window.old(r, s)) for s in kept]
                           for r, kept in enumerate(lists)]
    result.polar_on = bool(cfg.get("polar_on", False))
    result.corrections = DR.refine_lists(
        lists, entries, tables.shift, tables.nominal, tables.distance,
        bool(cfg.get("refine_on", False)) and entries is not None)
    if not (tracking and cfg["track_on"]):
        result.tracking_off = True
        return result
    mode = tables.road_mode if road_mode is None else road_mode
    linking = link_frame(
        lists, tables.roads, tables.road_uncorrectable(), wires,
        result.corrections, SH.halo_segments(tables.build, halos), mode,
        window)
    matches = linking.matches
    result.track_overflow, result.road_ded = linking.overflow, linking.road_ded
    result.marks, result.repeat_matches = linking.marks, linking.repeats
    coef_ded = tables.coef_uncorrectable()
    result.fitted_tracks = [fit(m, tables.coefs, coef_ded) for m in matches]
    result.coef_ded = any(t.coef_error for t in result.fitted_tracks)
    count_reads(result, tables, matches)

    # Refine the polar codes; coef_ded stays the coefficient store's own flag
    refinement = PL.refine(result.fitted_tracks, tables.polar,
                           tables.polar_bins, tables.polar_errors,
                           result.polar_on)
    result.tracks = refinement.tracks
    result.polar_reads = refinement.reads
    result.polar_sec_words = refinement.sec_words
    result.polar_ded_words = refinement.ded_words
    return result
