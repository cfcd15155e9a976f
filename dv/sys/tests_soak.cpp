// =============================================================================
// tests_soak.cpp : constrained-random soak of one module and a chain of two
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

// =============================================================================
// Limits and run length
// =============================================================================

constexpr double kLockTarget = 200;      // periods from the end of a disturbance
constexpr int64_t kApbBound = 16;        // cycles for an access queued behind two others
constexpr int64_t kIrqSlack = 32;        // cycles irq may trail the model's events
constexpr int64_t kTailFrames = 10;      // quiet frames before the final checks
constexpr double kSlotCycles = 240;      // master slot period, 8 per slot
constexpr unsigned kSlotM = 8;
constexpr uint32_t kUnsure = (1u << kEvCmdApply) | (1u << kEvCalDone) | (1u << kEvCalFail);

// Registers of the map, for the access checks
const uint32_t kMapped[] = {reg::kId,       reg::kCtrl,     reg::kStatus,     reg::kCmdStatus, reg::kPNomFrac,
                            reg::kPNomInt,  reg::kFrame,    reg::kWin,        reg::kWinGrow,   reg::kGuard,
                            reg::kHoldover, reg::kLock,     reg::kKpAcq,      reg::kKiAcq,     reg::kKpTrk,
                            reg::kKiTrk,    reg::kIMax,     reg::kRecip,      reg::kPhaseCfg,  reg::kDeadtime,
                            reg::kMinPulse, reg::kCalCtrl,  reg::kHopDefault, reg::kHopDelay,  reg::kPhaseErr,
                            reg::kPeriodInt, reg::kPeriodFrac, reg::kInteg,   reg::kFreqEst,   reg::kArrival,
                            reg::kPhaseStatus, reg::kFault, reg::kMissCnt,    reg::kCrcCnt,    reg::kCodeCnt,
                            reg::kWinRejCnt, reg::kSeqJumpCnt, reg::kTdcMissCnt, reg::kCapTs,  reg::kCapSeq,
                            reg::kCapErr,   reg::kEvent,    reg::kEventEn};
const uint32_t kReadOnly[] = {reg::kId,       reg::kStatus,  reg::kCmdStatus, reg::kHopDelay, reg::kPhaseErr,
                              reg::kPeriodInt, reg::kInteg,  reg::kFreqEst,   reg::kArrival,  reg::kPhaseStatus,
                              reg::kCapTs,    reg::kCapSeq,  reg::kCapErr};

// VERSION is left out of the arrays above so that the draws of the seeds stay as they were
bool mapped(uint32_t addr) {
  if ((addr & 0xFFC) == reg::kVersion) return true;
  for (uint32_t a : kMapped) {
    if (a == (addr & 0xFFC)) return true;
  }
  return false;
}

// =============================================================================
// Master stream
// =============================================================================

// The harness master sends a slot every kSlotM periods of kSlotCycles. Each
// frame of the stream is placed in the slot that holds its carrier zero, so
// the stream can take any period and M, and frequency steps, without a long
// offset building up against the harness master.

enum FrameFault : unsigned { kFaultNone, kFaultLost, kFaultCrc, kFaultCode, kFaultCut, kFaultTdc };

struct Command {
  unsigned frame_s = 0;
  unsigned n_new = 0;
  unsigned lead = 0;
};

struct Stream {
  bool running = false;
  double period_cycles = 480;  // carrier period in master cycles
  unsigned m = 16;
  double step_ppm = 0;  // frequency step on top of the master crystal
  unsigned seq0 = 0;
  unsigned n0 = 1;
  unsigned next = 0;   // next frame of the stream
  double next_fs = 0;  // its carrier zero
  std::vector<Command> commands;
  std::map<unsigned, unsigned> jumps;
  std::map<unsigned, FrameFault> faults;
  std::map<unsigned, unsigned> positions;  // bit or chip of a code fault
  unsigned sent = 0, lost = 0;

  double frame_fs(const Master& master) const {
    return m * period_cycles * master.cycle_fs() * (1.0 - step_ppm * 1e-6);
  }

  unsigned seq(unsigned f) const {
    unsigned s = seq0 + f;
    for (const auto& j : jumps) {
      if (j.first <= f) s += j.second;
    }
    return s & 0xFF;
  }

  unsigned n_at(unsigned f) const {
    unsigned n = n0;
    for (const Command& c : commands) {
      if (f >= c.frame_s) n = c.n_new;
    }
    return n;
  }

  bool command_open(unsigned f) const {
    for (const Command& c : commands) {
      if (f < c.frame_s + 2) return true;
    }
    return false;
  }

  void place(const Master& master, unsigned j, FramePlan& p) {
    p.send = false;
    if (!running) return;
    const double z = master.frame_zero_fs(j);
    const double slot = master.frame_zero_fs(j + 1) - z;
    while (next_fs < z) advance(master);
    if (next_fs >= z + slot) return;

    const unsigned f = next;
    p.send = true;
    p.offset_fs = next_fs - z;
    p.frame.seq = seq(f);
    p.frame.n_active = n_at(f);
    for (const Command& c : commands) {
      if (f < c.frame_s && f + c.lead >= c.frame_s) {
        p.frame.cmd_valid = true;
        p.frame.cmd_n_new = c.n_new;
        p.frame.cmd_apply_seq = (seq(f) + c.frame_s - f) & 0xFF;
        break;
      }
    }

    auto it = faults.find(f);
    const FrameFault fault = it == faults.end() ? kFaultNone : it->second;
    const unsigned pos = positions.count(f) ? positions.at(f) : 0;
    switch (fault) {
      case kFaultLost: p.send = false; break;
      case kFaultCrc: {
        // Both chips of one correction or CRC bit keep the line code valid
        const unsigned b = 38 + static_cast<unsigned>(f * 2654435761u >> 7) % 40;
        p.flips = {2 * b, 2 * b + 1};
        break;
      }
      case kFaultCode: {
        // The pair is made high-high, because a low run of 16 cycles inside
        // the frame lets the receiver take a new leading edge (section 4.3)
        const std::vector<uint8_t> bits = encode_bits(p.frame);
        p.flips = {bits[pos] ? 2 * pos + 1 : 2 * pos};
        break;
      }
      case kFaultCut: p.truncate_chips = static_cast<int>(pos); break;
      case kFaultTdc: p.drop_tdc = true; break;
      default: break;
    }
    if (p.send) ++sent;
    else ++lost;
    advance(master);
  }

  void advance(const Master& master) {
    ++next;
    next_fs += frame_fs(master);
  }
};

// =============================================================================
// Soak environment
// =============================================================================

