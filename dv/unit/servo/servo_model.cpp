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
  big_prev_ = false;
  carry_ = 0;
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

// Step 9, y from I
int64_t Servo::estimate(const Config &cfg) const {
  int64_t i_top = saturate(shift_down(integ_, 14), 18);
  __int128 y = shift_down(static_cast<__int128>(i_top) * (cfg.recip.mant & 0x3FFFF),
                          static_cast<int>(cfg.recip.shift & 0x3F));
  return saturate(y, 18);
}

// =============================================================================
// Least-squares gains
// =============================================================================

// Frames at positions 1 and 3 .. j, N = j - 1 of them. With s = sum x,
// q = sum x^2 and D = N q - s^2: b_j = (N j - s) / D and
// a_j = 1/N + (N j - s)^2 / (N D). A_j = round(2^17 a_j) and
// B_j = round(2^19 b_j), rounded half up.
void fit_gains(int fit, uint32_t &phase_gain, uint32_t &slope_gain) {
  int j = fit < 4 ? 4 : (fit > 48 ? 48 : fit);
  __int128 n = j - 1;
  __int128 s = 1;
  __int128 q = 1;
  for (int x = 3; x <= j; ++x) {
    s += x;
    q += static_cast<__int128>(x) * x;
  }
  __int128 d = n * q - s * s;
  __int128 lead = n * j - s;
  __int128 a_num = d + lead * lead;
  __int128 a_den = n * d;
  phase_gain = static_cast<uint32_t>(((a_num << 18) + a_den) / (2 * a_den));
  slope_gain = static_cast<uint32_t>(((lead << 20) + d) / (2 * d));
}

// =============================================================================
// Update
// =============================================================================

// Steps 5s to 13s of a frequency step or an acquire step
void Servo::step_update(const Config &cfg, const Request &req, bool fstep, Trace &t) {
  uint32_t m = cfg.frame_m & 0xFF ? cfg.frame_m & 0xFF : 256;
  int lm = 0;
  while ((1u << lm) < m) ++lm;
  uint64_t num = 1ull << (17 + lm);
  uint64_t recip_m = (2 * num + m) / (2 * m);
  uint32_t phase_gain = 0;
  uint32_t slope_gain = 0;
  fit_gains(req.fit & 0x3F, phase_gain, slope_gain);
  uint64_t g = fstep ? recip_m : (static_cast<uint64_t>(slope_gain) * recip_m) >> 18;

  t.e = saturate(t.e_full, 18);
  t.term_i = product_term({static_cast<uint32_t>(g), 18}, lm, t.e);
  int64_t i_max = static_cast<int64_t>(cfg.i_max & 0x7FFFFFFF);
  int64_t integ_old = integ_;
  integ_ = clamp(integ_ + t.term_i, -i_max, i_max);
  __int128 p = static_cast<__int128>(cfg.p_nom) + integ_;
  __int128 pmax = (static_cast<__int128>(1) << period_w_) - 1;
  period_ = static_cast<uint64_t>(p < 0 ? 0 : (p > pmax ? pmax : p));
  freq_est_ = estimate(cfg);

  // Periods on the old word, and the drift carried to the next frame
  int64_t w = saturate(shift_down(integ_ - integ_old, 16), 18);
  int64_t d = (req.valleys & 0x7FF) + ((req.early || req.committed) ? 1 : 0);
  int64_t v = static_cast<int64_t>(shift_down(static_cast<__int128>(d) * w + 128, 8));
  carry_ = d > m ? static_cast<int64_t>(shift_down(static_cast<__int128>(d - m) * w + 128, 8)) : 0;

  int64_t c_f_new = corr_fine(req.corr);
  int64_t u = fstep ? static_cast<int64_t>(t.e_full)
                    : static_cast<int64_t>(shift_down(
                          static_cast<__int128>(phase_gain) * t.e + (1 << 16), 17));
  uint64_t step = static_cast<uint64_t>(u) + static_cast<uint64_t>(v) -
                  static_cast<uint64_t>(c_f_new) + static_cast<uint64_t>(t.c_f);
  step_value_ = static_cast<int32_t>(static_cast<uint32_t>(step));
  step_ = true;
}

Trace Servo::run(const Config &cfg, const Request &req) {
  Trace t;
  step_ = false;

  // The carry of the step before applies to this job only
  int64_t carry = carry_;
  carry_ = 0;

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
  uint32_t diff = req.ts - static_cast<uint32_t>(t.c_f) - req.ref_time +
                  static_cast<uint32_t>(carry);
  t.e_full = static_cast<int32_t>(diff);
  e_full_ = t.e_full;
  fstep_ = false;
  fit_ = false;

  // An acquire update over the threshold re-steps, or takes a frequency step
  // right after a re-step on the threshold when its CORR_VALID is set
  bool fstep = req.fstep && req.kind == kAcquire;
  int64_t mag = t.e_full < 0 ? -static_cast<int64_t>(t.e_full) : t.e_full;
  int64_t thresh = static_cast<int64_t>(cfg.lock_thresh & 0xFFFF);
  bool big = req.kind == kAcquire && !fstep && mag >= 2 * thresh;
  if (big && big_prev_ && req.corr_valid) {
    fstep = true;
    big = false;
  }
  if (req.kind == kStep || big) {
    step_ = true;
    step_value_ = t.e_full;
    big_prev_ = big;
    return t;
  }
  big_prev_ = false;

  // Frequency steps, and acquire steps on every acquire update but the one
  // that completes a lock
  bool lock = req.kind == kAcquire && !fstep && req.lock_last && mag < thresh;
  if (fstep || (req.kind == kAcquire && !lock)) {
    fstep_ = fstep;
    fit_ = !fstep;
    step_update(cfg, req, fstep, t);
    return t;
  }

  bool acq_gains = req.kind == kAcquire || (req.kind == kTrack && req.handover);
  Gain kp = acq_gains ? cfg.kp_acq : cfg.kp_trk;
  Gain ki = acq_gains ? cfg.ki_acq : cfg.ki_trk;
  int adj = req.gain_adj;

  // The update that completes a lock takes the pair of hand-over update 0
  int kp_adj = lock ? 1 : req.kp_adj;
  int ki_adj = lock ? 1 : req.ki_adj;

  // Steps 4 to 9
  t.e = saturate(t.e_full, 18);
  t.term_i = product_term(ki, adj + ki_adj, t.e);
  int64_t i_max = static_cast<int64_t>(cfg.i_max & 0x7FFFFFFF);
  integ_ = clamp(integ_ + t.term_i, -i_max, i_max);
  t.term_p = product_term(kp, adj + kp_adj, t.e);
  __int128 p = static_cast<__int128>(cfg.p_nom) + integ_ + t.term_p;
  __int128 pmax = (static_cast<__int128>(1) << period_w_) - 1;
  period_ = static_cast<uint64_t>(p < 0 ? 0 : (p > pmax ? pmax : p));
  freq_est_ = estimate(cfg);
  return t;
}

}  // namespace servo_model
