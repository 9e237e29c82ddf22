"""Directed cases of the cluster matching at the ports: rule edges, review findings, lane errors."""

import copy

import pyuvm

from fsymodel import output as O
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import stream as S

import calo_runs as CR
import polar_runs as PR
import calo_spec as CS
import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS
from calo_runs import Intent
from calo_spec import Cluster, Entry
from scoreboard import Expected, split_packets
from test_share_latency import late_timing

BUILDS = ["large", "small"]

PERIOD = 32
# Trailer of an on-time cluster frame, before the anchor of its frame
ON_TIME = -8


def cluster(polar, azimuth, energy=1000, valid=True, spare=0):
    return Cluster(valid, energy, azimuth, polar, spare)


# Arithmetic edges, phase A: MOM_SHIFT 0, small windows, seven placements per track
A_MOMENTA = (0, 1, 14, 15, 16, 32767, -1, -2, -15, -16, -32768, -32767, 7, -7, 100, -100)
A_TRACKS = [(m, -22000 + 3000 * t, -18000 + 2500 * t) for t, m in enumerate(A_MOMENTA)]
A_TABLE = [Entry(37 * e - 500, 300 - 23 * e, 40 + e, 60 + 2 * e) for e in range(CS.ENTRIES)]
A_CTRL = CS.calo_ctrl(True, 0, 1000)
A_FRAMES = 14
PLACEMENTS = ("polar edge", "azimuth edge", "tie", "nearer later", "energy", "invalid", "outside")


def placement(kind, prediction, e_min):
    """Two clusters around a prediction and the place of the one that must match (or None)."""
    p, a = prediction.polar, prediction.azimuth
    hp, ha = prediction.polar_half, prediction.azimuth_half
    if kind == "polar edge":
        return [cluster(p - hp - 1, a), cluster(p + hp, a + 1)], 1
    if kind == "azimuth edge":
        return [cluster(p, a + ha + 1), cluster(p + 1, a - ha)], 1
    if kind == "tie":
        return [cluster(p + 2, a - 1), cluster(p - 1, a + 2)], 0
    if kind == "nearer later":
        return [cluster(p + 2, a - 1), cluster(p - 1, a + 1)], 1
    if kind == "energy":
        return [cluster(p, a, energy=e_min - 1), cluster(p + 1, a, energy=e_min)], 1
    if kind == "invalid":
        return [cluster(p, a, valid=False), cluster(p, a - 1, energy=CS.ENERGY_MAX)], 1
    return [cluster(p + hp + 1, a), cluster(p, a - ha - 1)], None


