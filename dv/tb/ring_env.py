"""Testbench environment of a ring of blocks in one wrapper."""

import logging
from collections import Counter
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pyuvm
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiLiteReadBus, AxiLiteWriteBus
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus, AxiLiteBBus, AxiLiteRBus,
                                         AxiLiteWBus)

from fsymodel import frame as F
from fsymodel import output as O
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import ring as RING
from fsymodel import share as SH
from fsymodel import tracks as T

import fsy_regs as RG
import spy_access as SA
from frame_runs import FrameRun
from fsy_env import Bench, RegMaster, build_params, mapped_bus
from scoreboard import Expected, Scoreboard, split_packets
from table_loader import TableLoader

SHARED = ("clk_i", "rst_ni")
EDGES = ("lower", "upper")
SHARE_ON = SH.SEND_EN | SH.RECV_LOWER_EN | SH.RECV_UPPER_EN
RING_SECTORS = 3
MASK32 = 0xFFFFFFFF


def prefix(index):
    return f"b{index}_"


class BlockHandle:
    """The wrapper's ports of one block, under the names of fsy_top."""

    def __init__(self, top, index):
        self._top = top
        self._prefix = prefix(index)

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        if name in SHARED:
            return getattr(self._top, name)
        return getattr(self._top, self._prefix + name)


class BlockBench(Bench):
    """The cycle loop of one block; block 0 also drives the clock."""

    index = 0

    def build_phase(self):
        super().build_phase()
        self.dut = BlockHandle(cocotb.top, self.index)
        self.sent = {edge: [] for edge in EDGES}
        self.on_cycle.append(self.sample_share)

    def start(self):
        if self.index == 0:
            super().start()
            return
        self.dut.lane_valid_i.value = 0
        self.dut.lane_data_i.value = 0
        self.dut.m_axis_tready_i.value = 1
        self.start_calo()
        cocotb.start_soon(self.loop())

    def sample_share(self, cycle):
        """Record every beat on the two send ports with its cycle."""
        in_reset = self.reset_at is not None and self.reset_at <= cycle <= self.quiet_until
        for edge in EDGES:
            if not int(getattr(self.dut, f"share_{edge}_valid_o").value):
                continue
            if in_reset:
                self.error(f"cycle {cycle}: share_{edge}_valid_o high while the block is in reset")
            else:
                self.sent[edge].append((cycle, int(getattr(self.dut, f"share_{edge}_data_o").value)))


class BlockBus(RegMaster):
    """AXI-Lite master on one block's prefixed bus."""

    index = 0

    def start(self):
        top = cocotb.top
        name = prefix(self.index) + "s_axil"
        write = AxiLiteWriteBus(
            mapped_bus(AxiLiteAWBus, ["awaddr", "awvalid", "awready", "awprot"])(top, name),
            mapped_bus(AxiLiteWBus, ["wdata", "wvalid", "wready", "wstrb"])(top, name),
            mapped_bus(AxiLiteBBus, ["bvalid", "bready", "bresp"])(top, name))
        read = AxiLiteReadBus(
            mapped_bus(AxiLiteARBus, ["araddr", "arvalid", "arready", "arprot"])(top, name),
            mapped_bus(AxiLiteRBus, ["rdata", "rvalid", "rready", "rresp"])(top, name))
        self.master = AxiLiteMaster(AxiLiteBus(write, read), top.clk_i, top.rst_ni,
                                    reset_active_level=False)
        for log in (self.master.write_if.log, self.master.read_if.log,
                    logging.getLogger(f"cocotb.{name}")):
            log.setLevel(logging.WARNING)


class Block:
    """What the frame runs and table loaders expect of a test, for one block."""

    def __init__(self, index, bench, bus, logger):
        self.index = index
        self.bench = bench
        self.bus = bus
        self.build = bench.build
        self.logger = logger
        self.run = None

    @property
    def dut(self):
        return self.bench.dut

    def start_run(self, first_number):
        self.run = FrameRun(self, first_number)
        return self.run


