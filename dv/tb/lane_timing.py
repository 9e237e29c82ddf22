"""Random lane traffic around the aligner's closes and hand-overs."""

import copy
from collections import deque
from dataclasses import dataclass

import numpy as np

from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import stream as S

from lane_stim import random_hits

KINDS = ("normal", "crc", "gap", "stall")
# Headers are placed this many cycles ahead of the cycle being modelled, so that the closes
# and hand-overs of the next few cycles can be looked up first
LOOKAHEAD = 3
HORIZON = 12
SLIDE = 10
# A lane drops a frame whose slot lies this many cycles behind it
BEHIND = 16
# Header cycles around a close or a queued hand-over, with their weights
AROUND = ((-1, 1), (0, 2), (1, 4), (2, 1))


@dataclass
class Mix:
    """Rates and settings of one run of lane traffic."""

    timeout: int
    periods: tuple
    pause: float
    skew: int
    move: float
    skip: float
    late: float
    crc: float
    gap: float
    stall: float
    ahead: float
    group: float
    target: float
    bad_start: bool
    split: int
    time_beats: bool
    share: bool

    def describe(self):
        return (f"LANE_TIMEOUT {self.timeout}, periods {self.periods[0]} to {self.periods[1]}, skew up to "
                f"{self.skew}, rates skip {self.skip:.2f} late {self.late:.2f} crc {self.crc:.2f} gap "
                f"{self.gap:.2f} stall {self.stall:.2f} ahead {self.ahead:.2f} target {self.target:.2f}, "
                f"bad start {self.bad_start}, split {self.split}, time beats {self.time_beats}, SEND_EN {self.share}")


def draw_mix(rng, build, time_beats):
    """Draw the settings of one run."""
    shortest = build.hit_beats + 2
    fast = rng.random() < 0.5
    low = int(rng.integers(shortest, S.CADENCE_MIN + 1)) if fast else S.CADENCE_MIN
    high = int(rng.integers(max(low, 30), 46))
    timeout = int(rng.integers(8, 41))

    # Now and then let some lanes lag a whole lane frame behind the others, with a short time-out
    # and long periods, so that each group closes a window of its own
    split = 0
    if rng.random() < 0.3:
        split = shortest + int(rng.integers(1, 11))
        low, high = split + shortest, split + shortest + int(rng.integers(0, 12))
        timeout = int(rng.integers(8, 17))
    return Mix(timeout=timeout, periods=(low, high), pause=float(rng.uniform(0, 0.03)),
               skew=int(rng.integers(0, 15)), move=float(rng.uniform(0.05, 0.3)),
               skip=float(rng.uniform(0, 0.06)), late=float(rng.uniform(0, 0.04)),
               crc=float(rng.uniform(0, 0.05)), gap=float(rng.uniform(0, 0.1)),
               stall=float(rng.uniform(0, 0.04)), ahead=float(rng.uniform(0.02, 0.15)),
               group=float(rng.uniform(0.02, 0.12)), target=float(rng.uniform(0.4, 0.9)),
               bad_start=bool(rng.random() < 0.3), split=split, time_beats=time_beats, share=bool(rng.random() < 0.75))


@dataclass
class Item:
    """One lane frame to send: its number, the slot whose time it keeps, and what goes wrong."""

    slot: int
    number: int
    kind: str = "normal"
    ahead: bool = False
    time_count: int = 0
    timeout_at: int = None


@dataclass
class Header:
    """A lane frame as sent."""

    lane: int
    number: int
    kind: str
    cycles: list
    aim: str = ""


@dataclass
class Event:
    """A close seen by the generator's own model, with the lanes' completions before it."""

    close: int
    handover: int
    waiting: list


class WatchedAligner(S.Aligner):
    """The model's aligner, noting each close with its hand-over and the lanes' counts."""

    def __init__(self, receivers, build):
        super().__init__(receivers, build)
        self.seen = []

    def close(self, cycle):
        waiting = [receiver.waiting(cycle) for receiver in self.receivers]
        released = super().close(cycle)
        self.seen.append(Event(cycle, self.handover, waiting))
        return released


