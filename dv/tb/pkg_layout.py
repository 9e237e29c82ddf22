# Package constants and packed layouts

import functools
import math
import os
import re
from dataclasses import dataclass
from pathlib import Path

from fsymodel import params as P

REPO = Path(__file__).resolve().parents[2]
PACKAGE = Path("rtl") / "fsy_pkg.sv"

CONSTANT = re.compile(r"localparam\s+int(?:\s+unsigned)?\s+(\w+)\s*=\s*([^;]+);")
ENUM = re.compile(r"typedef\s+enum\s+logic\s*(\[[^\]]+\])\s*\{[^}]*\}\s*(\w+)\s*;", re.S)
STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
ALIAS = re.compile(r"typedef\s+(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;")
FIELD = re.compile(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;")
RANGE = re.compile(r"\[([^:\]]+):([^\]]+)\]")


@dataclass(frozen=True)
class Field:
    name: str
    kind: str
    low: int
    width: int
    element: int


@dataclass(frozen=True)
class Layout:
    name: str
    width: int
    fields: tuple = ()

    def field(self, name):
        for item in self.fields:
            if item.name == name:
                return item
        raise KeyError(f"{self.name} has no field {name}")


class Package:
    """Constants and layouts of one build of the package."""

    def __init__(self, text, small):
        self.constants = {}
        self.layouts = {"logic": Layout("logic", 1)}
        for kind, match in scan(select_build(strip_comments(text), small)):
            if kind == "constant":
                self.add_constant(*match.groups())
            elif kind == "enum":
                self.layouts[match[2]] = Layout(match[2], self.range_width(match[1]))
            elif kind == "struct":
                self.add_struct(match[2], match[1])
            else:
                base, dims, name = match.groups()
                if base in self.layouts:
                    self.layouts[name] = Layout(name, self.layouts[base].width * self.dims_width(dims))

    def __getitem__(self, name):
        return self.constants[name]

    def evaluate(self, expression):
        python = expression.replace("$clog2", "clog2").replace("/", "//")
        names = dict(self.constants, clog2=lambda value: max(0, math.ceil(math.log2(value))))
        return int(eval(python, {"__builtins__": {}}, names))

    def add_constant(self, name, expression):
        try:
            self.constants[name] = self.evaluate(expression)
        except (NameError, SyntaxError):
            pass

    def range_width(self, text):
        high, low = RANGE.match(text.strip()).groups()
        return abs(self.evaluate(high) - self.evaluate(low)) + 1

    def dims_width(self, dims):
        width = 1
        for high, low in RANGE.findall(dims):
            width *= abs(self.evaluate(high) - self.evaluate(low)) + 1
        return width

    def add_struct(self, name, body):
        # Declare fields most significant first, as SystemVerilog does
        declared = []
        for kind, dims, field_name in FIELD.findall(body):
            base = self.layouts[kind].width
            element = base * self.dims_width(RANGE.sub("", dims, count=1)) if dims else base
            declared.append((field_name, kind, base * self.dims_width(dims), element))
        fields, low = [], 0
        for field_name, kind, width, element in reversed(declared):
            fields.append(Field(field_name, kind, low, width, element))
            low += width
        self.layouts[name] = Layout(name, low, tuple(fields))

    def layout(self, name):
        return self.layouts[name]

    def width(self, name):
        return self.layouts[name].width

    def pack(self, name, values=None):
        """Pack a dict of field values; a struct field takes a dict and an array field a list."""
        layout = self.layouts[name]
        word = 0
        for field_name, value in (values or {}).items():
            item = layout.field(field_name)
            word |= self.pack_field(item, value) << item.low
        return word

    def pack_field(self, item, value):
        if isinstance(value, dict):
            return self.pack(item.kind, value)
        if isinstance(value, (list, tuple)):
            assert len(value) * item.element == item.width, \
                f"{len(value)} elements for field {item.name} of {item.width // item.element}"
            return sum((int(element) & ((1 << item.element) - 1)) << (index * item.element)
                       for index, element in enumerate(value))
        assert 0 <= int(value) < 1 << item.width, f"{value} does not fit field {item.name}"
        return int(value)

    def unpack(self, name, word):
        """Return the top-level fields of a packed word as a dict of integers."""
        return {item.name: word >> item.low & ((1 << item.width) - 1)
                for item in self.layouts[name].fields}


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


def select_build(text, small):
    """Keep the branch of every `ifdef FSY_SMALL that the build takes."""
    pattern = re.compile(r"`ifdef\s+FSY_SMALL(.*?)(?:`else(.*?))?`endif", re.S)
    return pattern.sub(lambda match: match[1] if small else (match[2] or ""), text)


def scan(text):
    """Yield the declarations in source order, so that every name is known before its use."""
    found = []
    for kind, pattern in (("constant", CONSTANT), ("enum", ENUM), ("struct", STRUCT), ("alias", ALIAS)):
        found += [(match.start(), kind, match) for match in pattern.finditer(text)]
    for _, kind, match in sorted(found, key=lambda entry: entry[0]):
        yield kind, match


@functools.cache
def load(build):
    """Package of the large or small build, from the RTL tree that the run simulates."""
    root = Path(os.environ.get("FSY_RTL_ROOT", REPO))
    return Package((root / PACKAGE).read_text(), small=build == "small")


def cfg_fields(cfg):
    """cfg_t fields of a model configuration dict."""
    enable, pos_tol, phi_tol = P.window_fields(cfg.get("window_ctrl", 0))
    return {
        "window": {"two_frame": int(enable), "pos_tol": pos_tol, "phi_tol": phi_tol},
        "sl_min": list(cfg["sl_min"]),
        "region_min": list(cfg["region_min"]),
        "dead_credit": cfg["dead_credit"],
        "bleed": cfg["bleed"],
        "filter_min": cfg["filter_min"],
        "slope_tol": cfg["slope_tol"],
        "track_on": int(cfg["track_on"]),
        "refine_on": int(cfg["refine_on"]),
        "share": cfg.get("share_ctrl", 0),
    }


def frame_ctl(package, cfg, slot, mask_bank=0, table_bank=0, union_formed=False):
    """Packed frame_ctl_t of a frame with a model configuration dict."""
    return package.pack("frame_ctl_t", {
        "slot": slot, "union_formed": int(union_formed), "mask_bank": mask_bank,
        "table_bank": table_bank, "cfg": cfg_fields(cfg)})
