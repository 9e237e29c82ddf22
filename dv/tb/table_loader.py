"""Road, coefficient and mask loads through the AXI-Lite table windows, and table upsets."""

import numpy as np
from cocotb.triggers import Timer

from fsymodel import calo as CA
from fsymodel import drift as DR
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import tables as TB

import fsy_regs as RG
import hierarchy as HY
import spy_access as SA
import track_stimulus as TS


def rows_read(frames_hits, tables, cfg):
    """Road rows (position, slope bin) that the frames' kept inner segments read."""
    rows = set()
    for hits in frames_hits:
        result = F.run_frame(hits, tables, cfg, tracking=False)
        for segment in result.region_lists[0]:
            rows.add((segment.position, segment.lo_axial >> 1))
    return rows


def subset_tables(build, roads, coefs, rows, extra_rows=()):
    """Model tables holding only the given road rows and the classes they name."""
    loaded_roads = np.zeros_like(roads)
    classes = set()
    for position, slope_bin in set(rows) | set(extra_rows):
        loaded_roads[position, slope_bin] = roads[position, slope_bin]
        for word in roads[position, slope_bin]:
            entry = F.decode_road(word)
            if entry["valid"]:
                classes.add(entry["class_id"])
    loaded_coefs = np.zeros_like(coefs)
    for class_id in classes:
        loaded_coefs[class_id] = coefs[class_id]
    return F.Tables(build, roads=loaded_roads, coefs=loaded_coefs)


