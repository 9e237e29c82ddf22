"""Straight-line track generator with hexagonal stagger."""

from dataclasses import dataclass

import numpy as np

from . import params as P


def layer_wires(x0, slope):
    """Return the wire hit in each layer, shape (..., layers).

    x0 is the track's wire coordinate in layer 0 and slope is in cells per
    layer; odd layers sit half a cell to the right.
    """
    layer = np.arange(P.LAYERS)
    x0 = np.asarray(x0, dtype=float)[..., None]
    slope = np.asarray(slope, dtype=float)[..., None]
    return np.floor(x0 + slope * layer - 0.5 * (layer % 2) + 0.5).astype(int)


def draw_segments(rng, build, count, margin=8):
    """Draw `count` superlayer tracks inside the build's slope range."""
    x0 = rng.uniform(margin, build.wires - margin, count)
    slope = rng.uniform(build.slope_min, build.slope_max, count)
    return x0, slope


def plant(hits, wires, rng=None, inefficiency=0.0):
    """Set the track's hits in one plane (layers, wires), dropping some.

    Return the number of layers actually hit.
    """
    keep = np.ones(P.LAYERS, dtype=bool)
    if rng is not None and inefficiency > 0:
        keep = rng.random(P.LAYERS) >= inefficiency
    inside = (wires >= 0) & (wires < hits.shape[-1])
    layers = np.flatnonzero(keep & inside)
    hits[layers, wires[layers]] = True
    return len(layers)


def add_noise(rng, hits, occupancy):
    """OR random hits at the given occupancy into a hit array."""
    if occupancy > 0:
        hits |= rng.random(hits.shape) < occupancy
    return hits


@dataclass
class RegionTrack:
    """One generated track through the three regions."""

    charge: int
    momentum: float
    polar: float
    azimuth: float
    axial: np.ndarray
    stereo: np.ndarray
    slope: np.ndarray

    def codes(self):
        """Return the true momentum (MeV), polar and azimuth (0.01 degree)."""
        return (int(round(self.charge * self.momentum * 1000)),
                int(round(self.polar * 100)), int(round(self.azimuth * 100)))


def region_geometry(build, charge, momentum, polar, azimuth):
    """Map track parameters to axial x0, stereo x0 and slope per region.

    The model only needs smooth, non-linear dependences: positions follow the
    polar angle and bend with curvature, the stereo shift follows azimuth.
    The stereo shift is a whole number of wires, so both superlayers of a
    region see the same wire sequence.
    """
    curvature = charge / momentum
    spread = (polar - 24.0) / 16.0
    scale = build.wires / 256.0
    centre = 0.5 * (build.slope_min + build.slope_max)
    half = 0.5 * (build.slope_max - build.slope_min)
    axial, stereo, slope = [], [], []
    for region in range(P.REGIONS):
        bend = (0.0, 16.0, 40.0)[region] * curvature
        x0 = (build.wires / 2 + scale * ((60.0 + 2.0 * region) * spread
                                         + bend + 4.0 * spread ** 2))
        m = centre + half * (0.5 * curvature * (0.6 + 0.2 * region)
                             + 0.3 * spread)
        shift = 6.0 * azimuth / 20.0 - 0.5 * spread * (1.0 + 0.5 * region)
        axial.append(x0)
        stereo.append(x0 + np.round(shift))
        slope.append(m)
    return np.array(axial), np.array(stereo), np.array(slope)


def draw_region_track(rng, build):
    """Draw one track through the three regions."""
    charge = int(rng.choice((-1, 1)))
    momentum = 1.0 / rng.uniform(1.0 / 3.0, 1.0)
    polar = rng.uniform(8.0, 40.0)
    azimuth = rng.uniform(-20.0, 20.0)
    axial, stereo, slope = region_geometry(build, charge, momentum, polar,
                                           azimuth)
    return RegionTrack(charge, momentum, polar, azimuth, axial, stereo, slope)


def region_track_hits(build, track, rng=None, inefficiency=0.0, hits=None):
    """Plant a region track into a frame (superlayers, layers, wires)."""
    if hits is None:
        hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for region in range(P.REGIONS):
        for sl, x0 in ((2 * region, track.axial[region]),
                       (2 * region + 1, track.stereo[region])):
            wires = layer_wires(x0, track.slope[region])
            plant(hits[sl], wires, rng, inefficiency)
    return hits


def generate_frame(rng, build, tracks=3, occupancy=0.0, inefficiency=0.0):
    """Return (hits, list of RegionTrack) for one random frame."""
    drawn = [draw_region_track(rng, build) for _ in range(tracks)]
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for track in drawn:
        region_track_hits(build, track, rng, inefficiency, hits)
    add_noise(rng, hits, occupancy)
    return hits, drawn
