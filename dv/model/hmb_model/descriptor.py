# =============================================================================
# descriptor.py : memory descriptor and build table access
# =============================================================================

import importlib.util
import math
import pathlib
from dataclasses import dataclass

REPO = pathlib.Path(__file__).resolve().parents[3]
BUILD_SCRIPT = REPO / "rtl" / "build" / "gen_build_pkg.py"


def clog2(value):
    return max(1, math.ceil(math.log2(value))) if value > 1 else 1


@dataclass(frozen=True)
class Descriptor:
    rows: int
    mux_log2: int
    width: int
    read_lat: int = 1
    distance: int = 0
    spare_rows: int = 4
    spare_cols: int = 4
    row_mask: int = 0
    col_mask: int = 0
    row_twist: int = 0
    weight: int = 0
    chain: int = 0

    @property
    def words(self):
        return self.rows << self.mux_log2

    @property
    def mux(self):
        return 1 << self.mux_log2

    @property
    def row_bits(self):
        return clog2(self.rows)

    @property
    def io_bits(self):
        return clog2(self.width)

    @property
    def img_len(self):
        return (self.spare_rows * (1 + self.row_bits)
                + self.spare_cols * (1 + self.io_bits))

    def logical_row(self, row):
        return row ^ self.row_mask ^ (self.row_twist & (row >> 1) & 1)

    def logical_col(self, col):
        return col ^ self.col_mask

    def address(self, row, col):
        return (row << self.mux_log2) | col

    def split(self, address):
        return address >> self.mux_log2, address & (self.mux - 1)


# =============================================================================
# Build tables
# =============================================================================
def _load_builds():
    spec = importlib.util.spec_from_file_location("gen_build_pkg", BUILD_SCRIPT)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.BUILDS


BUILDS = _load_builds()


def build_descriptors(build="test"):
    return [Descriptor(*collar) for collar in BUILDS[build]["collars"]]


def descriptor(collar, build="test"):
    return Descriptor(*BUILDS[build]["collars"][collar])
