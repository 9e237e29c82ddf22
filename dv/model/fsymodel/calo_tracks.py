"""Calorimeter clusters of generated tracks."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import calo as CA
from . import tables as TB
from . import tracks as T

BEATS = CA.CLUSTERS
CODE_MIN, CODE_MAX = -(1 << 15), (1 << 15) - 1
ENERGY_MAX = (1 << 16) - 1

# Code units: the track's polar and azimuth codes (0.01 and 0.02 degree) and an
# energy code of 2 MeV, the unit of the momentum code
POLAR_UNIT, AZIMUTH_UNIT = TB.CODE_UNITS[1:]
ENERGY_UNIT = TB.CODE_UNITS[0]

# Bend between the drift chamber and the calorimeter face, in degrees at
# 1 GeV, taken times charge / momentum
AZIMUTH_BEND = 5.0
POLAR_BEND = 0.4

# Cluster position spread (degrees) and energy resolution: a stochastic term
# over sqrt(E in GeV) and a constant term, added in quadrature
POLAR_SPREAD = 0.15
AZIMUTH_SPREAD = 0.30
ENERGY_STOCHASTIC = 0.10
ENERGY_CONSTANT = 0.03
PION_MASS = 0.1396

# Noise clusters fall anywhere on the sector's face with an exponential
# energy spectrum
FACE_POLAR = (6.0, 42.0)
FACE_AZIMUTH = (-27.0, 27.0)
NOISE_ENERGY = 300.0

# Clusters of one frame lie at least this far apart in polar or in azimuth
# (codes), so that a window of half this size holds at most one of them
SPACING = (200, 300)

# Drawing gives up on a frame after this many draws
TRIES = 2000


def codes_of(polar, azimuth):
    """Polar and azimuth codes of face angles in degrees, signed 16-bit."""
    p = int(np.clip(np.round(polar * 100.0 / POLAR_UNIT), CODE_MIN, CODE_MAX))
    a = int(np.clip(np.round(azimuth * 100.0 / AZIMUTH_UNIT), CODE_MIN, CODE_MAX))
    return p, a


def spare(rng):
    """Random bits 62:48 of a cluster beat, which the block carries in the CRC and ignores."""
    return int(rng.integers(0, CA.SPARE_MASK + 1))


def face_angles(track):
    """True polar and azimuth (degrees) where a region track meets the face."""
    turn = track.charge / track.momentum
    return track.polar + POLAR_BEND * turn, track.azimuth + AZIMUTH_BEND * turn


def energy_code(rng, momentum):
    """Energy code of a deposit around the energy of a pion of `momentum` GeV."""
    energy = math.hypot(momentum, PION_MASS)
    resolution = math.hypot(ENERGY_STOCHASTIC / math.sqrt(energy), ENERGY_CONSTANT)
    measured = energy * (1.0 + resolution * rng.standard_normal())
    return int(np.clip(np.round(measured * 1000.0 / ENERGY_UNIT), 0, ENERGY_MAX))


def own_cluster(rng, track):
    """The cluster of a region track: bent face angles, position spread and energy."""
    polar, azimuth = face_angles(track)
    polar += POLAR_SPREAD * rng.standard_normal()
    azimuth += AZIMUTH_SPREAD * rng.standard_normal()
    p, a = codes_of(polar, azimuth)
    return CA.Cluster(True, energy_code(rng, track.momentum), a, p, spare(rng))


def noise_cluster(rng):
    """A cluster at a random place on the face with an exponential energy."""
    p, a = codes_of(rng.uniform(*FACE_POLAR), rng.uniform(*FACE_AZIMUTH))
    energy = int(min(np.round(rng.exponential(NOISE_ENERGY) / ENERGY_UNIT), ENERGY_MAX))
    return CA.Cluster(True, energy, a, p, spare(rng))


def invalid_cluster(rng):
    """A beat with the valid bit clear and random other bits."""
    return CA.parse_cluster(int(rng.integers(0, 1 << 63, dtype=np.uint64)))


def apart(first, second, spacing=SPACING):
    """Whether two clusters lie at least `spacing` apart in polar or in azimuth."""
    return (abs(first.polar - second.polar) >= spacing[0]
            or abs(first.azimuth - second.azimuth) >= spacing[1])


def clear_of(cluster, placed, spacing=SPACING):
    return all(apart(cluster, other, spacing) for other in placed)


def images_clear(track, placed, spacing):
    """Whether every superlayer image of a track lies `spacing` wires from those placed."""
    images = T.superlayer_images(track)
    return all(abs(x0 - other[superlayer][0]) >= spacing
               for other in placed for superlayer, (x0, _) in enumerate(images))


@dataclass
class CaloFrame:
    """A generated frame with its cluster frame.

    clusters holds the 16 beats of the cluster frame. own[t] is the beat of
    track t's own cluster, or None when it was dropped, and own_clusters[t]
    the cluster as drawn, kept for dropped ones as well.
    """

    timed: T.TimedFrame
    clusters: list
    own: list
    own_clusters: list = field(default_factory=list)

    @property
    def tracks(self):
        return self.timed.tracks

    @property
    def hits(self):
        return self.timed.hits

    @property
    def entries(self):
        return self.timed.entries

    def beats(self):
        return [cluster.beat() for cluster in self.clusters]


def draw_tracks(rng, build, count, chamber_spacing, spacing=SPACING):
    """Draw `count` projected region tracks and their own clusters.

    A track is drawn again while one of its superlayer images lies within
    `chamber_spacing` wires of a track already drawn or its cluster is not
    apart from their clusters.
    """
    drawn, clusters, images = [], [], []
    for _ in range(TRIES):
        if len(drawn) == count:
            break
        track = T.draw_region_track(rng, build, projected=True)
        cluster = own_cluster(rng, track)
        if images_clear(track, images, chamber_spacing) and clear_of(cluster, clusters, spacing):
            drawn.append(track)
            clusters.append(cluster)
            images.append(T.superlayer_images(track))
    else:
        raise RuntimeError(f"no room for {count} tracks with clusters {spacing} apart")
    return drawn, clusters


def place_clusters(rng, own, noise_count, invalid_count=0, spacing=SPACING):
    """Shuffle own clusters (None when dropped), noise and invalid beats into 16 places.

    Noise clusters are drawn until they lie `spacing` from every cluster
    placed, dropped ones left out. Return (16 clusters, place of each own
    cluster or None).
    """
    present = [cluster for cluster in own if cluster is not None]
    noise_count = min(noise_count, BEATS - len(present))
    invalid_count = min(invalid_count, BEATS - len(present) - noise_count)
    placed = list(present)
    for _ in range(TRIES):
        if len(placed) == len(present) + noise_count:
            break
        cluster = noise_cluster(rng)
        if clear_of(cluster, placed, spacing):
            placed.append(cluster)
    else:
        raise RuntimeError(f"no room for {noise_count} noise clusters {spacing} apart")
    placed += [invalid_cluster(rng) for _ in range(invalid_count)]
    placed += [CA.NO_CLUSTER] * (BEATS - len(placed))
    order = rng.permutation(BEATS)
    clusters = [placed[index] for index in order]
    place_of = {int(index): place for place, index in enumerate(order)}
    places, taken = [], 0
    for cluster in own:
        if cluster is None:
            places.append(None)
        else:
            places.append(place_of[taken])
            taken += 1
    return clusters, places


def generate_calo_frame(rng, build, tracks=2, distance=None, noise=(4, 10), drop=0.1,
                        invalid=(0, 3), chamber_spacing=12, spacing=SPACING):
    """A TimedFrame of projected tracks with its cluster frame.

    Each track's own cluster is dropped with probability `drop`. The frame
    gets a noise cluster count drawn from `noise` (both ends included) and
    a count of invalid beats with random contents from `invalid`; the other
    places are zero. Tracks and clusters are spaced as draw_tracks and
    place_clusters state.
    """
    drawn, clusters = draw_tracks(rng, build, tracks, chamber_spacing, spacing)
    timed = T.generate_timed_frame(rng, build, distance=distance, drawn=drawn)
    own = [None if rng.random() < drop else cluster for cluster in clusters]
    noise_count = int(rng.integers(noise[0], noise[1] + 1))
    invalid_count = int(rng.integers(invalid[0], invalid[1] + 1))
    beats, places = place_clusters(rng, own, noise_count, invalid_count, spacing)
    return CaloFrame(timed, beats, places, clusters)
