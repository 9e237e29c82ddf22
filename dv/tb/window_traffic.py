"""Random two-frame traffic: tracks that last, move and split across frames."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import share as SH
from fsymodel import stream as S

import track_stimulus as TS

SPACING = {"large": 8, "small": 6}
EDGE_REACH = 10
REGION_REACH = 30
BORDER = 2
EDGE_SPREAD = 8
PERIOD_MAX = 38
ROW_ENTRIES = P.ROAD_ENTRIES
LOW_BITS = 7


@dataclass
class Track:
    """One straight track: a region segment per region, sent whole or split over two frames.

    late holds per superlayer the layers whose hits arrive one frame later, and life the
    number of frames in which the track is sent again.
    """

    cells: tuple
    patterns: tuple
    phis: tuple
    life: int = 0
    late: tuple = None
    kind: str = "new"

    def stereo(self, region):
        return self.cells[region] + self.phis[region] - P.PHI_CENTER

    def plant(self, hits, build, part=None):
        """Plant the track's hits: all of them, or its early or late part."""
        table = build.default_shift_table()
        for region in range(P.REGIONS):
            for superlayer, cell in ((2 * region, self.cells[region]),
                                     (2 * region + 1, self.stereo(region))):
                late = self.late[superlayer] if self.late is not None else 0
                layers = [layer for layer in range(P.LAYERS)
                          if part is None or (late >> layer & 1) == (part == "late")]
                wires = TS.pattern_wires(table, cell, self.patterns[region])
                TS.plant_wires(hits, superlayer, wires, layers)


@dataclass
class Mix:
    """Rates of one seed's traffic."""

    burst: float
    move: float
    far: float
    split: float
    noise: tuple
    skew: int
    tight: float
    window_write: float
    track_toggle: float
    number_skip: float
    restart: float
    lane_crc: float
    sharing: bool
    wrap: bool

    @classmethod
    def draw(cls, rng, sharing=None):
        return cls(burst=float(rng.uniform(0.08, 0.2)),
                   move=float(rng.uniform(0.2, 0.6)),
                   far=float(rng.uniform(0.2, 0.5)),
                   split=float(rng.uniform(0.1, 0.35)),
                   noise=tuple(rng.choice([0.0, 0.0005, 0.002, 0.005, 0.01], 3)),
                   skew=int(rng.choice([0, 2, 4, 7])),
                   tight=float(rng.uniform(0.2, 0.6)),
                   window_write=float(rng.uniform(0.08, 0.2)),
                   track_toggle=0.04,
                   number_skip=0.02,
                   restart=0.01,
                   lane_crc=0.02,
                   sharing=bool(rng.random() < 0.5) if sharing is None else sharing,
                   wrap=bool(rng.random() < 0.3))


@dataclass
class Traffic:
    """Every frame of a run with its timing, register writes and neighbour bands."""

    build: object
    mix: Mix
    planes: list = field(default_factory=list)
    tracks: list = field(default_factory=list)
    periods: list = field(default_factory=list)
    offsets: list = field(default_factory=list)
    crc_lanes: dict = field(default_factory=dict)
    skips: set = field(default_factory=set)
    restarts: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    first_window: int = 0
    bands: list = field(default_factory=list)
    packets: list = field(default_factory=list)

    @property
    def frames(self):
        return len(self.planes)

    def window_of(self, index):
        """WINDOW_CTRL of frame `index` by the write plan."""
        value = self.first_window
        for frame, (kind, data) in sorted(self.writes.items()):
            if frame <= index and kind == "window":
                value = data
        return value


def window_word(rng, enable_rate=0.8, junk_rate=0.25):
    """A WINDOW_CTRL word, now and then with reserved bits set, which the block ignores."""
    value = P.window_ctrl(bool(rng.random() < enable_rate), int(rng.integers(0, 4)),
                          int(rng.integers(0, 4)))
    if rng.random() < junk_rate:
        value |= int(rng.integers(0, 1 << 32)) & ~P.WINDOW_CTRL_MASK
    return value


