// Datapath test bench: scheduler, RF landing, image memory and checks

#include <svdpi.h>

#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

enum Role { kRoleFirst = 0, kRoleMiddle = 1, kRoleLast = 2, kRoleOnly = 3 };

const char* const kRoleName[4] = {"FIRST", "MIDDLE", "LAST", "ONLY"};

constexpr int kMaxSamples = 4096;
constexpr int kBeatBytes = 64;
constexpr int kMaxBurst = 16;
constexpr int kCredits = 4;
constexpr int kTags = 8;
constexpr int kWatchdog = 20000;
constexpr int kTail = 400;
constexpr long kCycleLimit = 4000000;

struct Geometry {
  int channels = 0;
  int depths = 0;
  int row_beats = 0;
  int beat_channels = 0;
  int tile_rows = 0;
  int buf_depth = 0;
  int tile_bands = 0;
};

// One band as issued, with the buffer rows its in-aperture taps read. A half-pitch
// band is two of these that differ only in odd, each with the rows of both.
struct Band {
  int ensemble = 0;
  int pass = 0;
  int angle = 0;
  int role = 0;
  int pitch = 0;
  int odd = 0;
  int row = 0;
  int image_row = 0;
  int tile_band = 0;
  int length = 0;
  int pos_off = 0;
  bool last = false;
  bool output = false;
  bool credit = false;  // takes an output credit: a full-pitch output band or h = 0
  int low = 1;
  int high = 0;
  int need_low = 0;  // as given to the datapath: low and high, or junk when there are no rows
  int need_high = 0;
  long issue_cycle = -1;
  bool skipped = false;  // never prepared, its ensemble was aborted
  bool done = false;     // read done, or skipped
  bool busy_seen = false;
};

// One (tile, angle) pass: the rows it lands and the band that frees each
struct Pass {
  int ensemble = 0;
  int angle = 0;
  int tile = 0;
  int first_band = 0;
  int num_bands = 0;
  int pos_off = 0;
  int low = 1;
  int high = 0;
  std::vector<int> release;
};

struct Ensemble {
  cbf::EnsembleParams params{};
  cbf::Derived derived{};
  std::vector<cbf::Acquisition> acq;
  std::vector<bool> dropped;
  std::vector<int16_t> expected;
  uint32_t expected_sat = 0;
  int bank = 0;
  int tag = 0;
  int epoch = 0;
  int coef_set = 0;
  uint64_t image_bytes = 0;
  int row_bytes = 0;
  std::vector<uint8_t> image;
  std::vector<uint8_t> writes;
  uint64_t sat_seen = 0;
  int first_band = 0;
  int num_bands = 0;
  int first_pass = 0;
  int num_passes = 0;
  bool started = false;
  bool aborted = false;
  long abort_cycle = -1;
  bool final_issued = false;
  bool complete = false;
  long complete_cycle = -1;
  int bursts = 0;
  int output_issued = 0;
  int credited = 0;
  bool released = false;
  std::string kind;
};

struct Burst {
  uint64_t addr = 0;
  int len = 0;
  int tag = 0;
  bool final = false;
  int ensemble = -1;
  int done = 0;
};

struct WBeat {
  uint32_t word[16];
  bool last;
};

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

class Bench {
 public:
  Bench(int seed, const Geometry& geometry, int ensembles, int abort_mode, int verbose)
      : seed_(seed),
        g_(geometry),
        rng_(mix64(static_cast<uint64_t>(seed))),
        done_rng_(mix64(~static_cast<uint64_t>(seed))),
        verbose_(verbose) {
    occupant_.assign(g_.buf_depth, -1);
    for (int e = 0; e < ensembles; ++e) build_ensemble(e);
    for (int e = 0; e < ensembles; ++e) plan_ensemble(e);
    write_row_ = passes_.empty() ? 0 : passes_[0].low;
    if (abort_mode > 0 || (abort_mode == 0 && ensembles >= 3 && chance(0.5))) {
      // With more ensembles than tags, abort one whose tag is handed out again
      abort_ensemble_ = rand_int(0, ensembles > kTags ? ensembles - kTags - 1 : ensembles - 2);
      const Ensemble& en = ens_[abort_ensemble_];
      abort_band_ = en.first_band + rand_int(0, en.num_bands * 3 / 4);
      std::printf("ensemble %d will be aborted after band %d is issued\n", abort_ensemble_, abort_band_);
    }
    if (verbose_) {
      for (size_t k = 0; k < passes_.size(); ++k) {
        const Pass& pass = passes_[k];
        std::printf("pass %zu: ensemble %d angle %d tile %d bands %d..%d rows %d..%d pos_off %d\n", k, pass.ensemble,
                    pass.angle, pass.tile, pass.first_band, pass.first_band + pass.num_bands - 1, pass.low, pass.high,
                    pass.pos_off);
      }
    }
    std::printf("datapath test: seed %d, %d channels x %d depths, %d ensembles, %zu passes, %zu bands\n",
                seed_, g_.channels, g_.depths, ensembles, passes_.size(), bands_.size());
  }

  int cfg_field(int e, int field, int index) const;
  int step(const int* in, uint64_t aw_addr, const svBitVecVal* w_data, int* out, svBitVecVal* wr_bits);
  int finish();

 private:
  // Scenario
  int rand_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  // The done handshake draws from its own generator, so the rest of a seed's scenario does not
  // depend on it
  bool done_chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(done_rng_) < p; }
  void build_ensemble(int e);
  void choose_params(int e, cbf::EnsembleParams& p, std::string& kind);
  void draw_coefs(cbf::EnsembleParams& p, bool coherent);
  bool params_legal(const cbf::EnsembleParams& p) const;
  void plan_ensemble(int e);
  void rows_read(const Ensemble& en, int angle, int row, int length, int* low, int* high) const;
  int sample(int e, int angle, int row, int channel) const;

  // Cycle behaviour
  void error(const char* fmt, ...);
  void observe(const int* in, uint64_t aw_addr, const svBitVecVal* w_data);
  void drain_bursts();
  void drive(int* out, svBitVecVal* wr_bits);
  bool landed(const Band& b) const;
  void skip_to_next(int* index) const;
  void abort_ensemble(int e);
  void settle_aborted();
  bool tag_free(int e) const;
  bool ended(int e) const;
  int ensemble_of_tag(int tag, const char* what);
  void check_ensemble(int e);
  void dump_state();
  void new_phase();

  int seed_;
  Geometry g_;
  std::mt19937_64 rng_;
  std::mt19937_64 done_rng_;
  int verbose_;
  int errors_ = 0;
  long cycle_ = 0;
  long last_progress_ = 0;

  std::vector<Ensemble> ens_;
  std::vector<Pass> passes_;
  std::vector<Band> bands_;

  // Configuration banks
  int bank_ensemble_[2] = {-1, -1};
  bool bank_ready_[2] = {false, false};
  long bank_load_cycle_[2] = {-1, -1};
  int next_load_ = 0;
  int load_driven_ = 0;
  int load_ensemble_[2] = {0, 0};
  int coef_ensemble_[2] = {0, 0};
  int coef_loads_ = 0;
  int coef_crossed_ = 0;

  // Preparation and issue
  int prep_next_ = 0;
  bool prep_driven_ = false;
  int issue_next_ = 0;
  bool issue_wanted_ = false;
  int read_done_ = 0;
  int issued_ = 0;
  std::deque<int> in_flight_;
  int abort_ensemble_ = -1;
  int abort_band_ = -1;
  long abort_at_ = -1;
  int credits_ = kCredits;
  std::deque<int> credit_owner_;
  double issue_gap_ = 0.0;
  double prep_gap_ = 0.0;

  // Done handshake
  int done_pending_ = -1;
  double done_prob_ = 1.0;
  long done_waits_ = 0;
  long ready_alone_aborted_ = 0;

  // Buffer landing
  std::vector<int> occupant_;
  int write_pass_ = 0;
  int write_row_ = 0;
  int write_beat_ = 0;
  bool write_driven_ = false;
  int write_pos_ = 0;
  double write_gap_ = 0.0;

  // Image memory
  std::deque<Burst> aw_queue_;
  std::deque<WBeat> w_queue_;
  bool aw_ready_ = false;
  long aw_valid_start_ = -1;
  uint64_t aw_held_[4] = {0, 0, 0, 0};
  bool w_held_ = false;
  WBeat w_held_beat_{};
  bool w_ready_ = false;
  double aw_prob_ = 1.0;
  double w_prob_ = 1.0;
  long phase_end_ = 0;
  long bursts_total_ = 0;
  long beats_total_ = 0;

  // End of test
  bool all_done_ = false;
  long tail_start_ = 0;
  bool finished_ = false;
  long busy_cycles_ = 0;

  // Coverage
  long last_issue_cycle_ = -1000;
  long back_to_back_ = 0;
  long waits_rows_ = 0;
  long waits_credit_ = 0;
  long stale_rows_ = 0;
  long rows_landed_ = 0;
  int tags_reused_ = 0;
  int aborted_tags_reused_ = 0;
  long second_halves_after_abort_ = 0;
  long second_halves_back_to_back_ = 0;
  long pitch_changes_back_to_back_ = 0;
  int last_issued_pitch_ = -1;
};

