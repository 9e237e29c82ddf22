"""Register header macros, spy buffer control and spy window reads."""

import numpy as np

from fsymodel import params as P

import fsy_regs as RG
import track_stimulus as TS

STATUS_SPY_ARMED = 1 << 5
STATUS_SPY_FROZEN = 1 << 6
IRQ_SPY_FROZEN = 1 << 7
IRQ_OVERFLOW = 1 << 3


class HeaderMacros:
    """Function-like macros of the register header, continuation lines included."""

    def __init__(self, header=None):
        self.header = header or RG.RegisterHeader()
        text = self.header.path.read_text().replace("\\\n", " ")
        raw = {name: str(value) for name, value in self.header.values.items()}
        self.macros = {}
        for line in text.splitlines():
            match = RG.DEFINE.match(line)
            if not match or match.group(3) is None:
                continue
            body = RG.NUMBER_SUFFIX.sub(r"\1", RG.CAST.sub("", match.group(4)))
            args = [a.strip() for a in match.group(3).split(",") if a.strip()]
            self.macros[match.group(1)] = self.header._function(args, body, raw)

    def __call__(self, name, *args):
        if name not in self.macros:
            raise KeyError(f"the register header has no macro {name}")
        return self.macros[name](*args)

    def value(self, name):
        return self.header.values[name]


_MACROS = None


def macros():
    global _MACROS
    if _MACROS is None:
        _MACROS = HeaderMacros()
    return _MACROS


class Spy:
    """Arms, requests and reads the spy buffer through the register bus."""

    def __init__(self, test):
        self.test = test
        self.bus = test.bus
        self.regs = test.bus.load_regs()
        self.macro = macros()
        self.build = test.build

    async def status(self):
        return await self.bus.read_ok(self.regs.STATUS)

    async def arm(self, ctrl=0):
        """Arm the spy buffer; `ctrl` keeps CTRL.TRACK_EN as the test wants it."""
        await self.bus.write_ok(self.regs.CTRL, ctrl | RG.SPY_ARM)

    async def request(self, ctrl=0):
        await self.bus.write_ok(self.regs.CTRL, ctrl | RG.SPY_REQUEST)

    async def wait_frozen(self, limit=2000, poll=8):
        """Poll STATUS until SPY_FROZEN; return the cycles waited."""
        bench = self.test.bench
        start = bench.cycle
        while True:
            if await self.status() & STATUS_SPY_FROZEN:
                return bench.cycle - start
            assert bench.cycle - start < limit, f"the spy buffer did not freeze in {limit} cycles"
            await bench.wait_cycles(poll)

    async def frame(self):
        return await self.bus.read_ok(self.regs.SPY_FRAME)

    async def segments(self, superlayer):
        """One superlayer's segment bitmap as a bool array over the cells."""
        words = self.build.wires // 32
        values = [await self.bus.read_ok(self.macro("FSY_SPY_SEGMENT_WORD", superlayer, j))
                  for j in range(words)]
        return TS.words_bitmap(values, self.build.wires)

    async def region_list(self, region):
        """The eight list entries of one region as field dicts."""
        entries = []
        for entry in range(P.SEG_CAP):
            low = await self.bus.read_ok(self.macro("FSY_SPY_LIST_WORD", region, entry, 0))
            high = await self.bus.read_ok(self.macro("FSY_SPY_LIST_WORD", region, entry, 1))
            assert high >> 5 == 0, f"region {region} entry {entry} half 1 {high:#x} has bits above 36"
            entries.append(TS.unpack_region_segment(low, high))
        return entries

    async def status_beats(self):
        words = [await self.bus.read_ok(self.macro("FSY_SPY_STATUS_WORD", k)) for k in range(4)]
        return words[0] | words[1] << 32, words[2] | words[3] << 32

    async def entries(self, lanes=range(P.LANES)):
        """Captured entry lists, entries[lane] as 24 entry words."""
        captured = {}
        for lane in lanes:
            words = [await self.bus.read_ok(self.macro("FSY_SPY_ENTRY_WORD", lane, j))
                     for j in range(self.macro.value("FSY_SPY_ENTRY_WORDS"))]
            captured[lane] = [half for word in words for half in (word & 0xFFFF, word >> 16)]
        return captured

    async def hit_beats(self, lanes=range(P.LANES)):
        """Captured hit beats, hits[lane][row]."""
        hits = {}
        for lane in lanes:
            beats = []
            for row in range(self.build.hit_beats):
                low = await self.bus.read_ok(self.macro("FSY_SPY_HIT_WORD", row, lane, 0))
                high = await self.bus.read_ok(self.macro("FSY_SPY_HIT_WORD", row, lane, 1))
                beats.append(low | high << 32)
            hits[lane] = beats
        return hits


def check_region_list(got, kept, region, label=""):
    """Compare a spy region list with the model's kept segments; return mismatch texts."""
    problems = []
    for entry in range(P.SEG_CAP):
        if entry < len(kept):
            want = TS.region_segment_fields(kept[entry])
            if got[entry] != want:
                problems.append(f"{label}region {region} entry {entry}: spy {got[entry]}, "
                                f"model {want}")
        elif got[entry]["valid"]:
            problems.append(f"{label}region {region} entry {entry}: spy holds {got[entry]}, "
                            f"the model keeps {len(kept)}")
    return problems


def bitmap_difference(got, want):
    got = np.asarray(got, dtype=bool)
    want = np.asarray(want, dtype=bool)
    return np.flatnonzero(got != want).tolist()
