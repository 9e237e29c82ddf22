"""Cluster matching at the ports under swaps, register changes, resets, the spy and backpressure."""

import copy

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import output as O
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import stream as S

import calo_runs as CR
import calo_spec as CS
import fsy_regs as RG
import polar_runs as PR
import share_ports as SP
import test_polar as TP
import test_polar_cases as TPC
import track_stimulus as TS
from calo_runs import Intent
from frame_runs import FrameRun
from fsy_env import OKAY
from scoreboard import Scoreboard, split_packets
from test_share_latency import late_timing
from test_calo_cases import (CaseTest, ON_TIME, PERIOD, cause_names, chained,
                             summary_problems)

BUILDS = ["large", "small"]

SLVERR = 2
TABLE_BANK = 1 << 3
FIFO_FRAMES_MASK = 0x7F << RG.FIFO_FRAMES_SHIFT


def distinct_codes(rng):
    """Sixteen tracks whose momenta give 16 different entries at MOM_SHIFT 0."""
    momenta = list(range(8)) + [-(t - 7) for t in range(8, 16)]
    return [(momenta[t], -15000 + 2000 * t + int(rng.integers(-300, 300)),
             12000 - 1500 * t + int(rng.integers(-300, 300))) for t in range(16)]


def exact_cluster(codes, table, mom_shift=0):
    """A cluster at the prediction of a track's codes."""
    prediction = CS.predict(*codes, table, mom_shift)
    return CS.Cluster(True, 1000, prediction.azimuth, prediction.polar)


def bank_table(rng, shift):
    """A table whose offsets differ from bank to bank by `shift` codes."""
    return [CS.Entry(int(rng.integers(-200, 200)) + shift, int(rng.integers(-200, 200)) - shift,
                     int(rng.integers(60, 200)), int(rng.integers(60, 200)))
            for _ in range(CS.ENTRIES)]


@pyuvm.test()
class test_calo_swap_write_after(CaseTest):
    """A table swap with frames in flight, and a write to the old bank right after it completes.

    Both banks hold the same roads and classes, so every frame has the same 16 tracks, each on
    its own prediction entry, but their prediction tables differ. Each frame's clusters lie
    near the predictions of both banks. TABLE_SWAP is answered just after the close of frame
    F, the last frame on the old bank, so that frames before and after it are in flight, and
    the test then writes a new entry over the one that F's last track reads, back to back
    until the block stops refusing it, with the first try 0 to 3 cycles after the pending bit
    clears, then new entries for every other track. Each response must be the model's (SLVERR
    while the swap is pending), a write to the new active bank must be refused, and both banks
    must read back as the model holds them. No track of F may see a new entry: every record
    must be the model's, and the new entries must change F's matches. In a fifth round F has
    no tracks, and the swap must still complete when F leaves the matching.
    """

    SEED = 211
    BEFORE = 3
    AFTER = 3
    ROUNDS = 5
    RETRY_LIMIT = 400

    async def body(self):
        self.start_calo()
        codes = distinct_codes(self.rng)
        tables = {1: bank_table(self.rng, 0), 0: bank_table(self.rng, 150)}
        await self.setup_layout(codes, tables[1])
        await self.load_bank(0, self.tables)
        await self.load_predict(0, tables[0])
        self.calo_word = CS.calo_ctrl(True, 0, 100)
        self.table = tables[1]
        await self.calo_ctrl(self.calo_word)
        rounds = []
        for delay in range(self.ROUNDS):
            empty = delay == self.ROUNDS - 1
            rounds.append(await self.one_round(1 - delay % 2, tables, delay % 4, empty))
            await self.drain()

        expected = self.expect()
        problems = list(self.problems)
        by_release = {index: frame for index, frame in enumerate(expected.frames)}
        sent = CR.sent_frames(expected)
        for old, index, old_table, new_table, clusters, empty in rounds:
            released, status, result = by_release[index]
            following = by_release[index + 1][1]
            if (status.table_bank, following.table_bank) != (old, 1 - old):
                problems.append(f"frame {released.frame:#x} on bank {status.table_bank}, the next "
                                f"on {following.table_bank}")
            if empty:
                continue
            tracks = CR.track_codes(result)
            if len(tracks) != PR.CodeLayout.TRACKS:
                problems.append(f"frame {released.frame:#x} has {len(tracks)} tracks")
            before = CS.match_frame(tracks, clusters, old_table, self.calo_word)
            after = CS.match_frame(tracks, clusters, new_table, self.calo_word)
            changed = sum(a != b for a, b in zip(before, after))
            self.logger.info(f"frame {released.frame:#x}: matches {before}, with the new entries "
                             f"{after}")
            if before[-1] == after[-1] or changed < PR.CodeLayout.TRACKS:
                problems.append(f"frame {released.frame:#x}: the new entries change {changed} "
                                f"matches, the last track's {before[-1]} to {after[-1]}")
            packet = sent[index]
            if packet.beats[-2].data != CS.match_word(before):
                problems.append(f"frame {released.frame:#x}: the model's match beat "
                                f"{packet.beats[-2].data:#x}, the old table gives "
                                f"{CS.match_word(before):#x}")
        await self.check(expected=expected, problems=problems)

    async def one_round(self, old, tables, delay, empty=False):
        """Frames with F last on bank `old`; swap after F's close and rewrite F's entries.

        With `empty` F has no tracks, and the swap must still complete at its done.
        """
        count = self.BEFORE + 1 + self.AFTER
        first = len(self.timing())
        planes = [self.layout.hits] * count
        if empty:
            planes[self.BEFORE] = TS.empty_plane(self.build)
        numbers, released, last = self.send_frames(planes)
        contents = []
        for k, (number, frame) in enumerate(zip(numbers, released)):
            if k == self.BEFORE:
                clusters = [exact_cluster(codes, tables[old]) for codes in self.codes]
            else:
                clusters = self.content(tables[0], count=8) + self.content(tables[1], count=8)
            contents.append(clusters)
            self.send_cluster_frame(number, clusters, frame.anchor + ON_TIME)
        target = released[self.BEFORE]
        await self.bench.wait_until(target.close + 1)
        answered = await self.swap_tables()
        assert target.close < answered <= released[self.BEFORE + 1].close - MB.APPLY_LEAD, \
            f"swap answered in cycle {answered}, F closes in {target.close}"

        # New entries for the old bank, moved so that each track's window moves
        fresh = [CS.Entry(e.polar_offset + 1000, e.azimuth_offset - 1000, e.polar_half,
                          e.azimuth_half) for e in tables[old]]
        layout_entry = [CS.entry_of(m, 0) for m, _, _ in self.codes]
        last_entry = layout_entry[-1]
        address = CS.predict_address(old, last_entry, 0)
        word = fresh[last_entry].words()[0]
        attempts = 0
        await self.bench.wait_cycles(delay)
        while True:
            response = await self.bus.write(address, word)
            cycle = self.bench.cycle
            if response == OKAY:
                self.schedule.swap_done("table")
            want = self.schedule.write(cycle, address, word)
            if response != want:
                self.problems.append(f"write to {address:#x} answered {response} in cycle "
                                     f"{cycle}, the model {want}")
            if response == OKAY:
                break
            attempts += 1
            assert attempts < self.RETRY_LIMIT, "the swap stayed pending"
        status = await self.bus.read_ok(self.regs.STATUS)
        if status & RG.TABLE_SWAP_PENDING or (status & TABLE_BANK) >> 3 != 1 - old:
            self.problems.append(f"STATUS {status:#x} after the write was taken")
        self.logger.info(f"round {delay}: frame {numbers[self.BEFORE]:#x} last on bank {old}; "
                         f"the write to its last track's entry refused {attempts} times, taken "
                         f"in cycle {cycle}, {cycle - target.anchor} cycles after its anchor")

        # Write every other entry, refuse the active bank and read both banks
        for index in reversed(layout_entry[:-1]):
            for j, value in enumerate(fresh[index].words()):
                await self.write_ok(CS.predict_address(old, index, j), value)
        await self.write_ok(CS.predict_address(old, last_entry, 1), fresh[last_entry].words()[1])
        refused, want = await self.write(CS.predict_address(1 - old, 0, 0), 0x5A5A5A5A)
        if (refused, want) != (SLVERR, SLVERR):
            self.problems.append(f"write to the active bank answered {refused}, the model {want}")
        for bank in range(2):
            for entry in (0, last_entry, 31):
                for j in range(2):
                    address = CS.predict_address(bank, entry, j)
                    value, response = await self.bus.read(address)
                    model = self.schedule.registers.read(address)
                    if (value, response) != model:
                        self.problems.append(f"read of {address:#x} gives {value:#x} response "
                                             f"{response}, the model {model}")
        old_table = tables[old]
        tables[old] = [fresh[i] if i in layout_entry else old_table[i] for i in range(CS.ENTRIES)]
        self.table = tables[1 - old]
        await self.bench.wait_until(last + 1)
        return old, first + self.BEFORE, old_table, tables[old], contents[self.BEFORE], empty


