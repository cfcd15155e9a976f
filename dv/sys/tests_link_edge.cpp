// =============================================================================
// tests_link_edge.cpp : link receiver corner cases at the top level
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kStepped = 1u << 4;
constexpr uint32_t kRxErrors = (1u << kEvCrcErr) | (1u << kEvCodeErr) | (1u << kEvTdcMiss);
constexpr int64_t kSyncCycles = kSyncBits * kBitCycles;

// A forwarded SYNC frame has left dn_tx_o by then (section 12.1)
constexpr int64_t kForwardedBy = 2 * kSyncCycles + 200;

// =============================================================================
// Counters, forwarded frames and injected chips
// =============================================================================

struct Counts {
  uint32_t miss = 0, crc = 0, code = 0, winrej = 0, seqjump = 0, tdcmiss = 0;
};

Counts counts(Env& env, Dut& d) {
  Counts c;
  c.miss = env.read(d, reg::kMissCnt);
  c.crc = env.read(d, reg::kCrcCnt);
  c.code = env.read(d, reg::kCodeCnt);
  c.winrej = env.read(d, reg::kWinRejCnt);
  c.seqjump = env.read(d, reg::kSeqJumpCnt);
  c.tdcmiss = env.read(d, reg::kTdcMissCnt);
  return c;
}

void clear_counts(Env& env, Dut& d) {
  for (uint32_t a : {reg::kMissCnt, reg::kCrcCnt, reg::kCodeCnt, reg::kWinRejCnt, reg::kSeqJumpCnt,
                     reg::kTdcMissCnt}) {
    env.write(d, a, 0);
  }
  env.write(d, reg::kEvent, 0x3FFFF);
}

// Down line of a single module, read by the test
Line& attach_down(Env& env, Dut& d) { return attach_tx(env, d.dn_tx_port); }

// SYNC frames with a sequence launched on the down line from a frame index on
unsigned forwarded(const Line& down, size_t from, unsigned seq) {
  unsigned n = 0;
  for (size_t i = from; i < down.frames.size(); ++i) {
    const LinkFrame& lf = down.frames[i];
    if (!lf.launched || !lf.complete) continue;
    const Decoded q = decode_chips(*lf.chips, true, false);
    if (q.cls == kRxOk && q.frame.type == kSync && q.frame.seq == seq) ++n;
  }
  return n;
}

// Every SYNC frame launched on the down line from a frame index on
unsigned forwarded_all(const Line& down, size_t from) {
  unsigned n = 0;
  for (size_t i = from; i < down.frames.size(); ++i) {
    const LinkFrame& lf = down.frames[i];
    if (!lf.launched || !lf.complete) continue;
    const Decoded q = decode_chips(*lf.chips, true, false);
    if (q.cls == kRxOk && q.frame.type == kSync) ++n;
  }
  return n;
}

// Frame of a link by its master index, or -1
int find_frame(const Line& line, unsigned index) {
  for (size_t i = 0; i < line.frames.size(); ++i) {
    if (line.frames[i].index == index && line.frames[i].plan.frame.type == kSync) return static_cast<int>(i);
  }
  return -1;
}

// Master frame whose leading edge is at least ahead_fs away, with its nominal
// leading edge. Frames are generated less than a microsecond ahead.
unsigned frame_ahead(Env& env, Bench& b, double ahead_fs, double* lead) {
  unsigned j = b.link->next_frame;
  while (b.master->frame_zero_fs(j) + b.master->phase_fs + b.link->delay_fs <
         static_cast<double>(env.now_fs()) + ahead_fs) {
    ++j;
  }
  *lead = b.master->frame_zero_fs(j) + b.master->phase_fs + b.link->delay_fs;
  return j;
}

// Chips of a SYNC frame up to bit, then a chip pair at level, then count chips at level
std::vector<uint8_t> violation_run(const Frame& f, unsigned bit, bool level, unsigned count) {
  std::vector<uint8_t> chips = manchester(encode_bits(f));
  chips.resize(2 * bit);
  chips.insert(chips.end(), 2 + count, level ? 1 : 0);
  return chips;
}

// Front end enable rises, as the edge index at which the harness reads it
struct RiseLog {
  std::vector<int64_t> edges;
  void attach(Dut& d) {
    d.per_cycle.push_back([this, prev = false](Dut& x) mutable {
      if (x.rx_en && !prev) edges.push_back(x.edge_index());
      prev = x.rx_en;
    });
  }
  // Cycles from a leading edge to the moment the front end delivers the line
  double into(const Dut& d, int64_t lead_fs, int64_t after_fs) const {
    for (int64_t m : edges) {
      const double on = static_cast<double>(d.edge_fs(m)) + d.wake_fs;
      if (on >= static_cast<double>(after_fs)) return (on - static_cast<double>(lead_fs)) / d.cycle_fs();
    }
    return -1;
  }
};

struct Spot {
  const char* name;
  unsigned from;    // first chip searched for the fragment's leading edge
  int64_t lo, hi;   // field bounds in cycles
};

// The field bounds are those of section 4.2: preamble bits 0 to 3, payload
// bits 4 to 61, CRC bits 62 to 77
const Spot kSpots[] = {{"preamble", 2, 0, 48}, {"payload", 66, 48, 744}, {"CRC", 136, 744, kSyncCycles}};

// Leading edge of the fragment that the receiver takes, as the first rising
// chip boundary from a chip on, with the error its decode must raise. A
// fragment that would decode as a CRC-valid frame is passed over.
struct Fragment {
  unsigned chip = 0;
  unsigned error = kEvCodeErr;
};

Fragment fragment_at(const std::vector<uint8_t>& chips, unsigned from) {
  for (unsigned c = std::max(1u, from); c < chips.size(); ++c) {
    if (chips[c - 1] || !chips[c]) continue;
    const std::vector<uint8_t> rest(chips.begin() + c, chips.end());
    const Decoded q = decode_chips(rest, true, false);
    if (q.cls == kRxOk) continue;
    return {c, q.cls == kRxCrcErr ? kEvCrcErr : kEvCodeErr};
  }
  return {};
}

// Chips of the master's frame j as the link will send it
std::vector<uint8_t> master_chips(const Bench& b, unsigned j) {
  Frame f;
  f.corr_valid = b.link->corr_valid;
  f.seq = (b.master->seq0 + j + static_cast<unsigned>(b.link->seq_skip)) & 0xFF;
  f.n_active = b.master->n_active;
  f.corr = b.link->hop_correction();
  return manchester(encode_bits(f));
}

// =============================================================================
// Receiver enabled inside a frame
// =============================================================================

