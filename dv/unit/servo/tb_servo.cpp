// =============================================================================
// tb_servo.cpp : unit testbench of the servo
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "Vvp_servo_tb.h"
#include "servo_model.h"
#include "verilated.h"

using servo_model::Config;
using servo_model::Gain;
using servo_model::Request;
using servo_model::Servo;

// =============================================================================
// Settings
// =============================================================================

constexpr int  kMaxCycles     = 64;     // SERVO_MAX_CYCLES
constexpr int  kWatchdog      = 2000;   // cycles without done_o
constexpr int  kRandomJobs    = 6000;
constexpr int  kFailPrintMax  = 60;

static const char *kJobName[] = {"STEP", "ACQ", "TRK", "HOLD"};

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  Bench(int argc, char **argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    top_ = std::make_unique<Vvp_servo_tb>(ctx_.get());
    unsigned long seed = 1;
    for (int i = 1; i < argc; ++i)
      if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    rng_.seed(seed * 0x2545F4914F6CDD1Dull + 3);
    adj_rng_.seed(seed * 0x9E3779B97F4A7C15ull + 5);
    seed_ = seed;
    // Falling reset edge so that the asynchronous reset acts at once
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    fine_w_ = top_->fine_w_o;
    period_w_ = top_->period_w_o;
    model_ = std::make_unique<Servo>(fine_w_, period_w_);
  }

  // ===========================================================================
  // Random helpers
  // ===========================================================================

  uint64_t bits(int n) { return n >= 64 ? rng_() : (rng_() & ((1ull << n) - 1)); }
  long irand(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  // ===========================================================================
  // Configuration
  // ===========================================================================

  Config reset_config() const {
    Config c;
    c.p_nom = (480ull << fine_w_) << 24;
    c.kp_acq = {0x20000, 17};
    c.ki_acq = {0x20000, 19};
    c.kp_trk = {0x31EB8, 20};
    c.ki_trk = {0x28F5C, 25};
    c.i_max = 0x20000000;
    c.recip = {139810, static_cast<uint32_t>(8 + fine_w_)};
    c.lock_thresh = 1u << fine_w_;
    c.frame_m = 16;
    return c;
  }

  Gain random_gain() {
    Gain g;
    g.mant = static_cast<uint32_t>(bits(18));
    int pick = static_cast<int>(irand(0, 9));
    if (pick < 6) g.shift = static_cast<uint32_t>(irand(18, 34));
    else if (pick < 8) g.shift = static_cast<uint32_t>(irand(0, 63));
    else g.shift = coin(0.5) ? 0 : 63;
    if (coin(0.05)) g.mant = coin(0.5) ? 0 : 0x3FFFF;
    return g;
  }

  Config random_config() {
    Config c = reset_config();
    int pick = static_cast<int>(irand(0, 9));
    uint64_t pmax = (1ull << period_w_) - 1;
    if (pick < 5) {
      uint64_t cycles = static_cast<uint64_t>(irand(160, (1 << 13) - 1));
      c.p_nom = ((cycles << fine_w_) << 24) + bits(24 + fine_w_);
    } else if (pick < 8) {
      c.p_nom = bits(period_w_);
    } else {
      c.p_nom = coin(0.5) ? pmax - bits(20) : bits(20);
    }
    c.p_nom &= pmax;
    c.kp_acq = random_gain();
    c.ki_acq = random_gain();
    c.kp_trk = random_gain();
    c.ki_trk = random_gain();
    int imax_pick = static_cast<int>(irand(0, 9));
    if (imax_pick < 5) c.i_max = static_cast<uint32_t>(bits(31));
    else if (imax_pick < 8) c.i_max = static_cast<uint32_t>(bits(static_cast<int>(irand(1, 30))));
    else c.i_max = coin(0.5) ? 0 : 0x7FFFFFFF;
    c.recip.mant = static_cast<uint32_t>(bits(18));
    c.recip.shift = static_cast<uint32_t>(coin(0.7) ? irand(8, 20) : irand(0, 63));
    int thresh_pick = static_cast<int>(irand(0, 9));
    if (thresh_pick < 6) c.lock_thresh = static_cast<uint32_t>(irand(1, 4096));
    else if (thresh_pick < 8) c.lock_thresh = static_cast<uint32_t>(bits(16));
    else c.lock_thresh = coin(0.5) ? 0 : 0xFFFF;
    c.frame_m = static_cast<uint32_t>(coin(0.5) ? (coin(0.5) ? 16 : 8) : irand(0, 255));
    return c;
  }

  void apply_config(const Config &c) {
    cfg_ = c;
    top_->p_nom_i = c.p_nom;
    top_->kp_acq_i = c.kp_acq.packed();
    top_->ki_acq_i = c.ki_acq.packed();
    top_->kp_trk_i = c.kp_trk.packed();
    top_->ki_trk_i = c.ki_trk.packed();
    top_->i_max_i = c.i_max;
    top_->recip_i = c.recip.packed();
    top_->lock_thresh_i = static_cast<uint16_t>(c.lock_thresh);
    top_->frame_m_i = static_cast<uint8_t>(c.frame_m);
    if (top_->off_i) {
      model_->off(cfg_);
      p_nom_stable_ = 0;
    }
  }

  // ===========================================================================
  // Clock and per-cycle checks
  // ===========================================================================

  void fail(const std::string &msg) {
    if (fails_ < kFailPrintMax) std::printf("FAIL cycle %ld: %s\n", cycle_, msg.c_str());
    ++fails_;
  }

  // One cycle: inputs are already set; outputs are read before the edge
  void tick() {
    top_->clk_i = 0;
    top_->eval();

    if (!top_->rst_ni) {
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
      return;
    }
    if (top_->step_o) ++steps_seen_;
    if (top_->done_o && !in_job_) fail("done_o without a job in flight");
    if (top_->step_o && !in_job_) fail("step_o without a job in flight");

    // Staged word follows P_NOM while off
    if (top_->off_i) {
      if (off_cycles_ >= 3 && p_nom_stable_ >= 3 && top_->p_stage_o != cfg_.p_nom)
        fail(hex("p_stage_o while off", top_->p_stage_o, cfg_.p_nom));
      ++off_cycles_;
    } else if (!in_job_ && check_stage_ && top_->p_stage_o != stage_expected_) {
      fail(hex("p_stage_o between jobs", top_->p_stage_o, stage_expected_));
      stage_expected_ = top_->p_stage_o;
    }
    ++p_nom_stable_;

    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  std::string hex(const char *what, uint64_t seen, uint64_t want) {
    char b[160];
    std::snprintf(b, sizeof b, "%s seen 0x%" PRIx64 " expected 0x%" PRIx64, what, seen, want);
    return b;
  }

  void idle(int n) {
    top_->req_valid_i = 0;
    for (int i = 0; i < n; ++i) tick();
  }

  void reset() {
    top_->rst_ni = 0;
    top_->off_i = 1;
    top_->req_valid_i = 0;
    top_->test_en_i = 0;
    apply_config(reset_config());
    for (int i = 0; i < 5; ++i) tick();
    top_->rst_ni = 1;
    off_cycles_ = 0;
    model_->off(cfg_);
    idle(8);
    set_off(false);
  }

  void set_off(bool on) {
    if (on) {
      top_->off_i = 1;
      off_cycles_ = 0;
      model_->off(cfg_);
      e_known_ = false;
    } else {
      top_->off_i = 0;
      stage_expected_ = cfg_.p_nom;
      check_stage_ = true;
    }
  }

  void change_p_nom_while_off(uint64_t p_nom) {
    cfg_.p_nom = p_nom;
    top_->p_nom_i = p_nom;
    p_nom_stable_ = 0;
    model_->off(cfg_);
  }

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Request with a chosen phase error
  Request make_request(int kind, int64_t e_target, uint32_t corr) {
    Request r;
    r.kind = kind;
    r.corr = corr & 0xFFFFFF;
    r.ts = static_cast<uint32_t>(bits(32));
    int64_t c_f = model_->corr_fine(r.corr);
    r.ref_time = r.ts - static_cast<uint32_t>(c_f) - static_cast<uint32_t>(e_target);
    if (kind == servo_model::kAcquire || kind == servo_model::kTrack) {
      r.gain_adj = static_cast<int>(coin(0.6) ? irand(3, 12) : irand(0, 31));
      r.kp_adj = static_cast<int>(adj_rng_() & 7);
      r.ki_adj = static_cast<int>(adj_rng_() & 7);
      r.lock_last = (adj_rng_() & 1) != 0;
      r.corr_valid = coin(0.6);
      r.fit = static_cast<int>(coin(0.8) ? irand(3, 48) : irand(0, 63));
      r.valleys = static_cast<int>(coin(0.7) ? irand(0, 40) : bits(11));
      r.early = coin(0.3);
      r.committed = coin(0.3);
    }
    if (kind == servo_model::kStep) r.restep = coin(0.5);
    if (kind == servo_model::kTrack) r.handover = coin(0.2);
    if (kind == servo_model::kAcquire && coin(fstep_share_)) {
      r.fstep = true;
      r.gain_adj = static_cast<int>(coin(0.8) ? irand(0, 8) : irand(0, 31));
    }
    return r;
  }

  // Issues one job and checks it; abandon_after > 0 raises off_i mid-job
  bool job(const Request &r, const std::string &tag, int abandon_after = 0) {
    if (top_->busy_o) fail(tag + ": busy_o high before the request");
    uint64_t old_p = model_->period();
    int32_t old_e = model_->e_full();
    bool old_e_known = e_known_;

    top_->req_kind_i = r.kind;
    top_->req_ts_i = r.ts;
    top_->req_corr_i = r.corr;
    top_->req_ref_time_i = r.ref_time;
    top_->req_seq_i = static_cast<uint8_t>(bits(8));
    top_->req_corr_valid_i = r.kind == servo_model::kTrack ? 1 : r.corr_valid;
    top_->req_fstep_i = r.fstep;
    top_->req_restep_i = r.restep;
    top_->req_handover_i = r.handover;
    top_->req_gain_adj_i = static_cast<uint8_t>(r.gain_adj);
    top_->req_kp_adj_i = static_cast<uint8_t>(r.kp_adj);
    top_->req_ki_adj_i = static_cast<uint8_t>(r.ki_adj);
    top_->req_lock_last_i = r.lock_last;
    top_->req_fit_i = static_cast<uint8_t>(r.fit);
    top_->req_valleys_i = static_cast<uint16_t>(r.valleys);
    top_->req_early_i = r.early;
    top_->committed_i = r.committed;
    top_->req_valid_i = 1;

    Servo before = *model_;
    servo_model::Trace tr = model_->run(cfg_, r);
    uint64_t new_p = model_->period();
    const Servo expected = *model_;

    in_job_ = true;
    steps_seen_ = 0;
    long start = cycle_;
    long first_new = -1;
    long done_at = -1;
    bool ok = true;

    for (int i = 0; i < kWatchdog; ++i) {
      bool done_now;
      top_->clk_i = 0;
      top_->eval();
      done_now = top_->done_o;
      uint64_t stage = top_->p_stage_o;
      if (abandon_after == 0) {
        if (stage == new_p && first_new < 0) first_new = cycle_;
        if (stage != new_p && stage != old_p && !top_->off_i)
          fail(tag + ": " + hex("p_stage_o mid-update", stage, new_p)), ok = false;
      }
      if (done_now) {
        done_at = cycle_;
        if (abandon_after > 0 && cycle_ > start + abandon_after) {
          fail(tag + ": done_o after off_i abandoned the job");
          ok = false;
        }
        // A result in the cycle off_i rises may show either state
        if (abandon_after == 0 || cycle_ < start + abandon_after)
          read_result(r, tr, tag, old_e, old_e_known, expected, ok);
      }
      if (cycle_ > start && !done_now && i > 0 && !top_->busy_o && abandon_after == 0) {
        fail(tag + ": busy_o low before done_o");
        ok = false;
      }
      tick_after_eval();
      top_->req_valid_i = 0;
      if (scramble_) scramble_request();
      if (abandon_after > 0 && cycle_ == start + abandon_after) {
        set_off(true);
      }
      if (done_at >= 0 && abandon_after == 0) break;
      if (abandon_after > 0 && cycle_ >= start + abandon_after + kMaxCycles + 8) break;
    }
    in_job_ = false;

    if (abandon_after > 0) {
      *model_ = before;
      model_->off(cfg_);
      return ok;
    }
    if (done_at < 0) {
      fail(tag + ": watchdog, no done_o");
      return false;
    }
    if (done_at - start > kMaxCycles) {
      fail(tag + ": update took " + std::to_string(done_at - start) + " cycles");
      ok = false;
    }
    if (first_new < 0 || first_new > done_at + 1 || first_new > start + kMaxCycles) {
      // Allow the word to land in the cycle after done_o
      top_->clk_i = 0;
      top_->eval();
      if (!(first_new < 0 && top_->p_stage_o == new_p && done_at + 1 <= start + kMaxCycles)) {
        fail(tag + ": " + hex("staged period word late or wrong", top_->p_stage_o, new_p));
        ok = false;
      }
    }
    int want_steps = expected.step_taken() ? 1 : 0;
    if (steps_seen_ != want_steps) {
      fail(tag + ": step_o pulses " + std::to_string(steps_seen_) + " expected " +
           std::to_string(want_steps));
      ok = false;
    }
    if (r.kind != servo_model::kHold) e_known_ = true;
    stage_expected_ = new_p;
    check_stage_ = true;
    ++jobs_[r.kind];
    if (!ok) ++job_fails_[r.kind];
    latency_max_ = std::max(latency_max_, done_at - start);
    return ok;
  }

  // The servo must read its request only in the cycle that accepts it
  void scramble_request() {
    top_->req_kind_i = static_cast<uint8_t>(bits(2));
    top_->req_ts_i = static_cast<uint32_t>(bits(32));
    top_->req_corr_i = static_cast<uint32_t>(bits(24));
    top_->req_ref_time_i = static_cast<uint32_t>(bits(32));
    top_->req_seq_i = static_cast<uint8_t>(bits(8));
    top_->req_corr_valid_i = static_cast<uint8_t>(bits(1));
    top_->req_fstep_i = static_cast<uint8_t>(bits(1));
    top_->req_restep_i = static_cast<uint8_t>(bits(1));
    top_->req_handover_i = static_cast<uint8_t>(bits(1));
    top_->req_gain_adj_i = static_cast<uint8_t>(bits(5));
    top_->req_kp_adj_i = static_cast<uint8_t>(adj_rng_() & 7);
    top_->req_ki_adj_i = static_cast<uint8_t>(adj_rng_() & 7);
    top_->req_lock_last_i = static_cast<uint8_t>(adj_rng_() & 1);
    top_->req_fit_i = static_cast<uint8_t>(bits(6));
    top_->req_valleys_i = static_cast<uint16_t>(bits(11));
    top_->req_early_i = static_cast<uint8_t>(bits(1));
  }

  void tick_after_eval() {
    if (top_->step_o) {
      ++steps_seen_;
      if (static_cast<int32_t>(top_->step_val_o) != model_->step_value())
        fail(hex("step_val_o", top_->step_val_o, static_cast<uint32_t>(model_->step_value())));
    }
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void read_result(const Request &r, const servo_model::Trace &tr, const std::string &tag,
                   int32_t old_e, bool old_e_known, const Servo &want, bool &ok) {
    char b[512];
    int32_t e_seen = static_cast<int32_t>(top_->e_full_o);
    int32_t i_seen = static_cast<int32_t>(top_->integ_o);
    int32_t y_seen = static_cast<int32_t>(top_->freq_est_o << 14) >> 14;
    uint64_t p_seen = top_->period_o;
    if (r.kind != servo_model::kHold && static_cast<bool>(top_->fstepped_o) != want.fstep_taken()) {
      fail(tag + ": frequency step " + std::to_string(top_->fstepped_o) + " expected " +
           std::to_string(want.fstep_taken()));
      ok = false;
    }
    if (r.kind != servo_model::kHold && static_cast<bool>(top_->fitted_o) != want.fit_taken()) {
      fail(tag + ": acquire step " + std::to_string(top_->fitted_o) + " expected " +
           std::to_string(want.fit_taken()));
      ok = false;
    }
    if (r.kind != servo_model::kHold && static_cast<bool>(top_->stepped_o) != want.step_taken()) {
      fail(tag + ": stepped " + std::to_string(top_->stepped_o) + " expected " +
           std::to_string(want.step_taken()));
      ok = false;
    }
    bool e_check = r.kind != servo_model::kHold || old_e_known;
    int32_t e_want = r.kind == servo_model::kHold ? old_e : want.e_full();
    bool bad = (e_check && e_seen != e_want) ||
               i_seen != static_cast<int32_t>(want.integ()) ||
               y_seen != static_cast<int32_t>(want.freq_est()) || p_seen != want.period();
    if (bad) {
      std::snprintf(b, sizeof b,
                    "%s %s: seen e_full=%d I=%d y=%d P=0x%" PRIx64 " expected e_full=%d I=%" PRId64
                    " y=%" PRId64 " P=0x%" PRIx64 " (c_f=%" PRId64 " e=%" PRId64
                    " term_i=%" PRId64 " term_p=%" PRId64 ")",
                    tag.c_str(), kJobName[r.kind], e_seen, i_seen, y_seen, p_seen, e_want,
                    want.integ(), want.freq_est(), want.period(), tr.c_f, tr.e,
                    tr.term_i, tr.term_p);
      fail(b);
      ok = false;
    }
  }

  // ===========================================================================
  // Tests
  // ===========================================================================

  void test_r8_step() {
    // 100 kHz carrier, 50 us offset against the frame boundary
    Config c = reset_config();
    c.p_nom = ((4800ull << fine_w_) << 24);
    set_off(true);
    apply_config(c);
    change_p_nom_while_off(c.p_nom);
    idle(6);
    set_off(false);
    idle(2);
    const int64_t offset = 24000ll << fine_w_;
    for (int sign = 1; sign >= -1; sign -= 2) {
      for (uint32_t corr : {0u, 1u, 0x123456u, 0xFFFFFFu}) {
        Request r = make_request(servo_model::kStep, sign * offset, corr);
        job(r, "r8_step_50us");
        if (model_->step_value() != sign * offset) fail("model self-check of the R8 step");
        idle(static_cast<int>(irand(1, 10)));
      }
    }
    // Steps near the ends of the 32-bit range
    for (int64_t e : {0x7FFFFFFFll, -0x80000000ll, 0x40000ll, -0x40001ll, 131072ll, -131073ll}) {
      job(make_request(servo_model::kStep, e, static_cast<uint32_t>(bits(24))), "step_range");
      idle(3);
    }
    // The loop state is untouched by steps
    for (int i = 0; i < 4; ++i) {
      job(make_request(servo_model::kAcquire, irand(-5000, 5000), static_cast<uint32_t>(bits(24))),
          "acq_after_step");
      job(make_request(servo_model::kStep, irand(-2000000, 2000000),
                       static_cast<uint32_t>(bits(24))),
          "step_keeps_state");
    }
  }

  void test_saturation() {
    set_off(true);
    apply_config(reset_config());
    idle(5);
    set_off(false);
    idle(2);
    const int64_t edges[] = {131071, 131072, -131072, -131073, 0x7FFFFFFF, -0x7FFFFFFF - 1,
                             0, 1, -1, 200000, -200000};
    for (int kind : {servo_model::kAcquire, servo_model::kTrack}) {
      for (int64_t e : edges) {
        job(make_request(kind, e, static_cast<uint32_t>(bits(24))), "e_saturation");
        idle(2);
      }
    }
  }

  void test_anti_windup() {
    for (int round = 0; round < 6; ++round) {
      Config c = reset_config();
      c.ki_acq = {static_cast<uint32_t>(irand(0x20000, 0x3FFFF)), static_cast<uint32_t>(irand(14, 24))};
      c.kp_acq = random_gain();
      c.ki_trk = {static_cast<uint32_t>(irand(0x20000, 0x3FFFF)), static_cast<uint32_t>(irand(10, 24))};
      c.i_max = round == 0 ? 0x7FFFFFFF
                           : (round == 1 ? 0 : static_cast<uint32_t>(irand(1, 0x7FFFFFFF)));
      c.lock_thresh = 0xFFFF;
      set_off(true);
      apply_config(c);
      idle(4);
      set_off(false);
      idle(2);
      int kind = round % 2 ? servo_model::kTrack : servo_model::kAcquire;
      for (int dir : {+1, -1, +1}) {
        for (int i = 0; i < 25; ++i) {
          int64_t e = dir * irand(60000, 131000);
          Request r = make_request(kind, e, static_cast<uint32_t>(bits(24)));
          r.kp_adj = 0;
          r.ki_adj = 0;
          r.lock_last = false;
          r.fit = static_cast<int>(irand(3, 6));
          job(r, "anti_windup");
          idle(static_cast<int>(irand(1, 5)));
        }
        int64_t limit = static_cast<int64_t>(c.i_max);
        if (model_->integ() != dir * limit)
          fail("anti-windup sequence did not reach the clamp in the model");
      }
    }
  }

  // Closed loop against a master period, acquire gains then track gains
  void test_acquire_to_track() {
    fstep_share_ = 0.0;
    for (int round = 0; round < 3; ++round) {
      Config c = reset_config();
      uint64_t cycles = static_cast<uint64_t>(irand(240, 4800));
      c.p_nom = (cycles << fine_w_) << 24;
      c.recip.mant = static_cast<uint32_t>((1ull << (18 + 8 + fine_w_)) / (cycles << fine_w_) +
                                           0);
      c.lock_thresh = 0xFFFF;
      set_off(true);
      apply_config(c);
      change_p_nom_while_off(c.p_nom);
      idle(4);
      set_off(false);
      idle(2);
      const int m = 16;
      double ppm = static_cast<double>(irand(-100, 100));
      double p_master = static_cast<double>(c.p_nom) * (1.0 + ppm * 1e-6);
      double e = static_cast<double>(irand(-3000, 3000));
      for (int k = 0; k < 120; ++k) {
        int kind = k < 40 ? servo_model::kAcquire : servo_model::kTrack;
        if (k > 60 && k % 9 == 0) kind = servo_model::kHold;
        int64_t e_int = static_cast<int64_t>(e);
        scramble_ = coin(0.5);
        Request r = make_request(kind, e_int, static_cast<uint32_t>(irand(0, 20000)));
        r.fit = std::min(k + 4, 63);
        r.valleys = static_cast<int>(irand(0, 2 * m));
        r.lock_last = kind == servo_model::kAcquire && k >= 30 && r.lock_last;
        job(r, k < 40 ? "acquire_loop" : "track_loop");
        scramble_ = false;
        double p = static_cast<double>(model_->period());
        if (model_->step_taken()) e -= static_cast<double>(model_->step_value());
        e = e - m * (p - p_master) / 16777216.0 + static_cast<double>(irand(-3, 3));
        idle(static_cast<int>(irand(1, 30)));
      }
    }
    fstep_share_ = 0.15;
  }

  // Frequency steps and re-steps at the threshold, with the reset gains
  void test_fstep_restep() {
    set_off(true);
    apply_config(reset_config());
    idle(4);
    set_off(false);
    idle(2);
    const int64_t t2 = 2 * static_cast<int64_t>(cfg_.lock_thresh);
    const int64_t edges[] = {t2 - 1, t2, -t2 + 1, -t2, -t2 - 1, 0, 49, -49, 5000, -5000};
    for (int64_t e : edges) {
      Request r = make_request(servo_model::kAcquire, e, static_cast<uint32_t>(bits(24)));
      r.fstep = false;
      r.gain_adj = 5;
      job(r, "restep_threshold");
      idle(2);
      r = make_request(servo_model::kAcquire, e, static_cast<uint32_t>(bits(24)));
      r.fstep = true;
      r.gain_adj = static_cast<int>(irand(0, 8));
      job(r, "frequency_step");
      idle(2);
    }

    // A second frame over the threshold takes the frequency step only with
    // CORR_VALID set
    for (int cv = 0; cv < 2; ++cv) {
      for (int k = 0; k < 3; ++k) {
        Request r = make_request(servo_model::kAcquire, k == 1 ? -3 * t2 : 3 * t2,
                                 static_cast<uint32_t>(bits(24)));
        r.fstep = false;
        r.corr_valid = k == 0 || cv == 1;
        r.gain_adj = 5;
        job(r, cv ? "threshold_pair_valid" : "threshold_pair_clear");
        idle(2);
      }
    }
  }

  // Acquire steps over every fit index, with the ends of n, e and I_MAX
  void test_fit_steps() {
    for (int round = 0; round < 4; ++round) {
      Config c = reset_config();
      c.frame_m = static_cast<uint32_t>(round == 0 ? 16 : (round == 1 ? 1 : irand(0, 255)));
      c.i_max = round == 3 ? static_cast<uint32_t>(irand(1, 1 << 20)) : 0x20000000;
      c.lock_thresh = round == 2 ? 0xFFFF : 1u << fine_w_;
      set_off(true);
      apply_config(c);
      idle(4);
      set_off(false);
      idle(2);
      for (int fit = 0; fit < 64; ++fit) {
        int64_t t2 = 2 * static_cast<int64_t>(cfg_.lock_thresh);
        int64_t e = coin(0.3) ? t2 - 1 : irand(-t2 + 1, t2 - 1);
        Request r = make_request(servo_model::kAcquire, e, static_cast<uint32_t>(bits(24)));
        r.fstep = false;
        r.lock_last = false;
        r.fit = fit;
        r.valleys = static_cast<int>(coin(0.3) ? (coin(0.5) ? 0 : 0x7FF) : irand(0, 600));
        int m = cfg_.frame_m ? static_cast<int>(cfg_.frame_m) : 256;
        if (coin(0.3)) r.valleys = static_cast<int>(irand(std::max(0, m - 2), m + 2));
        job(r, "fit_step");
        idle(static_cast<int>(irand(1, 4)));
      }
    }
  }

  void test_off_mid_job() {
    for (int round = 0; round < 30; ++round) {
      apply_config(random_config());
      set_off(true);
      model_->off(cfg_);
      idle(4);
      set_off(false);
      idle(2);
      for (int i = 0; i < 3; ++i)
        job(make_request(static_cast<int>(irand(1, 3)), irand(-100000, 100000),
                         static_cast<uint32_t>(bits(24))),
            "before_off");
      int kind = static_cast<int>(irand(0, 3));
      job(make_request(kind, irand(-100000, 100000), static_cast<uint32_t>(bits(24))),
          "abandoned_by_off", static_cast<int>(irand(1, 12)));
      idle(static_cast<int>(irand(2, 10)));
      if (coin(0.5)) {
        uint64_t p = random_config().p_nom;
        apply_config(cfg_);
        change_p_nom_while_off(p);
        idle(static_cast<int>(irand(4, 20)));
      }
      if (top_->busy_o) fail("busy_o high while off");
      if (top_->p_stage_o != cfg_.p_nom) fail(hex("p_stage_o after off", top_->p_stage_o, cfg_.p_nom));
      set_off(false);
      idle(static_cast<int>(irand(1, 5)));
      for (int i = 0; i < 4; ++i)
        job(make_request(static_cast<int>(irand(0, 3)), irand(-100000, 100000),
                         static_cast<uint32_t>(bits(24))),
            "after_off");
    }
  }

  void test_random() {
    for (int n = 0; n < kRandomJobs; ++n) {
      if (n % 60 == 0) {
        bool use_off = coin(0.3);
        if (use_off) set_off(true);
        apply_config(coin(0.2) ? reset_config() : random_config());
        if (use_off) {
          model_->off(cfg_);
          change_p_nom_while_off(cfg_.p_nom);
          idle(static_cast<int>(irand(4, 10)));
          set_off(false);
        }
        idle(2);
        top_->test_en_i = coin(0.15);
      }
      int pick = static_cast<int>(irand(0, 99));
      int kind = pick < 8 ? servo_model::kStep
                          : (pick < 45 ? servo_model::kAcquire
                                       : (pick < 85 ? servo_model::kTrack : servo_model::kHold));
      int e_pick = static_cast<int>(irand(0, 9));
      int64_t e;
      if (e_pick < 5) e = irand(-4096, 4096);
      else if (e_pick < 8) e = irand(-300000, 300000);
      else e = static_cast<int32_t>(bits(32));
      uint32_t corr = static_cast<uint32_t>(coin(0.1) ? (coin(0.5) ? 0 : 0xFFFFFF) : bits(24));
      scramble_ = coin(0.5);
      job(make_request(kind, e, corr), scramble_ ? "random_scrambled" : "random");
      scramble_ = false;
      idle(static_cast<int>(coin(0.3) ? 1 : irand(1, 40)));
    }
  }

  int finish() {
    long total = 0;
    for (int k = 0; k < 4; ++k) {
      std::printf("%s jobs %-4s %6ld run %6ld failed\n", job_fails_[k] ? "FAIL" : "PASS",
                  kJobName[k], jobs_[k], job_fails_[k]);
      total += jobs_[k];
    }
    std::printf("longest update %ld cycles (limit %d)\n", latency_max_, kMaxCycles);
    top_->final();
    if (fails_) {
      std::printf("FAIL servo: %d checks failed (FINE_W=%d seed=%lu)\n", fails_, fine_w_, seed_);
      return 1;
    }
    std::printf("PASS servo: %ld jobs, %ld cycles (FINE_W=%d seed=%lu)\n", total, cycle_, fine_w_,
                seed_);
    return 0;
  }

  int fine_w() const { return fine_w_; }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vvp_servo_tb>     top_;
  std::unique_ptr<Servo>            model_;
  std::mt19937_64                   rng_;
  std::mt19937_64                   adj_rng_;  // step-downs, apart from the other draws
  unsigned long                     seed_ = 1;
  Config                            cfg_;
  int      fine_w_         = 5;
  int      period_w_       = 42;
  long     cycle_          = 0;
  int      fails_          = 0;
  bool     in_job_         = false;
  int      steps_seen_     = 0;
  int      off_cycles_     = 0;
  int      p_nom_stable_   = 0;
  bool     check_stage_    = false;
  bool     e_known_        = false;
  double   fstep_share_    = 0.15;
  bool     scramble_       = false;
  uint64_t stage_expected_ = 0;
  long     jobs_[4]        = {0, 0, 0, 0};
  long     job_fails_[4]   = {0, 0, 0, 0};
  long     latency_max_    = 0;
};

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::printf("servo: FINE_W=%d\n", bench.fine_w());
  bench.reset();
  bench.test_r8_step();
  bench.test_saturation();
  bench.test_anti_windup();
  bench.test_acquire_to_track();
  bench.test_fstep_restep();
  bench.test_fit_steps();
  bench.test_off_mid_job();
  bench.test_random();
  return bench.finish();
}
