// =============================================================================
// tests_frames.cpp : window boundaries, frame errors, sequence and TDC wrap
// =============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "testbench.h"

namespace vp {

namespace {

constexpr uint32_t kErrMask = (1u << kEvCrcErr) | (1u << kEvCodeErr) | (1u << kEvTdcMiss);

void locked_bench(Bench& b, unsigned frames) {
  b.build();
  b.hook();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(frames);
}

// Window of the next boundary as the model predicts it
bool next_window(Bench& b, int64_t& lo, int64_t& hi) {
  const BlockModel& m = *b.dut->model;
  if (m.window_open()) {
    lo = m.current_window().lo;
    hi = m.current_window().hi;
    return true;
  }
  unsigned seq = 0;
  int64_t z = 0;
  if (!m.next_boundary(b.dut->coarse(), seq, z)) return false;
  lo = z + m.arrival() - m.w_eff();
  hi = z + m.arrival() + m.w_eff();
  return true;
}

// =============================================================================
// Edges exactly on and one fine step outside each window boundary
// =============================================================================

void window_edges(Env& env) {
  Scenario s;
  s.jitter_ps = 0;
  Bench b(env, s);
  locked_bench(b, 12);

  struct Case {
    const char* name;
    int side;    // -1 lower, +1 upper
    int beyond;  // 0 on the boundary, 1 one fine step outside
  };
  const Case cases[] = {{"lower boundary", -1, 0}, {"lower - 1", -1, 1}, {"upper boundary", 1, 0}, {"upper + 1", 1, 1}};
  unsigned ok = 0;
  for (const Case& c : cases) {
    int64_t target = 0;
    bool placed = false;
    b.next_frame = [&](FramePlan& p) {
      int64_t lo = 0, hi = 0;
      if (!next_window(b, lo, hi)) return;
      target = c.side < 0 ? lo - c.beyond : hi + c.beyond;
      b.place(p, b.link->next_frame - 1, target);
      placed = true;
    };
    const unsigned rej0 = env.read(*b.dut, reg::kWinRejCnt);
    b.run_frames(1);
    const uint32_t ev = b.last_events;
    const unsigned rej = env.read(*b.dut, reg::kWinRejCnt);
    CHECK(placed, "%s: frame not placed", c.name);
    if (c.beyond == 0) {
      const bool accepted = (ev & (1u << kEvCap)) && !(ev & (1u << kEvWinRej));
      const uint32_t ts = env.read(*b.dut, reg::kCapTs);
      CHECK(accepted, "%s: edge at fine %lld not accepted (events 0x%05x)", c.name, static_cast<long long>(target), ev);
      CHECK(ts == static_cast<uint32_t>(target), "%s: CAP_TS 0x%08x, edge placed at 0x%08x", c.name, ts,
            static_cast<uint32_t>(target));
      ok += accepted;
    } else {
      const bool rejected = (ev & (1u << kEvWinRej)) && !(ev & (1u << kEvCap));
      CHECK(rejected, "%s: edge at fine %lld not rejected with WIN_REJ (events 0x%05x)", c.name,
            static_cast<long long>(target), ev);
      CHECK(rej == rej0 + 1, "%s: WINREJ_CNT %u, was %u", c.name, rej, rej0);
      ok += rejected;
    }
    b.run_frames(3);
  }
  report.figure("window_cases_passed", ok, "of 4");
  CHECK(b.dut->model->ambiguities() == 0, "model had %u timing ambiguities", b.dut->model->ambiguities());
}

// =============================================================================
// CRC error on a clean leading edge
// =============================================================================

void crc_error(Env& env) {
  Scenario s;
  Bench b(env, s);
  locked_bench(b, 6);
  const uint32_t err_before = env.read(*b.dut, reg::kPhaseErr);
  b.next_frame = [](FramePlan& p) { p.flips = {2 * 45, 2 * 45 + 1}; };
  b.run_frames(1);
  const uint32_t ev = b.last_events;
  const uint32_t err_after = env.read(*b.dut, reg::kPhaseErr);
  const uint32_t crc_cnt = env.read(*b.dut, reg::kCrcCnt);
  CHECK((ev & kErrMask) == (1u << kEvCrcErr), "events 0x%05x, expected CRC_ERR alone among the receive errors", ev);
  CHECK(!(ev & (1u << kEvCap)), "a correction was applied (EVENT.CAP set)");
  CHECK(ev & (1u << kEvMiss), "window did not end in a miss");
  CHECK(crc_cnt == 1, "CRC_CNT %u", crc_cnt);
  CHECK(err_before == err_after, "PHASE_ERR changed from %d to %d", static_cast<int32_t>(err_before),
        static_cast<int32_t>(err_after));
  b.run_frames(3);
  CHECK((b.status() & 7) == kTrack, "not back in TRACK");
  report.figure("crc_cnt", crc_cnt, "");
}

// =============================================================================
// Code violations, truncation, malformed frames and TDC misses
// =============================================================================

void code_violation(Env& env) {
  Scenario s;
  Bench b(env, s);
  locked_bench(b, 4);

  struct Case {
    const char* name;
    unsigned expect;
    std::function<void(FramePlan&)> edit;
  };
  const std::vector<Case> cases = {
      {"one chip inverted", kEvCodeErr, [](FramePlan& p) { p.flips = {2 * 50}; }},
      {"truncated frame", kEvCodeErr, [](FramePlan& p) { p.truncate_chips = 100; }},
      {"preamble 1001", kEvCodeErr, [](FramePlan& p) { p.frame.preamble = 0x9; }},
      {"active count 0", kEvCodeErr, [](FramePlan& p) { p.frame.n_active = 0; }},
      {"active count 33", kEvCodeErr, [](FramePlan& p) { p.frame.n_active = 33; }},
      {"command N 40", kEvCodeErr,
       [](FramePlan& p) {
         p.frame.cmd_valid = true;
         p.frame.cmd_n_new = 40;
         p.frame.cmd_apply_seq = p.frame.seq + 3;
       }},
      {"TDC miss and a chip error", kEvTdcMiss,
       [](FramePlan& p) {
         p.drop_tdc = true;
         p.flips = {2 * 10 + 1};
       }},
      {"type 3", kEvCodeErr,
       [](FramePlan& p) {
         p.raw_bits = encode_bits(p.frame);
         p.raw_bits[4] = 1;
         p.raw_bits[5] = 1;
       }},
  };
  unsigned ok = 0;
  if (std::getenv("VP_TRACE")) {
    b.dut->per_cycle.push_back([prev = false](Dut& x) mutable {
      if (prev && !x.rx_en) std::printf("  rx_en falls in cycle %lld\n", static_cast<long long>(x.coarse() + 1));
      prev = x.rx_en;
    });
  }
  for (const Case& c : cases) {
    const unsigned code0 = env.read(*b.dut, reg::kCodeCnt);
    const unsigned tdc0 = env.read(*b.dut, reg::kTdcMissCnt);
    const unsigned crc0 = env.read(*b.dut, reg::kCrcCnt);
    report.info("case: %s", c.name);
    b.next_frame = c.edit;
    b.run_frames(1);
    const uint32_t ev = b.last_events;
    const unsigned code = env.read(*b.dut, reg::kCodeCnt) - code0;
    const unsigned tdc = env.read(*b.dut, reg::kTdcMissCnt) - tdc0;
    const unsigned crc = env.read(*b.dut, reg::kCrcCnt) - crc0;
    const bool good = (ev & kErrMask) == (1u << c.expect) && crc == 0 &&
                      (c.expect == kEvCodeErr ? code == 1 && tdc == 0 : tdc == 1 && code == 0) &&
                      !(ev & (1u << kEvCap));
    CHECK(good, "%s: events 0x%05x, CODE_CNT +%u, TDCMISS_CNT +%u, CRC_CNT +%u (expected %s once)", c.name, ev, code,
          tdc, crc, event_name(c.expect));
    ok += good;
    b.run_frames(2);
  }
  report.figure("error_cases_passed", ok, "of 8");
  unsigned compared = 0;
  const unsigned bad = b.check_pulses((b.dut->model->lock_cycle() + 4 * 480) << b.dut->fine_w,
                                      b.fine_now() - (600 << b.dut->fine_w), &compared);
  CHECK(bad == 0, "%u gate edges differ from the model", bad);
}

// =============================================================================
// Sequence jump drops the pending command
// =============================================================================

void seq_jump(Env& env) {
  Scenario s;
  Bench b(env, s);
  locked_bench(b, 4);

  // A command four frames ahead
  unsigned apply_seq = 0;
  b.next_frame = [&](FramePlan& p) {
    p.frame.cmd_valid = true;
    p.frame.cmd_n_new = 2;
    p.frame.cmd_apply_seq = apply_seq = (p.frame.seq + 4) & 0xFF;
  };
  b.run_frames(1);
  const uint32_t cmd = env.read(*b.dut, reg::kCmdStatus);
  CHECK((cmd & 1) && ((cmd >> 16) & 0xFF) == apply_seq && ((cmd >> 8) & 0x3F) == 2,
        "command not pending after arming: CMD_STATUS 0x%08x", cmd);

  // The next frame jumps by five and carries its own command
  unsigned jump_seq = 0;
  unsigned new_apply = 0;
  b.next_frame = [&](FramePlan& p) {
    b.link->seq_skip += 5;
    p.frame.seq = jump_seq = (p.frame.seq + 5) & 0xFF;
    p.frame.cmd_valid = true;
    p.frame.cmd_n_new = 1;
    p.frame.cmd_apply_seq = new_apply = (jump_seq + 3) & 0xFF;
  };
  b.run_frames(1);
  const uint32_t ev = b.last_events;
  const uint32_t cmd2 = env.read(*b.dut, reg::kCmdStatus);
  const uint32_t st = b.status();
  CHECK(ev & (1u << kEvSeqJump), "no SEQ_JUMP (events 0x%05x)", ev);
  CHECK(ev & (1u << kEvCmdDrop), "no CMD_DROP (events 0x%05x)", ev);
  CHECK(ev & (1u << kEvCap), "jump frame not accepted (events 0x%05x)", ev);
  CHECK(env.read(*b.dut, reg::kSeqJumpCnt) == 1, "SEQJUMP_CNT not 1");
  CHECK((cmd2 & 1) && ((cmd2 >> 16) & 0xFF) == new_apply, "jump frame's command not armed: CMD_STATUS 0x%08x", cmd2);
  CHECK(((st >> 16) & 0xFF) == jump_seq, "local sequence %u, frame sequence %u", (st >> 16) & 0xFF, jump_seq);

  // The dropped command never applies
  b.run_frames(6);
  CHECK(((b.status() >> 8) & 0x3F) == 1, "N changed to %u", (b.status() >> 8) & 0x3F);
  report.figure("seq_jump_checks", 1, "");
}

// =============================================================================
// TDC codes at the cycle wrap with the sampler early and late
// =============================================================================

void tdc_wrap(Env& env) {
  Scenario s;
  s.jitter_ps = 0;
  Bench b(env, s);
  locked_bench(b, 8);

  struct Case {
    const char* name;
    bool high_code;
    int sampler;
  };
  const Case cases[] = {{"code 0, sampler early", false, -1},
                        {"code max, sampler late", true, 1},
                        {"code 0, sampler on time", false, 0},
                        {"code max, sampler on time", true, 0}};
  const unsigned max_code = (1u << b.dut->fine_w) - 1;
  unsigned ok = 0;
  for (const Case& c : cases) {
    int64_t expect = 0;
    b.next_frame = [&](FramePlan& p) {
      int64_t lo = 0, hi = 0;
      if (!next_window(b, lo, hi)) return;
      const int64_t cycle = ((lo + hi) / 2) >> b.dut->fine_w;
      const unsigned frame = b.link->next_frame - 1;
      const double edge = static_cast<double>(b.dut->edge_fs(b.dut->origin() + cycle));
      const double edge_next = static_cast<double>(b.dut->edge_fs(b.dut->origin() + cycle + 1));
      const double target = c.high_code ? edge_next - 10 : edge + 10;
      p.offset_fs = target - (b.master->frame_zero_fs(frame) + b.link->delay_fs);
      p.jitter = false;
      p.sampler = c.sampler == 0 ? (c.high_code ? -1 : 1) : c.sampler;
      expect = (cycle << b.dut->fine_w) + (c.high_code ? max_code : 0);
    };
    b.run_frames(1);
    const uint32_t ts = env.read(*b.dut, reg::kCapTs);
    const int32_t diff = static_cast<int32_t>(ts - static_cast<uint32_t>(expect));
    const bool good = (b.last_events & (1u << kEvCap)) && std::abs(diff) <= 1;
    CHECK(good, "%s: CAP_TS 0x%08x, expected 0x%08x (events 0x%05x)", c.name, ts, static_cast<uint32_t>(expect),
          b.last_events);
    ok += good;
    b.run_frames(2);
  }
  report.figure("tdc_wrap_cases_passed", ok, "of 4");
}

Register r1("window_edges", window_edges);
Register r2("crc_error", crc_error);
Register r3("code_violation", code_violation);
Register r4("seq_jump", seq_jump);
Register r5("tdc_wrap", tdc_wrap);

}  // namespace

}  // namespace vp
