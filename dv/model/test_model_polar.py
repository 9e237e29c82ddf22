"""Self-checks of the polar-angle refinement in the reference model."""

from dataclasses import replace

import numpy as np
import pytest

from fsymodel import banks as B
from fsymodel import frame as F
from fsymodel import lanes as L
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import polar_table as PT
from fsymodel import records as R
from fsymodel import regs as RG
from fsymodel import replay as RP
from fsymodel import scrub as SC
from fsymodel import secded as E
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

BINS = PL.Bins(polar_base=1000, azimuth_base=-512, polar_shift=4, azimuth_shift=5)


def track(polar, azimuth, saturated=False, coef_error=False):
    return F.Track(1234, polar, azimuth, 0x1ABC, saturated, coef_error, True)


@pytest.fixture(scope="module")
def large_tables():
    roads, coefs, _ = TB.generate(P.LARGE, 3000, 7)
    return F.Tables(P.LARGE, roads=roads, coefs=coefs)


@pytest.fixture(scope="module")
def track_frames(large_tables):
    """Frames of three tracks each that the tables fit."""
    rng = np.random.default_rng(21)
    cfg = dict(P.default_config(), track_on=True)
    frames = []
    while len(frames) < 8:
        hits = T.generate_frame(rng, P.LARGE, 3)[0]
        if len(F.run_frame(hits, large_tables, cfg).tracks) >= 2:
            frames.append(hits)
    return frames


# Arithmetic

def test_bin_words_round_trip():
    bins = PL.Bins(-300, 32767, 15, 9)
    word0, word1 = bins.words()
    assert (word0, word1) == (0x7FFFFED4, 0x9F)
    assert PL.Bins.from_words(word0, word1 | 0xFFFFFF00) == bins
    assert PL.unpack_word(PL.pack_word(-32768, 32767)) == (-32768, 32767)
    assert PL.pack_word(-1, -2) == 0xFFFEFFFF
    print("bin words and table words pack and unpack")


@pytest.mark.parametrize("polar, azimuth, where", [
    (1000, -512, (0, 0, 0)),
    (999, -513, (0, 0, 0)),
    (-32768, -32768, (0, 0, 0)),
    (1000 + 32 * 16 - 1, -512 + 32 * 32 - 1, (31, 31, 31)),
    (1000 + 32 * 16, -512 + 32 * 32, (31, 31, 31)),
    (32767, 32767, (31, 31, 31)),
    (1000 + 5 * 16 + 15, -512 + 7 * 32 + 31, (5, 7, 31)),
    (1000 + 5 * 16, -512 + 7 * 32 + 1, (5, 7, 1)),
])
def test_bins_clamps_and_fraction(polar, azimuth, where):
    place = PL.locate(polar, azimuth, BINS)
    assert (place.polar_bin, place.azimuth_bin, place.fraction) == where
    assert place.index == 32 * where[0] + where[1]


def test_shift_rounds_toward_minus_infinity():
    bins = PL.Bins(0, 0, 3, 3)
    assert PL.locate(-1, 5, bins).polar_bin == 0
    assert PL.locate(-1, -1, bins).azimuth_bin == 0
    assert PL.locate(17, 17, bins) == PL.Lookup(2, 2, 1)
    assert PL.correction(0, -1, 1, 4) == -1
    assert PL.correction(0, 1, 15, 4) == 0
    assert PL.correction(5, -3, 7, 2) == 5 + (-21 >> 2) == -1


def test_slope_at_its_extremes():
    largest = (1 << 15) - 1
    assert PL.correction(0, -32768, largest, 15) == -32767
    assert PL.correction(0, 32767, largest, 15) == 32766
    assert PL.correction(-32768, -32768, largest, 15) == -65535
    assert PL.correction(32767, 32767, largest, 15) == 65533
    assert PL.correction(7, 32767, 0, 0) == 7
    print("correction of S at its extremes within 17 bits")


@pytest.mark.parametrize("polar, value, want, saturated", [
    (32000, 767, 32767, False), (32000, 768, 32767, True),
    (-32000, -768, -32768, False), (-32000, -769, -32768, True),
    (100, -32768, -32668, False)])
