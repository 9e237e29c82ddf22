"""Self-checks of the reference model."""

import zlib

import numpy as np
import pytest

from fsymodel import banks as B
from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import lanes as L
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as RG
from fsymodel import replay as RP
from fsymodel import ring as RI
from fsymodel import runs
from fsymodel import secded as E
from fsymodel import share as SH
from fsymodel import spy as SP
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


def early_lane_with_framing_error(count):
    """Lane 0 runs 5 cycles early and sends a stray beat after frame 0."""
    rng = np.random.default_rng(9)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(count)]
    lanes = L.sector_stream(frames, start=10, skew={0: -5})
    trailer_cycle = lanes[0][25][0]
    lanes[0].insert(26, [trailer_cycle + 1, 0])
    return lanes


def lane_zero_codes(lanes):
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    return [r.lane_code[0] for r, _, _ in released], stats["lanes"][0]


def test_pending_code_outlives_a_close_with_a_completion():
    # Drop lane 0's next header, so its frame 1 is lost while it hunts
    lanes = early_lane_with_framing_error(3)
    lanes[0] = L.set_beat(lanes[0], 27, 0)
    codes, counters = lane_zero_codes(lanes)
    print(f"lane 0 codes {codes}")
    assert codes == [R.LANE_OK, R.LANE_CRC, R.LANE_OK]
    assert counters["crc"] == 1


def test_pending_code_outlives_late_closes():
    # Delay lane 0's frame 1 trailer past its close and silence frames 2, 3
    lanes = early_lane_with_framing_error(5)
    lanes[0] = lanes[0][:27 + 26] + lanes[0][27 + 3 * 26:]
    lanes[0][27 + 25][0] += 20
    codes, counters = lane_zero_codes(lanes)
    print(f"lane 0 codes {codes}")
    assert codes == [R.LANE_OK, R.LANE_LATE, R.LANE_LATE, R.LANE_CRC,
                     R.LANE_OK]
    assert (counters["crc"], counters["late"]) == (1, 3)


def test_newer_pending_code_replaces_older():
    # Stop lane 0 inside frame 1 and silence frame 2, so it times out
    lanes = early_lane_with_framing_error(4)
    lanes[0] = lanes[0][:27 + 11] + lanes[0][27 + 2 * 26:]
    codes, counters = lane_zero_codes(lanes)
    print(f"lane 0 codes {codes}")
    assert codes == [R.LANE_OK, R.LANE_LATE, R.LANE_TIMEOUT, R.LANE_OK]
    assert (counters["crc"], counters["timeout"]) == (1, 1)


@pytest.mark.parametrize("timeout, late, unspecified", [
    (60, False, False), (61, True, True),
    (S.LATENCY + 18 - R.FRAME_OVERHEAD, True, True),
    (S.LATENCY + 19 - R.FRAME_OVERHEAD, True, False)])
def test_late_release_is_marked_unspecified(timeout, late, unspecified):
    # Stall lanes 2 to 5 inside frame 1 until they time out
    rng = np.random.default_rng(10)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(2)]
    lanes = L.sector_stream(frames)
    for lane in range(2, P.LANES):
        lanes[lane] = lanes[lane][:26 + 6]
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config(), timeout)
    frame, _, result = released[1]
    entry = S.entry_cycle(frame.anchor, R.packet_beats(len(result.tracks)))
    print(f"release {frame.release - frame.anchor} cycles after the anchor, "
          f"entry cycle {entry - frame.anchor}, late {frame.late}, "
          f"unspecified {frame.late_unspecified}")
    assert frame.lane_code == [R.LANE_OK] * 2 + [R.LANE_TIMEOUT] * 4
    assert (frame.late, frame.late_unspecified) == (late, unspecified)
    assert stats["sector"]["late_frames"] == int(late)
    if late:
        assert O.due_cycle(frame) == frame.release + S.LATENCY - S.RELEASE_RESERVE
    assert not released[0][0].late and not released[0][0].late_unspecified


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


def frame_at(number):
    """A frame packet without tracks that is due at once."""
    beats = R.frame_packet(R.Status(number), [])
    return O.Packet(R.KIND_STATUS, beats, 0, frame=number)


def test_frame_closing_a_run_without_gap_place_is_dropped():
    fifo = O.OutputFifo()
    cycle = 0

    # Fill every frame slot and every gap place
    fifo.offer(frame_at(0), cycle)
    for index in range(S.GAP_PLACES):
        fifo.form_gap(R.KIND_GAP_INPUT, 1000 + index, 1000 + index, cycle)
    for number in range(1, S.FIFO_FRAMES):
        assert fifo.offer(frame_at(number), cycle)
    assert not fifo.offer(frame_at(100), cycle)

    # Let frame 0 leave, so the run's record waits and frame 101 is dropped
    while fifo.frames == S.FIFO_FRAMES:
        cycle += 1
        fifo.transfer(cycle, True)
    assert len(fifo.waiting) == 1 and fifo.run is None
    assert not fifo.offer(frame_at(101), cycle + 1)

    # Let one gap record leave, so the waiting record takes the last place
    assert fifo.queue[0].kind == R.KIND_GAP_INPUT
    cycle += 1
    fifo.transfer(cycle, True)
    assert (fifo.gaps, len(fifo.waiting)) == (S.GAP_PLACES, 0)

    # Frame 102 would close run 101 with no place for its record
    held = fifo.frames
    assert held < S.FIFO_FRAMES
    assert not fifo.offer(frame_at(102), cycle + 1)
    assert fifo.run == (101, 102)

    # With a place free the record goes ahead of frame 103
    cycle += 2
    fifo.transfer(cycle, True)
    assert fifo.offer(frame_at(103), cycle + 1)
    tail = [(p.kind, p.first, p.last, p.frame) for p in list(fifo.queue)[-2:]]
    assert tail == [(R.KIND_GAP_FIFO, 101, 102, None),
                    (R.KIND_STATUS, None, None, 103)]
    assert fifo.counters["fifo_dropped"] == 3
    print(f"frame 102 dropped with {held} frame packets held")


def test_input_loss_record_enters_a_cycle_ahead_of_its_frame():
    rng = np.random.default_rng(6)
    hits = T.generate_frame(rng, P.LARGE, 1)[0]
    numbers = list(range(66)) + list(range(70, 74))
    lanes = L.sector_stream([(n, hits) for n in numbers])
    released, _ = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                              P.default_config())
    assert released[66][0].gap == (66, 69)
    stop = released[-1][0].anchor + 400
    fifo = O.play_output(released, lambda cycle: cycle > stop)
    gaps = [(p.kind, p.first, p.last, p.offered) for p in fifo.sent
            if p.kind != R.KIND_STATUS]
    entry = [p.offered for p in fifo.dropped if p.frame == 70][0]

    # Check that the record closes run 64..65 and stays behind its record
    assert gaps == [(R.KIND_GAP_FIFO, 64, 65, entry - 1),
                    (R.KIND_GAP_INPUT, 66, 69, entry - 1),
                    (R.KIND_GAP_FIFO, 70, 73, gaps[2][3])]
    print(f"input-loss record entered in cycle {entry - 1}, frame 70 in "
          f"{entry}")


def lone_lane_stream(offset, number=2):
    """Lane 0 completes frame 2 alone `offset` cycles after frame 1's close.

    Lane 0 runs a frame ahead and lanes 1 to 5 send nothing for frame 2.
    `number` renumbers that frame and the one after it follows on, so a value
    past 2 gives the frame an input-loss gap record.
    """
    plane = np.zeros((P.LAYERS, P.LARGE.wires), dtype=bool)
    close = 157
    lanes = [[] for _ in range(P.LANES)]

    # Send frames 0, 1 and the last on lanes 1 to 5
    for lane in range(1, P.LANES):
        for frame, header in ((0, 100), (1, 132), (number + 1, 196)):
            beats = L.lane_frame(frame, lane, plane)
            lanes[lane] += [[header + i, b] for i, b in enumerate(beats)]

    # Send lane 0 ahead, with frame 2 ending just after the close of frame 1
    trailers = ((0, 100), (1, close + offset - 26), (number, close + offset),
                (number + 1, 221))
    for frame, trailer in trailers:
        beats = L.lane_frame(frame, 0, plane)
        first = trailer - len(beats) + 1
        lanes[0] += [[first + i, b] for i, b in enumerate(beats)]
    return lanes, close


@pytest.mark.parametrize("offset, number", [
    (-1, 2), (0, 2), (1, 2), (2, 2), (3, 2), (4, 2), (4, 3), (5, 3)])
def test_lone_lane_after_close_enters_behind_previous_frame(offset, number):
    # Late when the anchors lie less than the packet's length, gap record included, apart
    late = offset < R.packet_beats(0) + int(number > 2)
    lanes, close = lone_lane_stream(offset, number)
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    frames = [r for r, _, _ in released]
    previous, alone, last = frames[1:]
    gap = int(alone.gap is not None)
    print(f"anchors {previous.anchor} and {alone.anchor}, release "
          f"{alone.release}, packet of {R.packet_beats(0) + gap} beats with any "
          f"gap record, "
          f"late {alone.late}")

    # Check the windows, the lane codes and the late flags
    assert [r.frame for r in frames] == [0, 1, number, number + 1]
    assert (previous.close, alone.anchor) == (close, close + offset)
    assert alone.lane_code == [R.LANE_OK] + [R.LANE_ABSENT] * 5
    assert alone.gap == ((2, 2) if number == 3 else None)
    assert alone.release - alone.anchor <= S.RELEASE_RESERVE
    assert [r.late for r in frames] == [False, False, late, False]
    assert not any(r.late_unspecified for r in frames)
    assert stats["sector"]["late_frames"] == int(late)

    # Check that the first beat enters right after frame 1's last beat
    fifo = O.play_output(released)
    order = [(p.kind, p.frame) for p in fifo.sent]
    kinds = ([R.KIND_STATUS] * 2 + [R.KIND_GAP_INPUT] * gap
             + [R.KIND_STATUS] * 2)
    assert [kind for kind, _ in order] == kinds
    packets = {p.frame: p for p in fifo.sent if p.kind == R.KIND_STATUS}
    beats = R.packet_beats(0)
    on_time = S.entry_cycle(alone.anchor, beats) - gap
    follows = packets[1].offered + beats
    assert packets[number].offered - gap == max(on_time, follows)
    assert packets[1].cycles[-1] == previous.anchor + S.LATENCY
    assert packets[number + 1].cycles[-1] == last.anchor + S.LATENCY
    if late:
        sent = O.stream_beats(fifo.sent)
        cycles = [cycle for cycle, _ in sent[beats:3 * beats + gap]]
        assert cycles == list(range(cycles[0], cycles[0] + 2 * beats + gap))
    else:
        assert packets[number].cycles[-1] == alone.anchor + S.LATENCY

    # Check the counter, summary bit and interrupt in the register model
    state = RP.expected_registers(released, stats, fifo)
    sector, _ = state.counters()
    assert sector["late_frames"] == int(late) and state.late[2] == late
    assert bool(state.summaries[2] >> RG.SUM_LATE & 1) == late
    assert bool(state.registers.irq_status >> RG.IRQ_LATE_FRAME & 1) == late
    if late:
        assert RP.frame_lateness(released)[2] == (True,
                                                  packets[number].offered)


