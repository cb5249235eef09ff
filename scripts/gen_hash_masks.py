#!/usr/bin/env python3
"""Open-order hash masks

Prints the XOR-matrix masks of the four open-order banks as the
OidHashMask table of rtl/mrg_pkg.sv. The values were drawn once from
this seeded generator and are copied into the package and into the
appendix of doc/interface.rst.
"""

import random

BANKS = 4
SET_BITS = 13
SEED = 0x4D52


def main():
    rng = random.Random(SEED)
    rows = []
    for _ in range(BANKS):
        masks = [rng.getrandbits(64) for _ in range(SET_BITS)]
        body = ",\n".join("          64'h%016X" % mask for mask in masks)
        rows.append("      '{\n" + body + "\n      }")
    print("  localparam logic [IdWidth-1:0] OidHashMask[OidBanks][OidSetWidthMax] = '{")
    print(",\n".join(rows))
    print("  };")


if __name__ == "__main__":
    main()
