// =============================================================================
// tb_link_rx.cpp : unit testbench of the link receiver
// =============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vvp_link_rx_tb.h"
#include "link_model.h"
#include "verilated.h"

using link_model::Frame;
using link_model::Report;
using link_model::Transition;

// =============================================================================
// Settings
// =============================================================================

constexpr double kJitterFs    = 200.0e3;  // 200 ps RMS
constexpr double kPpmMax      = 200.0;
constexpr int    kRandomFrames = 1400;
constexpr int    kFailPrintMax = 60;

// =============================================================================
// Expected outcome of one frame
// =============================================================================

enum Kind { kValid, kTdcMiss, kCrcBad, kCodeBad, kNoReport, kPartial };

static const char *kind_name(Kind k) {
  switch (k) {
    case kValid:    return "valid";
    case kTdcMiss:  return "tdc_miss";
    case kCrcBad:   return "crc_error";
    case kCodeBad:  return "code_error";
    case kNoReport: return "rx_en_drop";
    case kPartial:  return "rx_en_rise";
  }
  return "?";
}

struct Seen {
  long     cycle;
  Report   fields;
  uint32_t ts;
  bool     ts_ok, code_ok, crc_ok;
};

struct Expect {
  Kind        kind;
  std::string name;
  Report      fields;
  uint32_t    ts           = 0;
  long        lead_sample  = 0;  // cycle whose input first shows the edge
  long        attribute_at = 0;  // reports from here on belong to this frame
  long        earliest     = 0;  // no report before this cycle
  long        deadline     = 0;  // report by this cycle
  long        report_at    = -1; // exact report cycle of section 4.3, where checked
  std::vector<long> rises;        // sampled cycles of the rising transitions
  std::vector<Seen> seen;
  std::vector<long> edges;
  bool              busy_mid = false;  // busy_o halfway through the frame
};

// =============================================================================
// Stimulus
// =============================================================================

struct Stimulus {
  std::vector<Transition>  line;
  std::map<long, int>      tdc;       // report cycle to code
  std::vector<uint8_t>     rx_en;
  std::vector<std::pair<long, uint32_t>> coarse_base;  // from cycle, base
  std::vector<Expect>      frames;
  long                     cycles = 0;
};

class Builder {
 public:
  Builder(int fine_w, std::mt19937_64 &rng) : fine_w_(fine_w), rng_(rng) {
    coarse_mask_ = (1u << (32 - fine_w)) - 1;
  }

  Stimulus &stim() { return stim_; }
  double cursor() const { return cursor_; }
  void   set_cursor(double t) { cursor_ = t; }

  double uniform(double lo, double hi) {
    return std::uniform_real_distribution<double>(lo, hi)(rng_);
  }
  long irand(long lo, long hi) {
    return std::uniform_int_distribution<long>(lo, hi)(rng_);
  }
  bool coin(double p) { return uniform(0.0, 1.0) < p; }

  Frame random_frame() {
    Frame f;
    double pick = uniform(0.0, 1.0);
    f.type = pick < 0.6 ? link_model::kSync : (pick < 0.8 ? link_model::kCalReq : link_model::kCalResp);
    f.seq = static_cast<uint8_t>(irand(0, 255));
    if (f.type == link_model::kSync) {
      f.corr_valid  = coin(0.5);
      f.cal_follows = coin(0.3);
      f.n_active = static_cast<uint8_t>(irand(1, 32));
      if (coin(0.5)) {
        f.cmd = static_cast<uint16_t>(0x8000 | (irand(1, 32) << 8) | irand(0, 255));
      } else {
        f.cmd = static_cast<uint16_t>(irand(0, 0x3FFF) & 0x3FFF);
        if (coin(0.5)) f.cmd = 0;
      }
    }
    if (f.type != link_model::kCalReq) f.corr = static_cast<uint32_t>(irand(0, 0xFFFFFF));
    if (coin(0.05)) f.corr = coin(0.5) ? 0 : 0xFFFFFF;
    return f;
  }

  // Gap after the previous frame's last chip, in sender bit times
  void gap(double bits, double extra_cycles = 0.0) {
    cursor_ += bits * 2.0 * chip_fs_ + extra_cycles * link_model::kClockFs;
  }

