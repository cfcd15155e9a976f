// =============================================================================
// tests_chain.cpp : two modules in a chain, forwarding and hop calibration
// =============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "testbench.h"

namespace vp {

namespace {

// =============================================================================
// Master, module 0, module 1 on three clocks
// =============================================================================

void chain_2(Env& env) {
  Scenario s0;
  s0.dut_ppm = 70;
  s0.master_ppm = -30;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -60;
  Bench b1(env, s1);
  const double hop_ns = 23.9;
  b1.create_below(b0, hop_ns);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;

  b0.start();
  b1.start();
  b0.enable();
  b1.enable();

  // With VP_CHECK_EVERY set, both modules' registers are compared with their
  // models after each of their window outcomes from enable on
  const bool every = std::getenv("VP_CHECK_EVERY") != nullptr;
  WindowChecker checker(env, {&d0, &d1}, static_cast<int64_t>(3.5 * s0.period_cycles));
  const int64_t frame_fs = static_cast<int64_t>(s0.m * b0.period_fs());
  auto next_frame = [&](Bench& b, bool check) {
    if (every) {
      checker.run_fs(frame_fs);
    } else {
      b.run_frames(1, check);
    }
  };
  auto wait_lock = [&](Bench& b, double limit_periods) {
    if (!every) return b.wait_lock(limit_periods);
    const int64_t start = env.now_fs();
    while (static_cast<double>(env.now_fs() - start) < limit_periods * b.period_fs()) {
      checker.run_fs(static_cast<int64_t>(200 * b.dut->cycle_fs()));
      if (b.status() & 8) return static_cast<double>(env.now_fs() - start) / b.period_fs();
    }
    return -1.0;
  };

  // Module 0 locks, then calibrates the hop below it
  const double lock0 = wait_lock(b0, 300);
  report.figure("chain_lock_periods_m0", lock0, "periods");
  CHECK(lock0 > 0, "module 0 does not lock");
  bool cal = false;
  for (unsigned f = 0; f < 40 && !cal; ++f) {
    next_frame(b1, true);
    cal = (b0.status() >> 6) & 1u;
  }
  const uint32_t ev0 = env.read(d0, reg::kEvent) | checker.events(0);
  const uint32_t hop = env.read(d0, reg::kHopDelay);
  const double want = hop_ns * 1e6 / (b0.master->cycle_fs() / 128.0);
  report.figure("chain_hop_delay_read", hop, "units of 2^-7 coarse step");
  report.figure("chain_hop_delay_true", want, "units of 2^-7 coarse step");
  report.figure("chain_hop_delay_error", (hop - want) * b0.master->cycle_fs() / 128.0 / 1e3, "ps");
  CHECK(cal, "module 0 never sets CAL_DONE");
  CHECK(ev0 & (1u << kEvCalDone), "CAL_DONE event not raised (EVENT 0x%05x)", ev0);
  CHECK(!(ev0 & (1u << kEvCalFail)), "CAL_FAIL raised with a module below (EVENT 0x%05x)", ev0);
  CHECK(std::fabs(hop - want) <= 12, "hop delay %u, true %.1f (limit 12 units, 195 ps)", hop, want);
  const HopCheck h = check_hop(env, d0, d1, hop_ns * 1e6, *b0.master, 0, 3, 0, false);
  report.figure("chain_hop_delay_predicted", static_cast<double>(h.hop_pred), "units from the exchanges");
  report.figure("chain_hop_turnaround_bad", h.turn_bad, "of the responses");

  // Module 1 locks on the forwarded frames once they carry CORR_VALID
  const int64_t cal_fs = env.now_fs();
  double lock1 = -1;
  for (unsigned f = 0; f < 40 && lock1 < 0; ++f) {
    next_frame(b1, true);
    if (b1.status() & 8) lock1 = static_cast<double>(env.now_fs() - cal_fs) / b0.period_fs();
  }
  report.figure("chain_lock_periods_m1", lock1, "periods after calibration");
  CHECK(lock1 > 0, "module 1 does not lock");
  if (lock1 < 0) return;

  // Both modules tracked frame by frame against their models
  for (unsigned f = 0; f < 120; ++f) {
    if (every) {
      checker.run_fs(frame_fs);
      continue;
    }
    b0.run_frames(1);
    b1.run_frames(1, f % 4 == 0);
  }
  const int64_t from = env.now_fs();
  for (unsigned f = 0; f < 60; ++f) {
    if (every) {
      checker.run_fs(frame_fs);
      continue;
    }
    b0.run_frames(1);
    b1.run_frames(1, f % 4 == 0);
  }
  std::vector<double> e0, e1;
  for (const auto& e : b0.zero_errors(from, env.now_fs())) e0.push_back(e.second / 1e3);
  for (const auto& e : b1.zero_errors(from, env.now_fs())) e1.push_back(e.second / 1e3);
  report.figure("chain_m0_zero_err_rms", rms(e0), "ps");
  report.figure("chain_m1_zero_err_rms", rms(e1), "ps");
  report.figure("chain_m1_zero_err_peak", peak(e1), "ps");
  double mean1 = 0;
  for (double x : e1) mean1 += x;
  mean1 /= std::max<size_t>(1, e1.size());
  report.figure("chain_m1_zero_err_mean", mean1, "ps");
  CHECK(e1.size() > 500, "only %zu valleys of module 1 measured", e1.size());
  CHECK(peak(e1) < 1000, "module 1 carrier-zero error peak %.1f ps (limit 1000)", peak(e1));
  report_hops("chain2", {hop_truth(d0, d1, *b0.master, hop_ns * 1e6, hop, 0, 3, env.read(d0, reg::kCalCtrl) >> 16)});
  if (every) {
    const size_t windows = d0.model->windows().size() + d1.model->windows().size();
    report.figure("chain2_window_outcomes", static_cast<double>(windows), "windows of the two models");
    report.figure("chain2_window_checks", checker.checks, "register comparisons");
    CHECK(checker.checks >= windows, "%u register comparisons for %zu window outcomes", checker.checks, windows);
  }
}

Register r1("chain_2", chain_2);

}  // namespace

}  // namespace vp
