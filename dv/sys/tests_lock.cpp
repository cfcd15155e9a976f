// =============================================================================
// tests_lock.cpp : acquisition, tracking, holdover and loop response
// =============================================================================
#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "../model/loop_model.h"
#include "testbench.h"

namespace vp {

namespace {

// =============================================================================
// Cold lock at 1 MHz, two modules on independent clocks
// =============================================================================

void lock_cold(Env& env, unsigned m) {
  Scenario a;
  a.m = m;
  a.dut_ppm = 80;
  a.master_ppm = -20;
  Scenario c = a;
  c.dut_ppm = -70;
  c.delay_ns = 41.3;
  Bench b0(env, a), b1(env, c);
  b0.create(3.1);
  b1.create(1.7);
  b0.start();
  b1.start();

  b0.enable();
  b1.enable();
  const double periods0 = b0.wait_lock(400);
  const double periods1 = b1.wait_lock(400 - std::max(periods0, 0.0));
  const double lock1 = periods1 < 0 ? -1 : periods1 + periods0;
  report.figure(m == 8 ? "lock_periods_m8_dut0" : "lock_periods_m16_dut0", periods0, "periods");
  report.figure(m == 8 ? "lock_periods_m8_dut1" : "lock_periods_m16_dut1", lock1, "periods");
  CHECK(periods0 > 0 && periods0 < 200, "dut0 locks after %.1f periods (limit 200)", periods0);
  CHECK(lock1 > 0 && lock1 < 200, "dut1 locks after %.1f periods (limit 200)", lock1);
  CHECK(b0.dut->model->locked(), "model of dut0 not locked");
  CHECK(b1.dut->model->locked(), "model of dut1 not locked");

  // A few tracked frames with the registers against the model
  b0.run_frames(6);
  b1.run_frames(2);
}

void lock_cold_m8(Env& env) { lock_cold(env, 8); }
void lock_cold_m16(Env& env) { lock_cold(env, 16); }

// =============================================================================
// Tracking over 4,000 periods
// =============================================================================

void track_4000(Env& env) {
  Scenario s;
  s.dut_ppm = 100;
  s.master_ppm = -100;
  Bench b(env, s);
  b.build();
  b.enable();
  const double lock = b.wait_lock(300);
  CHECK(lock > 0, "no lock");
  if (lock < 0) return;
  report.figure("lock_periods", lock, "periods");

  // 4,000 tracked periods; the first 1,500 are left to the track loop to settle
  const int64_t lock_fs = env.now_fs();
  b.run_frames(4000 / s.m, true);
  const int64_t from = lock_fs + static_cast<int64_t>(1500 * b.period_fs());
  std::vector<double> all_ps;
  const int64_t first_pulse = lock_fs + static_cast<int64_t>(2 * b.period_fs());
  for (const auto& e : b.zero_errors(first_pulse, env.now_fs())) all_ps.push_back(e.second / 1e3);
  report.figure("track_err_rms_from_lock", rms(all_ps), "ps");
  report.figure("track_err_peak_from_lock", peak(all_ps), "ps");
  const auto errs = b.zero_errors(from, env.now_fs());
  std::vector<double> ps;
  for (const auto& e : errs) ps.push_back(e.second / 1e3);
  double mean = 0;
  for (double x : ps) mean += x;
  mean /= std::max<size_t>(1, ps.size());
  if (const char* path = std::getenv("VP_DUMP")) {
    if (std::FILE* f = std::fopen(path, "w")) {
      for (const auto& e : errs) std::fprintf(f, "%.0f %.1f\n", e.first, e.second / 1e3);
      std::fclose(f);
    }
    if (std::FILE* f = std::fopen((std::string(path) + ".e").c_str(), "w")) {
      for (const auto& u : b.dut->model->updates()) std::fprintf(f, "%lld %d %u\n", static_cast<long long>(u.cycle), u.e_full, u.state);
      std::fclose(f);
    }
  }
  report.figure("track_zero_err_rms", rms(ps), "ps");
  report.figure("track_zero_err_peak", peak(ps), "ps");
  report.figure("track_zero_err_mean", mean, "ps");
  report.figure("track_periods_measured", static_cast<double>(ps.size()), "periods");
  CHECK(ps.size() > 2400, "only %zu valleys measured", ps.size());
  CHECK(rms(ps) < 250, "carrier-zero error RMS %.1f ps (limit 250)", rms(ps));
  CHECK(peak(ps) < 1000, "carrier-zero error peak %.1f ps (limit 1000)", peak(ps));
  unsigned compared = 0;
  const unsigned bad = b.check_pulses((b.dut->model->lock_cycle() + 4000) << b.dut->fine_w,
                                      b.fine_now() - (2000 << b.dut->fine_w), &compared);
  report.figure("pulse_edges_compared", compared, "edges");
  CHECK(bad == 0, "%u gate edges differ from the model", bad);
  CHECK(b.dut->model->ambiguities() == 0, "model had %u timing ambiguities", b.dut->model->ambiguities());
}

// =============================================================================
// Tracking over the first 4,000 periods after lock
// =============================================================================

// Lock wait that, with VP_CHECK_EVERY set, also compares the registers with
// the model after every window of the acquisition
double wait_lock_checked(Env& env, Bench& b, double limit_periods) {
  if (!std::getenv("VP_CHECK_EVERY")) return b.wait_lock(limit_periods);
  WindowChecker checker(env, {b.dut}, static_cast<int64_t>(3.5 * b.sc.period_cycles));
  const int64_t start = env.now_fs();
  while (static_cast<double>(env.now_fs() - start) < limit_periods * b.period_fs()) {
    checker.run_fs(static_cast<int64_t>(200 * b.dut->cycle_fs()));
    if (b.status() & 8) {
      report.figure("acquire_window_checks", checker.checks, "register comparisons");
      return static_cast<double>(env.now_fs() - start) / b.period_fs();
    }
  }
  return -1;
}

// The requirement counts from lock, so nothing is left to settle here. The
// gates start at the first valley after lock, two periods at most.
void track_from_lock(Env& env) {
  Scenario s;
  s.dut_ppm = 100;
  s.master_ppm = -100;
  Bench b(env, s);
  b.build();
  b.enable();
  const double lock = wait_lock_checked(env, b, 300);
  CHECK(lock > 0, "no lock");
  if (lock < 0) return;

  const int64_t lock_fs = env.now_fs();
  b.run_frames(4000 / s.m, true);
  std::vector<double> ps;
  const int64_t first_pulse = lock_fs + static_cast<int64_t>(2 * b.period_fs());
  for (const auto& e : b.zero_errors(first_pulse, env.now_fs())) ps.push_back(e.second / 1e3);
  report.figure("lock_track_err_rms", rms(ps), "ps");
  report.figure("lock_track_err_peak", peak(ps), "ps");
  report.figure("lock_track_periods", static_cast<double>(ps.size()), "periods");
  CHECK(ps.size() > 3900, "only %zu valleys measured", ps.size());
  CHECK(rms(ps) < 250, "carrier-zero error RMS %.1f ps from lock (limit 250)", rms(ps));
  CHECK(peak(ps) < 1000, "carrier-zero error peak %.1f ps from lock (limit 1000)", peak(ps));
}

// =============================================================================
// Holdover over 16 missed frames
// =============================================================================

void holdover_16(Env& env) {
  Scenario s;
  s.dut_ppm = 90;
  s.master_ppm = -60;
  Bench b(env, s);
  b.build();
  int first_missing = -1;
  b.link->hook = [&](unsigned j, FramePlan& p) {
    if (first_missing >= 0 && j >= static_cast<unsigned>(first_missing) && j < static_cast<unsigned>(first_missing) + 16) {
      p.send = false;
    }
  };
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(100);

  // Frames stop for 16 windows
  first_missing = static_cast<int>(b.link->next_frame) + 1;
  const int64_t from = static_cast<int64_t>(b.master->frame_zero_fs(first_missing));
  b.run_frames(16);
  const int64_t to = static_cast<int64_t>(b.master->frame_zero_fs(first_missing + 16));
  const uint32_t st = b.status();
  b.run_frames(4);
  const uint32_t st_after = b.status();

  std::vector<double> ps;
  for (const auto& e : b.zero_errors(from, to)) ps.push_back(e.second / 1e3);
  report.figure("holdover_zero_err_peak", peak(ps), "ps");
  report.figure("holdover_zero_err_rms", rms(ps), "ps");
  CHECK(ps.size() > 200, "only %zu valleys in holdover", ps.size());
  CHECK(peak(ps) < 1000, "error in holdover %.1f ps (limit 1000)", peak(ps));
  CHECK((st & 7) == kHoldover, "state %u during holdover", st & 7);
  CHECK((st_after & 7) == kTrack, "state %u after frames return", st_after & 7);
}

// =============================================================================
// Phase step response against the loop model
// =============================================================================

void step_response(Env& env) {
  Scenario s;
  s.dut_ppm = 50;
  s.master_ppm = -50;
  s.jitter_ps = 0;
  Bench b(env, s);
  b.build();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(100);

  // Master carrier phase moves by six coarse steps
  const double step_fine = 6.0 * (1 << b.dut->fine_w);
  const double step_fs = step_fine * b.dut->fine_fs();
  const size_t before = b.dut->model->updates().size();
  b.master->phase_fs += step_fs;
  std::vector<double> measured;
  b.run_frames(70, true, [&](unsigned) {
    const uint32_t e = env.read(*b.dut, reg::kPhaseErr);
    measured.push_back(static_cast<int32_t>(e));
  });

  // Frames whose zero already moved
  const auto& ups = b.dut->model->updates();
  double base = 0;
  if (before > 0) base = ups[before - 1].e_full;
  size_t first = 0;
  while (first < measured.size() && std::fabs(measured[first] - base) < step_fine / 2) ++first;

  LoopParams lp;
  lp.kp = 0x31EB8 / std::pow(2.0, 25);
  lp.ki = 0x28F5C / std::pow(2.0, 30);
  lp.m = static_cast<int>(s.m);
  const double arrival_cycles = s.delay_ns / 2.0833;
  lp.d = loop_delay(arrival_cycles, 480);
  std::vector<double> impulse(measured.size() - first, 0.0);
  if (!impulse.empty()) impulse[0] = step_fine;
  const auto predicted = loop_response(lp, impulse);
  double worst = 0;
  const double bound = 3 + 0.03 * step_fine;
  std::FILE* dump = std::getenv("VP_DUMP") ? std::fopen(std::getenv("VP_DUMP"), "w") : nullptr;
  for (size_t i = 0; i < predicted.size(); ++i) {
    const double got = measured[first + i] - base;
    worst = std::max(worst, std::fabs(got - predicted[i]));
    if (dump) std::fprintf(dump, "%zu %.1f %.6f\n", i, got, predicted[i]);
  }
  if (dump) std::fclose(dump);
  report.figure("step_size", step_fine, "fine steps");
  report.figure("step_loop_delay_d", lp.d, "periods");
  report.figure("step_worst_vs_model", worst, "fine steps");
  report.figure("step_bound", bound, "fine steps");
  CHECK(first < 3, "step not seen in the first frames (index %zu)", first);
  CHECK(worst <= bound, "phase error after the step departs from the loop model by %.1f fine steps (bound %.1f)",
        worst, bound);
}

// =============================================================================
// Receiver on-time at 1 MHz and M = 16
// =============================================================================

void rx_on_time(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.build();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(8);
  const int64_t on0 = b.dut->rx_en_cycles;
  const int64_t all0 = b.dut->counted_cycles;
  const size_t windows0 = b.dut->model->windows().size();
  std::vector<int64_t> rises;
  b.dut->per_cycle.push_back([&rises, prev = true](Dut& x) mutable {
    if (x.rx_en && !prev) rises.push_back(x.coarse() + 1);
    prev = x.rx_en;
  });
  b.run_frames(40, false);
  b.dut->per_cycle.clear();
  const double share = static_cast<double>(b.dut->rx_en_cycles - on0) / static_cast<double>(b.dut->counted_cycles - all0);
  report.figure("rx_on_share", share * 100, "%");
  CHECK(share < 0.15, "receiver on %.2f %% of the time (limit 15 %%)", share * 100);

  // The enable rises GUARD cycles before the cycle that holds pred - W_eff
  int64_t worst = 0;
  unsigned matched = 0;
  const auto& wins = b.dut->model->windows();
  for (size_t w = windows0 + 1; w < wins.size(); ++w) {
    int64_t best = INT64_MAX;
    for (int64_t r : rises) {
      if (std::llabs(r - wins[w].rx_rise) < std::llabs(best)) best = r - wins[w].rx_rise;
    }
    if (std::llabs(best) > 100) continue;
    ++matched;
    worst = std::max<int64_t>(worst, std::llabs(best));
    CHECK(best == 0, "enable for the window of sequence %u rises %lld cycles from cycle(pred - W_eff) - GUARD",
          wins[w].seq, static_cast<long long>(best));
  }
  report.figure("rx_rise_worst_offset", static_cast<double>(worst), "cycles");
  CHECK(matched >= 30, "only %u enable rises matched to windows", matched);
}

// =============================================================================
// Step reported close before a local boundary
// =============================================================================

// The step frame is reported at a chosen distance before the next local
// boundary, also after Z of that boundary has been computed; the first frame
// after the step must then be accepted in its window and only set A
void step_near_boundary(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.build();
  b.hook();
  Dut& d = *b.dut;
  const int64_t frame_cycles = 16 * 480;
  const int64_t offsets[] = {-120, -300, -520, -700, -3000};
  unsigned ok = 0;
  for (size_t n = 0; n < sizeof(offsets) / sizeof(offsets[0]); ++n) {
    if (n) {
      env.reset(d, 6);
      b.program();
    }

    // Boundaries run at multiples of M periods from coarse 0 until the step
    const int64_t boundary = (d.coarse() / frame_cycles + 3) * frame_cycles;
    const int64_t lead = boundary + offsets[n] - 936 - 2;
    const double want = static_cast<double>(d.edge_fs(d.origin() + lead)) + 0.37 * d.cycle_fs();
    const double mperiod = 16 * b.period_fs();
    const double x = want - b.link->delay_fs - b.master->frame_zero_fs(b.link->next_frame + 1);
    b.master->phase_fs += x - std::floor(x / mperiod) * mperiod;

    env.run_until([&] { return d.coarse() >= lead - 1500; }, 100 * kUs);
    b.enable();
    env.run_until([&] { return d.model->stepped(); }, 100 * kUs);
    const unsigned step_seq = d.model->local_seq();
    const size_t windows0 = d.model->windows().size();
    b.run_frames(1);

    // Its frame only sets A, so it must be accepted in its window, with no miss
    const auto& wins = d.model->windows();
    const bool model_took = wins.size() > windows0 && wins.back().seq == ((step_seq + 1) & 0xFF) &&
                            wins.back().outcome != 2;
    uint32_t arrival_want = 0, arrival_mask = 0;
    d.model->expected_read(reg::kArrival, arrival_want, arrival_mask);
    const uint32_t arrival = env.read(d, reg::kArrival);
    const uint32_t bad_events = b.last_events & ((1u << kEvMiss) | (1u << kEvWinRej));
    const bool first_taken = model_took && !bad_events && ((arrival ^ arrival_want) & arrival_mask) == 0;
    CHECK(first_taken,
          "step reported %lld cycles from the boundary: frame %u after the step not accepted (model window seq %u "
          "outcome %d, events 0x%05x, ARRIVAL 0x%08x, model 0x%08x)",
          static_cast<long long>(offsets[n]), (step_seq + 1) & 0xFF, wins.empty() ? 0 : wins.back().seq,
          wins.size() > windows0 ? wins.back().outcome : -1, b.last_events, arrival, arrival_want);
    ok += first_taken;
    b.run_frames(3);
    env.write(d, reg::kCtrl, 0);
  }
  report.figure("steps_near_boundary_passed", ok, "of 5");
}

Register r0("step_near_boundary", step_near_boundary);
Register r1("lock_cold_m8", lock_cold_m8);
Register r2("lock_cold_m16", lock_cold_m16);
Register r3("track_4000", track_4000);
Register r7("track_from_lock", track_from_lock);
Register r4("holdover_16", holdover_16);
Register r5("step_response", step_response);
Register r6("rx_on_time", rx_on_time);

}  // namespace

}  // namespace vp
