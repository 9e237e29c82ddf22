"""Self-checks of the calorimeter cluster matching in the reference model."""

import numpy as np
import pytest

from fsymodel import banks as B
from fsymodel import calo as CA
from fsymodel import frame as F
from fsymodel import lanes as L
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as RG
from fsymodel import replay as RP
from fsymodel import spy as SP
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

WIDE = CA.Prediction(0, 0, 0xFFFF, 0xFFFF)


def cluster(polar, azimuth, energy=100, valid=True):
    return CA.Cluster(valid, energy, azimuth, polar)


def track(momentum=100, polar=0, azimuth=0, coef_error=False):
    return F.Track(momentum, polar, azimuth, 0x123, False, coef_error)


def frame_at(lane, number, last_cycle, clusters=(), edit=None):
    """Play one cluster frame into a ClusterLane, its trailer in `last_cycle`."""
    samples = CA.frame_samples(CA.cluster_frame(number, clusters), last_cycle)
    if edit is not None:
        samples = edit(samples)
    for cycle, beat in samples:
        lane.step(cycle, beat)
    return samples


def deadline(lane, cycle, number, offset=53):
    """F's deadline in `cycle`, F released `offset` cycles before it (the large build's)."""
    return lane.deadline(cycle, number, cycle - offset)


def register(clusters, present=True):
    padded = list(clusters) + [CA.NO_CLUSTER] * (CA.CLUSTERS - len(clusters))
    return CA.ClusterRegister(0, present, CA.CAUSE_NONE if present else CA.CAUSE_MISSING, padded)


# Beats, frames and table words

def test_cluster_beat_and_frame_format():
    beat = CA.cluster_beat(True, 0xBEEF, -2, -32768, spare=0x1234)
    assert beat == 1 << 63 | 0x1234 << 48 | 0xBEEF << 32 | 0xFFFE << 16 | 0x8000
    assert CA.parse_cluster(beat) == CA.Cluster(True, 0xBEEF, -2, -32768, 0x1234)
    beats = CA.cluster_frame(0x12345678, [cluster(5, -5)])
    assert len(beats) == CA.FRAME_BEATS == 18
    assert beats[0] == L.header_beat(0x12345678, 6) and beats[2:17] == [0] * 15
    assert beats[-1] >> 40 == 0xF5AE06
    assert beats[-1] & 0xFFFFFFFF == L.crc32(beats[:-1])
    samples = CA.frame_samples(beats, 100, gaps=(1, 17))
    assert samples[-1][0] == 100 and samples[0][0] == 100 - 17 - 2
    assert samples[1][0] - samples[0][0] == 2 and samples[17][0] - samples[16][0] == 2
    print("cluster beat fields, 18 beats with the CRC over header and clusters")


def test_prediction_words_and_addresses():
    entry = CA.Prediction(-1, 32767, 0xFFFF, 7)
    assert entry.words() == (0x7FFFFFFF, 0x0007FFFF)
    assert CA.Prediction.from_words(*entry.words()) == entry
    assert CA.predict_address(1, 31, 1) == 0x631FC
    assert CA.decode_address(0x63108) == (1, 1, 0)
    assert CA.decode_address(0x63200) is None and CA.decode_address(0x62FFC) is None
    assert CA.entry_index(-1, 0) == 17 and CA.entry_index(0, 0) == 0
    print("prediction entries pack into two words at 0x63000 + 0x100 bank + 8 entry + 4 j")


def test_prediction_window_follows_the_table_bank_rule():
    banks = B.TableBanks(P.LARGE)
    rf = RG.RegisterFile(P.LARGE, tables=banks)
    address = CA.predict_address(1, 20, 1)
    assert rf.write(CA.predict_address(0, 20, 1), 5) == RG.SLVERR
    assert rf.write(address, 0x00030004) == RG.OKAY
    assert rf.read(address) == (0x00030004, RG.OKAY)
    assert banks.tables(1, 0).predict[20] == CA.Prediction(0, 0, 4, 3)
    assert banks.tables(0, 0).predict[20] == CA.Prediction()
    rf.write(RG.CTRL, RG.TABLE_SWAP)
    assert rf.write(address, 1) == RG.SLVERR
    assert rf.read(address) == (0x00030004, RG.OKAY)
    print("the prediction table swaps with the road bank pair")


