// =============================================================================
// block_model.h : transaction-level reference model of one module
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "frame_codec.h"
#include "pulse_model.h"
#include "servo_ref.h"

namespace vp {

// =============================================================================
// Constants of the specification
// =============================================================================

constexpr int64_t kRefLead = 48;
constexpr int64_t kCommitLead = 32;
constexpr int64_t kRxHold = 8;
constexpr int64_t kServoMax = 64;
constexpr int64_t kReportSlack = 16;
constexpr int64_t kReportSpan = 1;  // a frame decoded to its end is reported within n + 12·B ± 1

// Window decision D and the cycle whose ending edge writes the staged period word
constexpr int64_t kDecideAfterReport = 3;  // D = R + 3
constexpr int64_t kDecideAfterHold = 1;    // D = C + RX_HOLD + 1 without a leading edge
constexpr int64_t kWordAcquire = 18;       // update in ACQUIRE, the one that completes a lock, D + 18
constexpr int64_t kWordFitStep = 17;       // frequency step and acquire step, D + 17
constexpr int64_t kWordTrack = 17;
constexpr int64_t kWordHold = 4;
constexpr int64_t kActiveAfterCommit = 12;  // PHASE_STATUS.ACTIVE follows a plan from here
constexpr int64_t kRefRecord = 4;           // plan record after the reference commit point
constexpr int64_t kActiveAfterRecord = 8;   // PHASE_STATUS.ACTIVE follows a plan from here
constexpr int64_t kRecordGap = 8;           // least spacing of two records
constexpr int64_t kPhaseStepAt = 9;         // the time base takes a phase step in S = R + 9
constexpr int64_t kReStepAt = 11;
constexpr int64_t kFitStepAt = 26;          // frequency step and acquire step, S = R + 26
constexpr int64_t kStepRecord = 4;          // step records in S + 4 and S + 13
constexpr int64_t kStepRecordSecond = 9;
constexpr int64_t kCountAfterReport = 9;    // STATUS.N reads an ACQUIRE frame's count from R + 9
constexpr int64_t kCountAfterStep = 7;      // or from S + 7 when the frame takes a step
constexpr int64_t kLeadTaken = 3;           // the receiver takes a leading edge in n + 3
constexpr int64_t kArmAfterReport = 8;      // a frame's command is armed in R + 8
constexpr int64_t kArmAfterStep = 6;        // or in S + 6 when the frame takes a step
constexpr int64_t kLockShown = 23;          // TRACK and LOCKED read from D + 23 of the locking update
constexpr int64_t kFaultOff = 6;
constexpr int64_t kLosOff = 4;
constexpr unsigned kHandover = 32;          // updates after lock with the acquire gains stepped down

enum SyncState : unsigned { kOff = 0, kAcquire = 1, kTrack = 2, kHoldover = 3, kLos = 4 };

enum Event : unsigned {
  kEvLock = 0,
  kEvHoldover = 1,
  kEvLos = 2,
  kEvSeqJump = 3,
  kEvCmdApply = 4,
  kEvCmdLate = 5,
  kEvCmdDrop = 6,
  kEvAxisErr = 7,
  kEvFault = 8,
  kEvCrcErr = 9,
  kEvCodeErr = 10,
  kEvWinRej = 11,
  kEvTdcMiss = 12,
  kEvCap = 13,
  kEvCalDone = 14,
  kEvCalFail = 15,
  kEvIlock = 16,
  kEvMiss = 17,
  kEventCount = 18
};

const char* event_name(unsigned bit);
const char* state_name(unsigned state);

// Register offsets
namespace reg {
constexpr uint32_t kId = 0x000, kCtrl = 0x004, kStatus = 0x008, kCmdStatus = 0x00C;
constexpr uint32_t kPNomFrac = 0x010, kPNomInt = 0x014, kFrame = 0x018, kWin = 0x01C;
constexpr uint32_t kWinGrow = 0x020, kGuard = 0x024, kHoldover = 0x028, kLock = 0x02C;
constexpr uint32_t kKpAcq = 0x030, kKiAcq = 0x034, kKpTrk = 0x038, kKiTrk = 0x03C;
constexpr uint32_t kIMax = 0x040, kRecip = 0x044, kPhaseCfg = 0x048, kDeadtime = 0x04C;
constexpr uint32_t kMinPulse = 0x050, kCalCtrl = 0x054, kHopDefault = 0x058, kHopDelay = 0x05C;
constexpr uint32_t kPhaseErr = 0x080, kPeriodInt = 0x084, kPeriodFrac = 0x088, kInteg = 0x08C;
constexpr uint32_t kFreqEst = 0x090, kArrival = 0x094, kPhaseStatus = 0x098, kFault = 0x09C;
constexpr uint32_t kMissCnt = 0x0A0, kCrcCnt = 0x0A4, kCodeCnt = 0x0A8, kWinRejCnt = 0x0AC;
constexpr uint32_t kSeqJumpCnt = 0x0B0, kTdcMissCnt = 0x0B4;
constexpr uint32_t kCapTs = 0x0C0, kCapSeq = 0x0C4, kCapErr = 0x0C8;
constexpr uint32_t kEvent = 0x0E0, kEventEn = 0x0E4, kVersion = 0x0FC;
}  // namespace reg

// =============================================================================
// Model inputs and outputs
// =============================================================================

struct RxFrame {
  int64_t lead_cycle = 0;  // cycle of the leading edge, coarse count
  int tdc_code = 0;        // -1 when the TDC report is missing
  std::shared_ptr<const std::vector<uint8_t>> chips;
  bool complete = true;  // false while a module upstream is still sending it
  bool partial = false;
};

struct Capture {
  uint32_t ts = 0;
  unsigned seq = 0;
  bool corr_valid = false;
  int32_t e_full = 0;
  int64_t cycle = 0;
  unsigned state = 0;
};

struct WindowRecord {
  unsigned seq = 0;
  int64_t zf = 0, pred = 0, lo = 0, hi = 0, w_eff = 0;
  int64_t rx_rise = 0;
  int64_t outcome_cycle = 0;
  int outcome = -1;  // 0 update, 1 no update, 2 miss
  unsigned state_after = 0;
};

struct ValleyRecord {
  int64_t index = 0;
  int64_t z_int = 0;
  uint64_t period = 0;
  unsigned seq = 0;
  bool boundary = false;
  bool skipped = false;
  std::vector<int64_t> offset;
  uint32_t active = 0;
};

// One phase-count change as the planner applies it
struct RespreadRecord {
  int64_t k_a = 0;      // first period of the boundary
  int64_t k_first = 0;  // first period that slews
  int64_t k_start = -1; // added phases start here, -1 when none
  unsigned n_old = 0, n_new = 0;
  int64_t cycle = 0;
};

class BlockModel {
 public:
  BlockModel(unsigned nph, unsigned fine_w);
  bool trace = false;
  std::string name;

