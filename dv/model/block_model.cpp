// =============================================================================
// block_model.cpp : transaction-level reference model of one module
// =============================================================================
#include "block_model.h"

#include "../../sw/vp_regs.h"

#include <algorithm>
#include <cstdio>
#include <limits>

namespace vp {

namespace {

constexpr int64_t kNever = std::numeric_limits<int64_t>::max();

int64_t round_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  const int64_t rem = num - q * den;
  if (2 * rem >= den) ++q;
  return q;
}

int32_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

unsigned bit_length(int64_t value) {
  unsigned bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

}  // namespace

const char* event_name(unsigned bit) {
  static const char* names[] = {"LOCK",     "HOLDOVER", "LOS",      "SEQ_JUMP", "CMD_APPLY",
                                "CMD_LATE", "CMD_DROP", "AXIS_ERR", "FAULT",    "CRC_ERR",
                                "CODE_ERR", "WIN_REJ",  "TDC_MISS", "CAP",      "CAL_DONE",
                                "CAL_FAIL", "ILOCK",    "MISS"};
  return bit < 18 ? names[bit] : "?";
}

const char* state_name(unsigned state) {
  static const char* names[] = {"OFF", "ACQUIRE", "TRACK", "HOLDOVER", "LOS"};
  return state < 5 ? names[state] : "?";
}

template <typename T>
T BlockModel::Logged<T>::before(int64_t cycle) const {
  T value{};
  for (const auto& entry : log) {
    if (entry.first < cycle) value = entry.second;
  }
  return value;
}

// =============================================================================
// Construction and reset
// =============================================================================

BlockModel::BlockModel(unsigned nph, unsigned fine_w)
    : nph_(nph), fine_w_(fine_w), period_w_(13 + fine_w + 24) {
  reset();
}

void BlockModel::reset() {
  const uint32_t one = 1u << fine_w_;
  regs_.clear();
  regs_[reg::kCtrl] = 0;
  regs_[reg::kPNomFrac] = 0;
  regs_[reg::kPNomInt] = 480 * one;
  regs_[reg::kFrame] = 16;
  regs_[reg::kWin] = 16 * one;
  regs_[reg::kWinGrow] = one;
  regs_[reg::kGuard] = 96;
  regs_[reg::kHoldover] = 32;
  regs_[reg::kLock] = one | (4u << 16);
  regs_[reg::kKpAcq] = 0x20000 | (17u << 24);
  regs_[reg::kKiAcq] = 0x20000 | (19u << 24);
  regs_[reg::kKpTrk] = 0x31EB8 | (20u << 24);
  regs_[reg::kKiTrk] = 0x28F5C | (25u << 24);
  regs_[reg::kIMax] = 0x20000000;
  regs_[reg::kRecip] = 139810 | ((8u + static_cast<uint32_t>(fine_w_)) << 24);
  regs_[reg::kPhaseCfg] = 0;
  regs_[reg::kDeadtime] = (16 * one) | ((16 * one) << 16);
  regs_[reg::kMinPulse] = 4 * one;
  regs_[reg::kCalCtrl] = (3u << 1) | (8u << 4) | (2048u << 16);
  regs_[reg::kHopDefault] = 0;
  regs_[reg::kEventEn] = 0;
  p_nom_frac_staged_ = 0;

  gate_en_ = {};
  mode_ = {};
  dt_h_ = {};
  dt_l_ = {};
  min_pulse_ = {};
  gate_en_.set(-1000, 0);
  mode_.set(-1000, 0);
  dt_h_.set(-1000, 16 * one);
  dt_l_.set(-1000, 16 * one);
  min_pulse_.set(-1000, 4 * one);
  duty_.assign(nph_, Logged<unsigned>{});
  for (auto& d : duty_) d.set(-1000, 0);

  events_ = 0;
  event_history_ = 0;
  for (auto& c : event_cycle_) c = -1000;
  for (auto& c : counters_) c = 0;
  cap_valid_ = false;
  cap_ = {};
  fault_latch_ = 0;
  fault_in_ = 0;
  fault_log_.clear();

  // Reference carrier from Z(0) = 0 at P_NOM
  const uint64_t p_nom = uint64_t{480 * one} << 24;
  valleys_.clear();
  base_ = 0;
  Valley v0;
  v0.zq = 0;
  v0.period = p_nom;
  v0.committed = true;
  v0.boundary = true;
  v0.offset.assign(nph_, 0);
  valleys_.push_back(v0);
  Valley v1;
  v1.zq = static_cast<int64_t>(p_nom);
  v1.pidx = 1;
  v1.offset.assign(nph_, 0);
  valleys_.push_back(v1);
  next_commit_ = 1;
  last_commit_cycle_ = -1;
  n_records_.clear();
  next_occur_ = 0;
  staged_ = p_nom;
  period_in_force_ = p_nom;
  pending_stage_.clear();
  seq_now_ = 0;
  pidx_now_ = 0;
  last_boundary_k_ = 0;
  last_boundary_z_ = 0;
  now_ = -1;

  state_ = kOff;
  locked_ = false;
  stepped_ = false;
  step_cv_ = false;
  freq_stepped_ = false;
  fit_j_ = 0;
  carry_ = 0;
  handover_ = kHandover;
  a_set_ = false;
  thresh_restep_ = false;
  freq_settled_ = false;
  lock_count_ = 0;
  misses_ = 0;
  w_eff_ = 16 * one;
  arrival_ = 0;
  phase_err_ = 0;
  step_reads_ = StepReads{};
  time_step_ = TimeStep{};
  seq_unsure_from_ = 0;
  seq_unsure_to_ = -1;
  servo_ = {};
  servo_.period = p_nom;
  y_log_.assign(1, {-1000, 0});
  lock_cycle_ = -1;
  los_cycle_ = -1;

  window_active_ = false;
  window_ = {};
  window_k_ = -1;
  next_window_k_ = -1;
  window_search_ = false;
  pending_.clear();

  n_ = 0;
  n_prev_ = 0;
  n_from_ = 0;
  cmd_pending_ = false;
  cmd_armed_from_ = 0;
  cmd_late_ = false;
  mismatch_pending_ = false;
  plan_.assign(nph_, PlanPhase());
  plan_n_ = 0;
  plan_base_ = 0;
  base_hold_ = false;
  base_k_w_ = 0;
  last_k_a_ = -1;
  placement_ = Placement{};
  start_waiting_ = false;
  start_k_ = 0;
  waiting_low_ = 0;
  planned_boundary_ = -1;
  boundary_n_ = 0;
  boundary_due_ = false;
  respread_log_.clear();
  step_records_.clear();
  last_record_ = -1000;
  catchup_count_ = 0;
  catchup_from_ = 0;
  catchup_to_ = -1;
  step_unsure_from_ = 0;
  step_unsure_to_ = -1;
  active_log_.assign(1, {-1000, 0});

  phases_.assign(nph_, PhaseRun(static_cast<unsigned>(fine_w_)));
  for (auto& p : phases_) p.next_k = 0;
  leg_edges_.assign(2 * nph_, {});
  dont_care_.assign(nph_, {});
  plans_.assign(nph_, {});
  phase_valleys_.assign(nph_, {});
}

// =============================================================================
// Registers
// =============================================================================

uint32_t BlockModel::reg_mask(uint32_t addr) const {
  switch (addr) {
    case reg::kCtrl: return 0x3;
    case reg::kPNomFrac: return 0xFFFFFF;
    case reg::kPNomInt: return (1u << (13 + fine_w_)) - 1;
    case reg::kFrame: return 0xFF;
    case reg::kWin:
    case reg::kWinGrow: return 0xFFFFF;
    case reg::kGuard: return 0xFFFF;
    case reg::kHoldover: return 0xFF;
    case reg::kLock: return 0xFFFFF;
    case reg::kKpAcq:
    case reg::kKiAcq:
    case reg::kKpTrk:
    case reg::kKiTrk:
    case reg::kRecip: return 0x3F03FFFF;
    case reg::kIMax: return 0x7FFFFFFF;
    case reg::kPhaseCfg: return 0xFF1F;
    case reg::kDeadtime: return 0xFFFFFFFF;
    case reg::kMinPulse: return 0xFFFF;
    case reg::kCalCtrl: return 0xFFFF00FE;
    case reg::kHopDefault: return 0xFFFFFF;
    case reg::kEventEn: return 0x3FFFF;
    default: return 0;
  }
}

void BlockModel::apb_write(int64_t cycle, uint32_t addr, uint32_t data, unsigned strb) {
  advance(cycle);
  addr &= 0xFFC;
  uint32_t bytes = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if (strb & (1u << b)) bytes |= 0xFFu << (8 * b);
  }

  // Side-effect registers
  // An event set again in the cycle of its W1C stays set (section 15)
  if (addr == reg::kEvent) {
    uint32_t clear = data & bytes & events_;
    for (unsigned bit = 0; bit < kEventCount; ++bit) {
      if (event_cycle_[bit] >= cycle) clear &= ~(1u << bit);
    }
    events_ &= ~clear;
    if (clear & (1u << kEvCap)) cap_valid_ = false;
    return;
  }
  // WC clears whatever the strobes hold
  if (addr >= reg::kMissCnt && addr <= reg::kTdcMissCnt) {
    counters_[(addr - reg::kMissCnt) / 4] = 0;
    return;
  }
  if (addr == reg::kFault) {
    const uint32_t clear = data & bytes & ((1u << nph_) - 1);
    // The latch clears at the end of cycle a + 1, so a commit point from a + 2 on sees it (section 11)
    fault_latch_ &= ~(clear & ~fault_in_);
    fault_log_.push_back({cycle + 1, fault_latch_});
    return;
  }

  const uint32_t mask = reg_mask(addr);
  if (!mask) return;
  const uint32_t old = regs_[addr];
  uint32_t value = (old & ~bytes) | (data & bytes);
  value &= mask;
  if (addr == reg::kCalCtrl) value &= ~1u;
  if (addr == reg::kPNomFrac) {
    p_nom_frac_staged_ = value;
    regs_[addr] = value;
    return;
  }
  regs_[addr] = value;
  write_field(cycle, addr, value);
  (void)old;
}

