// =============================================================================
// tests_cover.cpp : directed cases for requests that meet
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kCalBusy = 1u << 7;
constexpr uint32_t kCalDoneBit = 1u << 6;
// A frame of B bits with its leading edge in cycle n is reported in cycle
// n + 12·B + k, with k in -1 .. +1 (section 4.3)
constexpr int64_t kReportEarly = 1;
constexpr int64_t kReportLatency = 1;

uint32_t cal_ctrl(unsigned log2, unsigned retry, unsigned timeout, bool start) {
  return (timeout << 16) | (retry << 4) | (log2 << 1) | (start ? 1u : 0u);
}

struct GoodExchange {
  int64_t t1 = 0, t4 = 0;  // requester fine times
  uint32_t turn = 0;
};

// True when HOP_DELAY equals the result of the exchanges for one y in reach
bool hop_matches(const Dut& d, const std::vector<GoodExchange>& ex, unsigned log2, int64_t done_cycle,
                 uint32_t hop_read, int64_t* predicted) {
  const unsigned fw = d.fine_w;
  const int64_t n = int64_t{1} << log2;
  if (static_cast<int64_t>(ex.size()) != n) return false;
  int64_t s_rtt = 0, s_turn = 0;
  for (const GoodExchange& e : ex) {
    s_rtt += e.t4 - e.t1;
    s_turn += e.turn;
  }
  bool match = false;
  for (int32_t y : y_near(d, done_cycle)) {
    const int64_t s_c = to_units(s_rtt, y, fw) + n * (int64_t{1} << (6 - fw));
    const int64_t hop = clamp(floor_shift(s_c - s_turn + n, log2 + 1), 0, 0xFFFFFF);
    if (!match) *predicted = hop;
    if (hop == hop_read) {
      match = true;
      *predicted = hop;
    }
  }
  return match;
}

// =============================================================================
// Calibration responses that do not end an exchange as good
// =============================================================================

struct Answer {
  bool stray_first = false;  // a CAL_RESP with another tag comes first
  bool request_first = false;  // a CAL_REQ with the awaited tag comes first
  bool settled = true;
};

