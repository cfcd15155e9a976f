// =============================================================================
// tests_output.cpp : duty stream, pulses, protection and reset
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "testbench.h"

namespace vp {

namespace {

// All local phases active, random carrier modes
void all_phases(Bench& b, bool random_modes) {
  b.create();
  b.master->n_active = b.dut->nph;
  b.start();
  b.hook();
  if (random_modes) b.env.write(*b.dut, reg::kPhaseCfg, static_cast<uint32_t>(b.env.rng() & 0xFF) << 8);
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(2);
}

bool forced_off(const Dut& d, unsigned phase) {
  for (unsigned s = 0; s < 2; ++s) {
    const unsigned l = 2 * phase + s;
    if (!((d.strobe >> l) & 1u) || ((d.level >> l) & 1u) || d.fine[l] != 0) return false;
  }
  return true;
}

void random_settings(Bench& b, bool extremes, bool modes) {
  Env& env = b.env;
  Dut& d = *b.dut;
  const int64_t one = 1 << d.fine_w;
  const int64_t t = 480 * one;
  int64_t dt_h = 0, dt_l = 0, minp = 0;
  do {
    dt_h = static_cast<int64_t>(env.rng() % (40 * one));
    dt_l = static_cast<int64_t>(env.rng() % (40 * one));
    minp = static_cast<int64_t>(env.rng() % (30 * one));
  } while (std::max(dt_h, one) + std::max(dt_l, one) + 2 * std::max(minp, 2 * one) >= t / 2);

  env.write(d, reg::kDeadtime, static_cast<uint32_t>(dt_h | (dt_l << 16)));
  env.write(d, reg::kMinPulse, static_cast<uint32_t>(minp));
  if (modes) env.write(d, reg::kPhaseCfg, static_cast<uint32_t>(env.rng() & 0xFF) << 8);
  for (unsigned i = 0; i < d.nph; ++i) {
    unsigned duty = static_cast<unsigned>(env.rng() & 0xFFFF);
    if (extremes) {
      const unsigned pick = env.rng() % 5;
      duty = pick == 0 ? 0 : pick == 1 ? 0xFFFF : pick == 2 ? static_cast<unsigned>(env.rng() % 1200) : duty;
    }
    d.beat(i, duty);
  }
}

// =============================================================================
// One beat per cycle, out-of-range index
// =============================================================================

void axis(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, true);
  Dut& d = *b.dut;

  const int64_t from = b.fine_now();
  const unsigned beats = 3000;
  for (unsigned n = 0; n < beats; ++n) {
    d.beat(static_cast<unsigned>(env.rng() % d.nph), 0x3000 + static_cast<unsigned>(env.rng() % 0x9000));
  }
  const int64_t e0 = d.edge_index();
  env.run_until([&] { return d.beats_waiting() == 0; }, 1000 * kUs);
  const int64_t cycles = d.edge_index() - e0;
  report.figure("axis_cycles_per_beat", static_cast<double>(cycles) / beats, "cycles");
  CHECK(cycles <= beats + 2, "%u beats took %lld cycles", beats, static_cast<long long>(cycles));

  // Out-of-range indexes
  env.write(d, reg::kEvent, 0x3FFFF);
  d.beat(d.nph, 0x1234);
  d.beat(0xFF, 0x1234);
  env.run_cycles(d, 8);
  const uint32_t ev = env.read(d, reg::kEvent);
  CHECK(ev & (1u << kEvAxisErr), "AXIS_ERR not raised (EVENT 0x%05x)", ev);
  env.run_cycles(d, 4 * 480);
  unsigned compared = 0;
  const unsigned bad = b.check_pulses(from, b.fine_now() - (600 << d.fine_w), &compared);
  report.figure("axis_edges_compared", compared, "edges");
  CHECK(bad == 0, "%u edge mismatches", bad);
}

// =============================================================================
// Every edge against the model with random settings
// =============================================================================

void pulses(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, true);
  Dut& d = *b.dut;
  const int64_t from = (d.model->lock_cycle() + 3 * 480) << d.fine_w;
  for (unsigned round = 0; round < 12; ++round) {
    random_settings(b, false, round % 3 == 2);
    env.run_cycles(d, 480 * (2 + env.rng() % 4) + env.rng() % 480);
  }
  env.run_cycles(d, 4 * 480);
  unsigned compared = 0;
  const unsigned bad = b.check_pulses(from, b.fine_now() - (600 << d.fine_w), &compared);
  report.figure("pulse_edges_compared", compared, "edges");
  report.figure("pulse_edge_mismatches", bad, "edges");
  unsigned plans[3] = {0, 0, 0};
  for (const auto& p : d.model->plans()) {
    for (const auto& x : p) ++plans[x.clamp];
  }
  report.info("periods: %u normal, %u clamped to 0 %%, %u clamped to 100 %%", plans[0], plans[1], plans[2]);
  CHECK(compared > 200, "only %u edges compared", compared);
}

