// =============================================================================
// testbench.h : shared scenario setup and measurements for the tests
// =============================================================================
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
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

  // Build this module below another, on its master, with one hop of hop_ns
  // each way. Like create, it must come before the first clock edge.
  void create_below(Bench& above, double hop_ns, double t0_ns = 1.3);
  void program();
  void enable(bool gates = true);

  // Run until the module reports LOCKED; returns carrier periods from enable, or -1
  double wait_lock(double limit_periods);

  // Run to a time in fs, for at most 50 carrier periods
  void run_to(double t_fs);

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

// =============================================================================
// A master and a chain of modules, module 0 nearest the master
// =============================================================================

struct ChainBench {
  Env& env;
  std::vector<std::unique_ptr<Bench>> mods;
  std::vector<double> hop_ns;  // hop i links module i to module i + 1
  explicit ChainBench(Env& e) : env(e) {}

  // Every module is created before the first clock edge
  void build(const Scenario& first, const std::vector<double>& ppm, const std::vector<double>& hops,
             const std::vector<double>& t0_ns);

  // Reset and program every module, apply the extra writes, then enable them all
  void start(const std::function<void(unsigned, Bench&)>& extra = nullptr);

  size_t size() const { return mods.size(); }
  Bench& operator[](size_t i) { return *mods[i]; }
  Dut& dut(size_t i) { return *mods[i]->dut; }
  Master& master() { return *mods[0]->master; }
};

// New line driven by a module's transmitter port and read by the test
Line& attach_tx(Env& env, TxPort*& port_slot);

// Frame sent on a line from outside any module, without jitter; returns its index
size_t inject(Line& line, const Frame& f, int64_t lead_fs, double cycle_fs);

// Raw chips sent on a line, recorded as a reserved frame with index 0x8000 and
// up; the line returns low after the last chip
size_t inject_chips(Line& line, const std::vector<uint8_t>& chips, int64_t lead_fs, double cycle_fs);

// CAL_CTRL with its fields (section 13.2)
inline uint32_t cal_ctrl(unsigned log2, unsigned retry, unsigned timeout, bool start) {
  return (timeout << 16) | (retry << 4) | (log2 << 1) | (start ? 1u : 0u);
}

// =============================================================================
// APB accesses placed in given cycles
// =============================================================================

// One access planned for an access phase in a given cycle of its module. A
// read keeps the model's prediction of the cycle in which it completed.
struct TimedAccess {
  int64_t cycle = 0;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::shared_ptr<ApbOp> op;
  bool predicted = false;
  uint32_t want = 0, mask = 0;
  bool on_time() const { return op && op->done && op->cycle == cycle; }
};

// Accesses of one module, issued from its per-cycle hooks in the order
// planned. The test keeps the APB port free around each planned cycle, and
// an access planned less than three cycles ahead goes late.
class AccessPlan {
 public:
  explicit AccessPlan(Dut& d);
  TimedAccess& at(int64_t cycle, bool write, uint32_t addr, uint32_t data = 0);
  bool done() const { return next_ == list_.size(); }

 private:
  void poll(Dut& x);
  std::deque<TimedAccess> list_;
  size_t next_ = 0;
};

// P_NOM and RECIP for a carrier of period_cycles
void program_period(Env& env, Dut& d, double period_cycles);

// Master sequence of the frame in force at a time, on a link
unsigned master_seq_at(const Master& master, const MasterLink& link, double t_fs);

// Receiver on-time of one module over an interval
struct RxShare {
  int64_t up = 0, dn = 0, all = 0;
  static RxShare of(const Dut& d) { return {d.rx_en_cycles, d.dn_rx_en_cycles, d.counted_cycles}; }
  double up_pct(const RxShare& from) const { return all > from.all ? 100.0 * (up - from.up) / (all - from.all) : 0; }
  double dn_pct(const RxShare& from) const { return all > from.all ? 100.0 * (dn - from.dn) / (all - from.all) : 0; }
};

// =============================================================================
// Hop calibration and forwarding against the specification's arithmetic
// =============================================================================

// Exchanges and forwarded frames between module up and module dn below it.
// Every value is predicted from the harness timestamps and launch edges.
struct HopCheck {
  unsigned exchanges = 0;     // good exchanges of the run
  unsigned turn_checked = 0;  // responses whose turnaround was recomputed
  unsigned turn_bad = 0;
  bool complete = false;      // 2^LOG2 good exchanges found
  int64_t hop_pred = 0;       // HOP from the exchanges, in correction units
  uint32_t hop_read = 0;      // HOP_DELAY
  bool hop_match = false;     // hop_read equals hop_pred for one y in reach
  double hop_true = 0;        // link delay in correction units
  double error_ps = 0;        // hop_read - hop_true
  double pred_error_ps = 0;   // hop_pred - hop_true
  int64_t done_fine = 0;      // requester fine time of the last response report
  unsigned fwd_checked = 0;   // forwarded SYNC frames recomputed
  unsigned fwd_bad = 0;
  unsigned fwd_old_hop = 0;   // forwarded after the run with the old hop delay
  double fwd_res_max = 0;     // longest residence, cycles
  double fwd_res_min = 0;     // shortest residence, cycles
  unsigned req_in_frame = 0;  // requests launched while a SYNC frame was in progress upstream
  unsigned no_follows = 0;    // SYNC frames forwarded during the run without CAL_FOLLOWS
  unsigned unsettled = 0;     // responses without SETTLED
  int64_t unsettled_first = -1;
  bool used_unsettled = false;  // HOP_DELAY is the result of exchanges that include unsettled ones
  double bound_ps = 0;        // bound of the specification on |HOP - true|
  double freq_term_ps = 0;    // its frequency-estimate term
};

HopCheck check_hop(Env& env, Dut& up, Dut& dn, double delay_fs, const Master& master, int64_t from_fs = 0,
                   unsigned log2 = 3, uint32_t hop_before = 0, bool verbose = true);

// y values a module may have used near a cycle, from its model's servo log
std::vector<int32_t> y_near(const Dut& d, int64_t cycle);

// Local fine steps to correction units of master time, rounded (section 12.4)
int64_t to_units(int64_t local, int32_t y, unsigned fw);

// Correction units per femtosecond of master time
inline double corr_units(const Master& master, double fs) { return fs / (master.cycle_fs() / 128.0); }

// Test registry
using TestFn = std::function<void(Env&)>;
std::map<std::string, TestFn>& tests();
struct Register {
  Register(const char* name, TestFn fn) { tests()[name] = std::move(fn); }
};

double rms(const std::vector<double>& v);
double peak(const std::vector<double>& v);

}  // namespace vp
