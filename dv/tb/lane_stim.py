"""Lane frame schedules with per-frame timing and error injection."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import tracks as T

PERIOD = 32


@dataclass
class LaneFrame:
    """One lane frame: its beats and the cycle of each beat."""

    lane: int
    number: int
    beats: list
    cycles: list
    silent: bool = False
    notes: list = field(default_factory=list)

    @property
    def trailer_cycle(self):
        return self.cycles[-1]

    def corrupt(self, index, bit=0):
        """Flip one bit of beat `index` (header 0, trailer -1)."""
        self.beats[index] ^= 1 << bit
        self.notes.append(f"beat {index} bit {bit} flipped")

    def bad_crc(self):
        self.corrupt(-1, 0)

    def shift(self, cycles):
        """Send the whole lane frame `cycles` later (earlier when negative)."""
        self.cycles = [c + cycles for c in self.cycles]

    def gap_before(self, index, cycles):
        """Insert `cycles` idle cycles before beat `index` and every later beat."""
        self.cycles = [c + (cycles if i >= index else 0) for i, c in enumerate(self.cycles)]

    def truncate(self, count):
        """Keep only the first `count` beats."""
        self.beats = self.beats[:count]
        self.cycles = self.cycles[:count]

    def silence(self):
        self.silent = True

    def renumber(self, number):
        """Give the frame another number with a right CRC."""
        header = (self.beats[0] & ~LN.MASK32) | (number & LN.MASK32)
        self.beats[0] = header
        self.beats[-1] = LN.trailer_beat(self.lane, LN.crc32(self.beats[:-1]))
        self.number = number & LN.MASK32

    def lane_id(self, lane_id):
        """Give header and trailer another lane id with a right CRC."""
        self.beats[0] = (self.beats[0] & ~(0xFF << 40)) | (lane_id << 40)
        self.beats[-1] = LN.trailer_beat(lane_id, LN.crc32(self.beats[:-1]))


class Schedule:
    """Sector frames on six lanes, kept editable until flattened."""

    def __init__(self, build):
        self.build = build
        self.frames = []
        self.extra = [[] for _ in range(P.LANES)]

    def add_frame(self, number, hits, start, offsets=None, entries=None, flags=None,
                  time_counts=None):
        """Add one sector frame whose lanes start at `start` plus a per-lane offset.

        entries holds each lane's entry words (None for a lane without time beats), and
        time_counts each lane's T when it should exceed what the entries need. flags gives
        the header flags of every lane, for a sender of the old format.
        """
        offsets = offsets or [0] * P.LANES
        lane_frames = []
        for lane in range(P.LANES):
            lane_entries = entries[lane] if entries is not None else None
            count = time_counts[lane] if time_counts is not None else None
            beats = LN.lane_frame(number, lane, hits[lane], flags=flags, entries=lane_entries,
                                  time_count=count)
            first = start + offsets[lane]
            lane_frames.append(LaneFrame(lane, number & LN.MASK32, beats,
                                         [first + i for i in range(len(beats))]))
        self.frames.append(lane_frames)
        return lane_frames

    def add_beats(self, lane, items):
        """Add raw [cycle, beat] items on one lane."""
        self.extra[lane].extend([int(c), int(b)] for c, b in items)

    def lanes(self):
        """Return per-lane [cycle, beat] lists, checking for collisions."""
        lanes = [list(map(list, extra)) for extra in self.extra]
        for lane_frames in self.frames:
            for lf in lane_frames:
                if not lf.silent:
                    lanes[lf.lane].extend([c, b] for c, b in zip(lf.cycles, lf.beats))
        for lane, items in enumerate(lanes):
            items.sort(key=lambda item: item[0])
            for (c0, _), (c1, _) in zip(items, items[1:]):
                if c0 == c1:
                    raise ValueError(f"two beats on lane {lane} in cycle {c0}")
        return lanes

    def last_cycle(self):
        return max((c for items in self.lanes() for c, _ in items), default=0)


def random_hits(rng, build, tracks=(0, 4), occupancy=0.002, inefficiency=0.05):
    """One frame of generated tracks with noise and inefficiency."""
    count = int(rng.integers(tracks[0], tracks[1] + 1))
    hits, _ = T.generate_frame(rng, build, count, occupancy, inefficiency)
    return hits


def regular_schedule(rng, build, count, start, first_number=0, period=PERIOD, jitter=0,
                     hits=None, entries=None, flags=None, **hit_options):
    """Frames at a steady period, each lane jittered by up to `jitter` cycles.

    entries, when given, holds each frame's six lane entry lists.
    """
    schedule = Schedule(build)
    for index in range(count):
        plane = hits[index] if hits is not None else random_hits(rng, build, **hit_options)
        offsets = [int(v) for v in rng.integers(0, jitter + 1, P.LANES)] if jitter else None
        schedule.add_frame(first_number + index, plane, start + index * period, offsets,
                           entries=entries[index] if entries is not None else None, flags=flags)
    return schedule


# Time beats

def mixed_entries(rng, build, frame, time_counts=None, spoil=0.2):
    """Cut a TimedFrame's entry lists to a T per lane, drawn from 0 to 6 unless given.

    A lane keeps the first 4T of its entries. Free places are filled with words that name no
    hit (invalid, layer 6 or 7, or, in the small build, no wire at all) or repeat an earlier
    hit with another bin, each with probability `spoil`, so that the rules on such entries
    are exercised. Return (entries, time counts).
    """
    counts = list(time_counts) if time_counts is not None else [
        int(v) for v in rng.integers(0, LN.TIME_BEATS_MAX + 1, P.LANES)]
    lists = []
    for lane in range(P.LANES):
        words = list(frame.entries[lane] or [])[:LN.ENTRIES_PER_BEAT * counts[lane]]
        while len(words) < LN.ENTRIES_PER_BEAT * counts[lane]:
            choice = rng.random()
            layer = int(rng.integers(0, P.LAYERS))
            wire = int(rng.integers(0, build.wires))
            time_bin = int(rng.integers(0, 16))
            if choice >= 4 * spoil:
                words.append(0)
            elif choice < spoil:
                words.append(LN.entry_word(layer, wire, time_bin, valid=False))
            elif choice < 2 * spoil:
                words.append(LN.entry_word(int(rng.integers(6, 8)), wire, time_bin))
            elif choice < 3 * spoil and words:
                repeat = words[int(rng.integers(0, len(words)))]
                words.append((repeat & ~0xF) | time_bin)
            else:
                words.append(LN.entry_word(layer, wire, time_bin))
        lists.append(words)
    return lists, counts


def plane_entries(rng, hits, limit=LN.ENTRY_PLACES):
    """Entries of the first `limit` hits of each lane in wire order, with random bins."""
    lists = []
    for lane in range(P.LANES):
        layer, wire = np.nonzero(hits[lane])
        order = np.lexsort((layer, wire))[:limit]
        lists.append([LN.entry_word(int(layer[i]), int(wire[i]), int(rng.integers(0, 16)))
                      for i in order])
    return lists


def empty_hits(build):
    return np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