void Bench::error(const char* fmt, ...) {
  ++errors_;
  if (errors_ > 40) return;
  char text[1024];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("ERROR cycle %ld: %s\n", cycle_, text);
}

// Descriptor checks of the interface: angle limits here, the band span from the model
bool Bench::params_legal(const cbf::EnsembleParams& p) const {
  if (p.k == 0 || p.fnum == 0) return false;
  for (int a = 0; a < p.num_angles; ++a) {
    if (p.cos_code[a] < (1 << 21)) return false;
    if (std::abs(p.sin_code[a]) > (1 << 21)) return false;
  }
  if (!cbf::band_span_ok(p, g_.channels)) return false;
  return p.first_row + p.row_count <= kMaxSamples;
}

void Bench::choose_params(int e, cbf::EnsembleParams& p, std::string& kind) {
  const bool full = g_.channels >= 128;
  p.num_angles = full ? (e == 1 ? 2 : 1) : rand_int(1, 4);
  p.pitch = full ? (e == 1 ? 1 : 0) : (chance(0.5) ? 1 : 0);
  const int k_pick = rand_int(0, 9);
  p.k = k_pick < 4 ? 16384 : k_pick < 8 ? 32768 : static_cast<uint32_t>(rand_int(4096, 40000));
  p.fnum = static_cast<uint32_t>(rand_int(16, 32));
  for (int a = 0; a < 32; ++a) {
    double deg = rand_int(0, 7) == 0 ? (chance(0.5) ? 20.0 : -20.0) : rand_int(-2000, 2000) / 100.0;
    if (a > 0 && chance(0.15)) deg = 0.0;
    const double rad = deg * M_PI / 180.0;
    p.sin_code[a] = static_cast<int32_t>(std::llround(std::sin(rad) * (1 << 22)));
    p.cos_code[a] = static_cast<int32_t>(std::llround(std::cos(rad) * (1 << 22)));
  }
  if (full) {
    p.row_count = e == 0 ? 8 : 16;
  } else if (e % 4 == 3 && seed_ % 2 == 0) {
    p.row_count = 8 * rand_int(65, 140);  // two or three tiles
  } else {
    p.row_count = 8 * rand_int(1, 8);
  }
  const int fr_pick = rand_int(0, 9);
  if (fr_pick < 5) {
    p.first_row = 0;
  } else if (fr_pick < 8) {
    p.first_row = rand_int(1, 400);
  } else {
    p.first_row = rand_int(1, kMaxSamples - p.row_count);
  }
  const int end_row = p.first_row + p.row_count;
  const int t0_pick = rand_int(0, 9);
  int t0_samples;
  if (t0_pick < 4) {
    t0_samples = rand_int(-40, 40);
    kind = "t0 near 0";
  } else if (t0_pick < 7) {
    t0_samples = rand_int(p.first_row / 2, std::min(4095, end_row + 40));  // delays before zero
    kind = "t0 large positive";
  } else {
    t0_samples = -rand_int(50, 4095);
    kind = "t0 negative";
  }
  p.t0 = t0_samples * 256 + rand_int(-255, 255);
  p.t0 = std::max(-(1 << 20) + 1, std::min((1 << 20) - 1, p.t0));
  static const int kShifts[] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 7, 8, 10, 15};
  p.out_shift = kShifts[rand_int(0, 12)];
  p.image_base = (static_cast<uint64_t>((e * 37) % 250 + 1) << 32) |
                 (static_cast<uint64_t>(rand_int(0, 0xfffff)) << 12);
  const int window_kind = rand_int(0, 5);
  for (int j = 0; j < 64; ++j) {
    int w = rand_int(0, 1023);
    if (window_kind == 0) w = 1023;
    if (window_kind == 1 && chance(0.3)) w = 0;
    p.window[j] = static_cast<uint16_t>(w);
  }
}

// Coefficient table of an epoch: a windowed sinc with noise, random codes, or large
// codes that drive coherent data to the limits of the sums
void Bench::draw_coefs(cbf::EnsembleParams& p, bool coherent) {
  const bool realistic = chance(0.5);
  for (int ph = 0; ph < cbf::kCoefSets; ++ph) {
    for (int j = 0; j < cbf::kNumTaps; ++j) {
      int h;
      if (coherent) {
        h = rand_int(1200, 2047);
      } else if (realistic) {
        const double x = j - cbf::kTapLead - ph / 64.0;
        const double sinc = std::fabs(x) < 1e-9 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        const double window = 0.5 + 0.5 * std::cos(M_PI * x / (cbf::kNumTaps / 2 + 0.5));
        h = static_cast<int>(std::lround(1024.0 * sinc * window)) + rand_int(-40, 40);
      } else {
        h = rand_int(-2048, 2047);
      }
      p.coef[ph][j] = static_cast<int16_t>(std::max(-2048, std::min(2047, h)));
    }
  }
}

