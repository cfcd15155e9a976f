// =============================================================================
// frame_codec.h : link frames, CRC-16 and Manchester chips
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace vp {

// Frame types and lengths
enum FrameType : unsigned { kSync = 0, kCalReq = 1, kCalResp = 2, kReserved = 3 };

constexpr unsigned kSyncBits = 78;
constexpr unsigned kCalReqBits = 32;
constexpr unsigned kCalRespBits = 56;
constexpr unsigned kChipCycles = 6;
constexpr unsigned kBitCycles = 12;

struct Frame {
  unsigned preamble = 0xB;
  unsigned type = kSync;
  bool corr_valid = false;
  bool cal_follows = false;
  unsigned seq = 0;
  unsigned n_active = 1;
  bool cmd_valid = false;
  unsigned cmd_rsvd = 0;
  unsigned cmd_n_new = 0;
  unsigned cmd_apply_seq = 0;
  uint32_t corr = 0;
};

// Receive classes in order of precedence
enum RxClass : unsigned { kRxOk = 0, kRxTdcMiss, kRxCodeErr, kRxCrcErr };

struct Decoded {
  RxClass cls = kRxOk;
  Frame frame;
  unsigned nbits = 0;
  unsigned detect_bits = 0;  // bits received when the class becomes known
  bool malformed = false;
};

uint16_t crc16_bits(const std::vector<uint8_t>& bits, size_t first, size_t count);
uint16_t crc16_bytes(const uint8_t* data, size_t len);
unsigned frame_length(unsigned type);
std::vector<uint8_t> encode_bits(const Frame& frame);
std::vector<uint8_t> manchester(const std::vector<uint8_t>& bits);

// Decode the chips a receiver saw; chips past the end of the vector are low
Decoded decode_chips(const std::vector<uint8_t>& chips, bool tdc_ok, bool partial);

}  // namespace vp
