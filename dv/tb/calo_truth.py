"""Matches of generated tracks against their own clusters."""

from dataclasses import dataclass, field

import numpy as np

from fsymodel import calo as CA
from fsymodel import calo_tracks as C
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R

import code_truth as CT

MASK32 = 0xFFFFFFFF

# Cluster trailers of frames one period apart may move this much earlier from frame to frame
PERIOD = 32
STEP_DOWN = PERIOD - CA.CADENCE_MIN


@dataclass
class Received:
    """One received frame packet split into its track beats, match beat and trailer."""

    tracks: list
    match: int
    trailer: R.Trailer

    def matched(self, track):
        """Cluster index of track `track`, or None when its matched-mask bit is clear."""
        if not self.trailer.matched >> track & 1:
            return None
        return self.match >> (CA.INDEX_BITS * track) & 0xF


def received_frames(packets):
    """Received frame packets by frame number."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] != R.KIND_STATUS:
            continue
        found[packet[0].data & MASK32] = Received([beat.data for beat in packet[2:-2]],
                                                 packet[-2].data,
                                                 R.Trailer.unpack(packet[-1].data))
    return found


def contract_offsets(rng, count, early=PERIOD):
    """Cluster completion offsets from t_anchor within the input contract, one a frame.

    Each offset lies from `early` cycles before the anchor to the anchor and at most STEP_DOWN
    below the one before, so the trailers of frames one period apart keep the cadence.
    """
    offsets = []
    previous = -early
    for _ in range(count):
        previous = int(rng.integers(max(-early, previous - STEP_DOWN), 1))
        offsets.append(previous)
    return offsets


def qualifying_clusters(rng, e_min, count=CA.CLUSTERS, spread=10000):
    """`count` valid clusters with random codes within +-spread and energies from e_min up."""
    clusters = []
    for _ in range(count):
        energy = int(rng.integers(e_min, 1 << 16))
        azimuth, polar = (int(v) for v in rng.integers(-spread, spread + 1, 2))
        clusters.append(CA.Cluster(True, energy, azimuth, polar,
                                   int(rng.integers(0, CA.SPARE_MASK + 1))))
    return clusters


def open_windows(rng, offset=2000):
    """32 entries with random offsets and the widest half-windows, which every cluster fits."""
    return [CA.Prediction(int(rng.integers(-offset, offset + 1)),
                          int(rng.integers(-offset, offset + 1)), CA.MASK16, CA.MASK16)
            for _ in range(CA.ENTRIES)]


@dataclass
class MatchTally:
    """Reported tracks by what their own cluster was and what they matched."""

    generated: int = 0
    reported: int = 0
    qualifying: int = 0
    own: int = 0
    other: int = 0
    unmatched: int = 0
    dropped: int = 0
    dropped_matched: int = 0
    below: int = 0
    below_matched: int = 0
    chance: float = 0.0
    misses: list = field(default_factory=list)

    @property
    def own_fraction(self):
        return self.own / self.qualifying if self.qualifying else 0.0

    @property
    def other_fraction(self):
        return self.other / self.qualifying if self.qualifying else 0.0

    @property
    def fake_fraction(self):
        return self.dropped_matched / self.dropped if self.dropped else 0.0

    def lines(self):
        return [f"{self.reported} of {self.generated} generated tracks reported",
                f"own cluster qualifies: {self.qualifying} tracks, {self.own} matched to it "
                f"({100 * self.own_fraction:.2f}%), {self.other} to another cluster "
                f"({100 * self.other_fraction:.2f}%), {self.unmatched} unmatched",
                f"own cluster dropped: {self.dropped} tracks, {self.dropped_matched} matched to a "
                f"noise cluster ({100 * self.fake_fraction:.2f}%), {self.chance:.2f} expected from "
                f"the density of qualifying clusters",
                f"own cluster below E_MIN: {self.below} tracks, {self.below_matched} matched"]


def face_share(prediction):
    """The share of the noise clusters' face that one entry's window covers."""
    polar = np.diff(C.FACE_POLAR)[0] * 100 / C.POLAR_UNIT
    azimuth = np.diff(C.FACE_AZIMUTH)[0] * 100 / C.AZIMUTH_UNIT
    return ((2 * prediction.polar_window + 1) * (2 * prediction.azimuth_window + 1)
            / (polar * azimuth))


def tally(frames, calo_frames, received, tables, e_min, predict=None, mom_shift=0):
    """Judge the first record of every generated track against its own cluster.

    frames are the model's (released, status, result) in the order of calo_frames. The model's
    links tie each record to its segments and so to its generated track (code_truth.owner).
    With the prediction table `predict`, a track without its own cluster adds to `chance` the
    share of the face that its window covers for every qualifying cluster of its frame.
    """
    figure = MatchTally()
    for (released, _, result), calo_frame in zip(frames, calo_frames):
        figure.generated += len(calo_frame.tracks)
        packet = received[released.frame]
        matches = F.link(result.region_lists, tables.roads, tables.road_uncorrectable(),
                         tables.build.wires, result.corrections)[0]
        assert len(matches) == len(packet.tracks), f"frame {released.frame:#x}: record count"
        seen = set()
        for record, match in enumerate(matches):
            segments = [result.region_lists[r][match.indexes[r]] for r in range(P.REGIONS)]
            index = CT.owner(calo_frame.timed, segments)
            if index is None or index in seen:
                continue
            seen.add(index)
            figure.reported += 1
            place = calo_frame.own[index]
            got = packet.matched(record)
            if place is None:
                figure.dropped += 1
                figure.dropped_matched += got is not None
                if predict is not None:
                    momentum = R.unpack_track(packet.tracks[record])["momentum"]
                    noise = sum(CA.qualifies(c, e_min) for c in calo_frame.clusters)
                    entry = predict[CA.entry_index(momentum, mom_shift)]
                    figure.chance += noise * face_share(entry)
            elif not CA.qualifies(calo_frame.clusters[place], e_min):
                figure.below += 1
                figure.below_matched += got is not None
            else:
                figure.qualifying += 1
                if got == place:
                    figure.own += 1
                elif got is None:
                    figure.unmatched += 1
                    figure.misses.append((released.frame, record, place))
                else:
                    figure.other += 1
                    figure.misses.append((released.frame, record, place))
    return figure


def fitted_lines(fitted, samples):
    """A short account of a fitted prediction table."""
    entry = np.asarray([CA.entry_index(int(m), fitted.shift) for m in samples.momentum])
    used = sorted(set(int(e) for e in entry))
    lines = [f"prediction table fitted to {len(samples)} tracks, MOM_SHIFT {fitted.shift}, "
             f"entries with samples {used}"]
    for index in used:
        (op, oa), (hp, ha) = fitted.offsets[index], fitted.windows[index]
        lines.append(f"entry {index}: {int((entry == index).sum())} samples, Op {op}, Oa {oa}, "
                     f"Hp {hp}, Ha {ha}")
    return lines
