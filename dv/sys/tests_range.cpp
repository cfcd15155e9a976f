// =============================================================================
// tests_range.cpp : lock, tracking and holdover at 100 kHz and 2 MHz
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "../model/loop_model.h"
#include "testbench.h"

namespace vp {

namespace {

struct RangeCase {
  const char* name;
  double period_cycles;  // carrier period in master cycles
  unsigned m;
  double track_periods;  // tracked periods measured after lock
};

// =============================================================================
// One module at a carrier frequency and frame length
// =============================================================================

// The reset gains serve every M, because the servo normalizes them by the
// delay of each frame (Violet-PWM Interface Specification, section 6.2). M
// takes the smallest and largest values of section 16 with the reset WIN.W
// and LOCK_THRESH: M·T >= 2,048 cycles and M·T <= 53,248 cycles.
void range(Env& env, const RangeCase& rc) {
  Scenario s;
  s.period_cycles = rc.period_cycles;
  s.m = rc.m;
  s.dut_ppm = 100;
  s.master_ppm = -100;
  s.jitter_ps = 200;
  Bench b(env, s);
  b.create();
  int64_t first_missing = -1;
  b.hook([&](unsigned j, FramePlan& p) {
    if (first_missing >= 0 && j >= first_missing && j < first_missing + 16) p.send = false;
  });
  b.start();
  Dut& d = *b.dut;

  program_period(env, d, rc.period_cycles);
  report.figure("range_loop_delay_d", loop_delay(s.delay_ns / 2.0833, rc.period_cycles), "periods");

  // Lock from cold within 200 periods. Lock is taken at fit index FIT_MIN =
  // 10, nine frames after the phase step, so at M = 221 it cannot come before
  // about 1,989 periods. FIT_MIN frames are allowed there, nine and the wait
  // for the first frame.
  b.enable();
  const double limit = std::max(200.0, static_cast<double>(kFitMin) * rc.m);
  const double lock = b.wait_lock(2 * limit);
  report.figure("range_lock_periods", lock, "periods");
  report.figure("range_lock_limit", limit, "periods");
  CHECK(lock > 0 && lock < limit, "lock after %.1f periods (limit %.0f)", lock, limit);
  if (lock < 0) return;

  // Tracking from lock, frame by frame against the model
  const int64_t lock_fs = env.now_fs();
  const unsigned frames = static_cast<unsigned>(std::ceil(rc.track_periods / rc.m));
  b.run_frames(frames, true);
  std::vector<double> ps;
  const int64_t from = lock_fs + static_cast<int64_t>(2 * b.period_fs());
  const int64_t to = lock_fs + static_cast<int64_t>(rc.track_periods * b.period_fs());
  for (const auto& e : b.zero_errors(from, to)) ps.push_back(e.second / 1e3);
  report.figure("range_track_periods", static_cast<double>(ps.size()), "periods");
  report.figure("range_track_err_rms", rms(ps), "ps");
  report.figure("range_track_err_peak", peak(ps), "ps");
  CHECK(ps.size() + 3 >= rc.track_periods, "only %zu valleys measured of %.0f", ps.size(), rc.track_periods);
  CHECK(rms(ps) < 250, "carrier-zero error %.1f ps RMS (limit 250)", rms(ps));
  CHECK(peak(ps) < 1000, "carrier-zero error %.1f ps peak (limit 1000)", peak(ps));

  // Holdover over 16 missed frames
  first_missing = static_cast<int64_t>(b.link->next_frame) + 1;
  const int64_t hold_from = static_cast<int64_t>(b.master->frame_zero_fs(first_missing));
  b.run_frames(16);
  const int64_t hold_to = static_cast<int64_t>(b.master->frame_zero_fs(first_missing + 16));
  const uint32_t st = b.status();
  b.run_frames(4);
  const uint32_t st_after = b.status();
  std::vector<double> held;
  for (const auto& e : b.zero_errors(hold_from, hold_to)) held.push_back(e.second / 1e3);
  report.figure("range_holdover_err_peak", peak(held), "ps");
  CHECK(held.size() + 3 >= 16.0 * rc.m, "only %zu valleys in holdover", held.size());
  CHECK(peak(held) < 1000, "error in holdover %.1f ps (limit 1000)", peak(held));
  CHECK((st & 7) == kHoldover, "state %u during holdover", st & 7);
  CHECK((st_after & 7) == kTrack, "state %u after frames return", st_after & 7);
}

// =============================================================================
// Tracking at 2 MHz, M = 221, over draws of jitter and crystal offset
// =============================================================================

// Each seed is one draw: its jitter, and the master at +100 or -100 ppm with
// the module at the other extreme. The link is 150 cycles long, and one whole
// local frame runs at the new P_NOM and FRAME before the enable, so the first
// window after the phase step does not miss (section 5.2 of the
// specification). The error is taken at each master frame boundary of the
// 4,000 periods from the first TRACK read, and at every valley of them.
void range_m221_draws(Env& env) {
  Scenario s;
  s.period_cycles = 240;
  s.m = 221;
  s.master_ppm = (env.rng() & 1) ? 100 : -100;
  s.dut_ppm = -s.master_ppm;
  s.jitter_ps = 200;
  s.delay_ns = 150 / 0.48;  // 150 cycles
  Bench b(env, s);
  b.build();
  Dut& d = *b.dut;
  report.figure("draw_master_ppm", s.master_ppm, "ppm");

  // One local frame at the new period word before the enable
  program_period(env, d, s.period_cycles);
  env.run_cycles(d, static_cast<int64_t>((s.m + 2) * s.period_cycles));
  // Lock within FIT_MIN frames of the enable (section 5.3)
  b.enable();
  const double limit = static_cast<double>(kFitMin) * s.m;
  const double lock = b.wait_lock(2 * limit);
  report.figure("draw_lock_periods", lock, "periods");
  CHECK(lock > 0 && lock < limit, "lock after %.1f periods (limit %.0f)", lock, limit);
  if (lock < 0) return;

  // Tracking over 4,000 periods from the first TRACK read
  const double track_periods = 4000;
  const int64_t lock_fs = env.now_fs();
  const int64_t to = lock_fs + static_cast<int64_t>(track_periods * b.period_fs());
  b.run_frames(static_cast<unsigned>(std::ceil(track_periods / s.m)) + 1, true);
  std::vector<double> valleys;
  std::vector<double> bounds;
  const auto errors = b.zero_errors(lock_fs, to);
  for (const auto& e : errors) valleys.push_back(e.second / 1e3);
  for (int64_t j = 0; b.master->frame_zero_fs(j) <= to; ++j) {
    const double zero = b.master->frame_zero_fs(j);
    if (zero < lock_fs) continue;
    for (const auto& e : errors) {
      if (std::fabs(e.first - zero) < b.period_fs() / 2) bounds.push_back(e.second / 1e3);
    }
  }
  for (size_t i = 0; i < bounds.size(); ++i) std::printf("  boundary %zu: %.1f ps\n", i, bounds[i]);
  report.figure("draw_bound_count", static_cast<double>(bounds.size()), "boundaries");
  report.figure("draw_bound_err_rms", rms(bounds), "ps");
  report.figure("draw_bound_err_peak", peak(bounds), "ps");
  report.figure("draw_valley_err_rms", rms(valleys), "ps");
  report.figure("draw_valley_err_peak", peak(valleys), "ps");
  CHECK(bounds.size() >= 18, "only %zu frame boundaries measured", bounds.size());
  CHECK(valleys.size() + 3 >= track_periods, "only %zu valleys measured", valleys.size());
  CHECK(rms(bounds) < 250, "error at the frame boundaries %.1f ps RMS (limit 250)", rms(bounds));
  CHECK(peak(bounds) < 1000, "error at the frame boundaries %.1f ps peak (limit 1000)", peak(bounds));
  CHECK(rms(valleys) < 250, "error at the valleys %.1f ps RMS (limit 250)", rms(valleys));
  CHECK(peak(valleys) < 1000, "error at the valleys %.1f ps peak (limit 1000)", peak(valleys));
}

// Tracking is measured over fewer than 4,000 periods at 100 kHz, so that each
// test ends within five minutes: 500 periods at M = 1, 484 (44 frames) at M = 11
void range_100k_m1(Env& env) { range(env, {"100k_m1", 4800, 1, 500}); }
void range_100k_m11(Env& env) { range(env, {"100k_m11", 4800, 11, 484}); }
void range_2m_m9(Env& env) { range(env, {"2m_m9", 240, 9, 4005}); }
void range_2m_m221(Env& env) { range(env, {"2m_m221", 240, 221, 4199}); }

Register r1("range_100k_m1", range_100k_m1);
Register r2("range_100k_m11", range_100k_m11);
Register r3("range_2m_m9", range_2m_m9);
Register r4("range_2m_m221", range_2m_m221);
Register r5("range_m221_draws", range_m221_draws);

}  // namespace

}  // namespace vp
