// =============================================================================
// tests_step_window.cpp : windows of boundaries passed before a step
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr int64_t kSyncReport = int64_t{kSyncBits} * kBitCycles;  // R = n + 12·B (section 4.3)
constexpr double kLatencyCycles = 3451;  // leading edge after the master's boundary, module 4 of four at M = 8
constexpr int64_t kFirstLead = 6664;     // cycle of the first frame's leading edge
constexpr double kEdgeFraction = 0.36;   // into its cycle, so that the leading edge and the last mid-bit
                                         // transition of the first 16 frames lie 55 ps or more from a clock edge
constexpr unsigned kFrameM = 8;

enum StepKind : int { kNone = 0, kPhase, kFrequency, kReStep, kAcquireStep };

const char* kind_name(int kind) {
  switch (kind) {
    case kPhase: return "phase step";
    case kFrequency: return "frequency step";
    case kReStep: return "re-step";
    case kAcquireStep: return "acquire step";
    default: return "no step";
  }
}

// Master at 0 ppm, the module's own crystal at 60 ppm, no jitter, and a link
// delay that the correction field carries, so every frame is reported about
// 550 cycles after the next local boundary
Scenario late_scenario() {
  Scenario s;
  s.master_ppm = 0;
  s.dut_ppm = 60;
  s.m = kFrameM;
  s.jitter_ps = 0;
  s.sawtooth0 = false;
  s.delay_ns = kLatencyCycles * kNominalCycleFs / 1e6;
  return s;
}

// Master carrier moved so that the leading edge of frame 0 lies in cycle kFirstLead
bool place_first_frame(Bench& b) {
  Dut& d = *b.dut;
  if (d.coarse() > kFirstLead - 1500) {
    report.fail("bring-up ran to cycle %lld, past the place of the first frame", static_cast<long long>(d.coarse()));
    return false;
  }
  const double want = static_cast<double>(d.edge_fs(d.origin() + kFirstLead)) + kEdgeFraction * d.cycle_fs();
  b.master->phase_fs += want - (b.master->frame_zero_fs(0) + b.link->delay_fs);
  return true;
}

// Cycle that holds a time
int64_t cycle_at(const Dut& d, double t_fs) {
  const double from = static_cast<double>(d.edge_fs(d.origin()));
  int64_t c = static_cast<int64_t>(std::floor((t_fs - from) / d.cycle_fs()));
  while (static_cast<double>(d.edge_fs(d.origin() + c + 1)) <= t_fs) ++c;
  while (static_cast<double>(d.edge_fs(d.origin() + c)) > t_fs) --c;
  return c;
}

// Leading-edge timestamp of master frame j, once the module has taken it, and
// its report cycle m(B - 1) + 6 from the last mid-bit transition (section 4.3)
bool stamp_of(Env& env, Bench& b, unsigned j, int64_t& ts_fine, int64_t* report_cycle = nullptr) {
  auto find = [&]() -> const LinkFrame* {
    for (const LinkFrame& lf : b.link->line.frames) {
      if (lf.index == j) return &lf;
    }
    return nullptr;
  };
  const int64_t limit = static_cast<int64_t>((j + 3) * kFrameM * b.period_fs());
  env.run_until([&] { return find() && find()->stamped; }, limit);
  const LinkFrame* lf = find();
  if (!lf || !lf->stamped) {
    report.fail("frame %u was not timestamped by the module", j);
    return false;
  }
  ts_fine = lf->ts_fine;
  if (!report_cycle) return true;
  const Dut& d = *b.dut;
  const double last = static_cast<double>(lf->lead_fs) + (2.0 * (kSyncBits - 1) + 1) * kChipCycles * b.master->cycle_fs();
  const int64_t m = cycle_at(d, last);
  const double near = std::min(last - static_cast<double>(d.edge_fs(d.origin() + m)),
                               static_cast<double>(d.edge_fs(d.origin() + m + 1)) - last);
  if (near <= d.aperture_fs) {
    report.fail("frame %u: its last mid-bit transition lies %.0f fs from a clock edge, inside the aperture", j, near);
    return false;
  }
  *report_cycle = m + 6;
  return true;
}

// c_f of a frame's correction at a frequency estimate y (section 6.1, steps 1 and 2)
int64_t c_f_of(uint32_t corr, int32_t y, unsigned fw) { return phase_error(0, corr, y, 0, fw).c_f; }

// Steps the model has taken, by the sequence of their frame
std::map<unsigned, int> model_steps(const BlockModel& m) {
  std::map<unsigned, int> out;
  for (const std::string& n : m.notes()) {
    long long c = 0;
    int e = 0;
    unsigned seq = 0;
    if (std::sscanf(n.c_str(), "step at cycle %lld: e_full %d, seq %u", &c, &e, &seq) == 3) {
      out[seq] = kPhase;
    } else if (std::sscanf(n.c_str(), "frequency step at cycle %lld: e_full %d, seq %u", &c, &e, &seq) == 3) {
      out[seq] = kFrequency;
    } else if (std::sscanf(n.c_str(), "re-step at cycle %lld: e_full %d, seq %u", &c, &e, &seq) == 3) {
      out[seq] = kReStep;
    } else if (std::sscanf(n.c_str(), "acquire step at cycle %lld: e_full %d, seq %u", &c, &e, &seq) == 3) {
      out[seq] = kAcquireStep;
    }
  }
  return out;
}

