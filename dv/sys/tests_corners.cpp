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

// Time of the middle of a module's cycle in fs, far from every sampling instant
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

  // Past the two acquire steps after the frequency step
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

// =============================================================================
// PHASE_CFG.BASE written while the gates run
// =============================================================================

// Valley offset and pulse width of one phase in one reference period
struct PhaseMark {
  int64_t off = 0;
  int64_t width = -1;
  int64_t v = 0;
};

struct RefPeriod {
  int64_t index = 0;
  int64_t z = 0;  // int(Z(k)), fine time
  int64_t t = 0;  // int(P(k))
};

// Every phase in sawtooth mode turns its high side on DT_H after its valley
// and off at the end of the pulse (section 10.1), so the gate ports alone give
// the valley and the width of every period that runs. Periods are those of
// the model's reference carrier from the valley record first_record on.
std::map<int64_t, std::map<unsigned, PhaseMark>> measure_periods(const Dut& d, size_t first_record, int64_t from,
                                                                 int64_t to, std::vector<RefPeriod>& ref) {
  const BlockModel& m = *d.model;
  const int64_t dt_h = int64_t{16} << d.fine_w;
  ref.clear();
  for (size_t r = first_record; r < m.valleys().size(); ++r) {
    const ValleyRecord& v = m.valleys()[r];
    ref.push_back({v.index, v.z_int, static_cast<int64_t>(v.period >> 24)});
  }
  std::map<int64_t, std::map<unsigned, PhaseMark>> out;
  for (unsigned i = 0; i < d.nph; ++i) {
    const auto& high = d.legs[2 * i];
    for (size_t e = 0; e < high.size(); ++e) {
      const GateEdge& g = high[e];
      if (g.epoch != d.epoch() || !g.level || g.fine_t < from || g.fine_t >= to) continue;
      PhaseMark mark;
      mark.v = g.fine_t - dt_h;
      if (e + 1 < high.size() && high[e + 1].epoch == d.epoch() && !high[e + 1].level) {
        mark.width = high[e + 1].fine_t - mark.v;
      }
      auto it = std::upper_bound(ref.begin(), ref.end(), mark.v,
                                 [](int64_t v, const RefPeriod& p) { return v < p.z; });
      if (it == ref.begin()) continue;
      --it;
      mark.off = mark.v - it->z;
      out[it->index][i] = mark;
    }
  }
  return out;
}

struct BaseFigures {
  unsigned periods = 0;
  unsigned pulses = 0;
  int64_t min_gap = INT64_MAX;  // closest two running valleys of one period, fine steps
  int64_t max_step = 0;         // largest offset change of a phase between two periods
  int64_t worst_width = 0;      // fine steps from the commanded width
  int64_t min_low = INT64_MAX;  // shortest low-side on-time
  unsigned bad = 0;
};

