// =============================================================================
// planner_model.h : phase count, offsets and re-spread model
// =============================================================================

#ifndef PLANNER_MODEL_H
#define PLANNER_MODEL_H

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace planner_model {

constexpr int kMaxPhases = 8;

// =============================================================================
// Inputs
// =============================================================================

struct Record {
  uint32_t z_cur         = 0;
  uint32_t z_next        = 0;
  uint32_t p_int         = 0;
  int      pidx          = 0;
  bool     boundary      = false;
  bool     next_boundary = false;
  int      seq           = 0;
};

struct Command {
  bool valid     = false;
  int  n_new     = 0;
  int  apply_seq = 0;
  uint16_t packed() const {
    return static_cast<uint16_t>((valid ? 0x8000 : 0) | ((n_new & 0x3F) << 8) |
                                 (apply_seq & 0xFF));
  }
};

struct FrameReport {
  bool    acquire  = false;
  bool    seq_jump = false;
  int     win_seq  = 0;
  int     n_active = 0;
  Command cmd;
};

// =============================================================================
// Outputs
// =============================================================================

struct PhaseOut {
  bool    active = false;
  int64_t off    = 0;
  bool    tie    = false;   // target exactly halfway, either rounding allowed
  int64_t off_alt = 0;      // offset with the other rounding of a tie
};

struct RecordOut {
  PhaseOut phase[kMaxPhases];
  bool     apply  = false;  // CMD_APPLY with this record
  bool     late   = false;  // CMD_LATE with this record
  bool     respread = false;
  bool     clash    = false;  // command and count recovery due at one boundary
  int      n_old  = 0;
  int      n_new  = 0;
  long     start_period = -1;  // added phases start here
};

struct ReportOut {
  bool drop = false;
  bool armed = false;
  bool armed_late = false;
  bool recovery = false;
};

// =============================================================================
// Model
// =============================================================================

int64_t reciprocal(int n);  // round(2^30 / n)
int64_t spread_delay(int n_old, int n_new);  // D without D_rest

class Planner {
 public:
  Planner(int nph, int base) : nph_(nph), base_(base) {}

  void set_base(int base) { base_ = base; }
  void set_acquire(bool acquire);

  // OFF forgets a pending command and a late count
  void enter_off() {
    pending_ = Pending();
    recovery_valid_ = false;
  }

  // One record k: offsets and activity of period k + 1
  RecordOut on_record(const Record &rec);

  // One accepted frame, local sequence counter after any jump
  ReportOut on_report(const FrameReport &rpt, int local_seq);

  // Aligns the model with the other rounding of a tie
  void take_tie(int phase, int64_t off) { phase_[phase].off = off; }

  int  n() const { return n_; }
  bool pending() const { return pending_.valid; }
  bool recovery() const { return recovery_valid_; }
  const Command &pending_command() const { return pending_.cmd; }
  bool pending_late() const { return pending_.late; }
  int  n_at(int seq) const {
    auto it = history_.find(seq & 0xFF);
    return it == history_.end() ? -1 : it->second;
  }
  long period() const { return period_; }
  long start_period() const { return start_waiting_ ? start_period_ : -1; }
  bool slewing() const;

 private:
  struct Phase {
    bool    started = false;   // active and placed
    bool    waiting = false;   // added, waiting for its start period
    int64_t off     = 0;
  };
  struct Pending {
    bool    valid = false;
    bool    late  = false;
    Command cmd;
  };

  int  global(int i) const { return base_ + i; }
  void change_n(int n_new, long k_a, RecordOut &out);

  int  nph_;
  int  base_;
  bool acquire_ = true;
  int  n_       = 0;
  long period_  = 0;          // index of the last period computed
  bool start_waiting_ = false;
  long start_period_  = 0;
  int  waiting_low_   = 0;          // lowest global index still waiting
  int  plan_base_     = 0;          // BASE of the last plan
  bool base_hold_     = false;      // starts held after a BASE write
  Pending pending_;
  bool    recovery_valid_ = false;  // active-count change due at the next boundary
  int     recovery_n_     = 0;
  Phase   phase_[kMaxPhases];
  std::map<int, int> history_;  // sequence to N in force at that boundary, last four
  std::deque<int> order_;
};

}  // namespace planner_model

#endif