void BlockModel::write_field(int64_t cycle, uint32_t addr, uint32_t value) {
  switch (addr) {
    case reg::kCtrl: {
      const bool en = value & 1u;
      const bool gate_en = (value >> 1) & 1u;
      const bool old_gate = gate_en_.before(cycle + 1) != 0;
      gate_en_.set(cycle, gate_en ? 1u : 0u);
      if (!en && state_ != kOff) enter_off(cycle + 1);
      if (en && state_ == kOff) {
        state_ = kAcquire;
        stepped_ = false;
      }
      if (old_gate && !gate_en) {
        for (unsigned i = 0; i < nph_; ++i) force_off(i, cycle, 4);
      }
      break;
    }
    case reg::kPNomInt: {
      // In OFF the staged word is P_NOM, taken from the first commit point after the write
      if (state_ == kOff) stage(cycle + 1, cycle + 1, (uint64_t{value} << 24) | p_nom_frac_staged_);
      break;
    }
    case reg::kFrame: {
      // A write that reaches FRAME by the second cycle after the last commit
      // point still numbers the valley that commit point added
      const int64_t k = next_commit_ - 1;
      if (last_commit_cycle_ >= 0 && cycle <= last_commit_cycle_ + 1 && k >= base_ && k + 1 <= last_index() &&
          !valley(k + 1).occurred) {
        number_next(k);
      }
      break;
    }
    case reg::kPhaseCfg: mode_.set(cycle, (value >> 8) & 0xFF); break;
    case reg::kDeadtime:
      dt_h_.set(cycle, value & 0xFFFF);
      dt_l_.set(cycle, value >> 16);
      break;
    case reg::kMinPulse: min_pulse_.set(cycle, value & 0xFFFF); break;
    default: break;
  }
}

// Old value before R + delay for the earliest R, unsure until the latest
void BlockModel::step_read(int64_t delay, int32_t old_value, uint32_t& value, uint32_t& mask) const {
  if (now_ < step_reads_.report_lo + delay) {
    value = static_cast<uint32_t>(old_value);
  } else if (now_ < step_reads_.report_hi + delay) {
    mask = 0;
  }
}

// ARRIVAL after a step: the old A, then ts - Zf after an acquire update that
// the servo turns into a step, then the new A
void BlockModel::arrival_read(uint32_t& value, uint32_t& mask) const {
  const StepReads& s = step_reads_;
  if (now_ < s.report_lo + s.mid_delay) {
    value = static_cast<uint32_t>(s.arrival);
  } else if (now_ < s.report_hi + s.mid_delay) {
    mask = 0;
  } else if (now_ < s.report_lo + s.arr_delay) {
    value = static_cast<uint32_t>(s.arrival_mid);
  } else if (now_ < s.report_hi + s.arr_delay) {
    mask = 0;
  }
}

bool BlockModel::expected_read(uint32_t addr, uint32_t& value, uint32_t& mask) const {
  addr &= 0xFFC;
  mask = 0xFFFFFFFF;
  value = 0;
  auto it = regs_.find(addr);
  if (addr == reg::kId) {
    value = (0x5650u << 16) | (nph_ << 8) | static_cast<uint32_t>(fine_w_);
    return true;
  }
  if (addr == reg::kVersion) {
    value = VP_VERSION_VALUE;
    return true;
  }
  if (it != regs_.end() && addr != reg::kPNomFrac) {
    value = it->second;
    if (addr == reg::kCalCtrl) value &= ~1u;
    return true;
  }
  switch (addr) {
    case reg::kPNomFrac:
      value = regs_.at(reg::kPNomFrac);
      mask = 0;
      return true;
    case reg::kStatus: {
      value = state_ | (locked_ ? 8u : 0u) | (freq_settled_ ? 0x20u : 0u) | (n_at(now_) << 8) | (seq_now_ << 16) |
              (pidx_now_ << 24);
      mask = 0x00FF3F2F;
      if (state_ == kOff) mask &= ~0x3F00u;
      if (now_ >= seq_unsure_from_ && now_ <= seq_unsure_to_) mask &= ~0xFFFF0000u;
      return true;
    }
    case reg::kCmdStatus:
      value = cmd_pending_ ? (1u | (cmd_n_ << 8) | (cmd_seq_ << 16)) : 0u;
      mask = cmd_pending_ ? 0x00FF3F01 : 0x1;
      return true;
    case reg::kHopDelay: value = regs_.at(reg::kHopDefault); mask = 0; return true;
    case reg::kPhaseErr:
      value = static_cast<uint32_t>(phase_err_);
      step_read(step_reads_.err_delay, step_reads_.phase_err, value, mask);
      return true;
    case reg::kPeriodInt:
    case reg::kPeriodFrac: {
      // The word last staged. A job whose staging cycle is not yet sure leaves
      // the bits in which the two words differ unchecked.
      uint64_t word = staged_;
      uint64_t unsure = 0;
      for (const Staged& s : pending_stage_) {
        if (s.hi <= now_) {
          word = s.period;
          unsure = 0;
        } else if (s.lo <= now_) {
          unsure |= word ^ s.period;
        }
      }
      const bool whole = addr == reg::kPeriodInt;
      value = static_cast<uint32_t>(whole ? word >> 24 : word & 0xFFFFFF);
      mask = ~static_cast<uint32_t>(whole ? unsure >> 24 : unsure & 0xFFFFFF);
      return true;
    }
    case reg::kInteg: value = static_cast<uint32_t>(servo_.integ); return true;
    case reg::kFreqEst: value = static_cast<uint32_t>(servo_.freq_est) & 0x3FFFF; return true;
    case reg::kArrival:
      value = static_cast<uint32_t>(arrival_);
      arrival_read(value, mask);
      return true;
    case reg::kPhaseStatus: {
      // ACTIVE shows the last plan from 8 cycles after its record (section 8.1). A read
      // within two cycles of that switch is left unchecked, because the read's access cycle
      // lies a cycle or two before the model's current cycle.
      uint32_t active = 0;
      uint32_t unsure = 0;
      for (const auto& entry : active_log_) {
        if (now_ >= entry.first + 2) {
          active = entry.second;
          unsure = 0;
        } else if (now_ >= entry.first - 2) {
          unsure |= active ^ entry.second;
        }
      }
      if (catchup_count_ >= 2 && now_ >= catchup_from_ && now_ <= catchup_to_) unsure = 0xFF;
      if (now_ >= step_unsure_from_ && now_ <= step_unsure_to_) unsure = 0xFF;
      value = active | (fault_in_ << 16);
      mask = 0x00FF00FF & ~unsure;
      return true;
    }
    case reg::kFault: value = fault_latch_; return true;
    case reg::kMissCnt:
    case reg::kCrcCnt:
    case reg::kCodeCnt:
    case reg::kWinRejCnt:
    case reg::kSeqJumpCnt:
    case reg::kTdcMissCnt: value = counters_[(addr - reg::kMissCnt) / 4]; return true;
    case reg::kCapTs: value = cap_.ts; mask = cap_valid_ ? 0xFFFFFFFF : 0; return true;
    case reg::kCapSeq:
      value = cap_.seq | (cap_.corr_valid ? 0x100u : 0u);
      mask = cap_valid_ ? 0xFFFFFFFF : 0;
      return true;
    case reg::kCapErr:
      value = static_cast<uint32_t>(cap_.e_full);
      mask = cap_valid_ ? 0xFFFFFFFF : 0;
      return true;
    case reg::kEvent: value = events_; return true;
    default: mask = 0; return false;
  }
}

// =============================================================================
// Stream and fault inputs
// =============================================================================

void BlockModel::axis_beat(int64_t cycle, unsigned index, unsigned duty) {
  advance(cycle);
  if (index >= nph_) {
    raise(kEvAxisErr, cycle);
    return;
  }
  duty_[index].set(cycle, duty & 0xFFFF);
}

void BlockModel::fault_input(int64_t cycle, unsigned phase, bool level) {
  advance(cycle);
  if (level) {
    fault_in_ |= 1u << phase;
    fault_latch_ |= 1u << phase;
    fault_log_.push_back({cycle, fault_latch_});
    raise(kEvFault, cycle);
    force_off(phase, cycle, kFaultOff);
  } else {
    fault_in_ &= ~(1u << phase);
  }
}

// =============================================================================
// Event loop
// =============================================================================

