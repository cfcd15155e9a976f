// =============================================================================
// chain_end.cpp : one module fed as the fourth of four hops
// =============================================================================
#include "chain_end.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

namespace vp {

ChainEnd::ChainEnd(Env& env_in, const EndSetup& setup_in) : env(env_in), setup(setup_in) {
  std::uniform_real_distribution<double> pick(setup.latency_low, setup.latency_high);
  ppm = (env.rng() & 1) ? -kEndOffsetPpm : kEndOffsetPpm;
  latency = pick(env.rng);
  if (env.seed == 1) {
    ppm = kEndOffsetPpm;
    if (setup.latency_seed1 > 0) latency = setup.latency_seed1;
  }
  const double module_cycle_fs = kNominalCycleFs / (1.0 + ppm * 1e-6);

  Scenario s;
  s.period_cycles = setup.period_cycles;
  s.m = setup.m;
  s.master_ppm = 0;
  s.dut_ppm = ppm;
  s.jitter_ps = kEndJitterPs;
  s.delay_ns = latency * module_cycle_fs / 1e6;
  bench = std::make_unique<Bench>(env, s);
  bench->build();
  period = bench->period_fs();
  figure("offset_ppm", ppm, "ppm");
  figure("latency_cycles", latency, "cycles");
  figure("master_period", period / bench->dut->cycle_fs(), "module cycles");
  figure("corr", bench->link->hop_correction(), "correction units");
}

void ChainEnd::start(const std::function<void(Dut&)>& extra) {
  Dut& d = *bench->dut;
  program_period(env, d, setup.period_cycles);
  env.write(d, reg::kFrame, setup.m & 0xFF);
  if (extra) extra(d);
  env.run_cycles(d, static_cast<int64_t>((setup.m + 2) * setup.period_cycles));
  bench->enable();
  ctrl_fs = env.now_fs();
}

double ChainEnd::poll_lock() {
  while (static_cast<double>(env.now_fs() - ctrl_fs) < kEndLockWait * period) {
    env.run_cycles(*bench->dut, 60);
    if ((bench->status() & 7) == kTrack) return static_cast<double>(env.now_fs() - ctrl_fs) / period;
  }
  return -1;
}

bool ChainEnd::lock_found(double lock) {
  Dut& d = *bench->dut;
  figure("lock_periods", lock, "periods from the CTRL write");
  if (lock < 0) {
    figure("err_rms", -1, "ps");
    figure("err_peak", -1, "ps");
    report.fail("no TRACK within %.0f periods of the CTRL write (target %.0f)", kEndLockWait, kEndLockTarget);
    return false;
  }
  if (setup.m <= 16) {
    CHECK(lock < kEndLockTarget, "lock after %.1f periods from the CTRL write (target %.0f)", lock, kEndLockTarget);
  }

  // Frequency left at lock, for the record only
  const int32_t y_lock = static_cast<int32_t>(env.read(d, reg::kFreqEst) << 14) >> 14;
  const double y_true = (bench->master->cycle_fs() / d.cycle_fs() - 1.0) * 268435456.0;
  figure("freq_err_at_lock", (y_lock - y_true) / 268.435456, "ppm");
  lock_fs = env.now_fs();
  return true;
}

void ChainEnd::track() {
  Dut& d = *bench->dut;

  // STATUS polled once a frame
  env.write(d, reg::kEvent, (1u << kEvHoldover) | (1u << kEvLos));
  const int64_t end_fs = lock_fs + static_cast<int64_t>((kEndTrackPeriods + 2) * period);
  unsigned polls = 0, off_track = 0;
  uint32_t first_off = 0;
  while (env.now_fs() < end_fs) {
    env.run_fs(std::min<int64_t>(static_cast<int64_t>(setup.m * period), end_fs - env.now_fs()));
    const uint32_t st = bench->status();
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
  const int64_t to = lock_fs + static_cast<int64_t>(kEndTrackPeriods * period);
  const auto zeros = bench->zero_errors(from, to);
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
  figure("err_rms", rms(err), "ps");
  figure("err_peak", peak(err), "ps");
  figure("err_mean", mean, "ps");
  figure("peak_at", peak_at, "periods from lock");
  figure("valleys", static_cast<double>(err.size()), "valleys");

  // Error profile over the tracked span
  for (double slice = 0; slice < kEndTrackPeriods; slice += kEndSlicePeriods) {
    std::vector<double> part;
    for (size_t i = 0; i < zeros.size(); ++i) {
      const double at = (zeros[i].first - static_cast<double>(lock_fs)) / period;
      if (at >= slice && at < slice + kEndSlicePeriods) part.push_back(err[i]);
    }
    double sum = 0;
    for (double x : part) sum += x;
    report.info("periods %4.0f to %4.0f from lock: mean %7.1f ps, RMS %6.1f ps, peak %6.1f ps", slice,
                slice + kEndSlicePeriods, part.empty() ? 0.0 : sum / static_cast<double>(part.size()), rms(part),
                peak(part));
  }

  CHECK(err.size() + 100 >= kEndTrackPeriods, "only %zu valleys measured of %.0f periods", err.size(),
        kEndTrackPeriods);
  CHECK(rms(err) <= kEndRmsTarget, "carrier-zero error %.1f ps RMS from lock (target %.0f)", rms(err),
        kEndRmsTarget);
  CHECK(peak(err) <= kEndPeakTarget, "carrier-zero error %.1f ps peak from lock (target %.0f)", peak(err),
        kEndPeakTarget);
  CHECK(off_track == 0, "STATUS 0x%08x out of TRACK or not LOCKED at %u of %u polls after lock", first_off,
        off_track, polls);
  CHECK(!(events & (1u << kEvHoldover)), "HOLDOVER raised after lock (EVENT 0x%05x)", events);
  CHECK(!(events & (1u << kEvLos)), "LOS raised after lock (EVENT 0x%05x)", events);
}

}  // namespace vp