// =============================================================================
// Complementary legs never on together, dead times never short
// =============================================================================

void no_overlap(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, true);
  Dut& d = *b.dut;
  const int64_t from = env.now_fs();
  double worst_h = 1e30, worst_l = 1e30;
  unsigned bad = 0;
  for (unsigned round = 0; round < 16; ++round) {
    random_settings(b, true, round % 3 == 2);
    const uint32_t dt = env.read(d, reg::kDeadtime);
    const double one = static_cast<double>(1 << d.fine_w);
    const double dt_h = std::max<double>(dt & 0xFFFF, one) * d.fine_fs();
    const double dt_l = std::max<double>(dt >> 16, one) * d.fine_fs();
    const int64_t t0 = env.now_fs() + static_cast<int64_t>(2 * b.period_fs());
    env.run_cycles(d, 480 * (3 + env.rng() % 3));
    double h = 0, l = 0;
    bad += b.check_overlap(t0, env.now_fs(), &h, &l);
    if (h < dt_h - 1) {
      ++bad;
      report.fail("high side on %.1f ps after the low side went off, dead time %.1f ps", h / 1e3, dt_h / 1e3);
    }
    if (l < dt_l - 1) {
      ++bad;
      report.fail("low side on %.1f ps after the high side went off, dead time %.1f ps", l / 1e3, dt_l / 1e3);
    }
    worst_h = std::min(worst_h, h - dt_h);
    worst_l = std::min(worst_l, l - dt_l);
  }
  bad += b.check_overlap(from, env.now_fs());
  report.figure("dead_h_margin_min", worst_h / 1e3, "ps");
  report.figure("dead_l_margin_min", worst_l / 1e3, "ps");
  CHECK(bad == 0, "%u overlap or dead-time violations", bad);
}

// =============================================================================
// Fault forces the phase off and it restarts after the clear
// =============================================================================

void fault(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, false);
  Dut& d = *b.dut;
  const unsigned phase = static_cast<unsigned>(env.rng() % d.nph);

  // Fault input high for 3 us from a random instant
  const int64_t rise = env.now_fs() + kUs / 2 + static_cast<int64_t>(env.rng() % kUs);
  d.fault(rise, phase, true);
  d.fault(rise + 3 * kUs, phase, false);
  int64_t rise_cycle = -1, forced_from = -1, late = 0;
  bool checking = true;
  d.per_cycle.push_back([&](Dut& x) {
    const int64_t c = x.coarse() + 1;
    if (rise_cycle < 0 && x.edge_fs(x.edge_index() + 1) > rise) rise_cycle = c;
    if (rise_cycle < 0 || !checking) return;
    if (forced_off(x, phase)) {
      if (forced_from < 0) forced_from = c;
    } else {
      forced_from = -1;
      if (c >= rise_cycle + kFaultOff) ++late;
    }
  });
  env.run_fs(rise - env.now_fs() + kUs);
  const uint32_t latch = env.read(d, reg::kFault);
  env.write(d, reg::kFault, 1u << phase);
  const uint32_t latch_held = env.read(d, reg::kFault);
  const uint32_t ev = env.read(d, reg::kEvent);
  const uint32_t fin = (env.read(d, reg::kPhaseStatus) >> 16) & 0xFF;
  env.run_fs(rise + 3 * kUs + 20 * kNs - env.now_fs());
  checking = false;
  const int64_t clear_fine = b.fine_now();
  env.write(d, reg::kFault, 1u << phase);
  const uint32_t latch_clear = env.read(d, reg::kFault);
  env.run_cycles(d, 5 * 480);

  report.figure("fault_off_cycles", static_cast<double>(forced_from - rise_cycle), "cycles");
  CHECK(late == 0, "phase %u not forced off from cycle n + %lld (%lld late cycles)", phase,
        static_cast<long long>(kFaultOff), static_cast<long long>(late));
  CHECK(forced_from >= 0 && forced_from <= rise_cycle + kFaultOff, "forced off from cycle n + %lld",
        static_cast<long long>(forced_from - rise_cycle));
  CHECK((latch >> phase) & 1u, "fault latch not set (FAULT 0x%x)", latch);
  CHECK((latch_held >> phase) & 1u, "latch cleared while the input is high (FAULT 0x%x)", latch_held);
  CHECK(ev & (1u << kEvFault), "FAULT event not raised");
  CHECK((fin >> phase) & 1u, "FAULT_IN does not show the input");
  CHECK(!((latch_clear >> phase) & 1u), "latch not cleared after the input fell (FAULT 0x%x)", latch_clear);

  // Restart at the first valley after the clear
  unsigned compared = 0;
  const unsigned bad = b.check_pulses(clear_fine, b.fine_now() - (600 << d.fine_w), &compared);
  bool restarted = false;
  for (const GateEdge& g : d.legs[2 * phase + 1]) restarted = restarted || (g.fine_t > clear_fine && g.level);
  CHECK(restarted, "phase %u does not restart after the clear", phase);
  CHECK(bad == 0, "%u edge mismatches around the restart", bad);
  report.figure("fault_restart_edges_compared", compared, "edges");
}

