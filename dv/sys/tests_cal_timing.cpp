// =============================================================================
// tests_cal_timing.cpp : calibration exchanges at their cycle boundaries
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kCalBusy = 1u << 7;
constexpr uint32_t kFreqSettled = 1u << 5;
constexpr uint32_t kLocked = 1u << 3;
constexpr uint32_t kRunEvents = (1u << kEvCalDone) | (1u << kEvCalFail);

// A forwarded SYNC frame is launched in R + 23 of its report R (section 12.1)
constexpr int64_t kLaunchAfterReport = 23;

// A response is launched in r + 22 of the report r of its request (section 12.5)
constexpr int64_t kAnswerAfterReport = 22;

// =============================================================================
// SETTLED of a module that has lost sync (sections 5.3 and 12.5)
// =============================================================================

struct Answer {
  bool found = false;
  bool settled = false;
  int64_t wait = 0;  // launch of the response after the request's leading edge, cycles
};

// One CAL_REQ on up_rx_i with its leading edge in a cycle of the module, and
// the CAL_RESP that up_tx_o sends for it
Answer ask(Env& env, Bench& b, Line& answers, int64_t lead_cycle, unsigned tag) {
  Dut& d = *b.dut;
  Frame q;
  q.type = kCalReq;
  q.seq = tag;
  const int64_t lead = d.edge_fs(d.origin() + lead_cycle) + static_cast<int64_t>(d.cycle_fs() / 2);
  const size_t id = inject(b.link->line, q, lead, d.cycle_fs());
  const size_t before = answers.frames.size();
  const int64_t end = lead_cycle + (kCalReqBits + kCalRespBits) * kBitCycles + kAnswerAfterReport + 100;
  env.run_cycles(d, end - d.coarse());
  Answer a;
  const LinkFrame& req = b.link->line.frames[id];
  for (size_t i = before; i < answers.frames.size(); ++i) {
    const LinkFrame& lf = answers.frames[i];
    if (!lf.launched || !lf.complete) continue;
    const Decoded r = decode_chips(*lf.chips, true, false);
    if (r.cls != kRxOk || r.frame.type != kCalResp || r.frame.seq != tag) continue;
    a.found = true;
    a.settled = r.frame.corr_valid;
    a.wait = req.stamped ? (lf.launch_fine >> d.fine_w) - (req.ts_fine >> d.fine_w) : -1;
  }
  return a;
}

