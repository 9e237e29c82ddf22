"""Cycle-stamped model of the lane receivers, aligner and record stream."""

from collections import deque
from dataclasses import dataclass

import numpy as np

from . import calo as CA
from . import frame as F
from . import lanes as LN
from . import params as P
from . import records as R
from . import share as SH

HUNT, RECEIVE, IDLE = "hunt", "receive", "idle"
SKEW_WINDOW = 8
RELEASE_FLOOR = 24
# A queued window is handed over this many cycles after the previous window
# left the decision, at its release or, when it released nothing, at its
# hand-over
HANDOVER_DELAY = 5
CADENCE_MIN = 26
# UNION_FRAMES and UNION_MISSES count a frame this many edges after its release
UNION_COUNT_DELAY = 11
LATENCY = 157
RELEASE_RESERVE = 40
FIFO_FRAMES = 64
GAP_PLACES = 128
# Beats of the FIFO store: 64 packets of the largest size besides the gap places
FIFO_BEATS = FIFO_FRAMES * R.MAX_PACKET_BEATS + GAP_PLACES
GAP_QUEUE = 4
# Cycles between a packet entering the output FIFO and its first beat
ENTRY_LEAD = 3
LANE_COUNTERS = ("crc", "timeout", "sequence", "cadence", "overrun", "late",
                 "skewed", "misaligned")


@dataclass
class Completion:
    cycle: int
    good: bool
    frame: int = 0
    beats: list = None
    seq_error: bool = False
    entries: list = None


class LaneReceiver:
    """One lane's HUNT / RECEIVE / IDLE machine."""

    def __init__(self, lane, hit_beats, timeout, time_en=None):
        self.lane = lane
        self.hit_beats = hit_beats
        self.timeout = timeout
        self.time_en = time_en or (lambda cycle: False)
        self.state = HUNT
        self.beats = []
        self.time_beats = 0
        self.last_beat = None
        self.held = deque()
        self.queued_until = None
        self.pending = None
        self.late_discard = False
        self.previous_good = None
        self.previous_trailer = None
        self.counters = dict.fromkeys(LANE_COUNTERS, 0)
        self.events = []

    def count(self, name, cycle):
        """Count a lane event and stamp it with its cycle."""
        self.counters[name] += 1
        self.events.append((cycle, self.lane, name))

    @property
    def locked(self):
        return self.state in (RECEIVE, IDLE)

    def hunt(self, code=None):
        self.state = HUNT
        self.beats = []
        self.late_discard = False
        if code is not None:
            self.pending = code

    def good_header(self, beat, cycle):
        """T of a good header under the cycle's TIME_EN, or None."""
        marker, lane_id, flags, _ = LN.parse_header(beat)
        if marker != LN.HEADER_MARKER or lane_id != self.lane:
            return None
        if not self.time_en(cycle):
            return 0
        return LN.flags_time_beats(flags)

    def step(self, cycle, beat):
        """Apply one cycle: a beat (or None), then the time-out check."""
        if beat is not None:
            self.last_beat = cycle
            self.accept(cycle, beat)
        elif self.locked and cycle - self.last_beat >= self.timeout:
            if self.state == RECEIVE:
                self.count("timeout", cycle)
                self.hunt(R.LANE_TIMEOUT)
            else:
                self.hunt()

    def accept(self, cycle, beat):
        if self.state == RECEIVE:
            self.beats.append(beat)
            if len(self.beats) == self.hit_beats + self.time_beats + 2:
                self.complete(cycle)
            return
        time_beats = self.good_header(beat, cycle)
        if time_beats is not None:
            if self.waiting(cycle) == 2:
                self.count("overrun", cycle)
                self.hunt(R.LANE_OVERRUN)
            else:
                self.state = RECEIVE
                self.time_beats = time_beats
                self.beats = [beat]
        elif self.state == IDLE:
            self.count("crc", cycle)
            self.hunt(R.LANE_CRC)

    def waiting(self, cycle):
        """Completions not yet taken, a queued window's one included until its hand-over."""
        queued = self.queued_until is not None and cycle <= self.queued_until
        return len(self.held) + int(queued)

    def complete(self, cycle):
        header, trailer = self.beats[0], self.beats[-1]
        hits = self.beats[1:1 + self.hit_beats]
        times = self.beats[1 + self.hit_beats:-1]
        good = (trailer >> 48 == LN.TRAILER_MARKER
                and (trailer >> 40) & 0xFF == self.lane
                and trailer & LN.MASK32 == LN.crc32(self.beats[:-1]))
        if (self.previous_trailer is not None
                and cycle - self.previous_trailer < CADENCE_MIN):
            self.count("cadence", cycle)
        self.previous_trailer = cycle
        completion = Completion(cycle, good)
        if good:
            completion.frame = header & LN.MASK32
            completion.beats = hits
            completion.entries = LN.entries_of_beats(times)
            if (self.previous_good is not None
                    and completion.frame != (self.previous_good + 1)
                    & LN.MASK32):
                completion.seq_error = True
                self.count("sequence", cycle)
            self.previous_good = completion.frame
        else:
            self.count("crc", cycle)
        discard = self.late_discard
        if good:
            self.state = IDLE
            self.beats = []
            self.late_discard = False
        else:
            self.hunt()
        if discard:
            self.count("late", cycle)
        else:
            self.held.append(completion)


