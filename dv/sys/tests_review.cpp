// =============================================================================
// tests_review.cpp : chain review cases at the closest frame spacing
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

// A SYNC frame is reported 935 to 937 cycles after the cycle of its leading
// edge (section 4.3) and launched 23 cycles after the report (section 12.1)
constexpr int64_t kLaunchMin = kSyncBits * kBitCycles - 1 + 23;
constexpr int64_t kLaunchMax = kSyncBits * kBitCycles + 1 + 23;
constexpr int64_t kResidenceSpread = kLaunchMax - kLaunchMin;

// A done run's hop delay is in use from R + 32 + FINE_W to R + 118 + 3·FINE_W
// after the report R of its last good response, and a forwarded frame takes
// it with the hop's completeness 22 cycles before its launch (sections 12.1
// and 12.3)
constexpr int64_t kHopNewFrom = 32 + 22;
constexpr int64_t kHopNewBy = 118 + 22;

constexpr uint32_t kCalBusy = 1u << 7;
constexpr uint32_t kCalDoneBit = 1u << 6;

// =============================================================================
// Forwarded SYNC frames of one module
// =============================================================================

struct Sent {
  int64_t launch_fine = 0;
  int64_t source_ts = 0;  // timestamp of the received frame, fine steps
  int64_t source_report = 0;
  Frame frame;
};

struct Forwarding {
  std::vector<Sent> sent;
  unsigned received = 0;
  unsigned missing = 0;
  unsigned late = 0;
  int64_t latency_min = 0, latency_max = 0;  // launch cycle minus the leading-edge cycle
};

// Every CRC-valid SYNC frame the module took after from_fs, with its forwarded copy
Forwarding forwarding(Dut& up, int64_t from_fs) {
  Forwarding f;
  const unsigned fw = up.fine_w;
  f.latency_min = 1 << 30;
  f.latency_max = -(1 << 30);
  std::vector<Sent> out;
  for (LinkFrame& lf : up.dn_tx_port->line->frames) {
    if (!lf.launched || !lf.complete || lf.launch_epoch != up.epoch()) continue;
    const Decoded d = decode_chips(*lf.chips, true, false);
    if (d.cls != kRxOk || d.frame.type != kSync) continue;
    out.push_back({lf.launch_fine, 0, 0, d.frame});
  }
  for (const LinkFrame& in : up.up_line->frames) {
    if (!in.stamped || in.ts_epoch != up.epoch() || in.lead_fs < from_fs) continue;
    if (up.coarse() - (in.ts_fine >> fw) < 2 * kLaunchMax) continue;
    const Decoded d = decode_chips(*in.chips, true, false);
    if (d.cls != kRxOk || d.frame.type != kSync) continue;
    ++f.received;
    const int64_t ts_cycle = in.ts_fine >> fw;
    const Sent* match = nullptr;
    for (const Sent& s : out) {
      const int64_t gap = (s.launch_fine >> fw) - ts_cycle;
      if (s.frame.seq == d.frame.seq && gap > 0 && gap < 2 * kLaunchMax) {
        match = &s;
        break;
      }
    }
    if (!match) {
      ++f.missing;
      report.info("%s: SYNC seq %u taken at cycle %lld is not forwarded", up.name.c_str(), d.frame.seq,
                  static_cast<long long>(ts_cycle));
      continue;
    }
    const int64_t latency = (match->launch_fine >> fw) - ts_cycle;
    f.latency_min = std::min(f.latency_min, latency);
    f.latency_max = std::max(f.latency_max, latency);
    if (latency < kLaunchMin || latency > kLaunchMax) {
      ++f.late;
      report.info("%s: SYNC seq %u taken at cycle %lld is forwarded %lld cycles later", up.name.c_str(), d.frame.seq,
                  static_cast<long long>(ts_cycle), static_cast<long long>(latency));
    }
    Sent s = *match;
    s.source_ts = in.ts_fine;
    s.source_report = ts_cycle + kSyncBits * kBitCycles;
    f.sent.push_back(s);
  }
  std::sort(f.sent.begin(), f.sent.end(), [](const Sent& a, const Sent& b) { return a.launch_fine < b.launch_fine; });
  if (f.sent.empty()) f.latency_min = f.latency_max = 0;
  return f;
}

