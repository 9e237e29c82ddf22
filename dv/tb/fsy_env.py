"""Top-level testbench environment of fsy_top."""

import logging
import os

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiLiteReadBus, AxiLiteWriteBus
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus, AxiLiteBBus, AxiLiteRBus,
                                         AxiLiteWBus)

from fsymodel import calo as CA
from fsymodel import lanes as LN
from fsymodel import params as P

import coverage_points as CV
import fsy_regs as RG

CLOCK_NS = 2
OKAY, SLVERR = 0, 2
RESET_QUIET = ("s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o", "s_axil_bvalid_o",
               "s_axil_rvalid_o", "m_axis_tvalid_o", "irq_o")


def build_params():
    return P.BUILDS[os.environ.get("FSY_BUILD", "large")]


def mapped_bus(base, names):
    """A cocotbext-axi bus class whose signals carry the _i/_o suffixes."""
    inputs = {"awaddr", "awvalid", "awprot", "wdata", "wvalid", "wstrb", "bready", "araddr",
              "arvalid", "arprot", "rready"}
    mapping = {name: f"{name}_i" if name in inputs else f"{name}_o" for name in names}
    required = {k: v for k, v in mapping.items() if not k.endswith(("prot", "strb", "resp"))}
    optional = {k: v for k, v in mapping.items() if k not in required}
    return type(base.__name__ + "Mapped", (base,),
                {"_signals": required, "_optional_signals": optional})


class Beat:
    """One transferred output beat."""

    __slots__ = ("cycle", "data", "user", "last")

    def __init__(self, cycle, data, user, last):
        self.cycle, self.data, self.user, self.last = cycle, data, user, last

    def __repr__(self):
        return f"Beat(cycle {self.cycle}, data {self.data:#018x}, user {self.user:#x}, last {self.last})"