const WindowRecord* window_of(const BlockModel& m, unsigned seq) {
  for (auto it = m.windows().rbegin(); it != m.windows().rend(); ++it) {
    if (it->seq == seq) return &*it;
  }
  return nullptr;
}

// One planned read against a value computed by the test
bool expect_read(const char* who, const TimedAccess* a, const char* name, int64_t from, const char* from_name,
                 uint32_t want, uint32_t mask = 0xFFFFFFFF) {
  const long long rel = static_cast<long long>(a->cycle - from);
  if (!a->on_time()) {
    report.fail("%s: read of %s planned for cycle %s + %lld went in cycle %s + %lld", who, name, from_name, rel,
                from_name, static_cast<long long>(a->op ? a->op->cycle - from : -1));
    return false;
  }
  if ((a->op->rdata ^ want) & mask) {
    report.fail("%s: %s reads 0x%08x (%d) in cycle %s + %lld, expected 0x%08x (%d)", who, name, a->op->rdata,
                static_cast<int32_t>(a->op->rdata), from_name, rel, want & mask, static_cast<int32_t>(want & mask));
    return false;
  }
  return true;
}

// The model's PHASE_ERR and ARRIVAL after a step against the timestamps
void check_model_step(const BlockModel& m, size_t i, const char* step, int32_t e_full, int64_t arrival) {
  uint32_t model_err = 0, model_arr = 0, mask = 0;
  m.expected_read(reg::kPhaseErr, model_err, mask);
  m.expected_read(reg::kArrival, model_arr, mask);
  CHECK(static_cast<int32_t>(model_err) == e_full,
        "module %zu: model PHASE_ERR %d after the %s, the timestamps give %d", i,
        static_cast<int32_t>(model_err), step, e_full);
  CHECK(static_cast<int32_t>(model_arr) == arrival,
        "module %zu: model ARRIVAL %d after the %s, ts - Zf less the step gives %lld", i,
        static_cast<int32_t>(model_arr), step, static_cast<long long>(arrival));
}

// =============================================================================
// Frame after the frequency step at the latency of module 4
// =============================================================================

// Least-squares weights of the newest frame at fit index j (section 5.3),
// A_j = round(2^17·a_j) and B_j = round(2^19·b_j), from the formulas in doubles
void fit_weights(unsigned j, int64_t& a_j, int64_t& b_j) {
  std::vector<double> x = {1.0};
  for (unsigned i = 3; i <= j; ++i) x.push_back(i);
  const double n = static_cast<double>(x.size());
  double mean = 0;
  for (double v : x) mean += v / n;
  double sxx = 0;
  for (double v : x) sxx += (v - mean) * (v - mean);
  const double a = 1.0 / n + (j - mean) * (j - mean) / sxx;
  const double b = (j - mean) / sxx;
  a_j = std::llround(a * 131072.0);
  b_j = std::llround(b * 524288.0);
}

int64_t floor_div(int64_t num, int64_t den) { return num >= 0 ? num / den : -((-num + den - 1) / den); }

int64_t sat18(int64_t v) { return std::min<int64_t>(std::max<int64_t>(v, -(1 << 17)), (1 << 17) - 1); }

// Periods d on the old word after a boundary (section 6.1): the valleys from
// the boundary, included, whose cycle is at or before the report cycle R, and
// one more when the commit point of the next valley ends at or before D +
// 17. Period k after the boundary runs words[k] (24 fraction bits). A
// valley or that commit point within three cycles of its limit leaves d open.
int64_t old_periods(int64_t zf, const std::vector<int64_t>& words, int64_t report, unsigned fw, bool& near) {
  int64_t zq = zf * (int64_t{1} << 24);
  int64_t n = 0;
  for (int64_t word : words) {
    const int64_t cycle = (zq >> 24) >> fw;
    if (std::llabs(cycle - report) <= 3) near = true;
    if (cycle > report) {
      const int64_t written = report + kDecideAfterReport + kWordFitStep;
      if (std::llabs(cycle - kRefLead - written) <= 3) near = true;
      return cycle - kRefLead <= written ? n + 1 : n;
    }
    ++n;
    zq += word;
  }
  return n;
}

// Carry of a step with d periods on the old word and change w (section 6.1, step 13s)
int64_t carry_of(int64_t d, int64_t w) { return d > kFrameM ? floor_div((d - kFrameM) * w + (1 << 7), 1 << 8) : 0; }

// Every frame is reported after the next local boundary, so the boundary of
// frame 3 passes while the window unit still decides frame 2, which takes the
// frequency step (j = 3). Its window must still run, with its moved time, so
// frame 3 is accepted and takes the acquire step of j = 4 (section 5.3 of the
// specification). Frame 3 comes 6 fine steps late, so that the step has an
// error to fit. The test computes both steps from the timestamps with the
// step arithmetic of section 6.1. Frame 2 is reported more than M periods
// after its boundary, so its step leaves a carry in frame 3's e_full. PHASE_ERR reads frame 3's e_full from
// S = R + 26, and ARRIVAL its ts - Zf from D + 1 and the new A from
// S + 2 (sections 6.3 and 7.2). Frames 3 to 8 take acquire steps, which load
// no capture registers, and frame 9 (j = 10 = FIT_MIN) completes
// the lock: the capture registers load at the end of D + 19 (section 13.4),
// and TRACK and LOCKED read from D + 23 (section 5.1). Two accesses are at
// least two cycles apart, so two identical modules on masters of their own
// run the case, one read in the last cycle of each old value and the other in
// the first cycle of the new one.
constexpr unsigned kKeptFrames = 12;
constexpr double kFrame3Late = 6;  // fine steps
constexpr unsigned kKeptLockFrame = kFitMin - 1;

