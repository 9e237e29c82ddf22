"""Error log unit tests.

The reference keeps the log rules of the interface specification: 32 entries, oldest first, entries
formed in the same cycle taken in source order (frame, scrub, FIFO, spy), and an entry lost only
when the log is full. The log takes an entry the cycle after it is formed, and a pop in that cycle
makes room for it.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

SOURCES = 4
ENTRIES = 32
WORD_BITS = 32
SUMMARY_BITS = 19
ENTRY_BITS = 3 + SUMMARY_BITS + WORD_BITS
BUILDS = ["large", "small"]
LOST_MAX = (1 << 16) - 1

# Entry kind of each source: frame, scrub of the roads, FIFO, spy
KINDS = [0, 1, 3, 4]


def pack_entry(kind, summary, word):
    return (kind << (SUMMARY_BITS + WORD_BITS)) | (summary << WORD_BITS) | word


class LogModel:
    """Cycle reference of the log's entry ring and lost count."""

    def __init__(self):
        self.ring = deque()
        self.staged = []
        self.lost = 0

    def step(self, offered, pop):
        if pop and self.ring:
            self.ring.popleft()
        for entry in self.staged:
            if len(self.ring) < ENTRIES:
                self.ring.append(entry)
            else:
                self.lost = min(self.lost + 1, LOST_MAX)
        self.staged = list(offered)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = LogModel()
        self.serial = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.entry_valid_i.value = 0
        dut.entry_i.value = 0
        dut.pop_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def new_entry(self, source):
        self.serial += 1
        return pack_entry(KINDS[source], self.rng.getrandbits(SUMMARY_BITS), (self.serial << 8 | source) & 0xFFFFFFFF)

    async def cycle(self, valid, pop):
        """Drive one cycle at the falling edge, check the outputs and step the model."""
        offered = []
        packed = 0
        for source in range(SOURCES):
            if valid[source]:
                entry = self.new_entry(source)
                offered.append(entry)
                packed |= entry << (source * ENTRY_BITS)
        self.dut.entry_valid_i.value = sum(int(bool(v)) << s for s, v in enumerate(valid))
        self.dut.entry_i.value = packed
        self.dut.pop_i.value = int(pop)
        self.check()
        await FallingEdge(self.dut.clk_i)
        self.model.step(offered, pop)

    def check(self):
        dut, model = self.dut, self.model
        count = int(dut.count_o.value)
        assert count == len(model.ring), f"count {count}, expected {len(model.ring)}"
        assert int(dut.lost_o.value) == model.lost, f"lost {int(dut.lost_o.value)}, expected {model.lost}"
        assert int(dut.head_valid_o.value) == int(bool(model.ring))
        if model.ring:
            head = int(dut.head_o.value)
            assert head == model.ring[0], f"head {head:#x}, expected {model.ring[0]:#x}"

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle([0] * SOURCES, False)

    async def drain(self):
        while self.model.ring or self.model.staged:
            await self.cycle([0] * SOURCES, True)
        await self.idle(2)


@cocotb.test()
async def test_fifo_burst(dut):
    """A burst of 20 uncorrectable FIFO beats beside other sources gives 20 FIFO entries."""
    bench = Bench(dut, 1)
    await bench.start()
    dut._log.info("burst of 20 FIFO entries, one a cycle, with frame, scrub and spy entries")
    for beat in range(20):
        await bench.cycle([beat == 0, beat == 0, 1, beat % 3 == 1], False)
    await bench.idle(3)
    kinds = [entry >> (SUMMARY_BITS + WORD_BITS) for entry in bench.model.ring]
    assert bench.model.lost == 0 and kinds.count(3) == 20
    await bench.drain()


@cocotb.test()
async def test_same_cycle_order(dut):
    """Entries of every source in one cycle are logged frame, scrub, FIFO, spy."""
    bench = Bench(dut, 2)
    await bench.start()
    dut._log.info("all four sources for 6 cycles")
    for _ in range(6):
        await bench.cycle([1, 1, 1, 1], False)
    await bench.idle(3)
    kinds = [entry >> (SUMMARY_BITS + WORD_BITS) for entry in bench.model.ring]
    assert kinds == KINDS * 6
    await bench.drain()


@cocotb.test()
async def test_full_log(dut):
    """Entries beyond 32 are lost and counted, the later sources of a cycle first."""
    bench = Bench(dut, 3)
    await bench.start()
    dut._log.info("fill the log to 30, then offer four at once")
    for _ in range(10):
        await bench.cycle([1, 0, 1, 1], False)
    await bench.cycle([1, 1, 1, 1], True)
    await bench.cycle([1, 1, 1, 1], False)
    await bench.idle(3)
    assert len(bench.model.ring) == ENTRIES and bench.model.lost > 0
    dut._log.info("lost %d", bench.model.lost)
    await bench.drain()


@cocotb.test()
async def test_random_traffic(dut):
    """Random entries and pops against the reference, including full-log periods."""
    bench = Bench(dut, 4)
    await bench.start()
    for phase, (rate, pop_rate) in enumerate([(0.1, 0.5), (0.4, 0.3), (0.05, 0.9), (0.6, 0.1), (0.2, 0.6)]):
        dut._log.info("phase %d: entry rate %.2f, pop rate %.2f", phase, rate, pop_rate)
        for _ in range(2000):
            valid = [bench.rng.random() < rate for _ in range(SOURCES)]
            await bench.cycle(valid, bench.rng.random() < pop_rate)
    dut._log.info("lost %d, %d entries logged", bench.model.lost, bench.serial)
    await bench.drain()
