"""Calorimeter cluster lane, prediction table and matching."""

from dataclasses import dataclass, field

from . import lanes as LN
from . import records as R

LANE_ID = 6
CLUSTERS = 16
FRAME_BEATS = CLUSTERS + 2
BUFFERS = 4
# A stored frame that no deadline uses is freed at this deadline after its arrival
FREE_AFTER = 4
LATE_DEADLINES = 2
CADENCE_MIN = 26
MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1

# Cluster beat fields
VALID_BIT = 63
SPARE_SHIFT = 48
SPARE_MASK = 0x7FFF
ENERGY_SHIFT = 32
AZIMUTH_SHIFT = 16

# CALO_CTRL and its fields
CTRL_ADDRESS = 0x060
EN = 1 << 0
MOM_SHIFT_SHIFT = 4
MOM_SHIFT_MASK = 0xF
E_MIN_SHIFT = 16
CTRL_MASK = EN | MOM_SHIFT_MASK << MOM_SHIFT_SHIFT | MASK16 << E_MIN_SHIFT

# Causes of absent clusters
CAUSE_NONE = 0
CAUSE_MISSING = 1
CAUSE_BAD = 2

# Prediction table
MOMENTUM_BINS = 16
ENTRIES = 2 * MOMENTUM_BINS
ENTRY_WORDS = 2
PREDICT_BASE = 0x63000
PREDICT_BANK_STRIDE = 0x100

# Spy window rows of the cluster register
SPY_BASE = 0x86000
SPY_PRESENT = 0x86080

INDEX_BITS = 4

RECEIVER_COUNTERS = ("crc", "timeout", "sequence", "cadence")
SECTOR_COUNTERS = ("calo_absent", "calo_late", "calo_replaced", "tracks_matched")


def signed16(value):
    value = int(value) & MASK16
    return value - 0x10000 if value & 0x8000 else value


# Cluster beats and frames

@dataclass(frozen=True)
class Cluster:
    """One cluster beat: valid, unsigned energy, signed azimuth and polar codes."""

    valid: bool = False
    energy: int = 0
    azimuth: int = 0
    polar: int = 0
    spare: int = 0

    def beat(self):
        return cluster_beat(self.valid, self.energy, self.azimuth, self.polar, self.spare)

    def spy_words(self):
        """The two spy words: half 1 without the bits that are carried only in the CRC."""
        beat = cluster_beat(self.valid, self.energy, self.azimuth, self.polar)
        return beat & MASK32, beat >> 32


NO_CLUSTER = Cluster()


def cluster_beat(valid, energy, azimuth, polar, spare=0):
    """A cluster beat; azimuth and polar are signed 16-bit codes."""
    assert 0 <= energy <= MASK16, energy
    return (int(bool(valid)) << VALID_BIT | (spare & SPARE_MASK) << SPARE_SHIFT
            | energy << ENERGY_SHIFT | (azimuth & MASK16) << AZIMUTH_SHIFT | polar & MASK16)


def parse_cluster(beat):
    beat = int(beat)
    return Cluster(bool(beat >> VALID_BIT & 1), beat >> ENERGY_SHIFT & MASK16,
                   signed16(beat >> AZIMUTH_SHIFT), signed16(beat), beat >> SPARE_SHIFT & SPARE_MASK)


def as_beat(cluster):
    """A cluster given as a Cluster, a (valid, energy, azimuth, polar) tuple or a beat."""
    if isinstance(cluster, Cluster):
        return cluster.beat()
    if isinstance(cluster, tuple):
        return cluster_beat(*cluster)
    return int(cluster) & MASK64


def cluster_beats(clusters):
    """The 16 cluster beats of up to 16 clusters, the places past them invalid."""
    beats = [as_beat(c) for c in clusters]
    assert len(beats) <= CLUSTERS, len(beats)
    return beats + [0] * (CLUSTERS - len(beats))


def cluster_frame(frame_number, clusters, flags=0, lane=LANE_ID):
    """The 18 beats of a cluster frame: header, 16 cluster beats and the CRC trailer."""
    body = [LN.header_beat(frame_number, lane, flags)] + cluster_beats(clusters)
    return body + [LN.trailer_beat(lane, LN.crc32(body))]


def frame_clusters(beats):
    """The Clusters of a frame's 18 beats."""
    return [parse_cluster(beat) for beat in beats[1:1 + CLUSTERS]]


