"""AXI4-Lite slave: response bounds, registered readies and reset."""

import cocotb
import numpy as np
import pyuvm

from fsymodel import banks as BK
from fsymodel import calo as CA
from fsymodel import regs as MR

from axil_pins import TABLE_LIMIT, AxilPins, Mirror
from fsy_env import OKAY, FsyTest

BUILDS = ["large", "small"]

INIT_LIMIT = 2200
HELD_ROAD = BK.road_address(1, 0, 0, 5)
HELD_DATA = 0x12
OFFSETS = range(5)
SAME_CYCLE_REGISTERS = ("SLOPE_TOL", "IRQ_ENABLE", "SPY_TRIGGER", "DRIFT_CTRL", "WINDOW_CTRL",
                        "CALO_CTRL", "FILTER", "LANE_TIMEOUT")
UNMAPPED_REGISTERS = (0x064, 0x0FC, 0x314, 0x340)
UNMAPPED_WINDOWS = (0x30008, 0x010C0, 0x62008, 0x63200, 0x86084, 0xFFFFC)


def in_range(register, rng):
    """A random word of a register whose fields all lie in their ranges."""
    word = int(rng.integers(1 << 32)) & register.mask
    for field in register.fields:
        value = int(rng.integers(field.minimum, field.maximum + 1))
        word &= ~(((1 << field.width) - 1) << field.low)
        word |= value << field.low
    return word


