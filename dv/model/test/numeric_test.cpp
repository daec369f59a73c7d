// Hand-worked cases of the numeric contract

#include <algorithm>
#include <cstdint>
#include <vector>

#include "cbf_model.h"
#include "check.h"

using namespace cbf;

namespace {

static_assert(kNumTaps == 6 && kTapLead == 2, "the cases below are worked for six taps");

// Every stored phase reads tap j alone; the mirrored phases then read tap 5 - j
void single_tap(EnsembleParams& p, int j) {
  for (auto& phase : p.coef) {
    for (int i = 0; i < kNumTaps; i++) phase[i] = int16_t(i == j ? 1024 : 0);
  }
}

// One straight-ahead angle, k = 1.0, F = 1.0, flat window, nearest-row filter
EnsembleParams plain_params() {
  EnsembleParams p{};
  p.num_angles = 1;
  p.sin_code[0] = 0;
  p.cos_code[0] = 1 << 22;
  p.k = 4096;
  p.fnum = 16;
  p.t0 = 0;
  p.first_row = 0;
  p.row_count = 8;
  p.out_shift = 0;
  for (auto& w : p.window) w = 512;
  single_tap(p, kTapLead);
  return p;
}

void test_tables() {
  EnsembleParams p = plain_params();
  Derived d = derive(p, 128);

  // FK = 4 * 16 * 4096 = 4.0 in Q.16, so THR[D] = 2D in half pitches
  CHECK_EQ(d.fk, 262144);
  CHECK_EQ(d.thr[0], 0);
  CHECK_EQ(d.thr[1], 2);
  CHECK_EQ(d.thr[2], 4);
  CHECK_EQ(d.thr[64], 128);
  CHECK_EQ(d.dsq[0], 0);
  CHECK_EQ(d.dsq[1], 16384);
  CHECK_EQ(d.dsq[2], 65536);
  CHECK_EQ(d.dsq[64], 1024 * 65536);

  // ceil rounds a fraction up: FK = 4 * 16 * 4097 = 262208
  p.k = 4097;
  d = derive(p, 128);
  CHECK_EQ(d.thr[1], 3);
  CHECK_EQ(d.thr[2], 5);

  // THR clipped at 4096: FK = 4 * 255 * 65535 = 66845700, THR[D] = ceil(509.995 D)
  p.k = 65535;
  p.fnum = 255;
  d = derive(p, 128);
  CHECK_EQ(d.thr[1], 510);
  CHECK_EQ(d.thr[2], 1020);
  CHECK_EQ(d.thr[8], 4080);
  CHECK_EQ(d.thr[9], 4096);
  CHECK_EQ(d.thr[10], 4096);
  CHECK_EQ(aperture_count(d, 4079), 7);
  CHECK_EQ(half_width(d, 4079), 6);
  CHECK_EQ(aperture_count(d, 4095), 8);
  CHECK_EQ(half_width(d, 4095), 8);

  // DSQ rounding: k = 28 gives (3136 + 512) >> 10 = 3 at D = 2, (784 + 512) >> 10 = 1 at D = 1
  p.k = 28;
  d = derive(p, 128);
  CHECK_EQ(d.dsq[2], 3);
  CHECK_EQ(d.dsq[1], 1);

  // Even entries are release 1.0's, floored
  CHECK_EQ(recip(0), 2097152u);
  CHECK_EQ(recip(2), 699050u);
  CHECK_EQ(recip(62), 33288u);
  CHECK_EQ(recip(64), 32263u);
}

// The release 1.0 tables in whole pitches, as that release defined them
void test_full_pitch_release() {
  EnsembleParams p = plain_params();
  const uint32_t ks[4] = {4096, 4097, 16384, 65535};
  const uint32_t fs[4] = {16, 24, 16, 255};
  int mismatches = 0;
  for (int i = 0; i < 4; i++) {
    p.k = ks[i];
    p.fnum = fs[i];
    Derived d = derive(p, 128);
    uint64_t fk = 4 * uint64_t(p.fnum) * p.k;
    for (int m = 0; m <= kHalfAperture; m++) {
      uint64_t thr = std::min<uint64_t>((m * fk + 0xFFFF) >> 16, 4096);
      uint64_t mk = uint64_t(m) * p.k;
      if (m > 0 && d.thr[2 * m] != thr) mismatches++;
      if (d.dsq[2 * m] != (mk * mk + 128) >> 8) mismatches++;
      if (recip(2 * m) != (1u << 21) / uint32_t(2 * m + 1)) mismatches++;
    }
    for (int r = 0; r < 4096; r += 7) {
      int M = 0;
      for (int m = 1; m <= kHalfAperture; m++) M += std::min<uint64_t>((m * fk + 0xFFFF) >> 16, 4096) <= uint64_t(r);
      if (half_width(d, r) != 2 * M) mismatches++;
      for (int off = -M; off <= M; off++) {
        int old_index = int((int64_t(2 * (off + M) + 1) * ((1u << 21) / uint32_t(2 * M + 1))) >> 16);
        if (window_index(2 * off, 2 * M, 0) != old_index) mismatches++;
      }
    }
  }
  CHECK_EQ(mismatches, 0);
}

void test_half_width() {
  // THR[D] = 2D, so W = floor(r / 2) up to 64
  Derived d = derive(plain_params(), 128);
  CHECK_EQ(aperture_count(d, 0), 0);
  CHECK_EQ(aperture_count(d, 3), 1);
  CHECK_EQ(aperture_count(d, 127), 63);
  CHECK_EQ(aperture_count(d, 4095), 64);
  CHECK_EQ(half_width(d, 0), 0);
  CHECK_EQ(half_width(d, 3), 0);
  CHECK_EQ(half_width(d, 4), 2);
  CHECK_EQ(half_width(d, 7), 2);
  CHECK_EQ(half_width(d, 8), 4);
  CHECK_EQ(half_width(d, 127), 62);
  CHECK_EQ(half_width(d, 128), 64);
  CHECK_EQ(half_width(d, 4095), 64);

  // half pitch: V = max(W, 1)
  EnsembleParams p = plain_params();
  p.pitch = 1;
  d = derive(p, 128);
  CHECK_EQ(half_width(d, 0), 1);
  CHECK_EQ(half_width(d, 1), 1);
  CHECK_EQ(half_width(d, 2), 1);
  CHECK_EQ(half_width(d, 4), 2);
  CHECK_EQ(half_width(d, 7), 3);
  CHECK_EQ(half_width(d, 127), 63);
  CHECK_EQ(half_width(d, 4095), 64);

  // reduced build: D = 1..8 only
  d = derive(p, 16);
  CHECK_EQ(aperture_count(d, 4095), 8);
  CHECK_EQ(half_width(d, 15), 7);
  CHECK_EQ(half_width(d, 16), 8);
  d = derive(plain_params(), 16);
  CHECK_EQ(half_width(d, 15), 6);
  CHECK_EQ(half_width(d, 4095), 8);
}

void test_isqrt() {
  CHECK_EQ(isqrt(0), 0);
  CHECK_EQ(isqrt(1), 1);
  CHECK_EQ(isqrt(3), 1);
  CHECK_EQ(isqrt(4), 2);
  CHECK_EQ(isqrt(uint64_t(1) << 62), uint64_t(1) << 31);
  uint64_t big = 0xFFFFFFFFull;
  CHECK_EQ(isqrt(big * big), big);
  CHECK_EQ(isqrt(big * big - 1), big - 1);
  CHECK_EQ(isqrt(~uint64_t(0)), big);
}

void test_receive() {
  EnsembleParams p = plain_params();
  Derived d = derive(p, 128);

  // r = 100 on axis: half the round trip, 50 samples
  CHECK_EQ(rx8(d, 100, 0), 50 * 256);
  // one element at k = 1 and r = 0: one sample, half an element half a sample
  CHECK_EQ(rx8(d, 0, 2), 256);
  CHECK_EQ(rx8(d, 0, 1), 128);
  // 3-4-5 triangle: r/2 = 3, D k / 2 = 4
  CHECK_EQ(rx8(d, 6, 8), 5 * 256);
  // r/2 = 6, D k / 2 = 2.5: 6.5 samples
  CHECK_EQ(rx8(d, 12, 5), 1664);
  // r = 1: sqrt(1/4) = 0.5
  CHECK_EQ(rx8(d, 1, 0), 128);

  // rounding half up: X = 3, isqrt(12) = 3, (3 + 1) >> 1 = 2
  p.k = 28;
  d = derive(p, 128);
  CHECK_EQ(rx8(d, 0, 2), 2);
  // X = 4, isqrt(16) = 4, (4 + 1) >> 1 = 2
  p.k = 30;
  d = derive(p, 128);
  CHECK_EQ(d.dsq[2], 4);
  CHECK_EQ(rx8(d, 0, 2), 2);
  // X = 1, isqrt(4) = 2, (2 + 1) >> 1 = 1
  CHECK_EQ(d.dsq[1], 1);
  CHECK_EQ(rx8(d, 0, 1), 1);

  // the widest operand still fits 20 bits
  p.k = 65535;
  d = derive(p, 128);
  CHECK(rx8(d, 4095, 64) < (1u << 20));
}

void test_window() {
  CHECK_EQ(window_index(0, 0, 0), 32);
  CHECK_EQ(window_index(-2, 2, 0), 10);
  CHECK_EQ(window_index(0, 2, 0), 31);
  CHECK_EQ(window_index(2, 2, 0), 53);
  CHECK_EQ(window_index(-64, 64, 0), 0);
  CHECK_EQ(window_index(0, 64, 0), 31);
  CHECK_EQ(window_index(62, 64, 0), 62);
  CHECK_EQ(window_index(64, 64, 0), 63);

  EnsembleParams p = plain_params();
  for (int j = 0; j < 64; j++) p.window[j] = uint16_t(100 + j);
  p.window[32] = 0xFC00 | 5;
  Derived d = derive(p, 128);
  CHECK_EQ(weight(p, d, 0, 0), 5);
  CHECK_EQ(weight(p, d, 2, 0), 0);
  CHECK_EQ(weight(p, d, -2, 0), 0);
  CHECK_EQ(weight(p, d, 0, 4), 131);
  CHECK_EQ(weight(p, d, 2, 4), 153);
  CHECK_EQ(weight(p, d, -2, 4), 110);
  CHECK_EQ(weight(p, d, 4, 4), 0);
  CHECK_EQ(weight(p, d, -4, 4), 0);
}

// Odd entries of RECIP are rounded up: ceil(2^21 / (V + 1))
void test_half_pitch_window() {
  CHECK_EQ(recip(1), 1048576u);
  CHECK_EQ(recip(3), 524288u);
  CHECK_EQ(recip(5), 349526u);
  CHECK_EQ(recip(7), 262144u);
  CHECK_EQ(recip(9), 209716u);
  CHECK_EQ(recip(11), 174763u);
  CHECK_EQ(recip(63), 32768u);

  // (D + V + 1) / (V + 1) = 1/2 lands on 16, where the floored 349525 and 209715 give 15
  CHECK_EQ(window_index(-3, 5, 1), 16);
  CHECK_EQ(window_index(-5, 9, 1), 16);
  CHECK_EQ(window_index(1, 5, 1), 37);
  CHECK_EQ(window_index(5, 5, 1), 58);
  CHECK_EQ(window_index(-63, 63, 1), 0);
  CHECK_EQ(window_index(63, 63, 1), 63);
  CHECK_EQ(window_index(-64, 64, 1), 0);
  CHECK_EQ(window_index(-1, 2, 1), 21);
  CHECK_EQ(window_index(1, 2, 1), 42);

  // V = 1 takes the centre at half pitch only
  CHECK_EQ(window_index(-1, 1, 1), 32);
  CHECK_EQ(window_index(0, 1, 1), 32);
  CHECK_EQ(window_index(1, 1, 1), 32);
  CHECK_EQ(window_index(1, 1, 0), 48);

  // Row 0 and W = 1 (rows 2 and 3 at THR[D] = 2D): V = 1, both neighbours at the centre
  EnsembleParams p = plain_params();
  for (int j = 0; j < 64; j++) p.window[j] = uint16_t(100 + j);
  p.pitch = 1;
  Derived d = derive(p, 128);
  for (int r : {0, 1, 2, 3}) {
    CHECK_EQ(half_width(d, r), 1);
    CHECK_EQ(weight(p, d, 0, r), 132);
    CHECK_EQ(weight(p, d, 1, r), 132);
    CHECK_EQ(weight(p, d, -1, r), 132);
    CHECK_EQ(weight(p, d, 2, r), 0);
    CHECK_EQ(weight(p, d, -2, r), 0);
  }
  // W = 2 (row 4): V = 2 at either pitch, the same weights for even D
  CHECK_EQ(weight(p, d, -1, 4), 121);
  CHECK_EQ(weight(p, d, 1, 4), 142);
  CHECK_EQ(weight(p, d, 2, 4), 153);
  CHECK_EQ(weight(p, d, 3, 4), 0);
  // W = 3 (row 6): full pitch still at V = 2, half pitch at V = 3
  CHECK_EQ(weight(p, d, 3, 6), 100 + ((7 * 524288) >> 16));
  CHECK_EQ(weight(p, d, -3, 6), 108);
  p.pitch = 0;
  d = derive(p, 128);
  CHECK_EQ(half_width(d, 6), 2);
  CHECK_EQ(weight(p, d, 0, 0), 132);
  CHECK_EQ(weight(p, d, 2, 3), 0);
  CHECK_EQ(weight(p, d, 3, 6), 0);
}

// Offsets, element sets and the half-pitch transmit terms
void test_half_pitch_grid() {
  EnsembleParams p = plain_params();
  Derived full = derive(p, 128);
  p.pitch = 1;
  Derived half = derive(p, 128);
  CHECK_EQ(full.columns, 128);
  CHECK_EQ(half.columns, 256);
  CHECK_EQ(derive(p, 16).columns, 32);
  CHECK_EQ(full.half, 32);
  CHECK_EQ(derive(p, 16).half, 4);

  CHECK_EQ(offset(full, 5, 3), 4);
  CHECK_EQ(offset(half, 5, 3), 7);
  CHECK_EQ(offset(half, 40, 80), 0);
  CHECK_EQ(offset(half, 40, 81), -1);
  CHECK_EQ(offset(half, 41, 81), 1);

  // Full pitch: e - j in -32 .. 31
  CHECK(in_columns(full, 8, 40));
  CHECK(!in_columns(full, 7, 40));
  CHECK(in_columns(full, 71, 40));
  CHECK(!in_columns(full, 72, 40));
  // Even half-pitch column: e - j/2 in -32 .. 31; odd: e - floor(j/2) in -31 .. 32
  CHECK(in_columns(half, 8, 80));
  CHECK(!in_columns(half, 7, 80));
  CHECK(in_columns(half, 71, 80));
  CHECK(!in_columns(half, 72, 80));
  CHECK(!in_columns(half, 8, 81));
  CHECK(in_columns(half, 9, 81));
  CHECK(in_columns(half, 72, 81));
  CHECK(!in_columns(half, 73, 81));
  // No element outside the array
  CHECK(!in_columns(half, 128, 255));
  CHECK(in_columns(half, 127, 255));
  CHECK(!in_columns(half, -1, 0));
  int count = 0;
  for (int e = 0; e < 128; e++) count += in_columns(half, e, 127) ? 1 : 0;
  CHECK_EQ(count, 64);
  count = 0;
  for (int e = 0; e < 128; e++) count += in_columns(half, e, 1) ? 1 : 0;
  CHECK_EQ(count, 33);

  // Reduced build: D -8 .. 6 on even columns, -7 .. 7 on odd ones
  Derived small = derive(p, 16);
  CHECK(in_columns(small, 4, 16));
  CHECK(!in_columns(small, 12, 16));
  CHECK(in_columns(small, 11, 16));
  CHECK(!in_columns(small, 4, 17));
  CHECK(in_columns(small, 5, 17));
  CHECK(in_columns(small, 12, 17));

  // S per grid column: (k sin + 2^11) >>> 12 at half pitch
  p.sin_code[0] = 1;
  p.k = 1024;
  CHECK_EQ(derive(p, 128).S[0], 0);
  p.k = 2048;
  CHECK_EQ(derive(p, 128).S[0], 1);
  p.k = 2047;
  CHECK_EQ(derive(p, 128).S[0], 0);
  p.sin_code[0] = -1;
  p.k = 2048;
  CHECK_EQ(derive(p, 128).S[0], 0);
  p.k = 2049;
  CHECK_EQ(derive(p, 128).S[0], -1);

  // 20 degrees at k = 4097: 2869772 per element at full pitch, 1434886 per half pitch
  p.sin_code[0] = 1434536;
  p.cos_code[0] = 3941357;
  p.k = 4097;
  CHECK_EQ(derive(p, 128).S[0], 1434886);
  p.pitch = 0;
  CHECK_EQ(derive(p, 128).S[0], 2869772);
  p.pitch = 1;

  // j_ref = 2 c_ref, in grid columns
  half = derive(p, 128);
  CHECK_EQ(half.cref[0], 0);
  CHECK_EQ(half.jref[0], 0);
  CHECK_EQ(tx_q23(half, 0, 10, 0), 10 * 1434886ll);
  p.sin_code[0] = -(1 << 20);
  p.k = 4096;
  half = derive(p, 128);
  CHECK_EQ(half.S[0], -(1 << 20));
  CHECK_EQ(half.cref[0], 127);
  CHECK_EQ(half.jref[0], 254);
  CHECK_EQ(tx_q23(half, 0, 254, 0), 0);
  CHECK_EQ(tx_q23(half, 0, 255, 0), -(1 << 20));
  CHECK_EQ(tx8(tx_q23(half, 0, 0, 0)), 127 * 64);
  CHECK_EQ(tx8(tx_q23(half, 0, 1, 0)), 254 * 32 - 32);
  CHECK_EQ(tx_q23(half, 0, 254, 10), 10ll * 3941357);
  CHECK_EQ(derive(p, 16).jref[0], 30);
  p.pitch = 0;
  full = derive(p, 128);
  CHECK_EQ(full.jref[0], 127);
}

void test_transmit() {
  EnsembleParams p = plain_params();
  Derived d = derive(p, 128);
  CHECK_EQ(d.C[0], 1 << 22);
  CHECK_EQ(d.S[0], 0);
  CHECK_EQ(d.cref[0], 0);
  CHECK_EQ(d.jref[0], 0);
  CHECK_EQ(tx_q23(d, 0, 5, 100), 100ll << 22);
  CHECK_EQ(tx8(tx_q23(d, 0, 5, 100)), 12800);

  CHECK_EQ(tx8(16384), 1);
  CHECK_EQ(tx8(16383), 0);
  CHECK_EQ(tx8(-16384), 0);
  CHECK_EQ(tx8(-16385), -1);

  // S = (k sin + 2^10) >>> 11
  p.sin_code[0] = 1;
  p.k = 1024;
  CHECK_EQ(derive(p, 128).S[0], 1);
  p.k = 1023;
  CHECK_EQ(derive(p, 128).S[0], 0);
  p.sin_code[0] = -1;
  p.k = 1024;
  CHECK_EQ(derive(p, 128).S[0], 0);
  CHECK_EQ(derive(p, 128).cref[0], 127);
  p.k = 1025;
  CHECK_EQ(derive(p, 128).S[0], -1);

  // sine -0.25 at k = 1: S = -0.25 in Q.23, reference at the far column
  p.sin_code[0] = -(1 << 20);
  p.k = 4096;
  d = derive(p, 128);
  CHECK_EQ(d.S[0], -(1 << 21));
  CHECK_EQ(d.cref[0], 127);
  CHECK_EQ(d.jref[0], 127);
  CHECK_EQ(tx8(tx_q23(d, 0, 0, 0)), 127 * 64);
  CHECK_EQ(tx8(tx_q23(d, 0, 127, 0)), 0);
  CHECK_EQ(derive(p, 16).cref[0], 15);

  // a 24-bit code with bit 23 set is negative
  p.sin_code[0] = 0x00F00000;
  d = derive(p, 128);
  CHECK_EQ(d.S[0], -(1 << 21));
  CHECK_EQ(d.cref[0], 127);
}

void test_total() {
  CHECK_EQ(base8(100, 50), 52);
  CHECK_EQ(base8(0, -256), 258);

  // tx8 = rx8 = 50 samples, T0 = 0: row 100, phase 0
  int32_t t = t64(base8(12800, 0), 12800);
  CHECK_EQ(t, 6400);
  CHECK_EQ(t >> 6, 100);
  CHECK_EQ(t & 63, 0);

  // +2 rounds Q.8 to the nearest sixty-fourth, half up
  CHECK_EQ(t64(base8(1, 0), 0), 0);
  CHECK_EQ(t64(base8(2, 0), 0), 1);
  CHECK_EQ(t64(base8(5, 0), 0), 1);
  CHECK_EQ(t64(base8(6, 0), 0), 2);

  // before time zero: floor, row -1 phase 63
  CHECK_EQ(t64(-2, 0), -1);
  CHECK_EQ(asr(-1, 6), -1);
  CHECK_EQ(-1 & 63, 63);

  // the extremes the descriptor checks allow stay inside 21 bits
  int32_t high = t64(base8(3063 * 256 + 255, -(4095 * 256 + 255)), (1u << 20) - 1);
  CHECK_EQ(high, 720383);
  CHECK(high < (1 << 20));
  int32_t low = t64(base8(0, 4095 * 256 + 255), 0);
  CHECK_EQ(low, -262144);
  CHECK(low >= -(1 << 20));
}

void test_mirror() {
  int16_t table[kCoefSets][kNumTaps];
  for (int p = 0; p < kCoefSets; p++) {
    for (int j = 0; j < kNumTaps; j++) table[p][j] = int16_t(100 * p + j);
  }
  int16_t h[kNumTaps];

  // phases 0 to 32 as stored
  phase_coefs(table, 0, h);
  CHECK_EQ(h[0], 0);
  CHECK_EQ(h[5], 5);
  phase_coefs(table, 17, h);
  CHECK_EQ(h[2], 1702);

  // h[p][j] = H[64 - p][5 - j] above 32
  phase_coefs(table, 48, h);
  CHECK_EQ(h[2], 1603);
  CHECK_EQ(h[3], 1602);
  phase_coefs(table, 63, h);
  CHECK_EQ(h[0], 105);
  CHECK_EQ(h[3], 102);
  CHECK_EQ(h[5], 100);

  // the wrap of the table: 31 and 33 share set 31 in opposite order, 32 is used as written
  const int16_t wrap[3][kNumTaps] = {
      {3100, 3101, 3102, 3103, 3104, 3105},
      {3200, 3201, 3202, 3203, 3204, 3205},
      {3105, 3104, 3103, 3102, 3101, 3100},
  };
  for (int i = 0; i < 3; i++) {
    phase_coefs(table, 31 + i, h);
    for (int j = 0; j < kNumTaps; j++) CHECK_EQ(h[j], wrap[i][j]);
  }

  // Linear interpolation stored for 0 to 0.5: phase 48 (0.75) weighs rows n and n + 1
  // by 256 and 768. q2 = 25632 >> 6 = 400, q3 = 153632 >> 6 = 2400, y = 2808 >> 4 = 175.
  for (int p = 0; p < kCoefSets; p++) {
    for (int j = 0; j < kNumTaps; j++) table[p][j] = 0;
    table[p][2] = int16_t(1024 - 16 * p);
    table[p][3] = int16_t(16 * p);
  }
  phase_coefs(table, 48, h);
  CHECK_EQ(h[2], 256);
  CHECK_EQ(h[3], 768);
  int16_t s[kNumTaps] = {0, 0, 100, 200, 0, 0};
  CHECK_EQ(interp(s, h), 175);
  phase_coefs(table, 16, h);
  CHECK_EQ(interp(s, h), 125);
  phase_coefs(table, 32, h);
  CHECK_EQ(interp(s, h), 150);
}

void test_interp() {
  int16_t pass[kNumTaps] = {0, 0, 1024, 0, 0, 0};
  int16_t s[kNumTaps] = {5, 6, 100, 9, 11, 13};
  CHECK_EQ(interp(s, pass), 100);
  s[2] = -3;
  CHECK_EQ(interp(s, pass), -3);
  s[2] = -1;
  CHECK_EQ(interp(s, pass), -1);

  // tap 0 is row n - 2 and tap 5 row n + 3
  int16_t first[kNumTaps] = {1024, 0, 0, 0, 0, 0};
  int16_t last[kNumTaps] = {0, 0, 0, 0, 0, 1024};
  CHECK_EQ(interp(s, first), 5);
  CHECK_EQ(interp(s, last), 13);

  // halfway between 1 and 2 rounds up to 2
  int16_t half[kNumTaps] = {0, 0, 512, 512, 0, 0};
  int16_t ramp[kNumTaps] = {0, 0, 1, 2, 0, 0};
  CHECK_EQ(interp(ramp, half), 2);

  // q0 = -79.5 -> -80, y = -4.5 -> -5
  int16_t negative[kNumTaps] = {-1024, 0, 0, 0, 0, 0};
  int16_t five[kNumTaps] = {5, 0, 0, 0, 0, 0};
  CHECK_EQ(interp(five, negative), -5);

  // each product 1.5 in Q.4 rounds to 2, the sum 12 / 16 + 0.5 floors to 1
  int16_t three_halves[kNumTaps] = {96, 96, 96, 96, 96, 96};
  int16_t ones[kNumTaps] = {1, 1, 1, 1, 1, 1};
  CHECK_EQ(interp(ones, three_halves), 1);
  // and -1.5 rounds to -1 each, -6 / 16 + 0.5 floors to 0
  int16_t minus_ones[kNumTaps] = {-1, -1, -1, -1, -1, -1};
  CHECK_EQ(interp(minus_ones, three_halves), 0);

  // Extremes of the 19-bit y: q reaches 2^18 at -8192 x -2048, six of them give 1.5 x 2^16
  int16_t max_h[kNumTaps] = {2047, 2047, 2047, 2047, 2047, 2047};
  int16_t min_h[kNumTaps] = {-2048, -2048, -2048, -2048, -2048, -2048};
  int16_t max_s[kNumTaps] = {8191, 8191, 8191, 8191, 8191, 8191};
  int16_t min_s[kNumTaps] = {-8192, -8192, -8192, -8192, -8192, -8192};
  CHECK_EQ(interp(max_s, max_h), 98244);
  CHECK_EQ(interp(min_s, min_h), 98304);
  CHECK_EQ(interp(min_s, max_h), -98256);
  CHECK_EQ(interp(max_s, min_h), -98292);
  CHECK(interp(min_s, min_h) < (1 << 18));
  CHECK(interp(max_s, min_h) >= -(1 << 18));
}

void test_contrib_and_output() {
  CHECK_EQ(contrib(100, 512), 100);
  CHECK_EQ(contrib(1, 256), 1);
  CHECK_EQ(contrib(-1, 256), 0);
  CHECK_EQ(contrib(-1, 257), -1);
  CHECK_EQ(contrib(100, 0), 0);

  // extremes of the 19-bit a, and 64 of them in the 25-bit column sum
  CHECK_EQ(contrib(98304, 1023), 196416);
  CHECK_EQ(contrib(-98292, 1023), -196392);
  CHECK(contrib(98304, 1023) < (1 << 18));
  CHECK(64 * int64_t(contrib(98304, 1023)) < (1 << 24));
  CHECK(64 * int64_t(contrib(-98292, 1023)) >= -(1 << 24));

  bool sat = true;
  CHECK_EQ(out_pixel(5, 1, &sat), 3);
  CHECK(!sat);
  CHECK_EQ(out_pixel(-5, 1, &sat), -2);
  CHECK_EQ(out_pixel(-6, 2, &sat), -1);
  CHECK_EQ(out_pixel(32767, 0, &sat), 32767);
  CHECK(!sat);
  CHECK_EQ(out_pixel(32768, 0, &sat), 32767);
  CHECK(sat);
  CHECK_EQ(out_pixel(-32768, 0, &sat), -32768);
  CHECK(!sat);
  CHECK_EQ(out_pixel(-32769, 0, &sat), -32768);
  CHECK(sat);
  CHECK_EQ(out_pixel(65533, 1, &sat), 32767);
  CHECK(!sat);
  CHECK_EQ(out_pixel(65535, 1, &sat), 32767);
  CHECK(sat);
  CHECK_EQ(out_pixel(-65537, 1, &sat), -32768);
  CHECK(!sat);
  CHECK_EQ(out_pixel(-65538, 1, &sat), -32768);
  CHECK(sat);
  CHECK_EQ(out_pixel(2147483647ll, 15, &sat), 32767);
  CHECK(sat);
  CHECK_EQ(out_pixel(-2147483648ll, 15, &sat), -32768);
  CHECK(sat);
  CHECK_EQ(out_pixel(16384, 15, &sat), 1);
  CHECK_EQ(out_pixel(16383, 15, &sat), 0);
}

// Channel 10 holds 1000 in rows 0..3 and L = 4
Acquisition short_acquisition() {
  Acquisition acq{4, 128, std::vector<int16_t>(8 * 128, 0)};
  for (int n = 0; n < 8; n++) acq.samples[n * 128 + 10] = 1000;
  return acq;
}

// At r = 2 (V = 0) tx8 = rx8 = 256, so t64 = (514 - T0) >> 2
void test_taps() {
  EnsembleParams p = plain_params();
  Acquisition acq = short_acquisition();
  Derived d = derive(p, 128);

  // T0 = -254: row 3 phase 0, read through tap 2; T0 = -510: row 4 = L
  p.t0 = -254;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = -510;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 0);

