"""Ring of sectors: events across sector edges and relative-mode roads."""

from collections import defaultdict
from dataclasses import dataclass, field

import numpy as np

from . import drift as DR
from . import frame as F
from . import lanes as LN
from . import params as P
from . import share as SH
from . import stream as S
from . import tables as TB
from . import tracks as T

# An image keeps this many wires clear of a sector edge, and a shared
# segment's layer-0 wire this many wires inside its band
EDGE_MARGIN = 2
BAND_MARGIN = 2
CHUNK = 300


@dataclass
class RingTrack:
    """One generated track in global wire coordinates, with its truth.

    sectors holds the sector of each region's images, owner the sector of
    the inner region segment, edge the owner's edge that the track crosses
    (share.LOWER or share.UPPER, None when it stays home) and kept_home
    whether all three region segments lie in the owner's sector. codes are
    the momentum and azimuth codes of the drawn track and its polar code,
    which holds for the unshifted track only.
    """

    track: T.RegionTrack
    shift: int
    sectors: tuple
    owner: int
    edge: int = None
    codes: tuple = ()

    @property
    def crossing(self):
        return self.edge is not None

    @property
    def kept_home(self):
        return all(s == self.owner for s in self.sectors)

    def images(self):
        """(x0, slope) of the six superlayer images in global coordinates."""
        return T.superlayer_images(self.track)


@dataclass
class RingEvent:
    """One event of a ring: global hits and the tracks that made them."""

    build: P.Build
    sectors: int
    hits: np.ndarray
    tracks: list
    entries: list = None
    track_hits: list = field(default_factory=list)

    @property
    def total(self):
        return self.sectors * self.build.wires

    def plane(self, sector):
        """The sector's own hits (superlayers, layers, wires)."""
        wires = self.build.wires
        return self.hits[..., sector * wires:(sector + 1) * wires].copy()

    @property
    def planes(self):
        """Every sector's hits, in sector order."""
        return [self.plane(sector) for sector in range(self.sectors)]

    def sector_entries(self, sector):
        """The six lanes' entry words of a sector, or None without times."""
        return None if self.entries is None else self.entries[sector]

    def lane_frames(self, sector, number):
        """The six lane frames of a sector, beats only."""
        plane = self.plane(sector)
        entries = self.sector_entries(sector)
        return [LN.lane_frame(number, lane, plane[lane],
                              entries=entries[lane] if entries else None)
                for lane in range(P.LANES)]

    def owned(self, sector, crossing=None):
        """Tracks whose inner segment the sector owns, optionally only the
        crossing (True) or home (False) ones."""
        return [t for t in self.tracks if t.owner == sector
                and (crossing is None or t.crossing == crossing)]


def image_wires(track):
    """Per region, the layer wires of the axial and stereo images."""
    return [(T.layer_wires(track.axial[r], track.slope[r]),
             T.layer_wires(track.stereo[r], track.stereo_slope[r]))
            for r in range(P.REGIONS)]


def region_extents(track):
    """Lowest and highest wire and the axial layer-0 wire of each region."""
    extents = []
    for axial, stereo in image_wires(track):
        both = np.concatenate([axial, stereo])
        extents.append((int(both.min()), int(both.max()), int(axial[0])))
    return np.array(extents)


def placements(build, extents, sector, crossing):
    """Integer shifts that place a track's inner region in `sector`.

    With crossing False every region stays inside the sector. With crossing
    True the middle or the outer region, or both, lie in a neighbour with
    their axial layer-0 wire inside its band, and every other region at
    home. Each region's images lie in one sector, clear of its edges.
    """
    wires = build.wires
    band_wires = 2 * SH.BAND
    base = sector * wires
    shifts = np.arange(base - 2 * wires, base + 3 * wires)
    low = extents[:, 0][None, :] + shifts[:, None]
    high = extents[:, 1][None, :] + shifts[:, None]
    layer0 = extents[:, 2][None, :] + shifts[:, None]
    home = np.floor_divide(low, wires)
    inside = ((home == np.floor_divide(high, wires))
              & (low - home * wires >= EDGE_MARGIN)
              & ((home + 1) * wires - 1 - high >= EDGE_MARGIN))
    owned = inside[:, 0] & (home[:, 0] == sector)
    offset = home - sector
    local = layer0 - home * wires
    upper_band = (offset == 1) & (local >= BAND_MARGIN) \
        & (local < band_wires - BAND_MARGIN)
    lower_band = (offset == -1) & (local >= wires - band_wires + BAND_MARGIN) \
        & (local < wires - BAND_MARGIN)
    outer_regions = slice(1, P.REGIONS)
    at_home = offset[:, outer_regions] == 0
    every_inside = inside[:, outer_regions].all(axis=1)
    if not crossing:
        good = owned & every_inside & at_home.all(axis=1)
        return [(int(s), None) for s in shifts[good]]
    found = []
    for edge, in_band in ((SH.UPPER, upper_band), (SH.LOWER, lower_band)):
        across = in_band[:, outer_regions]
        good = (owned & every_inside & (across | at_home).all(axis=1)
                & across.any(axis=1))
        found += [(int(s), edge) for s in shifts[good]]
    return found


