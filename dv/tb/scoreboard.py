"""Expected records from the model and the record stream checks."""

from dataclasses import dataclass

from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import stream as S

import coverage_points as CV

MASK32 = 0xFFFFFFFF


def split_packets(beats):
    """Group beats into packets at TLAST; a trailing partial packet is returned apart."""
    packets, current = [], []
    for beat in beats:
        current.append(beat)
        if beat.last:
            packets.append(current)
            current = []
    return packets, current


@dataclass
class Expected:
    """Model output for one stretch of lane input."""

    frames: list
    stats: dict
    sent: list
    counters: dict


class Scoreboard:
    """Runs the model on the driven lanes and checks the received stream."""

    def __init__(self, build, logger):
        self.build = build
        self.log = logger
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    def expect(self, lanes, tables=None, cfg=None, timeout=32, ready=None, until=None,
               time_en=False, calo=None):
        """Run the lane, frame and output models.

        cfg may be a dict or a function of the close cycle, and time_en (DRIFT_CTRL.TIME_EN) a
        bool or a function of a header's cycle. calo holds the cluster lane's [cycle, beat]
        items.
        """
        tables = tables or F.Tables(self.build)
        cfg = cfg if cfg is not None else P.default_config()
        frames, stats = S.run_lanes(lanes, self.build, tables, cfg, timeout, until, time_en,
                                    calo=calo)
        sent, counters = O.run_output(frames, ready)
        CV.sample_frames(frames)
        self.log.info(f"model: {len(frames)} frames released, "
                      f"{stats['sector']['discarded']} discarded, "
                      f"{counters['fifo_dropped']} dropped")
        if stats["sector"]["union_frames"] or stats["sector"]["union_misses"]:
            self.log.info(f"model: {stats['sector']['union_frames']} frames with a union, "
                          f"{stats['sector']['union_misses']} without, "
                          f"{stats['sector']['repeats']} repeats")
        return Expected(frames, stats, sent, counters)

    # Checks
    def check_packets_formed(self, packets):
        """Every packet has the beat kinds and TLAST of its record type.

        A frame packet is two status beats, its track beats, the match beat and the trailer beat.
        """
        for index, packet in enumerate(packets):
            kinds = [R.split_tuser(b.user)[0] for b in packet]
            where = f"packet {index} (cycle {packet[0].cycle})"
            if kinds[0] in (R.KIND_GAP_FIFO, R.KIND_GAP_INPUT):
                if len(packet) != 1:
                    self.fail(f"{where}: gap packet of {len(packet)} beats")
                continue
            if kinds[0] != R.KIND_STATUS or len(packet) < R.FRAME_OVERHEAD \
                    or kinds[1] != R.KIND_STATUS:
                self.fail(f"{where}: frame packet does not start with two status beats: {kinds}")
                continue
            if any(k != R.KIND_TRACK for k in kinds[R.TRACK_BEATS]) or \
                    kinds[R.MATCH_BEAT] != R.KIND_STATUS or kinds[-1] != R.KIND_STATUS:
                self.fail(f"{where}: frame packet is not status, status, tracks, match, trailer: "
                          f"{kinds}")
            tracks = len(packet) - R.FRAME_OVERHEAD
            status = R.Status.unpack(packet[0].data, packet[1].data)
            if status.track_count != tracks:
                self.fail(f"{where}: track count {status.track_count} but {tracks} track beats")
            if packet[-1].data & R.TRAILER_RESERVED:
                self.fail(f"{where}: trailer {packet[-1].data:#x} has reserved bits set")
            if packet[-2].data >> (4 * tracks):
                self.fail(f"{where}: match beat {packet[-2].data:#x} has places past its "
                          f"{tracks} tracks")
            if any(b.user >> 2 & 1 for b in packet):
                self.fail(f"{where}: merged bit set in a frame packet")

    def check_exact(self, packets, expected, latency=True, latency_until=None, label=""):
        """Every packet equals the model's, in order; frame packets leave at their due cycle."""
        want = expected.sent
        if len(packets) != len(want):
            self.fail(f"{label}{len(packets)} packets received, the model sent {len(want)}")
        on_time = 0
        for index, (got, model) in enumerate(zip(packets, want)):
            beats = [(b.data, b.user, int(b.last)) for b in got]
            model_beats = [(b.data, b.user, int(b.last)) for b in model.beats]
            if beats != model_beats:
                self.fail(f"{label}packet {index}: received {self.describe(got)} "
                          f"expected {self.describe_model(model)}")
                if len(self.failures) > 20:
                    return on_time
                continue
            if latency_until is not None and model.due is not None and model.due >= latency_until:
                continue
            if latency and model.kind == R.KIND_STATUS and model.cycles and \
                    model.cycles[-1] == model.due:
                released = self.released_of(expected, index)
                if released is not None and released.late:
                    self.log.info(f"{label}late frame {model.frame:#x}: anchor {released.anchor}, "
                                  f"release {released.release}, last beat after "
                                  f"{got[-1].cycle - released.anchor} cycles")
                if released is not None and not released.late:
                    if got[-1].cycle != model.due:
                        self.fail(f"{label}frame {model.frame:#x}: last beat in cycle "
                                  f"{got[-1].cycle}, expected {model.due} (anchor "
                                  f"{released.anchor} + {S.LATENCY}), latency "
                                  f"{got[-1].cycle - released.anchor}")
                    else:
                        on_time += 1
        self.log.info(f"{label}{min(len(packets), len(want))} packets compared, "
                      f"{on_time} frame packets at latency {S.LATENCY}")
        return on_time

    @staticmethod
    def released_of(expected, packet_index):
        packet = expected.sent[packet_index]
        for released, _, _ in expected.frames:
            if released.frame == packet.frame and O.due_cycle(released) == packet.due:
                return released
        return None

    def check_invariants(self, packets, expected, drops_allowed=False, lost_allowed=False,
                         label=""):
        """Frame order, bit-exact frames and exact cover of every input frame number."""
        frames = expected.frames
        model_beats = []
        for released, status, result in frames:
            model_beats.append([(b.data, b.user, int(b.last))
                                for b in R.result_packet(status, result)])

        # Match frame packets to released frames in order
        position = 0
        delivered = {}
        place = {}
        gaps = []
        for order, packet in enumerate(packets):
            kind = R.split_tuser(packet[0].user)[0]
            if kind in (R.KIND_GAP_FIFO, R.KIND_GAP_INPUT):
                first, last = R.unpack_gap(packet[0].data)
                gaps.append((order, kind, first, last, bool(packet[0].user >> 2 & 1)))
                continue
            number = packet[0].data & MASK32
            found = None
            for index in range(position, len(frames)):
                if frames[index][0].frame == number:
                    found = index
                    break
            if found is None:
                self.fail(f"{label}status record of frame {number:#x} (cycle {packet[0].cycle}) "
                          f"is not a released frame in order")
                continue
            beats = [(b.data, b.user, int(b.last)) for b in packet]
            if beats != model_beats[found]:
                self.fail(f"{label}frame {number:#x}: received {self.describe(packet)} expected "
                          f"{model_beats[found]}")
            delivered[found] = order
            place[found] = order
            position = found + 1

        # Place every undelivered frame between its delivered neighbours
        missing = [i for i in range(len(frames)) if i not in delivered]
        if missing and not drops_allowed:
            self.fail(f"{label}{len(missing)} released frames missing, first "
                      f"{frames[missing[0]][0].frame:#x}")

        def bounds(index):
            before = max((place[i] for i in place if i < index), default=-1)
            after = min((place[i] for i in place if i > index), default=len(packets))
            return before, after

        # Cover every number exactly once
        merged = [g for g in gaps if g[4]]
        fifo_gaps = [g for g in gaps if g[1] == R.KIND_GAP_FIFO and not g[4]]
        input_gaps = [g for g in gaps if g[1] == R.KIND_GAP_INPUT and not g[4]]
        if fifo_gaps and not drops_allowed:
            self.fail(f"{label}{len(fifo_gaps)} FIFO-overflow gap records without backpressure")
        used = set()
        for index in [] if lost_allowed else missing:
            number = frames[index][0].frame
            holders = [g for g in fifo_gaps + merged if in_range(number, g[2], g[3])]
            before, after = bounds(index)
            holders = [g for g in holders if before < g[0] < after] or holders
            if len(holders) != 1 and not any(g[4] for g in holders):
                if len(self.failures) > 10:
                    continue
                self.fail(f"{label}dropped frame {number:#x} lies in {len(holders)} gap records")
            for g in holders:
                used.add(g)
                if not before < g[0] < after:
                    self.fail(f"{label}gap record for dropped frame {number:#x} is out of order")
        for g in [] if lost_allowed else fifo_gaps:
            if g not in used:
                self.fail(f"{label}FIFO gap record {g[2]:#x}..{g[3]:#x} covers no dropped frame")
                continue
            covered = [i for i in missing if in_range(frames[i][0].frame, g[2], g[3])]
            numbers = [frames[i][0].frame for i in covered]
            if (g[3] - g[2]) & MASK32 != len(numbers) - 1 or numbers[0] != g[2]:
                self.fail(f"{label}FIFO gap record {g[2]:#x}..{g[3]:#x} does not match "
                          f"the dropped frames {[hex(n) for n in numbers]}")
            for a, b in zip(numbers, numbers[1:]):
                if (b - a) & MASK32 != 1:
                    self.fail(f"{label}FIFO gap record {g[2]:#x}..{g[3]:#x} spans non-consecutive "
                              f"frames")
                    break

        # Input-loss gaps as the aligner formed them
        want = [(i, frames[i][0].gap) for i in range(len(frames)) if frames[i][0].gap]
        remaining = list(input_gaps)
        for index, (first, last) in want:
            match = [g for g in remaining if (g[2], g[3]) == (first, last)]
            before, after = bounds(index)
            if not match:
                if lost_allowed and index not in delivered:
                    continue
                if not any(in_range(first, g[2], g[3]) for g in merged):
                    self.fail(f"{label}input-loss gap {first:#x}..{last:#x} before frame "
                              f"{frames[index][0].frame:#x} is missing")
                continue
            ordered = [g for g in match if before < g[0] and (g[0] < after)]
            chosen = (ordered or match)[0]
            if not ordered:
                self.fail(f"{label}input-loss gap {first:#x}..{last:#x} is out of order")
            if index in delivered and chosen[0] > delivered[index]:
                self.fail(f"{label}input-loss gap {first:#x}..{last:#x} follows its frame")
            remaining.remove(chosen)
        for g in remaining:
            self.fail(f"{label}unexpected input-loss gap record {g[2]:#x}..{g[3]:#x}")
        self.log.info(f"{label}invariants: {len(delivered)} frames delivered bit-exact, "
                      f"{len(missing)} dropped, {len(fifo_gaps)} FIFO gap records, "
                      f"{len(input_gaps)} input-loss gap records, {len(merged)} merged")
        return delivered, missing, gaps

    @staticmethod
    def describe(packet):
        return [f"{b.data:#018x}/{b.user:x}/{int(b.last)}" for b in packet]

    @staticmethod
    def describe_model(model):
        return [f"{b.data:#018x}/{b.user:x}/{int(b.last)}" for b in model.beats]

    def assert_clean(self):
        assert not self.failures, (f"{len(self.failures)} scoreboard failures, first: "
                                   f"{self.failures[0]}")


def in_range(number, first, last):
    """True when `number` lies in the range first..last that runs upward modulo 2^32."""
    return (number - first) & MASK32 <= (last - first) & MASK32
