# Cluster matching unit tests
"""Cluster matching and its prediction table against the interface specification's matching rule.

The reference below is written from the specification's matching table: the charge and momentum bin
of the entry, the prediction without saturation, the windows on |dp| and |da|, and the nearest
cluster by |dp| + |da| with the lowest index on a tie. Python's integers are unbounded, so every
sum is exact. Every done leaves CALO_DELAY cycles after it enters, with the frame's result, and
matched_o pulses CALO_DELAY cycles after each matched track.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import pkg_layout

PACKAGE = pkg_layout.load(os.environ.get("FSY_BUILD", "large"))
CALO_DELAY = PACKAGE["CALO_DELAY"]
CLUSTERS = 16
TRACK_CAP = 16
SLOTS = 8
ENTRIES = 32
CODE_MIN = -(1 << 15)
CODE_MAX = (1 << 15) - 1
CFG_CALO = 6
TABLE_WINDOW = 0x63000
CLOCK_NS = 2

# Cycles a window access may take from its request to its response
BUS_LIMIT = 4

# Cycles between a copy and the first track of its frame, at most
COPY_LEAD = 48

CAUSE_NONE, CAUSE_MISSING, CAUSE_BAD = 0, 1, 2


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def clamp16(value):
    return min(max(value, CODE_MIN), CODE_MAX)


# Reference
def table_entry(momentum, shift):
    """Entry 16 c + b of a momentum code under MOM_SHIFT."""
    charge = 1 if momentum < 0 else 0
    return 16 * charge + min(15, abs(momentum) >> shift)


def qualifies(cluster, e_min):
    return bool(cluster["valid"]) and cluster["energy"] >= e_min


def match_track(track, calo, entry):
    """Index of the track's matched cluster, or None."""
    if not calo["enable"] or not calo["present"] or track["coef_error"]:
        return None
    polar_offset, azimuth_offset, polar_window, azimuth_window = entry
    predicted_polar = track["polar"] + polar_offset
    predicted_azimuth = track["azimuth"] + azimuth_offset
    best = None
    for index, cluster in enumerate(calo["clusters"]):
        if not qualifies(cluster, calo["e_min"]):
            continue
        polar_diff = cluster["polar"] - predicted_polar
        azimuth_diff = cluster["azimuth"] - predicted_azimuth
        if abs(polar_diff) <= polar_window and abs(azimuth_diff) <= azimuth_window:
            distance = abs(polar_diff) + abs(azimuth_diff)
            if best is None or distance < best[0]:
                best = (distance, index)
    return None if best is None else best[1]


def frame_result(calo, matches):
    """calo_result_t fields of a frame whose tracks matched as listed."""
    if not calo["enable"]:
        return {"enable": 0, "present": 0, "cause": 0, "count": 0, "matched": 0, "index": [0] * TRACK_CAP}
    present = calo["present"]
    count = sum(qualifies(cluster, calo["e_min"]) for cluster in calo["clusters"]) if present else 0
    matched = 0
    index = [0] * TRACK_CAP
    for track, found in enumerate(matches):
        if found is not None:
            matched |= 1 << track
            index[track] = found
    return {"enable": 1, "present": int(present), "cause": calo["cause"], "count": count, "matched": matched,
            "index": index}


# Packing
def pack_cluster(cluster):
    return PACKAGE.pack("cluster_t", {
        "valid": int(cluster["valid"]), "energy": cluster["energy"],
        "azimuth": cluster["azimuth"] & 0xFFFF, "polar": cluster["polar"] & 0xFFFF})


def pack_calo(calo):
    clusters = 0
    width = PACKAGE.width("cluster_t")
    for index, cluster in enumerate(calo["clusters"]):
        clusters |= pack_cluster(cluster) << (index * width)
    qualify = 0
    if calo["present"]:
        for index, cluster in enumerate(calo["clusters"]):
            qualify |= int(qualifies(cluster, calo["e_min"])) << index
    return PACKAGE.pack("calo_frame_t", {
        "cfg": {"e_min": calo["e_min"], "mom_shift": calo["mom_shift"], "enable": int(calo["enable"])},
        "present": int(calo["present"]), "cause": calo["cause"], "count": bin(qualify).count("1"),
        "qualify": qualify, "clusters": clusters})


def pack_track(track):
    return PACKAGE.pack("track_t", {
        "refined": int(track["refined"]), "coef_error": int(track["coef_error"]),
        "saturated": int(track["saturated"]), "road": track["road"], "azimuth": track["azimuth"] & 0xFFFF,
        "polar": track["polar"] & 0xFFFF, "momentum": track["momentum"] & 0xFFFF})


def pack_ctl(rng, slot, bank):
    return PACKAGE.pack("frame_ctl_t", {
        "slot": slot, "union_formed": rng.getrandbits(1), "mask_bank": rng.getrandbits(1), "table_bank": bank,
        "cfg": rng.getrandbits(PACKAGE.width("cfg_t"))})