def test_calo_ctrl_register():
    rf = RG.RegisterFile(P.LARGE)
    assert rf.read(RG.CALO_CTRL) == (0, RG.OKAY)
    assert rf.write(RG.CALO_CTRL, 0xFFFFFFFF) == RG.OKAY
    assert rf.read(RG.CALO_CTRL) == (0xFFFF00F1, RG.OKAY)
    cfg = P.config_from_registers({"CALO_CTRL": CA.calo_ctrl(True, 15, 0x1234)})
    assert CA.control(cfg) == CA.Control(True, 15, 0x1234)
    assert CA.control(P.default_config()) == CA.Control()
    rf.count("crc", lane=6)
    assert rf.read(RG.lane_counter_address(6, 0)) == (1, RG.OKAY)
    assert rf.read(RG.lane_counter_address(6, 7)) == (0, RG.OKAY)
    for k, name in enumerate(CA.SECTOR_COUNTERS, 26):
        rf.count(name, amount=k)
        assert rf.read(RG.sector_counter_address(k)) == (k, RG.OKAY)
    rf.calo_locked = True
    assert rf.read(RG.STATUS)[0] & 1 << 14
    print("CALO_CTRL keeps bits 0, 7:4 and 31:16, counters 26 to 29 and lane 6")


# Matching rule

def test_charge_and_momentum_bins():
    assert [CA.entry_index(m, 0) for m in (0, 1, 15, 16, 32767)] == [0, 1, 15, 15, 15]
    assert [CA.entry_index(m, 0) for m in (-1, -15, -32768)] == [17, 31, 31]
    assert [CA.entry_index(m, 15) for m in (32767, -32768, -32767)] == [0, 17, 16]
    assert CA.entry_index(-16, 4) == 17 and CA.entry_index(-15, 4) == 16
    assert CA.entry_index(255, 4) == 15 and CA.entry_index(240, 4) == 15
    print("bins of |m| >> MOM_SHIFT with |-32768| = 32768, charge 1 below zero")


@pytest.mark.parametrize("mom_shift", [0, 15])
def test_entry_chooses_the_offsets(mom_shift):
    table = CA.empty_table()
    table[16 + min(15, 300 >> mom_shift)] = CA.Prediction(100, -50, 0, 0)
    clusters = [cluster(100, -50), cluster(0, 0)]
    control = CA.Control(True, mom_shift, 0)
    assert CA.match_track(track(-300), clusters, table, control).index == 0
    assert CA.match_track(track(300), clusters, table, control).index == 1
    print(f"MOM_SHIFT {mom_shift}: a negative track reads the charge-1 entry")


def test_window_edge_and_one_past():
    table = [CA.Prediction(10, -10, 3, 2)] * CA.ENTRIES
    control = CA.Control(True, 0, 0)
    base = track(5, 1000, 2000)
    for polar, azimuth, inside in ((1013, 1992, True), (1007, 1988, True),
                                   (1014, 1990, False), (1010, 1987, False),
                                   (1006, 1990, False), (1010, 1993, False)):
        found = CA.match_track(base, [cluster(polar, azimuth)], table, control)
        assert (found.index == 0) == inside, (polar, azimuth)
    print("|dp| <= Hp and |da| <= Ha, one past each edge outside")


def test_prediction_is_not_saturated():
    table = [CA.Prediction(32767, -32768, 0xFFFF, 0xFFFF)] * CA.ENTRIES
    control = CA.Control(True, 0, 0)
    high = track(1, 32767, -32768)
    found = CA.match_track(high, [cluster(-32768, 32767)], table, control)
    assert (found.predicted_polar, found.predicted_azimuth) == (65534, -65536)
    assert found.index is None
    table = [CA.Prediction(32767, -32768, 32767, 32767)] * CA.ENTRIES
    found = CA.match_track(track(1, 0, 0), [cluster(32767, -32768), cluster(32766, -32767)],
                           table, control)
    assert found.distances[0] == 0 and found.index == 0
    print("17-bit predictions and 18-bit differences, never saturated")