// Calibration requests a module launched after a fine time, in launch order
std::vector<std::pair<int64_t, unsigned>> requests(Dut& up, int64_t from_fine) {
  std::vector<std::pair<int64_t, unsigned>> out;
  for (LinkFrame& lf : up.dn_tx_port->line->frames) {
    if (!lf.launched || !lf.complete || lf.launch_epoch != up.epoch() || lf.launch_fine < from_fine) continue;
    const Decoded d = decode_chips(*lf.chips, true, false);
    if (d.cls == kRxOk && d.frame.type == kCalReq) out.push_back({lf.launch_fine, d.frame.seq});
  }
  return out;
}

// LOCKED seen by polling against the cycle in which the model locks
void check_lock_model(Dut& d, double lock_fs, double period, const char* who) {
  const int64_t cycle = d.model->lock_cycle();
  const double model_fs = cycle < 0 ? -1 : static_cast<double>(d.edge_fs(d.origin() + cycle));
  CHECK(model_fs >= 0 && std::fabs(lock_fs - model_fs) <= 1.5 * period,
        "%s: LOCKED seen at %.0f ns, the model locks at %.0f ns", who, lock_fs / 1e6, model_fs / 1e6);
}

// Forwarded CORR_VALID against the end of the first done run
void check_corr_valid(const Forwarding& f, int64_t done_fine, unsigned fw, const char* who, unsigned* before,
                      unsigned* after) {
  unsigned early = 0, missing = 0;
  *before = *after = 0;
  const int64_t reported = done_fine >> fw;
  for (const Sent& s : f.sent) {
    const int64_t launch = s.launch_fine >> fw;
    if (launch < reported - 1 + kHopNewFrom + fw) {
      ++*before;
      if (s.frame.corr_valid) ++early;
    } else if (launch >= reported + 1 + kHopNewBy + 3 * fw) {
      ++*after;
      if (!s.frame.corr_valid) ++missing;
    }
  }
  CHECK(early == 0, "%s: %u of %u frames forwarded before the first done run carry CORR_VALID", who, early, *before);
  CHECK(missing == 0, "%s: %u of %u frames forwarded after the first done run lack CORR_VALID", who, missing, *after);
}

// Checks of one calibration run against sections 12.1 to 12.5
void check_run(const HopCheck& h, const char* who) {
  CHECK(h.complete && h.hop_match, "%s: HOP_DELAY %u, section 12.4 gives %lld from %u exchanges", who, h.hop_read,
        static_cast<long long>(h.hop_pred), h.exchanges);
  CHECK(!h.used_unsettled, "%s: HOP_DELAY %u is the result of exchanges with unsettled responses", who, h.hop_read);
  CHECK(!h.complete || std::fabs(h.error_ps) <= h.bound_ps, "%s: hop error %.1f ps (bound %.1f)", who, h.error_ps,
        h.bound_ps);
  CHECK(h.turn_bad == 0, "%s: %u of %u turnarounds differ from section 12.5", who, h.turn_bad, h.turn_checked);
  CHECK(h.fwd_bad == 0, "%s: %u of %u forwarded corrections differ from section 12.1", who, h.fwd_bad,
        h.fwd_checked);
  CHECK(h.req_in_frame == 0, "%s: %u requests launched while a SYNC frame was in progress", who, h.req_in_frame);
  CHECK(h.no_follows == 0, "%s: %u SYNC frames forwarded during the run without CAL_FOLLOWS", who, h.no_follows);
}

