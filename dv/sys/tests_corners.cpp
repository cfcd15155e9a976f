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

// =============================================================================
// P_NOM halved in OFF while the phases of a locked block have valleys queued
// =============================================================================

// The module runs the last NPH of 32 phases (PHASE_CFG.BASE = 32 - NPH) at
// P_NOM = 320 cycles and is locked. CTRL.EN is cleared, and P_NOM = 160 cycles
// (the least legal value, section 16) is written at once with FRAME = 32, so
// that a local frame keeps the master's length. The new word applies from the
// next reference commit point (section 7.1), and every plan made while the block
// is not locked places the phases at their targets at once (section 8.1), so
// the last phase's next valley comes a few cycles after the one queued at 31/32
// of the old period. The clearing write is swept over one old period. Expected:
// no design assertion fails, the gates are forced off in OFF, and after a new
// lock every gate edge is the model's.
void pnom_shrink_off(Env& env) {
  Scenario s;
  s.period_cycles = 320;
  s.n_active = 32;
  Bench b(env, s);
  b.create();
  b.hook();
  Dut& d = *b.dut;
  const int64_t fw = d.fine_w;
  const uint32_t all_legs = (1u << d.nleg) - 1;
  const unsigned steps = 8;

  // Gates of every leg off in every cycle of a span
  int64_t off_from = -1, off_to = -1;
  unsigned off_bad = 0;
  d.per_cycle.push_back([&](Dut& x) {
    const int64_t c = x.coarse();
    if (c < off_from || c >= off_to) return;
    if (x.strobe != all_legs || x.level != 0) {
      if (++off_bad <= 3) {
        report.fail("cycle %lld in OFF: expected every leg forced off (strobe 0x%x, level 0), seen strobe 0x%x level "
                    "0x%x",
                    static_cast<long long>(c), all_legs, x.strobe, x.level);
      }
    }
  });

  for (unsigned step = 0; step < steps; ++step) {
    const unsigned fails_before = env.assertion_failures();
    b.start();
    program_period(env, d, 320);
    env.write(d, reg::kPhaseCfg, (32 - d.nph) | 0x100);
    env.run_cycles(d, 16 * 480 + 16 * 320);
    b.enable();
    if (b.wait_lock(400) < 0) {
      report.fail("step %u: no lock at P_NOM = 320 cycles", step);
      return;
    }
    b.run_frames(2);
    const uint32_t n = (b.status() >> 8) & 0x3F;
    CHECK(n == 32, "step %u: STATUS.N reads %u before the change, expected 32", step, n);

    // Clearing write at a point of the period after the next reference valley
    const BlockModel& m = *d.model;
    const int64_t valley = (m.valleys().back().z_int >> fw) + 320;
    const int64_t at = valley + static_cast<int64_t>(step) * 320 / steps;
    env.run_until([&] { return d.coarse() >= at - 2; }, static_cast<int64_t>(4 * b.period_fs()));
    auto clear = d.apb(true, reg::kCtrl, 0);
    env.write(d, reg::kPNomInt, 160u << fw);
    const int64_t a = clear->cycle;
    env.write(d, reg::kFrame, 32);
    program_period(env, d, 160);
    off_from = a + 8;
    off_to = 1LL << 62;

    // Two whole local frames at the new period before the next enable
    env.run_cycles(d, 5120 + 2 * 32 * 160);
    const unsigned fails_off = env.assertion_failures() - fails_before;
    report.info("step %u: CTRL.EN cleared in cycle %lld, about %lld cycles after a reference valley; %u design assertion "
                "failures",
                step, static_cast<long long>(a), static_cast<long long>(at - valley), fails_off);
    CHECK(fails_off == 0,
          "step %u: P_NOM_INT = 160 cycles written in cycle %lld, CTRL.EN cleared in %lld: expected no design "
          "assertion failure, seen %u",
          step, static_cast<long long>(a + 2), static_cast<long long>(a), fails_off);
    off_from = off_to = -1;

    // A new lock with every gate edge against the model
    b.enable();
    const double lock = b.wait_lock(800);
    if (lock < 0) {
      report.fail("step %u: no lock at P_NOM = 160 cycles after the change", step);
      return;
    }
    b.run_frames(2);
    const int64_t from = b.fine_now();
    env.run_cycles(d, 16 * 160);
    unsigned compared = 0;
    const unsigned bad = b.check_pulses(from, b.fine_now(), &compared);
    CHECK(bad == 0 && compared > 0, "step %u: %u of %u gate edges after the new lock differ from the model", step,
          bad, compared);
    report.info("step %u: relocked %.0f master periods after the enable, %u gate edges compared", step, lock, compared);
  }
  CHECK(off_bad == 0, "%u cycles in OFF with a leg not forced off", off_bad);
}

Register r1("window_rej_edge", window_rej_edge);
Register r2("pnom_shrink_off", pnom_shrink_off);

}  // namespace

}  // namespace vp
