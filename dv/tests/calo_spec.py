"""Cluster frames, prediction entries and the matching rule, written from the specification."""

from dataclasses import dataclass

from fsymodel import lanes as LN

CLUSTERS = 16
CALO_LANE = 6
CODE_MIN, CODE_MAX = -32768, 32767
HALF_MAX = 0xFFFF
ENERGY_MAX = 0xFFFF

# Registers, windows and bits
CALO_CTRL = 0x060
CALO_EN = 1 << 0
MOM_SHIFT_SHIFT = 4
MOM_SHIFT_MAX = 15
E_MIN_SHIFT = 16
PREDICT_BASE = 0x63000
PREDICT_BANK_STRIDE = 0x100
ENTRIES = 32
SPY_CLUSTER_BASE = 0x86000
SPY_PRESENT = 0x86080
STATUS_CALO_LOCKED = 1 << 14
IRQ_CALO = 1 << 12
SUMMARY_CALO_SHIFT = 17
SUMMARY_MISSING = 1 << 17
SUMMARY_BAD = 1 << 18
CAUSE_NONE, CAUSE_MISSING, CAUSE_BAD = 0, 1, 2
LANE_COUNTER_BASE = 0x100 + 0x20 * CALO_LANE
SECTOR_CALO = {"CALO_ABSENT": 26, "CALO_LATE": 27, "CALO_REPLACED": 28, "TRACKS_MATCHED": 29}
CLUSTER_FRAME_BEATS = CLUSTERS + 2
CADENCE_MIN = 26

# Cluster deadline after the anchor of a frame that waits for no earlier release
DEADLINE_AFTER_ANCHOR = {"large": 53, "small": 45}


def calo_ctrl(enable=True, mom_shift=0, e_min=0):
    """CALO_CTRL word of the given fields."""
    return int(enable) | mom_shift << MOM_SHIFT_SHIFT | e_min << E_MIN_SHIFT


def split_ctrl(word):
    return bool(word & CALO_EN), word >> MOM_SHIFT_SHIFT & 0xF, word >> E_MIN_SHIFT & 0xFFFF


def predict_address(bank, entry, j):
    return PREDICT_BASE + PREDICT_BANK_STRIDE * bank + 8 * entry + 4 * j


def spy_cluster_address(cluster, half):
    return SPY_CLUSTER_BASE + 8 * cluster + 4 * half


def signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass(frozen=True)
class Cluster:
    valid: bool = False
    energy: int = 0
    azimuth: int = 0
    polar: int = 0
    spare: int = 0

    def beat(self):
        """The cluster beat; `spare` fills bits 62:48, which the CRC carries."""
        assert 0 <= self.energy <= ENERGY_MAX and CODE_MIN <= self.azimuth <= CODE_MAX \
            and CODE_MIN <= self.polar <= CODE_MAX, self
        return (int(self.valid) << 63 | (self.spare & 0x7FFF) << 48 | self.energy << 32
                | (self.azimuth & 0xFFFF) << 16 | (self.polar & 0xFFFF))

    @classmethod
    def from_beat(cls, beat):
        return cls(bool(beat >> 63 & 1), beat >> 32 & 0xFFFF, signed16(beat >> 16), signed16(beat),
                   beat >> 48 & 0x7FFF)

    def spy_words(self):
        """The two spy words of the cluster: bits 62:48 read as zero."""
        beat = self.beat() & ~(0x7FFF << 48)
        return [beat & 0xFFFFFFFF, beat >> 32]


INVALID = Cluster()


def cluster_frame(number, clusters, flags=0):
    """The 18 beats of a cluster frame: header, 16 cluster beats and trailer with its CRC."""
    clusters = list(clusters) + [INVALID] * (CLUSTERS - len(clusters))
    assert len(clusters) == CLUSTERS
    beats = [LN.header_beat(number, CALO_LANE, flags)] + [c.beat() for c in clusters]
    return beats + [LN.trailer_beat(CALO_LANE, LN.crc32(beats))]


