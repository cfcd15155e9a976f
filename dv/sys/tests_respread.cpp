// =============================================================================
// tests_respread.cpp : phase-count changes and re-spread across modules
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>

#include "testbench.h"

namespace vp {

namespace {

constexpr unsigned kTargetPeriods = 32;

// =============================================================================
// Master schedule of phase counts and commands
// =============================================================================

// N takes n_new at the boundary of master frame frame_s. The command is
// carried by the lead frames before it, and a frame carries the earliest one.
struct Change {
  unsigned frame_s = 0;
  unsigned n_new = 0;
  unsigned lead = 2;
};

struct Schedule {
  unsigned n0 = 1;
  std::vector<Change> changes;
  std::function<bool(unsigned module, unsigned frame)> lost;
  unsigned jump_from = ~0u;  // frames from here on carry their sequence plus jump
  unsigned jump = 0;
  unsigned period_from = ~0u;  // the master's period changes at this frame's boundary
  double frame_shift_fs = 0;   // leading edge moved per frame after the change

  unsigned n_at(unsigned frame) const {
    unsigned n = n0;
    for (const Change& c : changes) {
      if (frame >= c.frame_s) n = c.n_new;
    }
    return n;
  }

  void fill(unsigned module, unsigned frame, unsigned seq0, FramePlan& p) const {
    p.frame.n_active = n_at(frame);
    for (const Change& c : changes) {
      if (frame < c.frame_s && frame + c.lead >= c.frame_s) {
        p.frame.cmd_valid = true;
        p.frame.cmd_n_new = c.n_new;
        p.frame.cmd_apply_seq = (seq0 + c.frame_s + (frame >= jump_from ? jump : 0)) & 0xFF;
        break;
      }
    }
    if (frame >= jump_from) p.frame.seq = (p.frame.seq + jump) & 0xFF;
    if (lost && lost(module, frame)) p.send = false;
  }
};

// =============================================================================
// Modules on one master, each with its own link
// =============================================================================

struct Fleet {
  Env& env;
  Scenario sc;
  Schedule plan;
  std::vector<std::unique_ptr<Bench>> mods;
  std::vector<unsigned> bases;
  uint32_t modes = 0;  // PHASE_CFG.MODE of every module

  Fleet(Env& e, const Scenario& s) : env(e), sc(s) {}

  Master& master() { return *mods[0]->master; }
  Dut& dut(size_t i) { return *mods[i]->dut; }

  // Module bases from the build's phase count, known once the first module exists
  void build(const std::function<std::vector<unsigned>(unsigned)>& layout) {
    static const double ppm[4] = {60, -70, 90, -30};
    static const double t0[4] = {3.1, 1.3, 0.7, 2.2};
    static const double delay[4] = {13.7, 21.9, 17.3, 30.1};
    mods.push_back(std::make_unique<Bench>(env, sc));
    mods[0]->create(t0[0]);
    bases = layout(mods[0]->dut->nph);
    for (size_t i = 1; i < bases.size(); ++i) {
      Scenario si = sc;
      si.dut_ppm = ppm[i % 4];
      si.delay_ns = delay[i % 4];
      mods.push_back(std::make_unique<Bench>(env, si));
      Bench& b = *mods.back();
      b.dut = &env.add_dut(si.dut_ppm, t0[i % 4]);
      b.master = mods[0]->master;
      b.link = &env.connect(*b.master, *b.dut, si.delay_ns, si.jitter_ps);
    }
    master().n_active = plan.n0;
    for (size_t i = 0; i < mods.size(); ++i) {
      Bench& b = *mods[i];
      env.reset(*b.dut, 6);
      b.program();
      env.write(*b.dut, reg::kPhaseCfg, bases[i] | (modes << 8));
      const unsigned module = static_cast<unsigned>(i);
      b.link->hook = [this, module](unsigned j, FramePlan& p) {
        plan.fill(module, j, master().seq0, p);
        if (j >= plan.period_from) p.offset_fs += (j - plan.period_from) * plan.frame_shift_fs;
      };
    }
  }