void Bench::build_ensemble(int e) {
  ens_.emplace_back();
  Ensemble& en = ens_.back();
  cbf::EnsembleParams& p = en.params;

  // Coherent full-scale data drives the sums to their limits and the output into saturation
  const bool full = g_.channels >= 128;
  const int amp_pick = full && e == 2 ? 0 : rand_int(0, 4);
  const int amp = amp_pick <= 1 ? 8191 : amp_pick == 2 ? 2000 : amp_pick == 3 ? 300 : 40;
  const bool coherent = amp_pick == 0;
  const bool wide = coherent && (full || chance(0.5));
  const int level = chance(0.5) ? 8191 : -8192;

  for (int tries = 0;; ++tries) {
    p = cbf::EnsembleParams{};
    choose_params(e, p, en.kind);
    if (params_legal(p)) break;
    if (tries > 1000) {
      std::printf("FATAL: no legal ensemble drawn\n");
      std::exit(2);
    }
  }
  if (coherent) {
    en.kind += ", coherent";
    if (wide) {
      // Deep rows, small K and F open the whole aperture, so every column sums 64 elements
      p.k = static_cast<uint32_t>(rand_int(4096, 8192));
      p.fnum = 16;
      p.first_row = rand_int(300, 1500);
      p.t0 = rand_int(-40, 40) * 256;
      en.kind = "t0 near 0, coherent, full aperture";
      if (!params_legal(p)) {
        std::printf("FATAL: full-aperture ensemble is not legal\n");
        std::exit(2);
      }
    }
    for (int j = 0; j < 64; ++j) p.window[j] = static_cast<uint16_t>(rand_int(900, 1023));
    p.out_shift = rand_int(0, 11);
  }

  // Coefficient epochs: a run of ensembles shares one table, and the epochs take the
  // two sets in turn, so a bank often uses the set of the other number
  if (e == 0 || coherent || chance(0.5)) {
    en.epoch = e == 0 ? 0 : ens_[e - 1].epoch + 1;
    draw_coefs(p, coherent);
  } else {
    en.epoch = ens_[e - 1].epoch;
    std::memcpy(p.coef, ens_[e - 1].params.coef, sizeof p.coef);
  }
  en.coef_set = en.epoch % 2;
  en.derived = cbf::derive(p, g_.channels);
  en.bank = e % 2;
  en.tag = e % kTags;
  en.row_bytes = en.derived.columns * 2;
  en.image_bytes = static_cast<uint64_t>(p.row_count) * en.row_bytes;
  en.image.assign(en.image_bytes, 0);
  en.writes.assign(en.image_bytes, 0);

  // Dropped angles, never all of them
  en.dropped.assign(p.num_angles, false);
  int kept = p.num_angles;
  for (int a = 0; a < p.num_angles; ++a) {
    if (kept > 1 && chance(0.15)) {
      en.dropped[a] = true;
      --kept;
    }
  }

  // Acquisitions: length from the rows the image reads, some short
  std::vector<bool> masked(g_.channels, false);
  if (chance(0.5)) {
    for (int c = 0; c < g_.channels; ++c) masked[c] = chance(0.1);
  }
  en.acq.resize(p.num_angles);
  for (int a = 0; a < p.num_angles; ++a) {
    int low = INT_MAX, high = -1;
    for (int row = p.first_row; row < p.first_row + p.row_count; row += g_.depths) {
      int l, h;
      rows_read(en, a, row, kMaxSamples, &l, &h);
      if (l <= h) {
        low = std::min(low, l);
        high = std::max(high, h);
      }
    }
    int length;
    const int pick = rand_int(0, 19);
    if (high < 0) {
      length = rand_int(1, 200);
    } else if (pick < 11 || wide) {
      length = std::min(kMaxSamples, high + 1 + rand_int(0, 20));
    } else if (pick < 16) {
      length = std::max(1, rand_int(std::max(1, low), high + 1));
    } else if (pick < 18) {
      length = rand_int(1, 8);
    } else {
      length = kMaxSamples;
    }
    cbf::Acquisition& q = en.acq[a];
    q.length = length;
    q.num_channels = g_.channels;
    q.samples.assign(static_cast<size_t>(length) * g_.channels, 0);
    for (int row = 0; row < length; ++row) {
      for (int c = 0; c < g_.channels; ++c) {
        if (!masked[c]) q.samples[static_cast<size_t>(row) * g_.channels + c] = static_cast<int16_t>(
            coherent ? std::max(-8192, std::min(8191, level + rand_int(-300, 300))) : rand_int(-amp - 1, amp));
      }
    }
  }

  // Expected image from the reference model
  std::vector<const cbf::Acquisition*> acqs(p.num_angles, nullptr);
  for (int a = 0; a < p.num_angles; ++a) {
    if (!en.dropped[a]) acqs[a] = &en.acq[a];
  }
  en.expected = cbf::beamform(p, acqs, g_.channels, &en.expected_sat);
  if (en.expected.size() != static_cast<size_t>(p.row_count) * en.derived.columns) {
    std::printf("FATAL: model image has %zu pixels, expected %d\n", en.expected.size(),
                p.row_count * en.derived.columns);
    std::exit(2);
  }

  std::string angles;
  for (int a = 0; a < p.num_angles; ++a) {
    char text[96];
    std::snprintf(text, sizeof text, " %s%.2f/L%d", en.dropped[a] ? "x" : "",
                  std::asin(p.sin_code[a] / 4194304.0) * 180.0 / M_PI, en.acq[a].length);
    angles += text;
  }
  const long nonzero = std::count_if(en.expected.begin(), en.expected.end(), [](int16_t v) { return v != 0; });
  std::printf("ensemble %d: %s pitch, bank %d tag %d epoch %d set %d, angles%s, K %u FNUM %u T0 %d (%s), rows %d+%d, "
              "shift %d, amplitude %d, model: %ld of %zu pixels nonzero, %u saturated\n",
              e, p.pitch ? "half" : "full", en.bank, en.tag, en.epoch, en.coef_set, angles.c_str(), p.k, p.fnum, p.t0,
              en.kind.c_str(), p.first_row, p.row_count, p.out_shift, amp, nonzero, en.expected.size(), en.expected_sat);
}

// Rows of [0, length) that the in-aperture taps of a band read, from the model's
// delays, over every grid column of either pitch
void Bench::rows_read(const Ensemble& en, int angle, int row, int length, int* low, int* high) const {
  const cbf::Derived& d = en.derived;
  int lo = INT_MAX, hi = INT_MIN;
  for (int depth = 0; depth < g_.depths; ++depth) {
    const int r = row + depth;
    const int v = cbf::half_width(d, r);
    for (int column = 0; column < d.columns; ++column) {
      const int32_t base = cbf::base8(cbf::tx8(cbf::tx_q23(d, angle, column, r)), en.params.t0);
      for (int element = 0; element < g_.channels; ++element) {
        if (!cbf::in_columns(d, element, column)) continue;
        const int offset = cbf::offset(d, element, column);
        if (std::abs(offset) > v) continue;
        const int32_t t = cbf::t64(base, cbf::rx8(d, r, std::abs(offset)));
        const int n = t >> 6;
        for (int tap = 0; tap < cbf::kNumTaps; ++tap) {
          const int tap_row = n - cbf::kTapLead + tap;
          if (tap_row < 0 || tap_row >= length) continue;
          lo = std::min(lo, tap_row);
          hi = std::max(hi, tap_row);
        }
      }
    }
  }
  if (lo > hi) {
    *low = 1;
    *high = 0;
  } else {
    *low = lo;
    *high = hi;
  }
}

