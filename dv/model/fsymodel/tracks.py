"""Straight-line track generator with hexagonal stagger."""

import math
from dataclasses import dataclass

import numpy as np

from . import drift as DR
from . import lanes as LN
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
    projected: bool = False

    def codes(self):
        """Return the true momentum (MeV), polar and azimuth (0.01 degree)."""
        return (int(round(self.charge * self.momentum * 1000)),
                int(round(self.polar * 100)), int(round(self.azimuth * 100)))

    @property
    def axial_polar(self):
        """Polar angle in degrees that the axial images follow."""
        return axial_polar(self.polar, self.azimuth) if self.projected \
            else self.polar


def axial_polar(polar, azimuth):
    """Polar angle of a track's projection onto the sector midplane, in degrees.

    The axial superlayers see a track at polar angle theta and azimuth phi as
    a track at atan(tan theta cos phi).
    """
    return math.degrees(math.atan(math.tan(math.radians(polar))
                                  * math.cos(math.radians(azimuth))))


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


def region_geometry(build, charge, momentum, polar, azimuth, projected=False):
    """Map track parameters to axial and stereo x0 and slope per region.

    Axial positions follow the polar angle and bend with curvature. The track
    runs along the axial wires by its azimuth, which the skewed stereo wires
    turn into a fractional offset and a small change of slope. In the
    projected geometry the axial images follow the projected polar angle
    (axial_polar) and the stereo images are formed from them as before.
    """
    curvature = charge / momentum
    if projected:
        polar = axial_polar(polar, azimuth)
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


def region_track(build, charge, momentum, polar, azimuth, projected=False):
    """A region track of the given parameters (momentum in GeV, angles in degrees)."""
    images = region_geometry(build, charge, momentum, polar, azimuth, projected)
    return RegionTrack(charge, momentum, polar, azimuth, *images, projected)


def draw_region_track(rng, build, projected=False, azimuth=None):
    """Draw one track through the three regions.

    Polar angles are uniform over 8 to 40 degrees and azimuths over -20 to
    +20 degrees. A given azimuth replaces the drawn one, and the draws are
    the same either way, so a seed gives the same tracks at that azimuth.
    """
    charge = int(rng.choice((-1, 1)))
    momentum = 1.0 / rng.uniform(1.0 / 3.0, 1.0)
    polar = rng.uniform(8.0, 40.0)
    drawn = rng.uniform(-20.0, 20.0)
    azimuth = drawn if azimuth is None else float(azimuth)
    return region_track(build, charge, momentum, polar, azimuth, projected)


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


def generate_frame(rng, build, tracks=3, occupancy=0.0, inefficiency=0.0,
                   projected=False):
    """Return (hits, list of RegionTrack) for one random frame."""
    drawn = [draw_region_track(rng, build, projected) for _ in range(tracks)]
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


# Drift times of generated hits

def drift_bin(crossing, distance):
    """Time bin whose distance is nearest to |crossing| cells, lower bin on a tie."""
    sixteenths = abs(float(crossing)) * 16
    gaps = np.abs(np.asarray(distance, dtype=float) - sixteenths)
    return int(np.argmin(gaps))


def layer_crossings(x0, slope):
    """Return (wires, crossing relative to the wire in cells) per layer."""
    layer = np.arange(P.LAYERS)
    position = float(x0) + float(slope) * layer - 0.5 * (layer % 2)
    wires = np.floor(position + 0.5).astype(int)
    return wires, position - wires


@dataclass
class TimedFrame:
    """A generated frame with drift times.

    images[s] lists the (x0, slope) of every track in superlayer s, in
    track order, and entries[s] the lane's entry words in place order.
    """

    hits: np.ndarray
    tracks: list
    images: list
    entries: list
    track_hits: list
    noise_hits: list

    @property
    def time_beats(self):
        return [LN.beats_for_entries(len(words or [])) for words in self.entries]


def superlayer_images(track):
    """(x0, slope) of a region track in each of the six superlayers."""
    images = []
    for region in range(P.REGIONS):
        images.append((float(track.axial[region]), float(track.slope[region])))
        images.append((float(track.stereo[region]),
                       float(track.stereo_slope[region])))
    return images