class TableLoader:
    """Writes table words into a bank and swaps banks."""

    def __init__(self, test):
        self.test = test
        self.bus = test.bus
        self.regs = test.bus.load_regs()
        self.macro = SA.macros()
        self.writes = 0

    def road_address(self, bank, position, slope_bin, entry):
        return self.macro("FSY_ROAD_WORD", bank, position, slope_bin, entry)

    def coef_address(self, bank, class_id, word):
        return self.macro("FSY_COEF_WORD", bank, class_id, word)

    def mask_address(self, bank, kind, superlayer, layer, word):
        return self.macro("FSY_MASK_WORD", bank, kind, superlayer, layer, word)

    def polar_address(self, bank, index):
        """Window address of refinement table word `index` (32 polar bin + azimuth bin)."""
        return self.macro("FSY_POLAR_WORD", bank, index // PL.BINS, index % PL.BINS)

    def polar_bin_address(self, bank, word):
        return self.macro("FSY_POLAR_BIN_WORD", bank, word)

    async def write(self, address, value):
        await self.bus.write_ok(address, int(value))
        self.writes += 1

    async def load_tables(self, bank, tables, previous=None):
        """Write every road row and class of `tables` that differs from `previous`.

        The initializer leaves zero words, so without `previous` only non-zero words are written.
        """
        old_roads = previous.roads if previous is not None else np.zeros_like(tables.roads)
        old_coefs = previous.coefs if previous is not None else np.zeros_like(tables.coefs)
        for position, slope_bin, entry in zip(*np.nonzero(tables.roads != old_roads)):
            await self.write(self.road_address(bank, position, slope_bin, entry),
                             tables.roads[position, slope_bin, entry])
        new_words = TB.coef_words(tables.coefs)
        old_words = TB.coef_words(old_coefs)
        for class_id, word in zip(*np.nonzero(new_words != old_words)):
            await self.write(self.coef_address(bank, class_id, word), new_words[class_id, word])

    async def load_polar(self, bank, words=None, bins=None, previous=None):
        """Write a bank's refinement table words and its two bin words.

        words holds the 1,024 table words and bins a polar.Bins. Only the words that differ from
        `previous` (the words the bank holds, zero after the initializer) are written.
        """
        if bins is not None:
            for word, value in enumerate(bins.words()):
                await self.write(self.polar_bin_address(bank, word), value)
        if words is not None:
            words = np.asarray(words, dtype=np.uint32)
            old = PL.empty_table() if previous is None else np.asarray(previous, dtype=np.uint32)
            for index in np.flatnonzero(words != old):
                await self.write(self.polar_address(bank, int(index)), words[index])

    async def read_polar(self, bank, indexes=range(PL.WORDS)):
        """Read back a bank's bin word and the given table words; return (Bins, {index: word})."""
        values = [await self.bus.read_ok(self.polar_bin_address(bank, word))
                  for word in range(2)]
        words = {index: await self.bus.read_ok(self.polar_address(bank, index))
                 for index in indexes}
        return PL.Bins.from_words(*values), words

    def predict_address(self, bank, entry, word):
        """Window address of a prediction table word, checked against the header's macro."""
        address = CA.predict_address(bank, entry, word)
        if "FSY_PREDICT_WORD" in self.macro.macros:
            assert self.macro("FSY_PREDICT_WORD", bank, entry, word) == address, \
                f"FSY_PREDICT_WORD({bank}, {entry}, {word}) differs from {address:#x}"
        return address

    async def load_predict(self, bank, table, previous=None):
        """Write a bank's prediction entries (32 calo.Prediction).

        Only the words that differ from `previous` (the bank's entries, zero after reset) are
        written.
        """
        old = previous or CA.empty_table()
        for entry, (new, before) in enumerate(zip(table, old)):
            for word, (value, was) in enumerate(zip(new.words(), before.words())):
                if value != was:
                    await self.write(self.predict_address(bank, entry, word), value)

    async def read_predict(self, bank, entries=range(CA.ENTRIES)):
        """Read back a bank's prediction entries; return {entry: calo.Prediction}."""
        table = {}
        for entry in entries:
            words = [await self.bus.read_ok(self.predict_address(bank, entry, word))
                     for word in range(CA.ENTRY_WORDS)]
            table[entry] = CA.Prediction.from_words(*words)
        return table

    async def load_masks(self, bank, dead=None, hot=None):
        """Write the dead and hot mask words of every layer that has a set bit."""
        words = self.test.build.wires // 32
        for kind, plane in ((0, dead), (1, hot)):
            if plane is None:
                continue
            for superlayer in range(P.SUPERLAYERS):
                for layer in range(P.LAYERS):
                    values = TS.mask_words(plane, superlayer, layer, words)
                    for word, value in enumerate(values):
                        if value:
                            await self.write(self.mask_address(bank, kind, superlayer, layer, word),
                                             value)

    async def load_drift(self, bank, nominal=None, distance=None):
        """Write the nominal crossings and the distance table of a mask bank."""
        if nominal is not None:
            for pattern, row in enumerate(nominal):
                await self.write(self.macro("FSY_NOMINAL_WORD", bank, pattern), DR.pack_nominal(row))
        if distance is not None:
            for word in range(self.macro.value("FSY_DISTANCE_WORDS")):
                await self.write(self.macro("FSY_DISTANCE_WORD", bank, word),
                                 DR.pack_distance(distance, word))

    async def read_drift(self, bank):
        """Read back the nominal crossings and the distance table of a mask bank."""
        nominal = []
        for pattern in range(self.test.build.slopes):
            word = await self.bus.read_ok(self.macro("FSY_NOMINAL_WORD", bank, pattern))
            nominal.append(DR.unpack_nominal(word))
        distance = []
        for word in range(self.macro.value("FSY_DISTANCE_WORDS")):
            value = await self.bus.read_ok(self.macro("FSY_DISTANCE_WORD", bank, word))
            distance += DR.unpack_distance(value)
        return nominal, distance

    async def swap(self, command, ctrl=0):
        """Write a swap command; return the cycle after its response."""
        await self.bus.write_ok(self.regs.CTRL, ctrl | command)
        return self.test.bench.cycle

    async def wait_swap_done(self, pending_bit, limit=1000):
        bench = self.test.bench
        start = bench.cycle
        while await self.bus.read_ok(self.regs.STATUS) & pending_bit:
            assert bench.cycle - start < limit, "the swap stayed pending"
            await bench.wait_cycles(16)


def bank_schedule(changes):
    """A model cfg function from [(cycle, cfg, tables, table bank, mask bank)] in cycle order.

    A frame whose window closes at or after a change's cycle uses that change.
    """
    changes = sorted(changes, key=lambda change: change[0])

    def lookup(close):
        chosen = changes[0]
        for change in changes:
            if close >= change[0]:
                chosen = change
        return chosen[1:]
    return lookup


# Upsets in the table stores

class Upsets:
    """Flips bits of road, coefficient and refinement table codewords and undoes them."""

    def __init__(self, test):
        self.dut = test.dut if hasattr(test, "dut") else test.bench.dut
        self.build = test.build.name
        self.flipped = []

    def road(self, bank, position, slope_bin, entry):
        return "road", entry, HY.road_row(self.build, bank, position, slope_bin)

    def coef(self, bank, class_id, word):
        return "coef", word, HY.coef_row(bank, class_id)

    def polar(self, bank, index):
        """Refinement table word `index` (32 polar bin + azimuth bin) of a bank."""
        return "polar", 0, HY.polar_row(bank, index // PL.BINS, index % PL.BINS)

    def read(self, location):
        return HY.stored_word(self.dut, *location)

    def flip(self, location, bits):
        """Flip bits of one word; call settle() before the same word is touched again."""
        HY.flip_bits(self.dut, *location, bits)
        self.flipped.append((location, tuple(bits)))

    def undo(self):
        for location, bits in reversed(self.flipped):
            HY.flip_bits(self.dut, *location, bits)
        self.flipped = []

    @staticmethod
    async def settle():
        """Let the deposits of this time step take effect."""
        await Timer(1, unit="ps")
