// =============================================================================
// tb_modgate.cpp : unit testbench of the carrier, modulator and gate outputs
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vvp_modgate_tb.h"
#include "Vvp_modgate_tb__Syms.h"
#include "modgate_model.h"
#include "verilated.h"

using modgate_model::Config;
using modgate_model::Edge;
using modgate_model::PhaseExpect;
using modgate_model::SyncState;
using modgate_model::Timeline;

// =============================================================================
// Settings
// =============================================================================

constexpr int kEvAxisErr    = 7;
constexpr int kEvFault      = 8;
constexpr int kEvIlock      = 16;
constexpr int kGuard        = 8;    // cycles kept clear around commit points
constexpr int kFailPrintMax = 60;

// =============================================================================
// Scenario builder
// =============================================================================

class Scenario {
 public:
  Scenario(int fine_w, int nph, std::mt19937_64 &rng) : rng_(rng) {
    tl_.fine_w = fine_w;
    tl_.nph = nph;
    tl_.faults.resize(nph);
    coarse_ = 1 << fine_w;
    z_full_ = static_cast<uint64_t>(400) << (fine_w + 24);
  }

  Timeline &timeline() { return tl_; }
  int64_t coarse() const { return coarse_; }
  int nph() const { return tl_.nph; }
  long periods() const { return static_cast<long>(tl_.ref.size()); }

