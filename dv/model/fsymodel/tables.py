"""Road and coefficient tables generated from the model's own tracks."""

from collections import defaultdict
from dataclasses import dataclass

import numpy as np

from . import drift as DR
from . import frame as F
from . import params as P
from . import tracks as T

CHUNK = 500
COEF_LIMIT = 32767

# Code units of the tables in the generator's units (MeV, 0.01 degree, 0.01 degree). The
# momentum and the azimuth take two, because one unit needs more than the 128 code units per
# cell that a 16-bit coefficient reaches.
CODE_UNITS = (2, 1, 2)


@dataclass
class Sample:
    """One clean generated track as the linker and fitter see it."""

    position: int
    slope_bin: int
    middle: int
    outer: int
    offsets: tuple
    codes: tuple
    fine: tuple = None

    @property
    def fit_offsets(self):
        """The six fit offsets in 1/16 cell, corrections included when known."""
        if self.fine is not None:
            return self.fine
        return tuple(DR.SUBCELL * value for value in self.offsets)


def track_lookup(x0, slope, distance):
    """Drift-time bins of a track's own hits, keyed as an entry list's lookup."""
    wires, crossing = T.layer_crossings(x0, slope)
    return {(layer, int(wires[layer])): T.drift_bin(crossing[layer], distance)
            for layer in range(P.LAYERS)}


def refined_pair(tables, cells, index, region, wire, track):
    """Corrections of the axial and stereo segment of one region segment."""
    def value(name):
        return int(getattr(cells, name)[index, region, wire])

    stereo_cell = wire + value("phi") - P.PHI_CENTER
    axial = DR.refine_segment(
        wire, value("lo_axial"), value("hits_axial"),
        track_lookup(track.axial[region], track.slope[region], tables.distance),
        tables.shift, tables.nominal, tables.distance)
    stereo = DR.refine_segment(
        stereo_cell, value("lo_stereo"), value("hits_stereo"),
        track_lookup(track.stereo[region], track.stereo_slope[region],
                     tables.distance),
        tables.shift, tables.nominal, tables.distance)
    return axial, stereo


def collect_samples(build, count, seed, cfg=None):
    """Run clean region tracks through the model and keep the found ones."""
    cfg = cfg or P.default_config()
    rng = np.random.default_rng(seed)
    tables = F.Tables(build)
    samples = []
    for start in range(0, count, CHUNK):
        drawn = [T.draw_region_track(rng, build)
                 for _ in range(min(CHUNK, count - start))]
        hits = np.stack([T.region_track_hits(build, track) for track in drawn])
        cells = F.region_stage(F.segment_stage(hits, tables, cfg), cfg)
        for index, track in enumerate(drawn):
            chosen = []
            for region in range(P.REGIONS):
                valid = np.flatnonzero(cells.valid[index, region])
                target = int(np.floor(track.axial[region] + 0.5))
                near = valid[np.abs(valid - target) <= 2]
                if near.size == 0:
                    break
                wire = int(near[np.argmin(np.abs(near - target))])
                chosen.append((wire, int(cells.phi[index, region, wire]),
                               int(cells.lo_axial[index, region, wire])))
            if len(chosen) < P.REGIONS:
                continue
            (w_in, p_in, lo_in), (w_mid, p_mid, _), (w_out, p_out, _) = chosen
            offsets = (w_in - build.wires // 2, p_in - P.PHI_CENTER,
                       w_mid - w_in, p_mid - P.PHI_CENTER, w_out - w_in,
                       p_out - P.PHI_CENTER)

            # Refine with the drift time of every hit, as the fit sees it
            pairs = [refined_pair(tables, cells, index, region, wire, track)
                     for region, (wire, _, _) in enumerate(chosen)]
            fine = tuple(DR.SUBCELL * value + correction for value, correction
                         in zip(offsets, DR.fit_corrections(pairs)))
            samples.append(Sample(w_in >> 1, lo_in >> 1, w_mid >> 1,
                                  w_out >> 1, offsets, track.codes(), fine))
    return samples


def cover(samples, limit=8):
    """Split samples into (middle window, outer window, members) groups."""
    pool = sorted(samples, key=lambda s: (s.middle, s.outer))
    groups = []
    while pool:
        middle_low = pool[0].middle
        in_middle = [s for s in pool if s.middle < middle_low + limit]
        outer_low = min(s.outer for s in in_middle)
        members = [s for s in in_middle if s.outer < outer_low + limit]
        middle_len = max(s.middle for s in members) - middle_low + 1
        outer_len = max(s.outer for s in members) - outer_low + 1
        groups.append((middle_low, middle_len, outer_low, outer_len, members))
        taken = set(map(id, members))
        pool = [s for s in pool if id(s) not in taken]
    return groups