// Requirement-level checks of the periods from a BASE write on: running
// valleys keep their order and never meet, each offset moves by at most
// T >> 6 per period (section 8.3), every pulse is within one fine step of its
// command and every on-time at least MINP (section 10.2), and in the last
// periods every phase with g < N runs at round(g·T/N) and no other runs.
void check_base_change(const char* tag, Bench& b, size_t first_record, int64_t from, int64_t to, unsigned base,
                       unsigned n, BaseFigures& fig) {
  Dut& d = *b.dut;
  std::vector<RefPeriod> ref;
  const auto per = measure_periods(d, first_record, from, to, ref);
  std::map<int64_t, int64_t> t_of;
  for (const RefPeriod& r : ref) t_of[r.index] = r.t;
  const int64_t minp = int64_t{4} << d.fine_w;
  auto fail = [&](const char* fmt, auto... args) {
    ++fig.bad;
    if (fig.bad <= 12) report.fail(fmt, args...);
  };

  int64_t last_k = per.empty() ? 0 : per.rbegin()->first;
  for (auto it = per.begin(); it != per.end(); ++it) {
    const int64_t k = it->first;
    const auto& now = it->second;
    if (!t_of.count(k)) continue;
    const int64_t t = t_of[k];
    ++fig.periods;

    // Offsets inside the period, distinct and in order
    std::vector<std::pair<int64_t, unsigned>> order;
    for (const auto& e : now) {
      order.push_back({e.second.off, e.first});
      if (e.second.off < 0 || e.second.off >= t) {
        fail("%s: phase %u in period %lld at offset %lld, expected 0 <= offset < T = %lld", tag, e.first,
             static_cast<long long>(k), static_cast<long long>(e.second.off), static_cast<long long>(t));
      }
    }
    std::sort(order.begin(), order.end());
    for (size_t x = 1; x < order.size(); ++x) {
      const int64_t gap = order[x].first - order[x - 1].first;
      fig.min_gap = std::min(fig.min_gap, gap);
      if (gap <= 0) {
        fail("%s: phases %u and %u share the valley offset %lld in period %lld, expected distinct valleys", tag,
             order[x - 1].second, order[x].second, static_cast<long long>(order[x].first),
             static_cast<long long>(k));
      }
    }

    // Pulse widths of the period's own T
    const int64_t want = (int64_t{0x8000} * t + 32768) >> 16;
    for (const auto& e : now) {
      if (e.second.width < 0 || e.second.v >= to - 2 * t) continue;
      ++fig.pulses;
      const int64_t err = e.second.width - want;
      fig.worst_width = std::max<int64_t>(fig.worst_width, std::llabs(err));
      if (std::llabs(err) > 1) {
        fail("%s: phase %u in period %lld: pulse %lld fine steps wide, expected %lld within one fine step", tag,
             e.first, static_cast<long long>(k), static_cast<long long>(e.second.width),
             static_cast<long long>(want));
      }
    }

    // Slew and order against the previous period
    auto prev_it = per.find(k - 1);
    if (prev_it == per.end() || !t_of.count(k - 1)) continue;
    const auto& prev = prev_it->second;
    const int64_t slew = t_of[k - 1] >> 6;
    for (const auto& e : now) {
      auto p = prev.find(e.first);
      if (p == prev.end()) continue;
      const int64_t step = std::llabs(e.second.off - p->second.off);
      fig.max_step = std::max(fig.max_step, step);
      if (step > slew) {
        fail("%s: phase %u moves from offset %lld in period %lld to %lld, expected at most T >> 6 = %lld", tag,
             e.first, static_cast<long long>(p->second.off), static_cast<long long>(k - 1),
             static_cast<long long>(e.second.off), static_cast<long long>(slew));
      }
      for (const auto& o : now) {
        auto q = prev.find(o.first);
        if (o.first <= e.first || q == prev.end()) continue;
        const bool before = p->second.off < q->second.off;
        const bool after = e.second.off < o.second.off;
        if (before != after) {
          fail("%s: phases %u and %u cross between periods %lld and %lld (offsets %lld, %lld then %lld, %lld), "
               "expected their order kept",
               tag, e.first, o.first, static_cast<long long>(k - 1), static_cast<long long>(k),
               static_cast<long long>(p->second.off), static_cast<long long>(q->second.off),
               static_cast<long long>(e.second.off), static_cast<long long>(o.second.off));
        }
      }
    }
  }

  // Final placement over the last four periods measured
  for (int64_t k = last_k - 4; k < last_k; ++k) {
    auto it = per.find(k);
    if (it == per.end() || !t_of.count(k - 1)) {
      fail("%s: no phase runs in period %lld near the end", tag, static_cast<long long>(k));
      continue;
    }
    const int64_t t = t_of[k - 1];
    for (unsigned i = 0; i < d.nph; ++i) {
      const unsigned g = base + i;
      const bool runs = it->second.count(i) != 0;
      if (g >= n) {
        if (runs) fail("%s: phase %u (g = %u, N = %u) runs in period %lld, expected stopped", tag, i, g, n,
                       static_cast<long long>(k));
        continue;
      }
      if (!runs) {
        fail("%s: phase %u (g = %u, N = %u) does not run in period %lld, expected at its target", tag, i, g, n,
             static_cast<long long>(k));
        continue;
      }
      const int64_t off = it->second.at(i).off;
      const double target = static_cast<double>(g) * static_cast<double>(t) / n;
      if (std::fabs(static_cast<double>(off) - target) > 1.0) {
        fail("%s: phase %u (g = %u) at offset %lld in period %lld, expected g·T/N = %.1f", tag, i, g,
             static_cast<long long>(off), static_cast<long long>(k), target);
      }
    }
  }

  // On-times of both legs and complementary legs never on together
  for (unsigned l = 0; l < d.nleg; ++l) {
    int64_t on = -1;
    for (const GateEdge& g : d.legs[l]) {
      if (g.epoch != d.epoch()) continue;
      if (g.level) {
        on = g.fine_t;
      } else if (on >= from && g.fine_t < to) {
        if (l & 1u) fig.min_low = std::min(fig.min_low, g.fine_t - on);
        if (g.fine_t - on < minp) {
          fail("%s: leg %u on for %lld fine steps from fine %lld, expected at least MINP = %lld", tag, l,
               static_cast<long long>(g.fine_t - on), static_cast<long long>(on), static_cast<long long>(minp));
        }
        on = -1;
      }
    }
  }
  const unsigned overlaps = b.check_overlap(d.fine_to_fs(from), d.fine_to_fs(to));
  if (overlaps) fail("%s: %u turn-ons while the complementary leg is on", tag, overlaps);
}

