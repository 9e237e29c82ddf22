"""Table banks, window words and bank swaps."""

import copy

import numpy as np

from . import calo as CA
from . import drift as DR
from . import frame as F
from . import params as P
from . import polar as PL
from . import regs as RG

SHIFT_BASE = 0x01000
NOMINAL_BASE = 0x01040
DISTANCE_BASE = 0x01080
DISTANCE_WORDS = 2
MASK_BASE = 0x04000
ROAD_BASE = 0x20000
MODE_BASE = 0x30000
COEF_BASE = 0x40000
POLAR_BASE = 0x60000
POLAR_BANK_STRIDE = 0x1000
POLAR_BINS_BASE = 0x62000
POLAR_BINS_STRIDE = 0x10
ROAD_WORD_MASK = 0x7FFFFFFF
COEF_WORD10_MASK = 0xFFFF
PAIRS = ("table", "mask")

# Register writes reach a frame whose window closes 8 or more cycles later
APPLY_LEAD = 8

# A register takes a write at most this many cycles before its response
RESPONSE_SPAN = 4


class AmbiguousTiming(Exception):
    """A write's response fell within the cycles where the rule is open."""


def applies(response_cycle, close_cycle):
    """True, False, or None when the specification leaves it open."""
    if close_cycle >= response_cycle + APPLY_LEAD:
        return True
    if close_cycle < response_cycle:
        return False
    return None


def header_sees(response_cycle, header_cycle):
    """Whether a header sampled in `header_cycle` sees a register write.

    True, False, or None when the header falls within the cycles in which
    the write may take effect.
    """
    if header_cycle > response_cycle:
        return True
    if header_cycle < response_cycle - RESPONSE_SPAN:
        return False
    return None


def writable(active, pending, bank):
    """A bank takes bus writes when it is shadow and no swap is pending."""
    return not pending and bank != active


def signed3(value):
    return value - 8 if value & 4 else value


def decode_window(address, build):
    """Return (pair, bank, store, index) of a table window word, or None."""
    if address & 3:
        return None
    if SHIFT_BASE <= address < SHIFT_BASE + 0x200:
        offset = address - SHIFT_BASE
        bank, part, k = offset >> 8, (offset & 0xFF) >> 6, (offset & 0x3F) >> 2
        if part < 2 and k < build.slopes:
            return ("mask", bank, ("shift", "nominal")[part], k)
        if part == 2 and k < DISTANCE_WORDS:
            return ("mask", bank, "distance", k)
        return None
    if MASK_BASE <= address < MASK_BASE + 0x8000:
        offset = address - MASK_BASE
        bank, kind = offset >> 14, offset >> 13 & 1
        index = (offset & 0x1FFF) >> 2
        sl, rest = divmod(index, 48)
        layer, j = divmod(rest, 8)
        if sl >= P.SUPERLAYERS or j >= build.wires // 32:
            return None
        return ("mask", bank, ("dead", "hot")[kind], (sl, layer, j))
    if ROAD_BASE <= address < ROAD_BASE + 0x10000:
        offset = address - ROAD_BASE
        bank, index = offset >> 15, (offset & 0x7FFF) >> 2
        position, slope_bin, entry = index >> 6, index >> 3 & 7, index & 7
        if position >= build.positions or slope_bin >= build.slope_bins:
            return None
        return ("table", bank, "road", (position, slope_bin, entry))
    if MODE_BASE <= address < MODE_BASE + 8:
        return ("table", (address - MODE_BASE) >> 2, "mode", 0)
    if COEF_BASE <= address < COEF_BASE + 0x20000:
        offset = address - COEF_BASE
        bank, class_id, j = offset >> 16, (offset & 0xFFFF) >> 6, \
            (offset & 0x3F) >> 2
        return ("table", bank, "coef", (class_id, j)) if j < P.COEF_WORDS \
            else None
    if POLAR_BASE <= address < POLAR_BASE + 2 * POLAR_BANK_STRIDE:
        offset = address - POLAR_BASE
        return ("table", offset // POLAR_BANK_STRIDE, "polar",
                (offset % POLAR_BANK_STRIDE) >> 2)
    if POLAR_BINS_BASE <= address < POLAR_BINS_BASE + 2 * POLAR_BINS_STRIDE:
        bank, j = divmod((address - POLAR_BINS_BASE) >> 2, POLAR_BINS_STRIDE >> 2)
        return ("table", bank, "polar_bins", j) if j < 2 else None
    predict = CA.decode_address(address)
    if predict is not None:
        bank, entry, j = predict
        return ("table", bank, "predict", (entry, j))
    return None


