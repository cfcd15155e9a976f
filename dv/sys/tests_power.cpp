// =============================================================================
// tests_power.cpp : enabled flops per cycle and the clock gate list
// =============================================================================
#include <cstdio>
#include <vector>

#include "flop_table.h"
#include "testbench.h"

namespace vp {

namespace {

const FlopCount* flop_count(const Dut& d) {
  for (const FlopCount& row : kFlopTable) {
    if (row.nph == d.nph && row.fine_w == d.fine_w) return &row;
  }
  return nullptr;
}

// =============================================================================
// Clock gates and their FLOPS parameters, read by the flop count check
// =============================================================================

void gate_flops(Env& env) {
  Dut& d = env.add_dut(0, 0);
  for (size_t i = 0; i < d.gate_scopes.size(); ++i) {
    std::printf("GATE %s %u\n", d.gate_scopes[i].c_str(), d.gate_flop_counts[i]);
  }
  const FlopCount* row = flop_count(d);
  CHECK(row != nullptr, "no flop count for NPH = %u, FINE_W = %u in flop_table.h", d.nph, d.fine_w);
  if (row) std::printf("TABLE free %u excluded %u total %u\n", row->free_counted, row->excluded, row->total);
  CHECK(!d.gate_scopes.empty(), "no clock gate found through VPI");
}

// =============================================================================
// Share of flops with an enabled clock at 1 MHz, M = 16
// =============================================================================

// Every flop of the design is counted except the carrier counters and the
// link samplers. A gated flop counts in a cycle when its gate is enabled, and
// a free-running flop counts in every cycle.
void enabled_flops(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.create();
  b.master->n_active = b.dut->nph;
  b.start();
  b.hook();
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");

  // Registers are compared with the model by the lock and tracking tests;
  // here the frames only run
  b.run_frames(4, false);
  Dut& d = *b.dut;

  const FlopCount* row = flop_count(d);
  CHECK(row != nullptr, "no flop count for NPH = %u, FINE_W = %u in flop_table.h", d.nph, d.fine_w);
  if (!row) return;

  // One beat per phase per carrier period
  unsigned beats = 0;
  d.per_cycle.push_back([&beats, &env, count = int64_t{0}](Dut& x) mutable {
    if (++count % 480 != 0) return;
    for (unsigned i = 0; i < x.nph; ++i) {
      x.beat(i, 0x3000 + static_cast<unsigned>(env.rng() % 0x9000));
      ++beats;
    }
  });

  const double enabled0 = d.gated_enabled;
  const int64_t samples0 = d.gated_samples;
  const std::vector<int64_t> gate_cycles0 = d.gate_enabled_cycles;
  const int64_t beats_waiting0 = static_cast<int64_t>(d.beats_waiting());
  b.run_frames(32, false);
  d.per_cycle.clear();
  const double enabled = d.gated_enabled - enabled0;
  const double samples = static_cast<double>(d.gated_samples - samples0);

  const double counted = d.gated_total + row->free_counted;
  const double share = (enabled + row->free_counted * samples) / (counted * samples);
  report.figure("flops_gated", d.gated_total, "flops");
  report.figure("flops_free_counted", row->free_counted, "flops");
  report.figure("flops_excluded", row->excluded, "flops");
  report.figure("flops_synthesized", row->total, "flops");
  report.figure("gated_share", 100 * enabled / (d.gated_total * samples), "%");
  report.figure("enabled_flop_share", 100 * share, "%");
  report.figure("duty_beats", beats, "beats");

  // Enabled flops of each gate, as a share of the counted flops
  for (size_t i = 0; i < d.gate_scopes.size(); ++i) {
    const double cycles = static_cast<double>(d.gate_enabled_cycles[i] - gate_cycles0[i]);
    report.info("%-44s %5u flops, enabled %6.2f %% of cycles, %5.3f %% of the count", d.gate_scopes[i].c_str(),
                d.gate_flop_counts[i], 100 * cycles / samples, 100 * cycles * d.gate_flop_counts[i] / (counted * samples));
  }
  report.info("%-44s %5u flops, enabled 100.00 %% of cycles, %5.3f %% of the count", "free-running",
              row->free_counted, 100.0 * row->free_counted / counted);

  CHECK(beats >= 32 * 16 * d.nph - d.nph, "only %u duty beats sent", beats);
  CHECK(static_cast<int64_t>(d.beats_waiting()) <= beats_waiting0 + static_cast<int64_t>(d.nph),
        "%zu duty beats left waiting", d.beats_waiting());
  CHECK(b.status() & 0x8, "not locked at the end of the measurement");
  CHECK(share < 0.05, "%.3f %% of the flops see an enabled clock per cycle (limit 5 %%)", 100 * share);
}

Register r0("gate_flops", gate_flops);
Register r1("enabled_flops", enabled_flops);

}  // namespace

}  // namespace vp
