// DPI glue of the delay generator test: ensembles, bands and expected beats from the model

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

constexpr double kPi = 3.14159265358979323846;

// One prepared and issued band; a half-pitch band is two of these, h = 0 then h = 1
struct Band {
  int angle;
  int row;
  int odd;
  int gap;  // cycles held back before prepare and issue
};

struct Ensemble {
  cbf::EnsembleParams p;
  cbf::Derived d;
  bool back_to_back;
  std::vector<Band> bands;
};

int channels = 0;
int depths = 0;
int half_aperture = 0;
std::vector<Ensemble> ensembles;
std::mt19937_64 rng;
long errors = 0;
long checks = 0;
bool width_seen[2][cbf::kMaxOffset + 1];

int below(int n) { return int(rng() % uint64_t(n)); }

int32_t trig_code(double value) { return int32_t(std::lround(value * double(1 << 22))); }

// Q.23 codes of an angle in degrees
void set_angle(cbf::EnsembleParams* p, int a, double degrees) {
  p->sin_code[a] = trig_code(std::sin(degrees * kPi / 180.0));
  p->cos_code[a] = trig_code(std::cos(degrees * kPi / 180.0));
}

void mismatch(const char* format, ...) __attribute__((format(printf, 1, 2)));
void mismatch(const char* format, ...) {
  if (errors < 20) {
    va_list args;
    va_start(args, format);
    std::printf("ERROR: ");
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  errors++;
}

// An ensemble with the given scale, F-number, pitch and steering angles, checked
// against the descriptor's band span rule
Ensemble make_ensemble(uint32_t k, uint32_t fnum, int pitch, const std::vector<double>& degrees,
                       bool back_to_back, int num_bands, const std::vector<int>& extra_rows = {}) {
  Ensemble e{};
  e.p.num_angles = int(degrees.size());
  for (int a = 0; a < cbf::kMaxAngles; a++) {
    set_angle(&e.p, a, a < int(degrees.size()) ? degrees[size_t(a)] : 0.0);
  }
  e.p.k = k;
  e.p.fnum = fnum;
  e.p.pitch = pitch;
  e.p.t0 = int32_t(rng() % (2u * ((1u << 20) - 1) + 1)) - int32_t((1u << 20) - 1);
  for (int j = 0; j < cbf::kWindowTaps; j++) e.p.window[j] = uint16_t(rng() & 0x3FF);
  if (!cbf::band_span_ok(e.p, channels)) {
    std::printf("ERROR: test ensemble k=%u F=%u pitch %d fails the band span rule\n", k, fnum, pitch);
    errors++;
  }
  e.d = cbf::derive(e.p, channels);
  e.back_to_back = back_to_back;

  // Row 0, the deepest band, its neighbours and random bands, each angle at least once
  int last_row = cbf::kMaxSamples - depths;
  std::vector<int> rows = {0, depths, last_row, last_row - depths};
  std::vector<Band> whole;
  for (int a = 0; a < e.p.num_angles; a++) whole.push_back({a, rows[size_t(a) % rows.size()], 0, 0});
  for (int row : extra_rows) whole.push_back({below(e.p.num_angles), row, 0, 0});
  while (int(whole.size()) < num_bands) {
    int row;
    switch (below(4)) {
      case 0: row = rows[size_t(below(int(rows.size())))]; break;
      case 1: row = last_row - depths * below(64); break;
      default: row = depths * below(cbf::kMaxSamples / depths); break;
    }
    whole.push_back({below(e.p.num_angles), row, 0, 0});
  }
  std::shuffle(whole.begin(), whole.end(), rng);

  // The first band uses the last angle, whose slope the set-up derives last, so a bank
  // flagged ready too early shows up in the first band
  for (size_t i = 0; i < whole.size(); i++) {
    if (whole[i].angle == e.p.num_angles - 1) {
      std::swap(whole[0], whole[i]);
      break;
    }
  }

  // Gaps before a band and its h = 0; an h = 1 follows its h = 0 at once
  for (Band& b : whole) {
    if (!back_to_back) {
      int kind = below(8);
      b.gap = kind == 0 ? 0 : kind == 1 ? 150 + below(200) : below(40);
    }
    e.bands.push_back(b);
    if (pitch == 1) e.bands.push_back({b.angle, b.row, 1, 0});
  }
  return e;
}

const Ensemble& ensemble(int e) { return ensembles[size_t(e)]; }
const Band& band(int e, int i) { return ensemble(e).bands[size_t(i)]; }

}  // namespace