struct Module {
  Bench* bench = nullptr;
  Dut* dut = nullptr;
  unsigned base = 0;
  uint32_t modes = 0;
  uint32_t ctrl = 3;
  int64_t dt_h = 0, dt_l = 0, minp = 0;  // fine steps as written

  // Pulse segment
  int64_t seg_fine = 0;
  double seg_fs = 0;
  double dead_h_fs = 0, dead_l_fs = 0;  // smallest dead time in force over the segment

  // Per-cycle state
  size_t beats_prev = 0;
  unsigned tready_stalls = 0;
  std::vector<std::pair<std::shared_ptr<ApbOp>, int64_t>> ops;
  bool ops_enabled = false;
  int64_t irq_run = 0;
  unsigned irq_bad = 0;
  unsigned apb_bad = 0;

  // Recovery and commands
  double recover_fs = -1;
  bool recover_failed = false;
  int cmd_stuck = 0;
  bool beats_paused = false;
  int64_t bad_beat = -1000;  // cycle by which the last out-of-range beat is taken
  unsigned duty[8] = {0, 0, 0, 0, 0, 0, 0, 0};  // last beat per phase, for the failure notes
};

struct Figures {
  unsigned ops = 0;
  unsigned resets = 0, frame_changes = 0, losses = 0, holdovers = 0, commands = 0, jumps = 0;
  unsigned crc = 0, code = 0, cut = 0, tdc = 0, settings = 0, cal_starts = 0, gate_toggles = 0;
  unsigned freq_steps = 0, async_ops = 0, beats = 0;
  unsigned edges = 0, edge_bad = 0, overlap_bad = 0, relocks = 0;
  double worst_relock = 0;
  double dead_margin = 1e30;
};

class Soak {
 public:
  Soak(Env& e, size_t modules) : env_(e), rng_(e.rng()), size_(modules) {}

  void build();
  void run(unsigned steps);

 private:
  // Setup
  void program(size_t i);
  void draw_settings(size_t i);
  void write_settings(size_t i);
  void install_hooks(size_t i);
  void start_stream(double delay_fs);

  // Operations
  void operation();
  void op_command();
  void op_loss();
  void op_frame_fault();
  void op_jump();
  void op_freq_step();
  void op_settings();
  void op_cal_start();
  void op_gate_toggle();
  void op_reset();
  void op_frame_change();

  // Checks
  void frame();
  void per_cycle(size_t i, Dut& d);
  void check_segment(size_t i, bool reset_after);
  void check_quiet(size_t i);
  void check_lock(size_t i);
  void wait_ops(size_t i);
  void enable_between_frames(size_t i);
  void wait_tx_idle(size_t i);
  void final_checks();