  // Coarse counter value of a cycle
  uint32_t coarse(long cycle) const {
    uint32_t base = 0;
    for (auto &seg : stim_.coarse_base)
      if (seg.first <= cycle) base = seg.second;
    return (base + static_cast<uint32_t>(cycle)) & coarse_mask_;
  }

  // Makes cycle `cycle` read coarse value `value`, from `from` on
  void pin_coarse(long from, long cycle, uint32_t value) {
    uint32_t base = (value - static_cast<uint32_t>(cycle)) & coarse_mask_;
    stim_.coarse_base.push_back({from, base});
  }

  struct Options {
    unsigned preamble    = 0xB;
    uint16_t crc_xor     = 0;
    int      invert_bit  = -1;   // bit inverted on the line (both chips)
    int      flip_bit    = -1;   // one chip of this bit flipped to high
    int      cut_chip    = -1;   // line forced low from this chip
    int      stuck_chip  = -1;   // line forced high from this chip for 6 chips
    bool     drop_tdc    = false;
    int      sampler     = 0;    // leading edge: -1 early, +1 late, 2 nominal, 0 random
    double   lead_frac   = -1.0; // forced fraction of the leading edge
    long     lead_cycle  = -1;   // forced cycle of the leading edge
    double   ppm         = 1e9;  // 1e9 means random
  };

  // Appends one frame at the cursor and moves the cursor to its last chip
  Expect &add(const Frame &f, Kind kind, const std::string &name,
              const Options &o) {
    double ppm = o.ppm > 1e8 ? uniform(-kPpmMax, kPpmMax) : o.ppm;
    if (coin(0.3) && o.ppm > 1e8) ppm = coin(0.5) ? kPpmMax : -kPpmMax;
    chip_fs_ = link_model::kChipCycles * link_model::kClockFs / (1.0 + ppm * 1e-6);

    std::vector<int> bits = link_model::encode(f, o.preamble, o.crc_xor);
    if (o.invert_bit >= 0) bits[o.invert_bit] ^= 1;
    std::vector<int> levels = link_model::chips(bits);
    if (o.flip_bit >= 0) {
      levels[2 * o.flip_bit] = 1;
      levels[2 * o.flip_bit + 1] = 1;
    }
    if (o.cut_chip >= 0) levels.resize(o.cut_chip);
    if (o.stuck_chip >= 0) {
      levels.resize(o.stuck_chip);
      for (int i = 0; i < 6; ++i) levels.push_back(1);
    }

    double t0 = cursor_;
    if (o.lead_cycle >= 0) {
      t0 = (static_cast<double>(o.lead_cycle) + o.lead_frac) * link_model::kClockFs;
    } else if (o.lead_frac >= 0.0) {
      long c = link_model::cycle_of(t0) + 1;
      t0 = (static_cast<double>(c) + o.lead_frac) * link_model::kClockFs;
    }
    std::vector<Transition> tr =
        link_model::transitions(levels, t0, chip_fs_, kJitterFs, rng_);

    // Sampler aperture near the clock edges
    double aperture = 0.75 / static_cast<double>(1 << fine_w_);
    for (size_t i = 0; i < tr.size(); ++i) {
      double frac = link_model::frac_of(tr[i].t_fs);
      int way = 0;
      if (i == 0 && o.sampler != 0) {
        way = o.sampler == 2 ? 0 : o.sampler;
      } else if (frac < aperture && coin(0.5)) {
        way = -1;
      } else if (frac > 1.0 - aperture && coin(0.5)) {
        way = 1;
      }
      tr[i].sample_cycle = link_model::cycle_of(tr[i].t_fs) + way;
    }

    // TDC reports of rising transitions
    for (size_t i = 0; i < tr.size(); ++i) {
      if (tr[i].level != 1) continue;
      if (i == 0 && o.drop_tdc) continue;
      long n = link_model::cycle_of(tr[i].t_fs);
      stim_.tdc[n + link_model::kTdcLatency] = link_model::code_of(tr[i].t_fs, fine_w_);
    }

    Expect e;
    e.kind = kind;
    e.name = name;
    e.fields = link_model::decode(bits);
    long n0 = link_model::cycle_of(tr[0].t_fs);
    e.ts = (coarse(n0) << fine_w_) | static_cast<uint32_t>(link_model::code_of(tr[0].t_fs, fine_w_));
    e.lead_sample = tr[0].sample_cycle;
    e.attribute_at = e.lead_sample + 2;
    e.earliest = tr.back().sample_cycle + 2;
    if (kind == kValid || kind == kTdcMiss || kind == kCrcBad) {
      // Last mid-bit transition of the frame
      size_t last_mid = tr.size() - 1;
      if (tr.back().level == 0 && bits.back() == 0) last_mid = tr.size() - 2;
      e.earliest = tr[last_mid].sample_cycle + 2;
      e.report_at = tr[last_mid].sample_cycle + 6;
    } else {
      e.earliest = e.lead_sample + 2;
    }
    for (auto &t : tr)
      if (t.level == 1) e.rises.push_back(t.sample_cycle);
    if (kind == kCodeBad) e.report_at = fault_report(levels, tr);
    double t_end = t0 + chip_fs_ * static_cast<double>(levels.size());
    e.deadline = link_model::cycle_of(t_end) + 2 * link_model::kBitCycles + 4;

    for (auto &t : tr) stim_.line.push_back(t);
    cursor_ = t_end;
    stim_.frames.push_back(e);
    return stim_.frames.back();
  }

