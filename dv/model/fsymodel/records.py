"""Output record bit layouts."""

from dataclasses import dataclass, field

from . import params as P

KIND_STATUS = 0
KIND_TRACK = 1
KIND_GAP_FIFO = 2
KIND_GAP_INPUT = 3

LANE_OK = 0
LANE_CRC = 1
LANE_TIMEOUT = 2
LANE_LATE = 3
LANE_SKEWED = 4
LANE_MISALIGNED = 5
LANE_OVERRUN = 6
LANE_ABSENT = 7

MASK32 = 0xFFFFFFFF


def tuser(kind, merged=False, ecc_error=False):
    return kind | (int(merged) << 2) | (int(ecc_error) << 3)


def split_tuser(value):
    return value & 3, bool(value >> 2 & 1), bool(value >> 3 & 1)


@dataclass
class Status:
    """Both status beats of one frame."""

    frame: int
    lane_code: list = field(default_factory=lambda: [LANE_OK] * P.LANES)
    lane_seq: list = field(default_factory=lambda: [False] * P.LANES)
    region_overflow: list = field(default_factory=lambda: [False] * 3)
    track_overflow: bool = False
    road_ded: bool = False
    coef_ded: bool = False
    tracking_off: bool = False
    restart: bool = False
    sl_count: list = field(default_factory=lambda: [0] * P.SUPERLAYERS)
    region_count: list = field(default_factory=lambda: [0] * P.REGIONS)
    track_count: int = 0
    table_bank: int = 0
    mask_bank: int = 0
    halo_complete: list = field(default_factory=lambda: [False, False])
    union_formed: bool = False

    def pack(self):
        beat0 = self.frame & MASK32
        for lane in range(P.LANES):
            beat0 |= self.lane_code[lane] << (32 + 3 * lane)
            beat0 |= int(self.lane_seq[lane]) << (50 + lane)
        for region in range(P.REGIONS):
            beat0 |= int(self.region_overflow[region]) << (56 + region)
        beat0 |= (int(self.track_overflow) << 59 | int(self.road_ded) << 60
                  | int(self.coef_ded) << 61 | int(self.tracking_off) << 62
                  | int(self.restart) << 63)
        beat1 = 0
        for sl in range(P.SUPERLAYERS):
            beat1 |= min(self.sl_count[sl], 127) << (7 * sl)
        for region in range(P.REGIONS):
            beat1 |= min(self.region_count[region], 15) << (42 + 4 * region)
        beat1 |= (self.track_count << 54 | self.table_bank << 59
                  | self.mask_bank << 60
                  | int(self.halo_complete[0]) << 61
                  | int(self.halo_complete[1]) << 62
                  | int(self.union_formed) << 63)
        return beat0, beat1

    @classmethod
    def unpack(cls, beat0, beat1):
        def bit(word, index):
            return bool(word >> index & 1)
        return cls(
            frame=beat0 & MASK32,
            lane_code=[beat0 >> (32 + 3 * lane) & 7 for lane in range(6)],
            lane_seq=[bit(beat0, 50 + lane) for lane in range(6)],
            region_overflow=[bit(beat0, 56 + r) for r in range(3)],
            track_overflow=bit(beat0, 59), road_ded=bit(beat0, 60),
            coef_ded=bit(beat0, 61), tracking_off=bit(beat0, 62),
            restart=bit(beat0, 63),
            sl_count=[beat1 >> (7 * sl) & 127 for sl in range(6)],
            region_count=[beat1 >> (42 + 4 * r) & 15 for r in range(3)],
            track_count=beat1 >> 54 & 31, table_bank=beat1 >> 59 & 1,
            mask_bank=beat1 >> 60 & 1,
            halo_complete=[bit(beat1, 61), bit(beat1, 62)],
            union_formed=bit(beat1, 63))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pack_track(track):
    """Pack a frame.Track into its 64-bit beat."""
    return ((track.momentum & 0xFFFF) | (track.polar & 0xFFFF) << 16
            | (track.azimuth & 0xFFFF) << 32 | track.road_address << 48
            | int(track.saturated) << 61 | int(track.coef_error) << 62
            | int(getattr(track, "refined", False)) << 63)