def phase_a_frames():
    """Per frame the 16 clusters and the wanted match of the eight tracks it serves."""
    _, mom_shift, e_min = CS.split_ctrl(A_CTRL)
    frames = []
    for frame in range(A_FRAMES):
        clusters, wanted = [], {}
        for track in range(8 * (frame % 2), 8 * (frame % 2) + 8):
            kind = PLACEMENTS[(frame // 2 + track) % len(PLACEMENTS)]
            prediction = CS.predict(*A_TRACKS[track], A_TABLE, mom_shift)
            placed, winner = placement(kind, prediction, e_min)
            wanted[track] = None if winner is None else len(clusters) + winner
            clusters += placed
        frames.append((clusters, wanted))
    return frames


# Phase B: MOM_SHIFT 15 and the extremes of offsets, half-windows and codes
B_TRACKS = [(32767, 32767, -32768), (0, -32768, 32767), (-1, 100, -100), (-32767, 32767, -32768),
            (-32768, 0, 0), (-32768, -32768, -32768), (1, -32768, 0), (-32768, 32767, 32767),
            (-16384, 0, 0), (16384, -32768, 32767), (-2, 32767, 32767), (-32768, 1, -1),
            (32767, 0, 0), (-3, -5, 7), (-32768, -1, 1), (2, 5, -5)]
B_TABLE = [Entry()] * CS.ENTRIES
B_TABLE[0] = Entry(32767, -32768, CS.HALF_MAX, CS.HALF_MAX)
B_TABLE[16] = Entry(-32768, 32767, 0, 0)
B_TABLE[17] = Entry(0, 0, 32767, 32767)
B_CTRL = CS.calo_ctrl(True, 15, 1)
B_FRAMES = [
    # Exact-point windows, both edges of the widest window and a difference past 17 bits
    [cluster(-32768, 32767), cluster(-1, -1), cluster(-32668, 32667)],
    # Distances of 65,535 and 65,536 for track 6
    [cluster(32767, 0), cluster(32767, -1), cluster(-32768, -32768), cluster(32767, 32767)],
    # Half-window 32,767: on the edge and one past it
    [cluster(-1, -32768), cluster(0, -32768), cluster(0, 32767)],
    [cluster(-32768, -1), cluster(32767, -32768)],
    # Energy 0 below E_MIN 1 and an invalid cluster, both at exact points
    [cluster(-1, -1, energy=0), cluster(-1, -1, valid=False, energy=5)],
]

# Phase C: MOM_SHIFT 4, E_MIN 0xFFFF, all clusters qualifying or none, shared clusters
C_MOMENTA = (0, 15, 16, 31, 32, 100, 239, 240, -1, -15, -16, -47, -48, -200, -239, -240)
C_TRACKS = [(m, 1000 + 4000 * (t // 4), -9000 + 5000 * (t % 4)) for t, m in enumerate(C_MOMENTA)]
C_TRACKS[1] = (15, 1010, -8990)
C_TABLE = [Entry(11 * e, -13 * e, 100, 120) for e in range(CS.ENTRIES)]
C_CTRL = CS.calo_ctrl(True, 4, CS.ENERGY_MAX)
COEF_ERROR_TRACK = 9
COEF_ERROR_BITS = (3, 21)


def at_prediction(track, dp=0, da=0, **fields):
    _, mom_shift, _ = CS.split_ctrl(C_CTRL)
    prediction = CS.predict(*C_TRACKS[track], C_TABLE, mom_shift)
    return cluster(prediction.polar + dp, prediction.azimuth + da, **fields)


def phase_c_frames():
    top = CS.ENERGY_MAX
    # The coefficient error gives track 9 zero codes: place a cluster at that prediction
    zero = CS.predict(0, 0, 0, C_TABLE, CS.split_ctrl(C_CTRL)[1])
    return [
        [at_prediction(t, 3, -2, energy=top, spare=t) for t in range(16)],
        [at_prediction(t, energy=top, valid=False) for t in range(16)],
        [at_prediction(t, energy=top - 1) for t in range(16)],
        [at_prediction(0, 5, -5, energy=top), at_prediction(5, energy=top),
         cluster(zero.polar, zero.azimuth, energy=top)],
    ]


@pyuvm.test()
class test_calo_arithmetic_edges(CR.CaloTest):
    """The matching rule at its edges, in three bank phases of 16 tracks with chosen codes.

    Each track's class gives its three codes, and each phase loads a shadow bank with the
    classes and a prediction table and swaps it in. Phase A (MOM_SHIFT 0, E_MIN 1,000) has both
    charges and momentum bins 0 to 15 with |m| = 32,768, and small windows around which each
    frame places, for eight tracks, a cluster on the window edge and one past it, a tie of
    distances, a nearer cluster at a higher index, energies E_MIN and one below, an invalid
    cluster at the prediction, or two clusters just outside. Phase B (MOM_SHIFT 15) has
    offsets of -32,768 and 32,767, half-windows 0, 32,767 and 0xFFFF, predictions outside 16
    bits, differences outside 17 bits and distances across 65,536. Phase C (MOM_SHIFT 4,
    E_MIN 0xFFFF) has all 16 clusters qualifying, none valid, none qualifying, several tracks
    on one cluster, a track with a coefficient error, a frame without a cluster frame, a frame
    without tracks and one with tracking off. Every record, counter and log entry is checked
    with the model, and the model's match beats and trailers with the specification's rule.
    """

    SEED = 201

    async def body(self):
        self.start_calo()
        build = self.build
        await self.wait_init()
        await self.scrub_ctrl(False)
        self.layout = PR.CodeLayout(build, self.rng)
        self.intents = {}
        self.previous = {}

        # Phase A
        await self.phase(0, A_TRACKS, A_TABLE, A_CTRL)
        a_frames = phase_a_frames()
        a_first = len(self.timing())
        await self.frames([clusters for clusters, _ in a_frames], A_TABLE, A_CTRL)

        # Phase B
        await self.phase(1, B_TRACKS, B_TABLE, B_CTRL)
        await self.frames(B_FRAMES, B_TABLE, B_CTRL)

        # Phase C, then a frame without tracks and one with tracking off
        await self.phase(2, C_TRACKS, C_TABLE, C_CTRL, upset=COEF_ERROR_TRACK)
        c_sets = phase_c_frames()
        await self.frames(c_sets + [None], C_TABLE, C_CTRL)
        await self.frames([c_sets[0]], C_TABLE, C_CTRL, planes=[TS.empty_plane(build)])
        self.track = 0
        await self.ctrl()
        await self.bench.wait_cycles(SP.CLEAR)
        await self.frames([c_sets[0]], C_TABLE, C_CTRL)

        expected = self.expect()
        coverage = CS.EdgeCoverage()
        problems = CR.spec_problems(expected, self.intents, coverage)

        # Check the placements of phase A against the model's frames
        sent = CR.sent_frames(expected)
        for offset, (_, wanted) in enumerate(a_frames):
            packet = sent.get(a_first + offset)
            if packet is None:
                continue
            mask = packet.beats[-1].data >> 16 & 0xFFFF
            for track, index in wanted.items():
                got = packet.beats[-2].data >> (4 * track) & 0xF if mask >> track & 1 else None
                if got != index:
                    problems.append(f"phase A frame {offset} track {track}: the model matches "
                                    f"{got}, the placement wants {index}")
        self.logger.info("edges reached: " + ", ".join(f"{name} {count}" for name, count
                                                        in coverage.seen.items()))
        missing = coverage.missing()
        if missing:
            problems.append(f"edges not reached: {', '.join(missing)}")
        await self.check(expected=expected, problems=problems)

    async def phase(self, number, codes, table, ctrl, upset=None):
        """Load a shadow bank with the codes and the table, swap it in and set CALO_CTRL."""
        bank = 1 - number % 2
        tables = self.layout.tables(codes)
        old_tables, old_table = self.previous.get(bank, (None, None))
        await self.load_bank(bank, tables, previous=old_tables)
        await self.load_predict(bank, table, old_table)
        self.previous[bank] = (tables, table)
        if upset is not None:
            await self.upset(bank, (self.layout.classes[upset], 0), COEF_ERROR_BITS, store="coef")
        await self.swap_with_frame()
        await self.calo_ctrl(ctrl)
        self.logger.info(f"phase {number} in bank {bank}, CALO_CTRL {ctrl:#x}")

    async def frames(self, cluster_sets, table, ctrl, planes=None):
        """Send a frame for each cluster set (None for no cluster frame), clusters on time."""
        first = len(self.timing())
        planes = planes or [self.layout.hits] * len(cluster_sets)
        numbers, released, last = self.send_frames(planes)
        for index, (number, frame, clusters) in enumerate(zip(numbers, released, cluster_sets)):
            if clusters is not None:
                self.send_cluster_frame(number, clusters, frame.anchor + ON_TIME)
            cause = CS.CAUSE_NONE if clusters is not None else CS.CAUSE_MISSING
            self.intents[first + index] = Intent(clusters, cause, table, ctrl)
        await self.bench.wait_until(last + 1)
        await self.drain()
        return numbers


class CaseTest(CR.CaloTest):
    """Frames of the default layout with numbers of the test's choice and planned clusters."""

    def send_numbered(self, numbers, start=None):
        """Send one frame per number, 32 cycles apart, with the layout's hits.

        Return the model's timing of the frames and the last lane cycle.
        """
        start = self.bench.cycle + CR.CLUSTER_LEAD if start is None else start
        runs = [[numbers[0]]]
        for number in numbers[1:]:
            if number == (runs[-1][-1] + 1) & CR.MASK32:
                runs[-1].append(number)
            else:
                runs.append([number])
        last = None
        offset = 0
        for run in runs:
            self.run.number = run[0]
            _, last = self.run.send([self.layout.hits] * len(run), start=start + PERIOD * offset)
            offset += len(run)
        released = self.timing()[-len(numbers):]
        assert [frame.frame for frame in released] == list(numbers), \
            f"released {[frame.frame for frame in released]}"
        return released, last

    async def finish(self, arrivals, first, extra=(), frames=None):
        """Wait for the stream, then check the model against the buffer rule and the block
        against the model. Return (expected, intents, rule)."""
        await self.bench.wait_until(max(a.cycle for a in arrivals) + 1)
        await self.drain()
        intents, rule = self.intents_of(arrivals, self.timing(), 0)
        intents = {index: intent for index, intent in intents.items() if index >= first}
        expected = self.expect()
        problems = CR.spec_problems(expected, intents) + list(extra)
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                         build=self.build, ready=self.bench.ready_function())
        problems += self.rule_counts(expected, rule) + summary_problems(state, intents)
        await self.check(expected=expected, problems=problems, frames=frames)
        return expected, intents, rule

    def rule_counts(self, expected, rule):
        """CALO_LATE and CALO_REPLACED events of the model against the buffer rule's counts."""
        late = expected.stats["sector"]["calo_late"]
        replaced = expected.stats["sector"]["calo_replaced"]
        self.logger.info(f"buffer rule: {rule.late} late and {rule.replaced} replaced, the model "
                         f"counts {late} and {replaced}")
        if (late, replaced) != (rule.late, rule.replaced):
            return [f"the model counts {late} late and {replaced} replaced cluster frames, the "
                    f"buffer rule {rule.late} and {rule.replaced}"]
        return []


def cause_names(intents, indexes):
    return ["present" if intents[i].clusters is not None else
            ("none", "missing", "bad")[intents[i].cause] for i in indexes]


@pyuvm.test()
class test_calo_c1_restart_and_repeat(CaseTest):
    """C1: a sector number restart and a repeated number with every cluster buffer in use.

    Frames 1,003 to 1,008 are followed by 0 to 3, 3 again and 4 to 25. Each cluster frame
    arrives five cycles after the deadline of the frame released four before its own, so all
    four buffers hold a frame at every deadline and the clusters of 0 and 1 wait through 1,008's
    deadline. Frame 2's cluster frame is replaced on the lane by one for 1,009, which this block
    never releases. The second 3's cluster frame replaces the first one's buffer (a held number),
    so the first 3 uses the newer clusters and the second 3 has none. Frame 11's cluster frame
    comes one cycle before frame 7's deadline, while four buffers are full, and replaces the
    earliest arrival (frame 7's), and frame 12's comes in the cycle of frame 8's deadline and
    takes the buffer that this deadline uses. Both arrived no later than the deadline four
    frames before their own, so both are freed at the third deadline after it and their frames
    find no clusters. Frame 19's slot carries a frame for 2,000, and frame 23's comes in the
    cycle of frame 19's deadline with all four buffers full: that deadline uses no stored
    frame, so it replaces the earliest arrival, the frame for 2,000, and counts it, although
    the same deadline would have freed it. Every record, counter and log entry is checked with
    the model, and the model's clusters and causes with the buffer rule.
    """

    SEED = 202
    NUMBERS = (1003, 1004, 1005, 1006, 1007, 1008, 0, 1, 2, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12,
               13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25)
    AHEAD = 4
    AFTER = 5
    STALE = {2: 1009, 19: 2000}

    async def body(self):
        self.start_calo()
        await self.setup_default()
        first = len(self.timing())
        released, _ = self.send_numbered(self.NUMBERS)
        index = {number: i for i, number in reversed(list(enumerate(self.NUMBERS)))}
        second_three = index[3] + 1

        # Place every cluster frame after the deadline four frames before its own
        sends = []
        for k, frame in enumerate(released):
            if k >= self.AHEAD:
                cycle = released[k - self.AHEAD].deadline + self.AFTER
            else:
                cycle = frame.deadline - self.AHEAD * PERIOD + self.AFTER
            number = frame.frame
            if number in self.STALE:
                number = self.STALE[number]
            if number == 11:
                cycle = released[k - self.AHEAD].deadline - 1
            if number in (12, 23):
                cycle = released[k - self.AHEAD].deadline
            sends.append((number, self.content(), cycle, None))
        arrivals = self.send_clusters(sends)
        expected, intents, rule = await self.finish(arrivals, first, frames=len(self.NUMBERS))

        # Check the buffer rule's outcome as the case intends it
        states = cause_names(intents, range(first, first + len(released)))
        self.logger.info(f"frames {list(self.NUMBERS)}: {states}")
        absent = {k for k, state in enumerate(states) if state != "present"}
        want = {index[n] for n in (2, 7, 11, 12, 19, 23)} | {second_three}
        problems = []
        if absent != want:
            problems.append(f"clusters absent for frames {sorted(absent)}, want {sorted(want)}")
        if intents[first + index[3]].clusters != list(sends[second_three][1]):
            problems.append("the first frame 3 does not use the second cluster frame 3")
        if (rule.late, rule.replaced) != (0, 3):
            problems.append(f"buffer rule: {rule.late} late, {rule.replaced} replaced")
        restarts = [k for k, (_, status, _) in enumerate(expected.frames[first:])
                    if k and status.restart]
        if restarts != [index[0], second_three]:
            problems.append(f"restart set on frames {restarts}")
        self.fail_on(problems)


def summary_problems(state, intents):
    """Summary bits 18:17 of the model's frames against the causes of the intents."""
    problems = []
    for index, intent in intents.items():
        enable = CS.split_ctrl(intent.ctrl)[0]
        want = intent.cause if enable and intent.clusters is None else 0
        got = state.summaries[index] >> CS.SUMMARY_CALO_SHIFT & 3
        if got != want:
            problems.append(f"release {index}: the model's summary gives cause {got}, want {want}")
    return problems


def chained(sends, pinned=None):
    """Cluster sends spaced by the cadence, in cycle order.

    Each trailer is moved later as the cadence needs. With `pinned`, the send of that frame
    number keeps its cycle, the sends before it move earlier and those after it later.
    """
    ordered = sorted(sends, key=lambda send: send[2])
    cycles = [send[2] for send in ordered]
    start = next((k for k, send in enumerate(ordered) if send[0] == pinned), 0)
    for k in range(start + 1, len(ordered)):
        cycles[k] = max(cycles[k], cycles[k - 1] + CS.CADENCE_MIN)
    for k in range(start - 1, -1, -1):
        cycles[k] = min(cycles[k], cycles[k + 1] - CS.CADENCE_MIN)
    return [(number, clusters, cycle, edit)
            for (number, clusters, _, edit), cycle in zip(ordered, cycles)]


@pyuvm.test()
class test_calo_c2_causes(CaseTest):
    """C2: a late cluster frame and CRC errors, each cause on its own frame only.

    Frame 3's cluster frame arrives one cycle after its deadline: it is counted in CALO_LATE,
    frame 3 gets the cause missing and frame 4, whose clusters came before, stays clean. An
    early cluster frame for frame 14 with a CRC error completes two cycles before frame 13's
    release, while frame 13's clusters are present: frame 13 gets no cause and frame 14, whose
    only cluster frame was the bad one, is missing, not bad. Frame 18's own cluster frame has a
    CRC error within the contract, so frame 18 is bad. Frame 22's cluster frame has a CRC error
    decided exactly in the release cycle of frame 21, which has no cluster frame, so frame 21
    is bad and frame 22 missing. Trailers, summaries, log entries, interrupt cause 12 and
    CALO_ABSENT are checked with the model, and the model's causes with the buffer rule.
    """

    SEED = 203
    FRAMES = 28
    LATE = 3
    EARLY_BAD = 13
    EARLY_FOR = 14
    OWN_BAD = 18
    EDGE_ABSENT = 21
    EDGE_BAD = 22

    async def body(self):
        self.start_calo()
        await self.setup_default()
        await self.write_ok(self.regs.IRQ_ENABLE, CS.IRQ_CALO)
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)

        # Desired trailer cycles: on time, with the exceptions of the case
        sends = []
        for k, frame in enumerate(released):
            cycle = frame.anchor + ON_TIME
            edit = None
            if k == self.LATE:
                cycle = frame.deadline + 1
            elif k == self.LATE + 1:
                cycle = frame.anchor - PERIOD
            elif self.EARLY_BAD - 5 <= k <= self.EARLY_BAD:
                cycle = frame.anchor + max(ON_TIME - 6 * (k - self.EARLY_BAD + 5), -PERIOD)
            elif k in (self.EARLY_FOR, self.EDGE_ABSENT):
                continue
            elif k == self.OWN_BAD:
                edit = CR.bad_crc
            elif k == self.EDGE_BAD:
                cycle = released[self.EDGE_ABSENT].release
                edit = CR.bad_crc
            sends.append((numbers[k], self.content(), cycle, edit))
        sends.append((numbers[self.EARLY_FOR], self.content(),
                      released[self.EARLY_BAD].release - 2, CR.bad_crc))
        sends = chained(sends)
        for number, _, cycle, edit in sends:
            k = numbers.index(number)
            if edit is None and k != self.LATE:
                assert cycle <= released[k].deadline, \
                    f"frame {k}'s clusters come after its deadline"
        bad = {numbers.index(number): cycle for number, _, cycle, edit in sends if edit}
        assert released[self.EARLY_BAD - 1].release < bad[self.EARLY_FOR] \
            <= released[self.EARLY_BAD].release
        assert bad[self.EDGE_BAD] == released[self.EDGE_ABSENT].release
        arrivals = self.send_clusters(sends)
        expected, intents, _ = await self.finish(arrivals, first, frames=self.FRAMES)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states: {states}")
        want = ["present"] * self.FRAMES
        want[self.LATE] = want[self.EARLY_FOR] = want[self.EDGE_BAD] = "missing"
        want[self.OWN_BAD] = want[self.EDGE_ABSENT] = "bad"
        self.fail_on([f"the buffer rule gives {states}, the case wants {want}"]
                     if states != want else [])


@pyuvm.test()
class test_calo_c3_emin_snapshot(CaseTest):
    """C3: E_MIN written between a cluster frame's arrival and its frame's close.

    Each frame's cluster frame arrives 40 cycles before its anchor, before the previous frame's
    close. E_MIN is then written just after the previous frame's close, so the write lands
    after the arrival and well before the frame's own close and applies to it, and the next
    write lands before the frame's deadline but after its close and must not apply. The E_MIN
    values run over 0, 0xFFFF and values on both sides of cluster energies. Every frame's
    count of qualifying clusters and matches must follow its own snapshot.
    """

    SEED = 204
    E_MIN = (500, 1500, 0, 0xFFFF, 1000, 1001, 999, 3000, 200, 0, 2500, 700, 1200, 64)
    EARLY = -40
    MOM_SHIFT = 8

    async def body(self):
        self.start_calo()
        await self.setup_default(CS.calo_ctrl(True, self.MOM_SHIFT, self.E_MIN[0]))
        first = len(self.timing())
        count = len(self.E_MIN)
        numbers, released, last = self.send_frames([self.layout.hits] * count)
        sends = []
        for number, frame, e_min in zip(numbers, released, self.E_MIN):
            clusters = self.content()
            # Put energies exactly at E_MIN and one below in every frame
            clusters[0] = CS.Cluster(True, e_min, clusters[0].azimuth, clusters[0].polar)
            clusters[1] = CS.Cluster(True, max(e_min - 1, 0), clusters[1].azimuth,
                                     clusters[1].polar)
            sends.append((number, clusters, frame.anchor + self.EARLY, None))
        arrivals = self.send_clusters(sends)

        # Write each frame's E_MIN just after the previous close
        ctrls = [self.calo_word]
        for k in range(1, count):
            await self.bench.wait_until(released[k - 1].close + 1)
            ctrl = CS.calo_ctrl(True, self.MOM_SHIFT, self.E_MIN[k])
            answered = await self.calo_ctrl(ctrl, settle=0)
            assert arrivals[k].cycle < answered <= released[k].close - SP.CLEAR, \
                f"E_MIN {self.E_MIN[k]} answered in cycle {answered}, frame {k} closes in " \
                f"{released[k].close}, its clusters came in {arrivals[k].cycle}"
            assert answered < released[k - 1].deadline
            ctrls.append(ctrl)
        self.calo_word = ctrls[-1]
        await self.bench.wait_until(last + 1)
        await self.drain()

        intents, rule = self.intents_of(arrivals, self.timing(), 0)
        intents = {index: intents[index] for index in range(first, first + count)}
        for k, ctrl in enumerate(ctrls):
            intents[first + k].ctrl = ctrl
        expected = self.expect()
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                         build=self.build, ready=self.bench.ready_function())
        problems = CR.spec_problems(expected, intents) + summary_problems(state, intents)
        counts = [CS.qualifying_count(intent.clusters, CS.split_ctrl(intent.ctrl)[2])
                  for intent in intents.values()]
        self.logger.info(f"qualifying clusters per frame {counts}")
        if len(set(counts)) < 4:
            problems.append(f"the E_MIN values give too few different counts: {counts}")
        await self.check(expected=expected, problems=problems, frames=count)


@pyuvm.test()
class test_calo_c4_contract_ends(CaseTest):
    """C4: cluster frames at both ends of the contract, past the anchor, at and after the deadline.

    The trailers of successive cluster frames come 32 cycles before the anchor, at the anchor,
    one cycle after it, 20 and 40 after, one cycle before the cluster deadline and in its very
    cycle (used at once), then one cycle past the deadline (late, counted in CALO_LATE and the
    frame missing). Two frames follow without cluster frames while the lane recovers its
    cadence, and the lane returns to the contract. Every frame must still leave exactly L cycles
    after its anchor, and every record must be the model's.
    """

    SEED = 205
    # Offsets from the anchor; "D" is the cluster deadline
    OFFSETS = (-32, -26, -20, -14, -8, -2, 0, 1, 20, 40, "D-1", "D", "D+1", None, None, -16, -22,
               -28, -32, -32, 0, 0)
    LATE = 12

    async def body(self):
        self.start_calo()
        await self.setup_default()
        first = len(self.timing())
        count = len(self.OFFSETS)
        numbers, released, _ = self.send_frames([self.layout.hits] * count)
        sends = []
        for number, frame, offset in zip(numbers, released, self.OFFSETS):
            if offset is None:
                continue
            if isinstance(offset, str):
                cycle = frame.deadline + {"D-1": -1, "D": 0, "D+1": 1}[offset]
            else:
                cycle = frame.anchor + offset
            sends.append((number, self.content(), cycle, None))
        deadline = released[0].deadline - released[0].anchor
        assert deadline == CS.DEADLINE_AFTER_ANCHOR[self.build.name], \
            f"the model's cluster deadline lies {deadline} cycles after the anchor"
        arrivals = self.send_clusters(sends)
        expected, intents, rule = await self.finish(arrivals, first, frames=count)

        states = cause_names(intents, range(first, first + count))
        want = ["present" if offset is not None else "missing" for offset in self.OFFSETS]
        want[self.LATE] = "missing"
        self.logger.info(f"cluster states {states}")
        problems = [] if states == want else [f"the buffer rule gives {states}, want {want}"]
        if rule.late != 1:
            problems.append(f"the buffer rule counts {rule.late} late frames")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_c5_matching_off(CaseTest):
    """C5: matching off while clusters arrive on time, late, replaced and with CRC errors.

    CALO_CTRL holds E_MIN and MOM_SHIFT with EN clear, and the refinement is on, so every
    trailer must have bit 0 set and bits 63:2 zero and every match beat must be zero. Nothing
    may be logged and interrupt cause 12 must stay clear, CALO_ABSENT and TRACKS_MATCHED must
    read zero, while CALO_LATE, CALO_REPLACED and the cluster lane's CRC and sequence counters
    count as the model says.
    """

    SEED = 206
    FRAMES = 18
    LATE = 6
    REPLACED = 12
    BAD = 14

    async def body(self):
        self.start_calo()
        await self.setup_default(CS.calo_ctrl(False, 5, 777))
        await self.polar_ctrl(True)
        await self.write_ok(self.regs.IRQ_ENABLE, CS.IRQ_CALO)
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)
        sends = []
        for k, (number, frame) in enumerate(zip(numbers, released)):
            cycle = frame.anchor + ON_TIME
            if k == self.LATE:
                cycle = frame.deadline + 1
            elif k in (self.LATE + 1, self.LATE + 2):
                continue
            elif k == self.REPLACED:
                sends.append((number, self.content(), frame.anchor - 3 * PERIOD, None))
            sends.append((number, self.content(), cycle, CR.bad_crc if k == self.BAD else None))
        arrivals = self.send_clusters(chained(sends))
        await self.bench.wait_until(max(a.cycle for a in arrivals) + 1)
        await self.drain()

        # Read the registers before the check pops the log
        counters = await self.bus.calo_counters()
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        log = await self.bus.read_ok(self.regs.LOG_STATUS)
        packets = CR.frame_packets(split_packets(self.bench.beats)[0])
        problems = []
        for number in numbers:
            for packet in packets.get(number, []):
                trailer, match = packet[-1].data, packet[-2].data
                if trailer != 1 or match:
                    problems.append(f"frame {number:#x}: trailer {trailer:#x}, match beat "
                                    f"{match:#x}")
        expected, intents, rule = await self.finish(arrivals, first, frames=self.FRAMES,
                                                    extra=problems)
        problems = []
        self.logger.info(f"counters {counters}, IRQ_STATUS {irq:#x}, LOG_STATUS {log:#x}; buffer "
                         f"rule: {rule.late} late, {rule.replaced} replaced")
        if counters["CALO_ABSENT"] or counters["TRACKS_MATCHED"]:
            problems.append(f"counters with matching off: {counters}")
        if not (counters["CALO_LATE"] and counters["CALO_REPLACED"]) or not rule.late \
                or not rule.replaced:
            problems.append(f"late and replaced frames not counted: {counters}")
        if irq & CS.IRQ_CALO or log & RG.LOG_COUNT_MASK:
            problems.append(f"IRQ_STATUS {irq:#x}, LOG_STATUS {log:#x} with matching off")
        self.fail_on(problems)


def stray_beat(cycle):
    """A cluster beat outside any frame."""
    return [[cycle, CS.Cluster(True, 1234, -5, 5).beat()]]


@pyuvm.test()
class test_calo_lane_errors(CaseTest):
    """The cluster receiver's errors: CRC and trailer marker, time-out, framing, cadence, HUNT.

    Cluster frames come on time except where the case needs otherwise. Frame 2 has a wrong CRC
    and frame 4 a wrong trailer marker. Frame 6 stops after seven cluster beats, so the lane
    times out in RECEIVE, and frame 7's header comes in the cycle right after the time-out.
    A cluster beat after frame 9's trailer is a framing error in IDLE, frame 11's trailer comes
    20 cycles after frame 10's (a cadence error, the frame used), frame 12's header carries
    lane id 3 and frame 14's header a wrong marker, both framing errors in IDLE whose frames
    are ignored in HUNT. Frame 17's frame has a wrong CRC within the contract, so frame 17 is
    bad, and a cluster beat in HUNT after it is ignored. After frame
    19 the lane is silent for three frames and unlocks in IDLE without an error. STATUS bit 14
    is read while the lane is unlocked and while it is locked. The lane counters, the causes
    and every record are checked with the model, and the causes with the buffer rule.
    """

    SEED = 207
    FRAMES = 26

    async def body(self):
        self.start_calo()
        await self.setup_default()
        await self.write_ok(self.regs.IRQ_ENABLE, CS.IRQ_CALO)
        first = len(self.timing())
        numbers, released, last = self.send_frames([self.layout.hits] * self.FRAMES)
        anchors = [frame.anchor for frame in released]
        deadline = released[0].deadline - anchors[0]
        sends = []
        bad = []
        raw = []

        def good(k, offset=ON_TIME, edit=None):
            sends.append((numbers[k], self.content(), anchors[k] + offset, edit))

        for k in (0, 1, 3, 5, 8, 10, 13, 15, 16, 23, 24, 25):
            good(k, -6 if k == 8 else ON_TIME)
        good(2, edit=CR.bad_crc)
        good(4, edit=CR.bad_trailer_marker)
        good(7, 0)
        good(9)
        good(11, -20)
        good(17, edit=CR.bad_crc)
        good(18)
        good(19)

        # Cut frame 6 short: the time-out ends in the cycle before frame 7's header
        cut = CS.cluster_frame(numbers[6], self.content())[:8]
        start = anchors[7] - CS.CLUSTER_FRAME_BEATS + 1 - 32 - len(cut)
        raw += [[start + i, beat] for i, beat in enumerate(cut)]
        bad.append(CS.Arrival(start + len(cut) - 1 + 32, numbers[6], False))

        # Framing errors in IDLE: a stray beat, a wrong lane id, a wrong header marker
        raw += stray_beat(anchors[9] + ON_TIME + 3)
        bad.append(CS.Arrival(anchors[9] + ON_TIME + 3, good=False))
        for k, edit in ((12, CR.wrong_lane_id), (14, CR.bad_header_marker)):
            beats = edit(CS.cluster_frame(numbers[k], self.content()))
            trailer = anchors[k] + ON_TIME
            raw += [[trailer - len(beats) + 1 + i, beat] for i, beat in enumerate(beats)]
            bad.append(CS.Arrival(trailer - len(beats) + 1, numbers[k], False))

        # A stray beat in HUNT after frame 17's bad frame
        raw += stray_beat(anchors[17] + ON_TIME + 3)

        arrivals = self.send_clusters(sends, cadence=False) + bad
        self.bench.drive_calo(raw)
        self.logger.info(f"frame 6 cut short from cycle {start}, time-out in cycle {bad[0].cycle}")

        # Read STATUS with the lane unlocked after frame 19, then locked at frame 23
        await self.bench.wait_until(anchors[19] + 85)
        unlocked = await self.bus.read_ok(self.regs.STATUS)
        await self.bench.wait_until(anchors[23] + 10)
        locked = await self.bus.read_ok(self.regs.STATUS)
        expected, intents, rule = await self.finish(arrivals, first, frames=self.FRAMES)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states {states}; STATUS {unlocked:#x} then {locked:#x}")
        problems = []
        absent = {2, 4, 6, 12, 14, 17, 20, 21, 22}
        for k, state in enumerate(states):
            if (state != "present") != (k in absent):
                problems.append(f"frame {k}: {state}")
        if states[17] != "bad":
            problems.append(f"frame 17 is {states[17]}, not bad")
        if unlocked & CS.STATUS_CALO_LOCKED or not locked & CS.STATUS_CALO_LOCKED:
            problems.append(f"STATUS {unlocked:#x} while unlocked, {locked:#x} while locked")
        lane = expected.stats["calo"]
        if lane["cadence"] != 1 or lane["timeout"] != 1 or lane["crc"] != 6:
            problems.append(f"the model's cluster lane counters {lane}")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_lane_late_early_loss(CaseTest):
    """The cluster lane one frame late, lost for five frames, then one frame early.

    Frames 4 to 8 take their clusters 24 cycles after the anchor, in the next frame's slot but
    before the deadline, so they are used. The lane is then silent for frames 9 to 13 and
    unlocks, and from frame 14 on it sends each frame 40 cycles before its anchor, in the
    previous frame's slot, until it returns to the contract at frame 20. The first good frame
    after the loss must be used at once, so every record is bit-exact with clusters present
    from frame 14 on, and the loss is counted as one sequence error.
    """

    SEED = 208
    FRAMES = 26
    LATE = range(4, 9)
    LOST = range(9, 14)
    EARLY = range(14, 20)

    async def body(self):
        self.start_calo()
        await self.setup_default()
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)
        sends = []
        for k, (number, frame) in enumerate(zip(numbers, released)):
            if k in self.LOST:
                continue
            offset = PERIOD + ON_TIME if k in self.LATE else \
                ON_TIME - PERIOD if k in self.EARLY else ON_TIME
            sends.append((number, self.content(), frame.anchor + offset, None))
        arrivals = self.send_clusters(sends)
        expected, intents, _ = await self.finish(arrivals, first, frames=self.FRAMES)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states {states}")
        want = ["missing" if k in self.LOST else "present" for k in range(self.FRAMES)]
        problems = [] if states == want else [f"the buffer rule gives {states}, want {want}"]
        lane = expected.stats["calo"]
        if lane["sequence"] != 1:
            problems.append(f"the model counts {lane['sequence']} sequence errors")
        self.fail_on(problems)


class GapTest(CaseTest):
    """Cluster frames with idle cycles between their beats under a LANE_TIMEOUT of its own."""

    TIMEOUT = 8

    def expect(self, lanes=None, share=None, schedule=None, calo=None):
        schedule = schedule or self.schedule
        share = share if share is not None else self.ports.share_input()
        calo = calo if calo is not None else self.bench.calo_samples()
        frames, stats = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build,
                                       None, schedule, self.TIMEOUT, time_en=schedule.time_en,
                                       share=share, calo=calo)
        sent, counters = O.run_output(frames, self.bench.ready_function())
        self.logger.info(f"model with LANE_TIMEOUT {self.TIMEOUT}: {len(frames)} frames released, "
                         f"{CR.cluster_summary(frames)}")
        return Expected(frames, stats, sent, counters)

    def timing(self, lanes=None):
        frames, _ = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build, None,
                                   copy.deepcopy(self.schedule), self.TIMEOUT,
                                   share=SH.ShareInput())
        return [released for released, _, _ in frames]

    async def body(self):
        self.start_calo()
        await self.wait_init()
        await self.write_ok(RG_LANE_TIMEOUT, self.TIMEOUT)
        await self.setup_default()
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)
        anchors = [frame.anchor for frame in released]
        limit = self.TIMEOUT
        raw = []
        arrivals = []

        def frame_cycles(trailer, gaps):
            """Beat cycles of a frame ending in `trailer` with gaps[index] idle cycles before
            beat index."""
            cycles = []
            cycle = trailer
            for index in range(CS.CLUSTER_FRAME_BEATS - 1, -1, -1):
                cycles.append(cycle)
                cycle -= 1 + gaps.get(index, 0)
            return cycles[::-1]

        def place(k, trailer, gaps, keep=CS.CLUSTER_FRAME_BEATS):
            clusters = self.content()
            beats = CS.cluster_frame(numbers[k], clusters)
            cycles = frame_cycles(trailer, gaps)
            raw.extend([c, b] for c, b in list(zip(cycles, beats))[:keep])
            return cycles, clusters

        # Frame 0: the longest gaps that keep the frame, before cluster beat 5 and the trailer
        cycles, clusters = place(0, anchors[0] + ON_TIME, {5: limit - 1, 17: limit - 1})
        arrivals.append(CS.Arrival(cycles[-1], numbers[0], True, tuple(clusters)))
        # Frame 1: a gap of exactly LANE_TIMEOUT before cluster beat 9 times the frame out, and
        # its later beats fall into HUNT
        start = cycles[-1] + 8
        cycles, _ = place(1, start + CS.CLUSTER_FRAME_BEATS - 1 + limit, {9: limit})
        arrivals.append(CS.Arrival(cycles[8] + limit, numbers[1], False))
        # Frame 2: gaps of one cycle everywhere, as late as its deadline allows
        gaps = {index: 1 for index in range(1, CS.CLUSTER_FRAME_BEATS)}
        trailer = max(anchors[2] + ON_TIME, cycles[-1] + 1 + 2 * CS.CLUSTER_FRAME_BEATS)
        assert trailer <= released[2].deadline, "frame 2's cluster frame comes after its deadline"
        cycles, clusters = place(2, trailer, gaps)
        arrivals.append(CS.Arrival(cycles[-1], numbers[2], True, tuple(clusters)))
        # Frames 3 and up: as early as the lane allows, two of them with a gap of LANE_TIMEOUT - 1
        # after the header
        previous = cycles[-1]
        for k in range(3, self.FRAMES):
            gaps = {1: limit - 1} if k in (7, 12) else {}
            trailer = max(anchors[k] + ON_TIME, previous + CS.CADENCE_MIN,
                          previous + CS.CLUSTER_FRAME_BEATS + sum(gaps.values()) + 1)
            cycles, clusters = place(k, trailer, gaps)
            arrivals.append(CS.Arrival(cycles[-1], numbers[k], True, tuple(clusters)))
            previous = cycles[-1]
        self.bench.drive_calo(raw)
        expected, intents, _ = await self.finish(arrivals, first, frames=self.FRAMES)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states {states}")
        lane = expected.stats["calo"]
        problems = []
        if states[1] == "present" or any(s != "present" for k, s in enumerate(states) if k != 1):
            problems.append(f"the buffer rule gives {states}")
        if lane["timeout"] != 1:
            problems.append(f"the model's cluster lane counters {lane}")
        self.fail_on(problems)