def frame_samples(beats, last_cycle, gaps=()):
    """[cycle, beat] samples of a frame whose last beat is sampled in `last_cycle`.

    gaps holds the beat indexes that follow an idle cycle, so the frame
    starts one cycle earlier for each.
    """
    cycles = []
    cycle = last_cycle
    for index in range(len(beats) - 1, -1, -1):
        cycles.append(cycle)
        cycle -= 1 + int(index in gaps)
    return [[c, beat] for c, beat in zip(reversed(cycles), beats)]


# Error injection on [cycle, beat] lists, as lanes.py does for hit lanes

def corrupt_beat(samples, index, bit=0):
    """Flip one bit of beat `index` (a cluster beat gives a CRC error at the trailer)."""
    return LN.flip_bit(samples, index, bit)


def bad_crc(samples, trailer_index=FRAME_BEATS - 1):
    return LN.bad_crc(samples, trailer_index)


def wrong_lane_id(samples, lane_id, header_index=0):
    """Give a frame another lane id in header and trailer, its CRC right."""
    return LN.wrong_lane_id(samples, header_index, CLUSTERS, lane_id)


def renumber(samples, frame_number, header_index=0):
    return LN.renumber(samples, header_index, header_index + FRAME_BEATS - 1, frame_number)


def truncate(samples, first, count):
    return LN.truncate(samples, first, count)


# Prediction table

@dataclass(frozen=True)
class Prediction:
    """One prediction entry: signed offsets Op and Oa, unsigned half-windows Hp and Ha."""

    polar_offset: int = 0
    azimuth_offset: int = 0
    polar_window: int = 0
    azimuth_window: int = 0

    def words(self):
        """Bus word 0 (Op, Oa) and word 1 (Hp, Ha)."""
        return ((self.polar_offset & MASK16) | (self.azimuth_offset & MASK16) << 16,
                (self.polar_window & MASK16) | (self.azimuth_window & MASK16) << 16)

    @classmethod
    def from_words(cls, word0, word1):
        return cls(signed16(word0), signed16(int(word0) >> 16), int(word1) & MASK16,
                   int(word1) >> 16 & MASK16)


def empty_table():
    """A bank after reset: 32 zero entries."""
    return [Prediction() for _ in range(ENTRIES)]


def entry_index(momentum, mom_shift):
    """Entry 16 c + b of a track's momentum code."""
    charge = int(momentum < 0)
    return MOMENTUM_BINS * charge + momentum_bin(momentum, mom_shift)


def momentum_bin(momentum, mom_shift):
    return min(MOMENTUM_BINS - 1, abs(int(momentum)) >> mom_shift)


def predict_address(bank, entry, j):
    return PREDICT_BASE + PREDICT_BANK_STRIDE * bank + 8 * entry + 4 * j


def decode_address(address):
    """(bank, entry, word) of a prediction table window address, or None."""
    if address & 3:
        return None
    if not PREDICT_BASE <= address < PREDICT_BASE + 2 * PREDICT_BANK_STRIDE:
        return None
    bank, offset = divmod(address - PREDICT_BASE, PREDICT_BANK_STRIDE)
    return bank, offset // 8, offset % 8 // 4


def table_writes(bank, table):
    """[(address, word)] that load a bank's 32 entries."""
    writes = []
    for entry, prediction in enumerate(table):
        for j, word in enumerate(prediction.words()):
            writes.append((predict_address(bank, entry, j), word))
    return writes


# Control fields

@dataclass(frozen=True)
class Control:
    """CALO_CTRL fields of a frame's snapshot."""

    enable: bool = False
    mom_shift: int = 0
    e_min: int = 0

    @property
    def word(self):
        return (int(self.enable) | (self.mom_shift & MOM_SHIFT_MASK) << MOM_SHIFT_SHIFT
                | (self.e_min & MASK16) << E_MIN_SHIFT)

    @classmethod
    def from_word(cls, word):
        word = int(word)
        return cls(bool(word & EN), word >> MOM_SHIFT_SHIFT & MOM_SHIFT_MASK,
                   word >> E_MIN_SHIFT & MASK16)


def calo_ctrl(enable=True, mom_shift=0, e_min=0):
    return Control(enable, mom_shift, e_min).word


