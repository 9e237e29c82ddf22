"""Self-checks of the cluster generator and the prediction table fit."""

import numpy as np
import pytest

from fsymodel import calo as CA
from fsymodel import calo_table as CT
from fsymodel import calo_tracks as C
from fsymodel import params as P
from fsymodel import tracks as T


def test_invalid_beats_have_valid_clear():
    rng = np.random.default_rng(4)
    beats = [C.invalid_cluster(rng).beat() for _ in range(100)]
    assert all(CA.parse_cluster(beat).beat() == beat for beat in beats)
    assert not any(beat >> 63 for beat in beats)
    assert len(set(beats)) == 100


def test_bend_follows_charge_over_momentum():
    rng = np.random.default_rng(5)
    for _ in range(200):
        track = T.draw_region_track(rng, P.LARGE, projected=True)
        polar, azimuth = C.face_angles(track)
        turn = track.charge / track.momentum
        assert azimuth - track.azimuth == pytest.approx(C.AZIMUTH_BEND * turn)
        assert polar - track.polar == pytest.approx(C.POLAR_BEND * turn)


def test_own_cluster_spread_and_energy():
    rng = np.random.default_rng(6)
    tracks = [T.draw_region_track(rng, P.LARGE, projected=True) for _ in range(4000)]
    clusters = [C.own_cluster(rng, track) for track in tracks]
    faces = np.array([C.codes_of(*C.face_angles(track)) for track in tracks])
    codes = np.array([(c.polar, c.azimuth) for c in clusters])
    spread = np.std(codes - faces, axis=0)
    assert spread[0] == pytest.approx(C.POLAR_SPREAD * 100 / C.POLAR_UNIT, rel=0.1)
    assert spread[1] == pytest.approx(C.AZIMUTH_SPREAD * 100 / C.AZIMUTH_UNIT, rel=0.1)
    ratio = np.array([c.energy * C.ENERGY_UNIT / 1000 / np.hypot(t.momentum, C.PION_MASS)
                      for c, t in zip(clusters, tracks)])
    assert abs(ratio.mean() - 1) < 0.01 and 0.03 < ratio.std() < 0.12


def test_frame_places_and_spacing():
    rng = np.random.default_rng(7)
    for _ in range(40):
        frame = C.generate_calo_frame(rng, P.LARGE, tracks=2, drop=0.3, noise=(4, 12))
        assert len(frame.clusters) == C.BEATS
        valid = [c for c in frame.clusters if c.valid]
        for index, first in enumerate(valid):
            assert all(C.apart(first, second) for second in valid[index + 1:])
        for place, cluster in zip(frame.own, frame.own_clusters):
            if place is not None:
                assert frame.clusters[place] == cluster
        dropped = [c for p, c in zip(frame.own, frame.own_clusters) if p is None]
        assert not any(c in frame.clusters for c in dropped)


def test_entry_and_shift():
    assert list(CT.entry_of([0, 127, 128, -1, -32768, 32767], 7)) == [0, 0, 1, 16, 31, 15]
    assert CT.covering_shift([1500, -1400, 600]) == 7
    assert CT.covering_shift([15, -3]) == 0


def test_fit_recovers_offsets():
    rng = np.random.default_rng(8)
    count = 20000
    momentum = rng.integers(500, 1500, count) * rng.choice((-1, 1), count)
    polar = rng.integers(800, 4000, count)
    azimuth = rng.integers(-1000, 1000, count)
    bend = (300000 / momentum).astype(np.int64)
    samples = CT.Samples(momentum, polar, azimuth,
                         polar + 10 + np.round(rng.normal(0, 10, count)).astype(np.int64),
                         azimuth + bend + np.round(rng.normal(0, 10, count)).astype(np.int64))
    fitted = CT.fit(samples)
    assert fitted.shift == 7
    for index in (4, 8, 20, 24):
        low = (index % 16) << 7
        middle = 300000 / ((low + 64) * (1 if index < 16 else -1))
        assert fitted.offsets[index][0] == pytest.approx(10, abs=2)
        assert fitted.offsets[index][1] == pytest.approx(middle, rel=0.15)
    assert CT.in_window(samples, fitted).mean() > 0.99
    assert (fitted.offsets[0] == fitted.offsets[3]).all()
    table = fitted.table()
    assert len(table) == CA.ENTRIES
    assert table[20].words()[1] == int(fitted.windows[20][0]) | int(fitted.windows[20][1]) << 16
    entries = CT.entry_of(momentum[:50], 7)
    assert all(CA.entry_index(m, 7) == e for m, e in zip(momentum[:50], entries))