// The module locks, a request is answered with SETTLED, and the master's
// frames stop until the module is in LOS. A request in LOS, one after the
// phase step from LOS and before the frequency step, and one after the
// frequency step are answered, with SETTLED equal to FREQ_SETTLED.
void cal_settled_los(Env& env) {
  Scenario s;
  s.holdover_limit = 2;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  bool stop = false;
  int64_t flagged = -1;
  b.hook([&](unsigned j, FramePlan& p) {
    if (stop) p.send = false;
    if (static_cast<int64_t>(j) == flagged) p.frame.cal_follows = true;
  });
  Line& answers = attach_tx(env, d.up_tx_port);
  Line& up = b.link->line;
  const int64_t due = kCalReqBits * kBitCycles + kAnswerAfterReport;
  const double period = b.period_fs();

  b.start();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(2, false);

  // Each case: STATUS before the request, the answer against FREQ_SETTLED
  auto check_answer = [&](const char* what, const Answer& a, bool settled_want) {
    CHECK(a.found, "%s: the request is not answered", what);
    if (!a.found) return;
    CHECK(a.wait >= due - 1 && a.wait <= due + 1, "%s: response launched %lld cycles after the request's leading "
          "edge, %lld +- 1 expected", what, static_cast<long long>(a.wait), static_cast<long long>(due));
    CHECK(a.settled == settled_want, "%s: the CAL_RESP carries SETTLED = %d, FREQ_SETTLED = %d gives SETTLED = %d",
          what, a.settled, settled_want, settled_want);
  };

  // Locked: a SYNC frame flagged CAL_FOLLOWS holds the receiver on for the request
  flagged = static_cast<int64_t>(b.link->next_frame) + 1;
  env.run_until([&] {
    for (const LinkFrame& lf : up.frames) {
      if (static_cast<int64_t>(lf.index) == flagged && lf.stamped) return true;
    }
    return false;
  }, static_cast<int64_t>(3 * s.m * period));
  int64_t sync_cycle = -1;
  for (const LinkFrame& lf : up.frames) {
    if (static_cast<int64_t>(lf.index) == flagged && lf.stamped) sync_cycle = lf.ts_fine >> fw;
  }
  CHECK(sync_cycle >= 0, "the flagged SYNC frame was not received");
  if (sync_cycle < 0) return;
  const uint32_t st_locked = b.status();
  CHECK((st_locked & 7) == kTrack && (st_locked & kFreqSettled), "locked: STATUS 0x%08x, TRACK with FREQ_SETTLED "
        "expected", st_locked);
  const Answer locked = ask(env, b, answers, sync_cycle + kSyncBits * kBitCycles + 100, 0x51);
  check_answer("locked", locked, true);

  // LOS after HOLDOVER_LIMIT windows without a frame
  stop = true;
  const bool los = env.run_until([&] { return d.model->state() == kLos; }, static_cast<int64_t>(8 * s.m * period));
  env.run_cycles(d, 20);
  const uint32_t st_los = b.status();
  CHECK(los && (st_los & 7) == kLos && !(st_los & kFreqSettled) && !(st_los & kLocked),
        "LOS: STATUS 0x%08x, LOS with FREQ_SETTLED and LOCKED clear expected", st_los);
  const Answer in_los = ask(env, b, answers, d.coarse() + 300, 0x52);
  check_answer("LOS", in_los, false);
  const uint32_t st_los_after = b.status();
  CHECK((st_los_after & 7) == kLos, "the module leaves LOS during the exchange (STATUS 0x%08x)", st_los_after);

  // The first frame after LOS takes a phase step, the second window the frequency step
  stop = false;
  const bool acquire = env.run_until([&] { return d.model->state() == kAcquire && d.model->stepped(); },
                                     static_cast<int64_t>(4 * s.m * period));
  CHECK(acquire, "no phase step from LOS within four frames");
  if (!acquire) return;
  int64_t step_cycle = -1;
  for (const LinkFrame& lf : up.frames) {
    if (lf.stamped && lf.plan.frame.type == kSync) step_cycle = std::max(step_cycle, lf.ts_fine >> fw);
  }
  env.run_cycles(d, 20);
  const uint32_t st_step = b.status();
  CHECK((st_step & 7) == kAcquire && !(st_step & kFreqSettled),
        "after the phase step from LOS: STATUS 0x%08x, ACQUIRE with FREQ_SETTLED clear expected", st_step);
  const Answer stepped = ask(env, b, answers, step_cycle + kSyncBits * kBitCycles + 300, 0x53);
  check_answer("after the phase step from LOS", stepped, false);
  CHECK(!d.model->freq_settled(), "the frequency step came before the request; the test needs it later");

  // After the frequency step
  const bool settled = env.run_until([&] { return d.model->freq_settled(); }, static_cast<int64_t>(4 * s.m * period));
  CHECK(settled, "no frequency step within four frames of the phase step");
  env.run_cycles(d, 300);
  const uint32_t st_settled = b.status();
  CHECK(st_settled & kFreqSettled, "after the frequency step: STATUS 0x%08x, FREQ_SETTLED expected", st_settled);
  const Answer after = ask(env, b, answers, d.coarse() + 300, 0x54);
  check_answer("after the frequency step", after, true);
  report.figure("settled_los_answers", (locked.found ? 1 : 0) + (in_los.found ? 1 : 0) + (stepped.found ? 1 : 0) +
                (after.found ? 1 : 0), "responses");
}

// =============================================================================
// Module below answered by the test
// =============================================================================

struct DownFrame {
  int64_t launch = 0;
  unsigned type = kSync;
  bool follows = false;
  unsigned seq = 0;
};

