// Colonia-BF reference model: numeric contract, beamforming and capture
#pragma once

#include <cstdint>
#include <vector>

namespace cbf {

constexpr int kMaxChannels = 128;
constexpr int kMaxAngles = 32;
constexpr int kHalfAperture = 32;
constexpr int kMaxOffset = 2 * kHalfAperture;  // widest |D| in half pitches
constexpr int kWindowTaps = 64;
constexpr int kNumPhases = 64;
constexpr int kCoefSets = kNumPhases / 2 + 1;
constexpr int kNumTaps = 6;
constexpr int kTapLead = kNumTaps / 2 - 1;
constexpr int kMaxSamples = 4096;

struct EnsembleParams {
  int num_angles;
  int32_t sin_code[32], cos_code[32];
  uint32_t k;
  uint32_t fnum;
  int32_t t0;
  int first_row, row_count, out_shift;
  uint64_t image_base;
  uint16_t window[64];
  int16_t coef[kCoefSets][kNumTaps];
  int pitch = 0;  // 0 full, 1 half; 2 and 3 only in invalid descriptors
};

// Lateral distances D are in half pitches at either pitch
struct Derived {
  uint32_t thr[kMaxOffset + 1];  // THR[D], D = 1..64 (index 0 unused)
  uint64_t dsq[kMaxOffset + 1];  // DSQ[D], D = 0..64
  int64_t C[32], S[32];          // S of the ensemble's pitch, step per grid column
  int cref[32];                  // element where the wave leaves the probe
  int jref[32];                  // c_ref or 2 c_ref, in grid columns
  int fk;
  int half;     // aperture half in elements: 32, or 4 in the reduced build
  int pitch;    // 0 full, 1 half
  int columns;  // grid columns: num_channels or 2 num_channels
};

// Floor shift and sign extension used throughout the contract
static_assert((int64_t(-5) >> 1) == -3, "signed right shift must be arithmetic");
inline int64_t asr(int64_t value, int shift) { return value >> shift; }
inline int64_t sign_extend(uint64_t value, int bits) {
  uint64_t field = value & ((uint64_t(1) << bits) - 1);
  uint64_t sign = uint64_t(1) << (bits - 1);
  return int64_t(field ^ sign) - int64_t(sign);
}

uint32_t recip(int v);  // RECIP[V], V = 0..64
Derived derive(const EnsembleParams& p, int num_channels);
int64_t tx_q23(const Derived& d, int angle, int j, int r);  // j: grid column
int32_t tx8(int64_t tx);
uint64_t isqrt(uint64_t v);
uint32_t rx8(const Derived& d, int r, int abs_D);  // |D| in half pitches
int aperture_count(const Derived& d, int r);      // W
int half_width(const Derived& d, int r);          // V of the pitch
int window_index(int D, int V, int pitch);
// Zero outside |D| <= V
uint32_t weight(const EnsembleParams& p, const Derived& d, int D, int r);
int offset(const Derived& d, int e, int j);     // D of element e for column j
bool in_columns(const Derived& d, int e, int j);  // e is one of column j's elements
int32_t base8(int32_t tx8, int32_t t0);
int32_t t64(int32_t base, uint32_t rx);
void phase_coefs(const int16_t table[kCoefSets][kNumTaps], int phase, int16_t h[kNumTaps]);
int32_t interp(const int16_t s[kNumTaps], const int16_t h[kNumTaps]);
int32_t contrib(int32_t y, uint32_t w);
int16_t out_pixel(int64_t P, int shift, bool* saturated);

struct Acquisition {
  int length;
  int num_channels;
  std::vector<int16_t> samples;  // [row * num_channels + ch]
};

// Sample of row n on one channel, zero outside [0, L)
int32_t tap_sample(const Acquisition& acq, int ch, int64_t n);

// Column sum A of grid column j at row r
int32_t column_sum(const EnsembleParams& p, const Derived& d, int angle, const Acquisition& acq,
                   int j, int r, int num_channels);

// Image of row_count rows by d.columns grid columns, row-major
std::vector<int16_t> beamform(const EnsembleParams& p, const std::vector<const Acquisition*>& acqs,
                              int num_channels, uint32_t* saturated);

struct CaptureSet {
  int16_t offset[128];
  bool mask[128];
  int16_t eq[3];
  int length;
};

Acquisition capture(const CaptureSet& s, const std::vector<int16_t>& raw, int rows, int num_channels,
                    uint32_t* saturated);

// Band span check of the descriptor (TX_ROWS and the acceptance rule)
int tx_rows(const EnsembleParams& p, const Derived& d, int num_channels);
bool band_span_ok(const EnsembleParams& p, int num_channels);

}  // namespace cbf
