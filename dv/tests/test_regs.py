"""Register map, error responses, interrupt, counters and reset under traffic."""

import numpy as np
import pyuvm

from fsymodel import calo as CA
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import stream as S

import coverage_points as CV
import fsy_regs as RG
from lane_stim import random_hits
from flows import (check, check_lane_counters, check_sector_counters, drive, irq_causes,
                   lane_stats, plan_frames, statuses, summary)
from fsy_env import OKAY, SLVERR, FsyTest
from scoreboard import Scoreboard, split_packets

STALL_SPACING = 35
STALL_BEATS = 5
SUMMARY_LATE = 1 << 10
CLUSTER_EARLY = 4
CADENCE_BREAK = 20
SEQUENCE_JUMP = 5


def reset_values(build, regs):
    return {
        regs.ID: 0x46535954,
        regs.BUILD: MR.build_word(build),
        regs.SIZES: build.roads_per_bank | 1024 << 16,
        regs.CTRL: 0, regs.SL_MIN: 0x24924, regs.REGION_MIN: 0x888, regs.DEAD_CREDIT: 2,
        regs.FILTER: 0x22, regs.SLOPE_TOL: 7, regs.LANE_TIMEOUT: 32, regs.SCRUB_CTRL: 0x101,
        regs.IRQ_STATUS: 0, regs.IRQ_ENABLE: 0, regs.SPY_TRIGGER: 0, regs.SPY_FRAME: 0,
        regs.LOG_STATUS: 0, regs.LOG_HEAD0: 0, regs.LOG_HEAD1: 0,
        RG.DRIFT_CTRL: 0, RG.WINDOW_CTRL: 0, RG.POLAR_CTRL: 0, RG.CALO["CALO_CTRL"]: 0,
    }


@pyuvm.test()
class test_reset_values(FsyTest):
    async def body(self):
        regs = self.bus.load_regs()
        bus = self.bus

        # Hold a table write until the initializer is done
        started = self.bench.cycle
        response = await bus.write(regs.road_word(1, 3, 1, 2), 0x1234_5679)
        held = self.bench.cycle - started
        status = await bus.read_ok(regs.STATUS)
        self.logger.info(f"road write before INIT_DONE answered after {held} cycles, STATUS {status:#x}")
        assert response == OKAY, f"road write to the shadow bank got {response}"
        assert status & RG.INIT_DONE, "a table write was answered before INIT_DONE"
        assert held <= 2200 + 64, f"the held table write took {held} cycles"
        assert await bus.read_ok(regs.road_word(1, 3, 1, 2)) == 0x1234_5679, \
            "the initializer overwrote a held table write"

        # Registers at their reset values
        for address, want in reset_values(self.build, regs).items():
            value = await bus.read_ok(address)
            if address == regs.STATUS:
                continue
            assert value == want, f"register {address:#05x} reads {value:#x}, reset value {want:#x}"
        status = await bus.read_ok(regs.STATUS)
        assert status == RG.INIT_DONE, f"STATUS {status:#x} after initialization"

        # Counters cleared, the cluster lane's block included
        for lane in range(P.LANES + 1):
            assert await bus.lane_counters(lane) == [0] * 8, f"lane {lane} counters not zero"
        assert not any((await bus.sector_counters()).values())

        # Default shift table in both banks, clear masks, zero tables and spy
        table = self.build.default_shift_table()
        for bank in (0, 1):
            for k in range(self.build.slopes):
                word = await bus.read_ok(regs.shift_word(bank, k))
                assert word == P.pack_shift_pattern(table[k]), f"shift bank {bank} pattern {k}: {word:#x}"
        for address in (regs.mask_word(0, 0, 0, 0, 0), regs.mask_word(1, 1, 5, 5, 1),
                        regs.road_word(0, 0, 0, 0), regs.coef_word(1, 1023, 10),
                        regs.coef_word(0, 5, 3), regs.spy_hit_word(0, 0, 0),
                        regs.spy_status_word(3), regs.polar_word(0, 0, 0),
                        regs.polar_word(1, 31, 31), regs.polar_bin_word(0, 0),
                        regs.polar_bin_word(1, 1), CA.predict_address(0, 0, 0),
                        CA.predict_address(1, CA.ENTRIES - 1, 1), CA.SPY_BASE + 0x7C,
                        CA.SPY_PRESENT):
            assert await bus.read_ok(address) == 0, f"{address:#x} not zero after reset"
        self.logger.info("reset values, counters, default tables and cleared windows checked")


