"""Build constants, default shift table and register defaults."""

from dataclasses import dataclass

import numpy as np

LANES = 6
SUPERLAYERS = 6
LAYERS = 6
REGIONS = 3
BEAT_BITS = 64
PHI_OFFSETS = 16
PHI_CENTER = 8
SEG_CAP = 8
TRACK_CAP = 16
ROAD_ENTRIES = 8
CLASSES = 1024
COEFS = 21
COEF_WORDS = 11
CODES = 3
FIT_TERMS = 6
FIT_FRAC = 8
SUBCELL_BITS = 4
FIT_SCALE = FIT_FRAC + SUBCELL_BITS
OFFSET_BITS = 9
CODE_BITS = 16

# Default shift patterns, ordered by slope, layer 0 as reference
DEFAULT_PATTERNS = (
    (0, 0, 0, -1, -1, -2),
    (0, -1, -1, -2, -2, -2),
    (0, -1, 0, -1, -1, -2),
    (0, -1, -1, -2, -1, -2),
    (0, 0, 0, -1, -1, -1),
    (0, -1, -1, -1, -1, -2),
    (0, -1, 0, -1, -1, -1),
    (0, 0, 0, -1, 0, -1),
    (0, 0, 0, 0, 0, -1),
    (0, -1, -1, -1, -1, -1),
    (0, -1, 0, -1, 0, -1),
    (0, 0, 0, 0, 0, 0),
    (0, -1, 0, -1, 0, 0),
    (0, 0, 0, 0, 1, 0),
    (0, -1, 0, 0, 0, 0),
    (0, 0, 1, 0, 1, 0),
)


@dataclass(frozen=True)
class Build:
    """One build of the block (large or small)."""

    name: str
    wires: int
    slopes: int
    slope_min: float
    slope_max: float

    @property
    def positions(self):
        return self.wires // 2

    @property
    def slope_bins(self):
        return self.slopes // 2

    @property
    def beats_per_layer(self):
        return self.wires // BEAT_BITS

    @property
    def hit_beats(self):
        return LAYERS * self.beats_per_layer

    @property
    def roads_per_bank(self):
        return self.positions * self.slope_bins * ROAD_ENTRIES

    def default_shift_table(self):
        """Return the default table as an int8 array [slopes, layers]."""
        return np.array(DEFAULT_PATTERNS[: self.slopes], dtype=np.int8)


LARGE = Build("large", 256, 16, -0.29, 0.10)
SMALL = Build("small", 128, 8, -0.26, -0.17)
BUILDS = {"large": LARGE, "small": SMALL}


def default_config():
    """Return the datapath registers at their reset values."""
    return {
        "sl_min": [4] * SUPERLAYERS,
        "region_min": [8] * REGIONS,
        "dead_credit": 2,
        "bleed": 2,
        "filter_min": 2,
        "slope_tol": 7,
        "track_on": False,
        "refine_on": False,
        "polar_on": False,
        "share_ctrl": 0,
        "window_ctrl": 0,
        "calo_ctrl": 0,
    }


def pack_shift_pattern(offsets):
    """Pack six signed offsets into the 18-bit table word (layer l at 3l)."""
    word = 0
    for layer, offset in enumerate(offsets):
        word |= (int(offset) & 0x7) << (3 * layer)
    return word


def unpack_shift_pattern(word):
    """Unpack an 18-bit table word into six signed offsets."""
    offsets = []
    for layer in range(LAYERS):
        field = (word >> (3 * layer)) & 0x7
        offsets.append(field - 8 if field & 0x4 else field)
    return tuple(offsets)


REGISTER_DEFAULTS = {"SL_MIN": 0x24924, "REGION_MIN": 0x888, "DEAD_CREDIT": 2,
                     "FILTER": 0x22, "SLOPE_TOL": 7, "CTRL": 0, "DRIFT_CTRL": 0,
                     "SHARE_CTRL": 0, "WINDOW_CTRL": 0, "POLAR_CTRL": 0,
                     "CALO_CTRL": 0}

# DRIFT_CTRL bits
TIME_EN = 1 << 0
REFINE_EN = 1 << 1

# POLAR_CTRL bits
POLAR_EN = 1 << 0

# CALO_CTRL: EN in bit 0, MOM_SHIFT in bits 7:4, E_MIN in bits 31:16
CALO_CTRL_MASK = 0xFFFF00F1

# SHARE_CTRL: SEND_EN, RECV_LOWER_EN, RECV_UPPER_EN
SHARE_CTRL_MASK = 0x7

# WINDOW_CTRL fields
TWO_FRAME_EN = 1 << 0
POS_TOL_SHIFT = 4
PHI_TOL_SHIFT = 8
TOL_MASK = 0x3
WINDOW_CTRL_MASK = (TWO_FRAME_EN | TOL_MASK << POS_TOL_SHIFT
                    | TOL_MASK << PHI_TOL_SHIFT)


def window_fields(value):
    """Return (two-frame enable, D_pos, D_phi) of a WINDOW_CTRL value."""
    return (bool(value & TWO_FRAME_EN), value >> POS_TOL_SHIFT & TOL_MASK,
            value >> PHI_TOL_SHIFT & TOL_MASK)


def window_ctrl(enable=True, pos_tol=1, phi_tol=2):
    """WINDOW_CTRL value of the given fields."""
    return (int(enable) | (pos_tol & TOL_MASK) << POS_TOL_SHIFT
            | (phi_tol & TOL_MASK) << PHI_TOL_SHIFT)


def config_from_registers(registers, init_done=True):
    """Decode the datapath registers (name to value) into a config dict."""
    values = dict(REGISTER_DEFAULTS, **registers)
    return {
        "sl_min": [values["SL_MIN"] >> (3 * s) & 7 for s in range(SUPERLAYERS)],
        "region_min": [values["REGION_MIN"] >> (4 * r) & 15
                       for r in range(REGIONS)],
        "dead_credit": values["DEAD_CREDIT"] & 7,
        "bleed": values["FILTER"] & 3,
        "filter_min": values["FILTER"] >> 4 & 7,
        "slope_tol": values["SLOPE_TOL"] & 15,
        "track_on": bool(values["CTRL"] & 1) and init_done,
        "refine_on": bool(values["DRIFT_CTRL"] & REFINE_EN),
        "polar_on": bool(values["POLAR_CTRL"] & POLAR_EN),
        "share_ctrl": values["SHARE_CTRL"] & SHARE_CTRL_MASK,
        "window_ctrl": values["WINDOW_CTRL"] & WINDOW_CTRL_MASK,
        "calo_ctrl": values["CALO_CTRL"] & CALO_CTRL_MASK,
    }
