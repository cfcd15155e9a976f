// =============================================================================
// tb_planner.cpp : unit testbench of the planner
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvp_planner_tb.h"
#include "planner_model.h"
#include "verilated.h"

using planner_model::Command;
using planner_model::FrameReport;
using planner_model::Planner;
using planner_model::Record;
using planner_model::RecordOut;

// =============================================================================
// Settings
// =============================================================================

constexpr int kStOff      = 0;
constexpr int kStAcquire  = 1;
constexpr int kStTrack    = 2;
constexpr int kStHoldover = 3;

constexpr int kEvApply = 4;
constexpr int kEvLate  = 5;
constexpr int kEvDrop  = 6;

constexpr int kOffLatency   = 8;   // record to offsets
constexpr int kEventSlack   = 16;
constexpr int kFailPrintMax = 80;

// =============================================================================
// Bench
// =============================================================================

struct Report {
  FrameReport frame;
  bool        jump    = false;
  int         new_seq = 0;
};

struct ExpectedEvent {
  int         bit;
  long        from, to;
  std::string what;
  bool        matched = false;
};

struct SeenEvent {
  int  bit;
  long cycle;
  bool matched = false;
};

class Bench {
 public:
  Bench(int argc, char **argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    top_ = std::make_unique<Vvp_planner_tb>(ctx_.get());
    for (int i = 1; i < argc; ++i) {
      if (!std::strncmp(argv[i], "+seed=", 6)) seed_ = std::strtoul(argv[i] + 6, nullptr, 0);
      if (!std::strcmp(argv[i], "+trace")) trace_ = true;
    }
    rng_.seed(seed_ * 0x9E3779B97F4A7C15ull + 5);
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    fine_w_ = top_->fine_w_o;
    nph_ = top_->nph_o;
  }

  int fine_w() const { return fine_w_; }
  int nph() const { return nph_; }

  long irand(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void fail(const std::string &msg) {
    if (fails_ < kFailPrintMax)
      std::printf("FAIL [%s] cycle %ld period %ld: %s\n", test_.c_str(), cycle_, model_->period(),
                  msg.c_str());
    ++fails_;
    ++test_fails_[test_];
  }

  // ===========================================================================
  // Clock
  // ===========================================================================

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    if (top_->rst_ni) observe();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->rec_valid_i = 0;
    top_->boundary_i = 0;
    top_->rpt_valid_i = 0;
  }

  void observe() {
    uint32_t ev = top_->events_o;
    for (int bit = 0; bit < 18; ++bit) {
      if (!((ev >> bit) & 1)) continue;
      if (bit == kEvApply || bit == kEvLate || bit == kEvDrop)
        seen_events_.push_back({bit, cycle_});
      else
        fail("event bit " + std::to_string(bit) + " raised by the planner");
    }
    if (top_->off_valid_o) {
      if (!off_expected_) {
        fail("off_valid_o without a record");
      } else if (cycle_ - rec_cycle_ > kOffLatency) {
        fail("off_valid_o " + std::to_string(cycle_ - rec_cycle_) + " cycles after the record");
      } else {
        compare_offsets();
      }
      off_expected_ = false;
    }
  }

