"""Expected registers, log and spy capture after a run."""

from dataclasses import dataclass, field

from . import banks as B
from . import output as O
from . import params as P
from . import records as R
from . import regs as RG
from . import spy as SP
from . import stream as S

WRITE_PHASE = 0
EVENT_PHASE = 1


@dataclass
class Event:
    """A bus write or a hardware event that the frame models do not produce.

    kind is "write" (address, data, strobe), "scrub" (store "road", "coef"
    or "polar", ram, row, double), "fifo_ecc" (address of the beat, double) or
    "spy_ecc" (address of the word, double). cycle is the response cycle of
    a write or the cycle of the event.
    """

    cycle: int
    kind: str
    address: int = 0
    data: int = 0
    strobe: int = RG.FULL_STROBE
    store: str = "road"
    ram: int = 0
    row: int = 0
    double: bool = False


def write(cycle, address, data, strobe=RG.FULL_STROBE):
    return Event(cycle, "write", address, data, strobe)


def scrub_error(cycle, store, ram, row, double):
    return Event(cycle, "scrub", store=store, ram=ram, row=row, double=double)


def fifo_error(cycle, address, double):
    return Event(cycle, "fifo_ecc", address=address, double=double)


def spy_error(cycle, address, double):
    return Event(cycle, "spy_ecc", address=address, double=double)


@dataclass
class RunState:
    """The register model at the end of a run and what led to it."""

    registers: RG.RegisterFile
    spy: SP.Spy
    summaries: list
    late: list
    frozen: int = None
    responses: list = field(default_factory=list)

    def counters(self):
        return self.registers.counters_by_name()

    def log(self):
        """Return [(kind, head0, summary)] oldest first."""
        return [(e.kind, e.word, e.summary) for e in self.registers.log]


def frame_lateness(frames):
    """Per frame: (late, cycle it was found late or None).

    A frame released more than 40 cycles after its anchor is found late at
    its release. A frame that is late only because its packet waits behind
    the previous one is found late in the cycle its packet enters the FIFO.
    A frame held back only by TREADY or by older packets in the FIFO is not
    late.
    """
    order = S.EntryOrder()
    lateness = []
    for released, _, result in frames:
        entry, _ = order.place(released, R.packet_beats(len(result.tracks)))
        if not released.late:
            lateness.append((False, None))
        elif released.release - released.anchor > S.RELEASE_RESERVE:
            lateness.append((True, released.release))
        else:
            lateness.append((True, entry))
    return lateness


