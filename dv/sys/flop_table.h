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
    {1, 4, 41, 81, 6995},
    {1, 5, 42, 78, 7024},
    {1, 6, 43, 75, 7055},
    {4, 4, 83, 81, 8936},
    {4, 5, 90, 78, 8998},
    {4, 6, 97, 75, 9062},
    {8, 4, 139, 81, 11524},
    {8, 5, 154, 78, 11630},
    {8, 6, 169, 75, 11738},
};

}  // namespace vp
