"""Hit planes of the segment, track and spy tests, built with the model."""

import numpy as np

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import tracks as T

SPY_HITS = 0x80000
SPY_SEGMENTS = 0x81000
SPY_REGIONS = 0x82000
SPY_STATUS = 0x83000

# Wires of the reference documents' example, 1-based, 0 for no hit
DOCUMENTS_AXIAL = (66, 66, 0, 0, 65, 65)
DOCUMENTS_STEREO = (70, 70, 0, 69, 0, 69)


def empty_plane(build, frames=None):
    shape = (P.SUPERLAYERS, P.LAYERS, build.wires)
    return np.zeros(shape if frames is None else (frames,) + shape, dtype=bool)


def documents_pattern(build, region=0):
    """The documents' axial and stereo wires in one region of an empty frame."""
    hits = empty_plane(build)
    for superlayer, wires in ((2 * region, DOCUMENTS_AXIAL), (2 * region + 1, DOCUMENTS_STEREO)):
        for layer, wire in enumerate(wires):
            if wire:
                hits[superlayer, layer, wire - 1] = True
    return hits


def plant_wires(hits, superlayer, wires, layers=None):
    """Set one wire per layer (None or outside the plane for no hit)."""
    for layer, wire in enumerate(wires):
        if wire is None or (layers is not None and layer not in layers):
            continue
        if 0 <= wire < hits.shape[-1]:
            hits[superlayer, layer, wire] = True
    return hits


def pattern_wires(table, cell, pattern):
    """Wires of a straight track that pattern `pattern` of `table` sees at `cell`."""
    return [cell + int(table[pattern, layer]) for layer in range(P.LAYERS)]


# Spaced single-superlayer tracks

class SpacedTracks:
    """Frames with `per_superlayer` tracks in each chosen superlayer, one per wire bin.

    Each track is the model generator's straight track with hexagonal stagger, drawn in the
    build's slope range, with its x0 inside its own bin and at least 2 x MARGIN wires from
    the next track, so that tracks do not interact.
    """

    MARGIN = 4

    def __init__(self, rng, build, frames, per_superlayer, superlayers, inefficiency):
        self.build = build
        self.superlayers = list(superlayers)
        self.per_superlayer = per_superlayer
        bin_width = build.wires // per_superlayer
        shape = (frames, len(self.superlayers), per_superlayer)
        x0 = (rng.uniform(0.0, 1.0, shape) * (bin_width - 2 * self.MARGIN) + self.MARGIN
              + np.arange(per_superlayer) * bin_width)
        slope = rng.uniform(build.slope_min, build.slope_max, shape)
        self.wires = T.layer_wires(x0, slope)
        self.keep = rng.random(self.wires.shape) >= inefficiency
        self.hits = empty_plane(build, frames)
        frame, index, track, layer = np.nonzero(self.keep)
        superlayer = np.asarray(self.superlayers)[index]
        self.hits[frame, superlayer, layer, self.wires[frame, index, track, layer]] = True

    @property
    def frames(self):
        return self.hits.shape[0]

    def layers_hit(self):
        return self.keep.sum(axis=-1)

    def classify(self, frame, position, valid):
        """Found flags per track and the fake count of one superlayer's segment bitmap.

        A track is found when a segment lies within one cell of its layer-0 wire, and a
        segment farther from every track is a fake, as the model's efficiency runs count.
        """
        cells = np.arange(self.build.wires)
        near = np.abs(cells[None, :] - self.wires[frame, position, :, 0][:, None]) <= 1
        valid = np.asarray(valid, dtype=bool)
        found = (near & valid[None, :]).any(axis=-1)
        fakes = int((valid & ~near.any(axis=0)).sum())
        return found, fakes


# Many region segments per region

def region_tracks(rng, build, counts, inefficiency=0.0):
    """One frame with counts[r] straight tracks in both superlayers of region r.

    The stereo track is the axial one moved by a whole number of wires within the phi
    offsets, so the pair forms a region segment.
    """
    hits = empty_plane(build)
    for region, count in enumerate(counts):
        if count == 0:
            continue
        spacing = (build.wires - 16) / count
        for index in range(count):
            x0 = 8 + spacing * index + rng.uniform(0.0, max(spacing - 8.0, 0.0))
            slope = rng.uniform(build.slope_min, build.slope_max)
            shift = int(rng.integers(-3, 4))
            axial = T.layer_wires(x0, slope)
            stereo = T.layer_wires(x0 + shift, slope)
            T.plant(hits[2 * region], axial, rng, inefficiency)
            T.plant(hits[2 * region + 1], stereo, rng, inefficiency)
    return hits


# Directed cases of the review findings

def steep_filter_case(build, rng, tries=4000):
    """A steep track with two missing layers that bleed width 2 keeps and width 1 loses.

    Return (hits, superlayer, layer-0 wire). The model decides both outcomes.
    """
    tables = F.Tables(build)
    default = P.default_config()
    narrow = dict(default, bleed=1)
    for _ in range(tries):
        superlayer = int(rng.integers(0, P.SUPERLAYERS))
        x0 = rng.uniform(40.0, build.wires - 40.0)
        slope = rng.uniform(build.slope_min, build.slope_min + 0.06)
        wires = T.layer_wires(x0, slope)
        missing = rng.choice(P.LAYERS, 2, replace=False)
        layers = [layer for layer in range(P.LAYERS) if layer not in missing]
        hits = plant_wires(empty_plane(build), superlayer, wires, layers)
        wide = F.segment_stage(hits, tables, default).valid[superlayer]
        thin = F.segment_stage(hits, tables, narrow).valid[superlayer]
        near = slice(max(wires[0] - 1, 0), wires[0] + 2)
        if wide[near].any() and not thin.any():
            return hits, superlayer, int(wires[0])
    raise RuntimeError("no steep track that the narrow filter loses")


