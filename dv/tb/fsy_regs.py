"""Register addresses read from the C register header."""

import re
from pathlib import Path

from fsymodel import calo as CA

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "sw" / "fsy_regs.h"

DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*(/[/*].*)?$")
NUMBER_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
SAFE = re.compile(r"^[\w\s()+\-*/<>|&~^]*$")
CAST = re.compile(r"\(\s*(?:const\s+)?(?:volatile\s+)?u?int\d+_t\s*\*?\s*\)")


class RegisterHeader:
    """The #define values of the header, evaluated as integers."""

    def __init__(self, path=HEADER):
        if not Path(path).is_file():
            raise FileNotFoundError(f"register header {path} is missing")
        self.path = Path(path)
        self.values = {}
        self.macros = {}
        raw = {}
        functions = {}
        text = self.path.read_text().replace("\\\n", " ")
        for line in text.splitlines():
            match = DEFINE.match(line)
            if not match:
                continue
            name, _, args, body = match.group(1), match.group(2), match.group(3), match.group(4)
            body = NUMBER_SUFFIX.sub(r"\1", CAST.sub("", body))
            if args is not None:
                functions[name] = ([a.strip() for a in args.split(",") if a.strip()], body)
            else:
                raw[name] = body
        for name in raw:
            value = self._evaluate(raw[name], raw, {})
            if value is not None:
                self.values[name] = value
        for name, (args, body) in functions.items():
            self.macros[name] = self._function(args, body, raw)

    def _evaluate(self, body, raw, bound, depth=0):
        if depth > 8 or not SAFE.match(body):
            return None

        # Replace names by their values
        def substitute(match):
            word = match.group(0)
            if word in bound:
                return f"({bound[word]})"
            if word in raw:
                value = self._evaluate(raw[word], raw, bound, depth + 1)
                return "None" if value is None else f"({value})"
            if re.fullmatch(r"0[xX][0-9a-fA-F]+|\d+", word):
                return word
            return "None"

        text = re.sub(r"\b\w+\b", substitute, body).replace("/", "//")
        if "None" in text:
            return None
        try:
            return int(eval(text, {"__builtins__": {}}, {}))
        except Exception:
            return None

    def _function(self, args, body, raw):
        def call(*values):
            result = self._evaluate(body, raw, dict(zip(args, values)))
            if result is None:
                raise ValueError(f"cannot evaluate macro body {body!r}")
            return result
        return call

    def find(self, *names):
        """Return the value of the first define that matches a register name."""
        for name in names:
            for candidate in (name, f"FSY_{name}", f"FSY_REG_{name}", f"FSY_{name}_OFFSET",
                              f"FSY_{name}_ADDR", f"FSY_REG_{name}_OFFSET", f"FSY_{name}_REG"):
                if candidate in self.values:
                    return self.values[candidate]
        raise KeyError(f"register {names[0]} is not in {self.path.name}")

    def find_macro(self, *names):
        for name in names:
            for candidate in (name, f"FSY_{name}", f"FSY_REG_{name}"):
                if candidate in self.macros:
                    return self.macros[candidate]
        return None


class Registers:
    """Register and window addresses of the block."""

    NAMES = ("ID", "BUILD", "SIZES", "CTRL", "STATUS", "SL_MIN", "REGION_MIN", "DEAD_CREDIT",
             "FILTER", "SLOPE_TOL", "LANE_TIMEOUT", "SCRUB_CTRL", "IRQ_STATUS", "IRQ_ENABLE",
             "SPY_TRIGGER", "SPY_FRAME", "LOG_STATUS", "LOG_HEAD0", "LOG_HEAD1", "LOG_POP",
             "POLAR_CTRL")
    MACROS = {"lane_counter": "LANE_COUNTER", "sector_counter": "SECTOR_COUNTER",
              "shift_word": "SHIFT_WORD", "mask_word": "MASK_WORD", "road_word": "ROAD_WORD",
              "coef_word": "COEF_WORD", "spy_hit_word": "SPY_HIT_WORD",
              "spy_segment_word": "SPY_SEGMENT_WORD", "spy_list_word": "SPY_LIST_WORD",
              "spy_status_word": "SPY_STATUS_WORD", "polar_word": "POLAR_WORD",
              "polar_bin_word": "POLAR_BIN_WORD"}

    def __init__(self, header=None):
        self.header = header or RegisterHeader()
        for name in self.NAMES:
            setattr(self, name, self.header.find(name))
        for attribute, macro in self.MACROS.items():
            function = self.header.find_macro(macro)
            if function is None:
                raise KeyError(f"the register header has no macro FSY_{macro}")
            setattr(self, attribute, function)


# Sector counter names in index order
SECTOR_COUNTERS = ("FRAMES_RELEASED", "FRAMES_DISCARDED", "INPUT_GAPS", "RESTARTS",
                   "FIFO_DROPPED", "GAP_MERGES", "REGION_OVERFLOWS", "TRACK_OVERFLOWS",
                   "ROAD_SEC", "ROAD_DED", "COEF_SEC", "COEF_DED", "FIFO_SEC", "FIFO_DED",
                   "SPY_SEC", "SPY_DED", "SCRUB_SEC", "SCRUB_DED", "LATE_FRAMES", "FRAMES_SENT",
                   "TRACKS_SENT", "UNION_FRAMES", "UNION_MISSES", "REPEATS", "POLAR_SEC",
                   "POLAR_DED", "CALO_ABSENT", "CALO_LATE", "CALO_REPLACED", "TRACKS_MATCHED")
CALO_COUNTERS = SECTOR_COUNTERS[-4:]

# Interrupt causes in bit order
IRQ_CAUSES = ("lane error", "input-loss gap", "FIFO drop", "overflow", "corrected ECC",
              "uncorrectable ECC", "log entry lost", "spy frozen", "late frame",
              "sequence or restart", "cadence", "halo", "clusters absent")


class HeaderValues(dict):
    """Values found in the header, else the specification's value from `defaults`.

    A value that the header gives must equal the default. A name with neither fails where a
    test first uses it.
    """

    def __init__(self, header, names, defaults=None):
        super().__init__()
        self.header = header
        self.missing = {}
        self.from_header = set()
        defaults = defaults or {}
        for key, candidates in names.items():
            try:
                self[key] = header.find(*candidates)
                self.from_header.add(key)
            except KeyError as error:
                if key in defaults:
                    self[key] = defaults[key]
                else:
                    self.missing[key] = str(error)
                continue
            if key in defaults and self[key] != defaults[key]:
                raise ValueError(f"the register header gives {key} as {self[key]:#x}, the "
                                 f"specification {defaults[key]:#x}")

    def __missing__(self, key):
        raise KeyError(self.missing.get(key, f"{key} is not in the register header"))


# Bits from the header
_HEADER = RegisterHeader()
SECTOR = HeaderValues(_HEADER, {name: (f"CNT_{name}",) for name in SECTOR_COUNTERS},
                      {name: SECTOR_COUNTERS.index(name) for name in CALO_COUNTERS})
TRACK_EN = _HEADER.find("CTRL_TRACK_EN")
TABLE_SWAP = _HEADER.find("CTRL_TABLE_SWAP")
MASK_SWAP = _HEADER.find("CTRL_MASK_SWAP")
COUNTER_CLEAR = _HEADER.find("CTRL_COUNTER_CLEAR")
SPY_ARM = _HEADER.find("CTRL_SPY_ARM")
SPY_REQUEST = _HEADER.find("CTRL_SPY_REQUEST")
INIT_DONE = _HEADER.find("STATUS_INIT_DONE")
TABLE_SWAP_PENDING = _HEADER.find("STATUS_TABLE_SWAP_PENDING")
MASK_SWAP_PENDING = _HEADER.find("STATUS_MASK_SWAP_PENDING")
SPY_FROZEN = _HEADER.find("STATUS_SPY_FROZEN")
FIFO_FRAMES_SHIFT = _HEADER.find("STATUS_FIFO_FRAMES_SHIFT")
LOG_ENTRIES = _HEADER.find("LOG_ENTRIES")
LOG_COUNT_MASK = _HEADER.find("LOG_STATUS_COUNT_MASK")
LOG_VALID = _HEADER.find("LOG_HEAD1_VALID")
LANE_COUNTER_NAMES = ("CRC", "TIMEOUTS", "SEQUENCE", "CADENCE", "OVERRUN", "LATE", "SKEWED",
                      "MISALIGNED")
LANE_INDEX = [_HEADER.find(f"LANE_{name}") for name in LANE_COUNTER_NAMES]

DRIFT_CTRL = _HEADER.find("DRIFT_CTRL")
TIME_EN = _HEADER.find("DRIFT_CTRL_TIME_EN")
REFINE_EN = _HEADER.find("DRIFT_CTRL_REFINE_EN")

POLAR_CTRL = _HEADER.find("POLAR_CTRL")
POLAR_EN = _HEADER.find("POLAR_CTRL_EN")
SUMMARY_POLAR_SEC = _HEADER.find("SUMMARY_POLAR_SEC")
SUMMARY_POLAR_DED = _HEADER.find("SUMMARY_POLAR_DED")
LOG_KIND_SCRUB_POLAR = _HEADER.find("LOG_KIND_SCRUB_POLAR")

WINDOW_CTRL = _HEADER.find("WINDOW_CTRL")
TWO_FRAME_EN = _HEADER.find("WINDOW_CTRL_TWO_FRAME_EN")
POS_TOL_SHIFT = _HEADER.find("WINDOW_CTRL_POS_TOL_SHIFT")
PHI_TOL_SHIFT = _HEADER.find("WINDOW_CTRL_PHI_TOL_SHIFT")
WINDOW_CTRL_MASK = (TWO_FRAME_EN | _HEADER.find("WINDOW_CTRL_POS_TOL_MASK")
                    | _HEADER.find("WINDOW_CTRL_PHI_TOL_MASK"))


def window_ctrl(enable=True, pos_tol=1, phi_tol=2):
    """WINDOW_CTRL word of the given fields."""
    return (TWO_FRAME_EN if enable else 0) | pos_tol << POS_TOL_SHIFT | phi_tol << PHI_TOL_SHIFT

# Cluster matching, looked up when first used so that a header without them fails only its users
CALO = HeaderValues(_HEADER, {
    "CALO_CTRL": ("CALO_CTRL",),
    "EN": ("CALO_CTRL_EN",),
    "MOM_SHIFT_SHIFT": ("CALO_CTRL_MOM_SHIFT_SHIFT",),
    "E_MIN_SHIFT": ("CALO_CTRL_E_MIN_SHIFT",),
    "STATUS_CALO_LOCKED": ("STATUS_CALO_LOCKED", "STATUS_CALO_LANE_LOCKED"),
    "CALO_LANE": ("CALO_LANE", "LANE_CALO"),
}, {"CALO_CTRL": CA.CTRL_ADDRESS, "EN": CA.EN, "MOM_SHIFT_SHIFT": CA.MOM_SHIFT_SHIFT,
    "E_MIN_SHIFT": CA.E_MIN_SHIFT, "STATUS_CALO_LOCKED": 1 << 14, "CALO_LANE": CA.LANE_ID})


def calo_ctrl(enable=True, mom_shift=0, e_min=0):
    """CALO_CTRL word of the given fields."""
    return ((CALO["EN"] if enable else 0) | mom_shift << CALO["MOM_SHIFT_SHIFT"]
            | e_min << CALO["E_MIN_SHIFT"])


def calo_counter(regs, name):
    """Address of CALO_ABSENT, CALO_LATE, CALO_REPLACED or TRACKS_MATCHED."""
    return regs.sector_counter(SECTOR[name])