// =============================================================================
// Loss of signal forces the gates off, then reacquisition
// =============================================================================

void los(Env& env) {
  Scenario s;
  s.holdover_limit = 4;
  Bench b(env, s);
  bool stop = false;
  b.create();
  b.master->n_active = b.dut->nph;
  b.start();
  b.hook([&](unsigned, FramePlan& p) {
    if (stop) p.send = false;
  });
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(3);
  Dut& d = *b.dut;

  stop = true;
  int64_t all_forced_from = -1;
  d.per_cycle.push_back([&](Dut& x) {
    bool all = true;
    for (unsigned i = 0; i < x.nph; ++i) all = all && forced_off(x, i);
    if (!all) all_forced_from = -1;
    else if (all_forced_from < 0) all_forced_from = x.coarse() + 1;
  });
  env.run_until([&] { return d.model->state() == kLos; }, static_cast<int64_t>(8 * s.m * b.period_fs()));
  env.run_cycles(d, 300);
  const uint32_t st = b.status();
  const uint32_t ev = env.read(d, reg::kEvent);
  const int64_t hold_end = d.model->los_cycle();
  report.figure("los_off_cycles", static_cast<double>(all_forced_from - hold_end), "cycles");
  CHECK((st & 7) == kLos, "state %s, expected LOS", state_name(st & 7));
  CHECK(!(st & 8), "LOCKED still set in LOS");
  CHECK(ev & (1u << kEvLos), "LOS event not raised");
  CHECK(all_forced_from >= 0 && all_forced_from <= hold_end + kLosOff,
        "gates forced off from cycle %lld, hold ended in cycle %lld (limit +%lld)",
        static_cast<long long>(all_forced_from), static_cast<long long>(hold_end), static_cast<long long>(kLosOff));
  d.per_cycle.clear();

  // Frames return
  stop = false;
  const double relock = b.wait_lock(400);
  report.figure("relock_periods", relock, "periods");
  CHECK(relock > 0, "no lock after LOS");
  b.run_frames(2);
  unsigned compared = 0;
  const unsigned bad = b.check_pulses((d.model->lock_cycle() + 2 * 480) << d.fine_w, b.fine_now() - (600 << d.fine_w), &compared);
  CHECK(compared > 0, "no gate edges after the new lock");
  CHECK(bad == 0, "%u gate edges differ from the model after the new lock", bad);
}

// =============================================================================
// Reset in mid-traffic
// =============================================================================

