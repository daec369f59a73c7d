// DPI glue of the interpolation array test: the model's delay, coefficient, filter and weight steps

#include <cstdint>

#include "../../model/cbf_model.h"

namespace {

// The coefficient tables of both banks as the testbench last wrote them
int16_t coef_table[2][cbf::kCoefSets][cbf::kNumTaps];

}  // namespace

extern "C" void tb_set_coef(int bank, int set, int tap, int value) {
  coef_table[bank & 1][set][tap] = int16_t(value);
}

extern "C" int tb_phase_coef(int bank, int phase, int tap) {
  int16_t h[cbf::kNumTaps];
  cbf::phase_coefs(coef_table[bank & 1], phase, h);
  return h[tap];
}

extern "C" int tb_t64(int base, int rx) { return cbf::t64(base, uint32_t(rx)); }

extern "C" int tb_interp(const int* samples, const int* coefs) {
  int16_t s[cbf::kNumTaps];
  int16_t h[cbf::kNumTaps];
  for (int j = 0; j < cbf::kNumTaps; j++) {
    s[j] = int16_t(samples[j]);
    h[j] = int16_t(coefs[j]);
  }
  return cbf::interp(s, h);
}

extern "C" int tb_contrib(int y, int w) { return cbf::contrib(y, uint32_t(w)); }
