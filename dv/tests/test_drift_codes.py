"""Refined track codes against the generator's truth."""

import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import tables as TB

import code_truth as CT
import fsy_regs as RG
from flows import set_drift
from frame_runs import RunTest
from table_loader import TableLoader, bank_schedule, rows_read, subset_tables

BUILDS = ["large", "small"]


def code_figures(found):
    return ", ".join(f"{name} {value:.2f}" for name, value in zip(CT.CODE_NAMES, found.rms()))


@pyuvm.test()
class test_drift_codes(RunTest):
    """1,002 generated tracks, one per frame with a drift time on every hit, sent with REFINE_EN
    clear and then set.

    The coefficient tables come from 20,000 other tracks of the generator. Every record is checked
    bit-exact, and the test prints the RMS of each received code against the generator's true
    code. It fails unless the refined RMS is below the unrefined one for all three codes.
    """

    SEED = 57
    TRACKS = 1002
    SAMPLES = 20000
    PAUSE = 200
    WATCHDOG = 400_000

    async def body(self):
        self.start_run()
        self.logger.info(f"fitting tables to {self.SAMPLES} generated tracks")
        roads, coefs, _ = TB.generate(self.build, self.SAMPLES, self.SEED)
        plain = F.Tables(self.build)
        timed = CT.single_track_frames(self.build, self.SEED + 1, self.TRACKS, plain.distance)
        hits = [frame.hits for frame in timed]
        lists = [frame.entries for frame in timed]
        off = dict(P.default_config(), track_on=True, refine_on=False)
        on = dict(off, refine_on=True)
        tables = subset_tables(self.build, roads, coefs, rows_read(hits, plain, off))

        # Load bank 1 and swap it in with tracking on
        loader = TableLoader(self)
        await self.wait_init()
        await loader.load_tables(1, tables)
        swap = await loader.swap(RG.TABLE_SWAP, RG.TRACK_EN)
        await set_drift(self, time_en=True, refine_en=False)
        changes = [(0, off, tables, 1, 0)]
        self.logger.info(f"{loader.writes} table words in bank 1, swap at cycle {swap}")

        # Send the tracks with refinement off, then on
        numbers_off, last = self.run.send(hits, entries=lists)
        await self.bench.wait_until(last + self.PAUSE)
        written = await set_drift(self, time_en=True, refine_en=True)
        changes.append((written + 1, on, tables, 1, 0))
        self.logger.info(f"{self.TRACKS} frames sent with REFINE_EN clear, set at cycle {written}")
        numbers_on, last = self.run.send(hits, entries=lists)
        await self.bench.wait_until(last + self.PAUSE)
        await self.drain()

        # Check every record, then compare the codes with the truth
        expected, packets, on_time = self.run.check(bank_schedule(changes), tables, time_en=True)
        assert on_time == 2 * self.TRACKS, f"{on_time} of {2 * self.TRACKS} frames left at the latency"
        beats = CT.track_beats(packets)
        by_number = {frame[0].frame: frame for frame in expected.frames}
        unrefined = CT.code_errors([by_number[n] for n in numbers_off], timed, beats, tables)
        refined = CT.code_errors([by_number[n] for n in numbers_on], timed, beats, tables)
        self.logger.info(f"refinement off: {unrefined.records} records, {len(unrefined.errors)} "
                         f"tracks found; RMS in MeV and 0.01 degree {code_figures(unrefined)}")
        self.logger.info(f"refinement on: {refined.records} records, {len(refined.errors)} "
                         f"tracks found; RMS in MeV and 0.01 degree {code_figures(refined)}")
        ratios = refined.rms() / unrefined.rms()
        self.logger.info("refined over unrefined RMS: " + ", ".join(
            f"{name} {ratio:.3f}" for name, ratio in zip(CT.CODE_NAMES, ratios)))

        assert len(refined.errors) == len(unrefined.errors) >= 0.9 * self.TRACKS, \
            "too few tracks found"
        worse = [name for name, ratio in zip(CT.CODE_NAMES, ratios) if not ratio < 1]
        assert not worse, f"refinement does not lower the RMS of the {', '.join(worse)} code"