void reset_mid(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, true);
  Dut& d = *b.dut;

  // Traffic, then reset between clock edges
  for (unsigned n = 0; n < 400; ++n) d.beat(static_cast<unsigned>(env.rng() % d.nph), static_cast<unsigned>(env.rng() & 0xFFFF));
  d.apb(false, reg::kStatus);
  env.run_cycles(d, 50 + env.rng() % 300);
  const unsigned errors_before = d.reset_value_errors;
  d.assert_reset();
  env.run_cycles(d, 7);

  // An APB access and a beat wait across the release
  d.drop_beats();
  int64_t beat_cycle = -1;
  d.beat(1 % d.nph, 0x4321);
  d.per_cycle.push_back([&](Dut& x) {
    if (beat_cycle < 0 && x.beats_waiting() == 0) beat_cycle = x.coarse() + 1;
  });
  auto op = d.apb(false, reg::kFrame);
  env.run_cycles(d, 3);
  d.release_reset();
  env.run_until([&] { return op->done && beat_cycle >= 0; }, 10 * kUs);
  d.per_cycle.clear();
  CHECK(d.reset_value_errors == errors_before, "%u cycles with wrong outputs in reset",
        d.reset_value_errors - errors_before);
  CHECK(op->cycle == 1, "APB access waiting at release completes in cycle %lld, expected 1",
        static_cast<long long>(op->cycle));
  CHECK(op->rdata == 16 && !op->slverr, "FRAME reads %u after reset", op->rdata);
  CHECK(beat_cycle == 1, "beat waiting at release accepted in cycle %lld, expected 1",
        static_cast<long long>(beat_cycle));

  // Every register at its reset value
  static const uint32_t rw[] = {reg::kCtrl,  reg::kFrame,    reg::kWin,      reg::kWinGrow, reg::kGuard,
                                reg::kHoldover, reg::kLock,  reg::kKpAcq,    reg::kKiAcq,   reg::kKpTrk,
                                reg::kKiTrk, reg::kIMax,     reg::kRecip,    reg::kPhaseCfg, reg::kDeadtime,
                                reg::kMinPulse, reg::kCalCtrl, reg::kHopDefault, reg::kEventEn, reg::kPNomInt};
  for (uint32_t a : rw) {
    uint32_t want = 0, mask = 0;
    d.model->expected_read(a, want, mask);
    const uint32_t got = env.read(d, a);
    CHECK(((got ^ want) & mask) == 0, "register 0x%03x reads 0x%08x after reset, expected 0x%08x", a, got, want);
  }
  env.check_registers(d, "after reset");
  CHECK(((b.status()) & 7) == kOff, "state not OFF after reset");

  // Relock. The carrier restarted at the release, so the master is moved to
  // bring the frame of the phase step half a period away from the commit
  // records, where the count that the step loads in S + 7 cannot meet one.
  // The report comes about 939 cycles after the cycle that holds the leading
  // edge, and a commit point's record 44 cycles before its valley.
  b.program();
  {
    constexpr int64_t kReportAfterEdge = 939;
    constexpr int64_t kCountAfterReport = kPhaseStepAt + kCountAfterStep;
    constexpr int64_t kRecordBeforeValley = kRefLead - kRefRecord;
    const int64_t period = static_cast<int64_t>(s.period_cycles);
    unsigned seq = 0;
    int64_t zero = 0;
    if (d.model->next_boundary(-1, seq, zero)) {
      const int64_t valley = zero >> d.fine_w;
      const double now = static_cast<double>(env.now_fs());
      int64_t j = 0;
      while (b.master->frame_zero_fs(j) + b.link->delay_fs < now + 4 * b.period_fs()) ++j;
      const double edge = b.master->frame_zero_fs(j) + b.link->delay_fs;
      const int64_t cycle = static_cast<int64_t>(std::floor((edge - static_cast<double>(d.edge_fs(d.origin()))) /
                                                            d.cycle_fs()));
      const int64_t want = valley - kRecordBeforeValley - kCountAfterReport - kReportAfterEdge + period / 2;
      const int64_t shift = ((want - cycle) % period + period) % period;
      b.master->phase_fs += static_cast<double>(shift) * d.cycle_fs();
      report.figure("relock_master_shift", static_cast<double>(shift), "cycles");
    }
  }
  b.enable();
  const double relock = b.wait_lock(300);
  report.figure("relock_periods", relock, "periods");
  CHECK(relock > 0 && relock < 200, "relock after %.1f periods", relock);
  b.run_frames(3);
}

// =============================================================================
// Calibration idle after reset
// =============================================================================

// Without frames FREQ_SETTLED never sets, so no calibration run may start
// (Violet-PWM Interface Specification, section 12.3)
void cal_idle_after_reset(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.build();
  Dut& d = *b.dut;
  unsigned dn_en_cycles = 0;
  d.per_cycle.push_back([&](Dut& x) { dn_en_cycles += x.dn_rx_en ? 1u : 0u; });
  env.run_cycles(d, 4000);
  d.per_cycle.clear();
  report.figure("dn_rx_en_cycles_idle", dn_en_cycles, "cycles");
  CHECK(dn_en_cycles == 0, "dn_rx_en_o high for %u cycles with no frame", dn_en_cycles);
  const uint32_t status = b.status();
  CHECK(((status >> 7) & 1) == 0, "CAL_BUSY set with no frame (STATUS 0x%08x)", status);
  const uint32_t events = env.read(d, reg::kEvent);
  CHECK((events & 0xC000) == 0, "calibration event with no frame (EVENT 0x%08x)", events);
}

// =============================================================================
// Reset while a leg is on
// =============================================================================

void reset_leg_on(Env& env) {
  Scenario s;
  s.duty = 0xA000;
  Bench b(env, s);
  all_phases(b, false);
  Dut& d = *b.dut;
  env.run_until([&] { return d.leg_on[0] && !d.in_reset(); }, static_cast<int64_t>(4 * b.period_fs()));
  CHECK(d.leg_on[0], "high side of phase 0 never on");
  env.run_cycles(d, 1 + env.rng() % 3);
  const bool on_before = d.leg_on[0];
  const int64_t edge = d.edge_index();
  d.assert_reset();
  env.run_cycles(d, 1);
  bool any_on = false;
  for (unsigned l = 0; l < d.nleg; ++l) any_on = any_on || d.leg_on[l];
  CHECK(on_before, "leg went off before the reset");
  CHECK(!any_on, "a cell is still on after the first clock edge in reset");
  bool off_at_edge = false;
  for (const GateEdge& g : d.legs[0]) off_at_edge = off_at_edge || (g.edge == edge && !g.level);
  CHECK(off_at_edge || !on_before, "high side not switched off at the first edge after reset assertion");
  env.run_cycles(d, 5);
  d.release_reset();
  env.run_cycles(d, 480 * 3);
  for (unsigned l = 0; l < d.nleg; ++l) CHECK(!d.leg_on[l], "leg %u on after reset before lock", l);
  report.figure("reset_leg_off_edges", off_at_edge ? 1 : 0, "");
}