@dataclass(frozen=True)
class Entry:
    """One prediction table entry: polar and azimuth offsets and half-windows."""

    polar_offset: int = 0
    azimuth_offset: int = 0
    polar_half: int = 0
    azimuth_half: int = 0

    def words(self):
        return [(self.polar_offset & 0xFFFF) | (self.azimuth_offset & 0xFFFF) << 16,
                self.polar_half | self.azimuth_half << 16]

    @classmethod
    def from_words(cls, word0, word1):
        return cls(signed16(word0), signed16(word0 >> 16), word1 & 0xFFFF, word1 >> 16 & 0xFFFF)


ZERO_TABLE = [Entry()] * ENTRIES


def charge_bin(momentum, mom_shift):
    """Charge and momentum bin of a momentum code, |m| taken in 17 bits."""
    charge = 1 if momentum < 0 else 0
    return charge, min(15, abs(momentum) >> mom_shift)


def entry_of(momentum, mom_shift):
    charge, momentum_bin = charge_bin(momentum, mom_shift)
    return 16 * charge + momentum_bin


def qualifies(cluster, e_min):
    return cluster.valid and cluster.energy >= e_min


@dataclass
class Prediction:
    entry: int
    polar: int
    azimuth: int
    polar_half: int
    azimuth_half: int


def predict(momentum, polar, azimuth, table, mom_shift):
    index = entry_of(momentum, mom_shift)
    entry = table[index]
    return Prediction(index, polar + entry.polar_offset, azimuth + entry.azimuth_offset,
                      entry.polar_half, entry.azimuth_half)


def distances(prediction, clusters, e_min):
    """Per cluster (in window, distance), exact."""
    found = []
    for cluster in clusters:
        dp = cluster.polar - prediction.polar
        da = cluster.azimuth - prediction.azimuth
        inside = qualifies(cluster, e_min) and abs(dp) <= prediction.polar_half \
            and abs(da) <= prediction.azimuth_half
        found.append((inside, abs(dp) + abs(da)))
    return found


def match_track(momentum, polar, azimuth, coef_error, clusters, table, mom_shift, e_min):
    """Index of the matched cluster, or None."""
    if coef_error or clusters is None:
        return None
    prediction = predict(momentum, polar, azimuth, table, mom_shift)
    best = None
    for index, (inside, distance) in enumerate(distances(prediction, clusters, e_min)):
        if inside and (best is None or distance < best[1]):
            best = (index, distance)
    return None if best is None else best[0]


def qualifying_count(clusters, e_min):
    return 0 if clusters is None else sum(qualifies(c, e_min) for c in clusters)


def match_frame(tracks, clusters, table, ctrl, tracking=True):
    """Matches of a frame's tracks, as a list of cluster index or None.

    tracks holds (momentum, polar, azimuth, coef_error) with polar as refined, clusters the
    16 clusters or None when absent.
    """
    enable, mom_shift, e_min = split_ctrl(ctrl)
    if not enable or not tracking:
        return [None] * len(tracks)
    return [match_track(m, p, a, error, clusters, table, mom_shift, e_min)
            for m, p, a, error in tracks]


def trailer_word(ctrl, present, cause, clusters, matches, polar_on=False, polar_ded=False):
    """The trailer beat of a frame with the given cluster state and matches."""
    enable, _, e_min = split_ctrl(ctrl)
    word = int(polar_on) | int(polar_ded) << 1
    if not enable:
        return word
    word |= 1 << 2 | int(present) << 3 | cause << 4
    word |= qualifying_count(clusters if present else None, e_min) << 6
    for track, index in enumerate(matches):
        if index is not None:
            word |= 1 << (16 + track)
    return word


def match_word(matches):
    """The match beat of a frame."""
    word = 0
    for track, index in enumerate(matches):
        if index is not None:
            word |= index << (4 * track)
    return word


