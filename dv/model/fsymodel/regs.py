"""Register file, counters, frame summary, error log and interrupt."""

from collections import deque
from dataclasses import dataclass

from . import calo as CA
from . import params as P
from . import records as R
from . import share as SH
from .stream import LANE_COUNTERS

OKAY = 0
SLVERR = 2
MASK32 = 0xFFFFFFFF
FULL_STROBE = 0xF

# Register offsets
ID = 0x000
BUILD = 0x004
SIZES = 0x008
CTRL = 0x00C
STATUS = 0x010
SL_MIN = 0x014
REGION_MIN = 0x018
DEAD_CREDIT = 0x01C
FILTER = 0x020
SLOPE_TOL = 0x024
LANE_TIMEOUT = 0x028
SCRUB_CTRL = 0x02C
IRQ_STATUS = 0x030
IRQ_ENABLE = 0x034
SPY_TRIGGER = 0x038
SPY_FRAME = 0x03C
LOG_STATUS = 0x040
LOG_HEAD0 = 0x044
LOG_HEAD1 = 0x048
LOG_POP = 0x04C
DRIFT_CTRL = 0x050
SHARE_CTRL = SH.CTRL_ADDRESS
WINDOW_CTRL = 0x058
POLAR_CTRL = 0x05C
CALO_CTRL = CA.CTRL_ADDRESS
LANE_COUNTER_BASE = 0x100
LANE_COUNTER_STRIDE = 0x20
SECTOR_COUNTER_BASE = 0x200
SHARE_COUNTER_BASE = 0x300
SHARE_COUNTER_STRIDE = 0x20

ID_VALUE = 0x46535954
VERSION = 0x15

# CTRL bits
TRACK_EN = 1 << 0
TABLE_SWAP = 1 << 8
MASK_SWAP = 1 << 9
COUNTER_CLEAR = 1 << 10
SPY_ARM = 1 << 11
SPY_REQUEST = 1 << 12

# DRIFT_CTRL bits
TIME_EN = P.TIME_EN
REFINE_EN = P.REFINE_EN

# SHARE_CTRL bits
SEND_EN = SH.SEND_EN
RECV_LOWER_EN = SH.RECV_LOWER_EN
RECV_UPPER_EN = SH.RECV_UPPER_EN

# WINDOW_CTRL fields
TWO_FRAME_EN = P.TWO_FRAME_EN
POS_TOL_SHIFT = P.POS_TOL_SHIFT
PHI_TOL_SHIFT = P.PHI_TOL_SHIFT

# POLAR_CTRL bits
POLAR_EN = P.POLAR_EN

# CALO_CTRL fields
CALO_EN = CA.EN
MOM_SHIFT_SHIFT = CA.MOM_SHIFT_SHIFT
E_MIN_SHIFT = CA.E_MIN_SHIFT

# STATUS bits
INIT_DONE = 1 << 0
TABLE_SWAP_PENDING = 1 << 1
MASK_SWAP_PENDING = 1 << 2
TABLE_BANK = 1 << 3
MASK_BANK = 1 << 4
SPY_ARMED = 1 << 5
SPY_FROZEN = 1 << 6
LANES_LOCKED_SHIFT = 8
CALO_LOCKED = 1 << 14
FIFO_FRAMES_SHIFT = 16

# Interrupt causes
IRQ_LANE_ERROR = 0
IRQ_INPUT_GAP = 1
IRQ_FIFO_DROP = 2
IRQ_OVERFLOW = 3
IRQ_CORRECTED = 4
IRQ_UNCORRECTABLE = 5
IRQ_LOG_LOST = 6
IRQ_SPY_FROZEN = 7
IRQ_LATE_FRAME = 8
IRQ_SEQUENCE = 9
IRQ_CADENCE = 10
IRQ_HALO = 11
IRQ_CALO = 12
IRQ_CAUSES = 13
IRQ_MASK = (1 << IRQ_CAUSES) - 1