def shift_address(bank, k):
    return SHIFT_BASE + 0x100 * bank + 4 * k


def nominal_address(bank, k):
    return NOMINAL_BASE + 0x100 * bank + 4 * k


def distance_address(bank, j):
    return DISTANCE_BASE + 0x100 * bank + 4 * j


def mask_address(bank, kind, sl, layer, j):
    return MASK_BASE + 0x4000 * bank + 0x2000 * kind + 4 * (48 * sl + 8 * layer
                                                            + j)


def road_address(bank, position, slope_bin, entry):
    return ROAD_BASE + 0x8000 * bank + 4 * (64 * position + 8 * slope_bin
                                            + entry)


def mode_address(bank):
    return MODE_BASE + 4 * bank


def coef_address(bank, class_id, j):
    return COEF_BASE + 0x10000 * bank + 0x40 * class_id + 4 * j


def polar_address(bank, polar_bin, azimuth_bin):
    """Refinement table word {polar bin, azimuth bin} of a bank."""
    return POLAR_BASE + POLAR_BANK_STRIDE * bank + 4 * (PL.BINS * polar_bin
                                                        + azimuth_bin)


def predict_address(bank, entry, j):
    """Prediction table word j (0 offsets, 1 half-windows) of an entry."""
    return CA.predict_address(bank, entry, j)


def polar_bins_address(bank, j):
    """Bin word j (0 bases, 1 shifts) of a bank."""
    return POLAR_BINS_BASE + POLAR_BINS_STRIDE * bank + 4 * j


