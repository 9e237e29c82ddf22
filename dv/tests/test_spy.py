"""Spy buffer captures on request and on a selected frame summary bit."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import regs as MR
from fsymodel import spy as MS

import fsy_regs as RG
import spy_access as SA
import track_stimulus as TS
from frame_runs import RunTest, statuses_by_frame
from table_loader import TableLoader, bank_schedule

BUILDS = ["large", "small"]

SLVERR = 2
SPY_HITS_LANES = range(P.LANES)


def same_capture(one, other):
    plain = [{key: ({k: np.asarray(v).tolist() for k, v in value.items()} if isinstance(value, dict)
                    else value) for key, value in capture.items()} for capture in (one, other)]
    return plain[0] == plain[1]


class SpyTest(RunTest):
    """Frames of region tracks and noise; captures checked word by word against the model."""

    def frames(self, count, overflow=False):
        counts = (10, 9, 12) if overflow else (3, 2, 4)
        frames = []
        for _ in range(count):
            hits = TS.region_tracks(self.rng, self.build, counts, inefficiency=0.05)
            frames.append(hits | (self.rng.random(hits.shape) < 0.003))
        return frames

    async def read_capture(self):
        """Every word of the frozen capture, by the model's addresses."""
        capture = {"frame": await self.spy.frame(), "status": await self.spy.status_beats(),
                   "hits": await self.spy.hit_beats(SPY_HITS_LANES),
                   "segments": {s: await self.spy.segments(s) for s in range(P.SUPERLAYERS)},
                   "regions": {r: await self.spy.region_list(r) for r in range(P.REGIONS)}}
        return capture

    def compare_full(self, capture, expected):
        """Compare a full capture with the model's capture of the same frame."""
        self.compare_capture(capture, expected)
        for released, status, result in expected.frames:
            if released.frame != capture["frame"]:
                continue
            want = MS.capture(released, status, result)
            for lane in SPY_HITS_LANES:
                rows = [row for row, (got, model) in
                        enumerate(zip(capture["hits"][lane], want.hit_beats[lane])) if got != model]
                if rows:
                    self.problems.append(f"frame {released.frame:#x} lane {lane}: spy hit rows {rows} "
                                         f"differ from the model")
            return
        self.problems.append(f"frozen frame {capture['frame']:#x} is not a released frame")

    async def nothing_frozen_reads_zero(self):
        """Spy window words read zero while nothing is frozen."""
        macro = SA.macros()
        addresses = [macro("FSY_SPY_STATUS_WORD", k) for k in range(4)]
        addresses += [macro("FSY_SPY_HIT_WORD", row, lane, half)
                      for row in (0, self.build.hit_beats - 1) for lane in (0, 5) for half in (0, 1)]
        addresses += [macro("FSY_SPY_SEGMENT_WORD", s, j) for s in (0, 5) for j in range(2)]
        addresses += [macro("FSY_SPY_LIST_WORD", r, e, 0) for r in range(P.REGIONS) for e in (0, 7)]
        values = {a: await self.bus.read_ok(a) for a in addresses}
        nonzero = {hex(a): hex(v) for a, v in values.items() if v}
        assert not nonzero, f"spy words read non-zero with nothing frozen: {nonzero}"


