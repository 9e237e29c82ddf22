"""Calorimeter cluster matching at the top level, against the model."""

import numpy as np
import pyuvm

from fsymodel import calo as CA
from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import spy as SPY
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

import fsy_regs as RG
import share_ports as SP
import track_stimulus as TS
from flows import check_lane_counters
from fsy_env import OKAY
from table_loader import rows_read, subset_tables

BUILDS = ["large", "small"]

LEAD = 64
PERIOD = 32
LATENCY_TARGET = 157
E_MIN = 20
MOM_SHIFT = 6

# Cluster frames complete this many cycles before their frame's anchor, 26 or more apart
EARLY = (0, 3, 1, 5, 2, 0, 4, 1)

# A bad frame counts for the first frame released at or after its decision. One decided within the
# input contract counts for its own frame, and one decided this many cycles after the anchor counts
# for the next frame released, so its own frame's clusters are missing.
BAD_AFTER = 30

# Cluster beat bits 62:48, carried in the CRC and otherwise ignored
SPARE = 0x5A5A << 48


def generated_frames(build, seed, count, per_frame=3, samples=1500):
    """Frames of generated tracks with the roads and coefficients that fit them."""
    roads, coefs, _ = TB.generate(build, samples, seed)
    rng = np.random.default_rng(seed)
    noise = np.random.default_rng(seed + 1)
    frames = []
    for _ in range(count):
        hits = TS.empty_plane(build)
        for _ in range(per_frame):
            T.region_track_hits(build, T.draw_region_track(rng, build), noise, 0.05, hits)
        frames.append(T.add_noise(noise, hits, 0.001))
    return F.Tables(build, roads=roads, coefs=coefs), frames


def prediction_table(rng):
    """Offsets of a few hundred codes and half-windows of 30 to 80."""
    return [CA.Prediction(int(rng.integers(-300, 301)), int(rng.integers(-300, 301)),
                          int(rng.integers(30, 81)), int(rng.integers(30, 81)))
            for _ in range(CA.ENTRIES)]