// One module whose down line has no module on it. The test answers every
// request itself: responses with another tag, frames of another type and
// responses without SETTLED must neither end the run nor use a retry
// (section 12.3), so every run has RETRY = 0 and fails at the first exchange
// that the design counts as failed. START written during a run is ignored and
// its CAL_CTRL fields apply to the next run.
void cal_responses(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;

  // Down link with the test on the far end
  Line& down = attach_tx(env, d.dn_tx_port);
  env.lines.push_back(std::make_unique<Line>());
  Line& back = *env.lines.back();
  d.dn_line = &back;

  b.start();
  const unsigned timeout = 2048;
  env.write(d, reg::kCalCtrl, cal_ctrl(1, 0, timeout, false));
  std::vector<int64_t> rises, falls;
  d.per_cycle.push_back([&rises, &falls, prev = false](Dut& x) mutable {
    if (x.dn_rx_en != prev) (x.dn_rx_en ? rises : falls).push_back(x.coarse() + 1);
    prev = x.dn_rx_en;
  });
  b.enable();

  size_t scanned = 0;
  unsigned last_tag = 0;
  unsigned requests_seen = 0;
  unsigned tag_bad = 0;

  // Next request on the down line, as launch cycle and tag
  auto next_request = [&](int64_t limit_fs, int64_t& launch, unsigned& tag) {
    const bool found = env.run_until(
        [&] {
          env.run_cycles(d, 16);
          for (; scanned < down.frames.size(); ++scanned) {
            LinkFrame& lf = down.frames[scanned];
            if (!lf.complete) return false;
            const Decoded q = decode_chips(*lf.chips, true, false);
            if (q.cls == kRxOk && q.frame.type == kCalReq) {
              launch = lf.launch_fine >> fw;
              tag = q.frame.seq;
              ++scanned;
              return true;
            }
          }
          return false;
        },
        limit_fs);
    if (found) {
      if (requests_seen++ && tag != ((last_tag + 1) & 0xFF)) ++tag_bad;
      last_tag = tag;
    }
    return found;
  };
  auto fs_of = [&](int64_t cycle) { return d.edge_fs(d.origin() + cycle); };

  // Answers one request; returns the response that should end the exchange
  auto answer = [&](int64_t launch, unsigned tag, const Answer& a, GoodExchange& good) {
    int64_t lead = launch + 450;
    if (a.stray_first || a.request_first) {
      Frame other;
      other.type = a.stray_first ? kCalResp : kCalReq;
      other.seq = a.stray_first ? (tag + 0x55) & 0xFF : tag;
      other.corr_valid = true;
      other.corr = 0x4000;
      inject(back, other, fs_of(lead), d.cycle_fs());
      lead += (a.stray_first ? kCalRespBits : kCalReqBits) * kBitCycles + 60;
    }
    Frame resp;
    resp.type = kCalResp;
    resp.seq = tag;
    resp.corr_valid = a.settled;
    resp.corr = static_cast<uint32_t>((lead - launch - 40) * 128);
    const size_t id = inject(back, resp, fs_of(lead), d.cycle_fs());
    if (std::getenv("VP_TRACE")) {
      report.info("request tag %u at cycle %lld answered at cycle %lld (now %lld), lead %lld fs, now %lld fs", tag,
                  static_cast<long long>(launch), static_cast<long long>(lead), static_cast<long long>(d.coarse()),
                  static_cast<long long>(fs_of(lead)), static_cast<long long>(env.now_fs()));
    }
    good.t1 = launch << fw;
    good.turn = resp.corr;
    return id;
  };

  // dn_rx_en_o over one exchange: from L + 1 to the report of the ending response
  auto check_enable = [&](int64_t launch, size_t resp_id, const char* what) {
    const int64_t end_fs = back.frames[resp_id].end_fs;
    env.run_until([&] { return env.now_fs() > end_fs; }, 20 * kUs);
    env.run_cycles(d, 2 * kReportLatency + 16);
    const LinkFrame& lf = back.frames[resp_id];
    CHECK(lf.stamped, "%s: the response was not received", what);
    const int64_t reported = (lf.ts_fine >> fw) + kCalRespBits * kBitCycles;
    int64_t rise = -1, fall = -1;
    for (int64_t r : rises) {
      if (r > launch - 4 && r < launch + 100) rise = r;
    }
    for (int64_t f : falls) {
      if (f > launch && fall < 0) fall = f;
    }
    CHECK(rise == launch + 1, "%s: dn_rx_en_o rises in cycle %lld, request launched in %lld", what,
          static_cast<long long>(rise), static_cast<long long>(launch));
    CHECK(fall - 1 >= reported - kReportEarly && fall - 1 <= reported + kReportLatency,
          "%s: dn_rx_en_o high until cycle %lld, the ending response is reported from cycle %lld", what,
          static_cast<long long>(fall - 1), static_cast<long long>(reported));
    return lf.ts_fine;
  };

  // Run 1 (two good exchanges): a stray tag then an unsettled answer, a CAL_REQ then a good answer, a good answer
  const double period = b.period_fs();
  int64_t launch = 0;
  unsigned tag = 0;
  std::vector<GoodExchange> run;
  GoodExchange ex;
  CHECK(next_request(static_cast<int64_t>(400 * period), launch, tag), "no request after the frequency step");
  if (!requests_seen) return;
  size_t id = answer(launch, tag, {true, false, false}, ex);
  check_enable(launch, id, "stray tag, then unsettled");
  const uint32_t st_unsettled = b.status();
  CHECK((st_unsettled & kCalBusy) && !(env.read(d, reg::kEvent) & (1u << kEvCalFail)),
        "run not in progress after an unsettled exchange (STATUS 0x%08x)", st_unsettled);

  CHECK(next_request(static_cast<int64_t>(40 * period), launch, tag), "no repeat of the unsettled exchange");
  id = answer(launch, tag, {false, true, true}, ex);
  ex.t4 = check_enable(launch, id, "CAL_REQ, then good");
  run.push_back(ex);

  CHECK(next_request(static_cast<int64_t>(40 * period), launch, tag), "no second exchange");
  id = answer(launch, tag, {}, ex);
  ex.t4 = check_enable(launch, id, "good");
  run.push_back(ex);
  const int64_t done1 = (ex.t4 >> fw) + kCalRespBits * kBitCycles;
  env.run_cycles(d, 200);
  const uint32_t ev1 = env.read(d, reg::kEvent);
  const uint32_t hop1 = env.read(d, reg::kHopDelay);
  int64_t pred1 = 0;
  const bool match1 = hop_matches(d, run, 1, done1, hop1, &pred1);
  report.figure("cover_run1_hop", hop1, "correction units");
  CHECK((ev1 & (1u << kEvCalDone)) && !(ev1 & (1u << kEvCalFail)), "run 1: EVENT 0x%05x", ev1);
  CHECK(!(b.status() & kCalBusy) && (b.status() & kCalDoneBit), "run 1: STATUS 0x%08x", b.status());
  CHECK(match1, "run 1: HOP_DELAY %u, section 12.4 gives %lld", hop1, static_cast<long long>(pred1));
  env.write(d, reg::kEvent, (1u << kEvCalDone) | (1u << kEvCalFail));

  // Run 2 on START, with a second START during it that asks for four exchanges
  run.clear();
  env.write(d, reg::kCalCtrl, cal_ctrl(1, 0, timeout, true));
  CHECK(next_request(static_cast<int64_t>(40 * period), launch, tag), "no request after START");
  env.write(d, reg::kCalCtrl, cal_ctrl(2, 0, timeout, true));
  id = answer(launch, tag, {}, ex);
  ex.t4 = check_enable(launch, id, "run 2, first");
  run.push_back(ex);
  CHECK(next_request(static_cast<int64_t>(40 * period), launch, tag), "run 2: no second request");
  id = answer(launch, tag, {}, ex);
  ex.t4 = check_enable(launch, id, "run 2, second");
  run.push_back(ex);
  const int64_t done2 = (ex.t4 >> fw) + kCalRespBits * kBitCycles;
  env.run_cycles(d, 200);
  const uint32_t hop2 = env.read(d, reg::kHopDelay);
  int64_t pred2 = 0;
  CHECK(hop_matches(d, run, 1, done2, hop2, &pred2), "run 2: HOP_DELAY %u, section 12.4 gives %lld", hop2,
        static_cast<long long>(pred2));
  CHECK(env.read(d, reg::kEvent) & (1u << kEvCalDone), "run 2: no CAL_DONE after two exchanges");

  // The ignored START leaves no run behind
  const unsigned before_idle = requests_seen;
  bool busy_again = false;
  for (unsigned f = 0; f < 3 * s.m; ++f) {
    env.run_fs(static_cast<int64_t>(period));
    busy_again = busy_again || (b.status() & kCalBusy);
  }
  int64_t extra_launch = 0;
  unsigned extra_tag = 0;
  const bool extra = next_request(1, extra_launch, extra_tag);
  CHECK(!busy_again && !extra, "a run follows a START written during run 2 (CAL_BUSY %d, request %d)", busy_again,
        extra);
  requests_seen = before_idle + (extra ? 1 : 0);
  env.write(d, reg::kEvent, (1u << kEvCalDone) | (1u << kEvCalFail));

  // Run 3 takes the four exchanges written during run 2
  run.clear();
  env.write(d, reg::kCalCtrl, (env.read(d, reg::kCalCtrl) & ~1u) | 1u);
  int64_t done3 = 0;
  for (unsigned i = 0; i < 4; ++i) {
    if (!next_request(static_cast<int64_t>(40 * period), launch, tag)) {
      report.fail("run 3: request %u of 4 not launched", i + 1);
      break;
    }
    id = answer(launch, tag, {}, ex);
    ex.t4 = check_enable(launch, id, "run 3");
    run.push_back(ex);
    done3 = (ex.t4 >> fw) + kCalRespBits * kBitCycles;
    if (i == 1) {
      CHECK(!(env.read(d, reg::kEvent) & (1u << kEvCalDone)), "run 3 ends after two of four exchanges");
    }
  }
  env.run_cycles(d, 200);
  const uint32_t hop3 = env.read(d, reg::kHopDelay);
  int64_t pred3 = 0;
  CHECK(hop_matches(d, run, 2, done3, hop3, &pred3), "run 3: HOP_DELAY %u, section 12.4 gives %lld", hop3,
        static_cast<long long>(pred3));
  CHECK(env.read(d, reg::kEvent) & (1u << kEvCalDone), "run 3: no CAL_DONE after four exchanges");
  CHECK(tag_bad == 0, "%u of %u exchange tags do not advance by one", tag_bad, requests_seen);
  report.figure("cover_requests", requests_seen, "requests");
  d.per_cycle.clear();
}