  void compare_offsets() {
    char b[256];
    for (int i = 0; i < nph_; ++i) {
      const auto &want = expected_.phase[i];
      bool active = (top_->active_o >> i) & 1;
      uint32_t off = top_->off_o[i];
      if (active != want.active) {
        std::snprintf(b, sizeof b, "phase %d (g=%d) active %d expected %d (N=%d T=%u)", i,
                      base_ + i, active, want.active, model_->n(), rec_.p_int);
        fail(b);
        continue;
      }
      if (!active) continue;
      if (static_cast<int64_t>(off) == want.off) continue;
      if (want.tie && static_cast<int64_t>(off) == want.off_alt) {
        model_->take_tie(i, off);
        ++ties_;
        continue;
      }
      std::snprintf(b, sizeof b, "phase %d (g=%d) offset %u expected %lld (N=%d T=%u exact %.3f)",
                    i, base_ + i, off, static_cast<long long>(want.off), model_->n(), rec_.p_int,
                    model_->n() ? static_cast<double>(base_ + i) * rec_.p_int / model_->n() : 0.0);
      fail(b);
      model_->take_tie(i, off);
    }
    for (int i = 0; i < nph_; ++i) {
      bool both = ((last_active_ >> i) & 1) && ((top_->active_o >> i) & 1);
      if (both && last_off_[i] != static_cast<int64_t>(top_->off_o[i])) last_move_ = model_->period();
    }
    last_active_ = top_->active_o;
    for (int i = 0; i < nph_; ++i) last_off_[i] = top_->off_o[i];
    check_order();
  }

  // Active phases keep their order and never collide
  void check_order() {
    int64_t prev = -1;
    for (int i = 0; i < nph_; ++i) {
      if (!((last_active_ >> i) & 1)) continue;
      int64_t off = last_off_[i];
      if (off <= prev) fail("active offsets out of order or equal at phase " + std::to_string(i));
      if (off >= rec_.p_int) fail("offset not below T at phase " + std::to_string(i));
      prev = off;
    }
  }

  // ===========================================================================
  // Setup
  // ===========================================================================

  void reset(int base, int m) {
    top_->rst_ni = 0;
    top_->eval();
    top_->test_en_i = 0;
    top_->rec_valid_i = 0;
    top_->boundary_i = 0;
    top_->rpt_valid_i = 0;
    top_->locked_i = 0;
    top_->state_i = kStAcquire;
    set_base(base);
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    model_ = std::make_unique<Planner>(nph_, base);
    model_->set_acquire(true);
    m_ = m;
    pidx_ = 0;
    seq_ = static_cast<int>(irand(0, 255));
    top_->seq_i = seq_;
    z_ = static_cast<uint64_t>(irand(0, 0xFFFFFFFF)) << 24;
    p_int_ = static_cast<uint32_t>(irand(240, 4800)) << fine_w_;
    p_frac_ = static_cast<uint32_t>(irand(0, 0xFFFFFF));
    state_ = kStAcquire;
    tick();
    tick();
  }

  void set_base(int base) {
    base_ = base;
    top_->phase_base_i = base;
    if (model_) model_->set_base(base);
  }

  void set_state(int state, bool locked) {
    state_ = state;
    top_->state_i = state;
    top_->locked_i = locked;
    model_->set_acquire(state == kStAcquire || !locked);
    if (state == kStOff) model_->enter_off();
  }

  void set_period(uint32_t p_int) { p_int_ = p_int; }
  uint32_t period_int() const { return p_int_; }

  // ===========================================================================
  // One reference period
  // ===========================================================================

