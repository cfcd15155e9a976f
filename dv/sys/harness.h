// =============================================================================
// harness.h : femtosecond system harness around vp_top instances
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../model/block_model.h"
#include "../model/frame_codec.h"

class Vvp_top;
class VerilatedContext;

namespace vp {

constexpr double kNominalCycleFs = 1e15 / 480e6;
constexpr int64_t kNs = 1000000;
constexpr int64_t kUs = 1000 * kNs;

// =============================================================================
// Checks and figures
// =============================================================================

struct Report {
  unsigned errors = 0;
  unsigned shown = 0;
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void figure(const char* name, double value, const char* unit);
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
};

extern Report report;

#define CHECK(cond, ...)                 \
  do {                                   \
    if (!(cond)) report.fail(__VA_ARGS__); \
  } while (0)

// =============================================================================
// Line transitions and frames on a link
// =============================================================================

struct Transition {
  int64_t t = 0;  // fs
  bool level = false;
  int frame = -1;  // index of the frame record
  int chip = -1;   // chip of that frame which begins here
};

// Per-frame plan, filled by the master and editable by test hooks
struct FramePlan {
  bool send = true;
  Frame frame;
  double offset_fs = 0;           // leading edge moved from the carrier zero
  std::vector<unsigned> flips;    // chip indices to invert
  int truncate_chips = -1;        // chips sent, -1 for all
  bool drop_tdc = false;          // no TDC report for the leading edge
  int sampler = 0;                // -1 early, +1 late, 0 random inside the aperture
  bool jitter = true;
  std::vector<uint8_t> raw_bits;  // replaces the encoded bits when not empty
};

struct LinkFrame {
  unsigned index = 0;   // frame number on its link
  FramePlan plan;
  int64_t lead_fs = 0;  // leading edge at the receiver, jitter included
  int64_t end_fs = 0;
  std::shared_ptr<std::vector<uint8_t>> chips = std::make_shared<std::vector<uint8_t>>();
  bool complete = true;  // false while a module is still sending it
  bool seen = false;
  int64_t seen_on_fs = -1;  // front-end on time when the receiver first saw it

  // Tails taken as frames of their own, filled while the frame is still being sent
  std::vector<std::pair<size_t, std::shared_ptr<std::vector<uint8_t>>>> fragments;

  // Launch and leading-edge timestamp, each in its module's fine time
  bool launched = false;
  int64_t launch_fine = 0;
  unsigned launch_epoch = 0;
  bool stamped = false;
  int64_t ts_fine = 0;
  int64_t ts_edge = 0;  // receiver clock edge that ends the timestamped cycle
  unsigned ts_epoch = 0;
};

class Line {
 public:
  std::deque<Transition> transitions;
  std::vector<LinkFrame> frames;
  int64_t generated_until = 0;
};

// =============================================================================
// Master: carrier, SYNC frames, Manchester at its own clock
// =============================================================================

class Master {
 public:
  Master(double ppm, double period_cycles, unsigned m, int64_t t0_fs);

  double cycle_fs() const { return cycle_fs_; }
  double period_fs() const { return period_cycles_ * cycle_fs_; }
  unsigned frame_m() const { return m_; }
  double zero_fs(int64_t period) const { return t0_fs_ + period * period_fs() + phase_fs; }
  double frame_zero_fs(int64_t frame) const { return zero_fs(frame * static_cast<int64_t>(m_)); }

  double phase_fs = 0;  // phase step of the master carrier
  unsigned seq0 = 0;
  unsigned n_active = 1;

 private:
  double cycle_fs_;
  double period_cycles_;
  unsigned m_;
  int64_t t0_fs_;
};

// One link from the master to a module: delay, jitter, chip errors
class MasterLink {
 public:
  MasterLink(Master& master, double delay_fs, double jitter_fs, uint64_t seed);

  void generate_until(int64_t t_fs);
  uint32_t hop_correction() const;

  Master& master;
  Line line;
  double delay_fs;
  double jitter_fs;
  bool corr_valid = true;
  unsigned next_frame = 0;
  int seq_skip = 0;  // added to every later sequence
  std::function<void(unsigned, FramePlan&)> hook;

 private:
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
};

// =============================================================================
// Receiver front end with its sampler and TDC, and a module's line output
// =============================================================================

struct FrontEnd {
  Line* line = nullptr;
  bool feeds_model = false;
  bool en_prev = false;
  int64_t on_fs = -1;  // front end delivers the line from this time
  bool level = false;  // delivered level
  bool raw = false;    // line level
  int64_t raw_fs = 0;  // last line transition, with its frame and chip
  int raw_frame = -1;
  int raw_chip = -1;
  int64_t low_fs = 0;       // delivered level low since
  int64_t en_rise_fs = -1;  // last rise of the enable
  std::deque<std::pair<int64_t, bool>> seen;  // sampler edge and level
  bool sampled = false;
  std::deque<std::pair<int64_t, unsigned>> tdc;  // report cycle and code
};

struct TxPort {
  Line* line = nullptr;
  double delay_fs = 0;
  double jitter_fs = 0;
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};
  bool level = false;
  int frame = -1;  // frame being sent
  int64_t lead_edge = 0;
  size_t chips_expected = 0;
  int64_t low_cycles = 1000;
  unsigned frames_sent = 0;
};