struct KeptCopy {
  Bench b;
  std::unique_ptr<AccessPlan> plan;
  int64_t ts[kKeptFrames] = {};
  int64_t r[kKeptFrames] = {};
  std::vector<const TimedAccess*> reads;
  std::vector<uint32_t> want, mask;
  std::vector<int64_t> from;
  std::vector<const char*> names, from_names;
  explicit KeptCopy(Env& env) : b(env, late_scenario()) {}

  unsigned seq(unsigned j) const { return (b.master->seq0 + j) & 0xFFu; }
  void at(int64_t base, const char* base_name, int64_t rel, uint32_t addr, const char* name, uint32_t value,
          uint32_t bits = 0xFFFFFFFF) {
    reads.push_back(&plan->at(base + rel, false, addr));
    want.push_back(value);
    mask.push_back(bits);
    from.push_back(base);
    names.push_back(name);
    from_names.push_back(base_name);
  }
};

// Expected values of the two steps of one copy
struct KeptSteps {
  int32_t e2 = 0, e3 = 0;
  int64_t cf2 = 0, cf3 = 0, cf4 = 0;
  int64_t integ2 = 0, integ3 = 0;
  int64_t d2 = 0, d3 = 0;
  int64_t carry2 = 0;
  int64_t step2 = 0, step3 = 0;
  int64_t a2 = 0, a3 = 0;     // A after each step
  int64_t mid3 = 0;           // ts - Zf of frame 3
  int64_t zf2 = 0, zf3 = 0;   // boundaries of frames 2 and 3, moved by the steps before them
};