  unsigned draw(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  void note(const char* what, size_t i, unsigned value = 0);
  bool clear_of_commits(double period, double lo, double hi, double margin) const;
  bool clear_of_valleys(double period, double at, double margin) const;
  bool frame_clear(double period) const;
  void draw_frame();
  unsigned fault_position(unsigned first, unsigned count, unsigned cycles_per, double delay_cycles);
  double uniform(double a, double b) { return a + (b - a) * std::uniform_real_distribution<double>(0, 1)(rng_); }
  unsigned next_frame() const { return stream_.next; }
  double period_fs() const { return stream_.period_cycles * master_->cycle_fs(); }
  void recover_all(double t_fs) {
    for (auto& m : mods_) m.recover_fs = std::max(m.recover_fs, t_fs);
  }

  // A module still acquiring has its lock target counted from the end of a later disturbance
  void push_recovery(unsigned frame) {
    const double t = stream_.next_fs + (frame + 1.0 - stream_.next) * stream_.frame_fs(*master_);
    for (auto& m : mods_) {
      if (m.recover_fs >= 0) m.recover_fs = std::max(m.recover_fs, t);
    }
  }
  bool watchdog();

  Env& env_;
  std::mt19937_64 rng_;
  size_t size_;
  std::vector<std::unique_ptr<Bench>> benches_;
  std::vector<Module> mods_;
  Master* master_ = nullptr;
  MasterLink* link_ = nullptr;
  Stream stream_;
  unsigned holdover_limit_ = 4;
  uint32_t event_en_ = 0;
  int64_t watchdog_fs_ = 0;
  bool stuck_ = false;
  bool quiet_ = std::getenv("VP_SOAK_QUIET") != nullptr;  // no operations or accesses, for triage
  bool trace_ = std::getenv("VP_SOAK_TRACE") != nullptr;
  double link_ns_ = 0, hop_ns_ = 0;
  Figures fig_;
};

// =============================================================================
// Servo decisions clear of the reference commit points
// =============================================================================

// The servo stages its word up to SERVO_MAX_CYCLES after a window decision, so
// the model cannot tell which commit point takes a word staged close to one.
// Periods, link delays and fault positions are drawn so that every decision,
// taken from the boundary it belongs to, stays clear of the commit points.
bool Soak::clear_of_commits(double period, double lo, double hi, double margin) const {
  for (double o = lo - margin; o <= hi + margin; o += 1) {
    const double x = std::fmod(o + static_cast<double>(kRefLead), period);
    if (x < 16 || x > period - 97) return false;
  }
  return true;
}

// The gain normalization L counts the valleys up to the report (section 6.2), so
// a report is also kept clear of the valleys
bool Soak::clear_of_valleys(double period, double at, double margin) const {
  const double x = std::fmod(at, period);
  return x > margin && x < period - margin;
}

bool Soak::frame_clear(double period) const {
  const double cycle_ns = kNominalCycleFs / 1e6;
  const double link = link_ns_ / cycle_ns;
  const double hop = hop_ns_ / cycle_ns;
  const double accept0 = link + 936;
  bool ok = clear_of_commits(period, accept0, accept0, 12) && clear_of_commits(period, link + 24, link + 38, 12) &&
            clear_of_valleys(period, accept0, 6);
  if (size_ > 1) {
    const double accept1 = accept0 + 958 + hop;
    const double arrival1 = accept1 - 936;
    ok = ok && clear_of_commits(period, accept1 - hop - 4, accept1 + 4, 12) &&
         clear_of_commits(period, arrival1 + 24, arrival1 + 38, 12) && clear_of_valleys(period, accept1, 6);
  }
  return ok;
}

void Soak::draw_frame() {
  do {
    stream_.period_cycles = 360 + draw(361);
    stream_.m = 6 + draw(11);
  } while (stream_.m * stream_.period_cycles < 2400 || !frame_clear(stream_.period_cycles));
}

// A code fault is reported where it is decoded, so its bit or chip is moved
// until that decision is clear of the commit points too
unsigned Soak::fault_position(unsigned first, unsigned count, unsigned cycles_per, double delay_cycles) {
  const unsigned start = draw(count);
  for (unsigned k = 0; k < count; ++k) {
    const unsigned pos = first + (start + k) % count;
    const double at = delay_cycles + cycles_per * (pos + 1) + 10;
    if (clear_of_commits(stream_.period_cycles, at, at, 24)) return pos;
  }
  return ~0u;
}

// =============================================================================
// Setup
// =============================================================================

void Soak::build() {
  Scenario s;
  s.master_ppm = uniform(-100, 100);
  s.dut_ppm = std::clamp(s.master_ppm + uniform(-150, 150), -100.0, 100.0);
  s.period_cycles = kSlotCycles;
  s.m = kSlotM;
  s.delay_ns = uniform(5, 40);
  s.jitter_ps = 200;
  benches_.push_back(std::make_unique<Bench>(env_, s));
  benches_[0]->create(uniform(0.1, 4.0));
  master_ = benches_[0]->master;
  link_ = benches_[0]->link;
  for (size_t i = 1; i < size_; ++i) {
    Scenario si = s;
    si.dut_ppm = std::clamp(s.master_ppm + uniform(-150, 150), -100.0, 100.0);
    benches_.push_back(std::make_unique<Bench>(env_, si));
    Bench& b = *benches_.back();
    b.dut = &env_.add_dut(si.dut_ppm, uniform(0.1, 4.0));
    b.master = master_;
    hop_ns_ = uniform(5, 40);
    env_.chain(*benches_[i - 1]->dut, *b.dut, hop_ns_, s.jitter_ps);
  }
  link_ns_ = s.delay_ns;
  report.info("master %+.1f ppm, link %.1f ns, hop %.1f ns, modules %zu", s.master_ppm, s.delay_ns, hop_ns_, size_);

  // Stream
  draw_frame();
  stream_.seq0 = draw(256);
  holdover_limit_ = 2 + draw(5);
  link_->hook = [this](unsigned j, FramePlan& p) { stream_.place(*master_, j, p); };

  mods_.resize(size_);
  const unsigned nph = benches_[0]->dut->nph;
  stream_.n0 = 1 + draw(static_cast<unsigned>(size_) * nph + 1);
  for (size_t i = 0; i < size_; ++i) {
    Module& m = mods_[i];
    m.bench = benches_[i].get();
    m.dut = m.bench->dut;
    m.base = static_cast<unsigned>(i) * nph;
    m.modes = draw(256) & ((1u << nph) - 1);
    m.dead_h_fs = m.dead_l_fs = 1e30;
    draw_settings(i);
    install_hooks(i);
  }
  event_en_ = static_cast<uint32_t>(rng_()) & 0x3FFFF & ~kUnsure;
  report.info("period %.0f cycles, M %u, N %u, HOLDOVER_LIMIT %u", stream_.period_cycles, stream_.m, stream_.n0,
              holdover_limit_);

  for (size_t i = 0; i < size_; ++i) {
    env_.reset(*mods_[i].dut, 6);
    program(i);
  }
  start_stream(5 * kUs);
  for (size_t i = 0; i < size_; ++i) env_.write(*mods_[i].dut, reg::kCtrl, mods_[i].ctrl);
  recover_all(static_cast<double>(env_.now_fs()));
  for (auto& m : mods_) m.ops_enabled = true;
}

void Soak::draw_settings(size_t i) {
  Module& m = mods_[i];
  const int64_t one = int64_t{1} << m.dut->fine_w;
  const int64_t t = static_cast<int64_t>(stream_.period_cycles * 0.99) * one;
  do {
    const unsigned pick = draw(4);
    const int64_t reach = pick == 0 ? one : pick == 1 ? 8 * one : 60 * one;
    m.dt_h = static_cast<int64_t>(rng_() % static_cast<uint64_t>(reach));
    m.dt_l = static_cast<int64_t>(rng_() % static_cast<uint64_t>(reach));
    m.minp = static_cast<int64_t>(rng_() % static_cast<uint64_t>(pick == 3 ? 40 * one : 4 * one));
  } while (std::max(m.dt_h, one) + std::max(m.dt_l, one) + 2 * std::max(m.minp, 2 * one) >= t / 2);
}

void Soak::write_settings(size_t i) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  const double one = static_cast<double>(1 << d.fine_w);
  env_.write(d, reg::kDeadtime, static_cast<uint32_t>(m.dt_h | (m.dt_l << 16)));
  env_.write(d, reg::kMinPulse, static_cast<uint32_t>(m.minp));
  env_.write(d, reg::kPhaseCfg, m.base | (m.modes << 8));
  m.dead_h_fs = std::min(m.dead_h_fs, std::max<double>(m.dt_h, one) * d.fine_fs());
  m.dead_l_fs = std::min(m.dead_l_fs, std::max<double>(m.dt_l, one) * d.fine_fs());
}

void Soak::program(size_t i) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  Bench& b = *m.bench;
  b.sc.m = stream_.m;
  b.sc.period_cycles = stream_.period_cycles;

  // Nominal period in local fine steps, with 24 fraction bits
  const double p_nom = stream_.period_cycles * (1 << d.fine_w);
  const uint64_t word = static_cast<uint64_t>(std::llround(p_nom * 16777216.0));
  env_.write(d, reg::kPNomFrac, static_cast<uint32_t>(word & 0xFFFFFF));
  env_.write(d, reg::kPNomInt, static_cast<uint32_t>(word >> 24));
  const unsigned shift = 8 + d.fine_w;
  const double recip = std::round(std::ldexp(1.0, 18 + static_cast<int>(shift)) / static_cast<double>(word >> 24));
  env_.write(d, reg::kRecip, static_cast<uint32_t>(recip) | (shift << 24));
  env_.write(d, reg::kFrame, stream_.m & 0xFF);
  env_.write(d, reg::kHoldover, holdover_limit_);
  env_.write(d, reg::kEventEn, event_en_);
  write_settings(i);

  // Beats of the stream go first, so tready is judged on a queue that only shrinks
  env_.run_until([&] { return d.beats_waiting() == 0; }, 100 * kUs);
  for (unsigned p = 0; p < d.nph; ++p) {
    m.duty[p] = static_cast<unsigned>(rng_() & 0xFFFF);
    d.beat(p, m.duty[p]);
  }
  env_.run_until([&] { return d.beats_waiting() == 0; }, 100 * kUs);
  env_.write(d, reg::kEvent, 0x3FFFF);
  m.cmd_stuck = 0;
}

