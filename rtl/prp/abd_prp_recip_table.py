#!/usr/bin/env python3
"""Write abd_prp_recip_table.v, the seed table of the energy reciprocal."""

import pathlib
import sys

# Keep rtl/ free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "common"))

from abd_case_table import write_case_table  # noqa: E402

ENTRIES = 256


def entry(index):
    middle = (1 << 15) + (index << 7) + (1 << 6)
    return ((1 << 32) + middle) // (2 * middle)


def main():
    values = [entry(index) for index in range(ENTRIES)]
    write_case_table(__file__, "Reciprocal seed table", 8, [("value", 16, values)])


if __name__ == "__main__":
    main()
