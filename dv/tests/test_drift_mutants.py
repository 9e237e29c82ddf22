# Drift-time mutation cases
"""Cases that the drift-time rows of the mutation table need beyond the other modules."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from fsymodel import params as P

TOPLEVEL = "fsy_shift_table"
BUILDS = ["large", "small"]

BUILD = P.BUILDS[os.environ.get("FSY_BUILD", "large")]
CLOCK_NS = 2
ADDR_W = 20
DATA_W = 32
TARGET_SHIFT = 0
WINDOW_BASE = 0x01000
WINDOW_SPAN = 0x200

# Places of the config request and response fields
REQ_WDATA = 0
REQ_ADDR = REQ_WDATA + DATA_W
REQ_TARGET = REQ_ADDR + ADDR_W
REQ_WRITE = REQ_TARGET + 3
REQ_VALID = REQ_WRITE + 1
RSP_ERROR = DATA_W
RSP_READY = RSP_ERROR + 1


def read(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def request(write, address, data):
    return ((1 << REQ_VALID) | (int(write) << REQ_WRITE) | (TARGET_SHIFT << REQ_TARGET)
            | (address << REQ_ADDR) | data)


def tables(dut):
    return read(dut.table_o), read(dut.nominal_o), read(dut.distance_o)


async def start(dut):
    # Hold reset before the first clock edge, because the start state is random
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.cfg_req_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


async def access(dut, write, address, data=0):
    """One request held until its response; return (error, read data)."""
    dut.cfg_req_i.value = request(write, address, data)
    for _ in range(8):
        await FallingEdge(dut.clk_i)
        response = read(dut.cfg_rsp_o)
        if response >> RSP_READY & 1:
            dut.cfg_req_i.value = 0
            await FallingEdge(dut.clk_i)
            return response >> RSP_ERROR & 1, response & ((1 << DATA_W) - 1)
    raise AssertionError(f"no response to the request at {address:#07x}")


@cocotb.test()
async def test_shift_window_bounds(dut):
    """Requests just outside the shift table window are refused and change no table.

    Every offset is first written inside the window, in both banks and in the pattern, nominal
    and distance parts, so that each offset is known to be in range. The same offset one window
    below and one above must then answer an error with zero data on a read and on a write, and
    leave the three tables and the first word as they were.
    """
    await start(dut)
    offsets = []
    for bank in range(2):
        offsets += [0x100 * bank + 4 * row for row in (0, BUILD.slopes - 1)]
        offsets += [0x100 * bank + 0x40 + 4 * row for row in (0, BUILD.slopes - 1)]
        offsets += [0x100 * bank + 0x80 + 4 * word for word in (0, 1)]
    dut._log.info(f"{BUILD.name} build, {BUILD.slopes} patterns, {len(offsets)} offsets")

    # Write each offset inside the window
    written = {}
    for index, offset in enumerate(offsets):
        data = 0x00010001 * (index + 1)
        error, _ = await access(dut, True, WINDOW_BASE + offset, data)
        assert not error, f"write to {WINDOW_BASE + offset:#07x} refused"
        _, written[offset] = await access(dut, False, WINDOW_BASE + offset)
    before = tables(dut)

    # Probe the same offsets one window below and one above
    refused = 0
    for offset in offsets:
        for base in (WINDOW_BASE - WINDOW_SPAN, WINDOW_BASE + WINDOW_SPAN):
            address = base + offset
            error, data = await access(dut, False, address)
            assert error and data == 0, f"read of {address:#07x} gave error {error}, data {data:#x}"
            error, _ = await access(dut, True, address, 0xFFFFFFFF)
            assert error, f"write to {address:#07x}, outside the window, was accepted"
            refused += 2
        _, data = await access(dut, False, WINDOW_BASE + offset)
        assert data == written[offset], \
            f"{WINDOW_BASE + offset:#07x} reads {data:#x} after the probes, was {written[offset]:#x}"
    assert tables(dut) == before, "a request outside the window changed a table"
    dut._log.info(f"{refused} requests outside the window refused, every table unchanged")