  double chip_fs() const { return chip_fs_; }

  // Report cycle of a frame with a code violation or a malformed field, from
  // the first bit that shows the fault and the mid-bit transitions before it
  static long fault_report(const std::vector<int> &levels, const std::vector<Transition> &tr) {
    std::map<size_t, long> at_chip;
    int level = 0;
    for (size_t i = 0, k = 0; i <= levels.size() && k < tr.size(); ++i) {
      int next = i < levels.size() ? levels[i] : 0;
      if (next != level) {
        at_chip[i] = tr[k++].sample_cycle;
        level = next;
      }
    }
    auto chip = [&](size_t i) { return i < levels.size() ? levels[i] : 0; };
    auto mid = [&](long j) { return j < 0 ? at_chip[0] - 6 : at_chip[2 * static_cast<size_t>(j) + 1]; };
    auto field = [&](int from, int to) {
      unsigned v = 0;
      for (int j = from; j <= to; ++j) v = (v << 1) | static_cast<unsigned>(chip(2 * static_cast<size_t>(j)));
      return v;
    };
    const unsigned preamble[] = {1, 0, 1, 1};
    for (int j = 0; j < link_model::kSyncBits; ++j) {
      if (chip(2 * static_cast<size_t>(j)) == chip(2 * static_cast<size_t>(j) + 1)) return mid(j - 1) + 17;
      bool bad = false;
      unsigned type = j >= 5 ? field(4, 5) : 0;
      if (j < 4) bad = static_cast<unsigned>(chip(2 * static_cast<size_t>(j))) != preamble[j];
      if (j == 5) bad = type == link_model::kReserved;
      if (j == 21 && type == link_model::kSync) bad = field(16, 21) == 0 || field(16, 21) > 32;
      if (j == 29 && type == link_model::kSync && field(22, 22))
        bad = field(24, 29) == 0 || field(24, 29) > 32;
      if (bad) return mid(j) + 3;
      if (j + 1 == link_model::frame_bits(static_cast<int>(type))) break;
    }
    return -1;
  }

 private:
  int              fine_w_;
  std::mt19937_64 &rng_;
  uint32_t         coarse_mask_;
  double           cursor_  = 0.0;
  double           chip_fs_ = link_model::kChipCycles * link_model::kClockFs;
  Stimulus         stim_;
};

// =============================================================================
// Scenario
// =============================================================================

