// =============================================================================
// servo_ref.cpp : bit-exact servo arithmetic of the specification
// =============================================================================
#include "servo_ref.h"

#include <algorithm>

namespace vp {

int64_t floor_shift(int64_t value, unsigned shift) {
  if (shift >= 63) return value < 0 ? -1 : 0;
  if (value >= 0) return value >> shift;
  return -((-value + (int64_t{1} << shift) - 1) >> shift);
}

int64_t saturate(int64_t value, unsigned bits) {
  const int64_t hi = (int64_t{1} << (bits - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (bits - 1));
  return clamp(value, lo, hi);
}

int64_t clamp(int64_t value, int64_t lo, int64_t hi) {
  if (value < lo) return lo;
  if (value > hi) return hi;
  return value;
}

int64_t corr_to_fine(uint32_t corr, int32_t freq_est, unsigned fine_w) {
  const int64_t corr_v = corr & 0xFFFFFFu;
  const int64_t c_loc = corr_v + floor_shift((corr_v >> 6) * int64_t{freq_est}, 22);
  return floor_shift(c_loc, 7 - fine_w);
}

ServoResult phase_error(uint32_t ts, uint32_t corr, int32_t freq_est, uint32_t zf, unsigned fine_w) {
  ServoResult r;
  r.c_f = corr_to_fine(corr, freq_est, fine_w);
  const uint32_t diff = ts - static_cast<uint32_t>(r.c_f) - zf;
  r.e_full = static_cast<int32_t>(diff);
  r.e = static_cast<int32_t>(saturate(r.e_full, 18));
  return r;
}

int64_t gain_term(const Gain& gain, int32_t e) {
  const int64_t product = int64_t{gain.mant & 0x3FFFFu} * e;
  const int left = 24 - static_cast<int>(gain.shift & 0x3Fu);
  const int64_t shifted = left >= 0 ? product * (int64_t{1} << left) : floor_shift(product, -left);
  return saturate(shifted, 48);
}

void servo_update(ServoState& state, int32_t e, const Gain& kp, const Gain& ki, uint64_t p_nom,
                  uint32_t i_max, const Gain& recip, unsigned period_w) {
  // Integrator
  const int64_t limit = i_max & 0x7FFFFFFFu;
  state.integ = clamp(state.integ + gain_term(ki, e), -limit, limit);

  // Period word
  const int64_t p = static_cast<int64_t>(p_nom) + state.integ + gain_term(kp, e);
  state.period = static_cast<uint64_t>(clamp(p, 0, (int64_t{1} << period_w) - 1));

  // Frequency estimate
  const int64_t i_hi = saturate(floor_shift(state.integ, 14), 18);
  state.freq_est = static_cast<int32_t>(
      saturate(floor_shift(i_hi * int64_t{recip.mant & 0x3FFFFu}, recip.shift & 0x3Fu), 18));
}

uint64_t held_period(int64_t integ, uint64_t p_nom, unsigned period_w) {
  const int64_t p = static_cast<int64_t>(p_nom) + integ;
  return static_cast<uint64_t>(clamp(p, 0, (int64_t{1} << period_w) - 1));
}

FitGains fit_gains(unsigned j) {
  j = std::min(std::max(j, kFitFirst), kFitLast);

  // Frames at 1 and 3 .. j, N = j - 1 of them
  int64_t n = 0, sum = 0, sum_sq = 0;
  for (int64_t x = 1; x <= static_cast<int64_t>(j); ++x) {
    if (x == 2) continue;
    ++n;
    sum += x;
    sum_sq += x * x;
  }

  // With S = N·Σx² − (Σx)² and t = N·j − Σx: b = t / S and a = (S + t²) / (N·S)
  const int64_t spread = n * sum_sq - sum * sum;
  const int64_t t = n * static_cast<int64_t>(j) - sum;
  auto nearest = [](int64_t num, int64_t den) { return (2 * num + den) / (2 * den); };
  FitGains g;
  g.b = static_cast<uint32_t>(nearest(t << 19, spread));
  g.a = static_cast<uint32_t>(nearest((spread + t * t) << 17, n * spread));
  return g;
}

unsigned frame_log2(unsigned m) {
  unsigned l = 0;
  while ((1u << l) < m) ++l;
  return l;
}

uint32_t frame_recip(unsigned m) {
  const int64_t num = int64_t{1} << (17 + frame_log2(m));
  return static_cast<uint32_t>((2 * num + m) / (2 * int64_t{m}));
}

StepResult fit_step(ServoState& state, const StepInputs& in) {
  const int32_t e = static_cast<int32_t>(saturate(in.e_full, 18));
  const unsigned l_m = frame_log2(in.m);
  const FitGains gains = fit_gains(in.j);

  // Integrator
  const int64_t g = in.frequency ? int64_t{frame_recip(in.m)} : (int64_t{gains.b} * frame_recip(in.m)) >> 18;
  const int64_t product = g * e;
  const int left = 24 - 18 - static_cast<int>(l_m);
  const int64_t term = saturate(left >= 0 ? product * (int64_t{1} << left) : floor_shift(product, -left), 48);
  const int64_t limit = in.i_max & 0x7FFFFFFFu;
  const int64_t integ_old = state.integ;
  state.integ = clamp(integ_old + term, -limit, limit);

  // Period word and frequency estimate from the new I alone
  const int64_t p = static_cast<int64_t>(in.p_nom) + state.integ;
  state.period = static_cast<uint64_t>(clamp(p, 0, (int64_t{1} << in.period_w) - 1));
  const int64_t i_hi = saturate(floor_shift(state.integ, 14), 18);
  state.freq_est = static_cast<int32_t>(
      saturate(floor_shift(i_hi * int64_t{in.recip.mant & 0x3FFFFu}, in.recip.shift & 0x3Fu), 18));

  // Drift of the old word over d periods, and the move of c_f with y
  const int64_t w = saturate(floor_shift(state.integ - integ_old, 16), 18);
  const int64_t v = floor_shift(in.d * w + (1 << 7), 8);
  const int64_t c_f_new = corr_to_fine(in.corr, state.freq_est, in.fine_w);

  // Phase move, and the drift that boundary s + 1 has not seen
  const int64_t u = in.frequency ? int64_t{in.e_full} : floor_shift(int64_t{gains.a} * e + (1 << 16), 17);
  StepResult out;
  out.step = static_cast<int32_t>(static_cast<uint32_t>(u + v - (c_f_new - in.c_f)));
  const int64_t m = in.m;
  out.carry = in.d > m ? static_cast<int32_t>(floor_shift((in.d - m) * w + (1 << 7), 8)) : 0;
  return out;
}

}  // namespace vp
