// DPI glue of the interpolation array test: the model's delay, filter and weight steps

#include <cstdint>

#include "../../model/cbf_model.h"

extern "C" int tb_t16(int base, int rx) { return cbf::t16(base, uint32_t(rx)); }

extern "C" int tb_interp(int s0, int s1, int s2, int s3, int h0, int h1, int h2, int h3) {
  const int32_t s[4] = {s0, s1, s2, s3};
  const int16_t h[4] = {int16_t(h0), int16_t(h1), int16_t(h2), int16_t(h3)};
  return cbf::interp(s, h);
}

extern "C" int tb_contrib(int y, int w) { return cbf::contrib(y, uint32_t(w)); }