// =============================================================================
// Window opened late (section 5.2)
// =============================================================================

// GUARD is raised past the rule GUARD·2^F + W − A ≤ T + 16·2^F, so the enable
// rises when the prediction is known. That is no sooner than the reference
// commit point of the valley before the boundary, where the model starts the
// window, and, by the rule, no later than T + 16 cycles before the boundary.
// The frames must still be accepted in every window.
void window_late(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.build();
  Dut& d = *b.dut;
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);

  const uint32_t guard = 640;
  env.write(d, reg::kGuard, guard);
  b.run_frames(2);
  std::vector<int64_t> rises;
  d.per_cycle.push_back([&rises, prev = true](Dut& x) mutable {
    if (x.rx_en && !prev) rises.push_back(x.coarse() + 1);
    prev = x.rx_en;
  });
  const size_t first = d.model->windows().size();
  uint32_t events = 0;
  b.run_frames(16, true, [&](unsigned) { events |= b.last_events; });
  d.per_cycle.clear();

  // Every window's enable against the model, and earlier than GUARD before pred − W_eff would allow
  const auto& wins = d.model->windows();
  unsigned late = 0, matched = 0;
  int64_t worst = 0;
  for (size_t w = first + 1; w < wins.size(); ++w) {
    int64_t best = INT64_MAX;
    for (int64_t r : rises) {
      if (std::llabs(r - wins[w].rx_rise) < std::llabs(best)) best = r - wins[w].rx_rise;
    }
    if (std::llabs(best) > 200) continue;
    ++matched;
    worst = std::max<int64_t>(worst, std::llabs(best));
    const int64_t planned = (wins[w].lo >> d.fine_w) - guard;
    if (wins[w].rx_rise > planned) ++late;
    if (std::getenv("VP_TRACE")) {
      report.info("window %u: rise %lld, model %lld, planned %lld, boundary %lld, lo %lld", wins[w].seq,
                  static_cast<long long>(wins[w].rx_rise + best), static_cast<long long>(wins[w].rx_rise),
                  static_cast<long long>(planned), static_cast<long long>(wins[w].zf >> d.fine_w),
                  static_cast<long long>(wins[w].lo >> d.fine_w));
    }
    const int64_t latest = (wins[w].zf >> d.fine_w) - static_cast<int64_t>(s.period_cycles) - 16;
    CHECK(best >= 0 && wins[w].rx_rise + best <= latest,
          "window of sequence %u: enable rises in cycle %lld, the prediction is known from cycle %lld and by %lld",
          wins[w].seq, static_cast<long long>(wins[w].rx_rise + best), static_cast<long long>(wins[w].rx_rise),
          static_cast<long long>(latest));
    CHECK(wins[w].outcome == 0, "window of sequence %u: outcome %d", wins[w].seq, wins[w].outcome);
  }
  report.figure("window_late_windows", late, "of the windows opened late");
  report.figure("window_late_rise_worst", static_cast<double>(worst), "cycles from the model");
  CHECK(matched >= 14 && late == matched, "%u of %u windows opened late", late, matched);
  CHECK(!(events & ((1u << kEvMiss) | (1u << kEvWinRej) | (1u << kEvHoldover))), "events 0x%05x", events);
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & 8), "state %u at the end", st & 7);
}

