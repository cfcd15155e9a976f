// =============================================================================
// tests_cal.cpp : hop calibration against the true link delay
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

// Spread of the residence of forwarded frames, in cycles. A frame is launched
// 23 cycles after its report, and the report moves with the sampler and the
// receiver's chip alignment only.
constexpr double kResidenceSpread = 4;

// Prediction, bound and forwarding checks of one calibration run
void check_run(Env& env, Dut& up, Dut& dn, const Master& master, double delay_fs, int64_t from_fs,
               uint32_t hop_before, const char* tag, std::vector<double>& errors, double* freq_term = nullptr) {
  const HopCheck h = check_hop(env, up, dn, delay_fs, master, from_fs, 3, hop_before);
  char name[64];
  std::snprintf(name, sizeof(name), "cal_%s_error", tag);
  report.figure(name, h.error_ps, "ps");
  report.info("%s: delay %.4f ns, HOP_DELAY %u, predicted %lld, true %.2f units, bound %.1f ps, %u exchanges, "
              "%u forwarded frames, residence %.1f to %.1f cycles",
              tag, delay_fs / 1e6, h.hop_read, static_cast<long long>(h.hop_pred), h.hop_true, h.bound_ps,
              h.exchanges, h.fwd_checked, h.fwd_res_min, h.fwd_res_max);
  errors.push_back(h.error_ps);
  if (freq_term) *freq_term = std::max(*freq_term, h.freq_term_ps);
  CHECK(h.complete, "%s: %u good exchanges found, 8 expected (%u responses without SETTLED)", tag, h.exchanges,
        h.unsettled);
  CHECK(!h.used_unsettled, "%s: HOP_DELAY %u is the result of exchanges with unsettled responses", tag, h.hop_read);
  CHECK(!h.complete || h.hop_match, "%s: HOP_DELAY %u, section 12.4 gives %lld from the exchanges", tag, h.hop_read,
        static_cast<long long>(h.hop_pred));
  CHECK(!h.complete || std::fabs(h.error_ps) <= h.bound_ps, "%s: HOP_DELAY %u, true %.2f units, error %.1f ps (bound %.1f)",
        tag, h.hop_read, h.hop_true, h.error_ps, h.bound_ps);
  CHECK(h.turn_checked >= 8 && h.turn_bad == 0, "%s: %u of %u turnarounds differ from section 12.5", tag, h.turn_bad,
        h.turn_checked);
  CHECK(h.fwd_bad == 0, "%s: %u of %u forwarded corrections differ from section 12.1", tag, h.fwd_bad,
        h.fwd_checked);
  CHECK(h.fwd_res_max - h.fwd_res_min <= kResidenceSpread, "%s: residence %.1f to %.1f cycles, a forwarded frame waited",
        tag, h.fwd_res_min, h.fwd_res_max);
  CHECK(h.req_in_frame == 0, "%s: %u requests launched while a SYNC frame was in progress upstream", tag,
        h.req_in_frame);
  CHECK(h.no_follows == 0, "%s: %u SYNC frames forwarded during the run without CAL_FOLLOWS", tag, h.no_follows);
}

// =============================================================================
// Calibration with the hop delay swept across one coarse step
// =============================================================================

// Module 0 locks and calibrates the hop to module 1. The delay is then set to
// eight points across one coarse step, first without and then with 200 ps RMS
// edge jitter, and each point is calibrated again on CAL_CTRL.START.
void cal_sweep(Env& env) {
  Scenario s0;
  s0.dut_ppm = 60;
  s0.master_ppm = -40;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -90;
  Bench b1(env, s1);
  const double base_ns = 23.9;
  b1.create_below(b0, base_ns);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;
  TxPort& down = *d0.dn_tx_port;
  TxPort& back = *d1.up_tx_port;
  const Master& master = *b0.master;

  b0.start();
  b1.start();
  b0.enable();
  b1.enable();

  // First run, started by FREQ_SETTLED
  const double period = b0.period_fs();
  const bool first_done =
      env.run_until([&] { return (b0.status() >> 6) & 1u; }, static_cast<int64_t>(400 * period));
  CHECK(first_done, "no CAL_DONE within 400 periods of enable");
  if (!first_done) return;
  std::vector<double> errors;
  check_run(env, d0, d1, master, base_ns * 1e6, 0, 0, "first", errors);

  // Sweep: a new delay while the link is idle, then a run on START
  const double cycle = kNominalCycleFs;
  std::vector<double> quiet, noisy;
  double freq_term = 0;
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (unsigned k = 0; k < 8; ++k) {
      env.run_until([&] { return down.frame < 0 && back.frame < 0 && down.low_cycles > 200 && back.low_cycles > 200; },
                    100 * kUs);
      // Steps of an eighth of a coarse and of a fine step, so every TDC code and fraction is met
      const double delay = base_ns * 1e6 + k * (cycle + d0.fine_fs()) / 8;
      for (TxPort* p : {&down, &back}) {
        p->delay_fs = delay;
        p->jitter_fs = pass ? 200e3 : 0;
      }
      env.write(d0, reg::kEvent, 1u << kEvCalDone);
      const uint32_t hop_before = env.read(d0, reg::kHopDelay);
      const int64_t from = env.now_fs();
      const uint32_t ctrl = env.read(d0, reg::kCalCtrl);
      env.write(d0, reg::kCalCtrl, ctrl | 1u);
      const bool done = env.run_until(
          [&] {
            env.run_cycles(d0, 500);
            const uint32_t st = b0.status();
            return ((st >> 7) & 1u) == 0 && (env.read(d0, reg::kEvent) >> kEvCalDone & 1u);
          },
          static_cast<int64_t>(100 * period));
      char tag[32];
      std::snprintf(tag, sizeof(tag), "%s_%u", pass ? "jitter" : "clean", k);
      CHECK(done, "%s: no CAL_DONE within 100 periods of START", tag);
      if (!done) continue;
      check_run(env, d0, d1, master, delay, from, hop_before, tag, pass ? noisy : quiet, &freq_term);
    }
  }

  // Sweep figures
  auto mean = [](const std::vector<double>& v) {
    double sum = 0;
    for (double x : v) sum += x;
    return v.empty() ? 0.0 : sum / static_cast<double>(v.size());
  };
  const double fine_ps = d0.fine_fs() / 1e3;
  report.figure("cal_fine_step", fine_ps, "ps");
  report.figure("cal_clean_error_mean", mean(quiet), "ps");
  report.figure("cal_clean_error_worst", peak(quiet), "ps");
  report.figure("cal_jitter_error_mean", mean(noisy), "ps");
  report.figure("cal_jitter_error_worst", peak(noisy), "ps");
  const double unit_ps = master.cycle_fs() / 128.0 / 1e3;
  const double mean_bound = unit_ps + freq_term + 4 * 200.0 / std::sqrt(16.0 * noisy.size());
  report.figure("cal_jitter_mean_bound", mean_bound, "ps");
  CHECK(std::fabs(mean(noisy)) <= mean_bound,
        "mean hop error %.1f ps over %zu runs with jitter (u + frequency term + 4 sigma of the mean: %.1f ps)",
        mean(noisy), noisy.size(), mean_bound);
}

Register r1("cal_sweep", cal_sweep);

}  // namespace

}  // namespace vp