// Run until a calibration run of the module ends; true on CAL_DONE
bool wait_run_end(Env& env, Bench& b, double limit_periods, bool* failed) {
  const int64_t limit = static_cast<int64_t>(limit_periods * b.period_fs());
  const bool ended = env.run_until(
      [&] {
        env.run_cycles(*b.dut, 200);
        const uint32_t ev = env.read(*b.dut, reg::kEvent);
        return !(b.status() & kCalBusy) && (ev & ((1u << kEvCalDone) | (1u << kEvCalFail)));
      },
      limit);
  const uint32_t ev = env.read(*b.dut, reg::kEvent);
  if (failed) *failed = (ev >> kEvCalFail) & 1u;
  return ended && ((ev >> kEvCalDone) & 1u);
}

// =============================================================================
// Two modules at the closest frame spacing (design review C1)
// =============================================================================

// Section 16 asks for M·T of at least 2,048 cycles in a calibrating chain.
// The master runs at -100 ppm, so no module counts fewer cycles per frame
// than the master. The first run of module 1 calibrates the hop below it,
// module 2 locks once the forwarded frames carry CORR_VALID, both are tracked
// over 4,000 periods from their own lock, and then a run of 128 exchanges
// (LOG2 = 7) is started on CAL_CTRL.START.
void chain_close(Env& env, double period_cycles, unsigned frame_m, double master_link_ns) {
  constexpr double kTrackPeriods = 4000;
  constexpr double kLockLimit = 200;
  const double hop_ns = 23.9;

  Scenario s0;
  s0.period_cycles = period_cycles;
  s0.m = frame_m;
  s0.master_ppm = -100;
  s0.dut_ppm = 100;
  s0.jitter_ps = 200;
  s0.delay_ns = master_link_ns;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -100;
  Bench b1(env, s1);
  b1.create_below(b0, hop_ns);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;
  const Master& master = *b0.master;
  const double period = b0.period_fs();

  // Bring-up. The last module has no module below, so software gives it a
  // hop delay and its failed first run is not repeated.
  b0.start();
  b1.start();
  for (Dut* d : {&d0, &d1}) program_period(env, *d, period_cycles);
  env.write(d1, reg::kHopDefault, 1);
  const int64_t enabled = env.now_fs();
  b0.enable();
  b1.enable();
  auto periods_since = [&](double t) { return (t - static_cast<double>(enabled)) / period; };

  // Cold start, polled once a period
  double lock_fs[2] = {-1, -1};
  double cal_end_fs[2] = {-1, -1};
  bool busy_seen[2] = {false, false};
  Bench* mods[2] = {&b0, &b1};
  while ((lock_fs[0] < 0 || lock_fs[1] < 0 || cal_end_fs[0] < 0 || cal_end_fs[1] < 0) &&
         periods_since(static_cast<double>(env.now_fs())) < 4 * kLockLimit) {
    env.run_fs(static_cast<int64_t>(period));
    for (unsigned i = 0; i < 2; ++i) {
      const uint32_t st = mods[i]->status();
      if (st & kCalBusy) busy_seen[i] = true;
      if (busy_seen[i] && !(st & kCalBusy) && cal_end_fs[i] < 0) cal_end_fs[i] = static_cast<double>(env.now_fs());
      if ((st & 8) && lock_fs[i] < 0) lock_fs[i] = static_cast<double>(env.now_fs());
    }
  }
  const uint32_t ev0 = env.read(d0, reg::kEvent);
  const uint32_t ev1 = env.read(d1, reg::kEvent);
  report.figure("c1_lock_periods_m1", lock_fs[0] < 0 ? -1 : periods_since(lock_fs[0]), "periods from enable");
  report.figure("c1_lock_periods_m2", lock_fs[1] < 0 ? -1 : periods_since(lock_fs[1]), "periods from enable");
  report.figure("c1_cal_end_periods_m1", cal_end_fs[0] < 0 ? -1 : periods_since(cal_end_fs[0]), "periods from enable");
  report.figure("c1_cal_end_periods_m2", cal_end_fs[1] < 0 ? -1 : periods_since(cal_end_fs[1]), "periods from enable");
  CHECK(cal_end_fs[0] >= 0, "module 1: first calibration run not ended within %.0f periods", 4 * kLockLimit);
  CHECK(cal_end_fs[1] >= 0, "module 2: first calibration run not ended within %.0f periods", 4 * kLockLimit);
  CHECK((ev0 & (1u << kEvCalDone)) && !(ev0 & (1u << kEvCalFail)), "module 1: EVENT 0x%05x after its first run", ev0);
  CHECK((ev1 & (1u << kEvCalFail)) && !(ev1 & (1u << kEvCalDone)),
        "module 2: EVENT 0x%05x after its first run with no module below", ev1);
  for (unsigned i = 0; i < 2; ++i) {
    CHECK(lock_fs[i] >= 0, "module %u does not lock within %.0f periods", i + 1, 4 * kLockLimit);
    if (lock_fs[i] >= 0) {
      check_lock_model(*mods[i]->dut, lock_fs[i], period, i ? "module 2" : "module 1");
    }
  }
  const double cold = std::max(periods_since(lock_fs[0]), periods_since(lock_fs[1]));
  report.figure("c1_cold_start_periods", cold, "periods");
  CHECK(lock_fs[0] >= 0 && lock_fs[1] >= 0 && cold < kLockLimit, "whole chain locked after %.1f periods (target %.0f)",
        cold, kLockLimit);
  if (lock_fs[0] < 0 || lock_fs[1] < 0) return;

  // First run of module 1 and the CORR_VALID that follows it
  const HopCheck first = check_hop(env, d0, d1, hop_ns * 1e6, master);
  report.figure("c1_first_hop_error", first.error_ps, "ps");
  report.figure("c1_first_hop_bound", first.bound_ps, "ps");
  check_run(first, "first run");
  if (first.complete) {
    CHECK(lock_fs[1] > static_cast<double>(d0.edge_fs(d0.origin() + (first.done_fine >> d0.fine_w))),
          "module 2 locked before the hop above it was calibrated");
  }

  // Tracking from each lock, frame by frame against the models
  const double end_fs = std::max(lock_fs[0], lock_fs[1]) + (kTrackPeriods + 2) * period;
  for (unsigned f = 0; static_cast<double>(env.now_fs()) < end_fs; ++f) {
    b0.run_frames(1, f % 16 == 0);
    b1.run_frames(1, f % 16 == 8);
  }
  for (unsigned i = 0; i < 2; ++i) {
    std::vector<double> err;
    const int64_t from = static_cast<int64_t>(lock_fs[i] + 2 * period);
    const int64_t to = static_cast<int64_t>(lock_fs[i] + kTrackPeriods * period);
    for (const auto& e : mods[i]->zero_errors(from, to)) err.push_back(e.second / 1e3);
    char name[48];
    std::snprintf(name, sizeof(name), "c1_zero_err_rms_m%u", i + 1);
    report.figure(name, rms(err), "ps");
    std::snprintf(name, sizeof(name), "c1_zero_err_peak_m%u", i + 1);
    report.figure(name, peak(err), "ps");
    CHECK(err.size() >= 3900, "module %u: only %zu valleys measured", i + 1, err.size());
    CHECK(rms(err) <= 250, "module %u: carrier-zero error %.1f ps RMS from its lock (target 250)", i + 1, rms(err));
    CHECK(peak(err) <= 1000, "module %u: carrier-zero error %.1f ps peak from its lock (target 1000)", i + 1,
          peak(err));
  }

  // A run of 128 exchanges, one exchange between each pair of frames
  env.write(d0, reg::kEvent, 0x3FFFF);
  const uint32_t hop_before = env.read(d0, reg::kHopDelay);
  const int64_t long_from = env.now_fs();
  env.write(d0, reg::kCalCtrl, (env.read(d0, reg::kCalCtrl) & ~0xEu) | (7u << 1) | 1u);
  bool failed = false;
  const bool done = wait_run_end(env, b0, 3.0 * 128 * frame_m, &failed);
  report.figure("c1_long_run_periods", static_cast<double>(env.now_fs() - long_from) / period, "periods");
  CHECK(done && !failed, "run of 128 exchanges: CAL_DONE %d, CAL_FAIL %d", done, failed);
  const HopCheck h = check_hop(env, d0, d1, hop_ns * 1e6, master, long_from, 7, hop_before);
  report.figure("c1_long_hop_error", h.error_ps, "ps");
  report.figure("c1_long_hop_bound", h.bound_ps, "ps");
  check_run(h, "run of 128 exchanges");
  b0.run_frames(2, false);

  // Every frame forwarded at r + 23, CORR_VALID only after the first done run
  const Forwarding fwd = forwarding(d0, enabled);
  report.figure("c1_forwarded", fwd.sent.size(), "frames");
  report.figure("c1_launch_latency_min", fwd.latency_min, "cycles from the leading edge");
  report.figure("c1_launch_latency_max", fwd.latency_max, "cycles from the leading edge");
  CHECK(fwd.received > 4000 / frame_m && fwd.missing == 0, "%u of %u SYNC frames taken by module 1 not forwarded",
        fwd.missing, fwd.received);
  CHECK(fwd.late == 0, "%u forwarded frames launched outside %lld to %lld cycles after their leading edge", fwd.late,
        static_cast<long long>(kLaunchMin), static_cast<long long>(kLaunchMax));
  CHECK(fwd.latency_max - fwd.latency_min <= kResidenceSpread, "launch %lld to %lld cycles after the leading edge",
        static_cast<long long>(fwd.latency_min), static_cast<long long>(fwd.latency_max));
  unsigned before = 0, after = 0;
  if (first.complete) check_corr_valid(fwd, first.done_fine, d0.fine_w, "module 1", &before, &after);
  report.figure("c1_forwarded_before_done", before, "frames");
  CHECK(before > 0 && after > 0, "%u frames forwarded before the first done run and %u after", before, after);

  const uint32_t st0 = b0.status();
  const uint32_t st1 = b1.status();
  CHECK((st0 & 7) == kTrack && (st0 & 8), "module 1 in state %u at the end", st0 & 7);
  CHECK((st1 & 7) == kTrack && (st1 & 8), "module 2 in state %u at the end", st1 & 7);
}

