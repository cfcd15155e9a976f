// =============================================================================
// pulse_model.h : modulator edges and clamps of one phase
// =============================================================================
#pragma once

#include <cstdint>
#include <vector>

namespace vp {

struct PhaseSetting {
  unsigned duty = 0;  // 16-bit fraction of the period
  bool sawtooth = false;
  int64_t dt_h = 0;  // fine steps
  int64_t dt_l = 0;
  int64_t min_pulse = 0;
};

// Leg 0 is the high side and leg 1 the low side of the phase
struct LegEdge {
  int64_t t = 0;  // fine time
  unsigned leg = 0;
  bool level = false;
};

enum ClampCase : unsigned { kClampNone = 0, kClampZero = 1, kClampFull = 2 };

struct PeriodPlan {
  int64_t width = 0;
  unsigned clamp = kClampNone;
  int64_t margin = 0;  // distance of the clamp decision from its threshold
};

class PhaseModulator {
 public:
  explicit PhaseModulator(unsigned fine_w) : fine_w_(fine_w) {}

  // Start at valley v of a period ending at v_next, with s low
  void start(int64_t v, int64_t v_next, int64_t t_ref, const PhaseSetting& setting, std::vector<LegEdge>& out);

  // One period from valley v to v_next with reference period t_ref
  PeriodPlan period(int64_t v, int64_t v_next, int64_t t_ref, const PhaseSetting& setting,
                    std::vector<LegEdge>& out);

  bool s_high() const { return s_v_; }
  int64_t low_on() const { return low_on_; }

  int64_t dead_high(const PhaseSetting& s) const;
  int64_t dead_low(const PhaseSetting& s) const;
  int64_t min_on(const PhaseSetting& s) const;

 private:
  unsigned fine_w_;
  bool s_v_ = false;
  int64_t low_on_ = 0;  // L: time the low side last turned on or will turn on
  bool low_idle_ = false;  // low side left off by a start, so its first turn-off is no edge
};

}  // namespace vp
