"""Segment-sharing ports, neighbour packets and share registers of the testbench."""

import copy

import numpy as np

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import replay as RP
from fsymodel import share as SH
from fsymodel import stream as S
from fsymodel import tracks as T

import coverage_points as CV
import fsy_regs as RG
import track_stimulus as TS
from flows import check_lane_counters, compare_run_registers, lateness_choices, read_run_registers
from frame_runs import RunTest
from fsy_env import OKAY
from lane_stim import Schedule
from scoreboard import Expected, Scoreboard, split_packets
from table_loader import TableLoader

EDGES = (SH.LOWER, SH.UPPER)
EDGE_NAMES = ("lower", "upper")
MASK32 = 0xFFFFFFFF

# Registers and windows of segment sharing
SHARE_CTRL = 0x054
SHARE_ON = SH.SEND_EN | SH.RECV_LOWER_EN | SH.RECV_UPPER_EN
SHARE_COUNTER_BASE = 0x300
SHARE_COUNTER_STRIDE = 0x20
ROAD_MODE_BASE = 0x30000
SPY_HALO_BASE = 0x85000
SPY_HALO_STRIDE = 0x10
SPY_HALO_WORDS = 4
IRQ_HALO = 1 << 11
ABSOLUTE, RELATIVE = 0, 1


def road_mode_address(bank):
    return ROAD_MODE_BASE + 4 * bank


def share_counter_address(edge, index):
    return SHARE_COUNTER_BASE + SHARE_COUNTER_STRIDE * edge + 4 * index


def spy_halo_address(edge, word):
    return SPY_HALO_BASE + SPY_HALO_STRIDE * edge + 4 * word


class SharePorts:
    """Drives both receive ports from (cycle, beat) lists and records both send ports.

    It runs in the bench's cycle loop, so a beat queued for cycle c is sampled by the block at
    rising edge c, and a beat on a send port is stamped with the cycle in which a neighbour
    would sample it, as the bench stamps stream beats. Between beats the data holds its last
    value, or takes idle(edge, cycle) when that is set.
    """

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.inputs = [(getattr(dut, f"share_{name}_valid_i"), getattr(dut, f"share_{name}_data_i"))
                       for name in EDGE_NAMES]
        self.outputs = [(getattr(dut, f"share_{name}_valid_o"), getattr(dut, f"share_{name}_data_o"))
                        for name in EDGE_NAMES]
        self.queued = [{}, {}]
        self.driven = [[], []]
        self.sent = [[], []]
        self.driving = [False, False]
        self.idle = None
        self.errors = []
        bench.on_cycle.append(self.step)

    def drive(self, edge, items):
        """Queue [cycle, beat] items on one receive port; every cycle must lie ahead."""
        for cycle, beat in items:
            cycle = int(cycle)
            if cycle <= self.bench.cycle:
                raise ValueError(f"{EDGE_NAMES[edge]} share beat for cycle {cycle} is not ahead "
                                 f"of {self.bench.cycle}")
            if cycle in self.queued[edge]:
                raise ValueError(f"two {EDGE_NAMES[edge]} share beats in cycle {cycle}")
            self.queued[edge][cycle] = int(beat)
            self.driven[edge].append([cycle, int(beat)])

    def drive_packet(self, edge, beats, last_cycle):
        """Queue a packet whose last beat the block samples in `last_cycle`."""
        self.drive(edge, SH.packet_beats(beats, last_cycle))

    def share_input(self, start=None, end=None):
        """The driven beats as the model's ShareInput, optionally only cycles start to end."""
        def keep(items):
            return sorted([c, b] for c, b in items
                          if (start is None or c >= start) and (end is None or c <= end))
        return SH.ShareInput(lower=keep(self.driven[SH.LOWER]), upper=keep(self.driven[SH.UPPER]))

    def error(self, text):
        self.errors.append(text)
        self.bench.error(text)

    def step(self, cycle):
        bench = self.bench
        in_reset = bench.reset_at is not None and bench.reset_at <= cycle <= bench.quiet_until
        for edge in EDGES:
            # Drive the receive port
            valid_i, data_i = self.inputs[edge]
            beat = self.queued[edge].pop(cycle, None)
            if beat is not None:
                valid_i.value = 1
                data_i.value = beat
                self.driving[edge] = True
            elif self.driving[edge]:
                valid_i.value = 0
                self.driving[edge] = False
            if beat is None and self.idle is not None:
                data_i.value = self.idle(edge, cycle)

            # Record the send port. Skip the cycle in which rst_ni falls, because the outputs read
            # here still hold their values from before the write of rst_ni.
            if cycle == bench.reset_at:
                continue
            valid_o, data_o = self.outputs[edge]
            if not valid_o.value.is_resolvable:
                self.error(f"cycle {cycle}: share_{EDGE_NAMES[edge]}_valid_o is unknown")
                continue
            if int(valid_o.value):
                if in_reset:
                    self.error(f"cycle {cycle}: share_{EDGE_NAMES[edge]}_valid_o high while the "
                               f"block is in reset")
                    continue
                if not data_o.value.is_resolvable:
                    self.error(f"cycle {cycle}: share_{EDGE_NAMES[edge]}_data_o unknown while valid")
                    continue
                self.sent[edge].append([cycle, int(data_o.value)])