void Soak::start_stream(double delay_fs) {
  const double at = static_cast<double>(env_.now_fs()) + delay_fs;
  if (!stream_.running || stream_.next_fs < at) stream_.next_fs = at;
  stream_.running = true;
}

void Soak::install_hooks(size_t i) {
  mods_[i].dut->per_cycle.push_back([this, i](Dut& d) { per_cycle(i, d); });
}

// =============================================================================
// Per-cycle checks and traffic
// =============================================================================

void Soak::per_cycle(size_t i, Dut& d) {
  Module& m = mods_[i];
  if (stuck_) return;
  const bool live = !d.in_reset() && d.coarse() >= 0;

  // tready is high in every cycle after the first one out of reset
  if (live && m.beats_prev > 0 && d.beats_waiting() >= m.beats_prev) {
    if (++m.tready_stalls <= 3) {
      report.fail("%s: a waiting beat was not taken in cycle %lld (tready low)", d.name.c_str(),
                  static_cast<long long>(d.coarse()));
    }
  }

  // pready within its bound for the accesses issued here
  for (auto it = m.ops.begin(); it != m.ops.end();) {
    if (it->first->done) {
      const uint32_t a = it->first->addr & 0xFFC;
      const bool want_err = !mapped(a);
      if (it->first->slverr != want_err) {
        ++m.apb_bad;
        report.fail("%s: %s of 0x%03x ends with pslverr %d in cycle %lld", d.name.c_str(),
                    it->first->write ? "write" : "read", a, it->first->slverr,
                    static_cast<long long>(it->first->cycle));
      }
      it = m.ops.erase(it);
      continue;
    }
    if (live && d.edge_index() - it->second > kApbBound) {
      ++m.apb_bad;
      report.fail("%s: access to 0x%03x waits more than %lld cycles (pready low) at cycle %lld", d.name.c_str(),
                  it->first->addr, static_cast<long long>(kApbBound), static_cast<long long>(d.coarse()));
      it->second = d.edge_index();
    }
    ++it;
  }

  // irq against the model's events, with the events the model leaves open excluded
  if (live) {
    uint32_t ev = 0, ev_mask = 0, en = 0, en_mask = 0;
    d.model->expected_read(reg::kEvent, ev, ev_mask);
    d.model->expected_read(reg::kEventEn, en, en_mask);
    const bool want = (ev & en & ~kUnsure) != 0;
    const bool known = want || !(en & kUnsure);
    if (known && d.irq != want) {
      if (++m.irq_run == kIrqSlack && ++m.irq_bad <= 3) {
        report.fail("%s: irq %d for %lld cycles up to cycle %lld, model EVENT 0x%05x EVENT_EN 0x%05x", d.name.c_str(),
                    d.irq, static_cast<long long>(kIrqSlack), static_cast<long long>(d.coarse()), ev, en);
      }
    } else {
      m.irq_run = 0;
    }
  }

  // Duty beats in random bursts, a few with a phase index out of range
  if (live && !m.beats_paused && draw(240) == 0) {
    const unsigned burst = 1 + draw(6);
    for (unsigned n = 0; n < burst; ++n) {
      unsigned index = draw(d.nph);
      if (draw(64) == 0) index = d.nph + draw(256 - d.nph);
      unsigned duty = static_cast<unsigned>(rng_() & 0xFFFF);
      const unsigned pick = draw(8);
      if (pick == 0) duty = 0;
      if (pick == 1) duty = 0xFFFF;
      if (pick == 2) duty = draw(1500);
      if (pick == 3) duty = 0xFFFF - draw(1500);
      d.beat(index, duty);
      if (index >= d.nph) m.bad_beat = d.coarse() + static_cast<int64_t>(d.beats_waiting());
      if (trace_ && index >= d.nph) {
        std::printf("  beat %s index %u queued cycle %lld, %zu waiting\n", d.name.c_str(), index,
                    static_cast<long long>(d.coarse()), d.beats_waiting());
      }
      if (index < 8) m.duty[index] = duty;
      ++fig_.beats;
    }
  }
  m.beats_prev = d.beats_waiting();

  // Register traffic at random cycles, events arriving included
  if (live && m.ops_enabled && !quiet_ && m.ops.size() < 2 && draw(1200) == 0) {
    std::shared_ptr<ApbOp> op;
    // The servo loads the capture and sets LOCK up to SERVO_MAX_CYCLES after a
    // decision, a cycle the model cannot place, so those two bits are not
    // cleared close to a decision
    uint32_t clear = static_cast<uint32_t>(rng_()) & 0x3FFFF;
    const auto& windows = d.model->windows();
    const int64_t since = windows.empty() ? 1 << 20 : d.coarse() - windows.back().outcome_cycle;
    if (d.model->window_open() || since < kServoMax + 40) clear &= ~((1u << kEvCap) | (1u << kEvLock));
    if (d.coarse() < m.bad_beat + 16) clear &= ~(1u << kEvAxisErr);
    switch (draw(8)) {
      case 0:
      case 1: op = d.apb(true, reg::kEvent, clear, 1 + draw(15)); break;
      case 2: op = d.apb(true, reg::kMissCnt + 4 * draw(6), static_cast<uint32_t>(rng_()), draw(16)); break;
      case 3: op = d.apb(false, kMapped[draw(sizeof(kMapped) / sizeof(kMapped[0]))]); break;
      case 4: {
        uint32_t a = 0;
        do {
          a = 4 * draw(1024);
        } while (mapped(a));
        op = d.apb(draw(2) != 0, a, static_cast<uint32_t>(rng_()));
        break;
      }
      case 5:
        op = d.apb(true, kReadOnly[draw(sizeof(kReadOnly) / sizeof(kReadOnly[0]))], static_cast<uint32_t>(rng_()));
        break;
      case 6: op = d.apb(true, reg::kFault, static_cast<uint32_t>(rng_())); break;
      default: op = d.apb(false, reg::kEvent); break;
    }
    if (trace_) {
      std::printf("  apb %s %s 0x%03x data 0x%08x strb %x cycle %lld\n", d.name.c_str(), op->write ? "write" : "read",
                  op->addr, op->data, op->strb, static_cast<long long>(d.coarse()));
    }
    m.ops.push_back({op, d.edge_index()});
    ++fig_.async_ops;
  }
}

// =============================================================================
// Operations
// =============================================================================

void Soak::note(const char* what, size_t i, unsigned value) {
  if (!trace_) return;
  std::printf("  op %-10s %s value %u cycle %lld stream frame %u\n", what, mods_[i].dut->name.c_str(), value,
              static_cast<long long>(mods_[i].dut->coarse()), stream_.next);
}