def phi_range(build, cell):
    low = max(0, P.PHI_CENTER - (cell - BORDER))
    high = min(P.PHI_OFFSETS - 1, P.PHI_CENTER + (build.wires - 1 - BORDER - cell))
    return low, high


def clamp_cell(build, cell):
    return int(min(max(cell, BORDER), build.wires - 1 - BORDER))


def draw_track(build, rng, edge=None):
    """A new track, its segments near an edge when `edge` is given."""
    wires = build.wires
    if edge == SH.LOWER:
        inner = int(rng.integers(BORDER, 2 * EDGE_REACH))
    elif edge == SH.UPPER:
        inner = wires - 1 - int(rng.integers(BORDER, 2 * EDGE_REACH))
    else:
        inner = int(rng.integers(BORDER, wires - BORDER))
    reach = REGION_REACH if edge is None else EDGE_SPREAD
    middle = clamp_cell(build, inner + int(rng.integers(-reach, reach + 1)))
    outer = clamp_cell(build, middle + int(rng.integers(-reach, reach + 1)))
    cells = (inner, middle, outer)
    ranges = [phi_range(build, cell) for cell in cells]
    phis = tuple(int(rng.integers(low, high + 1)) for low, high in ranges)
    patterns = tuple(int(p) for p in rng.integers(0, build.slopes, P.REGIONS))
    return Track(cells, patterns, phis)


def moved_track(build, rng, track, far):
    """The track moved within a few positions and phi offsets, or farther when `far`."""
    cells, phis, patterns = [], [], []
    far_region = int(rng.integers(0, P.REGIONS))
    for region in range(P.REGIONS):
        sign = 1 if rng.random() < 0.5 else -1
        if far and (region == far_region or rng.random() < 0.3):
            if rng.random() < 0.6:
                shift, turn = sign * int(rng.integers(8, 15)), int(rng.integers(-2, 3))
            else:
                shift, turn = int(rng.integers(-3, 4)), sign * int(rng.integers(3, 7))
        else:
            shift, turn = int(rng.integers(-5, 6)), int(rng.integers(-2, 3))
        cell = clamp_cell(build, track.cells[region] + shift)
        low, high = phi_range(build, cell)
        cells.append(cell)
        phis.append(int(min(max(track.phis[region] + turn, low), high)))
        pattern = track.patterns[region]
        if rng.random() < 0.3:
            pattern = int(rng.integers(0, build.slopes))
        patterns.append(pattern)
    return Track(tuple(cells), tuple(patterns), tuple(phis), kind="far" if far else "near")


def clear(build, track, others):
    """Whether every axial and stereo cell lies far enough from the others'."""
    spacing = SPACING[build.name]
    for other in others:
        for region in range(P.REGIONS):
            if abs(track.cells[region] - other.cells[region]) < spacing:
                return False
            if abs(track.stereo(region) - other.stereo(region)) < spacing:
                return False
    return True


def split_layers(rng):
    """Per superlayer, a mask of two to four layers sent a frame late."""
    masks = []
    for _ in range(P.SUPERLAYERS):
        count = int(rng.integers(2, 5))
        layers = rng.choice(P.LAYERS, count, replace=False)
        masks.append(int(sum(1 << int(layer) for layer in layers)))
    return tuple(masks)


def life(rng):
    return int(rng.choice([0, 0, 0, 1, 1, 2, 3]))


def next_tracks(build, rng, mix, previous):
    """The tracks of one frame after the tracks of the frame before."""
    current = []

    # Send kept tracks again, moved or not
    for track in previous:
        if track.life <= 0 or track.late is not None:
            continue
        if rng.random() < mix.move:
            follower = moved_track(build, rng, track, bool(rng.random() < mix.far))
        else:
            follower = Track(track.cells, track.patterns, track.phis, kind="same")
        follower.life = track.life - 1
        others = [t for t in previous if t is not track] + current
        if clear(build, follower, others):
            current.append(follower)

    # Draw new tracks, past the cap in a burst
    if rng.random() < mix.burst:
        count = int(rng.integers(P.SEG_CAP + 1, P.SEG_CAP + 5))
    else:
        count = int(rng.integers(0, 6))
    for _ in range(count):
        for _ in range(30):
            edge = None
            if mix.sharing and rng.random() < 0.3:
                edge = int(rng.integers(0, 2))
            track = draw_track(build, rng, edge)
            if clear(build, track, previous + current):
                break
        else:
            continue
        if rng.random() < mix.split:
            track.late = split_layers(rng)
        else:
            track.life = life(rng)
        current.append(track)
    return current