// The harness front end holds its output low while it wakes up, so the
// receiver sees idle line and takes the next rising transition inside the
// frame as a leading edge (section 4.3). The wake-up ends in a low chip, and
// the rest of the frame from the next rising chip boundary is decoded as a
// fragment: it raises the one error of its decode, is neither accepted nor
// forwarded, and the next whole frame is taken normally. CTRL.EN set inside a
// frame covers ACQUIRE, where the enable follows CTRL.EN, and a frame moved
// ahead of its window covers TRACK, where the enable rises at the window.
void link_enable_mid(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  Line& down = attach_down(env, d);
  Line& up = b.link->line;
  const double cycle = d.cycle_fs();
  RiseLog rises;
  rises.attach(d);
  b.start();

  auto generated = [&](unsigned j) {
    env.run_until([&] { return find_frame(up, j) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
    return find_frame(up, j);
  };

  // CTRL.EN set inside a frame, from OFF
  unsigned ok = 0;
  for (const Spot& spot : kSpots) {
    clear_counts(env, d);
    const size_t down_from = down.frames.size();
    double lead_nominal = 0;
    const unsigned index = frame_ahead(env, b, 2000 * cycle, &lead_nominal);
    const int fi = generated(index);
    if (fi < 0) {
      report.fail("CTRL.EN in the %s: frame not generated", spot.name);
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    const Fragment frag = fragment_at(*up.frames[static_cast<size_t>(fi)].chips, spot.from);
    const double edge = static_cast<double>(frag.chip * kChipCycles);

    // The write's enable reaches the front end about one cycle later than the window's
    b.run_to(static_cast<double>(lead) + (edge - 4) * cycle - d.wake_fs - 3 * cycle);
    const int64_t write_fs = env.now_fs();
    b.enable();
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 300) * cycle);
    const double into = rises.into(d, lead, write_fs);
    const Counts c = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    report.info("CTRL.EN in the %s: line delivered %.1f cycles into the frame, fragment from chip %u, events 0x%05x",
                spot.name, into, frag.chip, ev);
    CHECK(frag.chip && edge >= static_cast<double>(spot.lo) && edge < static_cast<double>(spot.hi) &&
              into > edge - kChipCycles + 0.5 && into < edge - 0.5,
          "CTRL.EN in the %s: line delivered %.1f cycles into the frame, fragment from cycle %.0f", spot.name, into,
          edge);
    const unsigned e = frag.error;
    const bool rejected = (ev & kRxErrors) == (1u << e) && c.code == (e == kEvCodeErr) && c.crc == (e == kEvCrcErr) &&
                          c.tdcmiss == 0 && c.winrej == 0 && !(ev & (1u << kEvCap)) && !(st & kStepped);
    CHECK(rejected, "CTRL.EN in the %s: events 0x%05x, CODE_CNT %u, CRC_CNT %u, TDCMISS_CNT %u, WINREJ_CNT %u, "
          "STATUS 0x%08x (section 4.3: one %s, no step)", spot.name, ev, c.code, c.crc, c.tdcmiss, c.winrej, st,
          event_name(e));
    const unsigned fwd = forwarded(down, down_from, seq);
    CHECK(fwd == 0, "CTRL.EN in the %s: the frame (seq %u) was forwarded %u times", spot.name, seq, fwd);
    env.check_registers(d, "after a fragment");

    // The next whole frame takes the phase step
    const int fn = generated(index + 1);
    if (fn < 0) {
      report.fail("CTRL.EN in the %s: frame after the fragment not found", spot.name);
      return;
    }
    const unsigned seq_next = up.frames[static_cast<size_t>(fn)].plan.frame.seq;
    const double lead_next = static_cast<double>(up.frames[static_cast<size_t>(fn)].lead_fs);
    b.run_to(lead_next + (kSyncCycles + 160) * cycle);
    const Counts c2 = counts(env, d);
    const uint32_t st2 = b.status();
    const bool taken = (st2 & kStepped) && (st2 & 7) == kAcquire && c2.code == c.code && c2.crc == c.crc &&
                       c2.tdcmiss == 0;
    CHECK(taken, "CTRL.EN in the %s: next frame not taken, STATUS 0x%08x, CODE_CNT %u, CRC_CNT %u", spot.name, st2,
          c2.code, c2.crc);
    const unsigned bad = env.check_registers(d, "after the next frame");
    b.run_to(lead_next + kForwardedBy * cycle);
    const unsigned fwd_next = forwarded(down, down_from, seq_next);
    CHECK(fwd_next == 1, "CTRL.EN in the %s: next frame (seq %u) forwarded %u times", spot.name, seq_next, fwd_next);
    ok += rejected && fwd == 0 && taken && bad == 0 && fwd_next == 1;

    env.write(d, reg::kCtrl, 0);
    env.run_cycles(d, 200);
  }
  report.figure("enable_acquire_cases_passed", ok, "of 3");

  // Locked, then frames moved ahead of their window
  clear_counts(env, d);
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock after the fragments");
  b.run_frames(4);
  const uint32_t guard = env.read(d, reg::kGuard);
  const uint32_t win = env.read(d, reg::kWin);
  ok = 0;
  for (const Spot& spot : kSpots) {
    const size_t down_from = down.frames.size();

    // The window enable rises GUARD cycles before pred - W, and a frame on
    // time arrives at pred within the tracking error. The master's phase
    // moves the one frame ahead and is restored once the frame is generated.
    const double rise_before = static_cast<double>(guard) + std::ceil(static_cast<double>(win) / (1u << d.fine_w));
    double lead_nominal = 0;
    const unsigned edit_index = frame_ahead(env, b, 4000 * cycle, &lead_nominal);
    const std::vector<uint8_t> chips = master_chips(b, edit_index);
    const Fragment frag = fragment_at(chips, spot.from);
    const double edge = static_cast<double>(frag.chip * kChipCycles);
    const double shift = (rise_before - 1 - d.wake_fs / cycle + edge - 2.5) * cycle;
    b.run_to(lead_nominal - shift - 1500 * cycle);
    b.master->phase_fs = -shift;
    const int fi = generated(edit_index);
    b.master->phase_fs = 0;
    if (fi < 0) {
      report.fail("TRACK, %s: edited frame not generated", spot.name);
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    CHECK(*up.frames[static_cast<size_t>(fi)].chips == chips, "window in the %s: test error, frame chips differ from "
          "the prediction", spot.name);
    b.run_to(static_cast<double>(lead) - 1500 * cycle);
    const Counts c0 = counts(env, d);
    env.write(d, reg::kEvent, 0x3FFFF);
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 300) * cycle);
    const double into = rises.into(d, lead, lead - static_cast<int64_t>(1500 * cycle));
    const Counts c = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    report.info("window in the %s: line delivered %.1f cycles into the frame, fragment from chip %u, events 0x%05x",
                spot.name, into, frag.chip, ev);
    CHECK(frag.chip && edge >= static_cast<double>(spot.lo) && edge < static_cast<double>(spot.hi) &&
              into > edge - kChipCycles + 0.5 && into < edge - 0.5,
          "window in the %s: line delivered %.1f cycles into the frame, fragment from cycle %.0f", spot.name, into,
          edge);
    const unsigned e = frag.error;
    const bool rejected = (ev & kRxErrors) == (1u << e) && c.code == c0.code + (e == kEvCodeErr) &&
                          c.crc == c0.crc + (e == kEvCrcErr) && c.tdcmiss == c0.tdcmiss && c.winrej == c0.winrej &&
                          c.seqjump == c0.seqjump && !(ev & (1u << kEvCap));
    CHECK(rejected, "window in the %s: events 0x%05x, CODE_CNT +%u, CRC_CNT +%u, TDCMISS_CNT +%u, WINREJ_CNT +%u "
          "(section 4.3: one %s, not accepted)", spot.name, ev, c.code - c0.code, c.crc - c0.crc,
          c.tdcmiss - c0.tdcmiss, c.winrej - c0.winrej, event_name(e));
    const bool missed = (ev & (1u << kEvMiss)) && c.miss == c0.miss + 1 && (st & 7) == kHoldover;
    CHECK(missed, "window in the %s: MISS_CNT +%u, events 0x%05x, state %u (section 5.2: a miss, HOLDOVER)",
          spot.name, c.miss - c0.miss, ev, st & 7);
    const unsigned fwd = forwarded(down, down_from, seq);
    CHECK(fwd == 0, "window in the %s: the frame (seq %u) was forwarded %u times", spot.name, seq, fwd);
    env.check_registers(d, "after a fragment in TRACK");
    env.write(d, reg::kEvent, 0x3FFFF);

    // The next frame, on time, is accepted and moves back to TRACK
    const int fn = generated(edit_index + 1);
    if (fn < 0) {
      report.fail("window in the %s: next frame not found", spot.name);
      return;
    }
    const unsigned seq_next = up.frames[static_cast<size_t>(fn)].plan.frame.seq;
    const double lead_next = static_cast<double>(up.frames[static_cast<size_t>(fn)].lead_fs);
    b.run_to(lead_next + (kSyncCycles + 160) * cycle);
    const Counts c2 = counts(env, d);
    const uint32_t ev2 = env.read(d, reg::kEvent);
    const uint32_t st2 = b.status();
    const bool taken = (ev2 & (1u << kEvCap)) && !(ev2 & kRxErrors) && (st2 & 7) == kTrack && c2.code == c.code &&
                       c2.miss == c.miss;
    CHECK(taken, "window in the %s: next frame not accepted, events 0x%05x, STATUS 0x%08x", spot.name, ev2, st2);
    const unsigned bad = env.check_registers(d, "after the next frame in TRACK");
    b.run_to(lead_next + kForwardedBy * cycle);
    const unsigned fwd_next = forwarded(down, down_from, seq_next);
    CHECK(fwd_next == 1, "window in the %s: next frame (seq %u) forwarded %u times", spot.name, seq_next, fwd_next);
    ok += rejected && missed && fwd == 0 && taken && bad == 0 && fwd_next == 1;
    env.write(d, reg::kEvent, 0x3FFFF);
    b.run_frames(2);
  }
  report.figure("enable_track_cases_passed", ok, "of 3");

  // CTRL.EN cleared inside a frame: the frame is abandoned without a report
  {
    const Counts c0 = counts(env, d);
    env.write(d, reg::kEvent, 0x3FFFF);
    const size_t down_from = down.frames.size();
    double lead_nominal = 0;
    const int fi = generated(frame_ahead(env, b, 2000 * cycle, &lead_nominal));
    if (fi < 0) return;
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    b.run_to(static_cast<double>(lead) + 400 * cycle);
    env.write(d, reg::kCtrl, 0);
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 300) * cycle);
    const Counts c = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    CHECK(!(ev & kRxErrors) && c.code == c0.code && c.crc == c0.crc && c.tdcmiss == c0.tdcmiss,
          "CTRL.EN cleared inside a frame: events 0x%05x, CODE_CNT +%u, CRC_CNT +%u, TDCMISS_CNT +%u (section 4.3: "
          "abandoned without a report)", ev, c.code - c0.code, c.crc - c0.crc, c.tdcmiss - c0.tdcmiss);
    b.run_to(static_cast<double>(lead) + kForwardedBy * cycle);
    CHECK(forwarded(down, down_from, seq) == 0, "CTRL.EN cleared inside a frame: the frame (seq %u) was forwarded",
          seq);
    CHECK((b.status() & 7) == kOff, "state %u after CTRL.EN was cleared", b.status() & 7);
    b.enable();
    CHECK(b.wait_lock(300) > 0, "no lock after the abandoned frame");
    b.run_frames(3);
  }
}

