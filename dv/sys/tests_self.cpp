// =============================================================================
// tests_self.cpp : harness and model checked on themselves
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <random>
#include <vector>

#include "../model/loop_model.h"
#include "testbench.h"

namespace vp {

namespace {

// =============================================================================
// CRC, encoder and decoder
// =============================================================================

void selftest_codec(Env& env) {
  const uint8_t check[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  const uint16_t crc = crc16_bytes(check, sizeof(check));
  CHECK(crc == 0x29B1, "CRC check value 0x%04x, expected 0x29B1", crc);

  // Frame lengths
  Frame f;
  CHECK(encode_bits(f).size() == kSyncBits, "SYNC length %zu", encode_bits(f).size());
  f.type = kCalReq;
  CHECK(encode_bits(f).size() == kCalReqBits, "CAL_REQ length %zu", encode_bits(f).size());
  f.type = kCalResp;
  CHECK(encode_bits(f).size() == kCalRespBits, "CAL_RESP length %zu", encode_bits(f).size());

  // Round trip and error classes
  unsigned cases = 0;
  for (unsigned n = 0; n < 2000; ++n) {
    Frame s;
    s.type = kSync;
    s.corr_valid = env.rng() & 1;
    s.seq = env.rng() & 0xFF;
    s.n_active = 1 + env.rng() % 32;
    s.cmd_valid = env.rng() & 1;
    s.cmd_n_new = 1 + env.rng() % 32;
    s.cmd_apply_seq = env.rng() & 0xFF;
    s.corr = env.rng() & 0xFFFFFF;
    auto chips = manchester(encode_bits(s));
    CHECK(chips[0] == 1, "frame does not open with a high chip");
    Decoded d = decode_chips(chips, true, false);
    CHECK(d.cls == kRxOk && d.frame.seq == s.seq && d.frame.corr == s.corr && d.frame.n_active == s.n_active,
          "round trip of frame %u", n);

    // One chip flipped: code violation
    auto one = chips;
    const unsigned bit = 8 + env.rng() % 70;
    one[2 * bit + (env.rng() & 1)] ^= 1;
    CHECK(decode_chips(one, true, false).cls == kRxCodeErr, "single chip error not a code violation");

    // Both chips of a payload bit: CRC error
    auto two = chips;
    const unsigned pbit = 38 + env.rng() % 24;
    two[2 * pbit] ^= 1;
    two[2 * pbit + 1] ^= 1;
    const Decoded dd = decode_chips(two, true, false);
    CHECK(dd.cls == kRxCrcErr, "bit error in the correction not a CRC error (class %u)", dd.cls);

    // Missing TDC report has precedence
    CHECK(decode_chips(one, false, false).cls == kRxTdcMiss, "TDC miss precedence");

    // Truncation
    auto cut = chips;
    cut.resize(2 * (10 + env.rng() % 60));
    CHECK(decode_chips(cut, true, false).cls == kRxCodeErr, "truncated frame not a code violation");
    cases += 5;
  }

  // Malformed frames
  Frame bad;
  bad.n_active = 0;
  CHECK(decode_chips(manchester(encode_bits(bad)), true, false).cls == kRxCodeErr, "active count 0");
  bad.n_active = 33;
  CHECK(decode_chips(manchester(encode_bits(bad)), true, false).cls == kRxCodeErr, "active count 33");
  bad.n_active = 4;
  bad.cmd_valid = true;
  bad.cmd_n_new = 0;
  CHECK(decode_chips(manchester(encode_bits(bad)), true, false).cls == kRxCodeErr, "command N 0");
  bad.cmd_n_new = 4;
  bad.preamble = 0x9;
  CHECK(decode_chips(manchester(encode_bits(bad)), true, false).cls == kRxCodeErr, "preamble 1001");
  bad.preamble = 0xB;
  bad.type = kReserved;
  CHECK(decode_chips(manchester(encode_bits(bad)), true, false).cls == kRxCodeErr, "type 3");
  report.figure("codec_cases", cases + 5, "cases");
}

// =============================================================================
// Master and link decoded by an edge-interval receiver
// =============================================================================

void selftest_link(Env& env) {
  unsigned frames = 0;
  double worst_lead = 0;
  for (double rx_ppm : {-200.0, 0.0, 200.0}) {
    Master master(rx_ppm > 0 ? -0.0 : 0.0, 480, 8, 5000000);
    MasterLink link(master, 17.3e6, 200e3, env.rng());
    link.hook = [&](unsigned j, FramePlan& p) {
      p.frame.corr = (j * 7919u) & 0xFFFFFF;
      p.frame.cmd_valid = j & 1;
      p.frame.cmd_n_new = 1 + j % 32;
      p.frame.cmd_apply_seq = j & 0xFF;
    };
    const double rx_chip = kChipCycles * kNominalCycleFs / (1.0 + rx_ppm * 1e-6);
    link.generate_until(static_cast<int64_t>(master.frame_zero_fs(12)));
    for (const LinkFrame& lf : link.line.frames) {
      // Chip counts from the intervals between transitions, measured on the receiver's clock
      std::vector<uint8_t> chips;
      const Transition* prev = nullptr;
      for (const Transition& tr : link.line.transitions) {
        if (tr.frame != static_cast<int>(&lf - &link.line.frames[0])) continue;
        if (prev) {
          const double chips_between = (tr.t - prev->t) / rx_chip;
          const int n = static_cast<int>(std::lround(chips_between));
          for (int c = 0; c < n; ++c) chips.push_back(prev->level ? 1 : 0);
        }
        prev = &tr;
      }
      chips.push_back(0);  // closing low chip merges with idle
      if (chips.size() % 2) chips.push_back(0);
      const Decoded d = decode_chips(chips, true, false);
      CHECK(d.cls == kRxOk, "link frame %u decodes with class %u at %g ppm", lf.index, d.cls, rx_ppm);
      CHECK(d.frame.corr == lf.plan.frame.corr, "link frame %u correction", lf.index);
      CHECK(lf.plan.frame.corr == ((lf.index * 7919u) & 0xFFFFFF), "hook applied");
      const double nominal = master.frame_zero_fs(lf.index) + link.delay_fs;
      worst_lead = std::max(worst_lead, std::fabs(lf.lead_fs - nominal));
      ++frames;
    }
    CHECK(link.hop_correction() == static_cast<uint32_t>(std::llround(17.3e6 / (kNominalCycleFs / 128))),
          "hop correction %u", link.hop_correction());
  }
  CHECK(worst_lead < 1.2e6, "leading edge %.0f fs from its nominal time", worst_lead);
  report.figure("link_frames_decoded", frames, "frames");
  report.figure("link_lead_jitter_peak", worst_lead / 1e3, "ps");
}

// =============================================================================
// Servo arithmetic closed around an ideal time base
// =============================================================================

// The gain table against the formulas of section 5.3, then the phase step,
// the frequency step and the acquire steps closed around an ideal time base
// whose new word applies from period d after the boundary, d above M
// included. After the step of fit index j the carrier must predict frame
// j + 1 where the least-squares line through the timestamps of frames 1 and
// 3 to j does.
void selftest_fit(Env& env) {
  double table_worst = 0;
  for (unsigned j = kFitFirst; j <= kFitLast; ++j) {
    std::vector<double> x = {1.0};
    for (unsigned i = 3; i <= j; ++i) x.push_back(i);
    double mean = 0, sxx = 0;
    for (double v : x) mean += v / static_cast<double>(x.size());
    for (double v : x) sxx += (v - mean) * (v - mean);
    const double a = 1.0 / static_cast<double>(x.size()) + (j - mean) * (j - mean) / sxx;
    const double b = (j - mean) / sxx;
    const FitGains g = fit_gains(j);
    table_worst = std::max({table_worst, std::fabs(g.a - a * 131072.0), std::fabs(g.b - b * 524288.0)});
  }
  CHECK(table_worst <= 0.5, "A_j or B_j lies %.3f from 2^17·a_j or 2^19·b_j", table_worst);
  CHECK(fit_gains(4).a == 93623 && fit_gains(4).b == 149797, "A_4 = %u and B_4 = %u, 93,623 and 149,797 expected",
        fit_gains(4).a, fit_gains(4).b);
  CHECK(fit_gains(60).a == fit_gains(48).a && fit_gains(60).b == fit_gains(48).b, "j above 48 is taken as 48");
  CHECK(frame_recip(1) == (1u << 17) && frame_recip(256) == (1u << 17) && frame_recip(9) == 233017,
        "R(M) of 1, 256 or 9 is %u, %u, %u", frame_recip(1), frame_recip(256), frame_recip(9));
  report.figure("fit_table_worst", table_worst, "LSB");

  const unsigned fine_w = 5;
  const unsigned period_w = 13 + fine_w + 24;
  const int64_t one = 1 << fine_w;
  const int64_t p_nom_fine = 480 * one;
  const uint64_t p_nom = uint64_t{static_cast<uint64_t>(p_nom_fine)} << 24;
  const Gain recip{139810, 8 + fine_w};
  const uint32_t corr = 20000 * 128;  // c_f moves by some 64 fine steps at 100 ppm
  const unsigned frames = 40;
  std::normal_distribution<double> noise(0.0, 3.0);
  double worst = 0, worst_quiet = 0;
  const std::pair<unsigned, int64_t> cases[] = {{16, 4}, {16, 17}, {9, 7}, {9, 14}, {221, 4}, {2, 3}, {1, 2}};
  for (const auto& c : cases) {
    const unsigned m = c.first;
    const int64_t d = c.second;
    for (int ppm : {-100, 30, 100}) {
      const double master_frame = static_cast<double>(m) * p_nom_fine * (1 + ppm * 1e-6);
      const double t0 = 54321.37;
      const double c_true = static_cast<double>(corr_to_fine(corr, 0, fine_w));
      for (int quiet = 0; quiet < 2; ++quiet) {
        std::vector<double> ts(frames + 2);
        for (unsigned j = 1; j <= frames + 1; ++j) {
          ts[j] = std::floor(t0 + j * master_frame + c_true + (quiet ? 0.0 : noise(env.rng)));
        }
        ServoState st;
        st.period = p_nom;
        std::vector<std::pair<int64_t, uint64_t>> schedule = {{0, p_nom}};  // first period of each word
        auto word_at = [&](int64_t k) {
          uint64_t word = p_nom;
          for (const auto& e : schedule) {
            if (e.first <= k) word = e.second;
          }
          return word;
        };
        int64_t zq = 0;  // boundary of frame j, 24 fraction bits
        int32_t carry = 0;
        for (unsigned j = 1; j <= frames; ++j) {
          const int64_t s = static_cast<int64_t>(j) * m;
          ServoResult r = phase_error(static_cast<uint32_t>(static_cast<int64_t>(ts[j])), corr, st.freq_est,
                                      static_cast<uint32_t>(zq >> 24), fine_w);
          r.e_full += carry;
          carry = 0;

          // The carrier's error against the fit of the frames before
          if (j >= 4) {
            std::vector<double> x = {1.0};
            for (unsigned i = 3; i < j; ++i) x.push_back(i);
            double mx = 0, my = 0;
            for (double v : x) {
              mx += v / static_cast<double>(x.size());
              my += ts[static_cast<size_t>(v)] / static_cast<double>(x.size());
            }
            double sxy = 0, sxx = 0;
            for (double v : x) {
              sxy += (v - mx) * (ts[static_cast<size_t>(v)] - my);
              sxx += (v - mx) * (v - mx);
            }
            const double predicted = my + sxy / sxx * (j - mx);
            const double diff = std::fabs(r.e_full - (ts[j] - predicted));
            worst = std::max(worst, diff);
            if (quiet) worst_quiet = std::max(worst_quiet, diff);
            if (std::getenv("VP_TRACE") && diff > 1.5) {
              report.info("M %u, d %lld, %d ppm, quiet %d, j %u: e_full %d, fit %.2f", m,
                          static_cast<long long>(d), ppm, quiet, j, r.e_full, ts[j] - predicted);
            }
          }

          // Phase step, A, frequency step, acquire steps
          int64_t step = 0;
          if (j == 1) {
            zq += int64_t{r.e_full} << 24;
          } else if (j >= 3) {
            StepInputs in;
            in.corr = corr;
            in.e_full = r.e_full;
            in.c_f = r.c_f;
            in.frequency = j == 3;
            in.j = j;
            in.m = m;
            in.d = d;
            in.p_nom = p_nom;
            in.i_max = 0x20000000;
            in.recip = recip;
            in.period_w = period_w;
            in.fine_w = fine_w;
            const StepResult result = fit_step(st, in);
            step = result.step;
            carry = result.carry;
            schedule.push_back({s + d, st.period});
          }
          for (int64_t k = s; k < s + m; ++k) zq += static_cast<int64_t>(word_at(k));
          zq += step << 24;
        }
      }
    }
  }
  report.figure("fit_step_worst_diff", worst, "fine steps");
  report.figure("fit_step_worst_diff_quiet", worst_quiet, "fine steps");
  CHECK(worst <= 4, "the acquisition steps depart from the least-squares fit by %.2f fine steps", worst);
}

void selftest_loop(Env& env) {
  (void)env;
  const unsigned fine_w = 5;
  const unsigned period_w = 13 + fine_w + 24;
  const int64_t one = 1 << fine_w;
  const uint64_t p_nom = uint64_t{480 * one} << 24;
  const Gain kp{0x31EB8, 25}, ki{0x28F5C, 30}, recip{139810, 8 + fine_w};
  const unsigned m = 16;
  const int d = 3;

  // Master period 30 ppm longer than nominal, in local fine steps
  const double master_period = 480.0 * one * (1 + 30e-6);
  ServoState st;
  st.period = p_nom;
  st.integ = std::llround((master_period - 480.0 * one) * (1 << 24));
  st.period = p_nom + static_cast<uint64_t>(st.integ);

  // Local valley accumulator with 24 fraction bits, master frame zeros exact
  int64_t zq = 0;
  double master_zero = 0;
  uint64_t word_prev = st.period;
  std::vector<double> measured;
  const int step_frame = 20;
  const double step = 6.0 * one;
  for (int k = 0; k < 160; ++k) {
    if (k == step_frame) master_zero += step;
    const uint32_t ts = static_cast<uint32_t>(std::floor(master_zero + 200.0));
    const ServoResult r = phase_error(ts, static_cast<uint32_t>(200 * 128 / one), st.freq_est,
                                      static_cast<uint32_t>(zq >> 24), fine_w);
    measured.push_back(r.e_full);
    servo_update(st, r.e, kp, ki, p_nom, 0x20000000, recip, period_w);
    zq += static_cast<int64_t>(word_prev) * d + static_cast<int64_t>(st.period) * (m - d);
    word_prev = st.period;
    master_zero += master_period * m;
  }

  // Compare with the linear loop model
  LoopParams lp;
  lp.kp = kp.mant / std::pow(2.0, kp.shift);
  lp.ki = ki.mant / std::pow(2.0, ki.shift);
  lp.m = m;
  lp.d = d;
  std::vector<double> impulse(140, 0.0);
  impulse[0] = step;
  const std::vector<double> linear = loop_response(lp, impulse);
  double worst = 0;
  for (size_t i = 0; i < linear.size(); ++i) {
    const double got = measured[step_frame + i] - measured[step_frame - 1];
    worst = std::max(worst, std::fabs(got - linear[i]));
  }
  CHECK(std::fabs(measured[step_frame - 1]) <= 2, "steady error %g before the step", measured[step_frame - 1]);
  CHECK(worst <= 3, "bit-exact servo differs from the loop model by %.2f fine steps", worst);
  report.figure("loop_model_worst_diff", worst, "fine steps");

  // Acquisition steps against a least-squares fit in doubles
  selftest_fit(env);

  // Arithmetic corner cases
  CHECK(corr_to_fine(0, 0, 5) == 0, "zero correction");
  CHECK(corr_to_fine(4, 0, 5) == 1, "4/4 is one fine step");
  CHECK(corr_to_fine(3, 0, 5) == 0 && corr_to_fine(7, 0, 5) == 1, "rounded down");
  CHECK(gain_term({0x20000, 23}, -1) == -(int64_t{0x20000} << 1), "negative gain term");
  CHECK(gain_term({0x28F5C, 30}, -1) == -2622, "floor of negative right shift %lld",
        static_cast<long long>(gain_term({0x28F5C, 30}, -1)));
  CHECK(saturate(1 << 20, 18) == (1 << 17) - 1, "18-bit saturation");
}

// =============================================================================
// Modulator clamps keep the legs apart
// =============================================================================

void selftest_pulse(Env& env) {
  unsigned periods = 0;
  unsigned bad = 0;
  for (unsigned fine_w : {4u, 5u, 6u}) {
    const int64_t one = 1 << fine_w;
    const int64_t t = 480 * one;
    for (unsigned run = 0; run < 600; ++run) {
      PhaseModulator mod(fine_w);
      auto pick_setting = [&](PhaseSetting& s) {
        do {
          s.dt_h = static_cast<int64_t>(env.rng() % (40 * one));
          s.dt_l = static_cast<int64_t>(env.rng() % (40 * one));
          s.min_pulse = static_cast<int64_t>(env.rng() % (30 * one));
        } while (std::max<int64_t>(s.dt_h, one) + std::max<int64_t>(s.dt_l, one) +
                     2 * std::max<int64_t>(s.min_pulse, 2 * one) >= t / 2);
      };
      PhaseSetting s;
      pick_setting(s);
      s.sawtooth = env.rng() & 1;
      const bool changes = run % 2;
      std::vector<LegEdge> out;
      std::vector<int64_t> minp_at;
      int64_t v = 1000 * one;
      mod.start(v, v + t, t, s, out);
      for (unsigned k = 0; k < 40; ++k) {
        const unsigned pick = env.rng() % 6;
        s.duty = pick == 0   ? 0
                 : pick == 1 ? 0xFFFF
                 : pick == 2 ? static_cast<unsigned>(env.rng() % 800)
                             : static_cast<unsigned>(env.rng() & 0xFFFF);
        if (changes && env.rng() % 6 == 0) s.sawtooth = !s.sawtooth;
        if (changes && env.rng() % 6 == 0) pick_setting(s);
        const int64_t step = (env.rng() % 10 == 0) ? t / 64 : 0;
        const int64_t ti = t + static_cast<int64_t>(env.rng() % 15) - 7 - step;
        mod.period(v, v + ti, t, s, out);
        v += ti;
        ++periods;
      }

      // Replay the legs: never on together, every on-time at least the smallest MINP in use
      const int64_t floor_minp = 2 * one;
      std::stable_sort(out.begin(), out.end(), [](const LegEdge& a, const LegEdge& b) { return a.t < b.t; });
      bool on[2] = {false, false};
      int64_t changed[2] = {0, 0};
      for (const LegEdge& e : out) {
        if (e.level && on[1 - e.leg]) ++bad;
        if (e.level == on[e.leg]) continue;
        if (!e.level && e.t - changed[e.leg] < floor_minp) ++bad;
        on[e.leg] = e.level;
        changed[e.leg] = e.t;
      }
    }
  }
  CHECK(bad == 0, "%u modulator invariant violations", bad);
  report.figure("pulse_model_periods", periods, "periods");
}

Register r1("selftest_codec", selftest_codec);
Register r2("selftest_link", selftest_link);
Register r3("selftest_loop", selftest_loop);
Register r4("selftest_pulse", selftest_pulse);

}  // namespace

}  // namespace vp
