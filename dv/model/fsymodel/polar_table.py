"""Refinement tables fitted to generated tracks in the projected geometry."""

from dataclasses import dataclass

import numpy as np

from . import frame as F
from . import params as P
from . import polar as PL
from . import tables as TB
from . import tracks as T

CHUNK = 400

# Polar 8 to 40 degrees and azimuth -20 to +20 degrees in the codes of the
# generated tables (0.01 and 0.02 degree), each centred in 32 bins
POLAR_UNIT, AZIMUTH_UNIT = TB.CODE_UNITS[1:]
POLAR_LOW, POLAR_HIGH = 800 // POLAR_UNIT, 4000 // POLAR_UNIT
AZIMUTH_LOW, AZIMUTH_HIGH = -2000 // AZIMUTH_UNIT, 2000 // AZIMUTH_UNIT

# A bin with fewer samples gets a flat correction, and an empty bin copies
# its nearest filled neighbour in the same polar row
SLOPE_SAMPLES = 4


def narrowest_shift(low, high):
    """Smallest shift whose 32 bins cover the codes low to high."""
    shift = 0
    while high - low >= PL.BINS << shift:
        shift += 1
    return shift


def centred_bins(low=POLAR_LOW, high=POLAR_HIGH, azimuth_low=AZIMUTH_LOW,
                 azimuth_high=AZIMUTH_HIGH):
    """Bin word of the narrowest bins that cover both ranges, centred on them."""
    polar_shift = narrowest_shift(low, high)
    azimuth_shift = narrowest_shift(azimuth_low, azimuth_high)
    return PL.Bins(
        polar_base=(low + high) // 2 - (PL.BINS << polar_shift) // 2,
        azimuth_base=(azimuth_low + azimuth_high) // 2 - (PL.BINS << azimuth_shift) // 2,
        polar_shift=polar_shift, azimuth_shift=azimuth_shift)


DEFAULT_BINS = centred_bins()


@dataclass
class Samples:
    """Fitted polar and azimuth codes and the true polar code of each track."""

    polar: np.ndarray
    azimuth: np.ndarray
    truth: np.ndarray

    def __len__(self):
        return len(self.truth)


