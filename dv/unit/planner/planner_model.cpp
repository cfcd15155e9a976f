// =============================================================================
// planner_model.cpp : phase count, offsets and re-spread model
// =============================================================================

#include "planner_model.h"

#include <algorithm>
#include <cstdlib>

namespace planner_model {

// =============================================================================
// Helpers
// =============================================================================

int64_t reciprocal(int n) {
  const int64_t one = static_cast<int64_t>(1) << 30;
  return (2 * one + n) / (2 * static_cast<int64_t>(n));
}

int64_t spread_delay(int n_old, int n_new) {
  int64_t low = std::min(n_old, n_new);
  int64_t diff = std::llabs(reciprocal(n_new) - reciprocal(n_old));
  return ((64 * (low - 1) * diff) >> 30) + 2;
}

// Nearest integer to g*t/n, halves rounded up
static int64_t target(int g, int64_t t, int n, bool &tie) {
  int64_t num = 2 * static_cast<int64_t>(g) * t;
  tie = (num % (2 * n)) == n;
  return (num + n) / (2 * static_cast<int64_t>(n));
}

// One slew step of at most `step` toward `goal`, landing on it
static int64_t slew(int64_t off, int64_t goal, int64_t step) {
  if (std::llabs(goal - off) <= step) return goal;
  return goal > off ? off + step : off - step;
}

// =============================================================================
// Model
// =============================================================================

void Planner::set_acquire(bool acquire) {
  acquire_ = acquire;
  if (acquire) {
    start_waiting_ = false;
    for (auto &p : phase_) p.waiting = false;
  }
}

bool Planner::slewing() const { return start_waiting_; }

void Planner::change_n(int n_new, long k_a, RecordOut &out) {
  int n_old = n_;
  out.respread = true;
  out.n_old = n_old;
  out.n_new = n_new;
  if (n_new == n_old) return;

  // Phases still waiting from a re-spread in progress start with the new ones
  long rest = (start_waiting_ && start_period_ > k_a) ? start_period_ - k_a : 0;
  long delay = static_cast<long>(spread_delay(n_old, n_new)) + rest;
  int waiting_low = start_waiting_ ? std::min(waiting_low_, n_old) : n_old;
  bool any_waiting = waiting_low < n_new;

  for (int i = 0; i < nph_; ++i) {
    int g = global(i);
    Phase &p = phase_[i];
    if (g >= n_new) {
      p.started = false;
      p.waiting = false;
    } else if (p.started) {
      // Also a phase that a BASE write moved to N_old or above keeps running
      p.waiting = false;
    } else if (g >= waiting_low) {
      p.started = false;
      p.waiting = true;
    }
  }
  start_waiting_ = any_waiting;
  waiting_low_ = waiting_low;
  start_period_ = k_a + delay;
  out.start_period = any_waiting ? start_period_ : -1;
  n_ = n_new;
}

RecordOut Planner::on_record(const Record &rec) {
  RecordOut out;
  ++period_;
  const long p = period_;
  const int64_t t = rec.p_int;
  const int n_plan = n_;
  const bool base_change = base_ != plan_base_;
  bool changed = false;

  // Boundary that opens period p
  if (rec.next_boundary) {
    int b = (rec.seq + 1) & 0xFF;
    bool command_due = pending_.valid && (pending_.late || pending_.cmd.apply_seq == b);
    out.clash = command_due && recovery_valid_;
    if (command_due || recovery_valid_) {
      int n_new = recovery_valid_ ? recovery_n_ : pending_.cmd.n_new;
      out.apply = true;
      out.late = recovery_valid_ || pending_.late;
      if (acquire_) {
        out.respread = true;
        out.n_old = n_;
        out.n_new = n_new;
        n_ = n_new;
      } else {
        changed = n_new != n_;
        change_n(n_new, p, out);
      }
      if (recovery_valid_) {
        recovery_valid_ = false;
      } else {
        pending_.valid = false;
      }
    }
    history_[b] = n_;
    order_.push_back(b);
    if (order_.size() > 4) {
      if (order_.front() != b) history_.erase(order_.front());
      order_.pop_front();
    }
  }

  if (start_waiting_ && p >= start_period_) start_waiting_ = false;

  // Targets of this period
  int64_t goal[kMaxPhases] = {};
  bool tie[kMaxPhases] = {};
  for (int i = 0; i < nph_; ++i) goal[i] = n_ > 0 ? target(global(i), t, n_, tie[i]) : 0;

  if (acquire_ || n_plan == 0) {
    base_hold_ = false;
    for (int i = 0; i < nph_; ++i) {
      Phase &ph = phase_[i];
      ph.started = global(i) < n_;
      ph.waiting = false;
      ph.off = goal[i];
      out.phase[i].off_alt = goal[i] - 1;
    }
  } else {
    // Phases that keep running slew, and a phase whose global index a BASE
    // write moved to N or above leaves
    bool settled = true;
    for (int i = 0; i < nph_; ++i) {
      Phase &ph = phase_[i];
      if (global(i) >= n_) {
        ph.started = false;
        ph.waiting = false;
      }
      if (!ph.started) continue;
      int64_t step = t >> 6;
      out.phase[i].off_alt = slew(ph.off, goal[i] - 1, step);
      ph.off = slew(ph.off, goal[i], step);
      if (ph.off != goal[i] && !(tie[i] && out.phase[i].off_alt == goal[i] - 1)) settled = false;
    }

    // Any other active phase starts once the wait of a re-spread has passed.
    // After a BASE write it also waits until every running phase sits at its
    // target, and never starts in the first plan with the new BASE.
    const bool held = base_change || (base_hold_ && !settled);
    bool may_start = !start_waiting_ && !changed && !base_change && (!base_hold_ || settled);
    base_hold_ = held;
    for (int i = 0; i < nph_; ++i) {
      Phase &ph = phase_[i];
      if (ph.started || global(i) >= n_ || !may_start) continue;
      ph.waiting = false;
      ph.started = true;
      ph.off = goal[i];
      out.phase[i].off_alt = goal[i] - 1;
    }
  }

  plan_base_ = base_;
  for (int i = 0; i < nph_; ++i) {
    out.phase[i].active = phase_[i].started;
    out.phase[i].off = phase_[i].off;
    out.phase[i].tie = tie[i] && phase_[i].started;
  }
  return out;
}

ReportOut Planner::on_report(const FrameReport &rpt, int local_seq) {
  ReportOut out;
  if (rpt.acquire) {
    n_ = rpt.n_active;
    start_waiting_ = false;
    for (auto &p : phase_) p.waiting = false;
  } else if (rpt.seq_jump) {
    if (pending_.valid) {
      pending_.valid = false;
      out.drop = true;
    }
  }

  if (rpt.cmd.valid) {
    bool same = pending_.valid && pending_.cmd.n_new == rpt.cmd.n_new &&
                pending_.cmd.apply_seq == rpt.cmd.apply_seq;
    if (!same) {
      int ahead = (rpt.cmd.apply_seq - local_seq) & 0xFF;
      pending_.valid = true;
      pending_.late = ahead == 0 || ahead >= 128;
      pending_.cmd = rpt.cmd;
      out.armed = true;
      out.armed_late = pending_.late;
    }
  }

  // Active count against the local count at the window's boundary
  if (!rpt.acquire) {
    int local_n = n_at(rpt.win_seq);
    bool explained = pending_.valid && pending_.cmd.n_new == rpt.n_active;
    if (local_n >= 0 && local_n != rpt.n_active && !explained) {
      recovery_valid_ = true;
      recovery_n_ = rpt.n_active;
      out.recovery = true;
    }
  }

  // The jump frame is compared with the old record; later frames of boundaries
  // before the jump are not
  if (rpt.seq_jump) {
    history_.clear();
    order_.clear();
  }
  return out;
}

}  // namespace planner_model
