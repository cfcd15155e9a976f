// =============================================================================
// tests_chain4.cpp : master and four modules from cold, M = 8 and 16
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr unsigned kMods = 4;
constexpr double kColdLimit = 2000;  // periods allowed for the whole chain to lock
constexpr double kTrackPeriods = 4000;

// The CI run with a register check after every window tracks for 1,600
// periods only, to stay within the time of one system test
constexpr double kEveryTrackPeriods = 1600;

void figure(const char* base, unsigned index, double value, const char* unit) {
  char name[64];
  std::snprintf(name, sizeof(name), "%s%u", base, index);
  report.figure(name, value, unit);
}

// Last updates of a module that differs from its model, with the correction
// and y of each frame by step 1 of section 6.1 both ways
void explain(const Dut& d) {
  const auto& ups = d.model->updates();
  for (size_t u = ups.size() > 3 ? ups.size() - 3 : 0; u < ups.size(); ++u) {
    report.info("%s model update seq %u e_full %d cycle %lld state %u", d.name.c_str(), ups[u].seq, ups[u].e_full,
                static_cast<long long>(ups[u].cycle), ups[u].state);
    for (const LinkFrame& lf : d.up_line->frames) {
      if (!lf.stamped || static_cast<uint32_t>(lf.ts_fine) != ups[u].ts) continue;
      const Decoded dec = decode_chips(*lf.chips, true, false);
      int32_t y = 0;
      for (const auto& e : d.model->y_log()) {
        if (e.first < ups[u].cycle) y = e.second;
      }
      const int64_t corr = dec.frame.corr;
      const int64_t spec = corr + floor_shift((corr >> 6) * y, 22);
      const int64_t whole = corr + floor_shift(corr * y, 28);
      report.info("   ts %u corr %lld y %d: c_loc %lld (spec), %lld (corr·y >> 28), c_f %lld / %lld", ups[u].ts,
                  static_cast<long long>(corr), y, static_cast<long long>(spec), static_cast<long long>(whole),
                  static_cast<long long>(spec >> (7 - d.fine_w)), static_cast<long long>(whole >> (7 - d.fine_w)));
    }
  }
}

// =============================================================================
// Cold start, calibration, tracking and receiver on-time of every module
// =============================================================================

