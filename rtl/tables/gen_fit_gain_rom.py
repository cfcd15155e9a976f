#!/usr/bin/env python3
# =============================================================================
# gen_fit_gain_rom.py : writes the least-squares fit gain table
# =============================================================================
"""Write rtl/vp_fit_gain_rom.sv, the gains A_j = round(2^17 a_j) and
B_j = round(2^19 b_j) of the acquire steps for the fit index j = 4..48, for
each of the two fits of the acquisition.

a_j and b_j are the weights of the newest frame in the least-squares fit,
for the phase at j and for its slope per frame (Violet-PWM Interface
Specification, sections 5.3 and 6.1). The first fit is one line through the
frames at positions 1 and 3..j. The second fit follows a re-step of the frame
at j = 4 and has one phase for the frames at 1 and 3, another for the frames
at 4..j, and a common slope. With N frames in the newest phase group, their
mean x and S the sum of squared deviations of every frame from its own group
mean:

    a_j = 1/N + (j - x)^2 / S
    b_j = (j - x) / S

The first fit has N = j - 1 and one group. The second fit has N = j - 3, and
the frames at 1 and 3 add 2 to S. The sums are exact fractions and round(x) =
floor(x + 1/2), so no floating point is involved. The split bit selects the
fit and is the top address bit. Codes above 48 read the row of j = 48. Codes
that never address the table read the first row of their fit, j = 4 of the
first fit and j = 5 of the second, because the frame at j = 4 of the second
fit is the re-step itself.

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
SPLIT_FIRST = 5
FIT_LAST = 48
A_SCALE = 17
B_SCALE = 19
A_W = 17
B_W = 18

SCRIPT = pathlib.Path(__file__).name
DEFAULT_OUT = rom_emit.RTL / "vp_fit_gain_rom.sv"


def group_fit(groups, j):
    """Exact weights of the newest frame at j in a fit with one phase per
    group of positions and a common slope."""
    newest = groups[-1]
    count = len(newest)
    mean = Fraction(sum(newest), count)
    spread = Fraction(0)
    for group in groups:
        group_mean = Fraction(sum(group), len(group))
        spread += sum((Fraction(x) - group_mean) ** 2 for x in group)
    lead = Fraction(j) - mean
    return Fraction(1, count) + lead * lead / spread, lead / spread


def weights(j, split=False):
    """Exact a_j and b_j of the first fit, or of the second with split."""
    if split:
        return group_fit([[1, 3], list(range(4, j + 1))], j)
    return group_fit([[1] + list(range(3, j + 1))], j)


def round_half_up(value):
    """floor(value + 1/2) of a non-negative fraction."""
    return (value + Fraction(1, 2)).__floor__()


def gains(j, split=False):
    """A_j and B_j of one fit index, with j held to the rows of its fit."""
    first = SPLIT_FIRST if split else FIT_FIRST
    a, b = weights(min(max(j, first), FIT_LAST), split)
    return round_half_up(a * (1 << A_SCALE)), round_half_up(b * (1 << B_SCALE))


def render():
    rows_a = []
    rows_b = []
    for split in (False, True):
        for fit in range(1 << FIT_W):
            gain_a, gain_b = gains(fit, split)
            assert 0 < gain_a < (1 << A_W) and 0 < gain_b < (1 << B_W)
            code = (int(split) << FIT_W) | fit
            rows_a.append((code, gain_a))
            rows_b.append((code, gain_b))

    assert weights(3) == (1, Fraction(1, 2))
    assert weights(6, True)[1] == Fraction(1, 4)
    assert gains(6, True)[1] == 1 << (B_SCALE - 2)

    code_w = FIT_W + 1
    lines = rom_emit.header(DEFAULT_OUT.name, "least-squares fit gain table, generated",
                            SCRIPT) + [
        "module vp_fit_gain_rom (",
        "    input  logic        split_i,",
        f"    input  logic [ {FIT_W - 1}:0] fit_i,",
        f"    output logic [{A_W - 1}:0] phase_gain_o,",
        f"    output logic [{B_W - 1}:0] slope_gain_o",
        ");",
        "",
        "  // Second fit in the upper half",
        f"  logic [{code_w - 1}:0] code;",
        "",
        "  assign code = {split_i, fit_i};",
        "",
        f"  // A_j, codes below the first row of a fit as that row and above"
        f" {FIT_LAST} as j = {FIT_LAST}",
        "  always_comb begin",
        "    unique case (code)",
        *rom_emit.case_rows(code_w, A_W, "phase_gain_o", rows_a, align=True),
        "    endcase",
        "  end",
        "",
        "  // B_j",
        "  always_comb begin",
        "    unique case (code)",
        *rom_emit.case_rows(code_w, B_W, "slope_gain_o", rows_b, align=True),
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    sys.exit(rom_emit.main(__doc__, SCRIPT, render(), DEFAULT_OUT))