  // Inputs, stamped with the cycle in which they complete
  void reset();
  void apb_write(int64_t cycle, uint32_t addr, uint32_t data, unsigned strb);
  void axis_beat(int64_t cycle, unsigned index, unsigned duty);
  void frame(const RxFrame& rx);
  void fault_input(int64_t cycle, unsigned phase, bool level);
  void advance(int64_t cycle);

  // Predicted register value; mask marks the bits the model is sure of
  bool expected_read(uint32_t addr, uint32_t& value, uint32_t& mask) const;
  void step_read(int64_t delay, int32_t old_value, uint32_t& value, uint32_t& mask) const;
  void arrival_read(uint32_t& value, uint32_t& mask) const;

  // Observations
  unsigned state() const { return state_; }
  bool locked() const { return locked_; }
  bool stepped() const { return stepped_; }
  bool freq_settled() const { return freq_settled_; }
  unsigned n_active() const { return n_; }
  unsigned local_seq() const;  // the local sequence counter, with a phase step taken from its decision
  uint32_t events() const { return events_; }
  uint32_t event_history() const { return event_history_; }
  const std::vector<Capture>& updates() const { return updates_; }
  const std::vector<WindowRecord>& windows() const { return window_log_; }
  const std::vector<ValleyRecord>& valleys() const { return valley_log_; }
  const std::vector<RespreadRecord>& respreads() const { return respread_log_; }
  const std::vector<std::string>& notes() const { return notes_; }
  unsigned ambiguities() const { return ambiguities_; }
  int64_t lock_cycle() const { return lock_cycle_; }
  int64_t los_cycle() const { return los_cycle_; }
  int64_t period_fine_int() const { return static_cast<int64_t>(staged_ >> 24); }
  int64_t integ() const { return servo_.integ; }
  int32_t freq_est() const { return servo_.freq_est; }
  const std::vector<std::pair<int64_t, int32_t>>& y_log() const { return y_log_; }
  int32_t arrival() const { return static_cast<int32_t>(arrival_); }
  int64_t w_eff() const { return w_eff_; }
  uint64_t period_in_force() const { return period_in_force_; }
  int64_t fine_w() const { return fine_w_; }
  unsigned nph() const { return nph_; }

