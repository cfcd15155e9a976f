// =============================================================================
// flop_table.h : synthesized flop counts for the power test
// =============================================================================
// Written by dv/power/flop_check.py --write, one row per build.
#pragma once

namespace vp {

struct FlopCount {
  unsigned nph, fine_w;
  unsigned free_counted;  // free-running, in the count
  unsigned excluded;      // carrier counters and link samplers
  unsigned total;         // every flop kept by synthesis
};

// NPH, FINE_W, free counted, excluded, total
constexpr FlopCount kFlopTable[] = {
    {1, 4, 42, 81, 6972},
    {1, 5, 43, 78, 6999},
    {1, 6, 45, 74, 7028},
    {4, 4, 84, 81, 8913},
    {4, 5, 91, 78, 8973},
    {4, 6, 99, 74, 9035},
    {8, 4, 140, 81, 11501},
    {8, 5, 155, 78, 11605},
    {8, 6, 171, 75, 11712},
};

}  // namespace vp