void BlockModel::advance(int64_t cycle) {
  while (true) {
    int64_t best = kNever;
    int kind = -1;
    unsigned which = 0;

    // Step of the time base, ahead of anything else in cycle S
    if (time_step_.pending) {
      best = time_step_.at;
      kind = 8;
    }

    // Frame reports; a frame still being sent gets its length once its type is in
    for (Pending& p : pending_) {
      if (!p.decoded && !p.rx.complete && p.rx.chips->size() >= 12) {
        const auto& c = *p.rx.chips;
        const unsigned len = frame_length((c[8] << 1) | c[10]);
        if (len) p.report = p.rx.lead_cycle + static_cast<int64_t>(len) * kBitCycles;
        p.rx.complete = true;
      }
    }
    for (size_t i = 0; i < pending_.size(); ++i) {
      if (pending_[i].report < best) {
        best = pending_[i].report;
        kind = 0;
        which = static_cast<unsigned>(i);
      }
    }

    // Window hold end
    if (window_active_ && !window_waits()) {
      const int64_t hold_end = cycle_of(window_.hi) + kRxHold;
      if (hold_end < best) {
        best = hold_end;
        kind = 1;
      }
    }

    // Window start. The next window's boundary is the first valley with period
    // index 0 after the last one, which a FRAME write in OFF can bring closer
    // or move away (section 7.1).
    if (!window_active_ && window_search_ && next_window_k_ >= 0) {
      for (int64_t k = std::max(base_, next_window_k_ + 1); k <= last_index(); ++k) {
        if (valley(k).boundary) {
          next_window_k_ = k;
          window_search_ = false;
          break;
        }
      }
    }
    if (!window_active_ && !window_search_ && next_window_k_ >= 0 && next_window_k_ <= last_index()) {
      const int64_t known =
          next_window_k_ - 1 >= base_ ? cycle_of(valley(next_window_k_ - 1).z_int()) - kRefLead : now_;
      const int64_t when = std::max(known, window_start_);
      if (when < best) {
        best = when;
        kind = 2;
      }
    }

    // Reference commit; one that ends in S - 1 or S is dropped and taken again at its moved
    // time. A commit point in the past, as in a catch-up, is taken when its record can be sent.
    if (next_commit_ <= last_index()) {
      const int64_t cc = cycle_of(valley(next_commit_).z_int()) - kRefLead;
      const bool dropped = time_step_.pending && cc >= time_step_.at - 1;
      const int64_t when = std::max(cc, record_slot() - kRefRecord);
      if (when < best && !dropped) {
        best = when;
        kind = 3;
      }
    }

    // Phase commits
    for (unsigned i = 0; i < nph_; ++i) {
      const int64_t k = phases_[i].next_k;
      if (k < base_ || k + 1 > last_index() || !valley(k).committed) continue;
      const int64_t v = valley(k).z_int() + valley(k).offset[i];
      const int64_t cc = cycle_of(v) - kCommitLead;
      if (cc < best) {
        best = cc;
        kind = 4;
        which = i;
      }
    }

    // Valley occurrence; a valley passed in a catch-up shows once its commit point is taken
    if (next_occur_ <= last_index() && valley(next_occur_).committed) {
      const int64_t oc = cycle_of(valley(next_occur_).z_int());
      if (oc < best) {
        best = oc;
        kind = 5;
      }
    }

    // Step records
    if (!step_records_.empty() && step_records_.front().first < best) {
      best = step_records_.front().first;
      kind = 6;
    }

    // Reference record
    if (placement_.pending && placement_.record < best) {
      best = placement_.record;
      kind = 7;
    }

    if (kind < 0 || best > cycle) break;
    const int64_t at = std::max(best, now_);
    now_ = at;

    switch (kind) {
      case 0: {
        Pending p = pending_[which];
        pending_.erase(pending_.begin() + which);
        report(p, at);
        break;
      }
      case 1: outcome_miss(at, true); break;
      case 2: maybe_start_window(at); break;
      case 3: commit_ref(next_commit_, at); break;
      case 4: commit_phase(which, phases_[which].next_k, best); break;
      case 5: occur_valley(next_occur_, at); break;
      case 6: {
        const int64_t k = step_records_.front().second;
        step_records_.pop_front();
        if (k >= base_ + 1 && k <= last_index()) compute_offsets(k, best);
        break;
      }
      case 7: place_phases(); break;
      case 8: take_time_step(at); break;
      default: break;
    }
  }
  now_ = std::max(now_, cycle);

  // Trim history
  while (valleys_.size() > 8 && base_ + 4 < next_occur_) {
    bool needed = false;
    for (const auto& p : phases_) {
      if (p.next_k <= base_ + 1) needed = true;
    }
    if (needed) break;
    valleys_.pop_front();
    ++base_;
  }
}

// =============================================================================
// Time base
// =============================================================================

void BlockModel::stage(int64_t lo, int64_t hi, uint64_t period) { pending_stage_.push_back({lo, hi, period}); }

// The receiver reports a frame decoded to its last bit B - 1 in cycle n + 12·B + k,
// k in -1 .. +1 (section 4.3), and the model's report is n + 12·B. A frame with a
// code violation is reported at a cycle the model places less closely. A commit
// point after the edge that ends cycle D + word takes the new word, with D = R + 3.
void BlockModel::stage_after_report(int64_t report, int64_t word_early, int64_t word_late, uint64_t period) {
  const int64_t d_early = report + report_early_ + kDecideAfterReport;
  const int64_t d_late = report + report_late_ + kDecideAfterReport;
  stage(d_early + word_early + 1, d_late + word_late + 1, period);
}

void BlockModel::commit_ref(int64_t k, int64_t cycle) {
  // Staged period word
  for (size_t i = 0; i < pending_stage_.size();) {
    const Staged& s = pending_stage_[i];
    if (s.hi <= cycle) {
      if (trace) {
        std::printf("  model %s commit cycle %lld takes word staged [%lld, %lld] int %llu frac 0x%06llx\n", name.c_str(),
                    static_cast<long long>(cycle), static_cast<long long>(s.lo), static_cast<long long>(s.hi),
                    static_cast<unsigned long long>(s.period >> 24),
                    static_cast<unsigned long long>(s.period & 0xFFFFFF));
      }
      staged_ = s.period;
      pending_stage_.erase(pending_stage_.begin() + static_cast<long>(i));
    } else if (s.lo <= cycle) {
      ++ambiguities_;
      char text[160];
      std::snprintf(text, sizeof(text), "commit at cycle %lld falls inside servo latency [%lld, %lld]",
                    static_cast<long long>(cycle), static_cast<long long>(s.lo),
                    static_cast<long long>(s.hi));
      notes_.push_back(text);
      ++i;
    } else {
      ++i;
    }
  }

  Valley& v = valley(k);
  v.period = staged_;
  v.committed = true;

  // Next valley
  Valley next;
  next.zq = v.zq + static_cast<int64_t>(staged_);
  next.offset.assign(nph_, 0);
  valleys_.push_back(next);
  number_next(k);
  last_commit_cycle_ = cycle;

  // The records of a catch-up come at least 8 cycles apart, so ACTIVE is not
  // checked while more than one of them may have slipped by a cycle
  const int64_t record = cycle + kRefRecord;
  if (cycle > cycle_of(v.z_int()) - kRefLead) {
    if (record > catchup_to_) {
      catchup_count_ = 0;
      catchup_from_ = record + kActiveAfterRecord - 2;
    }
    ++catchup_count_;
    catchup_to_ = record + kActiveAfterRecord + static_cast<int64_t>(catchup_count_) + 2;
  }

  // A commit point that ends in S - 2 sends no record of its own; its period is sent in S + 13
  if (!time_step_.pending || cycle < time_step_.at - 2) compute_offsets(k + 1, record);
  next_commit_ = k + 1;
}

// Earliest cycle of the next reference record, 8 cycles after the last one sent or due
int64_t BlockModel::record_slot() const {
  int64_t last = last_record_;
  if (!step_records_.empty()) last = std::max(last, step_records_.back().first);
  return last + kRecordGap;
}

// Period index of the valley after k, from the FRAME value in the second cycle
// after k's commit point, with no modulo (section 7.1)
void BlockModel::number_next(int64_t k) {
  const Valley& v = valley(k);
  Valley& next = valley(k + 1);
  const unsigned m = regs_.at(reg::kFrame) ? regs_.at(reg::kFrame) : 256;
  next.pidx = v.pidx + 1 >= m ? 0 : v.pidx + 1;
  next.boundary = next.pidx == 0;
  next.seq = next.boundary ? ((v.seq + 1) & 0xFF) : v.seq;
}

void BlockModel::occur_valley(int64_t k, int64_t cycle) {
  Valley& v = valley(k);
  v.occurred = true;
  if (cycle_of(v.z_int()) < cycle - 1) v.skipped = true;
  seq_now_ = v.seq;
  pidx_now_ = v.pidx;
  period_in_force_ = v.period;
  valley_log_.push_back({k, v.z_int(), v.period, v.seq, v.boundary, v.skipped, v.offset, v.active});
  if (v.boundary) {
    last_boundary_k_ = k;
    last_boundary_z_ = v.z_int();
    boundary_commands(k, cycle);
    n_records_.push_back({k, n_});
    if (n_records_.size() > 4) n_records_.pop_front();
    if (n_ != plan_n_ && locked_ && state_ != kAcquire) {
      ++ambiguities_;
      char text[160];
      std::snprintf(text, sizeof(text), "N %u at the boundary of period %lld, planner still at %u", n_,
                    static_cast<long long>(k), plan_n_);
      notes_.push_back(text);
    }
  }
  next_occur_ = k + 1;
}

// STATUS.SEQ shows a phase step's numbering from S + 3, while the counter takes
// the frame's sequence for the step boundary at the decision
unsigned BlockModel::local_seq() const {
  if (!time_step_.pending || !time_step_.phase) return seq_now_;
  unsigned seq = time_step_.seq;
  for (int64_t k = std::max(base_, time_step_.boundary_k + 1); k < next_occur_; ++k) {
    if (valley(k).boundary) seq = (seq + 1) & 0xFF;
  }
  return seq;
}

void BlockModel::renumber(int64_t from_k, unsigned seq_at_boundary) {
  unsigned seq = seq_at_boundary;
  for (int64_t k = from_k; k <= last_index(); ++k) {
    Valley& v = valley(k);
    if (v.boundary && k != from_k) seq = (seq + 1) & 0xFF;
    v.seq = seq;
  }
}

// Every valley after the report moves, also one that passed between the report
// and S, so that a boundary passed there gets its window at its moved time. The
// fraction of Z is kept.
void BlockModel::apply_step(int64_t from_k, int64_t boundary_k, int32_t e_full, unsigned seq) {
  for (int64_t k = std::max({base_, boundary_k + 1, from_k}); k <= last_index(); ++k) {
    valley(k).zq += int64_t{e_full} * (int64_t{1} << 24);
  }

  // A second phase step before the next boundary refers to the moved one
  last_boundary_z_ += e_full;

  // Sequence from the step boundary on, advanced at every valley of period
  // index 0, which after a FRAME write in OFF need not be M valleys apart
  const int64_t m = regs_.at(reg::kFrame) ? regs_.at(reg::kFrame) : 256;
  const int64_t first = std::max(boundary_k, base_);
  unsigned s = (seq + static_cast<unsigned>((first - boundary_k) / m)) & 0xFF;
  for (int64_t k = first; k <= last_index(); ++k) {
    if (k > first && valley(k).boundary) s = (s + 1) & 0xFF;
    valley(k).seq = s;
  }
  seq_now_ = next_occur_ - 1 >= std::max(boundary_k, base_) ? valley(next_occur_ - 1).seq : seq;
}

