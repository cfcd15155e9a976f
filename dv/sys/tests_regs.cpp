// =============================================================================
// tests_regs.cpp : release register against header and specification
// =============================================================================
#include <cstdio>
#include <fstream>
#include <regex>
#include <string>

#include "../../sw/vp_regs.h"
#include "testbench.h"

namespace vp {

namespace {

// Register table row of the specification
constexpr const char* kSpecPath = "doc/interface.rst";

struct SpecVersion {
  bool found = false;
  unsigned major = 0;
  unsigned minor = 0;
  unsigned offset = 0;
};

// The value is read from the register table itself, so a release change
// touches only the package, the header and the table
SpecVersion spec_version() {
  SpecVersion v;
  std::ifstream in(kSpecPath);
  const std::regex row(R"(^\s*0x([0-9A-Fa-f]{3})\s+VERSION\s+RO\s+\[15:8\] MAJOR (\d+), \[7:0\] MINOR (\d+))");
  std::string line;
  while (std::getline(in, line)) {
    std::smatch m;
    if (!std::regex_search(line, m, row)) continue;
    v.found = true;
    v.offset = static_cast<unsigned>(std::stoul(m[1].str(), nullptr, 16));
    v.major = static_cast<unsigned>(std::stoul(m[2].str()));
    v.minor = static_cast<unsigned>(std::stoul(m[3].str()));
    break;
  }
  return v;
}

// =============================================================================
// VERSION
// =============================================================================

void version(Env& env) {
  Scenario s;
  Bench b(env, s);
  b.build();
  Dut& d = *b.dut;

  // Specification against header
  const SpecVersion spec = spec_version();
  CHECK(spec.found, "no VERSION row in the register table of %s", kSpecPath);
  CHECK(spec.offset == VP_VERSION_OFFSET, "VERSION at 0x%03x in the specification, 0x%03x in the header", spec.offset,
        VP_VERSION_OFFSET);
  CHECK(spec.major == VP_VERSION_MAJOR && spec.minor == VP_VERSION_MINOR,
        "specification gives release %u.%u, header %u.%u", spec.major, spec.minor, VP_VERSION_MAJOR,
        VP_VERSION_MINOR);
  report.figure("version_major", spec.major, "");
  report.figure("version_minor", spec.minor, "");

  // Read after reset
  bool err = true;
  uint32_t got = env.read(d, VP_VERSION_OFFSET, &err);
  CHECK(!err, "read of VERSION ends with pslverr");
  CHECK(got == VP_VERSION_VALUE, "VERSION reads 0x%08x after reset, expected 0x%08x", got, VP_VERSION_VALUE);
  CHECK(VP_FIELD_GET(got, VP_VERSION_MAJOR_MASK, VP_VERSION_MAJOR_SHIFT) == spec.major &&
            VP_FIELD_GET(got, VP_VERSION_MINOR_MASK, VP_VERSION_MINOR_SHIFT) == spec.minor,
        "VERSION reads release %u.%u, specification %u.%u",
        VP_FIELD_GET(got, VP_VERSION_MAJOR_MASK, VP_VERSION_MAJOR_SHIFT),
        VP_FIELD_GET(got, VP_VERSION_MINOR_MASK, VP_VERSION_MINOR_SHIFT), spec.major, spec.minor);

  // Writes are ignored without error, whatever the strobes
  for (unsigned strb : {0xFu, 0x1u, 0x2u, 0xCu}) {
    err = true;
    env.write(d, VP_VERSION_OFFSET, 0xFFFFFFFFu, strb, &err);
    CHECK(!err, "write of VERSION with strobes 0x%x ends with pslverr", strb);
    got = env.read(d, VP_VERSION_OFFSET);
    CHECK(got == VP_VERSION_VALUE, "VERSION reads 0x%08x after a write with strobes 0x%x", got, strb);
  }

  // Neighbours stay outside the map
  for (uint32_t a : {0x0E8u, 0x0F8u}) {
    err = false;
    env.read(d, a, &err);
    CHECK(err, "read of 0x%03x ends without pslverr", a);
  }

  // Same value locked and with gates running
  b.enable();
  CHECK(b.wait_lock(300) > 0, "no lock");
  b.run_frames(2);
  got = env.read(d, VP_VERSION_OFFSET, &err);
  CHECK(!err && got == VP_VERSION_VALUE, "VERSION reads 0x%08x (pslverr %d) while locked", got, err);

  // And after a reset in traffic
  env.reset(d, 5);
  got = env.read(d, VP_VERSION_OFFSET, &err);
  CHECK(!err && got == VP_VERSION_VALUE, "VERSION reads 0x%08x (pslverr %d) after a reset", got, err);
}

Register r1("version", version);

}  // namespace

}  // namespace vp