// =============================================================================
// Long runs of one level after a code violation
// =============================================================================

// The receiver takes a new leading edge only once the line has been low for
// 16 cycles after a rejected frame (section 4.3). A violation followed by a
// long high run, or by a long low run, must leave it ready for the next frame.
// In ACQUIRE the run is placed just before a frame of the master, which then
// takes the phase step. In TRACK the run fills the rest of a frame's window.
void link_long_runs(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  Line& down = attach_down(env, d);
  Line& up = b.link->line;
  const double cycle = d.cycle_fs();
  int64_t edit_index = -1;
  unsigned edit_mode = 0;
  b.hook([&](unsigned j, FramePlan& p) {
    if (static_cast<int64_t>(j) != edit_index) return;

    // Violating pair at bit 30, then high to the last chip (564 cycles) or low,
    // or a CRC mismatch, or no TDC report
    const std::vector<uint8_t> clean = manchester(encode_bits(p.frame));
    const unsigned bit = 30;
    if (edit_mode == 2) {
      p.flips = {2 * 70, 2 * 70 + 1};
    } else if (edit_mode == 3) {
      p.drop_tdc = true;
    } else if (edit_mode == 1) {
      p.flips.push_back(2 * bit + (clean[2 * bit] ? 1 : 0));
      for (unsigned ch = 2 * bit + 2; ch < clean.size(); ++ch) {
        if (!clean[ch]) p.flips.push_back(ch);
      }
    } else {
      p.flips.push_back(2 * bit + (clean[2 * bit] ? 0 : 1));
      p.truncate_chips = 2 * bit + 2;
    }
  });
  b.start();

  struct Case {
    const char* name;
    unsigned bit;    // bit of the violation
    bool level;      // level of the violating chip pair and of the run
    unsigned run;    // chips of the run after the pair
    unsigned gap;    // idle cycles before the master's frame
    bool taken;      // the master's frame is taken
  };
  // High runs far beyond the longest legal high time of two chips, low runs
  // far beyond the minimum gap of 24 cycles. A frame that starts 12 cycles
  // after a run is never taken, because no low run inside it reaches 16 cycles.
  const Case cases[] = {{"pair high at bit 30, 100 high chips, gap 24", 30, true, 100, 24, true},
                        {"high from the leading edge for 150 chips, gap 24", 0, true, 150, 24, true},
                        {"pair low at bit 30, 200 low chips", 30, false, 200, 0, true},
                        {"pair high at bit 70, 40 high chips, gap 30", 70, true, 40, 30, true},
                        {"pair high at bit 30, 60 high chips, gap 18", 30, true, 60, 18, true},
                        {"pair high at bit 30, 60 high chips, gap 12", 30, true, 60, 12, false}};
  unsigned ok = 0;
  for (const Case& c : cases) {
    clear_counts(env, d);
    const size_t down_from = down.frames.size();

    // The master's next frame far enough ahead for the run before it
    Frame garbage;
    garbage.seq = 0x5A;
    garbage.corr = 0x1234;
    const std::vector<uint8_t> chips = violation_run(garbage, c.bit, c.level, c.run);
    const double run_cycles = static_cast<double>(chips.size() * kChipCycles + c.gap);
    double lead_nominal = 0;
    const unsigned index = frame_ahead(env, b, (run_cycles + 1000) * cycle, &lead_nominal);

    // Enable, then the run ends gap cycles before the master's frame
    b.run_to(lead_nominal - (run_cycles + 300) * cycle);
    b.enable();
    inject_chips(up, chips, static_cast<int64_t>(lead_nominal - run_cycles * cycle), cycle);
    env.run_until([&] { return find_frame(up, index) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
    const int fi = find_frame(up, index);
    if (fi < 0) {
      report.fail("%s: frame not generated", c.name);
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 160) * cycle);
    const Counts k = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    const bool rejected = (ev & kRxErrors) == (1u << kEvCodeErr) && k.code == 1 && k.crc == 0 && k.tdcmiss == 0;
    CHECK(rejected, "%s: events 0x%05x, CODE_CNT %u, CRC_CNT %u, TDCMISS_CNT %u (one CODE_ERR expected)", c.name, ev,
          k.code, k.crc, k.tdcmiss);
    const bool taken = ((st & kStepped) != 0) == c.taken && (st & 7) == kAcquire && k.winrej == 0;
    CHECK(taken, "%s: the master's frame after the run %s the phase step (STATUS 0x%08x, WINREJ_CNT %u)", c.name,
          c.taken ? "did not take" : "took", st, k.winrej);

    // The model takes every frame the line carries, so a frame the receiver
    // ignores is left out of the comparison
    const unsigned bad = c.taken ? env.check_registers(d, "after the run") : 0;
    b.run_to(static_cast<double>(lead) + kForwardedBy * cycle);
    const unsigned fwd = forwarded(down, down_from, seq);
    const unsigned fwd_all = forwarded_all(down, down_from);
    const unsigned want = c.taken ? 1 : 0;
    CHECK(fwd == want && fwd_all == want, "%s: the master's frame (seq %u) forwarded %u times, %u SYNC frames in all, "
          "%u expected", c.name, seq, fwd, fwd_all, want);
    ok += rejected && taken && fwd == want && fwd_all == want && bad == 0;
    env.write(d, reg::kCtrl, 0);
    env.run_cycles(d, 200);
  }
  report.figure("runs_acquire_cases_passed", ok, "of 6");

  // Locked: a violation and a high run through the window's hold, and the
  // frames the forwarder drops (section 12.1)
  clear_counts(env, d);
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock after the runs");
  b.run_frames(4);
  std::vector<int64_t> falls;
  d.per_cycle.push_back([&falls, prev = false](Dut& x) mutable {
    if (!x.rx_en && prev) falls.push_back(x.edge_index());
    prev = x.rx_en;
  });
  ok = 0;
  const char* names[4] = {"TRACK, low run", "TRACK, high run", "TRACK, CRC mismatch", "TRACK, no TDC report"};
  const unsigned errors[4] = {kEvCodeErr, kEvCodeErr, kEvCrcErr, kEvTdcMiss};
  for (unsigned mode = 0; mode < 4; ++mode) {
    const size_t down_from = down.frames.size();
    edit_mode = mode;
    edit_index = b.link->next_frame;
    env.run_until([&] { return find_frame(up, static_cast<unsigned>(edit_index)) >= 0; },
                  static_cast<int64_t>(4 * s.m * b.period_fs()));
    const int fi = find_frame(up, static_cast<unsigned>(edit_index));
    if (fi < 0) {
      report.fail("TRACK: edited frame not generated");
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const int64_t line_low = up.frames[static_cast<size_t>(fi)].end_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    const char* name = names[mode];
    b.run_to(static_cast<double>(lead) - 1500 * cycle);
    const Counts c0 = counts(env, d);
    env.write(d, reg::kEvent, 0x3FFFF);
    falls.clear();
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 300) * cycle);
    const Counts k = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    const unsigned want = errors[mode];
    const bool rejected = (ev & kRxErrors) == (1u << want) && k.code == c0.code + (want == kEvCodeErr) &&
                          k.crc == c0.crc + (want == kEvCrcErr) && k.tdcmiss == c0.tdcmiss + (want == kEvTdcMiss) &&
                          k.winrej == c0.winrej && !(ev & (1u << kEvCap));
    CHECK(rejected, "%s: events 0x%05x, CODE_CNT +%u, CRC_CNT +%u, TDCMISS_CNT +%u, WINREJ_CNT +%u", name, ev,
          k.code - c0.code, k.crc - c0.crc, k.tdcmiss - c0.tdcmiss, k.winrej - c0.winrej);
    const bool missed = (ev & (1u << kEvMiss)) && k.miss == c0.miss + 1 && (st & 7) == kHoldover;
    CHECK(missed, "%s: MISS_CNT +%u, events 0x%05x, state %u (a miss, HOLDOVER)", name, k.miss - c0.miss, ev, st & 7);

    // A rejected frame is reported when its fault is decoded, so the enable
    // falls while the line is still high
    if (mode == 1) {
      const int64_t fall = falls.empty() ? -1 : falls.front();
      const double fall_fs = fall < 0 ? 1e30 : static_cast<double>(d.edge_fs(fall));
      CHECK(fall_fs < static_cast<double>(line_low), "%s: up_rx_en_o falls %.0f cycles after the line returns low",
            name, (fall_fs - static_cast<double>(line_low)) / cycle);
    }
    env.check_registers(d, "after the violation in TRACK");
    env.write(d, reg::kEvent, 0x3FFFF);
    edit_index = -1;

    const unsigned next_index = up.frames[static_cast<size_t>(fi)].index + 1;
    env.run_until([&] { return find_frame(up, next_index) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
    CHECK(forwarded(down, down_from, seq) == 0, "%s: the rejected frame (seq %u) was forwarded", name, seq);
    const int fn = find_frame(up, next_index);
    if (fn < 0) {
      report.fail("%s: next frame not found", name);
      return;
    }
    b.run_to(static_cast<double>(up.frames[static_cast<size_t>(fn)].lead_fs) + (kSyncCycles + 160) * cycle);
    const uint32_t ev2 = env.read(d, reg::kEvent);
    const uint32_t st2 = b.status();
    const bool taken = (ev2 & (1u << kEvCap)) && !(ev2 & kRxErrors) && (st2 & 7) == kTrack;
    CHECK(taken, "%s: next frame not accepted, events 0x%05x, STATUS 0x%08x", name, ev2, st2);
    const unsigned bad = env.check_registers(d, "after the next frame in TRACK");
    ok += rejected && missed && taken && bad == 0;
    env.write(d, reg::kEvent, 0x3FFFF);
    b.run_frames(2);
  }
  report.figure("runs_track_cases_passed", ok, "of 4");
  d.per_cycle.clear();
}

// =============================================================================
// Frames the downstream receiver rejects
// =============================================================================

// A frame on dn_rx_i that is not CRC-valid fails the exchange at once and is
// not counted (sections 4.3 and 12.3). A response still in progress when the
// exchange times out is abandoned with the enable, and the exchange fails in
// cycle L + TIMEOUT + 1. The test answers every request itself.
void link_dn_reject(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  const double cycle = d.cycle_fs();
  Line& down = attach_down(env, d);
  env.lines.push_back(std::make_unique<Line>());
  Line& back = *env.lines.back();
  d.dn_line = &back;

  b.start();
  const unsigned timeout = 2048;
  auto cal_ctrl = [&](unsigned log2, unsigned retry, bool start) {
    return (timeout << 16) | (retry << 4) | (log2 << 1) | (start ? 1u : 0u);
  };
  env.write(d, reg::kCalCtrl, cal_ctrl(0, 0, false));
  std::vector<int64_t> rises, falls;
  d.per_cycle.push_back([&rises, &falls, prev = false](Dut& x) mutable {
    if (x.dn_rx_en != prev) (x.dn_rx_en ? rises : falls).push_back(x.coarse() + 1);
    prev = x.dn_rx_en;
  });
  b.enable();
  const int64_t enable_fs = env.now_fs();
  auto fs_of = [&](int64_t c) { return d.edge_fs(d.origin() + c); };

  // Next request on the down line, as launch cycle and tag
  size_t scanned = 0;
  auto next_request = [&](double periods, int64_t& launch, unsigned& tag) {
    return env.run_until(
        [&] {
          env.run_cycles(d, 16);
          for (; scanned < down.frames.size(); ++scanned) {
            const LinkFrame& lf = down.frames[scanned];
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
        static_cast<int64_t>(periods * b.period_fs()));
  };

  // A response to a request, spoilt as the case asks
  enum Spoil { kNone, kCrc, kCode, kNoTdc };
  auto respond = [&](int64_t launch, unsigned tag, int64_t after, Spoil spoil, bool zero_flag = false) {
    Frame r;
    r.type = kCalResp;
    r.seq = tag;
    r.corr_valid = true;
    r.cal_follows = zero_flag;
    r.corr = static_cast<uint32_t>((after - 40) * 128);
    std::vector<uint8_t> chips = manchester(encode_bits(r));
    if (spoil == kCrc) std::swap(chips[2 * 50], chips[2 * 50 + 1]);
    if (spoil == kCode) chips[2 * 20] ^= 1u;
    const size_t id = inject_chips(back, chips, fs_of(launch + after) + static_cast<int64_t>(cycle / 2), cycle);
    back.frames[id].plan.frame = r;
    back.frames[id].plan.drop_tdc = spoil == kNoTdc;
    return id;
  };

  // Last cycle of the exchange, from dn_rx_en_o
  auto exchange_end = [&](int64_t launch, size_t id) {
    env.run_until([&] { return env.now_fs() > back.frames[id].end_fs + static_cast<int64_t>(100 * cycle) &&
                               !d.dn_rx_en; },
                  static_cast<int64_t>((timeout + 2000) * cycle));
    env.run_cycles(d, 8);
    int64_t rise = -1, fall = -1;
    for (int64_t r : rises) {
      if (r > launch - 4 && r < launch + 100) rise = r;
    }
    for (int64_t f : falls) {
      if (f > launch && fall < 0) fall = f;
    }
    CHECK(rise == launch + 1, "dn_rx_en_o rises in cycle %lld, request launched in %lld", static_cast<long long>(rise),
          static_cast<long long>(launch));
    return fall - 1;
  };

  // Run 1: one exchange, RETRY = 0, answered with a CRC error
  const Counts c0 = counts(env, d);
  int64_t launch = 0;
  unsigned tag = 0;
  if (!next_request(400, launch, tag)) {
    report.fail("no request after the frequency step");
    return;
  }
  // The exchange ends in the report cycle of the response (sections 4.3 and
  // 12.3), n + 12·B + k for a CRC mismatch, with n = L + 450
  size_t id = respond(launch, tag, 450, kCrc);
  int64_t last = exchange_end(launch, id);
  const int64_t crc_report = launch + 450 + kCalRespBits * kBitCycles;
  report.figure("dn_crc_end_from_report", static_cast<double>(last - crc_report), "cycles");
  env.run_cycles(d, 100);
  uint32_t ev = env.read(d, reg::kEvent);
  CHECK(std::llabs(last - crc_report) <= 1, "CRC error: exchange ends in cycle %lld, the response is reported in "
        "%lld +- 1", static_cast<long long>(last), static_cast<long long>(crc_report));
  CHECK((ev & (1u << kEvCalFail)) && !(ev & (1u << kEvCalDone)), "CRC error, RETRY = 0: EVENT 0x%05x", ev);
  CHECK(env.read(d, reg::kHopDelay) == 0, "HOP_DELAY changed by a failed run");
  env.write(d, reg::kEvent, (1u << kEvCalFail) | (1u << kEvCalDone));

  // Run 2: RETRY = 2, a code violation, a missing TDC report, then a response cut by the timeout
  env.write(d, reg::kCalCtrl, cal_ctrl(0, 2, true));
  // No mid-bit transition in bit 20 is reported in n + 12·20 + 11, a missing
  // TDC report like a complete frame
  const Spoil spoils[2] = {kCode, kNoTdc};
  const char* names[2] = {"code violation", "missing TDC report"};
  const int64_t reported[2] = {12 * 20 + 11, kCalRespBits * kBitCycles};
  for (unsigned i = 0; i < 2; ++i) {
    if (!next_request(40, launch, tag)) {
      report.fail("run 2: request %u not launched", i + 1);
      return;
    }
    id = respond(launch, tag, 450, spoils[i]);
    last = exchange_end(launch, id);
    const int64_t due = launch + 450 + reported[i];
    CHECK(std::llabs(last - due) <= 1, "%s: exchange ends in cycle %lld, the response is reported in %lld +- 1",
          names[i], static_cast<long long>(last), static_cast<long long>(due));
    ev = env.read(d, reg::kEvent);
    CHECK(!(ev & ((1u << kEvCalFail) | (1u << kEvCalDone))), "%s: run ended after %u of 3 exchanges (EVENT 0x%05x)",
          names[i], i + 1, ev);
  }
  if (!next_request(40, launch, tag)) {
    report.fail("run 2: third request not launched");
    return;
  }
  const int64_t cut_lead = timeout - 300;
  id = respond(launch, tag, cut_lead, kNone);
  last = exchange_end(launch, id);
  env.run_cycles(d, 100);
  ev = env.read(d, reg::kEvent);
  report.figure("dn_cut_enable_cycles", static_cast<double>(last - launch), "cycles from L");
  CHECK(last == launch + timeout + 1, "response cut by the timeout: dn_rx_en_o high until L + %lld, L + %u expected",
        static_cast<long long>(last - launch), timeout + 1);
  CHECK((ev & (1u << kEvCalFail)) && !(ev & (1u << kEvCalDone)), "run 2 after RETRY + 1 failed exchanges: EVENT "
        "0x%05x", ev);
  CHECK(env.read(d, reg::kHopDelay) == 0, "HOP_DELAY changed by a failed run");
  env.write(d, reg::kEvent, (1u << kEvCalFail) | (1u << kEvCalDone));

  // Run 3: a good response ends the run with the hop delay of section 12.4
  env.write(d, reg::kCalCtrl, cal_ctrl(0, 0, true));
  if (!next_request(40, launch, tag)) {
    report.fail("run 3: request not launched");
    return;
  }
  // Its zero flag bit is set, which the receiver ignores (section 4.2)
  id = respond(launch, tag, 450, kNone, true);
  exchange_end(launch, id);
  env.run_cycles(d, 200);
  ev = env.read(d, reg::kEvent);
  const uint32_t hop = env.read(d, reg::kHopDelay);
  const LinkFrame& good = back.frames[id];
  bool hop_ok = false;
  int64_t hop_pred = -1;
  if (good.stamped) {
    const int64_t rtt = good.ts_fine - (launch << fw);
    const int64_t turn = back.frames[id].plan.frame.corr;
    const int64_t done = (good.ts_fine >> fw) + kCalRespBits * kBitCycles;
    for (int32_t y : y_near(d, done)) {
      const int64_t s_c = to_units(rtt, y, fw) + (int64_t{1} << (6 - fw));
      const int64_t h = clamp(floor_shift(s_c - turn + 1, 1), 0, 0xFFFFFF);
      if (hop_pred < 0 || h == hop) hop_pred = h;
      hop_ok = hop_ok || h == hop;
    }
  }
  CHECK((ev & (1u << kEvCalDone)) && !(ev & (1u << kEvCalFail)), "run 3: EVENT 0x%05x", ev);
  CHECK(hop_ok, "run 3: HOP_DELAY %u, section 12.4 gives %lld", hop, static_cast<long long>(hop_pred));

  // The rejected responses raise no error and are not counted
  const Counts c1 = counts(env, d);
  ev = env.read(d, reg::kEvent);
  CHECK(!(ev & kRxErrors) && c1.crc == c0.crc && c1.code == c0.code && c1.tdcmiss == c0.tdcmiss,
        "responses rejected downstream counted: events 0x%05x, CRC_CNT +%u, CODE_CNT +%u, TDCMISS_CNT +%u", ev,
        c1.crc - c0.crc, c1.code - c0.code, c1.tdcmiss - c0.tdcmiss);
  // Locked within 200 periods of the enable, which the fit of section 5.3 can
  // leave after the third run
  const double since = static_cast<double>(env.now_fs() - enable_fs) / b.period_fs();
  report.figure("dn_reject_runs_end", since, "periods from the enable");
  if (since < 200) b.wait_lock(200 - since);
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & 8), "state %u at the end, %.1f periods from the enable", st & 7,
        static_cast<double>(env.now_fs() - enable_fs) / b.period_fs());
  d.per_cycle.clear();
}

// =============================================================================
// Upstream receiver held on for a calibration request
// =============================================================================

// After a SYNC frame flagged CAL_FOLLOWS the window's enable stays high until
// the request that follows has been reported or CAL_HOLD_CYCLES have passed
// (section 5.2), and a responder holds it on until CAL_HOLD_CYCLES after the
// end of its response's minimum gap (section 12.5). The request carries both
// flag bits set, which the receiver ignores (section 4.2).
void link_cal_hold(Env& env) {
  constexpr int64_t kCalHold = 1024;
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  const double cycle = d.cycle_fs();
  Line& up = b.link->line;
  int64_t flagged = -1;
  b.hook([&](unsigned j, FramePlan& p) {
    if (static_cast<int64_t>(j) == flagged) p.frame.cal_follows = true;
  });
  Line& answers = attach_tx(env, d.up_tx_port);
  std::vector<int64_t> falls;
  d.per_cycle.push_back([&falls, prev = false](Dut& x) mutable {
    if (!x.rx_en && prev) falls.push_back(x.coarse() + 1);
    prev = x.rx_en;
  });
  b.start();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);

  for (unsigned with_request = 0; with_request < 2; ++with_request) {
    const char* name = with_request ? "request after the frame" : "no request";
    flagged = b.link->next_frame;
    env.run_until([&] { return find_frame(up, static_cast<unsigned>(flagged)) >= 0; },
                  static_cast<int64_t>(4 * s.m * b.period_fs()));
    const int fi = find_frame(up, static_cast<unsigned>(flagged));
    if (fi < 0) {
      report.fail("%s: flagged frame not generated", name);
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const size_t answered_from = answers.frames.size();
    size_t request = 0;
    if (with_request) {
      Frame q;
      q.type = kCalReq;
      q.seq = 0x44;
      q.corr_valid = true;
      q.cal_follows = true;
      const int64_t at = lead + std::llround(static_cast<double>(kSyncCycles + 24) * cycle);
      request = inject_chips(up, manchester(encode_bits(q)), at, cycle);
      up.frames[request].plan.frame = q;
    }
    env.run_until([&] { return env.now_fs() > lead; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
    falls.clear();
    env.run_fs(static_cast<int64_t>(4000 * cycle));
    const LinkFrame& f = up.frames[static_cast<size_t>(fi)];
    CHECK(f.stamped, "%s: flagged frame not timestamped", name);
    const int64_t n = f.ts_fine >> fw;
    const int64_t last = falls.empty() ? -1 : falls.front() - 1;
    if (!with_request) {
      // Reported in n + 936 + k, k in -1 .. +1, held for CAL_HOLD_CYCLES from there
      const int64_t lo = n + kSyncCycles - 1 + kCalHold;
      const int64_t hi = n + kSyncCycles + 1 + kCalHold + 1;
      report.figure("hold_no_request_from_report", static_cast<double>(last - n - kSyncCycles), "cycles");
      CHECK(last >= lo && last <= hi, "%s: up_rx_en_o high until cycle %lld, %lld to %lld expected", name,
            static_cast<long long>(last), static_cast<long long>(lo), static_cast<long long>(hi));
    } else {
      unsigned responses = 0;
      int64_t launch = -1;
      for (size_t i = answered_from; i < answers.frames.size(); ++i) {
        const LinkFrame& a = answers.frames[i];
        if (!a.launched || !a.complete) continue;
        const Decoded r = decode_chips(*a.chips, true, false);
        if (r.cls == kRxOk && r.frame.type == kCalResp && r.frame.seq == 0x44) {
          ++responses;
          launch = a.launch_fine >> fw;
        }
      }
      CHECK(responses == 1, "%s: the request with its zero flag bits set answered %u times", name, responses);
      const LinkFrame& q = up.frames[request];
      const int64_t due = (q.ts_fine >> fw) + kCalReqBits * kBitCycles + 22;
      CHECK(q.stamped && std::llabs(launch - due) <= 1, "%s: response launched in cycle %lld, %lld +- 1 expected",
            name, static_cast<long long>(launch), static_cast<long long>(due));
      const int64_t hold_end = launch + kCalRespBits * kBitCycles + 24 + kCalHold;
      report.figure("hold_response_from_gap_end", static_cast<double>(last - hold_end + kCalHold), "cycles");
      CHECK(last >= hold_end && last <= hold_end + 1, "%s: up_rx_en_o high until cycle %lld, %lld expected", name,
            static_cast<long long>(last), static_cast<long long>(hold_end));
    }
    b.run_frames(2);
  }
  const uint32_t st = b.status();
  CHECK((st & 7) == kTrack && (st & 8), "state %u at the end", st & 7);
  d.per_cycle.clear();
}

// =============================================================================
// Fragment of a frame that forms a whole calibration request
// =============================================================================

// The command and correction fields of a SYNC frame are filled so that its
// bits 38 to 69 form a CRC-valid CAL_REQ, and the receiver's window opens in
// the low chip of bit 37. The front end holds its output low while it wakes
// up, so the receiver sees idle line and takes the request's leading edge as
// a leading edge (section 4.3): the request is accepted and answered 22 cycles
// after its report (section 12.5), no receive error is raised, the window
// misses and the next frame is accepted.
bool embed_request(Frame& outer) {
  constexpr unsigned kAt = 38;
  outer.cmd_valid = false;
  outer.cmd_rsvd = 0;
  for (unsigned filler = 0; filler < 128 * 64 * 4 * 256; ++filler) {
    {
      // An invalid command's other bits are free; bit 37 is 1, so the line is low before bit 38
      outer.cmd_n_new = (filler >> 10) & 0x3Fu;
      outer.cmd_apply_seq = ((filler >> 16) << 1) | 1u;
      const unsigned flags = (filler >> 8) & 3u;
      const unsigned seq = filler & 0xFFu;
      Frame q;
      q.type = kCalReq;
      q.seq = seq;
      q.corr_valid = (flags & 2u) != 0;
      q.cal_follows = (flags & 1u) != 0;
      const std::vector<uint8_t> inner = encode_bits(q);
      uint32_t head = 0, crc = 0;
      for (unsigned i = 0; i < 16; ++i) head = (head << 1) | inner[i];
      for (unsigned i = 16; i < 32; ++i) crc = (crc << 1) | inner[i];
      outer.corr = (head << 8) | (crc >> 8);
      const std::vector<uint8_t> bits = encode_bits(outer);
      if (std::equal(inner.begin(), inner.end(), bits.begin() + kAt)) return true;
    }
  }
  return false;
}

void link_partial_req(Env& env) {
  constexpr int64_t kInto = 12 * 37 + 9;  // in the low chip of bit 37
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  const double cycle = d.cycle_fs();
  Line& up = b.link->line;
  Line& answers = attach_tx(env, d.up_tx_port);
  int64_t edit_index = -1;
  bool embedded = false;
  b.hook([&](unsigned j, FramePlan& p) {
    if (static_cast<int64_t>(j) != edit_index) return;
    embedded = embed_request(p.frame);
    p.jitter = false;
  });
  RiseLog rises;
  rises.attach(d);
  b.start();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(4);

  const uint32_t guard = env.read(d, reg::kGuard);
  const uint32_t win = env.read(d, reg::kWin);
  const double rise_before = static_cast<double>(guard) + std::ceil(static_cast<double>(win) / (1u << fw));
  const double shift = (rise_before - 1 - d.wake_fs / cycle + static_cast<double>(kInto)) * cycle;
  double lead_nominal = 0;
  const unsigned index = frame_ahead(env, b, shift + 2000 * cycle, &lead_nominal);
  edit_index = index;
  b.run_to(lead_nominal - shift - 1500 * cycle);
  b.master->phase_fs = -shift;
  env.run_until([&] { return find_frame(up, index) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
  b.master->phase_fs = 0;
  const int fi = find_frame(up, index);
  if (fi < 0 || !embedded) {
    report.fail("frame with the request not generated (embedded %d)", embedded);
    return;
  }
  const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;

  // The request inside the frame decodes on its own
  {
    const std::vector<uint8_t>& chips = *up.frames[static_cast<size_t>(fi)].chips;
    const std::vector<uint8_t> tail(chips.begin() + 2 * 38, chips.begin() + 2 * 70);
    const Decoded q = decode_chips(tail, true, false);
    CHECK(q.cls == kRxOk && q.frame.type == kCalReq, "test error: bits 38 to 69 are no CRC-valid CAL_REQ");
  }

  b.run_to(static_cast<double>(lead) - 1500 * cycle);
  const Counts c0 = counts(env, d);
  env.write(d, reg::kEvent, 0x3FFFF);
  const size_t answered_from = answers.frames.size();
  b.run_to(static_cast<double>(lead) + (kSyncCycles + 300) * cycle);
  const double into = rises.into(d, lead, lead - static_cast<int64_t>(1500 * cycle));
  report.figure("partial_req_into", into, "cycles into the frame");
  CHECK(into > 12 * 37 + 6 && into < 12 * 38, "line delivered %.1f cycles into the frame, outside the low chip of bit "
        "37", into);
  const Counts c = counts(env, d);
  const uint32_t ev = env.read(d, reg::kEvent);
  const uint32_t st = b.status();
  CHECK(!(ev & kRxErrors) && c.code == c0.code && c.crc == c0.crc && c.tdcmiss == c0.tdcmiss &&
            c.winrej == c0.winrej && !(ev & (1u << kEvCap)),
        "events 0x%05x, CODE_CNT +%u, CRC_CNT +%u, TDCMISS_CNT +%u, WINREJ_CNT +%u (section 4.3: the request is a "
        "CRC-valid frame)", ev, c.code - c0.code, c.crc - c0.crc, c.tdcmiss - c0.tdcmiss, c.winrej - c0.winrej);
  CHECK((ev & (1u << kEvMiss)) && c.miss == c0.miss + 1 && (st & 7) == kHoldover,
        "MISS_CNT +%u, events 0x%05x, state %u (section 5.2: a miss, HOLDOVER)", c.miss - c0.miss, ev, st & 7);
  env.check_registers(d, "after the request inside the frame");

  // One response, with the request's tag, launched 22 cycles after the
  // request's report n + 12·32 + k
  env.run_fs(static_cast<int64_t>(2000 * cycle));
  const double t_req = static_cast<double>(lead) + 2.0 * 38 * kChipCycles * b.master->cycle_fs();
  int64_t n = 0;
  while (static_cast<double>(d.edge_fs(d.origin() + n + 1)) <= t_req) ++n;
  const int64_t due = n + kCalReqBits * kBitCycles + 22;
  unsigned responses = 0;
  int64_t launch = -1;
  for (size_t i = answered_from; i < answers.frames.size(); ++i) {
    const LinkFrame& a = answers.frames[i];
    if (!a.launched || !a.complete) continue;
    ++responses;
    const Decoded r = decode_chips(*a.chips, true, false);
    const Decoded q = decode_chips(std::vector<uint8_t>(up.frames[static_cast<size_t>(fi)].chips->begin() + 2 * 38,
                                                        up.frames[static_cast<size_t>(fi)].chips->begin() + 2 * 70),
                                   true, false);
    CHECK(r.cls == kRxOk && r.frame.type == kCalResp && r.frame.seq == q.frame.seq,
          "response type %u tag %u, the request's tag is %u", r.frame.type, r.frame.seq, q.frame.seq);
    launch = a.launch_fine >> fw;
  }
  report.figure("partial_req_responses", responses, "frames on up_tx_o");
  CHECK(responses == 1, "%u frames sent on up_tx_o for the request inside the frame, one expected", responses);
  CHECK(responses != 1 || std::llabs(launch - due) <= 1, "response launched in cycle %lld, %lld +- 1 expected",
        static_cast<long long>(launch), static_cast<long long>(due));
  env.write(d, reg::kEvent, 0x3FFFF);

  // The next frame, on time, is accepted
  env.run_until([&] { return find_frame(up, index + 1) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
  const int fn = find_frame(up, index + 1);
  if (fn < 0) {
    report.fail("next frame not generated");
    return;
  }
  b.run_to(static_cast<double>(up.frames[static_cast<size_t>(fn)].lead_fs) + (kSyncCycles + 160) * cycle);
  const uint32_t ev2 = env.read(d, reg::kEvent);
  const uint32_t st2 = b.status();
  CHECK((ev2 & (1u << kEvCap)) && !(ev2 & kRxErrors) && (st2 & 7) == kTrack,
        "next frame not accepted, events 0x%05x, STATUS 0x%08x", ev2, st2);
  env.check_registers(d, "after the next frame");
  b.run_frames(2);
}

// =============================================================================
// Frame after a calibration request at and below the minimum gap
// =============================================================================

// The receiver accepts a new leading edge from 21 cycles after the previous
// frame's last chip, and after a sooner rising transition it waits for an
// idle line (section 4.3). A CAL_REQ is placed before a frame of the master in
// ACQUIRE: at the minimum gap of 24 cycles the master's frame takes the phase
// step, and 18 cycles after the request it is ignored whole, with no error.
// The request is answered in both cases.
void link_min_gap(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  Dut& d = *b.dut;
  const unsigned fw = d.fine_w;
  const double cycle = d.cycle_fs();
  Line& down = attach_down(env, d);
  Line& up = b.link->line;
  Line& answers = attach_tx(env, d.up_tx_port);
  b.start();

  struct Case {
    const char* name;
    int64_t gap;  // cycles from the request's last chip to the master's leading edge
    bool taken;
  };
  const Case cases[] = {{"gap 24", 24, true}, {"gap 18", 18, false}};
  unsigned ok = 0;
  for (unsigned i = 0; i < 2; ++i) {
    const Case& c = cases[i];
    clear_counts(env, d);
    const size_t down_from = down.frames.size();
    const size_t answered_from = answers.frames.size();
    Frame q;
    q.type = kCalReq;
    q.seq = 0x60 + i;
    const std::vector<uint8_t> chips = manchester(encode_bits(q));
    const double before = static_cast<double>(chips.size() * kChipCycles + c.gap);
    double lead_nominal = 0;
    const unsigned index = frame_ahead(env, b, (before + 1000) * cycle, &lead_nominal);
    b.run_to(lead_nominal - (before + 300) * cycle);
    b.enable();
    const size_t id = inject_chips(up, chips, static_cast<int64_t>(lead_nominal - before * cycle), cycle);
    up.frames[id].plan.frame = q;
    env.run_until([&] { return find_frame(up, index) >= 0; }, static_cast<int64_t>(4 * s.m * b.period_fs()));
    const int fi = find_frame(up, index);
    if (fi < 0) {
      report.fail("%s: frame not generated", c.name);
      return;
    }
    const int64_t lead = up.frames[static_cast<size_t>(fi)].lead_fs;
    const unsigned seq = up.frames[static_cast<size_t>(fi)].plan.frame.seq;
    b.run_to(static_cast<double>(lead) + (kSyncCycles + 160) * cycle);
    const Counts k = counts(env, d);
    const uint32_t ev = env.read(d, reg::kEvent);
    const uint32_t st = b.status();
    bool good = true;
    if (c.taken) {
      good = !(ev & kRxErrors) && k.code == 0 && k.crc == 0 && k.tdcmiss == 0 && (st & kStepped);
      CHECK(good, "%s: events 0x%05x, CODE_CNT %u, CRC_CNT %u, STATUS 0x%08x (the master's frame takes the step)",
            c.name, ev, k.code, k.crc, st);
      good = env.check_registers(d, "after the frame at the minimum gap") == 0 && good;
    } else {
      good = !(ev & kRxErrors) && k.code == 0 && k.crc == 0 && k.tdcmiss == 0 && !(st & kStepped);
      CHECK(good, "%s: events 0x%05x, CODE_CNT %u, CRC_CNT %u, STATUS 0x%08x (the frame is ignored whole)", c.name,
            ev, k.code, k.crc, st);
    }

    // The request is answered 22 cycles after its report
    b.run_to(static_cast<double>(lead) + kForwardedBy * cycle);
    unsigned responses = 0;
    int64_t launch = -1;
    for (size_t a = answered_from; a < answers.frames.size(); ++a) {
      const LinkFrame& r = answers.frames[a];
      if (!r.launched || !r.complete) continue;
      const Decoded rd = decode_chips(*r.chips, true, false);
      if (rd.cls == kRxOk && rd.frame.type == kCalResp && rd.frame.seq == q.seq) {
        ++responses;
        launch = r.launch_fine >> fw;
      }
    }
    const LinkFrame& qf = up.frames[id];
    const int64_t due = (qf.ts_fine >> fw) + kCalReqBits * kBitCycles + 22;
    CHECK(responses == 1 && qf.stamped && std::llabs(launch - due) <= 1,
          "%s: the request answered %u times, launched in cycle %lld, %lld +- 1 expected", c.name, responses,
          static_cast<long long>(launch), static_cast<long long>(due));
    const unsigned fwd = forwarded_all(down, down_from);
    const unsigned want = c.taken ? 1 : 0;
    CHECK(fwd == want && forwarded(down, down_from, seq) == want, "%s: %u SYNC frames forwarded, %u expected",
          c.name, fwd, want);
    ok += good && responses == 1 && fwd == want;
    env.write(d, reg::kCtrl, 0);
    env.run_cycles(d, 200);
  }
  report.figure("min_gap_cases_passed", ok, "of 2");
}

Register r1("link_enable_mid", link_enable_mid);
Register r2("link_long_runs", link_long_runs);
Register r3("link_dn_reject", link_dn_reject);
Register r4("link_cal_hold", link_cal_hold);
Register r5("link_partial_req", link_partial_req);
Register r6("link_min_gap", link_min_gap);

}  // namespace

}  // namespace vp