  // Runs the slot of record k: record, boundary, reports
  RecordOut slot(const std::vector<Report> &reports, int length = 100) {
    Record rec;
    uint64_t p = (static_cast<uint64_t>(p_int_) << 24) | p_frac_;
    rec.z_cur = static_cast<uint32_t>(z_ >> 24);
    rec.z_next = static_cast<uint32_t>((z_ + p) >> 24);
    rec.p_int = p_int_;
    rec.pidx = pidx_;
    rec.boundary = pidx_ == 0;
    rec.next_boundary = (pidx_ + 1) % m_ == 0;
    rec.seq = rec.boundary ? (seq_ + 1) & 0xFF : seq_;
    rec_ = rec;

    expected_ = model_->on_record(rec);
    off_expected_ = true;
    rec_cycle_ = cycle_;
    record_cycles_[model_->period()] = cycle_;
    if (trace_ && (expected_.apply || rec.next_boundary))
      std::printf("  [%s] cycle %ld: record for period %ld, next boundary seq %d, apply %d late %d "
                  "N %d start %ld\n",
                  test_.c_str(), cycle_, model_->period(), (rec.seq + 1) & 0xFF, expected_.apply,
                  expected_.late, model_->n(), expected_.start_period);
    if (expected_.clash) fail("testbench let a command and a count recovery meet");
    if (expected_.apply) {
      long end = cycle_ + length + length / 2 + kEventSlack;
      events_.push_back({kEvApply, cycle_, end, "CMD_APPLY"});
      if (expected_.late) events_.push_back({kEvLate, late_from_, end, "CMD_LATE"});
      applies_.push_back(model_->period());
    }
    if (expected_.respread && expected_.start_period >= 0) last_start_ = expected_.start_period;

    top_->rec_valid_i = 1;
    top_->rec_z_cur_i = rec.z_cur;
    top_->rec_z_next_i = rec.z_next;
    top_->rec_p_int_i = rec.p_int;
    top_->rec_pidx_i = rec.pidx;
    top_->rec_boundary_i = rec.boundary;
    top_->rec_next_boundary_i = rec.next_boundary;
    top_->rec_seq_i = rec.seq;

    int half = length / 2;
    size_t next_report = 0;
    for (int c = 0; c < length; ++c) {
      if (c == half && rec.boundary) {
        seq_ = (seq_ + 1) & 0xFF;
        top_->boundary_i = 1;
        top_->seq_i = seq_;
      }
      if (c == half + 4 && rec.boundary) check_status();
      if (c >= half + 8 && next_report < reports.size() && (c - half - 8) % 10 == 0) {
        issue(reports[next_report]);
        ++next_report;
      }
      tick();
    }
    if (off_expected_) {
      fail("no off_valid_o for the record");
      off_expected_ = false;
    }

    z_ += p;
    pidx_ = (pidx_ + 1) % m_;
    return expected_;
  }

  void issue(const Report &r) {
    if (r.jump) {
      seq_ = r.new_seq & 0xFF;
      top_->seq_i = seq_;
    }
    const FrameReport &f = r.frame;
    top_->rpt_valid_i = 1;
    top_->rpt_acquire_i = f.acquire;
    top_->rpt_seq_jump_i = f.seq_jump;
    top_->rpt_win_seq_i = f.win_seq & 0xFF;
    top_->rpt_n_active_i = f.n_active;
    top_->rpt_cmd_i = f.cmd.packed();
    auto out = model_->on_report(f, seq_);
    if (trace_)
      std::printf("  [%s] cycle %ld period %ld: report win_seq %d n_active %d cmd %04x jump %d "
                  "local seq %d -> drop %d armed %d late %d recovery %d, N %d pending %d\n",
                  test_.c_str(), cycle_, model_->period(), f.win_seq, f.n_active, f.cmd.packed(),
                  f.seq_jump, seq_, out.drop, out.armed, out.armed_late, out.recovery, model_->n(),
                  model_->pending());
    if (out.drop) events_.push_back({kEvDrop, cycle_, cycle_ + kEventSlack, "CMD_DROP"});
    if (out.armed_late || out.recovery) late_from_ = cycle_;
    if (out.recovery) ++recoveries_;
  }

  void check_status() {
    char b[200];
    if (top_->n_o != model_->n()) {
      std::snprintf(b, sizeof b, "n_o %d expected %d", top_->n_o, model_->n());
      fail(b);
    }
    if (model_->recovery()) return;
    if (top_->cmd_pending_o != model_->pending()) {
      std::snprintf(b, sizeof b, "cmd_pending_o %d expected %d", top_->cmd_pending_o,
                    model_->pending());
      fail(b);
    } else if (model_->pending()) {
      int n_new = (top_->cmd_o >> 8) & 0x3F;
      int apply = top_->cmd_o & 0xFF;
      const Command &c = model_->pending_command();
      if (n_new != c.n_new || (!model_->pending_late() && apply != c.apply_seq)) {
        std::snprintf(b, sizeof b, "cmd_o %04x expected n_new %d apply %d", top_->cmd_o, c.n_new,
                      c.apply_seq);
        fail(b);
      }
    }
  }

