"""Background scrub of the road, coefficient and refinement table stores."""

from . import params as P
from . import polar as PL
from . import regs as RG
from . import secded as SD

PERIOD_UNIT = 16
DATA_BITS = 32
STORES = ("road", "coef", "polar")

# Stored words of one store row, one per RAM
RAMS = {"road": P.ROAD_ENTRIES, "coef": P.COEF_WORDS, "polar": 1}


def row_period(interval):
    """Cycles between two scrub reads of one store, one word each."""
    if not 1 <= interval <= 255:
        raise ValueError(f"scrub interval {interval} is outside 1 to 255")
    return interval * PERIOD_UNIT


def store_rows(build, store):
    """Rows of one store over both banks."""
    if store == "road":
        return 2 * build.positions * build.slope_bins
    if store == "polar":
        return 2 * PL.WORDS
    return 2 * P.CLASSES


def road_row(build, bank, position, slope_bin):
    """Row of a road key, {bank, position, slope bin}; the entry is the RAM index."""
    return (bank * build.positions + position) * build.slope_bins + slope_bin


def coef_row(bank, class_id):
    """Row of a coefficient class, {bank, class}; the word is the RAM index."""
    return bank * P.CLASSES + class_id


def polar_row(bank, polar_bin, azimuth_bin):
    """Row of a refinement table word, {bank, polar bin, azimuth bin}; its RAM index is 0."""
    return (bank * PL.BINS + polar_bin) * PL.BINS + azimuth_bin


def pass_cycles(build, interval, store=None):
    """Cycles of one pass over both banks: one stored word of each store per period.

    The stores are walked at the same time, so a pass over all of them takes as
    long as the store with the most words.
    """
    stores = STORES if store is None else (store,)
    return max(store_rows(build, name) * RAMS[name] for name in stores) * row_period(interval)


def scrub_word(stored):
    """Scrub one stored word; return (word left in the store, error level).

    A single-bit error is written back corrected, a double-bit error is left as read.
    """
    decoded = SD.decode_word(stored, DATA_BITS)
    if decoded.double:
        return stored, SD.DOUBLE
    if decoded.single:
        return SD.codeword(decoded.data, DATA_BITS), SD.SINGLE
    return stored, SD.NONE


def after_bus_write(bus_data):
    """Word left when a bus write meets a scrub of the same row, in any order."""
    return SD.codeword(bus_data, DATA_BITS)


def log_entry(store, ram, row, level):
    """Error log entry of a scrub error, None for a clean word."""
    if level == SD.NONE:
        return None
    return RG.scrub_entry(store, ram, row, level == SD.DOUBLE)
