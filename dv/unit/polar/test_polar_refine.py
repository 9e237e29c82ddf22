# Polar-angle refinement unit tests
"""Polar-angle refinement and its table store against the interface specification's arithmetic.

The reference below is written from the specification's refinement table: bins with clamps, the
azimuth fraction, V + ((S f) >>> sa) and the saturated sum. It uses Python's unbounded integers,
whose right shift rounds toward minus infinity as the specification's does. Every track leaves
POLAR_DELAY cycles after it enters, and every done POLAR_DELAY cycles after the fitter's.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

BUILDS = ["large", "small"]

POLAR_DELAY = 6
WORD_DELAY = 4
CLOCK_NS = 2
INIT_CYCLES = 2200
WORDS = 1024
BINS = 32
DATA_W = 32
CHECK_W = 7
CFG_POLAR = 5
TABLE_WINDOW = 0x60000
BIN_WINDOW = 0x62000

# Field places of the packed ports
POLAR_ON_BIT = 3
CFG_W = 53
TABLE_BANK_BIT = CFG_W
CTL_W = CFG_W + 6
ROAD_LSB = 48
SATURATED_BIT = 61
COEF_ERROR_BIT = 62
REFINED_BIT = 63
REQ_VALID_BIT = 56
REQ_WRITE_BIT = 55
REQ_TARGET_LSB = 52
REQ_ADDR_LSB = 32
RSP_READY_BIT = 33
RSP_ERROR_BIT = 32
SCRUB_VALID_BIT = 16
SCRUB_RAM_LSB = 12
SCRUB_CORRECTED_BIT = 17
SCRUB_UNCORRECTABLE_BIT = 16
CODE_MAX = (1 << 15) - 1
CODE_MIN = -(1 << 15)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def refine_polar(polar, azimuth, bins, words):
    """Return the refined polar code and whether it saturated, as the specification gives them."""
    polar_base, azimuth_base, polar_shift, azimuth_shift = bins
    polar_bin = min(max((polar - polar_base) >> polar_shift, 0), BINS - 1)
    azimuth_offset = azimuth - azimuth_base
    step = azimuth_offset >> azimuth_shift
    if step < 0:
        azimuth_bin, fraction = 0, 0
    elif step > BINS - 1:
        azimuth_bin, fraction = BINS - 1, (1 << azimuth_shift) - 1
    else:
        azimuth_bin, fraction = step, azimuth_offset - step * (1 << azimuth_shift)
    word = words[BINS * polar_bin + azimuth_bin]
    value = signed16(word)
    slope = signed16(word >> 16)
    correction = value + ((slope * fraction) >> azimuth_shift)
    assert -(1 << 16) <= correction < (1 << 16)
    refined = polar + correction
    return min(max(refined, CODE_MIN), CODE_MAX), not CODE_MIN <= refined <= CODE_MAX, polar_bin, azimuth_bin


def pack_track(track):
    return (
        (track["momentum"] & 0xFFFF)
        | (track["polar"] & 0xFFFF) << 16
        | (track["azimuth"] & 0xFFFF) << 32
        | track["road"] << ROAD_LSB
        | int(track["saturated"]) << SATURATED_BIT
        | int(track["coef_error"]) << COEF_ERROR_BIT
        | int(track["refined"]) << REFINED_BIT
    )


def pack_ctl(bank, polar_on, other):
    """Frame control with the table bank and the enable at their places, other bits random."""
    ctl = other & ((1 << CTL_W) - 1)
    ctl &= ~(1 << TABLE_BANK_BIT | 1 << POLAR_ON_BIT)
    return ctl | bank << TABLE_BANK_BIT | int(polar_on) << POLAR_ON_BIT


class Tables:
    """Words and bin words of both banks as software wrote them, and the upset state of each row."""

    def __init__(self):
        self.words = [[0] * WORDS for _ in range(2)]
        self.bins = [[0, 0, 0, 0] for _ in range(2)]
        self.upsets = [[0] * WORDS for _ in range(2)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tables = Tables()
        self.cycle = 0
        self.expected_tracks = {}
        self.expected_dones = {}
        self.expected_sec = set()
        self.expected_ded = set()
        self.frame_flags = [False, False]
        self.frame_open = False
        self.tracks_checked = 0
        self.refined_checked = 0
        self.dones_checked = 0
        self.sec_seen = 0
        self.ded_seen = 0
        self.errors = []
        self.bus_queue = []
        self.bus_state = None
        self.bus_results = []
        self.scrub_queue = []
        self.scrub_state = None
        self.scrub_results = []
        self.racing = set()
        self.inputs = []

    def ram(self):
        wrapper = self.dut.u_dut.u_store.u_ram
        return wrapper.g_macros.g_row[0].g_column[0].g_macro.u_ram.u_model.mem

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("track_valid_i", "track_index_i", "track_i", "track_ctl_i", "fit_done_i", "fit_ctl_i",
                     "cfg_req_i", "scrub_req_i"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    # Cycle loop
    async def step(self):
        """Check this cycle's outputs, then drive this cycle's inputs, at the falling edge."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.check_outputs()
        self.drive_tracks()
        self.drive_bus()
        self.drive_scrub()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return bool(self.inputs or self.bus_queue or self.bus_state or self.scrub_queue
                    or self.scrub_state or self.expected_tracks or self.expected_dones)

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()

        # Fail a hang here, so that a stuck port costs at most the limit's cycles
        assert not (self.inputs or self.bus_queue or self.bus_state or self.scrub_queue
                    or self.scrub_state), f"watchdog: accesses still pending after {limit} cycles"
        await self.run(POLAR_DELAY + 2)
        assert not self.expected_tracks and not self.expected_dones, "outputs missing at the end"

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(f"cycle {self.cycle}: {text}")

    def check_outputs(self):
        dut = self.dut
        valid = int(dut.track_valid_o.value)
        expected = self.expected_tracks.pop(self.cycle, None)
        if valid != (expected is not None):
            self.fail(f"track valid {valid}, expected {expected is not None}")
        elif expected is not None:
            got = (int(dut.track_index_o.value), int(dut.track_o.value), int(dut.track_ctl_o.value))
            if got != expected[:3]:
                self.fail(f"track {got[0]} {got[1]:016x} ctl {got[2]:x}, expected {expected[0]} "
                          f"{expected[1]:016x} ctl {expected[2]:x} ({expected[3]})")
            self.tracks_checked += 1
        done = int(dut.done_o.value)
        expected = self.expected_dones.pop(self.cycle, None)
        if done != (expected is not None):
            self.fail(f"done {done}, expected {expected is not None}")
        elif expected is not None:
            got = (int(dut.ctl_o.value), int(dut.flags_o.value))
            if got != expected:
                self.fail(f"done ctl {got[0]:x} flags {got[1]}, expected ctl {expected[0]:x} flags {expected[1]}")
            self.dones_checked += 1
        sec = int(dut.sec_o.value)
        ded = int(dut.ded_o.value)
        if sec != (self.cycle in self.expected_sec):
            self.fail(f"sec_o {sec}")
        if ded != (self.cycle in self.expected_ded):
            self.fail(f"ded_o {ded}")
        self.expected_sec.discard(self.cycle)
        self.expected_ded.discard(self.cycle)
        self.sec_seen += sec
        self.ded_seen += ded

    # Tracks and dones
    def add_frame(self, tracks, bank, polar_on, done_gap=0, lead_gaps=None):
        """Queue one frame: its tracks with gaps, and its done with or after the last track."""
        ctl = pack_ctl(bank, polar_on, self.rng.getrandbits(CTL_W))
        cycles = []
        for index, track in enumerate(tracks):
            gap = lead_gaps[index] if lead_gaps else 0
            cycles.extend([None] * gap)
            cycles.append({"index": index, "track": track, "ctl": ctl, "done": False})
        if not tracks or done_gap:
            cycles.extend([None] * max(done_gap - 1, 0))
            cycles.append({"track": None, "ctl": ctl, "done": True})
        else:
            cycles[-1]["done"] = True
        self.inputs.extend(cycles)

    def drive_tracks(self):
        dut = self.dut
        entry = self.inputs.pop(0) if self.inputs else None
        if entry is None:
            dut.track_valid_i.value = 0
            dut.fit_done_i.value = 0
            # Idle fields take random values
            dut.track_i.value = self.rng.getrandbits(64)
            dut.track_index_i.value = self.rng.getrandbits(4)
            return
        ctl = entry["ctl"]
        bank = ctl >> TABLE_BANK_BIT & 1
        polar_on = bool(ctl >> POLAR_ON_BIT & 1)
        out_cycle = self.cycle + POLAR_DELAY
        if entry["track"] is not None:
            track = entry["track"]
            dut.track_valid_i.value = 1
            dut.track_index_i.value = entry["index"]
            dut.track_i.value = pack_track(track)
            dut.track_ctl_i.value = ctl
            result = dict(track)
            note = "unread"
            if polar_on and not track["coef_error"]:
                refined, saturated, polar_bin, azimuth_bin = refine_polar(
                    track["polar"], track["azimuth"], self.tables.bins[bank], self.tables.words[bank])
                upset = self.tables.upsets[bank][BINS * polar_bin + azimuth_bin]
                note = f"bins {polar_bin} {azimuth_bin} upset {upset}"
                if upset >= 2:
                    result.update(momentum=0, polar=0, azimuth=0, coef_error=True, saturated=False)
                    self.frame_flags[1] = True
                    self.expected_ded.add(self.cycle + WORD_DELAY)
                else:
                    result["polar"] = refined
                    result["saturated"] = track["saturated"] or saturated
                    if upset == 1:
                        self.frame_flags[0] = True
                        self.expected_sec.add(self.cycle + WORD_DELAY)
                self.refined_checked += 1
            self.expected_tracks[out_cycle] = (entry["index"], pack_track(result), ctl, note)
        else:
            dut.track_valid_i.value = 0
            dut.track_i.value = self.rng.getrandbits(64)
        if entry["done"]:
            dut.fit_done_i.value = 1
            dut.fit_ctl_i.value = ctl
            flags = int(self.frame_flags[0]) | int(self.frame_flags[1]) << 1
            self.expected_dones[out_cycle] = (ctl, flags)
            self.frame_flags = [False, False]
        else:
            dut.fit_done_i.value = 0

    # Table window
    def table_address(self, bank, word):
        return TABLE_WINDOW + 0x1000 * bank + 4 * word

    def bin_address(self, bank, index):
        return BIN_WINDOW + 0x10 * bank + 4 * index

    def queue_bus(self, write, address, data=0, expect=None):
        self.bus_queue.append({"write": write, "address": address, "data": data, "expect": expect})

    def write_word(self, bank, word, data):
        self.queue_bus(True, self.table_address(bank, word), data)
        self.tables.words[bank][word] = data
        self.tables.upsets[bank][word] = 0

    def write_bins(self, bank, bins):
        polar_base, azimuth_base, polar_shift, azimuth_shift = bins
        self.queue_bus(True, self.bin_address(bank, 0), (azimuth_base & 0xFFFF) << 16 | (polar_base & 0xFFFF))
        # The reserved bits of word 1 are written as ones and must read back zero
        self.queue_bus(True, self.bin_address(bank, 1), 0xFFFFFF00 | azimuth_shift << 4 | polar_shift)
        self.tables.bins[bank] = list(bins)

    def read_word(self, bank, word):
        self.queue_bus(False, self.table_address(bank, word), expect=self.tables.words[bank][word])

    def read_bins(self, bank):
        polar_base, azimuth_base, polar_shift, azimuth_shift = self.tables.bins[bank]
        self.queue_bus(False, self.bin_address(bank, 0), expect=(azimuth_base & 0xFFFF) << 16 | (polar_base & 0xFFFF))
        self.queue_bus(False, self.bin_address(bank, 1), expect=azimuth_shift << 4 | polar_shift)

    def drive_bus(self):
        dut = self.dut
        state = self.bus_state
        if state is not None and state["answered"]:
            # The requester drops valid after the response cycle, or presents the next request
            self.bus_state = None
        elif state is not None:
            response = int(dut.cfg_rsp_o.value)
            if response >> RSP_READY_BIT & 1:
                error = response >> RSP_ERROR_BIT & 1
                data = response & 0xFFFFFFFF
                request = state["request"]
                self.bus_results.append((request, error, data, self.cycle - state["start"]))
                expect = request["expect"]
                if request.get("error", False) != bool(error):
                    self.fail(f"bus {request['address']:05x} error {error}")
                elif not request["write"] and expect is not None and data != expect:
                    self.fail(f"bus read {request['address']:05x} gave {data:08x}, expected {expect:08x}")
                state["answered"] = True
            return
        if self.bus_queue:
            request = self.bus_queue.pop(0)
            word = (1 << REQ_VALID_BIT | int(request["write"]) << REQ_WRITE_BIT | CFG_POLAR << REQ_TARGET_LSB
                    | request["address"] << REQ_ADDR_LSB | request["data"])
            dut.cfg_req_i.value = word
            self.bus_state = {"request": request, "start": self.cycle, "answered": False}
        else:
            dut.cfg_req_i.value = self.rng.getrandbits(REQ_VALID_BIT)

    # Scrub port
    def queue_scrub(self, bank, word):
        self.scrub_queue.append((bank, word))

    def drive_scrub(self):
        dut = self.dut
        state = self.scrub_state
        response = int(dut.scrub_rsp_o.value)
        if response >> 18 & 1:
            if state is None or state["accepted"] is None:
                self.fail("scrub response without a request")
            else:
                bank, word = state["row"]
                corrected = bool(response >> SCRUB_CORRECTED_BIT & 1)
                uncorrectable = bool(response >> SCRUB_UNCORRECTABLE_BIT & 1)
                row = response & 0xFFF
                ram = response >> SCRUB_RAM_LSB & 0xF
                upset = self.tables.upsets[bank][word]
                expect = (upset == 1, upset >= 2, bank << 10 | word, 0)
                if (bank, word) in self.racing and not uncorrectable:
                    expect = (corrected, False, bank << 10 | word, 0)
                if (corrected, uncorrectable, row, ram) != expect:
                    self.fail(f"scrub of {bank} {word}: {corrected} {uncorrectable} row {row:x} ram {ram}, "
                              f"expected {expect}")
                self.scrub_results.append((bank, word, corrected, uncorrectable))
                if upset == 1:
                    self.tables.upsets[bank][word] = 0
                self.racing.discard((bank, word))
                self.scrub_state = None
                state = None
        ready = int(dut.scrub_ready_o.value)
        if state is not None:
            if state["accepted"] is None and ready:
                # Taken at the end of this cycle with valid still high
                state["accepted"] = self.cycle
            elif state["accepted"] is not None:
                dut.scrub_req_i.value = 0
            return
        if self.scrub_queue:
            bank, word = self.scrub_queue.pop(0)
            dut.scrub_req_i.value = 1 << SCRUB_VALID_BIT | (bank << 10 | word)
            self.scrub_state = {"row": (bank, word), "accepted": self.cycle if ready else None}
        else:
            dut.scrub_req_i.value = 0

    def upset(self, bank, word, bits):
        """Flip distinct bits of a clean stored codeword (1: single, 2: double)."""
        row = bank * WORDS + word
        ram = self.ram()
        stored = int(ram[row].value)
        for bit in self.rng.sample(range(DATA_W + CHECK_W), bits):
            stored ^= 1 << bit
        ram[row].value = stored
        self.tables.upsets[bank][word] = bits

    def stored(self, bank, word):
        return int(self.ram()[bank * WORDS + word].value)

    async def initialize(self):
        """Wait for the initializer, with a bus read held until it is done."""
        self.queue_bus(False, self.table_address(1, WORDS - 1), expect=0)
        cycles = 0
        while not int(self.dut.init_done_o.value):
            await self.step()
            cycles += 1
            assert cycles <= INIT_CYCLES, "initializer not done in time"
            if not int(self.dut.init_done_o.value):
                assert not int(self.dut.cfg_rsp_o.value) >> RSP_READY_BIT & 1, "bus served before init"
                assert not int(self.dut.scrub_ready_o.value), "scrub port ready before init"
        self.dut._log.info(f"initializer done after {cycles} cycles")
        assert cycles >= 2 * WORDS - 2, "initializer too quick to have written every row"

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        self.dut._log.info(f"checked {self.tracks_checked} tracks ({self.refined_checked} refined), "
                           f"{self.dones_checked} dones, {self.sec_seen} SEC and {self.ded_seen} DED events, "
                           f"{len(self.bus_results)} bus and {len(self.scrub_results)} scrub accesses")