def update_band(rng, band, build):
    """Neighbour band segments of the next frame: most stay, some move, some are new."""
    following = {}
    for (region, j), (bit, phi) in band.items():
        if rng.random() < 0.3:
            continue
        if rng.random() < 0.3:
            j = int(min(max(j + int(rng.integers(-1, 2)), 0), SH.BAND - 1))
            phi = int(min(max(phi + int(rng.integers(-3, 4)), 0), P.PHI_OFFSETS - 1))
        following[(region, j)] = (bit, phi)
    for _ in range(int(rng.integers(0, 3))):
        region = int(rng.choice(SH.BAND_REGIONS))
        j = int(rng.integers(0, SH.BAND))
        following[(region, j)] = (int(rng.integers(0, 2)), int(rng.integers(0, P.PHI_OFFSETS)))
    return following


def band_vector(band):
    vector = 0
    for (region, j), (bit, phi) in band.items():
        vector |= (1 << 5 | bit << 4 | phi) << (SH.FIELD_BITS * SH.field_index(region, j))
    return vector


def plan_traffic(build, rng, frames, mix=None):
    """Draw a run of `frames` frames with its timing, writes and neighbour bands."""
    mix = mix or Mix.draw(rng)
    traffic = Traffic(build, mix)
    traffic.first_window = window_word(rng)
    previous = []
    offsets = [0] * P.LANES
    bands = [{}, {}]
    toggled = None
    for index in range(frames):
        current = next_tracks(build, rng, mix, previous)

        # Keep the last frame free of split tracks, whose late parts would have no frame
        if index == frames - 1:
            current = [track for track in current if track.late is None]

        # Plant whole tracks, early parts, and the late parts of the frame before
        hits = TS.empty_plane(build)
        for track in current:
            track.plant(hits, build, "early" if track.late is not None else None)
        for track in previous:
            if track.late is not None:
                track.plant(hits, build, "late")
        occupancy = float(rng.choice(mix.noise))
        if occupancy:
            hits |= rng.random(hits.shape) < occupancy
        traffic.planes.append(hits)
        traffic.tracks.append(current)

        # Keep every lane's trailers at least the cadence minimum apart
        period = S.CADENCE_MIN
        if rng.random() >= mix.tight:
            period = int(rng.integers(S.CADENCE_MIN + 1, PERIOD_MAX + 1))
        lanes = []
        for lane in range(P.LANES):
            low = max(0, offsets[lane] + S.CADENCE_MIN - period)
            lanes.append(int(rng.integers(low, max(low, mix.skew) + 1)))
        offsets = lanes
        traffic.periods.append(period)
        traffic.offsets.append(list(offsets))

        # Errors, number skips and register writes between frames
        if index and rng.random() < mix.lane_crc:
            traffic.crc_lanes[index] = int(rng.integers(0, P.LANES))
        if index and rng.random() < mix.number_skip:
            traffic.skips.add(index)
        elif index and rng.random() < mix.restart:
            traffic.restarts[index] = int(rng.integers(1, 1000))
        if index and toggled is not None and index >= toggled:
            traffic.writes[index] = ("track", True)
            toggled = None
        elif index and rng.random() < mix.window_write:
            traffic.writes[index] = ("window", window_word(rng))
        elif index and index < frames - 3 and rng.random() < mix.track_toggle:
            traffic.writes[index] = ("track", False)
            toggled = index + int(rng.integers(1, 3))

        # Move the neighbours' band segments on
        if mix.sharing:
            bands = [update_band(rng, band, build) for band in bands]
            traffic.bands.append([dict(band) for band in bands])
            packets = []
            for edge in (SH.LOWER, SH.UPPER):
                if rng.random() < 0.03:
                    packets.append(None)
                    continue
                lane_ok = SH.ALL_LANES_OK
                if rng.random() < 0.05:
                    lane_ok &= ~(1 << int(rng.integers(0, len(SH.LANE_OK_SUPERLAYERS))))
                packets.append((int(rng.integers(-8, SH.TOLERANCE + 1)), lane_ok))
            traffic.packets.append(packets)
        previous = current
    return traffic


