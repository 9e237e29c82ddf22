"""Prediction table fitted to generated tracks and their clusters."""

from dataclasses import dataclass

import numpy as np

from . import calo as CA
from . import calo_tracks as C
from . import frame as F
from . import params as P
from . import tracks as T

CHUNK = 400
ENTRIES = CA.ENTRIES
MOMENTUM_BINS = CA.MOMENTUM_BINS
SHIFT_MAX = CA.MOM_SHIFT_MASK
WINDOW_MAX = (1 << 16) - 1

# Half-windows: this quantile of the distance from the offset, times the
# margin, plus a few codes for the rounding of the fitted codes
QUANTILE = 0.995
MARGIN = 1.25
SLACK = 2

# An entry with fewer samples copies the nearest filled entry of its charge
MIN_SAMPLES = 100

# The momentum bins cover this quantile of the fitted momentum codes
COVER = 0.999


@dataclass
class Samples:
    """Refined codes of each fitted track and the codes of its own cluster."""

    momentum: np.ndarray
    polar: np.ndarray
    azimuth: np.ndarray
    cluster_polar: np.ndarray
    cluster_azimuth: np.ndarray

    def __len__(self):
        return len(self.momentum)


@dataclass
class Fit:
    """A fitted prediction table: offsets[e] holds (Op, Oa) and windows[e] (Hp, Ha) of entry e
    (charge c and momentum bin b at 16 c + b), and shift the MOM_SHIFT it is binned with.
    """

    offsets: np.ndarray
    windows: np.ndarray
    shift: int

    def table(self):
        """The 32 entries as calo.Prediction."""
        return [CA.Prediction(int(op), int(oa), int(hp), int(ha))
                for (op, oa), (hp, ha) in zip(self.offsets, self.windows)]


def entry_of(momentum, shift):
    """Entry of a momentum code: 16 c + min(15, |m| >> shift)."""
    momentum = np.asarray(momentum, dtype=np.int64)
    charge = (momentum < 0).astype(np.int64)
    return MOMENTUM_BINS * charge + np.minimum(MOMENTUM_BINS - 1, np.abs(momentum) >> shift)


def covering_shift(momentum, cover=COVER):
    """Smallest MOM_SHIFT whose 16 bins reach the `cover` quantile of |m|."""
    top = int(np.quantile(np.abs(np.asarray(momentum, dtype=np.int64)), cover))
    shift = 0
    while top >> shift >= MOMENTUM_BINS and shift < SHIFT_MAX:
        shift += 1
    return shift


def collect_samples(build, tables, count, seed):
    """Fit `count` single projected tracks with both refinements on, each with its own cluster.

    tables holds the roads, coefficients, refinement table and bin word.
    Every hit carries its drift time. The first record of each frame is
    kept unless it has a coefficient error or saturated.
    """
    rng = np.random.default_rng(seed)
    cfg = dict(P.default_config(), track_on=True, refine_on=True, polar_on=True)
    rows = []
    for start in range(0, count, CHUNK):
        frames, clusters = [], []
        for _ in range(min(CHUNK, count - start)):
            frame = T.generate_timed_frame(rng, build, tracks=1, distance=tables.distance,
                                           projected=True)
            frames.append(frame)
            clusters.append(C.own_cluster(rng, frame.tracks[0]))
        results = F.run_frames([frame.hits for frame in frames], tables, cfg,
                               [frame.entries for frame in frames])
        for result, cluster in zip(results, clusters):
            if not result.tracks:
                continue
            track = result.tracks[0]
            if track.coef_error or track.saturated:
                continue
            rows.append((track.momentum, track.polar, track.azimuth, cluster.polar,
                         cluster.azimuth))
    columns = np.array(rows, dtype=np.int64).reshape(-1, 5).T
    return Samples(*columns)


def fill_empty(values, filled):
    """Copy the nearest filled entry of the same charge into every empty one."""
    values = values.copy()
    for charge in range(2):
        bins = np.arange(MOMENTUM_BINS)
        entries = MOMENTUM_BINS * charge + bins
        have = bins[filled[entries]]
        if not have.size:
            continue
        for empty in bins[~filled[entries]]:
            nearest = have[np.argmin(np.abs(have - empty))]
            values[MOMENTUM_BINS * charge + empty] = values[MOMENTUM_BINS * charge + nearest]
    return values


def fit(samples, shift=None):
    """Offsets and half-windows of every entry from the cluster-minus-track differences.

    The offset is the median difference and the half-window the QUANTILE
    of the distance from it, times MARGIN, plus SLACK. shift None takes the
    covering shift of the samples.
    """
    if shift is None:
        shift = covering_shift(samples.momentum)
    entry = entry_of(samples.momentum, shift)
    differences = np.stack([samples.cluster_polar - samples.polar,
                            samples.cluster_azimuth - samples.azimuth], axis=1)
    offsets = np.zeros((ENTRIES, 2), dtype=np.int64)
    windows = np.zeros((ENTRIES, 2), dtype=np.int64)
    filled = np.zeros(ENTRIES, dtype=bool)
    for index in range(ENTRIES):
        members = differences[entry == index]
        if len(members) < MIN_SAMPLES:
            continue
        filled[index] = True
        middle = np.round(np.median(members, axis=0)).astype(np.int64)
        spread = np.quantile(np.abs(members - middle), QUANTILE, axis=0)
        offsets[index] = np.clip(middle, C.CODE_MIN, C.CODE_MAX)
        windows[index] = np.clip(np.ceil(MARGIN * spread) + SLACK, 0, WINDOW_MAX)
    return Fit(fill_empty(offsets, filled), fill_empty(windows, filled), shift)


def generate(build, tables, count=20000, seed=1, shift=None):
    """Return (Fit, samples) fitted to `count` tracks of `seed`.

    Use a seed that no measured run uses.
    """
    samples = collect_samples(build, tables, count, seed)
    return fit(samples, shift), samples


def in_window(samples, fitted):
    """Per sample, whether its own cluster lies in its entry's window."""
    entry = entry_of(samples.momentum, fitted.shift)
    op, oa = fitted.offsets[entry].T
    hp, ha = fitted.windows[entry].T
    return ((np.abs(samples.cluster_polar - samples.polar - op) <= hp)
            & (np.abs(samples.cluster_azimuth - samples.azimuth - oa) <= ha))