def collect_samples(build, tables, count, seed, refine=True, azimuth=None):
    """Fit `count` single projected tracks, each with a drift time on every hit.

    tables holds the roads and coefficients. The first record of each frame
    is kept unless it has a coefficient error or saturated. refine sets
    REFINE_EN as the measured run does, and azimuth, when given, replaces
    every drawn azimuth.
    """
    rng = np.random.default_rng(seed)
    cfg = dict(P.default_config(), track_on=True, refine_on=refine)
    codes = []
    for start in range(0, count, CHUNK):
        frames = [T.generate_timed_frame(rng, build, tracks=1,
                                         distance=tables.distance,
                                         projected=True, azimuth=azimuth)
                  for _ in range(min(CHUNK, count - start))]
        results = F.run_frames([frame.hits for frame in frames], tables, cfg,
                               [frame.entries for frame in frames])
        for frame, result in zip(frames, results):
            if not result.tracks:
                continue
            track = result.tracks[0]
            if track.coef_error or track.saturated:
                continue
            codes.append((track.polar, track.azimuth,
                          frame.tracks[0].codes()[1] // POLAR_UNIT))
    polar, fitted_azimuth, truth = (np.array(column, dtype=int).reshape(-1)
                                    for column in zip(*codes)) if codes \
        else (np.zeros(0, dtype=int),) * 3
    return Samples(polar, fitted_azimuth, truth)


def fit_table(samples, bins=DEFAULT_BINS):
    """V and S of every bin by least squares of truth minus fitted code on the fraction.

    Return the (32, 32) arrays of V and S. Each sample falls in the bin and
    fraction that the refinement itself computes, clamps included.
    """
    places = [PL.locate(p, a, bins) for p, a in zip(samples.polar, samples.azimuth)]
    index = np.array([place.index for place in places], dtype=int)
    fraction = np.array([place.fraction for place in places], dtype=np.int64)
    error = (samples.truth - samples.polar).astype(float)
    values = np.zeros(PL.WORDS, dtype=np.int64)
    slopes = np.zeros(PL.WORDS, dtype=np.int64)
    filled = np.zeros(PL.WORDS, dtype=bool)
    for word in np.unique(index):
        members = index == word
        f, y = fraction[members], error[members]
        filled[word] = True

        # Fit S on the fraction, then V on what the rounded S leaves
        slope = 0
        if members.sum() >= SLOPE_SAMPLES and np.ptp(f) > 0:
            design = np.stack([np.ones(f.size), f / (1 << bins.azimuth_shift)], axis=1)
            slope = np.linalg.lstsq(design, y, rcond=None)[0][1]
            slope = int(np.clip(np.round(slope), PL.CODE_MIN, PL.CODE_MAX))
        left = y - ((slope * f) >> bins.azimuth_shift)
        values[word] = int(np.clip(np.round(left.mean()), PL.CODE_MIN, PL.CODE_MAX))
        slopes[word] = slope

    # Copy the nearest filled bin of the row into each empty one
    values, slopes, filled = (a.reshape(PL.BINS, PL.BINS)
                              for a in (values, slopes, filled))
    for row in range(PL.BINS):
        columns = np.flatnonzero(filled[row])
        if not columns.size:
            continue
        for column in np.flatnonzero(~filled[row]):
            nearest = columns[np.argmin(np.abs(columns - column))]
            values[row, column] = values[row, nearest]
            slopes[row, column] = slopes[row, nearest]
    return values, slopes


def generate(build, tables, count=20000, seed=1, refine=True, bins=DEFAULT_BINS):
    """Return (bins, 1,024 table words, samples) fitted to `count` tracks of `seed`.

    Use a seed that no measured run uses.
    """
    samples = collect_samples(build, tables, count, seed, refine)
    values, slopes = fit_table(samples, bins)
    return bins, PL.table_words(values, slopes), samples


def residuals(samples, words, bins=DEFAULT_BINS):
    """Truth minus refined code of each sample, as the refinement computes it."""
    refined = []
    for p, a in zip(samples.polar, samples.azimuth):
        where = PL.locate(p, a, bins)
        value, slope = PL.unpack_word(words[where.index])
        total = int(p) + PL.correction(value, slope, where.fraction, bins.azimuth_shift)
        refined.append(min(max(total, PL.CODE_MIN), PL.CODE_MAX))
    return samples.truth - np.array(refined)


@dataclass
class Resolution:
    """RMS polar errors in the polar code's unit over one set of tracks."""

    unrefined: float
    refined: float
    level: float
    ideal: float
    tracks: int

    @property
    def met(self):
        """The refined error is at most half the unrefined one and 1.5 times the level one."""
        return self.refined <= self.unrefined / 2 and self.refined <= 1.5 * self.level


def rms(values):
    return float(np.sqrt(np.mean(np.square(np.asarray(values, dtype=float)))))


def resolution(build, count=1500, seed=57, samples=20000):
    """Polar resolution of projected tracks with the refinement off and on.

    The roads and coefficients are fitted to `samples` flat tracks of
    `seed`, the refinement table to `samples` projected tracks of seed +
    1000, and `count` projected tracks of seed + 1 are measured, then the
    same tracks at azimuth 0 (`level`). `ideal` is the error left by the
    exact correction computed from the fitted codes.
    """
    roads, coefs, _ = TB.generate(build, samples, seed)
    tables = F.Tables(build, roads=roads, coefs=coefs)
    bins, words, _ = generate(build, tables, samples, seed + 1000)
    measured = collect_samples(build, tables, count, seed + 1)
    level = collect_samples(build, tables, count, seed + 1, azimuth=0.0)
    polar = np.radians(measured.polar * POLAR_UNIT / 100.0)
    azimuth = np.radians(measured.azimuth * AZIMUTH_UNIT / 100.0)
    exact = np.degrees(np.arctan(np.tan(polar) / np.cos(azimuth))) * 100.0 / POLAR_UNIT
    return Resolution(rms(measured.truth - measured.polar),
                      rms(residuals(measured, words, bins)),
                      rms(level.truth - level.polar),
                      rms(measured.truth - np.round(exact)), len(measured))