class RingEnv(pyuvm.uvm_env):
    """One bench and one bus per block of the wrapper."""

    BLOCKS = 3

    def build_phase(self):
        self.benches = []
        self.buses = []
        for index in range(self.BLOCKS):
            bench_class = type(f"BlockBench{index}", (BlockBench,), {"index": index})
            bus_class = type(f"BlockBus{index}", (BlockBus,), {"index": index})
            self.benches.append(bench_class(f"bench{index}", self))
            self.buses.append(bus_class(f"bus{index}", self))

    def start(self):
        for bench in self.benches:
            bench.start()
        for bus in self.buses:
            bus.start()


class RingTest(pyuvm.uvm_test):
    """Base test: starts the ring, resets every block together and runs `body`."""

    WATCHDOG = 200_000

    def build_phase(self):
        self.env = RingEnv("env", self)
        self.build = build_params()

    async def run_phase(self):
        self.raise_objection()
        self.env.start()
        self.blocks = [Block(index, bench, bus, self.logger)
                       for index, (bench, bus) in enumerate(zip(self.env.benches, self.env.buses))]
        for bench in self.env.benches:
            bench.watchdog = self.WATCHDOG
        self.logger.info(f"{type(self).__name__}: ring of {len(self.blocks)} blocks, "
                         f"{self.build.name} build, seed {cocotb.RANDOM_SEED}")

        # Reset all blocks through the one reset, and let every bench check its quiet outputs
        at = self.env.benches[0].cycle + 1
        out = [bench.plan_reset(at) for bench in self.env.benches][0]
        await self.env.benches[0].wait_until(out)
        self.out_of_reset = out
        await self.body()
        for bench in self.env.benches:
            assert not bench.errors, f"block {bench.index}: {len(bench.errors)} bench errors, " \
                                     f"first: {bench.errors[0]}"
        self.drop_objection()

    async def body(self):
        raise NotImplementedError


# Set-up

def sharing_config():
    return dict(P.default_config(), track_on=True, share_ctrl=SHARE_ON)


async def load_block(block, tables, bank=1):
    """Load roads, coefficients and window mode into a bank, enable sharing and swap the bank in."""
    bus = block.bus
    regs = bus.load_regs()
    macro = SA.macros()
    start = block.bench.cycle
    while not await bus.read_ok(regs.STATUS) & RG.INIT_DONE:
        assert block.bench.cycle - start < 2400, f"block {block.index}: STATUS.INIT_DONE not set in time"
        await block.bench.wait_cycles(20)
    loader = TableLoader(block)
    await loader.load_tables(bank, tables)
    await bus.write_ok(macro("FSY_ROAD_MODE_WORD", bank),
                       macro.value("FSY_ROAD_MODE_RELATIVE") if tables.road_mode == F.RELATIVE else 0)
    await bus.write_ok(macro.value("FSY_SHARE_CTRL"), SHARE_ON)
    swap = await loader.swap(RG.TABLE_SWAP, RG.TRACK_EN)
    block.logger.info(f"block {block.index}: {loader.writes} table words in bank {bank}, sharing on, "
                      f"swap written at cycle {swap}")
    return swap


async def drain(blocks, idle=400, limit=40_000):
    """Wait until no block has transferred a beat for `idle` cycles."""
    bench = blocks[0].bench
    start = bench.cycle
    while True:
        counts = [len(block.bench.beats) for block in blocks]
        await bench.wait_cycles(idle)
        if counts == [len(block.bench.beats) for block in blocks] and \
                not any(block.bench.schedule for block in blocks):
            return
        assert bench.cycle - start < limit, "the streams did not drain"


# Checks against the ring model