// Frames on dn_tx_o in launch order and the edges of dn_rx_en_o. Every
// request is answered with a good response whose leading edge lies
// answer_after cycles after the request's launch, except the next skip ones.
class Responder {
 public:
  Responder(Env& env, Dut& d) : down_(attach_tx(env, d.dn_tx_port)) {
    env.lines.push_back(std::make_unique<Line>());
    back_ = env.lines.back().get();
    d.dn_line = back_;
    d.per_cycle.push_back([this](Dut& x) { poll(x); });
  }

  std::vector<DownFrame> frames;
  std::vector<int64_t> rises, falls;  // first cycle of the new level
  unsigned skip = 0;
  int64_t answer_after = 450;

  // First frame of a type launched after a cycle, or nullptr
  const DownFrame* first(unsigned type, int64_t after) const {
    for (const DownFrame& f : frames) {
      if (f.type == type && f.launch > after) return &f;
    }
    return nullptr;
  }

 private:
  void poll(Dut& x) {
    if (x.dn_rx_en != prev_en_) (x.dn_rx_en ? rises : falls).push_back(x.coarse() + 1);
    prev_en_ = x.dn_rx_en;
    for (; scanned_ < down_.frames.size(); ++scanned_) {
      const LinkFrame& lf = down_.frames[scanned_];
      if (!lf.complete) return;
      const Decoded q = decode_chips(*lf.chips, true, false);
      if (q.cls != kRxOk || !lf.launched) continue;
      DownFrame f;
      f.launch = lf.launch_fine >> x.fine_w;
      f.type = q.frame.type;
      f.follows = q.frame.cal_follows;
      f.seq = q.frame.seq;
      frames.push_back(f);
      if (f.type != kCalReq) continue;
      if (skip) {
        --skip;
        continue;
      }
      Frame r;
      r.type = kCalResp;
      r.seq = f.seq;
      r.corr_valid = true;
      r.corr = static_cast<uint32_t>((answer_after - 40) * 128);
      const int64_t lead = x.edge_fs(x.origin() + f.launch + answer_after) + static_cast<int64_t>(x.cycle_fs() / 2);
      inject(*back_, r, lead, x.cycle_fs());
    }
  }

  Line& down_;
  Line* back_ = nullptr;
  size_t scanned_ = 0;
  bool prev_en_ = false;
};

// Run until the run in progress has ended and its event is seen; true on CAL_DONE
bool run_ended(Env& env, Bench& b, double periods) {
  Dut& d = *b.dut;
  const bool ended = env.run_until(
      [&] {
        env.run_cycles(d, 200);
        return !(b.status() & kCalBusy) && (env.read(d, reg::kEvent) & kRunEvents);
      },
      static_cast<int64_t>(periods * b.period_fs()));
  return ended && (env.read(d, reg::kEvent) & (1u << kEvCalDone));
}

// One module locked to the master with the test below it, the first run of
// one exchange done
struct CalBench {
  Scenario sc;
  std::unique_ptr<Bench> b;
  std::unique_ptr<Responder> below;

  explicit CalBench(Env& env) {
    sc.jitter_ps = 0;
    b = std::make_unique<Bench>(env, sc);
    b->create();
    below = std::make_unique<Responder>(env, *b->dut);
  }

  bool bring_up(Env& env) {
    b->start();
    env.write(*b->dut, reg::kCalCtrl, cal_ctrl(0, 2, 2048, false));
    b->enable();
    const bool locked = b->wait_lock(300) > 0;
    CHECK(locked, "no lock");
    const bool done = locked && run_ended(env, *b, 100);
    CHECK(done, "the first calibration run does not end with CAL_DONE");
    env.write(*b->dut, reg::kEvent, 0x3FFFF);
    return done;
  }
};

// =============================================================================
// A request follows the SYNC frame that carries CAL_FOLLOWS (section 12.3)
// =============================================================================

// Frames forwarded around one request: the SYNC frame launched in R + 23 of
// the report R, the one after it, and the first request after a cycle
struct Follow {
  const DownFrame* sync0 = nullptr;
  const DownFrame* sync1 = nullptr;
  const DownFrame* request = nullptr;
  int followed = -1;  // 0 or 1, the SYNC frame the request follows, -1 for neither
};

