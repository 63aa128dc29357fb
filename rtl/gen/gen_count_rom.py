#!/usr/bin/env python3
"""Write rtl/avp_count_rom.v, the count reciprocal table of the pileup estimator."""

import argparse
import pathlib

from rom_text import rom_module

COUNT_W = 6
VALUE_W = 17
ONE_SHIFT = 16


def count_recip(count):
    """RC[n] = round(2^16 / n), halves up, and 0 for n = 0."""
    if count == 0:
        return 0
    return ((1 << (ONE_SHIFT + 1)) + count) // (2 * count)


def render():
    items = [(f"{COUNT_W}'d{count}", f"cr_value = {VALUE_W}'d{count_recip(count)};") for count in range(1 << COUNT_W)]
    items.append(("default", "cr_value = {AVP_PE_RC_W{1'b0}};"))
    return rom_module("gen_count_rom.py", "avp_count_rom", "cr_count", "AVP_PE_N_W-1:0", "cr_value", "AVP_PE_RC_W-1:0", items)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    default = pathlib.Path(__file__).resolve().parent.parent / "avp_count_rom.v"
    parser.add_argument("--out", type=pathlib.Path, default=default)
    args = parser.parse_args()
    args.out.write_text(render())


if __name__ == "__main__":
    main()