// =============================================================================
// Register writes that meet an event (sections 13.4 and 15)
// =============================================================================

// One APB write whose access phase falls in a chosen cycle. The write is
// queued three cycles ahead from the per-cycle hook, which the bus then holds
// for its setup phase, so no other access may be in flight at that time.
struct TimedWrite {
  int64_t cycle = -1;
  uint32_t addr = 0, data = 0;
  std::shared_ptr<ApbOp> op;
};

struct Meeting {
  unsigned frames = 0, meetings = 0, before = 0, after = 0;
};

// Frames of one locked module, each with a write placed at the cycle of its
// event plus an offset. The event's cycle X is taken from irq_o, which is
// the registered OR of EVENT & EVENT_EN and so rises in cycle X + 2. check()
// gets the write cycle, X and the frame's timestamp.
Meeting sweep(Env& env, Bench& b, unsigned event, uint32_t addr, uint32_t data, const std::vector<int>& offsets,
              const std::function<void()>& before_frame,
              const std::function<void(int64_t, int64_t, uint32_t, bool)>& check) {
  Dut& d = *b.dut;
  Line& line = b.link->line;
  TimedWrite tw;
  std::vector<int64_t> irq_rises;
  int64_t ts_cycle = -1;
  uint32_t ts = 0;
  int64_t lag = -1;  // X minus the leading-edge cycle, learned from the first two frames
  int offset = 0;
  bool armed = false;
  size_t watched = line.frames.size();
  d.per_cycle.push_back([&, prev = true](Dut& x) mutable {
    if (x.irq && !prev) irq_rises.push_back(x.coarse() + 1);
    prev = x.irq;
    for (; watched < line.frames.size(); ++watched) {
      const LinkFrame& lf = line.frames[watched];
      if (!lf.seen) break;
      if (!lf.stamped) continue;
      ts_cycle = lf.ts_fine >> x.fine_w;
      ts = static_cast<uint32_t>(lf.ts_fine);
      if (armed && lag >= 0) tw.cycle = ts_cycle + lag + offset;
    }
    if (tw.cycle >= 0 && !tw.op && x.coarse() + 3 == tw.cycle) tw.op = x.apb(true, tw.addr, tw.data);
  });

  env.write(d, reg::kEventEn, 1u << event);
  env.write(d, reg::kEvent, 0x3FFFF);
  Meeting m;
  const int64_t frame_fs = static_cast<int64_t>(b.sc.m * b.period_fs());
  for (size_t k = 0; k < offsets.size() + 2; ++k) {
    if (before_frame) before_frame();
    tw = {};
    tw.addr = addr;
    tw.data = data;
    armed = k >= 2;
    offset = armed ? offsets[k - 2] : 0;
    const int64_t start_ts = ts_cycle;
    const size_t rises_before = irq_rises.size();
    env.run_until([&] { return ts_cycle != start_ts; }, 2 * frame_fs);
    env.run_cycles(d, kSyncBits * kBitCycles + 200);
    const int64_t x = irq_rises.size() > rises_before ? irq_rises[rises_before] - 2 : -1;
    struct Rearm {
      Env& env;
      Dut& d;
      unsigned event;
      ~Rearm() { env.write(d, reg::kEvent, 1u << event); }
    } rearm{env, d, event};
    if (!armed) {
      CHECK(x >= 0, "no irq_o for the event of frame %zu", k);
      if (x >= 0) lag = x - ts_cycle;
      continue;
    }
    CHECK(tw.op && tw.op->done && tw.op->cycle == tw.cycle, "write planned for cycle %lld went in cycle %lld",
          static_cast<long long>(tw.cycle), static_cast<long long>(tw.op ? tw.op->cycle : -1));
    ++m.frames;
    if (x < 0) {
      report.fail("frame %zu: no irq_o, the event was never set (write in cycle %lld, %lld after the edge)", k,
                  static_cast<long long>(tw.cycle), static_cast<long long>(tw.cycle - ts_cycle));
      continue;
    }
    if (tw.cycle == x) ++m.meetings;
    if (tw.cycle < x) ++m.before;
    if (tw.cycle > x) ++m.after;
    check(tw.cycle, x, ts, tw.cycle <= x);
  }
  d.per_cycle.clear();
  env.write(d, reg::kEventEn, 0);
  return m;
}

