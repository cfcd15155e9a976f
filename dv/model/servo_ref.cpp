// =============================================================================
// servo_ref.cpp : bit-exact servo arithmetic of the specification
// =============================================================================
#include "servo_ref.h"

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

}  // namespace vp