def control(cfg):
    """The Control of a frame's cfg dict."""
    return Control.from_word(cfg.get("calo_ctrl", 0))


# Cluster register and matching

@dataclass
class ClusterRegister:
    """A frame's clusters and state, as its deadline leaves them."""

    frame: int = None
    present: bool = False
    cause: int = CAUSE_MISSING
    clusters: list = field(default_factory=lambda: [NO_CLUSTER] * CLUSTERS)
    deadline: int = None

    def spy_words(self):
        """{address: word} of the spy's cluster rows."""
        words = {}
        for index, cluster in enumerate(self.clusters):
            low, high = cluster.spy_words() if self.present else (0, 0)
            words[SPY_BASE + 8 * index] = low
            words[SPY_BASE + 8 * index + 4] = high
        words[SPY_PRESENT] = int(self.present)
        return words


ABSENT = ClusterRegister()


def qualifies(cluster, e_min):
    return cluster.valid and cluster.energy >= e_min


@dataclass(frozen=True)
class TrackMatch:
    """What the matching computes for one track."""

    entry: int
    predicted_polar: int
    predicted_azimuth: int
    distances: tuple
    index: int = None


def match_track(track, clusters, table, control):
    """Match one track with a frame's clusters; return a TrackMatch.

    clusters is the frame's 16 Clusters (all invalid when absent) and table
    its bank's 32 Predictions. distances holds d_i of every in-window
    cluster and None for the others.
    """
    entry = entry_index(track.momentum, control.mom_shift)
    prediction = table[entry]
    polar = track.polar + prediction.polar_offset
    azimuth = track.azimuth + prediction.azimuth_offset
    distances = []
    for cluster in clusters:
        dp = cluster.polar - polar
        da = cluster.azimuth - azimuth
        inside = (qualifies(cluster, control.e_min) and abs(dp) <= prediction.polar_window
                  and abs(da) <= prediction.azimuth_window)
        distances.append(abs(dp) + abs(da) if inside else None)
    found = [(d, i) for i, d in enumerate(distances) if d is not None]
    index = min(found)[1] if found else None
    return TrackMatch(entry, polar, azimuth, tuple(distances), index)


@dataclass
class Matching:
    """The matching of one frame: what goes into its match beat and trailer."""

    enable: bool = False
    present: bool = False
    cause: int = CAUSE_NONE
    count: int = 0
    indexes: list = field(default_factory=list)
    details: list = field(default_factory=list)

    @property
    def matched(self):
        return sum(1 for index in self.indexes if index is not None)

    @property
    def mask(self):
        return sum(1 << t for t, index in enumerate(self.indexes) if index is not None)

    def match_beat(self):
        return R.match_beat(self.indexes)

    def trailer_bits(self):
        """Trailer bits 63:2; zero with the enable clear."""
        return R.Trailer(False, False, self.enable, self.present, self.cause, self.count,
                         self.mask).pack()

    @property
    def summary_cause(self):
        """Summary bits 18:17: the cause with the enable set, else zero."""
        return self.cause if self.enable else CAUSE_NONE


def match_frame(tracks, register, table, control, tracking=True):
    """Match a frame's tracks; return its Matching.

    register is the frame's ClusterRegister, table its bank's Predictions and
    control its CALO_CTRL snapshot. With tracking off the frame has no
    matches, and with the enable clear every field is zero.
    """
    if not control.enable:
        return Matching(indexes=[None] * len(tracks))
    clusters = register.clusters if register.present else [NO_CLUSTER] * CLUSTERS
    result = Matching(True, register.present, CAUSE_NONE if register.present else register.cause,
                      sum(qualifies(c, control.e_min) for c in clusters))
    for track in tracks if tracking else []:
        if track.coef_error or not register.present:
            result.indexes.append(None)
            result.details.append(None)
            continue
        found = match_track(track, clusters, table, control)
        result.indexes.append(found.index)
        result.details.append(found)
    return result


def unpack_match_beat(beat, tracks):
    return [beat >> (INDEX_BITS * t) & 0xF for t in range(tracks)]


# Receiver

HUNT, RECEIVE, IDLE = "hunt", "receive", "idle"


@dataclass
class Arrival:
    """A good cluster frame in the cycle its trailer is sampled."""

    cycle: int
    number: int
    clusters: list


