"""Hsiao SECDED code for any data width."""

from dataclasses import dataclass
from functools import lru_cache

NONE, SINGLE, DOUBLE = 0, 1, 2


def check_width(data_width):
    """Smallest r with 2^(r-1) - r at least the data width."""
    r = 2
    while (1 << (r - 1)) - r < data_width:
        r += 1
    return r


@lru_cache(maxsize=None)
def columns(data_width):
    """Return the column of every data bit, chosen by the least-used rule."""
    r = check_width(data_width)
    weights = [0] * r
    used = set()
    chosen = []
    weight = 3
    for _ in range(data_width):
        candidates = [v for v in range(1 << r)
                      if bin(v).count("1") == weight and v not in used]
        while not candidates:
            weight += 2
            candidates = [v for v in range(1 << r)
                          if bin(v).count("1") == weight and v not in used]
        best = min(candidates, key=lambda v: (
            sum(weights[i] for i in range(r) if v >> i & 1), v))
        chosen.append(best)
        used.add(best)
        for i in range(r):
            if best >> i & 1:
                weights[i] += 1
    return tuple(chosen)


@lru_cache(maxsize=None)
def _check_masks(data_width):
    """Data bits covered by each check bit, as integer masks."""
    cols = columns(data_width)
    return tuple(sum(1 << j for j, c in enumerate(cols) if c >> i & 1)
                 for i in range(check_width(data_width)))


def encode(data, data_width=32):
    """Return the check bits of a data word."""
    data = int(data) & ((1 << data_width) - 1)
    check = 0
    for i, mask in enumerate(_check_masks(data_width)):
        check |= (bin(data & mask).count("1") & 1) << i
    return check


def codeword(data, data_width=32):
    """Return the stored word {check, data}."""
    data = int(data) & ((1 << data_width) - 1)
    return encode(data, data_width) << data_width | data


def split(word, data_width=32):
    """Return (data, check) of a stored word."""
    return int(word) & ((1 << data_width) - 1), int(word) >> data_width


@dataclass(frozen=True)
class Decoded:
    data: int
    single: bool
    double: bool

    @property
    def level(self):
        return DOUBLE if self.double else SINGLE if self.single else NONE


def decode(data, check, data_width=32):
    """Decode data and check bits as read."""
    data = int(data) & ((1 << data_width) - 1)
    syndrome = encode(data, data_width) ^ int(check)
    if syndrome == 0:
        return Decoded(data, False, False)
    cols = columns(data_width)
    if syndrome in cols:
        return Decoded(data ^ (1 << cols.index(syndrome)), True, False)
    if syndrome & (syndrome - 1) == 0:
        return Decoded(data, True, False)
    return Decoded(data, False, True)


def decode_word(word, data_width=32):
    """Decode a stored word {check, data}."""
    return decode(*split(word, data_width), data_width)


def flip(word, *bits):
    """Invert codeword bits (data below the data width, check above)."""
    for bit in bits:
        word ^= 1 << bit
    return word


def upset(data, bits, data_width=32):
    """Store data, flip codeword bits and decode: the reader's view."""
    return decode_word(flip(codeword(data, data_width), *bits), data_width)
