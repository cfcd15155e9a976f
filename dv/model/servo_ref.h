// =============================================================================
// servo_ref.h : bit-exact servo arithmetic of the specification
// =============================================================================
#pragma once

#include <cstdint>

namespace vp {

struct Gain {
  uint32_t mant = 0;
  unsigned shift = 0;
};

struct ServoState {
  int64_t integ = 0;     // I, P units
  uint64_t period = 0;   // staged period word
  int32_t freq_est = 0;  // y, LSB 2^-28
};

struct ServoResult {
  int64_t c_f = 0;
  int32_t e_full = 0;
  int32_t e = 0;
};

// Helpers
int64_t floor_shift(int64_t value, unsigned shift);
int64_t saturate(int64_t value, unsigned bits);
int64_t clamp(int64_t value, int64_t lo, int64_t hi);

// Steps 1 and 2: correction to local fine steps
int64_t corr_to_fine(uint32_t corr, int32_t freq_est, unsigned fine_w);

// Steps 3 and 4 from a timestamp and a boundary fine time
ServoResult phase_error(uint32_t ts, uint32_t corr, int32_t freq_est, uint32_t zf, unsigned fine_w);

// Gain product, steps 5 and 7
int64_t gain_term(const Gain& gain, int32_t e);

// Steps 5 to 9
void servo_update(ServoState& state, int32_t e, const Gain& kp, const Gain& ki, uint64_t p_nom,
                  uint32_t i_max, const Gain& recip, unsigned period_w);

// Holdover word
uint64_t held_period(int64_t integ, uint64_t p_nom, unsigned period_w);

// =============================================================================
// Steps of the acquisition
// =============================================================================

constexpr unsigned kFitFirst = 4;   // first fit index of the gain table, the first acquire step
constexpr unsigned kFitLast = 48;   // the gains stop falling here
constexpr unsigned kFitTop = 63;    // j saturates here
constexpr unsigned kFitMin = 10;    // FIT_MIN, the least j of the lock

// Least-squares weights of the newest frame, A_j = round(2^17·a_j), B_j = round(2^19·b_j)
struct FitGains {
  uint32_t a = 0;
  uint32_t b = 0;
};
FitGains fit_gains(unsigned j);

// L_M = ceil(log2 M) and R(M) = round(2^(17 + L_M) / M)
unsigned frame_log2(unsigned m);
uint32_t frame_recip(unsigned m);

struct StepInputs {
  uint32_t corr = 0;
  int32_t e_full = 0;
  int64_t c_f = 0;
  bool frequency = false;  // g = R(M) and u = e_full
  unsigned j = kFitFirst;
  unsigned m = 16;
  int64_t d = 0;  // periods on the old word from the frame's boundary
  uint64_t p_nom = 0;
  uint32_t i_max = 0;
  Gain recip;
  unsigned period_w = 40;
  unsigned fine_w = 5;
};

struct StepResult {
  int32_t step = 0;   // fine steps by which the carrier moves
  int32_t carry = 0;  // added to the next window's e_full
};

// Steps 5s to 13s: updates I, P and y
StepResult fit_step(ServoState& state, const StepInputs& in);

}  // namespace vp