# Expected send beats and their checks

def expected_sends(frames, start=None, end=None):
    """Per send port, the [cycle, beat] items of every packet the model's frames send."""
    items = [[], []]
    for released, _, _ in frames:
        if not released.packets:
            continue
        for edge in EDGES:
            items[edge] += SH.packet_beats(released.packets[edge], released.send_cycle)
    return [sorted(i for i in port if (start is None or i[0] >= start) and (end is None or i[0] <= end))
            for port in items]


def check_sends(ports, frames, start=None, end=None, label=""):
    """Compare both send ports beat by beat, content and cycle; return the problems."""
    problems = []
    want = expected_sends(frames, start, end)
    sends = [(released.send_cycle, released.frame) for released, _, _ in frames if released.packets]
    for edge in EDGES:
        got = sorted(i for i in ports.sent[edge]
                     if (start is None or i[0] >= start) and (end is None or i[0] <= end))
        name = EDGE_NAMES[edge]
        if got == want[edge]:
            continue
        problems.append(f"{label}{name} send port: {len(got)} beats, the model sends "
                        f"{len(want[edge])}")
        for index, (a, b) in enumerate(zip(got, want[edge])):
            if a != b:
                # Name the frame whose send cycle lies nearest the expected beat
                frame = min(sends, key=lambda item: abs(item[0] - b[0]))[1]
                problems.append(f"{label}{name} send port beat {index}: got cycle {a[0]} "
                                f"{a[1]:#018x}, the model sends cycle {b[0]} {b[1]:#018x} "
                                f"(frame {frame:#x})")
                break
    return problems


def send_summary(ports, frames):
    """A short line on the packets sent and expected."""
    want = expected_sends(frames)
    return (f"send ports: {len(ports.sent[0]) // SH.BEATS} lower and {len(ports.sent[1]) // SH.BEATS} "
            f"upper packets, the model sends {len(want[0]) // SH.BEATS} and {len(want[1]) // SH.BEATS}")


# Share registers

async def read_share_counters(bus):
    """The five counters of both receive ports, as dicts keyed like the model's."""
    counters = []
    for edge in EDGES:
        values = [await bus.read_ok(share_counter_address(edge, k)) for k in range(len(SH.COUNTERS))]
        counters.append(dict(zip(SH.COUNTERS, values)))
    return counters


async def check_share_counters(test, stats, label=""):
    """Share counters against the model's receive ports; return the problems."""
    got = await read_share_counters(test.bus)
    problems = []
    for edge in EDGES:
        want = {name: stats["share"][edge][name] for name in SH.COUNTERS}
        test.logger.info(f"{label}{EDGE_NAMES[edge]} share counters {got[edge]}, model {want}")
        if got[edge] != want:
            problems.append(f"{label}{EDGE_NAMES[edge]} share counters {got[edge]}, the model "
                            f"says {want}")
    return problems


async def read_spy_halos(bus):
    return [[await bus.read_ok(spy_halo_address(edge, j)) for j in range(SPY_HALO_WORDS)]
            for edge in EDGES]


def header_noise(edge, cycle):
    """Idle data that looks like a good header for the port, to be ignored without valid."""
    return SH.header_beat(cycle & MASK32, 1 - edge, SH.ALL_LANES_OK)