// Bands in issue order: tiles, then the angles not dropped, then the bands of the tile
void Bench::plan_ensemble(int e) {
  Ensemble& en = ens_[e];
  const cbf::EnsembleParams& p = en.params;
  std::vector<int> kept;
  for (int a = 0; a < p.num_angles; ++a) {
    if (!en.dropped[a]) kept.push_back(a);
  }
  en.first_band = static_cast<int>(bands_.size());
  en.first_pass = static_cast<int>(passes_.size());
  const int tile_rows = p.pitch ? g_.tile_rows / 2 : g_.tile_rows;
  const int halves = p.pitch ? 2 : 1;
  const int tiles = (p.row_count + tile_rows - 1) / tile_rows;
  for (int tile = 0; tile < tiles; ++tile) {
    const int tile_first = tile * tile_rows;
    const int tile_end = std::min(p.row_count, tile_first + tile_rows);
    for (size_t k = 0; k < kept.size(); ++k) {
      const int a = kept[k];
      Pass pass;
      pass.ensemble = e;
      pass.angle = a;
      pass.tile = tile;
      pass.first_band = static_cast<int>(bands_.size());
      int role = kRoleMiddle;
      if (kept.size() == 1) {
        role = kRoleOnly;
      } else if (k == 0) {
        role = kRoleFirst;
      } else if (k + 1 == kept.size()) {
        role = kRoleLast;
      }
      int low = INT_MAX, high = INT_MIN;
      for (int image_row = tile_first; image_row < tile_end; image_row += g_.depths) {
        Band b;
        b.ensemble = e;
        b.pass = static_cast<int>(passes_.size());
        b.angle = a;
        b.role = role;
        b.pitch = p.pitch;
        b.row = p.first_row + image_row;
        b.image_row = image_row;
        b.tile_band = (image_row % tile_rows) / g_.depths;
        b.length = en.acq[a].length;
        b.output = role == kRoleLast || role == kRoleOnly;
        b.last = tile + 1 == tiles && k + 1 == kept.size() && image_row + g_.depths >= tile_end;
        rows_read(en, a, b.row, b.length, &b.low, &b.high);
        b.need_low = b.low <= b.high ? b.low : rand_int(0, kMaxSamples - 1);
        b.need_high = b.low <= b.high ? b.high : rand_int(0, kMaxSamples - 1);
        if (b.low <= b.high) {
          if (b.high - b.low + 1 > g_.buf_depth) {
            std::printf("FATAL: band at row %d of ensemble %d reads %d rows, more than the buffer\n", b.row, e,
                        b.high - b.low + 1);
            std::exit(2);
          }
          low = std::min(low, b.low);
          high = std::max(high, b.high);
        }
        // The second half releases the rows, after both halves have read them
        for (int odd = 0; odd < halves; ++odd) {
          b.odd = odd;
          b.credit = b.output && odd == 0;
          bands_.push_back(b);
        }
      }
      pass.num_bands = static_cast<int>(bands_.size()) - pass.first_band;
      if (low <= high) {
        // Rows past the acquisition are landed too, with stale data the array must ignore
        if (high == en.acq[a].length - 1 && chance(0.6)) high = std::min(kMaxSamples - 1, high + rand_int(1, 8));
        pass.low = low;
        pass.high = high;
        pass.release.assign(high - low + 1, -1);
        for (int i = 0; i < pass.num_bands; ++i) {
          const Band& b = bands_[pass.first_band + i];
          for (int r = b.low; r <= b.high; ++r) pass.release[r - low] = pass.first_band + i;
        }
      }

      // Buffer offset: often right behind the previous pass, so both can be resident
      int pos_off = rand_int(0, g_.buf_depth - 1);
      if (!passes_.empty() && pass.low <= pass.high && chance(0.6)) {
        const Pass& prev = passes_.back();
        if (prev.low <= prev.high) {
          const int prev_span = prev.high - prev.low + 1;
          const int span = pass.high - pass.low + 1;
          if (prev_span + span <= g_.buf_depth) {
            const int start = prev.high + prev.pos_off + 1 + rand_int(0, g_.buf_depth - prev_span - span);
            pos_off = ((start - pass.low) % g_.buf_depth + g_.buf_depth) % g_.buf_depth;
          }
        }
      }
      pass.pos_off = pos_off;
      for (int i = 0; i < pass.num_bands; ++i) bands_[pass.first_band + i].pos_off = pos_off;
      passes_.push_back(std::move(pass));
    }
  }
  en.num_bands = static_cast<int>(bands_.size()) - en.first_band;
  en.num_passes = static_cast<int>(passes_.size()) - en.first_pass;
}

// Stored sample, or stale data for rows outside the acquisition
int Bench::sample(int e, int angle, int row, int channel) const {
  const cbf::Acquisition& q = ens_[e].acq[angle];
  if (row >= 0 && row < q.length) return q.samples[static_cast<size_t>(row) * g_.channels + channel];
  const uint64_t h = mix64((static_cast<uint64_t>(seed_) << 40) ^ (static_cast<uint64_t>(e) << 32) ^
                           (static_cast<uint64_t>(angle) << 24) ^ (static_cast<uint64_t>(row) << 8) ^
                           static_cast<uint64_t>(channel));
  return static_cast<int>(h & 0x3fff) - 0x2000;
}

// Field numbers follow bank_of() in the testbench top
int Bench::cfg_field(int e, int field, int index) const {
  if (e < 0 || e >= static_cast<int>(ens_.size())) return 0;
  const cbf::EnsembleParams& p = ens_[e].params;
  switch (field) {
    case 0:
      return p.num_angles;
    case 1:
      return index < p.num_angles ? p.sin_code[index] : static_cast<int32_t>(mix64(e * 64 + index) & 0xffffff);
    case 2:
      return index < p.num_angles ? p.cos_code[index] : static_cast<int32_t>(mix64(e * 64 + index + 32) & 0xffffff);
    case 3:
      return static_cast<int>(p.k);
    case 4:
      return static_cast<int>(p.fnum);
    case 5:
      return p.t0;
    case 6:
      return p.first_row;
    case 7:
      return p.row_count;
    case 8:
      return p.out_shift;
    case 9:
      return static_cast<int>(p.image_base & 0xffffffffu);
    case 10:
      return static_cast<int>(p.image_base >> 32);
    case 11:
      return p.window[index];
    case 12:
      return p.coef[index / cbf::kNumTaps][index % cbf::kNumTaps];
    case 13:
      return ens_[e].coef_set;
    case 14:
      return ens_[e].params.pitch;
    default:
      return 0;
  }
}

bool Bench::landed(const Band& b) const {
  if (b.low > b.high) return true;
  if (write_pass_ != b.pass) return write_pass_ > b.pass;
  return write_row_ > b.high;
}

int Bench::ensemble_of_tag(int tag, const char* what) {
  for (size_t e = 0; e < ens_.size(); ++e) {
    if (ens_[e].tag == tag && ens_[e].started && !ens_[e].complete && !ens_[e].released) {
      return static_cast<int>(e);
    }
  }
  error("%s with tag %d, which no ensemble in flight holds", what, tag);
  return -1;
}

void Bench::new_phase() {
  // Slow write phases fill the four band buffers, so issue waits for credits
  static const double kAw[] = {1.0, 1.0, 0.7, 0.3, 0.05};
  static const double kW[] = {1.0, 0.7, 0.7, 0.3, 0.9, 0.03};
  static const double kWrite[] = {0.0, 0.0, 0.2, 0.6};
  aw_prob_ = kAw[rand_int(0, 4)];
  w_prob_ = kW[rand_int(0, 5)];
  write_gap_ = kWrite[rand_int(0, 3)];
  static const double kIssue[] = {0.0, 0.0, 0.0, 0.1, 0.5};
  issue_gap_ = kIssue[rand_int(0, 4)];
  prep_gap_ = chance(0.3) ? 0.3 : 0.0;
  phase_end_ = cycle_ + rand_int(50, 1500);
  static const double kDone[] = {1.0, 0.7, 0.3};
  done_prob_ = kDone[std::uniform_int_distribution<int>(0, 2)(done_rng_)];
}

// Inputs: what the design drove in the cycle that ends at this edge
enum Input {
  kInCfgReady,
  kInPrepReady,
  kInIssueReady,
  kInIssue,
  kInReadDone,
  kInBusy,
  kInCredit,
  kInSatValid,
  kInSatTag,
  kInSatCount,
  kInAwValid,
  kInAwLen,
  kInAwTag,
  kInAwFinal,
  kInWValid,
  kInWLast,
  kInputs
};

enum Output {
  kOutCfgLoad,
  kOutCfgEnsemble0,
  kOutCfgEnsemble1,
  kOutPrepValid,
  kOutBank,
  kOutTag,
  kOutAngle,
  kOutRole,
  kOutRow,
  kOutImageRow,
  kOutTileBand,
  kOutLength,
  kOutPosOff,
  kOutLast,
  kOutIssueWant,
  kOutWrValid,
  kOutWrPos,
  kOutWrBeat,
  kOutAwReady,
  kOutWReady,
  kOutAbortValid,
  kOutAbortTag,
  kOutDoneValid,
  kOutDoneReady,
  kOutDoneTag,
  kOutCoefLoad,
  kOutCoefEnsemble0,
  kOutCoefEnsemble1,
  kOutPitch,
  kOutOdd,
  kOutNeedLow,
  kOutNeedHigh,
  kOutNeedEmpty,
  kOutputs
};