def test_entry_order_chains_late_packets():
    # Give three frames one anchor, so each waits for the one before
    order = S.EntryOrder()
    frames = [S.Released(n, 0, 1000, 1000 + 24 * n, [0] * 6, [False] * 6,
                         False, None, None) for n in range(3)]
    placed = [order.place(frame, 4) for frame in frames]
    on_time = S.entry_cycle(1000, 4)
    assert placed == [(on_time, False), (on_time + 4, True),
                      (on_time + 8, True)]

    # Let a frame whose release came more than 40 cycles late keep its cycle
    late = S.Released(3, 0, 1000, 1100, [0] * 6, [False] * 6, False, None,
                      None, late=True)
    entry, behind = order.place(late, 2)
    assert (entry, behind) == (O.due_cycle(late) - 1 - S.ENTRY_LEAD, True)
    shifts = [cycle - on_time for cycle, _ in placed]
    print(f"entries {shifts} cycles after the on-time cycle")


def test_frame_behind_an_open_late_frame_is_open():
    # Release frame 0 54 cycles after its anchor, so whether it is late is open
    aligner = S.Aligner([], P.SMALL)
    order = S.EntryOrder()
    first = S.Released(0, 0, 1000, 1054, [0] * 6, [False] * 6, False, None, None,
                       late=True)
    S.judge_late(order, aligner, first, 4)
    assert first.late_unspecified

    # Frame 1 waits behind frame 0 only when frame 0 is late
    second = S.Released(1, 0, 1010, 1078, [0] * 6, [False] * 6, False, None,
                        None, late=True)
    S.judge_late(order, aligner, second, 4)
    assert second.late_unspecified

    # Frame 2 is released after its entry cycle, so it is late for certain
    third = S.Released(2, 0, 940, 1102, [0] * 6, [False] * 6, False, None,
                       None, late=True)
    S.judge_late(order, aligner, third, 4)
    assert not third.late_unspecified
    print("a frame that waits only behind a frame whose lateness is open is open too")


def test_register_defaults_decode_to_config():
    assert P.config_from_registers({}) == P.default_config()
    cfg = P.config_from_registers({"CTRL": 1, "FILTER": 0x33})
    assert cfg["track_on"] and cfg["bleed"] == 3 and cfg["filter_min"] == 3


# SECDED

GUIDE_CODES = {
    32: ((0x07, 0x38, 0x43, 0x1C, 0x61, 0x0E, 0x70, 0x0B),
         ((0x00000001, 0x07), (0xFFFFFFFF, 0x60), (0x89ABCDEF, 0x72))),
    64: ((0x07, 0x38, 0xC1, 0x0E, 0x70, 0x83, 0x1C, 0xE0),
         ((0x1, 0x07), ((1 << 64) - 1, 0x00), (0x0123456789ABCDEF, 0x6F))),
}


@pytest.mark.parametrize("width", [32, 64])
def test_secded_matches_guide(width):
    first_columns, words = GUIDE_CODES[width]
    assert E.check_width(width) == {32: 7, 64: 8}[width]
    assert E.columns(width)[:8] == first_columns
    for data, check in words:
        assert E.encode(data, width) == check
    columns = E.columns(width)
    assert len(set(columns)) == width
    assert all(bin(c).count("1") % 2 == 1 and bin(c).count("1") >= 3
               for c in columns)
    print(f"({width + E.check_width(width)},{width}) columns and codewords "
          f"agree with the guide")


@pytest.mark.parametrize("width", [32, 64])
def test_secded_corrects_singles_and_flags_doubles(width):
    rng = np.random.default_rng(width)
    data = int(rng.integers(0, 1 << 62)) ^ (1 << (width - 1))
    data &= (1 << width) - 1
    bits = width + E.check_width(width)
    assert E.decode_word(E.codeword(data, width), width) == E.Decoded(
        data, False, False)
    for bit in range(bits):
        result = E.upset(data, [bit], width)
        assert (result.data, result.single, result.double) == (data, True,
                                                               False)
    for first in range(bits):
        for second in range(first + 1, bits):
            result = E.upset(data, [first, second], width)
            assert result.double and not result.single
            assert result.data == E.flip(data, *(b for b in (first, second)
                                                  if b < width))
    print(f"every single upset of {bits} bits corrected, every double flagged")


# Registers

def test_register_reset_values_and_access():
    rf = RG.RegisterFile(P.LARGE)
    expected = {RG.ID: 0x46535954, RG.BUILD: 0x15100100,
                RG.SIZES: 0x04002000, RG.CTRL: 0, RG.STATUS: RG.INIT_DONE,
                RG.SL_MIN: 0x24924, RG.REGION_MIN: 0x888, RG.DEAD_CREDIT: 2,
                RG.FILTER: 0x22, RG.SLOPE_TOL: 7, RG.LANE_TIMEOUT: 32,
                RG.SCRUB_CTRL: 0x101, RG.IRQ_STATUS: 0, RG.IRQ_ENABLE: 0,
                RG.SPY_TRIGGER: 0, RG.SPY_FRAME: 0, RG.LOG_STATUS: 0,
                RG.LOG_HEAD0: 0, RG.LOG_HEAD1: 0, RG.DRIFT_CTRL: 0,
                RG.SHARE_CTRL: 0, RG.WINDOW_CTRL: 0, RG.POLAR_CTRL: 0,
                RG.CALO_CTRL: 0, RG.sector_counter_address(29): 0,
                RG.lane_counter_address(6, 7): 0}
    for address, value in expected.items():
        assert rf.read(address) == (value, RG.OKAY), hex(address)
    small = RG.RegisterFile(P.SMALL)
    assert small.read(RG.BUILD)[0] == 0x15080080
    assert small.read(RG.SIZES)[0] == 0x04000800
    for address in (0x064, 0x0FC, RG.lane_counter_address(7, 0),
                    0x1FC, RG.sector_counter_address(30), 0x800):
        assert rf.read(address) == (0, RG.SLVERR), hex(address)
        assert rf.write(address, 1) == RG.SLVERR
    for address in (RG.ID, RG.STATUS, RG.LOG_HEAD1,
                    RG.sector_counter_address(0), 0x80000):
        assert rf.write(address, 0) == RG.SLVERR
    assert rf.write(RG.SLOPE_TOL, 5, strobe=0x7) == RG.SLVERR
    assert rf.read(RG.SLOPE_TOL)[0] == 7
    print("reset values, read-only and unmapped addresses as specified")


@pytest.mark.parametrize("address,value", [
    (RG.SL_MIN, 0x24927), (RG.SL_MIN, 0x24923), (RG.REGION_MIN, 0x88D),
    (RG.REGION_MIN, 0x788), (RG.DEAD_CREDIT, 7), (RG.FILTER, 0x20),
    (RG.FILTER, 0x71), (RG.LANE_TIMEOUT, 7), (RG.LANE_TIMEOUT, 41),
    (RG.SCRUB_CTRL, 0x001)])
def test_out_of_range_fields_are_refused(address, value):
    rf = RG.RegisterFile(P.LARGE)
    before = rf.read(address)[0]
    assert rf.write(address, value) == RG.SLVERR
    assert rf.read(address)[0] == before


def test_register_fields_and_commands():
    rf = RG.RegisterFile(P.LARGE)
    assert rf.write(RG.SL_MIN, 0xFFFC0000 | 0x36DB6) == RG.OKAY
    assert rf.read(RG.SL_MIN)[0] == 0x36DB6
    assert rf.write(RG.FILTER, 0x8C | 0x63) == RG.OKAY
    assert rf.read(RG.FILTER)[0] == 0x63
    assert rf.write(RG.LANE_TIMEOUT, 40) == RG.OKAY
    assert rf.write(RG.CTRL, RG.TRACK_EN | RG.TABLE_SWAP | 0xFFFF0000) == \
        RG.OKAY
    assert rf.read(RG.CTRL)[0] == RG.TRACK_EN
    assert rf.read(RG.STATUS)[0] & RG.TABLE_SWAP_PENDING
    assert rf.write(RG.CTRL, RG.TABLE_SWAP) == RG.OKAY
    assert rf.commands[-1] == RG.TABLE_SWAP
    assert rf.read(RG.LOG_POP) == (0, RG.OKAY)


def test_unaligned_addresses_are_unmapped():
    banks = B.TableBanks(P.LARGE)
    spy = SP.Spy(P.LARGE)
    rf = RG.RegisterFile(P.LARGE, tables=banks, spy=spy)

    # Fill an aligned word of each kind
    assert rf.write(RG.SLOPE_TOL, 5) == RG.OKAY
    assert rf.write(B.road_address(1, 5, 3, 2), 0x1234) == RG.OKAY
    assert rf.write(B.predict_address(1, 7, 1), 0xABCD) == RG.OKAY
    spy.holding = True
    spy.words = {SP.status_address(1): 0x5A5A}
    aligned = [RG.ID, RG.SLOPE_TOL, RG.sector_counter_address(0),
               B.road_address(1, 5, 3, 2), B.predict_address(1, 7, 1),
               SP.status_address(1)]
    before = [rf.read(address) for address in aligned]
    assert all(response == RG.OKAY for _, response in before)

    # Offsets 1 to 3 read zero and refuse every write
    for address in aligned:
        for low in (1, 2, 3):
            assert rf.read(address + low) == (0, RG.SLVERR), \
                hex(address + low)
            assert rf.write(address + low, 7) == RG.SLVERR, \
                hex(address + low)
    assert rf.write(RG.CTRL + 1, RG.TABLE_SWAP) == RG.SLVERR
    assert not rf.pending["table"] and not rf.commands
    assert [rf.read(address) for address in aligned] == before
    assert B.decode_window(B.road_address(1, 5, 3, 2) + 2, P.LARGE) is None
    assert not SP.mapped(SP.status_address(1) + 1, P.LARGE)
    print("every address with bit 0 or 1 set refused, nothing changed")


def test_window_ctrl_fields_and_reserved_bits():
    rf = RG.RegisterFile(P.LARGE)
    for value in (0x331, 0x001, 0x210, 0x100):
        assert rf.write(RG.WINDOW_CTRL, value) == RG.OKAY
        assert rf.read(RG.WINDOW_CTRL) == (value, RG.OKAY)
    assert rf.write(RG.WINDOW_CTRL, 0xFFFFFFFF) == RG.OKAY
    assert rf.read(RG.WINDOW_CTRL)[0] == P.WINDOW_CTRL_MASK == 0x331
    assert P.window_fields(0x121) == (True, 2, 1)
    assert P.window_ctrl(True, 1, 2) == 0x211
    cfg = P.config_from_registers({"WINDOW_CTRL": 0xFFFFFCCE})
    assert cfg["window_ctrl"] == 0
    for k, name in ((21, "union_frames"), (22, "union_misses"),
                    (23, "repeats")):
        rf.count(name)
        assert rf.read(RG.sector_counter_address(k)) == (1, RG.OKAY)
    print("WINDOW_CTRL reads back its fields, drops reserved bits, "
          "counters 21 to 23 mapped")