// =============================================================================
// First period after a start carries the commanded pulse
// =============================================================================

// Starts at lock and after each re-enable of the gates, in sawtooth and in
// triangle mode with a nominal rise less than MINP after the valley
void sawtooth_start(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  b.master->n_active = b.dut->nph;
  b.start();
  b.hook();
  Dut& d = *b.dut;
  const int64_t one = int64_t{1} << d.fine_w;
  const int64_t t = 480 * one;
  const int64_t minp = 4 * one;
  env.write(d, reg::kPhaseCfg, 0xFF00);
  env.write(d, reg::kDeadtime, static_cast<uint32_t>(one | (one << 16)));

  // Duties: mid, near the 0 % threshold, high, and a triangle rise inside MINP
  auto duties = [&](unsigned round, unsigned i) -> unsigned {
    const int64_t w_tri = t - 200 * one / 32;
    const int64_t w_low = one + minp + 3 + static_cast<int64_t>(env.rng() % (8 * one));
    const int64_t w_high = t - (one + minp) - 40 * one / 32 - static_cast<int64_t>(env.rng() % (4 * one));
    const int64_t pick[4] = {w_tri, w_low, w_high, static_cast<int64_t>(env.rng() % t)};
    const int64_t w = pick[(round + i) % 4];
    return static_cast<unsigned>(std::min<int64_t>(0xFFFF, (w << 16) / t + 1));
  };
  std::vector<int64_t> starts;
  std::vector<std::vector<unsigned>> duty_of(1);
  for (unsigned i = 0; i < d.nph; ++i) {
    duty_of[0].push_back(duties(0, i));
    d.beat(i, duty_of[0][i]);
  }
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  if (report.errors) return;
  starts.push_back(d.model->lock_cycle() << d.fine_w);
  b.run_frames(1);
  for (unsigned round = 1; round < 7; ++round) {
    env.write(d, reg::kCtrl, 1);
    env.write(d, reg::kPhaseCfg, (round % 2 ? 0xFFu : 0x00u) << 8);
    duty_of.emplace_back();
    for (unsigned i = 0; i < d.nph; ++i) {
      duty_of.back().push_back(duties(round, i));
      d.beat(i, duty_of.back()[i]);
    }
    env.run_cycles(d, 480 * 2 + env.rng() % 480);
    starts.push_back(b.fine_now());
    env.write(d, reg::kCtrl, 3);
    env.run_cycles(d, 480 * 4);
  }
  starts.push_back(b.fine_now());

  // First pulse of each phase after each start against the command
  unsigned checked = 0, bad = 0;
  int64_t worst = 0;
  for (unsigned i = 0; i < d.nph; ++i) {
    const auto& high = d.legs[2 * i];
    std::vector<std::pair<int64_t, int64_t>> per;  // phase valley and T
    for (const ValleyRecord& r : d.model->valleys()) {
      if (r.offset.size() > i) per.push_back({r.z_int + r.offset[i], static_cast<int64_t>(r.period >> 24)});
    }
    for (size_t x = 0; x + 1 < starts.size(); ++x) {
      int64_t on = -1, off = -1;
      for (const GateEdge& g : high) {
        if (g.epoch != d.epoch() || g.fine_t < starts[x] || g.fine_t >= starts[x + 1]) continue;
        if (g.level && on < 0) on = g.fine_t;
        else if (!g.level && on >= 0) {
          off = g.fine_t;
          break;
        }
      }
      if (on < 0 || off < 0) continue;

      // The period that holds the rise
      const int64_t rise = on - one;
      size_t k = 0;
      while (k + 1 < per.size() && per[k + 1].first <= rise) ++k;
      if (k + 1 >= per.size()) continue;
      const int64_t want_w = (int64_t{duty_of[x][i]} * per[k].second + 32768) >> 16;
      const int64_t off_time = per[k + 1].first - per[k].first - want_w;
      if (want_w < one + minp || off_time < one + minp) continue;
      const int64_t err = (off - rise) - want_w;
      worst = std::max<int64_t>(worst, std::llabs(err));
      ++checked;
      if (std::llabs(err) > 1) {
        ++bad;
        report.fail("phase %u start %zu: first pulse %lld fine steps wide, commanded %lld (period from fine %lld)", i, x,
                    static_cast<long long>(off - rise), static_cast<long long>(want_w),
                    static_cast<long long>(per[k].first));
      }
    }
  }
  report.figure("start_first_pulses_checked", checked, "pulses");
  report.figure("start_first_pulse_worst_error", static_cast<double>(worst), "fine steps");
  CHECK(checked >= d.nph * 4, "only %u first pulses checked", checked);
  CHECK(bad == 0, "%u first pulses differ from the command", bad);
  unsigned compared = 0;
  const unsigned edges = b.check_pulses(starts.front(), b.fine_now() - (600 << d.fine_w), &compared);
  report.figure("start_edges_compared", compared, "edges");
  CHECK(edges == 0, "%u gate edges differ from the model", edges);
  CHECK(b.check_overlap(d.fine_to_fs(starts.front()), env.now_fs()) == 0, "complementary legs overlap");
}

