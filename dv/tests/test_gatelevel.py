"""Gate-level run of the synthesized netlist from an unknown start."""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import tables as TB
from fsymodel import tracks as T

import fsy_regs as RG
import track_stimulus as TS
from frame_runs import RunTest
from fsy_env import FsyTest
from table_loader import TableLoader, rows_read, subset_tables

BUILDS = ["small"]
GATE_LEVEL = True

CONTROL_OUTPUTS = ("m_axis_tvalid_o", "m_axis_tlast_o", "m_axis_tuser_o", "s_axil_awready_o",
                   "s_axil_wready_o", "s_axil_bvalid_o", "s_axil_arready_o", "s_axil_rvalid_o",
                   "irq_o", "share_lower_valid_o", "share_upper_valid_o")
SETTLE_CYCLES = 64
RESET_LEAD_NS = 10
DRAIN_IDLE = 200
WINDOW_SETTLE = 16
# Refinement bins that cover every code, and the range of the table words the tracks read
POLAR_BINS = PL.Bins(PL.CODE_MIN, PL.CODE_MIN, 11, 11)
POLAR_VALUE = 600
POLAR_SLOPE = 1500


def unknown_outputs(dut):
    """The control outputs that hold an X or Z bit."""
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


class UnknownWatch:
    """Records every cycle in which a control output is X or Z, from time 0 on."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.seen = {}

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            for name in unknown_outputs(self.dut):
                self.seen.setdefault(name, []).append(self.cycle)


@pyuvm.test()
class test_reset_from_unknown(FsyTest):
    """Every control output is known once reset has been released.

    This test must come first in the module, because only the simulator's start is unknown:
    every register of the netlist, the RAM models included, starts from X. Outputs that are
    unknown while rst_ni is low are printed, and any that is unknown in the cycles after the
    release fails the test.
    """

    async def run_phase(self):
        self.raise_objection()
        dut = self.env.bench.dut
        watch = UnknownWatch(dut)
        self.logger.info(f"unknown at time 0: {', '.join(unknown_outputs(dut)) or 'none'}")

        # Assert reset with the clock stopped, so the bus monitors never sample an unknown ready
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(RESET_LEAD_NS, unit="ns")
        self.logger.info(f"unknown {RESET_LEAD_NS} ns into reset, before the first clock: "
                         f"{', '.join(unknown_outputs(dut)) or 'none'}")
        cocotb.start_soon(watch.run())

        # Hold reset through the bench, whose in-reset checks read these outputs too
        self.env.start()
        bench = self.env.bench
        out = await bench.reset()
        await bench.wait_cycles(SETTLE_CYCLES)
        in_reset = {name: [c for c in cycles if c < out] for name, cycles in watch.seen.items()}
        in_reset = {name: cycles for name, cycles in in_reset.items() if cycles}
        after = {name: [c for c in cycles if c >= out] for name, cycles in watch.seen.items()}
        after = {name: cycles for name, cycles in after.items() if cycles}
        for name, cycles in in_reset.items():
            self.logger.info(f"{name} unknown in reset, cycles {cycles[0]} to {cycles[-1]}")
        self.logger.info(f"reset released for cycle {out}, watched {SETTLE_CYCLES} cycles more")
        for name, cycles in after.items():
            self.logger.error(f"{name} unknown after reset in {len(cycles)} cycles, "
                              f"first {cycles[0]}")
        assert not after, f"control outputs unknown after reset: {', '.join(sorted(after))}"
        assert not bench.errors, f"{len(bench.errors)} bench errors, first: {bench.errors[0]}"
        self.drop_objection()


@pyuvm.test()
class test_tracks_gate_level(RunTest):
    """Frames of generated tracks, every record bit-exact with the model at the latency.

    Roads and coefficients come from the model's own generator. The rows that the frames and
    their unions read are written into bank 1, with a random refinement word in every bin that
    their tracks read, and swapped in with tracking and the polar-angle refinement on. Four
    frames follow at one per 32 cycles with two-frame mode off, then WINDOW_CTRL turns the mode
    on and a pair of frames follows, each of which must form a union with the frame before it.
    Every frame packet ends with its trailer, and the refinement must change some polar code.
    """

    SEED = 31
    FRAMES = 4
    PAIR = 2
    TRACKS_PER_FRAME = 2
    ROAD_SAMPLES = 600

    def frames(self):
        roads, coefs, _ = TB.generate(self.build, self.ROAD_SAMPLES, self.SEED)
        rng = np.random.default_rng(self.SEED)
        noise = np.random.default_rng(self.SEED + 1)
        frames_hits = []
        for _ in range(self.FRAMES + self.PAIR):
            hits = TS.empty_plane(self.build)
            for _ in range(self.TRACKS_PER_FRAME):
                T.region_track_hits(self.build, T.draw_region_track(rng, self.build), noise, 0.05,
                                    hits)
            frames_hits.append(T.add_noise(noise, hits, 0.001))
        return F.Tables(self.build, roads=roads, coefs=coefs), frames_hits

    def polar_words(self, tables, frames, cfg):
        """Random refinement words in the bins that the frames' fitted tracks read."""
        rng = np.random.default_rng(self.SEED + 2)
        words = PL.empty_table()
        for hits in frames:
            for track in F.run_frame(hits, tables, dict(cfg, polar_on=False)).tracks:
                index = PL.locate(track.polar, track.azimuth, POLAR_BINS).index
                words[index] = PL.pack_word(int(rng.integers(-POLAR_VALUE, POLAR_VALUE + 1)),
                                            int(rng.integers(-POLAR_SLOPE, POLAR_SLOPE + 1)))
        return words

    async def body(self):
        self.start_run()
        cfg = dict(P.default_config(), track_on=True, polar_on=True)
        window_cfg = dict(cfg, window_ctrl=RG.window_ctrl())
        full, frames = self.frames()
        single, pair = frames[:self.FRAMES], frames[self.FRAMES:]
        unions = [pair[0] | single[-1], pair[1] | pair[0]]
        tables = subset_tables(self.build, full.roads, full.coefs,
                               rows_read(frames + unions, full, cfg))
        tables.polar = self.polar_words(tables, frames + unions, cfg)
        tables.polar_bins = POLAR_BINS

        # Load bank 1 and swap it in with the refinement on
        loader = TableLoader(self)
        waited = await self.wait_init()
        await loader.load_tables(1, tables)
        await loader.load_polar(1, tables.polar, POLAR_BINS)
        await self.bus.write_ok(RG.POLAR_CTRL, RG.POLAR_EN)
        await loader.swap(RG.TABLE_SWAP, RG.TRACK_EN)
        self.logger.info(f"initializer done after {waited} cycles, {loader.writes} table words "
                         f"written, swap at cycle {self.bench.cycle}")

        # Send the frames with two-frame mode off
        _, last = self.run.send(single)
        await self.bench.wait_until(last + WINDOW_SETTLE)
        self.logger.info(f"{self.FRAMES} frames sent, last beat in cycle {last}")

        # Turn two-frame mode on and send the pair
        # The write waits for the last frame to close rather than for the stream to drain, which
        # would cost the netlist run about 500 cycles.
        await self.bus.write_ok(RG.WINDOW_CTRL, window_cfg["window_ctrl"])
        written = self.bench.cycle
        self.logger.info(f"WINDOW_CTRL {window_cfg['window_ctrl']:#x} answered in cycle {written}")
        await self.bench.wait_cycles(WINDOW_SETTLE)
        self.run.send(pair)
        await self.drain(idle=DRAIN_IDLE)

        # Check every record, the pair's under the window snapshot
        expected, _ = self.check_stream(
            lambda close: (window_cfg if close > written else cfg, tables, 1, 0), tables,
            frames=self.FRAMES + self.PAIR)
        counts = [status.track_count for _, status, _ in expected.frames]
        formed = [int(status.union_formed) for _, status, _ in expected.frames]
        changed = sum(track.polar != fitted.polar for _, _, result in expected.frames
                      for track, fitted in zip(result.tracks, result.fitted_tracks))
        self.logger.info(f"{len(expected.frames)} frames, tracks per frame {counts}, "
                         f"unions {formed}, {changed} polar codes changed by the refinement")
        assert sum(counts) >= self.FRAMES, f"only {sum(counts)} tracks in {len(counts)} frames"
        assert changed, "the refinement changed no polar code"
        assert formed == [0] * self.FRAMES + [1] * self.PAIR, \
            f"union bits {formed}, only the pair must form unions"