Follow follow(const Responder& r, int64_t reported, int64_t request_after) {
  Follow f;
  for (const DownFrame& x : r.frames) {
    if (x.type == kSync && x.launch == reported + kLaunchAfterReport) f.sync0 = &x;
  }
  if (f.sync0) f.sync1 = r.first(kSync, f.sync0->launch);
  f.request = r.first(kCalReq, request_after);
  if (f.sync0 && f.request) {
    if (f.request->launch > f.sync0->launch && (!f.sync1 || f.request->launch < f.sync1->launch)) f.followed = 0;
    const DownFrame* sync2 = f.sync1 ? r.first(kSync, f.sync1->launch) : nullptr;
    if (f.sync1 && f.request->launch > f.sync1->launch && (!sync2 || f.request->launch < sync2->launch)) {
      f.followed = 1;
    }
  }
  return f;
}

// First master frame on the up line whose leading edge lies after a time
size_t next_master_frame(Env& env, const Line& up, int64_t after_fs) {
  size_t i = 0;
  env.run_until(
      [&] {
        for (i = 0; i < up.frames.size(); ++i) {
          if (up.frames[i].lead_fs > after_fs) return true;
        }
        return false;
      },
      100 * kUs);
  return i;
}

// START is written with its access phase k cycles after the report R of a
// SYNC frame, for k = 17 to 23. It takes effect in R + k + 1, and the frame
// launched in R + 23 carries CAL_FOLLOWS when CAL_BUSY is set in R + 22, so
// for k up to 20. A request follows that frame exactly when it carries
// CAL_FOLLOWS. Then the first exchange of a run fails by its time-out a few
// cycles before or after a SYNC frame's launch L. The repeat of an exchange
// that fails in L − 2 or earlier follows that frame, and the repeat of one
// that fails in L − 1 or later follows the next.
void cal_follows_start(Env& env) {
  CalBench cb(env);
  Bench& b = *cb.b;
  Dut& d = *b.dut;
  Responder& below = *cb.below;
  const unsigned fw = d.fine_w;
  const Line& up = b.link->line;
  if (!cb.bring_up(env)) return;
  AccessPlan plan(d);

  // START against the report of a SYNC frame
  std::map<int, unsigned> seen;
  int64_t k_est = 0;
  int64_t gap_req = -1;  // request launch after the SYNC frame it follows
  int64_t spacing = -1;  // launches of two SYNC frames
  unsigned bad = 0;
  for (unsigned attempt = 0; attempt < 24; ++attempt) {
    unsigned missing = 0;
    int target = 17;
    for (int k = 17; k <= 23; ++k) {
      if (!seen.count(k)) {
        if (!missing) target = k;
        ++missing;
      }
    }
    if (!missing) break;

    const size_t i = next_master_frame(env, up, env.now_fs() + 500 * kNs);
    env.run_until([&] { return up.frames[i].stamped; }, 40 * kUs);
    const int64_t predicted = (up.frames[i].ts_fine >> fw) + kSyncBits * kBitCycles + k_est;
    const TimedAccess& w = plan.at(predicted + target, true, reg::kCalCtrl, cal_ctrl(0, 2, 2048, true));
    env.run_until([&] { return w.op && w.op->done; }, 40 * kUs);
    const int64_t a = w.op->cycle;
    env.run_until([&] { return below.first(kCalReq, a) && below.falls.size() && below.falls.back() > a &&
                               !d.dn_rx_en; },
                  static_cast<int64_t>(3 * cb.sc.m * b.period_fs()));
    env.run_cycles(d, 200);

    // The SYNC frame reported closest to the prediction
    const DownFrame* sync0 = nullptr;
    for (const DownFrame& x : below.frames) {
      if (x.type == kSync && std::llabs(x.launch - kLaunchAfterReport - predicted) <= 4) sync0 = &x;
    }
    CHECK(sync0, "attempt %u: the SYNC frame taken in cycle %lld is not forwarded", attempt,
          static_cast<long long>(up.frames[i].ts_fine >> fw));
    if (!sync0) continue;
    const int64_t reported = sync0->launch - kLaunchAfterReport;
    k_est += reported - predicted;
    const int k = static_cast<int>(a - reported);
    ++seen[k];
    const Follow f = follow(below, reported, a);
    const bool follows_want = k <= 20;
    report.info("START in R + %d: CAL_FOLLOWS %d, request %s", k, f.sync0->follows,
                f.followed == 0 ? "after this frame" : f.followed == 1 ? "after the next frame" : "not found");
    if (f.sync1) spacing = f.sync1->launch - f.sync0->launch;
    if (f.followed == 0) gap_req = f.request->launch - f.sync0->launch;
    if (f.followed == 1) gap_req = f.request->launch - f.sync1->launch;

    const unsigned errors = report.errors;
    CHECK(f.sync0->follows == follows_want,
          "START with its access phase in R + %d: the SYNC frame launched in R + 23 carries CAL_FOLLOWS = %d, "
          "%d expected (CAL_BUSY from R + %d, the flag is taken in R + 22)",
          k, f.sync0->follows, follows_want, k + 2);
    CHECK(!f.sync0->follows || f.followed == 0,
          "START with its access phase in R + %d: the SYNC frame launched in R + 23 carries CAL_FOLLOWS, but the "
          "first request %s",
          k, f.followed == 1 ? "follows the next SYNC frame" : "does not follow it");
    CHECK(f.sync0->follows || (f.followed == 1 && f.sync1 && f.sync1->follows),
          "START with its access phase in R + %d: the SYNC frame launched in R + 23 carries no CAL_FOLLOWS, and the "
          "first request %s", k, f.followed == 0 ? "follows it" : "does not follow the next one flagged");
    if (report.errors != errors) ++bad;
    CHECK(run_ended(env, b, 4 * cb.sc.m), "START in R + %d: the run does not end with CAL_DONE", k);
    env.write(d, reg::kEvent, kRunEvents);
  }
  for (int k = 17; k <= 23; ++k) {
    CHECK(seen.count(k), "no START had its access phase in R + %d", k);
  }
  report.figure("follows_start_cases", static_cast<double>(seen.size()), "access cycles");
  report.figure("follows_start_bad", bad, "cases");
  CHECK(gap_req > 0 && spacing > 0, "no request gap or SYNC spacing measured");
  if (gap_req <= 0 || spacing <= 0) return;
  report.figure("follows_request_gap", static_cast<double>(gap_req), "cycles after the SYNC launch");

  // A first exchange left unanswered fails in L_q + TIMEOUT + 1, with TIMEOUT
  // chosen to put that cycle near the launch L of the next SYNC frame. The
  // spacing of the SYNC frames moves by a cycle from frame to frame, so each
  // try is aimed from the launches of the one before, and tries go on until
  // every wanted cycle has been hit.
  std::map<int, unsigned> repeats;
  unsigned repeat_bad = 0;
  const int wanted[] = {-4, -3, -2, -1, 0, 1, 2};
  int64_t aim = spacing - gap_req - 1;  // L − L_q − 1 of the last try
  for (unsigned attempt = 0; attempt < 40; ++attempt) {
    int target = 99;
    for (int t : wanted) {
      if (!repeats.count(t) && target == 99) target = t;
    }
    if (target == 99) break;
    const unsigned timeout = static_cast<unsigned>(aim + target);
    below.skip = 1;
    const int64_t from = d.coarse();
    env.write(d, reg::kCalCtrl, cal_ctrl(0, 2, timeout, true));
    const bool ended = run_ended(env, b, 6 * cb.sc.m);
    const DownFrame* first = below.first(kCalReq, from);
    const DownFrame* repeat = first ? below.first(kCalReq, first->launch) : nullptr;
    CHECK(ended && first && repeat, "repeat case %u: the run does not end with CAL_DONE after two requests",
          attempt);
    env.write(d, reg::kEvent, kRunEvents);
    if (!first || !repeat) continue;

    // The first exchange ends in L_q + TIMEOUT + 1 (section 12.3)
    const int64_t fail = first->launch + timeout + 1;
    int64_t last_high = -1;
    for (int64_t x : below.falls) {
      if (x > first->launch && last_high < 0) last_high = x - 1;
    }
    CHECK(last_high == fail, "repeat case %u: dn_rx_en_o high until L_q + %lld, L_q + TIMEOUT + 1 = L_q + %u "
          "expected", attempt, static_cast<long long>(last_high - first->launch), timeout + 1);
    const DownFrame* sync_b = below.first(kSync, first->launch);
    if (!sync_b) continue;
    aim = sync_b->launch - first->launch - 1;
    const DownFrame* sync_c = below.first(kSync, sync_b->launch);
    const int delta = static_cast<int>(fail - sync_b->launch);
    ++repeats[delta];
    const bool after_b = repeat->launch > sync_b->launch && (!sync_c || repeat->launch < sync_c->launch);
    const bool after_c = sync_c && repeat->launch > sync_c->launch;
    report.info("exchange failed in L %+d (aimed at L %+d): the repeat follows the %s", delta, target,
                after_b ? "SYNC frame launched in L" : after_c ? "next SYNC frame" : "no SYNC frame");

    // The repeat waits from the cycle after the failure, so it waits in L − 1
    // and follows the frame launched in L exactly when the failure is in
    // L − 2 or earlier (section 12.3)
    const unsigned errors = report.errors;
    CHECK(sync_b->follows, "a SYNC frame launched while an exchange is in flight carries no CAL_FOLLOWS");
    if (delta <= -2) {
      CHECK(after_b, "the first exchange fails by time-out in L %+d of a SYNC frame's launch L, so its repeat "
            "waits in L - 1, and the repeat %s instead of following that frame (CAL_FOLLOWS = %d)",
            delta, after_c ? "follows the next SYNC frame" : "follows no SYNC frame", sync_b->follows);
    } else {
      CHECK(after_c, "the first exchange fails by time-out in L %+d of a SYNC frame's launch L, so its repeat "
            "begins to wait after L - 1, and the repeat %s instead of following the next SYNC frame",
            delta, after_b ? "follows the frame launched in L" : "follows no SYNC frame");
      CHECK(!sync_c || sync_c->follows, "the first exchange fails in L %+d, and the next SYNC frame, launched "
            "while its repeat waits, carries no CAL_FOLLOWS", delta);
    }
    if (report.errors != errors) ++repeat_bad;
  }
  for (int t : wanted) {
    CHECK(repeats.count(t), "no exchange failed in L %+d of a SYNC frame's launch L", t);
  }
  report.figure("follows_repeat_cases", static_cast<double>(repeats.size()), "failure cycles");
  report.figure("follows_repeat_bad", repeat_bad, "cases");
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & kLocked), "state %u at the end", st & 7);
  d.per_cycle.clear();
}