  // Enables every module and waits until all are locked
  bool lock(double limit_periods) {
    for (auto& b : mods) b->enable();
    const int64_t start = env.now_fs();
    while (env.now_fs() - start < static_cast<int64_t>(limit_periods * master().period_fs())) {
      env.run_cycles(dut(0), 480);
      bool all = true;
      for (auto& b : mods) all = all && (b->status() & 8);
      if (all) return true;
    }
    return false;
  }

  // Next master frame that no link has generated yet
  unsigned next_frame() const {
    unsigned j = 0;
    for (const auto& b : mods) j = std::max(j, b->link->next_frame);
    return j;
  }

  // Frame by frame with the model compared after every window outcome
  void run_frames(unsigned frames) {
    for (unsigned f = 0; f < frames; ++f) {
      mods[0]->run_frames(1, false);
      for (auto& b : mods) {
        env.check_registers(*b->dut, "after window");
        const uint32_t ev = env.read(*b->dut, reg::kEvent);
        uint32_t want = 0, mask = 0;
        b->dut->model->expected_read(reg::kEvent, want, mask);
        const uint32_t cmd_bits = (1u << kEvCmdApply) | (1u << kEvCmdLate) | (1u << kEvCmdDrop);
        CHECK(((ev ^ want) & cmd_bits) == 0, "%s: command events 0x%02x, model 0x%02x", b->dut->name.c_str(),
              (ev & cmd_bits) >> 4, (want & cmd_bits) >> 4);
        events |= ev & cmd_bits;
        if (ev) env.write(*b->dut, reg::kEvent, ev);
      }
    }
  }
  uint32_t events = 0;
};

// =============================================================================
// Measurements on the model's periods and the recorded edges
// =============================================================================

struct PhasePeriod {
  int64_t v = 0;  // valley, fine time
  int64_t t_ref = 0;
  bool active = false;
};

std::vector<PhasePeriod> phase_periods(const BlockModel& m, unsigned i) {
  std::vector<PhasePeriod> out;
  for (const ValleyRecord& r : m.valleys()) {
    if (r.offset.size() <= i) continue;
    out.push_back({r.z_int + r.offset[i], static_cast<int64_t>(r.period >> 24), ((r.active >> i) & 1u) != 0});
  }
  return out;
}

struct PulseFigures {
  unsigned pulses = 0;
  unsigned bad = 0;
  int64_t worst = 0;       // fine steps from the commanded width
  int64_t min_high = INT64_MAX;  // shortest on-time of a high side
  int64_t min_low = INT64_MAX;
};

// Every active period carries one pulse of its commanded width, within one fine
// step, at the reset dead times
void check_widths(const Dut& d, unsigned duty, int64_t from, int64_t to, PulseFigures& fig) {
  const BlockModel& m = *d.model;
  const int64_t one = int64_t{1} << d.fine_w;
  const int64_t dt_h = 16 * one;
  const int64_t minp = 4 * one;
  for (unsigned i = 0; i < d.nph; ++i) {
    const std::vector<PhasePeriod> per = phase_periods(m, i);
    const auto& high = d.legs[2 * i];
    const auto& low = d.legs[2 * i + 1];

    // Switch command from the high side: it rises DT_H before the turn-on and falls at the turn-off
    std::vector<std::pair<int64_t, int64_t>> pulses;
    for (size_t a = 0; a + 1 < high.size(); ++a) {
      if (!high[a].level || high[a].epoch != d.epoch()) continue;
      if (high[a + 1].level || high[a + 1].epoch != d.epoch()) continue;
      pulses.push_back({high[a].fine_t - dt_h, high[a + 1].fine_t});
    }

    // On-times of both legs
    for (const auto* leg : {&high, &low}) {
      int64_t on = -1;
      for (const GateEdge& g : *leg) {
        if (g.epoch != d.epoch()) continue;
        if (g.level) on = g.fine_t;
        else if (on >= 0 && g.fine_t >= from && g.fine_t < to) {
          int64_t& worst = leg == &high ? fig.min_high : fig.min_low;
          worst = std::min(worst, g.fine_t - on);
          on = -1;
        }
      }
    }

    for (size_t k = 0; k + 1 < per.size(); ++k) {
      const PhasePeriod& p = per[k];
      if (p.v < from || per[k + 1].v > to) continue;
      unsigned found = 0;
      for (const auto& s : pulses) {
        if (s.first < p.v || s.first >= per[k + 1].v) continue;
        ++found;
        if (!p.active) {
          ++fig.bad;
          report.fail("%s phase %u: pulse at fine %lld in a period in which the phase is not active", d.name.c_str(),
                      i, static_cast<long long>(s.first));
          continue;
        }
        const int64_t want = (int64_t{duty} * p.t_ref + 32768) >> 16;
        const int64_t err = (s.second - s.first) - want;
        fig.worst = std::max<int64_t>(fig.worst, std::llabs(err));
        ++fig.pulses;
        if (std::llabs(err) > 1) {
          ++fig.bad;
          report.fail("%s phase %u: pulse at fine %lld is %lld fine steps wide, commanded %lld", d.name.c_str(), i,
                      static_cast<long long>(s.first), static_cast<long long>(s.second - s.first),
                      static_cast<long long>(want));
        }
      }
      if (p.active && found != 1) {
        ++fig.bad;
        report.fail("%s phase %u: %u pulses in the active period from fine %lld", d.name.c_str(), i, found,
                    static_cast<long long>(p.v));
      }
    }
  }
  if (fig.min_high < minp || fig.min_low < minp) {
    ++fig.bad;
    report.fail("%s: an on-time below the minimum pulse (high %lld, low %lld fine steps)", d.name.c_str(),
                static_cast<long long>(fig.min_high), static_cast<long long>(fig.min_low));
  }
}


// =============================================================================
// Offsets of the reference periods around a change
// =============================================================================

// Active carriers of one reference period over all modules, by global index
struct GlobalPeriod {
  std::map<unsigned, int64_t> off;
  std::map<unsigned, int64_t> t_ref;  // int(P) of the carrier's own module
  unsigned modules = 0;
};

// Periods keyed relative to the boundary of master frame frame_s
std::vector<std::pair<int64_t, GlobalPeriod>> global_periods(Fleet& fl, unsigned seq_s) {
  std::map<int64_t, GlobalPeriod> periods;
  const int64_t m = fl.sc.m;
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
    const Dut& d = fl.dut(mi);
    const BlockModel& model = *d.model;
    const int64_t from = (model.lock_cycle() + 4 * 480) << d.fine_w;
    int64_t pidx = -1;
    for (const ValleyRecord& r : model.valleys()) {
      if (r.boundary) pidx = 0;
      else if (pidx >= 0) ++pidx;
      if (pidx < 0 || r.offset.empty() || model.lock_cycle() < 0 || r.z_int < from) continue;
      int64_t frame = (static_cast<int64_t>(r.seq) - seq_s) & 0xFF;
      if (frame >= 128) frame -= 256;
      GlobalPeriod& gp = periods[frame * m + pidx];
      ++gp.modules;
      for (unsigned i = 0; i < r.offset.size(); ++i) {
        gp.t_ref[fl.bases[mi] + i] = static_cast<int64_t>(r.period >> 24);
        if ((r.active >> i) & 1u) gp.off[fl.bases[mi] + i] = r.offset[i];
      }
    }
  }
  std::vector<std::pair<int64_t, GlobalPeriod>> out;
  for (auto& e : periods) {
    if (e.second.modules == fl.mods.size()) out.push_back(e);
  }
  return out;
}

// Within half a fine step of g T / N
bool at_target(unsigned g, int64_t off, int64_t t, unsigned n) {
  return std::llabs(2 * static_cast<int64_t>(n) * off - 2 * int64_t{g} * t) <= static_cast<int64_t>(n);
}

int64_t spread_delay(unsigned n_old, unsigned n_new) {
  auto recip = [](int64_t n) { return ((int64_t{1} << 31) + n) / (2 * n); };
  const int64_t low = std::min(n_old, n_new);
  return ((64 * (low - 1) * std::llabs(recip(n_new) - recip(n_old))) >> 30) + 2;
}

struct SpreadFigures {
  int64_t done = -1;                 // periods from the change to the first with every carrier at its target
  int64_t min_gap = INT64_MAX;       // closest two active carriers, fine steps
  int64_t first_start = -1;          // first period of an added carrier
  unsigned bad = 0;
};

// Slew, order, starts and completion; n_of gives N in force in a period
void check_spread(const std::vector<std::pair<int64_t, GlobalPeriod>>& per,
                  const std::function<unsigned(int64_t)>& n_of, const std::function<int64_t(int64_t)>& start_of,
                  const std::vector<unsigned>& carriers, SpreadFigures& fig) {
  int64_t last_off_target = -1;
  for (size_t x = 1; x < per.size(); ++x) {
    const int64_t key = per[x].first;
    const GlobalPeriod& gp = per[x].second;
    const GlobalPeriod& prev = per[x - 1].second;
    if (per[x - 1].first != key - 1) continue;
    const unsigned n = n_of(key);

    // Order and gaps
    int64_t last = -1;
    unsigned last_g = 0;
    for (const auto& c : gp.off) {
      if (last >= 0) {
        fig.min_gap = std::min(fig.min_gap, c.second - last);
        if (c.second <= last) {
          ++fig.bad;
          report.fail("period %lld from the change: carriers %u and %u collide or cross (%lld, %lld)",
                      static_cast<long long>(key), last_g, c.first, static_cast<long long>(last),
                      static_cast<long long>(c.second));
        }
      }
      last = c.second;
      last_g = c.first;
    }

    // Active set: every g below N once started
    bool complete = true;
    for (unsigned g : carriers) {
      const bool present = gp.off.count(g) != 0;
      const bool want = g < n && key >= start_of(g);
      if (g < n && !present) complete = false;
      if (present != want) {
        ++fig.bad;
        report.fail("period %lld from the change: carrier %u %s, expected %s (N %u)", static_cast<long long>(key), g,
                    present ? "active" : "inactive", want ? "active" : "inactive", n);
      }
      if (present && !prev.off.count(g) && key >= 0 && fig.first_start < 0) fig.first_start = key;
    }

    // Steps of exactly T >> 6 toward the target of the previous period's T
    for (const auto& c : gp.off) {
      const int64_t t = prev.t_ref.at(c.first);
      if (!at_target(c.first, c.second, t, n)) complete = false;
      auto it = prev.off.find(c.first);
      if (it == prev.off.end()) {
        if (!at_target(c.first, c.second, t, n)) {
          ++fig.bad;
          report.fail("period %lld from the change: carrier %u starts at %lld, target %.1f", static_cast<long long>(key),
                      c.first, static_cast<long long>(c.second), static_cast<double>(c.first) * t / n);
        }
        continue;
      }
      const int64_t step = std::llabs(c.second - it->second);
      if (!at_target(c.first, c.second, t, n) && step != (t >> 6)) {
        ++fig.bad;
        report.fail("period %lld from the change: carrier %u steps %lld fine steps, T >> 6 is %lld",
                    static_cast<long long>(key), c.first, static_cast<long long>(step), static_cast<long long>(t >> 6));
      }
      if (step > (t >> 6)) {
        ++fig.bad;
        report.fail("period %lld from the change: carrier %u steps %lld fine steps, more than T >> 6 = %lld",
                    static_cast<long long>(key), c.first, static_cast<long long>(step), static_cast<long long>(t >> 6));
      }
    }
    if (!complete && key >= 0) last_off_target = key;
  }

  // The period that lands the last carrier or starts the last one counts
  fig.done = last_off_target + 2;
}

// First period of the boundary with sequence seq at which the model changes N
bool change_period(const Dut& d, unsigned seq, int64_t& k_a) {
  for (const RespreadRecord& r : d.model->respreads()) {
    for (const ValleyRecord& v : d.model->valleys()) {
      if (v.index == r.k_a && v.boundary && v.seq == seq) {
        k_a = r.k_a;
        return true;
      }
    }
  }
  return false;
}

// =============================================================================
// One or two phase-count changes and the re-spread that follows
// =============================================================================

struct SpreadCase {
  unsigned n0 = 8;
  std::vector<unsigned> steps;  // N after each change, one frame apart
  std::function<std::vector<unsigned>(unsigned)> layout;
  bool sawtooth = false;
  int period_delta = 0;  // master period change in cycles, one frame after the first change
};

void respread(Env& env, const SpreadCase& c, const char* tag) {
  Scenario s;
  Fleet fl(env, s);
  fl.plan.n0 = c.n0;
  fl.modes = c.sawtooth ? 0xFF : 0;
  fl.build(c.layout);
  CHECK(fl.lock(400), "modules do not lock");
  if (report.errors) return;
  fl.run_frames(2);

  // Changes one frame apart, each command in the two frames before its boundary
  const unsigned first = fl.next_frame() + 3;
  for (size_t x = 0; x < c.steps.size(); ++x) {
    fl.plan.changes.push_back({first + static_cast<unsigned>(x), c.steps[x], 2});
  }
  const unsigned seq_s = (fl.master().seq0 + first) & 0xFF;
  std::vector<int64_t> from_fine;
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) from_fine.push_back(fl.mods[mi]->fine_now());