// The time base takes a step in cycle S. Valleys before S have passed at their
// old times, and the commit points that end in S - 1 or S have been held back,
// so they are taken at their moved times (section 7.2).
void BlockModel::take_time_step(int64_t cycle) {
  const TimeStep st = time_step_;
  time_step_.pending = false;

  // The specification does not say whether a valley in S or just after it
  // passes at its old time, and S follows the report's span of a cycle either
  // way. Such a valley, or a commit point next to S - 2, changes only which
  // records the step sends and when the valley shows, so STATUS.SEQ,
  // PERIOD_IDX and ACTIVE are not checked until the commit point after it.
  int64_t near_k = -1;
  for (int64_t k = next_occur_; k <= last_index() && near_k < 0; ++k) {
    const int64_t old_cycle = cycle_of(valley(k).z_int());
    const int64_t old_commit = old_cycle - kRefLead;
    if ((old_cycle >= cycle - 1 && old_cycle <= cycle + 3) || (old_commit >= cycle - 3 && old_commit <= cycle - 1)) {
      near_k = k;
    }
  }
  if (st.phase) {
    apply_step(st.from_k, st.boundary_k, st.value, st.seq);
  } else {
    shift_phase(st.window_k, st.value);
  }
  if (state_ != kOff && !st.servo_turned) arm_command(st.frame, cycle + kArmAfterStep);
  step_records(cycle);

  // STATUS.SEQ reads the new numbering from S + 3, and a catch-up shows its
  // periods as their records come, at least 8 cycles apart
  int64_t behind = 0;
  for (int64_t k = next_occur_; k <= last_index(); ++k) {
    if (cycle_of(valley(k).z_int()) - kRefLead < cycle) ++behind;
  }
  seq_unsure_from_ = cycle - 2;
  seq_unsure_to_ = behind ? cycle + kStepRecord + kStepRecordSecond + (behind + 1) * (kRecordGap + 1) + 8 : cycle + 5;
  if (near_k >= 0) {
    const int64_t after = near_k + 1 <= last_index() ? cycle_of(valley(near_k + 1).z_int())
                                                     : cycle_of(valley(near_k).z_int() + period_fine_int());
    const int64_t to = std::max(after - kRefLead, cycle) + kRefRecord + kActiveAfterRecord + 2;
    seq_unsure_to_ = std::max(seq_unsure_to_, to);
    step_unsure_from_ = cycle - 2;
    step_unsure_to_ = to;
    if (trace) {
      std::printf("  model %s step next to the valley of period %lld, not checked to cycle %lld\n", name.c_str(),
                  static_cast<long long>(near_k), static_cast<long long>(to));
    }
  }
  if (trace) {
    std::printf("  model %s time base step cycle %lld by %d, %lld periods behind\n", name.c_str(),
                static_cast<long long>(cycle), st.value, static_cast<long long>(behind));
  }
}

// =============================================================================
// Frames and windows
// =============================================================================

void BlockModel::frame(const RxFrame& rx) {
  advance(rx.lead_cycle);
  Pending p;
  p.rx = rx;
  const uint32_t coarse = static_cast<uint32_t>(rx.lead_cycle) & ((1u << (32 - fine_w_)) - 1);
  p.ts = (coarse << fine_w_) | static_cast<uint32_t>(rx.tdc_code < 0 ? 0 : rx.tdc_code);

  // A frame still being sent upstream is decoded when it is reported
  unsigned bits = kSyncBits;
  if (rx.complete) {
    p.dec = decode_chips(*rx.chips, rx.tdc_code >= 0, rx.partial);
    p.decoded = true;
    bits = p.dec.nbits;
    if (p.dec.cls == kRxCodeErr || p.dec.cls == kRxTdcMiss) bits = p.dec.detect_bits;
  }
  p.report = rx.lead_cycle + static_cast<int64_t>(bits) * kBitCycles;
  if (state_ == kOff) return;
  // The hold waits only for a frame whose leading edge the receiver takes, in n + 3, while the
  // window is open (section 5.2); n + 2 or n + 4 near a sampling instant leaves the open edge unsure
  if (window_active_) {
    const int64_t taken = rx.lead_cycle + kLeadTaken;
    const int64_t hold_end = cycle_of(window_.hi) + kRxHold;
    if (taken >= window_.rx_rise && rx.lead_cycle <= hold_end) p.seen_by_window = true;
    if (window_.rx_rise > taken - 1 && window_.rx_rise <= taken + 1 && rx.lead_cycle <= hold_end) {
      ++ambiguities_;
      notes_.push_back("leading edge taken next to the cycle in which the window opens");
      if (trace) {
        std::printf("  model %s leading edge cycle %lld next to the window opening in cycle %lld\n", name.c_str(),
                    static_cast<long long>(rx.lead_cycle), static_cast<long long>(window_.rx_rise));
      }
    }
  }
  pending_.push_back(p);
}

void BlockModel::maybe_start_window(int64_t cycle) {
  const int64_t k = next_window_k_;
  const Valley& v = valley(k);
  window_ = {};
  window_.seq = v.seq;
  window_.zf = v.z_int();
  window_.pred = window_.zf + arrival_;
  window_.w_eff = w_eff_;
  window_.lo = window_.pred - w_eff_;
  window_.hi = window_.pred + w_eff_;
  const int64_t guard = regs_.at(reg::kGuard);
  window_.rx_rise = std::max(cycle, cycle_of(window_.lo) - guard);
  window_k_ = k;
  window_active_ = true;
  if (trace) {
    std::printf("  model %s window start cycle %lld seq %u lo %lld hi %lld (cycles %lld..%lld)\n", name.c_str(),
                static_cast<long long>(cycle), window_.seq, static_cast<long long>(window_.lo),
                static_cast<long long>(window_.hi), static_cast<long long>(cycle_of(window_.lo)),
                static_cast<long long>(cycle_of(window_.hi)));
  }
}

void BlockModel::report(Pending& p, int64_t cycle) {
  if (!p.decoded) {
    p.dec = decode_chips(*p.rx.chips, p.rx.tdc_code >= 0, p.rx.partial);
    p.decoded = true;
  }
  const Decoded& d = p.dec;
  const bool exact = d.cls != kRxCodeErr && !p.rx.partial;
  report_early_ = exact ? -kReportSpan : -2;
  report_late_ = exact ? kReportSpan : kReportSlack;
  if (trace) {
    std::printf("  model %s report cycle %lld lead %lld class %u seq %u ts 0x%08x state %s stepped %d window %d\n",
                name.c_str(), static_cast<long long>(cycle), static_cast<long long>(p.rx.lead_cycle), d.cls, d.frame.seq, p.ts,
                state_name(state_), stepped_, window_active_);
  }
  if (state_ == kOff) return;

  // Receive errors
  if (d.cls != kRxOk) {
    if (d.cls == kRxTdcMiss) {
      raise(kEvTdcMiss, cycle);
      count(5);
    } else if (d.cls == kRxCodeErr) {
      raise(kEvCodeErr, cycle);
      count(2);
    } else {
      raise(kEvCrcErr, cycle);
      count(1);
    }
    if (window_active_ && p.seen_by_window && !window_waits() && cycle >= cycle_of(window_.hi) + kRxHold) {
      outcome_miss(cycle);
    }
    return;
  }
  if (d.frame.type != kSync) {
    // A calibration frame also holds the window until it is reported
    if (window_active_ && p.seen_by_window && !window_waits() && cycle >= cycle_of(window_.hi) + kRxHold) {
      outcome_miss(cycle);
    }
    return;
  }

  // Step in ACQUIRE before the first step and in LOS
  if ((state_ == kAcquire && !stepped_) || state_ == kLos) {
    take_step(p, cycle);
    return;
  }

  if (!window_active_) {
    notes_.push_back("CRC-valid SYNC frame reported with no window");
    return;
  }

  // A window opens when its enable rises, also in ACQUIRE, and ignores a frame reported before that
  if (cycle < window_.rx_rise) return;
  const uint32_t lo = static_cast<uint32_t>(window_.lo);
  const uint32_t hi = static_cast<uint32_t>(window_.hi);
  const bool inside = static_cast<int32_t>(p.ts - lo) >= 0 && static_cast<int32_t>(hi - p.ts) >= 0;
  if (inside) {
    accept(p, cycle);
    return;
  }
  raise(kEvWinRej, cycle);
  count(3);
  if (p.seen_by_window && !window_waits() && cycle >= cycle_of(window_.hi) + kRxHold) outcome_miss(cycle);
}

void BlockModel::take_step(Pending& p, int64_t cycle) {
  const Frame& f = p.dec.frame;

  // Most recent boundary before the report
  const int64_t b = last_boundary_k_;
  const int64_t zf = last_boundary_z_;

  const ServoResult r = phase_error(p.ts, f.corr, servo_.freq_est, static_cast<uint32_t>(zf),
                                    static_cast<unsigned>(fine_w_));

  // The time base takes the step in S = R + 9 (section 7.2)
  const int64_t step_at = p.report + kPhaseStepAt;
  time_step_ = TimeStep{};
  time_step_.pending = true;
  time_step_.at = step_at;
  time_step_.phase = true;
  time_step_.value = r.e_full;
  time_step_.boundary_k = b;
  time_step_.seq = f.seq;
  time_step_.from_k = next_occur_;
  time_step_.frame = f;

  // Reads return the new PHASE_ERR from R + 9 and the new ARRIVAL from R + 11
  step_reads_ = StepReads{};
  step_reads_.phase_err = phase_err_;
  step_reads_.arrival = static_cast<int32_t>(arrival_);
  step_reads_.report_lo = p.report - 2;
  step_reads_.report_hi = p.report + kReportSlack;
  phase_err_ = r.e_full;
  arrival_ = r.c_f;
  w_eff_ = regs_.at(reg::kWin);
  stepped_ = true;
  step_cv_ = f.corr_valid;
  freq_stepped_ = false;
  fit_j_ = 1;
  carry_ = 0;
  a_set_ = false;
  thresh_restep_ = false;
  freq_settled_ = false;
  lock_count_ = 0;
  misses_ = 0;
  if (state_ == kLos) state_ = kAcquire;
  take_count(f.n_active, step_at + kCountAfterStep);

  // Windows from the next boundary on, started after the step
  window_active_ = false;
  next_window_k_ = b;
  window_search_ = true;
  window_start_ = step_at;
  char text[160];
  std::snprintf(text, sizeof(text), "step at cycle %lld: e_full %d, seq %u, A %lld, Zf %lld, ts %u, corr %u",
                static_cast<long long>(cycle), r.e_full, f.seq, static_cast<long long>(arrival_),
                static_cast<long long>(zf), p.ts, f.corr);
  notes_.push_back(text);
}

