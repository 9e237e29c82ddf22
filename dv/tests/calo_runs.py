"""Cluster lane, prediction tables and frame timing for the cluster matching tests."""

import numpy as np

from fsymodel import lanes as LN
from fsymodel import output as O
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import stream as S

import calo_spec as CS
import polar_runs as PR
import share_ports as SP
from scoreboard import Expected

# Hit frames start this far ahead of the bench, so that a cluster frame can complete a
# frame period or more before the first anchor
CLUSTER_LEAD = 160
MASK32 = 0xFFFFFFFF


# Beat edits

def bad_crc(beats):
    beats[-1] ^= 1
    return beats


def bad_trailer_marker(beats):
    beats[-1] ^= 1 << 50
    return beats


def wrong_lane_id(beats):
    beats[0] = (beats[0] & ~(0xFF << 40)) | (3 << 40)
    return beats


def bad_header_marker(beats):
    beats[0] ^= 1 << 48
    return beats


def truncated(count):
    def edit(beats):
        return beats[:count]
    return edit


def spare_bits_flags(beats):
    """Fill the header's flag bits, keeping the cluster beats, with the CRC made right."""
    beats[0] |= 0xC3 << 32
    beats[-1] = LN.trailer_beat(CS.CALO_LANE, LN.crc32(beats[:-1]))
    return beats


def spare_bits(beats):
    """Fill the header flags and bits 62:48 of every cluster beat, with the CRC made right."""
    beats[0] |= 0xA5 << 32
    for index in range(1, CS.CLUSTERS + 1):
        beats[index] |= (0x1234 + index) << 48
    beats[-1] = LN.trailer_beat(CS.CALO_LANE, LN.crc32(beats[:-1]))
    return beats


