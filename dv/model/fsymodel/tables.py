"""Road and coefficient tables generated from the model's own tracks."""

from collections import defaultdict
from dataclasses import dataclass

import numpy as np

from . import frame as F
from . import params as P
from . import tracks as T

CHUNK = 500


@dataclass
class Sample:
    """One clean generated track as the linker and fitter see it."""

    position: int
    slope_bin: int
    middle: int
    outer: int
    offsets: tuple
    codes: tuple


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
            samples.append(Sample(w_in >> 1, lo_in >> 1, w_mid >> 1,
                                  w_out >> 1, offsets, track.codes()))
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


def fit_coefficients(kept):
    """Least-squares base and coefficients per class, signed 16-bit, Q8."""
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    by_class = defaultdict(list)
    for class_id, sample in kept:
        by_class[class_id].append(sample)
    for class_id, members in sorted(by_class.items()):
        design = np.array([(1,) + s.offsets for s in members], dtype=float)
        targets = np.array([s.codes for s in members], dtype=float)
        solution = np.linalg.lstsq(design, targets, rcond=None)[0]
        for code in range(P.CODES):
            base = np.clip(np.round(solution[0, code]), -32768, 32767)
            scaled = np.round(solution[1:, code] * (1 << P.FIT_FRAC))
            coefs[class_id, code * 7] = base
            coefs[class_id, code * 7 + 1: code * 7 + 7] = np.clip(
                scaled, -32768, 32767)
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