// =============================================================================
// Negative phase step with a catch-up, and no step while gates run
// =============================================================================

// The master's carrier moves back by 1.5 T during LOS, so the step that takes
// the returning frame leaves the next valley in the past and the time base
// catches up. Steps come only in ACQUIRE and LOS, where the gates are forced
// off (Violet-PWM Interface Specification, sections 6.3 and 7.3).
void catchup_step(Env& env) {
  Scenario s;
  s.holdover_limit = 4;
  Bench b(env, s);
  bool stop = false;
  b.create();
  b.master->n_active = b.dut->nph;
  b.start();
  b.hook([&](unsigned, FramePlan& p) {
    if (stop) p.send = false;
  });
  env.write(*b.dut, reg::kPhaseCfg, static_cast<uint32_t>(env.rng() & 0xFF) << 8);
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  if (report.errors) return;
  b.run_frames(2);
  Dut& d = *b.dut;

  // Cycles in which some leg is not forced off
  std::vector<std::pair<int64_t, bool>> running;
  d.per_cycle.push_back([&](Dut& x) {
    bool any = false;
    for (unsigned i = 0; i < x.nph; ++i) any = any || !forced_off(x, i);
    if (running.empty() || running.back().second != any) running.push_back({x.coarse() + 1, any});
  });
  auto running_at = [&](int64_t c) {
    bool r = false;
    for (const auto& e : running) {
      if (e.first <= c) r = e.second;
    }
    return r;
  };

  unsigned skipped = 0, rounds = 0;
  int64_t first_step_check = d.coarse();
  while (skipped == 0 && rounds < 4) {
    ++rounds;
    stop = true;
    env.run_until([&] { return d.model->state() == kLos; }, static_cast<int64_t>(10 * s.m * b.period_fs()));
    b.master->phase_fs -= 1.5 * b.period_fs();
    const size_t valleys_before = d.model->valleys().size();
    stop = false;
    const double relock = b.wait_lock(600);
    CHECK(relock > 0, "no lock after the step in round %u", rounds);
    if (relock <= 0) break;
    for (size_t v = valleys_before; v < d.model->valleys().size(); ++v) skipped += d.model->valleys()[v].skipped ? 1 : 0;
    b.run_frames(2);
  }
  d.per_cycle.clear();
  report.figure("catchup_rounds", rounds, "LOS and re-steps");
  report.figure("catchup_periods_dropped", skipped, "periods");
  CHECK(skipped > 0, "no step left the next valley in the past");

  // Every step of the run, of any kind, falls in a cycle with every gate forced off
  unsigned steps = 0, bad_steps = 0;
  for (const std::string& n : d.model->notes()) {
    long long c = 0;
    const size_t at = n.find("step at cycle ");
    if (at == std::string::npos || std::sscanf(n.c_str() + at, "step at cycle %lld", &c) != 1 ||
        c < first_step_check) {
      continue;
    }
    ++steps;
    if (running_at(c) || running_at(c + kServoMax)) {
      ++bad_steps;
      report.fail("step at cycle %lld while a gate runs", c);
    }
  }
  report.figure("catchup_steps_checked", steps, "steps");
  CHECK(steps > 0, "no step after the first lock");
  CHECK(bad_steps == 0, "%u steps while gates run", bad_steps);

  // Edges after the last lock against the model, and no interlock
  unsigned compared = 0;
  const unsigned bad = b.check_pulses((d.model->lock_cycle() + 2 * 480) << d.fine_w, b.fine_now() - (600 << d.fine_w),
                                      &compared);
  CHECK(compared > 0, "no gate edges after the last lock");
  CHECK(bad == 0, "%u gate edges differ from the model after the last lock", bad);
  CHECK(!(env.read(d, reg::kEvent) & (1u << kEvIlock)), "ILOCK raised");
  CHECK(b.check_overlap(0, env.now_fs()) == 0, "complementary legs overlap");
}

// =============================================================================
// FAULT clear against the phase's commit point
// =============================================================================