@pyuvm.test()
class test_calo_ctrl_in_flight(CaseTest):
    """CALO_CTRL changed just after chosen closes while earlier frames are in the pipeline.

    Frames of 16 tracks go at one per 32 cycles with clusters on time. EN, MOM_SHIFT and E_MIN
    change together after the close of chosen frames, so that each write lands while up to five
    earlier frames are still on their way. Every frame's trailer and match beat must follow its
    own snapshot, and every record must be the model's.
    """

    SEED = 212
    PATTERN = ((1, 0, 0), (1, 0, 0), (1, 15, 3000), (0, 15, 3000), (1, 4, 500), (1, 4, 500),
               (0, 0, 0), (1, 8, 1000), (1, 2, 2000), (1, 2, 2000), (0, 6, 100), (1, 6, 100),
               (1, 0, 0xFFFF), (1, 10, 0), (1, 10, 0), (0, 0, 0), (0, 3, 1000), (1, 3, 1000),
               (1, 1, 1500), (1, 12, 250))

    async def body(self):
        self.start_calo()
        await self.setup_default(CS.calo_ctrl(*self.PATTERN[0]))
        first = len(self.timing())
        count = len(self.PATTERN)
        numbers, released, last = self.send_frames([self.layout.hits] * count)
        ctrls = [CS.calo_ctrl(*fields) for fields in self.PATTERN]
        sends = [(number, self.content(ctrl=ctrl), frame.anchor + ON_TIME, None)
                 for number, frame, ctrl in zip(numbers, released, ctrls)]
        arrivals = self.send_clusters(sends)
        for k in range(1, count):
            if ctrls[k] == ctrls[k - 1]:
                continue
            await self.bench.wait_until(released[k - 1].close + 1)
            answered = await self.calo_ctrl(ctrls[k], settle=0)
            assert answered + MB.APPLY_LEAD <= released[k].close, \
                f"CALO_CTRL answered in cycle {answered}, frame {k} closes in {released[k].close}"
        self.calo_word = ctrls[-1]
        await self.bench.wait_until(last + 1)
        await self.drain()

        intents, _ = self.intents_of(arrivals, self.timing(), 0)
        intents = {index: intents[index] for index in range(first, first + count)}
        for k, ctrl in enumerate(ctrls):
            intents[first + k].ctrl = ctrl
        expected = self.expect()
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                         build=self.build, ready=self.bench.ready_function())
        problems = CR.spec_problems(expected, intents) + summary_problems(state, intents)
        matched = [sum(1 for t in range(16) if CR.sent_frames(expected)[first + k].beats[-1].data
                       >> (16 + t) & 1) for k in range(count)]
        self.logger.info(f"matched tracks per frame {matched}")
        await self.check(expected=expected, problems=problems, frames=count)