// Steps of the servo move the phase only; the sequence stays with the window.
// A boundary after the window's own that passed before the step gets its
// window with its moved time, so those valleys move as well. The last boundary
// moves too, because a later phase step refers to its moved time (section 6.3).
void BlockModel::shift_phase(int64_t window_k, int32_t e_full) {
  for (int64_t k = std::max(base_, window_k + 1); k <= last_index(); ++k) {
    valley(k).zq += int64_t{e_full} * (int64_t{1} << 24);
  }
  last_boundary_z_ += e_full;
}

// Valley count n of section 6.2: reference valleys from the window's
// boundary, included, to a report cycle
int64_t BlockModel::valley_count(int64_t report) const {
  int64_t n = next_occur_ - window_k_;
  for (int64_t k = std::max(base_, window_k_); k < next_occur_; ++k) {
    if (cycle_of(valley(k).z_int()) > report) --n;
  }
  for (int64_t k = next_occur_; k <= last_index(); ++k) {
    if (cycle_of(valley(k).z_int()) <= report) ++n;
  }
  return std::max<int64_t>(0, n);
}

// Gain normalization L: bit length of M + n
unsigned BlockModel::gain_norm(const Pending& p) {
  const int64_t m = regs_.at(reg::kFrame) ? regs_.at(reg::kFrame) : 256;
  auto valleys_to = [&](int64_t r) { return bit_length(m + valley_count(r)); };

  // A valley inside the report span can fall either side of R
  const unsigned early = valleys_to(p.report + report_early_);
  const unsigned late = valleys_to(p.report + report_late_);
  if (early != late) {
    ++ambiguities_;
    char text[160];
    std::snprintf(text, sizeof(text), "report at cycle %lld next to a valley that sets L %u or %u",
                  static_cast<long long>(p.report), early, late);
    notes_.push_back(text);
  }
  return valleys_to(p.report);
}

// Steps 1 to 4 of the window's frame, with the carry of the step before
ServoResult BlockModel::window_error(const Pending& p) const {
  ServoResult r = phase_error(p.ts, p.dec.frame.corr, servo_.freq_est, static_cast<uint32_t>(window_.zf),
                              static_cast<unsigned>(fine_w_));
  r.e_full = wrap32(int64_t{r.e_full} + carry_);
  r.e = static_cast<int32_t>(saturate(r.e_full, 18));
  return r;
}

// Periods d on the old word from the window's boundary: n, and one more when
// the commit point of the first valley after the report, at its time before
// the step, ends at or before the cycle D + 17 that writes the word
int64_t BlockModel::old_word_periods(int64_t report) const {
  int64_t d = valley_count(report);
  for (int64_t k = std::max(base_, window_k_); k <= last_index(); ++k) {
    const int64_t valley_cycle = cycle_of(valley(k).z_int());
    if (valley_cycle <= report) continue;
    if (valley_cycle - kRefLead <= report + kDecideAfterReport + kWordFitStep) ++d;
    break;
  }
  return d;
}

// Step of a frame accepted in its window in ACQUIRE
void BlockModel::window_step(Pending& p, int64_t cycle, int kind, bool servo_turned, int64_t arrival_old) {
  const Frame& f = p.dec.frame;
  const ServoResult r = window_error(p);
  const bool fit = kind != kReStep;
  const int64_t step_at = p.report + (fit ? kFitStepAt : kReStepAt);

  // A re-step moves by e_full. A frequency or acquire step moves to the fitted
  // line and stages I, P and y (section 6.1, steps 5s to 13s).
  int32_t value = r.e_full;
  int32_t carry = 0;
  if (fit) {
    StepInputs in;
    in.corr = f.corr;
    in.e_full = r.e_full;
    in.c_f = r.c_f;
    in.frequency = kind == kFrequencyStep;
    in.j = fit_j_;
    in.m = regs_.at(reg::kFrame) ? regs_.at(reg::kFrame) : 256;
    in.p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
    in.i_max = regs_.at(reg::kIMax);
    in.recip.mant = regs_.at(reg::kRecip) & 0x3FFFF;
    in.recip.shift = (regs_.at(reg::kRecip) >> 24) & 0x3F;
    in.period_w = period_w_;
    in.fine_w = static_cast<unsigned>(fine_w_);

    // d depends on the report cycle, and a valley or commit point next to the report span leaves it open
    in.d = old_word_periods(p.report + report_early_);
    ServoState early = servo_;
    const StepResult result_early = fit_step(early, in);
    in.d = old_word_periods(p.report + report_late_);
    ServoState late = servo_;
    const StepResult result_late = fit_step(late, in);
    in.d = old_word_periods(p.report);
    const StepResult result = fit_step(servo_, in);
    if (result_early.step != result_late.step || result_early.carry != result_late.carry) {
      ++ambiguities_;
      char text[160];
      std::snprintf(text, sizeof(text), "report at cycle %lld next to a valley that sets the step %d or %d",
                    static_cast<long long>(p.report), result_early.step, result_late.step);
      notes_.push_back(text);
    }
    value = result.step;
    carry = result.carry;
    y_log_.push_back({p.report - 2, servo_.freq_est});
    stage_after_report(p.report, kWordFitStep, kWordFitStep, servo_.period);
  }

  time_step_ = TimeStep{};
  time_step_.pending = true;
  time_step_.at = step_at;
  time_step_.fit = fit;
  time_step_.servo_turned = servo_turned;
  time_step_.value = value;
  time_step_.window_k = window_k_;
  time_step_.frame = f;

  // PHASE_ERR reads e_full from S, ARRIVAL the new A from S + 2, and after an
  // acquire update that the servo turns into a step ts - Zf from D + 1. A read
  // is checked a cycle or two after its access, so two cycles either side of
  // the report span stay unchecked.
  step_reads_ = StepReads{};
  step_reads_.phase_err = phase_err_;
  step_reads_.arrival = static_cast<int32_t>(arrival_old);
  step_reads_.report_lo = p.report + report_early_ - 2;
  step_reads_.report_hi = p.report + report_late_ + 2;
  step_reads_.err_delay = step_at - p.report;
  step_reads_.arr_delay = step_at - p.report + 2;
  step_reads_.mid_delay = servo_turned ? kDecideAfterReport + 1 : step_reads_.arr_delay;
  step_reads_.arrival_mid = wrap32(static_cast<int64_t>(p.ts) - window_.zf);

  arrival_ = wrap32(static_cast<int64_t>(p.ts) - window_.zf - value);
  w_eff_ = regs_.at(reg::kWin);
  step_cv_ = f.corr_valid;
  if (kind != kAcquireStep) lock_count_ = 0;
  misses_ = 0;
  phase_err_ = r.e_full;

  // STATUS.N follows the update rule from R + 9 for a step that the servo
  // turns, and S + 7 for a step that the window decides
  if (!servo_turned) take_count(f.n_active, step_at + kCountAfterStep);
  if (kind == kFrequencyStep) {
    freq_stepped_ = true;
    freq_settled_ = true;
  }
  static const char* const names[] = {"re-step", "frequency step", "acquire step"};
  const char* why = kind != kReStep ? "" : servo_turned ? ", on the threshold" : ", on CORR_VALID";
  char text[320];
  std::snprintf(text, sizeof(text),
                "%s at cycle %lld: e_full %d, seq %u, j %u, step %d, carry %d, A %lld, Zf %lld, ts %u, corr %u, "
                "corr_valid %d, I %lld, y %d, count %u%s",
                names[kind], static_cast<long long>(cycle), r.e_full, f.seq, fit_j_, value, carry,
                static_cast<long long>(arrival_), static_cast<long long>(window_.zf), p.ts, f.corr,
                f.corr_valid ? 1 : 0, static_cast<long long>(servo_.integ), servo_.freq_est, lock_count_, why);
  notes_.push_back(text);
  end_window(cycle, f.corr_valid ? 0 : 1);
  carry_ = carry;

  // The first window kept across the step starts in S + 3 (section 6.3)
  window_start_ = step_at + 3;
}