void Bench::observe(const int* in, uint64_t aw_addr, const svBitVecVal* w_data) {
  bool progress = false;

  // Buffer write driven in this cycle has landed
  if (write_driven_) {
    progress = true;
    const Pass& pass = passes_[write_pass_];
    if (++write_beat_ == g_.row_beats) {
      occupant_[write_pos_] = pass.release[write_row_ - pass.low];
      ++rows_landed_;
      if (write_row_ >= ens_[pass.ensemble].acq[pass.angle].length) ++stale_rows_;
      if (verbose_ > 2) std::printf("cycle %ld: row %d of pass %d at %d for band %d\n", cycle_, write_row_, write_pass_, write_pos_, occupant_[write_pos_]);
      write_beat_ = 0;
      if (++write_row_ > pass.high) {
        ++write_pass_;
        write_row_ = write_pass_ < static_cast<int>(passes_.size()) ? passes_[write_pass_].low : 0;
      }
    }
  }

  // Configuration banks
  for (int b = 0; b < 2; ++b) {
    const bool ready = (in[kInCfgReady] >> b) & 1;
    if (load_driven_ >> b & 1) {
      bank_load_cycle_[b] = cycle_;
      continue;
    }
    if (bank_ensemble_[b] < 0) continue;
    if (!bank_ready_[b]) {
      if (ready && cycle_ == bank_load_cycle_[b] + 1) {
        error("bank %d: cfg_ready still high in the cycle after i_cfg_load", b);
      } else if (ready) {
        bank_ready_[b] = true;
        progress = true;
        if (verbose_) std::printf("cycle %ld: bank %d ready for ensemble %d\n", cycle_, b, bank_ensemble_[b]);
      }
    } else if (!ready) {
      error("bank %d: cfg_ready dropped without a load", b);
    }
  }

  // Preparation
  if (prep_driven_ && in[kInPrepReady]) {
    ++prep_next_;
    skip_to_next(&prep_next_);
    prep_driven_ = false;
    progress = true;
  }

  // Issue
  if (in[kInIssueReady] && issue_next_ >= prep_next_) {
    error("o_issue_ready high with no prepared band waiting (prepared %d, issued %d)", prep_next_, issue_next_);
  }
  if (in[kInIssue]) {
    progress = true;
    if (!issue_wanted_ || issue_next_ >= static_cast<int>(bands_.size())) {
      error("i_issue seen without intent");
    } else {
      Band& b = bands_[issue_next_];
      b.issue_cycle = cycle_;
      Ensemble& en = ens_[b.ensemble];
      if (!en.started && b.ensemble >= kTags) {
        ++tags_reused_;
        if (ens_[b.ensemble - kTags].aborted) ++aborted_tags_reused_;
      }
      en.started = true;
      if (b.credit) {
        if (credits_ <= 0) error("issued an output band without a credit");
        --credits_;
        ++en.output_issued;
        credit_owner_.push_back(b.ensemble);
      }
      if (b.odd == 1 && (issue_next_ == 0 || bands_[issue_next_ - 1].issue_cycle < 0)) {
        error("second half of band %d issued without its first half", issue_next_ - 1);
      }
      if (b.odd == 1 && en.aborted) ++second_halves_after_abort_;
      if (cycle_ - last_issue_cycle_ == g_.channels / 2) {
        ++back_to_back_;
        if (b.odd == 1) ++second_halves_back_to_back_;
        if (b.odd == 0 && last_issued_pitch_ >= 0 && b.pitch != last_issued_pitch_) ++pitch_changes_back_to_back_;
      }
      last_issue_cycle_ = cycle_;
      last_issued_pitch_ = b.pitch;
      in_flight_.push_back(issue_next_);
      ++issued_;
      if (issue_next_ == abort_band_) abort_at_ = cycle_ + rand_int(2, 80);
      if (verbose_ > 1) {
        std::printf("cycle %ld: issue band %d (ens %d angle %d %s row %d half %d tile_band %d pos_off %d rows "
                    "%d..%d), %d credits left\n",
                    cycle_, issue_next_, b.ensemble, b.angle, kRoleName[b.role], b.row, b.odd, b.tile_band, b.pos_off,
                    b.low, b.high, credits_);
      }
      ++issue_next_;
      skip_to_next(&issue_next_);
    }
  }
  if (in[kInBusy]) {
    ++busy_cycles_;
    for (int b : in_flight_) bands_[b].busy_seen = true;
  }

  // Band progress
  if (in[kInReadDone]) {
    progress = true;
    if (in_flight_.empty()) {
      error("o_read_done with every issued band already done (%d issued)", issued_);
    } else {
      Band& b = bands_[in_flight_.front()];
      b.done = true;
      if (!b.busy_seen && !in[kInBusy]) error("band %d read its rows without o_busy", in_flight_.front());
      in_flight_.pop_front();
      ++read_done_;
    }
  }
  // Band buffers drain in arrival order, so credits come back in output issue order
  if (in[kInCredit]) {
    progress = true;
    if (++credits_ > kCredits) error("o_credit returned more credits than the four band buffers");
    if (credit_owner_.empty()) {
      error("o_credit with no output band issued");
    } else {
      ++ens_[credit_owner_.front()].credited;
      credit_owner_.pop_front();
    }
  }
  if (in[kInSatValid]) {
    if (in[kInSatCount] > 2 * g_.depths) error("o_sat_count %d above the pixels of a beat", in[kInSatCount]);
    const int e = ensemble_of_tag(in[kInSatTag], "o_sat_valid");
    if (e >= 0) ens_[e].sat_seen += static_cast<uint64_t>(in[kInSatCount]);
  }

  // Image write requests; a request once offered must stay until taken
  const uint64_t aw_now[4] = {aw_addr, static_cast<uint64_t>(in[kInAwLen]), static_cast<uint64_t>(in[kInAwTag]),
                              static_cast<uint64_t>(in[kInAwFinal])};
  if (in[kInAwValid] && aw_valid_start_ >= 0 && !std::equal(aw_now, aw_now + 4, aw_held_)) {
    error("image write request changed while waiting for i_aw_ready");
  }
  if (in[kInAwValid]) std::copy(aw_now, aw_now + 4, aw_held_);
  if (in[kInAwValid] && aw_valid_start_ < 0) aw_valid_start_ = cycle_;
  if (!in[kInAwValid] && aw_valid_start_ >= 0) error("o_aw_valid withdrawn before i_aw_ready");
  if (!in[kInAwValid]) aw_valid_start_ = -1;
  if (in[kInAwValid] && aw_ready_) {
    progress = true;
    ++bursts_total_;
    Burst burst;
    burst.addr = aw_addr;
    burst.len = in[kInAwLen];
    burst.tag = in[kInAwTag];
    burst.final = in[kInAwFinal] != 0;
    burst.ensemble = ensemble_of_tag(burst.tag, "image burst");
    const uint64_t bytes = static_cast<uint64_t>(burst.len + 1) * kBeatBytes;
    if (burst.len >= kMaxBurst) error("burst of %d beats at 0x%llx", burst.len + 1, (unsigned long long)aw_addr);
    if (aw_addr % kBeatBytes != 0) error("burst address 0x%llx not beat aligned", (unsigned long long)aw_addr);
    if ((aw_addr & ~0xfffULL) != ((aw_addr + bytes - 1) & ~0xfffULL)) {
      error("burst at 0x%llx of %d beats crosses 4 KiB", (unsigned long long)aw_addr, burst.len + 1);
    }
    if (aw_addr >> 40) error("burst address 0x%llx beyond 40 bits", (unsigned long long)aw_addr);
    if (burst.ensemble >= 0) {
      Ensemble& en = ens_[burst.ensemble];
      ++en.bursts;
      if (en.aborted && aw_valid_start_ > en.abort_cycle) {
        error("burst at 0x%llx of ensemble %d (tag %d) offered in cycle %ld, after its abort in cycle %ld",
              (unsigned long long)aw_addr, burst.ensemble, burst.tag, aw_valid_start_, en.abort_cycle);
      }
      if (en.final_issued) error("burst of ensemble %d after its final burst", burst.ensemble);
      if (burst.final) {
        en.final_issued = true;
        if (issue_next_ < en.first_band + en.num_bands) {
          error("final burst of ensemble %d before its last band was issued", burst.ensemble);
        }
      }
      if (aw_addr < en.params.image_base || aw_addr + bytes > en.params.image_base + en.image_bytes) {
        error("burst at 0x%llx (%d beats) outside the image of ensemble %d (0x%llx, %llu bytes)",
              (unsigned long long)aw_addr, burst.len + 1, burst.ensemble,
              (unsigned long long)en.params.image_base, (unsigned long long)en.image_bytes);
        burst.ensemble = -1;
      }
    }
    aw_queue_.push_back(burst);
    aw_valid_start_ = -1;
  }
  if (w_held_) {
    bool same = in[kInWValid] && (in[kInWLast] != 0) == w_held_beat_.last;
    for (int i = 0; i < 16 && same; ++i) same = w_data[i] == w_held_beat_.word[i];
    if (!same) error("write data withdrawn or changed while waiting for i_w_ready");
  }
  w_held_ = in[kInWValid] && !w_ready_;
  if (w_held_) {
    for (int i = 0; i < 16; ++i) w_held_beat_.word[i] = w_data[i];
    w_held_beat_.last = in[kInWLast] != 0;
  }
  if (in[kInWValid] && w_ready_) {
    progress = true;
    ++beats_total_;
    WBeat beat;
    for (int i = 0; i < 16; ++i) beat.word[i] = w_data[i];
    beat.last = in[kInWLast] != 0;
    w_queue_.push_back(beat);
  }
  drain_bursts();
  if (progress) last_progress_ = cycle_;
}