  // T0 = -190: row 2 phase 48, mirrored to tap 3 (row 3); T0 = -446: row 3 phase 48 reads row 4
  p.t0 = -190;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = -446;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 0);

  // tap 0 is row n - 2: row 2 phase 0 (T0 = 2) reads row 0, row 1 (T0 = 258) reads row -1
  single_tap(p, 0);
  p.t0 = 2;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = 258;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 0);

  // tap 5 is row n + 3: before time zero, row -1 (T0 = 770) and row -3 (T0 = 1282) still
  // reach rows 2 and 0, row -4 (T0 = 1538) reaches row -1
  single_tap(p, 5);
  p.t0 = 770;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = 1282;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = 1538;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 0);

  // mirrored, tap 5 becomes tap 0: row 5 phase 63 (T0 = -1018) reads row 3, row 6
  // phase 63 (T0 = -1274) reads row 4 = L
  p.t0 = -1018;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 1000);
  p.t0 = -1274;
  CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), 0);

  // Every tap at 1.0, rows -4 to 6 at phase 0: a delay adds only the rows inside [0, L),
  // and nothing once n + 3 < 0 or n - 2 >= L. Rows 4 to 7 hold 1000 past L and must not
  // be read.
  for (auto& phase : p.coef) {
    for (auto& h : phase) h = 1024;
  }
  const int32_t edge_sum[11] = {0, 1000, 2000, 3000, 4000, 4000, 4000, 3000, 2000, 1000, 0};
  for (int n = -4; n <= 6; n++) {
    p.t0 = 514 - 256 * n;
    CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), edge_sum[n + 4]);
  }

  // only the element under the column at V = 0
  single_tap(p, kTapLead);
  p.t0 = -254;
  CHECK_EQ(column_sum(p, d, 0, acq, 11, 2, 128), 0);
  CHECK_EQ(column_sum(p, d, 0, acq, 9, 2, 128), 0);

  CHECK_EQ(tap_sample(acq, 10, -1), 0);
  CHECK_EQ(tap_sample(acq, 10, 3), 1000);
  CHECK_EQ(tap_sample(acq, 10, 4), 0);
}

