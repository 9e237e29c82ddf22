"""Straight-line track generator with hexagonal stagger."""

import math
from dataclasses import dataclass

import numpy as np

from . import params as P

# Stereo wires are skewed by 6 degrees relative to the axial wires, as in "A
# Massively Parallel Track-Finding System for the Level 2 Trigger in the CLAS
# Detector at CEBAF", section I.
STEREO_ANGLE = math.radians(6.0)

# Region layout in cells: layer spacing of hexagonal cells, stereo layer 0
# seen from axial layer 0, and the radius of axial layer 0 in each region
LAYER_PITCH = math.sqrt(3.0) / 2.0
STEREO_GAP = 6
REGION_RADIUS = (80.0, 100.0, 120.0)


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
    stereo_slope: np.ndarray

    def codes(self):
        """Return the true momentum (MeV), polar and azimuth (0.01 degree)."""
        return (int(round(self.charge * self.momentum * 1000)),
                int(round(self.polar * 100)), int(round(self.azimuth * 100)))


def stereo_image(build, x0, slope, along, along_slope):
    """Return the stereo superlayer's x0 and slope of a straight track.

    x0 and slope are the axial image, along and along_slope the position
    along the axial wires at axial layer 0 and its change per layer, all in
    cells. The stereo wires are turned by the stereo angle about the centre
    wire. Their numbers are offset so that a track of the build's central
    slope keeps its wire number from axial to stereo layer 0, which keeps
    the phi offsets centred.
    """
    centre = 0.5 * (build.slope_min + build.slope_max)
    middle = build.wires / 2
    cos, sin = math.cos(STEREO_ANGLE), math.sin(STEREO_ANGLE)
    x = np.asarray(x0, dtype=float) + (np.asarray(slope) - centre) * STEREO_GAP
    y = np.asarray(along, dtype=float) + np.asarray(along_slope) * STEREO_GAP
    return (middle + cos * (x - middle) + sin * y,
            cos * np.asarray(slope) + sin * np.asarray(along_slope))


def region_geometry(build, charge, momentum, polar, azimuth):
    """Map track parameters to axial and stereo x0 and slope per region.

    Axial positions follow the polar angle and bend with curvature. The track
    runs along the axial wires by its azimuth, which the skewed stereo wires
    turn into a fractional offset and a small change of slope.
    """
    curvature = charge / momentum
    spread = (polar - 24.0) / 16.0
    scale = build.wires / 256.0
    centre = 0.5 * (build.slope_min + build.slope_max)
    half = 0.5 * (build.slope_max - build.slope_min)
    direction = math.tan(math.radians(azimuth))
    axial, stereo, slope, stereo_slope = [], [], [], []
    for region in range(P.REGIONS):
        bend = (0.0, 16.0, 40.0)[region] * curvature
        x0 = (build.wires / 2 + scale * ((60.0 + 2.0 * region) * spread
                                         + bend + 4.0 * spread ** 2))
        m = centre + half * (0.5 * curvature * (0.6 + 0.2 * region)
                             + 0.3 * spread)
        xs, ms = stereo_image(build, x0, m, REGION_RADIUS[region] * direction,
                              LAYER_PITCH * direction)
        axial.append(x0)
        stereo.append(float(xs))
        slope.append(m)
        stereo_slope.append(float(ms))
    return (np.array(axial), np.array(stereo), np.array(slope),
            np.array(stereo_slope))


def draw_region_track(rng, build):
    """Draw one track through the three regions."""
    charge = int(rng.choice((-1, 1)))
    momentum = 1.0 / rng.uniform(1.0 / 3.0, 1.0)
    polar = rng.uniform(8.0, 40.0)
    azimuth = rng.uniform(-20.0, 20.0)
    images = region_geometry(build, charge, momentum, polar, azimuth)
    return RegionTrack(charge, momentum, polar, azimuth, *images)


def region_track_hits(build, track, rng=None, inefficiency=0.0, hits=None):
    """Plant a region track into a frame (superlayers, layers, wires)."""
    if hits is None:
        hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for region in range(P.REGIONS):
        images = ((2 * region, track.axial[region], track.slope[region]),
                  (2 * region + 1, track.stereo[region],
                   track.stereo_slope[region]))
        for sl, x0, slope in images:
            plant(hits[sl], layer_wires(x0, slope), rng, inefficiency)
    return hits


def generate_frame(rng, build, tracks=3, occupancy=0.0, inefficiency=0.0):
    """Return (hits, list of RegionTrack) for one random frame."""
    drawn = [draw_region_track(rng, build) for _ in range(tracks)]
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for track in drawn:
        region_track_hits(build, track, rng, inefficiency, hits)
    add_noise(rng, hits, occupancy)
    return hits, drawn


@dataclass
class RegionImages:
    """Axial and stereo images of spaced tracks, (frames, regions, tracks)."""

    axial: np.ndarray
    slope: np.ndarray
    stereo: np.ndarray
    stereo_slope: np.ndarray

    def layer0(self):
        """Return the layer-0 wires of the axial and stereo images."""
        return (layer_wires(self.axial, self.slope)[..., 0],
                layer_wires(self.stereo, self.stereo_slope)[..., 0])


def draw_region_images(rng, build, region, count, spacing=12, margin=12):
    """Draw `count` tracks of one region with images `spacing` wires apart.

    Return rows of (x0, slope, stereo x0, stereo slope). Slopes are uniform
    over the build's range and azimuths over -20 to +20 degrees.
    """
    rows = []
    while len(rows) < count:
        x0 = rng.uniform(margin, build.wires - margin)
        slope = rng.uniform(build.slope_min, build.slope_max)
        direction = math.tan(math.radians(rng.uniform(-20.0, 20.0)))
        xs, ms = stereo_image(build, x0, slope,
                              REGION_RADIUS[region] * direction,
                              LAYER_PITCH * direction)

        # Keep both images clear of the tracks drawn so far
        if all(abs(x0 - row[0]) >= spacing and abs(xs - row[2]) >= spacing
               for row in rows):
            rows.append((x0, slope, float(xs), float(ms)))
    return rows


def spaced_region_frames(rng, build, frames, per_region, inefficiency=0.0,
                         occupancy=0.0):
    """Return (hits, RegionImages) with `per_region` tracks in every region."""
    shape = (frames, P.REGIONS, per_region)
    values = np.zeros(shape + (4,))
    for frame, region in np.ndindex(frames, P.REGIONS):
        values[frame, region] = draw_region_images(rng, build, region,
                                                   per_region)
    images = RegionImages(*(values[..., k] for k in range(4)))

    # Plant both images with their own missing layers, then the noise
    hits = np.zeros((frames, P.SUPERLAYERS, P.LAYERS, build.wires),
                    dtype=bool)
    axial = layer_wires(images.axial, images.slope)
    stereo = layer_wires(images.stereo, images.stereo_slope)
    for frame, region, track in np.ndindex(shape):
        plant(hits[frame, 2 * region], axial[frame, region, track], rng,
              inefficiency)
        plant(hits[frame, 2 * region + 1], stereo[frame, region, track], rng,
              inefficiency)
    add_noise(rng, hits, occupancy)
    return hits, images
