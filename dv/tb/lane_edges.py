"""Lane frames at header edges from a table, and the model's view of their headers."""

import csv
from pathlib import Path

from fsymodel import params as P
from fsymodel import records as R
from fsymodel import share as SH
from fsymodel import stream as S

import share_ports as SP
from lane_stim import random_hits

EDGES = Path(__file__).resolve().parent.parent / "tests" / "cases" / "lane_header_edges.csv"
FIRST = 1000
LEAD = 24
LANE = 5
TAKEN_CODES = (R.LANE_OK, R.LANE_CRC, R.LANE_MISALIGNED, R.LANE_SKEWED)


def header_edges(shape):
    """{frame: [header cycle or None per lane]} of one shape of the edge table."""
    rows = [line for line in EDGES.read_text().splitlines() if line and not line.startswith("#")]
    table = {}
    for row in csv.DictReader(rows):
        if row["shape"] != shape:
            continue
        table[int(row["frame"])] = [int(row[f"lane{lane}"]) if row[f"lane{lane}"] else None
                                    for lane in range(P.LANES)]
    assert table, f"no shape {shape} in {EDGES.name}"
    return table


def header_judgements(lanes, build, timeout, lane):
    """(cycle, completions counted) of every good header on `lane`, as the model's receiver judges it.

    The count includes the completions of a queued window until its hand-over, and a header
    is judged before the aligner closes a window in the same cycle.
    """
    receivers = [S.LaneReceiver(index, build.hit_beats, timeout) for index in range(P.LANES)]
    aligner = S.Aligner(receivers, build)
    by_cycle = {}
    for index, items in enumerate(lanes):
        for cycle, beat in items:
            by_cycle.setdefault(cycle, {})[index] = beat
    judged = []
    for cycle in range(min(by_cycle), max(by_cycle) + 2 * timeout):
        beats = by_cycle.get(cycle, {})
        receiver = receivers[lane]
        beat = beats.get(lane)
        if beat is not None and receiver.state != S.RECEIVE and receiver.good_header(beat, cycle) is not None:
            judged.append((cycle, receiver.waiting(cycle)))
        for each in receivers:
            each.step(cycle, beats.get(each.lane))
        aligner.step(cycle)
    return judged


class OverrunTest(SP.ShareTest):
    """Ten frames with the header edges of one shape, LANE_TIMEOUT 40, everything against the model.

    HEADER moves lane 5's header of frame MOVED to that cycle. The records, the share packets,
    the share, lane and sector counters, IRQ_STATUS and the log must equal the model's.
    """

    LANE_TIMEOUT = 40
    SHAPE = "handover"
    SHARE = SH.SEND_EN
    MOVED = FIRST + 9
    HEADER = None
    SEED = 71

    def place(self, plan, base):
        """Send every lane frame at its edge, and leave out those without one."""
        edges = header_edges(self.SHAPE)
        if self.HEADER is not None:
            edges[self.MOVED][LANE] = self.HEADER
        for lane_frames in plan.frames:
            for frame in lane_frames:
                edge = edges[frame.number][frame.lane]
                if edge is None:
                    frame.silence()
                else:
                    frame.shift(base + edge - frame.cycles[0])

    def trace(self, expected, base):
        """Log the model's closes, hand-overs and releases and how it judges lane 5's headers."""
        for released, _, _ in expected.frames:
            taken = released.lane_code[LANE] in TAKEN_CODES
            self.logger.info(f"model: frame {released.frame} closes in cycle {released.close - base}, "
                             f"hand-over {released.handover - base}, release {released.release - base}, "
                             f"codes {released.lane_code}, lane {LANE} "
                             f"{'handed over' if taken else 'gives nothing'}")
        trailers = [cycle - base for cycle, beat in self.run.lanes[LANE] if beat >> 48 == 0xF5AE]
        self.logger.info(f"lane {LANE} completes in cycles {trailers}")
        for cycle, count in header_judgements(self.run.lanes, self.build, self.LANE_TIMEOUT, LANE):
            verdict = "overrun" if count >= 2 else "frame started"
            self.logger.info(f"model: lane {LANE} header in cycle {cycle - base} counts {count} "
                             f"completions, {verdict}")

    async def body(self):
        self.start_share()
        await self.write_ok(self.regs.LANE_TIMEOUT, self.LANE_TIMEOUT)
        await self.share_ctrl(self.SHARE)
        self.run.number = FIRST
        hits = [random_hits(self.rng, self.build, tracks=(1, 3)) for _ in range(10)]
        base = self.bench.cycle + LEAD
        _, last = self.run.send(hits, start=base, edit=lambda plan: self.place(plan, base))
        self.logger.info(f"shape {self.SHAPE}, SHARE_CTRL {self.SHARE:#x}, LANE_TIMEOUT "
                         f"{self.LANE_TIMEOUT}, lane {LANE} header of frame {self.MOVED} in cycle "
                         f"{self.HEADER if self.HEADER is not None else header_edges(self.SHAPE)[self.MOVED][LANE]}, "
                         f"cycles counted from {base}")
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected = self.expect()
        self.trace(expected, base)
        self.check_model(expected, base)
        await self.check()

    def check_model(self, expected, base):
        """Check the shape of the run that the model gives."""