def halo_words(halo):
    """The four spy words of a halo: band vector as received when present, then the state."""
    band = halo.band if halo.present else 0
    return [band & MASK32, band >> 32 & MASK32, band >> 64 & MASK32, halo.word]


# Neighbour frames and packets

def neighbour_lanes(build, frames_hits, starts, numbers, jitter=None, rng=None, edit=None):
    """Lane beats of a neighbour that sends frame i from starts[i] with per-lane jitter.

    edit gets the lane_stim Schedule before it is flattened, to corrupt lane frames.
    """
    plan = Schedule(build)
    for index, hits in enumerate(frames_hits):
        offsets = None
        if jitter:
            offsets = [int(v) for v in rng.integers(0, jitter + 1, P.LANES)]
        plan.add_frame(numbers[index], hits, starts[index], offsets)
    if edit is not None:
        edit(plan)
    return plan.lanes()


def neighbour_sends(build, lanes):
    """Packets a neighbour with SEND_EN set sends for its lane beats, by the model.

    Return per edge of the neighbour [(send cycle, frame number, beats)].
    """
    cfg = dict(P.default_config(), share_ctrl=SH.SEND_EN)
    frames, _ = S.run_lanes(lanes, build, F.Tables(build), cfg, share=SH.ShareInput())
    return [[(released.send_cycle, released.frame, released.packets[edge])
             for released, _, _ in frames if released.packets] for edge in EDGES]


def band_packet(build, hits, number, sender_edge, lane_ok=SH.ALL_LANES_OK, cfg=None):
    """The packet a neighbour sends for one frame of hits, describing its edge `sender_edge`."""
    result = F.run_frame(hits, F.Tables(build), cfg or P.default_config(), tracking=False)
    return SH.packet(number, sender_edge, lane_ok, SH.band(result, sender_edge))


# Hits with region segments across the edges

def place_segment(hits, build, region, cell, pattern, phi):
    """Plant a region segment's axial and stereo wires; wires outside the sector are dropped."""
    table = build.default_shift_table()
    for superlayer, base in ((2 * region, cell), (2 * region + 1, cell + phi - P.PHI_CENTER)):
        for layer in range(P.LAYERS):
            wire = base + int(table[pattern, layer])
            if 0 <= wire < build.wires:
                hits[superlayer, layer, wire] = True


def edge_phi(rng, build, cell):
    """A phi offset whose stereo cell stays inside the sector."""
    low = max(0, P.PHI_CENTER - cell)
    high = min(P.PHI_OFFSETS - 1, P.PHI_CENTER + build.wires - 1 - cell)
    return int(rng.integers(low, high + 1))


class CrossingPlan:
    """Tracks whose inner region segment lies near an edge of this sector.

    Each track plants its inner segment at home and its middle and outer segments at home or
    in the band of the neighbour across that edge. `targets` holds per track the inner cell
    and, for the middle and outer regions, the extended axial cell (below 0 or at W and above
    for the neighbour's band).
    """

    def __init__(self, build):
        self.build = build
        self.targets = []

    def draw(self, rng, home, lower, upper, count, reach=6):
        build = self.build
        wires = build.wires
        for _ in range(count):
            edge = int(rng.integers(0, 2))
            inner = int(rng.integers(3, 2 * SH.BAND + 2 * reach))
            if edge == SH.UPPER:
                inner = wires - 1 - inner
            pattern = int(rng.integers(0, build.slopes))
            place_segment(home, build, 0, inner, pattern, edge_phi(rng, build, inner))
            cells = [inner]
            for region in (1, 2):
                away = rng.random() < 0.7
                if away:
                    # A cell in the neighbour's band, counted from its edge
                    depth = int(rng.integers(3, 2 * SH.BAND))
                    local = wires - 1 - depth if edge == SH.LOWER else depth
                    neighbour = lower if edge == SH.LOWER else upper
                    place_segment(neighbour, build, region, local,
                                  int(rng.integers(0, build.slopes)), edge_phi(rng, build, local))
                    cells.append(local - wires if edge == SH.LOWER else local + wires)
                else:
                    step = int(rng.integers(0, 2 * reach))
                    local = min(max(inner + (step if edge == SH.LOWER else -step), 3), wires - 4)
                    place_segment(home, build, region, local,
                                  int(rng.integers(0, build.slopes)), edge_phi(rng, build, local))
                    cells.append(local)
            self.targets.append(tuple(cells))
        return self.targets