def pack_result(fields):
    return PACKAGE.pack("calo_result_t", fields)


def describe_result(word):
    fields = PACKAGE.unpack("calo_result_t", word)
    index = [fields["index"] >> (4 * track) & 0xF for track in range(TRACK_CAP)]
    return (f"enable {fields['enable']} present {fields['present']} cause {fields['cause']} count {fields['count']} "
            f"matched {fields['matched']:04x} index {index}")


def entry_words(entry):
    polar_offset, azimuth_offset, polar_window, azimuth_window = entry
    return [(azimuth_offset & 0xFFFF) << 16 | (polar_offset & 0xFFFF), azimuth_window << 16 | polar_window]


def entry_fields(words):
    return [signed16(words[0]), signed16(words[0] >> 16), words[1] & 0xFFFF, words[1] >> 16]


def table_address(bank, entry, word):
    return TABLE_WINDOW + 0x100 * bank + 8 * entry + 4 * word


# Stimulus
def new_track(momentum=0, polar=0, azimuth=0, coef_error=False, rng=None):
    rng = rng or random.Random(0)
    return {"momentum": momentum, "polar": polar, "azimuth": azimuth, "coef_error": coef_error,
            "road": rng.getrandbits(13), "saturated": rng.random() < 0.2, "refined": rng.random() < 0.5}


def empty_cluster():
    return {"valid": False, "energy": 0, "azimuth": 0, "polar": 0}


def new_calo(enable=True, present=True, cause=CAUSE_NONE, e_min=0, mom_shift=0, clusters=None):
    clusters = list(clusters or [])
    clusters += [empty_cluster() for _ in range(CLUSTERS - len(clusters))]
    if not present:
        clusters = [empty_cluster() for _ in range(CLUSTERS)]
    return {"enable": enable, "present": present, "cause": CAUSE_NONE if present else cause, "e_min": e_min,
            "mom_shift": mom_shift, "clusters": clusters}


