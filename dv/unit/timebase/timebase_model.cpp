// =============================================================================
// timebase_model.cpp : reference carrier, records and phase steps
// =============================================================================

#include "timebase_model.h"

namespace timebase_model {

bool RefCarrier::align(const Record& first, uint64_t p) {
  zq_ = 0;
  pidx_ = 0;
  for (int k = 0; k < 64; ++k) {
    if (static_cast<uint32_t>(zq_ >> 24) == first.z_cur) {
      next(p);
      return true;
    }
    zq_ += static_cast<int64_t>(p);
    pidx_ = (pidx_ + 1) % m_;
  }
  return false;
}

Record RefCarrier::current(uint64_t p) const {
  Record r;
  r.z_cur = static_cast<uint32_t>(cur_zq_ >> 24);
  r.z_next = static_cast<uint32_t>((cur_zq_ + static_cast<int64_t>(p)) >> 24);
  r.p_int = static_cast<uint32_t>(p >> 24);
  r.pidx = cur_pidx_;
  r.boundary = cur_pidx_ == 0;
  return r;
}

Record RefCarrier::next(uint64_t p) {
  cur_zq_ = zq_;
  cur_pidx_ = pidx_;
  Record r;
  r.z_cur = static_cast<uint32_t>(zq_ >> 24);
  r.z_next = static_cast<uint32_t>((zq_ + static_cast<int64_t>(p)) >> 24);
  r.p_int = static_cast<uint32_t>(p >> 24);
  r.pidx = pidx_;
  r.boundary = pidx_ == 0;
  zq_ += static_cast<int64_t>(p);
  pidx_ = (pidx_ + 1) % m_;
  return r;
}

}  // namespace timebase_model