  // Predicted gate edges per leg (fine time) and spans not to be checked
  const std::vector<std::vector<LegEdge>>& leg_edges() const { return leg_edges_; }
  struct Span {
    int64_t from = 0, to = 0;
  };
  const std::vector<std::vector<Span>>& dont_care() const { return dont_care_; }
  const std::vector<std::vector<PeriodPlan>>& plans() const { return plans_; }
  std::vector<int64_t> phase_valleys(unsigned phase) const;

  // Window currently in progress, if any
  bool window_open() const { return window_active_; }
  const WindowRecord& current_window() const { return window_; }

  // Next boundary valley whose Z is known: seq and fine time
  bool next_boundary(int64_t after_cycle, unsigned& seq, int64_t& z_int) const;

  // Cycle of a fine time
  int64_t cycle_of(int64_t fine) const { return fine >> fine_w_; }

 private:
  struct Valley {
    int64_t zq = 0;  // fine steps with 24 fraction bits
    uint64_t period = 0;
    bool committed = false;
    bool occurred = false;
    bool skipped = false;
    bool boundary = false;
    unsigned pidx = 0;
    unsigned seq = 0;
    std::vector<int64_t> offset;
    uint32_t active = 0;
    int64_t z_int() const { return zq >> 24; }
  };

  struct Staged {
    int64_t lo = 0, hi = 0;
    uint64_t period = 0;
  };

  struct Pending {
    RxFrame rx;
    bool decoded = false;
    Decoded dec;
    uint32_t ts = 0;
    int64_t report = 0;
    bool seen_by_window = false;
  };

  template <typename T>
  struct Logged {
    std::vector<std::pair<int64_t, T>> log;
    T before(int64_t cycle) const;  // last value written before cycle
    void set(int64_t cycle, T value) { log.push_back({cycle, value}); }
  };

  struct PhaseRun {
    PhaseModulator mod;
    bool running = false;
    int64_t next_k = -1;
    int64_t last_force = 0;
    explicit PhaseRun(unsigned fine_w) : mod(fine_w) {}
  };

  // Register helpers
  uint32_t reg_mask(uint32_t addr) const;
  void write_field(int64_t cycle, uint32_t addr, uint32_t value);

  // Time base
  Valley& valley(int64_t k) { return valleys_[static_cast<size_t>(k - base_)]; }
  const Valley& valley(int64_t k) const { return valleys_[static_cast<size_t>(k - base_)]; }
  int64_t last_index() const { return base_ + static_cast<int64_t>(valleys_.size()) - 1; }
  void commit_ref(int64_t k, int64_t cycle);
  int64_t record_slot() const;
  void number_next(int64_t k);
  void occur_valley(int64_t k, int64_t cycle);
  void stage(int64_t lo, int64_t hi, uint64_t period);
  void stage_after_report(int64_t report, int64_t word_early, int64_t word_late, uint64_t period);
  void apply_step(int64_t from_k, int64_t boundary_k, int32_t e_full, unsigned seq);
  void renumber(int64_t from_k, unsigned seq_at_boundary);
  void take_time_step(int64_t cycle);

  // Window and state
  void maybe_start_window(int64_t cycle);
  void report(Pending& p, int64_t cycle);
  void take_step(Pending& p, int64_t cycle);
  enum WindowStepKind : int { kReStep = 0, kFrequencyStep = 1, kAcquireStep = 2 };
  void window_step(Pending& p, int64_t cycle, int kind, bool servo_turned, int64_t arrival_old);
  ServoResult window_error(const Pending& p) const;
  int64_t old_word_periods(int64_t report) const;
  void shift_phase(int64_t window_k, int32_t e_full);
  int64_t valley_count(int64_t report) const;
  unsigned gain_norm(const Pending& p);
  void accept(Pending& p, int64_t cycle);
  void outcome_miss(int64_t cycle, bool at_hold_end = false);
  void end_window(int64_t cycle, int outcome);
  bool window_waits() const;
  void no_update(int64_t cycle, bool at_hold_end = false);
  void enter_los(int64_t cycle, bool at_hold_end = false);
  void enter_off(int64_t cycle);
  void raise(unsigned ev, int64_t cycle);
  void count(unsigned idx);
  void servo_job(int64_t cycle_lo, int64_t cycle_hi, const Pending& p, bool track, unsigned norm_p, unsigned norm_i);