void BlockModel::accept(Pending& p, int64_t cycle) {
  const Frame& f = p.dec.frame;
  const ServoResult r = window_error(p);

  const int64_t arrival_old = arrival_;
  arrival_ = wrap32(static_cast<int64_t>(p.ts) - window_.zf);
  w_eff_ = regs_.at(reg::kWin);

  // Sequence jump
  const bool jump = f.seq != window_.seq;
  if (jump) {
    raise(kEvSeqJump, cycle);
    count(4);
    if (cmd_pending_) {
      cmd_pending_ = false;
      raise(kEvCmdDrop, cycle);
    }
    unsigned passed = 0;
    for (int64_t k = window_k_ + 1; k < next_occur_; ++k) {
      if (k >= base_ && valley(k).boundary) ++passed;
    }
    const unsigned local = (f.seq + passed) & 0xFF;
    seq_now_ = local;
    unsigned s = local;
    for (int64_t k = next_occur_; k <= last_index(); ++k) {
      Valley& v = valley(k);
      if (v.boundary) s = (s + 1) & 0xFF;
      v.seq = s;
    }
  }

  // Phase count, against the N recorded at the window's latched boundary (section 8.2)
  if (state_ == kAcquire) {
    take_count(f.n_active, p.report + kCountAfterReport);
  } else if (locked_) {
    for (const auto& r : n_records_) {
      if (r.first == window_k_ && r.second != f.n_active) {
        mismatch_pending_ = true;
        mismatch_n_ = f.n_active;
      }
    }
  }
  if (jump) n_records_.clear();
  arm_command(f, p.report + kArmAfterReport);

  // In ACQUIRE: A at j = 2, the frequency step at j = 3, then acquire steps,
  // re-steps on a change of CORR_VALID or a large error, and the lock update
  const int32_t thresh = static_cast<int32_t>(regs_.at(reg::kLock) & 0xFFFF);
  if (state_ == kAcquire) {
    fit_j_ = std::min(fit_j_ + 1, kFitTop);

    // A frame at j = 2 or 3 with another CORR_VALID than the phase step's only
    // sets A, and the next frame takes a new phase step, with no miss counted
    if (!freq_stepped_ && f.corr_valid != step_cv_) {
      const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
      stage_after_report(p.report, kWordHold, kWordHold, held_period(servo_.integ, p_nom, period_w_));
      lock_count_ = 0;
      misses_ = 0;
      char text[200];
      std::snprintf(text, sizeof(text), "wait for a step at cycle %lld: j %u changes CORR_VALID, e_full %d, seq %u, "
                    "ts %u, corr %u, corr_valid %d", static_cast<long long>(cycle), fit_j_, r.e_full, f.seq, p.ts,
                    f.corr, f.corr_valid ? 1 : 0);
      notes_.push_back(text);
      end_window(cycle, f.corr_valid ? 0 : 1);
      stepped_ = false;
      next_window_k_ = -1;
      return;
    }

    if (!a_set_) {
      // The window at j = 2 only sets A; P holds at P_NOM + I
      a_set_ = true;
      const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
      stage_after_report(p.report, kWordHold, kWordHold, held_period(servo_.integ, p_nom, period_w_));
      lock_count_ = 0;
      misses_ = 0;
      char text[200];
      std::snprintf(text, sizeof(text), "hold at cycle %lld: j %u sets A, e_full %d, seq %u, ts %u, corr %u, "
                    "corr_valid %d", static_cast<long long>(cycle), fit_j_, r.e_full, f.seq, p.ts, f.corr,
                    f.corr_valid ? 1 : 0);
      notes_.push_back(text);
      end_window(cycle, f.corr_valid ? 0 : 1);
      return;
    }
    if (!freq_stepped_) {
      window_step(p, cycle, kFrequencyStep, false, arrival_old);
      return;
    }
    if (f.corr_valid != step_cv_) {
      thresh_restep_ = false;
      window_step(p, cycle, kReStep, false, arrival_old);
      return;
    }
    const bool over = std::llabs(int64_t{r.e_full}) >= 2 * int64_t{thresh};
    if (over) {
      // An error that returns right after a re-step on the threshold is a
      // frequency error when CORR_VALID is set, and the fit starts again with
      // j = 3 at its frame. With CORR_VALID clear it may be a second hop.
      const bool frequency = thresh_restep_ && f.corr_valid;
      thresh_restep_ = !frequency;
      if (frequency) fit_j_ = kFitFirst - 1;
      window_step(p, cycle, frequency ? kFrequencyStep : kReStep, true, arrival_old);
      return;
    }
    thresh_restep_ = false;

    // Lock on a counting update at LOCK_COUNT - 1 or more with j at FIT_MIN or more
    const unsigned need = (regs_.at(reg::kLock) >> 16) & 0xF;
    const bool counting = f.corr_valid && std::abs(r.e) < thresh;
    if (counting && lock_count_ + 1 >= need && fit_j_ >= kFitMin) {
      const unsigned norm = gain_norm(p);
      servo_job(p.report - 2, p.report + kReportSlack, p, false, norm + 1, norm + 1);
      misses_ = 0;
      state_ = kTrack;
      locked_ = true;
      lock_cycle_ = cycle;
      handover_ = 0;
      raise(kEvLock, cycle);
      end_window(cycle, 0);
      return;
    }
    if (counting) {
      lock_count_ = std::min(lock_count_ + 1, 15u);
    } else if (f.corr_valid) {
      lock_count_ = 0;
    }
    window_step(p, cycle, kAcquireStep, true, arrival_old);
    return;
  }

  // Servo
  const int64_t lo = p.report - 2;
  const int64_t hi = p.report + kReportSlack;
  const unsigned norm = gain_norm(p);
  if (f.corr_valid) {
    // Hand-over: KP_ACQ by 2^c_p and KI_ACQ by 2^c_i in update h after lock
    if (handover_ < kHandover) {
      const unsigned c_p = 1 + handover_ / 16;
      const unsigned c_i = 1 + bit_length(handover_ / 4);
      servo_job(lo, hi, p, false, norm + c_p, norm + c_i);
      ++handover_;
    } else {
      servo_job(lo, hi, p, true, norm, norm);
    }
    state_ = kTrack;
    misses_ = 0;
    end_window(cycle, 0);
    return;
  }
  end_window(cycle, 1);
  no_update(cycle);
}

void BlockModel::servo_job(int64_t cycle_lo, int64_t cycle_hi, const Pending& p, bool track, unsigned norm_p,
                           unsigned norm_i) {
  const Frame& f = p.dec.frame;
  const ServoResult r = window_error(p);
  auto gain = [&](uint32_t addr, unsigned norm) {
    Gain g;
    g.mant = regs_.at(addr) & 0x3FFFF;
    g.shift = std::min<unsigned>(((regs_.at(addr) >> 24) & 0x3F) + norm, 63);
    return g;
  };
  const Gain kp = gain(track ? reg::kKpTrk : reg::kKpAcq, norm_p);
  const Gain ki = gain(track ? reg::kKiTrk : reg::kKiAcq, norm_i);
  const Gain recip = gain(reg::kRecip, 0);
  const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
  servo_update(servo_, r.e, kp, ki, p_nom, regs_.at(reg::kIMax), recip, period_w_);
  y_log_.push_back({cycle_lo, servo_.freq_est});
  char text[240];
  std::snprintf(text, sizeof(text),
                "update at cycle %lld: %s, h %u, j %u, e_full %d, seq %u, ts %u, corr %u, corr_valid %d, I %lld, "
                "y %d", static_cast<long long>(cycle_lo), state_ == kAcquire ? "lock" : track ? "track" : "hand-over",
                state_ == kAcquire ? 0u : handover_, fit_j_, r.e_full, f.seq, p.ts, f.corr, f.corr_valid ? 1 : 0,
                static_cast<long long>(servo_.integ), servo_.freq_est);
  notes_.push_back(text);

  const int64_t word = state_ == kAcquire ? kWordAcquire : kWordTrack;
  stage_after_report(p.report, word, word, servo_.period);
  phase_err_ = r.e_full;

  Capture c;
  c.ts = p.ts;
  c.seq = f.seq;
  c.corr_valid = f.corr_valid;
  c.e_full = r.e_full;
  c.cycle = cycle_lo;
  c.state = state_;
  updates_.push_back(c);
  if (!cap_valid_) {
    cap_valid_ = true;
    cap_ = c;
    raise(kEvCap, cycle_lo);
  }
}

// A hold decided at the end of a window's hold, with no leading edge, has an
// exact decision cycle. Every other hold is decided from a report.
void BlockModel::no_update(int64_t cycle, bool at_hold_end) {
  const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
  const uint64_t held = held_period(servo_.integ, p_nom, period_w_);
  if (at_hold_end) {
    const int64_t word = cycle + kDecideAfterHold + kWordHold + 1;
    stage(word, word, held);
  } else {
    stage_after_report(cycle, kWordHold, kWordHold, held);
  }
  // The count includes the outcome that leaves TRACK, so a limit of 1 goes to LOS without HOLDOVER
  ++misses_;
  if (misses_ >= std::max<uint32_t>(1, regs_.at(reg::kHoldover))) {
    enter_los(cycle, at_hold_end);
    return;
  }
  if (state_ == kTrack) {
    state_ = kHoldover;
    raise(kEvHoldover, cycle);
  }
}

void BlockModel::outcome_miss(int64_t cycle, bool at_hold_end) {
  // Without a leading edge the miss is decided in the cycle after the hold ends
  raise(kEvMiss, at_hold_end ? cycle + kDecideAfterHold : cycle);
  count(0);
  w_eff_ = std::min<int64_t>(w_eff_ + regs_.at(reg::kWinGrow), (1 << 20) - 1);
  end_window(cycle, 2);
  if (state_ == kAcquire) {
    // A miss in ACQUIRE also drops the proportional term, as in TRACK; the
    // specification names only TRACK, HOLDOVER and LOS for this
    const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
    const uint64_t held = held_period(servo_.integ, p_nom, period_w_);
    if (at_hold_end) {
      const int64_t word = cycle + kDecideAfterHold + kWordHold + 1;
      stage(word, word, held);
    } else {
      stage_after_report(cycle, kWordHold, kWordHold, held);
    }
    // A miss at j = 2 or 3 waits for a new phase step; a later one advances j
    fit_j_ = std::min(fit_j_ + 1, kFitTop);
    char text[96];
    std::snprintf(text, sizeof(text), "miss in ACQUIRE at cycle %lld: j %u", static_cast<long long>(cycle), fit_j_);
    notes_.push_back(text);
    lock_count_ = 0;
    ++misses_;
    if (stepped_ && !freq_stepped_) {
      stepped_ = false;
      next_window_k_ = -1;
    }
    if (misses_ >= std::max<uint32_t>(1, regs_.at(reg::kHoldover))) enter_los(cycle, at_hold_end);
    return;
  }
  no_update(cycle, at_hold_end);
}

bool BlockModel::window_waits() const {
  for (const Pending& p : pending_) {
    if (p.seen_by_window) return true;
  }
  return false;
}

void BlockModel::end_window(int64_t cycle, int outcome) {
  if (trace) {
    std::printf("  model %s window end cycle %lld seq %u outcome %d\n", name.c_str(), static_cast<long long>(cycle),
                window_.seq, outcome);
  }
  for (Pending& p : pending_) p.seen_by_window = false;
  carry_ = 0;
  window_.outcome = outcome;
  window_.outcome_cycle = cycle;
  window_.state_after = state_;
  window_log_.push_back(window_);
  window_active_ = false;
  next_window_k_ = window_k_;
  window_search_ = true;
  window_start_ = cycle;
}