@pyuvm.test()
class test_spy_request(SpyTest):
    """Captures frozen by SPY_REQUEST, with frames at full rate from reset on.

    The spy is armed in the first cycles after reset, before the initializer is done, while
    frames stream at one per 32 cycles. Once STATUS.INIT_DONE is set, every spy word reads
    zero, and a request freezes the next released frame: SPY_FRAME, STATUS, the interrupt and
    every captured word (raw hits, segment bitmaps, region lists, status beats) are checked
    against the model. Later frames leave the capture alone. A second request captures a frame
    with a hot mask in use and a CRC error on lane 4: the hits are those before the mask and
    zero on lane 4. Writes to the spy window get SLVERR.
    """

    SEED = 31
    STREAM = 90

    async def body(self):
        self.start_run()
        regs = self.bus.load_regs()
        cfg = P.default_config()
        await self.spy.arm()
        await self.bus.write_ok(regs.IRQ_ENABLE, SA.IRQ_SPY_FROZEN)
        _, last = self.run.send(self.frames(self.STREAM), period=32)
        await self.wait_init()
        status = await self.spy.status()
        self.logger.info(f"initializer done in cycle {self.bench.cycle}, STATUS {status:#x}")
        assert status & SA.STATUS_SPY_ARMED and not status & SA.STATUS_SPY_FROZEN, f"STATUS {status:#x}"
        assert not int(self.bench.dut.irq_o.value), "irq_o high before any freeze"
        await self.nothing_frozen_reads_zero()

        # Request during the stream, well clear of any release
        phase = (self.bench.cycle - last) % 32
        await self.bench.wait_cycles((10 - phase) % 32 or 32)
        await self.spy.request()
        requested = self.bench.cycle
        await self.spy.wait_frozen()
        status = await self.spy.status()
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        self.logger.info(f"request answered in cycle {requested}, STATUS {status:#x}, "
                         f"IRQ_STATUS {irq:#x}, irq_o {int(self.bench.dut.irq_o.value)}")
        assert not status & SA.STATUS_SPY_ARMED, f"STATUS {status:#x}: still armed after the freeze"
        assert irq & SA.IRQ_SPY_FROZEN and int(self.bench.dut.irq_o.value) == 1
        first = await self.read_capture()
        await self.bench.wait_until(last + 1)
        again = await self.read_capture()
        assert same_capture(again, first), "the frozen capture changed while later frames passed"
        for address in (SA.macros()("FSY_SPY_HIT_WORD", 0, 0, 0), SA.macros()("FSY_SPY_STATUS_WORD", 0)):
            response = await self.bus.write(address, 0x1234)
            assert response == SLVERR, f"a write to spy word {address:#x} got response {response}"
        await self.drain()

        # Second capture with a hot mask and a CRC error on lane 4
        hot = np.zeros((P.SUPERLAYERS, P.LAYERS, self.build.wires), dtype=bool)
        hot[1, :, 32:64] = True
        hot[2, 3, :] = True
        loader = TableLoader(self)
        await loader.load_masks(1, hot=hot)
        swap = await loader.swap(RG.MASK_SWAP)
        await self.spy.arm()
        await self.spy.request()
        numbers, _ = self.run.send(self.frames(3), edit=lambda plan: plan.frames[0][4].bad_crc())
        await self.spy.wait_frozen()
        second = await self.read_capture()
        assert second["frame"] == numbers[0], f"SPY_FRAME {second['frame']:#x}, want {numbers[0]:#x}"
        await self.drain()

        masked = F.Tables(self.build, hot=hot)
        schedule = bank_schedule([(0, cfg, F.Tables(self.build), 0, 0), (swap, cfg, masked, 0, 1)])
        expected, _ = self.check_stream(schedule, frames=self.STREAM + 3)
        by_frame = statuses_by_frame(expected)
        self.logger.info(f"first capture frame {first['frame']:#x} (released after cycle {requested}), "
                         f"second {second['frame']:#x} with lane codes "
                         f"{by_frame[second['frame']][0].lane_code}")
        released_after = [r.frame for r, _, _ in expected.frames if r.release > requested]
        assert first["frame"] == released_after[0], \
            f"SPY_FRAME {first['frame']:#x}, the first frame released after the request is {released_after[0]:#x}"
        self.compare_full(first, expected)
        self.compare_full(second, expected)
        assert not any(second["hits"][4]), "lane 4 hits were not zero-filled"
        self.assert_no_problems()


@pyuvm.test()
class test_spy_trigger(SpyTest):
    """Captures frozen by the first frame whose summary has a SPY_TRIGGER bit set.

    With SPY_TRIGGER on the lane error bit, clean frames pass and the frame with a CRC error
    on lane 2 is frozen. Re-armed with SPY_TRIGGER on the region overflow bit, a frame with a
    lane error and the next one with lane_seq do not freeze it, and the first frame with a
    region overflow does. Each capture is checked word by word against the model.
    """

    SEED = 32

    async def body(self):
        self.start_run()
        regs = self.bus.load_regs()
        cfg = P.default_config()
        await self.wait_init()

        # Lane error trigger
        await self.bus.write_ok(regs.SPY_TRIGGER, 1 << 0)
        await self.spy.arm()
        numbers_a = await self.run.send_and_wait(self.frames(6), tail=8,
                                                 edit=lambda plan: plan.frames[3][2].bad_crc())
        await self.spy.wait_frozen()
        first = await self.read_capture()

        # Region overflow trigger
        await self.bus.write_ok(regs.SPY_TRIGGER, 1 << 4)
        await self.spy.arm()
        frames = self.frames(3) + self.frames(2, overflow=True)
        numbers_b = await self.run.send_and_wait(frames, tail=8,
                                                 edit=lambda plan: plan.frames[0][5].bad_crc())
        await self.spy.wait_frozen()
        second = await self.read_capture()
        await self.drain()

        expected, _ = self.check_stream(cfg, frames=11)
        summaries = {released.frame: MR.frame_summary(released, result)
                     for released, _, result in expected.frames}
        self.logger.info(f"summaries of the first run {[hex(summaries[n]) for n in numbers_a]}, "
                         f"frozen {first['frame']:#x}")
        self.logger.info(f"summaries of the second run {[hex(summaries[n]) for n in numbers_b]}, "
                         f"frozen {second['frame']:#x}")
        want_a = next(n for n in numbers_a if summaries[n] & 1)
        want_b = next(n for n in numbers_b if summaries[n] & 1 << 4)
        assert want_a == numbers_a[3] and want_b == numbers_b[3], "the stimulus misses its trigger frames"
        assert any(summaries[n] for n in numbers_b[:3]), "no other summary bit ahead of the overflow"
        assert first["frame"] == want_a, f"SPY_FRAME {first['frame']:#x}, want {want_a:#x}"
        assert second["frame"] == want_b, f"SPY_FRAME {second['frame']:#x}, want {want_b:#x}"
        assert R.LANE_CRC == R.Status.unpack(*first["status"]).lane_code[2]
        self.compare_full(first, expected)
        self.compare_full(second, expected)
        self.assert_no_problems()
