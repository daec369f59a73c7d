// Colonia-BF reference model: numeric contract, beamforming and capture

#include "cbf_model.h"

#include <algorithm>
#include <cstdlib>

namespace cbf {

namespace {

int depths_of(int num_channels) { return num_channels == 16 ? 2 : 8; }

// Delay and weight of every offset at one row, shared by all columns
struct RowTable {
  uint32_t rx[kHalfAperture + 1];
  uint32_t w[2 * kHalfAperture];  // index off + 32
};

void fill_row_table(const EnsembleParams& p, const Derived& d, int r, RowTable* t) {
  for (int m = 0; m <= d.half; m++) t->rx[m] = rx8(d, r, m);
  for (int off = -d.half; off < d.half; off++) {
    t->w[off + kHalfAperture] = weight(p, d, off, r);
  }
}

int32_t column_sum_table(const EnsembleParams& p, const Derived& d, int angle, const Acquisition& acq,
                         int c, int r, int num_channels, const RowTable& t) {
  int32_t base = base8(tx8(tx_q23(d, angle, c, r)), p.t0);
  int64_t rows = std::min<int64_t>(acq.length, int64_t(acq.samples.size() / size_t(acq.num_channels)));
  int64_t sum = 0;
  for (int off = -d.half; off < d.half; off++) {
    int e = c + off;
    if (e < 0 || e >= num_channels) continue;
    uint32_t w = t.w[off + kHalfAperture];
    // contrib(y, 0) is 0 for every y
    if (w == 0) continue;
    int32_t total = t64(base, t.rx[std::abs(off)]);
    int64_t n = asr(total, 6);
    int16_t h[kNumTaps];
    phase_coefs(p.coef, total & (kNumPhases - 1), h);
    int64_t first = n - kTapLead;
    int16_t s[kNumTaps];
    if (first >= 0 && first + kNumTaps <= rows) {
      const int16_t* column = acq.samples.data() + size_t(first) * acq.num_channels + e;
      for (int j = 0; j < kNumTaps; j++) s[j] = column[size_t(j) * acq.num_channels];
    } else {
      for (int j = 0; j < kNumTaps; j++) s[j] = tap_sample(acq, e, first + j);
    }
    sum += contrib(interp(s, h), w);
  }
  return int32_t(sum);
}

}  // namespace

uint32_t recip(int m) { return uint32_t((1u << 21) / uint32_t(2 * m + 1)); }

Derived derive(const EnsembleParams& p, int num_channels) {
  Derived d{};
  uint64_t k = p.k & 0xFFFF;
  uint64_t f = p.fnum & 0xFF;
  uint64_t fk = 4 * f * k;
  d.fk = int(fk);
  d.half = num_channels / 4;
  for (int m = 0; m <= kHalfAperture; m++) {
    uint64_t thr = (uint64_t(m) * fk + 0xFFFF) >> 16;
    d.thr[m] = uint32_t(std::min<uint64_t>(thr, kMaxSamples));
    uint64_t mk = uint64_t(m) * k;
    d.dsq[m] = (mk * mk + (1u << 7)) >> 8;
  }
  for (int a = 0; a < kMaxAngles; a++) {
    int64_t sin = sign_extend(uint32_t(p.sin_code[a]), 24);
    int64_t cos = sign_extend(uint32_t(p.cos_code[a]), 24);
    d.C[a] = cos;
    d.S[a] = asr(int64_t(k) * sin + (1 << 10), 11);
    d.cref[a] = sin >= 0 ? 0 : num_channels - 1;
  }
  return d;
}

int64_t tx_q23(const Derived& d, int angle, int c, int r) {
  return int64_t(r) * d.C[angle] + int64_t(c - d.cref[angle]) * d.S[angle];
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

uint32_t rx8(const Derived& d, int r, int abs_d) {
  uint64_t x = ((uint64_t(r) * uint64_t(r)) << 14) + d.dsq[abs_d];
  return uint32_t((isqrt(4 * x) + 1) >> 1);
}

int half_width(const Derived& d, int r) {
  int m = 0;
  for (int i = 1; i <= d.half; i++) {
    if (int64_t(d.thr[i]) <= r) m++;
  }
  return m;
}

// Only meaningful for |d| <= M; outside the aperture the weight is zero anyway
int window_index(int d, int M) {
  return int(asr(int64_t(2 * (d + M) + 1) * recip(M), 16));
}

uint32_t weight(const EnsembleParams& p, const Derived& d, int off, int r) {
  int m = half_width(d, r);
  if (std::abs(off) > m) return 0;
  return p.window[window_index(off, m)] & 0x3FF;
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
                   int c, int r, int num_channels) {
  RowTable t;
  fill_row_table(p, d, r, &t);
  return column_sum_table(p, d, angle, acq, c, r, num_channels, t);
}

std::vector<int16_t> beamform(const EnsembleParams& p, const std::vector<const Acquisition*>& acqs,
                              int num_channels, uint32_t* saturated) {
  Derived d = derive(p, num_channels);
  std::vector<int16_t> image(size_t(p.row_count) * num_channels);
  uint32_t sat_count = 0;
  int angles = std::min<int>(p.num_angles, int(acqs.size()));
  RowTable t;
  for (int i = 0; i < p.row_count; i++) {
    int r = p.first_row + i;
    fill_row_table(p, d, r, &t);
    for (int c = 0; c < num_channels; c++) {
      int64_t sum = 0;
      for (int a = 0; a < angles; a++) {
        if (acqs[a] == nullptr) continue;
        sum += column_sum_table(p, d, a, *acqs[a], c, r, num_channels, t);
      }
      bool sat = false;
      image[size_t(i) * num_channels + c] = out_pixel(sum, p.out_shift, &sat);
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
    int64_t txs = depth_span * d.C[a] + int64_t(num_channels - 1) * std::llabs(d.S[a]);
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