// Frames in pairs. The first frame of a pair is captured with EVENT.CAP
// clear, which shows the update's cycle X against the leading edge through
// irq_o (rising in X + 2). The second frame's update meets EVENT.CAP still set,
// and a W1C of EVENT.CAP is written near its X:
//   before X   irq_o falls and rises again in X + 2, the frame is captured
//   in X       irq_o never falls, the frame is captured (section 15)
//   after X    irq_o falls and stays low, the first frame stays captured
Meeting capture_meet(Env& env, Bench& b) {
  Dut& d = *b.dut;
  Line& line = b.link->line;
  TimedWrite tw;
  std::vector<std::pair<int64_t, bool>> irq_edges;
  int64_t ts_cycle = -1;
  uint32_t ts = 0;
  int64_t lag = -1;
  int offset = 0;
  bool armed = false;
  size_t watched = line.frames.size();
  d.per_cycle.push_back([&, prev = false](Dut& x) mutable {
    if (x.irq != prev) irq_edges.push_back({x.coarse() + 1, x.irq});
    prev = x.irq;
    for (; watched < line.frames.size(); ++watched) {
      const LinkFrame& lf = line.frames[watched];
      if (!lf.seen) break;
      if (!lf.stamped) continue;
      ts_cycle = lf.ts_fine >> x.fine_w;
      ts = static_cast<uint32_t>(lf.ts_fine);
      if (armed && lag >= 0) tw.cycle = ts_cycle + lag + offset;
    }
    if (tw.cycle >= 0 && !tw.op && x.coarse() + 3 == tw.cycle) tw.op = x.apb(true, tw.addr, tw.data);
  });
  env.write(d, reg::kEventEn, 1u << kEvCap);

  const std::vector<int> offsets = {-2, -1, 0, 1, 2, 0, -1, 1, 0, -1, 0, 1, 0, -2};
  const int64_t frame_fs = static_cast<int64_t>(b.sc.m * b.period_fs());
  auto next_frame = [&] {
    const int64_t start_ts = ts_cycle;
    env.run_until([&] { return ts_cycle != start_ts; }, 2 * frame_fs);
    env.run_cycles(d, kSyncBits * kBitCycles + 200);
  };
  Meeting m;
  for (int o : offsets) {
    // First frame of the pair, captured with EVENT.CAP clear
    env.write(d, reg::kEvent, 1u << kEvCap);
    armed = false;
    tw = {};
    size_t edges = irq_edges.size();
    next_frame();
    const uint32_t ts_first = ts;
    int64_t rise = -1;
    for (size_t i = edges; i < irq_edges.size(); ++i) {
      if (irq_edges[i].second && rise < 0) rise = irq_edges[i].first;
    }
    const uint32_t cap_first = env.read(d, reg::kCapTs);
    CHECK(rise >= 0 && cap_first == ts_first, "first frame: irq_o rise %lld, CAP_TS 0x%08x, frame 0x%08x",
          static_cast<long long>(rise), cap_first, ts_first);
    if (rise < 0) continue;
    lag = rise - 2 - ts_cycle;

    // Second frame, its update against the write
    tw = {};
    tw.addr = reg::kEvent;
    tw.data = 1u << kEvCap;
    offset = o;
    armed = true;
    edges = irq_edges.size();
    next_frame();
    armed = false;
    const uint32_t cap_ts = env.read(d, reg::kCapTs);
    const bool cap_set = (env.read(d, reg::kEvent) >> kEvCap) & 1u;
    CHECK(tw.op && tw.op->done && tw.op->cycle == tw.cycle, "write planned for cycle %lld went in cycle %lld",
          static_cast<long long>(tw.cycle), static_cast<long long>(tw.op ? tw.op->cycle : -1));
    int64_t fall = -1, again = -1;
    for (size_t i = edges; i < irq_edges.size(); ++i) {
      if (!irq_edges[i].second && fall < 0) fall = irq_edges[i].first;
      if (irq_edges[i].second && fall >= 0 && again < 0) again = irq_edges[i].first;
    }
    ++m.frames;
    const int64_t a = tw.cycle;
    if (fall < 0) {
      ++m.meetings;
      CHECK(cap_set && cap_ts == ts, "write in the update cycle %lld: EVENT.CAP %d, CAP_TS 0x%08x, frame 0x%08x",
            static_cast<long long>(a), cap_set, cap_ts, ts);
    } else if (again >= 0) {
      ++m.before;
      CHECK(fall == a + 2 && a < again - 2 && cap_set && cap_ts == ts,
            "write in cycle %lld before the update in %lld: irq_o falls in %lld, EVENT.CAP %d, CAP_TS 0x%08x, "
            "frame 0x%08x", static_cast<long long>(a), static_cast<long long>(again - 2),
            static_cast<long long>(fall), cap_set, cap_ts, ts);
    } else {
      ++m.after;
      CHECK(fall == a + 2 && !cap_set && cap_ts == ts_first,
            "write in cycle %lld after the update: irq_o falls in %lld, EVENT.CAP %d, CAP_TS 0x%08x, first frame "
            "0x%08x", static_cast<long long>(a), static_cast<long long>(fall), cap_set, cap_ts, ts_first);
    }
  }
  d.per_cycle.clear();
  env.write(d, reg::kEventEn, 0);
  return m;
}

