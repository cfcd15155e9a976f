// =============================================================================
// testbench.h : shared scenario setup and measurements for the tests
// =============================================================================
#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"

namespace vp {

struct Scenario {
  double dut_ppm = 60;
  double master_ppm = -40;
  double period_cycles = 480;  // master carrier period in master cycles
  unsigned m = 16;
  double delay_ns = 13.7;
  double jitter_ps = 200;
  unsigned n_active = 1;
  bool sawtooth0 = true;       // phase 0 in sawtooth so its low side turns off at the valley
  unsigned duty = 0x8000;
  unsigned holdover_limit = 32;
};

struct Bench {
  Env& env;
  Dut* dut = nullptr;
  Master* master = nullptr;
  MasterLink* link = nullptr;
  Scenario sc;
  uint32_t last_events = 0;
  std::function<void(FramePlan&)> next_frame;  // edits the next frame generated

  // Install the hook that applies next_frame and an optional per-frame editor
  void hook(const std::function<void(unsigned, FramePlan&)>& each = nullptr);

  // Place the leading edge of a frame at a fine time of the module, without jitter
  void place(FramePlan& p, unsigned frame, int64_t fine_t, double extra_fs = 0);

  Bench(Env& e, const Scenario& s) : env(e), sc(s) {}

  // Build one module with its link, reset, program and enable. Every module
  // must be created before the first clock edge of the run.
  void create(double t0_ns = 3.1);
  void start();
  void build(double t0_ns = 3.1) {
    create(t0_ns);
    start();
  }
  void program();
  void enable(bool gates = true);

  // Run until the module reports LOCKED; returns carrier periods from enable, or -1
  double wait_lock(double limit_periods);

  // Run frame by frame; after each window outcome the registers are compared
  // with the model at a quiet point and the events are cleared
  void run_frames(unsigned frames, bool check = true, const std::function<void(unsigned)>& each = nullptr);

  // Carrier-zero error of phase 0 on its low-side turn-off edges (fs), from a fine time on
  std::vector<std::pair<double, double>> zero_errors(int64_t from_fs, int64_t to_fs) const;

  // Compare delay-line edges with the model between two fine times
  unsigned check_pulses(int64_t from_fine, int64_t to_fine, unsigned* compared = nullptr);

  // Complementary legs and dead times on the recorded edges
  unsigned check_overlap(int64_t from_fs, int64_t to_fs, double* min_dead_h = nullptr, double* min_dead_l = nullptr);

  int64_t fine_now() const { return (dut->coarse()) << dut->fine_w; }
  double period_fs() const { return master->period_fs(); }
  uint32_t status() { return env.read(*dut, reg::kStatus); }
};

// Test registry
using TestFn = std::function<void(Env&)>;
std::map<std::string, TestFn>& tests();
struct Register {
  Register(const char* name, TestFn fn) { tests()[name] = std::move(fn); }
};

double rms(const std::vector<double>& v);
double peak(const std::vector<double>& v);

}  // namespace vp
