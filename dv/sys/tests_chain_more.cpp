// =============================================================================
// tests_chain_more.cpp : long chains, invalid corrections, module reset
// =============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <vector>

#include "testbench.h"

namespace vp {

namespace {

// Master frame index in force at a time
int64_t master_frame_at(const Master& master, double t_fs) {
  const double frame_fs = master.frame_m() * master.period_fs();
  return static_cast<int64_t>(std::floor((t_fs - master.frame_zero_fs(0)) / frame_fs));
}


// =============================================================================
// Long chain: each frame reported after the next local boundary
// =============================================================================

void long_chain_seq(Env& env) {
  Scenario s;
  s.dut_ppm = 60;
  s.master_ppm = -40;

  // Frame end lands about 0.5 us past the next boundary
  const double frame_us = kSyncBits * kBitCycles * kNominalCycleFs / 1e9;
  s.delay_ns = (16.0 - frame_us + 0.5) * 1e3;
  Bench b(env, s);
  b.create();

  // Phase-count command carried in the three frames before S
  int64_t apply_frame = -1;
  unsigned apply_seq = 0;
  b.hook([&](unsigned j, FramePlan& p) {
    if (apply_frame < 0) return;
    const int64_t jj = static_cast<int64_t>(j);
    if (jj >= apply_frame - 3 && jj < apply_frame) {
      p.frame.cmd_valid = true;
      p.frame.cmd_n_new = 2;
      p.frame.cmd_apply_seq = apply_seq;
    }
    if (jj >= apply_frame) p.frame.n_active = 2;
  });
  b.start();

  // Reset gains: the frame ends past the next boundary (d > M), which the
  // servo's normalization by the frame delay keeps stable
  report.figure("long_chain_link_delay", s.delay_ns, "ns");
  report.figure("long_chain_corr", b.link->hop_correction(), "units of 2^-7 coarse step");
  b.enable();

  const double lock = b.wait_lock(400);
  report.figure("long_chain_lock_periods", lock, "periods");
  CHECK(lock > 0, "no lock with the frame reported after the next boundary");
  if (lock < 0) return;
  uint32_t events = env.read(*b.dut, reg::kEvent);

  // Frame by frame against the model, sequence against the master
  unsigned seq_checked = 0;
  unsigned seq_bad = 0;
  auto check_seq = [&]() {
    const double frame_fs = s.m * b.period_fs();
    const int64_t f = master_frame_at(*b.master, env.now_fs());
    const double mid = b.master->frame_zero_fs(f) + 0.5 * frame_fs;
    env.run_until([&] { return env.now_fs() >= mid; }, 100 * kUs);
    const unsigned local = (b.status() >> 16) & 0xFF;
    const unsigned want = master_seq_at(*b.master, *b.link, env.now_fs());
    ++seq_checked;
    if (local != want) {
      ++seq_bad;
      report.fail("STATUS.SEQ %u, master sequence %u at frame %lld", local, want, static_cast<long long>(f));
    }
  };
  b.run_frames(24, true, [&](unsigned) {
    events |= b.last_events;
    check_seq();
  });

  // Command due four frames ahead
  apply_frame = static_cast<int64_t>(b.link->next_frame) + 4;
  apply_seq = (b.master->seq0 + static_cast<unsigned>(apply_frame) + static_cast<unsigned>(b.link->seq_skip)) & 0xFF;
  const double t_apply = b.master->frame_zero_fs(apply_frame);
  CHECK(t_apply - env.now_fs() > 3 * s.m * b.period_fs(), "command frame already generated");
  env.run_until([&] { return env.now_fs() > t_apply - 2.0 * b.period_fs(); }, 200 * kUs);
  const uint32_t cmd = env.read(*b.dut, reg::kCmdStatus);
  CHECK((cmd & 1) && ((cmd >> 16) & 0xFF) == apply_seq && ((cmd >> 8) & 0x3F) == 2,
        "command not pending before its boundary: CMD_STATUS 0x%08x, S %u", cmd, apply_seq);

  // Poll N across the boundary
  double t_last_old = -1;
  double t_first_new = -1;
  while (env.now_fs() < t_apply + 2.0 * b.period_fs()) {
    const uint32_t st = b.status();
    const unsigned n = (st >> 8) & 0x3F;
    if (n == 1) t_last_old = env.now_fs();
    if (n == 2 && t_first_new < 0) t_first_new = env.now_fs();
  }
  const double change = 0.5 * (t_last_old + t_first_new);
  report.figure("long_chain_cmd_apply_offset", (change - t_apply) / 1e6, "ns from the master boundary");
  CHECK(t_first_new > 0 && t_first_new > t_last_old, "N did not change to 2 across the boundary");
  CHECK(std::fabs(change - t_apply) < 0.5 * b.period_fs(), "N changes %.1f ns from the master boundary of S",
        (change - t_apply) / 1e6);
  events |= env.read(*b.dut, reg::kEvent);

  b.run_frames(24, true, [&](unsigned) {
    events |= b.last_events;
    check_seq();
  });
  const uint32_t jumps = env.read(*b.dut, reg::kSeqJumpCnt);
  const uint32_t st = b.status();
  report.figure("long_chain_seq_checks", seq_checked, "samples");
  report.figure("long_chain_seqjump_cnt", jumps, "");
  report.figure("long_chain_events", events, "EVENT bits seen after lock");
  report.figure("long_chain_cmd_late", (events >> kEvCmdLate) & 1u, "");
  CHECK(seq_checked >= 40 && seq_bad == 0, "%u of %u sequence samples differ from the master", seq_bad, seq_checked);
  CHECK(jumps == 0, "SEQJUMP_CNT %u", jumps);
  CHECK(!(events & (1u << kEvSeqJump)), "SEQ_JUMP raised (events 0x%05x)", events);
  CHECK(events & (1u << kEvCmdApply), "no CMD_APPLY (events 0x%05x)", events);
  CHECK((st & 7) == kTrack && (st & 8), "state %u, LOCKED %u at the end", st & 7, (st >> 3) & 1);
  CHECK(((st >> 8) & 0x3F) == 2, "N %u at the end", (st >> 8) & 0x3F);
}

// =============================================================================
// Frames without CORR_VALID before and after lock
// =============================================================================

void corr_invalid(Env& env) {
  Scenario s;
  s.holdover_limit = 8;
  Bench b(env, s);
  b.create();
  int64_t valid_from = 1 << 30;
  int64_t invalid_from = 1 << 30;
  int64_t invalid_to = 1 << 30;
  b.hook([&](unsigned j, FramePlan& p) {
    const int64_t jj = static_cast<int64_t>(j);
    if (jj < valid_from || (jj >= invalid_from && jj < invalid_to)) {
      p.frame.corr_valid = false;
      p.frame.corr = 0;
    }
  });
  b.start();
  b.enable();
  Dut& d = *b.dut;

  // Before lock the step and the acquire loop still run
  env.run_until([&] { return d.model->stepped(); }, 400 * kUs);
  b.run_frames(24);
  const uint32_t st_train = b.status();
  const uint32_t ev_train = env.read(d, reg::kEvent);
  report.figure("corr_invalid_train_status", st_train & 0xFF, "STATUS[7:0]");
  CHECK((st_train & 7) == kAcquire, "state %u while frames lack CORR_VALID", st_train & 7);
  CHECK(st_train & (1u << 4), "no step on frames without CORR_VALID");
  CHECK(st_train & (1u << 5), "FREQ_SETTLED not set on frames without CORR_VALID");
  CHECK(!(st_train & 8) && !(ev_train & (1u << kEvLock)), "locked on frames without CORR_VALID");

  // Valid corrections: new step, then lock
  valid_from = static_cast<int64_t>(b.link->next_frame) + 1;
  const double lock = b.wait_lock(300);
  report.figure("corr_invalid_lock_periods", lock, "periods after CORR_VALID returns");
  CHECK(lock > 0, "no lock once CORR_VALID is set");
  if (lock < 0) return;
  b.run_frames(100, false);
  b.run_frames(4);

  // A run shorter than HOLDOVER_LIMIT: holdover, servo held
  uint32_t integ0 = 0;
  const uint32_t p_nom = env.read(d, reg::kPNomInt);
  invalid_from = static_cast<int64_t>(b.link->next_frame) + 1;
  invalid_to = invalid_from + 5;
  const int64_t from = static_cast<int64_t>(b.master->frame_zero_fs(invalid_from));
  unsigned holdover_frames = 0;
  unsigned held_bad = 0;
  uint32_t events = 0;
  while (static_cast<int64_t>(b.link->next_frame) < invalid_to + 2) {
    b.run_frames(1);
    events |= b.last_events;
    const uint32_t st = b.status();
    if ((st & 7) == kHoldover) {
      if (holdover_frames++ == 0) integ0 = env.read(d, reg::kInteg);
      const int64_t word = (static_cast<int64_t>(env.read(d, reg::kPeriodInt)) << 24) |
                           env.read(d, reg::kPeriodFrac);
      const int64_t want = (static_cast<int64_t>(p_nom) << 24) + static_cast<int32_t>(integ0);
      const uint32_t integ = env.read(d, reg::kInteg);
      if (integ != integ0 || word != want) {
        ++held_bad;
        report.info("holdover frame: INTEG 0x%08x (first 0x%08x), P 0x%llx, P_NOM + I 0x%llx", integ, integ0,
                    static_cast<unsigned long long>(word), static_cast<unsigned long long>(want));
      }
    }
  }
  b.run_frames(3);
  events |= b.last_events;
  const int64_t to = static_cast<int64_t>(b.master->frame_zero_fs(invalid_to + 1));
  std::vector<double> err;
  for (const auto& e : b.zero_errors(from, to)) err.push_back(e.second / 1e3);
  const int32_t e_after = static_cast<int32_t>(env.read(d, reg::kPhaseErr));
  const uint32_t st_back = b.status();
  report.figure("corr_invalid_holdover_frames", holdover_frames, "frames");
  report.figure("corr_invalid_holdover_zero_err_peak", peak(err), "ps");
  report.figure("corr_invalid_phase_err_after", e_after, "fine steps");
  CHECK(events & (1u << kEvHoldover), "no HOLDOVER event (events 0x%05x)", events);
  CHECK(holdover_frames >= 3, "holdover seen in %u frames of 5 without CORR_VALID", holdover_frames);
  CHECK(held_bad == 0, "servo not held at P_NOM + I in %u holdover frames", held_bad);
  CHECK(err.size() > 60, "gates stop in holdover: %zu valleys", err.size());
  CHECK(peak(err) < 1000, "carrier-zero error %.1f ps in holdover (limit 1000)", peak(err));
  CHECK(std::abs(e_after) < (2 << d.fine_w), "phase error %d fine steps after holdover", e_after);
  CHECK((st_back & 7) == kTrack && (st_back & 8), "state %u after CORR_VALID returns", st_back & 7);
  CHECK(!(events & (1u << kEvLos)), "LOS on a short run");

  // HOLDOVER_LIMIT frames without CORR_VALID: LOS
  invalid_from = static_cast<int64_t>(b.link->next_frame) + 1;
  invalid_to = invalid_from + s.holdover_limit + 4;
  events = 0;
  unsigned frames = 0;
  while ((b.status() & 7) != kLos && frames < s.holdover_limit + 6) {
    b.run_frames(1);
    events |= b.last_events;
    ++frames;
  }
  const uint32_t st_los = b.status();
  events |= env.read(d, reg::kEvent);
  report.figure("corr_invalid_frames_to_los", frames, "frames");
  CHECK((st_los & 7) == kLos && !(st_los & 8), "state %u, LOCKED %u after HOLDOVER_LIMIT frames", st_los & 7,
        (st_los >> 3) & 1);
  CHECK(events & (1u << kEvLos), "no LOS event (events 0x%05x)", events);
  CHECK(env.check_registers(d, "in LOS") == 0, "registers differ from the model in LOS");
}

// =============================================================================
// Second module of a locked chain reset alone
// =============================================================================

void module_reset_alone(Env& env) {
  Scenario s0;
  s0.dut_ppm = 80;
  s0.master_ppm = -50;
  Bench b0(env, s0);
  b0.create(3.1);
  Scenario s1 = s0;
  s1.dut_ppm = -70;
  Bench b1(env, s1);
  b1.create_below(b0, 23.9);
  Dut& d0 = *b0.dut;
  Dut& d1 = *b1.dut;

  b0.start();
  b1.start();
  b0.enable();
  b1.enable();

  // Both modules locked and tracking
  const double period = b0.period_fs();
  const int64_t start = env.now_fs();
  while (!((b0.status() & 8) && (b1.status() & 8)) && env.now_fs() - start < static_cast<int64_t>(1500 * period)) {
    env.run_fs(static_cast<int64_t>(period));
  }
  CHECK((b0.status() & 8) && (b1.status() & 8), "chain does not lock");
  if (!((b0.status() & 8) && (b1.status() & 8))) return;
  for (unsigned f = 0; f < 40; ++f) {
    b0.run_frames(1, false);
    b1.run_frames(1, false);
  }
  const uint32_t hop0 = env.read(d0, reg::kHopDelay);
  env.write(d0, reg::kEvent, 0x3FFFF);

  // Module 2 reset alone, then enabled again
  env.reset(d1, 6);
  b1.program();
  b1.enable();
  const int64_t enabled = env.now_fs();
  double relock = -1;
  unsigned m0_unlocked = 0;
  while (relock < 0 && env.now_fs() - enabled < static_cast<int64_t>(400 * period)) {
    env.run_fs(static_cast<int64_t>(period));
    if (!(b0.status() & 8)) ++m0_unlocked;
    if (b1.status() & 8) relock = static_cast<double>(env.now_fs() - enabled) / period;
  }
  report.figure("reset_alone_relock_periods", relock, "periods from enable");
  CHECK(relock > 0 && relock < 200, "module 2 relocks after %.1f periods (limit 200)", relock);
  if (relock < 0) return;

  // Module 1 never left lock and kept its hop delay
  for (unsigned f = 0; f < 24; ++f) {
    b0.run_frames(1, false);
    b1.run_frames(1, f % 4 == 0);
  }
  const uint32_t ev0 = env.read(d0, reg::kEvent);
  const uint32_t hop1 = env.read(d0, reg::kHopDelay);
  const uint32_t st0 = b0.status();
  const uint32_t st1 = b1.status();
  report.figure("reset_alone_m1_unlocked_polls", m0_unlocked, "polls");
  report.figure("reset_alone_hop_delay", hop1, "units of 2^-7 coarse step");
  CHECK(m0_unlocked == 0, "module 1 not locked in %u polls", m0_unlocked);
  CHECK(!(ev0 & ((1u << kEvLos) | (1u << kEvHoldover))), "module 1 events 0x%05x", ev0);
  CHECK((st0 & 7) == kTrack && (st0 & 8), "module 1 in state %u", st0 & 7);
  CHECK(hop1 == hop0, "module 1 hop delay %u, was %u", hop1, hop0);
  CHECK((st1 & 7) == kTrack && (st1 & 8), "module 2 in state %u", st1 & 7);

  std::vector<double> err;
  const int64_t from = env.now_fs();
  for (unsigned f = 0; f < 16; ++f) {
    b0.run_frames(1, false);
    b1.run_frames(1, false);
  }
  for (const auto& e : b1.zero_errors(from, env.now_fs())) err.push_back(e.second / 1e3);
  report.figure("reset_alone_m2_zero_err_peak", peak(err), "ps");
  CHECK(err.size() > 200 && peak(err) < 1000, "module 2 carrier-zero error %.1f ps over %zu valleys", peak(err),
        err.size());
}

Register r1("long_chain_seq", long_chain_seq);
Register r2("corr_invalid", corr_invalid);
Register r4("module_reset_alone", module_reset_alone);

}  // namespace

}  // namespace vp