// Gates are forced off by c + LOS_OFF_CYCLES, with c the hold end after a miss
// without a frame and R + 2 after a report, R within the report span (section 11)
void BlockModel::enter_los(int64_t cycle, bool at_hold_end) {
  state_ = kLos;
  locked_ = false;
  freq_settled_ = false;
  stepped_ = false;
  handover_ = kHandover;
  los_cycle_ = cycle;
  raise(kEvLos, cycle);
  window_active_ = false;
  next_window_k_ = -1;
  const int64_t slack = at_hold_end ? kLosOff : kReportSlack + 2 + kLosOff;
  for (unsigned i = 0; i < nph_; ++i) force_off(i, cycle, slack);
}

void BlockModel::enter_off(int64_t cycle) {
  state_ = kOff;
  locked_ = false;
  freq_settled_ = false;
  stepped_ = false;
  handover_ = kHandover;
  window_active_ = false;
  next_window_k_ = -1;
  servo_ = {};
  carry_ = 0;
  const uint64_t p_nom = (uint64_t{regs_.at(reg::kPNomInt)} << 24) | regs_.at(reg::kPNomFrac);
  servo_.period = p_nom;
  y_log_.push_back({cycle, 0});

  // A frequency or acquire step is abandoned when OFF begins before its step cycle (section 15)
  if (time_step_.pending && time_step_.fit && cycle < time_step_.at) time_step_.pending = false;

  // A pending command and a late count change are dropped without an event (section 8.2)
  cmd_pending_ = false;
  mismatch_pending_ = false;

  // The commit point that ends the cycle after the write still takes the old
  // word, and P_NOM holds from the cycle after that (section 7.1). A job staged
  // by then is kept, one that would stage later is abandoned.
  const int64_t from = cycle + 1;
  std::vector<Staged> kept;
  for (Staged s : pending_stage_) {
    if (s.lo >= from) continue;
    s.hi = std::min(s.hi, from);
    kept.push_back(s);
  }
  pending_stage_ = kept;
  stage(from, from, p_nom);
  for (unsigned i = 0; i < nph_; ++i) force_off(i, cycle, 4);
}

void BlockModel::raise(unsigned ev, int64_t cycle) {
  event_cycle_[ev] = cycle;
  events_ |= 1u << ev;
  event_history_ |= 1u << ev;
}

void BlockModel::count(unsigned idx) {
  if (counters_[idx] < 0xFFFF) ++counters_[idx];
}

bool BlockModel::next_boundary(int64_t after_cycle, unsigned& seq, int64_t& z_int) const {
  for (int64_t k = base_; k <= last_index(); ++k) {
    const Valley& v = valley(k);
    if (v.boundary && cycle_of(v.z_int()) > after_cycle) {
      seq = v.seq;
      z_int = v.z_int();
      return true;
    }
  }
  return false;
}

// =============================================================================
// Planner
// =============================================================================

// A frame's command is armed in cycle from, R + 8 or S + 6 after a step, against the
// sequence of that cycle (section 8.2)
void BlockModel::arm_command(const Frame& f, int64_t from) {
  if (!f.cmd_valid) return;
  const bool repeat = cmd_pending_ && cmd_n_ == f.cmd_n_new && cmd_seq_ == f.cmd_apply_seq;
  if (repeat && cmd_armed_from_ <= now_) return;
  cmd_pending_ = true;
  cmd_n_ = f.cmd_n_new;
  cmd_seq_ = f.cmd_apply_seq;
  cmd_armed_from_ = from;
  const unsigned ahead = (cmd_seq_ - seq_at(from)) & 0xFF;
  cmd_late_ = ahead == 0 || ahead >= 128;
}

unsigned BlockModel::seq_at(int64_t cycle) const {
  unsigned seq = seq_now_;
  for (int64_t k = next_occur_; k <= last_index(); ++k) {
    if (cycle_of(valley(k).z_int()) > cycle) break;
    seq = valley(k).seq;
  }
  return seq;
}

void BlockModel::boundary_commands(int64_t k, int64_t cycle) {
  const unsigned seq = valley(k).seq;

  // A late count change goes first; a command due at the same boundary follows and wins
  if (mismatch_pending_) {
    mismatch_pending_ = false;
    raise(kEvCmdApply, cycle);
    raise(kEvCmdLate, cycle);
    change_n(mismatch_n_, k, cycle);
  }
  if (cmd_pending_ && cmd_armed_from_ <= cycle && (cmd_late_ || seq == cmd_seq_)) {
    raise(kEvCmdApply, cycle);
    if (cmd_late_) raise(kEvCmdLate, cycle);
    cmd_pending_ = false;
    change_n(cmd_n_, k, cycle);
  }
}

void BlockModel::change_n(unsigned n_new, int64_t k, int64_t cycle) {
  if (trace) {
    std::printf("  model %s N %u to %u at boundary period %lld cycle %lld\n", name.c_str(), n_, n_new,
                static_cast<long long>(k), static_cast<long long>(cycle));
  }
  take_count(n_new, cycle);
}

// STATUS.N reads a count from cycle from on; a plan takes the value it reads at its record
void BlockModel::take_count(unsigned n, int64_t from) {
  if (now_ >= n_from_) n_prev_ = n_;
  n_ = n;
  n_from_ = from;
}

// Count changes due at the boundary with sequence seq, in the order they apply
std::vector<unsigned> BlockModel::changes_due(unsigned seq, int64_t record) const {
  std::vector<unsigned> out;
  if (mismatch_pending_) out.push_back(mismatch_n_);
  if (cmd_pending_ && cmd_armed_from_ <= record && (cmd_late_ || seq == cmd_seq_)) out.push_back(cmd_n_);
  return out;
}

// Violet-PWM Interface Specification, section 8.3
void BlockModel::plan_change(unsigned n_new, int64_t k_a, int64_t k_first, int64_t cycle) {
  const unsigned n_old = plan_n_;
  RespreadRecord rec;
  rec.k_a = k_a;
  rec.k_first = k_first;
  rec.n_old = n_old;
  rec.n_new = n_new;
  rec.cycle = cycle;
  if (n_new == n_old) return;

  auto recip = [](int64_t n) -> int64_t { return round_div(int64_t{1} << 30, n); };
  const int64_t low = std::min(n_old, n_new);
  const int64_t rest = start_waiting_ && start_k_ > k_first ? start_k_ - k_first : 0;
  const int64_t delay = ((64 * (low - 1) * std::llabs(recip(n_new) - recip(n_old))) >> 30) + 2 + rest;
  const unsigned waiting_low = start_waiting_ ? std::min(waiting_low_, n_old) : n_old;
  placement_.changes.push_back(n_new);
  start_waiting_ = waiting_low < n_new;
  waiting_low_ = waiting_low;
  start_k_ = k_first + delay;
  last_k_a_ = k_a;
  rec.k_start = start_waiting_ ? start_k_ : -1;
  plan_n_ = n_new;
  respread_log_.push_back(rec);
}

// Running phases below n keep running, phases at or past n leave, and the
// other phases below n wait for their start (sections 8.1 and 8.3)
void BlockModel::plan_phases(unsigned n) {
  const unsigned base = regs_.at(reg::kPhaseCfg) & 0x1F;
  for (unsigned i = 0; i < nph_; ++i) {
    PlanPhase& p = plan_[i];
    if (base + i >= n) {
      p.started = false;
      p.waiting = false;
    } else {
      p.waiting = !p.started;
    }
  }
}

int64_t BlockModel::target_offset(unsigned phase, int64_t t_ref, unsigned n) const {
  const unsigned g = (regs_.at(reg::kPhaseCfg) & 0x1F) + phase;
  if (n == 0 || g >= n) return 0;
  return round_div(int64_t{g} * t_ref, n);
}

// A plan re-spreads when the block reads locked outside ACQUIRE in the cycle its
// record arrives (section 8.1). LOCKED reads from D + 23 of the locking update,
// so a record inside the report span of that cycle is ambiguous.
bool BlockModel::locked_for_plan(int64_t record) {
  if (!locked_ || state_ == kAcquire || plan_n_ == 0) return false;
  const int64_t lock_reads = lock_cycle_ + kDecideAfterReport + kLockShown;
  const int64_t early = lock_reads - kReportSpan;
  const int64_t late = lock_reads + kReportSpan;
  if (record >= early && record <= late) {
    ++ambiguities_;
    char text[160];
    std::snprintf(text, sizeof(text), "plan record at cycle %lld falls inside the lock latency [%lld, %lld]",
                  static_cast<long long>(record), static_cast<long long>(early), static_cast<long long>(late));
    notes_.push_back(text);
  }
  return record >= lock_reads;
}

