// =============================================================================
// main.cpp : system test runner, Vsys --test NAME --seed N
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "testbench.h"
#include "verilated.h"

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--list")) {
      for (const auto& t : vp::tests()) std::printf("%s\n", t.first.c_str());
      return 0;
    }
  }
  auto it = vp::tests().find(name);
  if (it == vp::tests().end()) {
    std::printf("unknown test '%s' (--list shows the tests)\n", name.c_str());
    return 2;
  }

  std::printf("TEST %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
  {
    vp::Env env(seed);
    it->second(env);
    if (const unsigned n = env.assertion_failures()) vp::report.fail("%u assertion failures in the design", n);
    for (const auto& d : env.duts) {
      if (d->gated_samples && d->gated_total > 0) {
        const double share = d->gated_enabled / (d->gated_total * static_cast<double>(d->gated_samples));
        std::printf("FIGURE %-28s %14.4f %% (%u clock gates, %.0f gated flops)\n", ("gated_share_" + d->name).c_str(),
                    100 * share, d->gated_cells, d->gated_total);
      }
      if (std::getenv("VP_NOTES")) {
        for (const auto& n : d->model->notes()) std::printf("  %s note: %s\n", d->name.c_str(), n.c_str());
      }
      if (d->model->ambiguities()) {
        vp::report.fail("%s: the model met %u timing ambiguities (the test must keep commits clear of them)",
                        d->name.c_str(), d->model->ambiguities());
        for (const auto& n : d->model->notes()) std::printf("  %s\n", n.c_str());
      }
    }
  }
  if (vp::report.errors) {
    std::printf("FAIL %s: %u errors\n", name.c_str(), vp::report.errors);
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