@pyuvm.test()
class test_calo_reset_in_traffic(CaseTest):
    """A reset in mid-traffic with matching on, then an access and a cluster beat right after it.

    Frames of 16 tracks run with matching on, cluster frames on time and two early cluster
    frames for frames that are still to come. The last frame's cluster frame has a CRC error,
    decided after the last release before rst_ni falls, and rst_ni stays low for 30 cycles,
    with a whole good cluster frame for a later frame inside. A STATUS read and a CALO_CTRL
    write are presented in reset and must be accepted in the first cycle after it, and a
    cluster frame whose header the block samples in that cycle must be received and used by
    the second frame after the reset. The STATUS read must show the initializer running and
    nothing held, and the prediction tables must read zero. The first frame after the reset
    must find its clusters missing, not bad, because the bad frame came before the reset, and
    the frames with the numbers of the early cluster frames, or of the one inside the reset,
    must find their clusters absent, since a reset empties the buffers. Tracking is then turned
    on with the tables loaded again. The frames before the reset must be the model's, and every
    record after it as well.
    """

    SEED = 213
    BEFORE = 8
    RESET_CYCLES = 30
    AFTER_CTRL = CS.calo_ctrl(True, 8, 700)
    WATCHDOG = 80_000

    def quiet_cycle(self, earliest):
        """The first cycle from `earliest` on without an output beat, for rst_ni to fall in."""
        frames, _ = S.run_lanes(self.run.lanes, self.build, None, copy.deepcopy(self.schedule),
                                share=SH.ShareInput())
        busy = {cycle for packet in O.run_output(frames)[0] for cycle in packet.cycles}
        cycle = earliest
        while cycle in busy:
            cycle += 1
        return cycle

    async def body(self):
        self.start_calo()
        await self.setup_default()
        bench = self.bench
        build = self.build

        # Two cluster slots carry frames for numbers still to come, and the last frame's cluster
        # frame has a CRC error after the last release before the reset
        numbers, released, _ = self.send_frames([self.layout.hits] * self.BEFORE)
        early = [(numbers[-1] + 1 + k) & CR.MASK32 for k in range(2)]
        slots = {self.BEFORE - 3: early[0], self.BEFORE - 2: early[1]}
        for k, (number, frame) in enumerate(zip(numbers, released)):
            edit = CR.bad_crc if k == self.BEFORE - 1 else None
            self.send_cluster_frame(slots.get(k, number), self.content(), frame.anchor + ON_TIME,
                                    edit)
        bad_at = released[-1].anchor + ON_TIME
        assert released[-2].release < bad_at, "the bad cluster frame comes before a release"
        reset_at = self.quiet_cycle(bad_at + 2)
        assert reset_at < released[-1].anchor, f"reset in cycle {reset_at} after the last anchor"
        out = bench.plan_reset(reset_at, self.RESET_CYCLES)
        self.logger.info(f"reset from cycle {reset_at} to {out - 2}, out of reset at {out}; early "
                         f"cluster frames for {[hex(n) for n in early]}")
        before_lanes = [list(items) for items in self.run.lanes]
        before_schedule = self.schedule
        before_calo = bench.calo_samples()

        # Queue the frames after the reset: a cluster frame inside it, one whose header comes in
        # the first cycle out of it, and hit frames that start once the lanes are out of reset
        self.restart_after_reset()
        inside = reset_at + 2 + CS.CLUSTER_FRAME_BEATS - 1
        assert inside < out - 2, "the cluster frame does not fit in the reset"
        self.send_cluster_frame(0x5A5A5A5C, self.content(), inside)
        cluster_end = out + CS.CLUSTER_FRAME_BEATS - 1
        self.send_cluster_frame(0x5A5A5A5B, self.content(), cluster_end)
        self.run.number = 0x5A5A5A5A
        start = max(out, max(c for items in before_lanes for c, _ in items) + 1)
        cleared, _ = self.run.send([TS.empty_plane(build)] + [self.layout.hits] * 2, start=start)
        self.run.number = early[0]
        after_early, _ = self.run.send([self.layout.hits] * 2, start=start + 3 * PERIOD)

        # Present a write and a read for the first cycle after the reset
        state, writer = bench.present_write_across_reset(CS.CALO_CTRL, self.AFTER_CTRL)
        accepted, data = await bench.read_across_reset(self.regs.STATUS)
        bench.on_cycle.remove(writer)
        self.logger.info(f"STATUS read accepted in cycle {accepted} with {data}; CALO_CTRL write "
                         f"accepted in cycle {state['accepted']}, response {state['response']}")
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()
        self.bus.master.write_if.b_channel.clear()
        problems = []
        if state["response"] is None:
            problems.append("the CALO_CTRL write presented in reset got no response")
        else:
            response_cycle, _ = state["response"]
            self.schedule.write(response_cycle, CS.CALO_CTRL, self.AFTER_CTRL)
            self.events.append(RP.write(response_cycle, CS.CALO_CTRL, self.AFTER_CTRL))
        self.calo_word = self.AFTER_CTRL
        await self.wait_init()
        tables_read = [await self.read_predict(bank) for bank in range(2)]

        # Load the tables again and run frames with tracking on
        await self.load_bank(1, self.tables)
        await self.load_predict(1, self.table)
        await self.swap_with_frame(self.layout.hits)
        numbers_after, released_after, last = self.send_frames([self.layout.hits] * 4)
        for number, frame in zip(numbers_after, released_after):
            self.send_cluster_frame(number, self.content(), frame.anchor + ON_TIME)
        await bench.wait_until(last + 1)
        await self.drain()

        if accepted != out or data is None or data[1] != OKAY:
            problems.append(f"STATUS read accepted in cycle {accepted} with {data}, want {out}")
        elif data[0] & (RG.INIT_DONE | RG.TABLE_SWAP_PENDING | FIFO_FRAMES_MASK):
            problems.append(f"STATUS {data[0]:#x} in the first cycle after reset")
        if state["accepted"] != out:
            problems.append(f"CALO_CTRL write accepted in cycle {state['accepted']}, want {out}")
        if any(entry != CS.Entry() for table in tables_read for entry in table):
            problems.append("a prediction table holds a value after the reset")

        # Check the records before the reset, then after it
        board = Scoreboard(build, self.logger)
        early_expected = self.expect(before_lanes, SH.ShareInput(), before_schedule, before_calo)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early_expected, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        problems += board.failures
        for index in missing:
            frame = early_expected.frames[index][0]
            if frame.anchor + S.LATENCY < reset_at - 20:
                problems.append(f"frame {frame.frame:#x} due well before the reset is missing")
        self.logger.info(f"before reset: {len(delivered)} frames delivered, {len(missing)} lost")
        expected = self.expect(calo=bench.calo_samples(start=out))
        by_number = SP.status_by_frame(expected)
        states = {}
        for number in cleared + after_early:
            matching = by_number[number][2].matching
            states[number] = (matching.enable, matching.present, matching.cause, matching.count)
        self.logger.info(f"after the reset: {states}")
        if not all(states[n][0] for n in cleared) or not states[cleared[1]][1]:
            problems.append(f"the frame of the first cluster frame after the reset: "
                            f"{states[cleared[1]]}")
        if states[cleared[0]][1:3] != (False, CS.CAUSE_MISSING):
            problems.append(f"the first frame after the reset: {states[cleared[0]]}, want "
                            f"missing, since the bad frame came before the reset")
        if any(states[n][1] for n in after_early + cleared[2:]):
            problems.append("a frame after the reset found clusters sent before it or in it")
        await self.check(expected=expected, problems=problems,
                         beats=[b for b in bench.beats if b.cycle >= out],
                         share=self.ports.share_input(start=out), start=out, label="after reset: ")


