// =============================================================================
// loop_model.cpp : per-frame linear loop model of the servo
// =============================================================================
#include "loop_model.h"

#include <cmath>

namespace vp {

// The update of frame k applies from valley d after boundary k, d = q·M + r,
// so a frame interval runs r periods on u(k - q - 1) and M - r on u(k - q)
std::vector<double> loop_response(const LoopParams& p, const std::vector<double>& phase_step) {
  std::vector<double> out;
  const int q = p.d / p.m;
  const int r = p.d % p.m;
  std::vector<double> u(static_cast<size_t>(q) + 2, 0.0);  // u[j] = u(k - j)
  double e = 0;
  double integ = 0;
  for (double w : phase_step) {
    e += w;
    out.push_back(e);
    integ += p.ki * e;
    for (size_t j = u.size() - 1; j > 0; --j) u[j] = u[j - 1];
    u[0] = integ + p.kp * e;
    e = e - r * u[static_cast<size_t>(q) + 1] - (p.m - r) * u[static_cast<size_t>(q)];
  }
  return out;
}

int loop_delay(double arrival_cycles, double period_cycles) {
  return static_cast<int>(std::ceil((arrival_cycles + 78.0 * 12 + 16 + 64 + 48) / period_cycles));
}

}  // namespace vp