  long irand(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  // One reference period with its phase offsets and activity
  long period(uint32_t p_int, uint32_t p_frac, const std::array<int64_t, 8> &off,
              const std::array<bool, 8> &active) {
    modgate_model::RefPeriod r;
    r.z = static_cast<int64_t>(z_full_ >> 24);
    r.p_int = p_int;
    r.p_frac = p_frac;
    r.rec_cycle = (r.z >> tl_.fine_w) - irand(44, 47);
    r.off_cycle = r.rec_cycle + irand(1, 8);
    z_full_ += (static_cast<uint64_t>(p_int) << 24) | p_frac;
    tl_.ref.push_back(r);
    tl_.off.push_back(off);
    tl_.active.push_back(active);
    return periods() - 1;
  }

  // Offsets g*T/N spread over the local phases
  std::array<int64_t, 8> spread(uint32_t t, int n, int base) {
    std::array<int64_t, 8> off{};
    for (int i = 0; i < tl_.nph; ++i) {
      int g = base + i;
      off[i] = n > 0 ? (static_cast<int64_t>(g % n) * t + n / 2) / n : 0;
      if (off[i] >= t) off[i] = t - 1;
    }
    return off;
  }

  std::array<bool, 8> all_active() {
    std::array<bool, 8> a{};
    for (int i = 0; i < 8; ++i) a[i] = true;
    return a;
  }

  // Commit cycles of every phase, for keeping stimulus clear of them
  void index_commits() {
    commits_.clear();
    for (long k = 1; k + 1 < periods(); ++k)
      for (int i = 0; i < tl_.nph; ++i) commits_.insert(tl_.commit_cycle(k, i));
  }

  bool near_commit(long cycle, int guard = kGuard) const {
    auto it = commits_.lower_bound(cycle - guard);
    return it != commits_.end() && *it <= cycle + guard;
  }

  // Free cycle in [lo, hi] away from commits, -1 if none
  long free_cycle(long lo, long hi, bool beat) {
    for (int tries = 0; tries < 200 && lo <= hi; ++tries) {
      long c = irand(lo, hi);
      if (near_commit(c)) continue;
      if (beat && tl_.beats.count(c)) continue;
      return c;
    }
    for (long c = lo; c <= hi; ++c)
      if (!near_commit(c) && !(beat && tl_.beats.count(c))) return c;
    return -1;
  }

  // Duty of a phase for period k, written between the commits of k - 1 and k
  void duty(int phase, long k, uint32_t d) {
    long lo = k >= 2 ? tl_.commit_cycle(k - 1, phase) + 2 : 20;
    long hi = tl_.commit_cycle(k, phase) - 2;
    long c = free_cycle(lo, hi, true);
    if (c < 0) return;
    tl_.beats[c] = (static_cast<uint32_t>(phase) << 16) | (d & 0xFFFF);
  }

  // Beat exactly at or just before a commit point
  void duty_at_commit(int phase, long k, uint32_t d, int before) {
    long c = tl_.commit_cycle(k, phase) - before;
    tl_.beats[c] = (static_cast<uint32_t>(phase) << 16) | (d & 0xFFFF);
  }

  // Configuration in force from the commits of period k on
  void config_from(long k, const Config &c) {
    int64_t last = 0, first = INT64_MAX;
    for (int i = 0; i < tl_.nph; ++i) {
      last = std::max<int64_t>(last, tl_.commit_cycle(k - 1, i));
      first = std::min<int64_t>(first, tl_.commit_cycle(k, i));
    }
    long cycle = free_cycle(last + 2, first - 2, false);
    if (cycle < 0) cycle = (last + first) / 2;
    tl_.config[cycle] = c;
  }

  void config_at(long cycle, const Config &c) { tl_.config[cycle] = c; }
  void sync_at(long cycle, int state, bool locked) { tl_.sync[cycle] = {state, locked}; }

  // Cycle at a fraction of period k of a phase, moved off the commit points
  long cycle_in(long k, int phase, double fraction) {
    int64_t v = tl_.valley(k, phase);
    int64_t v_next = tl_.valley(k + 1, phase);
    long c = static_cast<long>((v + static_cast<int64_t>((v_next - v) * fraction)) >> tl_.fine_w);
    while (near_commit(c, 10)) ++c;
    return c;
  }

  long clear_cycle_after(long cycle) {
    long c = cycle;
    while (near_commit(c, 10)) ++c;
    return c;
  }

  // Duty whose width is exactly w fine steps for period k, if one exists
  int64_t duty_for_width(long k, int64_t w) {
    int64_t t = tl_.ref[k].p_int;
    int64_t d = (w * 65536 - 32768 + t - 1) / t;
    for (int64_t x = std::max<int64_t>(0, d - 2); x <= std::min<int64_t>(65535, d + 2); ++x)
      if (((x * t + 32768) >> 16) == w) return x;
    return -1;
  }

  // Ends before the carrier would need a record that is never sent
  void finish() { tl_.cycles = (tl_.ref[periods() - 2].z >> tl_.fine_w) - 60; }

 private:
  Timeline         tl_;
  std::mt19937_64 &rng_;
  int64_t          coarse_ = 32;
  uint64_t         z_full_ = 0;
  std::set<long>   commits_;
};

// =============================================================================
// Scenario content
// =============================================================================

struct Plan {
  std::string name;
  long        first, last;  // periods
};

static Config base_config(int64_t coarse) {
  Config c;
  c.gate_en = true;
  c.mode = 0;
  c.dt_h = static_cast<uint32_t>(16 * coarse);
  c.dt_l = static_cast<uint32_t>(16 * coarse);
  c.min_pulse = static_cast<uint32_t>(4 * coarse);
  return c;
}

static std::vector<Plan> build(Scenario &s, int nph, long &stale_cycle) {
  const int64_t cs = s.coarse();
  std::vector<Plan> plans;
  auto all = s.all_active();

  // Reference periods: directed part at 1 MHz, then 2 MHz, then random
  const uint32_t t1 = static_cast<uint32_t>(480 * cs);
  const uint32_t t2 = static_cast<uint32_t>(960 * cs);
  auto block = [&](const std::string &name, int count, uint32_t t, int n) {
    long first = s.periods();
    for (int j = 0; j < count; ++j) s.period(t, 0, s.spread(t, n, 0), all);
    plans.push_back({name, first, s.periods() - 1});
    return first;
  };
  long k_warm = block("warm_up", 6, t1, nph);
  long k_r1 = block("r1_min_pulse_on_legs", 16, t1, nph);
  long k_r2 = block("r2_clamped_level_from_valley", 16, t1, nph);
  long k_r3 = block("r3_three_pending_edges", 10, t1, nph);
  long k_c2 = block("case2_pending_low_side_kept", 10, t1, nph);
  long k_edges = block("clamp_edges", 48, t1, 1);
  long k_dt = block("dead_time_longer_than_pulse", 12, t2, nph);
  long k_small = block("dead_time_below_coarse", 8, t1, nph);
  long k_commit = block("beat_at_commit", 8, t1, nph);
  long k_fault = block("fault_mid_pulse", 24, t1, nph);
  long k_los = block("los_and_gate_en", 24, t1, nph);
  long k_stop = block("stop_and_restart", 16, t1, nph);
  long k_jump = block("full_after_zero_and_period_jump", 6, t1, nph);
  block("full_after_period_jump", 6, static_cast<uint32_t>(1920 * cs), nph);
  block("period_jump_back", 2, t1, nph);
  long k_switch = block("sawtooth_after_late_fall", 10, t1, nph);
  long k_start = block("start_first_pulse", 24, t1, nph);

  // Random part: period sweep 100 kHz to 2 MHz, re-spread steps, N changes
  long k_rand = s.periods();
  {
    uint32_t t = static_cast<uint32_t>(s.irand(240, 4800) * cs);
    int n = nph, base = 0;
    std::array<int64_t, 8> off = s.spread(t, n, base);
    std::array<bool, 8> act = all;
    for (int j = 0; j < 700; ++j) {
      if (s.coin(0.03)) t = static_cast<uint32_t>(s.irand(240, 4800) * cs);
      else t = static_cast<uint32_t>(std::max<int64_t>(240 * cs, std::min<int64_t>(4800 * cs,
                                     t + s.irand(-static_cast<long>(t >> 8), t >> 8))));
      if (s.coin(0.04)) n = static_cast<int>(s.irand(1, nph + 2));
      // Straight moves toward the targets by at most T >> 6
      auto goal = s.spread(t, n, base);
      for (int i = 0; i < nph; ++i) {
        int64_t step = t >> 6;
        int64_t d = goal[i] - off[i];
        if (off[i] >= t) off[i] = t - 1;
        off[i] += std::max<int64_t>(-step, std::min<int64_t>(step, d));
        if (off[i] < 0) off[i] = 0;
        if (off[i] >= t) off[i] = t - 1;
        act[i] = s.coin(0.02) ? !act[i] : act[i];
        if (j < 5) act[i] = true;
      }
      s.period(t, static_cast<uint32_t>(s.irand(0, 0xFFFFFF)), off, act);
    }
    plans.push_back({"random", k_rand, s.periods() - 1});
  }
  for (int j = 0; j < 4; ++j) s.period(t1, 0, s.spread(t1, nph, 0), all);
  s.index_commits();

  // ===========================================================================
  // Stimulus per part
  // ===========================================================================

  Config cfg = base_config(cs);
  s.config_at(30, cfg);
  s.sync_at(30, modgate_model::kTrack, true);
  for (long k = k_warm; k < k_r1; ++k)
    for (int i = 0; i < nph; ++i) s.duty(i, k, 32768);

  // R1: 100 ns dead times, 50 ns minimum pulse, 60 ns pulse and its mirror
  {
    Config c = cfg;
    c.dt_h = c.dt_l = static_cast<uint32_t>(48 * cs);
    c.min_pulse = static_cast<uint32_t>(24 * cs);
    s.config_from(k_r1, c);
    for (long k = k_r1; k < k_r2; ++k) {
      uint32_t d = (k - k_r1) < 6 ? 3932 : ((k - k_r1) < 12 ? 61604 : 32768);
      for (int i = 0; i < nph; ++i) s.duty(i, k, d);
    }
  }

  // R2: 50 % to 100 % and back
  s.config_from(k_r2, cfg);
  for (long k = k_r2; k < k_r3; ++k) {
    long j = k - k_r2;
    uint32_t d = j < 5 ? 32768 : (j < 10 ? 65535 : 32768);
    for (int i = 0; i < nph; ++i) s.duty(i, k, d);
  }

  // R3: T = 480 cycles, DT_L = 20 cycles, pulse 450 cycles
  {
    Config c = cfg;
    c.dt_l = static_cast<uint32_t>(20 * cs);
    s.config_from(k_r3, c);
    for (long k = k_r3; k < k_c2; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, 61440);
  }

  // 100 % while the low side's turn-on is still pending
  {
    for (long k = k_c2; k < k_edges; ++k) {
      long j = k - k_c2;
      uint32_t d = (j % 4 == 3) ? 65535 : 61440;
      for (int i = 0; i < nph; ++i) s.duty(i, k, d);
    }
  }

  // Duties just inside and outside each clamp, both modes
  {
    Config c = cfg;
    c.dt_h = static_cast<uint32_t>(10 * cs + 3);
    c.dt_l = static_cast<uint32_t>(12 * cs + 1);
    c.min_pulse = static_cast<uint32_t>(5 * cs + 7);
    s.config_from(k_edges, c);
    Config saw = c;
    saw.mode = 0xFF;
    s.config_from(k_edges + 24, saw);
    for (long k = k_edges; k < k_dt; ++k) {
      long j = (k - k_edges) % 24;
      int64_t t = t1;
      int64_t zero = static_cast<int64_t>(c.dt_h) + c.min_pulse;
      int64_t full = t - static_cast<int64_t>(c.dt_l) - c.min_pulse;
      int64_t w = 0;
      switch (j / 3) {
        case 0: w = zero - 1; break;
        case 1: w = zero; break;
        case 2: w = zero + 1; break;
        case 3: w = full + 1; break;
        case 4: w = full; break;
        case 5: w = full - 1; break;
        case 6: w = t / 2; break;
        default: w = t; break;
      }
      for (int i = 0; i < nph; ++i) {
        int64_t d = s.duty_for_width(k, w);
        s.duty(i, k, static_cast<uint32_t>(d < 0 ? 32768 : d));
      }
    }
  }

  // Dead time longer than the pulse on either side
  {
    Config c = cfg;
    c.dt_h = static_cast<uint32_t>(200 * cs);
    s.config_from(k_dt, c);
    for (long k = k_dt; k < k_dt + 6; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, static_cast<uint32_t>(150 * 65536 / 960));
    Config l = cfg;
    l.dt_l = static_cast<uint32_t>(200 * cs);
    s.config_from(k_dt + 6, l);
    for (long k = k_dt + 6; k < k_small; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, static_cast<uint32_t>(65536 - 150 * 65536 / 960));
  }

  // Dead times below one coarse step count as one
  {
    Config c = cfg;
    c.dt_h = 3;
    c.dt_l = 0;
    c.min_pulse = 1;
    s.config_from(k_small, c);
    for (long k = k_small; k < k_commit; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, static_cast<uint32_t>(s.irand(2000, 63000)));
  }

  // Beats in the commit cycle are not sampled, one cycle earlier they are
  {
    s.config_from(k_commit, cfg);
    for (long k = k_commit; k < k_fault; ++k)
      for (int i = 0; i < nph; ++i) {
        s.duty(i, k, 20000);
        if (k > k_commit) s.duty_at_commit(i, k, (k - k_commit) % 2 ? 45000 : 30000,
                                           (k - k_commit) % 2 ? 0 : 1);
      }
  }

  // Fault in the middle of a high-side pulse, clear while high, clear
  {
    for (long k = k_fault; k < k_los; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, 40000);
    for (int i = 0; i < nph; ++i) {
      long k = k_fault + 2 + i % 4;
      long rise = s.cycle_in(k, i, 0.5);
      long fall = rise + 2 + i;
      s.timeline().faults[i].push_back({rise, fall});
      long early = rise + 1;
      s.timeline().clear[early] |= 1u << i;
      long clear = s.clear_cycle_after(fall + 300 + 40 * i);
      s.timeline().clear[clear] |= 1u << i;
      // Second fault with the input held long
      long k2 = k_fault + 12 + i % 4;
      long rise2 = s.cycle_in(k2, i, 0.3);
      long fall2 = rise2 + 400;
      s.timeline().faults[i].push_back({rise2, fall2});
      s.timeline().clear[s.clear_cycle_after(rise2 + 100)] |= 1u << i;
      s.timeline().clear[s.clear_cycle_after(fall2 + 60)] |= 1u << i;
    }
  }

  // LOS in mid-period, relock, GATE_EN cleared in a pulse, set again
  {
    for (long k = k_los; k < k_stop; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, static_cast<uint32_t>(s.irand(10000, 55000)));
    long los = s.cycle_in(k_los + 3, 0, 0.45);
    s.sync_at(los, modgate_model::kLos, false);
    long acquire = s.cycle_in(k_los + 5, 0, 0.2);
    s.sync_at(acquire, modgate_model::kAcquire, false);
    long lock = s.cycle_in(k_los + 7, 0, 0.6);
    s.sync_at(lock, modgate_model::kTrack, true);
    long hold = s.cycle_in(k_los + 9, 0, 0.3);
    s.sync_at(hold, modgate_model::kHoldover, true);
    Config off = cfg;
    off.gate_en = false;
    s.config_at(s.cycle_in(k_los + 12, 0, 0.5), off);
    s.config_at(s.cycle_in(k_los + 15, 0, 0.7), cfg);
    s.sync_at(s.cycle_in(k_los + 18, 0, 0.5), modgate_model::kTrack, true);
  }

  // Phases made inactive by the planner stop at their valley and restart
  {
    for (long k = k_stop; k < k_stop + 16; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, i % 2 ? 65535 : 30000);
    for (long k = k_stop + 3; k < k_stop + 8; ++k)
      for (int i = 0; i < nph; i += 2) s.timeline().active[k][i] = false;
    for (long k = k_stop + 5; k < k_stop + 9; ++k)
      for (int i = 1; i < nph; i += 2) s.timeline().active[k][i] = false;
    // Every phase is idle here, so the checker's last off-edges are aged
    stale_cycle = s.cycle_in(k_stop + 6, 0, 0.5);
  }

  // 0 % with s_V low leaves f_prev alone, seen when 100 % follows a period jump with long
  // dead time and minimum pulse
  {
    for (long k = k_stop + 16; k < k_jump; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, 30000);
    for (long k = k_jump; k < k_jump + 14; ++k) {
      long j = k - k_jump;
      uint32_t d = j < 2 ? 32768 : (j < 6 ? 0 : (j < 12 ? 65535 : 32768));
      for (int i = 0; i < nph; ++i) s.duty(i, k, d);
    }
    Config c = cfg;
    c.dt_h = static_cast<uint32_t>(2 * cs);
    c.dt_l = static_cast<uint32_t>(600 * cs);
    c.min_pulse = static_cast<uint32_t>(100 * cs);
    s.config_from(k_jump + 6, c);
    s.config_from(k_jump + 12, cfg);
  }

  // Triangle to sawtooth while the low side's turn-on is pending across the valley
  {
    Config c = cfg;
    c.dt_l = static_cast<uint32_t>(20 * cs);
    s.config_from(k_switch, c);
    for (long k = k_switch; k < k_switch + 10; ++k)
      for (int i = 0; i < nph; ++i) s.duty(i, k, 61440);
    Config saw = c;
    saw.mode = 0xFF;
    s.config_from(k_switch + 4, saw);
    s.config_from(k_switch + 8, cfg);
  }

  // Starts in both modes at 0 %, normal and 100 % duties, with a minimum pulse longer than
  // the triangle's rise at high duty, so that some starts keep the low side off
  {
    Config c = cfg;
    c.min_pulse = static_cast<uint32_t>(40 * cs);
    Config saw = c;
    saw.mode = 0xFF;
    s.config_from(k_start, saw);
    s.config_from(k_start + 12, c);
    const uint32_t saw_duty[4] = {30000, 62000, 0, 20000};
    const uint32_t tri_duty[4] = {56000, 64000, 30000, 2000};
    for (long k = k_start; k < k_start + 24; ++k) {
      const long j = (k - k_start) % 12;
      const bool triangle = k - k_start >= 12;
      for (int i = 0; i < nph; ++i) {
        const int pick = static_cast<int>((i + j / 3) % 4);
        s.duty(i, k, triangle ? tri_duty[pick] : saw_duty[pick]);
        if (j % 3 == 1) s.timeline().active[k][i] = false;
      }
    }
  }

  // Random: duties, modes, dead times, minimum pulse, stray beats, faults
  {
    for (long k = k_rand; k < s.periods() - 2; ++k) {
      // Programming limit against the shortest period the settings will see
      int64_t t = s.timeline().ref[k].p_int;
      for (long j = k; j < std::min<long>(k + 30, s.periods()); ++j)
        t = std::min<int64_t>(t, s.timeline().ref[j].p_int);
      // Settings change only after two periods at 0 %. The clamps leave open a low-side
      // turn-on that is still pending when DT_L shrinks.
      const long cycle_pos = (k - k_rand) % 25;
      const bool quiet = cycle_pos == 23 || cycle_pos == 24;
      if (cycle_pos == 0 && k > k_rand) {
        Config c = cfg;
        c.mode = static_cast<uint8_t>(s.irand(0, 255));
        int64_t budget = t / 2 - 1;
        c.min_pulse = static_cast<uint32_t>(s.coin(0.2) ? s.irand(0, cs) : s.irand(0, budget / 8));
        int64_t minp = std::max<int64_t>(c.min_pulse, 2 * cs);
        int64_t room = std::max<int64_t>(2, budget - 2 * minp);
        c.dt_h = static_cast<uint32_t>(s.coin(0.2) ? s.irand(0, cs) : s.irand(0, room / 2));
        c.dt_l = static_cast<uint32_t>(s.coin(0.2) ? s.irand(0, cs)
                                                   : s.irand(0, std::max<int64_t>(0, room - c.dt_h - 1)));
        // The registers are 16 bits wide
        c.min_pulse = std::min<uint32_t>(c.min_pulse, 0xFFFF);
        c.dt_h = std::min<uint32_t>(c.dt_h, 0xFFFF);
        c.dt_l = std::min<uint32_t>(c.dt_l, 0xFFFF);
        s.config_from(k, c);
      }
      for (int i = 0; i < nph; ++i) {
        if (quiet) {
          s.duty(i, k, 0);
          continue;
        }
        if (s.coin(0.3)) continue;
        int pick = static_cast<int>(s.irand(0, 9));
        uint32_t d;
        if (pick < 5) d = static_cast<uint32_t>(s.irand(0, 65535));
        else if (pick < 7) d = static_cast<uint32_t>(s.irand(0, 3000));
        else if (pick < 9) d = static_cast<uint32_t>(s.irand(62500, 65535));
        else d = s.coin(0.5) ? 0 : 65535;
        s.duty(i, k, d);
      }
      if (s.coin(0.05)) {
        long c = s.free_cycle(s.timeline().ref[k].z >> s.timeline().fine_w,
                              (s.timeline().ref[k + 1].z >> s.timeline().fine_w), true);
        if (c >= 0)
          s.timeline().beats[c] = (static_cast<uint32_t>(s.irand(nph, 255)) << 16) |
                                  static_cast<uint32_t>(s.irand(0, 65535));
      }
      if (s.coin(0.01)) {
        int i = static_cast<int>(s.irand(0, nph - 1));
        long rise = s.cycle_in(k, i, static_cast<double>(s.irand(0, 999)) / 1000.0);
        long fall = rise + s.irand(2, 30);
        s.timeline().faults[i].push_back({rise, fall});
        s.timeline().clear[s.clear_cycle_after(fall + s.irand(20, 3000))] |= 1u << i;
      }
    }
  }
  s.finish();
  return plans;
}

// =============================================================================
// Bench
// =============================================================================

template <typename T>
static void set_phase_word(T &words, int phase, uint32_t value) {
  words[phase] = value;
}

static void set_phase_word(uint32_t &word, int, uint32_t value) { word = value; }

template <typename T>
static uint32_t phase_word(const T &words, int phase) {
  return words[phase];
}

static uint32_t phase_word(uint32_t word, int) { return word; }

// Ages the dead-time checker's last off-edges, as an idle phase would leave
// them: the high-side one 2^30 + 2^20 fine steps back (about 70 ms at
// FINE_W = 5) and the low-side one 2^31 + 2^20 back (about 140 ms), where a
// compare of the wrapped times flags the next on-edge. Both must lapse.
static bool age_dead_time_check(Vvp_modgate_tb *top, int nph, uint32_t now) {
  auto &check = top->rootp->vlSymsp->TOP__vp_modgate_tb__u_modulator__u_edges__u_dead_time;
  const uint32_t high_stale = now - 0x40000000u - 0x100000u;
  const uint32_t low_stale = now - 0x80000000u - 0x100000u;
  bool written = true;
  for (int i = 0; i < nph; ++i) {
    set_phase_word(check.high_off_q, i, high_stale);
    set_phase_word(check.low_off_q, i, low_stale);
    written = written && phase_word(check.high_off_q, i) == high_stale &&
              phase_word(check.low_off_q, i) == low_stale;
  }
  return written;
}

// Legs whose last off-edge the dead-time checker holds as valid
static uint32_t dead_time_flags(Vvp_modgate_tb *top) {
  auto &check = top->rootp->vlSymsp->TOP__vp_modgate_tb__u_modulator__u_edges__u_dead_time;
  return static_cast<uint32_t>(check.high_off_ok_q) | static_cast<uint32_t>(check.low_off_ok_q);
}

struct Seen {
  std::vector<Edge> leg[2];
};

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto top = std::make_unique<Vvp_modgate_tb>(ctx.get());
  unsigned long seed = 1;
  bool trace = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    if (!std::strcmp(argv[i], "+trace")) trace = true;
    // Debug aid: run on past the design's own assertions
    if (!std::strcmp(argv[i], "+no_design_asserts")) ctx->assertOn(false);
  }
  std::mt19937_64 rng(seed * 0xD1342543DE82EF95ull + 11);

  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  const int fine_w = top->fine_w_o;
  const int nph = top->nph_o;
  const int64_t cs = 1 << fine_w;
  std::printf("modgate: NPH=%d FINE_W=%d seed=%lu\n", nph, fine_w, seed);

  int fails = 0;
  std::map<std::string, int> fail_by;
  auto fail = [&](const std::string &where, const std::string &msg) {
    if (fails < kFailPrintMax) std::printf("FAIL [%s] %s\n", where.c_str(), msg.c_str());
    ++fails;
    ++fail_by[where];
  };

  Scenario sc(fine_w, nph, rng);
  long stale_cycle = -1;
  std::vector<Plan> plans = build(sc, nph, stale_cycle);
  Timeline &tl = sc.timeline();
  std::vector<PhaseExpect> want = modgate_model::expect(tl);

  // Part of the run a fine time belongs to
  auto part_of = [&](int64_t t) {
    for (const Plan &p : plans) {
      int64_t from = tl.ref[p.first].z;
      int64_t to = p.last + 1 < static_cast<long>(tl.ref.size()) ? tl.ref[p.last + 1].z : INT64_MAX;
      if (t >= from && t < to) return p.name;
    }
    return std::string("end");
  };

  // The coarse counter reads 0 in the first cycle after reset
  const uint32_t coarse_mask = (1u << (32 - fine_w)) - 1;
  const uint32_t coarse0 = 0u;
  auto dut_time = [&](int64_t t) { return static_cast<uint32_t>((static_cast<int64_t>(coarse0) << fine_w) + t); };

  // Reset
  for (int i = 0; i < 4; ++i) {
    top->clk_i = 0;
    top->eval();
    for (int l = 0; l < 2 * nph; ++l)
      if (!((top->gate_strobe_o >> l) & 1) || ((top->gate_level_o >> l) & 1))
        fail("reset", "gate ports not forced off in reset");
    top->clk_i = 1;
    top->eval();
    ctx->timeInc(1);
  }
  top->rst_ni = 1;

  std::vector<Seen> seen(nph);
  std::vector<int> level(2 * nph, 0);
  size_t rec_pos = 0, off_pos = 0;
  long axis_expected = 0, axis_seen = 0, ilock_seen = 0, fault_events = 0;
  std::vector<long> forced_bad(nph, 0);
  std::vector<std::pair<long, long>> forced_ranges;

  // Per-phase forced-port cycles
  std::vector<std::vector<modgate_model::CycleRange>> forced(nph);
  for (int i = 0; i < nph; ++i) forced[i] = want[i].forced;

  for (long n = 0; n < tl.cycles; ++n) {
    if (n == stale_cycle) {
      if (!dead_time_flags(top.get()))
        fail("stop_and_restart", "dead-time checker holds no off-edge to age");
      if (!age_dead_time_check(top.get(), nph, dut_time(n * cs)))
        fail("stop_and_restart", "dead-time checker state not written");
    }
    if (n == stale_cycle + 2 && dead_time_flags(top.get()))
      fail("stop_and_restart", "aged off-edges of the dead-time checker still valid");

    // Inputs of cycle n
    top->coarse_i = (coarse0 + static_cast<uint32_t>(n)) & coarse_mask;
    top->test_en_i = 0;
    top->rec_valid_i = 0;
    while (rec_pos < tl.ref.size() && tl.ref[rec_pos].rec_cycle < n) ++rec_pos;
    if (rec_pos < tl.ref.size() && tl.ref[rec_pos].rec_cycle == n && rec_pos + 1 < tl.ref.size()) {
      const auto &r = tl.ref[rec_pos];
      top->rec_valid_i = 1;
      top->rec_z_cur_i = dut_time(r.z);
      top->rec_z_next_i = dut_time(tl.ref[rec_pos + 1].z);
      top->rec_p_int_i = r.p_int;
      top->rec_pidx_i = static_cast<uint8_t>(rec_pos % 16);
      top->rec_boundary_i = rec_pos % 16 == 0;
      top->rec_next_boundary_i = (rec_pos + 1) % 16 == 0;
      top->rec_seq_i = static_cast<uint8_t>(rec_pos / 16);
    }
    top->off_valid_i = 0;
    while (off_pos < tl.ref.size() && tl.ref[off_pos].off_cycle < n) ++off_pos;
    if (off_pos + 1 < tl.ref.size() && tl.ref[off_pos].off_cycle == n) {
      top->off_valid_i = 1;
      uint8_t act = 0;
      for (int i = 0; i < nph; ++i) {
        top->off_i[i] = static_cast<uint32_t>(tl.off[off_pos + 1][i]);
        if (tl.active[off_pos + 1][i]) act |= 1 << i;
      }
      top->active_i = act;
    }
    Config c = tl.config_at(n);
    SyncState sy = tl.sync_at(n);
    top->gate_en_i = c.gate_en;
    top->mode_i = c.mode;
    top->dt_h_i = c.dt_h;
    top->dt_l_i = c.dt_l;
    top->min_pulse_i = c.min_pulse;
    top->state_i = sy.state;
    top->locked_i = sy.locked;
    auto clr = tl.clear.find(n);
    top->fault_clr_i = clr == tl.clear.end() ? 0 : clr->second;
    uint8_t faults = 0;
    for (int i = 0; i < nph; ++i)
      for (auto &f : tl.faults[i])
        if (n >= f.rise && n < f.fall) faults |= 1 << i;
    top->fault_i = faults;
    auto beat = tl.beats.find(n);
    top->s_axis_tvalid_i = beat != tl.beats.end();
    top->s_axis_tdata_i = beat != tl.beats.end() ? beat->second : static_cast<uint32_t>(rng() & 0xFFFFFF);
    if (beat != tl.beats.end() && ((beat->second >> 16) & 0xFF) >= static_cast<uint32_t>(nph))
      ++axis_expected;

    top->clk_i = 0;
    top->eval();

    // Outputs of cycle n
    if (n == 0) {
      for (int l = 0; l < 2 * nph; ++l)
        if (!((top->gate_strobe_o >> l) & 1) || ((top->gate_level_o >> l) & 1))
          fail("reset", "gate ports not forced off in the first cycle after reset");
      if (top->s_axis_tready_o) fail("reset", "s_axis_tready_o high in the first cycle after reset");
    } else if (!top->s_axis_tready_o) {
      fail("axis", "s_axis_tready_o low at cycle " + std::to_string(n));
    }
    uint32_t ev = top->events_o;
    if ((ev >> kEvAxisErr) & 1) ++axis_seen;
    if ((ev >> kEvIlock) & 1) ++ilock_seen;
    if ((ev >> kEvFault) & 1) ++fault_events;

    for (int l = 0; l < 2 * nph; ++l) {
      int phase = l / 2, leg = l % 2;
      bool strobe = (top->gate_strobe_o >> l) & 1;
      int lv = (top->gate_level_o >> l) & 1;
      int fine = static_cast<int>((top->gate_fine_o[l / 4] >> (8 * (l % 4))) & 0xFF);
      if (strobe && lv != level[l]) {
        seen[phase].leg[leg].push_back({(n + 1) * cs + fine, lv});
        level[l] = lv;
      }
      for (auto &r : forced[phase]) {
        if (n >= r.from && n <= r.to && !(strobe && lv == 0 && fine == 0)) {
          if (forced_bad[phase]++ < 3)
            fail("forced", "phase " + std::to_string(phase) + " leg " + std::to_string(leg) +
                               " not forced in cycle " + std::to_string(n) + " (" + r.why + ")");
        }
      }
    }

    top->clk_i = 1;
    top->eval();
    ctx->timeInc(1);
  }

  // ===========================================================================
  // Compare legs
  // ===========================================================================

  long compared = 0;
  std::map<std::string, long> checked_by;
  for (int i = 0; i < nph; ++i) {
    const PhaseExpect &pe = want[i];
    auto loose_at = [&](int64_t t) {
      for (auto &w : pe.loose)
        if (t >= w.from && t <= w.to) return true;
      return false;
    };
    // The model covers the periods before the last record
    const int64_t cutoff = std::min<int64_t>(tl.valley(static_cast<long>(tl.ref.size()) - 2, i),
                                             static_cast<int64_t>(tl.cycles) * cs);
    for (int leg = 0; leg < 2; ++leg) {
      std::vector<Edge> a, b;
      for (auto &e : pe.leg[leg])
        if (!loose_at(e.t) && e.t < cutoff) a.push_back(e);
      for (auto &e : seen[i].leg[leg])
        if (!loose_at(e.t) && e.t < cutoff) b.push_back(e);
      size_t ia = 0, ib = 0;
      int reported = 0;
      while (ia < a.size() || ib < b.size()) {
        if (ia < a.size() && ib < b.size() && a[ia].t == b[ib].t && a[ia].level == b[ib].level) {
          ++checked_by[part_of(a[ia].t)];
          ++compared;
          ++ia;
          ++ib;
          continue;
        }
        int64_t t = ia < a.size() && (ib >= b.size() || a[ia].t <= b[ib].t) ? a[ia].t : b[ib].t;
        if (reported++ < 4) {
          char buf[400];
          std::snprintf(buf, sizeof buf,
                        "phase %d %s leg: expected %s at t=%" PRId64 " (cycle %" PRId64 "+%" PRId64
                        "), seen %s at t=%" PRId64 " (cycle %" PRId64 "+%" PRId64 ")",
                        i, leg ? "low" : "high",
                        ia < a.size() ? (a[ia].level ? "on" : "off") : "nothing",
                        ia < a.size() ? a[ia].t : -1, ia < a.size() ? a[ia].t / cs : -1,
                        ia < a.size() ? a[ia].t % cs : -1,
                        ib < b.size() ? (b[ib].level ? "on" : "off") : "nothing",
                        ib < b.size() ? b[ib].t : -1, ib < b.size() ? b[ib].t / cs : -1,
                        ib < b.size() ? b[ib].t % cs : -1);
          std::string msg(buf);
          for (auto &note : pe.notes)
            if (note.v <= t && t < note.v_next + 1000 * cs && note.v + 2000 * cs > t) {
              char nb[240];
              std::snprintf(nb, sizeof nb,
                            " | period %ld V=%" PRId64 " V'=%" PRId64 " T=%" PRId64 " W=%" PRId64
                            " clamp=%d start=%d s_V=%d f_prev=%" PRId64,
                            note.k, note.v, note.v_next, note.t, note.w, note.clamp, note.start,
                            note.s_v, note.f_prev);
              if (note.v <= t && t < note.v_next) msg += nb;
            }
          fail(part_of(t), msg);
        }
        if (ia < a.size() && (ib >= b.size() || a[ia].t <= b[ib].t)) ++ia;
        else ++ib;
      }
    }

    // Every loose window ends with both legs off
    int late_off = 0;
    for (auto &w : pe.loose) {
      for (int leg = 0; leg < 2; ++leg) {
        int lv_end = 0;
        for (auto &e : seen[i].leg[leg])
          if (e.t <= w.to) lv_end = e.level;
        if (lv_end && late_off++ < 3)
          fail(part_of(w.to), "phase " + std::to_string(i) + (leg ? " low" : " high") +
                                  " leg still on at t=" + std::to_string(w.to) + " after " + w.why);
      }
    }

    // Legs never on together, and on and off times of at least two coarse steps
    std::vector<std::pair<int64_t, int>> all;
    for (int leg = 0; leg < 2; ++leg)
      for (auto &e : seen[i].leg[leg]) all.push_back({e.t, leg * 2 + e.level});
    std::sort(all.begin(), all.end());
    int lv[2] = {0, 0};
    int64_t last[2] = {INT64_MIN / 2, INT64_MIN / 2};
    int both = 0, short_pulses = 0;
    for (auto &e : all) {
      int leg = e.second / 2, l = e.second % 2;
      if (e.first - last[leg] < 2 * cs && !loose_at(e.first) && short_pulses++ < 2)
        fail(part_of(e.first), "phase " + std::to_string(i) + (leg ? " low" : " high") +
                                   " leg changes twice within two coarse steps at t=" +
                                   std::to_string(e.first));
      last[leg] = e.first;
      lv[leg] = l;
      if (lv[0] && lv[1] && both++ < 2)
        fail(part_of(e.first), "phase " + std::to_string(i) + " both legs on at t=" +
                                   std::to_string(e.first));
    }
  }

  if (ilock_seen) fail("events", "ILOCK raised " + std::to_string(ilock_seen) + " times");
  if (axis_seen != axis_expected)
    fail("events", "AXIS_ERR " + std::to_string(axis_seen) + " expected " + std::to_string(axis_expected));
  long faults_total = 0;
  for (int i = 0; i < nph; ++i) faults_total += static_cast<long>(tl.faults[i].size());
  if (fault_events < faults_total)
    fail("events", "FAULT events " + std::to_string(fault_events) + " for " +
                       std::to_string(faults_total) + " faults");

  // Summary per part
  for (const Plan &p : plans)
    std::printf("%s %-32s %6ld edges checked, %d failures\n", fail_by[p.name] ? "FAIL" : "PASS",
                p.name.c_str(), checked_by[p.name], fail_by[p.name]);
  long clamps[3] = {0, 0, 0}, starts = 0;
  for (auto &pe : want) {
    for (int j = 0; j < 3; ++j) clamps[j] += pe.clamps[j];
    starts += pe.starts;
  }
  std::printf("periods: %ld normal, %ld at 0 %%, %ld at 100 %%, %ld starts; %ld edges compared\n",
              clamps[0], clamps[1], clamps[2], starts, compared);
  if (trace) {
    for (long k = 1; k + 1 < static_cast<long>(tl.ref.size()); ++k) {
      std::printf("period %ld Z=%" PRId64 " T=%u rec %ld off %ld:", k, tl.ref[k].z, tl.ref[k].p_int,
                  tl.ref[k].rec_cycle, tl.ref[k].off_cycle);
      for (int i = 0; i < nph; ++i)
        std::printf(" [%d off %" PRId64 " V %" PRId64 " commit %ld]", tl.active[k][i], tl.off[k][i],
                    tl.valley(k, i), tl.commit_cycle(k, i));
      std::printf("\n");
    }
    for (int i = 0; i < nph; ++i) {
      for (auto &f : tl.faults[i]) std::printf("fault phase %d rise %ld fall %ld\n", i, f.rise, f.fall);
      for (auto &w : want[i].loose)
        std::printf("loose phase %d %" PRId64 "..%" PRId64 " %s\n", i, w.from, w.to, w.why.c_str());
    }
    for (int i = 0; i < nph; ++i)
      for (int leg = 0; leg < 2; ++leg) {
        for (auto &e : seen[i].leg[leg])
          std::printf("seen phase %d leg %d t=%" PRId64 " level %d\n", i, leg, e.t, e.level);
        for (auto &e : want[i].leg[leg])
          std::printf("want phase %d leg %d t=%" PRId64 " level %d\n", i, leg, e.t, e.level);
      }
    for (auto &c : tl.clear) std::printf("clear %ld mask %x\n", c.first, c.second);
    for (auto &c : tl.config)
      std::printf("config %ld gate_en %d mode %02x dt_h %u dt_l %u min_pulse %u\n", c.first,
                  c.second.gate_en, c.second.mode, c.second.dt_h, c.second.dt_l, c.second.min_pulse);
    for (int i = 0; i < nph; ++i)
      for (auto &note : want[i].notes)
        std::printf("phase %d period %ld V=%" PRId64 " W=%" PRId64 " clamp %d start %d\n", i,
                    note.k, note.v, note.w, note.clamp, note.start);
  }
  top->final();
  if (fails) {
    std::printf("FAIL modgate: %d checks failed (NPH=%d FINE_W=%d seed=%lu)\n", fails, nph, fine_w, seed);
    return 1;
  }
  std::printf("PASS modgate: %ld cycles (NPH=%d FINE_W=%d seed=%lu)\n", tl.cycles, nph, fine_w, seed);
  return 0;
}