// Ramp 10 (n + 1) on channel 10, row 3 at phases 31, 32 and 33 (T0 = -378, -382, -386).
// Set 31 reads tap 5 alone and set 32 tap 4, so phase 31 reads row 6, phase 32 row 5 as
// written, and phase 33 row 1 through set 31 reversed.
void test_mirror_wrap() {
  EnsembleParams p = plain_params();
  for (auto& phase : p.coef) {
    for (auto& h : phase) h = 0;
  }
  p.coef[31][5] = 1024;
  p.coef[32][4] = 1024;
  Acquisition acq{8, 128, std::vector<int16_t>(8 * 128, 0)};
  for (int n = 0; n < 8; n++) acq.samples[n * 128 + 10] = int16_t(10 * (n + 1));
  Derived d = derive(p, 128);

  const int32_t wrap_t0[3] = {-378, -382, -386};
  const int32_t wrap_sum[3] = {70, 60, 20};
  for (int i = 0; i < 3; i++) {
    p.t0 = wrap_t0[i];
    CHECK_EQ(t64(base8(256, p.t0), 256), 223 + i);
    CHECK_EQ(column_sum(p, d, 0, acq, 10, 2, 128), wrap_sum[i]);
  }
}

// Every sample 1000, rows 128..135 at V = 64: each element adds 1000
void test_beamform_flat() {
  EnsembleParams p = plain_params();
  p.first_row = 128;
  p.row_count = 8;
  p.out_shift = 4;
  Acquisition acq{4096, 128, std::vector<int16_t>(4096 * 128, 1000)};
  uint32_t sat = 99;
  std::vector<int16_t> image = beamform(p, {&acq}, 128, &sat);
  CHECK_EQ(image.size(), 8 * 128);
  CHECK_EQ(sat, 0);
  CHECK_EQ(image[0], 2000);           // 32 elements
  CHECK_EQ(image[64], 4000);          // 64 elements
  CHECK_EQ(image[100], 3750);         // 60 elements, 60008 >> 4
  CHECK_EQ(image[127], 2063);         // 33 elements, 33008 >> 4
  CHECK_EQ(image[7 * 128 + 64], 4000);

  // a dropped angle adds nothing, two live angles add twice
  p.num_angles = 2;
  p.sin_code[1] = 0;
  p.cos_code[1] = 1 << 22;
  image = beamform(p, {&acq, nullptr}, 128, &sat);
  CHECK_EQ(image[64], 4000);
  image = beamform(p, {&acq, &acq}, 128, &sat);
  CHECK_EQ(image[0], 4000);
  CHECK_EQ(image[64], 8000);

  // no shift: every column with 33 or more elements saturates
  p.num_angles = 1;
  p.out_shift = 0;
  image = beamform(p, {&acq}, 128, &sat);
  CHECK_EQ(image[0], 32000);
  CHECK_EQ(image[1], 32767);
  CHECK_EQ(sat, 127 * 8);

  // reduced build: an 8-element aperture, clipped at the array edges
  Acquisition small{4096, 16, std::vector<int16_t>(4096 * 16, 1000)};
  p.out_shift = 4;
  image = beamform(p, {&small}, 16, &sat);
  CHECK_EQ(image.size(), 8 * 16);
  CHECK_EQ(image[0], 250);   // offsets 0 .. 3
  CHECK_EQ(image[15], 313);  // offsets -4 .. 0, 5000 >> 4 rounded
  CHECK_EQ(image[8], 500);   // offsets -4 .. 3

  // row 0: one element, 1000 >> 4 rounded
  p.first_row = 0;
  image = beamform(p, {&acq}, 128, &sat);
  CHECK_EQ(image[5], 63);

  // Half pitch, rows 128..135 at V = 64: 256 columns, 64 elements in the middle
  p.pitch = 1;
  p.first_row = 128;
  image = beamform(p, {&acq}, 128, &sat);
  CHECK_EQ(image.size(), 8 * 256);
  CHECK_EQ(sat, 0);
  CHECK_EQ(image[128], 4000);
  CHECK_EQ(image[129], 4000);
  CHECK_EQ(image[0], 2000);   // elements 0 .. 31
  CHECK_EQ(image[1], 2063);   // elements 0 .. 32
  CHECK_EQ(image[254], 2063);  // elements 95 .. 127
  CHECK_EQ(image[255], 2000);  // elements 96 .. 127
  CHECK_EQ(image[7 * 256 + 129], 4000);

  // row 0: one element under an even column, the two neighbours of an odd one
  p.first_row = 0;
  image = beamform(p, {&acq}, 128, &sat);
  CHECK_EQ(image[4], 63);
  CHECK_EQ(image[5], 125);
  CHECK_EQ(image[255], 63);

  // reduced build at half pitch: 32 columns
  p.first_row = 128;
  image = beamform(p, {&small}, 16, &sat);
  CHECK_EQ(image.size(), 8 * 32);
  CHECK_EQ(image[16], 500);  // elements 4 .. 11
  CHECK_EQ(image[17], 500);  // elements 5 .. 12
  CHECK_EQ(image[0], 250);
  CHECK_EQ(image[1], 313);
  CHECK_EQ(image[30], 313);
  CHECK_EQ(image[31], 250);
}