void Soak::operation() {
  const unsigned pick = draw(100);
  ++fig_.ops;
  if (pick < 16) op_command();
  else if (pick < 26) op_frame_fault();
  else if (pick < 33) op_loss();
  else if (pick < 38) op_jump();
  else if (pick < 46) op_freq_step();
  else if (pick < 60) op_settings();
  else if (pick < 65) op_cal_start();
  else if (pick < 69) op_gate_toggle();
  else if (pick < 72) op_reset();
  else if (pick < 75) op_frame_change();
  else --fig_.ops;
}

void Soak::op_command() {
  const unsigned nph = mods_[0].dut->nph;
  const unsigned span = static_cast<unsigned>(size_) * nph;
  unsigned n_new = draw(8) == 0 ? 32 : 1 + draw(span + 1);
  const unsigned lead = 1 + draw(4);
  const unsigned frame_s = next_frame() + 1 + lead + draw(3);
  if (n_new == stream_.n_at(frame_s)) n_new = n_new % span + 1;
  stream_.commands.push_back({frame_s, n_new, lead});
  note("command", 0, n_new * 1000 + frame_s);
  ++fig_.commands;
}

void Soak::op_frame_fault() {
  static const FrameFault kinds[] = {kFaultCrc, kFaultCode, kFaultCut, kFaultTdc};
  FrameFault k = kinds[draw(4)];
  const unsigned f = next_frame() + 1 + draw(3);
  const double link = link_ns_ / (kNominalCycleFs / 1e6);
  unsigned pos = 0;
  if (k == kFaultCode) pos = fault_position(4, 72, kBitCycles, link);
  if (k == kFaultCut) pos = fault_position(20, 120, kChipCycles, link);
  if (pos == ~0u) k = kFaultCrc;
  stream_.faults[f] = k;
  stream_.positions[f] = pos;
  push_recovery(f);
  note("fault", 0, k * 100000 + f * 100 + pos % 100);
  fig_.crc += k == kFaultCrc;
  fig_.code += k == kFaultCode;
  fig_.cut += k == kFaultCut;
  fig_.tdc += k == kFaultTdc;
}

// A run of lost frames: shorter than HOLDOVER_LIMIT gives holdover, longer gives LOS
void Soak::op_loss() {
  const unsigned first = next_frame() + 1;
  const unsigned count = 1 + draw(holdover_limit_ + 3);
  for (unsigned f = first; f < first + count; ++f) stream_.faults[f] = kFaultLost;
  note("loss", 0, first * 100 + count);

  // Half of the runs carry a command whose S falls inside them, so it applies in holdover or LOS
  if (draw(2) == 0) {
    const unsigned nph = mods_[0].dut->nph;
    const unsigned span = static_cast<unsigned>(size_) * nph;
    const unsigned frame_s = first + draw(count);
    unsigned n_new = 1 + draw(span + 1);
    if (n_new == stream_.n_at(frame_s)) n_new = n_new % span + 1;
    stream_.commands.push_back({frame_s, n_new, std::min(4u, frame_s - next_frame())});
    note("command", 0, n_new * 1000 + frame_s);
    ++fig_.commands;
  }
  if (count >= holdover_limit_) ++fig_.losses;
  else ++fig_.holdovers;

  // Lock must be back within the target from the first frame after the run
  const double back = stream_.next_fs + (first + count - stream_.next) * stream_.frame_fs(*master_);
  for (auto& m : mods_) m.recover_fs = std::max(m.recover_fs, back);
}

void Soak::op_jump() {
  const unsigned amount = 2 + draw(250);
  const unsigned f = next_frame() + 1 + draw(3);
  stream_.jumps[f] = amount;
  push_recovery(f);
  note("jump", 0, amount);
  ++fig_.jumps;
}

// The master's frequency moves within the crystal limits
void Soak::op_freq_step() {
  const double dut_ppm = benches_[0]->sc.dut_ppm;
  const double master = benches_[0]->sc.master_ppm;
  double step = 0;
  do {
    step = uniform(-60, 60);
  } while (std::fabs(master + step - dut_ppm) > 200);
  stream_.step_ppm = step;
  push_recovery(next_frame());
  note("freq", 0, static_cast<unsigned>(step + 100));
  ++fig_.freq_steps;
}

void Soak::op_settings() {
  const size_t i = draw(static_cast<unsigned>(size_));
  draw_settings(i);
  if (draw(3) == 0) mods_[i].modes = draw(256) & ((1u << mods_[i].dut->nph) - 1);
  env_.run_cycles(*mods_[i].dut, draw(static_cast<unsigned>(stream_.period_cycles * 4)));
  write_settings(i);
  note("settings", i);
  ++fig_.settings;
}

void Soak::op_cal_start() {
  const size_t i = draw(static_cast<unsigned>(size_));
  Dut& d = *mods_[i].dut;
  const uint32_t log2 = draw(4) == 0 ? draw(8) : 3;
  const uint32_t retry = draw(4) == 0 ? draw(16) : 8;
  const uint32_t timeout = draw(4) == 0 ? 256 + draw(4096) : 2048;
  env_.run_cycles(d, draw(static_cast<unsigned>(stream_.m * stream_.period_cycles)));
  env_.write(d, reg::kCalCtrl, 1u | (log2 << 1) | (retry << 4) | (timeout << 16));
  note("cal_start", i);
  ++fig_.cal_starts;
}

void Soak::op_gate_toggle() {
  const size_t i = draw(static_cast<unsigned>(size_));
  Dut& d = *mods_[i].dut;
  env_.write(d, reg::kCtrl, 1);
  note("gate_off", i);
  env_.run_cycles(d, static_cast<int64_t>(stream_.period_cycles * (1 + draw(3))) + draw(480));
  env_.write(d, reg::kCtrl, 3);
  ++fig_.gate_toggles;
}

void Soak::op_reset() {
  const size_t i = draw(static_cast<unsigned>(size_));
  Module& m = mods_[i];
  Dut& d = *m.dut;
  env_.run_cycles(d, draw(static_cast<unsigned>(stream_.m * stream_.period_cycles)));
  m.ops_enabled = false;
  wait_ops(i);
  wait_tx_idle(i);
  check_segment(i, true);
  note("reset", i);
  env_.reset(d, 1 + draw(40));
  m.seg_fine = 0;
  m.seg_fs = static_cast<double>(env_.now_fs());
  program(i);
  enable_between_frames(i);
  m.ops_enabled = true;

  // The module below loses its frames too, and a loss already drawn may end later
  for (size_t k = i; k < size_; ++k) {
    mods_[k].recover_fs = std::max(mods_[k].recover_fs, static_cast<double>(env_.now_fs()));
  }
  ++fig_.resets;
}

