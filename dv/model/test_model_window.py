"""Two-frame mode in the model"""

import numpy as np
import pytest

from fsymodel import frame as F
from fsymodel import lanes as L
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import spy as SP
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

BUILD = P.LARGE
WINDOW_ON = P.window_ctrl(True, 1, 2)
CLASS_ID = 5


def plane():
    return np.zeros((P.SUPERLAYERS, P.LAYERS, BUILD.wires), dtype=bool)


def add_segment(hits, region, wire, phi=P.PHI_CENTER, layers=range(P.LAYERS)):
    """Hits of a straight region segment: axial cell `wire`, stereo cell wire + phi - 8."""
    for layer in layers:
        hits[2 * region, layer, wire] = True
        hits[2 * region + 1, layer, wire + phi - P.PHI_CENTER] = True
    return hits


def add_track(hits, wires, phi=P.PHI_CENTER, layers=range(P.LAYERS)):
    for region, wire in enumerate(wires):
        add_segment(hits, region, wire, phi, layers)
    return hits


def roads_for(tracks):
    """Tables with one road per track, windows one position either side."""
    tables = F.Tables(BUILD)
    for wires in tracks:
        hits = add_track(plane(), wires)
        inner, middle, outer = F.run_frame(hits, tables, P.default_config(),
                                           tracking=False).region_lists
        position, slope_bin = inner[0].position, inner[0].lo_axial >> 1
        tables.roads[position, slope_bin, 0] = F.encode_road(
            middle[0].position - 1, 3, outer[0].position - 1, 3, CLASS_ID)
    return tables


def window_cfg(value=WINDOW_ON, **fields):
    return dict(P.default_config(), **{"track_on": True, "window_ctrl": value, **fields})


def run_planes(planes, cfg, tables=None, numbers=None, lanes=None):
    numbers = numbers if numbers is not None else range(len(planes))
    lanes = lanes or L.sector_stream(list(zip(numbers, planes)))
    return S.run_lanes(lanes, BUILD, tables or F.Tables(BUILD), cfg)


def kept(position, phi=P.PHI_CENTER, lo=0):
    return F.RegionSegment(2 * position, phi, 12, lo, lo, 63, 63)