@pyuvm.test()
class test_calo_spy_clusters(CaseTest):
    """The spy's cluster rows, frozen by summary bits 17 and 18 and by a request.

    With SPY_TRIGGER on bit 17 the spy freezes on the first frame whose clusters are missing,
    with SPY_TRIGGER on bit 18 on the first frame whose clusters are bad, and a request
    freezes it on a frame whose clusters are present, with bits 62:48 of every cluster beat and
    the header's flags filled so that the rows must show them cleared, first with matching on
    and then with it off, since the buffers act alike either way. The requested frame's
    cluster frame arrives in the cycle of its deadline, which uses it at once. Each freeze must
    name the frame, raise interrupt cause 7, and give rows that are zero for absent clusters
    and the cluster beats otherwise, with the present word. Every record and the log are
    checked with the model.
    """

    SEED = 214
    FRAMES = 6

    async def body(self):
        self.start_calo()
        await self.setup_default()
        await self.write_ok(self.regs.IRQ_ENABLE, CS.IRQ_CALO | 1 << 7)
        problems = []
        for trigger, kind in ((CS.SUMMARY_MISSING, "missing"), (CS.SUMMARY_BAD, "bad"),
                              (0, "request"), (0, "matching off")):
            if kind == "matching off":
                await self.calo_ctrl(CS.calo_ctrl(False, 8, 1000), settle=0)
            await self.write_ok(self.regs.SPY_TRIGGER, trigger)
            request = kind in ("request", "matching off")
            await self.ctrl(RG.SPY_REQUEST if request else RG.SPY_ARM)
            await self.bench.wait_cycles(SP.CLEAR)
            numbers, released, last = self.send_frames([self.layout.hits] * self.FRAMES)
            sends = []
            target = 2
            for k, (number, frame) in enumerate(zip(numbers, released)):
                clusters = self.content()
                if kind == "missing" and k == target:
                    continue
                if kind == "bad" and k == target:
                    sends.append((number, clusters, frame.anchor + ON_TIME, CR.bad_crc))
                    continue
                # The requested frame's cluster frame comes in the cycle of its deadline
                cycle = frame.deadline if request and k == 0 else frame.anchor + ON_TIME
                sends.append((number, clusters, cycle, CR.spare_bits if request else None))
            # Keep the requested frame's cluster frame in its deadline cycle
            self.send_clusters(chained(sends, pinned=numbers[0] if request else None))
            await self.bench.wait_until(last + 1)
            await self.drain()
            if not await self.spy_frozen():
                problems.append(f"{kind}: the spy buffer did not freeze")
                continue
            frozen = await self.spy.frame()
            rows, present = await self.bus.spy_clusters()
            want = numbers[0] if request else numbers[target]
            clusters = None
            for number, content, _, _ in sends:
                if number == want and request:
                    clusters = content
            want_rows = [tuple(c.spy_words()) for c in clusters] if clusters else [(0, 0)] * 16
            self.logger.info(f"spy frozen by {kind} on {frozen:#x}, present {present}")
            if frozen != want:
                problems.append(f"{kind}: spy frozen on {frozen:#x}, want {want:#x}")
            if rows != want_rows or present != int(clusters is not None):
                problems.append(f"{kind}: spy rows {rows[:2]}..., present {present}, want "
                                f"{want_rows[:2]}..., {int(clusters is not None)}")
        expected = self.expect()
        await self.check(expected=expected, problems=problems)

    async def spy_frozen(self, limit=400):
        """Poll STATUS for SPY_FROZEN; return whether it was set within `limit` cycles."""
        start = self.bench.cycle
        while self.bench.cycle - start < limit:
            if await self.bus.read_ok(self.regs.STATUS) & RG.SPY_FROZEN:
                return True
            await self.bench.wait_cycles(8)
        return False


