# Record formatter unit tests
"""Frame packets of the record formatter against the output record layouts.

Every unit strobe is driven as the units at the top give it: one cycle high, with its control word
and flags held until the unit's next strobe. The halo is held the same way, as the receive ports
hold it. The refinement unit's tracks and done follow the fitter's by POLAR_DELAY cycles, with
changed polar codes, saturation bits and double-bit error tracks, and the matching's done and result
follow the refinement's done by CALO_DELAY cycles. Packets are checked beat by beat against the cycle
that the output latency gives.
"""

import os
from dataclasses import dataclass, field
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fsymodel import params as P
from fsymodel import records as R
from fsymodel.stream import LATENCY

import pkg_layout
import unit_schedule

TOPLEVEL = "fsy_record_fmt"
BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
PACKAGE = pkg_layout.load(BUILD.name)
CLOCK_NS = 2
TIME_MASK = 0xFFFF
SLOTS = 8

# Start the cycle counter close to its wrap, so that some frames straddle it
NOW_START = 0xFF00

# Unit strobes after the release
RELEASE_TO_SEG = unit_schedule.suppressors_done(BUILD)
RELEASE_TO_COMPACT = unit_schedule.compactor_done(BUILD)
RELEASE_TO_HALO = unit_schedule.halo(BUILD)
LATE_FIT_DELAY = 30
POLAR_DELAY = PACKAGE["POLAR_DELAY"]
CALO_DELAY = PACKAGE["CALO_DELAY"]

# Causes of absent clusters, and their place in the summary
CALO_NONE, CALO_MISSING, CALO_BAD = 0, 1, 2
SUMMARY_CALO = 17

# Cluster state of the planned frames, in order
CALO_PLAN = ["present", "present", "present", "missing", "off", "bad", "present", "present", "off",
             "present"]

# Halo states of one edge: receive enable, present, complete, cause
HALO_STATES = {
    "off": (False, False, False, 0),
    "complete": (True, True, True, 0),
    "degraded": (True, True, False, 3),
    "bad": (True, False, False, 2),
    "missing": (True, False, False, 1),
}

# Field places of the packed ports
CTL_W = PACKAGE.width("frame_ctl_t")
HALO_W = PACKAGE.width("halo_t")
HALO_PAIR_W = PACKAGE.width("halo_pair_t")
BAND_BITS = PACKAGE["BAND_BITS"]
UNION_BIT = 63
BEAT_LAST = 68
BEAT_USER = 64
POLAR_ON_BIT = (PACKAGE.layout("frame_ctl_t").field("cfg").low
                + PACKAGE.layout("cfg_t").field("polar_on").low)


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def pack(fields):
    """Pack (value, width) pairs, least significant first."""
    word, low = 0, 0
    for value, width in fields:
        word |= (int(value) & ((1 << width) - 1)) << low
        low += width
    return word


@dataclass
class Frame:
    number: int
    halos: tuple
    fit: str
    tracks: int = 0
    wait: int = 0
    track_on: bool = True
    union: bool = False
    two_frame: bool = False
    restart: bool = False
    gap: tuple = None
    link_overflow: bool = False
    road_sec: bool = False
    road_ded: bool = False
    coef_sec: bool = False
    lane_code: list = field(default_factory=lambda: [R.LANE_OK] * P.LANES)
    lane_seq: list = field(default_factory=lambda: [False] * P.LANES)
    polar_on: bool = False
    polar_sec: bool = False
    slot: int = 0
    table_bank: int = 0
    mask_bank: int = 0
    sl_count: list = None
    region_count: list = None
    region_overflow: list = None
    track_list: list = None
    refined_list: list = None
    bands: tuple = (0, 0)
    calo_on: bool = False
    calo_cause: int = CALO_NONE
    calo_count: int = 0
    calo_matches: list = None
    anchor: int = 0
    release: int = 0

    @property
    def coef_ded(self):
        return any(track.coef_error for track in self.track_list)

    @property
    def polar_ded(self):
        return any(refined.coef_error and not fitted.coef_error
                   for fitted, refined in zip(self.track_list, self.refined_list))

    @property
    def compact(self):
        return self.release + RELEASE_TO_COMPACT

    @property
    def halo_cycle(self):
        return self.release + RELEASE_TO_HALO

    @property
    def link_cycle(self):
        return self.compact + 1 if self.fit == "next" else self.halo_cycle + 4

    @property
    def track_cycles(self):
        start = self.link_cycle + 1
        return [start + index for index in range(self.tracks)]

    @property
    def fit_cycle(self):
        return self.halo_cycle + 1 if self.fit == "next" else self.halo_cycle + LATE_FIT_DELAY

    @property
    def polar_cycle(self):
        return self.fit_cycle + POLAR_DELAY

    @property
    def calo_cycle(self):
        return self.polar_cycle + CALO_DELAY

    @property
    def calo_present(self):
        return self.calo_on and self.calo_cause == CALO_NONE

    @property
    def beats(self):
        return R.packet_beats(self.tracks if self.track_on else 0)

    @property
    def entry(self):
        """Cycle of the status beat 0 on beat_o, three cycles before the port would want it."""
        return self.anchor + LATENCY - self.beats - 2

    @property
    def trailer_entry(self):
        return self.entry + self.beats - 1