class ClusterReceiver:
    """The cluster lane's HUNT / RECEIVE / IDLE machine.

    step() takes one cycle's beat (None without one) and returns the Arrival
    of a good completion in that cycle. bad_cycles holds every cycle in which
    a bad frame was decided.
    """

    def __init__(self, timeout=32):
        self.timeout = timeout
        self.state = HUNT
        self.beats = []
        self.last_beat = None
        self.previous_good = None
        self.previous_trailer = None
        self.bad_cycles = []
        self.counters = dict.fromkeys(RECEIVER_COUNTERS, 0)
        self.events = []
        self.lock_changes = []

    @property
    def locked(self):
        return self.state in (RECEIVE, IDLE)

    def locked_at(self, cycle):
        """STATUS bit 14 as it stands after the edge of `cycle`."""
        state = False
        for when, locked in self.lock_changes:
            if when > cycle:
                break
            state = locked
        return state

    def count(self, name, cycle):
        self.counters[name] = min(self.counters[name] + 1, MASK32)
        self.events.append((cycle, LANE_ID, name))

    def bad(self, cycle):
        self.bad_cycles.append(cycle)

    def step(self, cycle, beat):
        locked = self.locked
        arrival = self.advance(cycle, beat)
        if self.locked != locked:
            self.lock_changes.append((cycle, self.locked))
        return arrival

    def advance(self, cycle, beat):
        if beat is not None:
            self.last_beat = cycle
            return self.accept(cycle, int(beat) & MASK64)
        if self.locked and cycle - self.last_beat >= self.timeout:
            if self.state == RECEIVE:
                self.count("timeout", cycle)
                self.bad(cycle)
            self.state = HUNT
            self.beats = []
        return None

    def accept(self, cycle, beat):
        if self.state == RECEIVE:
            self.beats.append(beat)
            if len(self.beats) == FRAME_BEATS:
                return self.complete(cycle)
            return None
        marker, lane_id, _, _ = LN.parse_header(beat)
        if marker == LN.HEADER_MARKER and lane_id == LANE_ID:
            self.state = RECEIVE
            self.beats = [beat]
        elif self.state == IDLE:
            self.count("crc", cycle)
            self.bad(cycle)
            self.state = HUNT
        return None

    def complete(self, cycle):
        beats, self.beats = self.beats, []
        trailer = beats[-1]
        good = (trailer >> 48 == LN.TRAILER_MARKER and trailer >> 40 & 0xFF == LANE_ID
                and trailer & MASK32 == LN.crc32(beats[:-1]))
        if self.previous_trailer is not None and cycle - self.previous_trailer < CADENCE_MIN:
            self.count("cadence", cycle)
        self.previous_trailer = cycle
        if not good:
            self.count("crc", cycle)
            self.bad(cycle)
            self.state = HUNT
            return None
        self.state = IDLE
        number = beats[0] & MASK32
        if self.previous_good is not None and number != (self.previous_good + 1) & MASK32:
            self.count("sequence", cycle)
        self.previous_good = number
        return Arrival(cycle, number, frame_clusters(beats))


# Buffers and deadlines

@dataclass
class Stored:
    number: int
    clusters: list
    arrival: int