@pyuvm.test()
class test_calo_spy_late_release(CaseTest):
    """The spy's cluster rows of a frame released 40 cycles after its anchor.

    Four lanes of the requested frame stop short and time out, so the frame is released 40
    cycles after its anchor and its cluster deadline moves with the release. Its cluster frame
    completes in the cycle of the moved deadline and is used at once. The capture that the
    request freezes must hold the cluster rows and the present word of that frame, and every
    record must be the model's.
    """

    SEED = 224
    FRAMES = 6

    async def body(self):
        self.start_calo()
        await self.setup_default()
        await self.ctrl(RG.SPY_REQUEST)
        await self.bench.wait_cycles(SP.CLEAR)
        numbers, released, last = self.send_frames(
            [self.layout.hits] * self.FRAMES, edit=lambda plan: late_timing(plan, (0,), 2))
        waits = [frame.release - frame.anchor for frame in released]
        sends = [(frame.frame, self.content(),
                  frame.deadline if k == 0 else frame.anchor + ON_TIME, None)
                 for k, frame in enumerate(released)]
        self.send_clusters(chained(sends, pinned=numbers[0]), cadence=False)
        await self.bench.wait_until(last + 1)
        await self.drain()
        problems = []
        await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        rows, present = await self.bus.spy_clusters()
        clusters = next(content for number, content, _, _ in sends if number == numbers[0])
        want_rows = [tuple(cluster.spy_words()) for cluster in clusters]
        self.logger.info(f"releases after the anchors {waits}; spy frozen on {frozen:#x}, "
                         f"present {present}")
        if waits[0] != S.RELEASE_RESERVE:
            problems.append(f"the requested frame is released {waits[0]} cycles after its anchor")
        if frozen != numbers[0] or rows != want_rows or present != 1:
            problems.append(f"spy frozen on {frozen:#x} with rows {rows[:2]}..., present "
                            f"{present}; want {numbers[0]:#x}, {want_rows[:2]}..., 1")
        await self.check(problems=problems)


@pyuvm.test()
class test_calo_full_fifo(CaseTest):
    """TREADY held low over 64 full frame packets with every other frame number missing.

    Every frame has 16 tracks and matching on with clusters, so each packet is 20 beats, and
    each frame after the first brings an input-loss gap record. The output FIFO must keep the
    first 64 packets with their gap records in its 1,408 beats, drop the 65th frame and the
    ones after it into drop runs, and after TREADY is released every frame and gap record
    must be the model's, in order, and STATUS must have shown 64 frame packets held.
    """

    SEED = 215
    FRAMES = 112
    WATCHDOG = 80_000

    async def body(self):
        self.start_calo()
        await self.setup_default()
        await self.drain()
        start = self.bench.cycle + CR.CLUSTER_LEAD
        first = self.run.number

        def every_other(plan):
            for index, lane_frames in enumerate(plan.frames):
                for lane_frame in lane_frames:
                    lane_frame.renumber(first + 2 * index)

        _, last = self.run.send([self.layout.hits] * self.FRAMES, start=start, edit=every_other)
        numbers = [(first + 2 * index) & CR.MASK32 for index in range(self.FRAMES)]
        self.run.number = (numbers[-1] + 1) & CR.MASK32
        released = self.timing()[-self.FRAMES:]
        for number, frame in zip(numbers, released):
            self.send_cluster_frame(number, self.content(), frame.anchor + ON_TIME)
        hold_end = last + 2 * S.LATENCY
        self.bench.set_ready("windows", [(start, hold_end)])
        await self.bench.wait_until(last + S.LATENCY)
        status = await self.bus.read_ok(self.regs.STATUS)
        held = status >> RG.FIFO_FRAMES_SHIFT & 0x7F
        self.logger.info(f"STATUS {status:#x}: {held} frame packets held in cycle "
                         f"{self.bench.cycle}")
        await self.bench.wait_until(hold_end + 1)
        await self.drain()

        expected, packets = await self.check(drops=True)
        burst = [p for p in packets if p[0].cycle >= start]
        frames = [p for p in burst if R.split_tuser(p[0].user)[0] == R.KIND_STATUS]
        kept = [p[0].data & CR.MASK32 for p in frames[:S.FIFO_FRAMES]]
        sizes = {len(p) for p in frames[:S.FIFO_FRAMES]}
        matched = sum(bin(p[-1].data >> 16 & 0xFFFF).count("1") for p in frames)
        self.logger.info(f"{len(frames)} frame packets of {sorted(sizes)} beats, "
                         f"{len(burst) - len(frames)} gap records, {matched} matched tracks, "
                         f"{expected.counters['fifo_dropped']} frames dropped, "
                         f"{expected.counters['gap_merges']} merges")
        problems = []
        if held != S.FIFO_FRAMES:
            problems.append(f"STATUS shows {held} frame packets held")
        if kept != numbers[:S.FIFO_FRAMES]:
            problems.append("the first 64 frames were not kept")
        if sizes != {R.packet_beats(PR.CodeLayout.TRACKS)} or R.packet_beats(16) != 20:
            problems.append(f"packet sizes {sizes}")
        if not expected.counters["fifo_dropped"] or not matched:
            problems.append("the run dropped no frame or matched no track")
        self.fail_on(problems)


def random_ready(rng, cycles):
    """TREADY low in runs of 1 to 30 cycles, about a fifth of the time."""
    ready = np.ones(cycles, dtype=bool)
    cycle = 0
    while cycle < cycles:
        cycle += int(rng.integers(20, 100))
        length = int(rng.integers(1, 31))
        ready[cycle:cycle + length] = False
        cycle += length
    return ready


