#!/usr/bin/env python3
# =============================================================================
# gen_build_pkg.py : writes the constant descriptor table of each build
# =============================================================================
"""Write rtl/build/<build>/hmb_build_pkg.sv for every build.

The output files are generated and committed. Edit the tables here and rerun
`python3 rtl/build/gen_build_pkg.py`.
"""

import math
import pathlib
import random

HERE = pathlib.Path(__file__).resolve().parent

# fields: rows, mux_log2, width, read_lat, distance, spare_rows, spare_cols,
#         row_mask, col_mask, row_twist, weight, chain

# -----------------------------------------------------------------------------
# test build
# -----------------------------------------------------------------------------
TEST = dict(
    slots=8,
    fanout=4,
    branch=[0, 1, 2, 0],
    fuse_records=256,
    collars=[
        (16, 0, 8, 1, 0, 4, 4, 0x0, 0x0, 0, 10, 0),
        (12, 1, 16, 2, 1, 4, 4, 0x3, 0x1, 1, 12, 1),
        (20, 2, 32, 3, 2, 2, 2, 0x0, 0x2, 0, 20, 2),
        (32, 1, 144, 1, 3, 4, 4, 0x5, 0x0, 0, 40, 3),
        (24, 2, 12, 2, 4, 3, 1, 0x4, 0x3, 1, 8, 0),
        (40, 0, 20, 3, 5, 1, 3, 0x0, 0x0, 0, 8, 1),
        (64, 4, 32, 1, 6, 4, 4, 0x1F, 0x5, 0, 30, 2),
        (1024, 4, 64, 2, 6, 4, 4, 0x0, 0x0, 0, 60, 3),
        (1, 4, 7, 3, 2, 1, 4, 0x0, 0x7, 0, 6, 0),
        (28, 1, 24, 1, 3, 2, 4, 0x3, 0x1, 1, 6, 1),
        (48, 2, 4, 2, 4, 4, 2, 0xF, 0x0, 0, 16, 2),
        (36, 0, 16, 3, 6, 4, 4, 0x0, 0x0, 0, 10, 3),
        (16, 1, 8, 1, 0, 4, 4, 0x0, 0x0, 0, 4, 0),
        (44, 0, 10, 2, 1, 4, 4, 0x3, 0x0, 1, 4, 1),
        (1, 0, 48, 3, 2, 2, 4, 0x0, 0x0, 0, 12, 2),
        (60, 1, 36, 1, 5, 4, 4, 0x3, 0x1, 0, 12, 3),
    ],
)

# -----------------------------------------------------------------------------
# pnr build
# -----------------------------------------------------------------------------
PNR = dict(
    slots=2,
    fanout=4,
    branch=[0, 1, 1, 2],
    fuse_records=256,
    collars=[
        (16, 0, 8, 1, 0, 4, 4, 0, 0, 0, 4, 0),
        (32, 1, 16, 2, 1, 4, 4, 0, 0, 0, 4, 1),
        (64, 2, 32, 3, 2, 4, 4, 0, 0, 0, 8, 2),
        (64, 4, 32, 1, 3, 4, 4, 0, 0, 0, 8, 3),
        (20, 1, 16, 1, 1, 2, 2, 0, 0, 0, 4, 0),
        (128, 3, 32, 2, 2, 4, 4, 0, 0, 0, 8, 1),
        (40, 0, 12, 3, 3, 4, 4, 0, 0, 0, 4, 2),
        (256, 2, 32, 1, 4, 4, 4, 0, 0, 0, 8, 3),
        (32, 2, 32, 2, 1, 4, 4, 0, 0, 0, 8, 0),
        (24, 1, 8, 3, 2, 4, 4, 0, 0, 0, 4, 1),
        (64, 1, 24, 1, 3, 4, 4, 0, 0, 0, 4, 2),
        (16, 4, 32, 2, 4, 4, 4, 0, 0, 0, 8, 3),
        (96, 2, 16, 1, 2, 4, 4, 0, 0, 0, 4, 0),
        (48, 3, 32, 2, 3, 4, 4, 0, 0, 0, 8, 1),
        (8, 1, 8, 3, 4, 4, 4, 0, 0, 0, 4, 2),
        (256, 2, 32, 1, 6, 4, 4, 0, 0, 0, 8, 3),
    ],
)