  // Planner and phases
  void arm_command(const Frame& f, int64_t from);
  unsigned seq_at(int64_t cycle) const;
  void boundary_commands(int64_t k, int64_t cycle);
  void change_n(unsigned n_new, int64_t k, int64_t cycle);
  std::vector<unsigned> changes_due(unsigned seq, int64_t record) const;
  void plan_change(unsigned n_new, int64_t k_a, int64_t k_first, int64_t cycle);
  void plan_phases(unsigned n);
  void place_phases();
  int64_t target_offset(unsigned phase, int64_t t_ref, unsigned n) const;
  bool locked_for_plan(int64_t record);
  void compute_offsets(int64_t k_next, int64_t record);
  void step_records(int64_t step_at);
  void take_count(unsigned n, int64_t from);
  unsigned n_at(int64_t cycle) const { return cycle >= n_from_ ? n_ : n_prev_; }
  void commit_phase(unsigned i, int64_t k, int64_t cycle);
  void force_off(unsigned i, int64_t cycle, int64_t slack);
  bool phase_wants_run(unsigned i, int64_t cycle, uint32_t active) const;
  PhaseSetting setting_at(unsigned i, int64_t cycle) const;

  unsigned nph_;
  int64_t fine_w_;
  unsigned period_w_;

  // Registers
  std::map<uint32_t, uint32_t> regs_;
  uint32_t p_nom_frac_staged_ = 0;
  Logged<unsigned> gate_en_;
  Logged<unsigned> mode_;
  Logged<int64_t> dt_h_, dt_l_, min_pulse_;
  std::vector<Logged<unsigned>> duty_;
  uint32_t events_ = 0;
  uint32_t event_history_ = 0;
  int64_t event_cycle_[kEventCount] = {};  // cycle in which each event was last set
  uint32_t counters_[6] = {0, 0, 0, 0, 0, 0};
  bool cap_valid_ = false;
  Capture cap_;
  uint32_t fault_latch_ = 0;
  uint32_t fault_in_ = 0;
  std::vector<std::pair<int64_t, uint32_t>> fault_log_;

  // Time base
  std::deque<Valley> valleys_;
  int64_t base_ = 0;
  int64_t next_commit_ = 0;
  int64_t last_commit_cycle_ = -1;
  int64_t next_occur_ = 0;
  uint64_t staged_ = 0;
  uint64_t period_in_force_ = 0;
  std::vector<Staged> pending_stage_;
  unsigned seq_now_ = 0;
  unsigned pidx_now_ = 0;
  int64_t last_boundary_k_ = 0;
  int64_t last_boundary_z_ = 0;
  int64_t now_ = -1;

  // Sync state
  unsigned state_ = kOff;
  bool locked_ = false;
  bool stepped_ = false;
  bool step_cv_ = false;
  bool freq_stepped_ = false;  // the frame at j = 3 has taken the frequency step
  unsigned fit_j_ = 0;         // fit index of the last window in ACQUIRE, 1 for the phase step
  int32_t carry_ = 0;          // added to the e_full of the next window's frame (section 6.1, step 13s)
  unsigned handover_ = 0;      // updates since lock in TRACK and HOLDOVER, kHandover once it ends
  bool a_set_ = false;         // the window at j = 2 has set A
  bool thresh_restep_ = false;    // the last accepted frame took a re-step on the threshold
  bool freq_settled_ = false;
  unsigned lock_count_ = 0;
  unsigned misses_ = 0;
  int64_t w_eff_ = 0;
  int64_t arrival_ = 0;
  int32_t phase_err_ = 0;
  int64_t report_early_ = -2;  // span of the receiver's report around the model's, for the last report
  int64_t report_late_ = kReportSlack;

  // PHASE_ERR and ARRIVAL before the last phase step from step mode, and its report span
  struct StepReads {
    int32_t phase_err = 0;
    int32_t arrival = 0;
    int64_t report_lo = -1000;
    int64_t report_hi = -1000;
    int64_t err_delay = kPhaseStepAt;  // new PHASE_ERR from R + this
    int64_t arr_delay = 11;            // new ARRIVAL from R + this
    int64_t mid_delay = 11;            // ts - Zf from R + this, before the new ARRIVAL
    int32_t arrival_mid = 0;
  };
  StepReads step_reads_;