// Offsets of period k_next, planned from the record of the reference commit point of
// period k_next - 1 or from a step record
void BlockModel::compute_offsets(int64_t k_next, int64_t record) {
  place_phases();
  const int64_t cycle = record - kRefRecord;
  const int64_t t_ref = static_cast<int64_t>(valley(k_next - 1).period >> 24);
  Valley& v = valley(k_next);
  const bool placed = !locked_for_plan(record);
  const bool prev_boundary = k_next - 1 >= base_ && valley(k_next - 1).boundary && !valley(k_next - 1).occurred;
  const unsigned n_shown = n_at(record);
  if (record >= n_from_ - kReportSpan && record < n_from_ + kReportSpan && n_ != n_prev_) {
    ++ambiguities_;
    char text[160];
    std::snprintf(text, sizeof(text), "plan record at cycle %lld inside the report span of a count taken from %lld",
                  static_cast<long long>(record), static_cast<long long>(n_from_));
    notes_.push_back(text);
  }
  last_record_ = record;

  // The record whose period starts at a boundary takes the count that a change due at the
  // boundary applies, and so do the records after it until the boundary passes. Without
  // such a change every record takes the count that STATUS.N reads (section 8.1).
  if (placed) {
    unsigned n_plan = n_shown;
    if (prev_boundary && planned_boundary_ == k_next - 1) {
      if (boundary_due_) n_plan = boundary_n_;
    } else if (prev_boundary) {
      const std::vector<unsigned> due = changes_due(valley(k_next - 1).seq, record);
      for (unsigned n_new : due) n_plan = n_new;
      planned_boundary_ = k_next - 1;
      boundary_n_ = n_plan;
      boundary_due_ = !due.empty();
    }
    if (v.boundary && planned_boundary_ == k_next && boundary_due_) {
      // A step record that plans the boundary period again follows the record that took a change
      n_plan = boundary_n_;
    } else if (v.boundary) {
      const std::vector<unsigned> due = changes_due(v.seq, record);
      for (unsigned n_new : due) n_plan = n_new;
      planned_boundary_ = k_next;
      boundary_n_ = n_plan;
      boundary_due_ = !due.empty();
    }
    plan_n_ = n_plan;
    start_waiting_ = false;
    for (auto& p : plan_) p.waiting = false;
  } else {
    // A count taken in ACQUIRE by the frame that locks the block re-spreads from the first locked plan
    if (!(prev_boundary && planned_boundary_ == k_next - 1) && plan_n_ != n_shown) {
      plan_change(n_shown, k_next, k_next, cycle);
    }

    // Phase-count change of the boundary ahead, or of one passed since the last commit. A late
    // change and a command at one boundary are one change, to the command's N (section 8.2).
    if (v.boundary) {
      const std::vector<unsigned> due = changes_due(v.seq, record);
      if (!due.empty()) plan_change(due.back(), k_next, k_next, cycle);
      planned_boundary_ = k_next;
    } else if (prev_boundary && planned_boundary_ != k_next - 1) {
      const std::vector<unsigned> due = changes_due(valley(k_next - 1).seq, record);
      if (!due.empty()) plan_change(due.back(), k_next - 1, k_next, cycle);
      planned_boundary_ = k_next - 1;
    }
  }

  if (start_waiting_ && k_next >= start_k_) start_waiting_ = false;

  // The phases follow the BASE of the record's cycle, so a reference record is placed when it arrives
  placement_.pending = true;
  placement_.k = k_next;
  placement_.record = record;
  placement_.t_ref = t_ref;
  placement_.placed = placed;
  placement_.n_shown = n_shown;
  if (record <= now_) place_phases();
}

// Phases and offsets of a plan from the BASE that PHASE_CFG holds in the cycle of its record
void BlockModel::place_phases() {
  if (!placement_.pending) return;
  placement_.pending = false;
  const int64_t k_next = placement_.k;
  const int64_t record = placement_.record;
  const int64_t t_ref = placement_.t_ref;
  const bool placed = placement_.placed;
  Valley& v = valley(k_next);
  for (unsigned n : placement_.changes) plan_phases(n);
  placement_.changes.clear();

  // A BASE write re-spreads as a change of N does, from the plan that first takes it
  const unsigned base = regs_.at(reg::kPhaseCfg) & 0x1F;
  const bool base_change = base != plan_base_;
  plan_base_ = base;
  if (placed) {
    base_hold_ = false;
  } else if (base_change) {
    plan_phases(plan_n_);
    base_hold_ = true;
    base_k_w_ = k_next;
  }

  // Running phases slew
  bool landed = true;
  std::vector<int64_t> target(nph_);
  for (unsigned i = 0; i < nph_; ++i) {
    PlanPhase& p = plan_[i];
    target[i] = target_offset(i, t_ref, plan_n_);
    if (placed) {
      p.started = base + i < plan_n_;
      p.waiting = false;
      p.off = target[i];
    } else if (p.started) {
      const int64_t step = t_ref >> 6;
      const int64_t diff = target[i] - p.off;
      p.off = std::llabs(diff) <= step ? target[i] : p.off + (diff > 0 ? step : -step);
      if (p.off != target[i]) landed = false;
    }
  }

  // Added phases start in period k_a + D. After a BASE write no phase starts
  // before every running phase sits at its target, from period k_w + 1 on,
  // outside the k_a of a change and not before the k_a + D of one in progress.
  if (base_hold_ && k_next > base_k_w_ && landed && k_next != last_k_a_ && !start_waiting_) base_hold_ = false;
  const bool may_start = !placed && !base_hold_ && !start_waiting_;
  v.active = 0;
  for (unsigned i = 0; i < nph_; ++i) {
    PlanPhase& p = plan_[i];
    if (p.waiting && may_start) {
      p.waiting = false;
      p.started = true;
      p.off = target[i];
    }
    v.offset[i] = p.off;
    if (p.started) v.active |= 1u << i;
  }
  if (trace && v.active != active_log_.back().second) {
    std::printf("  model %s plan record %lld period %lld active 0x%02x N %u plan N %u state %s locked %d\n",
                name.c_str(), static_cast<long long>(record), static_cast<long long>(k_next), v.active,
                placement_.n_shown, plan_n_, state_name(state_), locked_);
  }
  active_log_.push_back({record + kActiveAfterRecord, v.active});
  if (active_log_.size() > 8) active_log_.pop_front();
}

// A step sends the record of the period in progress in S + 4 and, when the next
// valley's commit point has passed, that committed period again in S + 13 (section 7.2)
void BlockModel::step_records(int64_t step_at) {
  const int64_t first = std::max(step_at + kStepRecord, last_record_ + kRecordGap);
  if (trace) {
    std::printf("  model %s step records from %lld: next valley %lld at cycle %lld, committed %d\n", name.c_str(),
                static_cast<long long>(first), static_cast<long long>(next_occur_),
                static_cast<long long>(next_occur_ <= last_index() ? cycle_of(valley(next_occur_).z_int()) : -1),
                next_occur_ <= last_index() ? valley(next_occur_).committed : -1);
  }
  step_records_.push_back({first, next_occur_});
  if (next_occur_ <= last_index() && valley(next_occur_).committed) {
    step_records_.push_back({first + kStepRecordSecond, next_occur_ + 1});
  }
}

// =============================================================================
// Phases and gate edges
// =============================================================================

PhaseSetting BlockModel::setting_at(unsigned i, int64_t cycle) const {
  PhaseSetting s;
  s.duty = duty_[i].before(cycle);
  s.sawtooth = (mode_.before(cycle) >> i) & 1u;
  s.dt_h = dt_h_.before(cycle);
  s.dt_l = dt_l_.before(cycle);
  s.min_pulse = min_pulse_.before(cycle);
  return s;
}

bool BlockModel::phase_wants_run(unsigned i, int64_t cycle, uint32_t active) const {
  if (!((active >> i) & 1u)) return false;
  if (!gate_en_.before(cycle)) return false;
  if (!locked_ || cycle < lock_cycle_ + kDecideAfterReport + kLockShown) return false;
  uint32_t latch = 0;
  for (const auto& entry : fault_log_) {
    if (entry.first < cycle) latch = entry.second;
  }
  return ((latch >> i) & 1u) == 0;
}

void BlockModel::commit_phase(unsigned i, int64_t k, int64_t cycle) {
  place_phases();
  PhaseRun& run = phases_[i];
  run.next_k = k + 1;
  const Valley& v = valley(k);
  const Valley& vn = valley(k + 1);
  const int64_t t0 = v.z_int() + v.offset[i];
  const int64_t t1 = vn.z_int() + vn.offset[i];
  phase_valleys_[i].push_back(t0);
  const bool wants = phase_wants_run(i, cycle, v.active) && !v.skipped;
  const PhaseSetting s = setting_at(i, cycle);
  std::vector<LegEdge> out;

  // The carrier leaves out the next valley when this one lies at or after the next
  // reference valley (section 7.3). The model does not place the longer period that follows.
  if (wants && t0 >= vn.z_int()) {
    ++ambiguities_;
    char text[160];
    std::snprintf(text, sizeof(text), "phase %u valley at fine %lld leaves out the next one while it runs", i,
                  static_cast<long long>(t0));
    notes_.push_back(text);
  }

  // A commit point within the report span of the cycle from which LOCKED reads can start the
  // phase or not, so that start is not checked, nor a low-side turn-on that it leaves past t1
  const int64_t lock_reads = lock_cycle_ + kDecideAfterReport + kLockShown;
  if (lock_cycle_ >= 0 && cycle >= lock_reads - kReportSpan && cycle <= lock_reads + kReportSpan) {
    const int64_t spill = t1 + std::max(s.dt_l, int64_t{1} << fine_w_) + (int64_t{3} << fine_w_);
    dont_care_[i].push_back({t0 - (int64_t{1} << fine_w_), spill});
  }
  if (wants && !run.running) {
    run.mod.start(t0, t1, static_cast<int64_t>(v.period >> 24), s, out);
    run.running = true;
  } else if (!wants && run.running) {
    run.running = false;
    dont_care_[i].push_back({t0 - (int64_t{1} << fine_w_), t0 + (int64_t{3} << fine_w_)});
    for (unsigned leg = 0; leg < 2; ++leg) {
      auto& edges = leg_edges_[2 * i + leg];
      while (!edges.empty() && edges.back().t >= t0) edges.pop_back();
    }
    return;
  }
  if (!run.running) return;
  plans_[i].push_back(run.mod.period(t0, t1, static_cast<int64_t>(v.period >> 24), s, out));
  for (const LegEdge& e : out) leg_edges_[2 * i + e.leg].push_back({e.t, e.leg, e.level});
}

void BlockModel::force_off(unsigned i, int64_t cycle, int64_t slack) {
  PhaseRun& run = phases_[i];
  const int64_t from = cycle << fine_w_;
  dont_care_[i].push_back({from - (int64_t{1} << fine_w_), (cycle + slack + 2) << fine_w_});
  for (unsigned leg = 0; leg < 2; ++leg) {
    auto& edges = leg_edges_[2 * i + leg];
    while (!edges.empty() && edges.back().t >= from) edges.pop_back();
  }
  run.running = false;
}

std::vector<int64_t> BlockModel::phase_valleys(unsigned phase) const { return phase_valleys_[phase]; }

}  // namespace vp