def test_sum_saturates_and_sets_the_bit(polar, value, want, saturated):
    bins = PL.Bins(0, 0, 15, 15)
    table = PL.empty_table()
    table[PL.locate(polar, 0, bins).index] = PL.pack_word(value, 0)
    for before in (False, True):
        out = PL.refine([track(polar, 0, saturated=before)], table, bins).tracks[0]
        assert out.polar == want
        assert out.saturated == (saturated or before)
        assert (out.momentum, out.azimuth, out.road_address, out.refined) == (1234, 0, 0x1ABC, True)


def test_coefficient_error_and_enable_read_nothing():
    table = np.full(PL.WORDS, PL.pack_word(50, 0), dtype=np.uint32)
    errors = np.full(PL.WORDS, E.DOUBLE, dtype=np.int8)
    bad = F.Track(0, 0, 0, 0x123, False, True, False)
    good = track(2000, 0)
    result = PL.refine([bad, good], table, BINS, errors, enabled=False)
    assert result.tracks == [bad, good] and result.reads == [None, None]
    assert (result.sec_words, result.ded_words) == (0, 0)
    result = PL.refine([bad], table, BINS, errors)
    assert result.tracks == [bad] and result.reads == [None] and not result.polar_ded


def test_all_zero_words_change_nothing():
    tracks = [track(p, a, saturated=bool(p & 1)) for p, a in ((-32768, 5), (0, 0), (32767, -9))]
    result = PL.refine(tracks, PL.empty_table(), BINS)
    assert result.tracks == tracks
    assert len([index for index in result.reads if index is not None]) == 3


def test_single_and_double_bit_errors():
    table = np.full(PL.WORDS, PL.pack_word(-7, 64), dtype=np.uint32)
    errors = np.zeros(PL.WORDS, dtype=np.int8)
    first, second = track(1100, -500, saturated=True), track(1200, -100)
    errors[PL.locate(first.polar, first.azimuth, BINS).index] = E.SINGLE
    errors[PL.locate(second.polar, second.azimuth, BINS).index] = E.DOUBLE
    clean = PL.refine([first], table, BINS).tracks
    result = PL.refine([first, second, second], table, BINS, errors)
    assert result.tracks[0] == clean[0]
    assert result.tracks[1] == F.Track(0, 0, 0, 0x1ABC, False, True, True)
    assert (result.sec_words, result.ded_words) == (1, 2)
    assert result.polar_sec and result.polar_ded
    assert E.upset(0x12345678, [3]).level == E.SINGLE
    assert E.upset(0x12345678, [3, 35]).level == E.DOUBLE


# Frames

def test_frame_refines_fitted_tracks(large_tables, track_frames):
    cfg = dict(P.default_config(), track_on=True, polar_on=True)
    tables = replace(large_tables, polar=np.full(PL.WORDS, PL.pack_word(3, 32), dtype=np.uint32),
                     polar_bins=PL.Bins(0, -512, 11, 5))
    for hits in track_frames:
        off = F.run_frame(hits, tables, dict(cfg, polar_on=False))
        on = F.run_frame(hits, tables, cfg)
        assert off.tracks == off.fitted_tracks == on.fitted_tracks
        assert off.trailer == R.Trailer(False, False) and on.trailer == R.Trailer(True, False)
        for fitted, refined in zip(on.fitted_tracks, on.tracks):
            where = PL.locate(fitted.polar, fitted.azimuth, tables.polar_bins)
            assert refined.polar == fitted.polar + 3 + (32 * where.fraction >> 5)
            assert replace(refined, polar=fitted.polar) == fitted
    print(f"{len(track_frames)} frames refined")


def test_double_bit_error_keeps_coef_ded_apart(large_tables, track_frames):
    errors = np.full(PL.WORDS, E.DOUBLE, dtype=np.int8)
    tables = replace(large_tables, polar_errors=errors)
    cfg = dict(P.default_config(), track_on=True, polar_on=True)
    result = F.run_frame(track_frames[0], tables, cfg)
    assert result.tracks and all(t.coef_error and not t.polar for t in result.tracks)
    assert not result.coef_ded and result.coef_ded_words == 0
    assert result.polar_ded_words == len(result.tracks)
    assert result.trailer.pack() == 3
    off = F.run_frame(track_frames[0], tables, dict(cfg, track_on=False))
    assert not off.tracks and off.trailer.pack() == 1