  // Step that the time base takes in cycle S of section 7.2, after its decision
  struct TimeStep {
    bool pending = false;
    int64_t at = 0;
    bool phase = false;
    bool fit = false;        // frequency step or acquire step, abandoned by OFF before S
    bool servo_turned = false;  // an acquire update that the servo turns into a step
    int32_t value = 0;       // fine steps by which the reference carrier moves
    int64_t boundary_k = 0;  // phase step: the boundary it refers to, and its sequence
    unsigned seq = 0;
    int64_t from_k = 0;      // phase step: first valley after the report
    int64_t window_k = 0;    // steps in a window: the window's boundary
    Frame frame;             // its command is armed in S + 6
  };
  TimeStep time_step_;
  int64_t seq_unsure_from_ = 0;  // STATUS.SEQ and PERIOD_IDX not checked over this span
  int64_t seq_unsure_to_ = -1;
  ServoState servo_;
  int64_t lock_cycle_ = -1;
  int64_t los_cycle_ = -1;

  // Windows
  bool window_active_ = false;
  WindowRecord window_;
  int64_t window_k_ = -1;
  int64_t next_window_k_ = -1;
  bool window_search_ = false;  // next_window_k_ is the boundary after which the next one is looked for
  int64_t window_start_ = 0;
  std::vector<WindowRecord> window_log_;
  std::vector<Pending> pending_;

  // Planner
  unsigned n_ = 0;
  unsigned n_prev_ = 0;  // count that STATUS.N reads before n_from_
  int64_t n_from_ = 0;
  bool cmd_pending_ = false;
  unsigned cmd_n_ = 0;
  unsigned cmd_seq_ = 0;
  int64_t cmd_armed_from_ = 0;
  bool cmd_late_ = false;
  bool mismatch_pending_ = false;
  unsigned mismatch_n_ = 0;
  std::deque<std::pair<int64_t, unsigned>> n_records_;  // boundary valley and the N in force there

  // Re-spread
  struct PlanPhase {
    bool started = false;
    bool waiting = false;
    int64_t off = 0;
  };
  std::vector<PlanPhase> plan_;
  unsigned plan_n_ = 0;
  unsigned plan_base_ = 0;  // BASE that the last plan took
  bool base_hold_ = false;  // starts held after a BASE write taken by a re-spreading plan
  int64_t base_k_w_ = 0;    // period of the first plan that took the written BASE
  int64_t last_k_a_ = -1;   // first period of the last change of N

  // Plan whose phases are placed in the cycle of its record
  struct Placement {
    bool pending = false;
    int64_t k = 0;
    int64_t record = 0;
    int64_t t_ref = 0;
    bool placed = false;
    unsigned n_shown = 0;
    std::vector<unsigned> changes;  // counts of the re-spreads the plan starts, in order
  };
  Placement placement_;
  bool start_waiting_ = false;
  int64_t start_k_ = 0;
  unsigned waiting_low_ = 0;
  int64_t planned_boundary_ = -1;
  unsigned boundary_n_ = 0;     // count a placed plan took for planned_boundary_
  bool boundary_due_ = false;  // a change was due at planned_boundary_ when it was planned
  std::vector<RespreadRecord> respread_log_;
  std::deque<std::pair<int64_t, int64_t>> step_records_;  // record cycle and the period it plans
  int64_t last_record_ = -1000;
  unsigned catchup_count_ = 0;  // records of the catch-up in progress, shown ACTIVE unsure over the span
  int64_t catchup_from_ = 0;
  int64_t catchup_to_ = -1;
  int64_t step_unsure_from_ = 0;  // ACTIVE not checked over a step next to a valley or commit point
  int64_t step_unsure_to_ = -1;
  std::deque<std::pair<int64_t, uint32_t>> active_log_;  // cycle from which ACTIVE shows a plan

  // Phases
  std::vector<PhaseRun> phases_;
  std::vector<std::vector<LegEdge>> leg_edges_;
  std::vector<std::vector<Span>> dont_care_;
  std::vector<std::vector<PeriodPlan>> plans_;
  std::vector<std::vector<int64_t>> phase_valleys_;

  std::vector<Capture> updates_;
  std::vector<std::pair<int64_t, int32_t>> y_log_;  // servo start cycle and y after it
  std::vector<ValleyRecord> valley_log_;
  std::vector<std::string> notes_;
  unsigned ambiguities_ = 0;
};

}  // namespace vp