def shifted_track(track, shift):
    """The track moved by a whole number of wires."""
    return T.RegionTrack(track.charge, track.momentum, track.polar,
                         track.azimuth, track.axial + shift,
                         track.stereo + shift, track.slope.copy(),
                         track.stereo_slope.copy())


def place_track(rng, build, sectors, crossing, sector=None, attempts=200):
    """Draw tracks until one fits; return a RingTrack."""
    for _ in range(attempts):
        owner = int(rng.integers(sectors)) if sector is None else sector
        drawn = T.draw_region_track(rng, build)
        extents = region_extents(drawn)
        options = placements(build, extents, owner, crossing)
        if not options:
            continue
        shift, edge = options[int(rng.integers(len(options)))]
        moved = shifted_track(drawn, shift)
        homes = np.floor_divide(extents[:, 0] + shift, build.wires)
        return RingTrack(moved, shift,
                         tuple(int(h) % sectors for h in homes),
                         owner, edge, drawn.codes())
    raise RuntimeError("no placement found for a ring track")


def generate_ring_event(rng, build, sectors=3, tracks=6, crossing=0.5,
                        occupancy=0.0, inefficiency=0.0, timed=False,
                        distance=None):
    """Return a RingEvent of `tracks` tracks over a ring of `sectors`.

    crossing is the share of tracks that cross an edge between the inner
    region and the middle or outer region. Sector s's wire w is global wire
    s W + w, and the ring wraps from the last sector to sector 0. With timed
    set every lane carries entries as tracks.generate_timed_frame fills them.
    """
    assert sectors >= 3, sectors
    if distance is None:
        distance = DR.default_tables(build)[1]
    total = sectors * build.wires
    crossings = rng.random(tracks) < crossing
    placed = [place_track(rng, build, sectors, bool(c)) for c in crossings]
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, total), dtype=bool)
    track_hits = [[[] for _ in range(P.SUPERLAYERS)] for _ in range(sectors)]
    for ring_track in placed:
        for sl, (x0, slope) in enumerate(ring_track.images()):
            wires, offsets = T.layer_crossings(x0, slope)
            keep = np.ones(P.LAYERS, dtype=bool)
            if inefficiency > 0:
                keep = rng.random(P.LAYERS) >= inefficiency
            for layer in range(P.LAYERS):
                if not keep[layer]:
                    continue
                wire = int(wires[layer]) % total
                hits[sl, layer, wire] = True
                sector, local = divmod(wire, build.wires)
                track_hits[sector][sl].append(
                    (layer, local, T.drift_bin(offsets[layer], distance)))
    noise = np.zeros_like(hits)
    if occupancy > 0:
        noise = (rng.random(hits.shape) < occupancy) & ~hits
        hits |= noise
    entries = None
    if timed:
        entries = []
        for sector in range(sectors):
            lanes = []
            for sl in range(P.SUPERLAYERS):
                part = noise[sl][:, sector * build.wires:
                                 (sector + 1) * build.wires]
                layer, wire = np.nonzero(part)
                bins = rng.integers(0, 16, layer.size)
                noise_hits = [(int(l), int(w), int(b))
                              for l, w, b in zip(layer, wire, bins)]
                lanes.append(T.fill_entries(track_hits[sector][sl],
                                            noise_hits))
            entries.append(lanes)
    return RingEvent(build, sectors, hits, placed, entries, track_hits)