class TableBanks:
    """Both banks of every table, as bus words and as frame tables.

    Reset contents: the default shift table in both banks, clear masks, zero
    roads, coefficients, refinement tables and bin words, absolute window
    mode. Upsets are kept as error levels per stored word (road_errors,
    coef_errors, polar_errors) since bus reads return corrected data.
    polar_bins holds each bank's two bin words as written.
    """

    def __init__(self, build=P.LARGE):
        self.build = build
        plane = (P.SUPERLAYERS, P.LAYERS, build.wires)
        road_shape = (build.positions, build.slope_bins, P.ROAD_ENTRIES)
        self.shift = [build.default_shift_table().copy() for _ in range(2)]
        nominal, distance = DR.default_tables(build)
        self.nominal = [nominal.copy() for _ in range(2)]
        self.distance = [distance.copy() for _ in range(2)]
        self.dead = [np.zeros(plane, dtype=bool) for _ in range(2)]
        self.hot = [np.zeros(plane, dtype=bool) for _ in range(2)]
        self.roads = [np.zeros(road_shape, dtype=np.uint32) for _ in range(2)]
        self.modes = [F.ABSOLUTE, F.ABSOLUTE]
        self.coefs = [np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
                      for _ in range(2)]
        self.road_errors = [np.zeros(road_shape, dtype=np.int8)
                            for _ in range(2)]
        self.coef_errors = [np.zeros((P.CLASSES, P.COEF_WORDS), dtype=np.int8)
                            for _ in range(2)]
        self.polar = [PL.empty_table() for _ in range(2)]
        self.polar_bins = [[0, 0] for _ in range(2)]
        self.polar_errors = [np.zeros(PL.WORDS, dtype=np.int8)
                             for _ in range(2)]
        self.predict = [CA.empty_table() for _ in range(2)]

    def copy(self):
        return copy.deepcopy(self)

    def tables(self, table_bank, mask_bank):
        """Return the F.Tables a frame on these banks reads."""
        return F.Tables(self.build, shift=self.shift[mask_bank].copy(),
                        dead=self.dead[mask_bank].copy(),
                        hot=self.hot[mask_bank].copy(),
                        nominal=self.nominal[mask_bank].copy(),
                        distance=self.distance[mask_bank].copy(),
                        roads=self.roads[table_bank].copy(),
                        coefs=self.coefs[table_bank].copy(),
                        road_errors=self.road_errors[table_bank].copy(),
                        coef_errors=self.coef_errors[table_bank].copy(),
                        road_mode=self.modes[table_bank],
                        polar=self.polar[table_bank].copy(),
                        polar_bins=PL.Bins.from_words(
                            *self.polar_bins[table_bank]),
                        polar_errors=self.polar_errors[table_bank].copy(),
                        predict=list(self.predict[table_bank]))

    def store(self, address, data):
        """Write a window word with no bank check; False when unmapped."""
        where = decode_window(address, self.build)
        if where is None:
            return False
        _, bank, store, index = where
        if store == "shift":
            self.shift[bank][index] = [signed3(data >> (3 * l) & 7)
                                       for l in range(P.LAYERS)]
        elif store == "nominal":
            self.nominal[bank][index] = DR.unpack_nominal(data)
        elif store == "distance":
            self.distance[bank][8 * index: 8 * index + 8] = \
                DR.unpack_distance(data)
        elif store in ("dead", "hot"):
            sl, layer, j = index
            bits = [(data >> i) & 1 for i in range(32)]
            getattr(self, store)[bank][sl, layer, 32 * j: 32 * j + 32] = bits
        elif store == "road":
            self.roads[bank][index] = data & ROAD_WORD_MASK
            self.road_errors[bank][index] = 0
        elif store == "mode":
            self.modes[bank] = data & 1
        elif store == "polar":
            self.polar[bank][index] = data
            self.polar_errors[bank][index] = 0
        elif store == "polar_bins":
            self.polar_bins[bank][index] = data if index == 0 \
                else data & PL.BINS_WORD1_MASK
        elif store == "predict":
            entry, j = index
            words = list(self.predict[bank][entry].words())
            words[j] = data
            self.predict[bank][entry] = CA.Prediction.from_words(*words)
        else:
            class_id, j = index
            low, high = data & 0xFFFF, data >> 16 & 0xFFFF
            row = self.coefs[bank][class_id]
            row[2 * j] = np.int16(low - 0x10000 if low & 0x8000 else low)
            if 2 * j + 1 < P.COEFS:
                row[2 * j + 1] = np.int16(high - 0x10000 if high & 0x8000
                                          else high)
            self.coef_errors[bank][class_id, j] = 0
        return True

    def load(self, address):
        """Return the corrected word at a window address, None if unmapped."""
        where = decode_window(address, self.build)
        if where is None:
            return None
        _, bank, store, index = where
        if store == "shift":
            return P.pack_shift_pattern(self.shift[bank][index])
        if store == "nominal":
            return DR.pack_nominal(self.nominal[bank][index])
        if store == "distance":
            return DR.pack_distance(self.distance[bank], index)
        if store in ("dead", "hot"):
            sl, layer, j = index
            bits = getattr(self, store)[bank][sl, layer, 32 * j: 32 * j + 32]
            return int(sum(int(b) << i for i, b in enumerate(bits)))
        if store == "road":
            return int(self.roads[bank][index])
        if store == "mode":
            return self.modes[bank]
        if store == "polar":
            return int(self.polar[bank][index])
        if store == "polar_bins":
            return self.polar_bins[bank][index]
        if store == "predict":
            entry, j = index
            return self.predict[bank][entry].words()[j]
        class_id, j = index
        row = self.coefs[bank][class_id].astype(np.int32) & 0xFFFF
        high = int(row[2 * j + 1]) if 2 * j + 1 < P.COEFS else 0
        return int(row[2 * j]) | high << 16

    def bus_write(self, address, data, active, pending):
        """Bus write with the bank rule; active and pending are per pair."""
        where = decode_window(address, self.build)
        if where is None:
            return RG.SLVERR
        pair, bank = where[0], where[1]
        if not writable(active[pair], pending[pair], bank):
            return RG.SLVERR
        self.store(address, data)
        return RG.OKAY

    def bus_read(self, address):
        value = self.load(address)
        return (0, RG.SLVERR) if value is None else (value, RG.OKAY)

    def window_writes(self, bank, roads=None, coefs=None, shift=None,
                      nominal=None, distance=None, mode=None, polar=None,
                      polar_bins=None, predict=None):
        """Return [(address, word)] that load whole tables into a bank.

        polar holds the 1,024 refinement table words, polar_bins a
        polar.Bins and predict the 32 calo.Predictions.
        """
        writes = []
        if predict is not None:
            writes += CA.table_writes(bank, predict)
        if polar_bins is not None:
            writes += [(polar_bins_address(bank, j), word)
                       for j, word in enumerate(polar_bins.words())]
        if polar is not None:
            writes += [(POLAR_BASE + POLAR_BANK_STRIDE * bank + 4 * index,
                        int(word)) for index, word in enumerate(polar)]
        if mode is not None:
            writes.append((mode_address(bank), int(mode)))
        if shift is not None:
            writes += [(shift_address(bank, k), P.pack_shift_pattern(row))
                       for k, row in enumerate(shift)]
        if nominal is not None:
            writes += [(nominal_address(bank, k), DR.pack_nominal(row))
                       for k, row in enumerate(nominal)]
        if distance is not None:
            writes += [(distance_address(bank, j), DR.pack_distance(distance, j))
                       for j in range(DISTANCE_WORDS)]
        if roads is not None:
            for (position, slope_bin, entry), word in np.ndenumerate(roads):
                writes.append((road_address(bank, position, slope_bin, entry),
                               int(word)))
        if coefs is not None:
            values = coefs.astype(np.int32) & 0xFFFF
            for class_id in range(coefs.shape[0]):
                for j in range(P.COEF_WORDS):
                    high = values[class_id, 2 * j + 1] \
                        if 2 * j + 1 < P.COEFS else 0
                    writes.append((coef_address(bank, class_id, j),
                                   int(values[class_id, 2 * j] | high << 16)))
        return writes