def test_smallest_distance_then_lowest_index():
    table = [CA.Prediction(0, 0, 100, 100)] * CA.ENTRIES
    control = CA.Control(True, 0, 0)
    clusters = [cluster(10, 0), cluster(-4, 5), cluster(5, -4), cluster(0, 9)]
    found = CA.match_track(track(), clusters, table, control)
    assert found.distances == (10, 9, 9, 9) and found.index == 1
    clusters[0] = cluster(1, 1, valid=False)
    assert CA.match_track(track(), clusters, table, control).index == 1
    print("distance |dp| + |da|, ties to the lowest index")


def test_energy_minimum_and_valid_bit():
    table = [WIDE] * CA.ENTRIES
    clusters = [cluster(0, 0, energy=99), cluster(50, 50, energy=100),
                cluster(0, 0, energy=0xFFFF, valid=False)]
    for e_min, index, count in ((0, 0, 2), (100, 1, 1), (101, None, 0)):
        matching = CA.match_frame([track()], register(clusters), table, CA.Control(True, 0, e_min))
        assert matching.indexes == [index] and matching.count == count, e_min
    print("a cluster qualifies when valid with energy at least E_MIN")


def test_all_sixteen_qualify_and_none_valid():
    table = [WIDE] * CA.ENTRIES
    full = [cluster(i, -i) for i in range(16)]
    matching = CA.match_frame([track(polar=7, azimuth=-7)], register(full), table,
                              CA.Control(True, 0, 0))
    assert matching.count == 16 and matching.indexes == [7]
    trailer = R.Trailer.unpack(matching.trailer_bits())
    assert trailer.calo_count == 16 and trailer.matched == 1
    empty = [cluster(0, 0, valid=False)] * 16
    matching = CA.match_frame([track()] * 3, register(empty), table, CA.Control(True, 0, 0))
    assert matching.count == 0 and matching.indexes == [None] * 3 and matching.present
    print("count 16 in five bits; a present frame without valid clusters matches nothing")


def test_coef_error_absent_and_enable_clear_give_no_match():
    table = [WIDE] * CA.ENTRIES
    clusters = register([cluster(0, 0)])
    on = CA.Control(True, 0, 0)
    matching = CA.match_frame([track(), track(coef_error=True)], clusters, table, on)
    assert matching.indexes == [0, None] and matching.mask == 1
    absent = CA.ClusterRegister(0, False, CA.CAUSE_BAD)
    matching = CA.match_frame([track()], absent, table, on)
    assert matching.indexes == [None] and matching.cause == CA.CAUSE_BAD and matching.count == 0
    off = CA.match_frame([track()] * 2, clusters, table, CA.Control(False, 3, 0))
    assert off.indexes == [None, None] and off.trailer_bits() == 0 and off.match_beat() == 0
    assert off.summary_cause == 0
    print("no match for coef_error, absent clusters or the enable clear")


def test_enable_clear_keeps_the_trailer_of_release_1_4():
    result = F.FrameResult([0] * 6, [[], [], []], [0] * 3, [False] * 3,
                           tracks=[track()], polar_on=True)
    result.match_clusters(register([cluster(0, 0)]), [WIDE] * 32, CA.Control(False, 0, 0))
    assert result.trailer.pack() == 1 and result.match_beat == 0
    result.match_clusters(register([cluster(0, 0)]), [WIDE] * 32, CA.Control(True, 0, 0))
    assert result.trailer.pack() == 1 | 1 << 2 | 1 << 3 | 1 << 6 | 1 << 16
    print("C5: with EN clear the trailer's bits 63:2 and the match beat are zero")


def test_tracking_off_gives_the_state_without_matches():
    result = F.FrameResult([0] * 6, [[], [], []], [0] * 3, [False] * 3, tracking_off=True)
    result.match_clusters(register([cluster(0, 0), cluster(1, 1)]), [WIDE] * 32,
                          CA.Control(True, 0, 0))
    assert result.trailer.pack() == 1 << 2 | 1 << 3 | 2 << 6
    print("tracking off: enable, present and count, no matched mask")