def test_interrupt_w1c_event_wins_and_level():
    rf = RG.RegisterFile(P.LARGE)
    rf.irq_event(RG.IRQ_FIFO_DROP)
    rf.irq_event(RG.IRQ_LATE_FRAME)
    assert rf.read(RG.IRQ_STATUS)[0] == 0x104 and not rf.irq
    rf.write(RG.IRQ_ENABLE, 0xFFFFE004)
    assert rf.read(RG.IRQ_ENABLE)[0] == 0x004 and rf.irq

    # Clear one cause while the other's event repeats in the same cycle
    rf.write(RG.IRQ_STATUS, 0x104)
    rf.irq_event(RG.IRQ_LATE_FRAME)
    rf.end_cycle()
    assert rf.read(RG.IRQ_STATUS)[0] == 0x100 and not rf.irq
    rf.write(RG.IRQ_STATUS, 0x1FFF)
    assert rf.read(RG.IRQ_STATUS)[0] == 0


def test_counters_saturate_and_clear():
    rf = RG.RegisterFile(P.LARGE)
    rf.count("tracks_sent", amount=0xFFFFFFFE)
    rf.count("tracks_sent", amount=5)
    rf.count("misaligned", lane=4)
    assert rf.read(RG.sector_counter_address(20))[0] == 0xFFFFFFFF
    assert rf.read(RG.lane_counter_address(4, 7))[0] == 1

    # A clear wins over an event of its own cycle
    rf.write(RG.CTRL, RG.COUNTER_CLEAR)
    rf.count("released")
    rf.end_cycle()
    assert rf.sector_counters == [0] * len(RG.SECTOR_COUNTERS)
    assert rf.lane_counters == [[0] * 8] * 7
    rf.count("released")
    assert rf.read(RG.sector_counter_address(0))[0] == 1


def test_error_log_fills_loses_and_pops():
    rf = RG.RegisterFile(P.LARGE)
    assert rf.write(RG.LOG_POP, 0) == RG.OKAY
    for number in range(35):
        rf.log_add(RG.LogEntry(RG.LOG_FRAME, number, 1))
    assert rf.read(RG.LOG_STATUS)[0] == 32 | 3 << 16
    assert rf.read(RG.LOG_HEAD0)[0] == 0
    assert rf.read(RG.LOG_HEAD1)[0] == 1 << 31 | 1
    assert rf.irq_status >> RG.IRQ_LOG_LOST & 1

    # A pop and a new entry in one cycle both take effect
    rf.write(RG.LOG_POP, 0)
    rf.log_add(RG.scrub_entry("coef", 3, 0x123, True))
    assert rf.read(RG.LOG_STATUS)[0] == 32 | 3 << 16
    assert rf.read(RG.LOG_HEAD0)[0] == 1
    assert rf.log[-1].head1 == 1 << 31 | RG.LOG_SCRUB_COEF << 28 | 2
    assert rf.log[-1].head0 == 3 << 16 | 0x123
    for _ in range(32):
        rf.write(RG.LOG_POP, 0)
    assert rf.read(RG.LOG_STATUS)[0] == 3 << 16
    assert rf.read(RG.LOG_HEAD1)[0] == 0


# Counters, log and spy at the end of a run

def crc_error_run():
    rng = np.random.default_rng(4)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(4)]
    lanes = L.sector_stream(frames)
    lanes[3] = L.bad_crc(lanes[3], 26 + 25)
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    return released, stats


def test_run_counters_log_and_interrupts():
    released, stats = crc_error_run()
    events = [RP.write(0, RG.IRQ_ENABLE, 1 << RG.IRQ_LANE_ERROR),
              RP.scrub_error(300, "road", 2, 0x45, False),
              RP.fifo_error(400, 0x1F, True)]
    state = RP.expected_registers(released, stats, events=events)
    sector, lanes = state.counters()
    assert lanes[3]["crc"] == 1 and lanes[3]["sequence"] == 1
    assert sum(sum(lane.values()) for lane in lanes) == 2
    assert (sector["released"], sector["frames_sent"]) == (4, 4)
    assert (sector["scrub_sec"], sector["fifo_ded"]) == (1, 1)
    assert state.summaries == [0, 1, 8, 0]
    assert state.log() == [(RG.LOG_FRAME, 1, 1), (RG.LOG_FRAME, 2, 8),
                           (RG.LOG_SCRUB_ROAD, 2 << 16 | 0x45, 1),
                           (RG.LOG_FIFO, 0x1F, 0)]
    causes = {RG.IRQ_LANE_ERROR, RG.IRQ_SEQUENCE, RG.IRQ_CORRECTED,
              RG.IRQ_UNCORRECTABLE}
    assert state.registers.irq_status == sum(1 << c for c in causes)
    assert state.registers.irq
    print(f"log {state.log()}")


def test_run_backpressure_drops_without_late_frames():
    rng = np.random.default_rng(6)
    hits = T.generate_frame(rng, P.LARGE, 1)[0]
    lanes = L.sector_stream([(i, hits) for i in range(70)])
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    stop = released[-1][0].anchor + 400
    fifo = O.play_output(released, lambda cycle: cycle > stop)
    state = RP.expected_registers(released, stats, fifo)
    sector, _ = state.counters()
    held = [p for p in fifo.sent
            if p.kind == R.KIND_STATUS and p.cycles[-1] > p.due]
    assert sector["fifo_dropped"] == 6 and sector["frames_sent"] == 64
    assert len(held) == 64

    # Check that frames held back by TREADY are not late
    assert sector["late_frames"] == 0 and not any(state.late)
    assert not any(state.summaries)
    assert state.registers.irq_status == 1 << RG.IRQ_FIFO_DROP
    assert len(state.registers.log) == 0 and state.registers.log_lost == 0
    print(f"{len(held)} frames held back, {sector['late_frames']} late, "
          f"{sector['fifo_dropped']} dropped")


def test_counter_clear_and_pop_in_a_run():
    released, stats = crc_error_run()
    clear_cycle = released[1][0].release + 1
    events = [RP.write(clear_cycle, RG.CTRL, RG.COUNTER_CLEAR),
              RP.write(10_000, RG.LOG_POP, 0)]
    state = RP.expected_registers(released, stats, events=events)
    sector, lanes = state.counters()
    assert sector["released"] == 2 and lanes[3]["crc"] == 0
    assert lanes[3]["sequence"] == 1
    assert state.log() == [(RG.LOG_FRAME, 2, 8)]


def test_road_and_coefficient_upsets(large_tables):
    rng = np.random.default_rng(11)
    cfg = dict(P.default_config(), track_on=True)
    for _ in range(20):
        hits = T.generate_frame(rng, P.LARGE, 2)[0]
        clean = F.run_frame(hits, large_tables, cfg)
        if clean.tracks:
            break
    assert clean.tracks and not clean.road_ded and not clean.road_sec
    inner = clean.region_lists[0]
    row = (inner[0].position, inner[0].lo_axial >> 1)
    track = clean.tracks[0]
    matched = (track.road_address >> 6, track.road_address >> 3 & 7,
               track.road_address & 7)

    # Single-bit upsets change nothing but the counts
    tables = F.Tables(P.LARGE, roads=large_tables.roads,
                      coefs=large_tables.coefs)
    tables.road_errors[matched] = 1
    class_id = F.decode_road(tables.roads[matched])["class_id"]
    tables.coef_errors[class_id, 4] = 1
    result = F.run_frame(hits, tables, cfg)
    assert result.tracks == clean.tracks
    assert result.road_sec_words == 1 and result.road_sec
    uses = sum(F.decode_road(tables.roads[t.road_address >> 6,
                                          t.road_address >> 3 & 7,
                                          t.road_address & 7])["class_id"]
               == class_id for t in clean.tracks)
    assert result.coef_sec_words == uses

    # A double-bit error in any entry of a read row sets road_ded
    tables = F.Tables(P.LARGE, roads=large_tables.roads,
                      coefs=large_tables.coefs)
    spare = [e for e in range(8) if not tables.roads[row][e] & 1]
    if spare:
        tables.road_errors[row + (spare[0],)] = 2
        result = F.run_frame(hits, tables, cfg)
        assert result.road_ded and result.road_ded_words == 1
        assert result.tracks == clean.tracks
    tables.road_errors[matched] = 2
    result = F.run_frame(hits, tables, cfg)
    assert result.road_ded and not clean.track_overflow
    assert result.tracks == [t for t in clean.tracks
                             if t.road_address != track.road_address]

    # A coefficient double-bit error zeroes the codes of its tracks
    tables = F.Tables(P.LARGE, roads=large_tables.roads,
                      coefs=large_tables.coefs)
    tables.coef_errors[class_id, 10] = 2
    result = F.run_frame(hits, tables, cfg)
    assert result.coef_ded and result.coef_ded_words == uses
    assert result.tracks[0].coef_error and result.tracks[0].momentum == 0
    summary = RG.frame_summary(S.Released(0, 0, 0, 0, [0] * 6, [False] * 6,
                                          False, None, hits), result)
    assert summary == 1 << RG.SUM_COEF_DED | (
        1 << RG.SUM_TRACK_OVERFLOW if result.track_overflow else 0)
    print(f"row {row} matched entry {matched}, class {class_id} used "
          f"{uses} times")


def test_ded_fifo_beat():
    beat = R.Beat(0x1234, R.tuser(R.KIND_TRACK), True)
    seen = RP.ded_beat(beat, [0, 63])
    assert seen.data == 0x1234 ^ 1 ^ 1 << 63 and seen.last
    assert R.split_tuser(seen.user) == (R.KIND_TRACK, False, True)


# Spy buffer

def test_spy_trigger_freezes_the_error_frame():
    released, stats = crc_error_run()
    events = [RP.write(0, RG.SPY_TRIGGER, 1 << RG.SUM_LANE_ERROR),
              RP.write(1, RG.CTRL, RG.SPY_ARM)]
    state = RP.expected_registers(released, stats, events=events)
    assert state.frozen == 1 and state.spy.frame == 1
    rf = state.registers
    assert rf.read(RG.SPY_FRAME)[0] == 1
    status = rf.read(RG.STATUS)[0]
    assert status & RG.SPY_FROZEN and not status & RG.SPY_ARMED
    info, record, result = released[1]
    beat = L.plane_to_beats(info.hits[2])[5]
    assert rf.read(SP.hits_address(5, 2, 0))[0] == beat & 0xFFFFFFFF
    assert rf.read(SP.hits_address(5, 2, 1))[0] == beat >> 32
    assert rf.read(SP.hits_address(0, 3, 0))[0] == 0
    for sl in range(6):
        for j in range(8):
            word = rf.read(SP.segments_address(sl, j))[0]
            cells = result.segments.valid[sl, 32 * j: 32 * j + 32]
            assert word == sum(int(c) << i for i, c in enumerate(cells))
    for region in range(3):
        kept = result.region_lists[region]
        for entry in range(8):
            low = rf.read(SP.regions_address(region, entry, 0))[0]
            high = rf.read(SP.regions_address(region, entry, 1))[0]
            assert high < 32
            expected = kept[entry] if entry < len(kept) else None
            assert SP.unpack_rseg(high << 32 | low) == expected
    beat0, beat1 = record.pack()
    assert [rf.read(SP.status_address(k))[0] for k in range(4)] == [
        beat0 & 0xFFFFFFFF, beat0 >> 32, beat1 & 0xFFFFFFFF, beat1 >> 32]
    assert rf.read(0x80000 + 0x30) == (0, RG.SLVERR)
    assert rf.write(SP.status_address(0), 0) == RG.SLVERR
    print(f"spy frozen on frame {state.spy.frame}")


