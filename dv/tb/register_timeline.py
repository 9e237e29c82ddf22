"""Register model snapshots over a run, for bus reads made during traffic."""

import bisect

import fsy_regs as RG

# A counter may count its event later than the model stamps it (a frame's road errors are
# stamped at its release and read by the linker well after), but never after the frame's
# last beat, and never much earlier than the model
BEHIND = 160
AHEAD = 8


class Timeline:
    """Snapshots of the register model at the end of every cycle that has an event."""

    def __init__(self):
        self.cycles = []
        self.states = []

    def observe(self, cycle, registers, spy):
        log = registers.log
        head = (log[0].head0, log[0].head1) if log else None
        state = (tuple(registers.sector_counters), tuple(tuple(lane) for lane in registers.lane_counters),
                 registers.irq_status, len(log), registers.log_lost, head)
        if self.cycles and self.cycles[-1] == cycle:
            self.states[-1] = state
        else:
            self.cycles.append(cycle)
            self.states.append(state)

    def at(self, cycle):
        """The model state at the end of `cycle` (reset values before the first event)."""
        index = bisect.bisect_right(self.cycles, cycle) - 1
        if index < 0:
            return None
        return self.states[index]

    def span(self, first, last):
        """Every state from the end of `first` to the end of `last`."""
        begin = max(bisect.bisect_right(self.cycles, first) - 1, 0)
        end = bisect.bisect_right(self.cycles, last)
        return self.states[begin:end] or [self.at(first)]


def sector_value(state, index):
    return 0 if state is None else state[0][index]


def lane_value(state, lane, index):
    return 0 if state is None else state[1][lane][index]


def irq_value(state):
    return 0 if state is None else state[2]


def check_reads(timeline, reads, exclude=(), transfers=None):
    """Compare bus reads made during traffic with the model; return the problems.

    Each read is (what, key, first cycle, last cycle, value). Counters and sticky interrupt
    bits must lie between the model's values BEHIND cycles before the read and AHEAD cycles
    after it. A log head read must equal the model's head at some cycle of the read, since
    the test pops only while the log holds several entries.

    `transfers` maps a counter of transferred beats (FRAMES_SENT, TRACKS_SENT) to two sorted
    lists of cycles seen at the port: the cycle of each counted beat and the cycle of the last
    beat of its packet. Those counters are checked against the port, because the cycle of a
    beat held back by TREADY is not specified, and may count a packet's beats at its end.
    """
    transfers = transfers or {}
    problems = []
    for what, key, first, last, value in reads:
        low, high = timeline.at(first - BEHIND), timeline.at(last + AHEAD)
        where = f"cycles {first} to {last}"
        if what == "sector" and key in transfers:
            beats, ends = transfers[key]
            bounds = bisect.bisect_right(ends, first - AHEAD), bisect.bisect_right(beats, last)
            if not bounds[0] <= value <= bounds[1]:
                problems.append(f"{key} read {value} in {where}, the port saw {bounds[0]} to "
                                f"{bounds[1]} transferred")
            continue
        if what == "sector":
            if key in exclude:
                continue
            index = RG.SECTOR[key]
            bounds = sector_value(low, index), sector_value(high, index)
            if not bounds[0] <= value <= bounds[1]:
                problems.append(f"{key} read {value} in {where}, the model goes from {bounds[0]} "
                                f"to {bounds[1]}")
        elif what == "lane":
            lane, index = key
            bounds = lane_value(low, lane, index), lane_value(high, lane, index)
            if not bounds[0] <= value <= bounds[1]:
                problems.append(f"lane {lane} counter {index} read {value} in {where}, the model "
                                f"goes from {bounds[0]} to {bounds[1]}")
        elif what == "irq":
            floor, ceiling = irq_value(low), irq_value(high)
            if value & floor != floor or value & ~ceiling:
                problems.append(f"IRQ_STATUS read {value:#05x} in {where}, the model goes from "
                                f"{floor:#05x} to {ceiling:#05x}")
        elif what == "log_lost":
            bounds = (0 if low is None else low[4]), (0 if high is None else high[4])
            if not bounds[0] <= value <= bounds[1]:
                problems.append(f"LOG_STATUS lost count {value} in {where}, the model goes from "
                                f"{bounds[0]} to {bounds[1]}")
        elif what == "head":
            heads = {state[5] for state in timeline.span(first - AHEAD, last + AHEAD) if state}
            if value not in heads:
                shown = [(f"{head[0]:#x}", f"{head[1]:#x}") for head in heads if head is not None]
                problems.append(f"log head read ({value[0]:#x}, {value[1]:#x}) in {where}, the "
                                f"model holds {shown}")
    return problems