class Replay:
    """Plays every counted event in cycle order through a RegisterFile."""

    def __init__(self, build):
        self.build = build
        self.registers = RG.RegisterFile(build, tables=B.TableBanks(build))
        self.spy = SP.Spy(build)
        self.spy_commands = []
        self.triggers = [(None, 0)]
        self.frozen = None
        self.responses = []
        self.actions = []
        self.observer = None

    def at(self, cycle, phase, action):
        self.actions.append((cycle, phase, len(self.actions), action))

    def run(self):
        current = None
        for cycle, _, _, action in sorted(self.actions,
                                          key=lambda a: a[:3]):
            if current is not None and cycle != current:
                self.end_cycle(current)
            current = cycle
            action(cycle)
        self.end_cycle(current)
        self.registers.spy = self.spy

    def end_cycle(self, cycle):
        self.registers.end_cycle()
        if self.observer is not None and cycle is not None:
            self.observer(cycle, self.registers, self.spy)

    # Bus writes
    def bus_write(self, event):
        def action(cycle):
            response = self.registers.write(event.address, event.data,
                                            event.strobe)
            self.responses.append((cycle, event.address, response))
            if response != RG.OKAY:
                return
            address = event.address
            if address == RG.SPY_TRIGGER:
                self.triggers.append((cycle, event.data & RG.SUMMARY_MASK))
            if address == RG.CTRL:
                for bit, name in ((RG.SPY_ARM, "arm"),
                                  (RG.SPY_REQUEST, "request")):
                    if event.data & bit:
                        self.spy.shown_arm()
                        self.spy_commands.append((cycle, name))
        return action

    # Spy decisions at a frame's close
    def in_force(self, close):
        trigger = 0
        for cycle, value in self.triggers:
            decision = True if cycle is None else B.applies(cycle, close)
            if decision is None:
                raise B.AmbiguousTiming(
                    f"SPY_TRIGGER written in cycle {cycle}, close {close}")
            if decision:
                trigger = value
        waiting = []
        for cycle, name in self.spy_commands:
            decision = B.applies(cycle, close)
            if decision is None:
                raise B.AmbiguousTiming(
                    f"spy {name} in cycle {cycle}, close {close}")
            if decision:
                getattr(self.spy, name)()
            else:
                waiting.append((cycle, name))
        self.spy_commands = waiting
        return trigger

    def frame(self, index, released, status, result, summary):
        def action(cycle):
            rf = self.registers
            if any(result.region_overflow):
                rf.count("region_overflows")
            if result.track_overflow:
                rf.count("track_overflows")
            for name in ("road_sec", "road_ded", "coef_sec", "coef_ded",
                         "polar_sec", "polar_ded"):
                words = getattr(result, name + "_words")
                if words:
                    rf.count(name, amount=words)
            causes = ((RG.SUM_LANE_ERROR, RG.IRQ_LANE_ERROR),
                      (RG.SUM_REGION_OVERFLOW, RG.IRQ_OVERFLOW),
                      (RG.SUM_TRACK_OVERFLOW, RG.IRQ_OVERFLOW),
                      (RG.SUM_ROAD_SEC, RG.IRQ_CORRECTED),
                      (RG.SUM_COEF_SEC, RG.IRQ_CORRECTED),
                      (RG.SUM_POLAR_SEC, RG.IRQ_CORRECTED),
                      (RG.SUM_ROAD_DED, RG.IRQ_UNCORRECTABLE),
                      (RG.SUM_COEF_DED, RG.IRQ_UNCORRECTABLE),
                      (RG.SUM_POLAR_DED, RG.IRQ_UNCORRECTABLE))
            for bit, cause in causes:
                if summary >> bit & 1:
                    rf.irq_event(cause)
            if summary & RG.SUM_HALO_MASK:
                rf.irq_event(RG.IRQ_HALO)
            if summary & RG.SUM_CALO_MASK:
                rf.irq_event(RG.IRQ_CALO)
        return action

    def judge(self, index, released, status, result, summary):
        """The spy decision, when the frame's trailer beat enters the FIFO."""
        def action(cycle):
            trigger = self.in_force(released.close)
            if self.spy.offer(released, status, result, summary, trigger):
                self.frozen = index
                self.registers.irq_event(RG.IRQ_SPY_FROZEN)
        return action

    def late_frame(self, cycle):
        self.registers.count("late_frames")
        self.registers.irq_event(RG.IRQ_LATE_FRAME)

    def share_counter(self, edge, name):
        return lambda cycle: self.registers.count_share(edge, name)

    def log_entry(self, entry):
        return lambda cycle: self.registers.log_add(entry)

    def counter(self, name, lane=None, causes=()):
        def action(cycle):
            self.registers.count(name, lane)
            for cause in causes:
                self.registers.irq_event(cause)
        return action

    def hardware(self, event):
        double = event.double
        cause = RG.IRQ_UNCORRECTABLE if double else RG.IRQ_CORRECTED
        prefix = {"scrub": "scrub", "fifo_ecc": "fifo",
                  "spy_ecc": "spy"}[event.kind]
        entry = None
        if event.kind == "scrub":
            entry = RG.scrub_entry(event.store, event.ram, event.row, double)
        elif double:
            kind = RG.LOG_FIFO if event.kind == "fifo_ecc" else RG.LOG_SPY
            entry = RG.LogEntry(kind, event.address, 0)

        def action(cycle):
            self.registers.count(prefix + ("_ded" if double else "_sec"))
            self.registers.irq_event(cause)
            if entry is not None:
                self.registers.log_add(entry)
        return action