def band_halos(build, lower_hits, upper_hits, cfg=None):
    """The (lower, upper) Halos that the neighbours' bands of one frame give, both present."""
    halos = []
    for edge, hits in ((SH.LOWER, lower_hits), (SH.UPPER, upper_hits)):
        result = F.run_frame(hits, F.Tables(build), cfg or P.default_config(), tracking=False)
        halos.append(SH.Halo(present=True, complete=True, band=SH.band(result, 1 - edge),
                             edge=edge))
    return tuple(halos)


def halo_tracks(build, result, halos, tables, mode):
    """The number of a frame's tracks that use a halo segment, by the model's linker."""
    matches, _, _ = F.link(result.region_lists, tables.roads, tables.road_uncorrectable(),
                           build.wires, None, SH.halo_segments(build, halos), mode)
    return sum(1 for match in matches if any(match.halo))


def relative_low(position):
    """The 7-bit low position field that starts a relative window at `position`."""
    return position % (1 << 7)


def crossing_roads(build, home_frames, halo_frames, cfg, classes, rng, picks=2, reach=20):
    """Relative-mode roads for the kept inner segments of each frame.

    halo_frames holds each frame's (lower, upper) Halos as the neighbours' bands give them.
    The row of each kept inner segment gets entries whose middle and outer windows, one or two
    positions long, start at a kept or halo segment within `reach` positions, and an entry
    whose windows lie beyond the halo, where nothing can be found. Rows shared by frames take
    the union, up to eight entries.
    """
    tables = F.Tables(build)
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    rows = {}
    for hits, halos in zip(home_frames, halo_frames):
        inner, middle, outer = F.run_frame(hits, tables, cfg, tracking=False).region_lists
        candidates = []
        for region, kept in ((1, middle), (2, outer)):
            halo = [s.position for halo in halos for s in halo.segments(build, region)]
            candidates.append([s.position for s in kept] + halo)
        for segment in inner:
            k = segment.position
            near = [[q for q in positions if abs(q - k) <= reach] for positions in candidates]
            windows = []
            if near[0] and near[1]:
                for _ in range(picks):
                    windows.append((int(rng.choice(near[0])), int(rng.integers(1, 3)),
                                    int(rng.choice(near[1])), int(rng.integers(1, 3))))

            # Add a window past the halo, within reach of a relative window
            beyond = -2 * SH.BAND - 4 if k < build.positions // 2 else build.positions + SH.BAND + 4
            if abs(beyond - k) < 60:
                windows.append((beyond, 4, beyond, 4))
            row = rows.setdefault((k, segment.lo_axial >> 1), [])
            for middle_low, middle_len, outer_low, outer_len in windows:
                key = (middle_low, middle_len, outer_low, outer_len)
                if len(row) == P.ROAD_ENTRIES or key in [item[0] for item in row]:
                    continue
                class_id = classes[(len(row) + k) % len(classes)]
                row.append((key, F.encode_road(relative_low(middle_low), middle_len,
                                               relative_low(outer_low), outer_len, class_id)))
    for (position, slope_bin), entries in rows.items():
        for entry, (_, word) in enumerate(entries):
            roads[position, slope_bin, entry] = word
    return roads


class CrossingFrames:
    """Hit planes of this sector and both neighbours with tracks across the edges."""

    def __init__(self, build, rng, count, crossings=(2, 5), tracks=(0, 2), occupancy=0.001):
        self.build = build
        self.plan = CrossingPlan(build)
        self.home, self.lower, self.upper = [], [], []
        for _ in range(count):
            planes = []
            for _ in range(3):
                hits, _ = T.generate_frame(rng, build, int(rng.integers(tracks[0], tracks[1] + 1)),
                                           occupancy, 0.0)
                planes.append(hits)
            home, lower, upper = planes
            self.plan.draw(rng, home, lower, upper, int(rng.integers(crossings[0], crossings[1] + 1)))
            self.home.append(home)
            self.lower.append(lower)
            self.upper.append(upper)

    def halos(self, cfg=None):
        return [band_halos(self.build, lower, upper, cfg) for lower, upper in zip(self.lower, self.upper)]

    def tables(self, rng, cfg, homes=None, class_count=6):
        """Relative-mode road and coefficient tables for these frames (or for `homes`)."""
        classes = [int(c) for c in rng.choice(P.CLASSES, class_count, replace=False)]
        roads = crossing_roads(self.build, homes or self.home, self.halos(), cfg, classes, rng)
        return F.Tables(self.build, roads=roads, coefs=TS.random_coefficients(rng, classes),
                        road_mode=RELATIVE)