# Records

@pytest.mark.parametrize("count", [0, 1, 16])
def test_frame_packet_ends_with_the_trailer(count):
    tracks = [track(i, -i) for i in range(count)]
    beats = R.frame_packet(R.Status(5, track_count=count), tracks, R.Trailer(True, True))
    assert len(beats) == R.packet_beats(count) == count + 4
    assert [b.last for b in beats] == [False] * (count + 3) + [True]
    assert [R.split_tuser(b.user)[0] for b in beats] == \
        [R.KIND_STATUS] * 2 + [R.KIND_TRACK] * count + [R.KIND_STATUS] * 2
    assert beats[-1].data == 3 and R.Trailer.unpack(beats[-1].data) == R.Trailer(True, True)
    assert beats[-2].data == 0
    assert R.frame_packet(R.Status(5), [])[-1].data == 0
    assert R.MAX_PACKET_BEATS == 20
    assert S.FIFO_BEATS == 64 * 20 + 128 == 1408


def test_latency_and_entry_of_a_full_packet():
    anchor = 1000
    assert S.LATENCY == 157
    assert S.entry_cycle(anchor, R.packet_beats(16)) == anchor + S.LATENCY - 20 - 2
    assert S.entry_cycle(anchor, R.packet_beats(0)) == anchor + S.LATENCY - 4 - 2


def released_frame(number, anchor, gap=None):
    return S.Released(number, anchor, anchor, anchor, [R.LANE_OK] * P.LANES,
                      [False] * P.LANES, False, gap, None)


def full_frames(count, step=32, tracks=16):
    """(released, status, result) of frames of `tracks` tracks, every other number missing."""
    frames = []
    for index in range(count):
        number = 2 * index
        gap = (number - 1, number - 1) if index else None
        result = F.FrameResult([0] * 6, [[], [], []], [0] * 3, [False] * 3,
                               tracks=[track(index, t) for t in range(tracks)],
                               polar_on=True)
        status = R.Status(number, track_count=tracks)
        frames.append((released_frame(number, 200 + step * index, gap), status, result))
    return frames


def test_fifo_holds_64_full_packets_and_their_gap_records():
    frames = full_frames(70)
    release = 200 + 32 * 70 + 2000
    fifo = O.play_output(frames, lambda cycle: cycle > release)
    sent = fifo.sent
    kinds = [(p.kind, p.frame if p.kind == R.KIND_STATUS else (p.first, p.last)) for p in sent]
    held = [p for p in sent if p.kind == R.KIND_STATUS]
    assert len(held) == S.FIFO_FRAMES and fifo.counters["fifo_dropped"] == 6

    # Each input-loss record closes the drop run ahead of it, and the last run closes
    # when the first packet leaves
    want = []
    for number in range(0, 140, 2):
        if number:
            want.append((R.KIND_GAP_INPUT, (number - 1, number - 1)))
        if number < 128:
            want.append((R.KIND_STATUS, number))
        if number > 128:
            want.insert(-1, (R.KIND_GAP_FIFO, (number - 2, number - 2)))
    want.append((R.KIND_GAP_FIFO, (138, 138)))
    assert kinds == want
    beats = sum(len(p.beats) for p in sent)
    assert beats == 64 * 20 + 75 <= S.FIFO_BEATS
    assert all(p.beats[-1].data == 1 for p in held)
    print(f"{len(held)} full packets held with {len(sent) - len(held)} gap records, {beats} beats")


# Banks and the register file

