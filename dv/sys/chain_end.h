// =============================================================================
// chain_end.h : one module fed as the fourth of four hops
// =============================================================================
#pragma once

#include <functional>
#include <memory>
#include <string>

#include "testbench.h"

namespace vp {

// =============================================================================
// Requirement figures at the end of a four-hop chain
// =============================================================================

constexpr double kEndOffsetPpm = 100;
constexpr double kEndJitterPs = 400;    // four hops of 200 ps RMS each
constexpr double kEndLockTarget = 200;  // periods from the CTRL write, M up to 16
constexpr double kEndLockWait = 600;    // periods waited before giving up
constexpr double kEndTrackPeriods = 4000;
constexpr double kEndRmsTarget = 250;
constexpr double kEndPeakTarget = 1000;
constexpr double kEndSlicePeriods = 500;

struct EndSetup {
  const char* prefix = "chain_end";  // figure names
  double period_cycles = 240;        // master carrier period in master cycles
  unsigned m = 16;
  double latency_low = 0;            // module cycles from the master's zero to the leading edge
  double latency_high = 0;
  double latency_seed1 = -1;         // fixed latency at seed 1, or -1 for a draw
};

// The master runs at 0 ppm and the module's crystal at +100 or -100 ppm. Each
// SYNC frame leaves the master's carrier zero a latency late, with 400 ps RMS
// of jitter on every edge, and its correction carries that latency in master
// time with CORR_VALID set. One whole local frame runs at the new P_NOM
// before CTRL.EN, as section 5.2 asks of software.
class ChainEnd {
 public:
  ChainEnd(Env& env, const EndSetup& setup);

  // Period and frame registers, the extra writes, one local frame, then CTRL = 3
  void start(const std::function<void(Dut&)>& extra = nullptr);

  // Poll STATUS until TRACK; returns periods from the CTRL write, or -1
  double poll_lock();

  // Lock figures and the lock target; false when no lock was found
  bool lock_found(double periods);

  // Carrier zero, STATUS and events over the tracked span from lock
  void track();

  std::string figure_name(const char* what) const { return std::string(setup.prefix) + "_" + what; }
  void figure(const char* what, double value, const char* unit) const {
    report.figure(figure_name(what).c_str(), value, unit);
  }

  Env& env;
  EndSetup setup;
  double ppm = 0;
  double latency = 0;
  std::unique_ptr<Bench> bench;
  int64_t ctrl_fs = 0;
  int64_t lock_fs = 0;
  double period = 0;  // master period, fs
};

}  // namespace vp