extern "C" int dg_init(int seed, int num_channels, int num_depths, int half) {
  channels = num_channels;
  depths = num_depths;
  half_aperture = half;
  rng.seed(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 7);

  auto random_angles = [](int n, double limit) {
    std::vector<double> v;
    for (int a = 0; a < n; a++) v.push_back((double(rng() % 20001) / 10000.0 - 1.0) * limit);
    return v;
  };

  // At k = 4 and F = 1, THR[D] = 8 D, so rows 8 D step the aperture count W through
  // every value and give every half-width of either pitch
  std::vector<int> aperture_rows;
  for (int D = 0; D <= cbf::kMaxOffset; D++) aperture_rows.push_back(8 * D);

  // Full pitch: k = 4 and 8, F = 1 and 2, +-20 degrees, back to back and with gaps, in
  // both banks. The first ensemble's bands are offered while its bank is still being
  // derived.
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, 0, random_angles(32, 20.0), true, 40));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, 0, {20.0, -20.0, 0.0}, true, 48, aperture_rows));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, 0, {-20.0, 20.0, 7.5}, true, 14));
  ensembles.push_back(make_ensemble(4 << 12, 2 << 4, 0, {20.0, -20.0}, false, 10));
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, 0, {-20.0, 20.0, -3.0}, false, 10));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, 0, random_angles(8, 20.0), true, 12));

  // Largest scale and F-number, where the thresholds saturate at 4096, and a small scale
  // with the full aperture from the first rows
  ensembles.push_back(make_ensemble(0xFFFF, 0xFF, 0, {0.0, 1.0, -1.0}, false, 8));
  ensembles.push_back(make_ensemble(0x0123, 0x11, 0, {30.0, -30.0, 12.0}, true, 12));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, 0, random_angles(4, 20.0), false, 8));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, 0, {20.0, -20.0}, true, 12));

  // Half pitch: both signs, k = 4 and 8, row 0 (one element at h = 0, the two either
  // side at h = 1) and the deepest rows, back to back and with gaps, in both banks and
  // alternating with full-pitch ensembles
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, 1, {20.0, -20.0, 0.0}, true, 72, aperture_rows));
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, 1, random_angles(32, 20.0), true, 40));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, 1, {-20.0, 20.0, 7.5}, false, 12));
  ensembles.push_back(make_ensemble(4 << 12, 2 << 4, 0, {-20.0, 20.0}, true, 10));
  ensembles.push_back(make_ensemble(4 << 12, 2 << 4, 1, {20.0, -20.0}, true, 14));
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, 0, {-20.0, 20.0}, true, 10));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, 1, {-12.0, 20.0, -20.0}, true, 16));
  ensembles.push_back(make_ensemble(0xFFFF, 0xFF, 1, {0.0, 1.0, -1.0}, false, 8));
  ensembles.push_back(make_ensemble(0x0123, 0x11, 1, {30.0, -30.0, 12.0}, true, 12));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, 1, random_angles(4, 20.0), false, 10));

  long bands = 0;
  for (const Ensemble& e : ensembles) bands += long(e.bands.size());
  std::printf("delay_gen: %zu ensembles, %ld bands and half-bands, %d channels, %d depths\n",
              ensembles.size(), bands, channels, depths);
  return int(ensembles.size());
}

extern "C" int dg_num_bands(int e) { return int(ensemble(e).bands.size()); }
extern "C" int dg_back_to_back(int e) { return ensemble(e).back_to_back ? 1 : 0; }
extern "C" int dg_pitch(int e) { return ensemble(e).p.pitch; }
extern "C" int dg_k(int e) { return int(ensemble(e).p.k); }
extern "C" int dg_fnum(int e) { return int(ensemble(e).p.fnum); }
extern "C" int dg_t0(int e) { return ensemble(e).p.t0; }
extern "C" int dg_sin(int e, int a) { return ensemble(e).p.sin_code[a]; }
extern "C" int dg_cos(int e, int a) { return ensemble(e).p.cos_code[a]; }
extern "C" int dg_window(int e, int j) { return ensemble(e).p.window[j]; }
extern "C" int dg_band_angle(int e, int i) { return band(e, i).angle; }
extern "C" int dg_band_row(int e, int i) { return band(e, i).row; }
extern "C" int dg_band_odd(int e, int i) { return band(e, i).odd; }
extern "C" int dg_band_gap(int e, int i) { return band(e, i).gap; }