def test_spy_request_and_rseg_layout():
    released, stats = crc_error_run()
    arm = released[2][0].close - 20
    events = [RP.write(arm, RG.CTRL, RG.SPY_ARM | RG.SPY_REQUEST)]
    state = RP.expected_registers(released, stats, events=events)
    assert state.frozen == 2
    assert state.registers.irq_status == 1 << RG.IRQ_SPY_FROZEN | \
        1 << RG.IRQ_SEQUENCE | 1 << RG.IRQ_LANE_ERROR
    segment = F.RegionSegment(65, 12, 8, 4, 4, 0b110011, 0b101011)
    word = SP.pack_rseg(segment)
    assert word == (1 << 36 | 65 << 28 | 12 << 24 | 8 << 20 | 4 << 16
                    | 4 << 12 | 0b110011 << 6 | 0b101011)
    assert SP.unpack_rseg(word) == segment and SP.unpack_rseg(0) is None
    idle = SP.Spy(P.LARGE)
    assert idle.read(SP.status_address(0)) == 0
    idle.request()
    assert idle.armed and idle.offer(*released[0], 0, 0)
    events = [RP.write(released[2][0].close - 3, RG.CTRL, RG.SPY_ARM)]
    with pytest.raises(B.AmbiguousTiming):
        RP.expected_registers(released, stats, events=events)


# Banks and swaps

def test_table_windows_and_writability():
    banks = B.TableBanks(P.LARGE)
    rf = RG.RegisterFile(P.LARGE, tables=banks)
    road = F.encode_road(17, 8, 100, 1, 1023)
    assert rf.write(B.road_address(0, 5, 3, 2), road) == RG.SLVERR
    assert rf.write(B.road_address(1, 5, 3, 2), road | 1 << 31) == RG.OKAY
    assert rf.read(B.road_address(1, 5, 3, 2)) == (road, RG.OKAY)
    assert rf.write(B.coef_address(1, 9, 10), 0xABCD8001) == RG.OKAY
    assert rf.read(B.coef_address(1, 9, 10)) == (0x8001, RG.OKAY)
    assert banks.coefs[1][9, 20] == -32767
    assert rf.write(B.coef_address(1, 9, 11), 0) == RG.SLVERR
    assert rf.read(B.shift_address(0, 4)) == (
        P.pack_shift_pattern(P.DEFAULT_PATTERNS[4]), RG.OKAY)
    assert rf.write(B.mask_address(1, 1, 5, 5, 7), 0x80000001) == RG.OKAY
    assert banks.hot[1][5, 5, 224] and banks.hot[1][5, 5, 255]

    # Nothing is writable while a swap is pending
    rf.write(RG.CTRL, RG.TABLE_SWAP)
    assert rf.write(B.road_address(1, 5, 3, 2), 0) == RG.SLVERR
    assert rf.write(B.road_address(0, 5, 3, 2), 0) == RG.SLVERR
    assert rf.write(B.mask_address(1, 0, 0, 0, 0), 1) == RG.OKAY
    rf.swap_taken("table")
    rf.swap_done("table")
    assert rf.write(B.road_address(1, 5, 3, 2), 0) == RG.SLVERR
    assert rf.write(B.road_address(0, 5, 3, 2), road) == RG.OKAY
    small = RG.RegisterFile(P.SMALL, tables=B.TableBanks(P.SMALL))
    assert small.write(B.shift_address(1, 8), 0) == RG.SLVERR
    assert small.write(B.mask_address(1, 0, 0, 0, 4), 0) == RG.SLVERR
    assert small.write(B.road_address(1, 64, 0, 0), 0) == RG.SLVERR
    assert small.write(B.road_address(1, 3, 4, 0), 0) == RG.SLVERR
    assert small.write(B.road_address(1, 3, 3, 7), 0) == RG.OKAY


def test_bank_swap_with_frames_in_flight(large_tables):
    rng = np.random.default_rng(11)
    frames = [(i, T.generate_frame(rng, P.LARGE, 2)[0]) for i in range(5)]
    lanes = L.sector_stream(frames)
    schedule = B.Schedule(P.LARGE)
    for address, word in schedule.registers.tables.window_writes(
            1, roads=large_tables.roads, coefs=large_tables.coefs):
        assert schedule.write(2, address, word) == RG.OKAY
    assert schedule.write(3, RG.CTRL, RG.TRACK_EN) == RG.OKAY
    assert schedule.swap(40, "table") == RG.OKAY
    assert schedule.write(41, B.road_address(0, 0, 0, 0), 1) == RG.SLVERR
    assert schedule.swap(45, "table") == RG.OKAY
    released, _ = S.run_lanes(lanes, P.LARGE, None, schedule)
    closes = [info.close for info, _, _ in released]
    assert closes[:2] == [25, 57]
    assert [status.table_bank for _, status, _ in released] == [0, 1, 1, 1, 1]
    reference, _ = S.run_lanes(lanes, P.LARGE, large_tables,
                               dict(P.default_config(), track_on=True))
    for (_, _, result), (_, _, want) in zip(released[1:], reference[1:]):
        assert result.tracks == want.tracks
    assert not released[0][2].tracks
    schedule.swap_done("table")
    assert schedule.write(200, B.road_address(0, 0, 0, 0), 1) == RG.OKAY
    assert schedule.write(201, B.road_address(1, 0, 0, 0), 1) == RG.SLVERR

    # A write answered within 8 cycles of a close leaves that frame open
    late = B.Schedule(P.LARGE)
    late.swap(52, "mask")
    with pytest.raises(B.AmbiguousTiming):
        S.run_lanes(lanes, P.LARGE, None, late)
    assert B.applies(40, 57) and B.applies(58, 57) is False
    print(f"swap at cycle 40 taken by the frame closing at {closes[1]}")


def test_trailer_with_another_lane_id_is_a_crc_error():
    rng = np.random.default_rng(8)
    frames = [(i, T.generate_frame(rng, P.LARGE, 1)[0]) for i in range(3)]
    lanes = L.sector_stream(frames)
    trailer = 26 + 25
    body = [beat for _, beat in lanes[2][26:trailer]]
    lanes[2] = L.set_beat(lanes[2], trailer, L.trailer_beat(3, L.crc32(body)))
    released, stats = S.run_lanes(lanes, P.LARGE, F.Tables(P.LARGE),
                                  P.default_config())
    assert released[1][0].lane_code[2] == R.LANE_CRC
    assert released[2][0].lane_seq == [False, False, True, False, False,
                                       False]
    assert stats["lanes"][2]["crc"] == 1


# Region pairing on stereo images

def test_stereo_images_pair_at_the_default_tolerance():
    build = P.LARGE
    x0, slope = 100.3, -0.12
    xs, ms = T.stereo_image(build, x0, slope, 0.0, 0.0)
    centre = 0.5 * (build.slope_min + build.slope_max)
    cos = np.cos(T.STEREO_ANGLE)
    assert np.isclose(xs, 128 + cos * (x0 + 6 * (slope - centre) - 128))
    assert np.isclose(ms, cos * slope)
    run = runs.pairing_run(build, frames=100, seed=3)
    narrow = runs.pairing_run(build, frames=100, seed=3,
                              cfg=dict(P.default_config(), slope_tol=1))
    assert run.both_found > 1100
    assert run.efficiency >= runs.PAIRING_TARGET
    assert narrow.efficiency < 0.8
    print(f"pairing {run.efficiency:.4f} at tolerance 7, "
          f"{narrow.efficiency:.4f} at 1")


# Time beats and drift-time refinement

def timed_stream(build, frames, entries, flags=None, start=0):
    """Lanes of frames with the given entry lists (None for the old format)."""
    lanes = [[] for _ in range(P.LANES)]
    for index, (number, hits) in enumerate(frames):
        for lane in range(P.LANES):
            beats = L.lane_frame(number, lane, hits[lane],
                                 flags=None if flags is None else flags[index],
                                 entries=entries[index][lane])
            first = start + 32 * index
            lanes[lane].extend([first + i, beat] for i, beat in enumerate(beats))
    return lanes


def test_header_flags_carry_time_beats_and_complement():
    good = {flags: L.flags_time_beats(flags) for flags in range(256)}
    assert {f: t for f, t in good.items() if t is not None} == {
        t | (7 - t) << 4 | spare: t for t in range(7)
        for spare in (0, 0x08, 0x80, 0x88)}
    assert L.time_flags(3) == 0x43 and L.time_flags(0) == 0x70
    assert L.flags_time_beats(0x03) is None and L.flags_time_beats(0x07) is None
    words = [L.entry_word(l, 10 * l, l) for l in range(6)]
    beats = L.time_beats(words)
    assert len(beats) == 2 and beats[1] >> 32 == 0
    assert L.entries_of_beats(beats) == words + [0] * 18
    assert L.split_entry(L.entry_word(5, 255, 15)) == (True, 5, 255, 15)
    frame = L.lane_frame(7, 1, np.zeros((6, 256), dtype=bool), entries=words)
    assert len(frame) == 24 + 2 + 2
    assert frame[-1] & L.MASK32 == zlib.crc32(b"".join(
        b.to_bytes(8, "little") for b in frame[:-1]))
    print("flags with T and complement, entries and CRC over the time beats")


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_receiver_takes_time_en_at_each_header(build):
    rng = np.random.default_rng(21)
    frames = [(i, T.generate_frame(rng, build, 2)[0]) for i in range(6)]
    words = [L.entry_word(2, 40 + i, i) for i in range(9)]
    entries = [[words] * 6 for _ in range(6)]

    # An old-format sender with flags 0x03 keeps working while TIME_EN is clear
    old = timed_stream(build, frames, [[None] * 6] * 6, flags=[0x03] * 6)
    released, stats = S.run_lanes(old, build, F.Tables(build),
                                  P.default_config())
    assert [r.frame for r, _, _ in released] == list(range(6))
    assert all(r.lane_code == [R.LANE_OK] * 6 for r, _, _ in released)
    assert all(r.entries == [[0] * 24] * 6 for r, _, _ in released)

    # With TIME_EN set no header of that sender is good, so the lanes hunt
    released, stats = S.run_lanes(old, build, F.Tables(build),
                                  P.default_config(), time_en=True)
    assert not released and stats["sector"]["discarded"] == 0

    # Time beats with TIME_EN set; a changed TIME_EN applies at the next header
    lanes = timed_stream(build, frames, entries)
    released, stats = S.run_lanes(lanes, build, F.Tables(build),
                                  P.default_config(), time_en=True)
    assert all(r.lane_code == [R.LANE_OK] * 6 for r, _, _ in released)
    assert released[0][0].entries[4] == words + [0] * 15
    switch = S.run_lanes(lanes, build, F.Tables(build), P.default_config(),
                         time_en=lambda cycle: cycle < 64)
    assert [r.frame for r, _, _ in switch[0]][:2] == [0, 1]
    assert switch[1]["lanes"][0]["crc"] >= 1

    # A header whose T and complement disagree costs only that lane frame
    bad = [list(map(list, items)) for items in lanes]
    bad[3][32][1] ^= 1 << 33
    released, stats = S.run_lanes(bad, build, F.Tables(build),
                                  P.default_config(), time_en=True)
    codes = [r.lane_code[3] for r, _, _ in released]
    assert codes[0] == R.LANE_OK and codes[1] == R.LANE_CRC
    assert codes[2:] == [R.LANE_OK] * 4
    print(f"{build.name}: old format with flags, T at each header, bad T")


