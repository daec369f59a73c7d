// DPI glue: output rounding and saturation from the reference model
#include "../../model/cbf_model.h"
#include "svdpi.h"

extern "C" short cbf_out_pixel(long long sum, int shift, svBit* saturated) {
  bool sat = false;
  short pixel = cbf::out_pixel(sum, shift, &sat);
  *saturated = sat ? 1 : 0;
  return pixel;
}