static void build_scenario(Builder &b, int fine_w) {
  const double code0   = 0.3 / static_cast<double>(1 << fine_w);
  const double codemax = 1.0 - 0.3 / static_cast<double>(1 << fine_w);
  const uint32_t cmax  = (1u << (32 - fine_w)) - 1;

  b.set_cursor(200.0 * link_model::kClockFs);

  // TDC codes 0 and max with the sampler early, nominal and late
  struct Wrap { double frac; int sampler; bool at_wrap; const char *name; };
  const Wrap wraps[] = {
      {codemax, +1, true,  "wrap_codemax_late"},
      {code0,   -1, true,  "wrap_code0_early"},
      {codemax,  0, true,  "wrap_codemax_random"},
      {code0,    0, true,  "wrap_code0_random"},
      {codemax, +1, false, "codemax_late"},
      {code0,   -1, false, "code0_early"},
      {codemax, -2, false, "codemax_nominal"},
      {code0,   -2, false, "code0_nominal"},
  };
  for (int pass = 0; pass < 3; ++pass) {
    for (const Wrap &w : wraps) {
      for (int drop = 0; drop < 2; ++drop) {
        long lead = link_model::cycle_of(b.cursor()) + 400;
        // Coarse jump well before the edge, in an idle gap
        if (w.at_wrap) {
          uint32_t value = w.frac < 0.5 ? 0u : cmax;
          b.pin_coarse(lead - 300, lead, value);
        } else {
          b.pin_coarse(lead - 300, lead, static_cast<uint32_t>(b.irand(1000, cmax - 1000)));
        }
        Builder::Options o;
        o.lead_cycle = lead;
        o.lead_frac = w.frac;
        o.sampler = w.sampler == -2 ? 2 : w.sampler;
        o.drop_tdc = drop == 1;
        Frame f = b.random_frame();
        std::string name = std::string(w.name) + (drop ? "_no_tdc" : "");
        b.add(f, drop ? kTdcMiss : kValid, name, o);
        b.gap(2, b.irand(0, 30));
      }
    }
  }

  // Random mix
  for (int i = 0; i < kRandomFrames; ++i) {
    Frame f = b.random_frame();
    Builder::Options o;
    int nbits = link_model::frame_bits(f.type);
    double pick = b.uniform(0.0, 1.0);
    Kind kind = kValid;
    std::string name = "random";
    double gap_bits = b.coin(0.4) ? 2.0 : 2.0 + b.uniform(0.0, 8.0);
    double gap_extra = 0.0;

    if (pick < 0.50) {
      kind = kValid;
      name = "random_valid";
    } else if (pick < 0.56) {
      kind = kTdcMiss;
      o.drop_tdc = true;
      name = "missing_tdc";
    } else if (pick < 0.63) {
      kind = kCrcBad;
      o.crc_xor = static_cast<uint16_t>(b.irand(1, 0xFFFF));
      name = "crc_error";
    } else if (pick < 0.70) {
      kind = kCrcBad;
      // Inverted bit in the sequence, correction or CRC field
      std::vector<int> fields;
      for (int k = 8; k < 16; ++k) fields.push_back(k);
      if (f.type == link_model::kSync) {
        for (int k = 30; k < 38; ++k) fields.push_back(k);
        for (int k = 38; k < 62; ++k) fields.push_back(k);
      }
      if (f.type == link_model::kCalResp)
        for (int k = 16; k < 40; ++k) fields.push_back(k);
      for (int k = nbits - 16; k < nbits; ++k) fields.push_back(k);
      o.invert_bit = fields[b.irand(0, static_cast<long>(fields.size()) - 1)];
      name = "bit_error_crc";
    } else if (pick < 0.78) {
      kind = kCodeBad;
      o.flip_bit = static_cast<int>(b.irand(1, nbits - 1));
      name = "code_violation";
    } else if (pick < 0.83) {
      kind = kCodeBad;
      o.cut_chip = static_cast<int>(b.irand(4, 2 * nbits - 3));
      gap_bits = 2.0 + b.uniform(0.0, 4.0);
      name = "truncated_low";
    } else if (pick < 0.85) {
      kind = kCodeBad;
      o.stuck_chip = static_cast<int>(b.irand(4, 2 * nbits - 3));
      name = "truncated_high";
    } else if (pick < 0.91) {
      kind = kCodeBad;
      int m = static_cast<int>(b.irand(0, 3));
      if (m == 0) {
        const unsigned bad[] = {0x8, 0x9, 0xA, 0xC, 0xD, 0xE, 0xF};
        o.preamble = bad[b.irand(0, 6)];
        name = "malformed_preamble";
      } else if (m == 1) {
        f.type = link_model::kReserved;
        f.n_active = static_cast<uint8_t>(b.irand(1, 32));
        name = "malformed_type3";
      } else if (m == 2) {
        f.type = link_model::kSync;
        f.n_active = static_cast<uint8_t>(b.coin(0.3) ? 0 : b.irand(33, 63));
        name = "malformed_n_active";
      } else {
        f.type = link_model::kSync;
        int n_new = b.coin(0.3) ? 0 : static_cast<int>(b.irand(33, 63));
        f.cmd = static_cast<uint16_t>(0x8000 | (n_new << 8) | b.irand(0, 255));
        name = "malformed_cmd_n";
      }
    } else if (pick < 0.95) {
      kind = kNoReport;
      name = "rx_en_drop";
    } else {
      kind = kPartial;
      name = "rx_en_rise";
    }

    if (kind == kPartial) {
      // Receiver off from the gap until the middle of the frame
      long off_from = link_model::cycle_of(b.cursor()) + 30;
      b.gap(5.0);
      Expect &e = b.add(f, kind, name, o);
      long len = e.deadline - e.lead_sample;
      long on_at = e.lead_sample + b.irand(20, len - 60);
      auto &en = b.stim().rx_en;
      if (static_cast<long>(en.size()) < on_at + 1) en.resize(on_at + 1, 1);
      for (long c = off_from; c < on_at; ++c) en[c] = 0;
      e.attribute_at = on_at;
      e.earliest = on_at;

      // Four cycles after the first rising transition whose sample reaches
      // the decoder with the enable high
      for (long r : e.rises) {
        if (r + 2 >= on_at) {
          e.report_at = r + 4;
          break;
        }
      }
      e.deadline += 2 * link_model::kBitCycles;
      b.gap(8.0);
      continue;
    }

    b.gap(gap_bits, gap_extra);
    Expect &e = b.add(f, kind, name, o);
    if (kind == kNoReport) {
      long len = e.deadline - e.lead_sample;
      long off_at = e.lead_sample + b.irand(20, len - 60);
      long on_at = e.deadline + 4;
      auto &en = b.stim().rx_en;
      if (static_cast<long>(en.size()) < on_at + 1) en.resize(on_at + 1, 1);
      for (long c = off_at; c < on_at; ++c) en[c] = 0;
      b.gap(5.0);
    }
    if (kind == kCodeBad) b.gap(1.0, b.irand(0, 12));
  }

  b.gap(10.0);
  b.stim().cycles = link_model::cycle_of(b.cursor()) + 400;
}