def tied_patterns_case(build, rng, tolerance=1, tries=20000):
    """A region pair whose lowest tied slopes differ by more than the tolerance.

    Return (hits, region, region segment) with |lo_a - lo_s| > tolerance, so pairing on the
    lowest slopes alone would lose it. The model decides that the pair is found.
    """
    tables = F.Tables(build)
    cfg = dict(P.default_config(), slope_tol=tolerance)
    for _ in range(tries):
        region = int(rng.integers(0, P.REGIONS))
        x0 = rng.uniform(40.0, build.wires - 40.0)
        shift = int(rng.integers(-6, 7))
        axial = T.layer_wires(x0, rng.uniform(build.slope_min, build.slope_max))
        stereo = T.layer_wires(x0 + shift, rng.uniform(build.slope_min, build.slope_max))
        hits = empty_plane(build)
        for superlayer, wires in ((2 * region, axial), (2 * region + 1, stereo)):
            missing = rng.choice(P.LAYERS, int(rng.integers(0, 3)), replace=False)
            plant_wires(hits, superlayer, wires, [l for l in range(P.LAYERS) if l not in missing])
        result = F.run_frame(hits, tables, cfg)
        kept = result.region_lists[region]
        if len(kept) == 1 and abs(kept[0].lo_axial - kept[0].lo_stereo) > tolerance:
            return hits, region, kept[0]
    raise RuntimeError("no tied-pattern pair found")


# Spy window layouts

def unpack_region_segment(low, high):
    """Split a spy region list entry (rseg_t, half 0 and half 1) into its fields."""
    value = low | (high & 0x1F) << 32
    return {"valid": value >> 36 & 1, "wire": value >> 28 & 0xFF, "phi": value >> 24 & 0xF,
            "sum": value >> 20 & 0xF, "lo_axial": value >> 16 & 0xF,
            "lo_stereo": value >> 12 & 0xF, "hits_axial": value >> 6 & 0x3F,
            "hits_stereo": value & 0x3F}


def region_segment_fields(segment):
    return {"valid": 1, "wire": segment.wire, "phi": segment.phi, "sum": segment.sum,
            "lo_axial": segment.lo_axial, "lo_stereo": segment.lo_stereo,
            "hits_axial": segment.hits_axial, "hits_stereo": segment.hits_stereo}


def bitmap_words(valid, words):
    """Pack one superlayer's segment flags into 32-bit words, cell 32j + i in bit i of word j."""
    out = []
    for word in range(words):
        value = 0
        for bit in range(32):
            if valid[32 * word + bit]:
                value |= 1 << bit
        out.append(value)
    return out


def words_bitmap(values, wires):
    return np.array([(values[w // 32] >> (w % 32)) & 1 for w in range(wires)], dtype=bool)


def mask_words(plane, superlayer, layer, words):
    """Mask window words of one layer: bit i of word j is wire 32j + i."""
    return bitmap_words(plane[superlayer, layer], words)


# Directed tracks and roads

def place_region_segment(hits, build, region, cell, pattern, phi, layers=None):
    """Plant an axial track at `cell` and its stereo partner at cell + phi - 8, one pattern."""
    table = build.default_shift_table()
    plant_wires(hits, 2 * region, pattern_wires(table, cell, pattern), layers)
    plant_wires(hits, 2 * region + 1, pattern_wires(table, cell + phi - P.PHI_CENTER, pattern),
                layers)
    return hits


def directed_track(hits, build, cells, patterns, phis):
    """Plant one region segment in each region: cells, patterns and phi offsets per region."""
    for region in range(P.REGIONS):
        place_region_segment(hits, build, region, cells[region], patterns[region], phis[region])
    return hits


def random_coefficients(rng, classes, base=2000, scale=600):
    """Moderate coefficients that keep every code inside the signed 16-bit range."""
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    for class_id in classes:
        for code in range(P.CODES):
            coefs[class_id, 7 * code] = rng.integers(-base, base + 1)
            coefs[class_id, 7 * code + 1: 7 * code + 7] = rng.integers(-scale, scale + 1, P.FIT_TERMS)
    return coefs


def design_roads(build, frames_hits, cfg, entries_per_inner, classes):
    """Roads that give each kept inner segment `entries_per_inner[frame]` matches.

    Entry e of inner segment i points at kept middle segment i + e and kept outer segment
    i + 2e (modulo the list lengths) with one-position windows. Rows shared by several frames
    take the union of their entries, up to eight.
    """
    tables = F.Tables(build)
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    used = {}
    for index, hits in enumerate(frames_hits):
        inner, middle, outer = F.run_frame(hits, tables, cfg, tracking=False).region_lists
        if not middle or not outer:
            continue
        for i, segment in enumerate(inner):
            row = (segment.position, segment.lo_axial >> 1)
            entries = used.setdefault(row, [])
            for e in range(entries_per_inner[index]):
                mid = middle[(i + e) % len(middle)]
                out = outer[(i + 2 * e) % len(outer)]
                key = (mid.position, out.position)
                if key in [k for k, _ in entries] or len(entries) == P.ROAD_ENTRIES:
                    continue
                class_id = classes[(len(entries) + i) % len(classes)]
                entries.append((key, F.encode_road(mid.position, 1, out.position, 1, class_id)))
    for (position, slope_bin), entries in used.items():
        for entry, (_, word) in enumerate(entries):
            roads[position, slope_bin, entry] = word
    return roads