@pytest.mark.parametrize("count", [0, 1, 16])
def test_packet_of_four_plus_n_beats(count):
    tracks = [track(polar=t) for t in range(count)]
    indexes = [t % 16 if t % 3 else None for t in range(count)]
    trailer = R.Trailer(True, False, True, True, 0, 5, sum(1 << t for t, i in enumerate(indexes)
                                                          if i is not None))
    beats = R.frame_packet(R.Status(9, track_count=count), tracks, trailer, R.match_beat(indexes))
    assert len(beats) == R.packet_beats(count) == 4 + count
    assert [b.last for b in beats] == [False] * (count + 3) + [True]
    assert [R.split_tuser(b.user)[0] for b in beats[-2:]] == [R.KIND_STATUS] * 2
    assert CA.unpack_match_beat(beats[-2].data, count) == [i or 0 for i in indexes]
    assert R.Trailer.unpack(beats[-1].data) == trailer
    print(f"{count} tracks: {len(beats)} beats, match beat before the trailer")


# Receiver

def test_receiver_states_and_counters():
    lane = CA.ClusterLane(timeout=32)
    frame_at(lane, 5, 100)
    assert lane.receiver.state == CA.IDLE and lane.receiver.locked
    frame_at(lane, 7, 120)
    assert lane.counters == {"crc": 0, "timeout": 0, "sequence": 1, "cadence": 1}

    # A framing error in IDLE is bad in its own cycle
    lane.step(130, 0x1234)
    assert lane.receiver.state == CA.HUNT and lane.receiver.bad_cycles == [130]

    # HUNT ignores another lane's header and anything else
    frame_at(lane, 8, 200, edit=lambda s: CA.wrong_lane_id(s, 5))
    assert lane.receiver.state == CA.HUNT and lane.counters["crc"] == 1

    # A CRC error is decided at the trailer
    frame_at(lane, 8, 240, edit=lambda s: CA.corrupt_beat(s, 3, 40))
    assert lane.receiver.bad_cycles == [130, 240] and lane.counters["crc"] == 2

    # A time-out in RECEIVE is bad in the last cycle of the time-out; one in IDLE is not
    samples = CA.frame_samples(CA.cluster_frame(9, []), 300)[:10]
    for cycle, beat in samples:
        lane.step(cycle, beat)
    last = samples[-1][0]
    for cycle in range(last + 1, last + 33):
        lane.step(cycle, None)
    assert lane.receiver.bad_cycles[-1] == last + 32 and lane.counters["timeout"] == 1
    frame_at(lane, 10, 400)
    for cycle in range(401, 440):
        lane.step(cycle, None)
    assert lane.counters["timeout"] == 1 and not lane.receiver.locked
    assert lane.receiver.locked_at(400) and not lane.receiver.locked_at(432)
    assert lane.receiver.locked_at(431)
    print("HUNT, RECEIVE, IDLE with CRC, framing, time-out, sequence and cadence")


def test_time_en_and_header_flags_are_ignored():
    lane = CA.ClusterLane()
    beats = CA.cluster_frame(3, [cluster(1, 2)], flags=0xFF)
    arrival = None
    for cycle, beat in CA.frame_samples(beats, 50):
        arrival = lane.receiver.step(cycle, beat) or arrival
    assert arrival.number == 3 and arrival.clusters[0] == cluster(1, 2)
    print("header flags are in the CRC and otherwise ignored")


# Buffers and deadlines

def test_rule_1_late_against_the_last_two_deadlines():
    lane = CA.ClusterLane()
    for index, number in enumerate((10, 11, 12)):
        deadline(lane, 100 + 32 * index, number)
    frame_at(lane, 12, 165)
    frame_at(lane, 11, 200)
    frame_at(lane, 10, 240)
    assert lane.buffers.counters["calo_late"] == 2
    assert [b.number for b in lane.buffers.buffers if b] == []
    lane.step(241, None)
    assert [b.number for b in lane.buffers.buffers if b] == [10]
    print("a frame for one of the last two deadlines is late, an older one is stored")


