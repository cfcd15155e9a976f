// =============================================================================
// pulse_model.cpp : modulator edges and clamps of one phase
// =============================================================================
#include "pulse_model.h"

#include <algorithm>
#include <climits>
#include <cstdint>

namespace vp {

int64_t PhaseModulator::dead_high(const PhaseSetting& s) const {
  return std::max<int64_t>(s.dt_h, int64_t{1} << fine_w_);
}

int64_t PhaseModulator::dead_low(const PhaseSetting& s) const {
  return std::max<int64_t>(s.dt_l, int64_t{1} << fine_w_);
}

int64_t PhaseModulator::min_on(const PhaseSetting& s) const {
  return std::max<int64_t>(s.min_pulse, int64_t{1} << (fine_w_ + 1));
}

// Violet-PWM Interface Specification, section 10.3
void PhaseModulator::start(int64_t v, int64_t v_next, int64_t t_ref, const PhaseSetting& setting,
                           std::vector<LegEdge>& out) {
  const int64_t minp = min_on(setting);
  const int64_t width = (int64_t{setting.duty} * t_ref + 32768) >> 16;
  const int64_t slack = v_next - v - width;
  const int64_t rise = setting.sawtooth ? v : v + (slack >= 0 ? slack / 2 : -((-slack + 1) / 2));
  s_v_ = false;
  if (width < dead_high(setting) + minp || rise >= v + minp) {
    low_on_ = v;
    low_idle_ = false;
    out.push_back({v, 1, true});
  } else {
    low_on_ = v - minp;
    low_idle_ = true;
  }
}

PeriodPlan PhaseModulator::period(int64_t v, int64_t v_next, int64_t t_ref,
                                  const PhaseSetting& setting, std::vector<LegEdge>& out) {
  PeriodPlan plan;
  const int64_t dth = dead_high(setting);
  const int64_t dtl = dead_low(setting);
  const int64_t minp = min_on(setting);
  const int64_t t_phase = v_next - v;
  const int64_t width = (int64_t{setting.duty} * t_ref + 32768) >> 16;
  plan.width = width;

  // Nominal pulse
  int64_t rise = 0;
  if (setting.sawtooth) {
    rise = v;
  } else {
    const int64_t slack = t_phase - width;
    rise = v + (slack >= 0 ? slack / 2 : -((-slack + 1) / 2));
  }
  const int64_t fall = rise + width;

  // Rule 1: 0 %
  if (width < dth + minp) {
    plan.clamp = kClampZero;
    plan.margin = dth + minp - width;
    if (s_v_) {
      out.push_back({v, 0, false});
      out.push_back({v + dtl, 1, true});
      low_on_ = v + dtl;
      s_v_ = false;
    }
    return plan;
  }

  // Rule 2: 100 %, also when the low-side pulse across the valley would be short
  const int64_t off_margin = t_phase - width - (dtl + minp);
  const int64_t cross_margin = s_v_ ? INT64_MAX : rise - (low_on_ + minp);
  if (off_margin < 0 || cross_margin < 0) {
    plan.clamp = kClampFull;
    plan.margin = -std::max(off_margin < 0 ? off_margin : INT64_MIN, cross_margin < 0 ? cross_margin : INT64_MIN);
    if (!s_v_) {
      const int64_t r = std::max(v, low_on_ + minp);
      if (!low_idle_) out.push_back({r, 1, false});
      out.push_back({r + dth, 0, true});
      s_v_ = true;
    }
    low_idle_ = false;
    return plan;
  }

  // Rule 3: normal pulse
  plan.margin = std::min({width - (dth + minp), off_margin, cross_margin}) + 1;
  if (!s_v_) {
    if (!low_idle_) out.push_back({rise, 1, false});
    out.push_back({rise + dth, 0, true});
  }
  low_idle_ = false;
  out.push_back({fall, 0, false});
  out.push_back({fall + dtl, 1, true});
  low_on_ = fall + dtl;
  s_v_ = false;
  return plan;
}

}  // namespace vp
