"""Hit window unit tests.

The reference follows the union rule of the interface specification, section "The kept frame and the
union": a union at the release of frame F needs TWO_FRAME_EN in F's snapshot, a frame released after
the last reset with no discarded window since, and that frame numbered F - 1 modulo 2^32. The masks
then get the OR of both frames' raw planes and the lane-OK bit of a lane needs the lane OK in both
frames. Every output appears one cycle after the release and holds until the next one.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

BUILDS = ["large", "small"]

LANES = 6
LAYERS = 6
LANE_OK = 0
FRAME_MASK = (1 << 32) - 1


def wires():
    return 128 if os.environ.get("FSY_BUILD") == "small" else 256


class Reference:
    """Kept frame and predicted outputs of the hit window."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.kept = None
        self.released = False
        self.start = False
        self.outputs = (0, 0, 0, 0, 0)

    def release(self, two_frame, frame, lane_ok, raw):
        union = bool(two_frame and self.kept is not None and (frame - self.kept[0]) & FRAME_MASK == 1)
        merged = raw | self.kept[1] if union else raw
        ok = lane_ok & self.kept[2] if union else lane_ok
        self.outputs = (int(union), merged, ok, int(union), int(two_frame and not union))
        self.kept = (frame, raw, lane_ok)
        self.released = True
        return union

    def discard(self):
        self.kept = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.reference = Reference()
        self.plane_bits = LANES * LAYERS * wires()
        self.frame = self.rng.getrandbits(32)
        self.ctl_rest = None
        self.unions = 0
        self.misses = 0
        self.releases = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for signal in (dut.release_i, dut.discarded_i, dut.ctl_bits_i, dut.two_frame_i,
                       dut.info_bits_i, dut.frame_i, dut.lane_code_i, dut.raw_i):
            signal.value = 0
        await self.reset()

    async def reset(self):
        """Reset for two clock edges with the strobes low, changing the reset at falling edges."""
        dut = self.dut
        dut.rst_ni.value = 0
        dut.release_i.value = 0
        dut.discarded_i.value = 0
        for _ in range(2):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.reference.reset()

    def hits(self, density):
        value = 0
        for _ in range(int(self.plane_bits * density)):
            value |= 1 << self.rng.randrange(self.plane_bits)
        return value

    def check(self):
        dut, reference = self.dut, self.reference
        start = int(dut.start_o.value)
        assert start == int(reference.start), f"start_o {start}, expected {int(reference.start)}"
        union, raw, ok, union_event, miss_event = reference.outputs
        if not reference.released:
            return
        got_union = int(dut.union_formed_o.value)
        assert got_union == union, f"union_formed {got_union}, expected {union}"
        got_raw = int(dut.raw_o.value)
        assert got_raw == raw, f"raw_o differs in {bin(got_raw ^ raw).count('1')} bits"
        got_ok = int(dut.lane_ok_o.value)
        assert got_ok == ok, f"lane_ok_o {got_ok:#04x}, expected {ok:#04x}"
        assert int(dut.ctl_out_rest_o.value) == self.ctl_rest, "ctl_o differs from the release's control"
        events = (int(dut.union_o.value), int(dut.miss_o.value))
        want = (union_event, miss_event) if start else (0, 0)
        assert events == want, f"union and miss pulses {events}, expected {want}"

    async def cycle(self, release=None, discard=False):
        """Drive one cycle at the falling edge, check the outputs and step the reference."""
        dut = self.dut
        dut.release_i.value = int(release is not None)
        dut.discarded_i.value = int(discard)
        self.check()
        if release is not None:
            two_frame, frame, codes, raw = release
            dut.ctl_bits_i.value = self.rng.getrandbits(len(dut.ctl_bits_i))
            dut.info_bits_i.value = self.rng.getrandbits(len(dut.info_bits_i))
            dut.two_frame_i.value = int(two_frame)
            dut.frame_i.value = frame
            dut.lane_code_i.value = sum(code << (3 * lane) for lane, code in enumerate(codes))
            dut.raw_i.value = raw
        await RisingEdge(dut.clk_i)
        if release is not None:
            self.ctl_rest = int(dut.ctl_in_rest_o.value)
            lane_ok = sum(int(code == LANE_OK) << lane for lane, code in enumerate(codes))
            union = self.reference.release(two_frame, frame, lane_ok, raw)
            self.releases += 1
            self.unions += int(union)
            self.misses += int(two_frame and not union)
        if discard:
            self.reference.discard()
        self.reference.start = release is not None
        await FallingEdge(dut.clk_i)

    def next_frame(self):
        """Return the next sector number: mostly F + 1, sometimes a gap, a restart or a wrap."""
        choice = self.rng.random()
        if choice < 0.75:
            self.frame = (self.frame + 1) & FRAME_MASK
        elif choice < 0.85:
            self.frame = (self.frame + self.rng.randint(2, 5)) & FRAME_MASK
        elif choice < 0.92:
            self.frame = self.rng.getrandbits(32)
        else:
            self.frame = FRAME_MASK
        return self.frame

    def lane_codes(self, bad_rate):
        return [self.rng.randrange(1, 8) if self.rng.random() < bad_rate else LANE_OK for _ in range(LANES)]

    async def run(self, releases, two_frame_rate, discard_rate, reset_rate, bad_rate, density):
        for _ in range(releases):
            for _ in range(self.rng.randint(0, 6)):
                await self.cycle(discard=self.rng.random() < discard_rate)
            if self.rng.random() < reset_rate:
                await self.reset()
            release = (self.rng.random() < two_frame_rate, self.next_frame(),
                       self.lane_codes(bad_rate), self.hits(density))
            await self.cycle(release=release)
        await self.cycle()
        await self.cycle()