def test_entry_places_past_4t_are_empty():
    build = P.LARGE
    hits = np.zeros((6, 6, 256), dtype=bool)
    many = [L.entry_word(2, 100, 12)] * 24
    few = [L.entry_word(1, 7, 3)] * 8
    lanes = timed_stream(build, [(0, hits), (1, hits)],
                         [[many] * 6, [few] * 6])
    released, _ = S.run_lanes(lanes, build, F.Tables(build),
                              P.default_config(), time_en=True)
    assert released[1][0].entries[0] == few + [0] * 16
    print("places from 4T up are empty after a frame with T = 6")


def test_refinement_follows_the_reference_order():
    build = P.LARGE
    tables = F.Tables(build)
    shift, nominal, distance = tables.shift, tables.nominal, tables.distance
    cell, pattern = 100, 4
    wires = [cell + int(shift[pattern, l]) for l in range(6)]
    lookup = {(l, wires[l]): 15 - l for l in range(6)}
    for vector, layer in ((0b111111, 2), (0b111011, 3), (0b110011, 1),
                          (0b110001, 4), (0b100001, 0), (0b100000, 5)):
        got = DR.refine_segment(cell, pattern, vector, lookup, shift,
                                nominal, distance)
        crossing = int(nominal[pattern, layer])
        sign = 1 if crossing >= 0 else -1
        want = int(nominal[pattern, 0]) + sign * int(distance[15 - layer]) - crossing
        assert (got.value, got.refined, got.layer) == (want, True, layer)
    assert DR.refine_segment(cell, pattern, 0b000100, {(2, wires[2] + 1): 3},
                             shift, nominal, distance) == DR.UNREFINED
    words = [L.entry_word(2, 50, 1), L.entry_word(2, 50, 9),
             L.entry_word(2, 51, 4, valid=False)]
    assert DR.entry_lookup(words) == {(2, 50): 1}
    assert list(distance) == [0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8]
    assert nominal.tolist()[4] == [6, -6, -2, 2, 6, -6]
    assert F.Tables(P.SMALL).nominal.tolist()[7] == [6, -5, 0, 5, -6, -1]
    print("reference layer in the order 2, 3, 1, 4, 0, 5, lowest place counts")


def test_fit_with_corrections(large_tables):
    rng = np.random.default_rng(4)
    coefs = rng.integers(-3000, 3000, (P.CLASSES, P.COEFS)).astype(np.int16)
    match = F.Match((-20, 3, 5, -2, 11, 1), 77, 54, 3, 2)
    plain = F.fit(match, coefs, np.zeros(P.CLASSES, dtype=bool))
    row = coefs[77].astype(int)
    for code, got in enumerate((plain.momentum, plain.polar, plain.azimuth)):
        acc = (row[7 * code] << 8) + sum(
            row[7 * code + 1 + i] * match.offsets[i] for i in range(6))
        assert got == max(-32768, min(32767, (acc + 128) >> 8))
    pairs = [(DR.Correction(5, True), DR.Correction(-7, True)),
             (DR.Correction(3, True), DR.Correction(0, True)),
             (DR.Correction(-2, True), DR.Correction(9, False))]
    assert DR.fit_corrections(pairs) == (5, -12, -2, -3, -7, 11)
    match.corrections, match.refined = DR.fit_corrections(pairs), False
    x = [16 * o + c for o, c in zip(match.offsets, match.corrections)]
    assert F.fit_offsets(match) == x
    track = F.fit(match, coefs, np.zeros(P.CLASSES, dtype=bool))
    acc = (int(row[0]) << 12) + sum(int(row[1 + i]) * x[i] for i in range(6))
    assert track.momentum == max(-32768, min(32767, (acc + 2048) >> 12))
    match.refined = True
    track = F.fit(match, coefs, np.zeros(P.CLASSES, dtype=bool))
    assert R.unpack_track(R.pack_track(track))["refined"]
    assert R.pack_track(track) >> 63 == 1
    print("corrected fit on 14-bit offsets at 2^12, refined bit 63")


def test_coefficient_fit_on_sixteenths():
    # Fit a law in 1/16 cell whose azimuth term needs more than 16 bits
    rng = np.random.default_rng(9)
    law = np.array([[3.0, -0.5, 1.25, 0.0, 2.0, -4.0],
                    [0.75, 0.0, -0.25, 0.5, 0.0, 1.5],
                    [0.0, 12.0, 0.0, 2.5, 0.0, -1.0]])
    bases = np.array([-1200.0, 2400.0, 100.0])
    kept = []
    for _ in range(400):
        cells = tuple(int(v) for v in rng.integers(-6, 7, 6))
        fine = tuple(16 * c + int(v) for c, v in zip(cells, rng.integers(-8, 8, 6)))
        codes = tuple(int(round(b + law[k] @ fine)) for k, b in enumerate(bases))
        kept.append((5, TB.Sample(0, 0, 0, 0, cells, codes, fine)))
    row = TB.fit_coefficients(kept, units=(1, 1, 1))[5].astype(int)
    limit = TB.COEF_LIMIT
    for code in range(2):
        assert abs(row[7 * code] - bases[code]) <= 2
        assert np.all(np.abs(row[7 * code + 1:7 * code + 7] - law[code] * 4096) <= 4)
    assert row[16] == limit

    # Check the held azimuth fit against the law with x1 cut to the limit
    def residual(base, terms):
        return np.sqrt(np.mean([(base + terms @ s.fine / 4096 - s.codes[2]) ** 2
                                for _, s in kept]))
    held = np.round(law[2] * 4096)
    held[1] = limit
    assert residual(row[14], row[15:21]) <= residual(bases[2], held)

    # Fit the momentum and the azimuth in two units by default
    halved = TB.fit_coefficients(kept)[5].astype(int)
    assert abs(halved[0] - bases[0] / 2) <= 2 and abs(halved[14] - bases[2] / 2) <= 2
    assert np.all(np.abs(halved[15:21] - law[2] * 2048) <= 4)

    # Fall back to 16 times the cell offsets without corrections
    plain = TB.Sample(0, 0, 0, 0, (1, -2, 3, 0, 4, 1), (0, 0, 0))
    assert plain.fit_offsets == (16, -32, 48, 0, 64, 16)
    samples = TB.collect_samples(P.LARGE, 300, 5)
    moved = sum(s.fine != tuple(16 * v for v in s.offsets) for s in samples)
    assert moved > 0.9 * len(samples)
    print(f"coefficients fitted in 1/16 cell, azimuth held at {limit}, "
          f"{moved} of {len(samples)} samples refined")


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_refinement_through_the_stream(build, large_tables):
    rng = np.random.default_rng(12)
    timed = [T.generate_timed_frame(rng, build, 3, 0.002) for _ in range(8)]
    frames = [(i, f.hits) for i, f in enumerate(timed)]
    lanes = timed_stream(build, frames, [f.entries for f in timed])
    tables = large_tables if build is P.LARGE else F.Tables(build)
    cfg = dict(P.default_config(), track_on=True)
    off, _ = S.run_lanes(lanes, build, tables, cfg, time_en=True)
    on, _ = S.run_lanes(lanes, build, tables, dict(cfg, refine_on=True),
                        time_en=True)
    old, _ = S.run_lanes(L.sector_stream(frames), build, tables, cfg)
    assert [s.pack() for _, s, _ in off] == [s.pack() for _, s, _ in old]
    assert [r.tracks for _, _, r in off] == [r.tracks for _, _, r in old]
    refined = sum(c.refined for _, _, r in on for pairs in r.corrections
                  for pair in pairs for c in pair)
    assert refined > 0
    assert not any(c.refined for _, _, r in off for pairs in r.corrections
                   for pair in pairs for c in pair)
    if build is P.LARGE:
        assert any(t.refined for _, _, r in on for t in r.tracks)
    print(f"{build.name}: {refined} segments refined, refinement off equals "
          "the unrefined fit")


def test_generator_bins_and_entry_order():
    distance = [0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8]
    assert T.drift_bin(0.0, distance) == 0
    assert T.drift_bin(1 / 16, distance) == 1
    assert T.drift_bin(-1.5 / 16, distance) == 1
    assert T.drift_bin(0.5, distance) == 15
    rng = np.random.default_rng(3)
    frame = T.generate_timed_frame(rng, P.LARGE, 3, 0.01)
    for sl in range(6):
        words = frame.entries[sl]
        assert len(words) <= 24
        placed = [L.split_entry(w)[1:] for w in words]
        assert placed[:len(frame.track_hits[sl])] == frame.track_hits[sl][:24]
        noise = sorted(frame.noise_hits[sl], key=lambda h: (h[1], h[0]))
        rest = 24 - len(frame.track_hits[sl])
        assert placed[len(frame.track_hits[sl]):] == noise[:max(rest, 0)]
    x0, slope = frame.images[0][0]
    wires, crossing = T.layer_crossings(x0, slope)
    assert frame.track_hits[0][0] == (0, int(wires[0]),
                                      T.drift_bin(crossing[0], distance))
    print("bins nearest the track distance, entries in the stated order")


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_refined_resolution(build):
    rng = np.random.default_rng(31)
    tables = F.Tables(build)
    cfg = dict(P.default_config(), refine_on=True)
    estimates = []
    for _ in range(120):
        frame = T.generate_timed_frame(rng, build, 3)
        result = F.run_frame(frame.hits, tables, cfg, entries=[
            words + [0] * (24 - len(words)) for words in frame.entries])
        estimates += T.layer0_estimates(result, frame.images)
    refined = T.rms(e.refined_error for e in estimates)
    unrefined = T.rms(e.unrefined_error for e in estimates)
    assert all(e.is_refined for e in estimates)
    assert refined <= 0.5 * unrefined
    print(f"{build.name}: RMS layer-0 error {refined:.3f} refined, "
          f"{unrefined:.3f} unrefined, {len(estimates)} segments")