def one_row_roads(inner, entries):
    """Roads with the given (middle low, length, outer low, length) entries in the inner's row."""
    roads = np.zeros((BUILD.positions, BUILD.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    for index, (middle_low, middle_len, outer_low, outer_len) in enumerate(entries):
        roads[inner.position, inner.lo_axial >> 1, index] = F.encode_road(
            middle_low, middle_len, outer_low, outer_len, CLASS_ID)
    return roads


def link(lists, roads, window=None, halo=None):
    return F.link_frame(lists, roads, np.zeros(roads.shape, dtype=bool), BUILD.wires,
                        halo=halo, window=window)


def marks_of(*segments):
    return [F.Mark(region, position, phi) for region, position, phi in segments]


# The kept frame and the union

def test_union_formed_only_after_the_previous_frame():
    planes = [add_segment(plane(), 0, 20 + 20 * i) for i in range(8)]

    # Count on: 0 1 2, gap to 5 6, restart to 3, 4
    numbers = [0, 1, 2, 5, 6, 3, 4, 5]
    frames, stats = run_planes(planes, window_cfg(), numbers=numbers)
    unions = [released.union for released, _, _ in frames]
    print(f"numbers {numbers}, union {unions}")
    assert unions == [False, True, True, False, True, False, True, True]
    assert [status.union_formed for _, status, _ in frames] == unions
    assert [status.pack()[1] >> 63 for _, status, _ in frames] == [int(u) for u in unions]
    assert frames[3][0].gap == (3, 4) and frames[5][0].restart
    assert stats["sector"]["union_frames"] == 5
    assert stats["sector"]["union_misses"] == 3

    # The masks see the OR of both frames' raw hits, the kept frame is F's own
    for (before, _, _), (released, _, result) in zip(frames, frames[1:]):
        if released.union:
            assert np.array_equal(released.hits, before.raw_hits | released.raw_hits)
            assert released.kept.frame == before.frame
            assert result.region_count[0] == 2
        else:
            assert released.hits is released.raw_hits
            assert result.region_count[0] == 1

    # Mode off: no union, nothing counted, records as without the register
    off, off_stats = run_planes(planes, window_cfg(0), numbers=numbers)
    plain, _ = run_planes(planes, dict(P.default_config(), track_on=True), numbers=numbers)
    assert not any(released.union for released, _, _ in off)
    assert off_stats["sector"]["union_frames"] == off_stats["sector"]["union_misses"] == 0
    assert [s.pack() for _, s, _ in off] == [s.pack() for _, s, _ in plain]
    print("union after consecutive releases only, counted per frame, mode off unchanged")


def test_union_switched_on_for_one_frame_uses_the_kept_frame():
    planes = [add_segment(plane(), 0, 20 + 20 * i) for i in range(4)]
    lanes = L.sector_stream(list(enumerate(planes)))
    closes = []

    # Switch the mode on for the second release only
    def cfg(close):
        closes.append(close)
        value = WINDOW_ON if len(closes) == 2 else 0
        return window_cfg(value), F.Tables(BUILD), 0, 0

    frames, stats = S.run_lanes(lanes, BUILD, F.Tables(BUILD), cfg)
    print(f"union {[r.union for r, _, _ in frames]}")
    assert [released.union for released, _, _ in frames] == [False, True, False, False]
    assert stats["sector"]["union_frames"] == 1 and stats["sector"]["union_misses"] == 0


def test_reset_and_discard_leave_no_kept_frame():
    # A run starts from reset, so its first frame has no union
    frames, stats = run_planes([plane(), plane()], window_cfg(), numbers=[7, 8])
    assert [r.union for r, _, _ in frames] == [False, True]
    assert stats["sector"]["union_misses"] == 1

    # A window that releases nothing forgets the kept frame
    receivers = [S.LaneReceiver(lane, BUILD.hit_beats, 32) for lane in range(P.LANES)]
    aligner = S.Aligner(receivers, BUILD)
    aligner.kept = S.KeptFrame(6, plane(), [R.LANE_OK] * P.LANES)
    for receiver in receivers:
        receiver.held.append(S.Completion(100, False))
    aligner.window = (100, 100, set(range(P.LANES)))
    assert aligner.close(100) is None
    assert aligner.counters["discarded"] == 1 and aligner.kept is None
    print("no union after reset or after a discarded window")


def test_zero_filled_lane_adds_nothing_to_the_union():
    planes = [add_segment(plane(), 1, 40), add_segment(plane(), 1, 80)]
    lanes = L.sector_stream(list(enumerate(planes)))
    lanes[2] = L.bad_crc(lanes[2], 25)
    frames, _ = run_planes(planes, window_cfg(), lanes=lanes)
    released = frames[1][0]
    assert frames[0][0].lane_code[2] == R.LANE_CRC and released.union
    assert not released.hits[2, :, 40].any() and released.hits[3, :, 40].all()
    assert released.lane_code == [R.LANE_OK] * P.LANES
    print("a zero-filled lane of F-1 adds no hits to F's union")


def test_straddling_track_is_found_only_with_a_union():
    wires = (60, 100, 140)
    tables = roads_for([wires])
    early = add_track(plane(), wires, layers=(0, 1, 2))
    late = add_track(plane(), wires, layers=(3, 4, 5))
    off, _ = run_planes([early, late], window_cfg(0), tables)
    on, _ = run_planes([early, late], window_cfg(), tables)
    print(f"tracks off {[len(r.tracks) for _, _, r in off]}, on {[len(r.tracks) for _, _, r in on]}")
    assert [len(r.tracks) for _, _, r in off] == [0, 0]
    assert [len(r.tracks) for _, _, r in on] == [0, 1]
    assert on[1][2].region_count == [1, 1, 1]


# Old segments at the compactor

def test_compactor_keeps_new_segments_first():
    old_wires = [10 + 18 * i for i in range(5)]
    new_wires = [100 + 18 * i for i in range(5)]
    previous = plane()
    for wire in old_wires:
        add_segment(previous, 0, wire)
    current = plane()
    for wire in new_wires:
        add_segment(current, 0, wire)
    cfg = window_cfg()
    frames, _ = run_planes([previous, current], cfg)
    result = frames[1][2]
    kept_wires = [s.wire for s in result.region_lists[0]]
    print(f"kept {kept_wires}, old {result.old_segments[0]}")
    assert kept_wires == old_wires[:3] + new_wires
    assert result.old_segments[0] == [True] * 3 + [False] * 5
    assert result.region_count[0] == 10 and result.region_overflow[0]

    # The rule of one frame keeps the lowest 8
    alone = F.run_frame(frames[1][0].hits, F.Tables(BUILD), cfg)
    assert [s.wire for s in alone.region_lists[0]] == sorted(old_wires + new_wires)[:8]

    # Without a drop the kept list is the plain one and there is no overflow
    frames, _ = run_planes([previous, add_segment(plane(), 0, 100)], cfg)
    result = frames[1][2]
    assert [s.wire for s in result.region_lists[0]] == old_wires + [100]
    assert result.region_count[0] == 6 and not result.region_overflow[0]


@pytest.mark.parametrize("tolerances, delta, old", [
    ((1, 2), (1, 2), True), ((1, 2), (-1, -2), True), ((1, 2), (2, 0), False),
    ((1, 2), (0, 3), False), ((0, 0), (0, 0), True), ((0, 0), (1, 0), False),
    ((3, 3), (-3, 3), True), ((3, 3), (4, -3), False), ((3, 0), (3, 1), False)])
def test_old_segment_tolerances(tolerances, delta, old):
    # F-1's kept list holds one segment, F's union one segment at position 30, p 8
    shift, phi_shift = delta
    previous = F.FrameResult([0] * P.SUPERLAYERS, [[kept(30 - shift, 8 - phi_shift)], [], []],
                             [1, 0, 0], [False] * P.REGIONS)
    cfg = window_cfg(P.window_ctrl(True, *tolerances))
    result = F.run_frame(add_segment(plane(), 0, 60), F.Tables(BUILD), cfg, previous=previous)
    print(f"tolerances {tolerances}, F minus F-1 {delta}: old {result.old_segments[0]}")
    assert result.union and result.old_segments[0] == [old]
    assert [s.wire for s in result.region_lists[0]] == [60]


def test_window_tolerances_at_their_limits():
    window = F.Window(1, 2, [[kept(20, 8)], [], []], marks_of((1, -3, 8), (0, 20, 8)))
    for position, phi, near in ((21, 10, True), (19, 6, True), (22, 8, False),
                                (20, 11, False), (18, 8, False)):
        assert window.old(0, kept(position, phi)) == near
        assert window.seen(0, kept(position, phi)) == near
        assert not window.old(1, kept(position, phi))
    halo = SH.HaloSegment(-3, 9, SH.LOWER, 6)
    assert halo.position == -2 and window.seen(1, halo)
    assert not window.seen(2, halo)
    zero = F.Window(0, 0, [[kept(20, 8)], [], []], [])
    assert zero.old(0, kept(20, 8)) and not zero.old(0, kept(20, 9))
    print("tolerances inclusive, per region, in the extended positions")


# Marks, seen bits, the pick rule and repeats

def test_h1_seen_inner_takes_the_seen_middle():
    inner, old_middle, new_middle, outer = kept(20), kept(47, 6), kept(45, 12), kept(70)
    roads = one_row_roads(inner, [(44, 5, 69, 3)])
    lists = ([inner], [new_middle, old_middle], [outer])
    window = F.Window(1, 2, [[], [], []], marks_of((0, 20, 8), (1, 47, 6), (2, 70, 8)))

    # One frame's rule would report track A again with B's middle segment
    plain = link(lists, roads)
    assert [m.indexes for m in plain.matches] == [(0, 0, 0)]
    linking = link(lists, roads, window)
    print(f"matches {linking.matches}, repeats {[m.indexes for m in linking.repeats]}")
    assert linking.matches == [] and [m.indexes for m in linking.repeats] == [(0, 1, 0)]
    assert set(linking.marks) == set(marks_of((0, 20, 8), (1, 47, 6), (2, 70, 8)))


def test_h1_mirror_unseen_inner_takes_the_unseen_middle():
    inner, old_middle, new_middle, outer = kept(30), kept(45, 6), kept(47, 12), kept(70)
    roads = one_row_roads(inner, [(44, 5, 69, 3)])
    lists = ([inner], [old_middle, new_middle], [outer])
    window = F.Window(1, 2, [[], [], []], marks_of((0, 20, 8), (1, 45, 6), (2, 70, 8)))
    linking = link(lists, roads, window)
    assert [m.indexes for m in linking.matches] == [(0, 1, 0)] and not linking.repeats
    assert linking.matches[0].offsets[2] == 2 * (47 - 30)

    # With only seen candidates the unseen inner takes the lowest
    linking = link(([inner], [old_middle], [outer]), roads, window)
    assert [m.indexes for m in linking.matches] == [(0, 0, 0)] and not linking.repeats
    print("an unseen inner takes the unseen candidate, else the lowest")


def test_seen_inner_without_a_seen_candidate_is_reported():
    inner, middle, outer = kept(20), kept(47, 12), kept(70)
    roads = one_row_roads(inner, [(44, 5, 69, 3)])
    window = F.Window(1, 2, [[], [], []], marks_of((0, 20, 8), (2, 70, 8)))
    linking = link(([inner], [middle], [outer]), roads, window)
    assert len(linking.matches) == 1 and not linking.repeats
    print("a match with one unseen segment is a track")


def test_repeats_take_no_place_under_the_cap():
    inners = [kept(10 + 4 * i) for i in range(6)]
    middles = [kept(60 + 3 * j) for j in range(3)]
    outers = [kept(100)]
    roads = np.zeros((BUILD.positions, BUILD.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    for inner in inners:
        for j, middle in enumerate(middles):
            roads[inner.position, 0, j] = F.encode_road(middle.position, 1, 100, 1, CLASS_ID)

    # The last inner segment is seen together with every candidate, so its 3 matches repeat
    seen = [(0, inners[-1].position, 8), (2, 100, 8)] + [(1, m.position, 8) for m in middles]
    window = F.Window(0, 0, [[], [], []], marks_of(*seen))
    linking = link((inners, middles, outers), roads, window)
    print(f"{len(linking.matches)} tracks, overflow {linking.overflow}, "
          f"{len(linking.repeats)} repeats")
    assert len(linking.matches) == 15 and not linking.overflow
    assert len(linking.repeats) == 3

    # A sixth inner of three more non-repeats fills the cap and overflows it
    inners.insert(0, kept(6))
    for j, middle in enumerate(middles):
        roads[6, 0, j] = F.encode_road(middle.position, 1, 100, 1, CLASS_ID)
    linking = link((inners, middles, outers), roads, window)
    assert len(linking.matches) == 16 and linking.overflow
    assert len(linking.repeats) == 3
    assert [m.indexes[0] for m in linking.matches] == [i for i in range(6) for _ in range(3)][:16]

    # Repeats after the 16th track still mark their segments
    assert F.Mark(0, inners[-1].position, P.PHI_CENTER) in linking.marks


def test_frame_with_tracking_off_marks_nothing():
    wires = (60, 100, 140)
    tables = roads_for([wires])
    planes = [add_track(plane(), wires) for _ in range(2)]
    closes = []

    # Track the second frame only
    def cfg(close):
        closes.append(close)
        return window_cfg(track_on=len(closes) > 1), tables, 0, 0

    frames, _ = S.run_lanes(L.sector_stream(list(enumerate(planes))), BUILD, tables, cfg)
    first, second = (result for _, _, result in frames)
    assert first.tracking_off and first.marks == [] and first.region_count == [1, 1, 1]
    assert second.union and len(second.tracks) == 1 and second.repeats == 0
    print("a frame with tracking off marks nothing, so F reports the track")


def test_cap_dropped_match_marks_nothing():
    inners = [kept(10 + 2 * i) for i in range(9)]
    middle, outer = kept(60), kept(100)
    roads = np.zeros((BUILD.positions, BUILD.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    for inner in inners:
        roads[inner.position, 0, 0] = F.encode_road(60, 1, 100, 1, CLASS_ID)
        roads[inner.position, 0, 1] = F.encode_road(60, 1, 100, 1, CLASS_ID)
    linking = link((inners, [middle], [outer]), roads)
    assert len(linking.matches) == 16 and linking.overflow
    marked = {m.position for m in linking.marks if m.region == 0}
    print(f"inner positions marked {sorted(marked)}")
    assert marked == {s.position for s in inners[:8]}


def test_repeat_marks_extended_positions_of_halo_segments():
    inner, outer = kept(2), kept(40)
    halo = SH.halo_segments(BUILD, (halo_with(SH.LOWER, 1, 5, 1, 6), SH.NO_HALO[1]))
    roads = one_row_roads(inner, [((-4) % 128, 4, 39, 3)])
    linking = F.link_frame(([inner], [], [outer]), roads,
                           np.zeros(roads.shape, dtype=bool), BUILD.wires, halo=halo,
                           mode=F.RELATIVE)
    assert len(linking.matches) == 1 and linking.matches[0].halo == (False, True, False)
    assert F.Mark(1, -3, 6) in linking.marks

    # F sees the halo segment within the tolerances and repeats the match
    window = F.Window(1, 2, [[], [], []], linking.marks)
    again = F.link_frame(([inner], [], [outer]), roads, np.zeros(roads.shape, dtype=bool),
                         BUILD.wires, halo=halo, mode=F.RELATIVE, window=window)
    assert not again.matches and len(again.repeats) == 1
    print("halo segments are marked and seen in the extended positions")


def halo_with(edge, region, j, bit, phi):
    band = (0x20 | bit << 4 | phi) << (SH.FIELD_BITS * SH.field_index(region, j))
    return SH.Halo(True, True, 0, band, edge=edge, lane_ok=SH.ALL_LANES_OK)


def test_track_over_three_frames_is_reported_once():
    wires = (60, 100, 140)
    tables = roads_for([wires])
    planes = [add_track(plane(), wires) for _ in range(3)]
    frames, stats = run_planes(planes, window_cfg(), tables)
    counts = [(len(r.tracks), r.repeats) for _, _, r in frames]
    print(f"(tracks, repeats) per frame {counts}")
    assert counts == [(1, 0), (0, 1), (0, 1)]
    assert [s.track_count for _, s, _ in frames] == [1, 0, 0]
    assert stats["sector"]["repeats"] == 2
    off, _ = run_planes(planes, window_cfg(0), tables)
    assert [len(r.tracks) for _, _, r in off] == [1, 1, 1]

    # After a gap the track is reported again
    frames, _ = run_planes(planes, window_cfg(), tables, numbers=[0, 1, 3])
    assert [len(r.tracks) for _, _, r in frames] == [1, 0, 1]


def test_new_track_near_marked_segments_is_suppressed():
    wires = (60, 100, 140)
    tables = roads_for([wires, (62, 102, 142)])
    planes = [add_track(plane(), wires), add_track(plane(), (62, 102, 142))]
    frames, _ = run_planes(planes, window_cfg(P.window_ctrl(True, 1, 2)), tables)
    assert [len(r.tracks) for _, _, r in frames] == [1, 0]
    assert frames[1][2].repeats >= 1
    print("the documented cost: a new track within the tolerances is a repeat")


# Counters, spy and share packets

def test_counters_in_the_register_replay():
    wires = (60, 100, 140)
    tables = roads_for([wires])
    planes = [add_track(plane(), wires) for _ in range(4)]
    frames, stats = run_planes(planes, window_cfg(), tables, numbers=[0, 1, 2, 9])
    state = RP.expected_registers(frames, stats, build=BUILD)
    counters, _ = state.counters()
    print({name: counters[name] for name in ("union_frames", "union_misses", "repeats")})
    assert (counters["union_frames"], counters["union_misses"], counters["repeats"]) == (2, 2, 2)
    events = [(cycle, name) for cycle, _, name in stats["events"]
              if name in ("union_frames", "union_misses")]
    assert [cycle for cycle, _ in events] == [r.release + S.UNION_COUNT_DELAY for r, _, _ in frames]


def test_spy_captures_the_union():
    planes = [add_segment(plane(), 0, 40), add_segment(plane(), 2, 90)]
    frames, _ = run_planes(planes, window_cfg())
    released, status, result = frames[1]
    capture = SP.capture(released, status, result)
    union = planes[0] | planes[1]
    assert capture.hit_beats == [L.plane_to_beats(union[lane]) for lane in range(P.LANES)]
    assert capture.status[1] >> 63 == 1
    print("spy raw rows hold the union and status beat 1 bit 63")


def test_lane_ok_bits_of_a_union():
    planes = [add_segment(plane(), 2, 60) for _ in range(3)]
    lanes = L.sector_stream(list(enumerate(planes)))
    lanes[4] = L.bad_crc(lanes[4], 25)
    cfg = window_cfg(share_ctrl=SH.SEND_EN)
    frames, _ = run_planes(planes, cfg, lanes=lanes)
    ok = [SH.parse_packet(r.packets[SH.UPPER])[2] for r, _, _ in frames]
    print(f"lane-OK bits {[f'{bits:04b}' for bits in ok]}")
    assert frames[0][0].lane_code[4] == R.LANE_CRC and frames[1][0].union
    assert ok == [0b1011, 0b1011, 0b1111]

    # Without a union the bits are F's own
    frames, _ = run_planes(planes, dict(cfg, window_ctrl=0), lanes=lanes)
    ok = [SH.parse_packet(r.packets[SH.LOWER])[2] for r, _, _ in frames]
    assert ok == [0b1011, 0b1111, 0b1111]


# Random frames

@pytest.fixture(scope="module")
def random_tables():
    roads, coefs, _ = TB.generate(BUILD, 800, 17)
    return F.Tables(BUILD, roads=roads, coefs=coefs)


def random_planes(count, seed):
    """Frames whose tracks carry on into the next frame with some of their layers."""
    rng = np.random.default_rng(seed)
    planes, carried = [], plane()
    for _ in range(count):
        hits, _ = T.generate_frame(rng, BUILD, 4, occupancy=0.002)
        planes.append(hits | carried)
        keep = rng.random((P.SUPERLAYERS, P.LAYERS, 1)) < 0.5
        carried = hits & keep
    return planes


def test_random_frames_keep_the_rules(random_tables):
    planes = random_planes(16, 23)
    cfg = window_cfg()
    frames, stats = run_planes(planes, cfg, random_tables)
    previous = None
    for released, status, result in frames:
        assert released.union == (previous is not None) == result.union
        window = F.union_window(previous, cfg) if previous is not None else None
        for region, kept_list in enumerate(result.region_lists):
            wires = [s.wire for s in kept_list]
            found = int(result.cells.valid[region].sum())
            assert wires == sorted(wires)
            assert result.region_count[region] == min(found, 15)
            assert result.region_overflow[region] == (found > P.SEG_CAP)
            if window is None:
                assert wires == list(np.flatnonzero(result.cells.valid[region])[:P.SEG_CAP])
                continue
            new_found = sum(1 for w in np.flatnonzero(result.cells.valid[region])
                            if not window.old(region, F.RegionSegment(int(w), int(
                                result.cells.phi[region][w]), 0, 0, 0, 0, 0)))
            new_kept = result.old_segments[region].count(False)
            assert new_kept == min(new_found, P.SEG_CAP)
        assert len(result.tracks) <= P.TRACK_CAP
        assert status.track_count == len(result.tracks)
        for match in result.repeat_matches:
            assert window is not None and not any(match.halo)
            inner = result.region_lists[0][match.indexes[0]]
            middle = result.region_lists[1][match.indexes[1]]
            outer = result.region_lists[2][match.indexes[2]]
            assert all(window.seen(r, s) for r, s in enumerate((inner, middle, outer)))
        previous = result
    repeats = sum(r.repeats for _, _, r in frames)
    tracks = sum(len(r.tracks) for _, _, r in frames)
    print(f"{len(frames)} frames, {tracks} tracks, {repeats} repeats, "
          f"{sum(any(r.region_overflow) for _, _, r in frames)} with a region overflow")
    assert repeats > 0 and stats["sector"]["repeats"] == repeats

    # Mode off gives the records of a run without the register
    off, _ = run_planes(planes, window_cfg(0), random_tables)
    plain, _ = run_planes(planes, dict(P.default_config(), track_on=True), random_tables)
    assert [(s.pack(), [R.pack_track(t) for t in r.tracks]) for _, s, r in off] == \
        [(s.pack(), [R.pack_track(t) for t in r.tracks]) for _, s, r in plain]
    assert not any(s.union_formed for _, s, _ in off)