// New carrier period and M: every module is disabled, reprogrammed and enabled
void Soak::op_frame_change() {
  for (size_t i = 0; i < size_; ++i) {
    mods_[i].ops_enabled = false;
    wait_ops(i);
    wait_tx_idle(i);

    // A cleared EN abandons a servo update in progress (section 15), at a cycle the
    // model cannot place, so EN is cleared away from the window decisions
    Dut& d = *mods_[i].dut;
    const BlockModel& model = *d.model;
    env_.run_until(
        [&] {
          const int64_t since = model.windows().empty() ? 1 << 20 : d.coarse() - model.windows().back().outcome_cycle;
          return !model.window_open() && since > kServoMax + 40;
        },
        200 * kUs);
    env_.write(d, reg::kCtrl, 0);
  }
  draw_frame();
  note("frame", 0, static_cast<unsigned>(stream_.period_cycles) * 1000 + stream_.m);
  for (size_t i = 0; i < size_; ++i) {
    check_segment(i, false);
    draw_settings(i);
    program(i);
  }
  start_stream(5 * kUs);
  for (size_t i = 0; i < size_; ++i) {
    enable_between_frames(i);
    mods_[i].ops_enabled = true;
  }
  recover_all(static_cast<double>(env_.now_fs()));
  report.info("frame change: period %.0f cycles, M %u", stream_.period_cycles, stream_.m);
  ++fig_.frame_changes;
}

// =============================================================================
// Checks
// =============================================================================

void Soak::wait_ops(size_t i) {
  Module& m = mods_[i];
  const bool ok = env_.run_until(
      [&] {
        for (const auto& op : m.ops) {
          if (!op.first->done) return false;
        }
        return true;
      },
      10 * kUs);
  if (!ok) report.fail("%s: an access never completes (pready)", m.dut->name.c_str());
  env_.run_cycles(*m.dut, 2);
}

// A module is enabled again between frames. With the enable rising inside a
// frame, the partial frame that the harness gives the model and the RTL's
// CODE_ERR still disagree in some runs. A module below also waits while the
// module above receives a frame, because the frame it forwards could otherwise
// start inside the front end's wake-up time, where the RTL sees it whole and
// the harness gives the model a partial frame.
void Soak::enable_between_frames(size_t i) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  std::vector<const Line*> lines = {d.up_line};
  if (i > 0) lines.push_back(mods_[i - 1].dut->up_line);
  auto busy = [&] {
    const int64_t t = env_.now_fs();
    for (const Line* line : lines) {
      const size_t n = line->frames.size();
      for (size_t k = n > 4 ? n - 4 : 0; k < n; ++k) {
        const LinkFrame& f = line->frames[k];
        if (f.lead_fs - 200 * kNs <= t && (!f.complete || t <= f.end_fs + 200 * kNs)) return true;
      }
    }
    return false;
  };
  env_.run_until([&] { return !busy(); }, 100 * kUs);
  env_.write(d, reg::kCtrl, m.ctrl);
}

// The harness completes a frame on dn_tx only when its sender finishes it, so a
// module is reset or disabled only while it sends nothing downstream
void Soak::wait_tx_idle(size_t i) {
  const TxPort* port = mods_[i].dut->dn_tx_port;
  if (!port) return;
  env_.run_until([&] { return port->frame < 0; }, 100 * kUs);
  env_.run_cycles(*mods_[i].dut, 2);
}

// Gate edges against the model and dead times over the segment that ends now
void Soak::check_segment(size_t i, bool reset_after) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  Bench& b = *m.bench;
  const BlockModel& model = *d.model;

  // End clear of predicted edges, so no edge is split between segments
  int64_t to = b.fine_now() - (int64_t{600} << d.fine_w);
  for (bool moved = true; moved;) {
    moved = false;
    for (const auto& leg : model.leg_edges()) {
      for (const LegEdge& e : leg) {
        if (std::llabs(e.t - to) <= 3) {
          to -= 4;
          moved = true;
        }
      }
    }
  }
  if (to > m.seg_fine) {
    unsigned compared = 0;
    const unsigned bad = b.check_pulses(m.seg_fine, to, &compared);
    fig_.edges += compared;
    fig_.edge_bad += bad;
    if (bad) {
      report.info("%s: DT_H %lld DT_L %lld MIN_PULSE %lld MODE 0x%02x, last duties %04x %04x %04x %04x",
                  d.name.c_str(), static_cast<long long>(m.dt_h), static_cast<long long>(m.dt_l),
                  static_cast<long long>(m.minp), m.modes, m.duty[0], m.duty[1], m.duty[2], m.duty[3]);
    }
  }
  const double to_fs = reset_after ? static_cast<double>(env_.now_fs()) : d.fine_to_fs(to);
  double dh = 0, dl = 0;
  fig_.overlap_bad += b.check_overlap(static_cast<int64_t>(m.seg_fs), static_cast<int64_t>(to_fs), &dh, &dl);
  if (dh < m.dead_h_fs - 1) {
    ++fig_.overlap_bad;
    report.fail("%s: high side on %.1f ps after its low side went off, dead time %.1f ps, before %.0f fs",
                d.name.c_str(), dh / 1e3, m.dead_h_fs / 1e3, to_fs);
  }
  if (dl < m.dead_l_fs - 1) {
    ++fig_.overlap_bad;
    report.fail("%s: low side on %.1f ps after its high side went off, dead time %.1f ps, before %.0f fs",
                d.name.c_str(), dl / 1e3, m.dead_l_fs / 1e3, to_fs);
  }
  if (dh < 1e29) fig_.dead_margin = std::min(fig_.dead_margin, dh - m.dead_h_fs);
  if (dl < 1e29) fig_.dead_margin = std::min(fig_.dead_margin, dl - m.dead_l_fs);

  // Next segment
  const double one = static_cast<double>(1 << d.fine_w);
  m.seg_fine = to;
  m.seg_fs = to_fs;
  m.dead_h_fs = std::max<double>(m.dt_h, one) * d.fine_fs();
  m.dead_l_fs = std::max<double>(m.dt_l, one) * d.fine_fs();
}