@dataclass
class KeptFrame:
    """Raw hits, number and lane codes of the last released frame."""

    frame: int
    hits: np.ndarray
    lane_code: list


@dataclass
class Released:
    """One released sector frame."""

    frame: int
    close: int
    anchor: int
    release: int
    lane_code: list
    lane_seq: list
    restart: bool
    gap: tuple
    hits: np.ndarray
    late: bool = False
    late_unspecified: bool = False
    entries: list = None
    send_cycle: int = None
    deadline: int = None
    share_ctrl: int = 0
    packets: dict = None
    halos: tuple = None
    raw_hits: np.ndarray = None
    kept: KeptFrame = None
    two_frame: bool = False
    union: bool = False
    handover: int = None
    calo_ctrl: int = 0
    predict: list = None
    clusters: CA.ClusterRegister = None


class Aligner:
    """Windows, sector numbers, lane codes, gaps and releases."""

    def __init__(self, receivers, build):
        self.receivers = receivers
        self.build = build
        self.window = None
        self.handover = None
        self.last_release = None
        self.last_decided = None
        self.expected = None
        self.kept = None
        self.counters = {"released": 0, "discarded": 0, "input_gaps": 0,
                         "restarts": 0, "late_frames": 0, "union_frames": 0,
                         "union_misses": 0, "repeats": 0}
        self.events = []

    def count(self, name, cycle):
        """Count a sector event and stamp it with its cycle."""
        self.counters[name] += 1
        self.events.append((cycle, None, name))

    def step(self, cycle):
        """Open and close windows; return a Released frame or None."""
        lanes = self.receivers
        if self.window is None and (self.handover is None
                                    or self.handover < cycle):
            holding = [r.lane for r in lanes if r.held]
            counted = {r.lane for r in lanes if r.locked} | set(holding)
            half = -(-len(counted) // 2)
            if holding and len(holding) >= half:
                oldest = sorted((lanes[l].held[0].cycle, l) for l in holding)
                self.window = (cycle, oldest[half - 1][0], counted)
        if self.window is None:
            return None
        opening, _, waited = self.window
        done = all(lanes[l].held or not lanes[l].locked for l in waited)
        if done or cycle >= opening + SKEW_WINDOW:
            return self.close(cycle)
        return None

    def close(self, cycle):
        _, reference, waited = self.window
        self.window = None
        self.handover = self.handover_cycle(cycle)
        taken = {r.lane: r.held.popleft() for r in self.receivers if r.held}

        # Keep a queued window's completions counted in their lanes until the hand-over
        if self.handover > cycle:
            for lane in taken:
                self.receivers[lane].queued_until = self.handover
        skewed = {l for l, c in taken.items()
                  if c.cycle < reference - SKEW_WINDOW}
        numbers = [(taken[l].frame, l) for l in sorted(taken)
                   if taken[l].good and l not in skewed]
        number = self.sector_number(numbers)
        codes, seq = [], []
        for receiver in self.receivers:
            lane = receiver.lane
            completion = taken.get(lane)
            seq.append(bool(completion and completion.seq_error))
            if completion is not None:
                if lane in skewed:
                    code = R.LANE_SKEWED
                elif not completion.good:
                    code = R.LANE_CRC
                elif completion.frame != number:
                    code = R.LANE_MISALIGNED
                else:
                    code = R.LANE_OK
            elif lane in waited and receiver.locked:
                code = R.LANE_LATE
                receiver.late_discard = True
            elif receiver.pending is not None:
                code = receiver.pending
                receiver.pending = None
            else:
                code = R.LANE_ABSENT
            codes.append(code)

        # Count the lane codes of a window that releases a frame
        if number is not None:
            for receiver, code in zip(self.receivers, codes):
                name = {R.LANE_SKEWED: "skewed", R.LANE_MISALIGNED: "misaligned",
                        R.LANE_LATE: "late"}.get(code)
                if name:
                    receiver.count(name, cycle)
        if number is None:
            self.count("discarded", cycle)
            self.kept = None
            self.last_decided = self.handover
            return None

        # Release at the hand-over, no earlier than the floor after the previous release
        release = self.handover if self.last_release is None else max(
            self.handover, self.last_release + RELEASE_FLOOR)

        # Decide gap or restart against the expected number
        gap, restart = None, False
        if self.expected is not None:
            distance = (number - self.expected) & LN.MASK32
            if 0 < distance < 1 << 31:
                gap = (self.expected, (number - 1) & LN.MASK32)
                self.count("input_gaps", release)
            elif distance >= 1 << 31:
                restart = True
                self.count("restarts", release)
        self.expected = (number + 1) & LN.MASK32

        hits = np.zeros((P.SUPERLAYERS, P.LAYERS, self.build.wires),
                        dtype=bool)
        entries = [[0] * LN.ENTRY_PLACES for _ in range(P.LANES)]
        for lane, code in enumerate(codes):
            if code == R.LANE_OK:
                hits[lane] = LN.beats_to_plane(taken[lane].beats,
                                               self.build.wires)
                entries[lane] = list(taken[lane].entries)
        anchor = max(c.cycle for l, c in taken.items() if l not in skewed)
        self.last_release = release
        self.last_decided = release
        self.count("released", release)
        late = release - anchor > RELEASE_RESERVE
        if late:
            self.count("late_frames", release)
        released = Released(number, cycle, anchor, release, codes, seq,
                            restart, gap, hits, late, entries=entries,
                            send_cycle=SH.send_cycle(self.build, release),
                            deadline=SH.deadline_cycle(self.build, release),
                            raw_hits=hits, kept=self.kept,
                            handover=self.handover)

        # Keep this frame's raw hits for the next release
        self.kept = KeptFrame(number, hits, list(codes))
        return released

    def handover_cycle(self, close):
        """The close, or a queued window's hand-over after the previous decision."""
        if self.last_decided is None:
            return close
        return max(close, self.last_decided + HANDOVER_DELAY)

    def form_union(self, released, cfg):
        """Decide F's union from its WINDOW_CTRL snapshot and count it.

        With a union, released.hits becomes the OR of both frames' raw hits.
        """
        enable, _, _ = P.window_fields(cfg.get("window_ctrl", 0))
        kept = released.kept
        released.two_frame = enable
        released.union = (enable and kept is not None
                          and kept.frame == (released.frame - 1) & LN.MASK32)
        if released.union:
            released.hits = released.raw_hits | kept.hits
            self.count("union_frames", released.release + UNION_COUNT_DELAY)
        elif enable:
            self.count("union_misses", released.release + UNION_COUNT_DELAY)

    def count_repeats(self, released, result):
        """Count a frame's repeat matches with its other frame counters."""
        for _ in range(result.repeats):
            self.count("repeats", released.release)

    def sector_number(self, numbers):
        if not numbers:
            return self.expected
        votes = {}
        for number, _ in numbers:
            votes[number] = votes.get(number, 0) + 1
        top = max(votes.values())
        tied = [n for n, _ in numbers if votes[n] == top]
        if self.expected in tied:
            return self.expected
        return tied[0]


def entry_cycle(anchor, beats):
    """Cycle an on-time frame packet of `beats` beats enters the output FIFO."""
    return anchor + LATENCY - beats + 1 - ENTRY_LEAD


def due_cycle(released):
    """Cycle the frame packet's last beat leaves with TREADY high."""
    if released.late:
        return released.release + LATENCY - RELEASE_RESERVE
    return released.anchor + LATENCY


class EntryOrder:
    """Frame packets entering the output FIFO back to back in release order.

    A packet's input-loss gap record enters in the cycle ahead of it, and
    the first beat of either waits for the cycle after the previous packet's
    last beat.
    """

    def __init__(self):
        self.free = None
        # The same, had every frame whose lateness is open entered on time
        self.free_open = None

    def behind_open(self, released, beats):
        """Whether the packet falls behind even when every earlier open frame was on time."""
        gap = int(released.gap is not None)
        return (self.free_open is not None
                and entry_cycle(released.anchor, beats) - gap < self.free_open)

    def settle_open(self, released, beats):
        """Move the open case past the packet, on time when that is possible."""
        gap = int(released.gap is not None)
        entry = entry_cycle(released.anchor, beats)
        if released.late and not released.late_unspecified:
            entry = due_cycle(released) - beats + 1 - ENTRY_LEAD
            if self.free_open is not None:
                entry = max(entry, self.free_open + gap)
        self.free_open = entry + beats

    def place(self, released, beats):
        """Return the frame packet's entry cycle and whether it falls behind.

        The packet falls behind when its first beat, on time, would enter
        before the previous packet's last beat has.
        """
        gap = int(released.gap is not None)
        on_time = entry_cycle(released.anchor, beats)
        entry = due_cycle(released) - beats + 1 - ENTRY_LEAD
        behind = False
        if self.free is not None:
            behind = on_time - gap < self.free
            entry = max(entry, self.free + gap)
        self.free = entry + beats
        return entry, behind


def frame_records(released, snapshot, halos=None, previous=None):
    """Run a released frame; return (status, result).

    previous is the FrameResult of the frame released before, which a frame
    with a union compares its segments with.
    """
    frame_cfg, frame_tables, table_bank, mask_bank = snapshot
    result = F.run_frame(released.hits, frame_tables, frame_cfg,
                         entries=released.entries, halos=halos,
                         previous=previous if released.union else None)
    status = R.Status(
        released.frame, released.lane_code, released.lane_seq,
        result.region_overflow, result.track_overflow, result.road_ded,
        result.coef_ded, result.tracking_off, released.restart,
        result.sl_count, result.region_count, len(result.tracks),
        table_bank, mask_bank, union_formed=released.union)
    if halos is not None:
        status.halo_complete = [halo.complete for halo in halos]
    return status, result


def judge_late(order, aligner, released, beats):
    """Judge a frame's lateness by release and by entry order.

    A frame is late for certain only when it falls behind even with every
    earlier frame whose lateness is open on time, since the specification
    leaves open whether a frame released more than RELEASE_RESERVE cycles
    after its anchor is late.
    """
    behind_open = order.behind_open(released, beats)
    entry, behind = order.place(released, beats)
    if released.late:
        on_time = entry_cycle(released.anchor, beats)
        released.late_unspecified = released.release <= on_time and not behind_open
    elif behind:
        released.late = True
        released.late_unspecified = not behind_open
        aligner.count("late_frames", entry)
    order.settle_open(released, beats)


def previous_result(frames):
    """FrameResult of the last frame run, or None."""
    return frames[-1][2] if frames else None


def run_stats(aligner, receivers):
    """Counters and events of the aligner and the lane receivers."""
    events = sorted(aligner.events + [e for r in receivers for e in r.events],
                    key=lambda e: (e[0], -1 if e[1] is None else e[1]))
    return {"sector": aligner.counters,
            "lanes": [r.counters for r in receivers], "events": events}


def send_packets(released, result):
    """Both packets of a frame whose SEND_EN snapshot is set, by edge."""
    lane_ok = SH.lane_ok_bits(released.lane_code)

    # Send a lane OK only when it was OK in both frames of a union
    if released.union:
        lane_ok &= SH.lane_ok_bits(released.kept.lane_code)
    return {edge: SH.packet(released.frame, edge, lane_ok,
                            SH.band(result, edge))
            for edge in (SH.LOWER, SH.UPPER)}


def sharing_requested(cfg):
    """Whether a cfg dict, or a schedule's writes, set any SHARE_CTRL bit."""
    if not callable(cfg):
        return bool(cfg.get("share_ctrl", 0))
    return any(address == SH.CTRL_ADDRESS and data & P.SHARE_CTRL_MASK
               for _, address, data, _ in getattr(cfg, "history", ()))


def run_lanes(lanes, build, tables, cfg, timeout=32, until=None,
              time_en=False, share=None, calo=None):
    """Receive and align; return (released frames with their results, stats).

    lanes holds per-lane lists of [cycle, beat]. cfg may be a dict or a
    callable taking the close cycle and returning (cfg, tables, table bank,
    mask bank) for frames whose register snapshot changes mid-run. time_en
    is DRIFT_CTRL.TIME_EN, a bool or a function of the header's cycle.
    share, a share.ShareInput, runs both receive ports on the neighbours'
    beats and links every frame with its halos at its deadline. calo holds
    the cluster lane's [cycle, beat] samples; every frame is matched with the
    clusters its deadline copies, whatever the lane delivers.
    """
    if share is None and sharing_requested(cfg):
        share = SH.ShareInput()
    if share is not None:
        frames, stats = run_shared(lanes, build, tables, cfg, timeout, until,
                                   time_en, share)
        return match_clusters(frames, stats, calo, timeout)
    by_cycle = LN.merge_cycles(lanes)
    enable = time_en if callable(time_en) else (lambda cycle: bool(time_en))
    receivers = [LaneReceiver(l, build.hit_beats, timeout, enable)
                 for l in range(P.LANES)]
    aligner = Aligner(receivers, build)
    order = EntryOrder()
    last = max(by_cycle) if by_cycle else 0
    until = until if until is not None else last + 2 * timeout + SKEW_WINDOW
    frames = []
    for cycle in range(min(by_cycle, default=0), until + 1):
        beats = by_cycle.get(cycle, {})
        for receiver in receivers:
            receiver.step(cycle, beats.get(receiver.lane))
        released = aligner.step(cycle)
        if released is None:
            continue
        snapshot = cfg(cycle) if callable(cfg) else (cfg, tables, 0, 0)
        aligner.form_union(released, snapshot[0])
        keep_calo(released, snapshot)
        status, result = frame_records(released, snapshot,
                                       previous=previous_result(frames))
        aligner.count_repeats(released, result)
        judge_late(order, aligner, released,
                   R.packet_beats(len(result.tracks)))
        frames.append((released, status, result))
    stats = run_stats(aligner, receivers)
    return match_clusters(frames, stats, calo, timeout)


def keep_calo(released, snapshot):
    """Keep the frame's CALO_CTRL snapshot and its bank's prediction table."""
    frame_cfg, frame_tables = snapshot[0], snapshot[1]
    released.calo_ctrl = frame_cfg.get("calo_ctrl", 0) & CA.CTRL_MASK
    released.predict = getattr(frame_tables, "predict", None) or CA.empty_table()


def match_clusters(frames, stats, calo=None, timeout=32):
    """Run the cluster lane against the frames' deadlines and match every frame.

    Each frame gets its ClusterRegister in released.clusters and its
    Matching in result.matching. The stats gain the cluster lane's counters
    (``calo``, under the lane counter names), its events and the sector
    counters CALO_ABSENT, CALO_LATE, CALO_REPLACED and TRACKS_MATCHED.
    """
    deadlines = [(released.deadline, released.frame, released.release)
                 for released, _, _ in frames]
    registers, lane = CA.run_lane(calo or [], deadlines, timeout)
    sector = stats["sector"]
    for name in CA.SECTOR_COUNTERS:
        sector.setdefault(name, 0)
    events = []
    for (released, _, result), register in zip(frames, registers):
        released.clusters = register
        control = CA.Control.from_word(released.calo_ctrl)
        matching = result.match_clusters(register, released.predict, control)
        if control.enable and not register.present:
            sector["calo_absent"] += 1
            events.append((register.deadline, None, "calo_absent"))
        sector["tracks_matched"] += matching.matched
    for name in ("calo_late", "calo_replaced"):
        sector[name] += lane.buffers.counters[name]
    stats["calo"] = dict(dict.fromkeys(LANE_COUNTERS, 0), **lane.counters)
    stats["events"] = sorted(stats["events"] + events + lane.events,
                             key=lambda e: (e[0], -1 if e[1] is None else e[1]))
    stats["calo_lane"] = lane
    return frames, stats


def run_shared(lanes, build, tables, cfg, timeout, until, time_en, share):
    """run_lanes with segment sharing: each frame runs at its deadline."""
    by_cycle = LN.merge_cycles(lanes)
    enable = time_en if callable(time_en) else (lambda cycle: bool(time_en))
    receivers = [LaneReceiver(l, build.hit_beats, timeout, enable)
                 for l in range(P.LANES)]
    aligner = Aligner(receivers, build)
    ports = [SH.ReceivePort(edge) for edge in (SH.LOWER, SH.UPPER)]
    samples = []
    for edge in (SH.LOWER, SH.UPPER):
        beats = {}
        for cycle, beat in share.port(edge):
            assert cycle not in beats, f"two share beats at {cycle}"
            beats[int(cycle)] = beat
        samples.append(beats)
    order = EntryOrder()
    starts = [min(by_cycle, default=None)] + [min(b, default=None)
                                               for b in samples]
    first = min((c for c in starts if c is not None), default=0)
    last = max(by_cycle) if by_cycle else 0
    until = until if until is not None else last + 2 * timeout + SKEW_WINDOW
    waiting = deque()
    frames = []
    cycle = first
    while cycle <= until or waiting:
        beats = by_cycle.get(cycle, {})
        for receiver in receivers:
            receiver.step(cycle, beats.get(receiver.lane))
        released = aligner.step(cycle)
        if released is not None:
            snapshot = cfg(cycle) if callable(cfg) else (cfg, tables, 0, 0)
            released.share_ctrl = snapshot[0].get("share_ctrl", 0)
            aligner.form_union(released, snapshot[0])
            keep_calo(released, snapshot)
            waiting.append((released, snapshot))

        # Sample the ports before the cycle's deadline
        for port, beats_in in zip(ports, samples):
            if cycle in beats_in:
                port.sample(cycle, True, beats_in[cycle])
        if waiting and waiting[0][0].deadline == cycle:
            released, snapshot = waiting.popleft()
            send, receive = SH.control(snapshot[0])
            released.halos = tuple(
                port.deadline(cycle, released.frame, receive[port.edge])
                for port in ports)
            status, result = frame_records(released, snapshot,
                                           released.halos,
                                           previous_result(frames))
            aligner.count_repeats(released, result)
            if send:
                released.packets = send_packets(released, result)

            judge_late(order, aligner, released,
                       R.packet_beats(len(result.tracks)))
            frames.append((released, status, result))
        cycle += 1
    stats = run_stats(aligner, receivers)
    stats["share"] = [port.counters for port in ports]
    stats["share_events"] = sorted(e for port in ports for e in port.events)
    return frames, stats
