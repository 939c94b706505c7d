#!/usr/bin/env python3
"""Write abd_sed_log2_table.v, the fraction table of the seed weight."""

import math
import pathlib
import sys

# Keep rtl/ free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "common"))

from abd_case_table import write_case_table  # noqa: E402

ENTRIES = 64


def entry(index):
    # round(16 * log2(1 + m / 64)), no entry lies near a half
    return math.floor(16 * math.log2(1 + index / ENTRIES) + 0.5)


def main():
    values = [entry(index) for index in range(ENTRIES)]
    write_case_table(__file__, "Seed weight fraction table", 6, [("value", 5, values)])


if __name__ == "__main__":
    main()
