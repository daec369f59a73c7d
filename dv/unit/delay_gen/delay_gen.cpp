// DPI glue of the delay generator test: ensembles, bands and expected beats from the model

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

constexpr double kPi = 3.14159265358979323846;

struct Band {
  int angle;
  int row;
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
bool half_width_seen[cbf::kHalfAperture + 1];

int below(int n) { return int(rng() % uint64_t(n)); }

int32_t trig_code(double value) { return int32_t(std::lround(value * double(1 << 22))); }

// Q.23 codes of an angle in degrees
void set_angle(cbf::EnsembleParams* p, int a, double degrees) {
  p->sin_code[a] = trig_code(std::sin(degrees * kPi / 180.0));
  p->cos_code[a] = trig_code(std::cos(degrees * kPi / 180.0));
}

// An ensemble with the given scale, F-number and steering angles, checked against the
// descriptor's band span rule
Ensemble make_ensemble(uint32_t k, uint32_t fnum, const std::vector<double>& degrees, bool back_to_back,
                       int num_bands, const std::vector<int>& extra_rows = {}) {
  Ensemble e{};
  e.p.num_angles = int(degrees.size());
  for (int a = 0; a < cbf::kMaxAngles; a++) {
    set_angle(&e.p, a, a < int(degrees.size()) ? degrees[size_t(a)] : 0.0);
  }
  e.p.k = k;
  e.p.fnum = fnum;
  e.p.t0 = int32_t(rng() % (2u * ((1u << 20) - 1) + 1)) - int32_t((1u << 20) - 1);
  for (int j = 0; j < cbf::kWindowTaps; j++) e.p.window[j] = uint16_t(rng() & 0x3FF);
  if (!cbf::band_span_ok(e.p, channels)) {
    std::printf("ERROR: test ensemble k=%u F=%u fails the band span rule\n", k, fnum);
    errors++;
  }
  e.d = cbf::derive(e.p, channels);
  e.back_to_back = back_to_back;

  // Row 0, the deepest band, its neighbours and random bands, each angle at least once
  int last_row = cbf::kMaxSamples - depths;
  std::vector<int> rows = {0, depths, last_row, last_row - depths};
  for (int a = 0; a < e.p.num_angles; a++) e.bands.push_back({a, rows[size_t(a) % rows.size()], 0});
  for (int row : extra_rows) e.bands.push_back({below(e.p.num_angles), row, 0});
  while (int(e.bands.size()) < num_bands) {
    int row;
    switch (below(4)) {
      case 0: row = rows[size_t(below(int(rows.size())))]; break;
      case 1: row = last_row - depths * below(64); break;
      default: row = depths * below(cbf::kMaxSamples / depths); break;
    }
    e.bands.push_back({below(e.p.num_angles), row, 0});
  }
  std::shuffle(e.bands.begin(), e.bands.end(), rng);

  // The first band uses the last angle, whose slope the set-up derives last, so a bank
  // flagged ready too early shows up in the first band
  for (size_t i = 0; i < e.bands.size(); i++) {
    if (e.bands[i].angle == e.p.num_angles - 1) {
      std::swap(e.bands[0], e.bands[i]);
      break;
    }
  }
  for (Band& b : e.bands) {
    if (!back_to_back) {
      int kind = below(8);
      b.gap = kind == 0 ? 0 : kind == 1 ? 150 + below(200) : below(40);
    }
  }
  return e;
}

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

  // k = 4 and 8, F = 1 and 2, +-20 degrees, back to back and with gaps, in both banks.
  // The first ensemble's bands are offered while its bank is still being derived.
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, random_angles(32, 20.0), true, 40));
  // At k = 4 and F = 1, THR[m] = 16 m, so rows 16 m step the half-width through every value
  std::vector<int> aperture_rows;
  for (int m = 0; m <= cbf::kHalfAperture; m++) aperture_rows.push_back(16 * m);
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, {20.0, -20.0, 0.0}, true, 48, aperture_rows));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, {-20.0, 20.0, 7.5}, true, 14));
  ensembles.push_back(make_ensemble(4 << 12, 2 << 4, {20.0, -20.0}, false, 10));
  ensembles.push_back(make_ensemble(8 << 12, 1 << 4, {-20.0, 20.0, -3.0}, false, 10));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, random_angles(8, 20.0), true, 12));

  // Largest scale and F-number, where the thresholds saturate at 4096, and a small scale
  // with the full aperture from the first rows
  ensembles.push_back(make_ensemble(0xFFFF, 0xFF, {0.0, 1.0, -1.0}, false, 8));
  ensembles.push_back(make_ensemble(0x0123, 0x11, {30.0, -30.0, 12.0}, true, 12));
  ensembles.push_back(make_ensemble(4 << 12, 1 << 4, random_angles(4, 20.0), false, 8));
  ensembles.push_back(make_ensemble(8 << 12, 2 << 4, {20.0, -20.0}, true, 12));

  long bands = 0;
  for (const Ensemble& e : ensembles) bands += long(e.bands.size());
  std::printf("delay_gen: %zu ensembles, %ld bands, %d channels, %d depths\n", ensembles.size(), bands,
              channels, depths);
  return int(ensembles.size());
}