class Bench(pyuvm.uvm_component):
    """Clock, reset, lane driver, stream sink and cycle watchdog in one cycle loop.

    Every action happens at the falling edge, so a value driven or sampled
    there belongs to the next rising edge, whose number is `cycle`.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.build = build_params()
        self.cycle = 0
        self.schedule = {}
        self.reset_at = None
        self.release_at = None
        self.quiet_until = -1
        self.ready_mode = ("always",)
        self.ready_now = None
        self.beats = []
        self.errors = []
        self.held = None
        self.watchdog = 200_000
        self.lane_driving = False
        self.lane_bits = 0
        self.on_cycle = []
        self.calo_ports = None
        self.calo_schedule = {}
        self.calo_driven = []
        self.calo_driving = False
        self.lane_numbers = [None] * P.LANES
        self.completions = {}

    def start(self):
        # Give rst_ni a falling edge at the start, so a random initial state
        # meets an asynchronous reset as it would on silicon
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self.assert_reset())
        self.dut.lane_valid_i.value = 0
        self.dut.lane_data_i.value = 0
        self.dut.m_axis_tready_i.value = 1
        self.start_calo()
        # Keep the share receive ports quiet unless a test drives them
        for edge in ("lower", "upper"):
            for name in (f"share_{edge}_valid_i", f"share_{edge}_data_i"):
                if hasattr(self.dut, name):
                    getattr(self.dut, name).value = 0
        # Start the clock low, so that its first rising edge comes after rst_ni has fallen
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self.loop())

    def start_calo(self):
        """Hold the cluster lane at zero, when the toplevel has it, until a test drives it."""
        self.calo_ports = None
        if hasattr(self.dut, "calo_valid_i"):
            self.calo_ports = (self.dut.calo_valid_i, self.dut.calo_data_i)
            for port in self.calo_ports:
                port.value = 0

    async def assert_reset(self):
        await Timer(1, unit="ps")
        self.dut.rst_ni.value = 0

    # Lane driver
    def drive_lanes(self, lanes):
        """Queue per-lane [cycle, beat] lists; every cycle must lie ahead."""
        for lane, items in enumerate(lanes):
            for cycle, beat in items:
                if cycle <= self.cycle:
                    raise ValueError(f"lane {lane} beat for cycle {cycle} is not ahead of {self.cycle}")
                slot = self.schedule.setdefault(int(cycle), {})
                if lane in slot:
                    raise ValueError(f"two beats on lane {lane} in cycle {cycle}")
                slot[lane] = int(beat)
            self.note_completions(lane, items)

    def note_completions(self, lane, items):
        """Keep the latest trailer cycle of each frame number, the anchor of a clean frame."""
        for cycle, beat in sorted(items, key=lambda item: item[0]):
            marker = int(beat) >> 48
            if marker == LN.HEADER_MARKER:
                self.lane_numbers[lane] = int(beat) & LN.MASK32
            elif marker == LN.TRAILER_MARKER and self.lane_numbers[lane] is not None:
                number = self.lane_numbers[lane]
                self.completions[number] = max(self.completions.get(number, cycle), int(cycle))

    def anchor_of(self, number):
        """The last trailer cycle driven for a frame number, its t_anchor when every lane is clean."""
        if number not in self.completions:
            raise KeyError(f"no lane frame {number:#x} has been driven")
        return self.completions[number]

    # Cluster lane driver
    def drive_calo(self, items):
        """Queue [cycle, beat] items on the cluster lane; every cycle must lie ahead."""
        if self.calo_ports is None:
            raise RuntimeError("the toplevel has no cluster lane ports")
        for cycle, beat in items:
            cycle = int(cycle)
            if cycle <= self.cycle:
                raise ValueError(f"cluster beat for cycle {cycle} is not ahead of {self.cycle}")
            if cycle in self.calo_schedule:
                raise ValueError(f"two cluster beats in cycle {cycle}")
            self.calo_schedule[cycle] = int(beat) & CA.MASK64
            self.calo_driven.append([cycle, int(beat) & CA.MASK64])
        return items

    def send_clusters(self, number, clusters, complete_at=None, offset=0, gaps=(), flags=0):
        """Send a cluster frame whose trailer the block samples in `complete_at`.

        complete_at defaults to the frame's anchor (see anchor_of) plus `offset`. clusters
        holds up to 16 calo.Cluster, tuples or beats, and gaps the beat indexes that follow an
        idle cycle. Return the [cycle, beat] items driven.
        """
        if complete_at is None:
            complete_at = self.anchor_of(number) + offset
        beats = CA.cluster_frame(number, clusters, flags)
        return self.drive_calo(CA.frame_samples(beats, complete_at, gaps))

    def calo_samples(self, start=None, end=None):
        """The driven cluster beats in cycle order, as the model's calo input."""
        return sorted([c, b] for c, b in self.calo_driven
                      if (start is None or c >= start) and (end is None or c <= end))

    # Stream sink
    def set_ready(self, mode, *args):
        """TREADY pattern: ("always",), ("never",), ("windows", [(a, b)]) or ("table", array).

        A table gives TREADY for each cycle from cycle 0 and is high past its end.
        """
        self.ready_mode = (mode,) + args

    def ready(self, cycle):
        mode = self.ready_mode[0]
        if mode == "always":
            return 1
        if mode == "never":
            return 0
        if mode == "table":
            table = self.ready_mode[1]
            return int(cycle >= len(table) or bool(table[cycle]))
        if mode == "windows":
            return int(not any(a <= cycle < b for a, b in self.ready_mode[1]))
        raise ValueError(mode)

    def ready_function(self):
        """Replay the TREADY pattern of a mode for the model."""
        mode = self.ready_mode
        if mode[0] == "windows":
            return lambda cycle: not any(a <= cycle < b for a, b in mode[1])
        if mode[0] == "table":
            table = mode[1]
            return lambda cycle: cycle >= len(table) or bool(table[cycle])
        if mode[0] == "always":
            return lambda cycle: True
        raise ValueError(f"TREADY pattern {mode[0]} cannot be replayed")

    # Reset
    def plan_reset(self, at, cycles=4):
        """Assert rst_ni for `cycles` cycles from `at`; return the first cycle out of reset."""
        self.reset_at = at
        self.release_at = at + cycles
        self.quiet_until = self.release_at + 1
        return self.release_at + 2

    async def read_across_reset(self, address, settle=10):
        """Present a register read from the planned reset release until the block accepts it.

        Return the accepting cycle and (data, response), after `settle` cycles out of reset.
        """
        dut = self.dut
        release = self.release_at
        state = {"accepted": None, "data": None}

        def reader(cycle):
            if cycle == release:
                dut.s_axil_araddr_i.value = address
                dut.s_axil_arprot_i.value = 0
                dut.s_axil_arvalid_i.value = 1
                dut.s_axil_rready_i.value = 1
            elif state["accepted"] is not None and state["accepted"] == cycle - 1:
                dut.s_axil_arvalid_i.value = 0
            if cycle >= release and state["accepted"] is None and int(dut.s_axil_arready_o.value):
                state["accepted"] = cycle
            elif state["accepted"] is not None and state["data"] is None and \
                    int(dut.s_axil_rvalid_o.value):
                state["data"] = (int(dut.s_axil_rdata_o.value), int(dut.s_axil_rresp_o.value))

        self.on_cycle.append(reader)
        await self.wait_until(release + 2 + settle)
        self.on_cycle.remove(reader)
        return state["accepted"], state["data"]

    def present_write_across_reset(self, address, value):
        """Present a register write from the planned reset release until the block accepts it.

        Return the state that the cycle hook fills in ("accepted" cycle and "response" as
        (cycle, response)) and the hook, which the caller takes off on_cycle when done.
        """
        dut = self.dut
        release = self.release_at
        state = {"accepted": None, "response": None}

        def writer(cycle):
            if cycle == release:
                dut.s_axil_awaddr_i.value = address
                dut.s_axil_awprot_i.value = 0
                dut.s_axil_awvalid_i.value = 1
                dut.s_axil_wdata_i.value = value
                dut.s_axil_wstrb_i.value = 0xF
                dut.s_axil_wvalid_i.value = 1
                dut.s_axil_bready_i.value = 1
            elif state["accepted"] is not None and state["accepted"] == cycle - 1:
                dut.s_axil_awvalid_i.value = 0
                dut.s_axil_wvalid_i.value = 0
            if cycle >= release and state["accepted"] is None and \
                    int(dut.s_axil_awready_o.value) and int(dut.s_axil_wready_o.value):
                state["accepted"] = cycle
            elif state["accepted"] is not None and state["response"] is None and \
                    int(dut.s_axil_bvalid_o.value):
                state["response"] = (cycle, int(dut.s_axil_bresp_o.value))

        self.on_cycle.append(writer)
        return state, writer

    async def write_across_reset(self, address, value, settle=10):
        """Present a register write from the planned reset release until the block accepts it.

        Return the accepting cycle and (response cycle, response), after `settle` cycles out of
        reset.
        """
        state, writer = self.present_write_across_reset(address, value)
        await self.wait_until(self.release_at + 2 + settle)
        self.on_cycle.remove(writer)
        return state["accepted"], state["response"]

    async def reset(self, cycles=4):
        out = self.plan_reset(self.cycle + 1, cycles)
        await self.wait_until(out)
        return out

    async def wait_until(self, cycle):
        if cycle > self.cycle:
            await ClockCycles(self.dut.clk_i, cycle - self.cycle, rising=False)

    async def wait_cycles(self, count):
        await ClockCycles(self.dut.clk_i, count, rising=False)

    def error(self, text):
        self.errors.append(text)
        self.logger.error(text)

    async def loop(self):
        dut = self.dut
        tvalid = dut.m_axis_tvalid_o

        # Count cycles from the first rising edge, which the reset meets as silicon would
        await RisingEdge(dut.clk_i)
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            cycle = self.cycle

            # Drive reset
            if cycle == self.reset_at:
                dut.rst_ni.value = 0
            elif cycle == self.release_at:
                dut.rst_ni.value = 1

            # Drive lane beats
            slot = self.schedule.pop(cycle, None)
            if slot:
                valid = 0
                data = 0
                for lane, beat in slot.items():
                    valid |= 1 << lane
                    data |= beat << (64 * lane)
                dut.lane_valid_i.value = valid
                dut.lane_data_i.value = data
                self.lane_driving = True
            elif self.lane_driving:
                dut.lane_valid_i.value = 0
                self.lane_driving = False

            # Drive the cluster lane, zero between beats
            beat = self.calo_schedule.pop(cycle, None)
            if beat is not None:
                self.calo_ports[0].value = 1
                self.calo_ports[1].value = beat
                self.calo_driving = True
            elif self.calo_driving:
                self.calo_ports[0].value = 0
                self.calo_ports[1].value = 0
                self.calo_driving = False

            # Drive TREADY
            ready = self.ready(cycle)
            if ready != self.ready_now:
                dut.m_axis_tready_i.value = ready
                self.ready_now = ready

            # Check the quiet outputs in reset. Skip the cycle in which rst_ni falls, because the
            # outputs read here still hold their values from before the write of rst_ni.
            in_reset = self.reset_at is not None and self.reset_at <= cycle <= self.quiet_until
            if in_reset and cycle != self.reset_at:
                for name in RESET_QUIET:
                    if int(getattr(dut, name).value):
                        self.error(f"cycle {cycle}: {name} high while the block is in reset")

            # Sample the stream
            if int(tvalid.value) and not in_reset:
                beat = (int(dut.m_axis_tdata_o.value), int(dut.m_axis_tuser_o.value),
                        int(dut.m_axis_tlast_o.value))
                if self.held is not None and beat != self.held:
                    self.error(f"cycle {cycle}: beat changed under backpressure "
                               f"{self.held} -> {beat}")
                if ready:
                    self.beats.append(Beat(cycle, *beat))
                    self.held = None
                else:
                    self.held = beat
            else:
                if self.held is not None and not in_reset:
                    self.error(f"cycle {cycle}: TVALID dropped under backpressure")
                self.held = None

            for hook in self.on_cycle:
                hook(cycle)

            if cycle >= self.watchdog:
                self.error(f"watchdog: the test ran past cycle {self.watchdog}")
                raise TimeoutError(f"watchdog: the test ran past cycle {self.watchdog}")