def frame_matches(build, tables, result):
    """The model linker's matches of a frame, in track order."""
    if result.tracking_off:
        return []
    matches = F.link(result.region_lists, tables.roads, tables.road_uncorrectable(), build.wires,
                     result.corrections, SH.halo_segments(build, result.halos), tables.road_mode)[0]
    assert len(matches) == len(result.tracks), "the model's matches and tracks differ"
    return matches


class RingCheck:
    """Runs the ring model on the driven lanes and checks every block against it."""

    def __init__(self, blocks, tables, cfg, link, logger):
        self.blocks = blocks
        self.build = blocks[0].build
        self.tables = tables
        self.cfg = cfg
        self.link = link
        self.log = logger
        self.failures = []
        self.runs = None
        self.packets = None

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    def run_model(self):
        streams = [block.run.lanes for block in self.blocks]
        calo = [block.bench.calo_samples() for block in self.blocks]
        self.runs = RING.run_ring(streams, self.build, self.tables,
                                  lambda close: (self.cfg, self.tables, 1, 0), self.link,
                                  calo=calo)
        for block, (frames, stats) in zip(self.blocks, self.runs):
            tracks = sum(len(result.tracks) for _, _, result in frames)
            self.log.info(f"model, block {block.index}: {len(frames)} frames released, {tracks} tracks, "
                          f"share counters {stats['share']}")

    def check_records(self, frames=None):
        """Every block's stream bit-exact with the model, at the latency."""
        self.packets = []
        for block, (frames_model, stats) in zip(self.blocks, self.runs):
            label = f"block {block.index}: "
            board = Scoreboard(self.build, self.log)
            sent, counters = O.run_output(frames_model)
            expected = Expected(frames_model, stats, sent, counters)
            packets, partial = split_packets(block.bench.beats)
            if partial:
                board.fail(f"{label}{len(partial)} beats left without TLAST")
            board.check_packets_formed(packets)
            board.check_invariants(packets, expected, label=label)
            on_time = board.check_exact(packets, expected, label=label)
            if frames is not None and on_time != frames:
                board.fail(f"{label}{on_time} of {frames} frames left at the latency")
            self.failures.extend(board.failures)
            self.packets.append(packets)

    def check_packets(self):
        """Every beat on the send ports, and its cycle, as the model sends it."""
        for block, (frames, _) in zip(self.blocks, self.runs):
            for edge, name in enumerate(EDGES):
                want = []
                for released, _, _ in frames:
                    if released.packets is not None:
                        want += [tuple(item) for item in
                                 SH.packet_beats(released.packets[edge], released.send_cycle)]
                got = block.bench.sent[name]
                if got == want:
                    self.log.info(f"block {block.index}: {len(got) // SH.BEATS} packets on the "
                                  f"{name} send port as the model sends them")
                    continue
                first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b),
                             min(len(got), len(want)))
                self.fail(f"block {block.index}, {name} send port: {len(got)} beats, the model sends "
                          f"{len(want)}; first difference at beat {first}: got "
                          f"{describe_beat(got, first)}, expected {describe_beat(want, first)}")

    async def check_counters(self):
        """The share counters of both receive ports of every block."""
        macro = SA.macros()
        for block, (_, stats) in zip(self.blocks, self.runs):
            for edge, name in enumerate(EDGES):
                got = {counter: await block.bus.read_ok(macro("FSY_SHARE_COUNTER", edge, index))
                       for index, counter in enumerate(SH.COUNTERS)}
                want = stats["share"][edge]
                self.log.info(f"block {block.index}, {name} receive port counters {got}")
                if got != want:
                    self.fail(f"block {block.index}, {name} receive port: counters {got}, model {want}")

    def reported_matches(self):
        """Per block and frame number, the model matches of the track beats the block sent.

        A beat counts only when it equals the model's track in its place.
        """
        reported = []
        for block, (frames, _), packets in zip(self.blocks, self.runs, self.packets):
            received = {p[0].data & MASK32: p for p in packets
                        if R.split_tuser(p[0].user)[0] == R.KIND_STATUS}
            by_frame = {}
            for released, _, result in frames:
                packet = received.get(released.frame)
                if packet is None:
                    continue
                matches = frame_matches(self.build, self.tables, result)
                by_frame[released.frame] = [
                    match for beat, track, match in zip(packet[R.TRACK_BEATS], result.tracks, matches)
                    if beat.data == R.pack_track(track)]
            reported.append(by_frame)
        return reported

    def assert_clean(self):
        for text in self.failures[:20]:
            self.log.error(text)
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