// =============================================================================
// Run
// =============================================================================

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto top = std::make_unique<Vvp_link_rx_tb>(ctx.get());

  unsigned long seed = 1;
  bool trace = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    if (!std::strcmp(argv[i], "+trace")) trace = true;
    // Debug aid: run on past the design's own assertions
    if (!std::strcmp(argv[i], "+no_design_asserts")) ctx->assertOn(false);
  }
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 17);

  // Falling reset edge so that the asynchronous reset acts at once
  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  const int fine_w = top->fine_w_o;
  std::printf("link_rx: FINE_W=%d NPH=%d seed=%lu\n", fine_w, top->nph_o, seed);

  int fails = 0;
  auto fail = [&](const std::string &msg) {
    if (fails < kFailPrintMax) std::printf("FAIL %s\n", msg.c_str());
    ++fails;
  };

  // CRC-16/CCITT check value
  {
    std::vector<int> bits;
    for (const char *p = "123456789"; *p; ++p)
      for (int i = 7; i >= 0; --i) bits.push_back((*p >> i) & 1);
    if (link_model::crc16(bits) != 0x29B1) fail("model CRC check value");
  }

  Builder builder(fine_w, rng);
  build_scenario(builder, fine_w);
  Stimulus &st = builder.stim();
  st.rx_en.resize(st.cycles + 1, 1);
  if (trace) {
    for (size_t j = 0; j < st.frames.size(); ++j) {
      const Expect &e = st.frames[j];
      std::printf("frame %zu %s lead %ld window [%ld,%ld] type %d\n", j, e.name.c_str(),
                  e.lead_sample + 6, e.earliest + 6, e.deadline + 6, e.fields.type);
    }
    for (long c = 1; c < st.cycles; ++c)
      if (st.rx_en[c] != st.rx_en[c - 1]) std::printf("rx_en %d from %ld\n", st.rx_en[c], c + 6);
  }

  // Reset
  for (int i = 0; i < 6; ++i) {
    top->clk_i = 0;
    top->eval();
    top->clk_i = 1;
    top->eval();
    ctx->timeInc(1);
  }
  top->rst_ni = 1;

  size_t line_pos = 0;
  int level = 0;
  size_t frame_pos = 0;
  long stray_reports = 0, stray_edges = 0;
  uint32_t coarse_base = 0;
  size_t base_pos = 0;
  const uint32_t coarse_mask = (1u << (32 - fine_w)) - 1;
  auto coarse_sorted = st.coarse_base;

  for (long n = 0; n < st.cycles; ++n) {
    // Inputs of cycle n
    while (line_pos < st.line.size() && st.line[line_pos].sample_cycle <= n) {
      level = st.line[line_pos].level;
      ++line_pos;
    }
    while (base_pos < coarse_sorted.size() && coarse_sorted[base_pos].first <= n) {
      coarse_base = coarse_sorted[base_pos].second;
      ++base_pos;
    }
    bool en = st.rx_en[n] != 0;
    top->rx_en_i = en;
    top->line_i = level;
    top->test_en_i = 0;
    top->coarse_i = (coarse_base + static_cast<uint32_t>(n)) & coarse_mask;
    auto it = st.tdc.find(n);
    bool tdc_en = n >= link_model::kTdcLatency && st.rx_en[n - link_model::kTdcLatency];
    if (it != st.tdc.end() && tdc_en) {
      top->tdc_valid_i = 1;
      top->tdc_code_i = it->second;
    } else {
      top->tdc_valid_i = 0;
      top->tdc_code_i = static_cast<uint8_t>(rng() & ((1u << fine_w) - 1));
    }

    top->clk_i = 0;
    top->eval();

    // Outputs of cycle n
    while (frame_pos + 1 < st.frames.size() && st.frames[frame_pos + 1].attribute_at <= n)
      ++frame_pos;
    bool in_frame = !st.frames.empty() && st.frames[frame_pos].attribute_at <= n;
    if (top->edge_o) {
      if (!st.frames.empty() && st.frames[frame_pos].lead_sample <= n)
        st.frames[frame_pos].edges.push_back(n);
      else
        ++stray_edges;
    }
    if (in_frame) {
      Expect &f = st.frames[frame_pos];
      if (n == (f.lead_sample + f.earliest) / 2) f.busy_mid = top->busy_o;
    }
    if (top->done_o) {
      Seen s;
      s.cycle = n;
      s.fields.type = top->ftype_o;
      s.fields.corr_valid = top->corr_valid_o;
      s.fields.cal_follows = top->cal_follows_o;
      s.fields.seq = top->seq_o;
      s.fields.n_active = top->n_active_o;
      s.fields.cmd = top->cmd_o;
      s.fields.corr = top->corr_o;
      s.ts = top->ts_o;
      s.ts_ok = top->ts_ok_o;
      s.code_ok = top->code_ok_o;
      s.crc_ok = top->crc_ok_o;
      if (in_frame)
        st.frames[frame_pos].seen.push_back(s);
      else
        ++stray_reports;
    }

    top->clk_i = 1;
    top->eval();
    ctx->timeInc(1);
  }

  // ===========================================================================
  // Checks per frame
  // ===========================================================================

  std::map<std::string, std::pair<int, int>> tally;  // name: pass, fail
  char buf[512];
  for (size_t j = 0; j < st.frames.size(); ++j) {
    Expect &e = st.frames[j];
    std::string why;
    auto seen_str = [&](const Seen &s) {
      std::snprintf(buf, sizeof buf,
                    "type=%d cv=%d cf=%d seq=%u n=%u cmd=%04x corr=%06x ts=%08x "
                    "ts_ok=%d code_ok=%d crc_ok=%d at cycle %ld",
                    s.fields.type, s.fields.corr_valid, s.fields.cal_follows, s.fields.seq,
                    s.fields.n_active, s.fields.cmd, s.fields.corr, s.ts, s.ts_ok, s.code_ok,
                    s.crc_ok, s.cycle);
      return std::string(buf);
    };
    std::snprintf(buf, sizeof buf,
                  "type=%d cv=%d cf=%d seq=%u n=%u cmd=%04x corr=%06x ts=%08x lead=%ld "
                  "window=[%ld,%ld]",
                  e.fields.type, e.fields.corr_valid, e.fields.cal_follows, e.fields.seq,
                  e.fields.n_active, e.fields.cmd, e.fields.corr, e.ts, e.lead_sample,
                  e.earliest, e.deadline);
    std::string exp_str(buf);

    switch (e.kind) {
      case kValid:
      case kTdcMiss:
      case kCrcBad: {
        if (e.seen.size() != 1) {
          why = "expected 1 report, saw " + std::to_string(e.seen.size());
          for (auto &s : e.seen) why += " [" + seen_str(s) + "]";
          break;
        }
        const Seen &s = e.seen[0];
        bool want_ts = e.kind != kTdcMiss;
        bool want_crc = e.kind != kCrcBad;
        if (!(s.fields == e.fields)) why += "fields differ; ";
        if (s.ts_ok != want_ts) why += "ts_ok wrong; ";
        if (want_ts && s.ts_ok && s.ts != e.ts) why += "ts wrong; ";
        if (!s.code_ok) why += "code_ok low; ";
        if (s.crc_ok != want_crc) why += "crc_ok wrong; ";
        if (s.cycle < e.earliest || s.cycle > e.deadline) why += "report time; ";
        if (s.cycle != e.report_at) why += "report cycle, want " + std::to_string(e.report_at) + "; ";
        if (e.edges.size() != 1) why += "edge_o count " + std::to_string(e.edges.size()) + "; ";
        if (!e.busy_mid) why += "busy_o low mid-frame; ";
        if (!why.empty()) why += "seen " + seen_str(s);
        break;
      }
      case kCodeBad: {
        if (e.seen.size() != 1) {
          why = "expected 1 report, saw " + std::to_string(e.seen.size());
          for (auto &s : e.seen) why += " [" + seen_str(s) + "]";
          break;
        }
        const Seen &s = e.seen[0];
        if (s.code_ok) why += "code_ok high; ";
        if (!s.ts_ok) why += "ts_ok low; ";
        if (s.ts_ok && s.ts != e.ts) why += "ts wrong; ";
        if (s.cycle < e.earliest || s.cycle > e.deadline) why += "report time; ";
        if (s.cycle != e.report_at) why += "report cycle, want " + std::to_string(e.report_at) + "; ";
        if (!why.empty()) why += "seen " + seen_str(s);
        break;
      }
      case kNoReport: {
        if (!e.seen.empty()) {
          why = "expected no report, saw " + std::to_string(e.seen.size());
          for (auto &s : e.seen) why += " [" + seen_str(s) + "]";
        }
        break;
      }
      case kPartial: {
        if (e.seen.size() != 1 || e.seen[0].code_ok) {
          why = "expected 1 report with code_ok low, saw " + std::to_string(e.seen.size());
          for (auto &s : e.seen) why += " [" + seen_str(s) + "]";
        } else if (e.seen[0].cycle != e.report_at) {
          why = "report cycle, want " + std::to_string(e.report_at) + ", " + seen_str(e.seen[0]);
        }
        break;
      }
    }
    auto &t = tally[e.name];
    if (why.empty()) {
      ++t.first;
    } else {
      ++t.second;
      fail(e.name + " (" + kind_name(e.kind) + ") frame " + std::to_string(j) + ": " + why +
           " | expected " + exp_str);
    }
  }
  if (stray_reports) fail("reports outside any frame: " + std::to_string(stray_reports));
  if (stray_edges) fail("edge_o outside any frame: " + std::to_string(stray_edges));

  for (auto &t : tally) {
    std::printf("%s %-26s %5d passed %5d failed\n", t.second.second ? "FAIL" : "PASS",
                t.first.c_str(), t.second.first, t.second.second);
  }
  top->final();
  if (fails) {
    std::printf("FAIL link_rx: %d checks failed\n", fails);
    return 1;
  }
  std::printf("PASS link_rx: %zu frames, %ld cycles\n", st.frames.size(), st.cycles);
  return 0;
}