class CaloTest(PR.SpreadTest):
    """Frames of chosen tracks, cluster frames on the seventh lane, everything against the model."""

    WATCHDOG = 120_000

    def start_calo(self):
        self.start_polar()
        self.calo_word = 0

    def send_cluster_frame(self, number, clusters, last, edit=None):
        """Drive a cluster frame whose trailer the block samples in cycle `last`.

        edit(beats) may return changed beats, fewer of them for a frame cut short. Return the
        beats driven.
        """
        beats = CS.cluster_frame(number, clusters)
        if edit is not None:
            beats = edit(list(beats))
        self.bench.drive_calo(zip(range(last - len(beats) + 1, last + 1), beats))
        return beats

    async def calo_ctrl(self, word, settle=SP.CLEAR):
        cycle = await self.write_ok(CS.CALO_CTRL, word)
        self.calo_word = word
        self.logger.info(f"CALO_CTRL {word:#010x} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    async def load_predict(self, bank, table, previous=None):
        """Write the entries of a prediction table that differ from `previous` (zero when None)."""
        previous = previous or CS.ZERO_TABLE
        writes = 0
        for index, (entry, old) in enumerate(zip(table, previous)):
            for j, (word, old_word) in enumerate(zip(entry.words(), old.words())):
                if word != old_word:
                    await self.write_ok(CS.predict_address(bank, index, j), word)
                    writes += 1
        self.logger.info(f"{writes} prediction table words into bank {bank}")
        return writes

    async def read_predict(self, bank):
        table = []
        for index in range(CS.ENTRIES):
            words = [await self.bus.read_ok(CS.predict_address(bank, index, j)) for j in range(2)]
            table.append(CS.Entry.from_words(*words))
        return table

    async def setup_layout(self, codes, table, bank=1, polar_words=None, bins=PR.SPREAD_BINS):
        """Load the code layout, its codes and a prediction table into a bank and swap it in."""
        self.layout = PR.CodeLayout(self.build, self.rng)
        self.codes = codes
        self.tables = self.layout.tables(codes)
        await self.wait_init()
        await self.scrub_ctrl(False)
        await self.load_bank(bank, self.tables, polar_words,
                             bins if polar_words is not None else None)
        await self.load_predict(bank, table)
        await self.swap_with_frame()

    async def setup_default(self, ctrl=None, bank=1):
        """Sixteen tracks of random codes, a random prediction table and CALO_CTRL set."""
        codes = [(int(self.rng.integers(-30000, 30001)), int(self.rng.integers(-20000, 20001)),
                  int(self.rng.integers(-20000, 20001))) for _ in range(PR.CodeLayout.TRACKS)]
        self.table = random_table(self.rng)
        await self.setup_layout(codes, self.table, bank)
        self.calo_word = CS.calo_ctrl(True, 8, 1000) if ctrl is None else ctrl
        await self.calo_ctrl(self.calo_word)

    def content(self, table=None, ctrl=None, count=CS.CLUSTERS):
        """Clusters around the predictions of the layout's tracks."""
        tracks = [codes + (False,) for codes in self.codes]
        return near_clusters(self.rng, tracks, table or self.table,
                             self.calo_word if ctrl is None else ctrl, count)

    def send_clusters(self, sends, cadence=True):
        """Drive cluster frames; return their arrivals for the buffer rule.

        Each send is (number, clusters, trailer cycle, edit). An edit that spoils the CRC or the
        trailer makes the frame bad in its trailer cycle. Consecutive trailers must lie at least
        26 cycles apart unless cadence is False.
        """
        arrivals = []
        previous = None
        for number, clusters, cycle, edit in sorted(sends, key=lambda send: send[2]):
            if cadence and previous is not None:
                assert cycle - previous >= CS.CADENCE_MIN, \
                    f"cluster trailers in cycles {previous} and {cycle} break the cadence"
            assert previous is None or cycle - previous >= CS.CLUSTER_FRAME_BEATS, \
                f"cluster frames ending in cycles {previous} and {cycle} overlap"
            previous = cycle
            self.send_cluster_frame(number, clusters, cycle, edit)
            good = edit in (None, spare_bits, spare_bits_flags)
            arrivals.append(CS.Arrival(cycle, number, good, tuple(clusters)))
        return arrivals

    def intents_of(self, arrivals, released, first, table=None, ctrl=None):
        """Intents of frames first, first + 1, ... from the buffer rule over their deadlines.

        Return (intents, rule).
        """
        rule = CS.BufferRule()
        deadlines = [CS.Deadline(frame.deadline, frame.frame, frame.release) for frame in released]
        outcomes = rule.run(arrivals, deadlines)
        intents = {}
        for index, (copied, cause) in enumerate(outcomes):
            clusters = None if copied is None else list(copied.clusters)
            intents[first + index] = Intent(clusters, cause, table or self.table,
                                            self.calo_word if ctrl is None else ctrl)
        return intents, rule

    # Timing of the hit frames
    def frame_timing(self):
        """The model's released frames of the hit lanes so far, in release order."""
        return self.timing()

    def send_frames(self, planes, start=None, edit=None):
        """Schedule hit frames; return their numbers and the model's timing of each."""
        start = self.bench.cycle + CLUSTER_LEAD if start is None else start
        numbers, last = self.run.send(planes, start=start, edit=edit)
        released = self.frame_timing()[-len(planes):]
        return numbers, released, last

    # Model
    def expect(self, lanes=None, share=None, schedule=None, calo=None):
        """Model every driven beat under the recorded writes, the cluster lane included."""
        schedule = schedule or self.schedule
        share = share if share is not None else self.ports.share_input()
        calo = calo if calo is not None else self.bench.calo_samples()
        frames, stats = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build, None,
                                    schedule, time_en=schedule.time_en, share=share, calo=calo)
        sent, counters = O.run_output(frames, self.bench.ready_function())
        self.logger.info(f"model: {len(frames)} frames released, "
                         f"{stats['sector']['discarded']} discarded, {cluster_summary(frames)}")
        return Expected(frames, stats, sent, counters)

    async def check(self, expected=None, problems=(), **options):
        """Records, registers and log against the model, then the cluster lane's counters.

        expected reuses a model run, and problems found before are reported with the others.
        """
        for text in problems:
            self.logger.error(text)
        if expected is not None:
            self.expect = lambda *args, **kwargs: expected
        try:
            expected, packets = await super().check(**options)
        finally:
            self.__dict__.pop("expect", None)
        problems = list(problems) + await self.check_calo_counters(expected)
        self.fail_on(problems)
        return expected, packets

    async def check_calo_counters(self, expected, label=""):
        """The cluster lane's eight lane counters against the model."""
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                      build=self.build, ready=self.bench.ready_function())
        problems = []
        got = [await self.bus.read_ok(CS.LANE_COUNTER_BASE + 4 * k) for k in range(8)]
        want = [state.registers.read(CS.LANE_COUNTER_BASE + 4 * k)[0] for k in range(8)]
        self.logger.info(f"{label}cluster lane counters {got}, the model says {want}")
        if got != want:
            problems.append(f"{label}cluster lane counters {got}, the model says {want}")
        return problems


def cluster_summary(frames):
    """A short line on the cluster states of the model's frames."""
    states = {}
    for _, _, result in frames:
        matching = result.matching
        key = "off" if not matching.enable else "present" if matching.present else \
            ("none", "missing", "bad")[matching.cause]
        states[key] = states.get(key, 0) + 1
    return "clusters " + ", ".join(f"{count} {name}" for name, count in sorted(states.items()))