// An update in the cycle of a W1C of EVENT.CAP, and a SEQJUMP_CNT clear in the
// cycle of a sequence jump. Writes one or two cycles either side of the
// event show the order, and the writes in the event's cycle show the
// outcome of section 15.
void regs_meet(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  bool jump_next = false;
  b.hook([&](unsigned, FramePlan& p) {
    if (!jump_next) return;
    jump_next = false;
    ++b.link->seq_skip;
    p.frame.seq = (p.frame.seq + 1) & 0xFF;
  });
  b.start();
  Dut& d = *b.dut;
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);

  // Capture of an update in the cycle of a write that clears EVENT.CAP
  const Meeting cap = capture_meet(env, b);
  report.figure("cap_meet_pairs", cap.frames, "frame pairs");
  report.figure("cap_meet_meetings", cap.meetings, "writes in the update cycle");
  CHECK(cap.meetings >= 1 && cap.before >= 1 && cap.after >= 1,
        "EVENT.CAP writes: %u before, %u in, %u after the update cycle", cap.before, cap.meetings, cap.after);
  env.write(d, reg::kEvent, 0x3FFFF);
  b.run_frames(2);

  // Counter clear against an increment: the counter reads 1 when the clear is
  // not later than the increment, 0 otherwise
  unsigned cnt_bad = 0;
  const std::vector<int> jumps = {-1, 0, -1, 0, -2, 0, 1, -1, 0, 2, -1, 0};
  const Meeting cnt = sweep(env, b, kEvSeqJump, reg::kSeqJumpCnt, 0, jumps, [&] { jump_next = true; },
                            [&](int64_t write, int64_t x, uint32_t, bool set) {
                              const uint32_t got = env.read(d, reg::kSeqJumpCnt);
                              if (got != (set ? 1u : 0u)) {
                                ++cnt_bad;
                                report.fail("clear %lld cycles from the increment: SEQJUMP_CNT %u, %u expected",
                                            static_cast<long long>(write - x), got, set ? 1u : 0u);
                              }
                            });
  report.figure("cnt_meet_frames", cnt.frames, "frames");
  report.figure("cnt_meet_meetings", cnt.meetings, "clears in the increment cycle");
  CHECK(cnt.meetings >= 1 && cnt.before >= 1 && cnt.after >= 1,
        "counter clears: %u before, %u in, %u after the increment cycle", cnt.before, cnt.meetings, cnt.after);

  // The model follows again once both are cleared
  env.write(d, reg::kSeqJumpCnt, 0);
  env.write(d, reg::kEvent, 0x3FFFF);
  b.run_frames(3);
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & 8), "state %u at the end", st & 7);
}

