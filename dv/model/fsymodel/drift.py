"""Drift-time refinement of superlayer segments."""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import drift_defaults as D
from . import lanes as LN
from . import params as P

SUBCELL = 16
REFERENCE_ORDER = (2, 3, 1, 4, 0, 5)


@dataclass(frozen=True)
class Correction:
    """Correction of one superlayer segment in 1/16 cell."""

    value: int = 0
    refined: bool = False
    layer: int = None


UNREFINED = Correction()


def entry_lookup(words):
    """Map (layer, wire) to the drift-time bin of the lowest valid place."""
    lookup = {}
    for word in words:
        valid, layer, wire, time_bin = LN.split_entry(int(word))
        if valid and (layer, wire) not in lookup:
            lookup[(layer, wire)] = time_bin
    return lookup


def refine_segment(cell, pattern, vector, lookup, shift, nominal, distance):
    """Correction of the segment at `cell` with pattern `pattern` and layer-hit vector."""
    for layer in REFERENCE_ORDER:
        if not vector >> layer & 1:
            continue
        wire = cell + int(shift[pattern, layer])
        time_bin = lookup.get((layer, wire))
        if time_bin is None:
            continue
        crossing = int(nominal[pattern, layer])
        sign = 1 if crossing >= 0 else -1
        value = int(nominal[pattern, 0]) + sign * int(distance[time_bin]) - crossing
        return Correction(value, True, layer)
    return UNREFINED


def refine_lists(region_lists, entries, shift, nominal, distance, enabled=True):
    """Corrections of every kept region segment: per region, [(axial, stereo)].

    entries holds the six lanes' entry lists of the frame (24 words each).
    """
    corrections = []
    lookups = [entry_lookup(words) for words in entries] if entries is not None \
        else [{} for _ in range(P.LANES)]
    for region, kept in enumerate(region_lists):
        pairs = []
        for segment in kept:
            if not enabled:
                pairs.append((UNREFINED, UNREFINED))
                continue
            stereo_cell = segment.wire + segment.phi - P.PHI_CENTER
            axial = refine_segment(segment.wire, segment.lo_axial,
                                   segment.hits_axial, lookups[2 * region],
                                   shift, nominal, distance)
            stereo = refine_segment(stereo_cell, segment.lo_stereo,
                                    segment.hits_stereo,
                                    lookups[2 * region + 1], shift, nominal,
                                    distance)
            pairs.append((axial, stereo))
        corrections.append(pairs)
    return corrections


def fit_corrections(pairs):
    """Corrections of the six fit offsets from (axial, stereo) of in, mid, out."""
    (in_a, in_s), (mid_a, mid_s), (out_a, out_s) = [
        (a.value, s.value) for a, s in pairs]
    return (in_a, in_s - in_a, mid_a - in_a, mid_s - mid_a, out_a - in_a,
            out_s - out_a)


def layer0_estimate(cell, correction):
    """Layer-0 cell coordinate of a segment: refined, or the cell itself."""
    if not correction.refined:
        return float(cell)
    return cell + correction.value / SUBCELL


# Nominal crossing and distance table words of the table windows

def pack_nominal(row):
    """Six signed 5-bit crossings into one window word (layer l at 5l)."""
    return sum((int(value) & 0x1F) << (5 * layer)
               for layer, value in enumerate(row))


def unpack_nominal(word):
    values = []
    for layer in range(P.LAYERS):
        field = word >> (5 * layer) & 0x1F
        values.append(field - 32 if field & 0x10 else field)
    return values


def pack_distance(distance, j):
    """Window word j (0 or 1) of the distance table, eight 4-bit entries."""
    return sum((int(distance[8 * j + i]) & 0xF) << (4 * i) for i in range(8))


def unpack_distance(word):
    return [word >> (4 * i) & 0xF for i in range(8)]


@lru_cache(maxsize=None)
def _defaults(build):
    return D.nominal_table(build), D.distance_table()


def default_tables(build):
    """Reset nominal crossings [slopes, layers] and distance table [16]."""
    nominal, distance = _defaults(build)
    return np.array(nominal, dtype=np.int8), np.array(distance, dtype=np.int8)
