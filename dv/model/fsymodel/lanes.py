"""Lane framing, CRC-32 and error injection."""

import zlib

import numpy as np

from . import params as P

HEADER_MARKER = 0xF5A1
TRAILER_MARKER = 0xF5AE
FRAME_PERIOD = 32
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
TIME_BEATS_MAX = 6
ENTRIES_PER_BEAT = 4
ENTRY_PLACES = TIME_BEATS_MAX * ENTRIES_PER_BEAT
ENTRY_VALID = 1 << 15


def header_beat(frame, lane, flags=0):
    return ((HEADER_MARKER << 48) | ((lane & 0xFF) << 40)
            | ((flags & 0xFF) << 32) | (frame & MASK32))


def trailer_beat(lane, crc, ignored=0):
    return ((TRAILER_MARKER << 48) | ((lane & 0xFF) << 40)
            | ((ignored & 0xFF) << 32) | (crc & MASK32))


def crc32(beats):
    """Ethernet CRC-32 over beats, each least significant byte first."""
    return zlib.crc32(b"".join(int(beat).to_bytes(8, "little")
                               for beat in beats))


def plane_to_beats(plane):
    """Turn a (layers, wires) hit plane into hit beats."""
    plane = np.asarray(plane, dtype=bool)
    words = plane.reshape(-1, P.BEAT_BITS)
    weights = 1 << np.arange(P.BEAT_BITS, dtype=object)
    return [int((row.astype(object) * weights).sum()) for row in words]


def beats_to_plane(beats, wires):
    """Turn hit beats back into a (layers, wires) hit plane."""
    bits = [[(int(beat) >> i) & 1 for i in range(P.BEAT_BITS)]
            for beat in beats]
    return np.array(bits, dtype=bool).reshape(P.LAYERS, wires)


def time_flags(time_beats, spare=0):
    """Header flags that carry T and its complement; spare sets flag bits 3 and 7."""
    assert 0 <= time_beats <= TIME_BEATS_MAX, time_beats
    return time_beats | (~time_beats & 7) << 4 | (spare & 0x88)


def flags_time_beats(flags):
    """T of a header's flags under TIME_EN, or None when the header is not good."""
    time_beats = flags & 7
    if (flags >> 4 & 7) != (~time_beats & 7) or time_beats == 7:
        return None
    return time_beats


def entry_word(layer, wire, time_bin, valid=True):
    """One 16-bit time entry."""
    return (int(valid) << 15 | (layer & 7) << 12 | (wire & 0xFF) << 4
            | (time_bin & 0xF))


def split_entry(word):
    """Return (valid, layer, wire, time bin) of a time entry."""
    return (bool(word >> 15 & 1), word >> 12 & 7, word >> 4 & 0xFF,
            word & 0xF)


