// =============================================================================
// tests_fit.cpp : least-squares acquisition at the end of four hops
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <string>
#include <vector>

#include "chain_end.h"

namespace vp {

namespace {

// =============================================================================
// Constants of the acquisition
// =============================================================================

constexpr unsigned kFitMin = 10;
constexpr unsigned kFitTableTop = 48;
constexpr unsigned kFitIndexTop = 63;
constexpr unsigned kCountTop = 15;
constexpr int64_t kRefLead = 48;
constexpr int64_t kDecideCycles = 3;  // D = R + 3
constexpr int64_t kStageCycles = 17;  // word of a fit step written at the end of D + 17
constexpr int64_t kPollCycles = 120;  // report to the first register read
constexpr unsigned kShownMismatches = 16;

int64_t floor_shift(__int128 x, int s) {
  if (s <= 0) return static_cast<int64_t>(x * (static_cast<__int128>(1) << -s));
  const __int128 q = x >> s;  // arithmetic on the compilers in use
  return static_cast<int64_t>(q);
}

int64_t sat(int64_t x, unsigned bits) {
  const int64_t top = (int64_t{1} << (bits - 1)) - 1;
  return std::clamp<int64_t>(x, -top - 1, top);
}

// (x shifted left by s, right when negative), saturated to 48 bits
int64_t shift48(__int128 x, int s) {
  __int128 v = s >= 0 ? x * (static_cast<__int128>(1) << s) : (x >> -s);
  const __int128 top = (static_cast<__int128>(1) << 47) - 1;
  v = std::clamp<__int128>(v, -top - 1, top);
  return static_cast<int64_t>(v);
}

unsigned bit_length(uint64_t x) {
  unsigned n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

// =============================================================================
// Weights of the newest frame in the line through j = 1 and 3 .. j
// =============================================================================

struct Weights {
  int64_t a = 0;  // A_j = round(2^17 a_j)
  int64_t b = 0;  // B_j = round(2^19 b_j)
};

Weights fit_weights(unsigned j) {
  j = std::min(j, kFitTableTop);
  __int128 n = j - 1, sx = 1, sxx = 1;
  for (unsigned x = 3; x <= j; ++x) {
    sx += x;
    sxx += static_cast<__int128>(x) * x;
  }
  const __int128 den = n * sxx - sx * sx;  // N·S_xx
  const __int128 dev = n * j - sx;          // N·(j − mean)
  const __int128 a_num = den + dev * dev;   // a = a_num / (N·den)
  const __int128 a_den = n * den;
  Weights w;
  w.a = static_cast<int64_t>(((a_num << 18) + a_den) / (2 * a_den));
  w.b = static_cast<int64_t>(((dev << 20) + den) / (2 * den));
  return w;
}

// =============================================================================
// Registers read once a frame
// =============================================================================

struct Regs {
  uint32_t status = 0;
  uint32_t miss = 0;
  int32_t err = 0;
  int32_t integ = 0;
  int32_t y = 0;
  int32_t arrival = 0;
  int64_t period = 0;  // staged word, 24 fraction bits
  unsigned state() const { return status & 7; }
  bool stepped() const { return status & 0x10; }
  bool settled() const { return status & 0x20; }
};

Regs read_regs(Env& env, Dut& d) {
  Regs r;
  r.status = env.read(d, reg::kStatus);
  r.miss = env.read(d, reg::kMissCnt);
  r.err = static_cast<int32_t>(env.read(d, reg::kPhaseErr));
  r.integ = static_cast<int32_t>(env.read(d, reg::kInteg));
  r.y = static_cast<int32_t>(env.read(d, reg::kFreqEst) << 14) >> 14;
  r.arrival = static_cast<int32_t>(env.read(d, reg::kArrival));
  r.period = (static_cast<int64_t>(env.read(d, reg::kPeriodInt)) << 24) | (env.read(d, reg::kPeriodFrac) & 0xFFFFFF);
  return r;
}

// =============================================================================
// Stimulus
// =============================================================================

// A change of the correction from a frame counted after the phase step's frame
struct Jump {
  unsigned after = 0;
  unsigned fine = 0;  // hop in fine steps
  double ns = 0;      // and in ns
  bool set_valid = false;
  bool clear_valid = false;
};

struct FitCase {
  EndSetup setup;
  unsigned lock_count = 4;
  bool valid_from_start = true;
  std::vector<Jump> jumps;
  unsigned nominal_lock_j = kFitMin;  // with every window taken and no restart from noise
  int drift_d = -1;                   // d of the frequency step that the timing must give, -1 for any
};

int64_t units_of_fine(unsigned fine, unsigned fw) { return static_cast<int64_t>(fine) << (7 - fw); }

int64_t units_of_ns(double ns) { return std::llround(ns * 1e6 / (kNominalCycleFs / 128.0)); }

// =============================================================================
// Frame-by-frame check of the acquisition (sections 5.3 and 6.1)
// =============================================================================

enum class Kind {
  kPhase,
  kHold,
  kWait,
  kValidWait,
  kFreq,
  kThreshFreq,
  kAcquire,
  kRestep,
  kThreshRestep,
  kLock,
  kMiss
};

const char* kind_name(Kind k) {
  switch (k) {
    case Kind::kPhase: return "phase step";
    case Kind::kHold: return "hold";
    case Kind::kWait: return "wait for a step";
    case Kind::kValidWait: return "wait on CORR_VALID";
    case Kind::kFreq: return "frequency step";
    case Kind::kThreshFreq: return "threshold frequency step";
    case Kind::kAcquire: return "acquire step";
    case Kind::kRestep: return "re-step";
    case Kind::kThreshRestep: return "threshold re-step";
    case Kind::kLock: return "lock update";
    case Kind::kMiss: return "miss";
  }
  return "?";
}

class FitCheck {
 public:
  FitCheck(ChainEnd& end, const FitCase& fc, std::shared_ptr<int64_t> step_frame)
      : end_(end), env_(end.env), dut_(*end.bench->dut), fc_(fc), step_frame_out_(std::move(step_frame)) {
    corr_ref_ = end.bench->link->hop_correction();
    fw_ = dut_.fine_w;
    m_ = fc.setup.m;
    l_m_ = m_ <= 1 ? 0 : bit_length(m_ - 1);
    r_m_ = static_cast<int64_t>(std::llround(std::ldexp(1.0, 17 + static_cast<int>(l_m_)) / m_));
  }

  // Registers that the arithmetic needs, read once after the configuration
  void configure() {
    const uint32_t lock = env_.read(dut_, reg::kLock);
    lock_thresh_ = lock & 0xFFFF;
    lock_count_ = (lock >> 16) & 0xF;
    const uint32_t recip = env_.read(dut_, reg::kRecip);
    recip_mant_ = recip & 0x3FFFF;
    recip_shift_ = (recip >> 24) & 0x3F;
    p_nom_ = (static_cast<int64_t>(env_.read(dut_, reg::kPNomInt)) << 24) |
             (env_.read(dut_, reg::kPNomFrac) & 0xFFFFFF);
    i_max_ = env_.read(dut_, reg::kIMax) & 0x7FFFFFFF;
    const uint32_t kp = env_.read(dut_, reg::kKpAcq), ki = env_.read(dut_, reg::kKiAcq);
    kp_mant_ = kp & 0x3FFFF;
    kp_shift_ = (kp >> 24) & 0x3F;
    ki_mant_ = ki & 0x3FFFF;
    ki_shift_ = (ki >> 24) & 0x3F;
    period_w_ = 13 + fw_ + 24;
  }

  // Frames from the CTRL write until STATUS reads TRACK; returns periods from the write, or -1
  double run() {
    const double cyc = dut_.cycle_fs();
    const Master& master = *end_.bench->master;
    const MasterLink& link = *end_.bench->link;
    prev_ = read_regs(env_, dut_);
    unsigned k = 0;
    while (master.frame_zero_fs(k) + link.delay_fs + kSyncBits * kBitCycles * cyc <
           static_cast<double>(end_.ctrl_fs) + 10 * cyc)
      ++k;
    const double limit = static_cast<double>(end_.ctrl_fs) + kEndLockWait * end_.period;
    const unsigned frame_limit = std::max(80u, static_cast<unsigned>(kEndLockWait / m_));
    for (unsigned frames = 0; frames < frame_limit; ++frames, ++k) {
      const double lead = master.frame_zero_fs(k) + link.delay_fs;
      const double poll = lead + (kSyncBits * kBitCycles + kPollCycles) * cyc;
      if (poll > limit && frames > 16) break;
      if (poll > static_cast<double>(env_.now_fs())) env_.run_fs(static_cast<int64_t>(poll) - env_.now_fs());
      const Regs r = read_regs(env_, dut_);
      const bool locked = frame(k, r);
      prev_ = r;
      if (locked) return (poll - static_cast<double>(end_.ctrl_fs)) / end_.period;
      if (r.state() == kLos || r.state() == kOff) break;
    }
    return -1;
  }

  // Figures and verdict of the acquisition
  void summary() {
    end_.figure("phase_step_periods", step_periods_, "periods from the CTRL write");
    end_.figure("lock_j", lock_j_, "fit index of the lock");
    end_.figure("lock_j_spec", spec_lock_j_, "fit index of the lock from the outcomes seen");
    end_.figure("lock_j_nominal", fc_.nominal_lock_j, "fit index without restarts from noise");
    end_.figure("lock_frame", lock_frame_, "frames after the phase step's frame");
    end_.figure("frames_checked", checked_, "frames");
    end_.figure("frames_exact", exact_, "frames that match the prediction");
    end_.figure("mismatches", mismatches_, "frames");
    end_.figure("freq_step_d", freq_d_, "periods on the old word");
    end_.figure("freq_step_carry", freq_carry_, "fine steps");
    CHECK(lock_j_ > 0, "no lock seen in ACQUIRE after the phase step");
    if (fc_.drift_d >= 0) {
      CHECK(freq_d_ == fc_.drift_d, "the frequency step ran d = %d periods on the old word, the case needs %d",
            freq_d_, fc_.drift_d);
    }
    CHECK(mismatches_ == 0, "%u frames of the acquisition differ from sections 5.3 and 6.1 (first at j = %u: %s)",
          mismatches_, first_bad_j_, first_bad_.c_str());
    if (lock_j_ > 0 && spec_lock_j_ > 0) {
      CHECK(lock_j_ == spec_lock_j_, "lock taken at fit index %u, section 5.3 gives %u", lock_j_, spec_lock_j_);
    }
  }

  unsigned lock_j() const { return lock_j_; }

 private:
  // Correction in fine steps (steps 1 and 2)
  int64_t c_f(uint32_t corr, int64_t y) const {
    const int64_t c_loc = static_cast<int64_t>(corr) + floor_shift(static_cast<__int128>(corr >> 6) * y, 22);
    return floor_shift(c_loc, static_cast<int>(7 - fw_));
  }

  // Frequency estimate from I (step 9)
  int64_t y_of(int64_t integ) const {
    const int64_t t = sat(floor_shift(integ, 14), 18);
    return sat(floor_shift(static_cast<__int128>(t) * recip_mant_, static_cast<int>(recip_shift_)), 18);
  }

  // Whole fine steps of Zf at the boundary of frame k + 1, less the fraction
  // of Z at the step, on the step's word: Zf lies at this value or one above
  int64_t zf_after(unsigned k) const {
    const __int128 periods = static_cast<__int128>(k + 1 - step_frame_) * m_;
    return zf_step_ + static_cast<int64_t>((periods * step_period_) >> 24);
  }

  // A frame that only sets A sets it to ts - Zf, with Zf known to within the fraction of Z
  void check_hold_arrival(Kind kind, unsigned k, int64_t ts, int32_t arrival) {
    if (!zf_known_) return;
    const int64_t z = zf_after(k - 1);
    const int64_t a0 = wrap32(ts - z - 1), a1 = wrap32(ts - z);
    if (arrival != a0 && arrival != a1) {
      mismatch(j_, "%s: ARRIVAL %d, expected ts - Zf = %lld or %lld", kind_name(kind), arrival,
               static_cast<long long>(a0), static_cast<long long>(a1));
    }
  }

  // e_full of a phase step of frame k on the carrier of the step before. It
  // refers to the last boundary whose valley lies in cycle R or earlier
  // (section 5.3), frame k's own or, when R falls next to the valley of the
  // one after, that one. Valley and R are known to within a cycle, and Zf to
  // within its fraction.
  std::vector<int64_t> step_errors(unsigned k, int64_t ts, int64_t cf) const {
    const int64_t report = (ts >> fw_) + kSyncBits * kBitCycles;
    auto valley_lo = [&](unsigned frame) { return (zf_after(frame - 1) >> fw_) - 1; };
    auto valley_hi = [&](unsigned frame) { return ((zf_after(frame - 1) + 1) >> fw_) + 1; };
    std::vector<int64_t> errors;
    for (unsigned frame = k; frame <= k + 1; ++frame) {
      if (valley_lo(frame) > report + 1 || valley_hi(frame + 1) <= report - 1) continue;
      const int64_t z = zf_after(frame - 1);
      errors.push_back(wrap32(ts - cf - z - 1));
      errors.push_back(wrap32(ts - cf - z));
    }
    return errors;
  }

  static int64_t wrap32(int64_t x) { return static_cast<int32_t>(static_cast<uint32_t>(x)); }

  int64_t clamp_i(int64_t x) const { return std::clamp<int64_t>(x, -i_max_, i_max_); }

  int64_t clamp_p(int64_t x) const { return std::clamp<int64_t>(x, 0, (int64_t{1} << period_w_) - 1); }

  // Periods d on the old word (section 6.1) and the gain normalization L of
  // section 6.2; -1 when the timing lies too close to a cycle boundary to tell
  void drift_periods(int64_t ts, int64_t zf, int64_t integ, int* d_out, int* l_out) const {
    const double p_fine = static_cast<double>(p_nom_ + integ) / 16777216.0;
    const int64_t r0 = (ts >> fw_) + kSyncBits * kBitCycles;
    std::set<int> ds, ls;
    for (int dr = -1; dr <= 1; ++dr) {
      for (int dv = -1; dv <= 1; ++dv) {
        const int64_t r = r0 + dr;
        int n = 0;
        auto valley = [&](int i) {
          return static_cast<int64_t>(std::floor((static_cast<double>(zf) + i * p_fine) / (1 << fw_))) + dv;
        };
        while (valley(n) <= r) ++n;
        const int64_t commit = valley(n) - kRefLead;
        const int64_t write = r + kDecideCycles + kStageCycles;
        ds.insert(n + (commit <= write ? 1 : 0));
        ls.insert(static_cast<int>(bit_length(m_ + static_cast<unsigned>(n))));
      }
    }
    *d_out = ds.size() == 1 ? *ds.begin() : -1;
    *l_out = ls.size() == 1 ? *ls.begin() : -1;
  }

  void mismatch(unsigned j, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    char text[320];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    if (!frame_bad_) {
      ++mismatches_;
      if (first_bad_.empty()) {
        first_bad_ = text;
        first_bad_j_ = j;
      }
    }
    frame_bad_ = true;
    if (shown_++ < kShownMismatches) report.info("  j = %u: %s", j, text);
  }

  // One frame's outcome; true once STATUS reads TRACK
  bool frame(unsigned k, const Regs& r) {
    const LinkFrame* lf = nullptr;
    for (auto it = end_.bench->link->line.frames.rbegin(); it != end_.bench->link->line.frames.rend(); ++it) {
      if (it->index == k) {
        lf = &*it;
        break;
      }
    }
    if (!lf) return false;
    const uint32_t corr = lf->plan.frame.corr;
    const bool cv = lf->plan.frame.corr_valid;
    frame_bad_ = false;

    // Phase step, due on the frame after a wait on CORR_VALID
    if (j_ == 0) {
      const bool due = step_due_;
      step_due_ = false;
      if (!r.stepped() || r.state() != kAcquire) {
        if (due) {
          mismatch(1, "no phase step on the frame after the wait on CORR_VALID: STATUS 0x%08x", r.status);
          log(k, Kind::kPhase, corr, cv, r, -1, 0);
        }
        return r.state() == kTrack;
      }
      const std::vector<int64_t> e_step = due && zf_known_ ? step_errors(k, lf->ts_fine, c_f(corr, prev_.y)) :
                                                             std::vector<int64_t>{};
      j_ = 1;
      step_frame_ = k;
      if (*step_frame_out_ < 0) *step_frame_out_ = k;
      count_ = 0;
      cv_step_ = cv;
      carry_ = 0;
      thresh_restep_ = false;
      if (step_periods_ < 0) {
        step_periods_ = (end_.bench->master->frame_zero_fs(k) - static_cast<double>(end_.ctrl_fs)) / end_.period;
      }
      ++checked_;
      const int64_t a = c_f(corr, prev_.y);
      if (r.integ != prev_.integ) mismatch(1, "phase step moved INTEG from %d to %d", prev_.integ, r.integ);
      if (r.arrival != a) mismatch(1, "phase step: ARRIVAL %d, c_f %lld", r.arrival, static_cast<long long>(a));

      if (!e_step.empty()) {
        std::string text;
        for (int64_t e : e_step) text += " " + std::to_string(e);
        if (std::find(e_step.begin(), e_step.end(), r.err) == e_step.end()) {
          mismatch(1, "phase step after the wait: PHASE_ERR %d, expected one of%s", r.err, text.c_str());
        } else {
          report.info("  phase step after the wait: PHASE_ERR %d, one of%s", r.err, text.c_str());
        }
      }

      // Carrier of this step: Zf of its boundary is ts - c_f, with the fraction of Z kept
      zf_known_ = true;
      zf_step_ = lf->ts_fine - a;
      step_period_ = r.period;
      log(k, Kind::kPhase, corr, cv, r, -1, 0);
      if (!frame_bad_) ++exact_;
      return false;
    }

    // Outcome of the window
    const bool miss = r.miss != prev_.miss;
    j_ = std::min(j_ + 1, kFitIndexTop);
    const int64_t e_full = r.err;
    const int64_t e = sat(e_full, 18);
    Kind kind = Kind::kAcquire;
    if (j_ <= 3 && cv != cv_step_) {
      kind = Kind::kValidWait;
    } else if (miss) {
      kind = j_ <= 3 ? Kind::kWait : Kind::kMiss;
    } else if (j_ == 2) {
      kind = Kind::kHold;
    } else if (j_ == 3) {
      kind = Kind::kFreq;
    } else if (cv != cv_step_) {
      kind = Kind::kRestep;
    } else if (std::llabs(e_full) >= 2 * static_cast<int64_t>(lock_thresh_)) {
      kind = thresh_restep_ && cv ? Kind::kThreshFreq : Kind::kThreshRestep;
    } else if (cv && std::llabs(e) < lock_thresh_ && count_ + 1 >= lock_count_ && j_ >= kFitMin) {
      kind = Kind::kLock;
    }
    ++checked_;
    const bool seen_lock = r.state() == kTrack;
    if (kind == Kind::kLock && spec_lock_j_ == 0) spec_lock_j_ = j_;
    if (seen_lock) {
      lock_j_ = j_;
      lock_frame_ = static_cast<int>(k - step_frame_);
    }
    if (kind == Kind::kLock && !seen_lock) {
      mismatch(j_, "count %u, |e| %lld < LOCK_THRESH and CORR_VALID set, but STATUS reads %s", count_,
               static_cast<long long>(std::llabs(e)), state_name(r.state()));
    }
    if (kind != Kind::kLock && seen_lock) mismatch(j_, "lock taken where section 5.3 gives the %s", kind_name(kind));

    // Expected registers
    const int64_t i0 = prev_.integ;
    const int64_t cf = c_f(corr, prev_.y);
    const int64_t carry_in = carry_;
    bool carry_known = carry_known_;
    int d = -1, l_bits = -1;
    const int64_t zf = lf->ts_fine - cf + carry_in - e_full;
    drift_periods(lf->ts_fine, zf, i0, &d, &l_bits);
    carry_ = 0;
    carry_known_ = true;
    switch (kind) {
      case Kind::kValidWait: {
        if (miss) mismatch(j_, "%s raised a miss: MISS_CNT %u, %u before", kind_name(kind), r.miss, prev_.miss);
        if (r.state() != kAcquire) mismatch(j_, "%s: STATUS reads %s", kind_name(kind), state_name(r.state()));
        if (r.stepped()) mismatch(j_, "%s: STEPPED still set (STATUS 0x%08x)", kind_name(kind), r.status);
        if (r.integ != i0) {
          mismatch(j_, "%s moved INTEG from %lld to %d", kind_name(kind), static_cast<long long>(i0), r.integ);
        }
        if (r.period != clamp_p(p_nom_ + i0)) {
          mismatch(j_, "%s: period word 0x%llx, expected P_NOM + I = 0x%llx", kind_name(kind),
                   static_cast<unsigned long long>(r.period),
                   static_cast<unsigned long long>(clamp_p(p_nom_ + i0)));
        }

        check_hold_arrival(kind, k, lf->ts_fine, r.arrival);
        step_due_ = true;
        break;
      }
      case Kind::kMiss:
      case Kind::kWait:
      case Kind::kHold:
        if (r.integ != i0) {
          mismatch(j_, "%s moved INTEG from %lld to %d", kind_name(kind), static_cast<long long>(i0), r.integ);
        }
        if (kind == Kind::kHold) check_hold_arrival(kind, k, lf->ts_fine, r.arrival);
        break;
      case Kind::kRestep:
      case Kind::kThreshRestep: {
        if (r.integ != i0) {
          mismatch(j_, "%s moved INTEG from %lld to %d", kind_name(kind), static_cast<long long>(i0), r.integ);
        }
        const int64_t a = cf - carry_in;
        if (carry_known && r.arrival != a) {
          mismatch(j_, "%s: ARRIVAL %d, expected c_f - carry = %lld - %lld", kind_name(kind), r.arrival,
                   static_cast<long long>(cf), static_cast<long long>(carry_in));
        }
        break;
      }
      case Kind::kFreq:
      case Kind::kThreshFreq:
      case Kind::kAcquire: {
        const bool freq = kind != Kind::kAcquire;
        const Weights wj = fit_weights(j_);
        const int64_t g = freq ? r_m_ : ((wj.b * r_m_) >> 18);
        const int64_t term = shift48(static_cast<__int128>(g) * e, 6 - static_cast<int>(l_m_));
        const int64_t i1 = clamp_i(i0 + term);
        const int64_t y1 = y_of(i1);
        const int64_t p1 = clamp_p(p_nom_ + i1);
        if (r.integ != i1) {
          mismatch(j_, "%s (e %lld, g %lld): INTEG %d, expected %lld (from %lld)", kind_name(kind),
                   static_cast<long long>(e), static_cast<long long>(g), r.integ, static_cast<long long>(i1),
                   static_cast<long long>(i0));
        }
        if (r.y != y1) mismatch(j_, "%s: FREQ_EST %d, expected %lld", kind_name(kind), r.y, static_cast<long long>(y1));
        if (r.period != p1) {
          mismatch(j_, "%s: period word 0x%llx, expected 0x%llx", kind_name(kind),
                   static_cast<unsigned long long>(r.period), static_cast<unsigned long long>(p1));
        }
        const int64_t w = sat(floor_shift(i1 - i0, 16), 18);
        const int64_t u = freq ? e_full : floor_shift(static_cast<__int128>(wj.a) * e + (1 << 16), 17);
        const int64_t cf1 = c_f(corr, y1);
        if (d < 0) {
          carry_known_ = false;
          report.info("  j = %u: the drift periods d lie too close to a cycle boundary, ARRIVAL not checked", j_);
        } else {
          const int64_t v = floor_shift(static_cast<__int128>(d) * w + 128, 8);
          const int64_t a = e_full - carry_in - u - v + cf1;
          if (carry_known && r.arrival != a) {
            mismatch(j_, "%s (d %d, w %lld, u %lld, v %lld, carry in %lld): ARRIVAL %d, expected %lld",
                     kind_name(kind), d, static_cast<long long>(w), static_cast<long long>(u),
                     static_cast<long long>(v), static_cast<long long>(carry_in), r.arrival,
                     static_cast<long long>(a));
          }
          if (d > static_cast<int>(m_)) {
            carry_ = floor_shift(static_cast<__int128>(d - static_cast<int>(m_)) * w + 128, 8);
          }
        }
        if (freq && !r.settled()) mismatch(j_, "FREQ_SETTLED clear after the frequency step");
        if (kind == Kind::kFreq && freq_d_ < 0) {
          freq_d_ = d;
          freq_carry_ = static_cast<double>(carry_);
        }
        break;
      }
      case Kind::kLock: {
        if (l_bits < 0) {
          report.info("  j = %u: L lies too close to a cycle boundary, the lock update is not checked", j_);
          break;
        }
        const int s_i = std::min<int>(static_cast<int>(ki_shift_) + l_bits + 1, 63);
        const int s_p = std::min<int>(static_cast<int>(kp_shift_) + l_bits + 1, 63);
        const int64_t i1 = clamp_i(i0 + shift48(static_cast<__int128>(ki_mant_) * e, 24 - s_i));
        const int64_t p1 = clamp_p(p_nom_ + i1 + shift48(static_cast<__int128>(kp_mant_) * e, 24 - s_p));
        const int64_t a = e_full + cf - carry_in;
        if (r.integ != i1) {
          mismatch(j_, "lock update (e %lld, L %d): INTEG %d, expected %lld (from %lld)", static_cast<long long>(e),
                   l_bits, r.integ, static_cast<long long>(i1), static_cast<long long>(i0));
        }
        if (r.period != p1) {
          mismatch(j_, "lock update: period word 0x%llx, expected 0x%llx", static_cast<unsigned long long>(r.period),
                   static_cast<unsigned long long>(p1));
        }
        if (r.y != y_of(i1)) {
          mismatch(j_, "lock update: FREQ_EST %d, expected %lld", r.y, static_cast<long long>(y_of(i1)));
        }
        if (carry_known && r.arrival != a) {
          mismatch(j_, "lock update: ARRIVAL %d, expected ts - Zf = %lld", r.arrival, static_cast<long long>(a));
        }
        break;
      }
      case Kind::kPhase:
        break;
    }
    const bool fit_step = kind == Kind::kFreq || kind == Kind::kThreshFreq || kind == Kind::kAcquire;
    log(k, kind, corr, cv, r, fit_step ? d : -1, carry_);
    if (!frame_bad_) ++exact_;

    // Lock count and fit index for the next frame
    switch (kind) {
      case Kind::kWait:
      case Kind::kValidWait:
        j_ = 0;
        break;
      case Kind::kMiss:
      case Kind::kRestep:
      case Kind::kThreshRestep:
      case Kind::kFreq:
        count_ = 0;
        break;
      case Kind::kThreshFreq:
        count_ = 0;
        j_ = 3;
        break;
      case Kind::kAcquire:
        if (cv) count_ = std::llabs(e) < lock_thresh_ ? std::min(count_ + 1, kCountTop) : 0;
        break;
      default:
        break;
    }
    if (kind == Kind::kRestep || kind == Kind::kThreshRestep || kind == Kind::kFreq || kind == Kind::kThreshFreq) {
      cv_step_ = cv;
    }
    thresh_restep_ = kind == Kind::kThreshRestep;
    return seen_lock;
  }

  void log(unsigned k, Kind kind, uint32_t corr, bool cv, const Regs& r, int d, int64_t carry) {
    report.info("  frame %3u j %2u %-24s cv %d corr %+6lld e_full %6d INTEG %11d FREQ_EST %7d ARRIVAL %9d d %2d"
                " carry %lld count %u",
                k - step_frame_, j_, kind_name(kind), cv ? 1 : 0,
                static_cast<long long>(corr) - static_cast<long long>(corr_ref_), r.err, r.integ, r.y, r.arrival, d,
                static_cast<long long>(carry), count_);
  }

  ChainEnd& end_;
  Env& env_;
  Dut& dut_;
  FitCase fc_;
  unsigned fw_ = 5, m_ = 16, l_m_ = 4;
  int64_t r_m_ = 0;
  unsigned lock_thresh_ = 32, lock_count_ = 4;
  int64_t recip_mant_ = 0, recip_shift_ = 0, p_nom_ = 0, i_max_ = 0;
  int64_t kp_mant_ = 0, kp_shift_ = 0, ki_mant_ = 0, ki_shift_ = 0;
  unsigned period_w_ = 42;

  Regs prev_;
  unsigned j_ = 0, count_ = 0, step_frame_ = 0;
  bool cv_step_ = false, thresh_restep_ = false;
  bool step_due_ = false, zf_known_ = false;
  int64_t zf_step_ = 0, step_period_ = 0;
  uint32_t corr_ref_ = 0;
  std::shared_ptr<int64_t> step_frame_out_;
  int64_t carry_ = 0;
  bool carry_known_ = true;
  bool frame_bad_ = false;

  double step_periods_ = -1;
  unsigned lock_j_ = 0, spec_lock_j_ = 0, checked_ = 0, exact_ = 0, mismatches_ = 0, first_bad_j_ = 0, shown_ = 0;
  std::string first_bad_;
  int freq_d_ = -1, lock_frame_ = -1;
  double freq_carry_ = 0;
};

// =============================================================================
// One test: stimulus, acquisition check, then tracking from lock
// =============================================================================

void fit_test(Env& env, const FitCase& fc) {
  ChainEnd end(env, fc.setup);
  Bench& b = *end.bench;
  const unsigned fw = b.dut->fine_w;

  // Correction short of the hops that complete later
  std::vector<int64_t> units;
  int64_t missing = 0;
  for (const Jump& jump : fc.jumps) {
    units.push_back(units_of_fine(jump.fine, fw) + units_of_ns(jump.ns));
    missing += units.back();
  }
  const int64_t full = b.link->hop_correction();
  b.link->corr_valid = fc.valid_from_start;
  auto step_frame = std::make_shared<int64_t>(-1);
  b.link->hook = [jumps = fc.jumps, valid0 = fc.valid_from_start, units, full, missing, step_frame](
                     unsigned k, FramePlan& p) {
    int64_t corr = full - missing;
    bool valid = valid0;
    for (size_t i = 0; i < jumps.size(); ++i) {
      if (*step_frame >= 0 && static_cast<int64_t>(k) >= *step_frame + jumps[i].after) {
        corr += units[i];
        if (jumps[i].set_valid) valid = true;
        if (jumps[i].clear_valid) valid = false;
      }
    }
    p.frame.corr = static_cast<uint32_t>(corr) & 0xFFFFFF;
    p.frame.corr_valid = valid;
  };
  end.figure("lock_count", fc.lock_count, "frames");
  end.figure("lock_thresh_units", units_of_fine(1u << fw, fw), "correction units");

  end.start([&](Dut& d) { env.write(d, reg::kLock, (fc.lock_count << 16) | (1u << fw)); });
  FitCheck check(end, fc, step_frame);
  check.configure();
  const double lock = check.run();
  check.summary();
  if (end.lock_found(lock)) end.track();
}

// =============================================================================
// Cases
// =============================================================================

// Reported 20 to 40 cycles before the next valley, so the frequency step's
// word misses that valley's commit point and the old word runs n + 1 periods
FitCase drift_late(unsigned m, double period_cycles) {
  FitCase fc;
  fc.setup.prefix = "fit";
  fc.setup.m = m;
  fc.setup.period_cycles = period_cycles;
  const double report = kSyncBits * kBitCycles;
  fc.setup.latency_low = period_cycles - report - 40;
  fc.setup.latency_high = period_cycles - report - 20;
  fc.setup.latency_seed1 = period_cycles - report - 30;
  fc.drift_d = 2;
  return fc;
}

void fit_drift_late(Env& env) { fit_test(env, drift_late(1, 3900)); }

void fit_drift_late_m2(Env& env) { fit_test(env, drift_late(2, 4800)); }

// M = 1 at 200 kHz, every frame reported after the next boundary (d > M)
void fit_report_late(Env& env) {
  FitCase fc;
  fc.setup.prefix = "fit";
  fc.setup.m = 1;
  fc.setup.period_cycles = 2400;
  fc.setup.latency_low = 2875;
  fc.setup.latency_high = 2875;
  fc.drift_d = 2;
  fit_test(env, fc);
}

// 2 MHz and M = 16 at the chain end's latency, CORR_VALID clear at first. A
// hop of the given fine steps completes at the 6th frame after the phase step
// and CORR_VALID follows 3 frames later with a hop of 20 ns. A hop below
// 2·LOCK_THRESH goes into the fit, and the CORR_VALID re-step restarts the
// count, so the lock comes at j = 14.
FitCase short_hop(unsigned fine) {
  FitCase fc;
  fc.setup.prefix = "fit";
  fc.setup.latency_low = 2870;
  fc.setup.latency_high = 2910;
  fc.setup.latency_seed1 = 2875;
  fc.valid_from_start = false;
  fc.jumps = {{6, fine, 0, false}, {9, 0, 20, true}};
  fc.nominal_lock_j = 14;
  return fc;
}

void fit_short_hop(Env& env) { fit_test(env, short_hop(40)); }

void fit_short_hop_30(Env& env) { fit_test(env, short_hop(30)); }

void fit_short_hop_63(Env& env) { fit_test(env, short_hop(63)); }

// Two hops of 80 fine steps in consecutive frames with CORR_VALID clear: two
// re-steps on the threshold, as the second error may be a second hop, then
// the CORR_VALID re-step at j = 10, so the lock comes at j = 14
void fit_two_hops(Env& env) {
  FitCase fc = short_hop(80);
  fc.jumps.insert(fc.jumps.begin() + 1, {7, 80, 0, false});
  fit_test(env, fc);
}

// The same two changes of 80 fine steps with CORR_VALID set throughout: a
// re-step on the threshold, then the frequency step that follows one, which
// starts the fit again at j = 3. The second change is read as a drift of 80
// fine steps a frame, which the fit from the restart takes out.
void fit_two_jumps_valid(Env& env) {
  FitCase fc = short_hop(80);
  fc.valid_from_start = true;
  fc.jumps = {{6, 80, 0, false}, {7, 80, 0, false}};
  fc.nominal_lock_j = kFitMin;
  fit_test(env, fc);
}

// M = 8 at 1 MHz; LOCK_COUNT = 1 locks at FIT_MIN and 15 at j = 18
FitCase lock_count(unsigned count) {
  FitCase fc;
  fc.setup.prefix = "fit";
  fc.setup.m = 8;
  fc.setup.period_cycles = 480;
  fc.setup.latency_low = 2870;
  fc.setup.latency_high = 2910;
  fc.setup.latency_seed1 = 2875;
  fc.lock_count = count;
  fc.nominal_lock_j = std::max(kFitMin, count + 3);
  return fc;
}

void fit_lock_count_1(Env& env) { fit_test(env, lock_count(1)); }

void fit_lock_count_15(Env& env) { fit_test(env, lock_count(15)); }

// M = 8 at 1 MHz with a CORR_VALID change before the frequency step. At
// j = 2 the correction gains the 20 ns of the hop above as CORR_VALID is set.
// At j = 3 it loses them as CORR_VALID clears, and both come back at j = 6 of
// the new fit as a re-step. The changing frame only sets A, and the next one
// takes a new phase step, so the lock comes at j = 10 of the new fit.
FitCase valid_change(unsigned j) {
  FitCase fc = lock_count(4);
  if (j == 2) {
    fc.valid_from_start = false;
    fc.jumps = {{1, 0, 20, true, false}};
  } else {
    fc.jumps = {{2, 0, -20, false, true}, {8, 0, 20, true, false}};
  }
  return fc;
}

void fit_valid_change_2(Env& env) { fit_test(env, valid_change(2)); }

void fit_valid_change_3(Env& env) { fit_test(env, valid_change(3)); }

Register r1("fit_drift_late", fit_drift_late);
Register r2("fit_drift_late_m2", fit_drift_late_m2);
Register r3("fit_report_late", fit_report_late);
Register r4("fit_short_hop", fit_short_hop);
Register r5("fit_short_hop_30", fit_short_hop_30);
Register r6("fit_short_hop_63", fit_short_hop_63);
Register r7("fit_two_hops", fit_two_hops);
Register r8("fit_lock_count_1", fit_lock_count_1);
Register r9("fit_lock_count_15", fit_lock_count_15);
Register r10("fit_two_jumps_valid", fit_two_jumps_valid);
Register r11("fit_valid_change_2", fit_valid_change_2);
Register r12("fit_valid_change_3", fit_valid_change_3);

}  // namespace

}  // namespace vp