// Crystals alternate at +100 and -100 ppm from a master at -100 ppm, so
// neighbours differ by 200 ppm. Every module is measured over 4,000 periods
// from its own lock. With every set, each module's registers are compared
// with its model after each of its window outcomes from enable to the end.
void chain4(Env& env, unsigned m, bool every, double track_periods = kTrackPeriods) {
  Scenario s0;
  s0.m = m;
  s0.master_ppm = -100;
  s0.jitter_ps = 200;
  ChainBench chain(env);
  chain.build(s0, {100, -100, 100, -100}, {23.9, 41.3, 17.6}, {3.1, 1.3, 0.7, 2.2});
  // The last module has no module below, so software gives it a hop delay
  // and its first failed run is not repeated (section 12.3)
  chain.start([&](unsigned i, Bench& b) {
    if (i + 1 == kMods) env.write(*b.dut, reg::kHopDefault, 1);
  });
  const Master& master = chain.master();
  const double period = master.period_fs();
  const int64_t start = env.now_fs();
  auto periods_since = [&](double t) { return (t - static_cast<double>(start)) / period; };

  // Cold start, polled once a period
  double lock_fs[kMods], cal_end_fs[kMods];
  bool cal_seen[kMods];
  RxShare rx0[kMods], rx_cal[kMods];
  for (unsigned i = 0; i < kMods; ++i) {
    lock_fs[i] = cal_end_fs[i] = -1;
    cal_seen[i] = false;
    rx0[i] = RxShare::of(chain.dut(i));
  }
  auto poll_cal = [&](unsigned i, uint32_t st) {
    if (cal_end_fs[i] >= 0) return;
    if ((st >> 7) & 1u) cal_seen[i] = true;
    if (cal_seen[i] && !((st >> 7) & 1u)) {
      cal_end_fs[i] = static_cast<double>(env.now_fs());
      rx_cal[i] = RxShare::of(chain.dut(i));
    }
  };
  unsigned locked = 0;
  const bool trace = std::getenv("VP_TRACE") != nullptr;
  std::vector<Dut*> all;
  for (unsigned i = 0; i < kMods; ++i) all.push_back(&chain.dut(i));
  WindowChecker checker(env, all, static_cast<int64_t>(3.5 * s0.period_cycles));
  checker.on_mismatch = [&](size_t i) { explain(chain.dut(i)); };
  while (locked < kMods && env.now_fs() - start < static_cast<int64_t>(kColdLimit * period)) {
    if (every) {
      checker.run_fs(static_cast<int64_t>(period));
    } else {
      env.run_fs(static_cast<int64_t>(period));
    }
    for (unsigned i = 0; i < kMods; ++i) {
      const uint32_t st = chain[i].status();
      if (trace) {
        std::printf("  chain4 period %.0f m%u state %u locked %u settled %u cal_done %u cal_busy %u err %d\n",
                    periods_since(static_cast<double>(env.now_fs())), i + 1, st & 7, (st >> 3) & 1, (st >> 5) & 1,
                    (st >> 6) & 1, (st >> 7) & 1, static_cast<int32_t>(env.read(chain.dut(i), reg::kPhaseErr)));
      }
      poll_cal(i, st);
      if (lock_fs[i] < 0 && (st & 8)) {
        lock_fs[i] = static_cast<double>(env.now_fs());
        ++locked;
      }
    }
  }
  double cold = 0;
  for (unsigned i = 0; i < kMods; ++i) {
    figure("chain4_lock_periods_m", i + 1, lock_fs[i] < 0 ? -1 : periods_since(lock_fs[i]), "periods from enable");
    CHECK(lock_fs[i] >= 0, "module %u does not lock within %.0f periods", i + 1, kColdLimit);
    if (lock_fs[i] >= 0) cold = std::max(cold, periods_since(lock_fs[i]));

    // The model takes lock on the same frame
    const Dut& d = chain.dut(i);
    const int64_t model_cycle = d.model->lock_cycle();
    const double model_fs = model_cycle < 0 ? -1 : static_cast<double>(d.edge_fs(d.origin() + model_cycle));
    if (lock_fs[i] >= 0) {
      CHECK(model_fs >= 0 && std::fabs(lock_fs[i] - model_fs) <= 1.5 * period,
            "module %u: LOCKED seen %.1f periods from enable, the model locks at %.1f", i + 1,
            periods_since(lock_fs[i]), model_fs < 0 ? -1.0 : periods_since(model_fs));
    }
  }
  report.figure("chain4_cold_start_periods", locked == kMods ? cold : -1, "periods");
  CHECK(locked == kMods && cold < 200, "whole chain locked after %.1f periods (target 200)", cold);
  if (locked < kMods) return;

  // Tracking until the last module has its tracked periods
  const double end_fs = *std::max_element(lock_fs, lock_fs + kMods) + (track_periods + 2) * period;
  const double tracked_fs = static_cast<double>(env.now_fs());
  RxShare rx_track[kMods];
  for (unsigned i = 0; i < kMods; ++i) rx_track[i] = RxShare::of(chain.dut(i));
  if (every) {
    while (static_cast<double>(env.now_fs()) < end_fs) {
      checker.run_fs(static_cast<int64_t>(period));
      for (unsigned i = 0; i < kMods; ++i) {
        if (cal_end_fs[i] >= 0) continue;
        poll_cal(i, chain[i].status());
        if (cal_end_fs[i] >= 0) rx_track[i] = rx_cal[i];
      }
    }
    size_t windows = 0;
    for (unsigned i = 0; i < kMods; ++i) windows += chain.dut(i).model->windows().size();
    report.figure("chain4_window_outcomes", static_cast<double>(windows), "windows of the four models");
    report.figure("chain4_window_checks", checker.checks, "register comparisons");
    CHECK(checker.checks >= windows, "%u register comparisons for %zu window outcomes", checker.checks, windows);
  }
  for (unsigned f = 0; !every && static_cast<double>(env.now_fs()) < end_fs; ++f) {
    for (unsigned i = 0; i < kMods; ++i) {
      chain[i].run_frames(1, f % 16 == 0);
      if (cal_end_fs[i] < 0) {
        poll_cal(i, chain[i].status());
        if (cal_end_fs[i] >= 0) rx_track[i] = rx_cal[i];
      }
    }
  }

  // Carrier zero of every module over the tracked periods from its own lock. The
  // measurement starts two periods after lock because the gates open at a valley.
  for (unsigned i = 0; i < kMods; ++i) {
    std::vector<double> err;
    const int64_t from = static_cast<int64_t>(lock_fs[i] + 2 * period);
    const int64_t to = static_cast<int64_t>(lock_fs[i] + track_periods * period);
    for (const auto& e : chain[i].zero_errors(from, to)) err.push_back(e.second / 1e3);
    double mean = 0;
    for (double x : err) mean += x;
    mean /= static_cast<double>(std::max<size_t>(1, err.size()));
    figure("chain4_zero_err_rms_m", i + 1, rms(err), "ps");
    figure("chain4_zero_err_peak_m", i + 1, peak(err), "ps");
    figure("chain4_zero_err_mean_m", i + 1, mean, "ps");
    CHECK(err.size() >= track_periods - 100, "module %u: only %zu valleys measured", i + 1, err.size());
    CHECK(rms(err) <= 250, "module %u: carrier-zero error %.1f ps RMS from its lock (target 250)", i + 1, rms(err));
    CHECK(peak(err) <= 1000, "module %u: carrier-zero error %.1f ps peak from its lock (target 1000)", i + 1,
          peak(err));
    const uint32_t st = chain[i].status();
    CHECK((st & 7) == kTrack && (st & 8), "module %u in state %u at the end", i + 1, st & 7);
  }

  // Hop calibrations and forwarded corrections of sections 12.1 to 12.5
  std::vector<HopTruth> truths;
  for (unsigned i = 0; i + 1 < kMods; ++i) {
    const HopCheck h = check_hop(env, chain.dut(i), chain.dut(i + 1), chain.hop_ns[i] * 1e6, master);
    truths.push_back(hop_truth(chain.dut(i), chain.dut(i + 1), master, chain.hop_ns[i] * 1e6, h.hop_read, 0, 3,
                               env.read(chain.dut(i), reg::kCalCtrl) >> 16));
    figure("chain4_hop_error_ps_", i + 1, h.error_ps, "ps");
    figure("chain4_hop_bound_ps_", i + 1, h.bound_ps, "ps");
    report.info("hop %u: HOP_DELAY %u, predicted %lld, true %.2f units, %u exchanges, %u forwarded frames, "
                "residence %.1f to %.1f cycles",
                i + 1, h.hop_read, static_cast<long long>(h.hop_pred), h.hop_true, h.exchanges, h.fwd_checked,
                h.fwd_res_min, h.fwd_res_max);
    CHECK(h.complete && h.hop_match, "hop %u: HOP_DELAY %u, section 12.4 gives %lld from %u exchanges", i + 1,
          h.hop_read, static_cast<long long>(h.hop_pred), h.exchanges);
    CHECK(!h.used_unsettled, "hop %u: HOP_DELAY %u is the result of exchanges with %u unsettled responses", i + 1,
          h.hop_read, h.unsettled);
    CHECK(!h.complete || std::fabs(h.error_ps) <= h.bound_ps, "hop %u: error %.1f ps (bound %.1f)", i + 1, h.error_ps,
          h.bound_ps);
    CHECK(h.turn_bad == 0, "hop %u: %u of %u turnarounds differ from section 12.5", i + 1, h.turn_bad,
          h.turn_checked);
    CHECK(h.fwd_bad == 0, "hop %u: %u of %u forwarded corrections differ from section 12.1", i + 1, h.fwd_bad,
          h.fwd_checked);
    CHECK(h.fwd_res_max - h.fwd_res_min <= 4, "hop %u: residence %.1f to %.1f cycles, a forwarded frame waited", i + 1,
          h.fwd_res_min, h.fwd_res_max);
    CHECK(h.req_in_frame == 0, "hop %u: %u requests launched while a SYNC frame was in progress", i + 1,
          h.req_in_frame);
    CHECK(h.no_follows == 0, "hop %u: %u SYNC frames forwarded during the run without CAL_FOLLOWS", i + 1,
          h.no_follows);
  }

  report_hops("chain4", truths);

  // Receiver on-time from enable to the end of the module's first calibration
  // run, and after it (or after the whole chain locked, whichever is later)
  for (unsigned i = 0; i < kMods; ++i) {
    const RxShare now = RxShare::of(chain.dut(i));
    const bool ended = cal_end_fs[i] >= 0;
    figure("chain4_cal_end_periods_m", i + 1, ended ? periods_since(cal_end_fs[i]) : -1, "periods from enable");
    figure("chain4_up_rx_cal_pct_m", i + 1, ended ? rx_cal[i].up_pct(rx0[i]) : -1, "%");
    figure("chain4_dn_rx_cal_pct_m", i + 1, ended ? rx_cal[i].dn_pct(rx0[i]) : -1, "%");
    figure("chain4_up_rx_track_pct_m", i + 1, now.up_pct(rx_track[i]), "%");
    figure("chain4_dn_rx_track_pct_m", i + 1, now.dn_pct(rx_track[i]), "%");
    CHECK(ended, "module %u: first calibration run not ended", i + 1);
    if (m == 16) {
      CHECK(now.up_pct(rx_track[i]) < 15, "module %u: up_rx_en_o on %.2f %% after calibration (target 15 %%)", i + 1,
            now.up_pct(rx_track[i]));
    }
  }
  report.figure("chain4_tracked_from_periods", periods_since(tracked_fs), "periods from enable");
}

bool every_from_env() { return std::getenv("VP_CHECK_EVERY") != nullptr; }

void chain_4_m8(Env& env) { chain4(env, 8, every_from_env()); }
void chain_4_m16(Env& env) { chain4(env, 16, every_from_env()); }
void chain_4_m16_every(Env& env) { chain4(env, 16, true, kEveryTrackPeriods); }

Register r1("chain_4", chain_4_m16);
Register r2("chain_4_m8", chain_4_m8);
Register r3("chain_4_m16", chain_4_m16);
Register r4("chain_4_m16_every", chain_4_m16_every);

}  // namespace

}  // namespace vp
