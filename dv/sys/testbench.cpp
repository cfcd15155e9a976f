// =============================================================================
// testbench.cpp : shared scenario setup and measurements for the tests
// =============================================================================
#include "testbench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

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

void Bench::create_below(Bench& above, double hop_ns, double t0_ns) {
  dut = &env.add_dut(sc.dut_ppm, t0_ns);
  master = above.master;
  env.chain(*above.dut, *dut, hop_ns, sc.jitter_ps);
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

void Bench::run_to(double t_fs) {
  env.run_until([&] { return static_cast<double>(env.now_fs()) >= t_fs; }, static_cast<int64_t>(50 * period_fs()));
}

Line& attach_tx(Env& env, TxPort*& port_slot) {
  env.lines.push_back(std::make_unique<Line>());
  Line& line = *env.lines.back();
  env.ports.push_back(std::make_unique<TxPort>());
  TxPort& port = *env.ports.back();
  port.line = &line;
  port_slot = &port;
  return line;
}

namespace {

// Chips placed on a line with the record of their frame
size_t place_chips(Line& line, const std::vector<uint8_t>& chips, int64_t lead_fs, double cycle_fs,
                   const Frame& f, unsigned index_base) {
  const int id = static_cast<int>(line.frames.size());
  std::vector<Transition> add;
  bool level = false;
  for (size_t c = 0; c <= chips.size(); ++c) {
    const bool next = c < chips.size() ? chips[c] != 0 : false;
    if (next == level) continue;
    Transition tr;
    tr.t = lead_fs + std::llround(static_cast<double>(c) * kChipCycles * cycle_fs);
    tr.level = next;
    tr.frame = id;
    add.push_back(tr);
    level = next;
  }
  LinkFrame lf;
  lf.index = index_base + static_cast<unsigned>(id);
  lf.plan.frame = f;
  *lf.chips = chips;
  lf.lead_fs = add.front().t;
  lf.end_fs = add.back().t;
  line.frames.push_back(lf);
  for (const Transition& tr : add) {
    auto at = std::upper_bound(line.transitions.begin(), line.transitions.end(), tr.t,
                               [](int64_t t, const Transition& x) { return t < x.t; });
    line.transitions.insert(at, tr);
  }
  return static_cast<size_t>(id);
}

}  // namespace

size_t inject(Line& line, const Frame& f, int64_t lead_fs, double cycle_fs) {
  return place_chips(line, manchester(encode_bits(f)), lead_fs, cycle_fs, f, 0);
}

size_t inject_chips(Line& line, const std::vector<uint8_t>& chips, int64_t lead_fs, double cycle_fs) {
  Frame f;
  f.type = kReserved;
  return place_chips(line, chips, lead_fs, cycle_fs, f, 0x8000u);
}

AccessPlan::AccessPlan(Dut& d) {
  d.per_cycle.push_back([this](Dut& x) { poll(x); });
}

TimedAccess& AccessPlan::at(int64_t cycle, bool write, uint32_t addr, uint32_t data) {
  TimedAccess a;
  a.cycle = cycle;
  a.write = write;
  a.addr = addr;
  a.data = data;
  list_.push_back(a);
  return list_.back();
}

// An access queued now has its setup phase in the next cycle and its access
// phase in the one after
void AccessPlan::poll(Dut& x) {
  for (size_t i = next_; i < list_.size(); ++i) {
    TimedAccess& a = list_[i];
    if (!a.op && x.coarse() + 3 >= a.cycle) a.op = x.apb(a.write, a.addr, a.data);
    if (a.op && a.op->done && !a.predicted) {
      if (!a.write) x.model->expected_read(a.addr, a.want, a.mask);
      a.predicted = true;
    }
  }
  while (next_ < list_.size() && list_[next_].predicted) ++next_;
}

void program_period(Env& env, Dut& d, double period_cycles) {
  const uint32_t p_nom = static_cast<uint32_t>(period_cycles) << d.fine_w;
  int shift = 0;
  while (std::ldexp(1.0, 18 + shift + 1) / p_nom < 262143.0) ++shift;
  const uint32_t recip = static_cast<uint32_t>(std::lround(std::ldexp(1.0, 18 + shift) / p_nom));
  env.write(d, reg::kPNomFrac, 0);
  env.write(d, reg::kPNomInt, p_nom);
  env.write(d, reg::kRecip, (static_cast<uint32_t>(shift) << 24) | recip);
}

double Bench::wait_lock(double limit_periods) {
  const int64_t start = env.now_fs();
  const int64_t limit = static_cast<int64_t>(limit_periods * period_fs());
  while (env.now_fs() - start < limit) {
    env.run_cycles(*dut, 200);
    if (std::getenv("VP_TRACE")) {
      const uint32_t st = status();
      std::printf("  poll cycle %lld dut %s stepped %u seq %u err %d integ %d y %d cap_seq %u ev 0x%05x | model %s"
                  " integ %lld y %d\n",
                  static_cast<long long>(dut->coarse()), state_name(st & 7), (st >> 4) & 1, (st >> 16) & 0xFF,
                  static_cast<int32_t>(env.read(*dut, reg::kPhaseErr)), static_cast<int32_t>(env.read(*dut, reg::kInteg)),
                  static_cast<int32_t>(env.read(*dut, reg::kFreqEst) << 14) >> 14, env.read(*dut, reg::kCapSeq) & 0xFF,
                  env.read(*dut, reg::kEvent), state_name(dut->model->state()),
                  static_cast<long long>(dut->model->integ()), dut->model->freq_est());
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

namespace vp {

// =============================================================================
// Hop calibration and forwarding
// =============================================================================

// y of a module before and after the servo update nearest a cycle
std::vector<int32_t> y_near(const Dut& d, int64_t cycle) {
  const auto& log = d.model->y_log();
  const int64_t reach = kServoMax + 8;
  std::vector<int32_t> out;
  for (size_t i = 0; i < log.size(); ++i) {
    if (log[i].first > cycle + reach) break;
    const bool last_before = i + 1 == log.size() || log[i + 1].first > cycle - reach;
    if (log[i].first >= cycle - reach || last_before) out.push_back(log[i].second);
  }
  if (out.empty()) out.push_back(0);
  return out;
}

// Local fine steps to correction units of master time, rounded
int64_t to_units(int64_t local, int32_t y, unsigned fw) {
  return local * (int64_t{1} << (7 - fw)) - floor_shift(local * int64_t{y} + (int64_t{1} << (20 + fw)), 21 + fw);
}

namespace {

int64_t wrap_diff(int64_t a, int64_t b) {
  return static_cast<int32_t>(static_cast<uint32_t>(a) - static_cast<uint32_t>(b));
}

// y that a module would have with no error, from the two crystals
double true_y(const Dut& d, const Master& master) { return (master.cycle_fs() / d.cycle_fs() - 1.0) * 268435456.0; }

}  // namespace

HopCheck check_hop(Env& env, Dut& up, Dut& dn, double delay_fs, const Master& master, int64_t from_fs,
                   unsigned log2, uint32_t hop_before, bool verbose) {
  HopCheck h;
  const unsigned fw = up.fine_w;
  const int64_t half = int64_t{1} << (6 - fw);
  Line& down = *up.dn_tx_port->line;
  Line& back = *dn.up_tx_port->line;
  const uint32_t timeout = env.read(up, reg::kCalCtrl) >> 16;

  // Exchanges in launch order
  struct Exchange {
    int64_t t1 = 0, t2 = 0, t3 = 0, t4 = 0;
    uint32_t turn = 0;
  };
  std::vector<Exchange> good, answered;
  double dy_rsp = 0;
  std::vector<int64_t> requests;
  for (LinkFrame& req : down.frames) {
    if (!req.launched || !req.complete || req.lead_fs < from_fs || req.launch_epoch != up.epoch()) continue;
    const Decoded q = decode_chips(*req.chips, true, false);
    if (q.cls != kRxOk || q.frame.type != kCalReq) continue;
    requests.push_back(req.launch_fine);
    if (!req.stamped) continue;
    for (LinkFrame& resp : back.frames) {
      if (!resp.launched || !resp.complete || resp.lead_fs < req.lead_fs) continue;
      const Decoded r = decode_chips(*resp.chips, true, false);
      if (r.cls != kRxOk || r.frame.type != kCalResp || r.frame.seq != q.frame.seq) continue;

      // Turnaround of section 12.5 from the centre of t2, y taken 21 cycles before the launch
      const int64_t turn = resp.launch_fine - req.ts_fine;
      bool turn_ok = false;
      for (int32_t y : y_near(dn, (resp.launch_fine >> fw) - 21)) {
        const int64_t want = clamp(to_units(turn, y, fw) - half, 0, 0xFFFFFF);
        turn_ok = turn_ok || want == r.frame.corr;
        if (r.frame.corr_valid) dy_rsp = std::max(dy_rsp, std::fabs(y - true_y(dn, master)));
      }
      ++h.turn_checked;
      if (!turn_ok) {
        ++h.turn_bad;
        if (verbose && h.turn_bad <= 5) {
          std::string want;
          for (int32_t y : y_near(dn, (resp.launch_fine >> fw) - 21)) {
            want += " " + std::to_string(to_units(turn, y, fw) - half) + " (y " + std::to_string(y) + ")";
          }
          report.fail("%s to %s: tag %u turnaround %u, t3 - t2 = %lld fine steps gives%s", up.name.c_str(),
                      dn.name.c_str(), q.frame.seq, r.frame.corr, static_cast<long long>(turn), want.c_str());
        }
      }

      // Good when SETTLED and reported at the requester within TIMEOUT cycles of the launch
      if (!resp.stamped || resp.ts_epoch != up.epoch()) break;
      const int64_t reported = (resp.ts_fine >> fw) + kCalRespBits * kBitCycles;
      if (reported > (req.launch_fine >> fw) + timeout) break;
      if (!r.frame.corr_valid) {
        ++h.unsettled;
        if (h.unsettled_first < 0) h.unsettled_first = static_cast<int64_t>(good.size());
        answered.push_back({req.launch_fine, req.ts_fine, resp.launch_fine, resp.ts_fine, r.frame.corr});
        break;
      }
      good.push_back({req.launch_fine, req.ts_fine, resp.launch_fine, resp.ts_fine, r.frame.corr});
      answered.push_back(good.back());
      break;
    }
  }

  // Hop delay of section 12.4 from the first N good exchanges, t4 at the centre of its step.
  // Without N good ones, the answered exchanges show whether unsettled responses were used.
  const int64_t n = int64_t{1} << log2;
  if (static_cast<int64_t>(good.size()) < n && static_cast<int64_t>(answered.size()) >= n) {
    int64_t s_rtt = 0, s_turn = 0;
    for (int64_t i = 0; i < n; ++i) {
      s_rtt += answered[i].t4 - answered[i].t1;
      s_turn += answered[i].turn;
    }
    const uint32_t hop_now = env.read(up, reg::kHopDelay) & 0xFFFFFF;
    for (int32_t y : y_near(up, (answered[n - 1].t4 >> fw) + kCalRespBits * kBitCycles)) {
      const int64_t d = to_units(s_rtt, y, fw) + n * half - s_turn;
      h.used_unsettled = h.used_unsettled || clamp(floor_shift(d + n, log2 + 1), 0, 0xFFFFFF) == hop_now;
    }
  }
  h.exchanges = static_cast<unsigned>(std::min<int64_t>(static_cast<int64_t>(good.size()), n));
  h.hop_read = env.read(up, reg::kHopDelay) & 0xFFFFFF;
  const double unit_fs = master.cycle_fs() / 128.0;
  h.hop_true = delay_fs / unit_fs;
  h.error_ps = (h.hop_read - h.hop_true) * unit_fs / 1e3;
  if (static_cast<int64_t>(good.size()) >= n) {
    h.complete = true;
    int64_t s_rtt = 0, s_turn = 0;
    for (int64_t i = 0; i < n; ++i) {
      s_rtt += good[i].t4 - good[i].t1;
      s_turn += good[i].turn;
    }
    h.done_fine = good[n - 1].t4 + ((kCalRespBits * kBitCycles) << fw);
    bool first = true;
    double dy_req = 0;
    for (int32_t y : y_near(up, h.done_fine >> fw)) {
      const int64_t d = to_units(s_rtt, y, fw) + n * half - s_turn;
      const int64_t hop = clamp(floor_shift(d + n, log2 + 1), 0, 0xFFFFFF);
      if (first || hop == h.hop_read) h.hop_pred = hop;
      first = false;
      h.hop_match = h.hop_match || hop == h.hop_read;
      dy_req = std::max(dy_req, std::fabs(y - true_y(up, master)));
    }
    h.pred_error_ps = (h.hop_pred - h.hop_true) * unit_fs / 1e3;

    // Bound of section 12.4
    const double t_turn = static_cast<double>(s_turn) / n * unit_fs;
    const double t_rtt = t_turn + 2 * delay_fs;
    const double jitter = std::max(up.dn_tx_port->jitter_fs, dn.up_tx_port->jitter_fs);
    h.freq_term_ps = (t_rtt * dy_req + t_turn * dy_rsp) / 268435456.0 / 2 / 1e3;
    h.bound_ps = (up.fine_fs() / 2 + unit_fs + 4 * jitter / std::sqrt(2.0 * n)) / 1e3 + h.freq_term_ps;
  }

  // Forwarded corrections of section 12.1, each launched 23 cycles after its report
  Line& in = *up.up_line;
  size_t cursor = 0;
  h.fwd_res_min = 1e30;
  for (LinkFrame& out : down.frames) {
    if (!out.launched || !out.complete || out.lead_fs < from_fs || out.launch_epoch != up.epoch()) continue;
    const Decoded o = decode_chips(*out.chips, true, false);
    if (o.cls != kRxOk || o.frame.type != kSync) continue;

    // The received frame with the same sequence, latest before the launch
    const LinkFrame* src = nullptr;
    Frame src_frame;
    while (cursor < in.frames.size() && in.frames[cursor].lead_fs < out.lead_fs) ++cursor;
    for (size_t i = cursor; i-- > 0 && i + 8 > cursor;) {
      const LinkFrame& c = in.frames[i];
      if (!c.stamped || c.ts_epoch != up.epoch()) continue;
      const Decoded d = decode_chips(*c.chips, true, false);
      if (d.cls == kRxOk && d.frame.type == kSync && d.frame.seq == o.frame.seq) {
        src = &c;
        src_frame = d.frame;
        break;
      }
    }
    if (!src) continue;
    const int64_t res = wrap_diff(out.launch_fine, src->ts_fine);
    h.fwd_res_max = std::max(h.fwd_res_max, static_cast<double>(res) / (1 << fw));
    h.fwd_res_min = std::min(h.fwd_res_min, static_cast<double>(res) / (1 << fw));

    // No request launched while the frame was in progress upstream
    const int64_t taken = (src->ts_fine >> fw) + 5;
    const int64_t report_cycle = (out.launch_fine >> fw) - 23;
    for (int64_t l : requests) {
      if ((l >> fw) >= taken && (l >> fw) <= report_cycle) ++h.req_in_frame;
    }

    // CAL_FOLLOWS on every SYNC frame forwarded between the run's first request and its last response
    if (!requests.empty() && h.complete && out.launch_fine > requests.front() && out.launch_fine < h.done_fine &&
        !o.frame.cal_follows) {
      ++h.no_follows;
    }

    // Hop delay in use 32 + FINE_W to 118 + 3·FINE_W cycles after the last good report, which lies within
    // a cycle of done_fine, and taken by the forwarder 22 cycles before the launch (section 12.3)
    const int64_t taken_cycle = (out.launch_fine >> fw) - 22;
    const int64_t report_first = (h.done_fine >> fw) - 1;
    const int64_t report_last = (h.done_fine >> fw) + 1;
    const bool after_run = h.complete && taken_cycle >= report_last + 118 + 3 * static_cast<int64_t>(fw);
    const bool before_use = h.complete && taken_cycle < report_first + 32 + static_cast<int64_t>(fw);
    bool with_new = false, with_old = false;
    for (int32_t y : y_near(up, (out.launch_fine >> fw) - 22)) {
      const int64_t base = int64_t{src_frame.corr} + to_units(res, y, fw) - half;
      with_new = with_new || clamp(base + h.hop_read, 0, 0xFFFFFF) == o.frame.corr;
      with_old = with_old || clamp(base + hop_before, 0, 0xFFFFFF) == o.frame.corr;
    }
    ++h.fwd_checked;
    bool ok = with_new || with_old;
    if (after_run) ok = with_new;
    if (before_use) ok = with_old;
    const bool cv_ok = !o.frame.corr_valid || src_frame.corr_valid;
    if (after_run && !with_new && with_old) ++h.fwd_old_hop;
    if (!ok || !cv_ok) {
      ++h.fwd_bad;
      if (verbose && h.fwd_bad <= 5) {
        report.fail("%s: forwarded seq %u corr %u (CORR_VALID %d), received corr %u (CORR_VALID %d), res %lld fine "
                    "steps, hop %u or %u, y %d",
                    up.name.c_str(), o.frame.seq, o.frame.corr, o.frame.corr_valid, src_frame.corr,
                    src_frame.corr_valid, static_cast<long long>(res), h.hop_read, hop_before,
                    y_near(up, (out.launch_fine >> fw) - 22).front());
      }
    }
  }
  if (!h.fwd_checked) h.fwd_res_min = 0;
  return h;
}

}  // namespace vp

namespace vp {

// =============================================================================
// Chain of modules
// =============================================================================

void ChainBench::build(const Scenario& first, const std::vector<double>& ppm, const std::vector<double>& hops,
                       const std::vector<double>& t0_ns) {
  hop_ns = hops;
  Scenario s0 = first;
  s0.dut_ppm = ppm[0];
  mods.push_back(std::make_unique<Bench>(env, s0));
  mods[0]->create(t0_ns[0]);
  for (size_t i = 1; i < ppm.size(); ++i) {
    Scenario si = s0;
    si.dut_ppm = ppm[i];
    mods.push_back(std::make_unique<Bench>(env, si));
    mods[i]->dut = &env.add_dut(si.dut_ppm, t0_ns[i]);
    mods[i]->master = mods[0]->master;
    env.chain(*mods[i - 1]->dut, *mods[i]->dut, hops[i - 1], first.jitter_ps);
  }
}

void ChainBench::start(const std::function<void(unsigned, Bench&)>& extra) {
  mods[0]->start();
  for (size_t i = 1; i < mods.size(); ++i) {
    env.reset(*mods[i]->dut, 6);
    mods[i]->program();
  }
  for (size_t i = 0; i < mods.size(); ++i) {
    if (extra) extra(static_cast<unsigned>(i), *mods[i]);
  }
  for (auto& m : mods) m->enable();
}

unsigned master_seq_at(const Master& master, const MasterLink& link, double t_fs) {
  const double frame_fs = master.frame_m() * master.period_fs();
  const int64_t f = static_cast<int64_t>(std::floor((t_fs - master.frame_zero_fs(0)) / frame_fs));
  return (master.seq0 + static_cast<unsigned>(f) + static_cast<unsigned>(link.seq_skip)) & 0xFFu;
}

}  // namespace vp