@pyuvm.test()
class test_calo_random(CaseTest):
    """A random run of a few hundred frames with matching, lane errors and register changes.

    Each round loads the shadow bank with random codes, a random prediction table and, in
    every other round, a random refinement table with the refinement on, and swaps it in. Its
    frames carry the layout's 16 tracks or none, and CALO_CTRL takes random values between
    closes. Cluster frames come inside the contract, before it, after the anchor up to the
    deadline and after it, with random CRC errors, frames cut short, duplicates and frames
    for numbers never released, each placed as the cadence allows. Every record, counter and
    log entry must be the model's, and the model's clusters, causes and matches those of the
    buffer rule and the matching rule. TREADY is low about a fifth of the time, and
    CTRL.COUNTER_CLEAR is written after two of the rounds.
    """

    SEED = 216
    ROUNDS = 5
    FRAMES = 60
    WATCHDOG = 400_000

    async def body(self):
        self.start_calo()
        rng = self.rng
        build = self.build
        self.layout = PR.CodeLayout(build, rng)
        await self.wait_init()
        await self.scrub_ctrl(False)
        self.track = RG.TRACK_EN
        self.bench.set_ready("table", random_ready(rng, self.WATCHDOG))
        intents_of_rounds = []
        arrivals = []
        previous = {}
        empty = TS.empty_plane(build)
        for round_index in range(self.ROUNDS):
            bank = 1 - round_index % 2
            self.codes = [tuple(int(v) for v in rng.integers(-32768, 32768, 3)) for _ in range(16)]
            self.codes = [(m, p // 2, a // 2) for m, p, a in self.codes]
            table = CR.random_table(rng, offset=int(rng.choice([300, 3000, 32767])),
                                    half=(0, int(rng.choice([200, 2000, 65536]))))
            tables = self.layout.tables(self.codes)
            polar = round_index % 2 == 1
            words = PR.random_table(rng) if polar else None
            old_tables, old_table = previous.get(bank, (None, None))
            await self.load_bank(bank, tables, words, PR.WIDE_BINS if polar else None,
                                 previous=old_tables)
            await self.load_predict(bank, table, old_table)
            previous[bank] = (tables, table)
            await self.swap_with_frame()
            await self.polar_ctrl(polar)
            self.table = table
            self.calo_word = self.random_ctrl()
            await self.calo_ctrl(self.calo_word)
            first = len(self.timing())
            planes = [empty if rng.random() < 0.1 else self.layout.hits for _ in range(self.FRAMES)]
            numbers, released, last = self.send_frames(planes)
            ctrls = [self.calo_word]
            for _ in range(1, self.FRAMES):
                ctrls.append(ctrls[-1] if rng.random() < 0.7 else self.random_ctrl())
            arrivals += self.random_clusters(numbers, released, ctrls)
            for k in range(1, self.FRAMES):
                if ctrls[k] == ctrls[k - 1]:
                    continue
                await self.bench.wait_until(released[k - 1].close + 1)
                await self.calo_ctrl(ctrls[k], settle=0)
            self.calo_word = ctrls[-1]
            await self.bench.wait_until(last + 1)
            await self.drain()
            if round_index % 2 == 1:
                # Clear the counters with nothing in flight, since the cycle in which the
                # matching counts a frame's tracks is not specified
                cycle = await self.ctrl(RG.COUNTER_CLEAR)
                self.logger.info(f"COUNTER_CLEAR answered in cycle {cycle}")
            intents_of_rounds.append((first, table, ctrls))
            self.logger.info(f"round {round_index}: bank {bank}, refinement {polar}, "
                             f"{len(set(ctrls))} CALO_CTRL values")

        all_intents, rule = self.intents_of(arrivals, self.timing(), 0)
        intents = {}
        for first, table, ctrls in intents_of_rounds:
            for k, ctrl in enumerate(ctrls):
                intent = all_intents[first + k]
                intents[first + k] = Intent(intent.clusters, intent.cause, table, ctrl)
        expected = self.expect()
        state = RP.expected_registers(expected.frames, expected.stats, events=self.events,
                                         build=self.build, ready=self.bench.ready_function())
        problems = CR.spec_problems(expected, intents) + summary_problems(state, intents) + \
            self.rule_counts(expected, rule)
        states = cause_names(intents, sorted(intents))
        self.logger.info(f"{len(intents)} frames: {states.count('present')} present, "
                         f"{states.count('missing')} missing, {states.count('bad')} bad; buffer "
                         f"rule {rule.late} late, {rule.replaced} replaced")
        await self.check(expected=expected, problems=problems)

    def random_ctrl(self):
        rng = self.rng
        return CS.calo_ctrl(bool(rng.random() < 0.85), int(rng.integers(0, 16)),
                            int(rng.choice([0, int(rng.integers(0, 3000)), 0xFFFF])))

    def random_clusters(self, numbers, released, ctrls):
        """Cluster frames at random places and with random errors; return their arrivals."""
        rng = self.rng
        sends = []
        raw = []
        bad = []
        for k, (number, frame) in enumerate(zip(numbers, released)):
            draw = rng.random()
            deadline = frame.deadline - frame.anchor
            if draw < 0.62:
                offset = int(rng.integers(-32, 1))
            elif draw < 0.72:
                offset = int(rng.integers(-90, -32))
            elif draw < 0.82:
                offset = int(rng.integers(1, deadline + 1))
            elif draw < 0.85:
                offset = deadline + int(rng.integers(1, 40))
            elif draw < 0.9:
                continue
            else:
                offset = int(rng.integers(-32, 1))
            edit = None
            if draw >= 0.9:
                edit = CR.bad_crc if rng.random() < 0.6 else "cut"
            clusters = self.content(ctrl=ctrls[k])
            if rng.random() < 0.05:
                sends.append((int(rng.integers(0, 1 << 32)), self.content(), frame.anchor - 10,
                              None))
            if rng.random() < 0.05:
                sends.append((number, self.content(), frame.anchor - 60, None))
            sends.append((number, clusters, frame.anchor + offset, edit))
        placed = []
        previous = None
        for number, clusters, cycle, edit in sorted(sends, key=lambda send: send[2]):
            if previous is not None:
                # A frame cut short needs its time-out before the next header
                gap = CS.CADENCE_MIN if placed[-1][3] != "cut" else 32 + CS.CLUSTER_FRAME_BEATS + 2
                cycle = max(cycle, previous + gap)
            placed.append((number, clusters, cycle, edit))
            previous = cycle
        good = []
        for number, clusters, cycle, edit in placed:
            if edit == "cut":
                beats = CS.cluster_frame(number, clusters)[:int(rng.integers(1, 17))]
                first_cycle = cycle - CS.CLUSTER_FRAME_BEATS + 1
                raw += [[first_cycle + i, beat] for i, beat in enumerate(beats)]
                bad.append(CS.Arrival(cycle - CS.CLUSTER_FRAME_BEATS + len(beats) + 32, number,
                                      False))
            else:
                good.append((number, clusters, cycle, edit))
        self.bench.drive_calo(raw)
        return self.send_clusters(good, cadence=False) + bad


CALO_CTRL_FIELDS = 0xFFFF00F1


@pyuvm.test()
class test_calo_registers(CaseTest):
    """CALO_CTRL, the prediction table window, the new counters and STATUS bit 14 over the bus.

    CALO_CTRL takes every field value and drops its reserved bits, and a write with partial
    strobes is refused. Every entry of both prediction banks is written in the shadow bank and
    read back, writes to the active bank and to the window's unused addresses are refused, and
    unused addresses read zero with SLVERR. SPY_TRIGGER keeps bits 18:0, the cluster lane's
    counters 4 to 7 and the sector counters 26 to 29 read as the model says, and STATUS bit 14
    follows the cluster lane through a frame and its time-out. Every response and value is the
    model's.
    """

    SEED = 219

    async def body(self):
        self.start_calo()
        await self.wait_init()
        problems = []

        async def write(address, value, strobe=None):
            if strobe is None:
                response, want = await self.write(address, value)
            else:
                response = await self.bus.write(address, value, size=strobe)
                want = self.schedule.write(self.bench.cycle, address, value,
                                           (1 << strobe) - 1)
            if response != want:
                problems.append(f"write of {value:#x} to {address:#x} answered {response}, the "
                                f"model {want}")
            return response

        async def read(address):
            value, response = await self.bus.read(address)
            want = self.schedule.registers.read(address)
            if (value, response) != tuple(want):
                problems.append(f"read of {address:#x} gives {value:#x} response {response}, "
                                f"the model {want}")
            return value

        # Write CALO_CTRL fields, reserved bits and partial strobes
        for value in (0xFFFFFFFF, CS.calo_ctrl(True, 15, 0xFFFF), CS.calo_ctrl(False, 0, 0),
                      0x0000FF0E, CS.calo_ctrl(True, 7, 0x8001)):
            await write(CS.CALO_CTRL, value)
            got = await read(CS.CALO_CTRL)
            if got != value & CALO_CTRL_FIELDS:
                problems.append(f"CALO_CTRL {value:#x} reads {got:#x}")
        for strobe in (1, 2):
            await write(CS.CALO_CTRL, 0x12345671, strobe)
        await read(CS.CALO_CTRL)

        # Fill the shadow bank 1 and read both banks
        table = CR.random_table(self.rng, offset=32767, half=(0, 65536))
        table[0] = CS.Entry(-32768, 32767, 0xFFFF, 0)
        for index, entry in enumerate(table):
            for j, word in enumerate(entry.words()):
                await write(CS.predict_address(1, index, j), word)
        for bank in range(2):
            for index in range(CS.ENTRIES):
                for j in range(2):
                    await read(CS.predict_address(bank, index, j))
        await write(CS.predict_address(0, 5, 1), 0x12345678)
        for address in (CS.PREDICT_BASE + 0x200, CS.PREDICT_BASE + 0x204, CS.PREDICT_BASE + 0xF00,
                        CS.PREDICT_BASE + 0xFFC):
            await write(address, 0x1)
            await read(address)
        await write(CS.predict_address(1, 31, 1), 0xABCD1234, strobe=2)
        await read(CS.predict_address(1, 31, 1))

        # Spy trigger bits, counters of the cluster lane and the sector
        await write(self.regs.SPY_TRIGGER, 0xFFFFFFFF)
        await read(self.regs.SPY_TRIGGER)
        for k in range(8):
            await read(CS.LANE_COUNTER_BASE + 4 * k)
        for k in range(26, 32):
            await read(0x200 + 4 * k)

        # STATUS bit 14 through a cluster frame and its time-out
        start = self.bench.cycle + 20
        self.send_cluster_frame(7, [], start + CS.CLUSTER_FRAME_BEATS - 1)
        seen = []
        for cycle in (start - 4, start + 8, start + CS.CLUSTER_FRAME_BEATS + 10,
                      start + CS.CLUSTER_FRAME_BEATS + 60):
            await self.bench.wait_until(cycle)
            seen.append(bool(await self.bus.read_ok(self.regs.STATUS) & CS.STATUS_CALO_LOCKED))
        self.logger.info(f"STATUS bit 14 before, in, after and long after a cluster frame: {seen}")
        if seen != [False, True, True, False]:
            problems.append(f"STATUS bit 14 reads {seen}")
        self.fail_on(problems)


class CaloWorst:
    """Matching on for the tightest frames, every cluster frame at its frame's deadline.

    Mix it in ahead of a latency test class. The prediction table has the widest windows, so
    every track matches its nearest valid cluster.
    """

    async def load_tables(self, tables, mode, bank=1, swap=True):
        await self.wait_init()
        table = [CS.Entry(0, 0, CS.HALF_MAX, CS.HALF_MAX)] * CS.ENTRIES
        for index, entry in enumerate(table):
            for j, word in enumerate(entry.words()):
                await self.write_ok(CS.predict_address(bank, index, j), word)
        self.logger.info(f"prediction table with the widest windows into bank {bank}")
        return await super().load_tables(tables, mode, bank, swap)

    async def prepare(self):
        shapes, tables = await super().prepare()
        cycle = await self.write_ok(CS.CALO_CTRL, CS.calo_ctrl(True, 4, 200))
        self.logger.info(f"CALO_CTRL answered in cycle {cycle}")
        await self.bench.wait_cycles(SP.CLEAR)
        return shapes, tables

    def send_groups(self, shapes):
        planes, numbers, last = super().send_groups(shapes)
        rng = np.random.default_rng(self.SEED + 2)
        placed = 0
        for released in self.timing():
            if released.frame in numbers and released.deadline > self.bench.cycle + 40:
                beats = [cluster.beat() for cluster in CR.random_clusters(rng)]
                self.bench.send_clusters(released.frame, beats, complete_at=released.deadline)
                placed += 1
        self.logger.info(f"{placed} cluster frames, each at its frame's deadline")
        return planes, numbers, last

    async def check(self, **options):
        expected, packets = await super().check(**options)
        matched = sum(bin(p[-1].data >> 16 & 0xFFFF).count("1") for p in packets
                      if R.split_tuser(p[0].user)[0] == R.KIND_STATUS)
        self.logger.info(f"{matched} tracks matched")
        assert matched, "no track was matched"
        return expected, packets


@pyuvm.test()
class test_calo_latency_all_modes_worst(CaloWorst, TP.test_polar_latency_all_modes_worst):
    """The tightest frames with every mode on and matching on, clusters at the deadline.

    The run is the one of test_polar_latency_all_modes_worst: sharing, two-frame mode, drift
    refinement with time beats and the polar-angle refinement on, groups of a frame released
    40 cycles after its anchor and one held 38 cycles, at the caps. CALO_CTRL enables the
    matching, and every frame's cluster frame completes in the cycle of its cluster deadline,
    so that it is used at once. Every frame must leave at L with no late frame, every record
    must be the model's and tracks must be matched.
    """

    SEED = 221


@pyuvm.test()
class test_calo_table_write_across_reset(CaseTest):
    """Prediction table writes presented across a reset wait for the initializer.

    Two resets follow one another with no traffic. Across the first a write to an entry word of
    bank 1 is presented from the release of rst_ni, and across the second a write to the same
    word of bank 0, which is active. Both must be answered only once STATUS.INIT_DONE is set,
    like every table window access, the first with OKAY and the second with SLVERR, and the
    words must read back as written and as zero. Bank 1 is then loaded and swapped in, and
    frames with matching on must be the model's.
    """

    SEED = 222
    RESPONSE_LIMIT = 3000
    ENTRY = 9

    write_across_reset = TPC.test_polar_table_write_across_reset.write_across_reset
    one_reset_polar = TPC.test_polar_table_write_across_reset.one_reset

    async def one_reset(self, address, value, want, label):
        cycle, problems = await self.one_reset_polar(address, value, want, label)
        self.schedule = MB.Schedule(self.build)
        return cycle, problems

    async def body(self):
        self.start_calo()
        await self.wait_init()
        self.table = CR.random_table(self.rng)
        word = self.table[self.ENTRY].words()[0]
        address = CS.predict_address(1, self.ENTRY, 0)
        problems = []
        _, found = await self.one_reset(address, word, OKAY, "bank 1 entry word")
        problems += found
        read_back = await self.bus.read_ok(address)
        _, found = await self.one_reset(CS.predict_address(0, self.ENTRY, 0), word, SLVERR,
                                        "bank 0 entry word")
        problems += found
        refused = await self.bus.read_ok(CS.predict_address(0, self.ENTRY, 0))
        self.logger.info(f"read back: bank 1 {read_back:#x}, bank 0 {refused:#x}")
        if (read_back, refused) != (word, 0):
            problems.append(f"read back {read_back:#x} and {refused:#x}, want {word:#x} and 0")

        # Load bank 1, which the second reset zeroed, and run frames that read the entry
        self.run = FrameRun(self, int(self.rng.integers(0, 1 << 32)))
        codes = [(self.ENTRY << 8, int(self.rng.integers(-9000, 9000)),
                  int(self.rng.integers(-9000, 9000))) for _ in range(PR.CodeLayout.TRACKS)]
        self.layout = PR.CodeLayout(self.build, self.rng)
        self.codes = codes
        self.tables = self.layout.tables(codes)
        await self.load_bank(1, self.tables)
        await self.load_predict(1, self.table)
        await self.swap_with_frame()
        self.calo_word = CS.calo_ctrl(True, 8, 0)
        await self.calo_ctrl(self.calo_word)
        numbers, released, last = self.send_frames([self.layout.hits] * 3)
        for number, frame in zip(numbers, released):
            self.send_cluster_frame(number, self.content(), frame.anchor + ON_TIME)
        await self.bench.wait_until(last + 1)
        await self.drain()
        await self.check(problems=problems)


@pyuvm.test()
class test_calo_frames_26_apart(CaseTest):
    """Frames of 16 tracks 26 cycles apart, each with its cluster frame at its own deadline.

    The hit frames come at the lanes' shortest cadence, so each frame's cluster deadline, and
    the copy of its clusters, falls while the frames before it are still in the matching. Every
    frame's clusters are different, and each track's window holds a cluster of its own frame
    only, so a frame that read another frame's clusters would lose or change its matches. The
    first half of the run puts each cluster frame 8 cycles before the anchor, the second half
    at the deadline. Every record must be the model's.
    """

    SEED = 225
    FRAMES = 24
    CADENCE = 26

    async def body(self):
        self.start_calo()
        codes = distinct_codes(self.rng)
        self.table = bank_table(self.rng, 0)
        await self.setup_layout(codes, self.table)
        self.calo_word = CS.calo_ctrl(True, 0, 0)
        await self.calo_ctrl(self.calo_word)
        start = self.bench.cycle + CR.CLUSTER_LEAD
        numbers, last = self.run.send([self.layout.hits] * self.FRAMES, start=start,
                                      period=self.CADENCE)
        released = self.timing()[-self.FRAMES:]
        sends = []
        half = self.FRAMES // 2
        for k, frame in enumerate(released):
            # Move every cluster by a frame-dependent step, inside the windows
            step = (k % 5) - 2
            clusters = []
            for track in codes:
                prediction = CS.predict(*track, self.table, 0)
                clusters.append(CS.Cluster(True, 100 + k, prediction.azimuth + step,
                                           prediction.polar - step))
            cycle = frame.anchor + ON_TIME if k < half else frame.deadline
            sends.append((frame.frame, clusters, cycle, None))
        self.send_clusters(chained(sends, pinned=numbers[0]), cadence=False)
        await self.bench.wait_until(last + 1)
        await self.drain()
        expected, packets = await self.check(frames=self.FRAMES)
        matched = [bin(p[-1].data >> 16 & 0xFFFF).count("1") for p in packets
                   if R.split_tuser(p[0].user)[0] == R.KIND_STATUS
                   and p[0].data & CR.MASK32 in numbers]
        self.logger.info(f"matched tracks per frame {matched}")
        assert min(matched) == PR.CodeLayout.TRACKS, f"matched tracks {matched}"