def test_rule_2_used_at_once_and_the_stored_copy_freed():
    lane = CA.ClusterLane()
    frame_at(lane, 20, 100, [cluster(1, 1)])
    frame_at(lane, 20, 140, [cluster(2, 2)])
    lane.step(141, None)
    assert lane.buffers.counters["calo_replaced"] == 1
    frame_at(lane, 20, 180, [cluster(3, 3)])
    got = deadline(lane, 180, 20)
    assert got.present and got.clusters[0] == cluster(3, 3)
    assert lane.buffers.buffers == [None] * 4 and lane.buffers.counters["calo_replaced"] == 1
    print("a frame in its own deadline's cycle is used at once and frees the stored one")


def test_rule_3_and_4_replace_the_same_number_or_take_a_free_buffer():
    lane = CA.ClusterLane()
    for index, number in enumerate((1, 2, 1)):
        frame_at(lane, number, 100 + 30 * index, [cluster(index, index)])
    lane.step(200, None)
    stored = {b.number: b.clusters[0] for b in lane.buffers.buffers if b}
    assert stored == {1: cluster(2, 2), 2: cluster(1, 1)}
    assert lane.buffers.counters["calo_replaced"] == 1
    print("a held number is replaced and counted, a new one takes a free buffer")


def fill(lane, numbers, first=100):
    for index, number in enumerate(numbers):
        frame_at(lane, number, first + 30 * index, [cluster(number, number)])


def test_rule_5_replaces_the_earliest_arrival():
    lane = CA.ClusterLane()
    fill(lane, (1, 2, 3, 4, 5))
    lane.step(400, None)
    assert [b.number for b in lane.buffers.buffers] == [5, 2, 3, 4]
    assert lane.buffers.counters["calo_replaced"] == 1
    print("all four full: the new frame replaces the earliest arrival")


def test_rule_5_takes_the_buffer_of_the_frame_its_deadline_uses():
    lane = CA.ClusterLane()
    fill(lane, (1, 2, 3, 4))
    frame_at(lane, 5, 300, [cluster(5, 5)])
    got = deadline(lane, 300, 3)
    assert got.present and got.clusters[0] == cluster(3, 3)
    assert [b.number for b in lane.buffers.buffers] == [1, 2, 5, 4]
    assert lane.buffers.counters["calo_replaced"] == 0
    print("in a deadline's cycle the new frame takes the used frame's buffer, uncounted")


def test_rule_5_with_a_deadline_that_uses_nothing():
    lane = CA.ClusterLane()
    fill(lane, (1, 2, 3, 4))
    frame_at(lane, 5, 300)
    got = deadline(lane, 300, 9)
    assert not got.present and got.cause == CA.CAUSE_MISSING
    assert [b.number for b in lane.buffers.buffers] == [5, 2, 3, 4]
    assert lane.buffers.counters["calo_replaced"] == 1
    print("a deadline that uses no stored frame leaves rule 5's replacement")


def test_unused_frames_are_freed_at_the_fourth_deadline():
    lane = CA.ClusterLane()
    frame_at(lane, 77, 100)
    deadline(lane, 100, 1)
    for index, number in enumerate((2, 3)):
        deadline(lane, 132 + 32 * index, number)
        assert [b.number for b in lane.buffers.buffers if b] == [77]
    deadline(lane, 196, 4)
    assert lane.buffers.buffers == [None] * 4

    # One cycle after a deadline counts from the next one
    frame_at(lane, 78, 197)
    for index, number in enumerate((5, 6, 7)):
        deadline(lane, 228 + 32 * index, number)
    assert [b.number for b in lane.buffers.buffers if b] == [78]
    deadline(lane, 324, 8)
    assert lane.buffers.buffers == [None] * 4
    print("a frame nobody uses holds its buffer up to the fourth deadline after its arrival")


def test_frame_replaced_in_the_cycle_of_its_fourth_deadline_is_counted():
    lane = CA.ClusterLane()
    frame_at(lane, 50, 100)
    fill(lane, (51, 52, 53), 110)
    for index, number in enumerate((1, 2, 3)):
        deadline(lane, 200 + 32 * index, number)
    frame_at(lane, 54, 296)
    deadline(lane, 296, 4)
    assert lane.buffers.counters["calo_replaced"] == 1
    assert [b.number for b in lane.buffers.buffers if b] == [54]
    print("replacing a frame that the same deadline frees still counts")


