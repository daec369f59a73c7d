// DPI glue of the interpolation array test: the model's delay, coefficient, filter,
// weight and column steps

#include <cstdint>

#include "../../model/cbf_model.h"

namespace {

// The coefficient tables of both banks as the testbench last wrote them
int16_t coef_table[2][cbf::kCoefSets][cbf::kNumTaps];

// Derived values of an ensemble at each pitch, for the column membership only
const cbf::Derived& derived_of(int channels, int pitch) {
  static cbf::Derived derived[2];
  static int derived_channels[2] = {0, 0};
  const int index = pitch & 1;
  if (derived_channels[index] != channels) {
    cbf::EnsembleParams p{};
    p.num_angles = 1;
    p.cos_code[0] = 1 << 21;
    p.k = 1 << 14;
    p.fnum = 16;
    p.pitch = index;
    derived[index] = cbf::derive(p, channels);
    derived_channels[index] = channels;
  }
  return derived[index];
}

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

extern "C" int tb_in_column(int channels, int pitch, int element, int column) {
  return cbf::in_columns(derived_of(channels, pitch), element, column) ? 1 : 0;
}

// The slice forms a = (y w[9:5] + ((y w[4:0]) >>> 5) + 2^3) >>> 4 in a 23-bit add and
// keeps 19 bits. Every 19-bit y and 10-bit w is compared with the model's contract
// product, in the contribution's 19 bits.
extern "C" long long tb_weight_split_errors() {
  long long errors = 0;
  for (int64_t y = -(int64_t(1) << 18); y < (int64_t(1) << 18); y++) {
    for (uint32_t w = 0; w < 1024; w++) {
      const int64_t high = y * int64_t(w >> 5);
      const int64_t low = cbf::asr(y * int64_t(w & 31), 5);
      const int64_t sum = cbf::sign_extend(uint64_t(high + low + 8), 23);
      const int64_t split = cbf::sign_extend(uint64_t(cbf::asr(sum, 4)), 19);
      const int64_t contract = cbf::sign_extend(uint64_t(int64_t(cbf::contrib(int32_t(y), w))), 19);
      if (split != contract) errors++;
    }
  }
  return errors;
}
