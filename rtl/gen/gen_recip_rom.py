#!/usr/bin/env python3
"""Write rtl/avp_recip_rom.v, the reciprocal table of the pair engine."""

import argparse
import pathlib

from rom_text import rom_module

INDEX_W = 10
VALUE_W = 16
ONE_SHIFT = 26


def recip(index):
    """RECIP[f] = min(round(2^26 / (1024 + f)), 65535), rounded half up."""
    den = (1 << INDEX_W) + index
    value = ((1 << (ONE_SHIFT + 1)) + den) // (2 * den)
    return min(value, (1 << VALUE_W) - 1)


def render():
    items = [(f"10'd{index}", f"rr_value = 16'd{recip(index)};") for index in range(1 << INDEX_W)]
    items.append(("default", "rr_value = 16'd0;"))
    return rom_module("gen_recip_rom.py", "avp_recip_rom", "rr_index", "AVP_RECIP_IDX_W-1:0", "rr_value", "AVP_RECIP_W-1:0", items)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    default = pathlib.Path(__file__).resolve().parent.parent / "avp_recip_rom.v"
    parser.add_argument("--out", type=pathlib.Path, default=default)
    args = parser.parse_args()
    args.out.write_text(render())


if __name__ == "__main__":
    main()
