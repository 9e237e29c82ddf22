"""Pin-level AXI4-Lite master and checker."""

from collections import deque

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

from fsymodel import banks as BK
from fsymodel import regs as MR
from fsymodel import spy as SP

from fsy_env import CLOCK_NS

REGISTER_LIMIT = 4
TABLE_LIMIT = 64
PERIOD_PS = CLOCK_NS * 1000
DRIVE_PS = 1200
SAMPLE_PS = PERIOD_PS - 100
PROBE_START_PS = 150
PROBE_STEP_PS = 40
MESSAGES_KEPT = 40

READIES = ("s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o")
RESPONSES = ("s_axil_bvalid_o", "s_axil_bresp_o", "s_axil_rvalid_o", "s_axil_rdata_o",
             "s_axil_rresp_o")
HELD_NAMES = {"s_axil_awready_o": "write address", "s_axil_wready_o": "write data",
              "s_axil_arready_o": "read"}

# Input groups changed one at a time between edges
PROBE_GROUPS = (
    ("s_axil_awvalid_i",),
    ("s_axil_wvalid_i",),
    ("s_axil_arvalid_i",),
    ("s_axil_bready_i", "s_axil_rready_i"),
    ("s_axil_awaddr_i", "s_axil_awprot_i", "s_axil_wdata_i", "s_axil_wstrb_i",
     "s_axil_araddr_i", "s_axil_arprot_i"),
    ("lane_valid_i", "lane_data_i", "m_axis_tready_i", "calo_valid_i", "calo_data_i",
     "share_lower_valid_i", "share_lower_data_i", "share_upper_valid_i", "share_upper_data_i"),
)