RG_LANE_TIMEOUT = 0x028


@pyuvm.test()
class test_calo_gaps_timeout_8(GapTest):
    """Idle cycles inside cluster frames against a LANE_TIMEOUT of 8.

    Frame 0's cluster frame has gaps of 7 cycles before a cluster beat and before its trailer
    and is kept. Frame 1's has a gap of exactly 8 before a cluster beat, so the lane times out
    in RECEIVE in the eighth idle cycle, counts it and hunts, and the rest of that frame is
    ignored. Frame 2's has an idle cycle before every beat, and the frames after it come as
    early as the lane allows, two of them with a gap of 7 cycles after the header. Every record
    and the lane's counters are checked with a model run at the same time-out.
    """

    SEED = 209
    TIMEOUT = 8
    FRAMES = 14


@pyuvm.test()
class test_calo_gaps_timeout_40(GapTest):
    """The gaps of test_calo_gaps_timeout_8 against a LANE_TIMEOUT of 40, with gaps of 39 and 40."""

    SEED = 210
    TIMEOUT = 40
    FRAMES = 14


@pyuvm.test()
class test_calo_late_window(CaseTest):
    """Cluster frames for frames whose deadlines passed one, two and three frames before.

    Each round sends the on-time frames and then an extra cluster frame numbered for the frame
    whose deadline came one, two or three deadlines before its arrival. The first two are late
    and counted in CALO_LATE, the third is stored and freed at the fourth deadline after its
    arrival without a count, and none of them may change a frame. Two more come for the last
    frame in the cycle right after its deadline, and for the frame two back in the cycle of a
    deadline, which is not yet one of the deadlines before the arrival. A last one comes in the
    cycle of its own frame's deadline, which uses it at once and frees the stored one.
    """

    SEED = 217
    FRAMES = 40
    # (frame index of the extra arrival, deadlines back, cycles after the deadline it follows)
    EXTRA = ((5, 1, 3), (11, 2, 3), (17, 3, 3), (23, 1, 1), (29, 2, 0), (35, 1, 0))

    async def body(self):
        self.start_calo()
        await self.setup_default()
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)
        extra = {}
        for k, back, after in self.EXTRA:
            # The extra frame follows the deadline of frame k - 1, naming frame k - back
            extra[k] = (numbers[k - back], released[k - 1].deadline + after)
        sends = []
        extras = set()
        # A frame after which an extra comes takes its own clusters early, so that the extra keeps
        # its cycle in the small build too
        early = {k for k, _, _ in self.EXTRA}
        for k, (number, frame) in enumerate(zip(numbers, released)):
            own = frame.anchor + (-PERIOD if k in early else ON_TIME)
            sends.append((number, self.content(), own, None))
            if k in extra:
                clusters = self.content()
                extras.add(id(clusters))
                sends.append((extra[k][0], clusters, extra[k][1], None))
        placed = chained(sends)
        for number, clusters, cycle, _ in placed:
            k = numbers.index(number)
            if id(clusters) in extras:
                assert any(cycle == c for _, c in extra.values()), \
                    f"the extra cluster frame for frame {k} moved to cycle {cycle}"
            elif cycle > released[k].deadline:
                raise AssertionError(f"frame {k}'s cluster frame moved past its deadline")
        arrivals = self.send_clusters(placed)
        expected, intents, rule = await self.finish(arrivals, first, frames=self.FRAMES)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states {states}; buffer rule {rule.late} late")
        problems = []
        if any(state != "present" for state in states):
            problems.append(f"the buffer rule gives {states}")
        if rule.late != sum(1 for _, back, after in self.EXTRA if back <= 2 and back + after > 1):
            problems.append(f"the buffer rule counts {rule.late} late frames")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_waited_releases(CaseTest):
    """Cluster deadlines and bad windows of frames whose release waits.

    In each of three groups four lanes of frame T stop short and time out, so T is released 40
    cycles after its anchor, and frame T+1, sent 26 cycles after T on two lanes only, is held
    by the 24-cycle release floor, so each deadline moves with its release. In the first group
    T's cluster frame arrives one cycle before its moved deadline and T+1's in the cycle of
    its deadline. In the second T's arrives one cycle after its deadline (late), T+1's has a
    CRC error decided after T+1's anchor but before its release, and T+2 has none, so T+1 is
    bad and T+2 missing, since the window of bad frames ends at the release. In the third T's
    arrives in its deadline's cycle and T+1's one cycle before. The other frames take theirs on
    time or as soon as the lane's cadence allows. Every record must be the model's.
    """

    SEED = 218
    FRAMES = 24
    GROUPS = (3, 10, 17)

    async def body(self):
        self.start_calo()
        await self.setup_default()
        first = len(self.timing())
        numbers, released, _ = self.send_frames(
            [self.layout.hits] * self.FRAMES,
            edit=lambda plan: late_timing(plan, self.GROUPS, 2))
        normal = CS.DEADLINE_AFTER_ANCHOR[self.build.name]
        waits = [frame.deadline - frame.anchor - normal for frame in released]
        self.logger.info(f"deadline shifts {waits}")

        # Fix the cluster frames of each group, then fit the others around them
        t1, t2, t3 = self.GROUPS
        fixed = {t1: (released[t1].deadline - 1, None), t1 + 1: (released[t1 + 1].deadline, None),
                 t2: (released[t2].deadline + 1, None),
                 t2 + 1: (released[t2 + 1].release - 2, CR.bad_crc), t2 + 2: None,
                 t3: (released[t3].deadline, None), t3 + 1: (released[t3 + 1].deadline - 1, None)}
        assert released[t2 + 1].anchor < released[t2 + 1].release - 2, \
            f"frame {t2 + 1} is released at its anchor"
        sends = [(released[k].frame, self.content(), cycle, edit)
                 for k, place in fixed.items() if place is not None for cycle, edit in [place]]
        taken = [cycle for _, _, cycle, _ in sends]
        for k in range(self.FRAMES):
            if k in fixed:
                continue
            cycle = released[k].anchor + ON_TIME
            while any(abs(cycle - other) < CS.CADENCE_MIN for other in taken):
                cycle = max(other for other in taken if abs(cycle - other) < CS.CADENCE_MIN) \
                    + CS.CADENCE_MIN
            if cycle <= released[k].deadline:
                sends.append((released[k].frame, self.content(), cycle, None))
                taken.append(cycle)
        arrivals = self.send_clusters(sends, cadence=False)
        expected, intents, rule = await self.finish(arrivals, first)

        states = cause_names(intents, range(first, first + self.FRAMES))
        self.logger.info(f"cluster states {states}")
        want = {t1: "present", t1 + 1: "present", t2: "missing", t2 + 1: "bad", t2 + 2: "missing",
                t3: "present", t3 + 1: "present"}
        problems = [f"frame {k}: {states[k]}, want {state}" for k, state in want.items()
                    if states[k] != state]
        if min(waits[t] for t in self.GROUPS) < 30:
            problems.append(f"deadline shifts {waits}")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_refined_tracks(CaseTest):
    """Matching on the refined polar code, and refinement table errors on matched tracks.

    Sixteen tracks each read their own refinement word with the refinement on, and each frame
    puts a cluster exactly at every track's prediction from its refined polar code, where the
    fitted code would miss the narrow windows. Then one bit is flipped in the word of track 7
    (corrected, still matched) and two bits in the word of track 15, whose codes become zero
    with coef_error set, so it must not match even the cluster placed at the prediction of zero
    codes. Every record and counter is checked with the model and the matches with the rule.
    """

    SEED = 220
    WINDOW = 40
    MOM_SHIFT = 8

    async def body(self):
        self.start_calo()
        self.layout = PR.CodeLayout(self.build, self.rng)
        self.codes = PR.spread_codes(self.rng)
        self.tables = self.layout.tables(self.codes)
        reads = [PR.word_index(p, a, PR.SPREAD_BINS) for _, p, a in self.codes]
        words = PR.sparse_table(self.rng, reads)
        self.table = [CS.Entry(int(self.rng.integers(-300, 300)), int(self.rng.integers(-300, 300)),
                               self.WINDOW, self.WINDOW) for _ in range(CS.ENTRIES)]
        await self.wait_init()
        await self.scrub_ctrl(False)
        await self.load_bank(1, self.tables, words, PR.SPREAD_BINS)
        await self.load_predict(1, self.table)
        await self.swap_with_frame()
        await self.polar_ctrl(True)
        self.calo_word = CS.calo_ctrl(True, self.MOM_SHIFT, 0)
        await self.calo_ctrl(self.calo_word)

        # Put a cluster at each refined prediction, and one at the prediction of zero codes
        refined = [(m, PR.spec_refine(p, a, False, PR.SPREAD_BINS, int(words[index]))[0], a)
                   for (m, p, a), index in zip(self.codes, reads)]
        moved = sum(abs(r[1] - c[1]) > 2 * self.WINDOW for r, c in zip(refined, self.codes))
        clusters = []
        for codes in refined:
            prediction = CS.predict(*codes, self.table, self.MOM_SHIFT)
            clusters.append(CS.Cluster(True, 100, prediction.azimuth, prediction.polar))
        zero = CS.predict(0, 0, 0, self.table, self.MOM_SHIFT)
        clusters[14] = CS.Cluster(True, 100, zero.azimuth, zero.polar)
        self.logger.info(f"the refinement moves {moved} of 16 tracks out of their windows")

        first = len(self.timing())
        await self.frames_with(clusters, 2)
        await self.upset(1, reads[7], (4,))
        await self.upset(1, reads[15], (2, 29))
        await self.bench.wait_cycles(SP.CLEAR)
        await self.frames_with(clusters, 2)
        expected = self.expect()
        problems = []
        sent = CR.sent_frames(expected)
        for k in range(4):
            packet = sent[first + k]
            mask = packet.beats[-1].data >> 16 & 0xFFFF
            if bool(mask >> 15 & 1) != (k < 2) or mask & 0x3FFF != 0x3FFF:
                problems.append(f"frame {k}: the model's matched mask {mask:#06x}")
        if moved < 8:
            problems.append(f"the refinement moves only {moved} tracks")
        await self.check(expected=expected, problems=problems)

    async def frames_with(self, clusters, count):
        numbers, released, last = self.send_frames([self.layout.hits] * count)
        for number, frame in zip(numbers, released):
            self.send_cluster_frame(number, clusters, frame.anchor + ON_TIME)
        await self.bench.wait_until(last + 1)
        await self.drain()


