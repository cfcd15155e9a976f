// =============================================================================
// servo_model.cpp : fixed-point model of the servo update
// =============================================================================

#include "servo_model.h"

namespace servo_model {

// =============================================================================
// Helpers
// =============================================================================

int64_t saturate(__int128 v, int bits) {
  __int128 hi = (static_cast<__int128>(1) << (bits - 1)) - 1;
  __int128 lo = -(static_cast<__int128>(1) << (bits - 1));
  if (v > hi) return static_cast<int64_t>(hi);
  if (v < lo) return static_cast<int64_t>(lo);
  return static_cast<int64_t>(v);
}

// Arithmetic shift right, rounding toward minus infinity
static __int128 shift_down(__int128 v, int n) {
  if (n <= 0) return v;
  __int128 q = v >> n;
  return q;
}

static int64_t clamp(int64_t v, int64_t lo, int64_t hi) {
  return v < lo ? lo : (v > hi ? hi : v);
}

// =============================================================================
// Update
// =============================================================================

void Servo::off(const Config &cfg) {
  integ_ = 0;
  freq_est_ = 0;
  period_ = cfg.p_nom;
}

int64_t Servo::corr_fine(uint32_t corr) const {
  int64_t c = static_cast<int64_t>(corr & 0xFFFFFF);
  __int128 prod = static_cast<__int128>(c >> 6) * freq_est_;
  int64_t c_loc = c + static_cast<int64_t>(shift_down(prod, 22));
  int64_t bias = static_cast<int64_t>(1) << (6 - fine_w_);
  return static_cast<int64_t>(shift_down(c_loc + bias, 7 - fine_w_));
}

int64_t Servo::product_term(const Gain &g, int64_t e) const {
  __int128 prod = static_cast<__int128>(g.mant & 0x3FFFF) * e;
  int left = 24 - static_cast<int>(g.shift & 0x3F);
  __int128 shifted = left >= 0 ? prod * (static_cast<__int128>(1) << left)
                               : shift_down(prod, -left);
  return saturate(shifted, 48);
}

Trace Servo::run(const Config &cfg, const Request &req) {
  Trace t;
  step_ = false;

  if (req.kind == kHold) {
    __int128 p = static_cast<__int128>(cfg.p_nom) + integ_;
    __int128 pmax = (static_cast<__int128>(1) << period_w_) - 1;
    period_ = static_cast<uint64_t>(p < 0 ? 0 : (p > pmax ? pmax : p));
    return t;
  }

  // Steps 1 to 3
  int64_t c = static_cast<int64_t>(req.corr & 0xFFFFFF);
  __int128 prod = static_cast<__int128>(c >> 6) * freq_est_;
  t.c_loc = c + static_cast<int64_t>(shift_down(prod, 22));
  t.c_f = static_cast<int64_t>(
      shift_down(t.c_loc + (static_cast<int64_t>(1) << (6 - fine_w_)), 7 - fine_w_));
  uint32_t diff = req.ts - static_cast<uint32_t>(t.c_f) - req.ref_time;
  t.e_full = static_cast<int32_t>(diff);
  e_full_ = t.e_full;

  if (req.kind == kStep) {
    step_ = true;
    step_value_ = t.e_full;
    return t;
  }

  const Gain &kp = req.kind == kAcquire ? cfg.kp_acq : cfg.kp_trk;
  const Gain &ki = req.kind == kAcquire ? cfg.ki_acq : cfg.ki_trk;

  // Steps 4 to 8
  t.e = saturate(t.e_full, 18);
  t.term_i = product_term(ki, t.e);
  int64_t i_max = static_cast<int64_t>(cfg.i_max & 0x7FFFFFFF);
  integ_ = clamp(integ_ + t.term_i, -i_max, i_max);
  t.term_p = product_term(kp, t.e);
  __int128 p = static_cast<__int128>(cfg.p_nom) + integ_ + t.term_p;
  __int128 pmax = (static_cast<__int128>(1) << period_w_) - 1;
  period_ = static_cast<uint64_t>(p < 0 ? 0 : (p > pmax ? pmax : p));

  // Step 9
  int64_t i_top = saturate(shift_down(integ_, 14), 18);
  __int128 y = shift_down(static_cast<__int128>(i_top) * (cfg.recip.mant & 0x3FFFF),
                          static_cast<int>(cfg.recip.shift & 0x3F));
  freq_est_ = saturate(y, 18);
  return t;
}

}  // namespace servo_model