def fill_entries(track_hits, noise_hits, limit=24):
    """Entry words: track hits as given, then noise hits in wire order, at most `limit`."""
    ordered = list(track_hits) + sorted(noise_hits, key=lambda h: (h[1], h[0]))
    return [LN.entry_word(layer, wire, time_bin)
            for layer, wire, time_bin in ordered[:limit]]


def generate_timed_frame(rng, build, tracks=3, occupancy=0.0,
                         inefficiency=0.0, distance=None, timed=True,
                         drawn=None, projected=False, azimuth=None):
    """Return a TimedFrame of region tracks, noise and drift times.

    Every hit of a track gets the bin nearest to its distance from the wire,
    and noise hits get random bins. Each lane's entries hold the track hits
    in track order and layer order, then the noise hits in wire order, and
    stop at 24. With timed False no lane carries entries. projected and
    azimuth are passed to draw_region_track.
    """
    if distance is None:
        distance = DR.default_tables(build)[1]
    drawn = drawn if drawn is not None else [
        draw_region_track(rng, build, projected, azimuth)
        for _ in range(tracks)]
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    images = [[] for _ in range(P.SUPERLAYERS)]
    track_hits = [[] for _ in range(P.SUPERLAYERS)]
    for track in drawn:
        for sl, (x0, slope) in enumerate(superlayer_images(track)):
            images[sl].append((x0, slope))
            wires, crossing = layer_crossings(x0, slope)
            keep = np.ones(P.LAYERS, dtype=bool)
            if inefficiency > 0:
                keep = rng.random(P.LAYERS) >= inefficiency
            for layer in range(P.LAYERS):
                wire = int(wires[layer])
                if keep[layer] and 0 <= wire < build.wires:
                    hits[sl, layer, wire] = True
                    track_hits[sl].append(
                        (layer, wire, drift_bin(crossing[layer], distance)))
    noise = np.zeros_like(hits)
    if occupancy > 0:
        noise = (rng.random(hits.shape) < occupancy) & ~hits
        hits |= noise
    noise_hits = []
    for sl in range(P.SUPERLAYERS):
        layer, wire = np.nonzero(noise[sl])
        bins = rng.integers(0, 16, layer.size)
        noise_hits.append([(int(l), int(w), int(b))
                           for l, w, b in zip(layer, wire, bins)])
    entries = [fill_entries(track_hits[sl], noise_hits[sl]) if timed else None
               for sl in range(P.SUPERLAYERS)]
    return TimedFrame(hits, drawn, images, entries, track_hits, noise_hits)


@dataclass
class Layer0Estimate:
    """One refined-or-not superlayer segment against its generated track."""

    superlayer: int
    cell: int
    pattern: int
    true: float
    refined: float
    unrefined: float
    is_refined: bool

    @property
    def refined_error(self):
        return self.refined - self.true

    @property
    def unrefined_error(self):
        return self.unrefined - self.true


def layer0_estimates(result, images, refined_only=False):
    """Layer-0 estimates of every superlayer segment of the kept region segments.

    images[s] lists the generated (x0, slope) of superlayer s. A segment is
    matched to the track whose layer-0 wire lies within one cell of it, the
    nearest one when several do; a segment with no such track is left out.
    """
    estimates = []
    for region, kept in enumerate(result.region_lists):
        pairs = result.corrections[region]
        for segment, (axial, stereo) in zip(kept, pairs):
            stereo_cell = segment.wire + segment.phi - P.PHI_CENTER
            for sl, cell, pattern, correction in (
                    (2 * region, segment.wire, segment.lo_axial, axial),
                    (2 * region + 1, stereo_cell, segment.lo_stereo, stereo)):
                near = [x0 for x0, _ in images[sl]
                        if abs(int(np.floor(x0 + 0.5)) - cell) <= 1]
                if not near or (refined_only and not correction.refined):
                    continue
                true = min(near, key=lambda x0: abs(x0 - cell))
                estimates.append(Layer0Estimate(
                    sl, cell, pattern, true,
                    DR.layer0_estimate(cell, correction),
                    float(cell), correction.refined))
    return estimates


def rms(values):
    values = np.asarray(list(values), dtype=float)
    return float(np.sqrt(np.mean(values ** 2))) if values.size else float("nan")