@pyuvm.test()
class test_calo_lookalike_beats(CaseTest):
    """Cluster beats that carry the header or trailer marker with lane id 6 in bits 63:40.

    A valid cluster with bits 62:48 of 0x75A1 or 0x75AE and an energy of 0x06xx reads as a
    header or a trailer of the cluster lane in its top bits. Such clusters sit at the
    predictions of tracks in every frame, in the first and last cluster places and between,
    and the headers carry flag bits, so the receiver must take them as clusters by their place
    in the frame. Every frame must find all its clusters present and match them.
    """

    SEED = 223
    FRAMES = 8
    MARKERS = (0x75A1, 0x75AE)

    async def body(self):
        self.start_calo()
        await self.setup_default(CS.calo_ctrl(True, 8, 0x0600))
        first = len(self.timing())
        numbers, released, _ = self.send_frames([self.layout.hits] * self.FRAMES)
        sends = []
        for k, (number, frame) in enumerate(zip(numbers, released)):
            clusters = []
            for place in range(CS.CLUSTERS):
                codes = self.codes[(place + k) % len(self.codes)]
                prediction = CS.predict(*codes, self.table, 8)
                clusters.append(CS.Cluster(True, 0x0600 + place, prediction.azimuth,
                                           prediction.polar, self.MARKERS[(place + k) % 2]))
            sends.append((number, clusters, frame.anchor + ON_TIME, CR.spare_bits_flags))
        arrivals = self.send_clusters(sends)
        expected, intents, _ = await self.finish(arrivals, first, frames=self.FRAMES)
        states = cause_names(intents, range(first, first + self.FRAMES))
        matched = [bin(CR.sent_frames(expected)[first + k].beats[-1].data >> 16 & 0xFFFF).count("1")
                   for k in range(self.FRAMES)]
        self.logger.info(f"cluster states {states}, matched tracks {matched}")
        self.fail_on([] if all(s == "present" for s in states) and min(matched) >= 8
                     else [f"states {states}, matched {matched}"])