def test_causes_fall_on_the_right_frame():
    lane = CA.ClusterLane()
    regs = [deadline(lane, 100, 1)]
    frame_at(lane, 2, 70, edit=CA.bad_crc)
    regs.append(deadline(lane, 132, 2))
    frame_at(lane, 3, 111, edit=CA.bad_crc)
    regs.append(deadline(lane, 164, 3))
    frame_at(lane, 4, 120, edit=CA.bad_crc)
    frame_at(lane, 4, 140)
    regs.append(deadline(lane, 196, 4))
    frame_at(lane, 5, 144, edit=CA.bad_crc)
    regs.append(deadline(lane, 228, 5))
    regs.append(deadline(lane, 260, 6))
    assert [(r.present, r.cause) for r in regs] == [
        (False, CA.CAUSE_MISSING), (False, CA.CAUSE_BAD), (False, CA.CAUSE_BAD),
        (True, CA.CAUSE_NONE), (False, CA.CAUSE_BAD), (False, CA.CAUSE_MISSING)]
    print("bad counts from after the previous release up to and with this one")


def test_cause_bad_since_reset():
    lane = CA.ClusterLane()
    frame_at(lane, 1, 30, edit=CA.bad_crc)
    assert deadline(lane, 90, 1).cause == CA.CAUSE_BAD
    print("before the first release a bad frame since reset counts")


# Whole runs

@pytest.fixture(scope="module")
def tables():
    roads, coefs, _ = TB.generate(P.LARGE, 3000, 7)
    result = F.Tables(P.LARGE, roads=roads, coefs=coefs)
    result.predict = [CA.Prediction(0, 0, 400, 400)] * CA.ENTRIES
    return result


@pytest.fixture(scope="module")
def sector_frames(tables):
    rng = np.random.default_rng(5)
    cfg = dict(P.default_config(), track_on=True)
    frames = []
    while len(frames) < 6:
        hits = T.generate_frame(rng, P.LARGE, 3)[0]
        if len(F.run_frame(hits, tables, cfg).tracks) >= 2:
            frames.append((len(frames) + 40, hits))
    return frames


def near_clusters(result, energy=50):
    return [cluster(t.polar + 3, t.azimuth - 2, energy) for t in result.tracks]


def run(sector_frames, tables, cfg, calo):
    lanes = L.sector_stream(sector_frames, start=100)
    return S.run_lanes(lanes, P.LARGE, tables, cfg, calo=calo)


def test_run_matches_at_the_deadline_and_keeps_the_latency(sector_frames, tables):
    cfg = dict(P.default_config(), track_on=True, calo_ctrl=CA.calo_ctrl(True, 8, 10))
    frames, _ = run(sector_frames, tables, cfg, [])
    assert all(r.deadline == r.anchor + 53 for r, _, _ in frames)
    calo = []
    for released, _, result in frames:
        beats = CA.cluster_frame(released.frame, near_clusters(result))
        calo += CA.frame_samples(beats, released.anchor - 5)
    frames, stats = run(sector_frames, tables, cfg, calo)
    for released, _, result in frames:
        assert released.clusters.present
        assert result.matching.indexes == list(range(len(result.tracks)))
    assert stats["sector"]["tracks_matched"] == sum(len(r.tracks) for _, _, r in frames)
    sent, _ = O.run_output(frames)
    assert [p.cycles[-1] - r.anchor for p, (r, _, _) in zip(sent, frames)] == [157] * 6
    print(f"{stats['sector']['tracks_matched']} tracks matched, every packet at L = 157")