// =============================================================================
// START in the last cycle of a run (sections 12.3 and 15)
// =============================================================================

// A run of one exchange whose good response is reported in R clears CAL_BUSY
// and raises CAL_DONE in E = R + 32 + FINE_W. STATUS is first read around E.
// Then START is written with its access phase from R + 27 + FINE_W to
// R + 33 + FINE_W: a START that takes effect before E is ignored, and one in E
// or later starts a new run. Every run ends with CAL_DONE, and no design
// assertion fails on the way.
void cal_start_last_busy(Env& env) {
  CalBench cb(env);
  Bench& b = *cb.b;
  Dut& d = *b.dut;
  Responder& below = *cb.below;
  const int64_t fw = d.fine_w;
  if (!cb.bring_up(env)) return;
  AccessPlan plan(d);
  const int64_t end_after = 32 + fw;

  // A run on START, up to the report R of its response, seen as the end of dn_rx_en_o
  auto run_to_report = [&](int64_t* report_cycle) {
    const size_t falls = below.falls.size();
    env.write(d, reg::kCalCtrl, cal_ctrl(0, 2, 2048, true));
    const bool seen = env.run_until([&] { return below.falls.size() > falls; },
                                    static_cast<int64_t>(3 * cb.sc.m * b.period_fs()));
    *report_cycle = seen ? below.falls.back() - 1 : -1;
    return seen;
  };

  // CAL_BUSY around E
  std::vector<std::pair<int64_t, bool>> busy;
  for (int64_t phase = 0; phase < 2; ++phase) {
    int64_t r = -1;
    if (!run_to_report(&r)) {
      report.fail("no response reported in a run on START");
      return;
    }
    std::vector<TimedAccess*> reads;
    for (int64_t j = 0; j < 4; ++j) reads.push_back(&plan.at(r + end_after - 4 + phase + 2 * j, false, reg::kStatus));
    env.run_until([&] { return plan.done(); }, 20 * kUs);
    for (const TimedAccess* a : reads) {
      if (a->on_time()) busy.push_back({a->cycle - r, (a->op->rdata & kCalBusy) != 0});
    }
    CHECK(run_ended(env, b, 2), "a run on START does not end with CAL_DONE");
    env.write(d, reg::kEvent, kRunEvents);
  }
  CHECK(busy.size() == 8, "%zu of 8 STATUS reads went in their planned cycles", busy.size());
  for (const auto& x : busy) {
    const bool want = x.first < end_after;
    CHECK(x.second == want, "STATUS.CAL_BUSY reads %d in R + %lld of the last good response, section 12.3 gives %d "
          "(the run ends in R + %lld)", x.second, static_cast<long long>(x.first), want,
          static_cast<long long>(end_after));
  }

  // START around E
  unsigned bad = 0;
  for (int64_t k = 27; k <= 33; ++k) {
    int64_t r = -1;
    if (!run_to_report(&r)) {
      report.fail("no response reported in a run on START");
      return;
    }
    const unsigned asserts = env.assertion_failures();
    const unsigned errors = report.errors;
    const int64_t at = r + k + fw;
    const TimedAccess& w = plan.at(at, true, reg::kCalCtrl, cal_ctrl(0, 2, 2048, true));
    env.run_until([&] { return plan.done(); }, 20 * kUs);
    env.run_cycles(d, 40);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    const bool ignored = at + 1 < r + end_after;
    CHECK(w.on_time(), "START planned for R + %lld + FINE_W went in R + %lld + FINE_W", static_cast<long long>(k),
          static_cast<long long>(w.op->cycle - r - fw));
    CHECK((ev & (1u << kEvCalDone)) && !(ev & (1u << kEvCalFail)),
          "START with its access phase in R + %lld + FINE_W: EVENT 0x%05x after the run, CAL_DONE expected",
          static_cast<long long>(k), ev);
    const unsigned fired = env.assertion_failures() - asserts;
    CHECK(fired == 0, "START with its access phase in R + %lld + FINE_W, taking effect in R + %lld + FINE_W (the "
          "run ends in R + 32 + FINE_W): %u design assertion failures", static_cast<long long>(k),
          static_cast<long long>(k + 1), fired);
    env.write(d, reg::kEvent, kRunEvents);
    if (ignored) {
      CHECK(!(st & kCalBusy), "START taking effect in R + %lld + FINE_W, while CAL_BUSY is set, starts a run "
            "(STATUS 0x%08x)", static_cast<long long>(k + 1), st);
      env.run_fs(static_cast<int64_t>(1.5 * cb.sc.m * b.period_fs()));
      const DownFrame* extra = below.first(kCalReq, r);
      const uint32_t st_later = b.status();
      CHECK(!extra && !(st_later & kCalBusy), "START taking effect in R + %lld + FINE_W, while CAL_BUSY is set: "
            "request %d, STATUS 0x%08x a frame later, the START must be ignored", static_cast<long long>(k + 1),
            extra != nullptr, st_later);
    } else {
      CHECK(st & kCalBusy, "START taking effect in R + %lld + FINE_W, with CAL_BUSY clear, starts no run (STATUS "
            "0x%08x)", static_cast<long long>(k + 1), st);
      CHECK(run_ended(env, b, 4 * cb.sc.m), "the run started in R + %lld + FINE_W does not end with CAL_DONE",
            static_cast<long long>(k + 1));
      env.write(d, reg::kEvent, kRunEvents);
    }
    if (report.errors != errors) ++bad;
  }
  report.figure("start_last_busy_bad", bad, "cases");
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & kLocked), "state %u at the end", st & 7);
  d.per_cycle.clear();
}

Register r1("cal_settled_los", cal_settled_los);
Register r2("cal_follows_start", cal_follows_start);
Register r3("cal_start_last_busy", cal_start_last_busy);

}  // namespace

}  // namespace vp