extern "C" int dg_num_bands(int e) { return int(ensembles[size_t(e)].bands.size()); }
extern "C" int dg_back_to_back(int e) { return ensembles[size_t(e)].back_to_back ? 1 : 0; }
extern "C" int dg_k(int e) { return int(ensembles[size_t(e)].p.k); }
extern "C" int dg_fnum(int e) { return int(ensembles[size_t(e)].p.fnum); }
extern "C" int dg_t0(int e) { return ensembles[size_t(e)].p.t0; }
extern "C" int dg_sin(int e, int a) { return ensembles[size_t(e)].p.sin_code[a]; }
extern "C" int dg_cos(int e, int a) { return ensembles[size_t(e)].p.cos_code[a]; }
extern "C" int dg_window(int e, int j) { return ensembles[size_t(e)].p.window[j]; }
extern "C" int dg_band_angle(int e, int i) { return ensembles[size_t(e)].bands[size_t(i)].angle; }
extern "C" int dg_band_row(int e, int i) { return ensembles[size_t(e)].bands[size_t(i)].row; }
extern "C" int dg_band_gap(int e, int i) { return ensembles[size_t(e)].bands[size_t(i)].gap; }

// o_base of depth j and column p + col * NUM_PAIRS: tx8 - T0 + 2
extern "C" void dg_check_base(int e, int angle, int row, int pair, int depth, int col, int base) {
  const Ensemble& ens = ensembles[size_t(e)];
  int c = pair + col * (channels / 2);
  int r = row + depth;
  int32_t expected = cbf::base8(cbf::tx8(cbf::tx_q23(ens.d, angle, c, r)), ens.p.t0);
  checks++;
  if (base != expected) {
    if (errors < 20) {
      std::printf("ERROR: ensemble %d angle %d row %d pair %d depth %d col %d: base %d, expected %d\n", e,
                  angle, row, pair, depth, col, base, expected);
    }
    errors++;
  }
}

// Ring position i of beat p holds offset ((i - p + H) mod 2H) - H. The model's aperture
// spans 32 offsets; the reduced array holds HALF_APERTURE of them, so M is capped there.
extern "C" void dg_check_ring(int e, int row, int pair, int position, int depth, int rx, int w) {
  const Ensemble& ens = ensembles[size_t(e)];
  int aperture = 2 * half_aperture;
  int off = ((position - pair + half_aperture) % aperture + aperture) % aperture - half_aperture;
  int r = row + depth;
  uint32_t expected_rx = cbf::rx8(ens.d, r, std::abs(off));
  uint32_t expected_w;
  int m = std::min(cbf::half_width(ens.d, r), half_aperture);
  if (half_aperture == cbf::kHalfAperture) {
    expected_w = cbf::weight(ens.p, ens.d, off, r);
  } else {
    expected_w = std::abs(off) > m ? 0 : ens.p.window[cbf::window_index(off, m)] & 0x3FF;
  }
  half_width_seen[m] = true;
  checks++;
  if (uint32_t(rx) != expected_rx || uint32_t(w) != expected_w) {
    if (errors < 20) {
      std::printf(
          "ERROR: ensemble %d row %d pair %d position %d (offset %d) depth %d: rx %d w %d, expected rx %u w %u\n",
          e, row, pair, position, off, depth, rx, w, expected_rx, expected_w);
    }
    errors++;
  }
}

extern "C" int dg_errors() { return int(std::min<long>(errors, 1L << 30)); }

// Every half-width from 0 to HALF_APERTURE, and so every RECIP entry, must have been checked
extern "C" int dg_missing_half_widths() {
  int missing = 0;
  for (int m = 0; m <= half_aperture; m++) {
    if (!half_width_seen[m]) {
      std::printf("ERROR: no row with half-width %d was checked\n", m);
      missing++;
    }
  }
  return missing;
}

extern "C" void dg_summary() { std::printf("delay_gen: %ld values checked, %ld errors\n", checks, errors); }