void test_capture() {
  CaptureSet s{};
  s.eq[0] = 1024;
  s.length = 3;
  s.offset[0] = 50;
  std::vector<int16_t> raw(5 * 128, 0);
  raw[0 * 128] = 100;
  raw[1 * 128] = 200;
  raw[2 * 128] = 300;
  raw[3 * 128] = 8000;  // past the length
  uint32_t sat = 99;
  Acquisition acq = capture(s, raw, 5, 128, &sat);
  CHECK_EQ(acq.length, 3);
  CHECK_EQ(acq.samples[0], 50);
  CHECK_EQ(acq.samples[128], 150);
  CHECK_EQ(acq.samples[256], 250);
  CHECK_EQ(sat, 0);

  // x = 50, 150, 250 through 0.5, 0.25: 63, 150 (150.5 floored after +512), 163
  s.eq[0] = 512;
  s.eq[1] = 256;
  acq = capture(s, raw, 5, 128, &sat);
  CHECK_EQ(acq.samples[0], 63);
  CHECK_EQ(acq.samples[128], 150);
  CHECK_EQ(acq.samples[256], 163);

  // c2 reaches two rows: row 0 sees row 2, row 2 sees row 0
  s.eq[0] = 0;
  s.eq[1] = 0;
  s.eq[2] = 1024;
  acq = capture(s, raw, 5, 128, &sat);
  CHECK_EQ(acq.samples[0], 250);
  CHECK_EQ(acq.samples[128], 0);
  CHECK_EQ(acq.samples[256], 50);

  // a negative 12-bit code: 0xC00 is -1024
  s.eq[0] = int16_t(0xC00);
  s.eq[2] = 0;
  acq = capture(s, raw, 5, 128, &sat);
  CHECK_EQ(acq.samples[0], -50);

  // saturation: 8191 - (-8192) = 16383
  s.eq[0] = 1024;
  s.offset[1] = -8192;
  raw[1] = 8191;
  raw[128 + 1] = -8192;
  raw[256 + 1] = -8192;
  s.offset[2] = 8191;
  raw[2] = -8192;
  acq = capture(s, raw, 5, 128, &sat);
  CHECK_EQ(acq.samples[1], 8191);
  CHECK_EQ(acq.samples[128 + 1], 0);
  CHECK_EQ(acq.samples[2], -8192);
  CHECK_EQ(sat, 2);

  // masked channel reads zero; fewer rows than the length
  s.mask[0] = true;
  acq = capture(s, raw, 2, 128, &sat);
  CHECK_EQ(acq.length, 2);
  CHECK_EQ(acq.samples[0], 0);
  CHECK_EQ(acq.samples[128], 0);

  // length 0 means 4,096
  s.length = 0;
  std::vector<int16_t> long_raw(4100 * 16, 1);
  CaptureSet small{};
  small.eq[0] = 1024;
  small.length = 0;
  acq = capture(small, long_raw, 4100, 16, &sat);
  CHECK_EQ(acq.length, 4096);
  CHECK_EQ(acq.samples[4095 * 16 + 15], 1);
}