  // Frame of the current boundary as the chain would send it
  Report frame(int n_active = -1, Command cmd = Command()) {
    Report r;
    r.frame.acquire = state_ == kStAcquire;
    r.frame.win_seq = here();
    int n = model_->n_at(here());
    r.frame.n_active = n_active >= 0 ? n_active : (n > 0 ? n : model_->n());
    r.frame.cmd = cmd;
    return r;
  }

  // Local sequence while the reports of the next slot are issued
  int here() const { return pidx_ == 0 ? (seq_ + 1) & 0xFF : seq_; }

  Command command(int n_new, int apply_seq) {
    Command c;
    c.valid = true;
    c.n_new = n_new;
    c.apply_seq = apply_seq & 0xFF;
    return c;
  }

  // Runs slots until the start of the next frame (the boundary slot runs next)
  void to_boundary() {
    while (pidx_ != 0) slot({});
  }

  // Acquires N and locks, ending just before a boundary slot
  void enter_track(int n, int m, int base) {
    reset(base, m);
    for (int i = 0; i < 3; ++i) slot({});
    Report r = frame(n);
    r.frame.acquire = true;
    slot({r});
    for (int i = 0; i < 3; ++i) slot({});
    to_boundary();
    set_state(kStTrack, true);
  }

  // ===========================================================================
  // Event matching
  // ===========================================================================

  void match_events() {
    for (auto &e : events_) {
      for (auto &s : seen_events_) {
        if (s.matched || s.bit != e.bit || s.cycle < e.from || s.cycle > e.to) continue;
        s.matched = e.matched = true;
        break;
      }
      if (!e.matched) fail("missing event " + e.what + " expected in cycles " +
                           std::to_string(e.from) + ".." + std::to_string(e.to));
    }
    for (auto &s : seen_events_)
      if (!s.matched) fail("unexpected event bit " + std::to_string(s.bit) + " in cycle " +
                           std::to_string(s.cycle));
    events_.clear();
    seen_events_.clear();
  }

  void begin(const std::string &name) {
    test_ = name;
    test_fails_[name] += 0;
    events_.clear();
    seen_events_.clear();
    applies_.clear();
    last_move_ = 0;
    last_start_ = -1;
  }

  void end() { match_events(); }

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Every N and g against the exact rational target, 100 kHz to 2 MHz
  void test_targets() {
    begin("targets_exhaustive");
    const uint32_t t_min = 240u << fine_w_;
    const uint32_t t_max = 4800u << fine_w_;
    for (int base = 0; base < 32; base += nph_) {
      reset(base, 8);
      for (int n = 1; n <= 32; ++n) {
        std::vector<uint32_t> periods = {t_min, t_max, t_min + 1, t_max - 1};
        for (int j = 0; j < 28; ++j) periods.push_back(static_cast<uint32_t>(irand(t_min, t_max)));
        for (int j = 0; j < 12; ++j) {
          // Odd multiples of N/2 give exact halves
          long half = n / 2 ? n / 2 : 1;
          long mult = irand(t_min / half, t_max / half) | 1;
          periods.push_back(static_cast<uint32_t>(std::min<long>(mult * half, t_max)));
        }
        set_period(periods.back());
        Report r = frame(n);
        r.frame.acquire = true;
        slot({r}, 30);
        for (uint32_t t : periods) {
          set_period(t);
          slot({}, 30);
        }
      }
    }
    end();
  }