class RegMaster(pyuvm.uvm_component):
    """AXI-Lite master that returns response codes."""

    def build_phase(self):
        self.dut = cocotb.top
        self.regs = None
        self.master = None

    def start(self):
        dut = self.dut
        write = AxiLiteWriteBus(
            mapped_bus(AxiLiteAWBus, ["awaddr", "awvalid", "awready", "awprot"])(dut, "s_axil"),
            mapped_bus(AxiLiteWBus, ["wdata", "wvalid", "wready", "wstrb"])(dut, "s_axil"),
            mapped_bus(AxiLiteBBus, ["bvalid", "bready", "bresp"])(dut, "s_axil"))
        read = AxiLiteReadBus(
            mapped_bus(AxiLiteARBus, ["araddr", "arvalid", "arready", "arprot"])(dut, "s_axil"),
            mapped_bus(AxiLiteRBus, ["rdata", "rvalid", "rready", "rresp"])(dut, "s_axil"))
        self.master = AxiLiteMaster(AxiLiteBus(write, read), dut.clk_i, dut.rst_ni,
                                    reset_active_level=False)
        for name in ("cocotb.fsy_top.s_axil", "cocotb.s_axil"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    def load_regs(self):
        if self.regs is None:
            self.regs = RG.Registers()
        return self.regs

    async def write(self, address, value, size=4):
        """Write `size` bytes at `address`; return the response code."""
        data = (int(value) & ((1 << (8 * size)) - 1)).to_bytes(size, "little")
        response = await self.master.write(address, data)
        return int(response.resp)

    async def read(self, address):
        """Return (value, response code) of a 32-bit read."""
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def read_ok(self, address):
        value, response = await self.read(address)
        assert response == OKAY, f"read of {address:#x} got response {response}"
        return value

    async def write_ok(self, address, value):
        response = await self.write(address, value)
        assert response == OKAY, f"write of {value:#x} to {address:#x} got response {response}"

    async def set_calo(self, enable=True, mom_shift=0, e_min=0):
        """Write CALO_CTRL; return the response code."""
        return await self.write(RG.CALO["CALO_CTRL"], RG.calo_ctrl(enable, mom_shift, e_min))

    async def calo_counters(self):
        """CALO_ABSENT, CALO_LATE, CALO_REPLACED and TRACKS_MATCHED by name."""
        regs = self.load_regs()
        return {name: await self.read_ok(RG.calo_counter(regs, name)) for name in RG.CALO_COUNTERS}

    async def spy_clusters(self):
        """The spy's cluster rows: 16 (half 0, half 1) pairs and the present word."""
        pairs = [(await self.read_ok(CA.SPY_BASE + 8 * index),
                  await self.read_ok(CA.SPY_BASE + 8 * index + 4)) for index in range(CA.CLUSTERS)]
        return pairs, await self.read_ok(CA.SPY_PRESENT)

    async def lane_counters(self, lane):
        regs = self.load_regs()
        return [await self.read_ok(regs.lane_counter(lane, k)) for k in RG.LANE_INDEX]

    async def sector_counters(self):
        regs = self.load_regs()
        return {name: await self.read_ok(regs.sector_counter(RG.SECTOR[name]))
                for name in RG.SECTOR_COUNTERS}


class FsyEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.bench = Bench("bench", self)
        self.bus = RegMaster("bus", self)

    def start(self):
        self.bench.start()
        self.bus.start()


class FsyTest(pyuvm.uvm_test):
    """Base test: starts the environment, resets, runs `body`, prints coverage."""

    WATCHDOG = 200_000

    def build_phase(self):
        self.env = FsyEnv("env", self)
        self.build = build_params()

    async def run_phase(self):
        self.raise_objection()
        self.env.start()
        bench = self.env.bench
        bench.watchdog = self.WATCHDOG
        self.logger.info(f"{type(self).__name__}: {self.build.name} build, seed {cocotb.RANDOM_SEED}")
        self.out_of_reset = await bench.reset()
        await self.body()
        assert not bench.errors, f"{len(bench.errors)} bench errors, first: {bench.errors[0]}"
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def report_phase(self):
        CV.report(self.logger)

    # Helpers for the tests
    @property
    def bench(self):
        return self.env.bench

    @property
    def bus(self):
        return self.env.bus

    async def wait_init(self, limit=2200):
        regs = self.bus.load_regs()
        start = self.bench.cycle
        while True:
            status = await self.bus.read_ok(regs.STATUS)
            if status & RG.INIT_DONE:
                return self.bench.cycle - start
            assert self.bench.cycle - start < limit + 50, "STATUS.INIT_DONE not set in time"
            await self.bench.wait_cycles(20)

    async def drain(self, idle=400, limit=20_000):
        """Wait until no beat has been transferred for `idle` cycles."""
        bench = self.bench
        start = bench.cycle
        while True:
            count = len(bench.beats)
            await bench.wait_cycles(idle)
            if len(bench.beats) == count and not bench.schedule:
                return
            assert bench.cycle - start < limit, "the stream did not drain"