def test_table_and_bin_windows_with_the_bank_rule():
    banks = B.TableBanks(P.LARGE)
    rf = RG.RegisterFile(P.LARGE, tables=banks)
    assert B.polar_address(1, 31, 31) == 0x61FFC and B.polar_bins_address(1, 1) == 0x62014
    assert rf.write(B.polar_address(0, 2, 3), 0x12345678) == RG.SLVERR
    assert rf.write(B.polar_address(1, 2, 3), 0x12345678) == RG.OKAY
    assert rf.read(B.polar_address(1, 2, 3)) == (0x12345678, RG.OKAY)
    assert rf.read(B.polar_address(0, 2, 3)) == (0, RG.OKAY)
    assert rf.write(B.polar_bins_address(1, 0), 0x8000FFFF) == RG.OKAY
    assert rf.write(B.polar_bins_address(1, 1), 0xFFFFFF7A) == RG.OKAY
    assert rf.read(B.polar_bins_address(1, 1)) == (0x7A, RG.OKAY)
    assert rf.write(B.polar_bins_address(0, 1), 0x11) == RG.SLVERR
    for address in (0x62008, 0x6200C, 0x62018, 0x62020, 0x62FFC, 0x63200):
        assert rf.read(address) == (0, RG.SLVERR), hex(address)
        assert rf.write(address, 0) == RG.SLVERR, hex(address)
    tables = banks.tables(1, 0)
    assert tables.polar[2 * 32 + 3] == 0x12345678
    assert tables.polar_bins == PL.Bins(-1, -32768, 10, 7)
    assert banks.tables(0, 0).polar_bins == PL.Bins()

    # A pending swap refuses both banks, and after it bank 0 is the shadow
    rf.write(RG.CTRL, RG.TABLE_SWAP)
    assert rf.write(B.polar_address(1, 0, 0), 1) == RG.SLVERR
    assert rf.write(B.polar_bins_address(0, 0), 1) == RG.SLVERR
    rf.swap_taken("table")
    rf.swap_done("table")
    assert rf.write(B.polar_bins_address(0, 0), 1) == RG.OKAY
    assert rf.write(B.polar_address(1, 0, 0), 1) == RG.SLVERR
    writes = banks.window_writes(0, polar=PL.empty_table(), polar_bins=BINS)
    assert writes[:2] == [(0x62000, BINS.words()[0]), (0x62004, BINS.words()[1])]
    assert writes[-1] == (0x60FFC, 0) and len(writes) == 2 + PL.WORDS
    print("table and bin words follow the table pair")


def test_reset_leaves_zero_tables_and_bins(large_tables, track_frames):
    banks = B.TableBanks(P.LARGE)
    assert not banks.polar[0].any() and not banks.polar[1].any()
    assert banks.polar_bins == [[0, 0], [0, 0]]
    tables = replace(banks.tables(0, 0), roads=large_tables.roads, coefs=large_tables.coefs)
    cfg = dict(P.default_config(), track_on=True, polar_on=True)
    result = F.run_frame(track_frames[1], tables, cfg)
    assert result.tracks == result.fitted_tracks and result.tracks
    assert all(index is not None for index in result.polar_reads)


def test_swap_to_a_bank_with_other_bins_reaches_frames_in_order(large_tables, track_frames):
    frames = [(i, hits) for i, hits in enumerate(track_frames[:5])]
    lanes = L.sector_stream(frames)
    schedule = B.Schedule(P.LARGE)
    table = np.full(PL.WORDS, 0, dtype=np.uint32)
    table[::2] = PL.pack_word(40, 0)
    writes = schedule.registers.tables.window_writes(
        1, roads=large_tables.roads, coefs=large_tables.coefs, polar=table,
        polar_bins=PL.Bins(0, 0, 15, 0))
    for address, word in writes:
        assert schedule.write(2, address, word) == RG.OKAY
    assert schedule.write(3, RG.CTRL, RG.TRACK_EN) == RG.OKAY
    assert schedule.write(4, RG.POLAR_CTRL, RG.POLAR_EN) == RG.OKAY
    assert schedule.swap(40, "table") == RG.OKAY
    released, _ = S.run_lanes(lanes, P.LARGE, None, schedule)
    assert [status.table_bank for _, status, _ in released] == [0, 1, 1, 1, 1]
    for _, _, result in released[1:]:
        assert result.polar_on and result.tracks
        for fitted, refined in zip(result.fitted_tracks, result.tracks):
            step = 40 if min(max(fitted.azimuth, 0), 31) % 2 == 0 else 0
            assert refined.polar == fitted.polar + step

    # After the swap completes a write to bank 0 reaches only frames on bank 0
    schedule.swap_done("table")
    assert schedule.write(500, B.polar_bins_address(0, 1), 0xFF) == RG.OKAY
    assert schedule(600)[2] == 1 and schedule(600)[1].polar_bins == PL.Bins(0, 0, 15, 0)
    print("frames after the swap use bank 1's bin word and table")