# Roads

def inner_segments(build, hits, cfg):
    """(wire, lo_a) of every region segment of the inner region, before the cap."""
    cells = F.region_stage(F.segment_stage(hits, F.Tables(build), cfg), cfg)
    wires = np.flatnonzero(cells.valid[0])
    return [(int(w), int(cells.lo_axial[0][w])) for w in wires]


def around(rng, position, positions):
    """A window of one to seven positions that holds `position`."""
    below = int(rng.choice([0, 0, 1, 2, 3]))
    above = int(rng.choice([0, 0, 1, 2, 3]))
    start = max(position - below, 0)
    return start, min(position + above, positions - 1) - start + 1


def halo_window(rng, build, edge):
    """A window over part of the lower or upper halo."""
    length = int(rng.integers(2, 9))
    if edge == SH.LOWER:
        start = -SH.BAND + int(rng.integers(0, SH.BAND - length + 2))
    else:
        start = build.positions + int(rng.integers(-2, SH.BAND - length + 1))
    return start, length


def traffic_roads(build, traffic, rng, cfg, classes):
    """Road rows for the inner segments of every frame and of every frame's union.

    A row of a track's inner segment gets one or two entries whose windows hold the track's
    middle and outer segments, and some entries whose windows hold another track's segments
    or, with sharing, part of a halo. Rows that several frames read take the entries of all,
    up to eight.
    """
    rows = {}
    positions = build.positions
    for index, hits in enumerate(traffic.planes):
        previous = traffic.tracks[index - 1] if index else []
        nearby = traffic.tracks[index] + previous
        planes = [hits] if not index else [hits, hits | traffic.planes[index - 1]]
        for plane in planes:
            for wire, lo_axial in inner_segments(build, plane, cfg):
                row = rows.setdefault((wire >> 1, lo_axial >> 1), [])
                owners = [t for t in nearby if abs(t.cells[0] - wire) <= 1]
                windows = []
                if owners:
                    track = owners[0]
                    for _ in range(int(rng.integers(1, 3))):
                        windows.append((around(rng, track.cells[1] >> 1, positions),
                                        around(rng, track.cells[2] >> 1, positions)))
                    if rng.random() < 0.35 and len(nearby) > 1:
                        other = nearby[int(rng.integers(0, len(nearby)))]
                        windows.append((around(rng, other.cells[1] >> 1, positions),
                                        around(rng, other.cells[2] >> 1, positions)))
                if not owners and rng.random() < 0.3:
                    centre = [int(rng.integers(0, positions)) for _ in range(2)]
                    windows.append((around(rng, centre[0], positions),
                                    around(rng, centre[1], positions)))
                if traffic.mix.sharing:
                    for edge, near in ((SH.LOWER, wire >> 1 < EDGE_REACH),
                                       (SH.UPPER, wire >> 1 >= positions - EDGE_REACH)):
                        if near and rng.random() < 0.7:
                            middle = halo_window(rng, build, edge)
                            outer = halo_window(rng, build, edge)
                            if owners and rng.random() < 0.5:
                                middle = around(rng, owners[0].cells[1] >> 1, positions)
                            windows.append((middle, outer))
                for (middle_start, middle_len), (outer_start, outer_len) in windows:
                    if len(row) == ROW_ENTRIES:
                        break
                    word = F.encode_road(middle_start % (1 << LOW_BITS), middle_len,
                                         outer_start % (1 << LOW_BITS), outer_len,
                                         classes[int(rng.integers(0, len(classes)))])
                    if word not in row:
                        row.append(word)
    roads = np.zeros((positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    for (position, slope_bin), words in rows.items():
        for entry, word in enumerate(words):
            roads[position, slope_bin, entry] = word
    return roads
