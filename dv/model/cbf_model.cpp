// Colonia-BF reference model: numeric contract, beamforming and capture

#include "cbf_model.h"

#include <algorithm>
#include <cstdlib>

namespace cbf {

namespace {

int depths_of(int num_channels) { return num_channels == 16 ? 2 : 8; }

// Delay and weight of every offset at one row, shared by all columns
struct RowTable {
  uint32_t rx[kMaxOffset + 1];      // index |D|
  uint32_t w[2 * kMaxOffset + 1];  // index D + 64
};

void fill_row_table(const EnsembleParams& p, const Derived& d, int r, RowTable* t) {
  int widest = 2 * d.half;
  for (int D = 0; D <= widest; D++) t->rx[D] = rx8(d, r, D);
  for (int D = -widest; D <= widest; D++) t->w[D + kMaxOffset] = weight(p, d, D, r);
}

// Elements of column j lie in [first, last]; in_columns() holds for each of them
void column_elements(const Derived& d, int j, int num_channels, int* first, int* last) {
  int lo = d.pitch ? (j - 2 * d.half + 1) / 2 : j - d.half;
  int hi = d.pitch ? (j + 2 * d.half - 1) / 2 : j + d.half - 1;
  *first = std::max(lo, 0);
  *last = std::min(hi, num_channels - 1);
}

int32_t column_sum_table(const EnsembleParams& p, const Derived& d, int angle, const Acquisition& acq,
                         int j, int r, int num_channels, const RowTable& t) {
  int32_t base = base8(tx8(tx_q23(d, angle, j, r)), p.t0);
  int64_t rows = std::min<int64_t>(acq.length, int64_t(acq.samples.size() / size_t(acq.num_channels)));
  int first_e = 0, last_e = -1;
  column_elements(d, j, num_channels, &first_e, &last_e);
  int64_t sum = 0;
  for (int e = first_e; e <= last_e; e++) {
    int D = offset(d, e, j);
    uint32_t w = t.w[D + kMaxOffset];
    // contrib(y, 0) is 0 for every y
    if (w == 0) continue;
    int32_t total = t64(base, t.rx[std::abs(D)]);
    int64_t n = asr(total, 6);
    int16_t h[kNumTaps];
    phase_coefs(p.coef, total & (kNumPhases - 1), h);
    int64_t first = n - kTapLead;
    int16_t s[kNumTaps];
    if (first >= 0 && first + kNumTaps <= rows) {
      const int16_t* column = acq.samples.data() + size_t(first) * acq.num_channels + e;
      for (int k = 0; k < kNumTaps; k++) s[k] = column[size_t(k) * acq.num_channels];
    } else {
      for (int k = 0; k < kNumTaps; k++) s[k] = int16_t(tap_sample(acq, e, first + k));
    }
    sum += contrib(interp(s, h), w);
  }
  return int32_t(sum);
}

}  // namespace

uint32_t recip(int v) {
  uint32_t divisor = uint32_t(v + 1);
  uint32_t floor = (1u << 21) / divisor;
  // Odd V rounded up, so that whole 32nds of (D + V + 1) / (V + 1) land on their index
  if (v % 2 == 1 && floor * divisor != (1u << 21)) floor++;
  return floor;
}

Derived derive(const EnsembleParams& p, int num_channels) {
  Derived d{};
  uint64_t k = p.k & 0xFFFF;
  uint64_t f = p.fnum & 0xFF;
  uint64_t fk = 4 * f * k;
  d.fk = int(fk);
  d.half = num_channels / 4;
  d.pitch = p.pitch == 1 ? 1 : 0;
  d.columns = d.pitch ? 2 * num_channels : num_channels;
  for (int D = 0; D <= kMaxOffset; D++) {
    uint64_t thr = (uint64_t(D) * fk + (1u << 17) - 1) >> 17;
    d.thr[D] = D == 0 ? 0 : uint32_t(std::min<uint64_t>(thr, kMaxSamples));
    uint64_t dk = uint64_t(D) * k;
    d.dsq[D] = (dk * dk + (1u << 9)) >> 10;
  }
  for (int a = 0; a < kMaxAngles; a++) {
    int64_t sin = sign_extend(uint32_t(p.sin_code[a]), 24);
    int64_t cos = sign_extend(uint32_t(p.cos_code[a]), 24);
    d.C[a] = cos;
    d.S[a] = d.pitch ? asr(int64_t(k) * sin + (1 << 11), 12) : asr(int64_t(k) * sin + (1 << 10), 11);
    d.cref[a] = sin >= 0 ? 0 : num_channels - 1;
    d.jref[a] = d.pitch ? 2 * d.cref[a] : d.cref[a];
  }
  return d;
}

int64_t tx_q23(const Derived& d, int angle, int j, int r) {
  return int64_t(r) * d.C[angle] + int64_t(j - d.jref[angle]) * d.S[angle];
}

int32_t tx8(int64_t tx) { return int32_t(asr(tx + (1 << 14), 15)); }

uint64_t isqrt(uint64_t v) {
  uint64_t root = 0;
  uint64_t bit = uint64_t(1) << 62;
  while (bit > v) bit >>= 2;
  while (bit != 0) {
    if (v >= root + bit) {
      v -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

uint32_t rx8(const Derived& d, int r, int abs_D) {
  uint64_t x = ((uint64_t(r) * uint64_t(r)) << 14) + d.dsq[abs_D];
  return uint32_t((isqrt(4 * x) + 1) >> 1);
}

int aperture_count(const Derived& d, int r) {
  int w = 0;
  for (int D = 1; D <= 2 * d.half; D++) {
    if (int64_t(d.thr[D]) <= r) w++;
  }
  return w;
}

int half_width(const Derived& d, int r) {
  int w = aperture_count(d, r);
  return d.pitch ? std::max(w, 1) : 2 * (w / 2);
}

// Only meaningful for |D| <= V; outside the aperture the weight is zero anyway
int window_index(int D, int V, int pitch) {
  if (pitch == 1 && V == 1) return kWindowTaps / 2;
  return int(asr(int64_t(D + V + 1) * recip(V), 16));
}

uint32_t weight(const EnsembleParams& p, const Derived& d, int D, int r) {
  int v = half_width(d, r);
  if (std::abs(D) > v) return 0;
  return p.window[window_index(D, v, d.pitch)] & 0x3FF;
}

int offset(const Derived& d, int e, int j) { return d.pitch ? 2 * e - j : 2 * (e - j); }

bool in_columns(const Derived& d, int e, int j) {
  int channels = d.pitch ? d.columns / 2 : d.columns;
  if (e < 0 || e >= channels) return false;
  // Even D runs from -64 to 62 and odd D from -63 to 63, at either pitch
  int D = offset(d, e, j);
  return D >= -2 * d.half && D < 2 * d.half;
}

int32_t base8(int32_t tx8, int32_t t0) { return tx8 - t0 + 2; }

int32_t t64(int32_t base, uint32_t rx) { return int32_t(asr(int64_t(base) + rx, 2)); }

void phase_coefs(const int16_t table[kCoefSets][kNumTaps], int phase, int16_t h[kNumTaps]) {
  phase &= kNumPhases - 1;
  for (int j = 0; j < kNumTaps; j++) {
    h[j] = phase < kCoefSets ? table[phase][j] : table[kNumPhases - phase][kNumTaps - 1 - j];
  }
}

int32_t interp(const int16_t s[kNumTaps], const int16_t h[kNumTaps]) {
  int64_t sum = 0;
  for (int j = 0; j < kNumTaps; j++) sum += asr(int64_t(s[j]) * h[j] + (1 << 5), 6);
  return int32_t(asr(sum + (1 << 3), 4));
}

int32_t contrib(int32_t y, uint32_t w) { return int32_t(asr(int64_t(y) * w + (1 << 8), 9)); }

int16_t out_pixel(int64_t P, int shift, bool* saturated) {
  int64_t round = shift > 0 ? (int64_t(1) << (shift - 1)) : 0;
  int64_t v = asr(P + round, shift);
  bool sat = v > 32767 || v < -32768;
  if (saturated) *saturated = sat;
  return int16_t(std::clamp<int64_t>(v, -32768, 32767));
}

int32_t tap_sample(const Acquisition& acq, int ch, int64_t n) {
  if (n < 0 || n >= acq.length) return 0;
  size_t i = size_t(n) * size_t(acq.num_channels) + size_t(ch);
  if (i >= acq.samples.size()) return 0;
  return acq.samples[i];
}

int32_t column_sum(const EnsembleParams& p, const Derived& d, int angle, const Acquisition& acq,
                   int j, int r, int num_channels) {
  RowTable t;
  fill_row_table(p, d, r, &t);
  return column_sum_table(p, d, angle, acq, j, r, num_channels, t);
}

std::vector<int16_t> beamform(const EnsembleParams& p, const std::vector<const Acquisition*>& acqs,
                              int num_channels, uint32_t* saturated) {
  Derived d = derive(p, num_channels);
  std::vector<int16_t> image(size_t(p.row_count) * size_t(d.columns));
  uint32_t sat_count = 0;
  int angles = std::min<int>(p.num_angles, int(acqs.size()));
  RowTable t;
  for (int i = 0; i < p.row_count; i++) {
    int r = p.first_row + i;
    fill_row_table(p, d, r, &t);
    for (int j = 0; j < d.columns; j++) {
      int64_t sum = 0;
      for (int a = 0; a < angles; a++) {
        if (acqs[a] == nullptr) continue;
        sum += column_sum_table(p, d, a, *acqs[a], j, r, num_channels, t);
      }
      bool sat = false;
      image[size_t(i) * size_t(d.columns) + size_t(j)] = out_pixel(sum, p.out_shift, &sat);
      if (sat) sat_count++;
    }
  }
  if (saturated) *saturated = sat_count;
  return image;
}

Acquisition capture(const CaptureSet& s, const std::vector<int16_t>& raw, int rows, int num_channels,
                    uint32_t* saturated) {
  int limit = s.length <= 0 ? kMaxSamples : std::min(s.length, kMaxSamples);
  int length = std::max(0, std::min(rows, limit));
  Acquisition acq{length, num_channels, std::vector<int16_t>(size_t(length) * num_channels)};
  int64_t c0 = sign_extend(uint16_t(s.eq[0]), 12);
  int64_t c1 = sign_extend(uint16_t(s.eq[1]), 12);
  int64_t c2 = sign_extend(uint16_t(s.eq[2]), 12);
  uint32_t sat_count = 0;
  std::vector<int64_t> x(size_t(length) + 4);
  for (int ch = 0; ch < num_channels; ch++) {
    int64_t offset = sign_extend(uint16_t(s.offset[ch]), 14);
    for (int n = 0; n < length; n++) {
      int64_t in = sign_extend(uint16_t(raw[size_t(n) * num_channels + ch]), 14);
      x[n + 2] = s.mask[ch] ? 0 : in - offset;
    }
    x[0] = x[1] = x[length + 2] = x[length + 3] = 0;
    for (int n = 0; n < length; n++) {
      int64_t v = c0 * x[n + 2] + c1 * (x[n + 1] + x[n + 3]) + c2 * (x[n] + x[n + 4]);
      int64_t y = asr(v + 512, 10);
      if (y > 8191 || y < -8192) {
        sat_count++;
        y = std::clamp<int64_t>(y, -8192, 8191);
      }
      acq.samples[size_t(n) * num_channels + ch] = int16_t(y);
    }
  }
  if (saturated) *saturated = sat_count;
  return acq;
}

int tx_rows(const EnsembleParams& p, const Derived& d, int num_channels) {
  int64_t depth_span = depths_of(num_channels) - 1;
  int64_t worst = 0;
  for (int a = 0; a < p.num_angles && a < kMaxAngles; a++) {
    int64_t txs = depth_span * d.C[a] + int64_t(d.columns - 1) * std::llabs(d.S[a]);
    worst = std::max(worst, txs);
  }
  return int((worst + (int64_t(1) << 23) - 1) >> 23);
}

bool band_span_ok(const EnsembleParams& p, int num_channels) {
  Derived d = derive(p, num_channels);
  int64_t rows = tx_rows(p, d, num_channels);
  if (rows + 16 > 512) return false;
  return int64_t(p.k & 0xFFFF) <= (496 - rows) * int64_t(p.fnum & 0xFF) * 32;
}

}  // namespace cbf
