#!/usr/bin/env python3
# =============================================================================
# reduce.py : reduced RA2 packages for the RA2 equivalence proofs
# =============================================================================
"""Write reduced copies of the packages that size RA2.

The copies go to <folder>/reduced and are read by the RA2 eqy scripts in
place of the packages of the checkout. Every other line of the packages is
kept as it is. The store keeps more than two class passes, because a search
runs its setup over every pass. The row_bits and io_bits of the descriptor
table are clipped to the reduced ROW_W and IO_W, because RA2 keeps the
address bits of the widest memory of the build and cannot select more bits
than a cell holds.
"""

import argparse
import pathlib
import re

# (package, localparam, reduced value)
REDUCED = [
    ("rtl/pkg/hmb_pkg.sv", "STORE_DEPTH", "16"),
    ("rtl/pkg/hmb_pkg.sv", "STORE_W", "4"),
    ("rtl/pkg/hmb_pkg.sv", "ROW_W", "4"),
    ("rtl/pkg/hmb_pkg.sv", "IO_W", "3"),
    ("rtl/pkg/hmb_pkg.sv", "COLLAR_W", "4"),
    ("rtl/ra2/hmb_ra2_pkg.sv", "NUM_EVAL", "2"),
    ("rtl/build/pnr/hmb_build_pkg.sv", "NUM_SLOTS", "2"),
]

# (package, descriptor field, reduced limit)
CLIPPED = [
    ("rtl/build/pnr/hmb_build_pkg.sv", "row_bits", 4),
    ("rtl/build/pnr/hmb_build_pkg.sv", "io_bits", 3),
]


def reduce(source, folder):
    out = folder / "reduced"
    out.mkdir(parents=True, exist_ok=True)
    for package in sorted({item[0] for item in REDUCED}):
        text = (source / package).read_text()
        for _, name, value in (item for item in REDUCED if item[0] == package):
            text, count = re.subn(r"(localparam\s+int\s+unsigned\s+%s\s*=\s*)[^;]+;" % name,
                                  r"\g<1>%s;" % value, text)
            if count != 1:
                raise SystemExit("%s: %s found %d times" % (package, name, count))
        for _, field, limit in (item for item in CLIPPED if item[0] == package):
            text, count = re.subn(
                r"(\b%s:\s*\d+'d)(\d+)" % field,
                lambda match, limit=limit: match.group(1) + str(min(int(match.group(2)), limit)),
                text)
            if count == 0:
                raise SystemExit("%s: descriptor field %s not found" % (package, field))
        (out / pathlib.Path(package).name).write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source", type=pathlib.Path, help="checkout holding the packages")
    parser.add_argument("folder", type=pathlib.Path, help="proof folder")
    args = parser.parse_args()
    reduce(args.source, args.folder)


if __name__ == "__main__":
    main()