def describe_beat(items, index):
    if index >= len(items):
        return "nothing"
    cycle, beat = items[index]
    return f"{beat:#018x} in cycle {cycle}"


# Crossing-track efficiency

def spacing(build, event):
    """Smallest distance in wires between two tracks' images of one superlayer, around the ring."""
    total = event.sectors * build.wires
    closest = total
    images = [[x0 for x0, _ in track.images()] for track in event.tracks]
    for first in range(len(images)):
        for second in range(first + 1, len(images)):
            for a, b in zip(images[first], images[second]):
                distance = (a - b) % total
                closest = min(closest, distance, total - distance)
    return closest


def spaced_events(rng, build, count, tracks, crossing, apart, attempts=200):
    """Ring events whose tracks' images lie at least `apart` wires from each other.

    Events that fail the spacing are drawn again, because two tracks closer than a few cells
    merge into one segment or take each other's road window.
    """
    events = []
    for _ in range(count):
        for _ in range(attempts):
            event = RING.generate_ring_event(rng, build, sectors=RING_SECTORS, tracks=tracks,
                                             crossing=crossing)
            if spacing(build, event) >= apart:
                events.append(event)
                break
        else:
            raise RuntimeError(f"no ring event with its tracks {apart} wires apart")
    return events


def own_segments(build, tracks, cfg):
    """Per track, per region, (sector, wire, phi) of the region segment the track gives alone.

    None stands for a region whose segment the model does not find in the clean track alone.
    """
    wires = build.wires
    total = RING_SECTORS * wires
    planes = []
    places = []
    for index, ring_track in enumerate(tracks):
        hits = np.zeros((P.SUPERLAYERS, P.LAYERS, total), dtype=bool)
        for superlayer, (x0, slope) in enumerate(ring_track.images()):
            hits[superlayer, np.arange(P.LAYERS), T.layer_wires(x0, slope) % total] = True
        for sector in sorted(set(ring_track.sectors)):
            places.append((index, sector))
            planes.append(hits[..., sector * wires:(sector + 1) * wires])
    cells = F.region_stage(F.segment_stage(np.stack(planes), F.Tables(build), cfg), cfg)
    row = {place: number for number, place in enumerate(places)}
    found = []
    for index, ring_track in enumerate(tracks):
        regions = []
        for region in range(P.REGIONS):
            sector = ring_track.sectors[region]
            valid = np.flatnonzero(cells.valid[row[index, sector], region])
            target = int(np.floor(ring_track.track.axial[region] + 0.5)) % total - sector * wires
            near = valid[np.abs(valid - target) <= 2]
            if near.size == 0:
                regions.append(None)
                continue
            wire = int(near[np.argmin(np.abs(near - target))])
            regions.append((sector, wire, int(cells.phi[row[index, sector], region, wire])))
        found.append(regions)
    return found



@dataclass
class CrossingFigure:
    eligible: int = 0
    reported: int = 0
    reasons: Counter = field(default_factory=Counter)
    duplicates: list = field(default_factory=list)
    missed: list = field(default_factory=list)

    @property
    def fraction(self):
        return self.reported / self.eligible if self.eligible else 0.0

    def summary(self):
        return (f"crossing tracks reported by their owner: {self.reported} / {self.eligible} eligible "
                f"= {100 * self.fraction:.2f}%; not eligible: {dict(self.reasons)}; "
                f"tracks reported by two blocks: {len(self.duplicates)}")

    def assert_meets(self, minimum, fraction):
        assert not self.duplicates, f"{len(self.duplicates)} tracks reported by two blocks, first " \
                                    f"{self.duplicates[0]}"
        assert self.eligible >= minimum, f"only {self.eligible} eligible crossing tracks, want {minimum}"
        assert self.fraction >= fraction, self.summary()