@pyuvm.test()
class test_error_responses(FsyTest):
    async def body(self):
        regs = self.bus.load_regs()
        bus = self.bus
        await self.wait_init()
        build = self.build

        # Unmapped reads
        unmapped = [0x064, 0x0FC, regs.lane_counter(7, 0), regs.sector_counter(30), 0x314,
                    0x334, 0x340, 0x30008, 0x010C0, 0x01088, regs.shift_word(2, 0), 0x62008,
                    0x6201C, 0x62020, 0x63200, 0x86084, 0xFFFFC]
        if build.slopes < 16:
            unmapped.append(regs.shift_word(0, build.slopes))
        for address in unmapped:
            value, response = await bus.read(address)
            assert (value, response) == (0, SLVERR), \
                f"read of unmapped {address:#x} gave {value:#x} response {response}"
            assert await bus.write(address, 0xFFFFFFFF) == SLVERR, f"write to unmapped {address:#x}"

        async def refused(address, value, size=4, reason=""):
            before = await bus.read_ok(address) if address < 0x80000 else None
            response = await bus.write(address, value, size)
            assert response == SLVERR, f"{reason}: write of {value:#x} to {address:#x} got {response}"
            if before is not None:
                after = await bus.read_ok(address)
                assert after == before, f"{reason}: refused write changed {address:#x} to {after:#x}"

        # Partial strobes, read-only targets and the spy window
        await refused(regs.SL_MIN, 0x36DB6, size=2, reason="partial strobes")
        await refused(regs.LANE_TIMEOUT, 20, size=1, reason="partial strobes")
        for address in (regs.ID, regs.BUILD, regs.SIZES, regs.STATUS, regs.SPY_FRAME,
                        regs.LOG_STATUS, regs.LOG_HEAD0, regs.LOG_HEAD1, regs.lane_counter(0, 0),
                        regs.sector_counter(0)):
            await refused(address, 0x5A5A5A5A, reason="read-only")
        for address in (regs.spy_hit_word(1, 2, 1), regs.spy_segment_word(3, 2),
                        regs.spy_list_word(2, 7, 1), regs.spy_status_word(0), CA.SPY_PRESENT):
            await refused(address, 1, reason="spy window")

        # Out-of-range fields
        for address, value in ((regs.SL_MIN, 0x24923), (regs.SL_MIN, 0x3C924),
                               (regs.REGION_MIN, 0x887), (regs.REGION_MIN, 0xD88),
                               (regs.DEAD_CREDIT, 7), (regs.FILTER, 0x20), (regs.FILTER, 0x72),
                               (regs.LANE_TIMEOUT, 7), (regs.LANE_TIMEOUT, 41),
                               (regs.SCRUB_CTRL, 0x001)):
            await refused(address, value, reason="out of range")

        # In-range writes with reserved bits set
        for address, value, want in ((regs.DEAD_CREDIT, 0xFFFFFFF6, 6),
                                     (regs.LANE_TIMEOUT, 0xFFFFFFE8, 40),
                                     (regs.SL_MIN, 0xFFFC0000 | 0x36DB6, 0x36DB6),
                                     (regs.REGION_MIN, 0xCCC, 0xCCC),
                                     (regs.FILTER, 0x63, 0x63), (regs.SLOPE_TOL, 0xF, 0xF),
                                     (regs.SCRUB_CTRL, 0xFF1, 0xFF1),
                                     (RG.WINDOW_CTRL, 0xFFFFFFFF, RG.WINDOW_CTRL_MASK),
                                     (RG.WINDOW_CTRL, RG.window_ctrl(True, 1, 2), 0x211),
                                     (RG.WINDOW_CTRL, 0, 0), (RG.POLAR_CTRL, 0xFFFFFFFF, RG.POLAR_EN),
                                     (RG.POLAR_CTRL, 0, 0),
                                     (RG.CALO["CALO_CTRL"], 0xFFFFFFFF, P.CALO_CTRL_MASK),
                                     (RG.CALO["CALO_CTRL"], 0, 0)):
            assert await bus.write(address, value) == OKAY, f"in-range write to {address:#x}"
            assert await bus.read_ok(address) == want, f"{address:#x} does not read {want:#x}"

        # Tables: the active bank is refused, the shadow bank is written
        windows = [lambda bank: regs.shift_word(bank, 2),
                   lambda bank: regs.mask_word(bank, 0, 1, 2, 3),
                   lambda bank: regs.road_word(bank, 5, 1, 4),
                   lambda bank: regs.coef_word(bank, 77, 6),
                   lambda bank: regs.polar_word(bank, 3, 17),
                   lambda bank: regs.polar_bin_word(bank, 0),
                   lambda bank: regs.polar_bin_word(bank, 1),
                   lambda bank: CA.predict_address(bank, 19, 1)]
        for window in windows:
            await refused(window(0), 0x15, reason="active bank")
            assert await bus.write(window(1), 0x15) == OKAY, f"shadow write to {window(1):#x}"
            assert await bus.read_ok(window(1)) == 0x15

        # With a swap pending, both banks of the pair are refused
        await bus.write_ok(regs.CTRL, RG.TABLE_SWAP)
        await bus.write_ok(regs.CTRL, RG.MASK_SWAP)
        status = await bus.read_ok(regs.STATUS)
        assert status & (RG.TABLE_SWAP_PENDING | RG.MASK_SWAP_PENDING) == \
            RG.TABLE_SWAP_PENDING | RG.MASK_SWAP_PENDING, f"STATUS {status:#x}"
        assert await bus.write(regs.CTRL, RG.TABLE_SWAP) == OKAY, "repeated swap command"
        assert await bus.read_ok(regs.CTRL) == 0, "command bits must read as zero"
        for window in windows:
            for bank in (0, 1):
                await refused(window(bank), 0x2A, reason=f"swap pending, bank {bank}")
        self.logger.info("unmapped, strobe, read-only, range and bank refusals checked")


