#include "../../cluster/model/fv_cluster_model.h"

extern "C" {

// Bin width in bits 15:0 and the calibration-fallback flag in bit 16.
int tb_walk_bin_width(int cal, int cal_min, int cal_max, int bin_default) {
  bool fallback = false;
  const uint32_t bin =
      fvc::bin_width(static_cast<uint32_t>(cal), static_cast<uint32_t>(cal_min),
                     static_cast<uint32_t>(cal_max), static_cast<uint32_t>(bin_default), &fallback);
  return static_cast<int>((bin & 0xFFFF) | (fallback ? 0x10000u : 0u));
}

int tb_walk_corrected_time(int toa, int tot, int bin, int c0, int c1, int c2, int correct) {
  return fvc::corrected_time(static_cast<uint32_t>(toa), static_cast<uint32_t>(tot),
                             static_cast<uint32_t>(bin), static_cast<int16_t>(c0),
                             static_cast<int16_t>(c1), static_cast<int16_t>(c2), correct != 0);
}

}  // extern "C"
