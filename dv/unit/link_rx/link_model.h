// =============================================================================
// link_model.h : frame coding, CRC and line model of the link
// =============================================================================

#ifndef LINK_MODEL_H
#define LINK_MODEL_H

#include <cstdint>
#include <random>
#include <vector>

namespace link_model {

// =============================================================================
// Constants
// =============================================================================

constexpr double kClockFs     = 1.0e15 / 480.0e6;
constexpr int    kChipCycles  = 6;
constexpr int    kBitCycles   = 12;
constexpr int    kMinGapBits  = 2;
constexpr int    kTdcLatency  = 2;
constexpr int    kSyncBits    = 78;
constexpr int    kCalReqBits  = 32;
constexpr int    kCalRespBits = 56;

enum FrameType { kSync = 0, kCalReq = 1, kCalResp = 2, kReserved = 3 };

// =============================================================================
// Frame fields
// =============================================================================

struct Frame {
  int      type        = kSync;
  bool     corr_valid  = false;
  bool     cal_follows = false;
  uint8_t  seq         = 0;
  uint8_t  n_active    = 1;
  uint16_t cmd         = 0;
  uint32_t corr        = 0;
};

// Report fields as the receiver gives them (absent fields zero)
struct Report {
  int      type        = 0;
  bool     corr_valid  = false;
  bool     cal_follows = false;
  uint8_t  seq         = 0;
  uint8_t  n_active    = 0;
  uint16_t cmd         = 0;
  uint32_t corr        = 0;
  bool operator==(const Report &o) const {
    return type == o.type && corr_valid == o.corr_valid &&
           cal_follows == o.cal_follows && seq == o.seq &&
           n_active == o.n_active && cmd == o.cmd && corr == o.corr;
  }
};

int frame_bits(int type);
uint16_t crc16(const std::vector<int> &bits);

// Bits of a frame, MSB first, CRC appended
std::vector<int> encode(const Frame &f, unsigned preamble = 0xB,
                        uint16_t crc_xor = 0);

// Fields as a receiver reads them back from a bit string
Report decode(const std::vector<int> &bits);

bool malformed(const std::vector<int> &bits);

// =============================================================================
// Line model
// =============================================================================

// One line transition in femtoseconds
struct Transition {
  double t_fs;
  int    level;
  long   sample_cycle;  // first cycle whose input holds the new level
};

// Chip levels of a bit string, two per bit
std::vector<int> chips(const std::vector<int> &bits);

// Transitions of a chip sequence sent from t0 with the given chip time
std::vector<Transition> transitions(const std::vector<int> &chip_levels,
                                    double t0_fs, double chip_fs,
                                    double jitter_fs, std::mt19937_64 &rng);

long   cycle_of(double t_fs);
double frac_of(double t_fs);
int    code_of(double t_fs, int fine_w);

}  // namespace link_model

#endif