void Bench::drain_bursts() {
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    Burst& burst = aw_queue_.front();
    const WBeat& beat = w_queue_.front();
    if (beat.last != (burst.done == burst.len)) {
      error("o_w_last %d on beat %d of a %d-beat burst at 0x%llx", beat.last, burst.done, burst.len + 1,
            (unsigned long long)burst.addr);
    }
    if (burst.ensemble >= 0) {
      Ensemble& en = ens_[burst.ensemble];
      const uint64_t offset = burst.addr + static_cast<uint64_t>(burst.done) * kBeatBytes - en.params.image_base;
      for (int i = 0; i < kBeatBytes; ++i) {
        en.image[offset + i] = static_cast<uint8_t>(beat.word[i / 4] >> (8 * (i % 4)));
        if (en.writes[offset + i] < 255) ++en.writes[offset + i];
      }
    }
    w_queue_.pop_front();
    if (++burst.done > burst.len) {
      if (burst.final && burst.ensemble >= 0) {
        Ensemble& en = ens_[burst.ensemble];
        en.complete = true;
        en.complete_cycle = cycle_;
        if (verbose_) std::printf("cycle %ld: ensemble %d complete\n", cycle_, burst.ensemble);
        check_ensemble(burst.ensemble);
      }
      aw_queue_.pop_front();
    }
  }
}

void Bench::check_ensemble(int e) {
  Ensemble& en = ens_[e];
  const cbf::EnsembleParams& p = en.params;
  const int columns = en.derived.columns;
  int mismatches = 0, unwritten = 0, rewritten = 0;
  for (int i = 0; i < p.row_count; ++i) {
    for (int c = 0; c < columns; ++c) {
      const size_t offset = static_cast<size_t>(i) * en.row_bytes + 2 * c;
      const int count = std::max(en.writes[offset], en.writes[offset + 1]);
      if (count == 0 && en.aborted) continue;
      if (count == 0) {
        if (++unwritten <= 5) error("ensemble %d pixel (row %d, column %d) never written", e, i, c);
        continue;
      }
      if (count > 1 && ++rewritten <= 5) error("ensemble %d pixel (row %d, column %d) written %d times", e, i, c, count);
      const int16_t seen = static_cast<int16_t>(en.image[offset] | (en.image[offset + 1] << 8));
      const int16_t want = en.expected[static_cast<size_t>(i) * columns + c];
      if (seen != want) {
        if (++mismatches <= 8) {
          std::string sums;
          for (int a = 0; a < p.num_angles; ++a) {
            if (en.dropped[a]) continue;
            char text[64];
            std::snprintf(text, sizeof text, " A%d=%d", a,
                          cbf::column_sum(p, en.derived, a, en.acq[a], c, p.first_row + i, g_.channels));
            sums += text;
          }
          error("ensemble %d pixel (image row %d, abs row %d, column %d): expected %d, seen %d (model column sums%s)",
                e, i, p.first_row + i, c, want, seen, sums.c_str());
        }
      }
    }
  }
  if (mismatches) error("ensemble %d: %d of %d pixels differ from the model", e, mismatches, p.row_count * columns);
  if (unwritten) error("ensemble %d: %d pixels never written", e, unwritten);
  if (rewritten) error("ensemble %d: %d pixels written more than once", e, rewritten);
  if (!en.aborted && en.sat_seen != en.expected_sat) {
    error("ensemble %d: o_sat_count sums to %llu, model saturates %u pixels", e, (unsigned long long)en.sat_seen,
          en.expected_sat);
  }
  std::printf("ensemble %d%s checked at cycle %ld: %d bursts, %d mismatches, saturated %llu (model %u)\n", e, en.aborted ? " (aborted)" : "",
              cycle_, en.bursts, mismatches, (unsigned long long)en.sat_seen, en.expected_sat);
}