void test_band_span() {
  // K = 4, FNUM = 1, 20 degrees: TX_ROWS = 178, accepted
  EnsembleParams p = plain_params();
  p.k = 16384;
  p.fnum = 16;
  p.sin_code[0] = 1434536;
  p.cos_code[0] = 3941357;
  Derived d = derive(p, 128);
  CHECK_EQ(d.S[0], 11476288);
  CHECK_EQ(tx_rows(p, d, 128), 178);
  CHECK(band_span_ok(p, 128));

  // straight ahead: TX_ROWS = ceil(3.5) = 4, K <= 492 * FNUM * 32
  p = plain_params();
  p.fnum = 1;
  p.k = 15744;
  CHECK_EQ(tx_rows(p, derive(p, 128), 128), 4);
  CHECK(band_span_ok(p, 128));
  p.k = 15745;
  CHECK(!band_span_ok(p, 128));

  // reduced build: TXS = C + 15 |S| = 0.5 -> 1 row, K <= 495 * 32
  CHECK_EQ(tx_rows(p, derive(p, 16), 16), 1);
  p.k = 15840;
  CHECK(band_span_ok(p, 16));
  p.k = 15841;
  CHECK(!band_span_ok(p, 16));

  // sine 0.5 at FNUM = 255: TX_ROWS steps from 492 to 493 between K = 31510 and 31511,
  // and the bound drops from 4 * 8160 to 3 * 8160
  p = plain_params();
  p.fnum = 255;
  p.sin_code[0] = 1 << 21;
  p.k = 31510;
  CHECK_EQ(tx_rows(p, derive(p, 128), 128), 492);
  CHECK(band_span_ok(p, 128));
  p.k = 31511;
  CHECK_EQ(tx_rows(p, derive(p, 128), 128), 493);
  CHECK(!band_span_ok(p, 128));

  // sine 0.5 at K = 16: 127 * 8 rows, far too wide
  p = plain_params();
  p.k = 65535;
  p.sin_code[0] = 1 << 21;
  CHECK(!band_span_ok(p, 128));
}

