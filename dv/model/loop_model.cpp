// =============================================================================
// loop_model.cpp : per-frame linear loop model of the servo
// =============================================================================
#include "loop_model.h"

#include <cmath>

namespace vp {

std::vector<double> loop_response(const LoopParams& p, const std::vector<double>& phase_step) {
  std::vector<double> out;
  double e = 0;
  double integ = 0;
  double u_prev = 0;
  for (double w : phase_step) {
    e += w;
    out.push_back(e);
    const double integ_next = integ + p.ki * e;
    const double u = integ_next + p.kp * e;
    e = e - (p.m - p.d) * u - p.d * u_prev;
    integ = integ_next;
    u_prev = u;
  }
  return out;
}

int loop_delay(double arrival_cycles, double period_cycles) {
  return static_cast<int>(std::ceil((arrival_cycles + 78.0 * 12 + 16 + 64 + 48) / period_cycles));
}

}  // namespace vp