// =============================================================================
// Delay-line edges
// =============================================================================

struct GateEdge {
  int64_t edge = 0;    // clock edge index that sampled the strobe
  int64_t fine_t = 0;  // fine time in the epoch's coarse numbering
  double t_fs = 0;
  unsigned fine = 0;
  bool level = false;
  unsigned epoch = 0;
};

// =============================================================================
// APB and stream transactions
// =============================================================================

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  unsigned strb = 0xF;
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  int64_t cycle = 0;
};

struct Beat {
  unsigned index = 0;
  unsigned duty = 0;
};

// =============================================================================
// One vp_top instance on its own clock
// =============================================================================

class Dut {
 public:
  Dut(VerilatedContext* context, const std::string& name, double ppm, int64_t t0_fs, uint64_t seed);
  ~Dut();

  // Runs the final blocks once, which write the last coverage interval
  void finish();

  // Build parameters from the port widths
  unsigned nph = 0, fine_w = 0, nleg = 0;

  // Clock
  int64_t edge_index() const { return edge_; }
  int64_t next_edge_fs() const { return edge_fs(edge_); }
  int64_t edge_fs(int64_t m) const;
  double cycle_fs() const { return cycle_fs_; }
  double fine_fs() const { return cycle_fs_ / static_cast<double>(1u << fine_w); }
  int64_t coarse() const { return edge_ - 1 - origin_; }
  int64_t origin() const { return origin_; }
  double fine_to_fs(int64_t fine) const;
  void process_edge();

  // Reset
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_; }
  unsigned epoch() const { return epoch_; }

  // Transactions
  std::shared_ptr<ApbOp> apb(bool write, uint32_t addr, uint32_t data = 0, unsigned strb = 0xF);
  void beat(unsigned index, unsigned duty) { beats_.push_back({index, duty}); }
  size_t beats_waiting() const { return beats_.size(); }
  void drop_beats() { beats_.clear(); }
  void fault(int64_t t_fs, unsigned phase, bool level) { fault_plan_.push_back({t_fs, phase, level}); }

  // Lines in and out
  Line* up_line = nullptr;
  Line* dn_line = nullptr;
  TxPort* up_tx_port = nullptr;
  TxPort* dn_tx_port = nullptr;
  double wake_fs = 40 * kNominalCycleFs;
  double aperture_fs = 30e3;

  // Observed outputs of the current cycle
  bool rx_en = false;
  bool dn_rx_en = false;
  bool irq = false;
  bool dn_tx = false, up_tx = false;
  uint32_t strobe = 0, level = 0;
  std::vector<unsigned> fine;

  // Records
  std::vector<std::vector<GateEdge>> legs;
  std::vector<bool> leg_on;
  int64_t rx_en_cycles = 0, counted_cycles = 0;
  int64_t dn_rx_en_cycles = 0;
  double gated_enabled = 0;
  double gated_total = 0;
  int64_t gated_samples = 0;
  unsigned gated_cells = 0;
  std::vector<std::string> gate_scopes;  // scope of each clock gate, below the module
  std::vector<unsigned> gate_flop_counts;
  std::vector<int64_t> gate_enabled_cycles;  // cycles in which each gate was enabled
  unsigned reset_value_errors = 0;
  std::vector<std::function<void(Dut&)>> per_cycle;

  std::unique_ptr<BlockModel> model;
  std::string name;

 private:
  struct FaultStep {
    int64_t t = 0;
    unsigned phase = 0;
    bool level = false;
  };
  void classify_line(FrontEnd& fe, bool en);
  void transmit(TxPort& port, bool out);
  void sample_delay_line();
  void drive_inputs();
  void read_outputs();
  void check_reset_outputs();
  void find_gates();
  void count_gates();

  Vvp_top* top_;
  double cycle_fs_;
  int64_t t0_fs_;
  int64_t edge_ = 0;
  int64_t origin_ = 0;
  unsigned epoch_ = 0;
  bool rst_ = false;
  bool release_pending_ = false;
  std::mt19937_64 rng_;

  // Receivers
  FrontEnd up_fe_;
  FrontEnd dn_fe_;

  // Faults
  std::vector<FaultStep> fault_plan_;
  uint32_t fault_level_ = 0;

  // APB and stream
  std::deque<std::shared_ptr<ApbOp>> apb_queue_;
  std::shared_ptr<ApbOp> apb_cur_;
  int apb_phase_ = 0;
  std::deque<Beat> beats_;

  // Previous cycle outputs for the delay line
  uint32_t prev_strobe_ = 0, prev_level_ = 0;
  std::vector<unsigned> prev_fine_;

  // Gating
  std::vector<void*> gate_handles_;
  std::vector<unsigned> gate_flops_;

  bool finished_ = false;
};

