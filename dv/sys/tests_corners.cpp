// =============================================================================
// tests_corners.cpp : window opening, period shrink in OFF, BASE writes
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr int64_t kGuardReset = 96;
constexpr int64_t kSyncReport = int64_t{kSyncBits} * kBitCycles;  // n + 12·B (section 4.3)
constexpr uint32_t kWinRejBit = 1u << kEvWinRej;

// Fine time of the middle of a module's cycle, far from every sampling instant
int64_t mid_cycle_fs(const Dut& d, int64_t cycle) {
  return d.edge_fs(d.origin() + cycle) + static_cast<int64_t>(d.cycle_fs() / 2);
}

// =============================================================================
// A CRC-valid SYNC frame reported around the cycle in which a window opens
// =============================================================================

// ACQUIRE after the frequency step at 2 MHz and M = 9. Frames without
// CORR_VALID never count toward the lock, so the block stays in ACQUIRE with
// its receiver on and its windows running. One extra SYNC frame per case is
// placed on the line far from any prediction, so that its report falls k
// cycles before the cycle in which the next window opens. The window is open
// from the cycle in which its enable would rise, GUARD cycles before the
// cycle that holds pred - W_eff, and a frame reported after the window is
// started but before it opens is ignored (section 5.2 of the specification).
// The extra frame's chips are timed at the module's own clock, so its report
// cycle is exactly n + 12·78.
void window_rej_edge(Env& env) {
  Scenario s;
  s.period_cycles = 240;
  s.m = 9;
  s.jitter_ps = 0;
  Bench b(env, s);
  b.create();
  b.link->corr_valid = false;
  b.hook();
  b.start();
  Dut& d = *b.dut;
  const BlockModel& m = *d.model;
  const int64_t fw = d.fine_w;
  program_period(env, d, s.period_cycles);

  // One whole local frame at the new P_NOM before the enable (section 5.2)
  env.run_cycles(d, 2 * 16 * 480);
  b.enable(false);
  const int64_t frame_fs = static_cast<int64_t>(s.m * b.period_fs());
  if (!env.run_until([&] { return m.freq_settled(); }, 40 * frame_fs)) {
    report.fail("no frequency step in the model within 40 frames (state %s)", state_name(m.state()));
    return;
  }

  // Past the re-step of the frame after the frequency step
  auto next_outcome = [&]() {
    const size_t seen = m.windows().size();
    return env.run_until([&] { return m.windows().size() > seen; }, 3 * frame_fs);
  };
  for (int i = 0; i < 2; ++i) next_outcome();
  env.write(d, reg::kWinRejCnt, 0);
  env.write(d, reg::kEvent, 0x3FFFF);

  const int wanted[] = {3, 2, 1, 0, -1};
  std::map<int, bool> judged;
  unsigned placed = 0;
  int64_t aim = 0;  // correction of the estimate from the cases so far
  for (int round = 0; round < 24 && judged.size() < 5; ++round) {
    if (!next_outcome()) {
      report.fail("no window outcome in the model (state %s)", state_name(m.state()));
      return;
    }
    if (m.state() != kAcquire) {
      report.fail("the model left ACQUIRE (state %s) before every case ran", state_name(m.state()));
      return;
    }
    int goal = 0;
    for (int k : wanted) {
      if (!judged.count(k)) {
        goal = k;
        break;
      }
    }

    // Opening cycle of the next window, from the last boundary and the period in force
    int64_t z_last = -1;
    for (auto it = m.valleys().rbegin(); it != m.valleys().rend(); ++it) {
      if (it->boundary) {
        z_last = it->z_int;
        break;
      }
    }
    const int64_t zf = z_last + ((static_cast<int64_t>(s.m) * static_cast<int64_t>(m.period_in_force())) >> 24);
    const int64_t open_est = ((zf + m.arrival() - m.w_eff()) >> fw) - kGuardReset + aim;
    const int64_t report_cycle = open_est - goal;
    const int64_t lead_cycle = report_cycle - kSyncReport;
    if (lead_cycle < d.coarse() + 20) {
      report.info("round %d: the next window opens too soon to place a frame", round);
      continue;
    }
    Frame f;
    f.seq = (m.local_seq() + 100) & 0xFF;
    f.n_active = b.master->n_active;
    f.corr = b.link->hop_correction();
    inject(*d.up_line, f, mid_cycle_fs(d, lead_cycle), d.cycle_fs());
    ++placed;

    // The window of the next boundary starts, then ends with its own frame
    int64_t started = -1;
    while (started < 0 && d.coarse() < report_cycle + 4 * 240) {
      env.run_cycles(d, 1);
      if (m.window_open() && m.current_window().zf > z_last) started = d.coarse();
    }
    if (started < 0) {
      report.fail("round %d: no window started in the model after the extra frame", round);
      return;
    }
    const WindowRecord win = m.current_window();
    if (!next_outcome()) {
      report.fail("round %d: the window of sequence %u has no outcome in the model", round, win.seq);
      return;
    }

    // Judged by the report cycle and the opening cycle of the specification
    const int64_t open = (win.lo >> fw) - kGuardReset;
    const int k = static_cast<int>(open - report_cycle);
    aim += k - goal;
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t rej = env.read(d, reg::kWinRejCnt);
    const bool model_rej = (m.events() & kWinRejBit) != 0;
    env.write(d, reg::kEvent, 0x3FFFF);
    env.write(d, reg::kWinRejCnt, 0);
    if (report_cycle <= started || open <= started || judged.count(k) || k < -1 || k > 3) {
      report.info("round %d: report in cycle %lld, window started in %lld, opens in %lld (k = %d), not a case",
                  round, static_cast<long long>(report_cycle), static_cast<long long>(started),
                  static_cast<long long>(open), k);
      continue;
    }
    judged[k] = true;
    const bool want_rej = k <= 0;
    report.info("k = %d: extra frame reported in cycle %lld, window of sequence %u started in %lld and opens in %lld; "
                "WIN_REJ %d, WINREJ_CNT %u",
                k, static_cast<long long>(report_cycle), win.seq, static_cast<long long>(started),
                static_cast<long long>(open), (ev & kWinRejBit) != 0, rej);
    CHECK(model_rej == want_rej, "k = %d: the model %s WIN_REJ (testbench fault)", k, model_rej ? "raises" : "omits");
    if (want_rej) {
      CHECK((ev & kWinRejBit) && rej == 1,
            "k = %d: report in cycle %lld, window open from %lld: expected WIN_REJ and WINREJ_CNT 1, seen WIN_REJ "
            "%d and WINREJ_CNT %u",
            k, static_cast<long long>(report_cycle), static_cast<long long>(open), (ev & kWinRejBit) != 0, rej);
    } else {
      CHECK(!(ev & kWinRejBit) && rej == 0,
            "k = %d: report in cycle %lld, %d cycles before the window opens in %lld: expected no WIN_REJ and "
            "WINREJ_CNT 0, seen WIN_REJ %d and WINREJ_CNT %u",
            k, static_cast<long long>(report_cycle), k, static_cast<long long>(open), (ev & kWinRejBit) != 0, rej);
    }
    CHECK(!(ev & (1u << kEvMiss)), "k = %d: the window of sequence %u missed its own frame (events 0x%05x)", k,
          win.seq, ev);
  }
  report.figure("window_rej_cases", static_cast<double>(judged.size()), "of 5");
  report.figure("window_rej_frames_placed", placed, "");
  CHECK(judged.size() == 5, "only %zu of the 5 report cycles were placed", judged.size());
}

Register r1("window_rej_edge", window_rej_edge);

}  // namespace

}  // namespace vp
