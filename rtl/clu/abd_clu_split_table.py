#!/usr/bin/env python3
"""Write abd_clu_split_table.v, the fraction table of the split mode and its complement."""

import decimal
import pathlib
import sys

# Keep rtl/ free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "common"))

from abd_case_table import write_case_table  # noqa: E402

ENTRIES = 128
ONE = 256


def entry(difference):
    """round(256 / (1 + 2^(-D/16))) from 50 digits, refusing a value near a half."""
    with decimal.localcontext() as context:
        context.prec = 50
        scale = decimal.Decimal(2) ** (decimal.Decimal(-difference) / 16)
        value = decimal.Decimal(ONE) / (1 + scale)
        rounded = int((value + decimal.Decimal("0.5")).to_integral_value(decimal.ROUND_FLOOR))
        assert abs(value - rounded + decimal.Decimal("0.5")) > decimal.Decimal("1e-30")
        return rounded


def main():
    fractions = [entry(index) for index in range(ENTRIES)]
    complements = [ONE - fraction for fraction in fractions]
    write_case_table(__file__, "Split fraction table", 7, [
        ("fraction", 9, fractions, "F[index]"),
        ("complement", 9, complements, "256 - F[index]"),
    ])


if __name__ == "__main__":
    main()
