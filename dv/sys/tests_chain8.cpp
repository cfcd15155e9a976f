// =============================================================================
// tests_chain8.cpp : eight modules interleaving 32 phases
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr unsigned kMods = 8;
constexpr unsigned kPhases = 32;
constexpr double kColdLimit = 1500;   // periods allowed for the whole chain to lock
constexpr double kMeasured = 48;      // periods of interleaving checked, three frames
constexpr double kValleyLimitPs = 1000;

// =============================================================================
// Lock, sequence and interleaving of eight modules of four phases
// =============================================================================

// Module i runs global phases 4i to 4i + 3 (PHASE_CFG.BASE = 4i), every phase
// in sawtooth mode, so each low side turns off at its own valley. Valley g of
// a period must sit g·T/32 after the master's carrier zero.
void chain_8(Env& env) {
  Scenario s0;
  s0.m = 16;
  s0.master_ppm = -100;
  s0.jitter_ps = 200;
  s0.n_active = kPhases;
  ChainBench chain(env);
  chain.build(s0, {100, -100, 100, -100, 100, -100, 100, -100}, {23.9, 41.3, 17.6, 30.2, 12.4, 36.8, 20.5},
              {3.1, 1.3, 0.7, 2.2, 1.9, 0.4, 2.8, 1.1});
  if (chain.dut(0).nph != 4) {
    report.fail("chain_8 needs the shipped build, NPH = 4 (this build has %u)", chain.dut(0).nph);
    return;
  }
  // The last module has no module below, so software gives it a hop delay
  chain.start([&](unsigned i, Bench& b) {
    env.write(*b.dut, reg::kPhaseCfg, (4 * i) | 0xF00);
    if (i + 1 == kMods) env.write(*b.dut, reg::kHopDefault, 1);
  });
  const Master& master = chain.master();
  const double period = master.period_fs();
  const int64_t start = env.now_fs();

  // With VP_CHECK_EVERY set, every module's registers are compared with its
  // model after each of its window outcomes
  const bool every = std::getenv("VP_CHECK_EVERY") != nullptr;
  std::vector<Dut*> all;
  for (unsigned i = 0; i < kMods; ++i) all.push_back(&chain.dut(i));
  WindowChecker checker(env, all, static_cast<int64_t>(3.5 * s0.period_cycles));
  auto run_until = [&](const std::function<bool()>& done, int64_t limit_fs) {
    return every ? checker.run_until(done, limit_fs) : env.run_until(done, limit_fs);
  };
  auto run_fs = [&](int64_t duration_fs) {
    const int64_t end = env.now_fs() + duration_fs;
    run_until([&] { return env.now_fs() >= end; }, duration_fs + 1);
  };

  // Cold start
  std::vector<double> lock(kMods, -1);
  unsigned locked = 0;
  while (locked < kMods && env.now_fs() - start < static_cast<int64_t>(kColdLimit * period)) {
    run_fs(static_cast<int64_t>(2 * period));
    for (unsigned i = 0; i < kMods; ++i) {
      if (lock[i] < 0 && (chain[i].status() & 8)) {
        lock[i] = static_cast<double>(env.now_fs() - start) / period;
        ++locked;
      }
    }
  }
  double cold = 0;
  for (unsigned i = 0; i < kMods; ++i) {
    char name[64];
    std::snprintf(name, sizeof(name), "chain8_lock_periods_m%u", i + 1);
    report.figure(name, lock[i], "periods from enable");
    CHECK(lock[i] > 0, "module %u does not lock within %.0f periods", i + 1, kColdLimit);
    cold = std::max(cold, lock[i]);
  }
  report.figure("chain8_cold_start_periods", locked == kMods ? cold : -1, "periods");
  if (locked < kMods) return;

  // Gates of every module open at a valley after lock
  run_fs(static_cast<int64_t>(4 * period));
  const int64_t from = env.now_fs();

  // Sequence at mid-frame of three frames, against the master
  const double frame_fs = s0.m * period;
  unsigned seq_bad = 0, seq_checked = 0;
  for (unsigned f = 0; f < 3; ++f) {
    const double t0 = static_cast<double>(env.now_fs());
    const int64_t k = static_cast<int64_t>(std::floor((t0 - master.frame_zero_fs(0)) / frame_fs)) + 1;
    const double mid = master.frame_zero_fs(k) + 0.5 * frame_fs;
    run_until([&] { return static_cast<double>(env.now_fs()) >= mid; }, static_cast<int64_t>(2 * frame_fs));
    const unsigned want = master_seq_at(master, *chain[0].link, static_cast<double>(env.now_fs()));
    for (unsigned i = 0; i < kMods; ++i) {
      const unsigned seq = (chain[i].status() >> 16) & 0xFF;
      ++seq_checked;
      if (seq != want) {
        ++seq_bad;
        report.fail("module %u: STATUS.SEQ %u, master sequence %u", i + 1, seq, want);
      }
    }
  }
  report.figure("chain8_seq_checks", seq_checked, "reads");
  run_until([&] { return env.now_fs() >= from + static_cast<int64_t>(kMeasured * period); },
            static_cast<int64_t>(2 * kMeasured * period));
  const int64_t to = env.now_fs();

  // Valley of every global phase against g·T/32 from the master's zero
  const double t_master = period;
  std::map<int64_t, std::vector<std::pair<double, unsigned>>> per_period;
  double worst = 0;
  for (unsigned i = 0; i < kMods; ++i) {
    std::vector<double> err;
    for (unsigned j = 0; j < 4; ++j) {
      const unsigned g = 4 * i + j;
      for (const GateEdge& e : chain.dut(i).legs[2 * j + 1]) {
        if (e.level || e.t_fs < from || e.t_fs > to) continue;
        const double nominal = g * t_master / kPhases;
        const double k = std::round((e.t_fs - master.zero_fs(0) - nominal) / t_master);
        const double x = e.t_fs - (master.zero_fs(static_cast<int64_t>(k)) + nominal);
        err.push_back(x / 1e3);
        per_period[static_cast<int64_t>(k)].push_back({e.t_fs, g});
      }
    }
    char name[64];
    std::snprintf(name, sizeof(name), "chain8_valley_err_rms_m%u", i + 1);
    report.figure(name, rms(err), "ps");
    std::snprintf(name, sizeof(name), "chain8_valley_err_peak_m%u", i + 1);
    report.figure(name, peak(err), "ps");
    worst = std::max(worst, peak(err));
    CHECK(err.size() >= 4 * (kMeasured - 2), "module %u: only %zu valleys in %.0f periods", i + 1, err.size(),
          kMeasured);
    CHECK(peak(err) <= kValleyLimitPs, "module %u: valley %.1f ps from g·T/32 (limit %.0f)", i + 1, peak(err),
          kValleyLimitPs);
  }

  // Every full period holds 32 distinct phases, in order, T/32 apart
  unsigned full = 0, collisions = 0;
  double gap_min = 1e30, gap_max = 0;
  for (auto& entry : per_period) {
    auto& v = entry.second;
    if (v.size() < kPhases) continue;
    ++full;
    std::sort(v.begin(), v.end());
    for (size_t n = 0; n < v.size(); ++n) {
      if (v[n].second != n) ++collisions;
      if (n) {
        const double gap = v[n].first - v[n - 1].first;
        gap_min = std::min(gap_min, gap);
        gap_max = std::max(gap_max, gap);
      }
    }
    if (v.size() != kPhases) ++collisions;
  }
  report.figure("chain8_full_periods", full, "periods");
  report.figure("chain8_valley_gap_min", gap_min / 1e3, "ps");
  report.figure("chain8_valley_gap_max", gap_max / 1e3, "ps");
  report.figure("chain8_valley_err_peak", worst, "ps");
  CHECK(full >= kMeasured - 4, "only %u periods with all 32 valleys", full);
  CHECK(collisions == 0, "%u periods with a missing, repeated or misordered phase", collisions);
  CHECK(gap_min >= t_master / kPhases - 2 * kValleyLimitPs * 1e3,
        "two valleys %.1f ps apart, T/32 is %.1f ps", gap_min / 1e3, t_master / kPhases / 1e3);
  CHECK(seq_bad == 0, "%u of %u sequence reads differ from the master", seq_bad, seq_checked);

  // Calibrated hop delays against the links
  std::vector<HopTruth> truths;
  for (unsigned i = 0; i + 1 < kMods; ++i) {
    const uint32_t hop = env.read(chain.dut(i), reg::kHopDelay) & 0xFFFFFF;
    truths.push_back(hop_truth(chain.dut(i), chain.dut(i + 1), master, chain.hop_ns[i] * 1e6, hop, 0, 3,
                               env.read(chain.dut(i), reg::kCalCtrl) >> 16));
  }
  report_hops("chain8", truths);
  if (every) {
    size_t windows = 0;
    for (unsigned i = 0; i < kMods; ++i) windows += chain.dut(i).model->windows().size();
    report.figure("chain8_window_outcomes", static_cast<double>(windows), "windows of the eight models");
    report.figure("chain8_window_checks", checker.checks, "register comparisons");
    CHECK(checker.checks >= windows, "%u register comparisons for %zu window outcomes", checker.checks, windows);
  }
}

Register r1("chain_8", chain_8);

}  // namespace

}  // namespace vp