LANE_CAUSES = {"sequence": (RG.IRQ_SEQUENCE,), "cadence": (RG.IRQ_CADENCE,)}
SECTOR_CAUSES = {"input_gaps": (RG.IRQ_INPUT_GAP,),
                 "restarts": (RG.IRQ_SEQUENCE,),
                 "fifo_dropped": (RG.IRQ_FIFO_DROP,)}


def expected_registers(frames, stats, fifo=None, events=(), build=P.LARGE,
                       ready=None, observer=None):
    """Replay a run into the register model and return its RunState.

    frames and stats come from stream.run_lanes, fifo from
    output.play_output (run here with `ready` when not given), and events
    holds the bus writes and the upsets the test caused, as Event objects.
    observer(cycle, registers, spy), when given, is called at the end of
    every cycle that has an event, so a test can read the model as it stood
    then.
    """
    if fifo is None:
        fifo = O.play_output(frames, ready)
    replay = Replay(build)
    replay.observer = observer
    late = frame_lateness(frames)
    summaries = [RG.frame_summary(released, result, late[i][0])
                 for i, (released, _, result) in enumerate(frames)]

    # Lane and aligner counter events
    for cycle, lane, name in stats.get("events", ()):
        if name == "late_frames":
            continue
        causes = (LANE_CAUSES if lane is not None else SECTOR_CAUSES).get(
            name, ())
        replay.at(cycle, EVENT_PHASE, replay.counter(name, lane, causes))
    for cycle, edge, name in stats.get("share_events", ()):
        replay.at(cycle, EVENT_PHASE, replay.share_counter(edge, name))

    # Frame results and lateness; the summary's log entry and spy decision at the trailer
    formed = {}
    for packet in list(fifo.sent) + list(fifo.dropped):
        if packet.kind == R.KIND_STATUS and packet.source is not None:
            formed[packet.source] = packet.trailer_entry
    for index, (released, status, result) in enumerate(frames):
        replay.at(released.release, EVENT_PHASE,
                  replay.frame(index, released, status, result,
                               summaries[index]))
        if late[index][0]:
            replay.at(late[index][1], EVENT_PHASE, replay.late_frame)
        trailer = formed.get(index, released.release)
        if summaries[index]:
            entry = RG.LogEntry(RG.LOG_FRAME, released.frame,
                                summaries[index])
            replay.at(trailer, EVENT_PHASE, replay.log_entry(entry))
        replay.at(trailer, EVENT_PHASE,
                  replay.judge(index, released, status, result,
                               summaries[index]))

        # Count the matched tracks when the match beat is formed, just ahead of the trailer
        matched = result.matching.matched
        if matched:
            replay.at(trailer, EVENT_PHASE,
                      lambda cycle, amount=matched: replay.registers.count(
                          "tracks_matched", amount=amount))

    # Output events
    for cycle, _, name in fifo.events:
        replay.at(cycle, EVENT_PHASE,
                  replay.counter(name, None, SECTOR_CAUSES.get(name, ())))
    for packet in fifo.sent:
        if packet.kind != R.KIND_STATUS:
            continue
        replay.at(packet.cycles[-1], EVENT_PHASE,
                  replay.counter("frames_sent"))
        for cycle in packet.cycles[R.TRACK_BEATS]:
            replay.at(cycle, EVENT_PHASE, replay.counter("tracks_sent"))

    # Test events
    for event in events:
        if event.kind == "write":
            replay.at(event.cycle, WRITE_PHASE, replay.bus_write(event))
        else:
            replay.at(event.cycle, EVENT_PHASE, replay.hardware(event))

    replay.run()
    return RunState(replay.registers, replay.spy, summaries,
                    [flag for flag, _ in late], replay.frozen,
                    replay.responses)


def ded_beat(beat, data_bits):
    """The beat a double-bit FIFO upset sends: data as read, ecc_error set.

    data_bits are the flipped bits that fall in the 64 data bits.
    """
    data = beat.data
    for bit in data_bits:
        data ^= 1 << bit
    return R.Beat(data, beat.user | 1 << 3, beat.last)