# Packets

def frame_packets(packets):
    """Received frame packets by frame number; a repeated number keeps every packet in order."""
    found = {}
    for packet in packets:
        if R.split_tuser(packet[0].user)[0] == R.KIND_STATUS:
            found.setdefault(packet[0].data & MASK32, []).append(packet)
    return found


def track_codes(result):
    """(momentum, polar, azimuth, coef_error) of each track of a frame result, as matched."""
    return [(t.momentum, t.polar, t.azimuth, t.coef_error) for t in result.tracks]


def random_clusters(rng, count=CS.CLUSTERS, energy=(0, 4000)):
    clusters = []
    for _ in range(count):
        clusters.append(CS.Cluster(bool(rng.random() < 0.85), int(rng.integers(*energy)),
                                   int(rng.integers(CS.CODE_MIN, CS.CODE_MAX + 1)),
                                   int(rng.integers(CS.CODE_MIN, CS.CODE_MAX + 1)),
                                   int(rng.integers(0, 1 << 15))))
    return clusters


def near_clusters(rng, tracks, table, ctrl, count=CS.CLUSTERS, spread=1.5, energy=(0, 4000)):
    """Clusters around the predictions of random tracks, inside and just outside their windows."""
    _, mom_shift, _ = CS.split_ctrl(ctrl)
    clusters = []
    for _ in range(count):
        if not tracks or rng.random() < 0.2:
            clusters += random_clusters(rng, 1, energy)
            continue
        momentum, polar, azimuth, _ = tracks[int(rng.integers(0, len(tracks)))]
        prediction = CS.predict(momentum, polar, azimuth, table, mom_shift)
        dp = int(rng.integers(-1, 2) * rng.integers(0, int(prediction.polar_half * spread) + 2))
        da = int(rng.integers(-1, 2) * rng.integers(0, int(prediction.azimuth_half * spread) + 2))
        clusters.append(CS.Cluster(bool(rng.random() < 0.9), int(rng.integers(*energy)),
                                   int(np.clip(prediction.azimuth + da, CS.CODE_MIN, CS.CODE_MAX)),
                                   int(np.clip(prediction.polar + dp, CS.CODE_MIN, CS.CODE_MAX)),
                                   int(rng.integers(0, 1 << 15))))
    return clusters


def random_table(rng, offset=600, half=(0, 400)):
    return [CS.Entry(int(rng.integers(-offset, offset + 1)), int(rng.integers(-offset, offset + 1)),
                     int(rng.integers(*half)), int(rng.integers(*half))) for _ in range(CS.ENTRIES)]


class Intent:
    """What the specification gives one released frame: its clusters, their cause and setting.

    clusters is None when the clusters are absent. table is the prediction table of the
    frame's bank and ctrl its CALO_CTRL snapshot.
    """

    def __init__(self, clusters, cause, table, ctrl, tracking=True):
        self.clusters = clusters
        self.cause = cause
        self.table = table
        self.ctrl = ctrl
        self.tracking = tracking


def sent_frames(expected):
    """The model's frame packets by release index."""
    return {packet.source: packet for packet in expected.sent
            if packet.kind == R.KIND_STATUS and packet.source is not None}


def spec_problems(expected, intents, coverage=None, label=""):
    """Compare the model's match beat and trailer bits 63:2 with the specification's rule.

    intents maps a release index to its Intent. Return the problems.
    """
    problems = []
    packets = sent_frames(expected)
    for index, intent in intents.items():
        released, status, result = expected.frames[index]
        packet = packets.get(index)
        if packet is None:
            problems.append(f"{label}frame {released.frame:#x} (release {index}) was not sent")
            continue
        tracks = track_codes(result)
        tracking = not status.tracking_off
        clusters = intent.clusters
        if clusters is not None:
            clusters = list(clusters) + [CS.INVALID] * (CS.CLUSTERS - len(clusters))
        matches = CS.match_frame(tracks, clusters, intent.table, intent.ctrl, tracking)
        want_trailer = CS.trailer_word(intent.ctrl, clusters is not None, intent.cause,
                                       clusters, matches) >> 2
        want_match = CS.match_word(matches)
        got_trailer = packet.beats[-1].data >> 2
        got_match = packet.beats[-2].data
        if (got_trailer, got_match) != (want_trailer, want_match):
            problems.append(f"{label}frame {released.frame:#x} (release {index}): the model gives "
                            f"trailer bits 63:2 {got_trailer:#x} and match beat {got_match:#x}, "
                            f"the specification {want_trailer:#x} and {want_match:#x}")
        if coverage is not None:
            coverage.frame(tracks, clusters, intent.table, intent.ctrl, tracking)
    return problems