// The latch is cleared by a write whose access cycle a is swept from three
// cycles before to four cycles after the commit point of the phase's next
// valley. A commit point that ends in cycle a + 2 or later sees the latch
// clear (Violet-PWM Interface Specification, section 11), so the phase starts
// at that valley, and otherwise at the one after it.
void fault_clear_commit(Env& env) {
  Scenario s;
  Bench b(env, s);
  all_phases(b, false);
  Dut& d = *b.dut;
  const unsigned phase = d.nph > 1 ? 1 : 0;
  const int64_t period = static_cast<int64_t>(env.read(d, reg::kPeriodInt));

  // Cycles from the request to the access of an APB transfer
  int64_t latency = -1;
  {
    std::shared_ptr<ApbOp> op;
    int64_t issued = -1;
    d.per_cycle.push_back([&](Dut& x) {
      if (!op) {
        issued = x.coarse();
        op = x.apb(false, reg::kId);
      }
    });
    env.run_until([&] { return op && op->done; }, 10 * kUs);
    d.per_cycle.clear();
    latency = op->cycle - issued;
  }
  CHECK(latency >= 0 && latency < 8, "APB access %lld cycles after its request", static_cast<long long>(latency));

  unsigned trials = 0, bad = 0;
  unsigned seen[2] = {0, 0};
  unsigned near[4] = {0, 0, 0, 0};
  for (int trial = 0; trial < 16; ++trial) {
    const int64_t lead = 3 - trial % 8;

    // Latch set by a short fault pulse
    const int64_t t = env.now_fs();
    d.fault(t + 100 * kNs, phase, true);
    d.fault(t + 400 * kNs, phase, false);
    env.run_fs(kUs);
    CHECK((env.read(d, reg::kFault) >> phase) & 1u, "trial %d: fault latch not set", trial);

    // Next valley from the last one committed
    const size_t known = d.model->phase_valleys(phase).size();
    env.run_until([&] { return d.model->phase_valleys(phase).size() > known; }, 4 * kUs);
    const int64_t last = d.model->phase_valleys(phase).back();
    const int64_t commit_pred = ((last + period) >> d.fine_w) - kCommitLead;

    // Clear written so that its access falls lead cycles before that commit point
    std::shared_ptr<ApbOp> op;
    d.per_cycle.push_back([&](Dut& x) {
      if (!op && x.coarse() + latency >= commit_pred - lead) op = x.apb(true, reg::kFault, 1u << phase);
    });
    env.run_until([&] { return op && op->done; }, 4 * kUs);
    d.per_cycle.clear();
    env.run_cycles(d, 3 * period >> d.fine_w);

    // First valley whose commit point ends at or after the access
    const int64_t access = op->cycle;
    const std::vector<int64_t> valleys = d.model->phase_valleys(phase);
    size_t k = 0;
    while (k < valleys.size() && (valleys[k] >> d.fine_w) - kCommitLead < access) ++k;
    if (k + 2 >= valleys.size()) {
      report.fail("trial %d: no valley after the clear in cycle %lld", trial, static_cast<long long>(access));
      continue;
    }
    const int64_t commit_end = (valleys[k] >> d.fine_w) - kCommitLead;
    const bool at_first = commit_end >= access + 2;
    const size_t want = at_first ? k : k + 1;

    // Valley of the period that holds the first turn-on after the access
    int64_t first_on = -1;
    for (unsigned side = 0; side < 2; ++side) {
      for (const GateEdge& g : d.legs[2 * phase + side]) {
        if (g.level && (g.fine_t >> d.fine_w) > access && (first_on < 0 || g.fine_t < first_on)) first_on = g.fine_t;
      }
    }
    size_t got = 0;
    while (got + 1 < valleys.size() && valleys[got + 1] <= first_on) ++got;
    ++trials;
    ++seen[at_first ? 1 : 0];
    if (commit_end - access < 4) ++near[commit_end - access];
    if (first_on < 0 || got != want) {
      ++bad;
      report.fail("trial %d: clear in cycle %lld, commit point of the next valley ends in cycle %lld: the phase "
                  "starts at valley %+lld, expected %+lld",
                  trial, static_cast<long long>(access), static_cast<long long>(commit_end),
                  static_cast<long long>(got) - static_cast<long long>(k),
                  static_cast<long long>(want) - static_cast<long long>(k));
    }
  }
  report.figure("fault_clear_trials", trials, "clears");
  report.figure("fault_clear_start_same", seen[1], "clears two or more cycles before the commit point");
  report.figure("fault_clear_start_next", seen[0], "clears later");
  for (unsigned n = 0; n < 4; ++n) {
    report.figure(("fault_clear_at_commit_minus_" + std::to_string(n)).c_str(), near[n], "clears");
  }
  CHECK(near[1] >= 1 && near[2] >= 1, "no clear one (%u) or two (%u) cycles before a commit point", near[1], near[2]);
  CHECK(bad == 0, "%u of %u restarts at the wrong valley", bad, trials);
  CHECK(!(env.read(d, reg::kEvent) & (1u << kEvIlock)), "ILOCK raised");
  CHECK(b.check_overlap(0, env.now_fs()) == 0, "complementary legs overlap");
}

