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
    {1, 4, 41, 81, 6982},
    {1, 5, 42, 78, 7009},
    {1, 6, 43, 75, 7038},
    {4, 4, 83, 81, 8923},
    {4, 5, 90, 78, 8983},
    {4, 6, 97, 75, 9045},
    {8, 4, 139, 81, 11511},
    {8, 5, 154, 78, 11615},
    {8, 6, 169, 75, 11721},
};

}  // namespace vp