def test_register_polar_ctrl_counters_and_summary():
    rf = RG.RegisterFile(P.LARGE)
    assert rf.read(RG.POLAR_CTRL) == (0, RG.OKAY)
    assert rf.write(RG.POLAR_CTRL, 0xFFFFFFFF) == RG.OKAY
    assert rf.read(RG.POLAR_CTRL) == (1, RG.OKAY)
    assert P.config_from_registers({"POLAR_CTRL": 1})["polar_on"]
    assert not P.default_config()["polar_on"]
    rf.count("polar_sec", amount=3)
    rf.count("polar_ded")
    assert rf.read(RG.sector_counter_address(24)) == (3, RG.OKAY)
    assert rf.read(RG.sector_counter_address(25)) == (1, RG.OKAY)
    assert rf.read(RG.sector_counter_address(30)) == (0, RG.SLVERR)
    result = F.FrameResult([0] * 6, [[], [], []], [0] * 3, [False] * 3,
                           polar_sec_words=2, polar_ded_words=1)
    summary = RG.frame_summary(released_frame(1, 10), result)
    assert summary == 1 << 15 | 1 << 16
    entry = RG.LogEntry(RG.LOG_FRAME, 1, summary)
    assert entry.head1 == 0x80018000
    scrub = RG.scrub_entry("polar", 0, SC.polar_row(1, 31, 2), True)
    assert (scrub.head0, scrub.head1) == (0x7E2, 0xD0000002)


def test_scrub_pass_and_rows_of_the_table():
    assert SC.polar_row(1, 0, 0) == 1024 and SC.polar_row(0, 31, 31) == 1023
    assert SC.store_rows(P.LARGE, "polar") * SC.RAMS["polar"] == 2048
    assert SC.pass_cycles(P.LARGE, 16, "polar") == 524_288
    assert SC.pass_cycles(P.SMALL, 16) == SC.pass_cycles(P.SMALL, 16, "coef") == 5_767_168
    stored = E.flip(E.codeword(0xCAFE0042), 7)
    assert SC.scrub_word(stored) == (E.codeword(0xCAFE0042), E.SINGLE)
    assert SC.log_entry("polar", 0, 5, E.DOUBLE).kind == RG.LOG_SCRUB_POLAR


def test_summary_log_and_spy_at_the_trailer(large_tables, track_frames):
    tables = replace(large_tables, polar_errors=np.full(PL.WORDS, E.DOUBLE, dtype=np.int8))
    frames = [(i, hits) for i, hits in enumerate(track_frames[:3])]
    lanes = L.sector_stream(frames)
    cfg = dict(P.default_config(), track_on=True, polar_on=True)
    released, stats = S.run_lanes(lanes, P.LARGE, tables, cfg)
    fifo = O.play_output(released)
    trailers = [p.trailer_entry for p in fifo.sent]
    seen = {}

    def observe(cycle, registers, spy):
        seen[cycle] = (len(registers.log), spy.frozen)
    events = [RP.write(0, RG.SPY_TRIGGER, 1 << RG.SUM_POLAR_DED), RP.write(1, RG.CTRL, RG.SPY_ARM)]
    state = RP.expected_registers(released, stats, fifo, events, observer=observe)
    assert state.summaries == [1 << 16] * 3
    assert state.frozen == 0 and state.registers.spy.frame == 0
    assert seen[trailers[0]] == (1, True)
    assert all(seen[c] == (0, False) for c in seen if 1 < c < trailers[0])
    tracks = sum(len(result.tracks) for _, _, result in released)
    counters, _ = state.counters()
    assert (counters["polar_ded"], counters["polar_sec"], counters["coef_ded"]) == (tracks, 0, 0)
    assert state.registers.irq_status == 1 << RG.IRQ_UNCORRECTABLE | 1 << RG.IRQ_SPY_FROZEN
    assert [entry for entry in state.log()] == [(RG.LOG_FRAME, n, 1 << 16) for n in range(3)]
    assert trailers[0] == fifo.sent[0].cycles[-1] - 3
    print(f"frame 0 logged and frozen at its trailer's entry, cycle {trailers[0]}")


