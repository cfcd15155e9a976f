// =============================================================================
// loop_model.h : per-frame linear loop model of the servo
// =============================================================================
#pragma once

#include <vector>

namespace vp {

struct LoopParams {
  double kp = 0;
  double ki = 0;
  int m = 16;
  int d = 3;
};

// Phase error per frame for a disturbance of the master phase (fine steps)
// added at each frame, starting from steady state
std::vector<double> loop_response(const LoopParams& p, const std::vector<double>& phase_step);

// Delay d of the specification from the arrival offset and the period, in cycles
int loop_delay(double arrival_cycles, double period_cycles);

}  // namespace vp
