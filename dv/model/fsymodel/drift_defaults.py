"""Default nominal crossings and drift distance table from the track geometry."""

import numpy as np

from . import params as P

DISTANCE_BINS = 16
SUBCELL = 16

# Grid of straight tracks over one cell and the build's slope range
GRID_POSITIONS = 400
GRID_SLOPES = 400


def crossings(x0, slope):
    """Return (wires, crossing) per layer: the hit wire and the track's offset from it in cells."""
    layer = np.arange(P.LAYERS)
    x0 = np.asarray(x0, dtype=float)[..., None]
    slope = np.asarray(slope, dtype=float)[..., None]
    position = x0 + slope * layer - 0.5 * (layer % 2)
    wires = np.floor(position + 0.5).astype(int)
    return wires, position - wires


def nominal_table(build):
    """Mean crossing of each layer, 1/16 cell, over the grid tracks that give each pattern."""
    x0 = (np.arange(GRID_POSITIONS) + 0.5) / GRID_POSITIONS
    slope = build.slope_min + (np.arange(GRID_SLOPES) + 0.5) / GRID_SLOPES * (
        build.slope_max - build.slope_min)
    x0, slope = np.meshgrid(x0, slope)
    wires, crossing = crossings(x0.ravel(), slope.ravel())
    offsets = wires - wires[:, :1]
    patterns = build.default_shift_table()
    table = np.zeros((build.slopes, P.LAYERS), dtype=int)
    for index, pattern in enumerate(patterns):
        chosen = np.all(offsets == pattern, axis=1)
        if chosen.any():
            mean = crossing[chosen].mean(axis=0)
            table[index] = np.clip(np.round(mean * SUBCELL), -16, 15).astype(int)
    return table


def distance_table():
    """Drift distance of each time bin, 1/16 cell, linear from 0 to half a cell."""
    bins = np.arange(DISTANCE_BINS)
    return np.floor(bins * (SUBCELL // 2) / (DISTANCE_BINS - 1) + 0.5).astype(int)