class Schedule:
    """Register and table writes over time, as the frames see them.

    Call write(), swap() and swap_done() in the order the test makes them;
    each write returns the response the block must give. Pass the Schedule
    as the cfg of stream.run_lanes: it is called with each window's close
    cycle, in order, and returns (cfg, tables, table bank, mask bank) with
    every write whose response came 8 or more cycles before the close.
    A write whose response lies within the 8 cycles up to the close raises
    AmbiguousTiming, since the specification leaves that frame open.
    """

    def __init__(self, build=P.LARGE, banks=None, init_done=True):
        self.build = build
        self.init_done = init_done
        self.registers = RG.RegisterFile(build, tables=(
            banks or TableBanks(build)).copy())
        self.history = []
        self.frame_banks = (banks or TableBanks(build)).copy()
        self.frame_values = RG.register_reset(build)
        self.frame_active = {"table": 0, "mask": 0}
        self.swaps_waiting = []
        self.applied = 0

    def write(self, cycle, address, data, strobe=RG.FULL_STROBE):
        """Record a bus write whose response came in `cycle`."""
        before = dict(self.registers.pending)
        response = self.registers.write(address, data, strobe)
        if response == RG.OKAY:
            swaps = [pair for pair in PAIRS
                     if self.registers.pending[pair] and not before[pair]]
            self.history.append((cycle, address, data, swaps))
        return response

    def swap(self, cycle, pair):
        bit = RG.TABLE_SWAP if pair == "table" else RG.MASK_SWAP
        return self.write(cycle, RG.CTRL, self.registers.values["CTRL"] | bit)

    def swap_done(self, pair):
        """The test saw the pending bit clear: the shadow bank is active."""
        self.registers.swap_taken(pair)
        self.registers.swap_done(pair)

    def time_en(self, cycle):
        """DRIFT_CTRL.TIME_EN as a header sampled in `cycle` takes it.

        Pass this method as the time_en of stream.run_lanes. A header within
        the cycles of a DRIFT_CTRL write raises AmbiguousTiming.
        """
        value = bool(RG.register_reset(self.build)["DRIFT_CTRL"] & RG.TIME_EN)
        for response, address, data, _ in self.history:
            if address != RG.DRIFT_CTRL:
                continue
            seen = header_sees(response, cycle)
            if seen is None:
                raise AmbiguousTiming(
                    f"DRIFT_CTRL answered in cycle {response}, header in "
                    f"cycle {cycle}")
            if seen:
                value = bool(data & RG.TIME_EN)
        return value

    def __call__(self, close):
        while self.applied < len(self.history):
            cycle, address, data, swaps = self.history[self.applied]
            decision = applies(cycle, close)
            if decision is None and not RG.is_table_window(address):
                raise AmbiguousTiming(
                    f"write to {address:#x} answered in cycle {cycle}, "
                    f"window closes in cycle {close}")
            if not decision:
                break
            self.applied += 1
            if RG.is_table_window(address):
                self.frame_banks.store(address, data)
                continue
            register = RG.BY_OFFSET[address]
            if register.access == "RW":
                self.frame_values[register.name] = data & register.mask
            self.swaps_waiting += swaps
        for pair in self.swaps_waiting:
            self.frame_active[pair] ^= 1
        self.swaps_waiting = []
        cfg = P.config_from_registers(
            {name: self.frame_values[name] for name in P.REGISTER_DEFAULTS},
            self.init_done)
        tables = self.frame_banks.tables(self.frame_active["table"],
                                         self.frame_active["mask"])
        return cfg, tables, self.frame_active["table"], \
            self.frame_active["mask"]