class Frame:
    def __init__(self, tracks, calo, bank=0, gaps=None, done_gap=0, lead=None):
        self.tracks = tracks
        self.calo = calo
        self.bank = bank
        self.gaps = gaps or [0] * len(tracks)
        self.done_gap = done_gap
        self.lead = lead
        self.matches = []
        self.slot = None
        self.ctl = None
        self.first_cycle = None
        self.done_cycle = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.words = [[[0, 0] for _ in range(ENTRIES)] for _ in range(2)]
        self.copies = {}
        self.inputs = {}
        self.frames = []
        self.next_input = 0
        self.next_slot = 0
        self.last_copy = 0
        self.slot_free = [0] * SLOTS
        self.expected_dones = {}
        self.expected_matched = set()
        self.bus_queue = []
        self.bus_state = None
        self.errors = []
        self.frames_checked = 0
        self.tracks_driven = 0
        self.matches_seen = 0
        self.bus_done = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("clusters_valid_i", "clusters_ctl_i", "clusters_i", "track_valid_i", "track_index_i",
                     "track_i", "track_ctl_i", "done_i", "ctl_i", "cfg_req_i"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(f"cycle {self.cycle}: {text}")

    # Cycle loop
    async def step(self):
        """Check this cycle's outputs, then drive this cycle's inputs, at the falling edge."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.check_outputs()
        self.drive_frames()
        self.drive_bus()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return bool(self.copies or self.inputs or self.expected_dones or self.expected_matched
                    or self.bus_queue or self.bus_state)

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        assert not self.busy(), f"watchdog: work still pending after {limit} cycles"
        await self.run(CALO_DELAY + 2)

    def check_outputs(self):
        dut = self.dut
        done = int(dut.done_o.value)
        expected = self.expected_dones.pop(self.cycle, None)
        if done != (expected is not None):
            self.fail(f"done_o {done}, expected {int(expected is not None)}")
        elif expected is not None:
            ctl, result, label = expected
            got_ctl = int(dut.ctl_o.value)
            got_result = int(dut.result_o.value)
            if got_ctl != ctl:
                self.fail(f"{label}: ctl_o {got_ctl:x}, expected {ctl:x}")
            if got_result != result:
                self.fail(f"{label}: result {describe_result(got_result)}, expected {describe_result(result)}")
            self.frames_checked += 1
        matched = int(dut.matched_o.value)
        expected_match = self.cycle in self.expected_matched
        self.expected_matched.discard(self.cycle)
        if matched != expected_match:
            self.fail(f"matched_o {matched}, expected {int(expected_match)}")
        self.matches_seen += matched

    # Frames
    def add_frame(self, frame, gap=0):
        """Schedule a frame's copy, tracks and done after the frames already scheduled."""
        frame.slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % SLOTS
        frame.ctl = pack_ctl(self.rng, frame.slot, frame.bank)
        start = max(self.next_input, self.cycle + 2) + gap
        lead = frame.lead if frame.lead is not None else self.rng.randint(1, COPY_LEAD)

        # The copy must follow the slot's previous frame out and the previous copy
        earliest = max(self.slot_free[frame.slot], self.last_copy + 1, self.cycle + 1)
        copy_cycle = max(earliest, start - lead)
        start = max(start, copy_cycle + 1)
        self.copies[copy_cycle] = frame
        self.last_copy = copy_cycle

        cycle = start
        for index, track in enumerate(frame.tracks):
            cycle += frame.gaps[index]
            self.inputs[cycle] = (frame, index, False)
            cycle += 1
        if not frame.tracks:
            done_cycle = start
            self.inputs[done_cycle] = (frame, None, True)
        elif frame.done_gap:
            done_cycle = cycle - 1 + frame.done_gap
            self.inputs[done_cycle] = (frame, None, True)
        else:
            done_cycle = cycle - 1
            self.inputs[done_cycle] = (frame, len(frame.tracks) - 1, True)
        frame.first_cycle = min(c for c, item in self.inputs.items() if item[0] is frame)
        frame.done_cycle = done_cycle
        self.next_input = done_cycle + 1
        self.slot_free[frame.slot] = done_cycle + CALO_DELAY + 1
        self.frames.append(frame)
        return frame

    def drive_frames(self):
        dut = self.dut
        rng = self.rng
        frame = self.copies.pop(self.cycle, None)
        if frame is not None:
            dut.clusters_valid_i.value = 1
            dut.clusters_ctl_i.value = frame.ctl
            dut.clusters_i.value = pack_calo(frame.calo)
        else:
            # Idle fields take random values
            dut.clusters_valid_i.value = 0
            dut.clusters_ctl_i.value = rng.getrandbits(PACKAGE.width("frame_ctl_t"))
            dut.clusters_i.value = rng.getrandbits(PACKAGE.width("calo_frame_t"))

        item = self.inputs.pop(self.cycle, None)
        dut.track_i.value = rng.getrandbits(PACKAGE.width("track_t"))
        dut.track_index_i.value = rng.getrandbits(4)
        dut.track_ctl_i.value = rng.getrandbits(PACKAGE.width("frame_ctl_t"))
        dut.ctl_i.value = rng.getrandbits(PACKAGE.width("frame_ctl_t"))
        dut.track_valid_i.value = 0
        dut.done_i.value = 0
        if item is None:
            return
        frame, index, done = item
        if index is not None:
            track = frame.tracks[index]
            dut.track_valid_i.value = 1
            dut.track_index_i.value = index
            dut.track_i.value = pack_track(track)
            dut.track_ctl_i.value = frame.ctl
            entry = entry_fields(self.words[frame.bank][table_entry(track["momentum"], frame.calo["mom_shift"])])
            found = match_track(track, frame.calo, entry)
            frame.matches.append(found)
            if found is not None:
                self.expected_matched.add(self.cycle + CALO_DELAY)
            self.tracks_driven += 1
        if done:
            dut.done_i.value = 1
            dut.ctl_i.value = frame.ctl
            result = pack_result(frame_result(frame.calo, frame.matches))
            label = f"frame of slot {frame.slot} done at {self.cycle}"
            self.expected_dones[self.cycle + CALO_DELAY] = (frame.ctl, result, label)

    def bank_busy(self, bank):
        """Whether a frame on the bank is in the unit or about to enter it."""
        for frame in self.frames:
            if frame.bank == bank and frame.first_cycle - 3 <= self.cycle <= frame.done_cycle + CALO_DELAY + 1:
                return True
        return False

    def prune(self):
        self.frames = [frame for frame in self.frames if frame.done_cycle + CALO_DELAY + 1 >= self.cycle]

    # Table window
    def write_entry(self, bank, entry, fields, words=(0, 1)):
        values = entry_words(fields)
        for word in words:
            self.bus_queue.append({"write": True, "bank": bank, "entry": entry, "word": word, "data": values[word]})

    def write_word(self, bank, entry, word, data):
        self.bus_queue.append({"write": True, "bank": bank, "entry": entry, "word": word, "data": data})

    def read_word(self, bank, entry, word):
        self.bus_queue.append({"write": False, "bank": bank, "entry": entry, "word": word, "data": 0})

    def drive_bus(self):
        dut = self.dut
        state = self.bus_state
        if state is not None and state["answered"]:
            # The requester drops valid after the response cycle, or presents the next request
            self.bus_state = None
            if PACKAGE.unpack("cfg_rsp_t", int(dut.cfg_rsp_o.value))["ready"]:
                self.fail("bus response held past its cycle")
        elif state is not None:
            response = PACKAGE.unpack("cfg_rsp_t", int(dut.cfg_rsp_o.value))
            waited = self.cycle - state["start"]
            if response["ready"]:
                request = state["request"]
                place = f"bank {request['bank']} entry {request['entry']} word {request['word']}"
                if response["error"]:
                    self.fail(f"bus {place}: error response")
                if not request["write"] and response["rdata"] != state["expect"]:
                    self.fail(f"bus read {place}: {response['rdata']:08x}, expected {state['expect']:08x}")
                state["answered"] = True
                self.bus_done += 1
            elif waited > BUS_LIMIT:
                self.fail(f"bus access without a response after {waited} cycles")
                self.bus_state = None
            return
        else:
            response = PACKAGE.unpack("cfg_rsp_t", int(dut.cfg_rsp_o.value))
            if response["ready"]:
                self.fail("bus response without a request")
        self.prune()
        if self.bus_queue and not (self.bus_queue[0]["write"] and self.bank_busy(self.bus_queue[0]["bank"])):
            request = self.bus_queue.pop(0)
            address = table_address(request["bank"], request["entry"], request["word"])
            dut.cfg_req_i.value = PACKAGE.pack("cfg_req_t", {
                "valid": 1, "write": int(request["write"]), "target": CFG_CALO, "addr": address,
                "wdata": request["data"] if request["write"] else self.rng.getrandbits(32)})
            words = self.words[request["bank"]][request["entry"]]
            expect = words[request["word"]]
            if request["write"]:
                words[request["word"]] = request["data"]
            self.bus_state = {"request": request, "start": self.cycle, "answered": False, "expect": expect}
        else:
            idle = self.rng.getrandbits(PACKAGE.width("cfg_req_t"))
            dut.cfg_req_i.value = idle & ~(1 << PACKAGE.layout("cfg_req_t").field("valid").low)

    async def reset(self, cycles=3):
        """Reset the unit in mid-traffic and forget whatever was in flight."""
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("clusters_valid_i", "track_valid_i", "done_i", "cfg_req_i"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            if int(self.dut.done_o.value) or int(self.dut.matched_o.value):
                self.fail("output event during reset")
        self.copies.clear()
        self.inputs.clear()
        self.frames.clear()
        self.expected_dones.clear()
        self.expected_matched.clear()
        self.bus_queue.clear()
        self.bus_state = None
        self.words = [[[0, 0] for _ in range(ENTRIES)] for _ in range(2)]
        self.next_input = self.cycle + 1
        self.next_slot = 0
        self.last_copy = self.cycle
        self.slot_free = [0] * SLOTS
        self.dut.rst_ni.value = 1

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        self.dut._log.info(f"checked {self.frames_checked} frames, {self.tracks_driven} tracks, "
                           f"{self.matches_seen} matches, {self.bus_done} window accesses")


# Random content
def random_code(rng):
    choice = rng.random()
    if choice < 0.05:
        return CODE_MIN
    if choice < 0.1:
        return CODE_MAX
    if choice < 0.6:
        return rng.randint(-3000, 3000)
    return signed16(rng.getrandbits(16))


def random_entry(rng):
    offsets = []
    for _ in range(2):
        choice = rng.random()
        if choice < 0.05:
            offsets.append(CODE_MIN)
        elif choice < 0.1:
            offsets.append(CODE_MAX)
        elif choice < 0.3:
            offsets.append(0)
        else:
            offsets.append(rng.randint(-2000, 2000))
    windows = []
    for _ in range(2):
        choice = rng.random()
        if choice < 0.1:
            windows.append(0)
        elif choice < 0.15:
            windows.append(0xFFFF)
        elif choice < 0.6:
            windows.append(rng.randint(1, 64))
        else:
            windows.append(rng.randint(0, 4000))
    return offsets + windows


def random_momentum(rng, shift):
    choice = rng.random()
    if choice < 0.05:
        return CODE_MIN
    if choice < 0.1:
        return CODE_MAX
    if choice < 0.15:
        return rng.choice([0, -1, 1])
    if choice < 0.5:
        # Around a bin boundary, or the top bin's
        edge = rng.randint(1, 16) << shift
        return clamp16(rng.choice([1, -1]) * (edge + rng.choice([-1, 0, 1])))
    return signed16(rng.getrandbits(16))


def near(rng, centre, window):
    """A code around the centre: inside the window, on its edge, just past it, or far."""
    choice = rng.random()
    if choice < 0.4:
        offset = rng.randint(-window, window)
    elif choice < 0.6:
        offset = rng.choice([-window, window])
    elif choice < 0.75:
        offset = rng.choice([-window - 1, window + 1])
    else:
        offset = rng.randint(-2 * window - 8, 2 * window + 8)
    return clamp16(centre + offset)


def random_frame(bench, bank, rng, tracks=None, enable=None, present=None):
    choice = rng.random()
    if tracks is None:
        tracks = 0 if choice < 0.1 else TRACK_CAP if choice < 0.25 else rng.randint(1, TRACK_CAP - 1)
    enable = rng.random() < 0.85 if enable is None else enable
    present = rng.random() < 0.85 if present is None else present
    shift = rng.choice([0, 15, rng.randrange(16), rng.randrange(8)])
    e_min = rng.choice([0, 0xFFFF, rng.randint(1, 3000), rng.getrandbits(16)])
    track_list = [new_track(random_momentum(rng, shift), random_code(rng), random_code(rng),
                            rng.random() < 0.08, rng) for _ in range(tracks)]

    # Place clusters near the predictions of some tracks, ties among them, and the rest anywhere
    clusters = []
    for _ in range(CLUSTERS):
        if rng.random() < 0.1:
            energy = 0xFFFF
        elif rng.random() < 0.4:
            energy = min(max(e_min + rng.choice([-1, 0, 1]), 0), 0xFFFF)
        else:
            energy = rng.getrandbits(16)
        cluster = {"valid": rng.random() < 0.8, "energy": energy, "polar": random_code(rng),
                   "azimuth": random_code(rng)}
        if track_list and rng.random() < 0.75:
            track = rng.choice(track_list)
            entry = entry_fields(bench.words[bank][table_entry(track["momentum"], shift)])
            cluster["polar"] = near(rng, track["polar"] + entry[0], entry[2])
            cluster["azimuth"] = near(rng, track["azimuth"] + entry[1], entry[3])
        clusters.append(cluster)
    if track_list and rng.random() < 0.4:
        # Mirror one cluster about a prediction, so two clusters lie at one distance
        track = rng.choice(track_list)
        entry = entry_fields(bench.words[bank][table_entry(track["momentum"], shift)])
        first, second = rng.sample(range(CLUSTERS), 2)
        polar_diff = rng.randint(-entry[2], entry[2])
        azimuth_diff = rng.randint(-entry[3], entry[3])
        predicted = (track["polar"] + entry[0], track["azimuth"] + entry[1])
        clusters[first].update(valid=True, energy=0xFFFF, polar=clamp16(predicted[0] + polar_diff),
                               azimuth=clamp16(predicted[1] + azimuth_diff))
        clusters[second].update(valid=True, energy=0xFFFF, polar=clamp16(predicted[0] - polar_diff),
                                azimuth=clamp16(predicted[1] + rng.choice([1, -1]) * azimuth_diff))
    calo = new_calo(enable, present, rng.choice([CAUSE_MISSING, CAUSE_BAD]), e_min, shift, clusters)
    gaps = [rng.choice([0, 0, 0, 1, rng.randint(0, 5)]) for _ in range(tracks)]
    done_gap = rng.choice([0, 0, 1, rng.randint(1, 4)])
    return Frame(track_list, calo, bank, gaps, done_gap)


async def load_tables(bench, rng, banks=(0, 1)):
    for bank in banks:
        for entry in range(ENTRIES):
            bench.write_entry(bank, entry, random_entry(rng))
    await bench.drain()


# Tests
@cocotb.test()
async def test_window_rule(dut):
    """Window edges, offsets and codes at their extremes, the 17-bit prediction and the 18-bit differences."""
    bench = Bench(dut, 1)
    await bench.start()
    rng = bench.rng

    # Entry 0: a small window, a cluster on each edge and one just past it
    bench.write_entry(0, 0, [5, -7, 10, 20])
    track = new_track(0, 100, 200, rng=rng)
    edges = [
        {"valid": True, "energy": 5, "polar": 116, "azimuth": 193},
        {"valid": True, "energy": 5, "polar": 105, "azimuth": 214},
        {"valid": True, "energy": 5, "polar": 95, "azimuth": 173},
        {"valid": True, "energy": 5, "polar": 115, "azimuth": 193},
        {"valid": True, "energy": 5, "polar": 94, "azimuth": 193},
        {"valid": True, "energy": 5, "polar": 105, "azimuth": 172},
    ]
    calo = new_calo(clusters=edges)
    assert match_track(track, calo, [5, -7, 10, 20]) == 3
    bench.add_frame(Frame([track], calo))

    # Only the far corner is in: |dp| = 10 and |da| = 20 together
    calo = new_calo(clusters=[edges[0], edges[1], edges[2], edges[4]])
    assert match_track(track, calo, [5, -7, 10, 20]) == 2
    bench.add_frame(Frame([track], calo))

    # Each cluster alone one past an edge
    for cluster in (edges[0], edges[1], edges[4], edges[5]):
        bench.add_frame(Frame([track], new_calo(clusters=[cluster])))

    # Entry 1: the lowest offsets and the widest window, a prediction of -65536 on the polar axis
    bench.write_entry(0, 1, [CODE_MIN, CODE_MAX, 0xFFFF, 0xFFFF])
    track = new_track(1, CODE_MIN, CODE_MIN, rng=rng)
    far = [
        {"valid": True, "energy": 1, "polar": CODE_MIN, "azimuth": CODE_MAX},
        {"valid": True, "energy": 1, "polar": CODE_MAX, "azimuth": -1},
        {"valid": True, "energy": 1, "polar": CODE_MIN, "azimuth": 0},
    ]
    calo = new_calo(clusters=far)
    assert match_track(track, calo, [CODE_MIN, CODE_MAX, 0xFFFF, 0xFFFF]) == 2
    bench.add_frame(Frame([track], calo))

    # The same entry from the other end, p + Op = -1 and a + Oa = 65534, with a tie at the window's full width
    track = new_track(1, CODE_MAX, CODE_MAX, rng=rng)
    calo = new_calo(clusters=[{"valid": True, "energy": 1, "polar": CODE_MIN, "azimuth": CODE_MIN},
                              {"valid": True, "energy": 1, "polar": CODE_MAX, "azimuth": CODE_MAX},
                              {"valid": True, "energy": 1, "polar": 0, "azimuth": 0}])
    assert match_track(track, calo, [CODE_MIN, CODE_MAX, 0xFFFF, 0xFFFF]) == 1
    bench.add_frame(Frame([track], calo))

    # Entry 2: the highest offsets, differences of -98302 and the exact edges of a full window
    bench.write_entry(0, 2, [CODE_MAX, CODE_MAX, 0xFFFF, 0xFFFF])
    track = new_track(2, CODE_MAX, CODE_MAX, rng=rng)
    calo = new_calo(clusters=[{"valid": True, "energy": 1, "polar": CODE_MIN, "azimuth": CODE_MIN},
                              {"valid": True, "energy": 1, "polar": -1, "azimuth": CODE_MAX},
                              {"valid": True, "energy": 1, "polar": 0, "azimuth": CODE_MAX}])
    assert match_track(track, calo, [CODE_MAX, CODE_MAX, 0xFFFF, 0xFFFF]) == 2
    bench.add_frame(Frame([track], calo))

    # An all-zero entry matches only a cluster on the track's own codes
    track = new_track(3, -1234, 4321, rng=rng)
    calo = new_calo(clusters=[{"valid": True, "energy": 1, "polar": -1234, "azimuth": 4322},
                              {"valid": True, "energy": 1, "polar": -1233, "azimuth": 4321},
                              {"valid": True, "energy": 1, "polar": -1234, "azimuth": 4321}])
    assert match_track(track, calo, [0, 0, 0, 0]) == 2
    bench.add_frame(Frame([track], calo))

    # Random windows near their edges at every extreme of code and offset
    for entry in range(4, 16):
        fields = random_entry(rng)
        bench.write_entry(0, entry, fields)
    await bench.drain()
    for _ in range(60):
        frame = random_frame(bench, 0, rng, enable=True, present=True)
        frame.calo["mom_shift"] = 0
        for track in frame.tracks:
            track["momentum"] = rng.randint(4, 15)
        bench.add_frame(frame, gap=rng.randint(0, 3))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_nearest_and_ties(dut):
    """The smallest distance wins, and the lowest index on a tie, in either half of the tournament."""
    bench = Bench(dut, 2)
    await bench.start()
    rng = bench.rng
    entry = [0, 0, 100, 100]
    bench.write_entry(1, 7, entry)
    await bench.drain()
    track = new_track(7, 0, 0, rng=rng)

    def at(polar, azimuth):
        return {"valid": True, "energy": 100, "polar": polar, "azimuth": azimuth}

    cases = [
        ({3: at(5, 5), 12: at(-5, 5)}, 3),
        ({12: at(4, 5), 3: at(-5, 5)}, 12),
        ({6: at(0, 3), 7: at(3, 0)}, 6),
        ({7: at(0, 2), 6: at(0, 3)}, 7),
        ({9: at(1, 2), 10: at(2, 1), 14: at(-3, 0)}, 9),
        ({15: at(0, 0), 0: at(0, 1)}, 15),
        ({0: at(0, 0), 15: at(0, 0)}, 0),
        ({1: at(50, 50), 2: at(100, 0), 5: at(0, 100), 8: at(-99, -1), 11: at(-1, -99)}, 1),
        ({4: at(101, 0), 13: at(0, -101), 2: at(100, 100)}, 2),
        ({index: at(index - 8, 8 - index) for index in range(CLUSTERS)}, 8),
        ({index: at(20 - index, 0) for index in range(CLUSTERS)}, 15),
        ({index: at(40, 40) for index in range(CLUSTERS)}, 0),
    ]
    for placed, expected in cases:
        clusters = [placed.get(index, empty_cluster()) for index in range(CLUSTERS)]
        calo = new_calo(e_min=100, mom_shift=0, clusters=clusters)
        assert match_track(track, calo, entry) == expected, (placed, expected)
        bench.add_frame(Frame([track], calo, bank=1), gap=rng.randint(0, 2))

    # Every place of a frame matched, each to another cluster, in one burst of 16 tracks
    clusters = [at(1000 * index - 8000, 0) for index in range(CLUSTERS)]
    tracks = [new_track(7, 1000 * ((5 * place) % CLUSTERS) - 8000, 0, rng=rng) for place in range(TRACK_CAP)]
    calo = new_calo(e_min=100, clusters=clusters)
    assert [match_track(track, calo, entry) for track in tracks] == [(5 * place) % CLUSTERS for place in range(16)]
    bench.add_frame(Frame(tracks, calo, bank=1))

    # Several tracks on one cluster
    tracks = [new_track(7, 3, -3, rng=rng) for _ in range(5)]
    bench.add_frame(Frame(tracks, new_calo(e_min=100, clusters=[at(0, 0)] * CLUSTERS), bank=1))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_entry_select(dut):
    """Charge and momentum bin under MOM_SHIFT 0 to 15, with every entry telling itself apart."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng

    # Entry e predicts 512 e on the polar axis with no window, so the matched cluster names the entry
    for bank in range(2):
        for entry in range(ENTRIES):
            bench.write_entry(bank, entry, [512 * entry + 100 * bank, 0, 0, 0])
    await bench.drain()
    clusters = [{"valid": True, "energy": 0, "polar": 512 * (2 * index) + 100, "azimuth": 0}
                for index in range(CLUSTERS)]
    odd = [{"valid": True, "energy": 0, "polar": 512 * (2 * index + 1) + 100, "azimuth": 0}
           for index in range(CLUSTERS)]
    expected_entries = []
    for shift in range(16):
        momenta = [0, 1, -1, CODE_MIN, CODE_MAX, 15 << shift, (16 << shift) - 1, 16 << shift,
                   -(15 << shift), -(16 << shift), -((16 << shift) - 1)]
        momenta = [clamp16(value) for value in momenta] + [random_momentum(rng, shift) for _ in range(5)]
        for half in (clusters, odd):
            tracks = [new_track(momentum, 0, 0, rng=rng) for momentum in momenta]
            calo = new_calo(e_min=0, mom_shift=shift, clusters=half)
            frame = Frame(tracks, calo, bank=1)
            bench.add_frame(frame, gap=rng.randint(0, 2))
            expected_entries += [table_entry(momentum, shift) for momentum in momenta]
    assert table_entry(CODE_MIN, 15) == 17 and table_entry(CODE_MAX, 15) == 0
    assert table_entry(CODE_MAX, 0) == 15 and table_entry(-1, 0) == 17 and table_entry(0, 0) == 0
    assert table_entry(CODE_MIN, 0) == 31 and table_entry(-(16 << 11), 11) == 31
    await bench.drain()
    bench.finish()
    assert bench.matches_seen == len(expected_entries) // 2, "each track matches in one of its two frames"


@cocotb.test()
async def test_frame_state(dut):
    """Energy and qualify edges, all clusters or none, coef_error, zero tracks, absent clusters and enable off."""
    bench = Bench(dut, 4)
    await bench.start()
    rng = bench.rng
    entry = [10, -10, 50, 50]
    bench.write_entry(0, 3, entry)
    await bench.drain()
    track = new_track(3, 0, 0, rng=rng)

    def at(energy, valid=True, polar=10, azimuth=-10):
        return {"valid": valid, "energy": energy, "polar": polar, "azimuth": azimuth}

    # Energy one below E_MIN, at it, and a high-energy cluster that is not valid
    calo = new_calo(e_min=1000, clusters=[at(999), at(0xFFFF, valid=False), at(1000, polar=11)])
    assert match_track(track, calo, entry) == 2
    bench.add_frame(Frame([track], calo))
    calo = new_calo(e_min=0xFFFF, clusters=[at(0xFFFE), at(0xFFFF, polar=40)])
    assert match_track(track, calo, entry) == 1
    bench.add_frame(Frame([track], calo))

    # All 16 qualifying, and none valid
    calo = new_calo(e_min=0, clusters=[at(rng.getrandbits(16), polar=10 + 3 * index) for index in range(CLUSTERS)])
    bench.add_frame(Frame([track, track], calo))
    bench.add_frame(Frame([track], new_calo(e_min=0, clusters=[at(5, valid=False)] * CLUSTERS)))

    # A track with coef_error between two that match
    bad = dict(track, coef_error=True)
    bench.add_frame(Frame([track, bad, track], new_calo(clusters=[at(1)])))

    # Zero tracks with the matching on, off and with absent clusters
    bench.add_frame(Frame([], new_calo(e_min=7, clusters=[at(7), at(6), at(8), at(9, valid=False)])))
    bench.add_frame(Frame([], new_calo(enable=False, clusters=[at(7)])))
    bench.add_frame(Frame([], new_calo(present=False, cause=CAUSE_BAD)))

    # Absent clusters with tracks, either cause
    for cause in (CAUSE_MISSING, CAUSE_BAD):
        bench.add_frame(Frame([track] * 3, new_calo(present=False, cause=cause)))

    # Enable off with every cluster in the window: no match, a zero result and no event
    bench.add_frame(Frame([track] * 4, new_calo(enable=False, e_min=0, clusters=[at(1)] * CLUSTERS)))
    bench.add_frame(Frame([track], new_calo(enable=False, present=False, cause=CAUSE_MISSING)))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_back_to_back(dut):
    """Full frames with no idle cycle, the done on the last track, zero-track frames in a row and late dones."""
    bench = Bench(dut, 5)
    await bench.start()
    rng = bench.rng
    await load_tables(bench, rng, banks=(0,))
    for number in range(40):
        frame = random_frame(bench, 0, rng, tracks=TRACK_CAP)
        frame.gaps = [0] * TRACK_CAP
        frame.done_gap = 0
        frame.lead = rng.randint(1, COPY_LEAD) if number % 3 else 1
        bench.add_frame(frame)
    for _ in range(24):
        bench.add_frame(random_frame(bench, 0, rng, tracks=0))
    for _ in range(24):
        frame = random_frame(bench, 0, rng, tracks=rng.randint(1, 3))
        frame.done_gap = rng.randint(1, 6)
        bench.add_frame(frame)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_table_window(dut):
    """Reset contents, every word of both banks written and read, overwrites, and held requests."""
    bench = Bench(dut, 6)
    await bench.start()
    rng = bench.rng
    for bank in range(2):
        for entry in range(ENTRIES):
            for word in range(2):
                bench.read_word(bank, entry, word)
    await bench.drain()
    for bank in range(2):
        for entry in range(ENTRIES):
            for word in range(2):
                bench.write_word(bank, entry, word, rng.getrandbits(32))
    for bank in range(2):
        for entry in range(ENTRIES):
            for word in range(2):
                bench.read_word(bank, entry, word)
    await bench.drain()
    for _ in range(200):
        bank, entry, word = rng.randrange(2), rng.randrange(ENTRIES), rng.randrange(2)
        if rng.random() < 0.5:
            bench.write_word(bank, entry, word, rng.choice([0, 0xFFFFFFFF, rng.getrandbits(32)]))
        else:
            bench.read_word(bank, entry, word)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_random_frames(dut):
    """Random frames on swapping banks, with window writes to the idle bank and reads of both beside them."""
    bench = Bench(dut, 7)
    await bench.start()
    rng = bench.rng
    await load_tables(bench, rng)
    bank = 0
    for phase in range(24):
        frames = rng.randint(12, 24)
        swap_at = rng.randint(frames // 2, frames) if phase % 2 else frames
        for number in range(frames):
            if number == swap_at:
                bank ^= 1
            bench.add_frame(random_frame(bench, bank, rng), gap=rng.choice([0, 0, 1, rng.randint(0, 30)]))

        # Rewrite part of the idle bank while the frames run, and read both banks
        for _ in range(rng.randint(10, 40)):
            target = bank ^ 1 if rng.random() < 0.7 else rng.randrange(2)
            entry = rng.randrange(ENTRIES)
            if rng.random() < 0.6:
                bench.write_entry(target, entry, random_entry(rng), words=rng.choice([(0,), (1,), (0, 1)]))
            else:
                bench.read_word(target, entry, rng.randrange(2))
        await bench.drain()
        dut._log.info(f"phase {phase}: {bench.frames_checked} frames and {bench.matches_seen} matches so far")
        bank ^= 1
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset with frames and window accesses in flight, a window read in its first cycle after, then frames."""
    bench = Bench(dut, 8)
    await bench.start()
    rng = bench.rng
    await load_tables(bench, rng)
    for _ in range(3):
        for _ in range(6):
            bench.add_frame(random_frame(bench, 0, rng, enable=True, present=True))
        for entry in range(4):
            bench.write_entry(1, entry, random_entry(rng))
        await bench.run(rng.randint(20, 60))
        await bench.reset(rng.randint(1, 4))

        # The first cycle after the reset carries a read of a written word, which must read zero
        bench.read_word(0, rng.randrange(ENTRIES), rng.randrange(2))
        bench.drive_bus()
        await bench.drain()
        for bank in range(2):
            for entry in rng.sample(range(ENTRIES), 4):
                bench.write_entry(bank, entry, random_entry(rng))
        await bench.drain()
        for _ in range(10):
            bench.add_frame(random_frame(bench, rng.randrange(2), rng))
        await bench.drain()
    bench.finish()
