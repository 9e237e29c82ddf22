"""Lane framing, CRC-32 and error injection."""

import zlib

import numpy as np

from . import params as P

HEADER_MARKER = 0xF5A1
TRAILER_MARKER = 0xF5AE
FRAME_PERIOD = 32
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1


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


def lane_frame(frame, lane, plane, flags=0):
    """Return the beats of one lane frame: header, hit beats, trailer."""
    header = header_beat(frame, lane, flags)
    hits = plane_to_beats(plane)
    return [header] + hits + [trailer_beat(lane, crc32([header] + hits))]


def parse_header(beat):
    """Return (marker, lane id, flags, frame number) of a header beat."""
    return beat >> 48, (beat >> 40) & 0xFF, (beat >> 32) & 0xFF, beat & MASK32


def sector_stream(frames, start=0, period=FRAME_PERIOD, skew=None):
    """Schedule sector frames on the six lanes.

    frames is a list of (frame number, hits (superlayers, layers, wires)).
    Return per-lane lists of [cycle, beat], beats back to back; skew maps a
    lane to a cycle offset.
    """
    skew = skew or {}
    lanes = [[] for _ in range(P.LANES)]
    for index, (number, hits) in enumerate(frames):
        for lane in range(P.LANES):
            first = start + index * period + skew.get(lane, 0)
            beats = lane_frame(number, lane, hits[lane])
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
