#!/usr/bin/env python3
# =============================================================================
# gen_fit_gain_rom.py : writes the least-squares fit gain table
# =============================================================================
"""Write rtl/vp_fit_gain_rom.sv, the gains A_j = round(2^17 a_j) and
B_j = round(2^19 b_j) of the acquire steps for the fit index j = 4..48.

a_j and b_j are the weights of the newest frame in the least-squares line
through the frames at positions 1 and 3..j, for the phase at j and for its
slope per frame (Violet-PWM Interface Specification, sections 5.3 and 6.1).
With N = j - 1 frames, mean x and S_xx the sum of squared deviations:

    a_j = 1/N + (j - x)^2 / S_xx
    b_j = (j - x) / S_xx

The sums are exact fractions and round(x) = floor(x + 1/2), so no floating
point is involved. Codes above 48 read the row of j = 48. Codes below 4 never
address the table, because the fit index of an acquire step is 4 or more,
and read the row of j = 4.

Usage:
    python3 rtl/tables/gen_fit_gain_rom.py            # rewrite the table
    python3 rtl/tables/gen_fit_gain_rom.py --check    # exit 1 if it is stale
    python3 rtl/tables/gen_fit_gain_rom.py -o FILE    # write elsewhere
"""

import pathlib
import sys
from fractions import Fraction

import rom_emit

# -----------------------------------------------------------------------------
# Table parameters
# -----------------------------------------------------------------------------

FIT_W = 6
FIT_FIRST = 4
FIT_LAST = 48
A_SCALE = 17
B_SCALE = 19
A_W = 17
B_W = 18

SCRIPT = pathlib.Path(__file__).name
DEFAULT_OUT = rom_emit.RTL / "vp_fit_gain_rom.sv"


def weights(j):
    """Exact a_j and b_j of the line through the frames at 1 and 3..j."""
    positions = [1] + list(range(3, j + 1))
    count = len(positions)
    mean = Fraction(sum(positions), count)
    sxx = sum((Fraction(x) - mean) ** 2 for x in positions)
    lead = Fraction(j) - mean
    return Fraction(1, count) + lead * lead / sxx, lead / sxx


def round_half_up(value):
    """floor(value + 1/2) of a non-negative fraction."""
    return (value + Fraction(1, 2)).__floor__()


def gains(j):
    """A_j and B_j of one fit index, with j held to FIT_FIRST..FIT_LAST."""
    a, b = weights(min(max(j, FIT_FIRST), FIT_LAST))
    return round_half_up(a * (1 << A_SCALE)), round_half_up(b * (1 << B_SCALE))


def render():
    rows_a = []
    rows_b = []
    for code in range(1 << FIT_W):
        gain_a, gain_b = gains(code)
        assert 0 < gain_a < (1 << A_W) and 0 < gain_b < (1 << B_W)
        rows_a.append((code, gain_a))
        rows_b.append((code, gain_b))

    assert weights(3) == (1, Fraction(1, 2))

    lines = rom_emit.header(DEFAULT_OUT.name, "least-squares fit gain table, generated",
                            SCRIPT) + [
        "module vp_fit_gain_rom (",
        f"    input  logic [ {FIT_W - 1}:0] fit_i,",
        f"    output logic [{A_W - 1}:0] phase_gain_o,",
        f"    output logic [{B_W - 1}:0] slope_gain_o",
        ");",
        "",
        f"  // A_j, codes below {FIT_FIRST} as j = {FIT_FIRST} and above {FIT_LAST} as j = {FIT_LAST}",
        "  always_comb begin",
        "    unique case (fit_i)",
        *rom_emit.case_rows(FIT_W, A_W, "phase_gain_o", rows_a, align=True),
        "    endcase",
        "  end",
        "",
        "  // B_j",
        "  always_comb begin",
        "    unique case (fit_i)",
        *rom_emit.case_rows(FIT_W, B_W, "slope_gain_o", rows_b, align=True),
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    sys.exit(rom_emit.main(__doc__, SCRIPT, render(), DEFAULT_OUT))