def fork(receivers, aligner):
    """Copy the lane and aligner state for a look ahead; events and counters are not kept."""
    copies = []
    for receiver in receivers:
        twin = copy.copy(receiver)
        twin.held = deque(receiver.held)
        twin.beats = list(receiver.beats)
        twin.counters = dict(receiver.counters)
        twin.events = []
        copies.append(twin)
    twin = copy.copy(aligner)
    twin.receivers = copies
    twin.counters = dict(aligner.counters)
    twin.events = []
    twin.seen = []
    return copies, twin


class LaneTraffic:
    """Lane frames whose headers are placed while the model runs along.

    Each lane keeps the time of its slot with an offset of up to `skew` cycles, runs ahead of it
    for a few frames at a time, skips frames, sends a frame late by one or more slots, or sends
    it with a CRC error, an idle gap or a stall that times out. Groups of lanes share such events
    in one slot (see group_events). Every header is placed when the model has reached a few
    cycles before it, and with probability `target` it is moved onto a cycle just before, at or
    after a close or a queued hand-over that the model sees coming, or so that the trailer lands
    just before the earliest hand-over of a window queued behind the latest release.
    """

    def __init__(self, build, rng, mix, count, start, first_number):
        self.build = build
        self.rng = rng
        self.mix = mix
        self.count = count
        self.start = start
        self.first_number = first_number
        self.hits = [random_hits(rng, build, tracks=(1, 3)) for _ in range(count)]
        self.base = self.slot_times()
        self.offsets = self.lane_offsets()
        self.groups = self.group_events()
        self.items = [deque(self.lane_items(lane)) for lane in range(P.LANES)]
        enable = bool(mix.time_beats)
        self.receivers = [S.LaneReceiver(lane, build.hit_beats, mix.timeout, lambda cycle: enable)
                          for lane in range(P.LANES)]
        self.aligner = WatchedAligner(self.receivers, build)
        self.by_cycle = {}
        self.lanes = [[] for _ in range(P.LANES)]
        self.sent = [[] for _ in range(P.LANES)]
        self.free = [start] * P.LANES
        self.last_trailer = [None] * P.LANES

    # Plan
    def slot_times(self):
        """Trailer cycle of each slot for a lane without offset."""
        low, high = self.mix.periods
        times = []
        cycle = self.start + self.build.hit_beats + 2
        for _ in range(self.count):
            times.append(cycle)
            cycle += int(self.rng.integers(low, high + 1))
            if self.rng.random() < self.mix.pause:
                cycle += int(self.rng.integers(40, 121))
        return times

    def lane_offsets(self):
        """Per lane and slot, the lane's offset, which moves now and then.

        In a split run two to four lanes lag by `split` cycles more.
        """
        offsets = []
        lagging = set(int(lane) for lane in self.rng.choice(P.LANES, int(self.rng.integers(2, 5)), replace=False))
        for lane in range(P.LANES):
            lag = self.mix.split if lane in lagging else 0
            offset = int(self.rng.integers(0, self.mix.skew + 1))
            row = []
            for _ in range(self.count):
                if self.rng.random() < self.mix.move:
                    offset = int(self.rng.integers(0, self.mix.skew + 1))
                row.append(offset + lag)
            offsets.append(row)
        return offsets

    def group_events(self):
        """Events that several lanes share: {(lane, slot): (event, value)}.

        The value is a count of slots, or for a stall the cycle of its time-out (None for any).

        A time-out stalls four or five lanes in one slot, so that the others cannot open a window
        before it. One other lane runs ahead meanwhile, so that it holds two completions when the
        time-out comes, and a sixth lane completes its next frame just after the time-out, in the
        window that is queued behind it. The stalled lanes skip the next slot, or the next two.
        """
        events = {}
        for slot in range(self.count - 3):
            if self.rng.random() >= self.mix.group:
                continue
            event = str(self.rng.choice(("skip", "late", "timeout", "timeout", "gap", "ahead")))
            length = int(self.rng.integers(1, 4))
            size = int(self.rng.integers(4, P.LANES) if event == "timeout" else self.rng.integers(2, P.LANES))
            order = [int(lane) for lane in self.rng.permutation(P.LANES)]
            lanes, others = order[:size], order[size:]
            if event != "timeout":
                for lane in lanes:
                    events[(lane, slot)] = (event, length)
                continue
            events[(others[0], slot)] = ("ahead", 1)
            timeout_at = None
            if len(others) > 1:
                last = others[1]
                timeout_at = self.base[slot + 1] + self.offsets[last][slot + 1] - int(self.rng.integers(1, 5))
            for lane in lanes:
                events[(lane, slot)] = ("stall", timeout_at)
                events[(lane, slot + 1)] = ("skip", 0)
                if self.rng.random() < 0.5:
                    events[(lane, slot + 2)] = ("skip", 0)
        return events

    def lane_items(self, lane):
        """The lane frames of one lane in the order sent."""
        mix, rng = self.mix, self.rng
        items = []
        ahead = 0
        slot = 0
        if mix.bad_start:
            # Open with a window that has no good completion, so that it is discarded
            items.append(Item(0, self.first_number, str(rng.choice(("crc", "crc", "stall")))))
            slot = 1
        while slot < self.count:
            event, length = self.groups.get((lane, slot), ("", 0))
            timeout_at = length if event == "stall" else None
            draw = rng.random()
            kind = event if event in ("stall", "gap") else self.kind()
            if event == "skip" or not event and draw < mix.skip:
                slot += 1
                continue
            if event == "late" or not event and draw < mix.skip + mix.late:
                late = length if event else int(rng.integers(1, 4))
                if slot + late < self.count:
                    items.append(Item(slot + late, self.first_number + slot, kind, time_count=self.times()))
                slot += late + 1
                continue
            if event == "ahead" or not ahead and rng.random() < mix.ahead:
                ahead = length + 1 if event == "ahead" else int(rng.integers(2, 6))
            items.append(Item(slot, self.first_number + slot, kind, ahead > 0, self.times(), timeout_at))
            ahead = max(0, ahead - 1)
            slot += 1
        return items

    def kind(self):
        mix = self.mix
        weights = np.array([0.0, mix.crc, mix.gap, mix.stall])
        weights[0] = max(0.0, 1 - weights.sum())
        return str(self.rng.choice(KINDS, p=weights / weights.sum()))

    def times(self):
        return int(self.rng.integers(0, LN.TIME_BEATS_MAX + 1)) if self.mix.time_beats else 0

    # Placement
    def length(self, item):
        return self.build.hit_beats + item.time_count + 2

    def planned(self, lane, item):
        """The header cycle that the item's slot, or its run ahead, gives."""
        length = self.length(item)
        if item.ahead and self.last_trailer[lane] is not None:
            spacing = int(self.rng.integers(length, max(length, S.CADENCE_MIN) + 5))
            trailer = self.last_trailer[lane] + spacing
        else:
            trailer = self.base[item.slot] + self.offsets[lane][item.slot]
        return max(trailer - length + 1, self.free[lane])

    def events_ahead(self, cycle):
        """Closes of the last cycles and of the next ones, as the model sees them with the beats placed.

        Return the closes and the earliest hand-overs of a window that would close before them,
        which are 5 cycles after each release.
        """
        receivers, aligner = fork(self.receivers, self.aligner)
        marks = set()
        for ahead in range(cycle, cycle + HORIZON):
            beats = self.by_cycle.get(ahead, {})
            for receiver in receivers:
                receiver.step(ahead, beats.get(receiver.lane))
            aligner.step(ahead)
            if aligner.last_decided is not None:
                marks.add(aligner.last_decided + S.HANDOVER_DELAY)
        recent = [event for event in self.aligner.seen[-3:] if event.handover >= cycle - 3]
        return recent + aligner.seen, sorted(marks)

    def aim(self, lane, first, last, cycle, length):
        """A header cycle from first to last next to a close or a hand-over, or None.

        The header goes just before, at or after a close or a queued hand-over, or the trailer
        just before the earliest hand-over after a release, so that the lane holds a completion
        when a queued window is handed over.
        """
        choices, weights = [], []

        def offer(header, label, weight):
            if first <= header <= last:
                choices.append((header, label))
                weights.append(weight)

        events, marks = self.events_ahead(cycle)
        for event in events:
            offers = [("close", event.close)]
            if event.handover > event.close:
                offers.append(("hand-over", event.handover))
            for name, mark in offers:
                held = event.waiting[lane] + (name == "hand-over")
                for step, weight in AROUND:
                    offer(mark + step, f"{name} {step:+d}", weight * (1 + 2 * held))
        for mark in marks:
            for step, weight in AROUND:
                offer(mark + step, f"release + 5 {step:+d}", weight)
                offer(mark - step - 1 - length + 1, f"trailer at release + 5 {-step - 1:+d}", weight)
        if not choices:
            return None
        weights = np.array(weights, dtype=float)
        return choices[int(self.rng.choice(len(choices), p=weights / weights.sum()))]

    def place(self, lane, item, cycle):
        """Choose the header cycle of an item and schedule its beats."""
        planned = self.planned(lane, item)
        first = max(cycle, self.free[lane], planned - SLIDE)
        header, aim = planned if planned >= cycle else cycle, ""
        if self.rng.random() < self.mix.target:
            found = self.aim(lane, first, max(first, planned) + SLIDE, cycle, self.length(item))
            if found is not None:
                header, aim = found
        number = item.number & LN.MASK32
        hits = self.hits[(item.number - self.first_number) % self.count][lane]
        entries = [int(v) for v in self.rng.integers(0, 1 << 16, LN.ENTRIES_PER_BEAT * item.time_count)]
        if self.mix.time_beats:
            beats = LN.lane_frame(number, lane, hits, entries=entries, time_count=item.time_count)
        else:
            beats = LN.lane_frame(number, lane, hits)
        cycles = [header + index for index in range(len(beats))]
        free = None

        # Spoil the frame as its kind says
        if item.kind == "crc":
            beats[-1] ^= 1
        elif item.kind == "gap":
            where = int(self.rng.integers(1, len(beats)))
            idle = int(self.rng.integers(1, self.mix.timeout))
            cycles = cycles[:where] + [c + idle for c in cycles[where:]]
        elif item.kind == "stall":
            # Spread the beats kept up to a last beat that times the lane out near its slot's trailer
            timeout = self.mix.timeout
            end = item.timeout_at if item.timeout_at is not None else cycles[-1] + int(self.rng.integers(-5, 36))
            keep = int(self.rng.integers(1, len(beats)))
            last_beat = min(max(header, end - timeout), header + (len(beats) - 2) * (timeout - 1))
            keep = max(keep, -(-(last_beat - header) // (timeout - 1)) + 1)
            last_beat = max(last_beat, header + keep - 1)
            beats = beats[:keep]
            if keep == 1:
                cycles = [header]
            else:
                cycles = [header + index * (last_beat - header) // (keep - 1) for index in range(keep)]
            free = cycles[-1] + timeout + int(self.rng.integers(0, 3))
        for beat_cycle, beat in zip(cycles, beats):
            self.by_cycle.setdefault(beat_cycle, {})[lane] = beat
            self.lanes[lane].append([beat_cycle, beat])
        self.sent[lane].append(Header(lane, number, item.kind, cycles, aim))
        self.free[lane] = free if free is not None else cycles[-1] + 1
        if item.kind != "stall":
            self.last_trailer[lane] = cycles[-1]

    def run(self):
        """Place every lane frame; return the per-lane [cycle, beat] lists."""
        cycle = self.start
        last = self.start
        while any(self.items) or cycle <= last:
            for lane in range(P.LANES):
                items = self.items[lane]
                while items and self.planned_cycle(lane, items[0]) <= cycle + LOOKAHEAD:
                    item = items.popleft()

                    # Drop a frame that its slot left behind, as a sender that falls behind would
                    if not item.ahead and self.slot_header(lane, item) < self.free[lane] - BEHIND:
                        continue
                    self.place(lane, item, cycle)
                    last = max(last, self.free[lane])
            beats = self.by_cycle.get(cycle, {})
            for receiver in self.receivers:
                receiver.step(cycle, beats.get(receiver.lane))
            self.aligner.step(cycle)
            cycle += 1
        return self.lanes

    def slot_header(self, lane, item):
        """The header cycle that keeps the item's slot with the lane's offset."""
        return self.base[item.slot] + self.offsets[lane][item.slot] - self.length(item) + 1

    def planned_cycle(self, lane, item):
        """The earliest header cycle of an item, without drawing its run-ahead spacing."""
        if item.ahead and self.last_trailer[lane] is not None:
            return max(self.last_trailer[lane] + 1, self.free[lane])
        return max(self.slot_header(lane, item), self.free[lane])

    def headers_near(self, first, last):
        """Lane frames whose header lies from cycle first to last, by lane."""
        return [[sent for sent in self.sent[lane] if first <= sent.cycles[0] <= last]
                for lane in range(P.LANES)]