def random_track(rng, coef_error=False):
    if coef_error:
        codes = (0, 0, 0)
        saturated = False
    else:
        codes = tuple(int(c) for c in rng.integers(0, 1 << 16, 3))
        saturated = bool(rng.integers(2))
    return SimpleNamespace(
        momentum=codes[0], polar=codes[1], azimuth=codes[2],
        road_address=int(rng.integers(0, 1 << 13)), saturated=saturated, coef_error=coef_error,
        refined=bool(rng.integers(2)))


def refined_track(rng, track, ded=False):
    """The track as the refinement unit gives it: another polar code, or a double-bit error."""
    if track.coef_error:
        return track
    if ded:
        return SimpleNamespace(**dict(vars(track), momentum=0, polar=0, azimuth=0, saturated=False,
                                      coef_error=True))
    saturated = track.saturated or bool(rng.random() < 0.25)
    return SimpleNamespace(**dict(vars(track), polar=int(rng.integers(0, 1 << 16)),
                                  saturated=saturated))


def random_band(rng):
    """A band vector whose fields without a segment are zero."""
    band = 0
    for place in range(BAND_BITS // 6):
        if rng.random() < 0.3:
            band |= (0x20 | int(rng.integers(0, 32))) << (6 * place)
    return band


def plan_frames(rng, invert_union=False):
    """The frames, in release order, with anchors and releases placed.

    Frames from the restart on run in two-frame mode, and those that follow their previous
    frame's number have the union formed. With invert_union every frame runs in two-frame mode
    and the union flag of each frame is the opposite.
    """
    calo_rng = np.random.default_rng(157)
    frames = [
        Frame(0x0001_2340, ("complete", "complete"), "next", tracks=3,
              lane_code=[0, 0, 1, 0, 7, 0], lane_seq=[False, True] + [False] * 4),
        Frame(0x0001_2344, ("degraded", "missing"), "late", tracks=16, wait=12,
              gap=(0x0001_2341, 0x0001_2343), link_overflow=True, road_sec=True, road_ded=True,
              coef_sec=True, table_bank=1, polar_on=True, polar_sec=True),
        Frame(0x0000_0007, ("complete", "off"), "next", track_on=False, restart=True, mask_bank=1,
              lane_code=[3, 0, 0, 4, 0, 6], polar_on=True),
        Frame(0x0000_0008, ("bad", "complete"), "next", tracks=1, wait=32, table_bank=1,
              mask_bank=1),
        Frame(0x0000_0009, ("complete", "complete"), "late", tracks=5, lane_code=[2, 5, 0, 0, 0, 0],
              polar_on=True),
        Frame(0x0000_000C, ("missing", "degraded"), "next", tracks=12, wait=6,
              gap=(0x0000_000A, 0x0000_000B), road_sec=True),
        Frame(0x0000_000D, ("off", "off"), "late", tracks=0, lane_seq=[True] * 6, polar_on=True),
        Frame(0x0000_000E, ("complete", "bad"), "next", tracks=8, wait=20, polar_on=True),
        Frame(0x0000_000F, ("missing", "missing"), "next", tracks=2),
        Frame(0x0000_0010, ("complete", "complete"), "late", tracks=16, wait=3, mask_bank=1,
              polar_on=True, polar_sec=True),
    ]

    # Form the union where a frame follows the one before in two-frame mode
    two_frame = False
    for previous, frame in zip([None] + frames, frames):
        two_frame = two_frame or frame.restart
        follows = previous is not None and frame.number == previous.number + 1
        frame.two_frame = two_frame or invert_union
        frame.union = (two_frame and follows and not frame.restart) != invert_union

    # Give each frame its counts, tracks and bands
    for index, frame in enumerate(frames):
        frame.slot = index % SLOTS
        frame.sl_count = [int(c) for c in rng.integers(0, 128, P.SUPERLAYERS)]
        frame.region_count = [int(c) for c in rng.integers(0, 16, P.REGIONS)]
        frame.region_overflow = [count > 8 for count in frame.region_count]
        coef_error = [False] * frame.tracks
        if frame.tracks > 4 and index % 2:
            coef_error[2] = True
        frame.track_list = [random_track(rng, error) for error in coef_error]
        ded = [frame.polar_on and index == frame.tracks - 1 and frame.number & 2
               for index in range(frame.tracks)]
        frame.refined_list = [refined_track(rng, track, error) if frame.polar_on else track
                              for track, error in zip(frame.track_list, ded)]
        frame.bands = tuple(random_band(rng) if HALO_STATES[state][1] else 0 for state in frame.halos)
        plan_clusters(calo_rng, frame, index)

    # Place anchors and releases so that every unit port strobes in release order
    anchor = 40
    previous = None
    for frame in frames:
        frame.anchor = anchor
        frame.release = anchor + unit_schedule.RELEASE_LAG + frame.wait
        while previous is not None and (frame.release < previous.release + 24
                                        or frame.anchor < previous.anchor + 32
                                        or frame.link_cycle <= previous.fit_cycle):
            frame.anchor += 1
            frame.release += 1
        launch = frame.entry - (1 if frame.gap else 0)
        total = frame.beats + (1 if frame.gap else 0)
        assert frame.fit_cycle < launch - 1, f"frame {frame.number:#x} is fitted too late"
        assert frame.calo_cycle + 2 - total <= launch, \
            f"frame {frame.number:#x} is matched too late for its launch"
        previous = frame
        anchor = frame.anchor
    return frames


def plan_clusters(rng, frame, index):
    """Give the frame the matching's result: on or off, its cluster state and the tracks' matches.

    Most frames have clusters present, the frame with tracking off among them, and the others have
    the matching off or their clusters missing or bad. Absent clusters and the matching off give no
    match, and a track with a coefficient error is never matched.
    """
    state = CALO_PLAN[index % len(CALO_PLAN)]
    frame.calo_on = state != "off"
    frame.calo_cause = {"missing": CALO_MISSING, "bad": CALO_BAD}.get(state, CALO_NONE)
    frame.calo_count = int(rng.integers(0, 17)) if frame.calo_on else 0
    frame.calo_matches = []
    for track in frame.refined_list:
        matched = frame.calo_present and not track.coef_error and rng.random() < 0.6
        frame.calo_matches.append(int(rng.integers(0, 16)) if matched else None)


def calo_word(frame):
    """The matching's result as the matching unit gives it, zero with the matching off."""
    if not frame.calo_on:
        return 0
    matches = frame.calo_matches + [None] * (P.TRACK_CAP - len(frame.calo_matches))
    return PACKAGE.pack("calo_result_t", {
        "enable": 1, "present": int(frame.calo_present), "cause": frame.calo_cause,
        "count": frame.calo_count,
        "matched": sum(1 << t for t, match in enumerate(matches) if match is not None),
        "index": [match or 0 for match in matches]})


def ctl_word(frame, union=None):
    """Frame control of a unit strobe; the aligner's release carries the union flag clear."""
    receive = sum(int(HALO_STATES[state][0]) << edge for edge, state in enumerate(frame.halos))
    cfg = P.default_config()
    cfg["share_ctrl"] = receive << 1
    cfg["track_on"] = frame.track_on
    if frame.two_frame:
        cfg["window_ctrl"] = P.window_ctrl()
    cfg["polar_on"] = frame.polar_on
    word = pkg_layout.frame_ctl(PACKAGE, cfg, frame.slot, frame.mask_bank, frame.table_bank,
                                union_formed=frame.union if union is None else union)
    return word | int(frame.polar_on) << POLAR_ON_BIT


def info_word(frame):
    gap_first, gap_last = frame.gap or (0, 0)
    stamp = (NOW_START + frame.anchor + 1) & TIME_MASK
    return pack([(stamp, 16), (gap_last, 32), (gap_first, 32), (frame.gap is not None, 1),
                 (frame.restart, 1)]
                + [(bit, 1) for bit in frame.lane_seq] + [(code, 3) for code in frame.lane_code]
                + [(frame.number, 32)])


def halo_word(frame):
    word = 0
    for edge, state in enumerate(frame.halos):
        _, present, complete, cause = HALO_STATES[state]
        edge_word = pack([(frame.bands[edge], BAND_BITS), (cause, 2), (complete, 1), (present, 1)])
        word |= edge_word << (HALO_W * edge)
    return word


def track_word(track):
    return pack([(track.momentum, 16), (track.polar, 16), (track.azimuth, 16),
                 (track.road_address, 13), (track.saturated, 1), (track.coef_error, 1),
                 (track.refined, 1)])


def expected_status(frame):
    tracking = frame.track_on
    return R.Status(
        frame=frame.number, lane_code=frame.lane_code, lane_seq=frame.lane_seq,
        region_overflow=frame.region_overflow, track_overflow=tracking and frame.link_overflow,
        road_ded=tracking and frame.road_ded, coef_ded=tracking and frame.coef_ded,
        tracking_off=not tracking, restart=frame.restart, sl_count=frame.sl_count,
        region_count=frame.region_count, track_count=frame.tracks if tracking else 0,
        table_bank=frame.table_bank, mask_bank=frame.mask_bank,
        halo_complete=[HALO_STATES[state][2] for state in frame.halos], union_formed=frame.union)


def expected_summary(frame):
    lane_error = any(code not in (R.LANE_OK, R.LANE_ABSENT) for code in frame.lane_code)
    tracking = frame.track_on
    bits = [lane_error, frame.gap is not None, frame.restart, any(frame.lane_seq),
            any(frame.region_overflow), tracking and frame.link_overflow, tracking and frame.road_sec,
            tracking and frame.road_ded, tracking and frame.coef_sec, tracking and frame.coef_ded,
            False]
    word = sum(int(bool(bit)) << place for place, bit in enumerate(bits))
    for edge, state in enumerate(frame.halos):
        word |= HALO_STATES[state][3] << (11 + 2 * edge)
    word |= int(tracking and frame.polar_sec) << 15 | int(tracking and frame.polar_ded) << 16
    word |= (frame.calo_cause if frame.calo_on else 0) << SUMMARY_CALO
    return word


def expected_matches(frame):
    """Each track's matched cluster index or None, and no track with tracking off."""
    if not frame.track_on:
        return []
    return frame.calo_matches


def expected_trailer(frame):
    matches = expected_matches(frame)
    return R.Trailer(frame.polar_on, frame.track_on and frame.polar_ded, frame.calo_on,
                     frame.calo_present, frame.calo_cause, frame.calo_count,
                     sum(1 << t for t, match in enumerate(matches) if match is not None))


def expected_beats(frame):
    """Return {cycle: (data, user, last)} of the frame's gap record and packet on beat_o."""
    beats = {}
    if frame.gap:
        gap = R.gap_packet(R.KIND_GAP_INPUT, *frame.gap)[0]
        beats[frame.entry - 1] = (gap.data, gap.user, gap.last)
    tracks = frame.refined_list if frame.track_on else []
    packet = R.frame_packet(expected_status(frame), tracks, expected_trailer(frame),
                            R.match_beat(expected_matches(frame)))
    for offset, beat in enumerate(packet):
        beats[frame.entry + offset] = (beat.data, beat.user, beat.last)
    return beats


def schedule(frames):
    """Return {cycle: [(port, value)]} with every strobe of the frames."""
    events = {}

    def put(cycle, port, value):
        ports = [name for name, _ in events.setdefault(cycle, [])]
        assert port not in ports, f"two {port} strobes in cycle {cycle}"
        events[cycle].append((port, value))

    for frame in frames:
        ctl = ctl_word(frame)
        link_flags = pack([(frame.tracks, 5), (frame.link_overflow, 1), (frame.road_sec, 1),
                           (frame.road_ded, 1)]) if frame.track_on else 0
        fit_flags = pack([(frame.coef_sec, 1), (frame.coef_ded, 1)]) if frame.track_on else 0
        polar_flags = PACKAGE.pack("polar_flags_t", {
            "polar_sec": int(frame.track_on and frame.polar_sec),
            "polar_ded": int(frame.track_on and frame.polar_ded)})
        put(frame.release, "release", (ctl_word(frame, union=False), info_word(frame)))
        put(frame.release + RELEASE_TO_SEG, "seg",
            (ctl, pack([(count, 7) for count in frame.sl_count])))
        put(frame.compact, "region",
            (ctl, pack([(count, 4) for count in frame.region_count]
                       + [(flag, 1) for flag in frame.region_overflow])))
        put(frame.halo_cycle, "halo", (ctl, halo_word(frame)))
        put(frame.link_cycle, "link", (ctl, link_flags))
        tracks = frame.track_list if frame.track_on else []
        for index, (cycle, track) in enumerate(zip(frame.track_cycles, tracks)):
            put(cycle, "track", (ctl, index, track_word(track)))
        refined = frame.refined_list if frame.track_on else []
        for index, (cycle, track) in enumerate(zip(frame.track_cycles, refined)):
            put(cycle + POLAR_DELAY, "polar_track", (ctl, index, track_word(track)))
        put(frame.fit_cycle, "fit", (ctl, fit_flags))
        put(frame.polar_cycle, "polar", (ctl, polar_flags))
        put(frame.calo_cycle, "calo", (ctl, calo_word(frame)))
    return events


class Bench:
    def __init__(self, dut, scramble=None):
        self.dut = dut
        self.scramble = scramble
        self.cycle = 0
        self.beats = {}
        self.summaries = []
        self.late = []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.now_i.value = NOW_START
        for name in ("release_i", "ctl_i", "info_i", "seg_done_i", "seg_ctl_i", "seg_count_i",
                     "region_done_i", "region_ctl_i", "region_flags_i", "halo_valid_i", "halo_ctl_i",
                     "halo_i", "link_done_i", "link_ctl_i", "link_flags_i", "track_valid_i",
                     "track_index_i", "track_i", "track_ctl_i", "fit_done_i", "fit_ctl_i",
                     "fit_flags_i", "polar_track_valid_i", "polar_track_index_i", "polar_track_i",
                     "polar_track_ctl_i", "polar_done_i", "polar_ctl_i", "polar_flags_i",
                     "calo_done_i", "calo_ctl_i", "calo_result_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def sample(self):
        """Record the outputs of the current cycle."""
        dut = self.dut
        if read(dut.beat_valid_o):
            word = read(dut.beat_o)
            self.beats[self.cycle] = (word & ((1 << 64) - 1), word >> BEAT_USER & 0xF,
                                      bool(word >> BEAT_LAST & 1))
        if read(dut.summary_valid_o):
            status = read(dut.status_o)
            self.summaries.append((self.cycle, read(dut.summary_frame_o), read(dut.summary_slot_o),
                                   read(dut.summary_o), status & ((1 << 64) - 1), status >> 64))
        if read(dut.late_o):
            self.late.append(self.cycle)

    def drive(self, events):
        """Drive the strobes of the current cycle; controls and flags hold between strobes."""
        dut = self.dut
        dut.now_i.value = (NOW_START + self.cycle) & TIME_MASK
        strobes = {"release": dut.release_i, "seg": dut.seg_done_i, "region": dut.region_done_i,
                   "halo": dut.halo_valid_i, "link": dut.link_done_i, "track": dut.track_valid_i,
                   "fit": dut.fit_done_i, "polar_track": dut.polar_track_valid_i,
                   "polar": dut.polar_done_i, "calo": dut.calo_done_i}
        given = dict(events.get(self.cycle, []))
        for port, signal in strobes.items():
            signal.value = int(port in given)
        if "release" in given:
            dut.ctl_i.value, dut.info_i.value = given["release"]
        if "seg" in given:
            dut.seg_ctl_i.value, dut.seg_count_i.value = given["seg"]
        if "region" in given:
            dut.region_ctl_i.value, dut.region_flags_i.value = given["region"]
        if "halo" in given:
            dut.halo_ctl_i.value, dut.halo_i.value = given["halo"]
        elif self.scramble is not None:
            dut.halo_ctl_i.value = int(self.scramble.integers(0, 1 << CTL_W, dtype=np.uint64))
            dut.halo_i.value = int.from_bytes(self.scramble.bytes(HALO_PAIR_W // 8), "little")
        if "link" in given:
            dut.link_ctl_i.value, dut.link_flags_i.value = given["link"]
        if "track" in given:
            dut.track_ctl_i.value, dut.track_index_i.value, dut.track_i.value = given["track"]
        if "fit" in given:
            dut.fit_ctl_i.value, dut.fit_flags_i.value = given["fit"]
        if "polar_track" in given:
            dut.polar_track_ctl_i.value, dut.polar_track_index_i.value, dut.polar_track_i.value = \
                given["polar_track"]
        if "polar" in given:
            dut.polar_ctl_i.value, dut.polar_flags_i.value = given["polar"]
        if "calo" in given:
            dut.calo_ctl_i.value, dut.calo_result_i.value = given["calo"]

    async def run(self, events, cycles):
        for _ in range(cycles):
            self.sample()
            self.drive(events)
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1


def describe(cycle, beat):
    data, user, last = beat
    return f"cycle {cycle}: data {data:#018x} user {user} last {int(last)}"


def compare_packets(log, frames, seen):
    """Return the mismatches between the beats seen and those of the frames."""
    errors = []
    wanted = {}
    for frame in frames:
        wanted.update(expected_beats(frame))
    for cycle in sorted(set(wanted) | set(seen)):
        want, got = wanted.get(cycle), seen.get(cycle)
        if want == got:
            continue
        if want is None:
            errors.append(f"unexpected beat, {describe(cycle, got)}")
        elif got is None:
            errors.append(f"no beat, expected {describe(cycle, want)}")
        else:
            errors.append(f"{describe(cycle, got)}, expected {describe(cycle, want)}")
    for frame in frames:
        status0, status1 = (seen.get(frame.entry + k, (None,))[0] for k in range(2))
        if status0 is None or status1 is None:
            continue
        got = R.Status.unpack(status0, status1)
        want = expected_status(frame)
        fields = [name for name in vars(want) if getattr(got, name) != getattr(want, name)]
        if fields:
            errors.append(f"frame {frame.number:#x} slot {frame.slot}: status fields {', '.join(fields)} "
                          f"are {[getattr(got, name) for name in fields]}, expected "
                          f"{[getattr(want, name) for name in fields]}")
        else:
            log.info(f"frame {frame.number:#x} slot {frame.slot} fit {frame.fit}: packet of "
                     f"{frame.beats} beats at cycle {frame.entry}, halo {'/'.join(frame.halos)}")
    return errors


def compare_summaries(frames, summaries):
    errors = []
    if len(summaries) != len(frames):
        errors.append(f"{len(summaries)} summaries for {len(frames)} frames")
    for frame, (cycle, number, slot, summary, status0, status1) in zip(frames, summaries):
        beat0, beat1 = expected_status(frame).pack()
        want = (frame.number, frame.slot, expected_summary(frame), beat0, beat1)
        got = (number, slot, summary, status0, status1)
        if cycle != frame.trailer_entry:
            errors.append(f"summary of frame {number:#x} in cycle {cycle}, its trailer enters in "
                          f"cycle {frame.trailer_entry}")
        if got != want:
            errors.append(f"cycle {cycle}: summary of frame {number:#x} slot {slot} is {summary:#07x} "
                          f"with status {status0:#018x} {status1:#018x}, expected frame "
                          f"{want[0]:#x} slot {want[1]} summary {want[2]:#07x} status {beat0:#018x} "
                          f"{beat1:#018x}")
    return errors


def compare_union(log, frames, seen, summaries):
    """Return the frames whose status beat 1 bit 63 differs from their union flag."""
    errors = []
    for frame, summary in zip(frames, summaries):
        beat = seen.get(frame.entry + 1, (0,))[0]
        bits = (beat >> UNION_BIT & 1, summary[5] >> UNION_BIT & 1)
        if bits != (int(frame.union),) * 2:
            errors.append(f"frame {frame.number:#x} slot {frame.slot}: union flag {int(frame.union)}, "
                          f"status beat 1 bit 63 is {bits[0]} on beat_o and {bits[1]} on status_o")
    unions = sum(frame.union for frame in frames)
    log.info(f"union flag set on {unions} frames and clear on {len(frames) - unions}, "
             f"{len(frames) - len(errors)} with bit 63 as expected")
    return errors


async def check_frames(dut, scramble=None, invert_union=False):
    rng = np.random.default_rng(53)
    frames = plan_frames(rng, invert_union)
    events = schedule(frames)
    last_cycle = max(max(expected_beats(frame)) for frame in frames)
    dut._log.info(f"{BUILD.name} build, {len(frames)} frames, "
                  f"{sum(frame.fit == 'next' for frame in frames)} with the fitter done right after "
                  f"the halo, last beat due at cycle {last_cycle}")

    bench = Bench(dut, scramble)
    await bench.reset()
    await bench.run(events, last_cycle + 40)
    dut._log.info(f"{len(bench.beats)} beats and {len(bench.summaries)} summaries seen")

    errors = compare_packets(dut._log, frames, bench.beats)
    errors += compare_summaries(frames, bench.summaries)
    errors += compare_union(dut._log, frames, bench.beats, bench.summaries)
    if bench.late:
        errors.append(f"late_o in cycles {bench.late}")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


@cocotb.test()
async def test_halo_then_fit_next_cycle(dut):
    """Halo complete bits and causes reach the packet when the fitter is done right after the halo.

    Frames alternate between a fitter done in the cycle after the halo strobe and one many cycles
    later, across every halo state, tracking off, input-loss gap records, track overflow, error
    flags and two-frame mode with and without the union, with the cycle counter wrapping and two
    slots reused. Some frames have the polar-angle refinement on, with changed polar codes, new
    saturation bits, one track with a double-bit table error and the corrected-error flag. The
    matching is on with clusters present, missing or bad, or off, with random matches. Every beat
    on beat_o must be the one the record layouts give, match beat and trailer included, in the
    cycle the latency gives, each summary must come with its frame's trailer, and no frame may be
    late.
    """
    await check_frames(dut)


@cocotb.test()
async def test_halo_sampled_at_strobe(dut):
    """The halo ports count only in the cycle of the halo strobe.

    The same frames as above, with random halo control and halo words in every cycle without a
    strobe, must give the same packets and summaries.
    """
    await check_frames(dut, np.random.default_rng(530))


@cocotb.test()
async def test_union_flag_in_status(dut):
    """Status beat 1 bit 63 follows the union flag of the suppressors' control.

    The same frames as above, all in two-frame mode, with the union flag of every frame inverted,
    so that each frame gives bit 63 both set and clear across the tests. The release control
    carries the flag clear, as the aligner gives it.
    """
    await check_frames(dut, invert_union=True)
