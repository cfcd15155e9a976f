// =============================================================================
// timebase_model.h : reference carrier, records and phase steps
// =============================================================================

#ifndef TIMEBASE_MODEL_H
#define TIMEBASE_MODEL_H

#include <cstdint>

namespace timebase_model {

struct Record {
  uint32_t z_cur = 0;
  uint32_t z_next = 0;
  uint32_t p_int = 0;
  unsigned pidx = 0;
  bool boundary = false;
};

// Z(k) with 24 fraction bits, one record per period
class RefCarrier {
 public:
  RefCarrier(unsigned fine_w, unsigned m) : fine_w_(fine_w), m_(m ? m : 256) {}

  // Aligns on a record, which must lie on the lattice of Z(0) = 0 at period word p
  bool align(const Record& first, uint64_t p);

  // The record of the next period, with the staged word p
  Record next(uint64_t p);

  // The period last recorded again, as the first record after a step may give it
  Record current(uint64_t p) const;

  // Phase step of e fine steps: the carrier moves with its fraction kept, the
  // period in progress included
  void step(int32_t e) {
    zq_ += static_cast<int64_t>(e) * (int64_t{1} << 24);
    cur_zq_ += static_cast<int64_t>(e) * (int64_t{1} << 24);
  }

  int64_t z_next_int() const { return zq_ >> 24; }

 private:
  unsigned fine_w_;
  unsigned m_;
  int64_t zq_ = 0;  // Z of the next record's period
  unsigned pidx_ = 0;
  int64_t cur_zq_ = 0;  // Z of the period last recorded
  unsigned cur_pidx_ = 0;
};

}  // namespace timebase_model

#endif
