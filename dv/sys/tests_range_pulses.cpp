// =============================================================================
// tests_range_pulses.cpp : pulses and clamps at 100 kHz and 2 MHz
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "testbench.h"

namespace vp {

namespace {

// Random dead times, minimum pulse and duties inside the programming limit,
// with duties near both clamps
void range_settings(Bench& b, int64_t t) {
  Env& env = b.env;
  Dut& d = *b.dut;
  const int64_t one = int64_t{1} << d.fine_w;
  const int64_t span = std::min<int64_t>(t / 8, 60 * one);
  int64_t dt_h = 0, dt_l = 0, minp = 0;
  do {
    dt_h = static_cast<int64_t>(env.rng() % span);
    dt_l = static_cast<int64_t>(env.rng() % span);
    minp = static_cast<int64_t>(env.rng() % span);
  } while (std::max(dt_h, one) + std::max(dt_l, one) + 2 * std::max(minp, 2 * one) >= t / 2 || dt_h > 0xFFFF ||
           dt_l > 0xFFFF);
  env.write(d, reg::kDeadtime, static_cast<uint32_t>(dt_h | (dt_l << 16)));
  env.write(d, reg::kMinPulse, static_cast<uint32_t>(minp));
  const int64_t edge0 = std::max(dt_h, one) + std::max(minp, 2 * one);
  const int64_t edge100 = t - (std::max(dt_l, one) + std::max(minp, 2 * one));
  for (unsigned i = 0; i < d.nph; ++i) {
    int64_t w = 0;
    switch (env.rng() % 5) {
      case 0: w = edge0 + static_cast<int64_t>(env.rng() % (4 * one)) - 2 * one; break;
      case 1: w = edge100 + static_cast<int64_t>(env.rng() % (4 * one)) - 2 * one; break;
      case 2: w = static_cast<int64_t>(env.rng() % 4) == 0 ? 0 : t; break;
      default: w = static_cast<int64_t>(env.rng() % static_cast<uint64_t>(t)); break;
    }
    w = std::max<int64_t>(0, std::min<int64_t>(t, w));
    d.beat(i, static_cast<unsigned>(std::min<int64_t>(0xFFFF, (w << 16) / t)));
  }
}

// M keeps M T within the window rule of the reset WIN.W (Violet-PWM Interface
// Specification, section 16)
void range_pulses(Env& env, double period_cycles, unsigned m, const char* tag) {
  Scenario s;
  s.period_cycles = period_cycles;
  s.m = m;
  s.n_active = 8;
  s.holdover_limit = 4;
  Bench b(env, s);
  b.create();
  b.master->n_active = b.dut->nph;
  Dut& d = *b.dut;
  env.reset(d, 6);

  // Nominal period and its reciprocal, then the usual programming
  const int64_t one = int64_t{1} << d.fine_w;
  const int64_t t = static_cast<int64_t>(period_cycles) * one;
  const unsigned shift = 8 + d.fine_w;
  const double recip = std::round(std::ldexp(1.0, static_cast<int>(18 + shift)) / static_cast<double>(t));
  env.write(d, reg::kRecip, static_cast<uint32_t>(recip) | (shift << 24));
  env.write(d, reg::kPNomInt, static_cast<uint32_t>(t));
  b.program();
  env.write(d, reg::kPhaseCfg, 0xAA00);
  b.hook();
  b.enable();
  const double lock = b.wait_lock(800);
  char name[80];
  std::snprintf(name, sizeof(name), "%s_lock_periods", tag);
  report.figure(name, lock, "periods");
  CHECK(lock > 0, "no lock at a period of %.0f cycles", period_cycles);
  if (lock <= 0) return;
  b.run_frames(1);

  // Settings changed every few periods, modes swapped now and then
  const int64_t from = b.fine_now();
  for (unsigned round = 0; round < 10; ++round) {
    range_settings(b, t);
    if (round % 3 == 2) env.write(d, reg::kPhaseCfg, static_cast<uint32_t>(env.rng() & 0xFF) << 8);
    env.run_cycles(d, static_cast<int64_t>(period_cycles * (2 + env.rng() % 3)) + static_cast<int64_t>(env.rng() % 200));
  }
  env.run_cycles(d, static_cast<int64_t>(3 * period_cycles));
  const int64_t to = b.fine_now() - (600 << d.fine_w);

  unsigned compared = 0;
  const unsigned bad = b.check_pulses(from, to, &compared);
  double dead_h = 0, dead_l = 0;
  const unsigned overlaps = b.check_overlap(d.fine_to_fs(from), d.fine_to_fs(to), &dead_h, &dead_l);
  unsigned plans[3] = {0, 0, 0};
  for (const auto& p : d.model->plans()) {
    for (const auto& x : p) ++plans[x.clamp];
  }

  // Shortest on-time of any leg against the smallest MINP in use
  int64_t min_on = INT64_MAX;
  for (unsigned l = 0; l < d.nleg; ++l) {
    int64_t on = -1;
    for (const GateEdge& g : d.legs[l]) {
      if (g.epoch != d.epoch() || g.fine_t < from || g.fine_t >= to) continue;
      if (g.level) on = g.fine_t;
      else if (on >= 0) min_on = std::min(min_on, g.fine_t - on), on = -1;
    }
  }
  std::snprintf(name, sizeof(name), "%s_edges_compared", tag);
  report.figure(name, compared, "edges");
  std::snprintf(name, sizeof(name), "%s_min_on_time", tag);
  report.figure(name, static_cast<double>(min_on) / static_cast<double>(one), "coarse steps");
  report.info("periods: %u normal, %u clamped to 0 %%, %u clamped to 100 %%", plans[0], plans[1], plans[2]);
  CHECK(compared > 60 * d.nph, "only %u edges compared", compared);
  CHECK(bad == 0, "%u gate edges differ from the model", bad);
  CHECK(overlaps == 0, "%u overlaps of complementary legs", overlaps);
  CHECK(plans[1] > 0 && plans[2] > 0, "a clamp was never taken (%u at 0 %%, %u at 100 %%)", plans[1], plans[2]);
  CHECK(min_on >= 2 * one, "an on-time of %lld fine steps, below 2 coarse steps", static_cast<long long>(min_on));
}

void range_pulses_100k(Env& env) { range_pulses(env, 4800, 8, "range_pulses_100k"); }
void range_pulses_2m(Env& env) { range_pulses(env, 240, 16, "range_pulses_2m"); }

Register r1("range_pulses_100k", range_pulses_100k);
Register r2("range_pulses_2m", range_pulses_2m);

}  // namespace

}  // namespace vp