# Frame summary bits
SUM_LANE_ERROR = 0
SUM_INPUT_GAP = 1
SUM_RESTART = 2
SUM_LANE_SEQ = 3
SUM_REGION_OVERFLOW = 4
SUM_TRACK_OVERFLOW = 5
SUM_ROAD_SEC = 6
SUM_ROAD_DED = 7
SUM_COEF_SEC = 8
SUM_COEF_DED = 9
SUM_LATE = 10
SUM_LOWER_HALO = 11
SUM_UPPER_HALO = 13
SUM_HALO_MASK = 0xF << SUM_LOWER_HALO
SUM_POLAR_SEC = 15
SUM_POLAR_DED = 16
SUM_CALO = 17
SUM_CALO_MASK = 3 << SUM_CALO
SUMMARY_BITS = 19
SUMMARY_MASK = (1 << SUMMARY_BITS) - 1

# Error log
LOG_DEPTH = 32
LOG_FRAME = 0
LOG_SCRUB_ROAD = 1
LOG_SCRUB_COEF = 2
LOG_FIFO = 3
LOG_SPY = 4
LOG_SCRUB_POLAR = 5
LOG_LOST_MAX = 0xFFFF

SECTOR_COUNTERS = (
    "released", "discarded", "input_gaps", "restarts", "fifo_dropped",
    "gap_merges", "region_overflows", "track_overflows", "road_sec",
    "road_ded", "coef_sec", "coef_ded", "fifo_sec", "fifo_ded", "spy_sec",
    "spy_ded", "scrub_sec", "scrub_ded", "late_frames", "frames_sent",
    "tracks_sent", "union_frames", "union_misses", "repeats", "polar_sec",
    "polar_ded", "calo_absent", "calo_late", "calo_replaced", "tracks_matched")

# Lanes with counters: the six hit lanes and the cluster lane
COUNTED_LANES = P.LANES + 1

LANE_ERROR_CODES = (R.LANE_CRC, R.LANE_TIMEOUT, R.LANE_LATE, R.LANE_SKEWED,
                    R.LANE_MISALIGNED, R.LANE_OVERRUN)


def lane_counter_address(lane, k):
    return LANE_COUNTER_BASE + LANE_COUNTER_STRIDE * lane + 4 * k


def sector_counter_address(k):
    return SECTOR_COUNTER_BASE + 4 * k


def share_counter_address(edge, k):
    return SHARE_COUNTER_BASE + SHARE_COUNTER_STRIDE * edge + 4 * k


@dataclass(frozen=True)
class Field:
    """A range-checked field: low bit, width, lowest and highest value."""

    low: int
    width: int
    minimum: int
    maximum: int

    def value(self, word):
        return word >> self.low & ((1 << self.width) - 1)

    def accepts(self, word):
        return self.minimum <= self.value(word) <= self.maximum


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int = 0
    mask: int = 0
    fields: tuple = ()


def _repeat(count, step, width, minimum, maximum):
    return tuple(Field(step * i, width, minimum, maximum)
                 for i in range(count))


