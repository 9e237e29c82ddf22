"""Frame algorithm: hits to segments, region segments, tracks."""

from dataclasses import dataclass, field

import numpy as np

from . import drift as DR
from . import params as P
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


def compact(cells):
    """Return (kept list, saturated count, overflow) for one region."""
    wires = np.flatnonzero(cells.valid)
    kept = [RegionSegment(int(w), int(cells.phi[w]), int(cells.sum[w]),
                          int(cells.lo_axial[w]), int(cells.lo_stereo[w]),
                          int(cells.hits_axial[w]), int(cells.hits_stereo[w]))
            for w in wires[: P.SEG_CAP]]
    return kept, min(len(wires), 15), len(wires) > P.SEG_CAP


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


def candidates(kept, halo):
    """Lower halo, kept list and upper halo as (segment, index, halo) rows.

    A kept segment's index is its place in the kept list and a halo
    segment's its band position.
    """
    lower, upper = halo if halo is not None else ([], [])
    return ([(s, s.band_position, True) for s in lower]
            + [(s, index, False) for index, s in enumerate(kept)]
            + [(s, s.band_position, True) for s in upper])


def lowest_candidate(rows, low, length):
    """The row with the lowest position in the window, or None."""
    for row in rows:
        if low <= row[0].position < low + length:
            return row
    return None


def link(lists, roads, road_ded, wires, corrections=None, halo=None,
         mode=ABSOLUTE):
    """Road linker. Return (matches, overflow, road double-bit flag).

    corrections, from drift.refine_lists, gives each match its fit offset
    corrections and refined flag. halo, from share.halo_segments, gives per
    region the lower and upper halo segments, and mode is the table bank's
    window mode.
    """
    inner, middle, outer = lists
    halo = halo or [None] * P.REGIONS
    middle_rows = candidates(middle, halo[1])
    outer_rows = candidates(outer, halo[2])
    matches = []
    overflow = False
    ded_seen = False
    for inner_index, segment in enumerate(inner):
        position, slope_bin = segment.position, segment.lo_axial >> 1
        for entry_index in range(P.ROAD_ENTRIES):
            if road_ded[position, slope_bin, entry_index]:
                ded_seen = True
                continue
            entry = decode_road(roads[position, slope_bin, entry_index])
            if not entry["valid"]:
                continue
            mid_row = lowest_candidate(
                middle_rows, window_start(entry["middle_low"], position, mode),
                entry["middle_len"])
            out_row = lowest_candidate(
                outer_rows, window_start(entry["outer_low"], position, mode),
                entry["outer_len"])
            if mid_row is None or out_row is None:
                continue
            if len(matches) == P.TRACK_CAP:
                overflow = True
                continue
            (mid, mid_index, mid_halo), (out, out_index, out_halo) = \
                mid_row, out_row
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
            matches.append(Match(
                offsets, entry["class_id"], position, slope_bin, entry_index,
                indexes, DR.fit_corrections(pairs),
                all(a.refined and s.refined for a, s in pairs), marks))
    return matches, overflow, ded_seen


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

    @property
    def road_sec(self):
        return self.road_sec_words > 0

    @property
    def coef_sec(self):
        return self.coef_sec_words > 0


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


def run_frame(hits, tables, cfg, tracking=True, entries=None, halos=None,
              road_mode=None):
    """Run one frame (superlayers, layers, wires) through the whole datapath.

    entries holds the six lanes' entry lists handed over at release; the
    frame is refined when cfg["refine_on"] is set. halos holds the frame's
    lower and upper share.Halo, and road_mode overrides the table bank's
    window mode.
    """
    wires = tables.build.wires
    segments = segment_stage(hits, tables, cfg)
    sl_count = [min(int(n), 127) for n in segments.valid.sum(axis=-1)]
    cells = region_stage(segments, cfg)
    lists, counts, overflows = [], [], []
    for region in range(P.REGIONS):
        region_cells = RegionCells(*(getattr(cells, name)[region] for name in
                                     cells.__dataclass_fields__))
        kept, count, overflow = compact(region_cells)
        lists.append(kept)
        counts.append(count)
        overflows.append(overflow)
    result = FrameResult(sl_count, lists, counts, overflows,
                         segments=segments, cells=cells, halos=halos)
    result.corrections = DR.refine_lists(
        lists, entries, tables.shift, tables.nominal, tables.distance,
        bool(cfg.get("refine_on", False)) and entries is not None)
    if not (tracking and cfg["track_on"]):
        result.tracking_off = True
        return result
    mode = tables.road_mode if road_mode is None else road_mode
    matches, result.track_overflow, result.road_ded = link(
        lists, tables.roads, tables.road_uncorrectable(), wires,
        result.corrections, SH.halo_segments(tables.build, halos), mode)
    coef_ded = tables.coef_uncorrectable()
    result.tracks = [fit(m, tables.coefs, coef_ded) for m in matches]
    result.coef_ded = any(t.coef_error for t in result.tracks)
    count_reads(result, tables, matches)
    return result
