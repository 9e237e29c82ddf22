"""Self-checks of the reference model."""

import zlib

import numpy as np
import pytest

from fsymodel import frame as F
from fsymodel import lanes as L
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import runs
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T


def corner_frame(build):
    """The reference documents' pattern, 1-based wires, 0 = no hit."""
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for sl, wires in ((0, (66, 66, 0, 0, 65, 65)), (1, (70, 70, 0, 69, 0, 69))):
        for layer, wire in enumerate(wires):
            if wire:
                hits[sl, layer, wire - 1] = True
    return hits


@pytest.fixture(scope="module")
def large_tables():
    roads, coefs, _ = TB.generate(P.LARGE, 3000, 7)
    return F.Tables(P.LARGE, roads=roads, coefs=coefs)


def test_crc_matches_zlib():
    rng = np.random.default_rng(1)
    beats = [int(v) for v in rng.integers(0, 1 << 63, 25, dtype=np.int64)]
    data = b"".join(beat.to_bytes(8, "little") for beat in beats)
    assert L.crc32(beats) == zlib.crc32(data)
    frame = L.lane_frame(9, 2, rng.random((6, 256)) < 0.05)
    assert frame[-1] & L.MASK32 == L.crc32(frame[:-1])
    print("CRC agrees with zlib")


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_corner_case(build):
    cfg = P.default_config()
    result = F.run_frame(corner_frame(build), F.Tables(build), cfg)
    assert result.region_count == [1, 0, 0]
    segment = result.region_lists[0][0]
    assert (segment.wire, segment.phi, segment.sum) == (65, 12, 8)
    assert (segment.lo_axial, segment.lo_stereo) == (4, 4)
    axial, stereo = F.wire_list(segment, F.Tables(build).shift,
                                F.Tables(build).shift)
    one_based = [[0 if w is None else w + 1 for w in wires]
                 for wires in (axial, stereo)]
    assert one_based == [[66, 66, 0, 0, 65, 65], [70, 70, 0, 69, 0, 69]]
    print(f"{build.name}: one region segment {segment}")


def test_small_efficiency_run():
    run, (low, high) = runs.efficiency(P.LARGE, tracks=1000, seed=3)
    assert (run.lost == 0).all()
    assert all(low <= misses <= high for misses in run.misses)
    print(f"misses per superlayer {run.misses.tolist()} in [{low}, {high}]")


def test_binomial_interval_for_target():
    assert runs.binomial_interval(5000, 11.15) == (4, 21)
    assert abs(runs.expected_misses(5000, 0.05, 4) - 11.15) < 0.01


def test_default_table_covers_slope_range():
    rng = np.random.default_rng(2)
    for build in (P.LARGE, P.SMALL):
        x0, slope = T.draw_segments(rng, build, 20000)
        wires = T.layer_wires(x0, slope)
        sequences = set(map(tuple, (wires - wires[:, :1]).tolist()))
        patterns = set(map(tuple, build.default_shift_table().tolist()))
        assert sequences == patterns


def test_records_round_trip():
    status = R.Status(0xDEADBEEF, [1, 2, 3, 4, 5, 7],
                      [True, False, True, False, False, True],
                      [True, False, True], True, False, True, False, True,
                      [127, 0, 5, 64, 1, 99], [15, 8, 0], 16, 1, 0)
    assert R.Status.unpack(*status.pack()) == status
    track = F.Track(-32768, 1234, -1, (127 << 6) | (5 << 3) | 6, True, False)
    fields = R.unpack_track(R.pack_track(track))
    assert (fields["momentum"], fields["polar"], fields["azimuth"]) == (
        -32768, 1234, -1)
    assert (fields["position"], fields["bin"], fields["entry"]) == (127, 5, 6)
    assert fields["saturated"] and not fields["coef_error"]
    assert R.unpack_gap(R.pack_gap(0xFFFFFFFF, 3)) == (0xFFFFFFFF, 3)
    word = F.encode_road(17, 8, 100, 1, 1023)
    assert F.decode_road(word) == {"valid": 1, "middle_low": 17,
                                   "middle_len": 8, "outer_low": 100,
                                   "outer_len": 1, "class_id": 1023}
    assert P.unpack_shift_pattern(P.pack_shift_pattern((0, -1, -4, 3, 0, -2))
                                  ) == (0, -1, -4, 3, 0, -2)


