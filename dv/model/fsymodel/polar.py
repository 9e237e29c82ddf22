"""Polar-angle refinement of fitted tracks."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import secded as SD

BINS = 32
BIN_BITS = 5
WORDS = BINS * BINS
SHIFT_MAX = 15
SHIFT_MASK = 0xF
CODE_BITS = 16
CODE_MIN = -(1 << (CODE_BITS - 1))
CODE_MAX = (1 << (CODE_BITS - 1)) - 1

# Bin word 1: polar shift in bits 3:0, azimuth shift in bits 7:4
BINS_WORD1_MASK = 0xFF


def signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass(frozen=True)
class Bins:
    """Bin word of one table bank: bases (signed 16-bit) and shifts (0 to 15)."""

    polar_base: int = 0
    azimuth_base: int = 0
    polar_shift: int = 0
    azimuth_shift: int = 0

    def __post_init__(self):
        for name in ("polar_base", "azimuth_base"):
            assert CODE_MIN <= getattr(self, name) <= CODE_MAX, name
        for name in ("polar_shift", "azimuth_shift"):
            assert 0 <= getattr(self, name) <= SHIFT_MAX, name

    def words(self):
        """The two window words: bases in word 0, shifts in word 1."""
        return ((self.polar_base & 0xFFFF) | (self.azimuth_base & 0xFFFF) << 16,
                self.polar_shift | self.azimuth_shift << 4)

    @classmethod
    def from_words(cls, word0, word1):
        return cls(signed16(word0), signed16(word0 >> 16), int(word1) & SHIFT_MASK,
                   int(word1) >> 4 & SHIFT_MASK)

    def polar_range(self):
        """Lowest and highest polar code that falls inside the bins, unclamped."""
        low = self.polar_base
        return low, low + (BINS << self.polar_shift) - 1

    def azimuth_range(self):
        low = self.azimuth_base
        return low, low + (BINS << self.azimuth_shift) - 1


def pack_word(value, slope):
    """Table word of V (bits 15:0) and S (bits 31:16), both signed 16-bit."""
    assert CODE_MIN <= value <= CODE_MAX and CODE_MIN <= slope <= CODE_MAX
    return (int(value) & 0xFFFF) | (int(slope) & 0xFFFF) << 16


def unpack_word(word):
    """Return (V, S) of a table word."""
    return signed16(word), signed16(int(word) >> 16)


@dataclass(frozen=True)
class Lookup:
    """Where a track's codes fall: polar bin, azimuth bin and fraction."""

    polar_bin: int
    azimuth_bin: int
    fraction: int

    @property
    def index(self):
        """Word index within a bank, 32 polar bin + azimuth bin."""
        return BINS * self.polar_bin + self.azimuth_bin


def locate(polar, azimuth, bins):
    """Bins and fraction of a track with fitted polar and azimuth codes."""
    polar_offset = int(polar) - bins.polar_base
    azimuth_offset = int(azimuth) - bins.azimuth_base
    polar_bin = min(max(polar_offset >> bins.polar_shift, 0), BINS - 1)
    quotient = azimuth_offset >> bins.azimuth_shift
    if quotient < 0:
        return Lookup(polar_bin, 0, 0)
    if quotient > BINS - 1:
        return Lookup(polar_bin, BINS - 1, (1 << bins.azimuth_shift) - 1)
    return Lookup(polar_bin, quotient, azimuth_offset - (quotient << bins.azimuth_shift))


def correction(value, slope, fraction, azimuth_shift):
    """c = V + ((S f) >>> sa), rounding toward minus infinity."""
    return int(value) + ((int(slope) * int(fraction)) >> azimuth_shift)


def apply(track, word, bins):
    """The refined track of a fitted track and the table word it reads."""
    value, slope = unpack_word(word)
    where = locate(track.polar, track.azimuth, bins)
    total = track.polar + correction(value, slope, where.fraction, bins.azimuth_shift)
    polar = min(max(total, CODE_MIN), CODE_MAX)
    saturated = track.saturated or polar != total
    return replace(track, polar=polar, saturated=saturated)


def ded_track(track):
    """A track whose table word read with a double-bit error."""
    return replace(track, momentum=0, polar=0, azimuth=0, saturated=False, coef_error=True)


@dataclass
class Refinement:
    """The refined tracks of one frame and the table words they read.

    reads holds, per track, the word index read, or None for a track that
    read none (coefficient error or the refinement off).
    """

    tracks: list
    reads: list = field(default_factory=list)
    sec_words: int = 0
    ded_words: int = 0

    @property
    def polar_sec(self):
        return self.sec_words > 0

    @property
    def polar_ded(self):
        return self.ded_words > 0


def refine(tracks, table, bins, errors=None, enabled=True):
    """Refine a frame's fitted tracks with one table bank.

    table holds the bank's 1,024 words, bins its Bins and errors the error
    level of each stored word (secded.SINGLE or DOUBLE), zero when None.
    With enabled False, and for a track with coef_error, nothing is read.
    """
    result = Refinement([])
    for track in tracks:
        if not enabled or track.coef_error:
            result.tracks.append(track)
            result.reads.append(None)
            continue
        index = locate(track.polar, track.azimuth, bins).index
        level = int(errors[index]) if errors is not None else SD.NONE
        result.reads.append(index)
        if level >= SD.DOUBLE:
            result.ded_words += 1
            result.tracks.append(ded_track(track))
            continue
        if level == SD.SINGLE:
            result.sec_words += 1
        result.tracks.append(apply(track, table[index], bins))
    return result


def empty_table():
    """A bank as the initializer leaves it: 1,024 zero words."""
    return np.zeros(WORDS, dtype=np.uint32)


def table_words(values, slopes):
    """Pack (32, 32) arrays of V and S into the 1,024 words of a bank."""
    values = np.asarray(values, dtype=np.int64).reshape(WORDS)
    slopes = np.asarray(slopes, dtype=np.int64).reshape(WORDS)
    return ((values & 0xFFFF) | (slopes & 0xFFFF) << 16).astype(np.uint32)
