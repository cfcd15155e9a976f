// =============================================================================
// tests_cal_timing.cpp : calibration exchanges at their cycle boundaries
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kFreqSettled = 1u << 5;
constexpr uint32_t kLocked = 1u << 3;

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

Register r1("cal_settled_los", cal_settled_los);

}  // namespace

}  // namespace vp