def test_drift_windows_and_bank_rule():
    banks = B.TableBanks(P.LARGE)
    rf = RG.RegisterFile(P.LARGE, tables=banks)
    row = [-16, 15, -1, 0, 7, -8]
    word = DR.pack_nominal(row)
    assert rf.write(B.nominal_address(0, 3), word) == RG.SLVERR
    assert rf.write(B.nominal_address(1, 3), word) == RG.OKAY
    assert rf.read(B.nominal_address(1, 3)) == (word, RG.OKAY)
    assert banks.nominal[1][3].tolist() == row
    assert rf.write(B.distance_address(1, 1), 0xFEDCBA98) == RG.OKAY
    assert banks.distance[1].tolist()[8:] == list(range(8, 16))
    assert rf.read(B.distance_address(0, 0))[0] == 0x43322110
    assert rf.read(B.distance_address(0, 1))[0] == 0x87766554
    assert rf.read(0x01088) == (0, RG.SLVERR)
    assert RG.RegisterFile(P.SMALL, tables=B.TableBanks(P.SMALL)).read(
        B.nominal_address(0, 8)) == (0, RG.SLVERR)
    rf.write(RG.CTRL, RG.MASK_SWAP)
    assert rf.write(B.distance_address(1, 0), 0) == RG.SLVERR
    tables = banks.tables(0, 1)
    assert tables.nominal[3].tolist() == row
    assert rf.write(RG.DRIFT_CTRL, 3) == RG.OKAY
    assert rf.read(RG.DRIFT_CTRL) == (3, RG.OKAY)
    assert P.config_from_registers({"DRIFT_CTRL": 2})["refine_on"]
    schedule = B.Schedule(P.LARGE)
    schedule.write(100, RG.DRIFT_CTRL, RG.TIME_EN)
    assert not schedule.time_en(95) and schedule.time_en(101)
    with pytest.raises(B.AmbiguousTiming):
        schedule.time_en(98)
    print("nominal and distance windows, bank refusals, DRIFT_CTRL")


def test_spy_arm_shows_at_once_and_captures_entries():
    released, stats = crc_error_run()
    arm = released[2][0].close - 20
    seen = {}

    def observe(cycle, registers, spy):
        seen[cycle] = (spy.armed, spy.frozen)
    events = [RP.write(0, RG.CTRL, RG.SPY_REQUEST),
              RP.write(arm, RG.CTRL, RG.SPY_ARM)]
    state = RP.expected_registers(released, stats, events=events,
                                  observer=observe)
    assert state.frozen == 0
    assert seen[0] == (True, False)
    trailer = [p.trailer_entry for p in O.play_output(released).sent
               if p.source == 0][0]
    assert seen[trailer] == (False, True)
    assert seen[arm] == (True, False)
    assert state.spy.armed and not state.spy.frozen
    rf = state.registers
    assert rf.read(SP.entries_address(0, 0)) == (0, RG.OKAY)
    assert rf.read(SP.entries_address(5, 11)) == (0, RG.OKAY)
    assert rf.read(SP.entries_address(6, 0)) == (0, RG.SLVERR)
    assert rf.read(SP.ENTRIES_BASE + 4 * 12) == (0, RG.SLVERR)
    capture = SP.Capture(1, [[]] * 6, np.zeros((6, 256), dtype=bool),
                         [[]] * 3, (0, 0), [[0] * 24] * 5 + [
                             list(range(1, 25))])
    words = capture.words(P.LARGE)
    assert words[SP.entries_address(5, 0)] == 1 | 2 << 16
    assert words[SP.entries_address(5, 11)] == 23 | 24 << 16
    print("an arm that finds the buffer not armed shows at once")


def test_generated_defaults_match_the_package():
    import subprocess
    import sys
    done = subprocess.run([sys.executable, "gen_drift_defaults.py", "--check"],
                          capture_output=True, text=True)
    print(done.stdout.strip())
    assert done.returncode == 0


# Segment sharing

def share_packet(number, lane_ok=SH.ALL_LANES_OK, edge=1, band=0):
    return SH.packet(number, edge, lane_ok, band)


def play(port, cycle, beats):
    """Sample a packet's beats from `cycle` on; return its arrival cycle."""
    for index, beat in enumerate(beats):
        port.sample(cycle + index, True, beat)
    return cycle + len(beats) - 1


def test_band_packet_and_crc():
    build = P.LARGE
    cells = F.RegionCells(*(np.zeros((P.REGIONS, build.wires), dtype=dtype)
                            for dtype in (bool, np.int8, np.int16, np.int8,
                                          np.int8, np.int8, np.int8)))
    for region, wire, phi in ((1, 3, 9), (2, 14, 2), (1, 250, 15),
                              (2, 241, 0), (1, 16, 5)):
        cells.valid[region, wire] = True
        cells.phi[region, wire] = phi
    lower, upper = SH.band(cells, SH.LOWER), SH.band(cells, SH.UPPER)
    assert SH.band_field(lower, 1, 1) == 0x20 | 0x10 | 9
    assert SH.band_field(lower, 2, 7) == 0x20 | 2
    assert lower == (0x39 << 6) | (0x22 << 6 * 15)
    assert SH.band_field(upper, 1, 5) == 0x20 | 15
    assert SH.band_field(upper, 2, 0) == 0x20 | 0x10
    beats = SH.packet(0x12345678, SH.UPPER, 0b1011, upper)
    assert beats[0] == 0xF5C3 << 48 | 0b1011 << 44 | 1 << 40 | 0x12345678
    assert beats[1] == upper & (1 << 64) - 1
    assert beats[2] & 0xFFFFFFFF == upper >> 64
    assert beats[2] >> 32 == zlib.crc32(
        beats[0].to_bytes(8, "little") + beats[1].to_bytes(8, "little")
        + (beats[2] & 0xFFFFFFFF).to_bytes(4, "little"))
    codes = [R.LANE_OK] * 6
    codes[3] = R.LANE_CRC
    assert SH.lane_ok_bits(codes) == 0b1101
    print("bands, header fields and CRC as specified")


def test_band_is_taken_before_the_cap():
    build = P.SMALL
    hits = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    for wire in range(build.wires - 59, build.wires, 6):
        hits[2:4, :, wire] = True
    result = F.run_frame(hits, F.Tables(build), P.default_config())
    valid = [int(w) for w in np.flatnonzero(result.cells.valid[1])]
    assert len(valid) == 10 and result.region_overflow[1]
    home = {s.wire for s in result.region_lists[1]}
    band = SH.band(result, SH.UPPER)
    shared = {2 * SH.band_position(build, SH.UPPER, j)
              + (SH.band_field(band, 1, j) >> 4 & 1)
              for j in range(SH.BAND) if SH.band_field(band, 1, j)}
    assert shared == {w for w in valid if w >> 1 >= build.positions - 8}
    assert shared - home
    print("a segment that the cap drops at home is still in the band")


def test_equality_matching_and_halo_states():
    port = SH.ReceivePort(SH.LOWER)
    play(port, 100, share_packet(7))
    play(port, 110, share_packet(5, lane_ok=0b0111))
    halo = port.deadline(120, 5, True)
    assert (halo.present, halo.complete, halo.cause) == (True, False, 3)
    halo = port.deadline(150, 7, True)
    assert (halo.present, halo.complete, halo.cause) == (True, True, 0)
    play(port, 160, share_packet(2))
    halo = port.deadline(180, 2, False)
    assert (halo.present, halo.complete, halo.cause) == (False, False, 0)
    assert port.buffers == [None, None]
    assert port.counters == {"good": 3, "bad": 0, "late": 0, "missing": 0,
                             "replaced": 0}
    print("packets matched by number, a restart number included")


def test_freeing_at_the_second_deadline():
    port = SH.ReceivePort(SH.UPPER)
    play(port, 10, share_packet(90, edge=0))
    arrival = play(port, 18, share_packet(91, edge=0))
    assert arrival == 20
    port.deadline(20, 1, True)
    assert [b.number for b in port.buffers] == [90, 91]
    play(port, 30, share_packet(92, edge=0))
    assert port.counters["replaced"] == 1
    port.deadline(50, 2, True)
    assert [b and b.number for b in port.buffers] == [92, None]
    port.deadline(80, 3, True)
    assert port.buffers == [None, None]
    assert port.counters["missing"] == 3
    print("unused packets freed at the second deadline after arrival")


def test_arrival_in_the_deadline_cycle_is_used():
    port = SH.ReceivePort(SH.LOWER)
    arrival = play(port, 98, share_packet(4))
    assert port.deadline(arrival, 4, True).present
    play(port, 128, share_packet(5))
    assert not port.deadline(129, 6, True).present
    assert port.deadline(160, 5, True).present
    print("a packet arriving at its deadline is used, one frame early too")


def test_late_only_for_the_last_two_deadlines():
    port = SH.ReceivePort(SH.LOWER)
    for cycle, number in ((100, 1), (130, 2), (160, 3)):
        assert port.deadline(cycle, number, True).cause == SH.CAUSE_MISSING
    play(port, 159, share_packet(3))
    play(port, 170, share_packet(1))
    play(port, 180, share_packet(2))
    assert port.counters["late"] == 2 and port.counters["good"] == 1
    assert [b and b.number for b in port.buffers] == [1, None]
    port.deadline(190, 4, True)
    play(port, 200, share_packet(2))
    assert port.counters["good"] == 2
    print("late only for the numbers of the last two deadlines passed")


def test_replacement_by_number_and_by_age():
    port = SH.ReceivePort(SH.LOWER)
    play(port, 0, share_packet(8, band=1))
    play(port, 5, share_packet(9))
    play(port, 10, share_packet(8, band=2))
    assert port.counters["replaced"] == 1
    assert [(b.number, b.band) for b in port.buffers] == [(8, 2), (9, 0)]
    play(port, 15, share_packet(10))
    assert [b.number for b in port.buffers] == [8, 10]
    assert port.counters == {"good": 4, "bad": 0, "late": 0, "missing": 0,
                             "replaced": 2}
    assert port.deadline(40, 8, True).band == 2
    print("a same number replaces, otherwise the earlier arrival goes")


def test_arrival_at_a_deadline_takes_the_freed_buffer():
    port = SH.ReceivePort(SH.LOWER)
    play(port, 0, share_packet(5, band=5))
    play(port, 10, share_packet(0x500))
    arrival = play(port, 28, share_packet(6, band=6))
    halo = port.deadline(arrival, 5, True)
    assert halo.present and halo.band == 5
    assert [b.number for b in port.buffers] == [6, 0x500]
    assert port.counters["replaced"] == 0
    assert port.deadline(62, 6, True).band == 6
    assert port.buffers == [None, None]

    # Without a stored packet for the deadline the earlier arrival goes
    play(port, 70, share_packet(7))
    play(port, 80, share_packet(8))
    arrival = play(port, 90, share_packet(9))
    assert port.deadline(arrival, 0x501, True).cause == SH.CAUSE_MISSING
    assert [b.number for b in port.buffers] == [9, 8]
    assert port.counters == {"good": 6, "bad": 0, "late": 0, "missing": 1,
                             "replaced": 1}
    print("an arrival in a deadline cycle takes the buffer the deadline frees")


