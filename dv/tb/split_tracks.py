"""Tracks whose hits spread over two frames."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import records as R
from fsymodel import share as SH
from fsymodel import tracks as T

# A hit half a cell from its wire drifts for one whole frame
HALF_CELL = 0.5
SPACING = 12
MARGIN = 8
# Previous frames whose hits can meet a frame's own in a union
REACH = 2


def drift_frames(crossing):
    """Drift time in frames of a hit `crossing` cells from its wire."""
    return abs(float(crossing)) / HALF_CELL


@dataclass
class TimedHit:
    superlayer: int
    layer: int
    wire: int
    time_bin: int
    arrival: float

    @property
    def late(self):
        return self.arrival >= 1.0


@dataclass
class SplitTrack:
    """One track of frame `frame`, its time within that frame and its timed hits.

    images holds the (x0, slope) of each of the six superlayers. A hit whose arrival is one
    frame or more lands in the next frame.
    """

    frame: int
    time: float
    images: list
    hits: list = field(default_factory=list)
    source: object = None

    @property
    def split(self):
        return len({hit.late for hit in self.hits}) == 2

    @property
    def late_hits(self):
        return sum(hit.late for hit in self.hits)

    def layer0(self):
        """Layer-0 wire of each superlayer image."""
        return [int(np.floor(x0 + 0.5)) for x0, _ in self.images]

    def owns(self, segments):
        """Whether the (inner, middle, outer) region segments lie on the track.

        A region segment lies on it when its axial cell and its stereo cell are each within one
        cell of the track's layer-0 wire in that superlayer.
        """
        wires = self.layer0()
        for region, segment in enumerate(segments):
            stereo_cell = segment.wire + segment.phi - P.PHI_CENTER
            if abs(segment.wire - wires[2 * region]) > 1:
                return False
            if abs(stereo_cell - wires[2 * region + 1]) > 1:
                return False
        return True


@dataclass
class SplitEvents:
    """Hit planes and entry lists of a run of frames and the tracks that made them.

    The run has one frame more than the frames that start tracks, to take the last frame's
    late hits.
    """

    hits: np.ndarray
    entries: list
    tracks: list

    @property
    def frames(self):
        return self.hits.shape[0]

    def of_frame(self, index):
        return [track for track in self.tracks if track.frame == index]


def clear_of(images, placed, spacing, superlayers=range(P.SUPERLAYERS)):
    """Whether each chosen superlayer image lies `spacing` wires or more from those placed."""
    for other in placed:
        for superlayer in superlayers:
            if abs(images[superlayer][0] - other[superlayer][0]) < spacing:
                return False
    return True


def inside(build, images, margin=MARGIN):
    return all(margin <= x0 < build.wires - margin for x0, _ in images)


def time_hits(track, build, rng, distance, inefficiency):
    """Give each hit of the track its drift-time bin and its arrival in frames."""
    for superlayer, (x0, slope) in enumerate(track.images):
        wires, crossing = T.layer_crossings(x0, slope)
        keep = np.ones(P.LAYERS, dtype=bool)
        if inefficiency > 0:
            keep = rng.random(P.LAYERS) >= inefficiency
        for layer in range(P.LAYERS):
            wire = int(wires[layer])
            if not keep[layer] or not 0 <= wire < build.wires:
                continue
            track.hits.append(TimedHit(superlayer, layer, wire,
                                       T.drift_bin(crossing[layer], distance),
                                       track.time + drift_frames(crossing[layer])))


def longest_drift(images):
    return max(drift_frames(c) for x0, slope in images for c in T.layer_crossings(x0, slope)[1])


def assemble(build, rng, tracks, frames, occupancy=0.0):
    """Plant every timed hit in its frame, add noise and build the entry lists.

    Each lane lists its track hits in the order they arrive, then its noise hits in wire order,
    up to 24 entries. Noise hits get random bins.
    """
    hits = np.zeros((frames, P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    arrivals = [[[] for _ in range(P.SUPERLAYERS)] for _ in range(frames)]
    for track in tracks:
        for hit in track.hits:
            frame = track.frame + int(hit.late)
            hits[frame, hit.superlayer, hit.layer, hit.wire] = True
            arrivals[frame][hit.superlayer].append(hit)
    noise = np.zeros_like(hits)
    if occupancy > 0:
        noise = (rng.random(hits.shape) < occupancy) & ~hits
        hits |= noise
    entries = []
    for frame in range(frames):
        lanes = []
        for superlayer in range(P.SUPERLAYERS):
            timed = sorted(arrivals[frame][superlayer], key=lambda hit: hit.arrival)
            layer, wire = np.nonzero(noise[frame, superlayer])
            bins = rng.integers(0, 16, layer.size)
            noise_hits = [(int(l), int(w), int(b)) for l, w, b in zip(layer, wire, bins)]
            lanes.append(T.fill_entries([(hit.layer, hit.wire, hit.time_bin) for hit in timed],
                                        noise_hits, LN.ENTRY_PLACES))
        entries.append(lanes)
    return SplitEvents(hits, entries, tracks)


def split_events(build, rng, pool, count, per_frame, distance, occupancy=0.0,
                 inefficiency=0.0, spacing=SPACING, tries=60):
    """Frames of `count` region tracks taken in order from `pool`, with their hits timed.

    Each track gets a time uniform within its frame and each hit a drift time from its distance
    to the wire, so a hit lands in the track's frame or the next. A pool track is passed over
    when one of its images leaves the sector's margin or lies closer than `spacing` wires to an
    image of a track of the same frame or of the two frames before, whose hits can meet in a
    union. A frame takes up to `per_frame` tracks and closes early after `tries` pool tracks
    in a row were passed over.
    """
    pool = iter(pool)
    tracks = []
    recent = []
    frame = 0
    while len(tracks) < count:
        placed = []
        passed = 0
        while len(placed) < per_frame and passed < tries and len(tracks) < count:
            source = next(pool, None)
            if source is None:
                raise RuntimeError(f"the pool ran out after {len(tracks)} tracks")
            images = T.superlayer_images(source)
            if not inside(build, images) or not clear_of(images, recent + placed, spacing):
                passed += 1
                continue
            passed = 0
            track = SplitTrack(frame, float(rng.uniform(0.0, 1.0)), images, source=source)
            time_hits(track, build, rng, distance, inefficiency)
            tracks.append(track)
            placed.append(images)
        frame += 1
        recent = [track.images for track in tracks[-REACH * per_frame:]
                  if frame - track.frame <= REACH]
    return assemble(build, rng, tracks, frame + 1, occupancy)


def slot_events(build, rng, frames, per_frame, distance, occupancy=0.0, inefficiency=0.0,
                spacing=SPACING, shifts=((-3, -2), (2, 3)), tries=400):
    """Frames of straight tracks in alternating slots, each wholly within its frame.

    The sector has 2 x per_frame slots. A frame takes the slots of its own parity, so its
    axial images sit `spacing` wires or more from those of the frames before and after it, and
    each track takes one of them at the same place in all three regions, moved by one jitter.
    Each region has its own slope, and its stereo image is the axial one moved by a whole
    number of wires. Frames two apart draw that number from the two ranges of `shifts` in turn.
    Their tracks can sit on the same wires, and the frame between them marks the older ones
    again as repeats, so the phi offsets must tell them apart by more than D_phi. A track's time
    is uniform over the part of its frame that leaves room for its longest drift, so every hit
    lands in its own frame.
    """
    slots = 2 * per_frame
    width = (build.wires - MARGIN) / slots
    jitter = max(0.0, (width - spacing) / 2)
    centres = MARGIN / 2 + width * (np.arange(slots) + 0.5)
    axial = range(0, P.SUPERLAYERS, 2)
    tracks = []
    recent = []
    for frame in range(frames):
        low, high = shifts[frame // 2 % len(shifts)]
        placed = []
        for slot in 2 * rng.permutation(per_frame) + frame % 2:
            for _ in range(tries):
                x0 = centres[slot] + rng.uniform(-jitter, jitter)
                images = []
                for region in range(P.REGIONS):
                    shift = int(rng.integers(low, high + 1))
                    slope = float(rng.uniform(build.slope_min, build.slope_max))
                    images += [(float(x0), slope), (float(x0 + shift), slope)]
                if clear_of(images, recent + placed, spacing, axial):
                    break
            else:
                raise RuntimeError(f"no slot track {spacing} wires clear in frame {frame}")
            time = float(rng.uniform(0.0, 1.0 - longest_drift(images)))
            track = SplitTrack(frame, time, images)
            time_hits(track, build, rng, distance, inefficiency)
            tracks.append(track)
            placed.append(images)
        recent = placed
    return assemble(build, rng, tracks, frames + 1, occupancy)


# Records against the tracks

def record_segments(build, tables, result, beat):
    """The (inner, middle, outer) segment triples of a frame that give a track beat exactly.

    The beat's road address names the inner row and the road entry, and each pair of middle
    and outer candidates in the entry's windows is fitted with the frame's corrections. The
    triples whose fit packs to the beat are returned, so a record is tied to its segments
    without the linker's pick.
    """
    fields = R.unpack_track(beat)
    word = tables.roads[fields["position"], fields["bin"], fields["entry"]]
    road = F.decode_road(word)
    if not road["valid"]:
        return []
    halo = SH.halo_segments(build, result.halos)
    rows = [F.candidates(result.region_lists[region], halo[region]) for region in (1, 2)]
    coef_ded = tables.coef_uncorrectable()
    found = []
    for inner_index, inner in enumerate(result.region_lists[0]):
        if (inner.position, inner.lo_axial >> 1) != (fields["position"], fields["bin"]):
            continue
        windows = [(F.window_start(road[f"{name}_low"], inner.position, tables.road_mode),
                    road[f"{name}_len"]) for name in ("middle", "outer")]
        picks = [[row for row in candidates if low <= row[0].position < low + length]
                 for candidates, (low, length) in zip(rows, windows)]
        for middle, middle_index, middle_halo, *_ in picks[0]:
            for outer, outer_index, outer_halo, *_ in picks[1]:
                indexes = (inner_index, middle_index, outer_index)
                marks = (False, middle_halo, outer_halo)
                pairs = [result.corrections[region][index] if not marks[region]
                         else (DR.UNREFINED, DR.UNREFINED)
                         for region, index in enumerate(indexes)]
                offsets = (inner.wire - build.wires // 2, inner.phi - P.PHI_CENTER,
                           middle.wire - inner.wire, middle.phi - P.PHI_CENTER,
                           outer.wire - inner.wire, outer.phi - P.PHI_CENTER)
                match = F.Match(offsets, road["class_id"], inner.position, fields["bin"],
                                fields["entry"], indexes, DR.fit_corrections(pairs),
                                all(a.refined and s.refined for a, s in pairs), marks)
                track = F.fit(match, tables.coefs, coef_ded)
                track = PL.refine([track], tables.polar, tables.polar_bins, tables.polar_errors,
                                  result.polar_on).tracks[0]
                if R.pack_track(track) == beat:
                    found.append((inner, middle, outer))
    return found


@dataclass
class Tally:
    """Tracks reported once, twice or not at all, and records owned by no track."""

    tracks: int = 0
    reported: int = 0
    twice: int = 0
    records: int = 0
    fakes: int = 0
    ambiguous: int = 0
    frames: int = 0
    missed: list = field(default_factory=list)

    @property
    def fraction(self):
        return self.reported / self.tracks if self.tracks else 0.0

    @property
    def twice_fraction(self):
        return self.twice / self.tracks if self.tracks else 0.0

    def line(self, label):
        return (f"{label}: {self.reported} of {self.tracks} tracks reported "
                f"({100 * self.fraction:.2f}%), {self.twice} reported in two frames "
                f"({100 * self.twice_fraction:.2f}%), {self.fakes} fake tracks in {self.frames} "
                f"frames ({self.fakes / max(self.frames, 1):.3f} per frame), {self.records} records")


def tally(build, tables, events, frames, beats, chosen=None):
    """Judge every track of `chosen` (all by default) against the received records.

    frames are the model's (released, status, result) of the run's frames in order and beats
    the received track beats by frame number. A track of frame f is reported by a record of
    frame f, f+1 or f+2 whose segments it owns. A record goes to the owning tracks of the
    latest of those frames, since the slot layouts put tracks two frames apart on the same
    wires, and a record that no track of its frame or the two frames before owns is a fake.
    """
    chosen = events.tracks if chosen is None else chosen
    owners = {}
    figure = Tally(frames=len(frames))
    for index, (released, _, result) in enumerate(frames):
        for beat in beats.get(released.frame, []):
            figure.records += 1
            triples = record_segments(build, tables, result, beat)
            if len(triples) > 1:
                figure.ambiguous += 1
            held = []
            for back in range(REACH + 1):
                held = [track for track in events.of_frame(index - back)
                        if any(track.owns(t) for t in triples)]
                if held:
                    break
            if not held:
                figure.fakes += 1
            for track in held:
                owners.setdefault(id(track), set()).add(index)
    for track in chosen:
        figure.tracks += 1
        seen = owners.get(id(track), set())
        if seen:
            figure.reported += 1
        else:
            figure.missed.append(track)
        if len(seen) > 1:
            figure.twice += 1
    return figure


def eligible(build, tables, cfg, tracks):
    """The tracks that the model reports when each is sent alone with all its hits in one frame."""
    found = []
    for track in tracks:
        plane = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
        for hit in track.hits:
            plane[hit.superlayer, hit.layer, hit.wire] = True
        lists = F.run_frame(plane, tables, cfg, tracking=False).region_lists
        matches = F.link(lists, tables.roads, tables.road_uncorrectable(), build.wires)[0]
        if any(track.owns([lists[r][m.indexes[r]] for r in range(P.REGIONS)]) for m in matches):
            found.append(track)
    return found
