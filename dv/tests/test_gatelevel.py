"""Gate-level run of the synthesized netlist from an unknown start."""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from fsymodel import frame as F
from fsymodel import params as P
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
    their unions read are written into bank 1 and swapped in with tracking on. Four frames
    follow at one per 32 cycles with two-frame mode off, then WINDOW_CTRL turns the mode on
    and a pair of frames follows, each of which must form a union with the frame before it.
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

    async def body(self):
        self.start_run()
        cfg = dict(P.default_config(), track_on=True)
        window_cfg = dict(cfg, window_ctrl=RG.window_ctrl())
        full, frames = self.frames()
        single, pair = frames[:self.FRAMES], frames[self.FRAMES:]
        unions = [pair[0] | single[-1], pair[1] | pair[0]]
        tables = subset_tables(self.build, full.roads, full.coefs,
                               rows_read(frames + unions, full, cfg))

        # Load bank 1 and swap it in
        loader = TableLoader(self)
        waited = await self.wait_init()
        await loader.load_tables(1, tables)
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
        self.logger.info(f"{len(expected.frames)} frames, tracks per frame {counts}, "
                         f"unions {formed}")
        assert sum(counts) >= self.FRAMES, f"only {sum(counts)} tracks in {len(counts)} frames"
        assert formed == [0] * self.FRAMES + [1] * self.PAIR, \
            f"union bits {formed}, only the pair must form unions"