def test_arrival_used_at_once_evicts_nothing():
    port = SH.ReceivePort(SH.LOWER)
    play(port, 0, share_packet(0x700))
    play(port, 10, share_packet(4, band=4))
    arrival = play(port, 28, share_packet(3, band=3))
    assert port.deadline(arrival, 3, True).band == 3
    assert [b.number for b in port.buffers] == [0x700, 4]
    assert port.deadline(62, 4, True).band == 4
    assert port.buffers == [None, None]

    # A stored copy of the arrival goes with the deadline, and the newer is used
    play(port, 70, share_packet(5, band=1))
    arrival = play(port, 90, share_packet(5, band=2))
    assert port.deadline(arrival, 5, True).band == 2
    assert port.buffers == [None, None]
    assert port.counters == {"good": 5, "bad": 0, "late": 0, "missing": 0,
                             "replaced": 0}
    print("an arrival used at once is stored nowhere and evicts nothing")


def test_bad_packets_against_missing():
    port = SH.ReceivePort(SH.LOWER)
    bad_crc = share_packet(1)
    bad_crc[2] ^= 1 << 40
    play(port, 0, bad_crc)
    assert port.counters["bad"] == 1
    assert port.deadline(2, 1, True).cause == SH.CAUSE_BAD
    assert port.deadline(30, 2, True).cause == SH.CAUSE_MISSING

    # Wrong edge, then a good header cut short by a gap
    play(port, 40, share_packet(3, edge=0)[:1])
    beats = share_packet(3)
    port.sample(45, True, beats[0])
    port.sample(46, True, beats[1])
    assert port.deadline(47, 3, True).cause == SH.CAUSE_BAD
    assert port.counters["bad"] == 3
    assert port.bad_cycles == []

    # A valid beat after a gap is a header again
    beats = share_packet(4)
    port.sample(60, True, beats[0])
    port.sample(62, True, beats[0])
    port.sample(63, True, beats[1])
    port.sample(64, True, beats[2])
    assert port.counters["bad"] == 4 and port.counters["good"] == 1
    assert port.deadline(70, 4, True).present
    assert port.counters["missing"] == 3
    print("bad decided at header, missing beat or CRC; missing otherwise")


def test_receive_port_run_matches_sampling():
    samples = (SH.packet_beats(share_packet(1), 30)
               + SH.packet_beats(share_packet(2, lane_ok=1), 62))
    halos = SH.ReceivePort(SH.LOWER).run(
        samples, [(30, 1, True), (61, 2, True), (90, 3, True)])
    assert [(h.present, h.cause) for h in halos] == [
        (True, 0), (False, 1), (False, 1)]
    print("run() plays samples before the deadline of their cycle")


def halo_of(edge, region, fields, lane_ok=SH.ALL_LANES_OK):
    """A present halo with band fields {j: (wire bit, p)} of one region."""
    band = 0
    for j, (bit, phi) in fields.items():
        band |= (0x20 | bit << 4 | phi) << (6 * SH.field_index(region, j))
    return SH.Halo(True, lane_ok == SH.ALL_LANES_OK,
                   0 if lane_ok == SH.ALL_LANES_OK else 3, band, edge=edge,
                   lane_ok=lane_ok)


def kept(wire, phi=8, lo=0):
    return F.RegionSegment(wire, phi, 10, lo, lo, 63, 63)


def link_one(build, inner, middle, outer, road, halos, mode):
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES),
                     dtype=np.uint32)
    roads[inner.position, 0, 0] = road
    ded = np.zeros(roads.shape, dtype=bool)
    matches, _, _ = F.link(([inner], middle, outer), roads, ded, build.wires,
                           halo=SH.halo_segments(build, halos), mode=mode)
    return matches


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_relative_windows_at_both_edges(build):
    positions = build.positions
    lower = halo_of(SH.LOWER, 1, {6: (1, 3)})
    lower.band |= halo_of(SH.LOWER, 2, {4: (0, 12)}).band
    upper = halo_of(SH.UPPER, 1, {2: (0, 5)})
    upper.band |= halo_of(SH.UPPER, 2, {7: (1, 9)}).band

    # Inner at position 0, windows -3..0 and -5..-2
    road = F.encode_road(-3 % 128, 4, -5 % 128, 4, 77)
    inner = kept(1)
    matches = link_one(build, inner, [kept(0)], [], road, (lower, upper),
                       F.RELATIVE)
    assert len(matches) == 1
    match = matches[0]
    assert match.halo == (False, True, True)
    assert match.offsets == (1 - build.wires // 2, 0, -3 - 1, 3 - 8,
                             -8 - 1, 12 - 8)
    assert F.fit_offsets(match)[2] == 16 * (-3 - 1)
    assert not match.refined

    # Absolute mode reads the same field as positions 125 and 123
    assert not link_one(build, inner, [kept(0)], [], road, (lower, upper),
                        F.ABSOLUTE)

    # Inner at P-1, windows P+1..P+3 and P+6..P+9
    road = F.encode_road((positions + 1) % 128, 3, (positions + 6) % 128, 4,
                         78)
    inner = kept(build.wires - 1)
    matches = link_one(build, inner, [], [], road, (lower, upper),
                       F.RELATIVE)
    assert [m.halo for m in matches] == [(False, True, True)]
    wa_mid, wa_out = 2 * (positions + 2), 2 * (positions + 7) + 1
    assert matches[0].offsets[2::2] == (wa_mid - inner.wire,
                                        wa_out - inner.wire)
    assert not link_one(build, inner, [], [], road,
                        (lower, SH.Halo(edge=SH.UPPER)), F.RELATIVE)
    print(f"{build.name}: relative windows reach both halos")


def test_lowest_position_wins_across_the_halo():
    build = P.LARGE
    positions = build.positions
    lower = halo_of(SH.LOWER, 1, {7: (0, 8)})
    lower.band |= halo_of(SH.LOWER, 2, {7: (0, 8)}).band
    upper = halo_of(SH.UPPER, 1, {0: (0, 8)})
    upper.band |= halo_of(SH.UPPER, 2, {0: (1, 8)}).band
    inner = kept(6)
    road = F.encode_road(-2 % 128, 8, -2 % 128, 8, 5)
    home = [kept(4), kept(9)]
    match, = link_one(build, inner, home, home, road, (lower, upper),
                      F.RELATIVE)
    assert match.halo == (False, True, True) and match.indexes[1:] == (7, 7)
    match, = link_one(build, inner, home, home, road,
                      (SH.Halo(edge=SH.LOWER), upper), F.RELATIVE)
    assert match.halo == (False, False, False) and match.indexes == (0, 0, 0)

    # At the upper edge a kept segment lies below the upper halo
    inner = kept(2 * positions - 4)
    road = F.encode_road(positions - 3, 8, positions - 3, 8, 5)
    home = [kept(2 * positions - 3)]
    for mode in (F.ABSOLUTE, F.RELATIVE):
        match, = link_one(build, inner, home, [], road, (lower, upper), mode)
        assert match.halo == (False, False, True)
        assert match.offsets[4] == 2 * positions + 1 - inner.wire
    print("the lowest position wins over lower halo, kept list and upper halo")


def test_window_mode_words_and_swap():
    banks = B.TableBanks(P.SMALL)
    idle = {"table": False, "mask": False}
    assert banks.bus_read(B.mode_address(1)) == (0, RG.OKAY)
    assert banks.bus_write(B.mode_address(1), 3, {"table": 0, "mask": 0},
                           idle) == RG.OKAY
    assert banks.bus_read(B.mode_address(1)) == (1, RG.OKAY)
    assert banks.bus_write(B.mode_address(0), 1, {"table": 0, "mask": 0},
                           idle) == RG.SLVERR
    assert banks.bus_read(B.MODE_BASE + 8)[1] == RG.SLVERR
    assert banks.tables(1, 0).road_mode == F.RELATIVE
    assert banks.tables(0, 0).road_mode == F.ABSOLUTE
    assert banks.window_writes(1, mode=1) == [(B.mode_address(1), 1)]
    print("window mode words per road bank")


def test_share_registers_counters_and_summary():
    rf = RG.RegisterFile(P.LARGE)
    assert rf.read(RG.SHARE_CTRL) == (0, RG.OKAY)
    assert rf.write(RG.SHARE_CTRL, 0xF) == RG.OKAY
    assert rf.read(RG.SHARE_CTRL) == (7, RG.OKAY)
    rf.count_share(1, "replaced")
    assert rf.read(RG.share_counter_address(1, 4)) == (1, RG.OKAY)
    assert rf.read(RG.share_counter_address(0, 5)) == (0, RG.SLVERR)
    assert rf.read(RG.share_counter_address(2, 0)) == (0, RG.SLVERR)
    rf.write(RG.CTRL, RG.COUNTER_CLEAR)
    rf.end_cycle()
    assert rf.share_counter(1, "replaced") == 0
    assert rf.write(RG.SPY_TRIGGER, 0xFFFFF) == RG.OKAY
    assert rf.read(RG.SPY_TRIGGER)[0] == 0x7FFFF
    assert rf.write(RG.IRQ_ENABLE, 0xFFFF) == RG.OKAY
    assert rf.read(RG.IRQ_ENABLE)[0] == 0x1FFF
    status = R.Status(3, halo_complete=[True, False])
    beat1 = status.pack()[1]
    assert beat1 >> 61 == 1
    assert R.Status.unpack(*status.pack()).halo_complete == [True, False]
    print("SHARE_CTRL, share counters, 19 summary bits and 13 causes")


def share_run(build, cfg, share, frames=4):
    rng = np.random.default_rng(11)
    stream = [(20 + i, T.generate_frame(rng, build, 4)[0])
              for i in range(frames)]
    lanes = L.sector_stream(stream, start=40)
    return S.run_lanes(lanes, build, F.Tables(build), cfg, share=share)


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_send_cycles_packets_and_halos_in_a_stream(build):
    cfg = dict(P.default_config(), track_on=True)
    plain, plain_stats = S.run_lanes(
        L.sector_stream([(20 + i, T.generate_frame(
            np.random.default_rng(11), build, 4)[0]) for i in range(1)],
            start=40), build, F.Tables(build), cfg)
    frames, _ = share_run(build, cfg, SH.ShareInput())
    released = frames[0][0]
    delay = 41 if build is P.LARGE else 33
    assert released.send_cycle == released.anchor + delay
    assert released.deadline == released.send_cycle + 12
    assert released.packets is None
    assert all(not h.present and h.cause == 0 for h in released.halos)

    # Sharing off gives the records of a run without it
    status, result = frames[0][1:]
    assert status.pack() == plain[0][1].pack()
    assert [R.pack_track(t) for t in result.tracks] == [
        R.pack_track(t) for t in plain[0][2].tracks]

    # Send and receive: one packet late, one missing, one degraded
    cfg = dict(cfg, share_ctrl=7)
    frames, _ = share_run(build, cfg, SH.ShareInput())
    sent = [(r, r.packets) for r, _, _ in frames]
    for released, packets in sent:
        assert SH.parse_packet(packets[SH.UPPER])[:2] == (released.frame, 1)
    lower = []
    for index, (released, packets) in enumerate(sent):
        beats = list(packets[SH.UPPER])
        if index == 2:
            beats = SH.packet(released.frame, 1, 0b1110,
                              SH.parse_packet(beats)[3])
        arrival = released.deadline + (1 if index == 1 else 0)
        lower += SH.packet_beats(beats, arrival)
    frames, stats = share_run(build, cfg, SH.ShareInput(lower=lower))
    causes = [(r.halos[0].cause, r.halos[1].cause) for r, _, _ in frames]
    assert causes == [(0, 1), (1, 1), (3, 1), (0, 1)]
    assert stats["share"][0] == {"good": 3, "bad": 0, "late": 1,
                                 "missing": 1, "replaced": 0}
    assert [st.halo_complete for _, st, _ in frames] == [
        [True, False], [False, False], [False, False], [True, False]]
    state = RP.expected_registers(frames, stats, build=build)
    assert state.summaries[1] >> 11 == 1 | 1 << 2
    assert state.registers.irq_status >> RG.IRQ_HALO & 1
    assert state.registers.share_counters_by_name()[1]["missing"] == 4
    assert [entry[2] >> 11 for entry in state.log()] == [
        1 << 2, 1 | 1 << 2, 3 | 1 << 2, 1 << 2]
    print(f"{build.name}: send cycle, packets, halos, counters and summary")