def test_fitter_rounding_and_saturation():
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    coefs[3, 0:7] = [10, 128, 0, 0, 0, 0, 0]
    coefs[3, 7:14] = [32767, 32767, 0, 0, 0, 0, 0]
    coefs[3, 14:21] = [-5, -1, 0, 0, 0, 0, 0]
    match = F.Match((3, 0, 0, 0, 0, 0), 3, 1, 2, 3)
    track = F.fit(match, coefs, np.zeros(P.CLASSES, dtype=bool))
    assert (track.momentum, track.polar, track.azimuth) == (12, 32767, -5)
    assert track.saturated
    dead = np.zeros(P.CLASSES, dtype=bool)
    dead[3] = True
    track = F.fit(match, coefs, dead)
    assert (track.momentum, track.coef_error, track.saturated) == (0, True,
                                                                   False)


def test_generated_frame_end_to_end(large_tables):
    rng = np.random.default_rng(11)
    cfg = P.default_config()
    cfg["track_on"] = True
    frames = [(500 + i, T.generate_frame(rng, P.LARGE, 2, 0.001)[0])
              for i in range(4)]
    lanes = L.sector_stream(frames, start=5)
    released, _ = S.run_lanes(lanes, P.LARGE, large_tables, cfg)
    assert [r.frame for r, _, _ in released] == [500, 501, 502, 503]
    assert sum(len(result.tracks) for _, _, result in released) > 0
    sent, _ = O.run_output(released)
    for (info, status, _), packet in zip(released, sent):
        assert packet.cycles[-1] == info.anchor + S.LATENCY == packet.due
        assert R.Status.unpack(packet.beats[0].data,
                               packet.beats[1].data) == status
    print(f"{len(sent)} frame packets on time")


def test_crc_error_on_trailer_zero_fills_lane():
    rng = np.random.default_rng(4)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(3)]
    lanes = L.sector_stream(frames)
    lanes[3] = L.bad_crc(lanes[3], 26 + 25)
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    codes = [r.lane_code for r, _, _ in released]
    assert codes[1] == [0, 0, 0, R.LANE_CRC, 0, 0] and codes[2] == [0] * 6
    assert not released[1][0].hits[3].any()
    assert stats["lanes"][3]["crc"] == 1


def test_lane_one_frame_late_is_misaligned():
    rng = np.random.default_rng(5)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(4)]
    lanes = L.sector_stream(frames)
    lanes[1] = L.renumber(lanes[1], 2 * 26, 3 * 26 - 1, 1)
    released, _ = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                              P.default_config())
    assert released[2][0].frame == 2
    assert released[2][0].lane_code[1] == R.LANE_MISALIGNED


def test_fifo_drops_and_gap_records():
    rng = np.random.default_rng(6)
    hits = T.generate_frame(rng, P.LARGE, 1)[0]
    frames = [(i, hits) for i in range(70)]
    lanes = L.sector_stream(frames)
    released, _ = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                              P.default_config())
    stop = released[-1][0].anchor + 400
    sent, counters = O.run_output(released, lambda cycle: cycle > stop)
    kinds = [(p.kind, p.frame, p.first, p.last) for p in sent]
    assert counters["fifo_dropped"] == 6
    assert kinds[:64] == [(R.KIND_STATUS, i, None, None) for i in range(64)]
    assert kinds[64] == (R.KIND_GAP_FIFO, None, 64, 69)


def test_register_defaults_decode_to_config():
    assert P.config_from_registers({}) == P.default_config()
    cfg = P.config_from_registers({"CTRL": 1, "FILTER": 0x33})
    assert cfg["track_on"] and cfg["bleed"] == 3 and cfg["filter_min"] == 3
