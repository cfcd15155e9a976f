// =============================================================================
// tests_chain_end.cpp : lock and tracking at the end of four hops
// =============================================================================
#include "chain_end.h"

namespace vp {

namespace {

// One module at 2 MHz and M = 16, lock polled on STATUS
void chain_end(Env& env, double low, double high, double seed1) {
  EndSetup setup;
  setup.latency_low = low;
  setup.latency_high = high;
  setup.latency_seed1 = seed1;
  ChainEnd end(env, setup);
  end.start();
  if (end.lock_found(end.poll_lock())) end.track();
}

// Each report lands before the next local boundary
void chain_end_early(Env& env) { chain_end(env, 2870, 2910, 2875); }

// Each report lands after the next local boundary
void chain_end_late(Env& env) { chain_end(env, 3400, 3480, -1); }

Register r1("chain_end", chain_end_early);
Register r2("chain_end_late", chain_end_late);

}  // namespace

}  // namespace vp