@cocotb.test()
async def test_union_sequence(dut):
    """Frames F-1 and F in two-frame mode form a union, and a gap, a discard and a reset break it."""
    bench = Bench(dut, 1)
    await bench.start()
    frame = 0xFFFFFFFE
    ok = [LANE_OK] * LANES
    dut._log.info("first release after reset, then F-1, F and F+1 across the number wrap")
    for step in range(3):
        await bench.cycle(release=(True, (frame + step) & FRAME_MASK, ok, bench.hits(0.01)))
        await bench.cycle()
    assert bench.unions == 2 and bench.misses == 1, f"{bench.unions} unions, {bench.misses} misses"

    dut._log.info("a lane not OK in F-1 clears its bit in F's union")
    bad = list(ok)
    bad[4] = 1
    await bench.cycle(release=(True, 1, bad, bench.hits(0.01)))
    await bench.cycle(release=(True, 2, ok, bench.hits(0.01)))
    await bench.cycle()
    assert int(dut.lane_ok_o.value) == 0x2F

    dut._log.info("an input-loss gap, a discarded window and a reset each leave no union")
    await bench.cycle(release=(True, 4, ok, bench.hits(0.01)))
    await bench.cycle(discard=True)
    await bench.cycle(release=(True, 5, ok, bench.hits(0.01)))
    await bench.reset()
    await bench.cycle(release=(True, 6, ok, bench.hits(0.01)))
    await bench.cycle(release=(False, 7, ok, bench.hits(0.01)))
    await bench.cycle(release=(True, 8, ok, bench.hits(0.01)))
    await bench.cycle()
    dut._log.info("%d releases, %d unions, %d misses", bench.releases, bench.unions, bench.misses)
    assert bench.unions == 5 and bench.misses == 4, f"{bench.unions} unions, {bench.misses} misses"


@cocotb.test()
async def test_random_releases(dut):
    """Random releases, modes, numbers, lane codes, discards and resets against the reference."""
    bench = Bench(dut, 2)
    await bench.start()
    phases = [(200, 0.8, 0.02, 0.01, 0.1, 0.002), (200, 0.5, 0.1, 0.03, 0.3, 0.01),
              (100, 1.0, 0.0, 0.0, 0.0, 0.05)]
    for phase, settings in enumerate(phases):
        dut._log.info("phase %d: %d releases, two-frame rate %.1f, discard rate %.2f, reset rate %.2f",
                      phase, settings[0], settings[1], settings[2], settings[3])
        await bench.run(*settings)
        dut._log.info("%d releases, %d unions, %d misses so far", bench.releases, bench.unions,
                      bench.misses)
    assert bench.unions > 100 and bench.misses > 20


@cocotb.test()
async def test_frame_zero_after_reset(dut):
    """Frame 0 released first after a reset, in two-frame mode, forms no union.

    The kept number is stored plus one and resets to 0, so only the kept valid bit keeps a frame
    numbered 0 from pairing with the frame held before the reset (or with nothing at power-up).
    """
    bench = Bench(dut, 3)
    await bench.start()
    ok = [LANE_OK] * LANES
    dut._log.info("frame 0 first after the power-up reset, then frame 1")
    await bench.cycle(release=(True, 0, ok, bench.hits(0.01)))
    await bench.cycle()
    await bench.cycle(release=(True, 1, ok, bench.hits(0.01)))
    await bench.cycle()
    assert bench.unions == 1 and bench.misses == 1, f"{bench.unions} unions, {bench.misses} misses"

    dut._log.info("frame 0xffffffff kept, a reset, then frame 0 and frame 1")
    await bench.cycle(release=(True, FRAME_MASK, ok, bench.hits(0.01)))
    await bench.cycle()
    await bench.reset()
    await bench.cycle(release=(True, 0, ok, bench.hits(0.01)))
    await bench.cycle()
    await bench.cycle(release=(True, 1, ok, bench.hits(0.01)))
    await bench.cycle()
    dut._log.info("%d releases, %d unions, %d misses", bench.releases, bench.unions, bench.misses)
    assert bench.unions == 2 and bench.misses == 3, f"{bench.unions} unions, {bench.misses} misses"