  // Master period change in the middle of the re-spread. Software writes the
  // new nominal period after the frame before it, so the next update takes it.
  if (c.period_delta) {
    fl.plan.period_from = first + 1;
    fl.plan.frame_shift_fs = s.m * c.period_delta * fl.master().cycle_fs();
    while (fl.next_frame() < first + 1) fl.run_frames(1);
    for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
      Dut& d = fl.dut(mi);
      env.write(d, reg::kPNomInt, static_cast<uint32_t>((480 + c.period_delta) << d.fine_w));
    }
  }
  fl.run_frames(8);
  if (c.period_delta) {
    const auto& log = fl.dut(0).model->valleys();
    int64_t t_first = -1;
    for (const ValleyRecord& r : log) {
      if (r.z_int >= from_fine[0] && t_first < 0) t_first = static_cast<int64_t>(r.period >> 24);
    }
    const int64_t t_last = static_cast<int64_t>(log.back().period >> 24);
    char text[80];
    std::snprintf(text, sizeof(text), "%s_period_before", tag);
    report.figure(text, static_cast<double>(t_first), "fine steps");
    std::snprintf(text, sizeof(text), "%s_period_after", tag);
    report.figure(text, static_cast<double>(t_last), "fine steps");
    const int64_t want = int64_t{c.period_delta} << fl.dut(0).fine_w;
    CHECK(std::llabs(t_last - t_first - want) < want / 4, "period moved by %lld fine steps, the master by %lld",
          static_cast<long long>(t_last - t_first), static_cast<long long>(want));
  }

  // Each module applies the change at the commanded sequence
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
    int64_t k_a = -1;
    CHECK(change_period(fl.dut(mi), seq_s, k_a), "%s: no phase-count change at sequence %u in the model",
          fl.dut(mi).name.c_str(), seq_s);
  }
  CHECK(fl.events & (1u << kEvCmdApply), "CMD_APPLY never raised");
  CHECK(!(fl.events & (1u << kEvCmdLate)), "CMD_LATE raised for commands that arrived in time");

  // Expected N and start period of each global index
  const int64_t m = s.m;
  std::vector<unsigned> ns = {c.n0};
  for (unsigned n : c.steps) ns.push_back(n);
  auto n_of = [&](int64_t key) -> unsigned {
    if (key < 0) return ns[0];
    const size_t x = std::min<size_t>(static_cast<size_t>(key / m) + 1, ns.size() - 1);
    return ns[x];
  };
  std::vector<int64_t> start(64, INT64_MIN);
  {
    int64_t pending_start = -1;
    unsigned waiting_low = 64;
    for (size_t x = 1; x < ns.size(); ++x) {
      const int64_t k_a = static_cast<int64_t>(x - 1) * m;
      const int64_t rest = pending_start > k_a ? pending_start - k_a : 0;
      const int64_t when = k_a + spread_delay(ns[x - 1], ns[x]) + rest;
      const unsigned low = rest > 0 ? std::min(waiting_low, ns[x - 1]) : ns[x - 1];
      for (unsigned g = low; g < ns[x]; ++g) start[g] = when;
      if (low < ns[x]) {
        pending_start = when;
        waiting_low = low;
      }
    }
  }
  std::vector<unsigned> carriers;
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
    for (unsigned i = 0; i < fl.dut(mi).nph; ++i) carriers.push_back(fl.bases[mi] + i);
  }

  SpreadFigures fig;
  check_spread(global_periods(fl, seq_s), n_of, [&](int64_t g) { return start[static_cast<size_t>(g)]; }, carriers, fig);
  char name[80];
  std::snprintf(name, sizeof(name), "%s_complete_periods", tag);
  report.figure(name, static_cast<double>(fig.done), "periods");
  if (fig.first_start >= 0) {
    std::snprintf(name, sizeof(name), "%s_first_start", tag);
    report.figure(name, static_cast<double>(fig.first_start), "periods after the change");
  }
  std::snprintf(name, sizeof(name), "%s_min_carrier_gap", tag);
  report.figure(name, static_cast<double>(fig.min_gap), "fine steps");
  const int64_t last_change = static_cast<int64_t>(c.steps.size() - 1) * m;
  if (last_change > 0) {
    std::snprintf(name, sizeof(name), "%s_complete_after_last", tag);
    report.figure(name, static_cast<double>(fig.done - last_change), "periods");
  }
  CHECK(fig.done - last_change >= 0 && fig.done - last_change <= static_cast<int64_t>(kTargetPeriods),
        "re-spread takes %lld periods after the last change", static_cast<long long>(fig.done - last_change));

  // Every edge against the model, widths against the command, complementary legs
  PulseFigures pf;
  unsigned compared_all = 0, bad_edges = 0, overlaps = 0;
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
    Bench& b = *fl.mods[mi];
    unsigned compared = 0;
    const int64_t to = b.fine_now() - (600 << b.dut->fine_w);
    bad_edges += b.check_pulses(from_fine[mi], to, &compared);
    compared_all += compared;
    check_widths(*b.dut, s.duty, from_fine[mi], to, pf);
    overlaps += b.check_overlap(b.dut->fine_to_fs(from_fine[mi]), b.dut->fine_to_fs(to));
  }
  std::snprintf(name, sizeof(name), "%s_edges_compared", tag);
  report.figure(name, compared_all, "edges");
  std::snprintf(name, sizeof(name), "%s_pulses", tag);
  report.figure(name, pf.pulses, "pulses");
  std::snprintf(name, sizeof(name), "%s_worst_pulse_error", tag);
  report.figure(name, static_cast<double>(pf.worst), "fine steps");
  CHECK(bad_edges == 0, "%u gate edges differ from the model", bad_edges);
  CHECK(pf.bad == 0, "%u pulse width or count errors", pf.bad);
  CHECK(overlaps == 0, "%u overlaps of complementary legs", overlaps);
  CHECK(fig.bad == 0, "%u offset errors in the re-spread", fig.bad);
}