// =============================================================================
// End of a run against a forwarded frame (master-time conversion)
// =============================================================================

// Two modules at 2 MHz, M = 9, without jitter. The hop delay is stepped by
// half a cycle from run to run, so the report of the last response moves
// across the conversion of the next forwarded frame. Every run must give the
// hop delay of section 12.4 and leave every forwarded frame on time.
void cal_end_sweep(Env& env) {
  constexpr double kPeriodCycles = 240;
  Scenario s0;
  s0.period_cycles = kPeriodCycles;
  s0.m = 9;
  s0.jitter_ps = 0;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -70;
  Bench b1(env, s1);
  b1.create_below(b0, 30.0);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;
  const Master& master = *b0.master;
  const double period = b0.period_fs();

  b0.start();
  b1.start();
  for (Dut* d : {&d0, &d1}) {
    const uint32_t p_nom = static_cast<uint32_t>(kPeriodCycles) << d->fine_w;
    int shift = 0;
    while (std::ldexp(1.0, 18 + shift + 1) / p_nom < 262143.0) ++shift;
    env.write(*d, reg::kPNomInt, p_nom);
    env.write(*d, reg::kRecip, (static_cast<uint32_t>(shift) << 24) |
                                   static_cast<uint32_t>(std::lround(std::ldexp(1.0, 18 + shift) / p_nom)));
  }
  env.write(d1, reg::kHopDefault, 1);
  b0.enable();
  b1.enable();
  const bool up = env.run_until(
      [&] {
        env.run_fs(static_cast<int64_t>(period));
        return (b0.status() & 8) && (b1.status() & 8) && (b0.status() & kCalDoneBit);
      },
      static_cast<int64_t>(1000 * period));
  CHECK(up, "chain not locked and calibrated after 1,000 periods");
  if (!up) return;

  TxPort& down = *d0.dn_tx_port;
  TxPort& back = *d1.up_tx_port;
  const double step_ns = kNominalCycleFs / 2e6;
  unsigned runs = 0, bad = 0;
  double closest = 1e9;
  for (unsigned k = 0; k < 72; ++k) {
    env.run_until([&] { return down.frame < 0 && back.frame < 0 && down.low_cycles > 200 && back.low_cycles > 200; },
                  100 * kUs);
    const double hop_fs = (30.0 + k * step_ns) * 1e6;
    down.delay_fs = back.delay_fs = hop_fs;
    env.write(d0, reg::kEvent, (1u << kEvCalDone) | (1u << kEvCalFail));
    const uint32_t hop_before = env.read(d0, reg::kHopDelay);
    const int64_t from = env.now_fs();
    env.write(d0, reg::kCalCtrl, (env.read(d0, reg::kCalCtrl) & ~0xFu) | 1u);
    const bool done = env.run_until(
        [&] {
          env.run_cycles(d0, 100);
          return !(b0.status() & kCalBusy) && (env.read(d0, reg::kEvent) & (1u << kEvCalDone));
        },
        static_cast<int64_t>(40 * period));
    env.run_cycles(d0, 1500);
    ++runs;
    const HopCheck h = check_hop(env, d0, d1, hop_fs, master, from, 0, hop_before, false);

    // Distance from the end of the run to the report of the next forwarded frame
    for (const LinkFrame& lf : down.line->frames) {
      if (!lf.launched || lf.launch_epoch != d0.epoch() || lf.launch_fine <= h.done_fine) continue;
      const Decoded o = decode_chips(*lf.chips, true, false);
      if (o.cls != kRxOk || o.frame.type != kSync) continue;
      const double gap = static_cast<double>(((lf.launch_fine - h.done_fine) >> d0.fine_w) - 23);
      closest = std::min(closest, std::fabs(gap));
      if (std::getenv("VP_TRACE")) report.info("run %u: next forwarded frame reported %.0f cycles after the run", k, gap);
      break;
    }
    const bool ok = done && h.complete && h.hop_match && h.fwd_bad == 0 && h.turn_bad == 0 &&
                    h.fwd_res_max - h.fwd_res_min <= 4 && h.req_in_frame == 0 && h.no_follows == 0;
    if (!ok) {
      ++bad;
      report.fail("hop %.2f ns: CAL_DONE %d, HOP_DELAY %u, section 12.4 gives %lld, %u of %u forwarded corrections "
                  "wrong, residence %.1f to %.1f cycles",
                  hop_fs / 1e6, done, h.hop_read, static_cast<long long>(h.hop_pred), h.fwd_bad, h.fwd_checked,
                  h.fwd_res_min, h.fwd_res_max);
    }
  }
  report.figure("cal_end_sweep_runs", runs, "runs");
  report.figure("cal_end_sweep_closest", closest, "cycles from a run's end to a forwarded frame's report");
  CHECK(bad == 0, "%u of %u runs wrong", bad, runs);
  const uint32_t st1 = b1.status();
  CHECK((st1 & 7) == kTrack && (st1 & 8), "module 2 in state %u at the end", st1 & 7);
}

