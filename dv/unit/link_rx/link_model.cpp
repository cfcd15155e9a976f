// =============================================================================
// link_model.cpp : frame coding, CRC and line model of the link
// =============================================================================

#include "link_model.h"

#include <cmath>

namespace link_model {

// =============================================================================
// Frame coding
// =============================================================================

int frame_bits(int type) {
  switch (type) {
    case kSync:    return kSyncBits;
    case kCalReq:  return kCalReqBits;
    case kCalResp: return kCalRespBits;
    default:       return kSyncBits;
  }
}

uint16_t crc16(const std::vector<int> &bits) {
  uint16_t crc = 0xFFFF;
  for (int b : bits) {
    int feedback = ((crc >> 15) & 1) ^ (b & 1);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

static void put(std::vector<int> &bits, uint32_t value, int width) {
  for (int i = width - 1; i >= 0; --i) bits.push_back((value >> i) & 1);
}

static uint32_t get(const std::vector<int> &bits, size_t &pos, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    int b = pos < bits.size() ? bits[pos] : 0;
    value = (value << 1) | static_cast<uint32_t>(b);
    ++pos;
  }
  return value;
}

std::vector<int> encode(const Frame &f, unsigned preamble, uint16_t crc_xor) {
  std::vector<int> body;
  int flags = (f.corr_valid ? 2 : 0) | (f.cal_follows ? 1 : 0);
  put(body, static_cast<uint32_t>(f.type), 2);
  put(body, static_cast<uint32_t>(flags), 2);
  put(body, f.seq, 8);
  if (f.type == kSync || f.type == kReserved) {
    put(body, f.n_active, 6);
    put(body, f.cmd, 16);
  }
  if (f.type == kSync || f.type == kCalResp || f.type == kReserved) {
    put(body, f.corr, 24);
  }
  uint16_t crc = crc16(body) ^ crc_xor;

  std::vector<int> bits;
  put(bits, preamble, 4);
  bits.insert(bits.end(), body.begin(), body.end());
  put(bits, crc, 16);
  return bits;
}

Report decode(const std::vector<int> &bits) {
  Report r;
  size_t pos = 4;
  r.type = static_cast<int>(get(bits, pos, 2));
  int flags = static_cast<int>(get(bits, pos, 2));
  r.seq = static_cast<uint8_t>(get(bits, pos, 8));
  if (r.type == kSync) {
    r.corr_valid  = (flags >> 1) & 1;
    r.cal_follows = flags & 1;
    r.n_active = static_cast<uint8_t>(get(bits, pos, 6));
    r.cmd = static_cast<uint16_t>(get(bits, pos, 16));
  }
  if (r.type == kSync || r.type == kCalResp) {
    r.corr = get(bits, pos, 24);
  }
  return r;
}

bool malformed(const std::vector<int> &bits) {
  size_t pos = 0;
  uint32_t preamble = get(bits, pos, 4);
  if (preamble != 0xB) return true;
  Report r = decode(bits);
  if (r.type == kReserved) return true;
  if (r.type == kSync) {
    if (r.n_active < 1 || r.n_active > 32) return true;
    bool cmd_valid = (r.cmd >> 15) & 1;
    int n_new = (r.cmd >> 8) & 0x3F;
    if (cmd_valid && (n_new < 1 || n_new > 32)) return true;
  }
  return false;
}

// =============================================================================
// Line model
// =============================================================================

std::vector<int> chips(const std::vector<int> &bits) {
  std::vector<int> levels;
  for (int b : bits) {
    levels.push_back(b ? 1 : 0);
    levels.push_back(b ? 0 : 1);
  }
  return levels;
}

long cycle_of(double t_fs) {
  return static_cast<long>(std::floor(t_fs / kClockFs));
}

double frac_of(double t_fs) {
  double cycles = t_fs / kClockFs;
  return cycles - std::floor(cycles);
}

int code_of(double t_fs, int fine_w) {
  int code = static_cast<int>(std::floor(frac_of(t_fs) * (1 << fine_w)));
  return code >= (1 << fine_w) ? (1 << fine_w) - 1 : code;
}

std::vector<Transition> transitions(const std::vector<int> &chip_levels,
                                    double t0_fs, double chip_fs,
                                    double jitter_fs, std::mt19937_64 &rng) {
  std::normal_distribution<double> jitter(0.0, jitter_fs);
  std::vector<Transition> out;
  int level = 0;
  for (size_t i = 0; i <= chip_levels.size(); ++i) {
    int next = i < chip_levels.size() ? chip_levels[i] : 0;
    if (next != level) {
      double t = t0_fs + chip_fs * static_cast<double>(i);
      if (i > 0 && jitter_fs > 0.0) t += jitter(rng);
      out.push_back({t, next, cycle_of(t)});
      level = next;
    }
  }
  return out;
}

}  // namespace link_model