@pyuvm.test()
class test_w1c_and_irq(FsyTest):
    """Interrupt causes, the error log, masking and write-one-to-clear after a run of errors.

    Frame 30 is made late by the specification's definition. Lanes 0 and 1 complete it on time,
    while lanes 2 to 5 send its header and five hit beats 35 cycles apart and then stop, so
    they stay locked and time out (LANE_TIMEOUT 40) about 190 cycles after the anchor. The
    window opens only then, so the frame closes after its FIFO entry cycle (anchor + L - 5 for
    its status beats and trailer) and its packet can only enter the FIFO late, whatever the
    pipeline's own depth. It must raise cause 8, count once in LATE_FRAMES and log summary bit
    10.
    """

    async def body(self):
        regs = self.bus.load_regs()
        bus = self.bus
        build = self.build
        await self.wait_init()
        await bus.write_ok(regs.LANE_TIMEOUT, 40)
        await bus.write_ok(regs.IRQ_ENABLE, 0x7FF)
        await bus.write_ok(regs.CTRL, RG.SPY_ARM)
        await bus.write_ok(regs.CTRL, RG.SPY_REQUEST)
        assert int(self.bench.dut.irq_o.value) == 0, "irq_o high with no cause"

        # Lane errors, a forward jump, a restart, a region overflow and a late frame
        rng = np.random.default_rng(31)
        hits = [random_hits(rng, build, tracks=(0, 3), occupancy=0.002) for _ in range(40)]
        hits[37] = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
        for wire in range(12, build.wires - 20, 20 if build.wires == 256 else 11):
            hits[37][:, :, wire] = True
        plan = plan_frames(self, 40, first_number=10, hits=hits)
        for index in range(10, 40):
            for lane_frame in plan.frames[index]:
                lane_frame.renumber(lane_frame.number + 5 if index < 20 else lane_frame.number - 100)
        for index in list(range(36)) + [38, 39]:
            plan.frames[index][5].bad_crc()

        # Stall lanes 2 to 5 inside frame 30 until they time out, long after lanes 0 and 1 complete
        for lane in range(2, P.LANES):
            for beat in range(1, 1 + STALL_BEATS):
                plan.frames[30][lane].gap_before(beat, STALL_SPACING - 1)
            plan.frames[30][lane].truncate(1 + STALL_BEATS)
        for index in range(31, 37):
            for lane_frame in plan.frames[index]:
                lane_frame.silence()
        lanes = await drive(self, plan)
        expected, _ = check(self, lanes, timeout=40)
        frames = expected.frames

        # Frame 30 closes after its FIFO entry cycle, so it is late whatever the pipeline depth
        stalled = next(r for r, _, _ in frames if r.frame == plan.frames[30][0].number)
        entry = S.entry_cycle(stalled.anchor, R.packet_beats(0))
        self.logger.info(f"frame {stalled.frame:#x}: anchor {stalled.anchor}, close {stalled.close}, "
                         f"FIFO entry cycle {entry}, lane codes {stalled.lane_code}")
        assert stalled.close > entry and stalled.late, "the stalled frame is not late in the model"

        # Interrupt status against the model's events
        want = irq_causes(expected) | 1 << 7
        counters = await bus.sector_counters()
        late = [(r.frame, r.anchor, r.close, r.release) for r, _, _ in frames if r.late]
        self.logger.info(f"late frames in the model (number, anchor, close, release): {late}, "
                         f"LATE_FRAMES {counters['LATE_FRAMES']}")
        status = await bus.read_ok(regs.IRQ_STATUS)
        CV.sample_irq(status)
        self.logger.info(f"IRQ_STATUS {status:#05x}, expected {want:#05x}")
        failures = []
        if status != want:
            failures.append(f"IRQ_STATUS {status:#05x}, expected {want:#05x}")
        assert int(self.bench.dut.irq_o.value) == 1, "irq_o low with enabled causes"
        assert any(r.late for r, _, _ in frames) and any(s.restart for s in statuses(expected))

        # Spy capture of the first released frame
        assert await bus.read_ok(regs.SPY_FRAME) == frames[0][0].frame
        assert await bus.read_ok(regs.STATUS) & RG.SPY_FROZEN, "SPY_FROZEN not set"

        # Error log: entries up to the late frame's, count and losses
        logged = [(r.frame, summary(r, s)) for r, s, _ in frames if summary(r, s)]
        log_status = await bus.read_ok(regs.LOG_STATUS)
        assert log_status & 0x3F == min(32, len(logged)), f"LOG_STATUS {log_status:#x}"
        assert log_status >> 16 == max(0, len(logged) - 32), f"LOG_STATUS {log_status:#x}"
        popped = 1 + next(i for i, (frame, _) in enumerate(logged) if frame == stalled.frame)
        assert popped <= 32 and logged[popped - 1][1] & SUMMARY_LATE, logged[popped - 1]
        for frame, bits in logged[:popped]:
            head0 = await bus.read_ok(regs.LOG_HEAD0)
            head1 = await bus.read_ok(regs.LOG_HEAD1)
            if (head0, head1) != (frame, 1 << 31 | bits):
                failures.append(f"log head {head0:#x} {head1:#x}, expected frame {frame:#x} "
                                f"summary {bits:#x}")
            await bus.write_ok(regs.LOG_POP, 0)
        self.logger.info(f"{popped} log entries read, the last one the late frame's")
        assert await bus.read_ok(regs.LOG_STATUS) & 0x3F == min(32, len(logged)) - popped

        # Masking and write-one-to-clear
        await bus.write_ok(regs.IRQ_ENABLE, 0)
        await self.bench.wait_cycles(2)
        assert int(self.bench.dut.irq_o.value) == 0, "irq_o high with every cause disabled"
        await bus.write_ok(regs.IRQ_ENABLE, 1 << 7)
        await self.bench.wait_cycles(2)
        assert int(self.bench.dut.irq_o.value) == 1, "irq_o low with cause 7 enabled"
        await bus.write_ok(regs.IRQ_STATUS, 1 << 7)
        await self.bench.wait_cycles(2)
        assert int(self.bench.dut.irq_o.value) == 0, "irq_o high after cause 7 was cleared"
        assert await bus.read_ok(regs.IRQ_STATUS) == status & ~(1 << 7)
        await bus.write_ok(regs.IRQ_STATUS, 0x7FF)
        assert await bus.read_ok(regs.IRQ_STATUS) == 0
        await check_lane_counters(self, expected)
        try:
            await check_sector_counters(self, expected)
        except AssertionError as error:
            failures.append(str(error))
        assert not failures, "; ".join(failures)