// irq and the command state at a quiet point after a window
void Soak::check_quiet(size_t i) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  const uint32_t ev = env_.read(d, reg::kEvent);
  const uint32_t en = env_.read(d, reg::kEventEn);
  env_.run_cycles(d, 2);
  const uint32_t ev2 = env_.read(d, reg::kEvent);
  if (ev == ev2) {
    CHECK(d.irq == ((ev & en) != 0), "%s: irq %d with EVENT 0x%05x and EVENT_EN 0x%05x at cycle %lld",
          d.name.c_str(), d.irq, ev, en, static_cast<long long>(d.coarse()));
  }

  // A command whose sequence has been reached must not stay pending
  const uint32_t st = env_.read(d, reg::kStatus);
  const uint32_t cmd = env_.read(d, reg::kCmdStatus);
  const unsigned state = st & 7;
  const unsigned ahead = (((cmd >> 16) & 0xFF) - ((st >> 16) & 0xFF)) & 0xFF;
  if ((state == kTrack || state == kHoldover) && (cmd & 1) && (ahead == 0 || ahead >= 128)) {
    if (++m.cmd_stuck == 2) {
      report.fail("%s: command N %u at sequence %u still pending at sequence %u, cycle %lld", d.name.c_str(),
                  (cmd >> 8) & 0x3F, (cmd >> 16) & 0xFF, (st >> 16) & 0xFF, static_cast<long long>(d.coarse()));
    }
  } else {
    m.cmd_stuck = 0;
  }
}

// Lock regained within the target after the last disturbance
void Soak::check_lock(size_t i) {
  Module& m = mods_[i];
  Dut& d = *m.dut;
  if (m.recover_fs < 0) return;
  const double now = static_cast<double>(env_.now_fs());
  if (now < m.recover_fs) return;

  // A module that rides through in holdover is judged once LOS would have come
  const double settle = m.recover_fs + (holdover_limit_ + 2) * stream_.frame_fs(*master_);
  const bool locked = (env_.read(d, reg::kStatus) & 8) && d.model->locked();
  if (locked && now >= settle) {
    const double at = static_cast<double>(d.edge_fs(d.model->lock_cycle() + d.origin() + 1));
    const double periods = std::max(0.0, at - m.recover_fs) / period_fs();
    fig_.worst_relock = std::max(fig_.worst_relock, periods);
    ++fig_.relocks;
    if (periods > kLockTarget && !m.recover_failed) {
      report.fail("%s: locked %.0f periods after the disturbance ended (target %.0f), cycle %lld", d.name.c_str(),
                  periods, kLockTarget, static_cast<long long>(d.coarse()));
    }
    m.recover_fs = -1;
    m.recover_failed = false;
    return;
  }
  if (now > m.recover_fs && (now - m.recover_fs) / period_fs() > kLockTarget && !m.recover_failed) {
    m.recover_failed = true;
    report.fail("%s: not locked %.0f periods after the disturbance ended (state %s in the model), cycle %lld",
                d.name.c_str(), (now - m.recover_fs) / period_fs(), state_name(d.model->state()),
                static_cast<long long>(d.coarse()));
  }
}

bool Soak::watchdog() {
  if (env_.now_fs() < watchdog_fs_) return false;
  stuck_ = true;
  report.fail("watchdog: the run passed its cycle budget at %.3f ms", static_cast<double>(env_.now_fs()) / 1e12);
  return true;
}

// One frame of the stream. Every module is compared with its model at the quiet
// point after its window, then the staged period word once it is committed.
void Soak::frame() {
  const unsigned start = stream_.next;
  const int64_t limit = static_cast<int64_t>(4 * stream_.frame_fs(*master_)) + 200 * kUs;
  for (size_t i = 0; i < size_; ++i) {
    Dut& d = *mods_[i].dut;
    const BlockModel& model = *d.model;
    const size_t seen = model.windows().size();
    auto idle = [&] { return model.state() == kLos || model.state() == kOff || !model.stepped(); };
    if (!env_.run_until([&] { return model.windows().size() > seen || idle(); }, limit)) {
      report.fail("%s: no window outcome within %.0f us (state %s), cycle %lld", d.name.c_str(), limit / 1e9,
                  state_name(model.state()), static_cast<long long>(d.coarse()));
      continue;
    }
    if (model.windows().size() == seen) env_.run_cycles(d, 2000);

    // AXIS_ERR follows a dropped beat by a cycle or two that section 9 leaves
    // open, so no beat is taken while the registers are compared
    mods_[i].beats_paused = true;
    env_.run_cycles(d, 160);
    env_.run_until([&] { return d.beats_waiting() == 0; }, 10 * kUs);
    env_.run_cycles(d, 4);

    // A step reaches PHASE_ERR and ARRIVAL up to R + 11 (section 6.3), so no frame
    // may end on the up line within the last 100 cycles
    const Line* line = d.up_line;
    env_.run_until(
        [&] {
          const int64_t t = env_.now_fs();
          const int64_t settle = static_cast<int64_t>(100 * d.cycle_fs());
          const size_t n = line->frames.size();
          for (size_t k = n > 4 ? n - 4 : 0; k < n; ++k) {
            const LinkFrame& f = line->frames[k];
            if (f.lead_fs <= t && (!f.complete || t <= f.end_fs + settle)) return false;
          }
          return true;
        },
        20 * kUs);
    const unsigned before = report.errors;
    env_.check_registers(d, "after window");
    const uint32_t ev = env_.read(d, reg::kEvent);
    if (ev) env_.write(d, reg::kEvent, ev);
    check_quiet(i);
    check_lock(i);
    mods_[i].beats_paused = false;
    if (report.errors != before) {
      uint32_t want = 0, mask = 0;
      model.expected_read(reg::kStatus, want, mask);
      report.info("%s: stream frame %u next, state %s, window outcome %d, STATUS 0x%08x, model 0x%08x",
                  d.name.c_str(), stream_.next, state_name(model.state()),
                  model.windows().empty() ? -1 : model.windows().back().outcome, env_.read(d, reg::kStatus), want);
    }
  }

  // Period word once the staged word has been committed
  env_.run_cycles(*mods_[0].dut, static_cast<int64_t>(3.5 * stream_.period_cycles));
  for (size_t i = 0; i < size_; ++i) {
    Dut& d = *mods_[i].dut;
    for (uint32_t a : {reg::kPeriodInt, reg::kPeriodFrac}) {
      uint32_t want = 0, mask = 0;
      d.model->expected_read(a, want, mask);
      const uint32_t got = env_.read(d, a);
      CHECK(((got ^ want) & mask) == 0, "%s: %s reads 0x%08x, model 0x%08x, cycle %lld", d.name.c_str(),
            a == reg::kPeriodInt ? "PERIOD_INT" : "PERIOD_FRAC", got, want, static_cast<long long>(d.coarse()));
    }
  }

  // One step is one frame of the stream, also while no window runs
  if (!env_.run_until([&] { return stream_.next > start; }, limit)) {
    report.fail("the stream does not advance past frame %u", start);
  }
}

