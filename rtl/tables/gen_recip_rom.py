#!/usr/bin/env python3
# =============================================================================
# gen_recip_rom.py : writes the reciprocal table vp_recip_rom.sv
# =============================================================================
"""Write rtl/vp_recip_rom.sv, the table R(n) = round(2^30 / n) for n = 1..32.

The module is the only source of the quotient T/N in the planner (Violet-PWM
Interface Specification, section 8.1). Rounding is half up on exact integers,
so no floating point is involved.

Usage:
    python3 rtl/tables/gen_recip_rom.py            # rewrite the table
    python3 rtl/tables/gen_recip_rom.py --check    # exit 1 if it is stale
    python3 rtl/tables/gen_recip_rom.py -o FILE    # write elsewhere
"""

import pathlib
import sys

import rom_emit

# -----------------------------------------------------------------------------
# Table parameters
# -----------------------------------------------------------------------------

RECIP_FRAC = 30
RECIP_W = RECIP_FRAC + 1
N_MIN = 1
N_MAX = 32
N_W = 6

SCRIPT = pathlib.Path(__file__).name
DEFAULT_OUT = rom_emit.RTL / "vp_recip_rom.sv"


def recip(n):
    """round(2^RECIP_FRAC / n), ties away from zero."""
    return (2 * (1 << RECIP_FRAC) + n) // (2 * n)


def render():
    entries = []
    for n in range(N_MIN, N_MAX + 1):
        value = recip(n)
        assert value < (1 << RECIP_W)
        entries.append((n, value))

    lines = rom_emit.header(DEFAULT_OUT.name, "reciprocal table round(2^30/n), generated",
                            SCRIPT) + [
        "module vp_recip_rom",
        "  import vp_pkg::*;",
        "#(",
        f"    parameter int unsigned RECIP_W = {RECIP_W}",
        ") (",
        "    input  nact_t               n_i,",
        "    output logic  [RECIP_W-1:0] recip_o",
        ");",
        "",
        "  // Counts outside 1..32 read 0",
        "  always_comb begin",
        "    unique case (n_i)",
        *rom_emit.case_rows(N_W, RECIP_W, "recip_o", entries),
        "      default: recip_o = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    sys.exit(rom_emit.main(__doc__, SCRIPT, render(), DEFAULT_OUT))