@pyuvm.test()
class test_cluster_lane_causes(FsyTest):
    """The cluster lane's sequence and cadence errors raise causes 9 and 10 on their own.

    The hit lanes carry ten clean frames and CALO_CTRL keeps its reset value, so only the
    cluster lane can raise either cause. Frames 1 to 8 get a cluster frame that completes 4
    cycles before their anchor, except that frame 5's trailer comes 20 cycles after frame 4's
    and frame 7's header carries a number 5 ahead. IRQ_STATUS and the cluster lane's counters
    must equal the model's.
    """

    async def body(self):
        regs = self.bus.load_regs()
        await self.wait_init()
        plan = plan_frames(self, 10, first_number=0x300, seed=61)
        lanes = plan.lanes()
        self.bench.drive_lanes(lanes)

        # Send the cluster frames with one cadence break and one sequence jump
        numbers = [frames[0].number for frames in plan.frames]
        for index in range(1, 9):
            complete = self.bench.anchor_of(numbers[index]) - CLUSTER_EARLY
            if index == 5:
                complete = self.bench.anchor_of(numbers[4]) - CLUSTER_EARLY + CADENCE_BREAK
            number = numbers[index] + (SEQUENCE_JUMP if index == 7 else 0)
            self.bench.drive_calo(CA.frame_samples(CA.cluster_frame(number, []), complete))
        last = max(c for items in lanes for c, _ in items)
        self.logger.info(f"cluster frames for frames 1 to 8 of {numbers[0]:#x} to {numbers[-1]:#x}, "
                         f"hit lanes until cycle {last}")
        await self.bench.wait_until(last + 250)
        await self.drain()

        # Compare the causes and the cluster lane's counters with the model
        expected, _ = check(self, lanes)
        stats = lane_stats(expected.stats)
        assert stats[P.LANES]["sequence"] > 0 and stats[P.LANES]["cadence"] == 1, stats[P.LANES]
        assert not any(lane["sequence"] or lane["cadence"] for lane in stats[:P.LANES]), stats
        want = irq_causes(expected)
        status = await self.bus.read_ok(regs.IRQ_STATUS)
        CV.sample_irq(status)
        self.logger.info(f"IRQ_STATUS {status:#05x}, expected {want:#05x}, cluster lane counters "
                         f"{stats[P.LANES]}")
        assert want & (1 << MR.IRQ_SEQUENCE | 1 << MR.IRQ_CADENCE) == \
            1 << MR.IRQ_SEQUENCE | 1 << MR.IRQ_CADENCE, f"model causes {want:#05x}"
        assert status == want, f"IRQ_STATUS {status:#05x}, expected {want:#05x}"
        await check_lane_counters(self, expected, lanes=range(P.LANES + 1))