// beamform shares per-row tables across columns; it must agree with column_sum
void test_beamform_matches_column_sum() {
  EnsembleParams p = plain_params();
  p.num_angles = 3;
  p.k = 9000;
  p.fnum = 24;
  p.t0 = -77;
  p.first_row = 40;
  p.row_count = 16;
  p.out_shift = 3;
  int32_t sines[3] = {-1434536, 0, 700001};
  for (int a = 0; a < 3; a++) {
    p.sin_code[a] = sines[a];
    p.cos_code[a] = 3941357;
  }
  uint32_t seed = 12345;
  auto next = [&seed]() {
    seed = seed * 1103515245u + 12345u;
    return seed >> 8;
  };
  for (auto& w : p.window) w = uint16_t(next() & 0x3FF);
  for (auto& phase : p.coef) {
    for (auto& h : phase) h = int16_t(int(next() % 4096) - 2048);
  }
  for (int channels : {128, 16, -128, -16}) {
    p.pitch = channels < 0 ? 1 : 0;
    channels = std::abs(channels);
    std::vector<Acquisition> acqs(3, Acquisition{300, channels, {}});
    for (auto& acq : acqs) {
      acq.samples.resize(size_t(300) * channels);
      for (auto& v : acq.samples) v = int16_t(int(next() % 16384) - 8192);
    }
    uint32_t sat = 0;
    std::vector<int16_t> image = beamform(p, {&acqs[0], nullptr, &acqs[2]}, channels, &sat);
    Derived d = derive(p, channels);
    CHECK_EQ(image.size(), size_t(p.row_count) * size_t(d.columns));
    uint32_t expect_sat = 0;
    int mismatches = 0;
    for (int i = 0; i < p.row_count; i++) {
      for (int j = 0; j < d.columns; j++) {
        int64_t sum = column_sum(p, d, 0, acqs[0], j, p.first_row + i, channels) +
                      column_sum(p, d, 2, acqs[2], j, p.first_row + i, channels);
        bool s = false;
        if (out_pixel(sum, p.out_shift, &s) != image[size_t(i) * size_t(d.columns) + size_t(j)]) mismatches++;
        expect_sat += s ? 1 : 0;
      }
    }
    CHECK_EQ(mismatches, 0);
    CHECK_EQ(sat, expect_sat);
  }
}