// =============================================================================
// Environment: scheduler over every clock
// =============================================================================

class Env {
 public:
  explicit Env(uint64_t seed);
  ~Env();

  Dut& add_dut(double ppm, double t0_ns);
  Master& add_master(double ppm, double period_cycles, unsigned m, double t0_ns);
  MasterLink& connect(Master& master, Dut& dut, double delay_ns, double jitter_ps);

  // Module up sends on dn_tx_o to module dn, which answers on up_tx_o
  void chain(Dut& up, Dut& dn, double delay_ns, double jitter_ps);

  void step();
  unsigned assertion_failures() const;
  int64_t now_fs() const { return now_; }
  void run_fs(int64_t duration_fs);
  void run_cycles(Dut& dut, int64_t cycles);
  bool run_until(const std::function<bool()>& done, int64_t limit_fs);

  // Blocking register access
  uint32_t read(Dut& dut, uint32_t addr, bool* slverr = nullptr);
  void write(Dut& dut, uint32_t addr, uint32_t data, unsigned strb = 0xF, bool* slverr = nullptr);

  // Reset and standard bring-up
  void reset(Dut& dut, unsigned cycles = 8);
  void enable(Dut& dut, bool gates);

  // Compare the registers that the model predicts
  unsigned check_registers(Dut& dut, const char* where, bool verbose = true);

  std::vector<std::unique_ptr<Dut>> duts;
  std::vector<std::unique_ptr<Master>> masters;
  std::vector<std::unique_ptr<MasterLink>> links;
  std::vector<std::unique_ptr<Line>> lines;
  std::vector<std::unique_ptr<TxPort>> ports;
  std::mt19937_64 rng;
  uint64_t seed;

 private:
  VerilatedContext* context_;
  int64_t now_ = 0;
};

// =============================================================================
// Register checks after every window outcome of several modules
// =============================================================================

// Every module is compared with its model at a quiet point after each window
// outcome, step or state change, and again a few periods later once the staged
// period word is in force. The checks are spread over the modules as their
// outcomes come, so no module's window is skipped while another is read.
class WindowChecker {
 public:
  WindowChecker(Env& env, const std::vector<Dut*>& duts, int64_t late_cycles);

  void run_fs(int64_t duration_fs);
  bool run_until(const std::function<bool()>& done, int64_t limit_fs);

  // EVENT bits seen and cleared by the checks of one module
  uint32_t events(size_t i) const { return watch_[i].events; }

  unsigned checks = 0;
  unsigned mismatches = 0;
  std::function<void(size_t)> on_mismatch;  // index of the module that differed

 private:
  struct Watch {
    Dut* dut = nullptr;
    size_t windows = 0, updates = 0;
    unsigned state = 0;
    int64_t quiet = -1;  // clock edge of the next check, -1 for none
    int64_t late = -1;
    uint32_t events = 0;
  };
  bool poll();
  void check(Watch& w, size_t i);

  Env& env_;
  std::vector<Watch> watch_;
  int64_t late_cycles_;
};

// =============================================================================
// Hop calibration against the link's own delay and jitter
// =============================================================================

// Error terms of one run, in ps of master time, from the first 2^log2 good
// exchanges launched after from_fs. The residual is what the link's jitter
// and the two modules' frequency estimates do not explain.
struct HopTruth {
  unsigned exchanges = 0;
  double error_ps = 0;     // HOP_DELAY against the link delay
  double jitter_ps = 0;    // mean jitter of the request and response edges
  double freq_req_ps = 0;  // round trips converted with the requester's y
  double freq_rsp_ps = 0;  // turnarounds converted with the responder's y
  double residual_ps = 0;
  double y_req_ppm = 0;    // requester's y against its true offset, after the last exchange
  double line_jitter_ps = 0;  // mean jitter of every request and response leading edge of the hop
  unsigned line_edges = 0;
};

HopTruth hop_truth(const Dut& up, const Dut& dn, const Master& master, double delay_fs, uint32_t hop_read,
                   int64_t from_fs = 0, unsigned log2 = 3, uint32_t timeout = 256);

// Figures of every hop of a test, with the mean and spread over its hops
void report_hops(const char* prefix, const std::vector<HopTruth>& hops);

// Generic access to Verilated port words of any width
template <typename T>
inline uint64_t port_bits(const T& value, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(value) >> lsb) & ((uint64_t{1} << width) - 1);
}

}  // namespace vp