REGISTERS = (
    Register("ID", ID, "RO", ID_VALUE),
    Register("BUILD", BUILD, "RO"),
    Register("SIZES", SIZES, "RO"),
    Register("CTRL", CTRL, "RW", 0, TRACK_EN),
    Register("STATUS", STATUS, "RO"),
    Register("SL_MIN", SL_MIN, "RW", 0x24924, 0x3FFFF,
             _repeat(P.SUPERLAYERS, 3, 3, 4, 6)),
    Register("REGION_MIN", REGION_MIN, "RW", 0x888, 0xFFF,
             _repeat(P.REGIONS, 4, 4, 8, 12)),
    Register("DEAD_CREDIT", DEAD_CREDIT, "RW", 2, 0x7, (Field(0, 3, 0, 6),)),
    Register("FILTER", FILTER, "RW", 0x22, 0x73,
             (Field(0, 2, 1, 3), Field(4, 3, 0, 6))),
    Register("SLOPE_TOL", SLOPE_TOL, "RW", 7, 0xF),
    Register("LANE_TIMEOUT", LANE_TIMEOUT, "RW", 32, 0x3F,
             (Field(0, 6, 8, 40),)),
    Register("SCRUB_CTRL", SCRUB_CTRL, "RW", 0x101, 0xFF1,
             (Field(4, 8, 1, 255),)),
    Register("IRQ_STATUS", IRQ_STATUS, "W1C", 0, IRQ_MASK),
    Register("IRQ_ENABLE", IRQ_ENABLE, "RW", 0, IRQ_MASK),
    Register("SPY_TRIGGER", SPY_TRIGGER, "RW", 0, SUMMARY_MASK),
    Register("SPY_FRAME", SPY_FRAME, "RO"),
    Register("LOG_STATUS", LOG_STATUS, "RO"),
    Register("LOG_HEAD0", LOG_HEAD0, "RO"),
    Register("LOG_HEAD1", LOG_HEAD1, "RO"),
    Register("LOG_POP", LOG_POP, "WO"),
    Register("DRIFT_CTRL", DRIFT_CTRL, "RW", 0, TIME_EN | REFINE_EN),
    Register("SHARE_CTRL", SHARE_CTRL, "RW", 0, P.SHARE_CTRL_MASK),
    Register("WINDOW_CTRL", WINDOW_CTRL, "RW", 0, P.WINDOW_CTRL_MASK),
    Register("POLAR_CTRL", POLAR_CTRL, "RW", 0, POLAR_EN),
    Register("CALO_CTRL", CALO_CTRL, "RW", 0, CA.CTRL_MASK),
)
BY_OFFSET = {r.offset: r for r in REGISTERS}
BY_NAME = {r.name: r for r in REGISTERS}


def build_word(build):
    return build.wires | build.slopes << 16 | VERSION << 24


def sizes_word(build):
    return build.roads_per_bank | P.CLASSES << 16


def register_reset(build):
    """Reset value of every register by name (counters excluded)."""
    values = {r.name: r.reset for r in REGISTERS}
    values["BUILD"] = build_word(build)
    values["SIZES"] = sizes_word(build)
    return values


def is_register_space(address):
    return address < 0x1000


def is_table_window(address):
    return 0x1000 <= address < 0x80000


def is_spy_window(address):
    return 0x80000 <= address < 0x100000


def frame_summary(released, result, late=None):
    """Summary word of a released frame.

    late defaults to the release rule alone (released.late); pass the
    LATE_FRAMES decision when the output side made the frame late.
    """
    late = released.late if late is None else late
    flags = {
        SUM_LANE_ERROR: any(c in LANE_ERROR_CODES for c in released.lane_code),
        SUM_INPUT_GAP: released.gap is not None,
        SUM_RESTART: released.restart,
        SUM_LANE_SEQ: any(released.lane_seq),
        SUM_REGION_OVERFLOW: any(result.region_overflow),
        SUM_TRACK_OVERFLOW: result.track_overflow,
        SUM_ROAD_SEC: result.road_sec,
        SUM_ROAD_DED: result.road_ded,
        SUM_COEF_SEC: result.coef_sec,
        SUM_COEF_DED: result.coef_ded,
        SUM_LATE: late,
        SUM_POLAR_SEC: getattr(result, "polar_sec", False),
        SUM_POLAR_DED: getattr(result, "polar_ded", False),
    }
    summary = sum(int(bool(value)) << bit for bit, value in flags.items())
    halos = getattr(released, "halos", None) or ()
    for halo, bit in zip(halos, (SUM_LOWER_HALO, SUM_UPPER_HALO)):
        summary |= halo.cause << bit
    matching = getattr(result, "matching", None)
    if matching is not None:
        summary |= matching.summary_cause << SUM_CALO
    return summary


@dataclass
class LogEntry:
    kind: int
    word: int
    summary: int

    @property
    def head1(self):
        return 1 << 31 | self.kind << 28 | self.summary

    @property
    def head0(self):
        return self.word


SCRUB_KINDS = {"road": LOG_SCRUB_ROAD, "coef": LOG_SCRUB_COEF,
               "polar": LOG_SCRUB_POLAR}


def scrub_entry(store, ram, row, double):
    """Log entry of a scrub error in the road, coefficient or refinement table store."""
    kind = SCRUB_KINDS[store]
    return LogEntry(kind, ram << 16 | row, 2 if double else 1)