class EdgeCoverage:
    """Which edges of the matching rule a set of frames reached, by the specification's table."""

    NAMES = ("charge 0", "charge 1", "momentum bin 0", "momentum bin 15", "bin clamped to 15",
             "|m| = 32768", "MOM_SHIFT 0", "MOM_SHIFT 15", "offset -32768", "offset 32767",
             "half-window 0", "half-window 0xFFFF", "exact-point match",
             "prediction outside 16 bits", "difference outside 17 bits",
             "cluster on the window edge", "cluster one past the edge", "distance tie",
             "distance of 65,536 or more decides", "energy at E_MIN", "energy one below E_MIN",
             "invalid cluster in the window", "several tracks match one cluster",
             "all 16 clusters qualify", "no cluster valid", "coef_error track", "zero tracks",
             "tracking off", "clusters absent")

    def __init__(self):
        self.seen = dict.fromkeys(self.NAMES, 0)

    def mark(self, name, hit=True):
        self.seen[name] += int(bool(hit))

    def frame(self, tracks, clusters, table, ctrl, tracking=True):
        """Tally one frame; tracks as for match_frame."""
        enable, mom_shift, e_min = split_ctrl(ctrl)
        if not enable:
            return
        self.mark("tracking off", not tracking)
        self.mark("clusters absent", clusters is None)
        if clusters is not None:
            self.mark("all 16 clusters qualify", qualifying_count(clusters, e_min) == CLUSTERS)
            self.mark("no cluster valid", not any(c.valid for c in clusters))
        if not tracking:
            return
        self.mark("zero tracks", not tracks)
        self.mark("MOM_SHIFT 0", tracks and mom_shift == 0)
        self.mark("MOM_SHIFT 15", tracks and mom_shift == 15)
        matched = []
        for momentum, polar, azimuth, error in tracks:
            if error:
                self.mark("coef_error track")
                continue
            charge, momentum_bin = charge_bin(momentum, mom_shift)
            self.mark(f"charge {charge}")
            self.mark("momentum bin 0", momentum_bin == 0)
            self.mark("momentum bin 15", momentum_bin == 15)
            self.mark("bin clamped to 15", abs(momentum) >> mom_shift > 15)
            self.mark("|m| = 32768", momentum == CODE_MIN)
            prediction = predict(momentum, polar, azimuth, table, mom_shift)
            entry = table[prediction.entry]
            offsets = (entry.polar_offset, entry.azimuth_offset)
            halves = (entry.polar_half, entry.azimuth_half)
            self.mark("offset -32768", CODE_MIN in offsets)
            self.mark("offset 32767", CODE_MAX in offsets)
            if clusters is None:
                continue
            self.mark("half-window 0", 0 in halves)
            self.mark("half-window 0xFFFF", HALF_MAX in halves)
            codes = (prediction.polar, prediction.azimuth)
            self.mark("prediction outside 16 bits",
                      not all(CODE_MIN <= v <= CODE_MAX for v in codes))
            inside = []
            for index, cluster in enumerate(clusters):
                dp = cluster.polar - prediction.polar
                da = cluster.azimuth - prediction.azimuth
                self.mark("difference outside 17 bits",
                          cluster.valid and not all(-65536 <= v <= 65535 for v in (dp, da)))
                geometric = abs(dp) <= prediction.polar_half and abs(da) <= prediction.azimuth_half
                self.mark("invalid cluster in the window", geometric and not cluster.valid)
                if not cluster.valid:
                    continue
                self.mark("energy one below E_MIN", geometric and cluster.energy == e_min - 1)
                if cluster.energy < e_min:
                    continue
                hp, ha = prediction.polar_half, prediction.azimuth_half
                edge = (abs(dp) == hp and abs(da) <= ha) or (abs(da) == ha and abs(dp) <= hp)
                past = (abs(dp) == hp + 1 and abs(da) <= ha) or \
                    (abs(da) == ha + 1 and abs(dp) <= hp)
                self.mark("cluster one past the edge", past)
                if geometric:
                    self.mark("cluster on the window edge", edge and max(halves) > 0)
                    self.mark("energy at E_MIN", cluster.energy == e_min)
                    inside.append((abs(dp) + abs(da), index))
            if inside:
                inside.sort()
                self.mark("exact-point match", halves == (0, 0))
                if len(inside) > 1:
                    self.mark("distance tie", inside[0][0] == inside[1][0])
                    self.mark("distance of 65,536 or more decides",
                              inside[1][0] >= 65536 and inside[0][0] != inside[1][0])
                matched.append(inside[0][1])
        self.mark("several tracks match one cluster", len(matched) != len(set(matched)))

    def missing(self):
        return [name for name, count in self.seen.items() if not count]


