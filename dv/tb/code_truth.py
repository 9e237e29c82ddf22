"""Track codes against the generator's truth."""

from dataclasses import dataclass

import numpy as np

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import tables as TB
from fsymodel import tracks as T

CODE_NAMES = ("momentum", "polar", "azimuth")


def single_track_frames(build, seed, count, distance, projected=False, azimuth=None):
    """TimedFrames of one generated track each, with a drift time on every hit.

    projected and azimuth are passed to the track generator.
    """
    rng = np.random.default_rng(seed)
    return [T.generate_timed_frame(rng, build, tracks=1, distance=distance, projected=projected,
                                   azimuth=azimuth)
            for _ in range(count)]


def owner(frame, segments):
    """Index of the generated track that every region segment lies on, or None.

    A region segment lies on a track when its axial cell and its stereo cell are each within
    one cell of the track's layer-0 wire in that superlayer.
    """
    for index, track in enumerate(frame.tracks):
        near = True
        for region, segment in enumerate(segments):
            stereo_cell = segment.wire + segment.phi - P.PHI_CENTER
            near &= abs(int(np.floor(track.axial[region] + 0.5)) - segment.wire) <= 1
            near &= abs(int(np.floor(track.stereo[region] + 0.5)) - stereo_cell) <= 1
        if near:
            return index
    return None


def track_beats(packets):
    """Received track beats by frame number."""
    beats = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            beats[packet[0].data & 0xFFFFFFFF] = [beat.data for beat in packet[R.TRACK_BEATS]]
    return beats


@dataclass
class CodeErrors:
    """Received codes minus the true codes, one row per generated track found."""

    errors: list
    records: int = 0
    others: int = 0

    def rms(self):
        values = np.array(self.errors, dtype=float).reshape(-1, P.CODES)
        return np.sqrt(np.mean(values ** 2, axis=0)) if len(values) else np.full(P.CODES, np.nan)


def code_errors(frames, timed, beats, tables):
    """Compare each frame's received track codes with its generated tracks.

    frames are the model's (released, status, result) in the order of `timed`. The model's
    matches name each record's segments, and only the first record of each generated track
    counts, so a track that several road entries find is counted once. A received code is
    taken in the tables' code units and the errors are in the generator's units.
    """
    found = CodeErrors([])
    for (released, _, result), frame in zip(frames, timed):
        matches = F.link(result.region_lists, tables.roads, tables.road_uncorrectable(),
                         tables.build.wires, result.corrections)[0]
        received = beats[released.frame]
        assert len(received) == len(matches), f"frame {released.frame:#x}: record count"
        seen = set()
        for match, beat in zip(matches, received):
            found.records += 1
            segments = [result.region_lists[r][match.indexes[r]] for r in range(P.REGIONS)]
            index = owner(frame, segments)
            if index is None or index in seen:
                found.others += 1
                continue
            seen.add(index)
            fields = R.unpack_track(beat)
            truth = frame.tracks[index].codes()
            found.errors.append([fields[name] * unit - value for name, unit, value
                                 in zip(CODE_NAMES, TB.CODE_UNITS, truth)])
    return found