// =============================================================================
// Module below enabled after the first run failed (design review C3)
// =============================================================================

// Module 2 is held in OFF, where it answers nothing, until the first run of
// module 1 has failed. The failed run is repeated after 64 frames, CORR_VALID
// stays clear until that run is done, and module 2 then locks with the
// calibrated hop delay.
void cal_below_late(Env& env) {
  const double hop_ns = 23.9;
  Scenario s0;
  s0.master_ppm = -100;
  s0.dut_ppm = 100;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -100;
  Bench b1(env, s1);
  b1.create_below(b0, hop_ns);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;
  const Master& master = *b0.master;
  const double period = b0.period_fs();

  b0.start();
  b1.start();
  env.write(d1, reg::kHopDefault, 1);
  const uint32_t cal_ctrl = env.read(d0, reg::kCalCtrl);
  const unsigned retry = (cal_ctrl >> 4) & 0xF;
  const int64_t timeout = cal_ctrl >> 16;
  const RxShare rx_enable = RxShare::of(d0);
  const int64_t enabled = env.now_fs();
  b0.enable();

  // First run of module 1 with nobody answering
  bool failed = false;
  const bool first_done = wait_run_end(env, b0, 600, &failed);
  const RxShare rx_failed = RxShare::of(d0);
  const uint32_t st_fail = b0.status();
  const uint32_t hop_fail = env.read(d0, reg::kHopDelay);
  report.figure("c3_first_run_end_periods", static_cast<double>(env.now_fs() - enabled) / period, "periods");
  CHECK(failed && !first_done, "first run without a responder: CAL_FAIL %d, CAL_DONE %d", failed, first_done);
  CHECK(!(st_fail & kCalDoneBit), "STATUS.CAL_DONE set after a failed run (STATUS 0x%08x)", st_fail);
  CHECK(hop_fail == 0, "HOP_DELAY %u after the failed run, HOP_DEFAULT is 0", hop_fail);

  // RETRY + 1 exchanges, one tag each, the down receiver on TIMEOUT + 1 cycles in each
  const auto failed_requests = requests(d0, 0);
  unsigned tag_bad = 0;
  for (size_t i = 1; i < failed_requests.size(); ++i) {
    if (failed_requests[i].second != ((failed_requests[i - 1].second + 1) & 0xFF)) ++tag_bad;
  }
  const int64_t dn_on = rx_failed.dn - rx_enable.dn;
  report.figure("c3_failed_run_requests", failed_requests.size(), "requests");
  report.figure("c3_failed_run_dn_rx_cycles", static_cast<double>(dn_on), "cycles");
  CHECK(failed_requests.size() == retry + 1, "%zu requests in the failed run, RETRY + 1 = %u", failed_requests.size(),
        retry + 1);
  CHECK(tag_bad == 0, "%u exchange tags of the failed run do not advance by one", tag_bad);
  CHECK(dn_on == static_cast<int64_t>(retry + 1) * (timeout + 1), "dn_rx_en_o high %lld cycles in the failed run, %lld "
        "expected", static_cast<long long>(dn_on), static_cast<long long>((retry + 1) * (timeout + 1)));
  if (failed_requests.empty()) return;
  const int64_t fail_cycle = (failed_requests.back().first >> d0.fine_w) + timeout + 1;

  // Module 2 comes up
  b1.enable();
  const int64_t below_on = env.now_fs();

  // Poll once a period until module 2 locks
  double lock_fs = -1, done_fs = -1;
  bool locked_early = false;
  while (lock_fs < 0 && env.now_fs() - below_on < static_cast<int64_t>(1600 * period)) {
    env.run_fs(static_cast<int64_t>(period));
    const uint32_t st0 = b0.status();
    if ((st0 & kCalDoneBit) && done_fs < 0) done_fs = static_cast<double>(env.now_fs());
    if (b1.status() & 8) {
      lock_fs = static_cast<double>(env.now_fs());
      locked_early = done_fs < 0;
    }
  }
  if (done_fs < 0 && (b0.status() & kCalDoneBit)) done_fs = static_cast<double>(env.now_fs());
  report.figure("c3_done_periods_from_below_on", done_fs < 0 ? -1 : (done_fs - below_on) / period, "periods");
  report.figure("c3_lock_periods_from_below_on", lock_fs < 0 ? -1 : (lock_fs - below_on) / period, "periods");
  CHECK(done_fs >= 0 && done_fs - below_on <= 1168 * period,
        "module 1 calibrates the late module after %.1f periods (section 12.3: within 1,168)",
        done_fs < 0 ? -1.0 : (done_fs - below_on) / period);
  CHECK(lock_fs >= 0, "module 2 does not lock within 1,600 periods of its enable");
  CHECK(!locked_early, "module 2 locked before module 1 set CAL_DONE");
  if (lock_fs >= 0) check_lock_model(d1, lock_fs, period, "module 2");

  // The repeat starts after the 64th SYNC frame reported since the failure
  b0.run_frames(1, false);
  const Forwarding fwd = forwarding(d0, enabled);
  CHECK(fwd.missing == 0 && fwd.late == 0, "%u of %u SYNC frames not forwarded, %u launched late", fwd.missing,
        fwd.received, fwd.late);
  unsigned counted = 0;
  int64_t repeat_launch = -1;
  unsigned follows_early = 0;
  for (const Sent& s : fwd.sent) {
    if (s.source_report <= fail_cycle) continue;
    ++counted;
    if (counted < 64 && s.frame.cal_follows) ++follows_early;
    if (counted == 64) {
      repeat_launch = s.launch_fine;
      CHECK(s.frame.cal_follows, "the frame forwarded after the 64th report since CAL_FAIL lacks CAL_FOLLOWS");
    }
  }
  CHECK(follows_early == 0, "%u of the 63 frames forwarded after CAL_FAIL carry CAL_FOLLOWS", follows_early);
  CHECK(repeat_launch >= 0, "only %u SYNC frames forwarded after CAL_FAIL", counted);
  const auto repeat_requests = requests(d0, (fail_cycle + 1) << d0.fine_w);
  const int64_t first_request = repeat_requests.empty() ? -1 : repeat_requests.front().first;
  report.figure("c3_repeat_request_after_frame", repeat_launch < 0 || first_request < 0 ? -1 :
                static_cast<double>((first_request - repeat_launch) >> d0.fine_w), "cycles");
  CHECK(repeat_launch >= 0 && first_request > repeat_launch &&
            first_request - repeat_launch < (int64_t{2000} << d0.fine_w),
        "first request of the repeated run is not the one that follows the 64th forwarded frame");

  // The repeated run, its hop delay and the CORR_VALID it releases
  const HopCheck h = check_hop(env, d0, d1, hop_ns * 1e6, master, static_cast<int64_t>(below_on));
  report.figure("c3_hop_error", h.error_ps, "ps");
  report.figure("c3_hop_bound", h.bound_ps, "ps");
  check_run(h, "repeated run");
  unsigned before = 0, after = 0;
  if (h.complete) check_corr_valid(fwd, h.done_fine, d0.fine_w, "module 1", &before, &after);
  report.figure("c3_forwarded_without_corr_valid", before, "frames");
  CHECK(before >= 64 && after > 0, "%u frames forwarded before the repeated run ended and %u after", before, after);
  const uint32_t ev0 = env.read(d0, reg::kEvent);
  CHECK(ev0 & (1u << kEvCalDone), "no CAL_DONE after the repeated run (EVENT 0x%05x)", ev0);
  if (lock_fs < 0) return;

  // Module 2 tracks with the calibrated hop delay
  const int64_t from = env.now_fs();
  for (unsigned f = 0; f < 30; ++f) {
    b0.run_frames(1, false);
    b1.run_frames(1, f % 4 == 0);
  }
  std::vector<double> err;
  for (const auto& e : b1.zero_errors(from, env.now_fs())) err.push_back(e.second / 1e3);
  double mean = 0;
  for (double x : err) mean += x;
  mean /= static_cast<double>(std::max<size_t>(1, err.size()));
  report.figure("c3_m2_zero_err_mean", mean, "ps");
  report.figure("c3_m2_zero_err_peak", peak(err), "ps");
  CHECK(err.size() > 400 && peak(err) < 1000, "module 2 carrier-zero error %.1f ps peak over %zu valleys", peak(err),
        err.size());
  const uint32_t st1 = b1.status();
  CHECK((st1 & 7) == kTrack && (st1 & 8), "module 2 in state %u at the end", st1 & 7);
}

// M·T of 2,160 cycles at 2 MHz, M = 9, and of exactly 2,048 cycles at
// 1.875 MHz, M = 8. At M·T = 2,048 the master link is 130 cycles long, so that
// no reference commit point falls in the servo latency after a report of
// module 1 or module 2, where the model cannot tell which period word applies.
void chain_2m_m9(Env& env) { chain_close(env, 240, 9, 13.7); }
void chain_2_mt2048(Env& env) { chain_close(env, 256, 8, 130 * kNominalCycleFs / 1e6); }
void chain_2048_short(Env& env) { chain_close(env, 256, 8, 13.7); }

Register r1("chain_2m_m9", chain_2m_m9);
Register r3("chain_2_mt2048", chain_2_mt2048);
Register r4("chain_2048_short", chain_2048_short);
Register r2("cal_below_late", cal_below_late);

}  // namespace

}  // namespace vp
