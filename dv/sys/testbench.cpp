// =============================================================================
// testbench.cpp : shared scenario setup and measurements for the tests
// =============================================================================
#include "testbench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace vp {

std::map<std::string, TestFn>& tests() {
  static std::map<std::string, TestFn> table;
  return table;
}

double rms(const std::vector<double>& v) {
  if (v.empty()) return 0;
  double s = 0;
  for (double x : v) s += x * x;
  return std::sqrt(s / static_cast<double>(v.size()));
}

double peak(const std::vector<double>& v) {
  double p = 0;
  for (double x : v) p = std::max(p, std::fabs(x));
  return p;
}

// =============================================================================
// Bring-up
// =============================================================================

void Bench::create(double t0_ns) {
  dut = &env.add_dut(sc.dut_ppm, t0_ns);
  master = &env.add_master(sc.master_ppm, sc.period_cycles, sc.m, 20000.0);
  master->n_active = sc.n_active;
  master->seq0 = static_cast<unsigned>(env.rng() & 0xFF);
  link = &env.connect(*master, *dut, sc.delay_ns, sc.jitter_ps);
}

void Bench::start() {
  env.reset(*dut, 6);
  program();
}

void Bench::program() {
  Env& e = env;
  Dut& d = *dut;
  if (sc.m != 16) e.write(d, reg::kFrame, sc.m & 0xFF);
  if (sc.holdover_limit != 32) e.write(d, reg::kHoldover, sc.holdover_limit);
  e.write(d, reg::kPhaseCfg, sc.sawtooth0 ? 0x100 : 0);
  for (unsigned i = 0; i < d.nph; ++i) d.beat(i, sc.duty);
  e.run_until([&] { return d.beats_waiting() == 0; }, 100 * kUs);
  e.write(d, reg::kEvent, 0x3FFFF);
}

void Bench::enable(bool gates) { env.enable(*dut, gates); }

double Bench::wait_lock(double limit_periods) {
  const int64_t start = env.now_fs();
  const int64_t limit = static_cast<int64_t>(limit_periods * period_fs());
  while (env.now_fs() - start < limit) {
    env.run_cycles(*dut, 200);
    if (std::getenv("VP_TRACE")) {
      const uint32_t st = status();
      std::printf("  poll cycle %lld dut %s stepped %u seq %u err %d cap_seq %u ev 0x%05x | model %s\n",
                  static_cast<long long>(dut->coarse()), state_name(st & 7), (st >> 4) & 1, (st >> 16) & 0xFF,
                  static_cast<int32_t>(env.read(*dut, reg::kPhaseErr)), env.read(*dut, reg::kCapSeq) & 0xFF,
                  env.read(*dut, reg::kEvent), state_name(dut->model->state()));
    }
    if (status() & 0x8) return static_cast<double>(env.now_fs() - start) / period_fs();
  }
  return -1;
}

void Bench::run_frames(unsigned frames, bool check, const std::function<void(unsigned)>& each) {
  Dut& d = *dut;
  for (unsigned f = 0; f < frames; ++f) {
    const size_t seen = d.model->windows().size();
    const int64_t limit = static_cast<int64_t>(4.0 * sc.m * period_fs()) + 200 * kUs;
    if (!env.run_until([&] { return d.model->windows().size() > seen || d.model->state() == kLos ||
                                    d.model->state() == kOff || !d.model->stepped(); },
                       limit)) {
      report.fail("%s: no window outcome in the model for frame %u (windows %zu, state %s)", d.name.c_str(), f,
                  d.model->windows().size(), state_name(d.model->state()));
      return;
    }
    if (d.model->windows().size() == seen) env.run_cycles(d, 2000);

    // Quiet point after the servo
    env.run_cycles(d, 160);
    if (std::getenv("VP_TRACE")) {
      const BlockModel& m = *d.model;
      const int32_t e = m.updates().empty() ? 0 : m.updates().back().e_full;
      const unsigned useq = m.updates().empty() ? 0 : m.updates().back().seq;
      const uint32_t st = env.read(d, reg::kStatus);
      const uint32_t cap = env.read(d, reg::kCapSeq);
      const uint32_t err = env.read(d, reg::kPhaseErr);
      std::printf("  trace cycle %lld model %s win %zu out %d upd %zu (seq %u e %d) | dut %s seq %u cap_seq %u err %d\n",
                  static_cast<long long>(d.coarse()), state_name(m.state()), m.windows().size(),
                  m.windows().empty() ? -1 : m.windows().back().outcome, m.updates().size(), useq, e,
                  state_name(st & 7), (st >> 16) & 0xFF, cap & 0xFF, static_cast<int32_t>(err));
    }
    if (check) {
      env.check_registers(d, "after window");
      const uint32_t ev = env.read(d, reg::kEvent);
      last_events = ev;
      if (ev) env.write(d, reg::kEvent, ev);
    }
    if (each) each(f);

    // Period word once the staged word has been committed
    if (check && sc.m >= 8) {
      env.run_cycles(d, static_cast<int64_t>(3.5 * sc.period_cycles));
      for (uint32_t a : {reg::kPeriodInt, reg::kPeriodFrac}) {
        uint32_t want = 0, mask = 0;
        d.model->expected_read(a, want, mask);
        const uint32_t got = env.read(d, a);
        if ((got ^ want) & mask) {
          report.fail("%s: %s reads 0x%08x, model 0x%08x, %u periods after the outcome", d.name.c_str(),
                      a == reg::kPeriodInt ? "PERIOD_INT" : "PERIOD_FRAC", got, want, 3);
        }
      }
    }
  }
}