class AxilTest(FsyTest):
    """Base test with the pin-level port on the bus in place of the bus master."""

    WATCHDOG = 120_000
    STREAM = 0

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.start()
        bench.watchdog = self.WATCHDOG
        self.rng = np.random.default_rng([cocotb.RANDOM_SEED, self.STREAM])
        self.port = AxilPins(bench, self.logger, self.rng)
        self.port.start()
        self.port.watch_edges()
        self.logger.info(f"{type(self).__name__}: {self.build.name} build, seed {cocotb.RANDOM_SEED}")
        self.out_of_reset = await bench.reset()
        self.mirrors = [Mirror(self.port, self.build, self.out_of_reset)]
        try:
            await self.body()
            await self.port.idle()
        finally:
            self.port.check_all_answered()
            checked = sum(mirror.check() for mirror in self.mirrors)
            failures = self.port.summary()
            self.logger.info(f"{len(self.port.accesses)} accesses, {checked} checked against the "
                             f"reference, {len(failures)} kinds of failure")
        assert not bench.errors, f"{len(bench.errors)} bench errors, first: {bench.errors[0]}"
        assert not failures, f"{len(failures)} kinds of failure: " + " | ".join(failures)
        self.drop_objection()

    # Helpers
    @property
    def mirror(self):
        return self.mirrors[-1]

    def new_mirror(self, end, start):
        """Check accesses accepted from `start` on against a fresh reference, after a reset."""
        self.mirror.end = end
        self.mirrors.append(Mirror(self.port, self.build, start))

    def fail(self, text, kind=None):
        self.port.error(("check", kind or text), text)

    async def accepted(self, access, within=64):
        """Wait until an access is accepted; fail after `within` cycles."""
        deadline = self.port.sampled + within
        while access.accepted is None:
            if self.port.sampled >= deadline:
                raise AssertionError(f"{access.name()} presented at edge "
                                     f"{self.port.edge(access.at)} not accepted in {within} cycles")
            await self.port.wait_sample(self.port.sampled + 1)
        return access

    async def poll_init(self, within=INIT_LIMIT + 200):
        """Read STATUS back to back until INIT_DONE reads 1.

        Return the acceptance edge of the last read that found it clear (None when the
        first read found it set) and the answer edge of the first read that found it set.
        """
        port = self.port
        start = port.sampled
        clear = None
        while True:
            read = await port.finish(port.read(MR.STATUS), within)
            if read.value is not None and read.value & MR.INIT_DONE:
                return clear, read.answered
            clear = read.accepted
            if port.sampled - start > within:
                raise AssertionError(f"STATUS.INIT_DONE still clear at edge {port.edge(port.sampled)}")

    async def after_init(self):
        _, done = await self.poll_init()
        self.mirror.settled = done
        self.logger.info(f"INIT_DONE read at edge {self.port.edge(done)}")
        return done

    async def write_ok(self, address, value):
        write = await self.port.finish(self.port.write(address, value), 200)
        assert write.response == OKAY, f"{write.name()} got response {write.response}"

    def expect_at(self, access, what, edge_cycle, want):
        if edge_cycle != want:
            seen = "never" if edge_cycle is None else f"at edge {self.port.edge(edge_cycle)}"
            self.fail(f"{access.name()}: {what} {seen}, expected at edge {self.port.edge(want)}",
                      kind=(access.kind, what))

    # Random traffic
    def address_pool(self):
        """Registers, counters and table words that the random traffic reads and writes."""
        build = self.build
        registers = [r.offset for r in MR.REGISTERS]
        counters = [MR.lane_counter_address(lane, k) for lane in (0, 6) for k in (0, 7)] + \
            [MR.sector_counter_address(k) for k in (0, 19, 29)] + \
            [MR.share_counter_address(1, 4)]
        positions = (0, build.positions - 1, 5)
        tables = [BK.road_address(bank, p, build.slope_bins - 1, e)
                  for bank in (0, 1) for p in positions for e in (0, 7)]
        tables += [BK.coef_address(bank, c, j) for bank in (0, 1) for c, j in ((0, 0), (1023, 10), (77, 6))]
        tables += [BK.mask_address(bank, kind, 5, 5, build.wires // 32 - 1)
                   for bank in (0, 1) for kind in (0, 1)]
        tables += [BK.shift_address(bank, build.slopes - 1) for bank in (0, 1)]
        tables += [BK.nominal_address(1, 2), BK.distance_address(1, 1), BK.mode_address(1)]
        tables += [BK.polar_address(bank, 31, 3) for bank in (0, 1)]
        tables += [BK.polar_bins_address(1, j) for j in (0, 1)]
        tables += [BK.predict_address(bank, 19, 1) for bank in (0, 1)]
        tables += [0x80000, 0x83004, CA.SPY_PRESENT]
        return registers + counters + list(UNMAPPED_REGISTERS), tables + list(UNMAPPED_WINDOWS)

    def pick(self, pools, table_share):
        registers, tables = pools
        pool = tables if self.rng.random() < table_share else registers
        return int(pool[int(self.rng.integers(len(pool)))])

    def write_word(self, address):
        """Data and strobes for a random write: in range, raw or with partial strobes."""
        rng = self.rng
        strobe = int(rng.integers(1, 15)) if rng.random() < 0.08 else 0xF
        register = MR.BY_OFFSET.get(address)
        if register is not None and register.name == "CTRL":
            return int(rng.integers(2)), strobe
        if register is not None and register.fields and rng.random() < 0.7:
            return in_range(register, rng), strobe
        if register is not None and rng.random() < 0.6:
            return int(rng.integers(1 << 32)) & register.mask, strobe
        return int(rng.integers(1 << 32)), strobe

    def backpressure(self, busy):
        """B or R ready: high with probability `busy`, with occasional stalls of up to 20 cycles."""
        rng = self.rng
        state = {"until": -1}

        def ready(cycle):
            if cycle < state["until"]:
                return 0
            if rng.random() < 0.01:
                state["until"] = cycle + int(rng.integers(1, 21))
                return 0
            return int(rng.random() < busy)
        return ready

    def delay(self):
        rng = self.rng
        return 0 if rng.random() < 0.4 else int(rng.integers(1, 8))

    async def write_traffic(self, count, pools, table_share):
        port, rng = self.port, self.rng
        for _ in range(count):
            address = self.pick(pools, table_share)
            data, strobe = self.write_word(address)
            base = port.next_cycle() + self.delay()
            skew = int(rng.integers(-3, 4)) if rng.random() < 0.4 else 0
            write = port.write(address, data, at=base + max(0, skew), w_at=base + max(0, -skew),
                               strobe=strobe)
            if rng.random() < 0.3:
                await self.accepted(write, 400)
            else:
                await port.finish(write, 400)

    async def read_traffic(self, count, pools, table_share):
        port, rng = self.port, self.rng
        for _ in range(count):
            read = port.read(self.pick(pools, table_share), at=port.next_cycle() + self.delay())
            if rng.random() < 0.3:
                await self.accepted(read, 400)
            else:
                await port.finish(read, 400)

    async def random_traffic(self, count, table_share=0.4, busy=0.6):
        """Random reads and writes on both channels with random B and R backpressure."""
        port = self.port
        pools = self.address_pool()
        port.b_ready = self.backpressure(busy)
        port.r_ready = self.backpressure(busy)
        start = port.sampled
        writer = cocotb.start_soon(self.write_traffic(count, pools, table_share))
        reader = cocotb.start_soon(self.read_traffic(count, pools, table_share))
        await writer
        await reader
        await port.idle()
        port.b_ready = port.r_ready = lambda cycle: 1
        mine = [a for a in port.accesses if a.accepted is not None and a.accepted > start]
        for register in (True, False):
            latencies = [a.latency for a in mine if a.register == register and a.latency is not None]
            if latencies:
                self.logger.info(f"{'register' if register else 'table'} accesses: {len(latencies)}, "
                                 f"latency {min(latencies)} to {max(latencies)} cycles")
        self.logger.info(f"{len(mine)} random accesses over {port.sampled - start} cycles")


@pyuvm.test()
class test_axil_read_beside_held_write(AxilTest):
    """Register reads are answered while a table write waits for the initializer.

    A write of 0x12 to road word 0x28014 (shadow bank) is presented on AW and W together as
    the block leaves reset, so it is accepted at edge 1 and held until INIT_DONE. A read of ID
    follows three cycles after that acceptance, then STATUS is read back to back until
    INIT_DONE reads 1. Every read must be answered within 4 cycles, and the write only after
    a STATUS read has found INIT_DONE clear, within 64 cycles of the first one that finds it
    set, and it must survive the initializer.
    """

    async def body(self):
        port = self.port
        out = self.out_of_reset

        # Present the held write as the block leaves reset
        write = port.write(HELD_ROAD, HELD_DATA, at=out, held=True)
        await self.accepted(write, 16)
        self.expect_at(write, "accepted", write.accepted, out)

        # Read ID three cycles after that
        read = await port.finish(port.read(MR.ID, at=write.accepted + 3), INIT_LIMIT + 200)
        self.logger.info(f"ID read presented at edge {port.edge(read.at)}, accepted at "
                         f"{port.at_edge(read.accepted)}, RVALID at {port.at_edge(read.answered)}; "
                         f"table write BVALID at {port.at_edge(write.answered)}")

        # Poll STATUS while the write waits
        clear, done = await self.poll_init()
        self.logger.info(f"INIT_DONE clear up to the read accepted at edge "
                         f"{None if clear is None else port.edge(clear)}, set at edge {port.edge(done)}")
        if clear is None:
            self.fail(f"no STATUS read found INIT_DONE clear: the first was answered at edge "
                      f"{port.edge(done)}, after the initializer")
        await port.finish(write, 200)
        if clear is not None and write.answered <= clear:
            self.fail(f"held {write.name()} answered at edge {port.edge(write.answered)}, before "
                      f"the STATUS read at edge {port.edge(clear)} that found INIT_DONE clear")
        if write.answered > done + TABLE_LIMIT:
            self.fail(f"held {write.name()} answered at edge {port.edge(write.answered)}, more "
                      f"than {TABLE_LIMIT} cycles after INIT_DONE read 1 at edge {port.edge(done)}")

        # The held write outlives the initializer
        back = await port.finish(port.read(HELD_ROAD), 200)
        if back.value != HELD_DATA:
            self.fail(f"road word {HELD_ROAD:#x} reads {back.value:#x} after the held write of "
                      f"{HELD_DATA:#x}")


@pyuvm.test()
class test_axil_write_beside_held_read(AxilTest):
    """Register writes are answered while a table read waits for the initializer.

    A read of road word 0x28014 is presented as the block leaves reset and held until
    INIT_DONE. Register writes follow on the write channel from three cycles after its
    acceptance, one with AW first and one with W first. Each must be answered within
    4 cycles of its acceptance.
    """

    STREAM = 1

    async def body(self):
        port = self.port
        out = self.out_of_reset

        # Hold a table read
        read = port.read(HELD_ROAD, at=out, held=True)
        await self.accepted(read, 16)
        self.expect_at(read, "accepted", read.accepted, out)

        # Write registers on the other channel
        writes = [(MR.SLOPE_TOL, 5, 0), (MR.IRQ_ENABLE, 0x155, 2), (MR.SPY_TRIGGER, 0x40001, -2),
                  (MR.SL_MIN, 0x36DB6, 0)]
        at = read.accepted + 3
        for address, value, skew in writes:
            write = port.write(address, value, at=at + max(0, skew), w_at=at + max(0, -skew))
            await port.finish(write, INIT_LIMIT + 200)
            self.logger.info(f"{write.name()} accepted at edge {port.edge(write.accepted)}, "
                             f"BVALID at edge {port.edge(write.answered)}")
            at = port.next_cycle() + 1
        await port.finish(read, INIT_LIMIT + 200)
        self.logger.info(f"held table read answered at edge {port.edge(read.answered)}")
        if read.answered > out + INIT_LIMIT + TABLE_LIMIT:
            self.fail(f"held {read.name()} answered at edge {port.edge(read.answered)}")

        # Read the registers back
        for address, value, _ in writes:
            await port.finish(port.read(address), 200)


@pyuvm.test()
class test_axil_register_beside_table(AxilTest):
    """A register access on one channel beside a table access on the other.

    After initialization each table window is written (shadow bank, and the active bank,
    which is refused) with a read of SLOPE_TOL presented 0 to 4 cycles after the write, and
    read with a write of SLOPE_TOL presented 0 to 4 cycles after the read. Register accesses
    must be answered within 4 cycles, table accesses within 64, with the right data.
    """

    STREAM = 2

    async def body(self):
        port = self.port
        build = self.build
        await self.after_init()
        windows = [("road", BK.road_address(1, 3, build.slope_bins - 1, 2)),
                   ("active road", BK.road_address(0, 3, 1, 2)),
                   ("coefficient", BK.coef_address(1, 1023, 10)),
                   ("mask", BK.mask_address(1, 1, 5, 5, 1)),
                   ("shift", BK.shift_address(1, build.slopes - 1)),
                   ("refinement", BK.polar_address(1, 31, 31)),
                   ("prediction", BK.predict_address(1, 19, 1)),
                   ("spy", 0x80000)]
        worst = {"read": 0, "write": 0}
        for label, address in windows:
            for offset in OFFSETS:
                # Table write, then a register read
                at = port.next_cycle() + 1
                table = port.write(address, int(self.rng.integers(1 << 31)), at=at)
                read = port.read(MR.SLOPE_TOL, at=at + offset)
                await port.finish(table, 200)
                await port.finish(read, 200)
                worst["read"] = max(worst["read"], read.latency)

                # Table read, then a register write
                at = port.next_cycle() + 1
                table = port.read(address, at=at)
                write = port.write(MR.SLOPE_TOL, int(self.rng.integers(16)), at=at + offset)
                await port.finish(table, 200)
                await port.finish(write, 200)
                worst["write"] = max(worst["write"], write.latency)
            self.logger.info(f"{label} window at {address:#x}: worst register read "
                             f"{worst['read']}, write {worst['write']} cycles so far")


@pyuvm.test()
class test_axil_read_beside_register_write(AxilTest):
    """Register reads and writes on both channels at once, and the same-cycle order.

    A read of ID is presented with a write of LOG_POP, and other pairs, from 3 cycles before
    to 3 cycles after each other; both must be answered within 4 cycles. A read and a write
    of one register (or one table word) presented in the same cycle must both be accepted in
    that cycle, and the read must return the written value.
    """

    STREAM = 3

    async def body(self):
        port = self.port
        rng = self.rng
        await self.after_init()

        # Read and write of different registers at offsets -3 to 3
        pairs = [(MR.ID, MR.LOG_POP), (MR.STATUS, MR.SLOPE_TOL),
                 (MR.sector_counter_address(0), MR.IRQ_STATUS), (MR.SL_MIN, MR.DEAD_CREDIT)]
        for read_address, write_address in pairs:
            for offset in range(-3, 4):
                at = port.next_cycle() + 4
                register = MR.BY_OFFSET[write_address]
                value = in_range(register, rng) if register.fields else int(rng.integers(16))
                write = port.write(write_address, value, at=at)
                read = port.read(read_address, at=at + offset)
                await port.finish(write, 200)
                await port.finish(read, 200)
                if offset == 0:
                    self.logger.info(f"{read.name()} and {write.name()} presented at edge "
                                     f"{port.edge(at)}: RVALID after {read.latency}, BVALID after "
                                     f"{write.latency} cycles")

        # Same register in the same cycle: the write first
        build = self.build
        targets = [MR.BY_NAME[name].offset for name in SAME_CYCLE_REGISTERS] + \
            [BK.road_address(1, 7, build.slope_bins - 1, 3), BK.coef_address(1, 5, 4)]
        for address in targets:
            register = MR.BY_OFFSET.get(address)
            old, _ = self.mirror.peek(address)
            value = old
            while value == old:
                value = in_range(register, rng) if register is not None else \
                    int(rng.integers(1 << 31))
            at = port.next_cycle() + 2
            write = port.write(address, value, at=at)
            read = port.read(address, at=at)
            await port.finish(write, 200)
            await port.finish(read, 200)
            if read.accepted != write.accepted:
                self.fail(f"{read.name()} and {write.name()} presented together at edge "
                          f"{port.edge(at)} were accepted at edges {port.edge(read.accepted)} "
                          f"and {port.edge(write.accepted)}")
            elif read.value != value:
                self.fail(f"{read.name()} accepted with {write.name()} at edge "
                          f"{port.edge(read.accepted)} returned {read.value:#x}, not the new value")
        self.logger.info(f"same-cycle read and write checked on {len(targets)} addresses")


@pyuvm.test()
class test_axil_random_traffic(AxilTest):
    """Random register and table accesses on both channels after initialization.

    Valids come after random delays, AW and W apart by up to 3 cycles either way, and the
    master sometimes presents its next request before the last one's response. B and R see
    random backpressure. Every register access must be answered within 4 cycles and every
    table access within 64, with the data of the reference model.
    """

    STREAM = 4
    COUNT = 2000

    async def body(self):
        await self.after_init()
        await self.random_traffic(self.COUNT)


@pyuvm.test()
class test_axil_ready_without_input_path(AxilTest):
    """No AXI4-Lite output follows an input between rising edges.

    Each cycle, between the edges, each input group is changed and put back in turn (the
    valids one at a time, the readies, addresses and data, then the block's other inputs),
    and every ready, valid, response and read data output must hold in the same time step.
    This runs through a held table write before INIT_DONE and random traffic after it.
    """

    STREAM = 5
    COUNT = 150

    async def body(self):
        port = self.port
        port.probe = True
        held = port.write(HELD_ROAD, HELD_DATA, at=self.out_of_reset, held=True)
        for _ in range(6):
            await port.finish(port.read(MR.ID), INIT_LIMIT + 200)
        await port.finish(held, INIT_LIMIT + 200)
        await self.after_init()
        await self.random_traffic(self.COUNT, busy=0.5)
        self.logger.info(f"inputs changed between edges in {port.probed} cycles")
        assert port.probed > 200, f"only {port.probed} cycles probed"


@pyuvm.test()
class test_axil_outputs_at_rising_edges(AxilTest):
    """Over a long random run with inputs changed at random points of each cycle, every
    AXI4-Lite output changes only in the time step of a rising edge."""

    STREAM = 6
    COUNT = 3000

    async def body(self):
        port = self.port
        port.random_times = True
        await self.after_init()
        await self.random_traffic(self.COUNT, busy=0.7)


@pyuvm.test()
class test_axil_write_channels_apart(AxilTest):
    """AW alone and W some cycles later, and W first, each accepted when presented.

    Nothing is held when either half is presented, so each must be accepted at the edge it
    is first presented. The write then takes effect with exactly one response, within the
    bound from the edge that completes its acceptance. A read of ID is presented while the
    write is half accepted.
    """

    STREAM = 7

    async def body(self):
        port = self.port
        await self.after_init()
        targets = [MR.SLOPE_TOL, MR.SPY_TRIGGER, BK.road_address(1, 9, 0, 6)]
        for address in targets:
            for gap in range(1, 6):
                for aw_first in (True, False):
                    value = int(self.rng.integers(16)) if address == MR.SLOPE_TOL else \
                        int(self.rng.integers(1 << 19))
                    at = port.next_cycle() + 1
                    aw_at, w_at = (at, at + gap) if aw_first else (at + gap, at)
                    write = port.write(address, value, at=aw_at, w_at=w_at)
                    read = port.read(MR.ID, at=at + 1)
                    await port.finish(write, 200)
                    await port.finish(read, 200)
                    self.expect_at(write, "AW accepted", write.aw_edge, aw_at)
                    self.expect_at(write, "W accepted", write.w_edge, w_at)
                    await port.finish(port.read(address), 200)


@pyuvm.test()
class test_axil_requests_across_reset(AxilTest):
    """Requests presented while the block is in reset are accepted in the first cycle after.

    Before the second reset a write is accepted with BREADY low and a read with RREADY low,
    and a write of IRQ_ENABLE and a read of ID are presented behind them. The reset loses the
    first two, which must get no response. The master drops its valids while rst_ni is low
    and presents the others again from the cycle rst_ni rises. The block leaves reset on the
    second rising edge after that, and both must be accepted at the next edge and answered
    within 4 cycles. Two more resets present AW alone and W alone in reset, with the other
    half after it.
    """

    STREAM = 8

    async def body(self):
        port = self.port
        bench = self.bench
        await self.after_init()
        await self.write_ok(MR.SLOPE_TOL, 3)

        # Leave a write and a read unanswered, with more behind them
        port.b_ready = port.r_ready = lambda cycle: 0
        stuck_write = port.write(MR.SLOPE_TOL, 11)
        stuck_read = port.read(BK.road_address(1, 1, 0, 0))
        await self.accepted(stuck_write)
        await self.accepted(stuck_read)
        write = port.write(MR.IRQ_ENABLE, 0x5)
        read = port.read(MR.ID)
        await port.wait_sample(port.sampled + 12)
        out = bench.plan_reset(port.sampled + 3, 5)
        await port.wait_sample(bench.reset_at)
        port.b_ready = port.r_ready = lambda cycle: 1
        self.new_mirror(bench.reset_at, out)
        await port.finish(write, 40)
        await port.finish(read, 40)
        for access in (write, read):
            self.expect_at(access, "accepted", access.accepted, out)
        if not (stuck_write.lost and stuck_read.lost):
            self.fail("an access accepted before the reset was answered")
        await port.finish(port.read(MR.SLOPE_TOL), 40)
        await port.finish(port.read(MR.IRQ_ENABLE), 40)
        self.logger.info(f"reset from cycle {bench.reset_at}, out at edge {port.edge(out)}: write "
                         f"and read accepted at edges {port.edge(write.accepted)} and "
                         f"{port.edge(read.accepted)}")

        # One half of a write in reset, the other after
        for aw_first in (True, False):
            await port.wait_sample(port.sampled + 10)
            out = bench.plan_reset(port.sampled + 3, 4)
            release = out - 2
            await port.wait_sample(bench.reset_at)
            self.new_mirror(bench.reset_at, out)
            aw_at, w_at = (release, out + 2) if aw_first else (out + 2, release)
            write = port.write(MR.SLOPE_TOL, 9, at=aw_at, w_at=w_at)
            read = port.read(MR.SLOPE_TOL, at=release)
            await port.finish(write, 40)
            await port.finish(read, 40)
            self.expect_at(write, "AW accepted", write.aw_edge, max(aw_at, out))
            self.expect_at(write, "W accepted", write.w_edge, max(w_at, out))
            self.expect_at(read, "accepted", read.accepted, out)
            await port.finish(port.read(MR.SLOPE_TOL), 40)