class RegisterFile:
    """Registers as the bus sees them, with the hardware-side updates.

    Bus side: write() and read() return the response as AXI-Lite would.
    Hardware side: count(), irq_event(), log_add() and end_cycle(). Within a
    cycle, apply bus writes first, then hardware events, then end_cycle(),
    so that an interrupt event beats a W1C of the same cycle, a pop and a new
    entry both take effect, and a counter clear beats a same-cycle event.
    """

    def __init__(self, build=P.LARGE, tables=None, spy=None):
        self.build = build
        self.tables = tables
        self.spy = spy
        self.values = register_reset(build)
        self.lane_counters = [[0] * len(LANE_COUNTERS)
                              for _ in range(COUNTED_LANES)]
        self.sector_counters = [0] * len(SECTOR_COUNTERS)
        self.share_counters = [[0] * len(SH.COUNTERS)
                               for _ in range(SH.EDGES)]
        self.calo_locked = False
        self.log = deque()
        self.log_lost = 0
        self.init_done = True
        self.pending = {"table": False, "mask": False}
        self.bank = {"table": 0, "mask": 0}
        self.lanes_locked = 0
        self.fifo_frames = 0
        self.commands = []
        self.clear_due = False

    # Bus side
    def write(self, address, data, strobe=FULL_STROBE):
        """Apply a bus write; return OKAY or SLVERR."""
        data &= MASK32
        if address & 3 or strobe != FULL_STROBE:
            return SLVERR
        if is_spy_window(address):
            return SLVERR
        if is_table_window(address):
            if self.tables is None:
                return SLVERR
            return self.tables.bus_write(address, data, self.bank,
                                         self.pending)
        register = BY_OFFSET.get(address)
        if register is None or register.access == "RO":
            return SLVERR
        if not all(f.accepts(data) for f in register.fields):
            return SLVERR
        if register.access == "W1C":
            self.values[register.name] &= ~data
        elif register.access == "WO":
            if self.log:
                self.log.popleft()
        else:
            self.values[register.name] = data & register.mask
        if register.name == "CTRL":
            self.command(data)
        return OKAY

    def command(self, data):
        """Act on the command bits of a CTRL write."""
        for bit, pair in ((TABLE_SWAP, "table"), (MASK_SWAP, "mask")):
            if data & bit and not self.pending[pair]:
                self.pending[pair] = True
        if data & COUNTER_CLEAR:
            self.clear_due = True
        if self.spy is not None:
            if data & SPY_ARM:
                self.spy.arm()
            if data & SPY_REQUEST:
                self.spy.request()
        self.commands.append(data & (TABLE_SWAP | MASK_SWAP | COUNTER_CLEAR
                                     | SPY_ARM | SPY_REQUEST))

    def read(self, address):
        """Return (data, response) of a bus read."""
        if address & 3:
            return 0, SLVERR
        if is_spy_window(address):
            if self.spy is None or not self.spy.mapped(address, self.build):
                return 0, SLVERR
            return self.spy.read(address), OKAY
        if is_table_window(address):
            if self.tables is None:
                return 0, SLVERR
            return self.tables.bus_read(address)
        value = self.register_value(address)
        return (0, SLVERR) if value is None else (value, OKAY)

    def register_value(self, address):
        """Value of a register-space address, None when unmapped."""
        lane_end = lane_counter_address(COUNTED_LANES, 0)
        if LANE_COUNTER_BASE <= address < lane_end:
            lane, k = divmod(address - LANE_COUNTER_BASE, LANE_COUNTER_STRIDE)
            k //= 4
            return self.lane_counters[lane][k] if k < len(LANE_COUNTERS) \
                else None
        if SECTOR_COUNTER_BASE <= address < sector_counter_address(
                len(SECTOR_COUNTERS)):
            return self.sector_counters[(address - SECTOR_COUNTER_BASE) // 4]
        share_end = share_counter_address(SH.EDGES, 0)
        if SHARE_COUNTER_BASE <= address < share_end:
            edge, k = divmod(address - SHARE_COUNTER_BASE,
                             SHARE_COUNTER_STRIDE)
            k //= 4
            return self.share_counters[edge][k] if k < len(SH.COUNTERS) \
                else None
        register = BY_OFFSET.get(address)
        if register is None:
            return None
        dynamic = {
            "STATUS": self.status_word,
            "SPY_FRAME": lambda: self.spy.frame if self.spy else 0,
            "LOG_STATUS": lambda: len(self.log) | self.log_lost << 16,
            "LOG_HEAD0": lambda: self.log[0].head0 if self.log else 0,
            "LOG_HEAD1": lambda: self.log[0].head1 if self.log else 0,
            "LOG_POP": lambda: 0,
        }
        if register.name in dynamic:
            return dynamic[register.name]()
        return self.values[register.name]

    def status_word(self):
        armed = bool(self.spy and self.spy.armed)
        frozen = bool(self.spy and self.spy.frozen)
        return (int(self.init_done) | int(self.pending["table"]) << 1
                | int(self.pending["mask"]) << 2 | self.bank["table"] << 3
                | self.bank["mask"] << 4 | int(armed) << 5 | int(frozen) << 6
                | (self.lanes_locked & 0x3F) << LANES_LOCKED_SHIFT
                | int(self.calo_locked) * CALO_LOCKED
                | (self.fifo_frames & 0x7F) << FIFO_FRAMES_SHIFT)

    @property
    def irq(self):
        return bool(self.values["IRQ_STATUS"] & self.values["IRQ_ENABLE"])

    @property
    def irq_status(self):
        return self.values["IRQ_STATUS"]

    # Hardware side
    def count(self, name, lane=None, amount=1):
        """Add to a lane counter (lane given) or a sector counter."""
        if lane is None:
            counters, index = self.sector_counters, SECTOR_COUNTERS.index(name)
        else:
            counters, index = self.lane_counters[lane], LANE_COUNTERS.index(
                name)
        counters[index] = min(counters[index] + amount, MASK32)

    def count_share(self, edge, name):
        """Add to a receive port's share counter."""
        counters = self.share_counters[edge]
        index = SH.COUNTERS.index(name)
        counters[index] = min(counters[index] + 1, MASK32)

    def share_counter(self, edge, name):
        return self.share_counters[edge][SH.COUNTERS.index(name)]

    def counter(self, name, lane=None):
        if lane is None:
            return self.sector_counters[SECTOR_COUNTERS.index(name)]
        return self.lane_counters[lane][LANE_COUNTERS.index(name)]

    def irq_event(self, cause):
        self.values["IRQ_STATUS"] |= 1 << cause

    def log_add(self, entry):
        """Add an entry; return False when it was lost."""
        if len(self.log) < LOG_DEPTH:
            self.log.append(entry)
            return True
        self.log_lost = min(self.log_lost + 1, LOG_LOST_MAX)
        self.irq_event(IRQ_LOG_LOST)
        return False

    def swap_done(self, pair):
        """The last frame on the old bank has left; the swap completes."""
        self.pending[pair] = False

    def swap_taken(self, pair):
        """A release took the pending swap: the shadow bank is active."""
        self.bank[pair] ^= 1

    def end_cycle(self):
        """Close a cycle: a counter clear wins over the cycle's events."""
        if self.clear_due:
            self.lane_counters = [[0] * len(LANE_COUNTERS)
                                  for _ in range(COUNTED_LANES)]
            self.sector_counters = [0] * len(SECTOR_COUNTERS)
            self.share_counters = [[0] * len(SH.COUNTERS)
                                   for _ in range(SH.EDGES)]
            self.clear_due = False

    def counters_by_name(self):
        """Return ({sector name: value}, [{lane name: value}] per lane)."""
        return (dict(zip(SECTOR_COUNTERS, self.sector_counters)),
                [dict(zip(LANE_COUNTERS, lane))
                 for lane in self.lane_counters])

    def share_counters_by_name(self):
        """Return [{share counter name: value}] per receive port."""
        return [dict(zip(SH.COUNTERS, port)) for port in self.share_counters]