struct BaseCase {
  const char* name;
  bool from_high;  // BASE from n - 1 to 0, else from 0 to n - 1
  bool respread;   // N doubles by command and BASE is written 8 periods into the re-spread
};

// One module with all phases in sawtooth mode at 50 % duty, locked with the
// gates on. N is NPH (2 at NPH = 1), so BASE = N - 1 runs local phase 0 alone
// at (N - 1)/N of T, and BASE = 0 runs every phase. A BASE write is legal at
// any time and applies from the next plan (section 15 of the specification).
void base_case(Env& env, Bench& b, const BaseCase& c) {
  Dut& d = *b.dut;
  const BlockModel& m = *d.model;
  const unsigned n = std::max(d.nph, 2u);
  const unsigned base_from = c.from_high ? n - 1 : 0;
  const unsigned base_to = c.from_high ? 0 : n - 1;
  const uint32_t modes = ((1u << d.nph) - 1) << 8;
  const unsigned fails0 = env.assertion_failures();

  // Phase-count command to 2·N at master frame frame_s, carried by the two frames before it
  unsigned frame_s = ~0u;
  b.master->n_active = n;
  b.hook([&](unsigned j, FramePlan& p) {
    if (j >= frame_s) p.frame.n_active = 2 * n;
    if (j < frame_s && j + 2 >= frame_s) {
      p.frame.cmd_valid = true;
      p.frame.cmd_n_new = 2 * n;
      p.frame.cmd_apply_seq = (b.master->seq0 + frame_s) & 0xFF;
    }
  });

  b.start();
  const size_t first_record = m.valleys().size();
  env.write(d, reg::kPhaseCfg, base_from | modes);
  b.enable();
  if (b.wait_lock(400) < 0) {
    report.fail("%s: no lock", c.name);
    b.link->hook = nullptr;
    return;
  }
  b.run_frames(2);
  const int64_t from = b.fine_now();
  unsigned n_final = n;
  if (c.respread) {
    frame_s = b.link->next_frame + 2;
    n_final = 2 * n;
    const double write_fs = b.master->frame_zero_fs(frame_s) + b.link->delay_fs + 8.5 * b.period_fs();
    env.run_until([&] { return static_cast<double>(env.now_fs()) >= write_fs; }, 4 * kUs * 1000);
  } else {
    env.run_cycles(d, 4 * 480);
  }
  const int64_t write_cycle = d.coarse();
  if (c.respread) {
    const bool spreading = !m.respreads().empty() && m.respreads().back().n_new == 2 * n &&
                           m.respreads().back().k_start > m.valleys().back().index;
    CHECK(spreading, "%s: the model is not in the re-spread from N = %u to %u at the BASE write", c.name, n, 2 * n);
  }
  env.write(d, reg::kPhaseCfg, base_to | modes);
  env.run_cycles(d, 110 * 480);
  const int64_t to = b.fine_now();
  b.link->hook = nullptr;

  BaseFigures fig;
  check_base_change(c.name, b, first_record, from, to, base_to, n_final, fig);
  const unsigned fails = env.assertion_failures() - fails0;
  CHECK(fails == 0, "%s: expected no design assertion failure, seen %u", c.name, fails);
  if (fails0 + fails > 20) report.info("%s: the harness switched design assertions off after 20 failures", c.name);
  report.info("%s: BASE %u to %u in cycle %lld at N = %u: %u periods, %u pulses, closest valleys %lld fine steps, "
              "largest step %lld, worst width %lld, shortest low side %lld, %u faults, %u assertion failures",
              c.name, base_from, base_to, static_cast<long long>(write_cycle), n_final, fig.periods, fig.pulses,
              static_cast<long long>(fig.min_gap == INT64_MAX ? -1 : fig.min_gap),
              static_cast<long long>(fig.max_step), static_cast<long long>(fig.worst_width),
              static_cast<long long>(fig.min_low == INT64_MAX ? -1 : fig.min_low), fig.bad, fails);
}

// Each case from reset. Only the invariants of the requirements are checked,
// so that every planner rule that keeps them passes. The harness stops
// counting assertion failures after 20, so the case of the fault comes last.
void base_write_running(Env& env) {
  Scenario s;
  s.jitter_ps = 0;
  Bench b(env, s);
  b.create();
  const BaseCase cases[] = {{"base_up", false, false}, {"base_down_respread", true, true}, {"base_down", true, false}};
  for (const BaseCase& c : cases) base_case(env, b, c);
}

Register r1("window_rej_edge", window_rej_edge);
Register r2("pnom_shrink_off", pnom_shrink_off);
Register r3("base_write_running", base_write_running);

}  // namespace

}  // namespace vp