def level(signal):
    """Integer value of a signal, None while it holds X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


def window_name(address):
    if MR.is_register_space(address):
        register = MR.BY_OFFSET.get(address & ~3)
        return f"{address:#05x} ({register.name})" if register else f"{address:#05x}"
    return f"{address:#07x}"


class Access:
    """One read or write with the edges at which the bus saw it."""

    def __init__(self, kind, address, data=0, strobe=0xF, at=0, w_at=None, limit=None):
        self.kind = kind
        self.address = address
        self.data = data
        self.strobe = strobe
        self.at = at
        self.w_at = at if w_at is None else w_at
        self.limit = limit
        self.aw_edge = None
        self.w_edge = None
        self.accepted = None
        self.answered = None
        self.taken = None
        self.response = None
        self.value = None
        self.expected = None
        self.lost = False
        self.held = False
        self.late_noted = False
        self.done = Event()

    @property
    def register(self):
        return MR.is_register_space(self.address)

    @property
    def latency(self):
        if self.accepted is None or self.answered is None:
            return None
        return self.answered - self.accepted

    def name(self):
        if self.kind == "read":
            return f"read of {window_name(self.address)}"
        strobe = "" if self.strobe == 0xF else f", strobes {self.strobe:#x}"
        return f"write of {self.data:#010x} to {window_name(self.address)}{strobe}"


class AxilPins:
    """Drive the AXI4-Lite pins of fsy_top cycle by cycle and check every handshake.

    Inputs for edge c are driven DRIVE_PS after edge c-1 (or at a random point of the cycle),
    and every pin is sampled SAMPLE_PS after edge c-1 once settled, so a combinational path
    from an input to an output still shows at the sample. Cycles are the bench's: the
    sample of cycle c is what rising edge c takes.
    """

    def __init__(self, bench, logger, rng=None):
        self.bench = bench
        self.dut = bench.dut
        self.logger = logger
        self.rng = rng
        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_queue = deque()
        self.aw_now = None
        self.w_now = None
        self.ar_now = None
        self.b_queue = deque()
        self.r_queue = deque()
        self.held = {name: 0 for name in READIES}
        self.b_ready = lambda cycle: 1
        self.r_ready = lambda cycle: 1
        self.random_times = False
        self.probe = False
        self.probed = 0
        self.sampled = 0
        self.origins = []
        self.rising_ps = None
        self.b_wait = None
        self.r_wait = None
        self.b_drive = 0
        self.r_drive = 0
        self.accesses = []
        self.first = {}
        self.counts = {}
        self.sample_event = Event()
        self.edges_watched = False

    # Setup
    def start(self):
        dut = self.dut
        for name in ("s_axil_awvalid_i", "s_axil_wvalid_i", "s_axil_arvalid_i", "s_axil_awaddr_i",
                     "s_axil_awprot_i", "s_axil_wdata_i", "s_axil_wstrb_i", "s_axil_araddr_i",
                     "s_axil_arprot_i"):
            getattr(dut, name).value = 0
        dut.s_axil_bready_i.value = 0
        dut.s_axil_rready_i.value = 0
        cocotb.start_soon(self.run())

    def watch_edges(self):
        """Flag any change of an AXI4-Lite output away from a rising edge, outside reset."""
        if not self.edges_watched:
            self.edges_watched = True
            for name in READIES + RESPONSES:
                cocotb.start_soon(self.watch(name))

    def edge(self, cycle):
        """Edge number counted from the edge at which the block last left reset before it."""
        origin = 0
        for reset_at, leaves in self.origins:
            if reset_at <= cycle:
                origin = leaves
        return cycle - origin

    def at_edge(self, cycle):
        return "never" if cycle is None else f"edge {self.edge(cycle)}"

    def error(self, key, text):
        """Keep the first message of each kind of failure and count the rest."""
        if key not in self.counts:
            self.first[key] = text
            self.logger.error(text)
        self.counts[key] = self.counts.get(key, 0) + 1

    def summary(self):
        """The first message of each kind of failure and how often it happened."""
        return [self.first[key] + (f" ({count} times)" if count > 1 else "")
                for key, count in list(self.counts.items())[:MESSAGES_KEPT]]

    # Requests
    def submit(self, access):
        """Queue an access; its limit defaults to the register or table window bound."""
        if access.limit is None and not access.held:
            access.limit = REGISTER_LIMIT if access.register else TABLE_LIMIT
        self.accesses.append(access)
        if access.kind == "read":
            self.ar_queue.append(access)
        else:
            self.aw_queue.append(access)
            self.w_queue.append(access)
        return access

    def read(self, address, at=None, limit=None, held=False):
        access = Access("read", address, at=self.next_cycle() if at is None else at, limit=limit)
        access.held = held
        return self.submit(access)

    def write(self, address, data, at=None, w_at=None, strobe=0xF, limit=None, held=False):
        at = self.next_cycle() if at is None else at
        access = Access("write", address, data, strobe, at, w_at, limit)
        access.held = held
        return self.submit(access)

    def next_cycle(self):
        """The first cycle whose inputs are not yet driven."""
        return self.sampled + 1

    async def finish(self, access, within, what=None):
        """Wait until the access's response is taken; fail after `within` cycles."""
        deadline = self.bench.cycle + within
        while not access.done.is_set():
            if self.sampled >= deadline:
                state = "not accepted" if access.accepted is None else \
                    f"accepted at edge {self.edge(access.accepted)}, no response"
                raise AssertionError(f"{what or access.name()}: {state} after {within} cycles "
                                     f"(edge {self.edge(self.sampled)})")
            await self.sample_event.wait()
        return access

    async def wait_sample(self, cycle):
        """Return once the sample of `cycle` has been taken."""
        while self.sampled < cycle:
            await self.sample_event.wait()

    async def idle(self, within=400):
        """Wait until every queued access has been answered and taken."""
        for access in list(self.accesses):
            if not access.lost:
                await self.finish(access, within)

    def check_all_answered(self):
        for access in self.accesses:
            if not access.lost and access.taken is None:
                self.error(("unanswered", access.kind),
                           f"{access.name()} presented at edge {self.edge(access.at)} was never "
                           f"{'accepted' if access.accepted is None else 'answered'}")

    # Cycle loop
    async def run(self):
        clk = self.dut.clk_i
        await RisingEdge(clk)
        self.rising_ps = get_sim_time(unit="ps")
        while True:
            start = get_sim_time(unit="ps")
            cycle = self.bench.cycle + 1
            drive_ps = DRIVE_PS
            if self.probe:
                await self.probe_inputs(start, cycle)
                drive_ps = max(drive_ps, get_sim_time(unit="ps") - start + 20)
            elif self.random_times and self.rng is not None:
                drive_ps = int(self.rng.integers(100, SAMPLE_PS - 100))
            await Timer(start + drive_ps - get_sim_time(unit="ps"), unit="ps")
            self.drive(cycle)
            await Timer(start + SAMPLE_PS - get_sim_time(unit="ps"), unit="ps")
            await ReadOnly()
            self.sample(cycle)
            await RisingEdge(clk)

    def in_reset(self, cycle):
        bench = self.bench
        return bench.reset_at is None or bench.reset_at <= cycle <= bench.release_at + 1

    def rst_low(self, cycle):
        bench = self.bench
        return bench.reset_at is None or bench.reset_at <= cycle < bench.release_at

    def drive(self, cycle):
        dut = self.dut

        # Take the next access of each channel that is due
        if self.aw_now is None and self.aw_queue and self.aw_queue[0].at <= cycle:
            self.aw_now = self.aw_queue.popleft()
        if self.w_now is None and self.w_queue and self.w_queue[0].w_at <= cycle:
            self.w_now = self.w_queue.popleft()
        if self.ar_now is None and self.ar_queue and self.ar_queue[0].at <= cycle:
            self.ar_now = self.ar_queue.popleft()

        # Keep the valids low while rst_ni is low, as a master must
        quiet = self.rst_low(cycle)
        noise = self.rng is not None
        if self.aw_now is not None and not quiet:
            dut.s_axil_awaddr_i.value = self.aw_now.address
            dut.s_axil_awprot_i.value = int(self.rng.integers(8)) if noise else 0
            dut.s_axil_awvalid_i.value = 1
        else:
            dut.s_axil_awvalid_i.value = 0
            if noise:
                dut.s_axil_awaddr_i.value = int(self.rng.integers(1 << 20))
        if self.w_now is not None and not quiet:
            dut.s_axil_wdata_i.value = self.w_now.data
            dut.s_axil_wstrb_i.value = self.w_now.strobe
            dut.s_axil_wvalid_i.value = 1
        else:
            dut.s_axil_wvalid_i.value = 0
            if noise:
                dut.s_axil_wdata_i.value = int(self.rng.integers(1 << 32))
                dut.s_axil_wstrb_i.value = int(self.rng.integers(16))
        if self.ar_now is not None and not quiet:
            dut.s_axil_araddr_i.value = self.ar_now.address
            dut.s_axil_arprot_i.value = int(self.rng.integers(8)) if noise else 0
            dut.s_axil_arvalid_i.value = 1
        else:
            dut.s_axil_arvalid_i.value = 0
            if noise:
                dut.s_axil_araddr_i.value = int(self.rng.integers(1 << 20))
        self.b_drive = 0 if quiet else int(bool(self.b_ready(cycle)))
        self.r_drive = 0 if quiet else int(bool(self.r_ready(cycle)))
        dut.s_axil_bready_i.value = self.b_drive
        dut.s_axil_rready_i.value = self.r_drive

    def sample(self, cycle):
        dut = self.dut
        bench = self.bench
        self.sampled = cycle

        # Forget what a reset cleared
        if bench.reset_at == cycle:
            self.origins.append((cycle, bench.release_at + 1))
            self.reset_seen(cycle)
        edge = self.edge(cycle)
        readies = {name: level(getattr(dut, name)) for name in READIES}
        bvalid, rvalid = level(dut.s_axil_bvalid_o), level(dut.s_axil_rvalid_o)
        if self.in_reset(cycle):
            if bench.reset_at is not None and cycle >= bench.reset_at:
                for name, value in readies.items():
                    if value != 0:
                        self.error(("reset", name), f"edge {edge}: {name} {value} while the block "
                                   f"is in reset")
            self.sample_event.set()
            self.sample_event = Event()
            return

        # Readies against what the slave holds
        for name, value in readies.items():
            want = int(self.held[name] == 0)
            if value != want:
                what = HELD_NAMES[name]
                state = f"no {what} held" if want else f"a {what} held"
                self.error(("ready", name, want), f"edge {edge}: {name} {value} with {state}, "
                           f"expected {want}")

        # Handshakes of this edge
        aw = self.aw_now is not None and readies["s_axil_awready_o"] == 1 and \
            level(dut.s_axil_awvalid_i) == 1
        w = self.w_now is not None and readies["s_axil_wready_o"] == 1 and \
            level(dut.s_axil_wvalid_i) == 1
        ar = self.ar_now is not None and readies["s_axil_arready_o"] == 1 and \
            level(dut.s_axil_arvalid_i) == 1

        # Write response
        self.check_response(cycle, "b", bvalid, self.b_drive, self.b_queue,
                            (level(dut.s_axil_bresp_o),))
        self.check_response(cycle, "r", rvalid, self.r_drive, self.r_queue,
                            (level(dut.s_axil_rresp_o), level(dut.s_axil_rdata_o)))

        # Acceptance
        if aw:
            self.aw_now.aw_edge = cycle
            self.held["s_axil_awready_o"] += 1
            self.complete_write(self.aw_now, cycle)
            self.aw_now = None
        if w:
            self.w_now.w_edge = cycle
            self.held["s_axil_wready_o"] += 1
            self.complete_write(self.w_now, cycle)
            self.w_now = None
        if ar:
            self.ar_now.accepted = cycle
            self.held["s_axil_arready_o"] += 1
            self.r_queue.append(self.ar_now)
            self.ar_now = None
        self.note_overdue(cycle)
        self.sample_event.set()
        self.sample_event = Event()

    def complete_write(self, access, cycle):
        if access.aw_edge is not None and access.w_edge is not None:
            access.accepted = cycle
            self.b_queue.append(access)
            self.on_accept(access)

    def on_accept(self, access):
        """Called when a write's acceptance completes; a checker may replace it."""

    def check_response(self, cycle, channel, valid, ready, queue, payload):
        edge = self.edge(cycle)
        name = "BVALID" if channel == "b" else "RVALID"
        wait = self.b_wait if channel == "b" else self.r_wait

        # Hold a response that waits for its ready
        if wait is not None:
            if valid != 1 or payload != wait:
                self.error((channel, "dropped"), f"edge {edge}: {name} response changed or "
                           f"dropped before it was taken ({wait} -> {valid} {payload})")
        if valid is None:
            self.error((channel, "x"), f"edge {edge}: {name} unknown")
            return
        if valid == 0:
            self.set_wait(channel, None)
            return
        if not queue:
            self.error((channel, "extra"), f"edge {edge}: {name} high with no accepted "
                       f"{'write' if channel == 'b' else 'read'} waiting for a response")
            self.set_wait(channel, None if ready else payload)
            return
        access = queue[0]
        if access.answered is None:
            access.answered = cycle
            latency = access.latency
            if access.limit is not None and latency > access.limit:
                self.error(("latency", channel, access.register),
                           f"{access.name()} accepted at edge {self.edge(access.accepted)}: "
                           f"{name} first high at edge {edge}, {latency} cycles, limit "
                           f"{access.limit}")
        if ready:
            queue.popleft()
            access.taken = cycle
            access.response = payload[0]
            if channel == "r":
                access.value = payload[1]
                self.held["s_axil_arready_o"] -= 1
            else:
                self.held["s_axil_awready_o"] -= 1
                self.held["s_axil_wready_o"] -= 1
            access.done.set()
            self.set_wait(channel, None)
        else:
            self.set_wait(channel, payload)

    def set_wait(self, channel, payload):
        if channel == "b":
            self.b_wait = payload
        else:
            self.r_wait = payload

    def note_overdue(self, cycle):
        """Name an access as soon as it passes its limit unanswered."""
        for queue, name in ((self.b_queue, "BVALID"), (self.r_queue, "RVALID")):
            for access in queue:
                if access.answered is None and access.limit is not None and \
                        not access.late_noted and cycle - access.accepted > access.limit:
                    access.late_noted = True
                    self.logger.warning(f"{access.name()} accepted at edge "
                                        f"{self.edge(access.accepted)}: no {name} by edge "
                                        f"{self.edge(cycle)}")

    def reset_seen(self, cycle):
        """A reset loses every accepted access; presented ones are presented again after it."""
        for queue in (self.b_queue, self.r_queue):
            for access in queue:
                access.lost = True
                access.done.set()
            queue.clear()
        for access in (self.aw_now, self.w_now):
            if access is not None and (access.aw_edge is not None or access.w_edge is not None):
                access.lost = True
                access.done.set()
        for access in self.accesses:
            if access.kind == "write" and access.accepted is None and \
                    (access.aw_edge is not None or access.w_edge is not None):
                access.lost = True
                access.done.set()
        if self.aw_now is not None and self.aw_now.lost:
            self.aw_now = None
        if self.w_now is not None and self.w_now.lost:
            self.w_now = None
        self.held = {name: 0 for name in READIES}
        self.b_wait = self.r_wait = None

    # Inputs changed between edges
    async def probe_inputs(self, start, cycle):
        """Change each input group between edges and check that no AXI4-Lite output follows."""
        dut = self.dut
        names = READIES + RESPONSES
        await Timer(start + PROBE_START_PS - get_sim_time(unit="ps"), unit="ps")
        await ReadOnly()
        before = {name: level(getattr(dut, name)) for name in names}
        if self.rst_low(cycle) or None in before.values():
            return
        self.probed += 1
        for group in PROBE_GROUPS:
            handles = [getattr(dut, name) for name in group if hasattr(dut, name)]
            kept = [level(handle) for handle in handles]
            if None in kept:
                continue
            await Timer(PROBE_STEP_PS, unit="ps")
            for handle, value in zip(handles, kept):
                width = len(handle)
                flipped = value ^ ((1 << width) - 1) if width == 1 else \
                    int(self.rng.integers(1 << min(width, 62))) if self.rng is not None else ~value
                handle.value = flipped & ((1 << width) - 1)
            await ReadOnly()
            self.compare(before, names, cycle, group, "changed")
            await Timer(PROBE_STEP_PS, unit="ps")
            for handle, value in zip(handles, kept):
                handle.value = value
            await ReadOnly()
            self.compare(before, names, cycle, group, "restored")

    def compare(self, before, names, cycle, group, how):
        for name in names:
            value = level(getattr(self.dut, name))
            if value != before[name]:
                self.error(("path", name, group[0]),
                           f"edge {self.edge(cycle - 1)}: {name} went from {before[name]:#x} to "
                           f"{value} when {', '.join(group)} {how} between edges "
                           f"(a combinational path from an input)")

    async def watch(self, name):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            now = get_sim_time(unit="ps")
            if level(self.dut.rst_ni) != 1 or self.rising_ps is None:
                continue
            after, late = divmod(int(now - self.rising_ps), PERIOD_PS)
            if late:
                self.error(("edge", name), f"{name} changed to {level(signal)} {late} ps after "
                           f"edge {self.edge(after)}, between rising edges")