@dataclass
class Arrival:
    """A cluster frame as the receiver completes it: good in `cycle`, or bad decided then."""

    cycle: int
    number: int = 0
    good: bool = True
    clusters: tuple = None
    tag: str = ""


@dataclass
class Deadline:
    """A frame's cluster deadline, with its release, which bounds its window of bad frames."""

    cycle: int
    number: int
    release: int = None


@dataclass
class Held:
    number: int
    cycle: int
    arrival: Arrival


class BufferRule:
    """The four cluster buffers and the deadline, as the specification's rules 1 to 5 read.

    run() takes every arrival and deadline and gives, per deadline, the arrival it copied (or
    None) and the cause, with the late and replaced counts. A frame without clusters is bad
    when a bad frame was decided after the release of the frame released before it and no
    later than its own release.
    """

    BUFFERS = 4

    def __init__(self):
        self.held = []
        self.passed = []
        self.bad = []
        self.late = 0
        self.replaced = 0

    def run(self, arrivals, deadlines):
        by_cycle = {}
        for arrival in arrivals:
            by_cycle.setdefault(arrival.cycle, [None, None])[0] = arrival
        for deadline in deadlines:
            slot = by_cycle.setdefault(deadline.cycle, [None, None])
            assert slot[1] is None, f"two deadlines in cycle {deadline.cycle}"
            slot[1] = deadline
        results = []
        for cycle in sorted(by_cycle):
            arrival, deadline = by_cycle[cycle]
            outcome = self.cycle(cycle, arrival, deadline)
            if deadline is not None:
                results.append(outcome)
        return results

    def cycle(self, cycle, arrival, deadline):
        used = None
        at_once = None
        if arrival is not None and not arrival.good:
            self.bad.append(cycle)
        elif arrival is not None:
            recent = [d.number for d in self.passed[-2:]]
            same = [h for h in self.held if h.number == arrival.number]
            if arrival.number in recent:
                self.late += 1
            elif deadline is not None and deadline.number == arrival.number:
                at_once = arrival
            elif same:
                self.replaced += 1
                self.held[self.held.index(same[0])] = Held(arrival.number, cycle, arrival)
            elif len(self.held) < self.BUFFERS:
                self.held.append(Held(arrival.number, cycle, arrival))
            else:
                wanted = [h for h in self.held
                          if deadline is not None and h.number == deadline.number]
                if wanted:
                    used = wanted[0]
                    self.held.remove(used)
                else:
                    earliest = min(self.held, key=lambda h: h.cycle)
                    self.held.remove(earliest)
                    self.replaced += 1
                self.held.append(Held(arrival.number, cycle, arrival))
        if deadline is None:
            return None
        copied = at_once
        if copied is None and used is not None:
            copied = used.arrival
        for held in [h for h in self.held if h.number == deadline.number]:
            self.held.remove(held)
            copied = copied or held.arrival
        previous = self.passed[-1].release if self.passed else None
        if copied is not None:
            cause = CAUSE_NONE
        elif any(previous is None or previous < bad <= deadline.release for bad in self.bad):
            cause = CAUSE_BAD
        else:
            cause = CAUSE_MISSING
        self.passed.append(deadline)
        if len(self.passed) > 3:
            limit = self.passed[-4].cycle
            self.held = [h for h in self.held if h.cycle > limit]
        return copied, cause