void Bench::drive(int* out, svBitVecVal* wr_bits) {
  for (int i = 0; i < kOutputs; ++i) out[i] = 0;
  for (int i = 0; i < 16; ++i) wr_bits[i] = 0;
  if (cycle_ >= phase_end_) new_phase();

  // Bank loads, in ensemble order, once the bank's previous ensemble is complete. The
  // first ensemble of an epoch also writes its coefficient set, which waits until every
  // ensemble of the set's previous epoch is complete.
  load_driven_ = 0;
  if (next_load_ < static_cast<int>(ens_.size())) {
    const int e = next_load_;
    const int b = ens_[e].bank;
    const int set = ens_[e].coef_set;
    const int previous = bank_ensemble_[b];
    const bool new_epoch = e == 0 || ens_[e - 1].epoch != ens_[e].epoch;
    bool set_free = true;
    for (int k = 0; k < e && new_epoch; ++k) set_free = set_free && (ens_[k].coef_set != set || ens_[k].complete);
    if ((previous < 0 || ens_[previous].complete) && set_free) {
      load_driven_ = 1 << b;
      load_ensemble_[b] = e;
      bank_ensemble_[b] = e;
      bank_ready_[b] = false;
      ++next_load_;
      out[kOutCfgLoad] = load_driven_;
      if (new_epoch) {
        out[kOutCoefLoad] = 1 << set;
        coef_ensemble_[set] = e;
        ++coef_loads_;
      }
      if (set != b) ++coef_crossed_;
      if (verbose_) std::printf("cycle %ld: load ensemble %d into bank %d, set %d%s\n", cycle_ + 1, e, b, set,
                                new_epoch ? " (written)" : "");
    }
  }
  out[kOutCfgEnsemble0] = load_ensemble_[0];
  out[kOutCfgEnsemble1] = load_ensemble_[1];
  out[kOutCoefEnsemble0] = coef_ensemble_[0];
  out[kOutCoefEnsemble1] = coef_ensemble_[1];

  // Preparation: hold a band until it is taken
  if (!prep_driven_ && prep_next_ < static_cast<int>(bands_.size())) {
    const Band& b = bands_[prep_next_];
    const int bank = ens_[b.ensemble].bank;
    if (bank_ensemble_[bank] == b.ensemble && bank_ready_[bank] && tag_free(b.ensemble) && !chance(prep_gap_)) {
      prep_driven_ = true;
    }
  }
  if (prep_driven_) {
    const Band& b = bands_[prep_next_];
    out[kOutPrepValid] = 1;
    out[kOutBank] = ens_[b.ensemble].bank;
    out[kOutTag] = ens_[b.ensemble].tag;
    out[kOutAngle] = b.angle;
    out[kOutRole] = b.role;
    out[kOutRow] = b.row;
    out[kOutImageRow] = b.image_row;
    out[kOutTileBand] = b.tile_band;
    out[kOutLength] = b.length;
    out[kOutPosOff] = b.pos_off;
    out[kOutLast] = b.last;
    out[kOutPitch] = b.pitch;
    out[kOutOdd] = b.odd;
    out[kOutNeedEmpty] = b.low > b.high;
    out[kOutNeedLow] = b.need_low;
    out[kOutNeedHigh] = b.need_high;
  }

  // Issue once the rows have landed and, for an output band, a credit is held. The
  // first half of a half-pitch band waits until the second is prepared too, and
  // the second half follows without a credit of its own.
  issue_wanted_ = false;
  if (issue_next_ < prep_next_) {
    const Band& b = bands_[issue_next_];
    const bool pair_prepared = b.pitch == 0 || b.odd == 1 || issue_next_ + 1 < prep_next_;
    if (!landed(b)) {
      ++waits_rows_;
    } else if (b.credit && credits_ == 0) {
      ++waits_credit_;
    } else if (pair_prepared && !chance(issue_gap_)) {
      issue_wanted_ = true;
    }
  }
  out[kOutIssueWant] = issue_wanted_;

  // Land the next row once the band that last needed its position has read it
  write_driven_ = false;
  while (write_pass_ < static_cast<int>(passes_.size()) && passes_[write_pass_].low > passes_[write_pass_].high) {
    ++write_pass_;
    write_row_ = write_pass_ < static_cast<int>(passes_.size()) ? passes_[write_pass_].low : 0;
  }
  if (write_pass_ < static_cast<int>(passes_.size())) {
    const Pass& pass = passes_[write_pass_];
    const int pos = ((write_row_ + pass.pos_off) % g_.buf_depth + g_.buf_depth) % g_.buf_depth;
    const bool free = occupant_[pos] < 0 || bands_[occupant_[pos]].done;
    if ((write_beat_ > 0 || free) && !chance(write_gap_)) {
      write_driven_ = true;
      write_pos_ = pos;
      out[kOutWrValid] = 1;
      out[kOutWrPos] = pos;
      out[kOutWrBeat] = write_beat_;
      for (int i = 0; i < g_.beat_channels; ++i) {
        const int channel = write_beat_ * g_.beat_channels + i;
        const uint32_t value = static_cast<uint32_t>(sample(pass.ensemble, pass.angle, write_row_, channel)) & 0xffff;
        wr_bits[i / 2] |= value << (16 * (i % 2));
      }
    }
  }

  // Abort a chosen ensemble some cycles after one of its bands was issued
  int aborted_now = -1;
  if (abort_at_ >= 0 && cycle_ + 1 >= abort_at_) {
    abort_at_ = -1;
    const Ensemble& en = ens_[abort_ensemble_];
    if (!en.final_issued && !en.complete && !en.released) {
      aborted_now = abort_ensemble_;
      out[kOutAbortValid] = 1;
      out[kOutAbortTag] = en.tag;
      abort_ensemble(abort_ensemble_);

      // Stall the image port, so the bands already prepared are issued well after the abort
      aw_prob_ = 0.0;
      w_prob_ = 0.0;
      phase_end_ = cycle_ + rand_int(200, 400);
    }
  }

  // The done of one ended ensemble at a time, held until ready. Only the handshake
  // releases the tag, and never in the cycle of an abort of it. Without a done, ready
  // is still drawn, often beside the tag of the aborted ensemble while it is marked.
  if (done_pending_ < 0) {
    for (size_t e = 0; e < ens_.size(); ++e) {
      if (static_cast<int>(e) == aborted_now || !ended(static_cast<int>(e))) continue;
      done_pending_ = static_cast<int>(e);
      break;
    }
  }
  if (done_pending_ >= 0) {
    Ensemble& en = ens_[done_pending_];
    const bool ready = done_pending_ != aborted_now && done_chance(done_prob_);
    out[kOutDoneValid] = 1;
    out[kOutDoneReady] = ready;
    out[kOutDoneTag] = en.tag;
    if (ready) {
      en.released = true;
      if (verbose_) std::printf("cycle %ld: release ensemble %d (tag %d)\n", cycle_ + 1, done_pending_, en.tag);
      done_pending_ = -1;
    } else {
      ++done_waits_;
    }
  } else {
    const bool marked = abort_ensemble_ >= 0 && ens_[abort_ensemble_].aborted && !ens_[abort_ensemble_].released;
    const bool aborted_tag = marked && done_chance(0.5);
    out[kOutDoneReady] = done_chance(done_prob_);
    const int any_tag = std::uniform_int_distribution<int>(0, kTags - 1)(done_rng_);
    out[kOutDoneTag] = aborted_tag ? ens_[abort_ensemble_].tag : any_tag;
    if (aborted_tag && out[kOutDoneReady]) ++ready_alone_aborted_;
  }

  aw_ready_ = chance(aw_prob_);
  w_ready_ = chance(w_prob_);
  out[kOutAwReady] = aw_ready_;
  out[kOutWReady] = w_ready_;
}

void Bench::skip_to_next(int* index) const {
  while (*index < static_cast<int>(bands_.size()) && bands_[*index].skipped) ++*index;
}

// Bands not yet offered for preparation are dropped; prepared ones are still issued,
// and so is the second half of a half-pitch band whose first half was offered
void Bench::abort_ensemble(int e) {
  Ensemble& en = ens_[e];
  en.aborted = true;
  en.abort_cycle = cycle_ + 1;
  int first = prep_next_ + (prep_driven_ ? 1 : 0);
  first = std::max(first, en.first_band);
  if (first < en.first_band + en.num_bands && bands_[first].odd == 1) ++first;
  int skipped = 0;
  for (int b = first; b < en.first_band + en.num_bands; ++b) {
    bands_[b].skipped = true;
    bands_[b].done = true;
    ++skipped;
  }
  skip_to_next(&prep_next_);
  skip_to_next(&issue_next_);
  std::printf("cycle %ld: abort ensemble %d (tag %d), %d of its %d bands dropped before preparation\n", cycle_ + 1, e,
              en.tag, skipped, en.num_bands);
}

// A tag is handed to a new ensemble only after the previous owner's release
bool Bench::tag_free(int e) const { return e < kTags || ens_[e - kTags].released; }

// An ensemble has ended once every band of it was issued, or skipped after its abort,
// and every output band it issued has returned its credit
bool Bench::ended(int e) const {
  const Ensemble& en = ens_[e];
  if (en.released || en.credited != en.output_issued) return false;
  for (int b = en.first_band; b < en.first_band + en.num_bands; ++b) {
    if (!bands_[b].skipped && bands_[b].issue_cycle < 0) return false;
  }
  return true;
}