def unpack_track(beat):
    """Return a dict of the track beat's fields."""
    return {"momentum": signed16(beat), "polar": signed16(beat >> 16),
            "azimuth": signed16(beat >> 32), "entry": beat >> 48 & 7,
            "bin": beat >> 51 & 7, "position": beat >> 54 & 127,
            "road_address": beat >> 48 & 0x1FFF,
            "saturated": bool(beat >> 61 & 1),
            "coef_error": bool(beat >> 62 & 1),
            "refined": bool(beat >> 63 & 1)}


def pack_gap(first, last):
    return (first & MASK32) | (last & MASK32) << 32


def unpack_gap(beat):
    return beat & MASK32, beat >> 32 & MASK32


@dataclass
class Beat:
    """One output beat as seen on the stream."""

    data: int
    user: int
    last: bool


@dataclass
class Trailer:
    """Trailer beat of a frame packet.

    The matching fields are zero when calo_on is clear.
    """

    polar_on: bool = False
    polar_ded: bool = False
    calo_on: bool = False
    calo_present: bool = False
    calo_cause: int = 0
    calo_count: int = 0
    matched: int = 0

    def pack(self):
        beat = int(self.polar_on) | int(self.polar_ded) << 1
        if self.calo_on:
            beat |= (1 << 2 | int(self.calo_present) << 3 | (self.calo_cause & 3) << 4
                     | (self.calo_count & 0x1F) << 6 | (self.matched & 0xFFFF) << 16)
        return beat

    @classmethod
    def unpack(cls, beat):
        return cls(bool(beat & 1), bool(beat >> 1 & 1), bool(beat >> 2 & 1),
                   bool(beat >> 3 & 1), beat >> 4 & 3, beat >> 6 & 0x1F, beat >> 16 & 0xFFFF)


# Trailer bits that are zero in every frame packet
TRAILER_RESERVED = ~((1 << 11) - 1 | 0xFFFF << 16) & (1 << 64) - 1

# Beats of a frame packet besides its tracks: two status beats, the match beat and the trailer
FRAME_OVERHEAD = 4

# Places in a frame packet's beat list
TRACK_BEATS = slice(2, -2)
MATCH_BEAT = -2
TRAILER_BEAT = -1
MAX_PACKET_BEATS = FRAME_OVERHEAD + P.TRACK_CAP


def packet_beats(tracks):
    """Beats of a frame packet with `tracks` track records."""
    return FRAME_OVERHEAD + tracks


def match_beat(indexes):
    """Track t's cluster index in bits 4t+3 to 4t, zero for a track without a match."""
    return sum((index or 0) << (4 * t) for t, index in enumerate(indexes))


def frame_packet(status, tracks, trailer=None, match=0):
    """Return the beats of a frame packet; trailer defaults to Trailer().

    match is the match beat, zero with the matching off.
    """
    beat0, beat1 = status.pack()
    trailer = trailer if trailer is not None else Trailer()
    beats = [Beat(beat0, tuser(KIND_STATUS), False),
             Beat(beat1, tuser(KIND_STATUS), False)]
    beats += [Beat(pack_track(track), tuser(KIND_TRACK), False)
              for track in tracks]
    beats.append(Beat(match, tuser(KIND_STATUS), False))
    beats.append(Beat(trailer.pack(), tuser(KIND_STATUS), True))
    return beats


def result_packet(status, result):
    """The frame packet of a status and a frame.FrameResult."""
    return frame_packet(status, result.tracks, result.trailer, result.match_beat)


def gap_packet(kind, first, last, merged=False):
    return [Beat(pack_gap(first, last), tuser(kind, merged), True)]