class Mirror:
    """Reference registers and tables, written in the order the slave accepted the writes.

    A read must return the state after every write answered before its acceptance or
    accepted in the same cycle, and may return the state after any later write accepted
    before its answer. Only accesses accepted from `start` on are checked.
    """

    def __init__(self, port, build, start):
        self.port = port
        self.start = start
        self.end = None
        self.model = MR.RegisterFile(build, tables=BK.TableBanks(build), spy=SP.Spy(build))
        self.history = {}
        self.settled = None
        port.on_accept = self.accept

    def peek(self, address):
        return self.model.read(address)

    def accept(self, write):
        address = write.address & ~3
        before = self.peek(address)
        write.expected = self.model.write(address, write.data, write.strobe)
        self.history.setdefault(address, []).append((write, before, self.peek(address)))

    def candidates(self, read):
        address = read.address & ~3
        entries = self.history.get(address, [])
        if not entries:
            return [self.peek(address)]
        seen = sum(1 for write, _, _ in entries
                   if write.accepted == read.accepted or
                   (write.answered is not None and write.answered <= read.accepted))
        maybe = sum(1 for write, _, _ in entries if write.accepted <= read.answered)
        states = [entries[0][1]] + [after for _, _, after in entries]
        return states[seen:max(seen, maybe) + 1]

    def check(self):
        """Compare every answered access in range with the reference; return the count."""
        checked = 0
        for access in self.port.accesses:
            if access.taken is None or access.lost or access.accepted is None or \
                    access.accepted < self.start or \
                    (self.end is not None and access.accepted >= self.end):
                continue
            checked += 1
            edge = self.port.edge(access.accepted)
            if access.kind == "write":
                if access.response != access.expected:
                    self.port.error(("response", access.kind, access.register),
                                    f"{access.name()} accepted at edge {edge}: response "
                                    f"{access.response}, expected {access.expected}")
                continue
            # STATUS moves while the initializer runs
            if access.address & ~3 == MR.STATUS and \
                    (self.settled is None or access.accepted < self.settled):
                continue
            options = self.candidates(access)
            if (access.value, access.response) not in options:
                want = " or ".join(f"{value:#x} response {response}" for value, response in options)
                self.port.error(("data", access.register),
                                f"{access.name()} accepted at edge {edge}: {access.value:#x} "
                                f"response {access.response}, expected {want}")
        return checked