def load_collars():
    """256 collars with 72-bit repair images, collars 0 to 20 one per distance
    and read latency pair."""
    out = []
    for cid in range(256):
        lat = 1 + cid % 3
        dist = (cid // 3) % 7
        out.append((2048, 0, 32, lat, dist, 4, 4, 0, 0, 0, 4, cid % 4))
    return out


LOAD = dict(slots=8, fanout=16, branch=[0] * 16, fuse_records=1024,
            collars=load_collars())


def sweep_collars():
    """The load build's collars with 16x8 memories, and 2048 rows in collar
    0x93 so that its row records have as many 1s as on the load build."""
    out = []
    for cid, collar in enumerate(load_collars()):
        rows = 2048 if cid == 0x93 else 16
        out.append((rows, 0, 8) + collar[3:])
    return out


# Test runs are short on this build, because its memories are small and the
# SRAM models cost little to compile.
SWEEP = dict(slots=8, fanout=16, branch=[0] * 16, fuse_records=1024,
             collars=sweep_collars())


def full_collars():
    """256 mixed collars up to 16K words and 144 bits, images of 72 bits or less."""
    rng = random.Random(7)
    shapes = [
        (1024, 4, 64),
        (256, 4, 144),
        (512, 2, 72),
        (256, 1, 32),
        (128, 2, 16),
        (64, 3, 128),
        (1000, 0, 40),
        (48, 2, 24),
    ]
    out = []
    for cid in range(256):
        rows, mux, width = shapes[cid % len(shapes)]
        lat = 3 if width == 144 else 1 + rng.randrange(3)
        group = cid // 16
        dist = 6 if width == 144 else 2 + (group % 5)
        out.append((rows, mux, width, lat, dist, 4, 4, 0, 0, 0,
                    4 + width // 16, cid % 4))
    return out


FULL = dict(slots=8, fanout=16,
            branch=[2 + (g % 5) if g % 8 != 1 else 2 for g in range(16)],
            fuse_records=1024, collars=full_collars())

BUILDS = dict(test=TEST, pnr=PNR, load=LOAD, sweep=SWEEP, full=FULL)


def clog2(value):
    return max(1, math.ceil(math.log2(value))) if value > 1 else 1


# FUSE_STATUS.NEXT and BAD are 11 bits wide and reach FUSE_RECORDS itself
FUSE_COUNT_W = 11


def check(name, build):
    ids = range(len(build["collars"]))
    assert build["fuse_records"] < 1 << FUSE_COUNT_W, name
    for cid in ids:
        rows, mux, width, lat, dist, srow, scol, rmask, cmask, twist, weight, chain = build["collars"][cid]
        words = rows << mux
        leaf = cid // build["fanout"]
        assert 1 <= words <= 16384, (name, cid)
        assert 1 <= width <= 144 and 1 <= lat <= 3, (name, cid)
        assert build["branch"][leaf] <= dist <= 6, (name, cid)
        assert srow <= 4 and scol <= 4, (name, cid)
        assert cmask < (1 << mux) or cmask == 0, (name, cid)
        for row in range(rows):
            log_row = row ^ rmask
            if twist:
                log_row ^= (row >> 1) & 1
            assert log_row < rows, (name, cid, row)
        assert image_len(build["collars"][cid]) <= 80, (name, cid)


def image_len(collar):
    rows, _, width, _, _, srow, scol = collar[:7]
    return srow * (1 + clog2(rows)) + scol * (1 + clog2(width))


def render(name, build):
    collars = build["collars"]
    count = len(collars)
    lines = []
    add = lines.append
    add("// " + "=" * 77)
    add("// hmb_build_pkg.sv : %s build descriptor table (generated)" % name)
    add("// " + "=" * 77)
    add("// Generated by rtl/build/gen_build_pkg.py. Do not edit.")
    add("")
    add("package hmb_build_pkg;")
    add("  import hmb_pkg::*;")
    add("")
    add("  localparam string       BUILD_NAME   = \"%s\";" % name)
    add("  localparam int unsigned NUM_COLLARS  = %d;" % count)
    add("  localparam int unsigned NUM_SLOTS    = %d;" % build["slots"])
    add("  localparam int unsigned LEAF_FANOUT  = %d;" % build["fanout"])
    add("  localparam int unsigned NUM_LEAVES   = %d;" % len(build["branch"]))
    add("  localparam int unsigned PORT_DW      = %d;" % max(c[2] for c in collars))
    add("  localparam int unsigned PORT_AW      = %d;" % max(clog2(c[0] << c[1]) for c in collars))
    add("  localparam int unsigned PORT_MDW     = PORT_DW + SPARE_COLS;")
    add("  localparam int unsigned FUSE_RECORDS = %d;" % build["fuse_records"])
    add("  localparam int unsigned FUSE_AW      = %d;" % clog2(build["fuse_records"]))
    add("")
    add("  // " + "=" * 75)
    add("  // Descriptor table")
    add("  // " + "=" * 75)
    add("  function automatic desc_t desc_of(input logic [COLLAR_W-1:0] id);")
    add("    desc_t d;")
    add("    d = '0;")
    add("    case (id)")
    for cid, c in enumerate(collars):
        rows, mux, width, lat, dist, srow, scol, rmask, cmask, twist, weight, chain = c
        add(("      8'd%-3d: d = '{rows: 15'd%d, mux_log2: 3'd%d, width: 8'd%d, read_lat: 2'd%d, "
             "distance: 3'd%d, spare_rows: 3'd%d, spare_cols: 3'd%d, row_mask: 14'h%x, col_mask: 4'h%x, "
             "row_twist: 1'b%d, weight: 8'd%d, chain: 2'd%d, row_bits: 4'd%d, io_bits: 4'd%d, img_len: 7'd%d};")
            % (cid, rows, mux, width, lat, dist, srow, scol, rmask, cmask, twist, weight, chain,
               clog2(rows), clog2(width), image_len(c)))
    add("      default: d = '0;")
    add("    endcase")
    add("    return d;")
    add("  endfunction")
    add("")
    add("  // " + "=" * 75)
    add("  // Test bus branch stages per leaf")
    add("  // " + "=" * 75)
    add("  function automatic int unsigned branch_stages(input int unsigned leaf);")
    add("    case (leaf)")
    for leaf, stages in enumerate(build["branch"]):
        add("      %-3d: return %d;" % (leaf, stages))
    add("      default: return 0;")
    add("    endcase")
    add("  endfunction")
    add("")
    add("  // " + "=" * 75)
    add("  // Repair chains (ascending collar ID from head to tail)")
    add("  // " + "=" * 75)
    chains = [[cid for cid in range(count) if collars[cid][11] == ch] for ch in range(4)]
    add("  localparam int unsigned CHAIN_LEN [NUM_CHAINS] = '{%s};" %
        ", ".join(str(sum(image_len(collars[cid]) for cid in ch)) for ch in chains))
    add("  localparam int unsigned CHAIN_COLLARS [NUM_CHAINS] = '{%s};" %
        ", ".join(str(len(ch)) for ch in chains))
    add("")
    add("  // previous collar on the same chain, or NUM_COLLARS at the head")
    add("  function automatic int unsigned chain_prev(input int unsigned id);")
    add("    case (id)")
    for ch in chains:
        for pos, cid in enumerate(ch):
            add("      %-3d: return %d;" % (cid, ch[pos - 1] if pos else count))
    add("      default: return NUM_COLLARS;")
    add("    endcase")
    add("  endfunction")
    add("")
    add("  // last collar of a chain, or NUM_COLLARS for an empty chain")
    add("  function automatic int unsigned chain_last(input int unsigned chain);")
    add("    case (chain)")
    for index, ch in enumerate(chains):
        add("      %-3d: return %d;" % (index, ch[-1] if ch else count))
    add("      default: return NUM_COLLARS;")
    add("    endcase")
    add("  endfunction")
    add("")
    add("endpackage")
    return "\n".join(lines) + "\n"


def main():
    for name, build in BUILDS.items():
        check(name, build)
        folder = HERE / name
        folder.mkdir(exist_ok=True)
        (folder / "hmb_build_pkg.sv").write_text(render(name, build))


if __name__ == "__main__":
    main()
