#!/usr/bin/env python3
# =============================================================================
# gen_frame_recip_rom.py : writes the frame-length reciprocal table
# =============================================================================
"""Write rtl/vp_frame_recip_rom.sv, the table R(M) = round(2^(17 + L_M) / M)
for M = 1..256, with L_M = ceil(log2 M).

The frequency step of the servo multiplies the drift of one frame by R(M)
and shifts the product right by 17 + L_M (Violet-PWM Interface
Specification, section 6.1). FRAME.M = 0 means M = 256. Rounding is half up
on exact integers, so no floating point is involved.

Usage:
    python3 rtl/tables/gen_frame_recip_rom.py            # rewrite the table
    python3 rtl/tables/gen_frame_recip_rom.py --check    # exit 1 if it is stale
    python3 rtl/tables/gen_frame_recip_rom.py -o FILE    # write elsewhere
"""

import pathlib
import sys

import rom_emit

# -----------------------------------------------------------------------------
# Table parameters
# -----------------------------------------------------------------------------

MANT_BASE = 17
MANT_W = 18
M_W = 8

SCRIPT = pathlib.Path(__file__).name
DEFAULT_OUT = rom_emit.RTL / "vp_frame_recip_rom.sv"


def log2_ceil(m):
    """ceil(log2 m) for m >= 1."""
    return (m - 1).bit_length()


def recip(m):
    """round(2^(17 + L_M) / m), ties away from zero."""
    num = 1 << (MANT_BASE + log2_ceil(m))
    return (2 * num + m) // (2 * m)


def render():
    entries = []
    for code in range(1 << M_W):
        m = code if code else 1 << M_W
        value = recip(m)
        assert (1 << MANT_BASE) <= value < (1 << MANT_W)
        entries.append((code, value))

    lines = rom_emit.header(DEFAULT_OUT.name, "frame reciprocal table, generated", SCRIPT) + [
        "module vp_frame_recip_rom (",
        f"    input  logic [ {M_W - 1}:0] frame_m_i,",
        f"    output logic [{MANT_W - 1}:0] mant_o",
        ");",
        "",
        "  // Code 0 is M = 256",
        "  always_comb begin",
        "    unique case (frame_m_i)",
        *rom_emit.case_rows(M_W, MANT_W, "mant_o", entries, align=True),
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    sys.exit(rom_emit.main(__doc__, SCRIPT, render(), DEFAULT_OUT))