void step_kept_window(Env& env) {
  std::vector<std::unique_ptr<KeptCopy>> copies;
  for (int i = 0; i < 2; ++i) {
    copies.push_back(std::make_unique<KeptCopy>(env));
    copies.back()->b.create();
  }
  for (auto& c : copies) c->b.start();

  // Frame 3 comes a few fine steps late, so that its acquire step has an error to fit
  for (auto& c : copies) {
    const double late_fs = kFrame3Late * c->b.dut->fine_fs();
    c->b.hook([late_fs](unsigned j, FramePlan& p) {
      if (j == 3) p.offset_fs = late_fs;
    });
  }
  for (auto& c : copies) {
    if (!place_first_frame(c->b)) return;
    c->plan = std::make_unique<AccessPlan>(*c->b.dut);
  }
  for (auto& c : copies) c->b.enable(false);
  const unsigned fw = copies[0]->b.dut->fine_w;
  const uint32_t corr = copies[0]->b.link->hop_correction();
  const int64_t p_nom = int64_t{480} << fw;
  const int64_t p_word = p_nom << 24;
  const double frame_fs = kFrameM * copies[0]->b.period_fs();
  auto plans_done = [&]() {
    return env.run_until(
        [&] {
          for (auto& c : copies) {
            if (!c->plan->done()) return false;
          }
          return true;
        },
        static_cast<int64_t>(2 * frame_fs));
  };
  auto stamps = [&](unsigned from_frame, unsigned to_frame) {
    for (unsigned j = from_frame; j <= to_frame; ++j) {
      for (auto& c : copies) {
        if (!stamp_of(env, c->b, j, c->ts[j], &c->r[j])) return false;
      }
    }
    return true;
  };

  // R(8) = 2^17 and L_M = 3, so g = R(8) for the frequency step, g = B_j / 2
  // for an acquire step, and the product moves left by 3
  const int64_t recip8 = int64_t{1} << 17;
  int64_t a4 = 0, b4 = 0;
  fit_weights(4, a4, b4);

  // Frames 0 to 2: phase step, A, frequency step. Frame 3 is on its way.
  if (!stamps(0, 3)) return;
  KeptSteps k[2];
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    KeptSteps& x = k[i];
    const BlockModel& m = *c.b.dut->model;
    const std::map<unsigned, int> steps = model_steps(m);
    const WindowRecord* w1 = window_of(m, c.seq(1));
    const bool model_path = steps.count(c.seq(0)) && steps.at(c.seq(0)) == kPhase && steps.count(c.seq(2)) &&
                            steps.at(c.seq(2)) == kFrequency && w1 && w1->outcome == 0;
    CHECK(model_path, "module %zu: the model did not take the phase step on frame 0, A on frame 1 and the "
          "frequency step on frame 2", i);
    if (!model_path) return;

    // Frequency step. I is 0 until it, every period before it is P_NOM, and
    // the phase step put boundary 0 at ts - c_f.
    x.cf2 = c_f_of(corr, 0, fw);
    x.e2 = static_cast<int32_t>(static_cast<uint32_t>(c.ts[2] - c.ts[0] - 2 * int64_t{kFrameM} * p_nom));
    x.zf2 = c.ts[2] - x.cf2 - x.e2;
    x.integ2 = recip8 * sat18(x.e2) * 8;
    bool near = false;
    x.d2 = old_periods(x.zf2, std::vector<int64_t>(3 * kFrameM, p_word), c.r[2], fw, near);
    CHECK(!near, "module %zu: a valley or commit point lies within three cycles of its limit at frame 2", i);
    x.cf3 = c_f_of(corr, m.freq_est(), fw);
    const int64_t w2 = sat18(floor_div(x.integ2, 1 << 16));
    const int64_t v2 = floor_div(x.d2 * w2 + (1 << 7), 1 << 8);
    x.carry2 = carry_of(x.d2, w2);
    x.step2 = x.e2 + v2 - (x.cf3 - x.cf2);
    x.a2 = c.ts[2] - x.zf2 - x.step2;
    check_model_step(m, i, "frequency step", x.e2, x.a2);
    CHECK(m.integ() == x.integ2, "module %zu: model INTEG %lld after the frequency step, e_full/(2M) gives %lld", i,
          static_cast<long long>(m.integ()), static_cast<long long>(x.integ2));

    // Acquire step of j = 4 on boundary 3, which passed before the frequency
    // step and moved with it
    x.zf3 = x.zf2 + int64_t{kFrameM} * p_nom + x.step2;
    x.e3 = static_cast<int32_t>(static_cast<uint32_t>(c.ts[3] - x.cf3 - x.zf3 + x.carry2));
    x.mid3 = c.ts[3] - x.zf3;
    x.integ3 = x.integ2 + ((b4 * recip8) >> 18) * sat18(x.e3) * 8;
    std::vector<int64_t> words;
    const int64_t d2 = c.r[2] + kDecideAfterReport;
    int64_t zq = x.zf3 * (int64_t{1} << 24);
    bool commit_near = false;
    for (unsigned p = 0; p < 3 * kFrameM; ++p) {
      const int64_t commit = ((zq >> 24) >> fw) - kRefLead;
      if (std::llabs(commit - (d2 + kWordFitStep)) <= 3) commit_near = true;
      words.push_back(commit > d2 + kWordFitStep ? p_word + x.integ2 : p_word);
      zq += words.back();
    }
    CHECK(!commit_near, "module %zu: a commit point lies within three cycles of the word of frame 2", i);
    x.d3 = old_periods(x.zf3, words, c.r[3], fw, near);
    CHECK(!near, "module %zu: a valley or commit point lies within three cycles of its limit at frame 3", i);
    CHECK(x.e3 != x.e2 && x.cf3 != x.cf2 && x.e3 != 0,
          "module %zu: the case needs an acquire step whose e_full, not 0, and c_f differ from the frequency step's",
          i);
  }
  report.figure("kept_report_frame3", static_cast<double>(copies[0]->r[3]), "cycle R");
  report.figure("kept_boundary_before_report",
                static_cast<double>(copies[0]->r[2]) -
                    (static_cast<double>(copies[0]->ts[3] >> fw) - kLatencyCycles),
                "cycles from the boundary of frame 3 to the report of frame 2, about");
  report.figure("kept_e_full_frequency_step", k[0].e2, "fine steps");
  report.figure("kept_step_frequency_step", static_cast<double>(k[0].step2), "fine steps");
  report.figure("kept_e_full_acquire_step", k[0].e3, "fine steps");
  report.figure("kept_old_periods_d2", static_cast<double>(k[0].d2), "periods");
  report.figure("kept_old_periods_d3", static_cast<double>(k[0].d3), "periods");
  report.figure("kept_carry_frame3", static_cast<double>(k[0].carry2), "fine steps");

  // Around D and S = R + 26 of frame 3
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    const KeptSteps& x = k[i];
    const int64_t r = c.r[3];
    if (i == 0) {
      c.at(r, "R", kDecideAfterReport, reg::kArrival, "ARRIVAL", static_cast<uint32_t>(x.a2));
      c.at(r, "R", kFitStepAt - 1, reg::kPhaseErr, "PHASE_ERR", static_cast<uint32_t>(x.e2));
      c.at(r, "R", kFitStepAt + 1, reg::kArrival, "ARRIVAL", static_cast<uint32_t>(x.mid3));
      c.at(r, "R", kFitStepAt + 40, reg::kPhaseErr, "PHASE_ERR", static_cast<uint32_t>(x.e3));
    } else {
      c.at(r, "R", kDecideAfterReport + 1, reg::kArrival, "ARRIVAL", static_cast<uint32_t>(x.mid3));
      c.at(r, "R", kFitStepAt, reg::kPhaseErr, "PHASE_ERR", static_cast<uint32_t>(x.e3));
      c.at(r, "R", kFitStepAt + 2, reg::kArrival, "ARRIVAL", 0);
      c.at(r, "R", kFitStepAt + 40, reg::kArrival, "ARRIVAL", 0);
    }
  }
  plans_done();
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    KeptSteps& x = k[i];
    const BlockModel& m = *c.b.dut->model;
    const WindowRecord* w3 = window_of(m, c.seq(3));
    const std::map<unsigned, int> steps = model_steps(m);
    CHECK(w3 && w3->outcome == 0 && steps.count(c.seq(3)) && steps.at(c.seq(3)) == kAcquireStep,
          "module %zu: the model did not accept frame 3 in its window with an acquire step", i);

    // y after the acquire step is the model's, which the registers check
    x.cf4 = c_f_of(corr, m.freq_est(), fw);
    const int64_t v3 = floor_div(x.d3 * sat18(floor_div(x.integ3 - x.integ2, 1 << 16)) + (1 << 7), 1 << 8);
    const int64_t u3 = floor_div(a4 * sat18(x.e3) + (1 << 16), 1 << 17);
    x.step3 = u3 + v3 - (x.cf4 - x.cf3);
    x.a3 = c.ts[3] - x.zf3 - x.step3;
    check_model_step(m, i, "acquire step", x.e3, x.a3);
    CHECK(m.integ() == x.integ3, "module %zu: model INTEG %lld after the acquire step, b_4·e/M gives %lld", i,
          static_cast<long long>(m.integ()), static_cast<long long>(x.integ3));
    const uint32_t integ = env.read(*c.b.dut, reg::kInteg);
    const uint32_t y = env.read(*c.b.dut, reg::kFreqEst);
    CHECK(integ == static_cast<uint32_t>(x.integ3), "module %zu: INTEG reads %d after the acquire step, %lld expected",
          i, static_cast<int32_t>(integ), static_cast<long long>(x.integ3));
    CHECK(y == (static_cast<uint32_t>(m.freq_est()) & 0x3FFFFu),
          "module %zu: FREQ_EST reads 0x%05x after the acquire step, the model's y is 0x%05x", i, y,
          static_cast<uint32_t>(m.freq_est()) & 0x3FFFFu);
    env.write(*c.b.dut, reg::kEvent, 0x3FFFF);
  }
  report.figure("kept_step_acquire_step", static_cast<double>(k[0].step3), "fine steps");

  // The new A of frame 3 was known only after its step, so copy 1 checks it here
  {
    KeptCopy& c = *copies[1];
    for (size_t q = c.reads.size() - 2; q < c.reads.size(); ++q) c.want[q] = static_cast<uint32_t>(k[1].a3);
  }

  // Frames 4 up to the lock frame take acquire steps and load no capture registers
  if (!stamps(4, kKeptLockFrame)) return;
  const uint32_t cap_bit = 1u << kEvCap;
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    const BlockModel& m = *c.b.dut->model;
    const std::map<unsigned, int> steps = model_steps(m);
    for (unsigned j = 4; j < kKeptLockFrame; ++j) {
      CHECK(steps.count(c.seq(j)) && steps.at(c.seq(j)) == kAcquireStep,
            "module %zu: the model took a %s on frame %u, the acquire step of j = %u expected", i,
            kind_name(steps.count(c.seq(j)) ? steps.at(c.seq(j)) : kNone), j, j + 1);
    }
    CHECK(m.updates().empty(), "module %zu: the model has %zu loop updates before frame %u", i, m.updates().size(),
          kKeptLockFrame);
    const uint32_t ev = env.read(*c.b.dut, reg::kEvent);
    CHECK(!(ev & cap_bit), "module %zu: EVENT 0x%05x before frame %u, the acquire steps load no capture", i, ev,
          kKeptLockFrame);
  }

  // The lock frame: the update that completes the lock loads the capture registers at the end of D + 19
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    const int64_t d_lock = c.r[kKeptLockFrame] + kDecideAfterReport;
    if (i == 0) {
      c.at(d_lock, "D", kWordAcquire + 1, reg::kEvent, "EVENT.CAP", 0, cap_bit);
      c.at(d_lock, "D", kLockShown - 1, reg::kStatus, "STATUS.STATE and LOCKED", kAcquire, 0xF);
      c.at(d_lock, "D", kLockShown + 1, reg::kCapSeq, "CAP_SEQ", c.seq(kKeptLockFrame) | 0x100u);
      c.at(d_lock, "D", kLockShown + 3, reg::kCapTs, "CAP_TS", static_cast<uint32_t>(c.ts[kKeptLockFrame]));
    } else {
      c.at(d_lock, "D", kWordAcquire + 2, reg::kEvent, "EVENT.CAP", cap_bit, cap_bit);
      c.at(d_lock, "D", kLockShown, reg::kStatus, "STATUS.STATE and LOCKED", kTrack | 8u, 0xF);
    }
  }
  plans_done();
  for (unsigned j : {3u, 4u, kKeptLockFrame}) {
    char name[48];
    std::snprintf(name, sizeof(name), "kept_report_k_frame%u", j);
    report.figure(name, static_cast<double>(copies[0]->r[j] - (copies[0]->ts[j] >> fw) - kSyncReport), "cycles");
  }

  unsigned good = 0, planned = 0;
  for (size_t i = 0; i < copies.size(); ++i) {
    KeptCopy& c = *copies[i];
    const BlockModel& m = *c.b.dut->model;
    Dut& d = *c.b.dut;
    const int64_t r_lock = c.r[kKeptLockFrame];
    CHECK(m.locked() && m.lock_cycle() >= r_lock - 1 && m.lock_cycle() <= r_lock + 1,
          "module %zu: the model locks at cycle %lld, frame %u is reported in cycle %lld", i,
          static_cast<long long>(m.lock_cycle()), kKeptLockFrame, static_cast<long long>(r_lock));
    const bool model_update = !m.updates().empty() && m.updates().front().seq == c.seq(kKeptLockFrame);
    CHECK(model_update, "module %zu: the model did not take frame %u as its first loop update", i, kKeptLockFrame);
    if (model_update) {
      const uint32_t cap_err = env.read(d, reg::kCapErr);
      CHECK(cap_err == static_cast<uint32_t>(m.updates().front().e_full),
            "module %zu: CAP_ERR reads %d after frame %u, the model's e_full is %d", i, static_cast<int32_t>(cap_err),
            kKeptLockFrame, m.updates().front().e_full);
    }
    for (size_t q = 0; q < c.reads.size(); ++q) {
      ++planned;
      good += expect_read(d.name.c_str(), c.reads[q], c.names[q], c.from[q], c.from_names[q], c.want[q], c.mask[q]);
    }

    // No window without its frame, and no frame outside its window
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t miss = env.read(d, reg::kMissCnt);
    const uint32_t rej = env.read(d, reg::kWinRejCnt);
    const uint32_t jumps = env.read(d, reg::kSeqJumpCnt);
    CHECK(miss == 0 && !(ev & (1u << kEvMiss)), "module %zu: MISS_CNT %u, EVENT 0x%05x after frame %u", i, miss, ev,
          kKeptLockFrame);
    CHECK(rej == 0, "module %zu: WINREJ_CNT %u after frame %u", i, rej, kKeptLockFrame);
    CHECK(jumps == 0, "module %zu: SEQJUMP_CNT %u after frame %u", i, jumps, kKeptLockFrame);
    CHECK(m.ambiguities() == 0, "module %zu: the model met %u timing ambiguities", i, m.ambiguities());
    env.check_registers(d, "after lock");
  }
  report.figure("kept_reads_passed", good, "reads");
  report.figure("kept_reads_planned", planned, "reads");
}

