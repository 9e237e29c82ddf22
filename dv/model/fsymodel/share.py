"""Segment sharing: bands, packets, receive ports and halos."""

import zlib
from dataclasses import dataclass, field

import numpy as np

from . import records as R

LOWER = 0
UPPER = 1
EDGES = 2
BAND = 8
BAND_REGIONS = (1, 2)
FIELD_BITS = 6
BAND_BITS = len(BAND_REGIONS) * BAND * FIELD_BITS
MARKER = 0xF5C3
BEATS = 3
TOLERANCE = 12
LANE_OK_SUPERLAYERS = (2, 3, 4, 5)
ALL_LANES_OK = (1 << len(LANE_OK_SUPERLAYERS)) - 1
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1

# Halo causes
CAUSE_NONE = 0
CAUSE_MISSING = 1
CAUSE_BAD = 2
CAUSE_DEGRADED = 3

# SHARE_CTRL and its bits
CTRL_ADDRESS = 0x054
SEND_EN = 1 << 0
RECV_LOWER_EN = 1 << 1
RECV_UPPER_EN = 1 << 2

COUNTERS = ("good", "bad", "late", "missing", "replaced")


def send_delay(build):
    """Cycles from the model's release to the send cycle.

    The model releases an unwaited frame in its anchor cycle, so this is the
    specification's t_anchor + 41 (large) or + 33 (small).
    """
    return build.slopes + 25


def send_cycle(build, release):
    return release + send_delay(build)


def deadline_cycle(build, release):
    return send_cycle(build, release) + TOLERANCE


def band_position(build, edge, j):
    """Home position of band position j at an edge."""
    return j if edge == LOWER else build.positions - BAND + j


def halo_position(build, edge, j):
    """Extended position of band position j of the neighbour across an edge."""
    return j - BAND if edge == LOWER else build.positions + j


def field_index(region, j):
    return BAND * (region - 1) + j


def band_field(band, region, j):
    return band >> (FIELD_BITS * field_index(region, j)) & 0x3F


def band(result, edge):
    """96-bit band vector of an edge from the pairer's per-cell results.

    result is a frame.FrameResult (or its RegionCells) of one frame.
    """
    cells = getattr(result, "cells", result)
    wires = cells.valid.shape[-1]
    positions = wires // 2
    vector = 0
    for region in BAND_REGIONS:
        valid = np.asarray(cells.valid[region], dtype=bool)
        for j in range(BAND):
            position = j if edge == LOWER else positions - BAND + j
            found = [w for w in (2 * position, 2 * position + 1) if valid[w]]
            if not found:
                continue
            assert len(found) == 1, (region, position)
            wire = found[0]
            value = 1 << 5 | (wire & 1) << 4 | int(cells.phi[region][wire])
            vector |= value << (FIELD_BITS * field_index(region, j))
    return vector


def lane_ok_bits(lane_codes):
    """Lane-OK bits of superlayers 2 to 5 from a frame's lane codes."""
    return sum(int(lane_codes[sl] == R.LANE_OK) << index
               for index, sl in enumerate(LANE_OK_SUPERLAYERS))


def header_beat(number, edge, lane_ok):
    return (MARKER << 48 | (lane_ok & 0xF) << 44 | (edge & 1) << 40
            | (number & MASK32))


def crc(header, band_beat, last):
    return zlib.crc32(header.to_bytes(8, "little")
                      + band_beat.to_bytes(8, "little")
                      + (last & MASK32).to_bytes(4, "little"))


def packet(number, edge, lane_ok, band_vector):
    """The three beats of a packet: header, band and last."""
    header = header_beat(number, edge, lane_ok)
    band_beat = band_vector & MASK64
    last = band_vector >> 64 & MASK32
    return [header, band_beat, last | crc(header, band_beat, last) << 32]


def packet_beats(beats, cycle):
    """[cycle, beat] samples of a packet whose last beat is in `cycle`."""
    return [[cycle - BEATS + 1 + i, beat] for i, beat in enumerate(beats)]


def parse_packet(beats):
    """Return (number, edge, lane_ok, band) of three beats."""
    header, band_beat, last = beats
    return (header & MASK32, header >> 40 & 1, header >> 44 & 0xF,
            band_beat | (last & MASK32) << 64)


@dataclass
class HaloSegment:
    """A region segment of the halo in the extended coordinates."""

    wire: int
    phi: int
    edge: int
    band_position: int

    @property
    def position(self):
        return self.wire >> 1


@dataclass
class Halo:
    """The halo state of one edge of a frame."""

    present: bool = False
    complete: bool = False
    cause: int = CAUSE_NONE
    band: int = 0
    frame: int = None
    lane_ok: int = 0
    edge: int = LOWER

    def segments(self, build, region):
        """HaloSegments of a region (1 middle, 2 outer), lowest first."""
        if not self.present:
            return []
        found = []
        for j in range(BAND):
            value = band_field(self.band, region, j)
            if not value >> 5:
                continue
            position = halo_position(build, self.edge, j)
            found.append(HaloSegment(2 * position + (value >> 4 & 1),
                                     value & 0xF, self.edge, j))
        return found

    @property
    def word(self):
        """Word 3 of the spy halo row."""
        return int(self.present) | int(self.complete) << 1 | self.cause << 2


NO_HALO = (Halo(edge=LOWER), Halo(edge=UPPER))


@dataclass
class Stored:
    number: int
    lane_ok: int
    band: int
    arrival: int