def window_class(position, middle_low, middle_len, outer_low, outer_len):
    """Class of a road: inner position and the bend between its windows."""
    bend = (2 * outer_low + outer_len) - (2 * middle_low + middle_len)
    return ((position >> 2) & 31) << 5 | min(max(bend // 2 + 16, 0), 31)


def build_roads(build, samples):
    """Return (roads array, [(class, sample)] kept by a road)."""
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES),
                     dtype=np.uint32)
    by_key = defaultdict(list)
    for sample in samples:
        by_key[(sample.position, sample.slope_bin)].append(sample)
    kept = []
    for (position, slope_bin), members in sorted(by_key.items()):
        groups = sorted(cover(members), key=lambda g: (-len(g[4]), g[:4]))
        groups = sorted(groups[: P.ROAD_ENTRIES], key=lambda g: g[:4])
        for index, (m_low, m_len, o_low, o_len, covered) in enumerate(groups):
            class_id = window_class(position, m_low, m_len, o_low, o_len)
            roads[position, slope_bin, index] = F.encode_road(
                m_low, m_len, o_low, o_len, class_id)
            kept.extend((class_id, sample) for sample in covered)
    return roads, kept


def bounded_fit(offsets, targets, limit):
    """Least squares of targets on offsets with every coefficient within +-limit.

    Return (base, coefficients). A coefficient that the plain fit takes past
    the limit is held there and the others are fitted again, worst first.
    """
    mean_offsets = offsets.mean(axis=0)
    mean_target = targets.mean()
    centred = offsets - mean_offsets
    remaining = targets - mean_target
    coefficients = np.zeros(offsets.shape[1])
    free = list(range(offsets.shape[1]))
    while free:
        trial = coefficients.copy()
        trial[free] = np.linalg.lstsq(centred[:, free],
                                      remaining - centred @ coefficients,
                                      rcond=None)[0]
        outside = [term for term in free if abs(trial[term]) > limit]
        if not outside:
            coefficients = trial
            break
        worst = max(outside, key=lambda term: abs(trial[term]))
        coefficients[worst] = np.sign(trial[worst]) * limit
        free.remove(worst)
    return mean_target - mean_offsets @ coefficients, coefficients


def fit_coefficients(kept, units=CODE_UNITS):
    """Base and coefficients per class on offsets in 1/16 cell, signed 16-bit.

    A code is B + sum K_i x_i / 4096 with x_i in 1/16 cell, which is the cell
    fit with 8 fractional bits when every correction is zero. Code k is
    fitted in units[k] of the samples' codes.
    """
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    scale = 1 << P.FIT_SCALE
    by_class = defaultdict(list)
    for class_id, sample in kept:
        by_class[class_id].append(sample)
    for class_id, members in sorted(by_class.items()):
        offsets = np.array([s.fit_offsets for s in members], dtype=float)
        targets = np.array([s.codes for s in members], dtype=float) / units
        for code in range(P.CODES):
            base, terms = bounded_fit(offsets, targets[:, code],
                                      COEF_LIMIT / scale)
            coefs[class_id, code * 7] = np.clip(np.round(base), -32768, 32767)
            coefs[class_id, code * 7 + 1: code * 7 + 7] = np.clip(
                np.round(terms * scale), -32768, 32767)
    return coefs


def generate(build=P.LARGE, count=20000, seed=1):
    """Return (roads, coefficients, samples) for one build."""
    samples = collect_samples(build, count, seed)
    roads, kept = build_roads(build, samples)
    return roads, fit_coefficients(kept), samples


def road_words(roads):
    """Flatten roads in window order (64 position + 8 bin + entry)."""
    positions, bins, entries = roads.shape
    words = np.zeros((positions, 8, entries), dtype=np.uint32)
    words[:, :bins, :] = roads
    return words.reshape(-1)


def coef_words(coefs):
    """Pack each class into 11 words, coefficient 2j low, 2j+1 high."""
    values = coefs.astype(np.int32) & 0xFFFF
    padded = np.zeros((coefs.shape[0], 2 * 11), dtype=np.int64)
    padded[:, : P.COEFS] = values
    return (padded[:, 0::2] | (padded[:, 1::2] << 16)).astype(np.uint32)