def test_frame_takes_e_min_of_its_own_snapshot(sector_frames, tables):
    """The clusters arrive before a write of E_MIN that reaches the frame's close."""
    lanes = L.sector_stream(sector_frames[:2], start=100)
    probe, _ = S.run_lanes(lanes, P.LARGE, tables, dict(P.default_config(), track_on=True))
    released, _, result = probe[1]
    calo = CA.frame_samples(CA.cluster_frame(released.frame, near_clusters(result, 150)),
                            released.anchor - 30)
    schedule = B.Schedule(P.LARGE, init_done=True)
    schedule.frame_banks.predict = [list(tables.predict), list(tables.predict)]
    schedule.frame_banks.roads = [tables.roads.copy(), tables.roads.copy()]
    schedule.frame_banks.coefs = [tables.coefs.copy(), tables.coefs.copy()]
    schedule.write(50, RG.CTRL, RG.TRACK_EN)
    schedule.write(50, RG.CALO_CTRL, CA.calo_ctrl(True, 0, 100))
    schedule.write(released.close - 8, RG.CALO_CTRL, CA.calo_ctrl(True, 0, 200))
    frames, _ = S.run_lanes(lanes, P.LARGE, None, schedule, calo=calo)
    matching = frames[1][2].matching
    assert CA.Control.from_word(frames[1][0].calo_ctrl).e_min == 200
    assert matching.present and matching.count == 0 and matching.matched == 0
    print("E_MIN written after the arrival, before the close, applies to the frame")


def test_absent_clusters_reach_summary_log_irq_and_counter(sector_frames, tables):
    cfg = dict(P.default_config(), track_on=True, calo_ctrl=CA.calo_ctrl(True))
    frames, stats = run(sector_frames[:3], tables, cfg, [])
    second = frames[1][0]
    bad = CA.bad_crc(CA.frame_samples(CA.cluster_frame(second.frame, []), second.release - 10))
    frames, stats = run(sector_frames[:3], tables, cfg, bad)
    causes = [r.matching.cause for _, _, r in frames]
    assert causes == [CA.CAUSE_MISSING, CA.CAUSE_BAD, CA.CAUSE_MISSING]
    assert stats["sector"]["calo_absent"] == 3 and stats["calo"]["crc"] == 1
    state = RP.expected_registers(frames, stats, build=P.LARGE)
    assert [s >> RG.SUM_CALO for s in state.summaries] == causes
    assert state.registers.irq_status >> RG.IRQ_CALO & 1
    assert state.registers.counter("calo_absent") == 3
    assert state.registers.counter("crc", lane=6) == 1
    assert [(kind, summary >> 17) for kind, _, summary in state.log()] == \
        [(RG.LOG_FRAME, c) for c in causes]

    # With the enable clear nothing is logged and nothing counted absent
    frames, stats = run(sector_frames[:3], tables, dict(cfg, calo_ctrl=0), bad)
    state = RP.expected_registers(frames, stats, build=P.LARGE)
    assert stats["sector"]["calo_absent"] == 0 and not state.log()
    assert state.registers.counter("crc", lane=6) == 1
    print("missing, bad, missing: summary bits 18:17, log, cause 12 and CALO_ABSENT")


def test_spy_captures_the_cluster_register(sector_frames, tables):
    cfg = dict(P.default_config(), track_on=True)
    frames, _ = run(sector_frames[:1], tables, cfg, [])
    released = frames[0][0]
    clusters = [cluster(-1, 2, 0xABCD)] + [cluster(0, 0, valid=False)] * 14 + [cluster(7, 8)]
    beats = CA.cluster_frame(released.frame, clusters)
    beats[1] |= 0x7FFF << 48
    beats[-1] = L.trailer_beat(6, L.crc32(beats[:-1]))
    frames, _ = run(sector_frames[:1], tables, cfg, CA.frame_samples(beats, released.anchor))
    released, status, result = frames[0]
    words = SP.capture(released, status, result).words(P.LARGE)
    assert words[0x86000] == 0x0002FFFF and words[0x86004] == 0x8000ABCD
    assert words[0x86078] == 0x00080007 and words[0x86080] == 1
    assert SP.mapped(0x86080, P.LARGE) and not SP.mapped(0x86084, P.LARGE)
    frames, _ = run(sector_frames[:1], tables, cfg, [])
    words = SP.capture(*frames[0]).words(P.LARGE)
    assert not any(words[a] for a in range(0x86000, 0x86084, 4))
    print("spy cluster rows with bits 62:48 zero, and the present word")
