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
    {1, 4, 42, 81, 7113},
    {1, 5, 43, 78, 7140},
    {1, 6, 45, 74, 7169},
    {4, 4, 84, 81, 9054},
    {4, 5, 91, 78, 9114},
    {4, 6, 99, 74, 9176},
    {8, 4, 140, 81, 11642},
    {8, 5, 155, 78, 11746},
    {8, 6, 171, 75, 11853},
};

}  // namespace vp