class ReceivePort:
    """One receive port, cycle by cycle.

    edge is the port's side: LOWER for the port fed by the lower neighbour
    (which sends its upper edge, header edge 1), UPPER for the other. Call
    sample() for every cycle with a beat, in cycle order, and deadline() for
    each released frame after the samples of that cycle. Cycles without a
    call count as cycles without a beat.
    """

    def __init__(self, edge):
        self.edge = edge
        self.expected_edge = 1 - edge
        self.buffers = [None, None]
        self.deadlines = []
        self.pending = None
        self.bad_cycles = []
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.events = []

    def count(self, name, cycle):
        self.counters[name] = min(self.counters[name] + 1, MASK32)
        self.events.append((cycle, self.edge, name))

    def bad(self, cycle):
        self.pending = None
        self.bad_cycles.append(cycle)
        self.count("bad", cycle)

    def settle(self, cycle):
        """Decide a packet whose next beat was due before `cycle`."""
        if self.pending is not None and self.pending["next"] < cycle:
            self.bad(self.pending["next"])

    def sample(self, cycle, valid, data=0):
        self.settle(cycle)
        pending = self.pending
        if not valid:
            if pending is not None and pending["next"] == cycle:
                self.bad(cycle)
            return
        data &= MASK64
        if pending is None:
            if data >> 48 != MARKER or data >> 40 & 1 != self.expected_edge:
                self.bad(cycle)
                return
            self.pending = {"next": cycle + 1, "beats": [data]}
            return
        pending["beats"].append(data)
        pending["next"] = cycle + 1
        if len(pending["beats"]) < BEATS:
            return
        self.pending = None
        header, band_beat, last = pending["beats"]
        if last >> 32 != crc(header, band_beat, last):
            self.bad(cycle)
            return
        number, _, lane_ok, band_vector = parse_packet(pending["beats"])
        self.arrive(cycle, Stored(number, lane_ok, band_vector, cycle))

    def arrive(self, cycle, stored):
        """Handle a good packet in its arrival cycle."""
        passed = [number for when, number in self.deadlines[-2:]
                  if when < cycle]
        if stored.number in passed:
            self.count("late", cycle)
            return
        self.count("good", cycle)
        same = [i for i, b in enumerate(self.buffers)
                if b is not None and b.number == stored.number]
        if same:
            self.buffers[same[0]] = stored
            self.count("replaced", cycle)
        elif all(b is not None for b in self.buffers):
            oldest = min((0, 1), key=lambda i: self.buffers[i].arrival)
            self.buffers[oldest] = stored
            self.count("replaced", cycle)
        else:
            self.buffers[self.buffers.index(None)] = stored

    def deadline(self, cycle, frame_number, enabled):
        """The deadline of a released frame; return its Halo of this edge."""
        self.settle(cycle + 1)
        previous = self.deadlines[-1][0] if self.deadlines else None
        used = None
        for index, stored in enumerate(self.buffers):
            if stored is None:
                continue
            if stored.number == frame_number and used is None:
                used = stored
                self.buffers[index] = None
            elif previous is not None and stored.arrival <= previous:
                self.buffers[index] = None
        self.deadlines.append((cycle, frame_number))
        del self.deadlines[:-2]
        since = previous if previous is not None else -1 << 62
        bad = any(since < when <= cycle for when in self.bad_cycles)
        self.bad_cycles = [when for when in self.bad_cycles if when > cycle]
        halo = Halo(frame=frame_number, edge=self.edge)
        if not enabled:
            return halo
        if used is not None:
            halo.present = True
            halo.band = used.band
            halo.lane_ok = used.lane_ok
            halo.complete = used.lane_ok == ALL_LANES_OK
            halo.cause = CAUSE_NONE if halo.complete else CAUSE_DEGRADED
            return halo
        halo.cause = CAUSE_BAD if bad else CAUSE_MISSING
        self.count("missing", cycle)
        return halo

    def run(self, samples, deadlines):
        """Play [cycle, beat] samples and (cycle, frame, enabled) deadlines.

        Return the Halo of every deadline, in deadline order.
        """
        events = [(int(c), 0, i, beat) for i, (c, beat) in enumerate(samples)]
        events += [(int(c), 1, i, (frame, enabled))
                   for i, (c, frame, enabled) in enumerate(deadlines)]
        halos = []
        for cycle, kind, _, payload in sorted(events, key=lambda e: e[:3]):
            if kind == 0:
                self.sample(cycle, True, payload)
            else:
                halos.append(self.deadline(cycle, *payload))
        return halos


@dataclass
class ShareInput:
    """Neighbours' beats at both receive ports, as [cycle, beat] lists."""

    lower: list = field(default_factory=list)
    upper: list = field(default_factory=list)

    def port(self, edge):
        return self.lower if edge == LOWER else self.upper


def control(cfg):
    """(send, (receive lower, receive upper)) of a frame's snapshot."""
    value = cfg.get("share_ctrl", 0)
    return (bool(value & SEND_EN),
            (bool(value & RECV_LOWER_EN), bool(value & RECV_UPPER_EN)))


def halo_segments(build, halos):
    """Per region, (lower halo segments, upper halo segments)."""
    halos = halos or NO_HALO
    lists = [([], [])]
    for region in BAND_REGIONS:
        lists.append((halos[LOWER].segments(build, region),
                      halos[UPPER].segments(build, region)))
    return lists
