// =============================================================================
// tb_timebase.cpp : unit testbench of the time base
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "Vvp_timebase_tb.h"
#include "timebase_model.h"
#include "verilated.h"

using timebase_model::Record;
using timebase_model::RefCarrier;

// =============================================================================
// Settings
// =============================================================================

constexpr int kRefLead       = 48;
constexpr int kRecordSlack   = 4;   // record cycle around the reference commit point
constexpr int kFailPrintMax  = 40;
constexpr unsigned kFrameM   = 4;

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  Bench(int argc, char **argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    top_ = std::make_unique<Vvp_timebase_tb>(ctx_.get());
    for (int i = 1; i < argc; ++i) {
      if (!std::strncmp(argv[i], "+seed=", 6)) seed_ = std::strtoul(argv[i] + 6, nullptr, 0);
    }
    rng_.seed(seed_ * 0x9E3779B97F4A7C15ull + 11);
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    fine_w_ = top_->fine_w_o;
  }

  int fine_w() const { return fine_w_; }
  long irand(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }

  void fail(const std::string &msg) {
    if (fails_ < kFailPrintMax) std::printf("FAIL [%s] cycle %ld: %s\n", test_.c_str(), cycle_, msg.c_str());
    ++fails_;
  }

  // ===========================================================================
  // Clock and records
  // ===========================================================================

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    if (top_->rst_ni && top_->rec_valid_o) on_record();
  }

  void on_record() {
    Record got;
    got.z_cur = top_->rec_z_cur_o;
    got.z_next = top_->rec_z_next_o;
    got.p_int = top_->rec_p_int_o;
    got.pidx = top_->rec_pidx_o;
    got.boundary = top_->rec_boundary_o;
    ++records_;
    if (std::getenv("TB_TRACE"))
      std::printf("  cycle %ld coarse %u rec z %u..%u pidx %u catchup %d\n", cycle_, top_->coarse_o, got.z_cur,
                  got.z_next, got.pidx, top_->catchup_o);
    if (last_record_ >= 0 && cycle_ - last_record_ < 2) fail("two records less than two cycles apart");
    last_record_ = cycle_;

    // Valley of the record still ahead, or taken in a catch-up
    const long valley_cycle = static_cast<long>(got.z_cur >> fine_w_);
    const long now = static_cast<long>(top_->coarse_o);
    if (valley_cycle - now < kRefLead - kRecordSlack) {
      ++late_records_;
      if (!top_->catchup_o && valley_cycle - now < 0) fail("record of a past valley outside a catch-up");
    } else if (valley_cycle - now > kRefLead + kRecordSlack) {
      fail("record " + std::to_string(valley_cycle - now) + " cycles before its valley");
    }

    if (!aligned_) {
      if (!model_.align(got, period_)) fail("first record off the lattice of Z(0) = 0");
      aligned_ = true;
      return;
    }
    // After a step the period in progress may be given again, moved
    const Record again = model_.current(period_);
    if (after_step_ && got.z_cur == again.z_cur) {
      after_step_ = false;
      ++repeats_;
      if (got.z_next != again.z_next || got.pidx != again.pidx || got.boundary != again.boundary)
        fail("period in progress given again with other fields");
      return;
    }
    after_step_ = false;
    const Record want = model_.next(period_);
    char b[240];
    if (got.z_cur != want.z_cur || got.z_next != want.z_next || got.p_int != want.p_int || got.pidx != want.pidx ||
        got.boundary != want.boundary) {
      std::snprintf(b, sizeof b, "record z %u..%u p %u pidx %u bnd %d, expected z %u..%u p %u pidx %u bnd %d",
                    got.z_cur, got.z_next, got.p_int, got.pidx, got.boundary, want.z_cur, want.z_next, want.p_int,
                    want.pidx, want.boundary);
      fail(b);
    }
  }

  // ===========================================================================
  // Tests
  // ===========================================================================

  void reset(uint64_t period) {
    period_ = period;
    model_ = RefCarrier(fine_w_, kFrameM);
    aligned_ = false;
    last_record_ = -1;
    top_->rst_ni = 0;
    top_->frame_m_i = kFrameM;
    top_->p_stage_i = period;
    top_->step_i = 0;
    top_->step_val_i = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    cycle_ = 0;
  }

  // Runs until the cycle after the next valley, plus a random part of the period
  void mid_period(long extra) {
    const long p = static_cast<long>(period_ >> (24 + fine_w_));
    const long target = static_cast<long>(model_.z_next_int() >> fine_w_) - p + extra;
    while (static_cast<long>(top_->coarse_o) < target) tick();
  }

  // Step whose value is presented only in the step cycle; the cycles around
  // it carry another value, as a bus would between transfers
  void step(int32_t value, int32_t around) {
    top_->step_val_i = static_cast<uint32_t>(around);
    tick();
    top_->step_i = 1;
    top_->step_val_i = static_cast<uint32_t>(value);
    model_.step(value);
    after_step_ = true;
    if (std::getenv("TB_TRACE")) std::printf("  cycle %ld coarse %u step %d around %d\n", cycle_, top_->coarse_o, value, around);
    tick();
    top_->step_i = 0;
    top_->step_val_i = static_cast<uint32_t>(around);
    tick();
    top_->step_val_i = 0;
  }

  void run_periods(int periods) {
    const long p = static_cast<long>(period_ >> (24 + fine_w_));
    for (long c = 0; c < periods * p; ++c) tick();
  }

  // Steps of both signs inside a period, with the step value changing around the step
  void test_steps() {
    test_ = "step_value";
    const long cycles = irand(240, 600);
    reset((static_cast<uint64_t>(cycles) << (24 + fine_w_)) | static_cast<uint64_t>(irand(0, 0xFFFFFF)));
    run_periods(6);
    if (!aligned_) fail("no record in six periods");
    const long p = cycles;
    for (int round = 0; round < 12; ++round) {
      mid_period(p / 4 + irand(0, p / 4));
      const int32_t limit = static_cast<int32_t>((p / 8) << fine_w_);
      const int32_t value = static_cast<int32_t>(irand(-limit, limit)) | 1;
      const int32_t around = value + static_cast<int32_t>(irand(1, 300)) * (round % 2 ? 1 : -1);
      step(value, around);
      run_periods(3);
    }
  }

  // A negative step of several periods: the catch-up reports every period passed
  void test_catchup() {
    test_ = "catchup";
    const long p = irand(240, 600);
    reset(static_cast<uint64_t>(p) << (24 + fine_w_));
    run_periods(6);
    for (int round = 0; round < 4; ++round) {
      mid_period(p / 2);
      const long late_before = late_records_;
      const int32_t value = -static_cast<int32_t>(((2 + round) * p + p / 3) << fine_w_);
      step(value, value + 77);
      run_periods(4);
      if (late_records_ - late_before < 2 + round) fail("catch-up reported " + std::to_string(late_records_ - late_before) + " periods");
    }
  }

  int finish() {
    top_->final();
    std::printf("records %ld, catch-up records %ld, periods given again after a step %ld\n", records_, late_records_,
                repeats_);
    if (fails_) {
      std::printf("FAIL timebase: %d checks failed (FINE_W=%d seed=%lu)\n", fails_, fine_w_, seed_);
      return 1;
    }
    std::printf("PASS timebase: %ld records (FINE_W=%d seed=%lu)\n", records_, fine_w_, seed_);
    return 0;
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vvp_timebase_tb> top_;
  std::mt19937_64 rng_;
  unsigned long seed_ = 1;
  int fine_w_ = 5;
  long cycle_ = 0;
  int fails_ = 0;
  std::string test_ = "setup";
  uint64_t period_ = 0;
  RefCarrier model_{5, kFrameM};
  bool aligned_ = false;
  long last_record_ = -1;
  long records_ = 0;
  long late_records_ = 0;
  long repeats_ = 0;
  bool after_step_ = false;
};

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::printf("timebase: FINE_W=%d\n", bench.fine_w());
  bench.test_steps();
  bench.test_catchup();
  return bench.finish();
}