def ring_streams(events, first=0, start=0, period=LN.FRAME_PERIOD,
                 skews=None):
    """Per sector, the six lanes' [cycle, beat] lists of a run of events.

    Event i carries frame number first + i and starts at start + i period,
    plus the sector's entry of skews when given.
    """
    sectors = events[0].sectors
    skews = skews or [0] * sectors
    streams = []
    for sector in range(sectors):
        frames = [(first + i, event.plane(sector))
                  for i, event in enumerate(events)]
        entries = None
        if events[0].entries is not None:
            entries = [event.sector_entries(sector) for event in events]
        streams.append(LN.sector_stream(frames, start + skews[sector],
                                        period, entries=entries))
    return streams


# Packets between neighbours

def neighbour_of(sector, edge, sectors):
    """The sector across an edge of `sector`."""
    return (sector - 1) % sectors if edge == SH.LOWER \
        else (sector + 1) % sectors


def neighbour_packets(event, sector, number, tables, cfg, lane_ok=None):
    """Packets the two neighbours of `sector` send for one event.

    Return {receive edge: three beats}: the lower neighbour's upper band at
    the lower receive port and the upper neighbour's lower band at the
    upper one. lane_ok defaults to every lane OK.
    """
    lane_ok = SH.ALL_LANES_OK if lane_ok is None else lane_ok
    packets = {}
    for edge in (SH.LOWER, SH.UPPER):
        neighbour = neighbour_of(sector, edge, event.sectors)
        result = F.run_frame(event.plane(neighbour), tables, cfg,
                             tracking=False)
        sent_edge = 1 - edge
        packets[edge] = SH.packet(number, sent_edge, lane_ok,
                                  SH.band(result, sent_edge))
    return packets


def port_samples(packets, cycles):
    """[cycle, beat] samples of packets whose last beats are in `cycles`."""
    samples = []
    for beats, cycle in zip(packets, cycles):
        samples += SH.packet_beats(beats, cycle)
    return sorted(samples)


def run_ring(streams, build, tables, cfg, link=0, timeout=32, until=None,
             time_en=False, calo=None):
    """Run every block of a ring with its neighbours' packets.

    streams holds per sector the lane lists of ring_streams, and tables and
    cfg are those of stream.run_lanes (shared by every block). A beat sent
    in cycle c is sampled by the neighbour in cycle c + link. calo holds per
    sector the cluster lane's [cycle, beat] items. Return per sector the
    (frames, stats) of stream.run_lanes.
    """
    sectors = len(streams)
    first = [S.run_lanes(lanes, build, tables, cfg, timeout, until, time_en,
                         share=SH.ShareInput())[0] for lanes in streams]
    sent = []
    for frames in first:
        ports = {SH.LOWER: [], SH.UPPER: []}
        for released, _, _ in frames:
            if released.packets is None:
                continue
            for edge, beats in released.packets.items():
                ports[edge] += SH.packet_beats(beats,
                                               released.send_cycle + link)
        sent.append(ports)
    runs = []
    for sector, lanes in enumerate(streams):
        below = neighbour_of(sector, SH.LOWER, sectors)
        above = neighbour_of(sector, SH.UPPER, sectors)
        share = SH.ShareInput(sent[below][SH.UPPER], sent[above][SH.LOWER])
        runs.append(S.run_lanes(lanes, build, tables, cfg, timeout, until,
                                time_en, share=share,
                                calo=calo[sector] if calo else None))
    return runs


# Roads in relative mode

@dataclass
class RingSample:
    """A clean ring track as the home block's linker sees it."""

    position: int
    slope_bin: int
    middle: int
    outer: int
    offsets: tuple
    codes: tuple
    halo: tuple

    @property
    def fit_offsets(self):
        """The six fit offsets in 1/16 cell, with no drift-time correction."""
        return tuple(DR.SUBCELL * value for value in self.offsets)


