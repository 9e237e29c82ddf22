"""Record formatter and output FIFO: drops, gap records and beat timing."""

from collections import deque
from dataclasses import dataclass, field

from . import records as R
from .stream import (ENTRY_LEAD, FIFO_FRAMES, GAP_PLACES, GAP_QUEUE,
                     EntryOrder, due_cycle)

MASK32 = 0xFFFFFFFF


@dataclass
class Packet:
    """One packet, from its entry into the FIFO to its last beat."""

    kind: int
    beats: list
    earliest: int
    frame: int = None
    first: int = None
    last: int = None
    merged: bool = False
    due: int = None
    cycles: list = field(default_factory=list)
    offered: int = None
    source: int = None

    @property
    def trailer_entry(self):
        """Cycle the last beat enters, or would have entered, the FIFO.

        A frame's summary, log entry and spy decision are formed then.
        """
        return self.offered + len(self.beats) - 1

    def finish(self):
        """Rebuild a gap beat after a merge."""
        if self.kind != R.KIND_STATUS:
            self.beats = R.gap_packet(self.kind, self.first, self.last,
                                      self.merged)


class OutputFifo:
    """Frame packet slots, gap places, the gap queue and drop runs."""

    def __init__(self):
        self.queue = deque()
        self.frames = 0
        self.gaps = 0
        self.waiting = deque()
        self.run = None
        self.sent = []
        self.dropped = []
        self.counters = {"fifo_dropped": 0, "gap_merges": 0}
        self.events = []

    def count(self, name, cycle):
        """Count an output event and stamp it with its cycle."""
        self.counters[name] += 1
        self.events.append((cycle, None, name))

    def form_gap(self, kind, first, last, cycle, earliest=None):
        if earliest is None:
            earliest = cycle + ENTRY_LEAD
        packet = Packet(kind, [], earliest, first=first, last=last,
                        offered=cycle)
        packet.finish()
        if self.gaps < GAP_PLACES and not self.waiting:
            self.enter_gap(packet)
        elif len(self.waiting) < GAP_QUEUE:
            self.waiting.append(packet)
        else:
            newest = self.waiting[-1]
            newest.last = last
            newest.merged = True
            newest.finish()
            self.count("gap_merges", cycle)

    def enter_gap(self, packet):
        self.gaps += 1
        self.queue.append(packet)

    def close_run(self, cycle):
        if self.run is not None:
            first, last = self.run
            self.run = None
            self.form_gap(R.KIND_GAP_FIFO, first, last, cycle)

    def offer_gap(self, first, last, cycle, earliest):
        """A frame's input-loss gap record reaches the FIFO at `cycle`.

        It closes an open run, because the frame behind it never continues
        that run, so the run's record stays ahead of it.
        """
        self.close_run(cycle)
        self.form_gap(R.KIND_GAP_INPUT, first, last, cycle, earliest)

    def offer(self, packet, cycle):
        """A frame packet reaches the FIFO at `cycle`."""
        number = packet.frame
        packet.offered = cycle
        if self.run is not None and number != (self.run[1] + 1) & MASK32:
            self.close_run(cycle)

        # Drop when the run this packet would close has no gap place
        blocked = self.run is not None and self.gaps >= GAP_PLACES
        if self.frames >= FIFO_FRAMES or self.waiting or blocked:
            self.count("fifo_dropped", cycle)
            self.dropped.append(packet)
            self.run = (number, number) if self.run is None else (
                self.run[0], number)
            return False
        self.close_run(cycle)
        self.frames += 1
        self.queue.append(packet)
        return True

    def transfer(self, cycle, ready):
        """Move one beat if TREADY is high and the head beat is due."""
        if not ready or not self.queue:
            return None
        head = self.queue[0]
        index = len(head.cycles)
        if head.earliest + index > cycle:
            return None
        head.cycles.append(cycle)
        beat = head.beats[index]
        if index == len(head.beats) - 1:
            self.queue.popleft()
            self.sent.append(head)
            if head.kind == R.KIND_STATUS:
                self.frames -= 1
                self.close_run(cycle)
            else:
                self.gaps -= 1
                while self.waiting and self.gaps < GAP_PLACES:
                    self.enter_gap(self.waiting.popleft())
        return beat


def run_output(frames, ready=None, until=None):
    """Play released frames through the formatter and FIFO.

    frames comes from stream.run_lanes; ready(cycle) gives TREADY (high when
    None). Return (sent packets in order, counters). Each frame packet's
    `due` is its last beat's cycle with TREADY high, and `cycles` holds the
    cycle each beat was transferred.
    """
    fifo = play_output(frames, ready, until)
    return fifo.sent, fifo.counters


def play_output(frames, ready=None, until=None):
    """Like run_output, but return the whole OutputFifo.

    Besides `sent` and `counters` it holds `dropped` (frame packets dropped
    whole, with their `offered` cycle) and `events` ([cycle, None, name]).
    A gap record's `offered` is the cycle it was formed.
    """
    ready = ready or (lambda cycle: True)
    arrivals = []
    order = EntryOrder()
    for index, (released, status, result) in enumerate(frames):
        beats = R.result_packet(status, result)
        entry, _ = order.place(released, len(beats))
        earliest = entry + ENTRY_LEAD
        packet = Packet(R.KIND_STATUS, beats, earliest, frame=released.frame,
                        due=due_cycle(released), source=index)

        # Enter the input-loss gap record one cycle ahead of its frame
        if released.gap is not None:
            arrivals.append((entry - 1, index, 0, released.gap, earliest - 1))
        arrivals.append((entry, index, 1, packet, None))
    fifo = OutputFifo()
    if not arrivals:
        return fifo
    arrivals.sort(key=lambda a: a[:3])
    cycle = arrivals[0][0]
    until = until or arrivals[-1][0] + 100_000
    pending = deque(arrivals)
    while cycle <= until and (pending or fifo.queue or fifo.waiting
                              or fifo.run):
        while pending and pending[0][0] == cycle:
            _, _, is_frame, item, earliest = pending.popleft()
            if is_frame:
                fifo.offer(item, cycle)
            else:
                fifo.offer_gap(*item, cycle, earliest)
        fifo.transfer(cycle, ready(cycle))
        if not pending and not fifo.queue and not fifo.waiting:
            fifo.close_run(cycle)
        cycle += 1
    return fifo


def stream_beats(sent):
    """Flatten sent packets into (cycle, Beat) pairs in transfer order."""
    return [(c, b) for p in sent for c, b in zip(p.cycles, p.beats)]