// Half-pitch column sums against a direct reading of the contract, element by element
int32_t direct_half_pitch_sum(const EnsembleParams& p, int angle, const Acquisition& acq, int j, int r,
                              int channels) {
  int widest = channels / 2;
  uint64_t k = p.k, fk = 4 * uint64_t(p.fnum) * k;
  int w_count = 0;
  for (int D = 1; D <= widest; D++) w_count += std::min<uint64_t>((D * fk + (1u << 17) - 1) >> 17, 4096) <= uint64_t(r);
  int v = std::max(w_count, 1);
  int64_t sin = sign_extend(uint32_t(p.sin_code[angle]), 24);
  int64_t step = (int64_t(k) * sin + 2048) >> 12;
  int jref = sin < 0 ? 2 * (channels - 1) : 0;
  int64_t tx = int64_t(r) * p.cos_code[angle] + int64_t(j - jref) * step;
  int32_t base = base8(tx8(tx), p.t0);
  int64_t sum = 0;
  for (int e = 0; e < channels; e++) {
    int rel = e - j / 2;
    bool member = j % 2 == 0 ? rel >= -widest / 2 && rel < widest / 2 : rel > -widest / 2 && rel <= widest / 2;
    int D = 2 * e - j;
    if (!member || std::abs(D) > v) continue;
    uint32_t reciprocal = v % 2 == 0 ? (1u << 21) / uint32_t(v + 1) : ((1u << 21) + uint32_t(v)) / uint32_t(v + 1);
    int index = v == 1 ? 32 : int((int64_t(D + v + 1) * reciprocal) >> 16);
    uint32_t w = p.window[index] & 0x3FF;
    uint64_t dk = uint64_t(std::abs(D)) * k;
    uint64_t x = ((uint64_t(r) * uint64_t(r)) << 14) + ((dk * dk + 512) >> 10);
    uint32_t rx = uint32_t((isqrt(4 * x) + 1) >> 1);
    int32_t total = t64(base, rx);
    int16_t h[kNumTaps], taps[kNumTaps];
    phase_coefs(p.coef, total & 63, h);
    for (int t = 0; t < kNumTaps; t++) taps[t] = int16_t(tap_sample(acq, e, asr(total, 6) - 2 + t));
    sum += contrib(interp(taps, h), w);
  }
  return int32_t(sum);
}