@pyuvm.test()
class test_counter_clear(FsyTest):
    async def body(self):
        regs = self.bus.load_regs()
        bus = self.bus
        await self.wait_init()
        await bus.write_ok(regs.CTRL, RG.TRACK_EN)
        plan = plan_frames(self, 8, first_number=3, seed=41)
        for index in (2, 3, 5):
            plan.frames[index][index].bad_crc()
        plan.frames[6][1].renumber(77)
        cfg = dict(P.default_config(), track_on=True)
        expected, _ = check(self, await drive(self, plan), cfg=cfg)
        await check_lane_counters(self, expected)
        counters = await check_sector_counters(self, expected)
        assert counters["FRAMES_SENT"] == 8 and counters["FRAMES_RELEASED"] == 8, counters
        await bus.write_ok(regs.CTRL, RG.TRACK_EN | RG.COUNTER_CLEAR)
        assert await bus.read_ok(regs.CTRL) == RG.TRACK_EN, "command bits must read as zero"
        for lane in range(P.LANES):
            assert await bus.lane_counters(lane) == [0] * 8, f"lane {lane} counters not cleared"
        counters = await bus.sector_counters()
        assert not any(counters.values()), counters
        self.logger.info("counters cleared")


@pyuvm.test()
class test_reset_mid_traffic(FsyTest):
    async def body(self):
        regs = self.bus.load_regs()
        bench = self.bench
        plan = plan_frames(self, 24, first_number=200, seed=51)
        lanes = plan.lanes()
        reset_at = plan.frames[10][0].cycles[12]
        bench.drive_lanes(lanes)
        out = bench.plan_reset(reset_at, 5)
        release = out - 2
        self.logger.info(f"reset from cycle {reset_at} to {release}, out of reset at {out}")

        # Present a read before the block leaves reset
        accepted, data = await bench.read_across_reset(regs.ID)
        self.logger.info(f"read presented at reset accepted in cycle {accepted}, answer {data}")
        assert accepted == out, f"read accepted in cycle {accepted}, first cycle out of reset is {out}"
        assert data == (0x46535954, OKAY), data
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()

        await bench.wait_until(max(c for items in lanes for c, _ in items) + 250)
        await self.drain()

        # Before the reset: frames delivered in order and bit-exact, in-flight frames lost
        before = [[item for item in items if item[0] < reset_at] for items in lanes]
        after = [[item for item in items if item[0] >= out] for items in lanes]
        board = Scoreboard(self.build, self.logger)
        early = board.expect(before)
        beats_before = [b for b in bench.beats if b.cycle < reset_at]
        packets, _ = split_packets(beats_before)
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        for index in missing:
            released = early.frames[index][0]
            assert released.anchor + S.LATENCY >= reset_at - 20, \
                f"frame {released.frame:#x} due well before the reset is missing"
        assert not [p for p in packets if R.split_tuser(p[0].user)[0] == R.KIND_GAP_FIFO]
        board.assert_clean()

        # After the reset: a fresh block
        expected, _ = check(self, after, beats=[b for b in bench.beats if b.cycle >= out],
                            label="after reset: ")
        assert statuses(expected)[0].restart is False
        await check_sector_counters(self, expected)
        await check_lane_counters(self, expected)
