# Lane buffer time beat cases
"""Cases of the lane buffers that the drift-time rows of the mutation table need."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fsymodel import params as P

TOPLEVEL = "fsy_lane_buffers"
BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
CLOCK_NS = 2
LANES = 6
BEAT_BITS = 64
HIT_BEATS = P.LAYERS * BUILD.wires // BEAT_BITS
TIME_BEATS_MAX = 6
ENTRY_BITS = 16
ENTRY_PLACES = 4 * TIME_BEATS_MAX
EVENT_DONE = 1

# Widths of the lane write and event fields, most significant first
WRITE_FIELDS = (("we", 1), ("buffer", 2), ("beat", 5), ("data", BEAT_BITS))
EVENT_FIELDS = (("kind", 2), ("crc_ok", 1), ("cause", 2), ("seq_error", 1), ("cadence_error", 1),
                ("buffer", 2), ("time_beats", 3), ("frame", 32), ("stamp", 16))


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def pack(fields, **values):
    word = 0
    for name, size in fields:
        word = (word << size) | (int(values.get(name, 0)) & ((1 << size) - 1))
    return word


def per_lane(words, fields):
    size = sum(width for _, width in fields)
    return sum(word << (size * lane) for lane, word in enumerate(words))


async def start(dut):
    # Hold reset before the first clock edge, because the start state is random
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.write_i.value = 0
    dut.event_i.value = 0
    dut.load_i.value = 0
    dut.select_i.value = 0
    dut.keep_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def test_time_beats_from_completion(dut):
    """Each buffer keeps T from its completion while idle events name it with other fields.

    Every lane writes a frame of random hit beats and six random time beats into buffer 0 and
    completes it with T = lane + 1. Idle events are all zero, as the port table gives them no
    buffer or T, so they name buffer 0 with T = 0 until the frame is loaded. The entry register
    must hold the first 4T entries of each lane and zero above, and the raw register the hits.
    """
    await start(dut)
    rng = np.random.default_rng(61)
    counts = [lane + 1 for lane in range(LANES)]
    beats = rng.integers(0, 1 << 63, (LANES, HIT_BEATS + TIME_BEATS_MAX), dtype=np.uint64)
    dut._log.info(f"{BUILD.name} build, {HIT_BEATS} hit beats, T per lane {counts}")

    # Write the hit and time beats of every lane into buffer 0
    for beat in range(HIT_BEATS + TIME_BEATS_MAX):
        dut.write_i.value = per_lane([pack(WRITE_FIELDS, we=1, buffer=0, beat=beat, data=beats[lane][beat])
                                      for lane in range(LANES)], WRITE_FIELDS)
        await FallingEdge(dut.clk_i)
    dut.write_i.value = 0

    # Complete every lane, then idle with zero events before the load
    dut.event_i.value = per_lane([pack(EVENT_FIELDS, kind=EVENT_DONE, crc_ok=1, buffer=0,
                                       time_beats=counts[lane], frame=0x100)
                                  for lane in range(LANES)], EVENT_FIELDS)
    await FallingEdge(dut.clk_i)
    dut.event_i.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk_i)
    dut.select_i.value = 0
    dut.keep_i.value = (1 << LANES) - 1
    dut.load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.load_i.value = 0
    await FallingEdge(dut.clk_i)

    # Check the entry and raw registers lane by lane
    entries = read(dut.entries_o)
    raw = read(dut.raw_o)
    list_bits = TIME_BEATS_MAX * BEAT_BITS
    plane_bits = HIT_BEATS * BEAT_BITS
    for lane in range(LANES):
        sent = counts[lane] * BEAT_BITS
        time_word = sum(int(beats[lane][HIT_BEATS + j]) << (BEAT_BITS * j) for j in range(TIME_BEATS_MAX))
        want = time_word & ((1 << sent) - 1)
        got = entries >> (list_bits * lane) & ((1 << list_bits) - 1)
        places = sum(got >> (ENTRY_BITS * e) & 0xFFFF != 0 for e in range(ENTRY_PLACES))
        assert got == want, (f"lane {lane}, T {counts[lane]}: entries {got:#x}, want {want:#x} "
                             f"({places} places filled against {4 * counts[lane]})")
        hits = sum(int(beats[lane][b]) << (BEAT_BITS * b) for b in range(HIT_BEATS))
        assert raw >> (plane_bits * lane) & ((1 << plane_bits) - 1) == hits, f"lane {lane}: raw frame differs"
    dut._log.info(f"entry lists of {LANES} lanes hold 4T places each after idle events, raw frames intact")