  // Re-spread 8 to 3: no added phases, done within 27 periods
  void test_8_to_3() {
    for (int base : {0, 2, 1}) {
      if (base >= 8) continue;
      begin("respread_8_to_3");
      enter_track(8, 8, base);
      int s = here();
      slot({frame(-1, command(3, s + 2))});
      for (int i = 0; i < 80; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      if (applies_.size() != 1) {
        fail("8 to 3 applied " + std::to_string(applies_.size()) + " times");
      } else {
        long k_a = applies_[0];
        long done = last_move_period(k_a);
        std::printf("     8 to 3 base %d: last offset move in period k_a + %ld\n", base, done - k_a);
        if (done - k_a > 27) fail("8 to 3 not complete within 27 periods");
      }
      end();
    }
  }

  // Last period in which an active offset changed, from the DUT outputs
  long last_move_period(long from) {
    (void)from;
    return last_move_;
  }

  // 2 to 16, then 16 to 15 eight periods later
  void test_2_16_15() {
    std::vector<int> bases = nph_ == 1 ? std::vector<int>{1, 2, 14, 15} : std::vector<int>{0, 12};
    if (nph_ == 8) bases = {0, 8};
    for (int base : bases) {
      begin("respread_2_16_15");
      enter_track(2, 4, base);
      int s = here();
      slot({frame(-1, command(16, s + 2))});
      int s2 = -1;
      for (int i = 0; i < 70; ++i) {
        std::vector<Report> reps;
        if (pidx_ == 0) {
          Command c;
          if (!applies_.empty() && s2 < 0) {
            s2 = (here() + 2) & 0xFF;
            c = command(15, s2);
          }
          reps.push_back(frame(-1, c));
        }
        slot(reps);
      }
      if (applies_.size() != 2) {
        fail("2/16/15 applied " + std::to_string(applies_.size()) + " times");
      } else {
        long k_a = applies_[0];
        if (applies_[1] != k_a + 8) fail("second change not at period k_a + 8");
        std::printf("     2 to 16 to 15 base %d: added phases start at k_a + %ld\n", base,
                    last_start_ - k_a);
        if (last_start_ != k_a + 35) fail("model start period differs from k_a + 35");
      }
      end();
    }
  }

  // Arm, repeat, replace, late, boundary ahead, holdover
  void test_commands() {
    int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 4));

    begin("cmd_repeat");
    enter_track(6, 6, base);
    {
      int s = here();
      Command c = command(9, s + 3);
      for (int i = 0; i < 30; ++i) {
        std::vector<Report> reps;
        if (pidx_ == 0) reps.push_back(frame(-1, ((here() - s) & 0xFF) < 3 ? c : Command()));
        slot(reps);
      }
      if (applies_.size() != 1) fail("repeated command applied " + std::to_string(applies_.size()));
    }
    end();

    begin("cmd_replace");
    enter_track(6, 5, base);
    {
      int s = here();
      slot({frame(-1, command(9, s + 3))});
      to_boundary();
      slot({frame(-1, command(4, s + 4))});
      for (int i = 0; i < 40; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      if (applies_.size() != 1 || model_->n() != 4) fail("replaced command not the one applied");
    }
    end();

    begin("cmd_boundary_ahead");
    enter_track(5, 4, base);
    {
      int s = here();
      slot({frame(-1, command(7, s + 1))});
      for (int i = 0; i < 30; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
    }
    end();

    for (int back : {0, 1, 5, 127}) {
      begin("cmd_late");
      enter_track(5, 4, base);
      int s = here();
      // The frame already carries the new count, as the master applied it
      Report r = frame(-1, command(3, s + 1 - back));
      slot({r});
      for (int i = 0; i < 30; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      end();
    }

    begin("cmd_holdover");
    enter_track(7, 3, base);
    {
      int s = here();
      slot({frame(-1, command(2, s + 5))});
      set_state(kStHoldover, true);
      for (int i = 0; i < 40; ++i) slot({});
      if (applies_.size() != 1) fail("command did not apply in holdover");
      set_state(kStTrack, true);
    }
    end();
  }

  // Sequence jump drops the pending command, then arms the frame's own
  void test_jump() {
    int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 4));
    for (int own = 0; own < 2; ++own) {
      begin(own ? "jump_with_command" : "jump_drop");
      enter_track(8, 4, base);
      int s = here();
      slot({frame(-1, command(12, s + 3))});
      to_boundary();
      slot({});
      to_boundary();
      int jumped = (s + 60) & 0xFF;
      std::vector<Report> reps;
      Report r = frame(-1, own ? command(5, jumped + 3) : Command());
      r.frame.seq_jump = true;
      r.jump = true;
      r.new_seq = jumped;
      // Slot with the boundary, the jump frame after it
      slot({r});
      for (int i = 0; i < 40; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      if (applies_.size() != static_cast<size_t>(own)) fail("applies after jump: " + std::to_string(applies_.size()));
      end();
    }
  }

  // Active count that no command explains applies at the next boundary
  void test_recovery() {
    int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 4));
    for (int n_master : {10, 3}) {
      begin("count_recovery");
      enter_track(6, 5, base);
      slot({frame()});
      to_boundary();
      slot({frame(n_master)});
      for (int i = 0; i < 40; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      if (applies_.size() != 1 || model_->n() != n_master) fail("count recovery did not apply");
      end();
    }
  }

