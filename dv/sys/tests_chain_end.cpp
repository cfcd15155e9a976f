// =============================================================================
// tests_chain_end.cpp : lock and tracking at the end of four hops
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr double kPeriodCycles = 240;  // 2 MHz
constexpr unsigned kFrameM = 16;
constexpr double kOffsetPpm = 100;
constexpr double kEdgeJitterPs = 400;  // four hops of 200 ps RMS each
constexpr double kLockTarget = 200;    // periods from the CTRL write
constexpr double kLockWait = 600;      // periods waited before giving up
constexpr double kTrackPeriods = 4000;
constexpr double kRmsTarget = 250;
constexpr double kPeakTarget = 1000;
constexpr double kSlicePeriods = 500;

struct Latency {
  double low = 0;
  double high = 0;
  double seed1 = -1;  // fixed value at seed 1, or -1 for a draw
};

// =============================================================================
// One module fed as the fourth of a chain
// =============================================================================

// The master runs at 0 ppm and the module's crystal at +100 or -100 ppm, so
// at +100 ppm a master period lasts 240.024 module cycles. Each SYNC frame
// leaves the master's carrier zero L module cycles late, with 400 ps RMS of
// jitter on every edge, and its correction carries that latency in master
// time with CORR_VALID set. One whole local frame runs at the new P_NOM
// before CTRL.EN, as section 5.2 asks of software.
void chain_end(Env& env, const Latency& range) {
  std::uniform_real_distribution<double> pick(range.low, range.high);
  double ppm = (env.rng() & 1) ? -kOffsetPpm : kOffsetPpm;
  double latency = pick(env.rng);
  if (env.seed == 1) {
    ppm = kOffsetPpm;
    if (range.seed1 > 0) latency = range.seed1;
  }
  const double module_cycle_fs = kNominalCycleFs / (1.0 + ppm * 1e-6);

  Scenario s;
  s.period_cycles = kPeriodCycles;
  s.m = kFrameM;
  s.master_ppm = 0;
  s.dut_ppm = ppm;
  s.jitter_ps = kEdgeJitterPs;
  s.delay_ns = latency * module_cycle_fs / 1e6;
  Bench b(env, s);
  b.build();
  Dut& d = *b.dut;
  const double period = b.period_fs();
  report.figure("chain_end_offset_ppm", ppm, "ppm");
  report.figure("chain_end_latency_cycles", latency, "cycles");
  report.figure("chain_end_master_period", period / d.cycle_fs(), "module cycles");
  report.figure("chain_end_corr", b.link->hop_correction(), "correction units");

  // Configuration, one local frame, then CTRL = 3
  program_period(env, d, kPeriodCycles);
  env.write(d, reg::kFrame, kFrameM);
  env.run_cycles(d, static_cast<int64_t>((kFrameM + 2) * kPeriodCycles));
  b.enable();
  const int64_t ctrl_fs = env.now_fs();

  // Lock: STATUS.STATE reads TRACK
  double lock = -1;
  int32_t y_lock = 0;
  while (static_cast<double>(env.now_fs() - ctrl_fs) < kLockWait * period) {
    env.run_cycles(d, 60);
    if ((b.status() & 7) == kTrack) {
      lock = static_cast<double>(env.now_fs() - ctrl_fs) / period;
      y_lock = static_cast<int32_t>(env.read(d, reg::kFreqEst) << 14) >> 14;
      break;
    }
  }
  report.figure("chain_end_lock_periods", lock, "periods from the CTRL write");
  if (lock < 0) {
    report.figure("chain_end_err_rms", -1, "ps");
    report.figure("chain_end_err_peak", -1, "ps");
    report.fail("no TRACK within %.0f periods of the CTRL write (target %.0f)", kLockWait, kLockTarget);
    return;
  }
  CHECK(lock < kLockTarget, "lock after %.1f periods from the CTRL write (target %.0f)", lock, kLockTarget);

  // Frequency left at lock, for the record only
  const double y_true = (b.master->cycle_fs() / d.cycle_fs() - 1.0) * 268435456.0;
  report.figure("chain_end_freq_err_at_lock", (y_lock - y_true) / 268.435456, "ppm");

  // Tracking from lock, STATUS polled once a frame
  const int64_t lock_fs = env.now_fs();
  env.write(d, reg::kEvent, (1u << kEvHoldover) | (1u << kEvLos));
  const int64_t end_fs = lock_fs + static_cast<int64_t>((kTrackPeriods + 2) * period);
  unsigned polls = 0, off_track = 0;
  uint32_t first_off = 0;
  while (env.now_fs() < end_fs) {
    env.run_fs(std::min<int64_t>(static_cast<int64_t>(kFrameM * period), end_fs - env.now_fs()));
    const uint32_t st = b.status();
    ++polls;
    if ((st & 7) != kTrack || !(st & 8)) {
      if (!off_track) first_off = st;
      ++off_track;
    }
  }
  const uint32_t events = env.read(d, reg::kEvent);

  // Carrier zero over 4,000 periods from lock, from the first valley the gates drive
  std::vector<double> err;
  const int64_t from = lock_fs + static_cast<int64_t>(2 * period);
  const int64_t to = lock_fs + static_cast<int64_t>(kTrackPeriods * period);
  const auto zeros = b.zero_errors(from, to);
  double mean = 0, worst = -1, peak_at = 0;
  for (const auto& e : zeros) {
    const double ps = e.second / 1e3;
    if (std::fabs(ps) > worst) {
      worst = std::fabs(ps);
      peak_at = (e.first - static_cast<double>(lock_fs)) / period;
    }
    err.push_back(ps);
    mean += ps;
  }
  mean /= static_cast<double>(std::max<size_t>(1, err.size()));
  report.figure("chain_end_err_rms", rms(err), "ps");
  report.figure("chain_end_err_peak", peak(err), "ps");
  report.figure("chain_end_err_mean", mean, "ps");
  report.figure("chain_end_peak_at", peak_at, "periods from lock");
  report.figure("chain_end_valleys", static_cast<double>(err.size()), "valleys");

  // Error profile over the tracked span
  for (double slice = 0; slice < kTrackPeriods; slice += kSlicePeriods) {
    std::vector<double> part;
    for (size_t i = 0; i < zeros.size(); ++i) {
      const double at = (zeros[i].first - static_cast<double>(lock_fs)) / period;
      if (at >= slice && at < slice + kSlicePeriods) part.push_back(err[i]);
    }
    double sum = 0;
    for (double x : part) sum += x;
    report.info("periods %4.0f to %4.0f from lock: mean %7.1f ps, RMS %6.1f ps, peak %6.1f ps", slice,
                slice + kSlicePeriods, part.empty() ? 0.0 : sum / static_cast<double>(part.size()), rms(part),
                peak(part));
  }

  CHECK(err.size() + 100 >= kTrackPeriods, "only %zu valleys measured of %.0f periods", err.size(), kTrackPeriods);
  CHECK(rms(err) <= kRmsTarget, "carrier-zero error %.1f ps RMS from lock (target %.0f)", rms(err), kRmsTarget);
  CHECK(peak(err) <= kPeakTarget, "carrier-zero error %.1f ps peak from lock (target %.0f)", peak(err),
        kPeakTarget);
  CHECK(off_track == 0, "STATUS 0x%08x out of TRACK or not LOCKED at %u of %u polls after lock", first_off,
        off_track, polls);
  CHECK(!(events & (1u << kEvHoldover)), "HOLDOVER raised after lock (EVENT 0x%05x)", events);
  CHECK(!(events & (1u << kEvLos)), "LOS raised after lock (EVENT 0x%05x)", events);
}

// Each report lands before the next local boundary
void chain_end_early(Env& env) { chain_end(env, {2870, 2910, 2875}); }

// Each report lands after the next local boundary
void chain_end_late(Env& env) { chain_end(env, {3400, 3480}); }

Register r1("chain_end", chain_end_early);
Register r2("chain_end_late", chain_end_late);

}  // namespace

}  // namespace vp