def collect_ring_samples(build, count, seed, cfg=None, sectors=3):
    """Clean single tracks whose inner segment lies in sector 1.

    Each track is placed at a random shift and kept when every region
    segment is found in the home sector or in a neighbour's band, in the
    extended coordinates of the home sector.
    """
    cfg = cfg or P.default_config()
    rng = np.random.default_rng(seed)
    tables = F.Tables(build)
    wires = build.wires
    home = 1
    samples = []
    for begin in range(0, count, CHUNK):
        size = min(CHUNK, count - begin)
        placed = [place_track(rng, build, sectors, bool(rng.random() < 0.5),
                              sector=home) for _ in range(size)]
        hits = np.zeros((size, P.SUPERLAYERS, P.LAYERS, sectors * wires),
                        dtype=bool)
        for index, ring_track in enumerate(placed):
            for sl, (x0, slope) in enumerate(ring_track.images()):
                layer_wires = T.layer_wires(x0, slope) % (sectors * wires)
                hits[index, sl, np.arange(P.LAYERS), layer_wires] = True
        planes = hits.reshape(size, P.SUPERLAYERS, P.LAYERS, sectors, wires)
        planes = np.moveaxis(planes, 3, 1)
        cells = F.region_stage(F.segment_stage(planes, tables, cfg), cfg)
        for index, ring_track in enumerate(placed):
            chosen = []
            for region in range(P.REGIONS):
                sector = ring_track.sectors[region]
                valid = np.flatnonzero(cells.valid[index, sector, region])
                target = int(np.floor(ring_track.track.axial[region] + 0.5))
                target -= sector * wires
                near = valid[np.abs(valid - target) <= 2]
                if near.size == 0:
                    break
                local = int(near[np.argmin(np.abs(near - target))])
                extended = local + (sector - home) * wires
                if not -2 * SH.BAND <= extended < wires + 2 * SH.BAND:
                    break
                chosen.append((extended,
                               int(cells.phi[index, sector, region, local]),
                               int(cells.lo_axial[index, sector, region,
                                                  local]),
                               sector != home))
            if len(chosen) < P.REGIONS:
                continue
            (w_in, p_in, lo_in, _), (w_mid, p_mid, _, h_mid), \
                (w_out, p_out, _, h_out) = chosen
            offsets = (w_in - wires // 2, p_in - P.PHI_CENTER, w_mid - w_in,
                       p_mid - P.PHI_CENTER, w_out - w_in,
                       p_out - P.PHI_CENTER)
            samples.append(RingSample(w_in >> 1, lo_in >> 1, w_mid >> 1,
                                      w_out >> 1, offsets, ring_track.codes,
                                      (False, h_mid, h_out)))
    return samples


def relative_low(low):
    """The 7-bit low position field that gives `low` in relative mode."""
    return low % (1 << F.LOW_BITS)


def build_relative_roads(build, samples):
    """Return (roads array in relative mode, [(class, sample)] kept)."""
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES),
                     dtype=np.uint32)
    by_key = defaultdict(list)
    for sample in samples:
        by_key[(sample.position, sample.slope_bin)].append(sample)
    kept = []
    reach = 1 << (F.LOW_BITS - 1)
    for (position, slope_bin), members in sorted(by_key.items()):
        groups = sorted(TB.cover(members), key=lambda g: (-len(g[4]), g[:4]))
        groups = sorted(groups[: P.ROAD_ENTRIES], key=lambda g: g[:4])
        for index, (m_low, m_len, o_low, o_len, covered) in enumerate(groups):
            for low, length in ((m_low, m_len), (o_low, o_len)):
                assert -SH.BAND <= low and low + length <= build.positions \
                    + SH.BAND, (position, low, length)
                assert -reach <= low - position < reach, (position, low)
            class_id = TB.window_class(position, m_low, m_len, o_low, o_len)
            roads[position, slope_bin, index] = F.encode_road(
                relative_low(m_low), m_len, relative_low(o_low), o_len,
                class_id)
            kept.extend((class_id, sample) for sample in covered)
    return roads, kept


def relative_roads(build=P.LARGE, count=20000, seed=1, cfg=None):
    """Return (roads, coefficients, samples) for a bank in relative mode.

    The windows of a road near an edge reach at most 8 positions past it.
    The coefficients are fitted by tables.fit_coefficients on the kept
    samples.
    """
    samples = collect_ring_samples(build, count, seed, cfg)
    roads, kept = build_relative_roads(build, samples)
    return roads, TB.fit_coefficients(kept), samples


def relative_tables(build=P.LARGE, count=20000, seed=1, cfg=None):
    """frame.Tables with relative_roads' roads and coefficients."""
    roads, coefs, _ = relative_roads(build, count, seed, cfg)
    return F.Tables(build, roads=roads, coefs=coefs, road_mode=F.RELATIVE)