class ClusterBuffers:
    """The four buffers, the late check and the deadline copy.

    Call arrive() for a good frame and then deadline() for a deadline of the
    same cycle, with arrivals of a cycle before its deadline.
    """

    def __init__(self):
        self.buffers = [None] * BUFFERS
        self.deadlines = []
        self.arrival = None
        self.counters = dict.fromkeys(("calo_late", "calo_replaced"), 0)
        self.events = []

    def count(self, name, cycle):
        self.counters[name] = min(self.counters[name] + 1, MASK32)
        self.events.append((cycle, None, name))

    def arrive(self, arrival):
        """Judge a good frame in its arrival cycle; keep it until the cycle's deadline."""
        self.place_waiting(arrival.cycle)
        passed = [number for when, number in self.deadlines if when < arrival.cycle]
        if arrival.number in passed[-LATE_DEADLINES:]:
            self.count("calo_late", arrival.cycle)
            return
        self.arrival = Stored(arrival.number, arrival.clusters, arrival.cycle)

    def place_waiting(self, cycle=None):
        """Store an arrival of a cycle before `cycle` (None: any) that met no deadline."""
        if self.arrival is not None and (cycle is None or self.arrival.arrival < cycle):
            stored, self.arrival = self.arrival, None
            self.place(stored)

    def place(self, stored, needed=None):
        """Store a frame by rules 3 to 5; return the buffer it took.

        needed is the number of the frame whose deadline falls in the
        arrival cycle, whose buffer a frame that finds all four full takes.
        """
        buffers = self.buffers
        same = [i for i, b in enumerate(buffers) if b is not None and b.number == stored.number]
        used = [i for i, b in enumerate(buffers) if b is not None and b.number == needed]
        if same:
            index = same[0]
            self.count("calo_replaced", stored.arrival)
        elif None in buffers:
            index = buffers.index(None)
        elif used:
            index = used[0]
        else:
            index = min(range(BUFFERS), key=lambda i: buffers[i].arrival)
            self.count("calo_replaced", stored.arrival)
        buffers[index] = stored
        return index

    def deadline(self, cycle, number):
        """F's deadline; return the Stored frame copied into its register, or None."""
        self.place_waiting(cycle)
        arrival, self.arrival = self.arrival, None
        before = list(self.buffers)
        used = None
        written = None

        # Use the arrival at once, or store it beside the deadline
        if arrival is not None and arrival.number == number:
            used = arrival
        elif arrival is not None:
            written = self.place(arrival, number)

        # Free F's frame and those that arrived by the deadline three frames back
        oldest = self.deadlines[-(FREE_AFTER - 1)][0] \
            if len(self.deadlines) >= FREE_AFTER - 1 else None
        for index, stored in enumerate(before):
            if stored is None:
                continue
            if stored.number == number:
                if used is None:
                    used = stored
            elif oldest is None or stored.arrival > oldest:
                continue
            if index != written:
                self.buffers[index] = None
        self.deadlines.append((cycle, number))
        del self.deadlines[:-(FREE_AFTER - 1)]
        return used


class ClusterLane:
    """Receiver, buffers and deadlines of the cluster lane, cycle by cycle."""

    def __init__(self, timeout=32):
        self.receiver = ClusterReceiver(timeout)
        self.buffers = ClusterBuffers()
        self.previous_release = None

    def step(self, cycle, beat):
        """One cycle's beat (None without one), ahead of any deadline of that cycle."""
        self.buffers.place_waiting(cycle)
        arrival = self.receiver.step(cycle, beat)
        if arrival is not None:
            self.buffers.arrive(arrival)

    def deadline(self, cycle, number, release):
        """F's deadline in `cycle`, F released in `release`; return its ClusterRegister.

        A bad frame counts for the first frame released at or after its decision, because
        a cluster frame of F completes before the deadline of the frame before F.
        """
        used = self.buffers.deadline(cycle, number)
        since = self.previous_release
        bad = any((since is None or since < when) and when <= release
                  for when in self.receiver.bad_cycles)
        self.receiver.bad_cycles = [when for when in self.receiver.bad_cycles if when > release]
        self.previous_release = release
        if used is not None:
            return ClusterRegister(number, True, CAUSE_NONE, list(used.clusters), cycle)
        return ClusterRegister(number, False, CAUSE_BAD if bad else CAUSE_MISSING, deadline=cycle)

    def finish(self):
        self.buffers.place_waiting()

    @property
    def counters(self):
        return self.receiver.counters

    @property
    def events(self):
        return sorted(self.receiver.events + self.buffers.events, key=lambda e: e[0])


def run_lane(samples, deadlines, timeout=32, until=None):
    """Play [cycle, beat] samples and (cycle, frame number, release) deadlines in cycle order.

    Return (ClusterRegister of every deadline, the ClusterLane).
    """
    beats = {}
    for cycle, beat in samples:
        assert int(cycle) not in beats, f"two cluster beats in cycle {cycle}"
        beats[int(cycle)] = int(beat)
    by_cycle = {}
    for cycle, number, release in deadlines:
        by_cycle.setdefault(int(cycle), []).append((number, release))
    starts = list(beats) + list(by_cycle)
    lane = ClusterLane(timeout)
    registers = []
    if not starts:
        return registers, lane
    last = max(starts) if until is None else until
    for cycle in range(min(starts), last + timeout + 1):
        lane.step(cycle, beats.get(cycle))
        for number, release in by_cycle.get(cycle, ()):
            registers.append(lane.deadline(cycle, number, release))
    lane.finish()
    return registers, lane