def test_spy_halo_words():
    halo = SH.Halo(True, False, SH.CAUSE_DEGRADED, (5 << 64) | (3 << 32) | 1,
                   edge=SH.UPPER, lane_ok=3)
    capture = SP.Capture(1, [[]] * 6, np.zeros((6, 256), dtype=bool),
                         [[]] * 3, (0, 0), None,
                         (SH.Halo(cause=SH.CAUSE_BAD), halo))
    words = capture.words(P.LARGE)
    assert [words[SP.halos_address(1, j)] for j in range(4)] == [1, 3, 5,
                                                                  0b1101]
    assert [words[SP.halos_address(0, j)] for j in range(4)] == [0, 0, 0, 8]
    assert SP.mapped(SP.halos_address(1, 3), P.SMALL)
    assert not SP.mapped(SP.halos_address(2, 0), P.SMALL)
    print("spy halo rows: band words and the state word")


@pytest.mark.parametrize("build", [P.LARGE, P.SMALL])
def test_ring_generator_truth(build):
    rng = np.random.default_rng(4)
    event = RI.generate_ring_event(rng, build, sectors=4, tracks=12,
                                   crossing=0.5, timed=True)
    assert event.hits.shape[-1] == 4 * build.wires
    for track in event.tracks:
        assert track.sectors[0] == track.owner
        assert track.crossing == (not track.kept_home)
        for region in (1, 2):
            if track.sectors[region] == track.owner:
                continue
            edge = SH.LOWER if track.sectors[region] == (track.owner - 1) % 4 \
                else SH.UPPER
            assert edge == track.edge
            wire = int(np.floor(track.track.axial[region] + 0.5)) % (
                4 * build.wires) % build.wires
            position = wire >> 1
            assert (position < SH.BAND if edge == SH.UPPER
                    else position >= build.positions - SH.BAND)
    assert any(t.crossing for t in event.tracks)
    assert np.array_equal(np.concatenate(event.planes, axis=-1), event.hits)
    frames = event.lane_frames(2, 77)
    assert len(frames) == 6 and len(frames[0]) == build.hit_beats + 2 + \
        L.beats_for_entries(len(event.entries[2][0]))
    print(f"{build.name}: ring tracks place shared segments in the band")


def test_ring_reports_crossing_tracks():
    build = P.SMALL
    roads, coefs, samples = RI.relative_roads(build, count=1500, seed=3)
    assert any(any(s.halo) for s in samples)
    for (position, slope_bin, entry), word in np.ndenumerate(roads):
        road = F.decode_road(word)
        if not road["valid"]:
            continue
        for low, length in ((road["middle_low"], road["middle_len"]),
                            (road["outer_low"], road["outer_len"])):
            start = F.window_start(low, position, F.RELATIVE)
            assert -8 <= start and start + length <= build.positions + 8
    tables = F.Tables(build, roads=roads, coefs=coefs, road_mode=F.RELATIVE)
    cfg = dict(P.default_config(), track_on=True, share_ctrl=7)
    rng = np.random.default_rng(8)
    events = [RI.generate_ring_event(rng, build, tracks=3, crossing=1.0)
              for _ in range(4)]
    streams = RI.ring_streams(events, first=50, start=20)
    runs = RI.run_ring(streams, build, tables, cfg, link=2)
    halo_tracks = 0
    for frames, stats in runs:
        assert all(port["good"] == 4 and port["missing"] == 0
                   for port in stats["share"])
        for _, status, result in frames:
            assert status.halo_complete == [True, True]
            halo_tracks += len(result.tracks)
    alone = [S.run_lanes(lanes, build, tables, dict(cfg, share_ctrl=0))[0]
             for lanes in streams]
    assert sum(len(r.tracks) for frames in alone for _, _, r in frames) == 0
    assert halo_tracks > 0
    print(f"{halo_tracks} crossing tracks reported with sharing, none without")


def test_neighbour_packets_from_the_model():
    build = P.LARGE
    rng = np.random.default_rng(6)
    event = RI.generate_ring_event(rng, build, tracks=6, crossing=1.0)
    cfg = P.default_config()
    packets = RI.neighbour_packets(event, 1, 9, F.Tables(build), cfg)
    below = F.run_frame(event.plane(0), F.Tables(build), cfg)
    assert packets[SH.LOWER] == SH.packet(9, 1, SH.ALL_LANES_OK,
                                          SH.band(below, SH.UPPER))
    number, edge, _, _ = SH.parse_packet(packets[SH.UPPER])
    assert (number, edge) == (9, 0)
    samples = RI.port_samples([packets[SH.LOWER]], [100])
    assert [c for c, _ in samples] == [98, 99, 100]
    print("neighbour packets carry the neighbour's facing band")


def test_halo_segments_get_no_corrections():
    build = P.LARGE
    lower = halo_of(SH.LOWER, 1, {5: (1, 6)})
    inner, outer = kept(4), kept(10)
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES),
                     dtype=np.uint32)
    roads[inner.position, 0, 0] = F.encode_road(-4 % 128, 4, 4, 2, 9)
    refined = DR.Correction(3, True)
    corrections = [[(refined, DR.Correction(-2, True))], [],
                   [(DR.Correction(5, True), refined)]]
    halo = SH.halo_segments(build, (lower, SH.NO_HALO[1]))
    match, = F.link(([inner], [], [outer]), roads,
                    np.zeros(roads.shape, dtype=bool), build.wires,
                    corrections, halo, F.RELATIVE)[0]
    assert match.halo == (False, True, False) and not match.refined
    assert match.corrections == (3, -5, -3, 0, 2, -2)
    assert F.fit_offsets(match)[2] == 16 * (-5 - 4) - 3
    print("a halo segment adds no correction and clears the refined bit")


def test_queued_window_holds_the_next_opening():
    small = P.SMALL
    empty = np.zeros((P.SUPERLAYERS, P.LAYERS, small.wires), dtype=bool)
    lanes = L.sector_stream([(400 + k, empty) for k in range(6)], start=0,
                            skew={lane: 14 for lane in (3, 4, 5)})
    frames, stats = S.run_lanes(lanes, small, F.Tables(small), P.default_config(), timeout=8)
    released = [r for r, _, _ in frames]

    # Check each hand-over against the previous release
    for before, after in zip(released, released[1:]):
        assert after.handover == max(after.close, before.release + S.HANDOVER_DELAY)
    queued = [(r.close, r.handover) for r in released if r.handover > r.close]
    assert queued[:4] == [(59, 66), (77, 90), (91, 114), (123, 138)], queued

    # Take both halves of frame 403 in the window after the hand-over
    merged = next(r for r in released if r.frame == 403)
    assert merged.lane_code == [R.LANE_OK] * P.LANES and merged.close == 123
    assert stats["lanes"][0]["overrun"] == 0
    print(f"queued windows (close, hand-over): {queued}")


def test_discarded_window_counts_no_lane_code():
    small = P.SMALL
    empty = np.zeros((P.SUPERLAYERS, P.LAYERS, small.wires), dtype=bool)
    lanes = L.sector_stream([(400 + k, empty) for k in range(3)], start=20)

    # Lanes 0 to 2 end frame 400 with a CRC error in cycle 33, lane 3 ten cycles late, lane 4
    # thirteen cycles early and lane 5 not at all
    for lane in (0, 1, 2):
        lanes[lane] = L.bad_crc(lanes[lane], 13)
    lanes[3] = L.delay(L.delay(lanes[3], 0, 10), 14, -10)
    lanes[4] = L.advance(lanes[4], 0, 14, 13)
    lanes[5] = lanes[5][14:]
    frames, stats = S.run_lanes(lanes, small, F.Tables(small), P.default_config(), timeout=32)
    assert stats["sector"]["discarded"] == 1
    assert [r.frame for r, _, _ in frames] == [401, 402]

    # Count lane 3's completion discarded as late, but neither the LATE nor the SKEWED code
    counted = [(lane["late"], lane["skewed"]) for lane in stats["lanes"]]
    assert counted == [(0, 0), (0, 0), (0, 0), (1, 0), (0, 0), (0, 0)], counted
    assert [e for e in stats["events"] if e[2] in ("late", "skewed")] == [(43, 3, "late")]
    print("the discarded window's LATE and SKEWED codes are not counted")


def test_window_after_a_discard_waits_for_the_decision():
    small = P.SMALL
    empty = np.zeros((P.SUPERLAYERS, P.LAYERS, small.wires), dtype=bool)
    lanes = L.sector_stream([(400 + k, empty) for k in range(3)], start=0)

    # Lanes 0 and 1 end frame 400 with a CRC error in cycle 13 and frame 401 in cycle 39
    for lane in (0, 1):
        lanes[lane] = L.advance(L.bad_crc(lanes[lane], 13), 14, 28, 6)

    # Lanes 2 to 5 stall in frame 400 after cycle 22, time out in 38 and skip frame 401
    for lane in range(2, P.LANES):
        stalled = [[cycle + (10 if index >= 7 else 0), beat]
                   for index, (cycle, beat) in enumerate(lanes[lane][:13])]
        lanes[lane] = stalled + lanes[lane][28:]
    frames, stats = S.run_lanes(lanes, small, F.Tables(small), P.default_config(), timeout=16)
    released = [r for r, _, _ in frames]
    assert stats["sector"]["discarded"] == 1
    assert [r.frame for r in released] == [401, 402]

    # Hand frame 401 over 5 cycles after the discarded window's hand-over in cycle 38
    first = released[0]
    print(f"frame 401 closes in {first.close}, handed over in {first.handover}, released in "
          f"{first.release}")
    assert (first.close, first.handover, first.release) == (39, 38 + S.HANDOVER_DELAY, 43)
    assert released[1].release == max(released[1].close, first.release + S.RELEASE_FLOOR)