// =============================================================================
// No window lost after any kind of step, frame by frame
// =============================================================================

// Frames are reported after the next local boundary throughout. The link
// scripts one step of every kind while the module acquires (section 5.3):
// the correction lacks two hop delays with CORR_VALID clear, gains the first
// while CORR_VALID stays clear, a change far above 2·LOCK_THRESH (re-step on
// the threshold), gains the second with CORR_VALID set (re-step on the change
// of CORR_VALID), and from
// frame 10 on the frames arrive 2.5 coarse steps later, above twice the reset
// LOCK_THRESH of one coarse step (re-step on the threshold again). Every other
// frame from 3 on takes an acquire step. Frames 11 to 13 then count toward
// LOCK_COUNT = 4, and frame 14 (j = 15, past FIT_MIN) completes the lock.
// After every window outcome the registers are compared with the model, and
// the frame after each step must be accepted in the window of its own
// boundary.
struct Scripted {
  int kind;
  const char* what;
};

void step_window_every(Env& env) {
  Scenario s = late_scenario();
  Bench b(env, s);
  b.create();
  b.start();
  Dut& d = *b.dut;
  const BlockModel& m = *d.model;
  const uint32_t full = b.link->hop_correction();
  const uint32_t hop_a = static_cast<uint32_t>(corr_units(*b.master, 17.6e6));
  const uint32_t hop_b = static_cast<uint32_t>(corr_units(*b.master, 23.9e6));
  const double late_fs = static_cast<double>((int64_t{5} << d.fine_w) / 2) * d.fine_fs();
  b.hook([&](unsigned j, FramePlan& p) {
    p.frame.corr_valid = j >= 7;
    p.frame.corr = j < 5 ? full - hop_a - hop_b : j < 7 ? full - hop_b : full;
    if (j >= 10) p.offset_fs = late_fs;
  });
  if (!place_first_frame(b)) return;
  b.enable(false);
  auto seq = [&](unsigned j) { return (b.master->seq0 + j) & 0xFFu; };

  // Outcome of each frame by the rules of section 5.3
  const std::map<unsigned, Scripted> script = {
      {0, {kPhase, "phase step"}},
      {2, {kFrequency, "frequency step"}},
      {3, {kAcquireStep, "acquire step after the frequency step"}},
      {4, {kAcquireStep, "acquire step"}},
      {5, {kReStep, "re-step on the threshold, a hop delay gained with CORR_VALID clear"}},
      {6, {kAcquireStep, "acquire step after a re-step on the threshold"}},
      {7, {kReStep, "re-step on the change of CORR_VALID"}},
      {8, {kAcquireStep, "acquire step"}},
      {9, {kAcquireStep, "acquire step"}},
      {10, {kReStep, "re-step on the threshold"}},
      {11, {kAcquireStep, "acquire step"}},
      {12, {kAcquireStep, "acquire step"}},
      {13, {kAcquireStep, "acquire step"}}};
  const unsigned lock_frame = 14;
  const unsigned frames = 24;

  if (!env.run_until([&] { return m.stepped(); }, static_cast<int64_t>(3 * kFrameM * b.period_fs()))) {
    report.fail("no phase step in the model");
    return;
  }
  unsigned seq_bad = 0, miss_bad = 0, rej_bad = 0;
  double lock_dut = -1;
  const int64_t start_fs = env.now_fs();
  uint32_t events = 0;
  b.run_frames(frames - 1, true, [&](unsigned f) {
    const unsigned j = f + 1;
    events |= b.last_events;

    // Sequence against the master in the middle of the master's frame
    const double frame_fs = kFrameM * b.period_fs();
    const double mid = b.master->frame_zero_fs(static_cast<int64_t>(
                           (static_cast<double>(env.now_fs()) - b.master->frame_zero_fs(0)) / frame_fs)) +
                       0.5 * frame_fs;
    env.run_until([&] { return static_cast<double>(env.now_fs()) >= mid; }, static_cast<int64_t>(frame_fs));
    const uint32_t st = b.status();
    const unsigned want_seq = master_seq_at(*b.master, *b.link, static_cast<double>(env.now_fs()));
    if (((st >> 16) & 0xFF) != want_seq) {
      ++seq_bad;
      report.fail("after frame %u: STATUS.SEQ %u, master sequence %u", j, (st >> 16) & 0xFF, want_seq);
    }
    const uint32_t miss = env.read(d, reg::kMissCnt);
    const uint32_t rej = env.read(d, reg::kWinRejCnt);
    if (miss) {
      ++miss_bad;
      report.fail("after frame %u: MISS_CNT %u", j, miss);
    }
    if (rej) {
      ++rej_bad;
      report.fail("after frame %u: WINREJ_CNT %u", j, rej);
    }
    if (lock_dut < 0 && (st & 8)) lock_dut = static_cast<double>(env.now_fs() - start_fs) / b.period_fs();
  });

  if (std::getenv("VP_TRACE")) {
    for (const std::string& n : m.notes()) std::printf("  model note: %s\n", n.c_str());
  }

  // Steps of the model against the script, and the window after each
  const std::map<unsigned, int> steps = model_steps(m);
  unsigned script_bad = 0, kept = 0;
  for (unsigned j = 0; j <= lock_frame; ++j) {
    const auto it = script.find(j);
    const int want = it == script.end() ? kNone : it->second.kind;
    const int got = steps.count(seq(j)) ? steps.at(seq(j)) : kNone;
    if (want != got) {
      ++script_bad;
      report.fail("frame %u: the model takes a %s, the script gives a %s", j, kind_name(got), kind_name(want));
    }
    if (want == kNone) continue;
    const WindowRecord* next = window_of(m, seq(j + 1));
    const bool ok = next && next->outcome != 2;
    kept += ok;
    CHECK(ok, "frame %u after the %s of frame %u: no accepted window in the model", j + 1, it->second.what, j);
  }
  for (unsigned j = 1; j < frames; ++j) {
    const WindowRecord* w = window_of(m, seq(j));
    CHECK(w && w->outcome != 2, "the model has no accepted window for frame %u", j);
  }
  const WindowRecord* lock_window = nullptr;
  for (const WindowRecord& w : m.windows()) {
    if (w.state_after == kTrack) {
      lock_window = &w;
      break;
    }
  }
  CHECK(lock_window && lock_window->seq == seq(lock_frame), "the model locks on sequence %u, frame %u has %u",
        lock_window ? lock_window->seq : 0u, lock_frame, seq(lock_frame));
  report.figure("every_steps_followed_by_a_window", kept, "steps");
  CHECK(kept == script.size(), "%u of %zu steps are followed by an accepted window", kept, script.size());
  const int64_t lock_cycle = m.lock_cycle();
  const double lock_model =
      lock_cycle < 0 ? -1 : (static_cast<double>(d.edge_fs(d.origin() + lock_cycle)) - start_fs) / b.period_fs();
  report.figure("every_lock_dut", lock_dut, "periods from the phase step, polled once a frame");
  report.figure("every_lock_model", lock_model, "periods from the phase step");
  report.figure("every_seq_samples_bad", seq_bad, "");
  CHECK(script_bad == 0, "%u frames differ from the script in the model (testbench or model fault)", script_bad);
  CHECK(miss_bad == 0 && rej_bad == 0, "MISS_CNT or WINREJ_CNT counted after %u frames", miss_bad + rej_bad);
  CHECK(!(events & (1u << kEvMiss)) && !(events & (1u << kEvWinRej)), "MISS or WIN_REJ raised (events 0x%05x)",
        events);
  CHECK(m.locked() && lock_dut > 0 && lock_dut >= lock_model && lock_dut - lock_model <= kFrameM,
        "LOCKED seen %.1f periods after the phase step, the model locks at %.1f", lock_dut, lock_model);
  CHECK(m.ambiguities() == 0, "the model met %u timing ambiguities", m.ambiguities());
}

