// =============================================================================
// modgate_model.cpp : pulse edges, clamps and gate legs model
// =============================================================================

#include "modgate_model.h"

#include <algorithm>

namespace modgate_model {

// =============================================================================
// Timeline look-ups
// =============================================================================

Config Timeline::config_at(long cycle) const {
  auto it = config.upper_bound(cycle);
  if (it == config.begin()) return Config();
  return std::prev(it)->second;
}

SyncState Timeline::sync_at(long cycle) const {
  auto it = sync.upper_bound(cycle);
  if (it == sync.begin()) return SyncState();
  return std::prev(it)->second;
}

// Last beat for the phase accepted before the commit edge
uint32_t Timeline::duty_at(int phase, long commit) const {
  auto it = beats.lower_bound(commit);
  while (it != beats.begin()) {
    --it;
    if (static_cast<int>((it->second >> 16) & 0xFF) == phase) return it->second & 0xFFFF;
  }
  return 0;
}

// Cycle from which a fault's latch reads clear, or -1 while it stays set
static long clear_cycle(const Timeline &tl, int phase, const Fault &f) {
  for (auto it = tl.clear.lower_bound(f.fall + 2); it != tl.clear.end(); ++it)
    if ((it->second >> phase) & 1) return it->first + 1;
  return -1;
}

bool latched(const Timeline &tl, int phase, long cycle) {
  for (const Fault &f : tl.faults[phase]) {
    if (cycle < f.rise) continue;
    long clear = clear_cycle(tl, phase, f);
    if (clear < 0 || cycle < clear) return true;
  }
  return false;
}

// =============================================================================
// Forced intervals
// =============================================================================

struct Force {
  long start;
  long end;
  int  bound;
  std::string why;
};

static bool forced_at(const Timeline &tl, int phase, long cycle, int &bound, std::string &why) {
  Config c = tl.config_at(cycle);
  SyncState s = tl.sync_at(cycle);
  bound = 0;
  why.clear();
  bool on = false;
  if (latched(tl, phase, cycle)) {
    on = true;
    bound = std::max(bound, kFaultOff);
    why += "fault ";
  }
  if (!c.gate_en) {
    on = true;
    bound = std::max(bound, kGateEnOff);
    why += "gate_en ";
  }
  if (!s.locked || s.state == kLos || s.state == kOff) {
    on = true;
    bound = std::max(bound, kLosOff);
    why += "sync ";
  }
  return on;
}

// Change points of the force condition, scanned at every event cycle
static std::vector<Force> forces(const Timeline &tl, int phase) {
  std::vector<long> points = {0};
  for (auto &c : tl.config) points.push_back(c.first);
  for (auto &s : tl.sync) points.push_back(s.first);
  for (auto &f : tl.faults[phase]) {
    points.push_back(f.rise);
    long clear = clear_cycle(tl, phase, f);
    if (clear >= 0) points.push_back(clear);
  }
  std::sort(points.begin(), points.end());
  points.erase(std::unique(points.begin(), points.end()), points.end());

  std::vector<Force> out;
  bool open = false;
  for (long p : points) {
    int bound;
    std::string why;
    bool on = forced_at(tl, phase, p, bound, why);
    if (on && !open) {
      out.push_back({p, tl.cycles, p == 0 ? 0 : bound, why});
      open = true;
    } else if (on && open) {
      // A new cause inside an open interval keeps it open
    } else if (!on && open) {
      out.back().end = p;
      open = false;
    }
  }
  return out;
}

// =============================================================================
// Edges of every period
// =============================================================================

static void add(std::vector<Edge> &leg, int64_t t, int level) { leg.push_back({t, level}); }

// Net transitions of a leg: same-time edges keep the last, no-ops dropped
static std::vector<Edge> settle(std::vector<Edge> raw) {
  std::stable_sort(raw.begin(), raw.end(),
                   [](const Edge &a, const Edge &b) { return a.t < b.t; });
  std::vector<Edge> out;
  int level = 0;
  for (size_t j = 0; j < raw.size(); ++j) {
    if (j + 1 < raw.size() && raw[j + 1].t == raw[j].t) continue;
    if (raw[j].level != level) {
      out.push_back(raw[j]);
      level = raw[j].level;
    }
  }
  return out;
}

std::vector<PhaseExpect> expect(const Timeline &tl) {
  const int64_t coarse = static_cast<int64_t>(1) << tl.fine_w;
  std::vector<PhaseExpect> result(tl.nph);

  for (int i = 0; i < tl.nph; ++i) {
    PhaseExpect &pe = result[i];
    std::vector<Force> fs = forces(tl, i);
    std::vector<Edge> raw[2];
    // Fine time from which edges are void, and the commit cycle that decided it
    std::vector<std::pair<int64_t, long>> blackouts;
    std::vector<std::pair<long, int64_t>> starts;  // commit cycle, valley

    for (const Force &f : fs) {
      int64_t from = static_cast<int64_t>(f.start) * coarse;
      pe.loose.push_back({from, static_cast<int64_t>(f.start + f.bound + 1) * coarse,
                          "forced off (" + f.why + ")"});
      if (f.end > f.start + f.bound)
        pe.forced.push_back({f.start + f.bound, f.end - 1, "forced off (" + f.why + ")"});
      blackouts.push_back({from, f.start});
    }

    bool running = false;
    bool s_v = false;
    int64_t f_prev = 0;
    long last_commit = -1;
    const long last_k = static_cast<long>(tl.ref.size()) - 2;

    for (long k = 1; k < last_k; ++k) {
      int64_t v = tl.valley(k, i);
      int64_t v_next = tl.valley(k + 1, i);
      long m = tl.commit_cycle(k, i);

      bool force_since = false;
      for (const Force &f : fs)
        if (f.start > last_commit && f.start <= m) force_since = true;
      int bound;
      std::string why;
      bool cond = tl.active[k][i] && !forced_at(tl, i, m, bound, why);
      last_commit = m;

      if (force_since) running = false;
      if (running && !cond) {
        // Stop at this valley: both legs off from it
        int64_t from = (v >> tl.fine_w) * coarse;
        pe.loose.push_back({from, v, "stop at valley"});
        blackouts.push_back({from, m});
        running = false;
      }
      if (!cond) continue;

      Config c = tl.config_at(m);
      const int64_t dt_h = std::max<int64_t>(c.dt_h, coarse);
      const int64_t dt_l = std::max<int64_t>(c.dt_l, coarse);
      const int64_t minp = std::max<int64_t>(c.min_pulse, 2 * coarse);
      const bool saw = (c.mode >> i) & 1;
      const int64_t t = tl.ref[k].p_int;
      const int64_t t_i = v_next - v;
      const int64_t d = tl.duty_at(i, m);
      const int64_t w = (d * t + 32768) >> 16;

      const int64_t rise = saw ? v : v + ((t_i - w) >> 1);
      const int64_t fall = rise + w;

      PeriodNote note{k, v, v_next, w, t, 0, false, s_v, f_prev};
      if (!running) {
        running = true;
        s_v = false;
        // Section 10.3: the low side turns on at V only at 0 % or when the rise leaves it
        // MINP, otherwise L = V - MINP and the low side waits for the first fall
        if (w < dt_h + minp || rise >= v + minp) {
          f_prev = v - dt_l;
          add(raw[1], v, 1);
        } else {
          f_prev = v - minp - dt_l;
        }
        starts.push_back({m, v});
        note.start = true;
        note.s_v = false;
        note.f_prev = f_prev;
        ++pe.starts;
      }

      if (w < dt_h + minp) {
        note.clamp = 1;
        if (s_v) {
          add(raw[0], v, 0);
          add(raw[1], v + dt_l, 1);
          f_prev = v;
        }
        s_v = false;
      } else {
        // The off-time across the valley counts in sawtooth mode too. Otherwise a switch to
        // sawtooth after a late fall cuts the low side's pulse.
        int64_t off_time = t_i - w;
        if (!s_v) off_time = std::min(off_time, rise - f_prev);
        if (off_time < dt_l + minp) {
          note.clamp = 2;
          if (!s_v) {
            int64_t r = std::max(v, f_prev + dt_l + minp);
            add(raw[1], r, 0);
            add(raw[0], r + dt_h, 1);
          }
          s_v = true;
        } else {
          if (!s_v) {
            add(raw[1], rise, 0);
            add(raw[0], rise + dt_h, 1);
          }
          add(raw[0], fall, 0);
          add(raw[1], fall + dt_l, 1);
          f_prev = fall;
          s_v = false;
        }
      }
      ++pe.clamps[note.clamp];
      pe.notes.push_back(note);
    }

    // Edges between a stop and the next start never happen
    std::vector<Edge> stops;
    for (auto &b : blackouts) stops.push_back({b.first, 0});
    for (int leg = 0; leg < 2; ++leg) {
      std::vector<Edge> kept;
      for (const Edge &e : raw[leg]) {
        bool void_edge = false;
        for (auto &b : blackouts) {
          // Void until the first start decided after the stop
          int64_t until = INT64_MAX;
          for (auto &st : starts)
            if (st.first > b.second) {
              until = st.second;
              break;
            }
          if (e.t >= b.first && e.t < until) void_edge = true;
        }
        if (!void_edge) kept.push_back(e);
      }
      // Both legs are off from each stop, inside its loose window
      for (const Edge &e : stops) kept.push_back(e);
      std::stable_sort(kept.begin(), kept.end(),
                       [](const Edge &x, const Edge &y) { return x.t < y.t; });
      pe.leg[leg] = settle(kept);
    }
  }
  return result;
}

}  // namespace modgate_model