// An aborted ensemble ends once the datapath has nothing of it left
void Bench::settle_aborted() {
  for (size_t e = 0; e < ens_.size(); ++e) {
    Ensemble& en = ens_[e];
    if (!en.aborted || en.complete || cycle_ < en.abort_cycle + 64) continue;
    bool idle = credits_ == kCredits && aw_queue_.empty() && w_queue_.empty();
    for (int b = en.first_band; b < en.first_band + en.num_bands; ++b) idle = idle && bands_[b].done;
    if (!idle) continue;
    en.complete = true;
    en.complete_cycle = cycle_;
    last_progress_ = cycle_;
    check_ensemble(static_cast<int>(e));
  }
}

void Bench::dump_state() {
  std::printf("state: prepared %d, issued %d, read done %d of %zu bands; credits %d; landing pass %d row %d beat %d\n",
              prep_next_, issue_next_, read_done_, bands_.size(), credits_, write_pass_, write_row_, write_beat_);
  std::printf("state: banks %d/%d ready %d/%d; bursts waiting for data %zu, beats waiting for a burst %zu\n",
              bank_ensemble_[0], bank_ensemble_[1], bank_ready_[0], bank_ready_[1], aw_queue_.size(), w_queue_.size());
  for (size_t e = 0; e < ens_.size(); ++e) {
    const Ensemble& en = ens_[e];
    if (en.started && !en.complete) {
      std::printf("state: ensemble %zu in flight, %d bursts, final %s, %d of %d output bands credited\n", e,
                  en.bursts, en.final_issued ? "issued" : "not issued", en.credited, en.output_issued);
    }
  }
  if (write_pass_ < static_cast<int>(passes_.size())) {
    const Pass& pass = passes_[write_pass_];
    const int pos = ((write_row_ + pass.pos_off) % g_.buf_depth + g_.buf_depth) % g_.buf_depth;
    std::printf("state: landing position %d held for band %d\n", pos, occupant_[pos]);
  }
  if (issue_next_ < static_cast<int>(bands_.size())) {
    const Band& b = bands_[issue_next_];
    std::printf("state: next band ensemble %d angle %d %s row %d rows %d..%d, landed %d\n", b.ensemble, b.angle,
                kRoleName[b.role], b.row, b.low, b.high, landed(b));
  }
}

int Bench::step(const int* in, uint64_t aw_addr, const svBitVecVal* w_data, int* out, svBitVecVal* wr_bits) {
  observe(in, aw_addr, w_data);

  if (!all_done_) {
    settle_aborted();
    bool done = issue_next_ == static_cast<int>(bands_.size()) && in_flight_.empty() && credits_ == kCredits;
    for (const Ensemble& en : ens_) done = done && en.complete && en.released;
    if (done) {
      all_done_ = true;
      tail_start_ = cycle_;
      std::printf("all ensembles complete at cycle %ld: %zu bands, %ld bursts, %ld beats, %ld busy cycles\n", cycle_,
                  bands_.size(), bursts_total_, beats_total_, busy_cycles_);
    }
  } else {
    if (in[kInAwValid] || in[kInWValid] || in[kInCredit] || in[kInReadDone] || in[kInBusy] ||
        (in[kInSatValid] && in[kInSatCount] > 0)) {
      error("activity on an idle datapath (aw %d w %d credit %d read_done %d busy %d sat %d)", in[kInAwValid],
            in[kInWValid], in[kInCredit], in[kInReadDone], in[kInBusy], in[kInSatValid]);
    }
    if (cycle_ - tail_start_ >= kTail) finished_ = true;
  }

  if (!all_done_ && cycle_ - last_progress_ > kWatchdog) {
    error("watchdog: no progress for %d cycles", kWatchdog);
    dump_state();
    finished_ = true;
  }
  if (cycle_ > kCycleLimit) {
    error("cycle limit reached");
    dump_state();
    finished_ = true;
  }
  if (errors_ > 200) finished_ = true;

  drive(out, wr_bits);
  ++cycle_;
  return finished_ ? 1 : 0;
}

int Bench::finish() {
  for (size_t e = 0; e < ens_.size(); ++e) {
    if (!ens_[e].complete) error("ensemble %zu never completed (no final burst written)", e);
    if (!ens_[e].released) error("ensemble %zu never released its tag", e);
  }
  if (!aw_queue_.empty() || !w_queue_.empty()) {
    error("%zu bursts without all their data, %zu beats without a burst", aw_queue_.size(), w_queue_.size());
  }
  int tiles = 0, aborted = 0, saturated = 0, half = 0;
  for (const Ensemble& en : ens_) {
    tiles += en.params.row_count > (en.params.pitch ? g_.tile_rows / 2 : g_.tile_rows);
    aborted += en.aborted;
    saturated += en.expected_sat > 0;
    half += en.params.pitch;
  }
  long empty = 0;
  for (const Band& b : bands_) empty += b.low > b.high;
  std::printf("coverage: %zu bands (%ld back to back, %ld reading no row), %ld rows landed (%ld past L), "
              "cycles waiting for rows %ld and for a credit %ld, %d multi-tile, %d aborted, %d saturating ensembles, "
              "%d tags reused (%d after an abort), %d coefficient sets written, %d ensembles on the set of the other "
              "bank, %ld cycles of a done waiting for ready, %ld of ready without a done on the aborted tag\n",
              bands_.size(), back_to_back_, empty, rows_landed_, stale_rows_, waits_rows_, waits_credit_, tiles,
              aborted, saturated, tags_reused_, aborted_tags_reused_, coef_loads_, coef_crossed_, done_waits_,
              ready_alone_aborted_);
  std::printf("coverage: %d half-pitch ensembles, %ld second halves back to back, %ld second halves of an aborted "
              "ensemble, %ld pitch changes back to back\n",
              half, second_halves_back_to_back_, second_halves_after_abort_, pitch_changes_back_to_back_);
  std::printf("%s: %d errors, %ld cycles\n", errors_ ? "FAIL" : "PASS", errors_, cycle_);
  return errors_;
}

Bench* bench = nullptr;

}  // namespace

extern "C" int dp_init(int seed, int channels, int depths, int row_beats, int beat_channels, int tile_rows,
                       int buf_depth, int ensembles, int abort_mode, int verbose) {
  Geometry g;
  g.channels = channels;
  g.depths = depths;
  g.row_beats = row_beats;
  g.beat_channels = beat_channels;
  g.tile_rows = tile_rows;
  g.buf_depth = buf_depth;
  g.tile_bands = tile_rows / depths;
  // A quarter of the reduced build's seeds run more ensembles than tags, so tags are reused
  if (ensembles <= 0) ensembles = channels >= 128 ? 3 : seed % 4 == 3 ? 11 : 6;
  delete bench;
  bench = new Bench(seed, g, ensembles, abort_mode, verbose);
  return 0;
}

extern "C" int dp_cfg(int ensemble, int field, int index) { return bench->cfg_field(ensemble, field, index); }

extern "C" int dp_step(const svBitVecVal* in_bits, long long aw_addr, const svBitVecVal* w_data, svBitVecVal* out_bits,
                       svBitVecVal* wr_bits) {
  int in[kInputs];
  int out[kOutputs];
  for (int i = 0; i < kInputs; ++i) in[i] = static_cast<int>(in_bits[i]);
  const int result = bench->step(in, static_cast<uint64_t>(aw_addr), w_data, out, wr_bits);
  for (int i = 0; i < kOutputs; ++i) out_bits[i] = static_cast<svBitVecVal>(out[i]);
  return result;
}

extern "C" int dp_finish() { return bench->finish(); }