def random_bins(rng):
    return [signed16(rng.getrandbits(16)), signed16(rng.getrandbits(16)), rng.randrange(16), rng.randrange(16)]


def random_word(rng):
    return rng.getrandbits(32)


def track_near(rng, bins, coef_error=False):
    """A track whose codes fall mostly inside the bin ranges, now and then outside or anywhere."""
    polar_base, azimuth_base, polar_shift, azimuth_shift = bins
    codes = []
    for base, shift in ((polar_base, polar_shift), (azimuth_base, azimuth_shift)):
        choice = rng.random()
        if choice < 0.1:
            code = signed16(rng.getrandbits(16))
        else:
            code = base + rng.randrange(-(2 << shift), (BINS + 2) << shift)
            code = min(max(code, CODE_MIN), CODE_MAX)
        codes.append(code)
    return {
        "momentum": signed16(rng.getrandbits(16)),
        "polar": codes[0],
        "azimuth": codes[1],
        "road": rng.getrandbits(13),
        "saturated": rng.random() < 0.1,
        "coef_error": coef_error,
        "refined": rng.random() < 0.5,
    }


async def load_bank(bench, bank, bins, words):
    bench.write_bins(bank, bins)
    for word, data in enumerate(words):
        bench.write_word(bank, word, data)
    await bench.drain(limit=20 * WORDS)