def frame_clusters(rng, tracks, table, tie=False):
    """Clusters for a frame's tracks: one in each window, and decoys that must not match.

    The decoys are a cluster just below E_MIN, an invalid one and one just past a window edge,
    each at a track's prediction. With `tie` the first track gets two in-window clusters at the
    same distance.
    """
    clusters = []
    for index, track in enumerate(tracks):
        entry = table[CA.entry_index(track.momentum, MOM_SHIFT)]
        polar = track.polar + entry.polar_offset
        azimuth = track.azimuth + entry.azimuth_offset
        near = (polar + int(rng.integers(-entry.polar_window // 2, entry.polar_window // 2 + 1)),
                azimuth + int(rng.integers(-entry.azimuth_window // 2,
                                           entry.azimuth_window // 2 + 1)))
        clusters.append(CA.Cluster(True, int(rng.integers(E_MIN, 1000)), near[1], near[0]))
        if index == 0:
            clusters.append(CA.Cluster(True, E_MIN - 1, azimuth, polar))
            clusters.append(CA.Cluster(False, 500, azimuth, polar))
            clusters.append(CA.Cluster(True, 500, azimuth, polar + entry.polar_window + 1))
            if tie:
                clusters.append(CA.Cluster(True, E_MIN, azimuth + 2, polar - 1))
                clusters.append(CA.Cluster(True, E_MIN, azimuth - 1, polar + 2))
    order = rng.permutation(len(clusters))
    return [clusters[i] for i in order][:CA.CLUSTERS]


class CaloTest(SP.ShareTest):
    """Generated tracks, a loaded prediction table and the cluster lane, all through the model."""

    SEED = 91
    FRAMES = 8

    async def setup_tables(self):
        self.start_share()
        cfg = SP.tracking_config()
        full, self.frames = generated_frames(self.build, self.SEED, self.FRAMES)
        self.tables = subset_tables(self.build, full.roads, full.coefs,
                                    rows_read(self.frames, full, cfg))
        self.tables.predict = prediction_table(self.rng)
        loader = SP.RecordedLoader(self)
        await self.wait_init()
        await loader.load_predict(1, self.tables.predict)
        self.logger.info(f"{loader.writes} prediction table words into bank 1")
        await self.load_tables(self.tables, SP.ABSOLUTE)

        # Release a frame, without which the swap stays pending
        self.run.send([TS.empty_plane(self.build)], start=self.bench.cycle + LEAD)
        await self.swap_done()
        readback = await loader.read_predict(1)
        wrong = [(e, readback[e], want) for e, want in enumerate(self.tables.predict)
                 if readback[e] != want]
        assert not wrong, f"{len(wrong)} prediction entries read back otherwise, first {wrong[0]}"
        self.tracks = [F.run_frame(hits, self.tables, cfg).tracks for hits in self.frames]
        self.logger.info(f"tracks per frame {[len(t) for t in self.tracks]}")

    async def calo_ctrl(self, enable, mom_shift=MOM_SHIFT, e_min=E_MIN):
        cycle = await self.write_ok(RG.CALO["CALO_CTRL"], CA.calo_ctrl(enable, mom_shift, e_min))
        self.logger.info(f"CALO_CTRL EN {int(enable)}, MOM_SHIFT {mom_shift}, E_MIN {e_min} "
                         f"answered in cycle {cycle}")
        await self.bench.wait_cycles(SP.CLEAR)

    def send_with_clusters(self, skip=(), corrupt=(), late_bad=(), tie=True):
        """Send every frame and a cluster frame for each; return the frame numbers.

        Frames in `skip` get no cluster frame, those in `corrupt` one with a wrong CRC, and those
        in `late_bad` one with a wrong CRC that completes BAD_AFTER cycles after the anchor.
        """
        numbers, _ = self.run.send(self.frames, start=self.bench.cycle + LEAD, period=PERIOD)
        for index, number in enumerate(numbers):
            if index in skip:
                continue
            clusters = frame_clusters(self.rng, self.tracks[index], self.tables.predict,
                                      tie and index == 0)
            complete = self.bench.anchor_of(number) - EARLY[index % len(EARLY)]
            if index in late_bad:
                complete = self.bench.anchor_of(number) + BAD_AFTER
            items = CA.frame_samples(CA.cluster_frame(number, [c.beat() | SPARE for c in clusters]),
                                     complete)
            if index in corrupt or index in late_bad:
                items = CA.bad_crc(items)
            self.bench.drive_calo(items)
        return numbers

    async def check_all(self, frames):
        expected, packets = await self.check(frames=frames)
        await check_lane_counters(self, expected, lanes=range(P.LANES + 1))
        matched = sum(r.matching.matched for _, _, r in expected.frames)
        present = sum(r.matching.present for _, _, r in expected.frames)
        self.logger.info(f"{len(expected.frames)} frames, {present} with clusters present and the "
                         f"matching on, {matched} tracks matched, cluster lane counters "
                         f"{expected.stats['calo']}")
        return expected


@pyuvm.test()
class test_calo_basic_matching(CaloTest):
    """Frames of generated tracks with clusters, with the matching on, off and on again.

    The prediction table of bank 1 is loaded and read back. With CALO_CTRL.EN set, every frame's
    cluster frame completes up to 5 cycles before the frame's anchor and holds a cluster in each
    track's window, a tie, and decoys below E_MIN, invalid and one past a window edge. The same
    frames then go with EN clear and again with EN set, one frame without a cluster frame, one
    with a CRC error within the input contract, which gives it cause bad, and the last with a
    CRC error 30 cycles after its anchor, after its release, which leaves its clusters missing.
    Every record, the lane and sector counters, IRQ_STATUS and the error log must equal the
    model's, and every frame packet must leave L = 157 cycles after its anchor.
    """

    async def body(self):
        await self.setup_tables()
        assert CA.FRAME_BEATS == 18

        await self.calo_ctrl(True)
        self.send_with_clusters()
        await self.drain()
        await self.calo_ctrl(False)
        self.send_with_clusters()
        await self.drain()
        await self.calo_ctrl(True)
        self.send_with_clusters(skip=(2,), corrupt=(5,), late_bad=(7,))
        await self.drain()

        assert S.LATENCY == LATENCY_TARGET, f"the model's L is {S.LATENCY}"
        expected = await self.check_all(3 * self.FRAMES + 1)
        frames = expected.frames[1:]
        on = [r for _, _, r in frames[:self.FRAMES]]
        off = [r for _, _, r in frames[self.FRAMES:2 * self.FRAMES]]
        last = [r for _, _, r in frames[2 * self.FRAMES:]]
        problems = []
        if not all(r.matching.present and r.matching.matched == len(r.tracks) for r in on):
            problems.append("the first frames do not match every track in the model")
        if any(r.trailer.pack() >> 2 or r.match_beat for r in off):
            problems.append("a frame with EN clear has matching fields in the model")
        causes = [r.matching.cause for r in last]
        if causes != [0, 0, CA.CAUSE_MISSING, 0, 0, CA.CAUSE_BAD, 0, CA.CAUSE_MISSING]:
            problems.append(f"absent causes {causes} in the model")
        counters = await self.bus.calo_counters()
        self.logger.info(f"calo counters {counters}")
        if counters["CALO_ABSENT"] != 3:
            problems.append(f"CALO_ABSENT {counters['CALO_ABSENT']}, want 3")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_basic_reset_value(CaloTest):
    """With CALO_CTRL at its reset value, cluster frames change no record but the match beat's zero.

    The cluster lane still receives and counts, so its lane counters and the absent, late and
    replaced counters follow the model, and a cluster frame sent after its frame's deadline
    counts as late.
    """

    SEED = 92
    FRAMES = 4

    async def body(self):
        await self.setup_tables()
        value = await self.bus.read_ok(RG.CALO["CALO_CTRL"])
        assert value == 0, f"CALO_CTRL reads {value:#x} after reset"
        numbers = self.send_with_clusters(tie=False)
        deadline = {r.frame: r.deadline for r in self.timing()}[numbers[-1]]
        self.bench.drive_calo(CA.frame_samples(CA.cluster_frame(numbers[-1], []), deadline + 2))
        await self.drain()
        expected = await self.check_all(self.FRAMES + 1)
        if expected.stats["sector"]["calo_late"] != 1:
            self.fail_on([f"the model counts {expected.stats['sector']['calo_late']} late frames"])
        response = await self.bus.write(RG.CALO["CALO_CTRL"], 0xFFFFFFFF)
        value = await self.bus.read_ok(RG.CALO["CALO_CTRL"])
        assert response == OKAY and value == P.CALO_CTRL_MASK, \
            f"CALO_CTRL write of all ones answered {response}, reads {value:#x}"


@pyuvm.test()
class test_calo_basic_spy(CaloTest):
    """The spy's cluster rows and STATUS bit 14 against the model.

    A spy request answered ahead of four frames freezes the first of them, whose cluster frame
    carries energies and codes in every field and spare bits that the spy must drop. STATUS bit
    14 must read set between cluster frames and clear once the lane has timed out after the last.
    """

    SEED = 93
    FRAMES = 4

    async def body(self):
        await self.setup_tables()
        await self.calo_ctrl(True)
        answered = await self.ctrl(RG.SPY_REQUEST)
        await self.bench.wait_cycles(SP.CLEAR)
        self.logger.info(f"SPY_REQUEST answered in cycle {answered}")
        numbers = self.send_with_clusters(tie=False)

        # Read STATUS between the first two cluster frames
        await self.bench.wait_until(self.bench.anchor_of(numbers[1]) - 8)
        during = await self.bus.read_ok(self.regs.STATUS)
        read_during = self.bench.cycle
        await self.drain()
        after = await self.bus.read_ok(self.regs.STATUS)
        read_after = self.bench.cycle

        expected = await self.check_all(self.FRAMES + 1)
        lane = expected.stats["calo_lane"].receiver
        problems = []
        for name, value, cycle in (("during", during, read_during), ("after", after, read_after)):
            want = lane.locked_at(cycle - 2)
            if bool(value & RG.CALO["STATUS_CALO_LOCKED"]) != want or want != (name == "during"):
                problems.append(f"STATUS {value:#x} read {name} the frames in cycle {cycle}, the "
                                f"model's lane is {'locked' if want else 'not locked'}")

        # Compare the frozen cluster rows with the model's capture of the requested frame
        released, status, result = expected.frames[1]
        frozen = await self.spy.frame()
        pairs, present = await self.bus.spy_clusters()
        words = SPY.capture(released, status, result).words(self.build)
        want = [(words[CA.SPY_BASE + 8 * i], words[CA.SPY_BASE + 8 * i + 4])
                for i in range(CA.CLUSTERS)]
        self.logger.info(f"spy frozen on frame {frozen:#x}, present word {present}, "
                         f"{sum(1 for _, high in pairs if high >> 31)} valid clusters")
        if frozen != released.frame:
            problems.append(f"SPY_FRAME {frozen:#x}, the request reaches frame {released.frame:#x}")
        if pairs != want or present != words[CA.SPY_PRESENT]:
            problems.append(f"spy cluster rows {pairs} present {present}, the model's {want} "
                            f"present {words[CA.SPY_PRESENT]}")
        self.fail_on(problems)


@pyuvm.test()
class test_calo_basic_swap_at_matching_done(CaloTest):
    """A table swap completes only once the last frame on the old bank has left the matching.

    Bank 0 gets the same roads and coefficients as bank 1 and its own prediction table. With
    frames and clusters running, TABLE_SWAP is answered between the closes of frames 2 and 3,
    and a write that empties the window of frame 2's first track in bank 1's prediction table
    is retried until the block takes it. The write must be taken no earlier than frame 2's
    cluster deadline and at most SWAP_SLACK cycles after its trailer enters the output FIFO,
    and frame 2 must still match with the old entry: every record is checked with the model.
    """

    SEED = 94
    FRAMES = 6
    LAST_OLD = 2
    SWAP_SLACK = 12
    RETRY_LIMIT = 60

    async def body(self):
        await self.setup_tables()
        loader = SP.RecordedLoader(self)
        await loader.load_tables(0, self.tables)
        other = prediction_table(self.rng)
        await loader.load_predict(0, other)
        await self.calo_ctrl(True)

        # Swap between the closes of the last frame on bank 1 and the first on bank 0
        numbers = self.send_with_clusters(tie=False)
        await self.bench.wait_until(self.bench.anchor_of(numbers[self.LAST_OLD]) + 4)
        answered = await self.ctrl(RG.TABLE_SWAP)
        first_new = self.bench.anchor_of(numbers[self.LAST_OLD + 1])
        assert answered <= first_new - 8, f"swap answered in cycle {answered}, next close {first_new}"

        # Retry a write that would change frame 2's first match until the swap lets it through
        track = self.tracks[self.LAST_OLD][0]
        entry = CA.entry_index(track.momentum, MOM_SHIFT)
        old = self.tables.predict[entry]
        changed = CA.Prediction(old.polar_offset + 4000, old.azimuth_offset, 0, 0)
        address = loader.predict_address(1, entry, 0)
        attempts = 0
        while True:
            response = await self.bus.write(address, changed.words()[0])
            taken = self.bench.cycle
            if response == OKAY:
                self.schedule.swap_done("table")
                want = self.schedule.write(taken, address, changed.words()[0])
                assert want == OKAY, f"the model refuses the write taken in cycle {taken}"
                break
            want = self.schedule.write(taken, address, changed.words()[0])
            assert response == want, f"write answered {response} in cycle {taken}, model {want}"
            attempts += 1
            assert attempts < self.RETRY_LIMIT, "the swap stayed pending"
        await self.bench.wait_until(self.bench.anchor_of(numbers[-1]) + 1)
        await self.drain()

        expected = await self.check_all(self.FRAMES + 1)
        released, status, result = expected.frames[1 + self.LAST_OLD]
        packet = next(p for p in O.play_output(expected.frames).sent if p.frame == released.frame)
        self.logger.info(f"swap answered in cycle {answered}, write taken in cycle {taken} after "
                         f"{attempts} refusals; frame {released.frame:#x} deadline "
                         f"{released.deadline}, trailer entry {packet.trailer_entry}")
        problems = []
        if status.table_bank != 1 or expected.frames[2 + self.LAST_OLD][1].table_bank != 0:
            problems.append("the swap did not fall between the chosen frames")
        if not released.deadline < taken <= packet.trailer_entry + self.SWAP_SLACK:
            problems.append(f"write taken in cycle {taken}, want after {released.deadline} and by "
                            f"{packet.trailer_entry + self.SWAP_SLACK}")
        table = list(released.predict)
        table[entry] = changed
        later = CA.match_frame(result.tracks, released.clusters, table,
                               CA.Control.from_word(released.calo_ctrl))
        if later.indexes == result.matching.indexes:
            problems.append("the refused entry would not have changed the frame's matches")
        self.fail_on(problems)