void test_half_pitch_sums() {
  // Row 0, column 5 between elements 2 (100) and 3 (300): both at the window's centre
  EnsembleParams p = plain_params();
  p.pitch = 1;
  Acquisition acq{16, 128, std::vector<int16_t>(16 * 128, 0)};
  for (int n = 0; n < 16; n++) {
    acq.samples[n * 128 + 2] = 100;
    acq.samples[n * 128 + 3] = 300;
  }
  Derived d = derive(p, 128);
  CHECK_EQ(column_sum(p, d, 0, acq, 5, 0, 128), 400);
  CHECK_EQ(column_sum(p, d, 0, acq, 4, 0, 128), 100);
  CHECK_EQ(column_sum(p, d, 0, acq, 6, 0, 128), 300);
  CHECK_EQ(column_sum(p, d, 0, acq, 7, 0, 128), 300);

  uint32_t seed = 777;
  auto next = [&seed]() {
    seed = seed * 1103515245u + 12345u;
    return seed >> 8;
  };
  p.num_angles = 2;
  p.k = 16384;
  p.fnum = 16;
  p.t0 = 300;
  p.sin_code[0] = 1434536;
  p.cos_code[0] = 3941357;
  p.sin_code[1] = -1434536;
  p.cos_code[1] = 3941357;
  for (auto& w : p.window) w = uint16_t(next() & 0x3FF);
  for (auto& phase : p.coef) {
    for (auto& h : phase) h = int16_t(int(next() % 4096) - 2048);
  }
  int mismatches = 0, nonzero = 0;
  for (int channels : {128, 16}) {
    Acquisition a{700, channels, std::vector<int16_t>(size_t(700) * channels)};
    for (auto& v : a.samples) v = int16_t(int(next() % 16384) - 8192);
    d = derive(p, channels);
    for (int r : {0, 1, 7, 8, 9, 100, 255, 256, 511, 512, 513, 1000}) {
      for (int j = 0; j < 2 * channels; j++) {
        for (int angle = 0; angle < 2; angle++) {
          int32_t want = direct_half_pitch_sum(p, angle, a, j, r, channels);
          if (column_sum(p, d, angle, a, j, r, channels) != want) mismatches++;
          nonzero += want != 0;
        }
      }
    }
  }
  CHECK_EQ(mismatches, 0);
  CHECK(nonzero > 1000);

  // Band span at half pitch: (G - 1) |S| with G = 256 and S per half pitch
  p.num_angles = 1;
  d = derive(p, 128);
  CHECK_EQ(d.S[0], 5738144);
  CHECK_EQ(tx_rows(p, d, 128), 178);
  CHECK(band_span_ok(p, 128));
  // 7 x 3941357 + 255 x 16133632 in Q.23 is 493.7 rows; 127.5 pitches against 127 at full pitch
  p.sin_code[0] = 1 << 21;
  p.k = 31511;
  p.fnum = 255;
  d = derive(p, 128);
  CHECK_EQ(d.S[0], 16133632);
  CHECK_EQ(tx_rows(p, d, 128), 494);
  CHECK(!band_span_ok(p, 128));
}

}  // namespace

void run_numeric_tests() {
  test_tables();
  test_full_pitch_release();
  test_half_pitch_window();
  test_half_pitch_grid();
  test_half_pitch_sums();
  test_half_width();
  test_isqrt();
  test_receive();
  test_window();
  test_transmit();
  test_total();
  test_mirror();
  test_interp();
  test_contrib_and_output();
  test_taps();
  test_mirror_wrap();
  test_beamform_flat();
  test_capture();
  test_band_span();
  test_beamform_matches_column_sum();
}