// Cycles before the band after band i is offered: none behind an h = 0
extern "C" int dg_prep_gap(int e, int i) {
  if (ensemble(e).p.pitch == 1 && band(e, i).odd == 0) return 0;
  return band(e, i).gap / 2;
}

// Derived tables of ensemble e in its bank, once the bank is ready
extern "C" void dg_check_thr(int e, int D, int value) {
  uint32_t expected = ensemble(e).d.thr[D];
  checks++;
  if (uint32_t(value) != expected) mismatch("ensemble %d THR[%d] %d, expected %u", e, D, value, expected);
}

extern "C" void dg_check_dsq(int e, int D, long long value) {
  uint64_t expected = ensemble(e).d.dsq[D];
  checks++;
  if (uint64_t(value) != expected) {
    mismatch("ensemble %d DSQ[%d] %lld, expected %llu", e, D, value, (unsigned long long)expected);
  }
}

extern "C" void dg_check_slope(int e, int a, int value) {
  int64_t expected = ensemble(e).d.S[a];
  checks++;
  if (int64_t(value) != expected) {
    mismatch("ensemble %d pitch %d angle %d S %d, expected %lld", e, ensemble(e).p.pitch, a, value,
             (long long)expected);
  }
}

// o_base of depth j and the low (col 0) or high (col 1) grid column of beat p:
// tx8 - T0 + 2
extern "C" void dg_check_base(int e, int angle, int row, int odd, int pair, int depth, int col, int base) {
  const Ensemble& ens = ensemble(e);
  int pairs = channels / 2;
  int j = ens.p.pitch == 1 ? 2 * pair + odd + col * 2 * pairs : pair + col * pairs;
  int r = row + depth;
  int32_t expected = cbf::base8(cbf::tx8(cbf::tx_q23(ens.d, angle, j, r)), ens.p.t0);
  checks++;
  if (base != expected) {
    mismatch("ensemble %d angle %d row %d h %d pair %d depth %d column %d: base %d, expected %d", e, angle,
             row, odd, pair, depth, j, base, expected);
  }
}

// Ring position i of beat p holds the slice distance x = i - p to the low column, in
// -H .. H-1 for h = 0 and -H+1 .. H for h = 1, whose offset is D = 2 x - h. It is
// checked against the model's own offset of an element at that distance.
extern "C" void dg_check_ring(int e, int row, int odd, int pair, int position, int depth, int rx, int w) {
  const Ensemble& ens = ensemble(e);
  int aperture = 2 * half_aperture;
  int low = -half_aperture + odd;
  int x = ((position - pair - low) % aperture + aperture) % aperture + low;
  int j = ens.p.pitch == 1 ? 2 * pair + odd : pair;
  int element = pair + x;
  int D = cbf::offset(ens.d, element, j);
  int r = row + depth;
  if (D != (ens.p.pitch == 1 ? 2 * x - odd : 2 * x)) {
    mismatch("glue: offset %d of distance %d does not match the model", D, x);
  }
  uint32_t expected_rx = cbf::rx8(ens.d, r, std::abs(D));
  uint32_t expected_w = cbf::weight(ens.p, ens.d, D, r);
  width_seen[ens.p.pitch][cbf::half_width(ens.d, r)] = true;
  checks++;
  if (uint32_t(rx) != expected_rx || uint32_t(w) != expected_w) {
    mismatch("ensemble %d row %d h %d pair %d position %d (D %d) depth %d: rx %d w %d, expected rx %u w %u", e,
             row, odd, pair, position, D, depth, rx, w, expected_rx, expected_w);
  }
}

extern "C" int dg_errors() { return int(std::min<long>(errors, 1L << 30)); }

// Every half-width of each pitch, and so every RECIP entry, must have been checked:
// 0, 2, .. 2 H at full pitch and 1 .. 2 H at half pitch
extern "C" int dg_missing_half_widths() {
  int missing = 0;
  for (int pitch = 0; pitch < 2; pitch++) {
    for (int v = pitch; v <= 2 * half_aperture; v += 2 - pitch) {
      if (!width_seen[pitch][v]) {
        std::printf("ERROR: no row with half-width %d at %s pitch was checked\n", v, pitch ? "half" : "full");
        missing++;
      }
    }
  }
  return missing;
}

extern "C" void dg_summary() { std::printf("delay_gen: %ld values checked, %ld errors\n", checks, errors); }