def beats_for_entries(count):
    """Smallest number of time beats that holds `count` entries."""
    return -(-count // ENTRIES_PER_BEAT)


def time_beats(entries, count=None):
    """Pack entry words into time beats (`count` beats, default the fewest)."""
    entries = [int(e) & 0xFFFF for e in entries]
    count = beats_for_entries(len(entries)) if count is None else count
    assert len(entries) <= ENTRIES_PER_BEAT * count <= ENTRY_PLACES
    places = entries + [0] * (ENTRIES_PER_BEAT * count - len(entries))
    return [sum(places[ENTRIES_PER_BEAT * j + e] << (16 * e)
                for e in range(ENTRIES_PER_BEAT)) for j in range(count)]


def entries_of_beats(beats):
    """Unpack time beats into the 24 entry places (zero past 4T)."""
    places = [(int(beat) >> (16 * e)) & 0xFFFF
              for beat in beats for e in range(ENTRIES_PER_BEAT)]
    return places + [0] * (ENTRY_PLACES - len(places))


def lane_frame(frame, lane, plane, flags=None, entries=None, time_count=None):
    """Return the beats of one lane frame: header, hit beats, time beats, trailer.

    With entries (or time_count) given the frame carries time beats and, unless
    flags are given, header flags with T and its complement. Without them it is
    a frame of the old format with the given flags (default 0).
    """
    timed = entries is not None or time_count is not None
    times = time_beats(entries or [], time_count) if timed else []
    if flags is None:
        flags = time_flags(len(times)) if timed else 0
    header = header_beat(frame, lane, flags)
    hits = plane_to_beats(plane)
    body = [header] + hits + times
    return body + [trailer_beat(lane, crc32(body))]


def parse_header(beat):
    """Return (marker, lane id, flags, frame number) of a header beat."""
    return beat >> 48, (beat >> 40) & 0xFF, (beat >> 32) & 0xFF, beat & MASK32


def sector_stream(frames, start=0, period=FRAME_PERIOD, skew=None, entries=None):
    """Schedule sector frames on the six lanes.

    frames is a list of (frame number, hits (superlayers, layers, wires)).
    Return per-lane lists of [cycle, beat], beats back to back; skew maps a
    lane to a cycle offset. entries, when given, holds per frame the six
    lanes' entry lists (None for a lane of the old format).
    """
    skew = skew or {}
    lanes = [[] for _ in range(P.LANES)]
    for index, (number, hits) in enumerate(frames):
        for lane in range(P.LANES):
            first = start + index * period + skew.get(lane, 0)
            lane_entries = entries[index][lane] if entries is not None else None
            beats = lane_frame(number, lane, hits[lane], entries=lane_entries)
            lanes[lane].extend([first + i, beat]
                               for i, beat in enumerate(beats))
    return lanes


# Error injection: each helper returns a new per-lane beat list.

def flip_bit(lane_beats, index, bit):
    """Flip one bit of beat `index` (any beat, the trailer included)."""
    out = [list(item) for item in lane_beats]
    out[index][1] ^= 1 << bit
    return out


def set_beat(lane_beats, index, value):
    out = [list(item) for item in lane_beats]
    out[index][1] = value & MASK64
    return out


def bad_crc(lane_beats, trailer_index):
    """Corrupt the CRC field of a trailer."""
    return flip_bit(lane_beats, trailer_index, 0)


def truncate(lane_beats, first, count):
    """Remove `count` beats starting at `first` (a frame cut short)."""
    return [list(item) for i, item in enumerate(lane_beats)
            if not first <= i < first + count]


def delay(lane_beats, first, cycles):
    """Move beat `first` and every later beat `cycles` later (gap or late)."""
    return [[cycle + (cycles if i >= first else 0), beat]
            for i, (cycle, beat) in enumerate(lane_beats)]


def advance(lane_beats, first, last, cycles):
    """Move beats first..last-1 `cycles` earlier (a lane frame sent early)."""
    return [[cycle - (cycles if first <= i < last else 0), beat]
            for i, (cycle, beat) in enumerate(lane_beats)]


def spread(lane_beats, first, last, every=1):
    """Insert an idle cycle before every `every`-th beat in first+1..last-1."""
    out = []
    shift = 0
    for i, (cycle, beat) in enumerate(lane_beats):
        if first < i < last and (i - first) % every == 0:
            shift += 1
        out.append([cycle + shift, beat])
    return out


def wrong_lane_id(lane_beats, header_index, hit_beats, lane_id):
    """Give a lane frame another lane's id in header and trailer, CRC right."""
    out = [list(item) for item in lane_beats]
    trailer_index = header_index + hit_beats + 1
    header = out[header_index][1]
    out[header_index][1] = (header & ~(0xFF << 40)) | (lane_id << 40)
    body = [beat for _, beat in out[header_index:trailer_index]]
    out[trailer_index][1] = trailer_beat(lane_id, crc32(body))
    return out


def renumber(lane_beats, header_index, trailer_index, frame):
    """Give a lane frame another frame number, keeping its CRC right."""
    out = [list(item) for item in lane_beats]
    header = out[header_index][1]
    out[header_index][1] = (header & ~MASK32) | (frame & MASK32)
    body = [beat for _, beat in out[header_index:trailer_index]]
    lane = (header >> 40) & 0xFF
    out[trailer_index][1] = trailer_beat(lane, crc32(body))
    return out


def merge_cycles(lanes):
    """Return {cycle: {lane: beat}} for driving the lane ports."""
    by_cycle = {}
    for lane, beats in enumerate(lanes):
        for cycle, beat in beats:
            slot = by_cycle.setdefault(cycle, {})
            assert lane not in slot, f"two beats on lane {lane} at {cycle}"
            slot[lane] = beat
    return by_cycle
