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
  e_last_ = 0;
  big_prev_ = false;
  period_ = cfg.p_nom;
}

int64_t Servo::corr_fine(uint32_t corr) const {
  int64_t c = static_cast<int64_t>(corr & 0xFFFFFF);
  __int128 prod = static_cast<__int128>(c >> 6) * freq_est_;
  int64_t c_loc = c + static_cast<int64_t>(shift_down(prod, 22));
  return static_cast<int64_t>(shift_down(c_loc, 7 - fine_w_));
}

int64_t Servo::product_term(const Gain &g, int adj, int64_t e) const {
  __int128 prod = static_cast<__int128>(g.mant & 0x3FFFF) * e;
  int shift = static_cast<int>(g.shift & 0x3F) + adj;
  if (shift > 63) shift = 63;
  int left = 24 - shift;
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
  t.c_f = static_cast<int64_t>(shift_down(t.c_loc, 7 - fine_w_));
  uint32_t diff = req.ts - static_cast<uint32_t>(t.c_f) - req.ref_time;
  t.e_full = static_cast<int32_t>(diff);
  e_full_ = t.e_full;

  // Re-steps and frequency steps move by the drift since the last update
  bool fstep = req.fstep && req.kind == kAcquire;
  int64_t mag = t.e_full < 0 ? -static_cast<int64_t>(t.e_full) : t.e_full;
  bool big = req.kind == kAcquire && !fstep && mag >= 2 * static_cast<int64_t>(cfg.lock_thresh & 0xFFFF);
  int32_t drift = static_cast<int32_t>(static_cast<uint32_t>(t.e_full) - static_cast<uint32_t>(e_last_));
  fstep_ = false;
  if (big && big_prev_) {
    fstep = true;
    big = false;
  }
  if ((req.kind == kStep && req.restep) || big) {
    step_ = true;
    step_value_ = drift;
    big_prev_ = big;
    return t;
  }
  if (req.kind == kStep) {
    step_ = true;
    step_value_ = t.e_full;
    e_last_ = 0;
    big_prev_ = false;
    return t;
  }
  big_prev_ = false;

  bool acq_gains = req.kind == kAcquire || (req.kind == kTrack && req.handover);
  Gain kp = acq_gains ? cfg.kp_acq : cfg.kp_trk;
  Gain ki = acq_gains ? cfg.ki_acq : cfg.ki_trk;
  int64_t e_loop = t.e_full;
  int adj = req.gain_adj;
  if (fstep) {
    uint32_t m = cfg.frame_m & 0xFF ? cfg.frame_m & 0xFF : 256;
    uint32_t lm = 0;
    while ((1u << lm) < m) ++lm;
    uint64_t num = 1ull << (17 + lm);
    ki = {static_cast<uint32_t>((2 * num + m) / (2 * m)), 18};
    adj = static_cast<int>(lm);
    kp.mant = 0;
    step_ = true;
    fstep_ = true;
    step_value_ = drift;
    e_loop = drift;
  } else {
    e_last_ = t.e_full;
  }

  // The update that completes a lock takes the pair of hand-over update 0
  int kp_adj = req.kp_adj;
  int ki_adj = req.ki_adj;
  if (req.kind == kAcquire && !fstep && req.lock_last && mag < static_cast<int64_t>(cfg.lock_thresh & 0xFFFF)) {
    kp_adj = 1;
    ki_adj = 1;
  }

  // Steps 4 to 8
  t.e = saturate(e_loop, 18);
  t.term_i = product_term(ki, fstep ? adj : adj + ki_adj, t.e);
  int64_t i_max = static_cast<int64_t>(cfg.i_max & 0x7FFFFFFF);
  integ_ = clamp(integ_ + t.term_i, -i_max, i_max);
  t.term_p = product_term(kp, adj + kp_adj, t.e);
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