# Base of the share tests

class RecordedLoader(TableLoader):
    """A table loader whose writes also go to the test's model schedule."""

    async def write(self, address, value):
        response, want = await self.test.write(address, int(value))
        assert response == want == OKAY, \
            f"table write to {address:#x} got {response}, the model says {want}"
        self.writes += 1


def tracking_config():
    return dict(P.default_config(), track_on=True)


# Keep register responses this far from a window's close, so that every frame falls clearly
# on one side of the register rule
CLEAR = 16
LINK_DELAY = 3


class ShareTest(RunTest):
    """Frames at home, neighbour packets at the receive ports, everything checked with the model.

    Every register and table write goes to the model's schedule as well, which gives each frame
    its registers and banks.
    """

    WATCHDOG = 30_000
    LANE_TIMEOUT = 32

    def start_share(self):
        self.start_run()
        self.ports = SharePorts(self.bench)
        self.schedule = MB.Schedule(self.build)
        self.regs = self.bus.load_regs()
        self.events = []
        self.track = 0

    async def write(self, address, value):
        """Write through the bus and the model; return (response, the model's response)."""
        response = await self.bus.write(address, value)
        cycle = self.bench.cycle
        want = self.schedule.write(cycle, address, value)
        if MB.decode_window(address, self.build) is None:
            self.events.append(RP.write(cycle, address, value))
        return response, want

    async def write_ok(self, address, value):
        response, want = await self.write(address, value)
        assert response == want == OKAY, \
            f"write of {value:#x} to {address:#x} got {response}, the model says {want}"
        return self.bench.cycle

    async def ctrl(self, bits=0):
        """Write CTRL with TRACK_EN as the test keeps it; return the response cycle."""
        return await self.write_ok(self.regs.CTRL, self.track | bits)

    async def share_ctrl(self, value, settle=CLEAR):
        cycle = await self.write_ok(SHARE_CTRL, value)
        self.logger.info(f"SHARE_CTRL {value:#x} answered in cycle {cycle}")
        await self.bench.wait_cycles(settle)
        return cycle

    async def load_tables(self, tables, mode, bank=1, swap=True):
        """Write roads, coefficients and the window mode into a bank; swap it in with TRACK_EN."""
        loader = RecordedLoader(self)
        await self.wait_init()
        await loader.load_tables(bank, tables)
        await self.write_ok(road_mode_address(bank), mode)
        self.logger.info(f"{loader.writes + 1} table words into bank {bank}, window mode "
                         f"{('absolute', 'relative')[mode]}")
        if not swap:
            return None
        self.track = RG.TRACK_EN
        cycle = await self.ctrl(RG.TABLE_SWAP)
        self.logger.info(f"table swap to bank {bank} answered in cycle {cycle}")
        return cycle

    async def swap_done(self):
        await TableLoader(self).wait_swap_done(RG.TABLE_SWAP_PENDING)
        self.schedule.swap_done("table")

    def timing(self, lanes=None):
        """The model's released frames of the lanes so far, without neighbours, in order.

        Send cycles and deadlines depend on nothing but the release, so the packets of a plan
        can be placed from them.
        """
        frames, _ = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build, None,
                                copy.deepcopy(self.schedule), self.LANE_TIMEOUT, share=SH.ShareInput())
        return [released for released, _, _ in frames]

    def drive_neighbours(self, lower_lanes=None, upper_lanes=None, delay=LINK_DELAY, keep=None):
        """Send the model's packets of neighbour lane beats to the receive ports.

        The lower neighbour's upper-edge packets reach the lower port and the upper neighbour's
        lower-edge packets the upper port, `delay` cycles after the neighbour's send cycle.
        keep(edge, number) can leave packets out. Return the arrivals per port.
        """
        arrivals = [[], []]
        for edge, lanes in ((SH.LOWER, lower_lanes), (SH.UPPER, upper_lanes)):
            if lanes is None:
                continue
            sends = neighbour_sends(self.build, lanes)[1 - edge]
            for cycle, number, beats in sends:
                if keep is not None and not keep(edge, number):
                    continue
                self.ports.drive_packet(edge, beats, cycle + delay)
                arrivals[edge].append((cycle + delay, number))
        return arrivals

    def expect(self, lanes=None, share=None, schedule=None, calo=None):
        """Model every driven beat under the recorded writes.

        calo defaults to every cluster beat that the bench drove.
        """
        schedule = schedule or self.schedule
        share = share if share is not None else self.ports.share_input()
        calo = calo if calo is not None else self.bench.calo_samples()
        frames, stats = S.run_lanes(self.run.lanes if lanes is None else lanes, self.build, None,
                                    schedule, self.LANE_TIMEOUT, time_en=schedule.time_en, share=share,
                                    calo=calo)
        sent, counters = O.run_output(frames, self.bench.ready_function())
        CV.sample_frames(frames)
        self.logger.info(f"model: {len(frames)} frames released, "
                         f"{stats['sector']['discarded']} discarded, {halo_summary(frames)}")
        return Expected(frames, stats, sent, counters)

    async def check(self, frames=None, lanes=None, share=None, schedule=None, beats=None,
                    start=None, end=None, registers=True, drops=False, label=""):
        """Records, send ports, share counters, registers and log against the model.

        drops allows frames that the output FIFO dropped, each covered by a FIFO gap record. The
        model gets the cluster beats driven from `start` to `end`.
        Return (expected, packets); every mismatch is reported before the test fails.
        """
        board = Scoreboard(self.build, self.logger)
        expected = self.expect(lanes, share, schedule, self.bench.calo_samples(start, end))
        packets, partial = split_packets(self.bench.beats if beats is None else beats)
        if partial:
            board.fail(f"{label}{len(partial)} beats left without TLAST")
        CV.sample_packets(packets)
        board.check_packets_formed(packets)
        board.check_invariants(packets, expected, drops_allowed=drops, label=label)
        on_time = board.check_exact(packets, expected, label=label)
        problems = list(board.failures)
        if frames is not None and on_time < frames:
            problems.append(f"{label}{on_time} frames left at the latency, want {frames}")
        problems += check_sends(self.ports, expected.frames, start, end, label)
        self.logger.info(f"{label}{send_summary(self.ports, expected.frames)}")
        problems += await check_share_counters(self, expected.stats, label)
        if registers:
            counters = await self.bus.sector_counters()
            seen = await read_run_registers(self)
            results = []
            for frames in lateness_choices(expected.frames):
                state = RP.expected_registers(frames, expected.stats, events=self.events,
                                              build=self.build, ready=self.bench.ready_function())
                results.append(compare_run_registers(self, state, counters, seen))
                if not results[-1]:
                    break
            problems += results[-1] if not results[-1] else results[0]

            # Report lane counter mismatches with the others
            for lane in range(P.LANES):
                try:
                    await check_lane_counters(self, expected, lanes=[lane])
                except AssertionError as error:
                    problems.append(f"{label}{str(error).splitlines()[0]}")
        self.fail_on(problems)
        return expected, packets

    def fail_on(self, problems):
        for text in problems[:20]:
            self.logger.error(text)
        assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


def halo_summary(frames):
    """A short line on the halos of the model's frames."""
    states = [[0, 0, 0, 0], [0, 0, 0, 0]]
    for released, _, _ in frames:
        for edge, halo in enumerate(released.halos or ()):
            if halo.complete:
                states[edge][0] += 1
            elif halo.present:
                states[edge][1] += 1
            elif halo.cause:
                states[edge][2] += 1
            else:
                states[edge][3] += 1
    return ", ".join(f"{EDGE_NAMES[edge]} halos {s[0]} complete, {s[1]} degraded, {s[2]} absent, "
                     f"{s[3]} off" for edge, s in enumerate(states))


def status_by_frame(expected):
    return {released.frame: (released, status, result) for released, status, result in expected.frames}
