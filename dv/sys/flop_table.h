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
    {1, 4, 42, 81, 7110},
    {1, 5, 43, 78, 7137},
    {1, 6, 45, 74, 7166},
    {4, 4, 84, 81, 9051},
    {4, 5, 91, 78, 9111},
    {4, 6, 99, 74, 9173},
    {8, 4, 140, 81, 11639},
    {8, 5, 155, 78, 11743},
    {8, 6, 171, 75, 11850},
};

}  // namespace vp