// =============================================================================
// No window lost after a step at the end of a four-module chain
// =============================================================================

// The chain of the cold-start test at M = 8, with a carrier of 400 cycles
// (1.2 MHz), so that module 4 gets its frames more than one period after the
// next local boundary. Its steps come as the hops above calibrate.
// Every module is compared with its model after each window outcome, the
// frame after every step of module 4 must be accepted in its own window, and
// STATUS.SEQ of every module that has stepped must follow the master.
void step_window_chain(Env& env) {
  constexpr unsigned kMods = 4;
  Scenario s0;
  s0.m = kFrameM;
  s0.period_cycles = 400;
  s0.master_ppm = -100;
  s0.jitter_ps = 200;
  ChainBench chain(env);
  chain.build(s0, {100, -100, 100, -100}, {23.9, 41.3, 17.6}, {3.1, 1.3, 0.7, 2.2});

  // One whole local frame at the new P_NOM before the enable (section 5.2)
  chain.start([&](unsigned i, Bench& b) {
    program_period(env, *b.dut, s0.period_cycles);
    if (i + 1 == kMods) {
      env.write(*b.dut, reg::kHopDefault, 1);
      env.run_cycles(*b.dut, static_cast<int64_t>(2 * kFrameM * s0.period_cycles));
    }
  });
  const Master& master = chain.master();
  const double period = master.period_fs();
  const double frame_fs = kFrameM * period;
  const int64_t start = env.now_fs();
  std::vector<Dut*> all;
  for (unsigned i = 0; i < kMods; ++i) all.push_back(&chain.dut(i));
  WindowChecker checker(env, all, static_cast<int64_t>(3.5 * s0.period_cycles));

  // Frame by frame in the middle of each master frame, until 16 frames after the last lock
  double lock_fs[kMods] = {-1, -1, -1, -1};
  unsigned seq_checked = 0, seq_bad = 0;
  double last_lock = -1;
  const int64_t limit = start + static_cast<int64_t>(400 * period);
  while (env.now_fs() < limit && (last_lock < 0 || static_cast<double>(env.now_fs()) < last_lock + 16 * frame_fs)) {
    const double now = static_cast<double>(env.now_fs());
    const double k = std::floor((now - master.frame_zero_fs(0)) / frame_fs);
    const double mid = master.frame_zero_fs(static_cast<int64_t>(k) + 1) + 0.5 * frame_fs;
    checker.run_until([&] { return static_cast<double>(env.now_fs()) >= mid; }, static_cast<int64_t>(2 * frame_fs));
    const unsigned want = master_seq_at(master, *chain[0].link, static_cast<double>(env.now_fs()));
    unsigned locked = 0;
    for (unsigned i = 0; i < kMods; ++i) {
      const uint32_t st = chain[i].status();
      if (lock_fs[i] < 0 && (st & 8)) lock_fs[i] = static_cast<double>(env.now_fs());
      locked += lock_fs[i] >= 0;
      const BlockModel& m = *chain.dut(i).model;
      if (!m.stepped() || m.windows().empty()) continue;
      ++seq_checked;
      if (((st >> 16) & 0xFF) != want) {
        ++seq_bad;
        report.fail("module %u: STATUS.SEQ %u in the middle of master frame %.0f, master sequence %u", i + 1,
                    (st >> 16) & 0xFF, k + 1, want);
      }
    }
    if (locked == kMods && last_lock < 0) last_lock = static_cast<double>(env.now_fs());
  }

  // Steps of every module and the window after each
  unsigned kept = 0, lost = 0;
  unsigned kinds[5] = {0, 0, 0, 0, 0};
  for (unsigned i = 0; i < kMods; ++i) {
    const Dut& d = chain.dut(i);
    const BlockModel& m = *d.model;
    for (const auto& st : model_steps(m)) {
      if (i + 1 == kMods) ++kinds[st.second];
      const WindowRecord* next = window_of(m, (st.first + 1) & 0xFF);
      if (next && next->outcome != 2) {
        ++kept;
      } else {
        ++lost;
        report.fail("module %u: no accepted window for sequence %u after the %s of sequence %u", i + 1,
                    (st.first + 1) & 0xFF, kind_name(st.second), st.first);
      }
    }
    const int64_t model_cycle = m.lock_cycle();
    const double model_fs = model_cycle < 0 ? -1 : static_cast<double>(d.edge_fs(d.origin() + model_cycle));
    char name[64];
    std::snprintf(name, sizeof(name), "chain_step_lock_periods_m%u", i + 1);
    report.figure(name, lock_fs[i] < 0 ? -1 : (lock_fs[i] - static_cast<double>(start)) / period, "periods");
    CHECK(lock_fs[i] >= 0 && model_fs >= 0 && std::fabs(lock_fs[i] - model_fs) <= 1.5 * frame_fs,
          "module %u: LOCKED seen %.1f periods from enable, the model locks at %.1f", i + 1,
          lock_fs[i] < 0 ? -1.0 : (lock_fs[i] - static_cast<double>(start)) / period,
          model_fs < 0 ? -1.0 : (model_fs - static_cast<double>(start)) / period);
    CHECK(m.ambiguities() == 0, "module %u: the model met %u timing ambiguities", i + 1, m.ambiguities());
  }

  // Module 4 gets its frames after the next local boundary
  const BlockModel& last = *chain.dut(kMods - 1).model;
  const int64_t fw = last.fine_w();
  double after = 0;
  unsigned counted = 0;
  for (const WindowRecord& w : last.windows()) {
    after += static_cast<double>(((w.pred - w.zf) >> fw) + kSyncReport) - kFrameM * s0.period_cycles;
    ++counted;
  }
  after = counted ? after / counted : 0;
  report.figure("chain_step_m4_report_after_boundary", after, "cycles from the next boundary, mean");
  report.figure("chain_step_m4_frequency_steps", kinds[kFrequency], "");
  report.figure("chain_step_m4_re_steps", kinds[kReStep], "");
  report.figure("chain_step_m4_acquire_steps", kinds[kAcquireStep], "");
  report.figure("chain_step_windows_after_steps", kept, "");
  report.figure("chain_step_register_checks", checker.checks, "");
  report.figure("chain_step_seq_samples", seq_checked, "");
  CHECK(after > 0, "module 4 gets its frames %.0f cycles before the next boundary, the test needs them after", -after);
  CHECK(kinds[kFrequency] >= 1 && kinds[kReStep] >= 1 && kinds[kAcquireStep] >= 1,
        "module 4 took %u frequency steps, %u re-steps and %u acquire steps", kinds[kFrequency], kinds[kReStep],
        kinds[kAcquireStep]);
  CHECK(lost == 0, "%u windows lost after a step", lost);
  CHECK(checker.mismatches == 0, "%u register comparisons differ from the model", checker.mismatches);
  CHECK(seq_bad == 0 && seq_checked > 0, "%u of %u sequence samples differ from the master", seq_bad, seq_checked);
  for (unsigned i = 0; i < kMods; ++i) {
    const uint32_t miss = env.read(chain.dut(i), reg::kMissCnt);
    const uint32_t rej = env.read(chain.dut(i), reg::kWinRejCnt);
    report.info("module %u: MISS_CNT %u, WINREJ_CNT %u", i + 1, miss, rej);
  }
}

Register r1("step_kept_window", step_kept_window);
Register r2("step_window_every", step_window_every);
Register r3("step_window_chain", step_window_chain);

}  // namespace

}  // namespace vp