void Bench::hook(const std::function<void(unsigned, FramePlan&)>& each) {
  link->hook = [this, each](unsigned j, FramePlan& p) {
    if (each) each(j, p);
    if (next_frame) {
      auto edit = next_frame;
      next_frame = nullptr;
      edit(p);
    }
  };
}

void Bench::place(FramePlan& p, unsigned frame, int64_t fine_t, double extra_fs) {
  const double target = dut->fine_to_fs(fine_t) + (extra_fs != 0 ? extra_fs : 0.5 * dut->fine_fs());
  p.offset_fs = target - (master->frame_zero_fs(frame) + link->delay_fs);
  p.jitter = false;
}

// =============================================================================
// Measurements
// =============================================================================

std::vector<std::pair<double, double>> Bench::zero_errors(int64_t from_fs, int64_t to_fs) const {
  std::vector<std::pair<double, double>> out;
  for (const GateEdge& g : dut->legs[1]) {
    if (g.level || g.t_fs < from_fs || g.t_fs > to_fs) continue;
    const double k = std::round((g.t_fs - master->zero_fs(0)) / period_fs());
    const double zero = master->zero_fs(static_cast<int64_t>(k));
    out.push_back({g.t_fs, g.t_fs - zero});
  }
  return out;
}

unsigned Bench::check_pulses(int64_t from_fine, int64_t to_fine, unsigned* compared) {
  Dut& d = *dut;
  const BlockModel& m = *d.model;
  unsigned bad = 0;
  unsigned n = 0;
  const int64_t tol = 1;
  for (unsigned l = 0; l < d.nleg; ++l) {
    const unsigned phase = l / 2;
    auto excluded = [&](int64_t t) {
      for (const auto& s : m.dont_care()[phase]) {
        if (t >= s.from && t < s.to) return true;
      }
      return false;
    };
    std::vector<GateEdge> meas;
    for (const GateEdge& g : d.legs[l]) {
      if (g.epoch == d.epoch() && g.fine_t >= from_fine && g.fine_t < to_fine) meas.push_back(g);
    }
    std::vector<LegEdge> want;
    for (const LegEdge& e : m.leg_edges()[l]) {
      if (e.t >= from_fine && e.t < to_fine) want.push_back(e);
    }

    // Every predicted edge is seen, and every seen edge was predicted
    std::vector<bool> used(meas.size(), false);
    for (const LegEdge& e : want) {
      if (excluded(e.t)) continue;
      bool found = false;
      for (size_t i = 0; i < meas.size(); ++i) {
        if (!used[i] && meas[i].level == e.level && std::llabs(meas[i].fine_t - e.t) <= tol) {
          used[i] = true;
          found = true;
          break;
        }
      }
      ++n;
      if (!found) {
        ++bad;
        report.fail("%s leg %u: edge to %d at fine %lld (cycle %lld) predicted, not seen", d.name.c_str(), l,
                    e.level, static_cast<long long>(e.t), static_cast<long long>(e.t >> d.fine_w));
      }
    }
    for (size_t i = 0; i < meas.size(); ++i) {
      if (used[i] || excluded(meas[i].fine_t)) continue;
      if (meas[i].fine_t < from_fine + 2 || meas[i].fine_t >= to_fine - 2) continue;
      bool near = false;
      for (const LegEdge& e : want) {
        if (e.level == meas[i].level && std::llabs(meas[i].fine_t - e.t) <= tol) near = true;
      }
      if (near) continue;
      ++bad;
      report.fail("%s leg %u: edge to %d at fine %lld (cycle %lld) seen, not predicted", d.name.c_str(), l,
                  meas[i].level, static_cast<long long>(meas[i].fine_t),
                  static_cast<long long>(meas[i].fine_t >> d.fine_w));
    }
  }
  if (compared) *compared = n;
  return bad;
}

unsigned Bench::check_overlap(int64_t from_fs, int64_t to_fs, double* min_dead_h, double* min_dead_l) {
  Dut& d = *dut;
  unsigned bad = 0;
  double dh = 1e30, dl = 1e30;
  for (unsigned i = 0; i < d.nph; ++i) {
    // Merge both legs in time order
    struct Ev {
      double t;
      unsigned leg;
      bool level;
    };
    std::vector<Ev> ev;
    for (unsigned s = 0; s < 2; ++s) {
      for (const GateEdge& g : d.legs[2 * i + s]) ev.push_back({g.t_fs, s, g.level});
    }
    std::sort(ev.begin(), ev.end(), [](const Ev& a, const Ev& b) { return a.t < b.t; });
    bool on[2] = {false, false};
    double off_at[2] = {-1e30, -1e30};
    for (const Ev& e : ev) {
      const bool in = e.t >= from_fs && e.t <= to_fs;
      if (e.level) {
        if (on[1 - e.leg] && in) {
          ++bad;
          report.fail("%s phase %u: leg %u turns on at %.0f fs while its complement is on", d.name.c_str(), i, e.leg,
                      e.t);
        }
        const double gap = e.t - off_at[1 - e.leg];
        if (in && gap < 1e12) {
          if (e.leg == 0) dh = std::min(dh, gap);
          if (e.leg == 1) dl = std::min(dl, gap);
        }
      } else {
        off_at[e.leg] = e.t;
      }
      on[e.leg] = e.level;
    }
  }
  if (min_dead_h) *min_dead_h = dh;
  if (min_dead_l) *min_dead_l = dl;
  return bad;
}

}  // namespace vp