void Soak::final_checks() {
  const unsigned last = stream_.next;
  const unsigned n = stream_.n_at(last);
  for (size_t i = 0; i < size_; ++i) {
    Module& m = mods_[i];
    Dut& d = *m.dut;
    const uint32_t st = env_.read(d, reg::kStatus);
    const uint32_t cmd = env_.read(d, reg::kCmdStatus);
    const uint32_t ps = env_.read(d, reg::kPhaseStatus);
    uint32_t want_active = 0;
    for (unsigned p = 0; p < d.nph; ++p) {
      if (m.base + p < n) want_active |= 1u << p;
    }
    CHECK((st & 7) == kTrack && (st & 8), "%s: state %s, LOCKED %u at the end", d.name.c_str(), state_name(st & 7),
          (st >> 3) & 1);
    CHECK(((st >> 8) & 0x3F) == n, "%s: N %u at the end, master N %u", d.name.c_str(), (st >> 8) & 0x3F, n);
    CHECK(!(cmd & 1), "%s: a command is still pending at the end (CMD_STATUS 0x%08x)", d.name.c_str(), cmd);
    CHECK((ps & 0xFF) == want_active, "%s: ACTIVE 0x%02x at the end, expected 0x%02x", d.name.c_str(), ps & 0xFF,
          want_active);
    CHECK(((ps >> 8) & 0xFF) == want_active, "%s: RUNNING 0x%02x at the end, expected 0x%02x", d.name.c_str(),
          (ps >> 8) & 0xFF, want_active);
    CHECK(m.apb_bad == 0, "%s: %u access errors", d.name.c_str(), m.apb_bad);
    CHECK(m.tready_stalls == 0, "%s: %u cycles with a waiting beat not taken", d.name.c_str(), m.tready_stalls);
    CHECK(m.irq_bad == 0, "%s: irq differed from the events %u times", d.name.c_str(), m.irq_bad);
  }
}

// =============================================================================
// Run
// =============================================================================

void Soak::run(unsigned steps) {
  // Cycle watchdog: two of the longest frames per step, with room for the tail
  const double budget = (steps + 3.0 * kTailFrames + 40) * 2 * 16 * 720;
  watchdog_fs_ = env_.now_fs() + static_cast<int64_t>(budget * master_->cycle_fs());

  for (unsigned step = 0; step < steps; ++step) {
    if (watchdog()) return;

    // Disturbances start once the first lock is in
    const bool settled = step >= 12;
    if (settled && !quiet_ && draw(5) < 3) operation();
    frame();
    if (step % 6 == 5) {
      for (size_t i = 0; i < size_; ++i) check_segment(i, false);
    }
  }

  // Quiet tail: every command applied, every module locked
  for (auto& m : mods_) m.ops_enabled = false;
  for (size_t i = 0; i < size_; ++i) wait_ops(i);
  unsigned tail = 0;
  while (tail < kTailFrames || stream_.command_open(stream_.next) || stream_.faults.lower_bound(stream_.next) !=
                                                                          stream_.faults.end()) {
    if (watchdog()) return;
    frame();
    ++tail;
  }
  for (unsigned k = 0; k < 2 * kTailFrames; ++k) {
    bool all = true;
    for (auto& m : mods_) all = all && m.recover_fs < 0;
    if (all) break;
    if (watchdog()) return;
    frame();
  }

  // Added phases of a re-spread start only in period k_a + D (section 8.3),
  // which can lie some tens of periods after the last command's boundary
  auto starting = [&] {
    for (const auto& m : mods_) {
      const BlockModel& model = *m.dut->model;
      if (model.respreads().empty() || model.valleys().empty()) continue;
      const int64_t start = model.respreads().back().k_start;
      if (start >= 0 && model.valleys().back().index <= start + 2) return true;
    }
    return false;
  };
  for (unsigned k = 0; k < 2 * kTailFrames && starting(); ++k) {
    if (watchdog()) return;
    frame();
  }
  for (size_t i = 0; i < size_; ++i) check_segment(i, false);
  final_checks();

  report.figure("soak_operations", fig_.ops, "");
  report.figure("soak_commands", fig_.commands, "");
  report.figure("soak_losses_to_los", fig_.losses, "");
  report.figure("soak_holdovers", fig_.holdovers, "");
  report.figure("soak_crc_errors", fig_.crc, "frames");
  report.figure("soak_code_violations", fig_.code, "frames");
  report.figure("soak_truncated_frames", fig_.cut, "frames");
  report.figure("soak_tdc_misses", fig_.tdc, "frames");
  report.figure("soak_seq_jumps", fig_.jumps, "");
  report.figure("soak_freq_steps", fig_.freq_steps, "");
  report.figure("soak_setting_changes", fig_.settings, "");
  report.figure("soak_cal_starts", fig_.cal_starts, "");
  report.figure("soak_gate_toggles", fig_.gate_toggles, "");
  report.figure("soak_resets", fig_.resets, "");
  report.figure("soak_frame_changes", fig_.frame_changes, "period and M");
  report.figure("soak_async_accesses", fig_.async_ops, "");
  report.figure("soak_beats", fig_.beats, "");
  report.figure("soak_frames_sent", stream_.sent, "");
  report.figure("soak_frames_lost", stream_.lost, "");
  report.figure("soak_edges_compared", fig_.edges, "edges");
  report.figure("soak_edge_mismatches", fig_.edge_bad, "edges");
  report.figure("soak_overlap_errors", fig_.overlap_bad, "");
  report.figure("soak_dead_time_margin_min", fig_.dead_margin / 1e3, "ps");
  report.figure("soak_relocks", fig_.relocks, "");
  report.figure("soak_worst_relock", fig_.worst_relock, "periods");
  CHECK(fig_.edges > 1000, "only %u edges compared", fig_.edges);
  CHECK(fig_.edge_bad == 0, "%u gate edges differ from the model", fig_.edge_bad);
  CHECK(fig_.overlap_bad == 0, "%u overlap or dead-time errors", fig_.overlap_bad);
}

// =============================================================================
// Tests
// =============================================================================

// Steps are module frames; the counts keep each run under five minutes at the shipped build.
// VP_SOAK_STEPS sets another count for longer runs outside CI.
unsigned step_count(unsigned count) {
  const char* text = std::getenv("VP_SOAK_STEPS");
  return text ? static_cast<unsigned>(std::strtoul(text, nullptr, 10)) : count;
}

void soak_single(Env& env) {
  Soak s(env, 1);
  s.build();
  s.run(step_count(400));
}

void soak_chain2(Env& env) {
  Soak s(env, 2);
  s.build();
  s.run(step_count(240));
}

Register r1("soak_single", soak_single);
Register r2("soak_chain2", soak_chain2);

}  // namespace

}  // namespace vp
