// =============================================================================
// servo_model.h : fixed-point model of the servo update
// =============================================================================

#ifndef SERVO_MODEL_H
#define SERVO_MODEL_H

#include <cstdint>

namespace servo_model {

enum Job { kStep = 0, kAcquire = 1, kTrack = 2, kHold = 3 };

struct Gain {
  uint32_t mant  = 0;  // 18 bits, unsigned
  uint32_t shift = 0;  // 6 bits
  uint32_t packed() const { return ((shift & 0x3F) << 18) | (mant & 0x3FFFF); }
};

struct Config {
  uint64_t p_nom = 0;
  Gain     kp_acq, ki_acq, kp_trk, ki_trk;
  uint32_t i_max = 0;  // 31 bits
  Gain     recip;
  uint32_t lock_thresh = 16;  // 16 bits
  uint32_t frame_m     = 16;  // 8 bits, 0 meaning 256
};

struct Request {
  int      kind     = kAcquire;
  uint32_t ts       = 0;
  uint32_t corr     = 0;  // 24 bits
  uint32_t ref_time = 0;
  bool     fstep    = false;  // frequency step, acquire jobs only
  bool     restep   = false;  // re-step, step jobs only
  bool     handover = false;  // track job with the acquire gains
  int      gain_adj = 0;      // L, or L_M for a frequency step
  int      kp_adj   = 0;      // step-down c_p of KP
  int      ki_adj   = 0;      // step-down c_i of KI, loop updates only
  bool     lock_last = false;  // an acquire update with a small error locks
  bool     corr_valid = true;  // the frame's CORR_VALID
  int      fit      = 3;       // fit index j, 6 bits
  int      valleys  = 0;       // valley count n of the report, 11 bits
  bool     early    = false;   // the first valley after the report was committed at R + 1
  bool     committed = false;  // a valley is committed and not passed, at D + 18
};

// Intermediate values of one update
struct Trace {
  int64_t c_loc  = 0;
  int64_t c_f    = 0;
  int32_t e_full = 0;
  int64_t e      = 0;
  int64_t term_i = 0;
  int64_t term_p = 0;
};

class Servo {
 public:
  Servo(int fine_w, int period_w) : fine_w_(fine_w), period_w_(period_w) {}

  // State OFF: integrator and estimate cleared, period word at P_NOM
  void off(const Config &cfg);

  // Correction in fine steps for the current estimate (steps 1 and 2)
  int64_t corr_fine(uint32_t corr) const;

  // One job, returns the trace
  Trace run(const Config &cfg, const Request &req);

  int64_t  integ() const { return integ_; }
  int64_t  freq_est() const { return freq_est_; }
  uint64_t period() const { return period_; }
  int32_t  e_full() const { return e_full_; }
  bool     step_taken() const { return step_; }
  bool     fstep_taken() const { return fstep_; }
  bool     fit_taken() const { return fit_; }
  int32_t  step_value() const { return step_value_; }
  int64_t  carry() const { return carry_; }

 private:
  int64_t product_term(const Gain &g, int adj, int64_t e) const;
  int64_t estimate(const Config &cfg) const;
  void    step_update(const Config &cfg, const Request &req, bool fstep, Trace &t);

  int      fine_w_;
  int      period_w_;
  int64_t  integ_      = 0;
  int64_t  freq_est_   = 0;
  uint64_t period_     = 0;
  int32_t  e_full_     = 0;
  bool     step_       = false;
  int32_t  step_value_ = 0;
  bool     big_prev_   = false;  // the last accepted job was a re-step on the threshold
  bool     fstep_      = false;
  bool     fit_        = false;  // the job was an acquire step
  int64_t  carry_      = 0;      // drift carried to the next frame's e_full
};

// Least-squares gains A_j and B_j of the acquire step, j held to 4 .. 48
void fit_gains(int fit, uint32_t &phase_gain, uint32_t &slope_gain);

int64_t saturate(__int128 v, int bits);

}  // namespace servo_model

#endif