# Track generator and refinement table generator

def test_projected_geometry_follows_the_projected_polar_angle():
    build = P.LARGE
    projected = T.region_track(build, 1, 1.5, 35.0, 18.0, projected=True)
    flat = T.region_track(build, 1, 1.5, T.axial_polar(35.0, 18.0), 18.0)
    assert np.allclose(projected.axial, flat.axial) and np.allclose(projected.slope, flat.slope)
    assert np.allclose(projected.stereo, flat.stereo)
    assert projected.codes()[1] == 3500 and projected.axial_polar < 35.0
    assert np.isclose(T.axial_polar(35.0, -18.0), projected.axial_polar)
    level = T.region_track(build, 1, 1.5, 35.0, 0.0, projected=True)
    assert np.allclose(level.axial, T.region_track(build, 1, 1.5, 35.0, 0.0).axial)
    first = T.draw_region_track(np.random.default_rng(4), build, projected=True)
    again = T.draw_region_track(np.random.default_rng(4), build, projected=True, azimuth=0.0)
    assert (first.polar, first.momentum) == (again.polar, again.momentum) and again.azimuth == 0.0


def test_bins_cover_the_polar_and_azimuth_ranges():
    bins = PT.DEFAULT_BINS
    low, high = bins.polar_range()
    assert low <= PT.POLAR_LOW and PT.POLAR_HIGH <= high and bins.polar_shift == 7
    low, high = bins.azimuth_range()
    assert low <= PT.AZIMUTH_LOW and PT.AZIMUTH_HIGH <= high and bins.azimuth_shift == 6
    assert PL.locate(PT.POLAR_LOW, PT.AZIMUTH_LOW, bins).polar_bin > 0
    assert PL.locate(PT.POLAR_HIGH, PT.AZIMUTH_HIGH, bins).polar_bin < 31


def test_fit_recovers_a_known_table():
    rng = np.random.default_rng(3)
    bins = PT.DEFAULT_BINS
    polar = rng.integers(800, 4000, 20000)
    azimuth = rng.integers(-1000, 1000, 20000)
    places = [PL.locate(p, a, bins) for p, a in zip(polar, azimuth)]
    values = rng.integers(-200, 200, PL.WORDS)
    slopes = rng.integers(-60, 60, PL.WORDS)
    truth = np.array([p + PL.correction(values[w.index], slopes[w.index], w.fraction, 6)
                      for p, w in zip(polar, places)])
    fitted_values, fitted_slopes = PT.fit_table(PT.Samples(polar, azimuth, truth), bins)
    used = np.unique([w.index for w in places])
    assert np.abs(fitted_values.reshape(-1)[used] - values[used]).max() <= 1
    assert np.abs(fitted_slopes.reshape(-1)[used] - slopes[used]).max() <= 2
    words = PL.table_words(fitted_values, fitted_slopes)
    assert np.abs(PT.residuals(PT.Samples(polar, azimuth, truth), words, bins)).max() <= 2


def test_generated_table_reduces_the_projected_error(large_tables):
    bins, words, samples = PT.generate(P.LARGE, large_tables, 3000, 101)
    check = PT.collect_samples(P.LARGE, large_tables, 600, 102)
    before = np.sqrt(np.mean((check.truth - check.polar) ** 2))
    after = np.sqrt(np.mean(PT.residuals(check, words, bins) ** 2))
    print(f"{len(samples)} samples fitted, RMS polar error {before:.2f} unrefined, "
          f"{after:.2f} refined on {len(check)} other tracks")
    assert after < before / 4