// =============================================================================
// Pending command across OFF
// =============================================================================

// The master commands N 2 -> 4 three frames ahead. Once the command is armed,
// CTRL.EN is cleared before its boundary: the command is dropped without an
// event, nothing applies in OFF, and after the next enable N follows the
// frames (Violet-PWM Interface Specification, section 8.2).
void cmd_off_drop(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  b.master->n_active = 2;
  b.start();
  bool arm = false;
  unsigned first = ~0u, seq_s = 0;
  b.hook([&](unsigned j, FramePlan& p) {
    if (arm && first == ~0u) {
      first = j;
      seq_s = (p.frame.seq + 3) & 0xFF;
    }
    if (first == ~0u) return;
    if (j < first + 3) {
      p.frame.cmd_valid = true;
      p.frame.cmd_n_new = 4;
      p.frame.cmd_apply_seq = seq_s;
    } else {
      p.frame.n_active = 4;
    }
  });
  b.enable();
  Dut& d = *b.dut;
  CHECK(b.wait_lock(300) > 0, "no lock");
  env.run_cycles(d, 2 * 480);

  // Armed while locked
  arm = true;
  const int64_t frame_fs = static_cast<int64_t>(s.m * b.period_fs());
  const bool pending = env.run_until([&] { return (env.read(d, reg::kCmdStatus) & 1u) != 0; }, 3 * frame_fs);
  const uint32_t cmd = env.read(d, reg::kCmdStatus);
  CHECK(pending, "command never pending");
  CHECK(((cmd >> 8) & 0x3F) == 4 && ((cmd >> 16) & 0xFF) == seq_s, "CMD_STATUS 0x%08x, expected N 4 at %u", cmd,
        seq_s);

  // OFF before its boundary
  env.write(d, reg::kEvent, 0x3FFFF);
  env.write(d, reg::kCtrl, 0);
  int64_t off_cycle = -1;
  for (unsigned n = 0; n < 16 && off_cycle < 0; ++n) {
    auto read = d.apb(false, reg::kStatus);
    env.run_until([&] { return read->done; }, kUs);
    if ((read->rdata & 7) == kOff) off_cycle = read->cycle;
  }
  CHECK(off_cycle >= 0, "STATE never reads OFF");
  auto op = d.apb(false, reg::kCmdStatus);
  env.run_until([&] { return op->done; }, kUs);
  report.figure("cmd_off_read_after_off", static_cast<double>(op->cycle - off_cycle), "cycles");
  CHECK((op->rdata & 1u) == 0, "CMD_STATUS 0x%08x %lld cycles after STATE reads OFF, expected not pending",
        op->rdata, static_cast<long long>(op->cycle - off_cycle));

  // Nothing applies in OFF, across the commanded boundary
  env.run_fs(5 * frame_fs);
  const uint32_t st_off = b.status();
  const uint32_t ev_off = env.read(d, reg::kEvent);
  const uint32_t cmd_bits = (1u << kEvCmdApply) | (1u << kEvCmdLate) | (1u << kEvCmdDrop);
  CHECK((ev_off & cmd_bits) == 0, "command events 0x%02x in OFF", (ev_off & cmd_bits) >> 4);
  CHECK(((st_off >> 8) & 0x3F) == 2, "STATUS.N %u in OFF, expected 2", (st_off >> 8) & 0x3F);
  CHECK((env.read(d, reg::kCmdStatus) & 1u) == 0, "a command is pending in OFF");

  // The frames after the next enable set N
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock after the enable");
  env.run_fs(2 * frame_fs);
  const uint32_t st = b.status();
  const uint32_t ev = env.read(d, reg::kEvent);
  CHECK(((st >> 8) & 0x3F) == 4, "STATUS.N %u after the enable, expected 4", (st >> 8) & 0x3F);
  CHECK((env.read(d, reg::kCmdStatus) & 1u) == 0, "a command is pending after the enable");
  CHECK((ev & ((1u << kEvCmdLate) | (1u << kEvCmdDrop))) == 0, "command events 0x%02x after the enable",
        (ev & cmd_bits) >> 4);
}

Register r1("axis", axis);
Register r2("pulses", pulses);
Register r3("no_overlap", no_overlap);
Register r4("fault", fault);
Register r5("los", los);
Register r6("reset_mid", reset_mid);
Register r7("reset_leg_on", reset_leg_on);
Register r8("cal_idle_after_reset", cal_idle_after_reset);
Register r9("sawtooth_start", sawtooth_start);
Register r10("catchup_step", catchup_step);
Register r11("fault_clear_commit", fault_clear_commit);
Register r12("cmd_off_drop", cmd_off_drop);

}  // namespace

}  // namespace vp