def segment_kept(result, region, segment):
    """Whether a frame's kept list of a region holds the segment (wire, phi)."""
    return any((kept.wire, kept.phi) == segment for kept in result.region_lists[region])


def segment_in_band(build, result, region, segment, edge):
    """Whether the pairer found the segment (wire, phi) in the band of an edge."""
    wire, phi = segment
    position = wire >> 1
    inside = position < SH.BAND if edge == SH.LOWER else position >= build.positions - SH.BAND
    cells = result.cells
    return inside and bool(cells.valid[region][wire]) and int(cells.phi[region][wire]) == phi


def global_segments(build, sector, match):
    """(wire, phi) of the inner, middle and outer segments of a match, in ring coordinates."""
    total = RING_SECTORS * build.wires
    inner = match.offsets[0] + build.wires // 2
    wires = (inner, inner + match.offsets[2], inner + match.offsets[4])
    phis = (match.offsets[1], match.offsets[3], match.offsets[5])
    return tuple(((sector * build.wires + w) % total, p + P.PHI_CENTER) for w, p in zip(wires, phis))


def crossing_figure(build, events, numbers, results, reported, cfg):
    """Count the eligible crossing tracks and those reported by the block owning the inner segment.

    results[b][n] is the model's FrameResult of block b for frame number n and reported[b][n]
    the model matches of the track beats that block b sent for it. A crossing track is eligible
    when the segment it gives alone in each region is kept at home (inner region, or a region in
    the owner's sector) or found in the neighbour's band facing the owner, which lies at most 8
    positions past the edge. It is reported when the owner sent a track whose three segments
    are exactly those. A track whose middle and outer segments two blocks report is listed in
    `duplicates`.
    """
    total = RING_SECTORS * build.wires
    figure = CrossingFigure()
    tracks = [(event, number, track) for event, number in zip(events, numbers) for track in event.tracks]
    segments = own_segments(build, [track for _, _, track in tracks], cfg)
    for (event, number, track), own in zip(tracks, segments):
        if None in own:
            if track.crossing:
                figure.reasons["not found alone"] += 1
            continue
        ring = tuple(((sector * build.wires + wire) % total, phi) for sector, wire, phi in own)

        # Blocks that report the track's middle and outer segments
        holders = {block: any(global_segments(build, block, match)[1:] == ring[1:]
                              for match in by_frame.get(number, []))
                   for block, by_frame in enumerate(reported)}
        if sum(holders.values()) > 1:
            figure.duplicates.append((number, track.owner, [b for b, held in holders.items() if held]))
        if not track.crossing:
            continue

        # Eligibility from the model's frames of each sector
        reason = None
        for region, (sector, wire, phi) in enumerate(own):
            result = results[sector].get(number)
            if result is None:
                reason = "frame not released"
            elif region == 0 or sector == track.owner:
                if not segment_kept(result, region, (wire, phi)):
                    reason = "not kept at home"
            else:
                facing = SH.LOWER if sector == (track.owner + 1) % RING_SECTORS else SH.UPPER
                if not segment_in_band(build, result, region, (wire, phi), facing):
                    reason = "not in the neighbour's band"
            if reason:
                break
        if reason:
            figure.reasons[reason] += 1
            continue
        figure.eligible += 1
        owner_matches = reported[track.owner].get(number, [])
        if any(global_segments(build, track.owner, m) == ring for m in owner_matches):
            figure.reported += 1
        else:
            figure.missed.append((number, track.owner, track.edge, ring))
    return figure