// =============================================================================
// A request from above while the previous response is in progress (section 12.5)
// =============================================================================

// A module above that keeps to section 12.3 cannot send a request while its
// previous one is still answered, so the test sends them on the upstream line
// itself. A SYNC frame flagged CAL_FOLLOWS keeps the receiver on, request A
// follows it, request B comes while A's response is in progress and is not
// answered, and request C comes in the hold after A's response and is answered.
void cal_answer_busy(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  int64_t flagged = -1;
  b.hook([&](unsigned j, FramePlan& p) {
    if (static_cast<int64_t>(j) == flagged) p.frame.cal_follows = true;
  });

  // Response line of the module, read by the test
  Line& answers = attach_tx(env, d.up_tx_port);

  b.start();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);

  // Requests placed from the leading edge of the flagged SYNC frame, in cycles of the module
  Line& up = b.link->line;
  flagged = static_cast<int64_t>(b.link->next_frame) + 1;
  env.run_until([&] { return up.frames.size() && up.frames.back().index == static_cast<unsigned>(flagged); },
                static_cast<int64_t>(40 * b.period_fs()));
  const int64_t sync_lead = up.frames.back().lead_fs;
  const unsigned tags[3] = {0x31, 0x32, 0x33};
  const int64_t lead_cycles[3] = {kSyncBits * kBitCycles + 100, kSyncBits * kBitCycles + 100 + kCalReqBits *
                                  kBitCycles + 100, kSyncBits * kBitCycles + 100 + kCalReqBits * kBitCycles + 800};
  size_t ids[3];
  for (unsigned i = 0; i < 3; ++i) {
    Frame q;
    q.type = kCalReq;
    q.seq = tags[i];
    ids[i] = inject(up, q, sync_lead + std::llround(lead_cycles[i] * d.cycle_fs()), d.cycle_fs());
  }
  env.run_fs(static_cast<int64_t>(lead_cycles[2] * d.cycle_fs()) + 3000 * kNs);
  b.run_frames(2);

  // Responses by tag, each against section 12.5
  unsigned answered[3] = {0, 0, 0};
  for (LinkFrame& lf : answers.frames) {
    if (!lf.launched || !lf.complete) continue;
    const Decoded r = decode_chips(*lf.chips, true, false);
    if (r.cls != kRxOk || r.frame.type != kCalResp) continue;
    for (unsigned i = 0; i < 3; ++i) {
      if (r.frame.seq != tags[i]) continue;
      ++answered[i];
      const LinkFrame& q = up.frames[ids[i]];
      CHECK(q.stamped, "request %c answered but never timestamped", 'A' + i);
      if (!q.stamped) continue;
      const int64_t wait = (lf.launch_fine >> fw) - (q.ts_fine >> fw);
      const int64_t due = kCalReqBits * kBitCycles + 22;
      CHECK(wait >= due - 1 && wait <= due + kReportLatency, "request %c answered %lld cycles after its edge, %lld due",
            'A' + i, static_cast<long long>(wait), static_cast<long long>(due));
      const int64_t turn = lf.launch_fine - q.ts_fine;
      bool turn_ok = false;
      for (int32_t y : y_near(d, (lf.launch_fine >> fw) - 21)) {
        turn_ok = turn_ok ||
                  clamp(to_units(turn, y, fw) - (int64_t{1} << (6 - fw)), 0, 0xFFFFFF) == r.frame.corr;
      }
      CHECK(turn_ok, "request %c: turnaround %u differs from section 12.5 for t3 - t2 = %lld fine steps", 'A' + i,
            r.frame.corr, static_cast<long long>(turn));
      CHECK(r.frame.corr_valid, "request %c answered without SETTLED by a locked module", 'A' + i);
    }
  }
  report.figure("overlap_answered_a", answered[0], "responses");
  report.figure("overlap_answered_b", answered[1], "responses");
  report.figure("overlap_answered_c", answered[2], "responses");
  CHECK(answered[0] == 1, "request A answered %u times", answered[0]);
  CHECK(answered[1] == 0, "request B, reported while the response to A is in progress, answered %u times",
        answered[1]);
  CHECK(answered[2] == 1, "request C, reported in the hold after the response to A, answered %u times", answered[2]);
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & 8), "state %u at the end", st & 7);
}

Register r1("cal_responses", cal_responses);
Register r2("window_late", window_late);
Register r3("regs_meet", regs_meet);
Register r4("cal_end_sweep", cal_end_sweep);
Register r5("cal_answer_busy", cal_answer_busy);

}  // namespace

}  // namespace vp