@cocotb.test()
async def test_window(dut):
    """Initializer, held access, table and bin words in both banks, reserved bits, unmapped words."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.initialize()
    await bench.drain()
    rng = bench.rng
    for bank in range(2):
        bench.read_bins(bank)
        for word in rng.sample(range(WORDS), 16):
            bench.read_word(bank, word)
    await bench.drain()
    for bank in range(2):
        bench.write_bins(bank, random_bins(rng))
        for word in rng.sample(range(WORDS), 64):
            bench.write_word(bank, word, random_word(rng))
    await bench.drain(limit=5000)
    for bank in range(2):
        bench.read_bins(bank)
        for word in range(WORDS):
            if bench.tables.words[bank][word] or rng.random() < 0.05:
                bench.read_word(bank, word)
    # Bin words 2 and 3 of each bank and addresses between the banks are not mapped
    for address in (BIN_WINDOW + 8, BIN_WINDOW + 0x1C, BIN_WINDOW + 0x20, BIN_WINDOW + 0x100):
        bench.bus_queue.append({"write": False, "address": address, "data": 0, "expect": None, "error": True})
        bench.bus_queue.append({"write": True, "address": address, "data": 0xFFFFFFFF, "expect": None, "error": True})
    await bench.drain(limit=5000)
    for bank in range(2):
        bench.read_bins(bank)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_random_frames(dut):
    """Random frames on both banks, refinement on and off, coefficient errors, zero-track frames."""
    bench = Bench(dut, 23)
    rng = bench.rng
    await bench.start()
    await bench.initialize()
    for bank in range(2):
        await load_bank(bench, bank, random_bins(rng), [random_word(rng) for _ in range(WORDS)])
    for phase in range(6):
        bank = phase % 2
        bins = bench.tables.bins[bank]
        for _ in range(40):
            count = rng.choice([0, 0, 1, 2, 5, 16, 16, rng.randrange(17)])
            polar_on = rng.random() < 0.8
            tracks = [track_near(rng, bins, coef_error=rng.random() < 0.1) for _ in range(count)]
            gaps = [rng.choice([0, 0, 0, 1, 3]) for _ in range(count)]
            done_gap = rng.choice([0, 0, 1, 2, 7])
            bench.add_frame(tracks, bank, polar_on, done_gap=done_gap, lead_gaps=gaps)
            bench.inputs.extend([None] * rng.choice([0, 0, 1, 4]))
        # Read the bank in use and rewrite the other one during the traffic
        for word in rng.sample(range(WORDS), 40):
            bench.read_word(bank, word)
        other = 1 - bank
        bench.write_bins(other, random_bins(rng))
        for word in rng.sample(range(WORDS), 60):
            bench.write_word(other, word, random_word(rng))
        await bench.drain(limit=20000)
    bench.finish()


@cocotb.test()
async def test_edges(dut):
    """Codes below and above both ranges, the largest fraction, S at its extremes, saturation both
    ways, shifts 0 and 15, a coefficient error and the refinement off."""
    bench = Bench(dut, 37)
    rng = bench.rng
    await bench.start()
    await bench.initialize()
    cases = []
    for polar_shift, azimuth_shift in ((0, 0), (15, 15), (3, 5), (0, 15), (15, 0), (4, 4)):
        bins = [signed16(rng.getrandbits(16)), signed16(rng.getrandbits(16)), polar_shift, azimuth_shift]
        cases.append(bins)
    cases.append([CODE_MIN, CODE_MIN, 11, 11])
    cases.append([CODE_MAX, CODE_MAX, 2, 9])
    extremes = [0x8000, 0x7FFF, 0x0000, 0xFFFF, 0x0001]
    for index, bins in enumerate(cases):
        bank = index % 2
        words = []
        for word in range(WORDS):
            value = rng.choice(extremes + [rng.getrandbits(16)])
            slope = rng.choice(extremes + [rng.getrandbits(16)])
            words.append(slope << 16 | value)
        await load_bank(bench, bank, bins, words)
        polar_base, azimuth_base, polar_shift, azimuth_shift = bins
        tracks = []
        polar_codes = [CODE_MIN, CODE_MAX, 0, -1, polar_base, polar_base - 1,
                       min(polar_base + (BINS << polar_shift), CODE_MAX),
                       min(polar_base + (BINS << polar_shift) - 1, CODE_MAX)]
        azimuth_codes = [CODE_MIN, CODE_MAX, 0, azimuth_base, azimuth_base - 1,
                         min(azimuth_base + (BINS << azimuth_shift), CODE_MAX),
                         # Largest fraction inside the range
                         min(azimuth_base + (5 << azimuth_shift) + (1 << azimuth_shift) - 1, CODE_MAX),
                         min(azimuth_base + (BINS << azimuth_shift) - 1, CODE_MAX)]
        for polar in polar_codes:
            for azimuth in azimuth_codes:
                polar = min(max(polar, CODE_MIN), CODE_MAX)
                azimuth = min(max(azimuth, CODE_MIN), CODE_MAX)
                track = track_near(rng, bins)
                track.update(polar=polar, azimuth=azimuth, saturated=False)
                tracks.append(track)
        for start in range(0, len(tracks), 16):
            bench.add_frame(tracks[start:start + 16], bank, True)
        # A coefficient error and the refinement off pass unchanged
        bench.add_frame([track_near(rng, bins, coef_error=True) for _ in range(4)], bank, True)
        bench.add_frame([track_near(rng, bins) for _ in range(16)], bank, False)
        bench.add_frame([], bank, True)
        bench.add_frame([], bank, False, done_gap=3)
        await bench.drain(limit=5000)

    # Saturate both ways through the value alone and through the slope term
    for bank, (value, slope, polar) in enumerate(((0x7FFF, 0x7FFF, CODE_MAX - 5), (0x8000, 0x8000, CODE_MIN + 5))):
        bins = [0, 0, 10, 15]
        await load_bank(bench, bank, bins, [slope << 16 | value] * WORDS)
        tracks = []
        for azimuth in (CODE_MIN, 0, 100, CODE_MAX, -1):
            track = track_near(rng, bins)
            track.update(polar=polar, azimuth=azimuth, saturated=False)
            tracks.append(track)
        bench.add_frame(tracks, bank, True)
        await bench.drain()
    bench.finish()


@cocotb.test()
async def test_upsets(dut):
    """Single- and double-bit upsets in read words, the frame flags and counter pulses, and the
    scrub port's write-back."""
    bench = Bench(dut, 41)
    rng = bench.rng
    await bench.start()
    await bench.initialize()
    bins = [-2000, -3000, 6, 7]
    for bank in range(2):
        await load_bank(bench, bank, bins, [random_word(rng) for _ in range(WORDS)])
    for round_index in range(8):
        bank = round_index % 2
        targets = rng.sample(range(WORDS), 24)
        for word in targets[:12]:
            bench.upset(bank, word, 1)
        for word in targets[12:]:
            bench.upset(bank, word, 2)
        for _ in range(6):
            tracks = []
            for _ in range(rng.choice([1, 8, 16])):
                track = track_near(rng, bins)
                if rng.random() < 0.7:
                    word = rng.choice(targets)
                    polar_bin, azimuth_bin = divmod(word, BINS)
                    track["polar"] = bins[0] + (polar_bin << bins[2]) + rng.randrange(1 << bins[2])
                    track["azimuth"] = bins[1] + (azimuth_bin << bins[3]) + rng.randrange(1 << bins[3])
                tracks.append(track)
            bench.add_frame(tracks, bank, True, lead_gaps=[rng.choice([0, 1]) for _ in tracks])
        # Bus reads of upset words during the frames give corrected data
        for word in targets[:12]:
            bench.read_word(bank, word)
        await bench.drain()
        # Scrub every upset word and a few clean ones while frames run on the same bank
        for word in targets + rng.sample(sorted(set(range(WORDS)) - set(targets)), 8):
            bench.queue_scrub(bank, word)
        for _ in range(4):
            bench.add_frame([track_near(rng, bins) for _ in range(16)], bank, True)
        for _ in range(20 * WORDS):
            if not (bench.scrub_queue or bench.scrub_state):
                break
            await bench.step()
        assert not (bench.scrub_queue or bench.scrub_state), "watchdog: scrub accesses still pending"
        await bench.drain()
        # The single upsets are written back clean, the double upsets stay
        for word in targets[:12]:
            bench.read_word(bank, word)
        for word in targets:
            bench.queue_scrub(bank, word)
        await bench.drain()
        for word in targets[12:]:
            bench.write_word(bank, word, random_word(rng))
        await bench.drain()
    assert bench.sec_seen > 0 and bench.ded_seen > 0
    corrected = sum(1 for result in bench.scrub_results if result[2])
    uncorrectable = sum(1 for result in bench.scrub_results if result[3])
    dut._log.info(f"scrub: {corrected} corrected, {uncorrectable} uncorrectable")
    assert corrected == 8 * 12 and uncorrectable == 8 * 2 * 12
    bench.finish()


@cocotb.test()
async def test_scrub_against_bus(dut):
    """Scrub read-modify-writes of upset rows with bus writes and reads of the same rows, and
    frames reading the other bank."""
    bench = Bench(dut, 53)
    rng = bench.rng
    await bench.start()
    await bench.initialize()
    bins = random_bins(rng)
    for bank in range(2):
        await load_bank(bench, bank, bins, [random_word(rng) for _ in range(WORDS)])
    for _ in range(30):
        rows = rng.sample(range(WORDS), 4)
        for word in rows:
            bench.upset(1, word, 1)
        for word in rows:
            bench.queue_scrub(1, word)
        for _ in range(3):
            bench.add_frame([track_near(rng, bins) for _ in range(16)], 0, True)
        await bench.run(rng.randrange(4))
        # A bus write during the scrub leaves the bus data, whichever comes first
        for word in rows:
            if rng.random() < 0.5:
                bench.racing.add((1, word))
                bench.write_word(1, word, random_word(rng))
            bench.read_word(1, word)
        await bench.drain()
        for word in rows:
            bench.read_word(1, word)
        await bench.drain()
    bench.finish()