  // OFF drops a pending command and a late count, which then never apply,
  // and the next ACQUIRE takes the count of its frames
  void test_off_drop() {
    int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 4));
    for (int late_count = 0; late_count < 2; ++late_count) {
      begin(late_count ? "off_drops_count" : "off_drops_command");
      enter_track(6, 4, base);
      slot({frame()});
      to_boundary();
      int s = here();
      slot({late_count ? frame(9) : frame(-1, command(9, s + 2))});
      if (late_count ? !model_->recovery() : !model_->pending()) fail("nothing pending before OFF");
      set_state(kStOff, false);
      for (int i = 0; i < 16; ++i) slot({});
      if (!applies_.empty()) fail("a change applied after OFF");
      if (model_->n() != 6) fail("N changed in OFF");
      set_state(kStAcquire, false);
      for (int i = 0; i < 12; ++i) slot(pidx_ == 0 ? std::vector<Report>{frame(3)} : std::vector<Report>{});
      if (model_->n() != 3) fail("N does not follow the frames after OFF");
      end();
    }
  }

  // A locked report that names the boundary held since reset, before any
  // boundary has passed, has no local count to compare with
  void test_report_before_boundary() {
    begin("report_before_boundary");
    int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 4));
    reset(base, 4);
    pidx_ = 1;
    const int held = seq_;

    // Step in ACQUIRE, then locked with another count for the same boundary
    Report acq;
    acq.frame.acquire = true;
    acq.frame.win_seq = held;
    acq.frame.n_active = 32;
    issue(acq);
    for (int i = 0; i < 9; ++i) tick();
    slot({});
    set_state(kStTrack, true);
    tick();
    tick();
    Report locked;
    locked.frame.win_seq = held;
    locked.frame.n_active = 4;
    issue(locked);
    for (int i = 0; i < 9; ++i) tick();

    // Boundaries that follow keep the count
    for (int i = 0; i < 12; ++i) slot({});
    if (model_->n() != 32) fail("model count changed");
    end();
  }

  // Period change while phases are moving
  void test_period_change() {
    for (int round = 0; round < 4; ++round) {
      int base = nph_ == 8 ? 0 : static_cast<int>(irand(0, 3));
      begin("period_change_respread");
      enter_track(round % 2 ? 3 : 8, 4, base);
      int s = here();
      slot({frame(-1, command(round % 2 ? 8 : 3, s + 2))});
      for (int i = 0; i < 60; ++i) {
        uint32_t t = period_int();
        long step = t >> 7;
        long dir = (i / 6) % 2 ? -1 : 1;
        uint32_t next = static_cast<uint32_t>(t + dir * irand(step / 2, step));
        next = std::max<uint32_t>(240u << fine_w_, std::min<uint32_t>(4800u << fine_w_, next));
        set_period(next);
        slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{});
      }
      end();
    }
  }

  // PHASE_CFG.BASE writes while phases run: alone, with no phase staying
  // active, during the wait of a re-spread and with a command pending. The
  // model holds the new phases until the active ones have landed, and the
  // order check of every plan sees no collision.
  void test_base_write() {
    const int top = nph_ == 1 ? 5 : nph_ - 1;
    struct Case {
      const char *name;
      int n, from, to, cmd_n, cmd_ahead, write_after;
    };
    const Case cases[] = {
        {"base_write_down", nph_, top, 0, 0, 0, 0},
        {"base_write_up", nph_, 0, top, 0, 0, 0},
        {"base_write_none_running", nph_, nph_, 0, 0, 0, 0},
        {"base_write_in_respread", 2, 0, 1, nph_ + 3, 1, 3},
        {"base_write_cmd_pending", nph_, top, 0, 2 * nph_, 2, 0},
        {"base_write_then_shrink", nph_ + 4, 4, 0, 3, 1, 5},
    };
    for (const Case &c : cases) {
      begin(c.name);
      enter_track(c.n, 4, c.from);
      int s = here();
      std::vector<Report> reps = {frame()};
      if (c.cmd_n) reps[0] = frame(-1, command(c.cmd_n, s + c.cmd_ahead));
      slot(reps);
      auto next = [&] { slot(pidx_ == 0 ? std::vector<Report>{frame()} : std::vector<Report>{}); };
      for (int i = 0; i < c.write_after; ++i) next();
      set_base(c.to);
      for (int i = 0; i < 120; ++i) next();
      int want = 0;
      for (int i = 0; i < nph_; ++i) want |= (c.to + i < model_->n()) << i;
      if (static_cast<int>(last_active_) != want) fail("phases below N not all active after the write");
      end();
    }
  }

  // Chain-driven random run: commands, misses, jumps, drift
  void test_random(int frames) {
    begin("random_chain");
    int base = static_cast<int>(irand(0, 31));
    int m = static_cast<int>(irand(2, 10));
    int n0 = static_cast<int>(irand(1, 32));
    enter_track(n0, m, base);
    int master_n = n0;
    Command master_cmd;
    int master_offset = 0;
    int count = 0;
    bool holdover = false;
    while (count < frames) {
      std::vector<Report> reps;
      if (pidx_ == 0) {
        ++count;
        // Master side of the boundary that opens in this slot
        int local_next = (seq_ + 1) & 0xFF;
        int master_seq = (local_next + master_offset) & 0xFF;
        if (master_cmd.valid && master_cmd.apply_seq == master_seq) {
          master_n = master_cmd.n_new;
          master_cmd.valid = false;
        }
        if (!master_cmd.valid && coin(0.2)) {
          int n_new;
          do n_new = static_cast<int>(irand(1, 32)); while (n_new == master_n);
          master_cmd = command(n_new, master_seq + irand(2, 6));
        }
        if (coin(0.01)) master_offset = static_cast<int>(irand(3, 200));

        bool received = coin(0.8);
        Report r;
        r.frame.acquire = false;
        r.frame.win_seq = local_next;
        r.frame.n_active = master_n;
        int ahead = (master_cmd.apply_seq - master_seq) & 0xFF;
        if (master_cmd.valid && ahead >= 1 && ahead < 128) r.frame.cmd = master_cmd;
        if (master_offset != 0) {
          r.frame.seq_jump = true;
          r.jump = true;
          r.new_seq = master_seq;
        }
        if (received && !safe(r)) received = false;
        if (received) {
          reps.push_back(r);
          if (r.jump) master_offset = 0;
        }
        if (received == holdover) {
          holdover = !received;
          set_state(holdover ? kStHoldover : kStTrack, true);
        }
      }
      if (coin(0.004)) set_base(static_cast<int>(irand(0, 31)));
      uint32_t t = period_int();
      long step = std::max<long>(1, t >> 8);
      uint32_t next = static_cast<uint32_t>(t + irand(-step, step));
      next = std::max<uint32_t>(240u << fine_w_, std::min<uint32_t>(4800u << fine_w_, next));
      set_period(next);
      // Reports of this boundary come in its slot, after the boundary
      slot(reps);
    }
    end();
  }

  // Keeps random runs away from a recovery meeting a command and from changes at a start period
  bool safe(const Report &r) {
    Planner copy = *model_;
    int local_seq = r.jump ? r.new_seq : (seq_ + 1) & 0xFF;
    auto out = copy.on_report(r.frame, local_seq);
    if (out.recovery && copy.pending()) {
      int ahead = (copy.pending_command().apply_seq - local_seq) & 0xFF;
      if (copy.pending_late() || ahead <= 2 || ahead >= 128) return false;
    }
    if (out.recovery && copy.start_period() >= 0 &&
        std::labs(model_->period() + m_ - copy.start_period()) <= 1)
      return false;
    if (copy.pending() && copy.start_period() >= 0) {
      // Boundary at which the pending change would apply
      int ahead = (copy.pending_command().apply_seq - local_seq) & 0xFF;
      if (copy.pending_late() || ahead == 0 || ahead >= 128) ahead = 1;
      long apply_period = model_->period() + static_cast<long>(ahead) * m_;
      if (std::labs(apply_period - copy.start_period()) <= 1) return false;
    }
    return true;
  }

  int finish() {
    for (auto &t : test_fails_)
      std::printf("%s %-24s %d failures\n", t.second ? "FAIL" : "PASS", t.first.c_str(), t.second);
    std::printf("ties taken with the other rounding: %ld, count recoveries: %ld\n", ties_,
                recoveries_);
    top_->final();
    if (fails_) {
      std::printf("FAIL planner: %d checks failed (NPH=%d FINE_W=%d seed=%lu)\n", fails_, nph_,
                  fine_w_, seed_);
      return 1;
    }
    std::printf("PASS planner: %ld cycles (NPH=%d FINE_W=%d seed=%lu)\n", cycle_, nph_, fine_w_,
                seed_);
    return 0;
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vvp_planner_tb>   top_;
  std::unique_ptr<Planner>          model_;
  std::mt19937_64                   rng_;
  unsigned long                     seed_ = 1;
  bool      trace_  = false;
  int       fine_w_ = 5;
  int       nph_    = 4;
  int       base_   = 0;
  long      cycle_  = 0;
  int       fails_  = 0;
  std::string test_ = "setup";
  std::map<std::string, int> test_fails_;

  // Time base
  int       m_      = 8;
  int       pidx_   = 0;
  int       seq_    = 0;
  uint64_t  z_      = 0;
  uint32_t  p_int_  = 0;
  uint32_t  p_frac_ = 0;
  int       state_  = kStAcquire;

  // Checking
  Record    rec_;
  RecordOut expected_;
  bool      off_expected_ = false;
  long      rec_cycle_    = 0;
  long      late_from_    = 0;
  long      last_start_   = -1;
  long      last_move_    = 0;
  long      ties_         = 0;
  long      recoveries_   = 0;
  uint32_t  last_active_  = 0;
  int64_t   last_off_[8]  = {};
  std::map<long, long>        record_cycles_;
  std::vector<long>           applies_;
  std::vector<ExpectedEvent>  events_;
  std::vector<SeenEvent>      seen_events_;
};

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::printf("planner: NPH=%d FINE_W=%d\n", bench.nph(), bench.fine_w());
  bench.test_targets();
  bench.test_8_to_3();
  bench.test_2_16_15();
  bench.test_commands();
  bench.test_jump();
  bench.test_recovery();
  bench.test_off_drop();
  bench.test_report_before_boundary();
  bench.test_period_change();
  bench.test_base_write();
  for (int run = 0; run < 8; ++run) bench.test_random(200);
  return bench.finish();
}
