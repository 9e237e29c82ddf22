"""Spy buffer: capture, freeze and window words."""

from dataclasses import dataclass

import numpy as np

from . import calo as CA
from . import frame as F
from . import lanes as LN
from . import params as P
from . import share as SH

HITS_BASE = 0x80000
SEGMENTS_BASE = 0x81000
REGIONS_BASE = 0x82000
STATUS_BASE = 0x83000
ENTRIES_BASE = 0x84000
HALOS_BASE = 0x85000
HALO_STRIDE = 0x10
ENTRY_WORDS = LN.ENTRY_PLACES // 2
ROW_STRIDE = 0x40
RSEG_BITS = 37

# rseg_t fields, most significant first: (name, width)
RSEG_FIELDS = (("valid", 1), ("wire", 8), ("phi", 4), ("sum", 4),
               ("lo_axial", 4), ("lo_stereo", 4), ("hits_axial", 6),
               ("hits_stereo", 6))


def pack_rseg(segment):
    """Pack a kept region segment as rseg_t (37 bits); None packs to zero."""
    if segment is None:
        return 0
    word = 0
    for name, width in RSEG_FIELDS:
        value = 1 if name == "valid" else int(getattr(segment, name))
        assert 0 <= value < 1 << width, name
        word = word << width | value
    return word


def unpack_rseg(word):
    """Return the RegionSegment of an rseg_t word, or None when not valid."""
    values = {}
    for name, width in reversed(RSEG_FIELDS):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    if not values.pop("valid"):
        return None
    return F.RegionSegment(**values)


def hits_address(row, lane, half):
    return HITS_BASE + ROW_STRIDE * row + 8 * lane + 4 * half


def segments_address(superlayer, j):
    return SEGMENTS_BASE + ROW_STRIDE * superlayer + 4 * j


def regions_address(region, entry, half):
    return REGIONS_BASE + ROW_STRIDE * region + 8 * entry + 4 * half


def status_address(k):
    return STATUS_BASE + 4 * k


def entries_address(lane, j):
    return ENTRIES_BASE + ROW_STRIDE * lane + 4 * j


def halos_address(edge, j):
    return HALOS_BASE + HALO_STRIDE * edge + 4 * j


def halo_words(halo):
    """The four spy words of a halo: band vector, then the state word."""
    band = halo.band if halo is not None and halo.present else 0
    state = halo.word if halo is not None else 0
    return [band >> (32 * j) & 0xFFFFFFFF for j in range(3)] + [state]


def mapped(address, build):
    """True when a spy window address holds a word."""
    if address & 3:
        return False
    base, offset = address & ~0xFFF, address & 0xFFF
    row, within = divmod(offset, ROW_STRIDE)
    if base == HITS_BASE:
        return row < build.hit_beats and within < 8 * P.LANES
    if base == SEGMENTS_BASE:
        return row < P.SUPERLAYERS and within < 4 * (build.wires // 32)
    if base == REGIONS_BASE:
        return row < P.REGIONS and within < 8 * P.SEG_CAP
    if base == STATUS_BASE:
        return offset < 16
    if base == ENTRIES_BASE:
        return row < P.LANES and within < 4 * ENTRY_WORDS
    if base == HALOS_BASE:
        return offset < HALO_STRIDE * SH.EDGES
    if base == CA.SPY_BASE:
        return offset < 8 * CA.CLUSTERS or address == CA.SPY_PRESENT
    return False


@dataclass
class Capture:
    """What the spy buffer holds for one frame."""

    frame: int
    hit_beats: list
    segments: np.ndarray
    region_lists: list
    status: tuple
    entries: list = None
    halos: tuple = None
    clusters: CA.ClusterRegister = None

    def words(self, build):
        """Return {address: word} for every mapped spy window word."""
        words = {}
        for lane, beats in enumerate(self.hit_beats):
            for row, beat in enumerate(beats):
                words[hits_address(row, lane, 0)] = beat & 0xFFFFFFFF
                words[hits_address(row, lane, 1)] = beat >> 32
        weights = 1 << np.arange(32, dtype=np.uint64)
        for sl in range(P.SUPERLAYERS):
            cells = self.segments[sl].reshape(-1, 32).astype(np.uint64)
            for j, chunk in enumerate(cells):
                words[segments_address(sl, j)] = int((chunk * weights).sum())
        for region, kept in enumerate(self.region_lists):
            for entry in range(P.SEG_CAP):
                value = pack_rseg(kept[entry] if entry < len(kept) else None)
                words[regions_address(region, entry, 0)] = value & 0xFFFFFFFF
                words[regions_address(region, entry, 1)] = value >> 32
        beat0, beat1 = self.status
        for k, value in enumerate((beat0, beat0 >> 32, beat1, beat1 >> 32)):
            words[status_address(k)] = value & 0xFFFFFFFF
        entries = self.entries or [[0] * LN.ENTRY_PLACES] * P.LANES
        for lane, places in enumerate(entries):
            for j in range(ENTRY_WORDS):
                words[entries_address(lane, j)] = (places[2 * j]
                                                   | places[2 * j + 1] << 16)
        halos = self.halos or (None, None)
        for edge, halo in enumerate(halos):
            for j, word in enumerate(halo_words(halo)):
                words[halos_address(edge, j)] = word
        words.update((self.clusters or CA.ABSENT).spy_words())
        return words


def capture(released, status, result):
    """Build the capture of a released frame from the model's results."""
    hit_beats = [LN.plane_to_beats(released.hits[lane])
                 for lane in range(P.LANES)]
    entries = released.entries or [[0] * LN.ENTRY_PLACES] * P.LANES
    return Capture(released.frame, hit_beats,
                   np.asarray(result.segments.valid, dtype=bool),
                   [list(kept) for kept in result.region_lists],
                   status.pack(), [list(places) for places in entries],
                   getattr(released, "halos", None),
                   getattr(released, "clusters", None))


class Spy:
    """Arm, request, trigger and freeze, frame by frame in release order.

    Call arm() and request() for the CTRL command bits as the frames reach
    them, and offer() for every released frame in release order. A request
    made while the buffer is not armed arms it first. Call shown_arm() when
    the bus answers an arm or a request: if the buffer is not armed then,
    STATUS shows it armed and not frozen at once, while the frames closed
    before the command are still judged unarmed. `armed` and `frozen` are
    what STATUS shows, `capturing` and `holding` the state frames are judged
    under.
    """

    def __init__(self, build=P.LARGE):
        self.build = build
        self.capturing = False
        self.holding = False
        self.early = False
        self.requested = False
        self.frame = 0
        self.capture = None
        self.words = {}

    @property
    def armed(self):
        return self.capturing or self.early

    @property
    def frozen(self):
        return self.holding and not self.early

    def shown_arm(self):
        """An arm or request answered on the bus: show it at once."""
        if not self.armed:
            self.early = True

    def arm(self):
        self.capturing = True
        self.holding = False
        self.early = False
        self.requested = False
        self.capture = None
        self.words = {}

    def request(self):
        if not self.capturing:
            self.arm()
        self.requested = True

    def offer(self, released, status, result, summary, trigger):
        """Capture a released frame; return True when it froze."""
        if not self.capturing:
            return False
        if not (summary & trigger or self.requested):
            return False
        self.capturing = False
        self.holding = True
        self.requested = False
        self.frame = released.frame
        self.capture = capture(released, status, result)
        self.words = self.capture.words(self.build)
        return True

    def mapped(self, address, build=None):
        return mapped(address, build or self.build)

    def read(self, address):
        """Spy window word; zero when nothing is frozen."""
        if not self.frozen:
            return 0
        return self.words.get(address, 0)
