// =============================================================================
// modgate_model.h : pulse edges, clamps and gate legs model
// =============================================================================

#ifndef MODGATE_MODEL_H
#define MODGATE_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace modgate_model {

constexpr int kMaxPhases  = 8;
constexpr int kCommitLead = 32;
constexpr int kFaultOff   = 6;   // FAULT_OFF_CYCLES
constexpr int kLosOff     = 4;   // LOS_OFF_CYCLES
constexpr int kGateEnOff  = 4;   // bound used for a cleared GATE_EN

enum State { kOff = 0, kAcquire = 1, kTrack = 2, kHoldover = 3, kLos = 4 };

// =============================================================================
// Stimulus timeline
// =============================================================================

struct RefPeriod {
  int64_t  z       = 0;   // int Z(k), fine steps from cycle 0
  uint32_t p_int   = 0;
  uint32_t p_frac  = 0;
  long     rec_cycle = 0;
  long     off_cycle = 0;
};

struct Config {
  bool     gate_en   = false;
  uint8_t  mode      = 0;   // bit i: 1 sawtooth
  uint32_t dt_h      = 0;
  uint32_t dt_l      = 0;
  uint32_t min_pulse = 0;
};

struct SyncState {
  int  state  = kOff;
  bool locked = false;
};

struct Fault {
  long rise = 0;
  long fall = 0;
};

struct Timeline {
  int  fine_w = 5;
  int  nph    = 4;
  long cycles = 0;
  std::vector<RefPeriod>                          ref;
  std::vector<std::array<int64_t, kMaxPhases>>    off;     // off[k][i]
  std::vector<std::array<bool, kMaxPhases>>       active;  // active[k][i]
  std::map<long, uint32_t>                        beats;   // cycle to tdata
  std::map<long, Config>                          config;  // from cycle on
  std::map<long, SyncState>                       sync;    // from cycle on
  std::vector<std::vector<Fault>>                 faults;  // per phase
  std::map<long, uint32_t>                        clear;   // cycle to phase mask

  int64_t valley(long k, int i) const { return ref[k].z + off[k][i]; }
  long    commit_cycle(long k, int i) const { return (valley(k, i) >> fine_w) - kCommitLead; }
  Config  config_at(long cycle) const;
  SyncState sync_at(long cycle) const;
  uint32_t duty_at(int phase, long commit) const;
};

// =============================================================================
// Expected legs
// =============================================================================

struct Edge {
  int64_t t;
  int     level;
};

// Fine-time window in which the legs may leave the schedule toward off
struct Loose {
  int64_t from, to;
  std::string why;
};

struct CycleRange {
  long from, to;
  std::string why;
};

struct PeriodNote {
  long    k;
  int64_t v, v_next;
  int64_t w, t;
  int     clamp;   // 0 normal, 1 zero, 2 full, 3 start only
  bool    start;
  bool    s_v;
  int64_t f_prev;
};

struct PhaseExpect {
  std::vector<Edge>       leg[2];    // 0 high side, 1 low side
  std::vector<Loose>      loose;
  std::vector<CycleRange> forced;    // ports must show the forced value
  std::vector<PeriodNote> notes;
  long                    starts = 0;
  long                    clamps[3] = {0, 0, 0};
};

// Per-phase expectation of the whole run
std::vector<PhaseExpect> expect(const Timeline &tl);

// Latch state of one phase at a cycle
bool latched(const Timeline &tl, int phase, long cycle);

}  // namespace modgate_model

#endif
