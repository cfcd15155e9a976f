// =============================================================================
// frame_codec.cpp : link frames, CRC-16 and Manchester chips
// =============================================================================
#include "frame_codec.h"

#include <algorithm>

namespace vp {

namespace {

void put(std::vector<uint8_t>& bits, uint32_t value, unsigned width) {
  for (int b = static_cast<int>(width) - 1; b >= 0; --b) bits.push_back((value >> b) & 1u);
}

uint32_t get(const std::vector<uint8_t>& bits, size_t& pos, unsigned width) {
  uint32_t value = 0;
  for (unsigned b = 0; b < width; ++b) value = (value << 1) | bits[pos++];
  return value;
}

}  // namespace

// =============================================================================
// CRC-16/CCITT, polynomial 0x1021, init 0xFFFF, no reflection
// =============================================================================

uint16_t crc16_bits(const std::vector<uint8_t>& bits, size_t first, size_t count) {
  uint16_t crc = 0xFFFF;
  for (size_t i = first; i < first + count; ++i) {
    const unsigned feedback = ((crc >> 15) & 1u) ^ (bits[i] & 1u);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint16_t crc16_bytes(const uint8_t* data, size_t len) {
  std::vector<uint8_t> bits;
  for (size_t i = 0; i < len; ++i) put(bits, data[i], 8);
  return crc16_bits(bits, 0, bits.size());
}

unsigned frame_length(unsigned type) {
  switch (type) {
    case kSync: return kSyncBits;
    case kCalReq: return kCalReqBits;
    case kCalResp: return kCalRespBits;
    default: return 0;
  }
}

// =============================================================================
// Encoder
// =============================================================================

std::vector<uint8_t> encode_bits(const Frame& frame) {
  std::vector<uint8_t> bits;
  put(bits, frame.preamble, 4);
  put(bits, frame.type, 2);
  put(bits, (frame.corr_valid ? 2u : 0u) | (frame.cal_follows ? 1u : 0u), 2);
  put(bits, frame.seq, 8);
  if (frame.type == kSync) {
    put(bits, frame.n_active, 6);
    put(bits, frame.cmd_valid ? 1u : 0u, 1);
    put(bits, frame.cmd_rsvd, 1);
    put(bits, frame.cmd_n_new, 6);
    put(bits, frame.cmd_apply_seq, 8);
  }
  if (frame.type == kSync || frame.type == kCalResp) put(bits, frame.corr, 24);
  const uint16_t crc = crc16_bits(bits, 4, bits.size() - 4);
  put(bits, crc, 16);
  return bits;
}

std::vector<uint8_t> manchester(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> chips;
  chips.reserve(bits.size() * 2);
  for (uint8_t b : bits) {
    chips.push_back(b ? 1 : 0);
    chips.push_back(b ? 0 : 1);
  }
  return chips;
}

// =============================================================================
// Decoder
// =============================================================================

Decoded decode_chips(const std::vector<uint8_t>& chips, bool tdc_ok, bool partial) {
  Decoded out;
  std::vector<uint8_t> bits;
  bool violation = partial;

  // Chip pairs to bits until the length implied by the type is known
  auto chip_at = [&](size_t i) -> unsigned { return i < chips.size() ? chips[i] : 0u; };
  size_t want = 6;
  unsigned first_violation = partial ? 0u : ~0u;
  for (size_t b = 0; b < want; ++b) {
    const unsigned first = chip_at(2 * b);
    const unsigned second = chip_at(2 * b + 1);
    if (first == second) {
      violation = true;
      first_violation = std::min<unsigned>(first_violation, static_cast<unsigned>(b));
    }
    bits.push_back(first ? 1 : 0);
    if (b == 5) {
      const unsigned type = (bits[4] << 1) | bits[5];
      const unsigned len = frame_length(type);
      want = len ? len : 6;
    }
  }
  out.nbits = static_cast<unsigned>(want);

  // Fields
  size_t pos = 0;
  Frame& f = out.frame;
  f.preamble = get(bits, pos, 4);
  f.type = get(bits, pos, 2);
  if (f.type != kReserved) {
    const unsigned flags = get(bits, pos, 2);
    f.corr_valid = (flags & 2u) != 0;
    f.cal_follows = (flags & 1u) != 0;
    f.seq = get(bits, pos, 8);
    if (f.type == kSync) {
      f.n_active = get(bits, pos, 6);
      f.cmd_valid = get(bits, pos, 1) != 0;
      f.cmd_rsvd = get(bits, pos, 1);
      f.cmd_n_new = get(bits, pos, 6);
      f.cmd_apply_seq = get(bits, pos, 8);
    }
    if (f.type == kSync || f.type == kCalResp) f.corr = get(bits, pos, 24);
  }

  // Malformed frames count as code violations, known at the end of the field
  unsigned malformed_at = ~0u;
  if (f.preamble != 0xB) {
    malformed_at = 4;
  } else if (f.type == kReserved) {
    malformed_at = 6;
  } else if (f.type == kSync && (f.n_active < 1 || f.n_active > 32)) {
    malformed_at = 22;
  } else if (f.type == kSync && f.cmd_valid && (f.cmd_n_new < 1 || f.cmd_n_new > 32)) {
    malformed_at = 30;
  }
  const bool malformed = malformed_at != ~0u;
  out.malformed = malformed;
  out.detect_bits = std::min(out.nbits, std::min(malformed_at, first_violation == ~0u ? ~0u : first_violation + 1));

  bool crc_bad = false;
  if (f.type != kReserved) {
    const size_t payload = out.nbits - 16;
    size_t crc_pos = payload;
    const uint16_t rx_crc = static_cast<uint16_t>(get(bits, crc_pos, 16));
    crc_bad = rx_crc != crc16_bits(bits, 4, payload - 4);
  }

  if (!tdc_ok) {
    out.cls = kRxTdcMiss;
  } else if (violation || malformed) {
    out.cls = kRxCodeErr;
  } else if (crc_bad) {
    out.cls = kRxCrcErr;
  } else {
    out.cls = kRxOk;
  }
  return out;
}

}  // namespace vp