std::vector<unsigned> eight(unsigned nph);

// =============================================================================
// Phase-count commands lost in holdover
// =============================================================================

// Three changes on two modules (one at NPH = 8). The first command is armed
// and its later frames are lost, so it applies in holdover at its sequence.
// Every frame of the second is lost, so the active count of the first frame
// back applies at the next boundary with CMD_LATE. The third is armed, then
// frames are lost and the master's sequence jumps, so the jump drops it with
// CMD_DROP and the jump frame's own command applies at its sequence.
void cmd_holdover(Env& env) {
  Scenario s;
  Fleet fl(env, s);
  fl.plan.n0 = 8;
  unsigned lose_from = ~0u, lose_to = 0;
  fl.plan.lost = [&](unsigned, unsigned j) { return j >= lose_from && j <= lose_to; };
  fl.build([](unsigned nph) { return nph >= 8 ? std::vector<unsigned>{0} : eight(nph); });
  CHECK(fl.lock(400), "modules do not lock");
  if (report.errors) return;
  fl.run_frames(2);

  struct Case {
    const char* what;
    unsigned n_new, lead, lose_before, lose_after;
    int apply_after;  // frames after S at which N changes
    uint32_t events;
  };
  const Case cases[3] = {
      {"armed, then lost", 5, 3, 2, 1, 0, 1u << kEvCmdApply},
      {"never received", 7, 2, 2, 1, 3, (1u << kEvCmdApply) | (1u << kEvCmdLate)},
      {"dropped on a jump", 3, 4, 3, ~0u, 0, (1u << kEvCmdApply) | (1u << kEvCmdDrop)},
  };
  unsigned holdover_seen = 0;
  for (unsigned x = 0; x < 3; ++x) {
    const Case& c = cases[x];
    const unsigned frame_s = fl.next_frame() + c.lead + 2;
    fl.plan.changes.push_back({frame_s, c.n_new, c.lead});
    lose_from = frame_s - c.lose_before;
    lose_to = c.lose_after == ~0u ? frame_s - 2 : frame_s + c.lose_after;
    if (c.lose_after == ~0u) {
      fl.plan.jump_from = frame_s - 1;
      fl.plan.jump = 23;
    }
    const unsigned seq_s = (fl.master().seq0 + frame_s + (x == 2 ? fl.plan.jump : 0) + c.apply_after) & 0xFF;
    fl.events = 0;
    bool holdover = false;
    for (unsigned f = 0; f < c.lead + 8; ++f) {
      fl.run_frames(1);
      holdover = holdover || (fl.mods[0]->status() & 7) == kHoldover || fl.dut(0).model->state() == kHoldover;
    }
    holdover_seen += holdover ? 1 : 0;
    CHECK(holdover, "case %u (%s): the module never entered holdover", x + 1, c.what);
    const uint32_t cmd_bits = (1u << kEvCmdApply) | (1u << kEvCmdLate) | (1u << kEvCmdDrop);
    CHECK((fl.events & cmd_bits) == c.events, "case %u (%s): command events 0x%02x, expected 0x%02x", x + 1, c.what,
          (fl.events & cmd_bits) >> 4, c.events >> 4);
    for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
      int64_t k_a = -1;
      CHECK(change_period(fl.dut(mi), seq_s, k_a), "case %u (%s): %s does not change N at sequence %u", x + 1,
            c.what, fl.dut(mi).name.c_str(), seq_s);
      const uint32_t st = fl.mods[mi]->status();
      CHECK(((st >> 8) & 0x3F) == c.n_new, "case %u (%s): %s has N %u, expected %u", x + 1, c.what,
            fl.dut(mi).name.c_str(), (st >> 8) & 0x3F, c.n_new);
    }
  }
  report.figure("cmd_holdover_cases", holdover_seen, "cases in holdover");

  // Every edge of the run against the model, and the widths against the command
  PulseFigures pf;
  unsigned bad_edges = 0, compared_all = 0;
  for (size_t mi = 0; mi < fl.mods.size(); ++mi) {
    Bench& b = *fl.mods[mi];
    const int64_t from = (b.dut->model->lock_cycle() + 3 * 480) << b.dut->fine_w;
    const int64_t to = b.fine_now() - (600 << b.dut->fine_w);
    unsigned compared = 0;
    bad_edges += b.check_pulses(from, to, &compared);
    compared_all += compared;
    check_widths(*b.dut, s.duty, from, to, pf);
  }
  report.figure("cmd_holdover_edges_compared", compared_all, "edges");
  report.figure("cmd_holdover_worst_pulse_error", static_cast<double>(pf.worst), "fine steps");
  CHECK(bad_edges == 0, "%u gate edges differ from the model", bad_edges);
  CHECK(pf.bad == 0, "%u pulse width or count errors", pf.bad);
}

std::vector<unsigned> eight(unsigned nph) {
  std::vector<unsigned> b;
  for (unsigned g = 0; g < 8; g += nph) b.push_back(g);
  return b;
}

// 0 and the module holding 12..15 at NPH = 4; 0 and 8 at NPH = 8
std::vector<unsigned> sixteen(unsigned nph) {
  if (nph >= 8) return {0, 8};
  return {0, 16 - nph};
}

void respread_8_3(Env& env) { respread(env, {8, {3}, eight, true}, "respread_8_3"); }
void respread_3_8(Env& env) { respread(env, {3, {8}, eight, false}, "respread_3_8"); }
void respread_2_16_15(Env& env) { respread(env, {2, {16, 15}, sixteen, false}, "respread_2_16_15"); }
void respread_period(Env& env) { respread(env, {8, {3}, eight, false, 1}, "respread_period"); }

Register r1("respread_8_3", respread_8_3);
Register r2("respread_3_8", respread_3_8);
Register r3("respread_2_16_15", respread_2_16_15);
Register r4("cmd_holdover", cmd_holdover);
Register r5("respread_period", respread_period);

}  // namespace

}  // namespace vp
