// Hand-worked cases of the block model: registers, framing, epochs, slots, records

#include <cstdint>
#include <functional>
#include <vector>

#include "cbf_block.h"
#include "check.h"

using namespace cbf;

namespace {

constexpr uint64_t kDescBase = 0x100000;
constexpr uint64_t kCplBase = 0x200000;
constexpr uint64_t kAcqBase = 0x40000000;
constexpr uint64_t kImageBase = 0x10000000;

// One straight-ahead angle per entry, k = 1, F = 1, nearest-row filter
EnsembleParams plain(int angles, int image) {
  EnsembleParams p{};
  p.num_angles = angles;
  for (int a = 0; a < 32; a++) {
    p.sin_code[a] = 0;
    p.cos_code[a] = 1 << 22;
  }
  p.k = 4096;
  p.fnum = 16;
  p.first_row = 0;
  p.row_count = 8;
  p.image_base = kImageBase + uint64_t(image) * 0x100000;
  for (auto& w : p.window) w = 512;
  return p;
}

struct Rig {
  Block b;
  uint32_t tail = 0;
  uint32_t desc_size;
  explicit Rig(int channels = 128, uint32_t descs = 16, uint32_t records = 16)
      : b(channels), desc_size(descs) {
    write(reg::kDescBaseLow, uint32_t(kDescBase));
    write(reg::kDescSize, descs);
    write(reg::kCplBaseLow, uint32_t(kCplBase));
    write(reg::kCplSize, records);
    write(reg::kAcqBaseLow, uint32_t(kAcqBase));
    single_tap(kTapLead);
  }
  // Every stored phase reads tap j alone
  void single_tap(int tap) {
    for (int p = 0; p < kCoefSets; p++) {
      for (int j = 0; j < kNumTaps; j++) write(reg::kInterpCoef + 32 * p + 4 * j, j == tap ? 1024 : 0);
    }
  }
  void write(uint32_t addr, uint32_t data) { CHECK(!b.apb_write(addr, data)); }
  // Reads a register the model fully predicts (STATUS.BUSY never is)
  uint32_t read(uint32_t addr) {
    RegisterRead r = b.apb_read(addr);
    CHECK(!r.slverr);
    uint32_t busy = addr == reg::kStatus ? reg::kStatusBusy : 0;
    CHECK_EQ(r.check_mask | busy, 0xFFFFFFFFu);
    return r.data;
  }
  void queue(const EnsembleParams& p, bool irq = false, uint32_t user = 0) {
    uint8_t bytes[512];
    encode_descriptor(p, irq, user, bytes);
    b.memory().write(kDescBase + uint64_t(tail) * 512, bytes, 512);
    tail = (tail + 1) % desc_size;
    write(reg::kDescTail, tail);
  }
  void queue_raw(const uint8_t bytes[512]) {
    b.memory().write(kDescBase + uint64_t(tail) * 512, bytes, 512);
    tail = (tail + 1) % desc_size;
    write(reg::kDescTail, tail);
  }
  void arm() {
    write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
    b.arm_done();
  }
  // One acquisition of `rows` frames, sample value f(row, channel), then one idle frame
  void acquisition(int rows, std::function<int16_t(int, int)> f = nullptr, bool idle = true) {
    std::vector<int16_t> data(b.num_channels());
    for (int n = 0; n < rows; n++) {
      for (int c = 0; c < b.num_channels(); c++) data[c] = f ? f(n, c) : int16_t(100);
      b.frame(true, n == 0, data.data());
    }
    if (idle) b.frame(false, false, nullptr);
  }
  void acquisitions(int count, int rows = 1) {
    for (int i = 0; i < count; i++) acquisition(rows, nullptr, false);
    b.frame(false, false, nullptr);
  }
  const RecordResult& record(size_t i) { return b.records().at(i); }
};

int16_t image_pixel(const Block& b, const RecordResult& r, int row, int col) {
  CHECK_EQ(r.image_columns % b.num_channels(), 0);
  return r.image.at(size_t(row) * size_t(r.image_columns) + size_t(col));
}

void test_registers() {
  Block b(128);
  CHECK_EQ(b.apb_read(reg::kId).data, 0xCBF00311u);
  CHECK_EQ(b.apb_read(reg::kParam).data, 0xA0400880u);
  CHECK_EQ(b.apb_read(reg::kAcqLength).data, 2560);
  CHECK_EQ(b.apb_read(reg::kEqCoef).data, 1024);
  CHECK_EQ(b.apb_read(reg::kEqCoef + 4).data, 0);
  CHECK_EQ(b.apb_read(reg::kStatus).data, 0);
  CHECK_EQ(b.apb_read(reg::kCtrl).data, 0);
  CHECK_EQ(b.apb_read(0x001).data, 0xCBF00311u);

  // unmapped: error and zero, also for writes
  for (uint32_t a : {0x01Cu, 0x03Cu, 0x054u, 0x088u, 0x0B0u, 0x0FCu, 0x31Cu, 0x820u, 0xFFCu}) {
    RegisterRead r = b.apb_read(a);
    CHECK(r.slverr);
    CHECK_EQ(r.data, 0);
    CHECK(b.apb_write(a, 1));
  }
  CHECK(!b.apb_read(0x2FC).slverr);
  CHECK(!b.apb_read(0x30C).slverr);
  CHECK(!b.apb_read(0x4FC).slverr);
  CHECK(!b.apb_read(0x500).slverr);
  CHECK(!b.apb_read(0x81C).slverr);

  // read-only writes are ignored without error
  CHECK(!b.apb_write(reg::kId, 0));
  CHECK_EQ(b.apb_read(reg::kId).data, 0xCBF00311u);
  CHECK(!b.apb_write(reg::kCntIgnoredFrames, 5));
  CHECK_EQ(b.apb_read(reg::kCntIgnoredFrames).data, 0);

  // partial strobes write nothing
  CHECK(!b.apb_write(reg::kAcqLength, 16, 0x3));
  CHECK_EQ(b.apb_read(reg::kAcqLength).data, 2560);

  // reserved bits read zero
  b.apb_write(reg::kAcqBaseLow, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kAcqBaseLow).data, 0xFFF00000u);
  b.apb_write(reg::kDescBaseLow, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kDescBaseLow).data, 0xFFFFF000u);
  b.apb_write(reg::kDescBaseHigh, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kDescBaseHigh).data, 0xFF);
  b.apb_write(reg::kOffset + 4 * 127, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kOffset + 4 * 127).data, 0x3FFF);
  b.apb_write(reg::kInterpCoef + 0x414, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kInterpCoef + 0x414).data, 0xFFF);

  // INTERP_COEF[p][j] at 32 p + 4 j: [0][5] and [1][0] hold their own values
  b.apb_write(reg::kInterpCoef + 20, 0x123);
  b.apb_write(reg::kInterpCoef + 32, 0x456);
  CHECK_EQ(b.apb_read(reg::kInterpCoef + 20).data, 0x123);
  CHECK_EQ(b.apb_read(reg::kInterpCoef + 32).data, 0x456);
  b.apb_write(reg::kAcqLength, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kAcqLength).data, 0x1FFF);
  b.apb_write(reg::kIrqEnable, 0xFFFFFFFF);
  CHECK_EQ(b.apb_read(reg::kIrqEnable).data, 0x1F);

  // command bits read zero, ENABLE reads back
  b.apb_write(reg::kCtrl, 0xF);
  CHECK_EQ(b.apb_read(reg::kCtrl).data, 1);
  CHECK_EQ(b.apb_read(reg::kStatus).data & reg::kStatusArming, reg::kStatusArming);
  CHECK_EQ(b.apb_read(reg::kStatus).check_mask & 3u, 0);
  CHECK_EQ(b.apb_read(reg::kStatus).data >> 8, 1);

  // ARM while arming is ignored; ARM with DISARM arms
  b.apb_write(reg::kCtrl, reg::kCtrlArm);
  CHECK_EQ(b.epoch(), 1);
  b.arm_done();
  CHECK_EQ(b.apb_read(reg::kStatus).data & 3u, reg::kStatusArmed);
  b.apb_write(reg::kCtrl, reg::kCtrlArm | reg::kCtrlDisarm);
  CHECK_EQ(b.epoch(), 2);
  CHECK_EQ(b.apb_read(reg::kStatus).data & 3u, reg::kStatusArming);
  // DISARM while arming waits for the arming and ends an empty epoch; ARM meanwhile is ignored
  b.apb_write(reg::kCtrl, reg::kCtrlDisarm);
  CHECK_EQ(b.apb_read(reg::kStatus).data & 3u, reg::kStatusArming);
  b.apb_write(reg::kCtrl, reg::kCtrlArm);
  CHECK_EQ(b.epoch(), 2);
  b.arm_done();
  CHECK_EQ(b.apb_read(reg::kStatus).data & 3u, 0);
  CHECK_EQ(b.apb_read(reg::kStatus).data >> 8, 2);
  CHECK_EQ(b.apb_read(reg::kStatus).check_mask & 3u, 3u);

  // core reset restores everything
  b.core_reset();
  CHECK_EQ(b.apb_read(reg::kIrqEnable).data, 0);
  CHECK_EQ(b.apb_read(reg::kAcqLength).data, 2560);
  CHECK_EQ(b.apb_read(reg::kStatus).data, 0);

  // reduced build
  Block s(16);
  CHECK_EQ(s.apb_read(reg::kParam).data, 0xA0400210u);
  CHECK(!s.apb_read(reg::kOffset + 4 * 15).slverr);
  CHECK(s.apb_read(reg::kOffset + 4 * 16).slverr);
  CHECK(!s.apb_read(reg::kMask).slverr);
  CHECK(s.apb_read(reg::kMask + 4).slverr);
  s.apb_write(reg::kMask, 0xFFFFFFFF);
  CHECK_EQ(s.apb_read(reg::kMask).data, 0xFFFF);
}

// Offsets 24 and 28 of every phase hold no tap: they read 0, take no write and leave
// the filter alone
void test_reserved_coefficients() {
  Rig rig;
  Block& b = rig.b;
  auto coef_addr = [](int p, int j) { return reg::kInterpCoef + 32 * p + 4 * j; };
  for (int p = 0; p < kCoefSets; p++) {
    for (int j = 0; j < kNumTaps; j++) rig.write(coef_addr(p, j), 0x100 + 8 * p + j);
  }
  for (int p = 0; p < kCoefSets; p++) {
    for (int j : {6, 7}) {
      rig.write(coef_addr(p, j), 0xFFF);
      CHECK_EQ(rig.read(coef_addr(p, j)), 0);
    }
  }
  for (int p = 0; p < kCoefSets; p++) {
    for (int j = 0; j < kNumTaps; j++) CHECK_EQ(rig.read(coef_addr(p, j)), 0x100 + 8 * p + j);
  }

  rig.single_tap(kTapLead);
  for (int p = 0; p < kCoefSets; p++) {
    for (int j : {6, 7}) rig.write(coef_addr(p, j), 1024);
  }

  // flat data still gives 100 per element: one at row 0, three at row 4
  rig.write(reg::kAcqLength, 16);
  rig.arm();
  rig.queue(plain(1, 0));
  rig.acquisition(16);
  CHECK_EQ(b.records().size(), 1);
  CHECK_EQ(image_pixel(b, rig.record(0), 0, 5), 100);
  CHECK_EQ(image_pixel(b, rig.record(0), 4, 5), 300);
}

void test_framing() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 4);
  std::vector<int16_t> d(128, 7);

  // valid frames while disarmed belong to no acquisition
  b.frame(true, true, d.data());
  b.frame(true, false, d.data());
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), 2);

  rig.arm();
  rig.write(reg::kAcqLength, 8);  // shadowed until the next ARM
  b.frame(true, false, d.data());  // before any start
  for (int n = 0; n < 6; n++) b.frame(true, n == 0, d.data());  // 4 rows, then 2 past the length
  b.frame(false, true, d.data());  // start without valid is ignored
  for (int n = 0; n < 2; n++) b.frame(true, n == 0, d.data());  // ended by the invalid frame below
  b.frame(false, false, nullptr);
  b.frame(true, true, d.data());  // ended by the next start
  b.frame(true, true, d.data());
  b.frame(true, false, d.data());
  b.frame(false, false, nullptr);
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), 5);
  CHECK_EQ(rig.read(reg::kCntCaptured), 4);
  CHECK_EQ(b.fate(1, 0), 'C');
  CHECK_EQ(b.fate(1, 3), 'C');
  CHECK_EQ(b.fate(1, 4), '-');
  CHECK_EQ(b.slot_of(1, 2), 2);

  // slot rows: 16-bit little-endian at 256-byte pitch, rows past L untouched
  Memory& m = b.memory();
  CHECK_EQ(m.read32(kAcqBase), 0x00070007u);
  CHECK(m.known(kAcqBase + 3 * 256 + 254));
  CHECK(!m.known(kAcqBase + 4 * 256));
  CHECK(m.known(kAcqBase + (1u << 20) + 256));
  CHECK(!m.known(kAcqBase + (1u << 20) + 2 * 256));
  CHECK(!m.known(kAcqBase + 2 * (1u << 20) + 256));

  // the new length applies from the next ARM; a negative sample is sign-extended
  rig.arm();
  for (int n = 0; n < 9; n++) {
    std::fill(d.begin(), d.end(), int16_t(-3));
    b.frame(true, n == 0, d.data());
  }
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), 6);
  CHECK_EQ(m.read32(kAcqBase + 4 * (1u << 20) + 7 * 256), 0xFFFDFFFDu);
  CHECK_EQ(b.slot_of(2, 0), 4);
}

void test_capture_settings() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 2);
  rig.write(reg::kOffset + 4 * 1, 0x3FFF);  // -1
  rig.write(reg::kMask, 1u << 2);
  rig.arm();
  rig.write(reg::kOffset + 4 * 1, 5);  // not in effect yet
  rig.acquisition(2, [](int n, int c) { return int16_t(10 * (n + 1) + c); });
  Memory& m = b.memory();
  // row 0: ch0 10, ch1 11 + 1, ch2 masked, ch3 13
  CHECK_EQ(m.read32(kAcqBase), (12u << 16) | 10u);
  CHECK_EQ(m.read32(kAcqBase + 4), 13u << 16);
  CHECK_EQ(m.read32(kAcqBase + 256), (22u << 16) | 20u);

  // equalizer and offset take effect at the next ARM; 0.5, 0.25 on ch0: 10, 20 -> 10, 12.5
  rig.write(reg::kEqCoef, 512);
  rig.write(reg::kEqCoef + 4, 256);
  rig.arm();
  rig.acquisition(2, [](int n, int c) { return int16_t(10 * (n + 1) + c); });
  uint64_t slot1 = kAcqBase + (1u << 20);
  CHECK_EQ(m.read32(slot1) & 0xFFFF, 10);  // (5120 + 5120 + 512) >> 10
  CHECK_EQ(m.read32(slot1 + 256) & 0xFFFF, 13);  // (10240 + 2560 + 512) >> 10
  CHECK_EQ(m.read32(slot1) >> 16, (512 * 6 + 256 * 16 + 512) >> 10);  // ch1 offset 5: 6, 16

  // saturation counted; 8191 - (-8192) on channel 0 of both rows
  rig.write(reg::kEqCoef, 1024);
  rig.write(reg::kEqCoef + 4, 0);
  rig.write(reg::kOffset, 0x2000);
  rig.arm();
  rig.acquisition(2, [](int, int c) { return int16_t(c == 0 ? 8191 : 0); });
  CHECK_EQ(rig.read(reg::kCntCaptureSat), 2);
}

// Two angles of flat data: per angle 100 per element
void test_flat_ensemble() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 16);
  rig.write(reg::kIrqEnable, reg::kIrqRecord);
  rig.arm();
  EnsembleParams p = plain(2, 0);
  rig.queue(p, true, 0xABCD);
  CHECK_EQ(b.pending_ensembles(), 1);
  rig.acquisition(16);
  CHECK_EQ(b.records().size(), 0);
  CHECK(!b.irq());
  rig.acquisition(16);
  CHECK_EQ(b.records().size(), 1);
  const RecordResult& r = rig.record(0);
  CHECK_EQ(r.record.ensemble, 0);
  CHECK_EQ(r.record.desc_index, 0);
  CHECK_EQ(r.record.epoch, 1);
  CHECK_EQ(r.record.num_angles, 2);
  CHECK_EQ(r.record.first_seq, 0);
  CHECK_EQ(r.record.status, kStatusOk);
  CHECK_EQ(r.record.dropped_mask, 0);
  CHECK_EQ(r.record.saturated, 0);
  CHECK_EQ(r.record.user, 0xABCD);
  CHECK_EQ(r.address, kCplBase);
  // rows 0..3 one element, rows 4..7 three (two at the edges), times two angles
  CHECK_EQ(image_pixel(b, r, 0, 5), 200);
  CHECK_EQ(image_pixel(b, r, 3, 127), 200);
  CHECK_EQ(image_pixel(b, r, 4, 5), 600);
  CHECK_EQ(image_pixel(b, r, 7, 0), 400);
  CHECK_EQ(image_pixel(b, r, 7, 127), 400);
  Memory& m = b.memory();
  CHECK_EQ(m.read32(kImageBase + 4 * 256 + 10) & 0xFFFF, 600);
  CHECK(m.known(kImageBase + 8 * 256 - 1));
  CHECK(!m.known(kImageBase + 8 * 256));

  // record in memory: cycles word unchecked, reserved words zero
  CHECK_EQ(m.read32(kCplBase + 4), (2u << 24) | (1u << 16));
  CHECK_EQ(m.read32(kCplBase + 24), 0xABCD);
  CHECK(!m.known(kCplBase + 20));
  CHECK(m.known(kCplBase + 60));
  CHECK_EQ(m.read32(kCplBase + 60), 0);

  CHECK_EQ(rig.read(reg::kCplHead), 1);
  CHECK_EQ(rig.read(reg::kDescHead), 1);
  CHECK_EQ(rig.read(reg::kCntEnsembles), 1);
  CHECK_EQ(rig.read(reg::kCntCaptured), 2);
  CHECK_EQ(rig.read(reg::kPerfAngles), 2);
  CHECK_EQ(rig.read(reg::kIrqStatus), reg::kIrqRecord);
  CHECK(b.irq());
  rig.write(reg::kIrqStatus, reg::kIrqRecord);
  CHECK(!b.irq());

  // interpolation coefficients come from the epoch: row n - 1 at 0.5 only in the next epoch
  for (int ph = 0; ph < kCoefSets; ph++) {
    rig.write(reg::kInterpCoef + 32 * ph + 4 * (kTapLead - 1), 512);
    rig.write(reg::kInterpCoef + 32 * ph + 4 * kTapLead, 0);
  }
  rig.queue(plain(1, 1));
  rig.acquisition(16);
  CHECK_EQ(b.records().size(), 2);
  CHECK_EQ(image_pixel(b, rig.record(1), 0, 5), 100);
  rig.arm();
  rig.queue(plain(1, 2));
  rig.acquisition(16);
  CHECK_EQ(b.records().size(), 3);
  CHECK_EQ(rig.record(2).record.epoch, 2);
  CHECK_EQ(image_pixel(b, rig.record(2), 4, 5), 150);  // three elements at 0.5
  CHECK_EQ(image_pixel(b, rig.record(2), 0, 5), 0);    // row 0 reads row -1 through tap 1
}

// Ramp data, 10 (n + 1) in row n. At r = 2 only the element under the column adds, and
// t64 = 128 exactly, so a pixel of two angles is twice the row that the filter picks.
int16_t ramp(int n, int) { return int16_t(10 * (n + 1)); }

// Two sets: epoch 1 waits with the engine off, epoch 2 takes the second set, and the
// third arming waits until the engine has drained epoch 1
void test_arming_wait() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 16);
  rig.write(reg::kCtrl, reg::kCtrlArm);
  b.arm_done();
  CHECK_EQ(b.sets_in_use(), 1);
  rig.queue(plain(2, 0));
  rig.queue(plain(2, 1));
  for (int i = 0; i < 4; i++) rig.acquisition(16, ramp);
  CHECK_EQ(b.records().size(), 0);

  // second epoch: row n - 1, armed at once
  rig.single_tap(kTapLead - 1);
  rig.write(reg::kCtrl, reg::kCtrlArm);
  CHECK(b.arming());
  CHECK(!b.arming_waits());
  CHECK_EQ(b.sets_in_use(), 2);
  b.arm_done();
  rig.queue(plain(2, 2));
  for (int i = 0; i < 2; i++) rig.acquisition(16, ramp);

  // third epoch, row n + 2 and 12 rows: both sets in use, so the arming waits in epoch 2
  // and an ARM meanwhile is ignored
  rig.single_tap(kTapLead + 2);
  rig.write(reg::kAcqLength, 12);
  rig.write(reg::kCtrl, reg::kCtrlArm);
  CHECK(b.arming_waits());
  CHECK_EQ(rig.read(reg::kStatus) & 0xFF07u, 0x0202u);
  rig.write(reg::kCtrl, reg::kCtrlArm);
  CHECK_EQ(b.epoch(), 2);
  b.arm_done();
  CHECK(b.arming_waits());
  CHECK_EQ(b.take_warnings().size(), 1);

  // starts during the wait are ignored, and no slot moves
  uint32_t ignored = rig.read(reg::kCntIgnoredFrames);
  for (int i = 0; i < 2; i++) rig.acquisition(16, ramp);
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), ignored + 32);
  CHECK_EQ(b.fate(3, 0), '-');
  CHECK_EQ(rig.read(reg::kCntCaptured), 6);

  // the engine drains epoch 1, which frees its set for epoch 3
  rig.write(reg::kCtrl, reg::kCtrlEnable);
  CHECK_EQ(b.records().size(), 3);
  CHECK(!b.arming_waits());
  CHECK(b.arming());
  CHECK_EQ(b.epoch(), 3);
  CHECK_EQ(b.apb_read(reg::kStatus).check_mask & 3u, 0);
  CHECK_EQ(b.sets_in_use(), 1);
  CHECK_EQ(b.capture_length(3), 12);
  b.arm_done();
  rig.queue(plain(2, 3));
  for (int i = 0; i < 2; i++) rig.acquisition(16, ramp);
  CHECK_EQ(b.records().size(), 4);

  // rows 2 (epoch 1), 1 (epoch 2) and 4 (epoch 3), twice each
  const int want[4] = {60, 60, 40, 100};
  const int epoch[4] = {1, 1, 2, 3};
  for (int i = 0; i < 4; i++) {
    CHECK_EQ(rig.record(i).record.status, kStatusOk);
    CHECK_EQ(rig.record(i).record.epoch, epoch[i]);
    CHECK_EQ(image_pixel(b, rig.record(i), 2, 7), want[i]);
  }
  CHECK_EQ(rig.record(3).record.first_seq, 0);
  CHECK_EQ(b.slot_of(3, 0), 6);
  CHECK(b.memory().known(kAcqBase + 6 * (1u << 20) + 11 * 256));
  CHECK(!b.memory().known(kAcqBase + 6 * (1u << 20) + 12 * 256));
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), ignored + 32 + 8);
  CHECK_EQ(rig.read(reg::kCntDiscarded), 0);
}

// Observed mode: the set frees only when the older epoch's last record is retired, and
// while a record is in flight STATUS cannot tell
void test_arming_wait_observed() {
  Rig rig;
  Block& b = rig.b;
  b.set_auto_retire(false);
  rig.write(reg::kAcqLength, 1);
  rig.arm();
  rig.queue(plain(2, 0));
  rig.queue(plain(2, 1));
  rig.acquisitions(4);
  rig.arm();
  rig.queue(plain(1, 2));
  rig.acquisitions(1);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK(b.arming_waits());
  CHECK_EQ(b.apb_read(reg::kStatus).check_mask & 3u, 3u);
  b.set_records_in_flight(1);
  CHECK_EQ(b.apb_read(reg::kStatus).check_mask & 3u, 0);
  b.set_records_in_flight(0);

  RecordResult r;
  Record seen{};
  CHECK(b.retire_next(&seen, &r));
  CHECK(b.arming_waits());
  CHECK(b.retire_next(&seen, &r));
  CHECK(!b.arming_waits());
  CHECK(b.arming());
  CHECK_EQ(b.sets_in_use(), 2);
  b.arm_done();
  CHECK(b.armed());

  // the epoch-2 record frees the second set, so the next arming does not wait, and
  // epoch 3, with no start and no descriptor, frees its set as it ends
  CHECK(b.retire_next(&seen, &r));
  CHECK_EQ(r.record.epoch, 2);
  CHECK_EQ(b.sets_in_use(), 1);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK(!b.arming_waits());
  CHECK_EQ(b.sets_in_use(), 1);
  CHECK_EQ(b.capture_length(4), 1);
}

// The epoch that the ARM ends frees its set first when it served no ensemble, and a
// frame reset cancels a waiting arming
void test_arming_wait_cases() {
  Rig rig;
  Block& b = rig.b;
  b.set_auto_retire(false);
  rig.write(reg::kAcqLength, 1);
  rig.arm();
  rig.queue(plain(2, 0));
  rig.acquisitions(2);
  rig.arm();
  rig.acquisitions(3);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK(!b.arming_waits());
  CHECK_EQ(b.epoch(), 3);
  CHECK_EQ(b.sets_in_use(), 2);

  // epochs 1 and 3 hold the sets, so arming epoch 4 waits until the reset cancels it
  b.arm_done();
  rig.queue(plain(1, 1));
  rig.acquisitions(1);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK(b.arming_waits());
  b.frame_reset();
  CHECK(!b.arming());
  CHECK(!b.arming_waits());
  CHECK_EQ(rig.read(reg::kStatus) & 0xFF07u, 0x0300u);

  // software arms again and disarms during the wait; the wait ends with epoch 1's record,
  // and epoch 4 starts and ends with no start in it
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK(b.arming_waits());
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  CHECK(b.arming_waits());
  RecordResult r;
  Record seen{};
  CHECK(b.retire_next(&seen, &r));
  CHECK_EQ(r.record.epoch, 1);
  CHECK(!b.arming_waits());
  CHECK_EQ(b.epoch(), 4);
  CHECK_EQ(rig.read(reg::kCntDiscarded), 3);
  b.arm_done();
  CHECK(!b.arming());
  CHECK(!b.armed());
  CHECK_EQ(rig.read(reg::kStatus) & 0xFF07u, 0x0400u);
}

// A: 8 angles; 12 acquisitions; B, C queued; re-armed: B EPOCH_END, C from the new epoch
void test_worked_example() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.arm();
  rig.queue(plain(8, 0));
  rig.acquisitions(12);
  CHECK_EQ(b.records().size(), 1);
  rig.queue(plain(8, 1));
  rig.queue(plain(8, 2));
  CHECK_EQ(b.records().size(), 1);
  rig.arm();  // ARM while armed ends the epoch with T = 12
  CHECK_EQ(b.records().size(), 2);
  const RecordResult& rb = rig.record(1);
  CHECK_EQ(rb.record.status, kStatusEpochEnd);
  CHECK_EQ(rb.record.first_seq, 8);
  CHECK_EQ(rb.record.epoch, 1);
  CHECK_EQ(rb.record.dropped_mask, 0);
  CHECK(rb.image.empty());
  rig.acquisitions(8);
  CHECK_EQ(b.records().size(), 3);
  const RecordResult& rc = rig.record(2);
  CHECK_EQ(rc.record.status, kStatusOk);
  CHECK_EQ(rc.record.epoch, 2);
  CHECK_EQ(rc.record.first_seq, 0);
  CHECK_EQ(rc.record.desc_index, 2);
  CHECK_EQ(rig.read(reg::kCntDiscarded), 0);
  CHECK_EQ(rig.read(reg::kCntAborted), 1);
  CHECK_EQ(rig.read(reg::kIrqStatus), reg::kIrqError);
  CHECK_EQ(b.slot_of(2, 0), 12);
}

// The same story with DISARM before B and C are queued: the tail recorded is after A
void test_disarm_tail() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.arm();
  rig.queue(plain(8, 0));
  rig.acquisitions(12);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  CHECK_EQ(rig.read(reg::kCntDiscarded), 4);
  CHECK_EQ(rig.read(reg::kIrqStatus), reg::kIrqDiscard);
  rig.queue(plain(8, 1));
  rig.queue(plain(8, 2));
  rig.arm();
  rig.acquisitions(16);
  CHECK_EQ(b.records().size(), 3);
  CHECK_EQ(rig.record(1).record.epoch, 2);
  CHECK_EQ(rig.record(1).record.first_seq, 0);
  CHECK_EQ(rig.record(2).record.first_seq, 8);
  CHECK_EQ(rig.record(2).record.status, kStatusOk);
  CHECK_EQ(rig.read(reg::kCntAborted), 0);

  // first number equal to T: A (4) and B (4) queued, 4 acquisitions, disarm, re-arm
  Rig two;
  two.write(reg::kAcqLength, 1);
  two.arm();
  two.queue(plain(4, 0));
  two.queue(plain(4, 1));
  two.acquisitions(4);
  two.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  CHECK_EQ(two.b.records().size(), 1);
  two.arm();
  two.acquisitions(4);
  CHECK_EQ(two.b.records().size(), 2);
  CHECK_EQ(two.record(1).record.epoch, 2);
  CHECK_EQ(two.record(1).record.first_seq, 0);
  CHECK_EQ(two.record(1).record.status, kStatusOk);
  CHECK_EQ(two.read(reg::kCntDiscarded), 0);
  CHECK_EQ(two.read(reg::kIrqStatus), 0);

  // an epoch with no descriptor at all: every slot discarded at once
  Rig none;
  none.write(reg::kAcqLength, 1);
  none.arm();
  none.acquisitions(3);
  none.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  CHECK_EQ(none.read(reg::kCntDiscarded), 3);
  none.arm();
  none.queue(plain(1, 0));
  none.acquisitions(1);
  CHECK_EQ(none.record(0).record.epoch, 2);
  CHECK_EQ(none.b.slot_of(2, 0), 3);
}

// DISARM while arming: the epoch it ends is empty, and a descriptor queued meanwhile
// starts the epoch after it
void test_disarm_while_arming() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.arm();
  rig.queue(plain(2, 0));
  rig.acquisitions(2);
  CHECK_EQ(b.records().size(), 1);

  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  CHECK_EQ(b.epoch(), 2);
  CHECK(b.arming());
  rig.queue(plain(2, 1));
  b.arm_done();
  CHECK(!b.arming());
  CHECK(!b.armed());
  CHECK_EQ(rig.read(reg::kStatus) & 0xFF07u, 0x0200u);
  b.frame(true, true, std::vector<int16_t>(128, 5).data());
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), 1);
  CHECK_EQ(b.records().size(), 1);

  rig.arm();
  rig.acquisitions(2);
  CHECK_EQ(b.records().size(), 2);
  CHECK_EQ(rig.record(1).record.epoch, 3);
  CHECK_EQ(rig.record(1).record.first_seq, 0);
  CHECK_EQ(rig.record(1).record.status, kStatusOk);
  CHECK_EQ(b.slot_of(3, 0), 2);
  CHECK_EQ(rig.read(reg::kCntDiscarded), 0);
  CHECK_EQ(rig.read(reg::kCntAborted), 0);

  // A start while arming completes it, and the pending DISARM then ignores the start
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlArm);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDisarm);
  b.frame(true, true, std::vector<int16_t>(128, 5).data());
  CHECK(!b.arming());
  CHECK(!b.armed());
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), 2);
  CHECK_EQ(b.epoch(), 4);
}

// Descriptors applied only after their epoch ended, with the engine disabled meanwhile
void test_late_descriptors() {
  // a set that ends exactly at T runs normally
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.write(reg::kCtrl, reg::kCtrlArm);
  b.arm_done();
  rig.queue(plain(4, 0));
  rig.acquisitions(4);
  rig.write(reg::kCtrl, reg::kCtrlDisarm);
  CHECK_EQ(b.records().size(), 0);
  CHECK_EQ(rig.read(reg::kDescHead), 0);
  rig.write(reg::kCtrl, reg::kCtrlEnable);
  CHECK_EQ(b.records().size(), 1);
  CHECK_EQ(rig.record(0).record.status, kStatusOk);
  CHECK_EQ(rig.record(0).record.epoch, 1);

  // a ring-dropped acquisition holds no slot, so it is not discarded
  Rig ring;
  Block& r = ring.b;
  ring.write(reg::kAcqLength, 1);
  ring.write(reg::kCtrl, reg::kCtrlArm);
  r.arm_done();
  ring.queue(plain(32, 0));
  ring.queue(plain(32, 1));
  ring.acquisitions(64);
  ring.write(reg::kCtrl, reg::kCtrlArm);
  ring.acquisitions(1);
  CHECK_EQ(r.fate(2, 0), 'R');
  CHECK_EQ(r.slot_of(2, 0), 0);
  ring.write(reg::kCtrl, reg::kCtrlDisarm);
  ring.write(reg::kCtrl, reg::kCtrlEnable);
  CHECK_EQ(r.records().size(), 2);
  CHECK_EQ(ring.read(reg::kCntDiscarded), 0);
  CHECK_EQ(ring.read(reg::kCntDropRing), 1);
  CHECK_EQ(ring.read(reg::kIrqStatus), reg::kIrqDrop);
}

// CPL_SIZE 2 keeps one unread record: held ensembles keep their slots and the ring fills
void test_ring_drops() {
  Rig rig(128, 16, 2);
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.write(reg::kIrqEnable, reg::kIrqDrop);
  rig.arm();
  rig.queue(plain(32, 0));
  rig.queue(plain(32, 1));
  rig.queue(plain(32, 2));
  rig.queue(plain(2, 3));
  rig.acquisitions(98);
  CHECK_EQ(b.records().size(), 1);
  CHECK_EQ(b.fate(1, 95), 'C');
  CHECK_EQ(b.slot_of(1, 95), 31);
  CHECK_EQ(b.fate(1, 96), 'R');
  CHECK_EQ(b.fate(1, 97), 'R');
  CHECK_EQ(b.slot_of(1, 97), 33);
  CHECK_EQ(rig.read(reg::kCntDropRing), 2);
  CHECK_EQ(rig.read(reg::kCntCaptured), 96);
  CHECK(b.irq());
  CHECK_EQ(rig.read(reg::kCplHead), 1);

  rig.write(reg::kCplTail, 1);
  CHECK_EQ(b.records().size(), 2);
  CHECK_EQ(rig.record(1).address, kCplBase + 64);
  CHECK_EQ(rig.read(reg::kCplHead), 0);
  rig.write(reg::kCplTail, 0);
  CHECK_EQ(b.records().size(), 3);
  CHECK_EQ(rig.record(2).record.status, kStatusOk);
  rig.write(reg::kCplTail, 1);
  CHECK_EQ(b.records().size(), 4);
  const Record& r = rig.record(3).record;
  CHECK_EQ(r.status, kStatusAllDropped);
  CHECK_EQ(r.dropped_mask, 3);
  CHECK_EQ(r.first_seq, 96);
  CHECK(rig.record(3).image.empty());

  // the slot freed by the second ensemble takes the next acquisition
  rig.acquisitions(1);
  CHECK_EQ(b.slot_of(1, 98), 34);
  CHECK_EQ(b.fate(1, 98), 'C');
  CHECK_EQ(rig.read(reg::kCntDropRing), 2);
}

void test_descriptor_checks() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 1);
  rig.write(reg::kIrqEnable, reg::kIrqHalt);
  rig.arm();

  // invalid descriptors take and free their acquisitions
  EnsembleParams bad = plain(2, 0);
  bad.k = 0;
  rig.queue(bad);
  EnsembleParams wide = plain(1, 1);
  wide.sin_code[0] = (1 << 21) + 1;
  rig.queue(wide);
  EnsembleParams rows = plain(1, 2);
  rows.first_row = 4090;
  rig.queue(rows);
  EnsembleParams span = plain(1, 3);
  span.fnum = 1;
  span.k = 15873;
  rig.queue(span);
  rig.acquisitions(5);
  CHECK_EQ(b.records().size(), 4);
  for (int i = 0; i < 4; i++) CHECK_EQ(rig.record(i).record.status, kStatusInvalid);
  CHECK_EQ(rig.record(1).record.first_seq, 2);
  CHECK_EQ(rig.record(3).record.first_seq, 4);
  CHECK_EQ(rig.read(reg::kCntAborted), 4);

  // NUM_ANGLES 0 halts without a record or numbers; the next one waits for RESUME
  EnsembleParams zero = plain(0, 4);
  rig.queue(zero);
  rig.queue(plain(1, 5));
  uint32_t status = rig.read(reg::kStatus);
  CHECK_EQ(status & reg::kStatusHalted, reg::kStatusHalted);
  CHECK_EQ((status >> 3) & 7, kHaltBadCount);
  CHECK_EQ(rig.read(reg::kDescHead), 5);
  CHECK(b.irq());
  rig.acquisitions(1);
  CHECK_EQ(b.records().size(), 4);
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlResume);
  CHECK_EQ(b.records().size(), 5);
  CHECK_EQ(rig.record(4).record.first_seq, 5);
  CHECK_EQ(rig.record(4).record.ensemble, 4);
  CHECK_EQ(rig.record(4).record.desc_index, 5);
  CHECK_EQ((rig.read(reg::kStatus) >> 2) & 0xF, 0);

  // a count of 33 halts as well
  uint8_t raw[512];
  encode_descriptor(plain(1, 6), false, 0, raw);
  raw[0] = 33;
  rig.queue_raw(raw);
  CHECK_EQ((rig.read(reg::kStatus) >> 3) & 7, kHaltBadCount);

  // descriptor read error: halt cause 2, skipped
  rig.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlResume);
  b.inject_descriptor_read_error(7);
  rig.queue(plain(1, 7));
  CHECK_EQ((rig.read(reg::kStatus) >> 3) & 7, kHaltReadError);
  CHECK_EQ(rig.read(reg::kDescHead), 8);
}

void test_errors() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 4);
  rig.arm();
  for (int i = 0; i < 6; i++) rig.queue(plain(2, i));
  b.inject_rf_read_error(0);
  b.inject_image_write_error(1);
  b.inject_capture_write_error(1, 5);
  b.inject_fifo_drop(1, 6);
  b.inject_record_write_error(5);
  rig.acquisitions(10, 4);
  CHECK_EQ(b.records().size(), 5);
  CHECK_EQ(rig.record(0).record.status, kStatusRfReadErr);
  CHECK(!rig.record(0).saturated_known);
  CHECK(!b.memory().known(kImageBase));
  CHECK_EQ(rig.record(1).record.status, kStatusImgWriteErr);
  CHECK_EQ(rig.record(2).record.status, kStatusCapWriteErr);
  CHECK_EQ(rig.record(3).record.status, kStatusDropped);
  CHECK_EQ(rig.record(3).record.dropped_mask, 1);
  CHECK_EQ(image_pixel(b, rig.record(3), 0, 0), 100);
  CHECK_EQ(rig.record(4).record.status, kStatusOk);
  CHECK_EQ(rig.read(reg::kCntWriteErr), 1);
  CHECK_EQ(rig.read(reg::kCntDropFifo), 1);
  CHECK_EQ(rig.read(reg::kCntCaptured), 8);
  CHECK_EQ(rig.read(reg::kCntAborted), 3);
  CHECK_EQ(b.apb_read(reg::kCntOutSat).check_mask, 0);
  CHECK_EQ(rig.read(reg::kIrqStatus), reg::kIrqError | reg::kIrqDrop);

  // record write error: halt, CPL_HEAD stays
  rig.acquisitions(2, 4);
  CHECK_EQ(b.records().size(), 6);
  CHECK(!rig.record(5).written);
  CHECK_EQ(rig.read(reg::kCplHead), 5);
  CHECK_EQ(rig.read(reg::kCntEnsembles), 5);
  CHECK_EQ((rig.read(reg::kStatus) >> 3) & 7, kHaltReadError);
}

void test_frame_reset() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 4);
  rig.arm();
  rig.queue(plain(4, 0));
  rig.acquisitions(2, 4);
  rig.acquisition(2, nullptr, false);  // in progress
  b.frame_reset();
  CHECK_EQ(b.fate(1, 2), 'A');
  CHECK(!b.armed());
  CHECK_EQ(b.records().size(), 1);
  CHECK_EQ(rig.record(0).record.status, kStatusEpochEnd);
  CHECK_EQ(rig.record(0).record.dropped_mask, 4);
  CHECK_EQ(rig.read(reg::kIrqStatus) & reg::kIrqDrop, reg::kIrqDrop);
  CHECK_EQ(rig.read(reg::kCntDropFifo), 1);  // a frame-reset abort counts as a capture drop

  // frames while disarmed after the reset are ignored and counted
  uint32_t before = rig.read(reg::kCntIgnoredFrames);
  rig.acquisition(2, nullptr, false);
  CHECK_EQ(rig.read(reg::kCntIgnoredFrames), before + 2);
}

// ACQ_FREE: slots taken at starts and freed with their ensemble or at a core reset, and
// FREE_MIN restarting at each read
void test_acq_free() {
  {
    Block b;
    RegisterRead r = b.apb_read(reg::kAcqFree);
    CHECK(!r.slverr);
    CHECK_EQ(r.data, reg::kAcqFreeReset);
    CHECK_EQ(r.check_mask, 0xFFFFFFFFu);
    CHECK(!b.apb_write(reg::kAcqFree, 0));
    CHECK_EQ(b.apb_read(reg::kAcqFree).data, reg::kAcqFreeReset);
  }

  // With the engine on, an ensemble frees its slots as it retires
  {
    Rig rig;
    Block& b = rig.b;
    rig.write(reg::kAcqLength, 1);
    rig.arm();
    rig.acquisitions(3);
    CHECK_EQ(b.free_slots(), 61);
    CHECK_EQ(rig.read(reg::kAcqFree), 61u | 61u << 8);
    CHECK_EQ(rig.read(reg::kAcqFree), 61u | 61u << 8);
    rig.queue(plain(2, 0));
    CHECK_EQ(b.records().size(), 1);
    CHECK_EQ(rig.read(reg::kAcqFree), 63u | 61u << 8);
    CHECK_EQ(rig.read(reg::kAcqFree), 63u | 63u << 8);
  }

  // With the engine off the ring fills, the 65th start is dropped and leaves FREE at 0
  {
    Rig rig;
    Block& b = rig.b;
    rig.write(reg::kAcqLength, 1);
    rig.write(reg::kCtrl, reg::kCtrlArm);
    b.arm_done();
    rig.acquisitions(65);
    CHECK_EQ(b.fate(1, 64), 'R');
    CHECK_EQ(rig.read(reg::kAcqFree), 0u);
    CHECK_EQ(rig.read(reg::kAcqFree), 0u);
    b.core_reset();
    CHECK_EQ(rig.read(reg::kAcqFree), reg::kAcqFreeReset);
  }

  // A frame reset frees nothing while a queued ensemble holds the slots; the ensemble
  // frees them, the aborted one included, when it ends
  {
    Rig rig;
    Block& b = rig.b;
    rig.write(reg::kAcqLength, 4);
    rig.write(reg::kCtrl, reg::kCtrlArm);
    b.arm_done();
    rig.queue(plain(4, 0));
    rig.acquisitions(2, 4);
    rig.acquisition(2, nullptr, false);
    b.frame_reset();
    CHECK_EQ(b.fate(1, 2), 'A');
    CHECK_EQ(rig.read(reg::kAcqFree), 61u | 61u << 8);
    rig.write(reg::kCtrl, reg::kCtrlEnable);
    CHECK_EQ(b.records().size(), 1);
    CHECK_EQ(rig.record(0).record.status, kStatusEpochEnd);
    CHECK_EQ(rig.read(reg::kAcqFree), 64u | 61u << 8);
  }

  // Observed mode: a resolved ensemble may have freed its slots already, and a read while
  // the ring moves predicts nothing and leaves FREE_MIN open until the next
  {
    Rig rig;
    Block& b = rig.b;
    b.set_auto_retire(false);
    rig.write(reg::kAcqLength, 1);
    rig.arm();
    rig.queue(plain(1, 0));
    rig.acquisitions(1);
    RegisterRead r = b.apb_read(reg::kAcqFree);
    CHECK_EQ(r.check_mask & reg::kAcqFreeFree, 0);
    CHECK_EQ(b.last_free_read().free_low, 63);
    CHECK_EQ(b.last_free_read().free_high, 64);
    CHECK_EQ(r.check_mask & reg::kAcqFreeMin, reg::kAcqFreeMin);  // the take came before any free
    CHECK_EQ(b.last_free_read().min_low, 63);
    CHECK_EQ(b.last_free_read().min_high, 63);
    b.set_ring_still(false);
    r = b.apb_read(reg::kAcqFree);
    CHECK_EQ(r.check_mask, ~(reg::kAcqFreeFree | reg::kAcqFreeMin));
    b.set_ring_still(true);
    RecordResult result;
    Record seen{};
    CHECK(b.retire_next(&seen, &result));
    b.apb_read(reg::kAcqFree);
    CHECK_EQ(b.last_free_read().free_low, 64);
    CHECK_EQ(b.last_free_read().free_high, 64);
    CHECK_EQ(b.last_free_read().min_low, 0);
    CHECK_EQ(b.last_free_read().min_high, 64);
    CHECK_EQ(rig.read(reg::kAcqFree), 64u | 64u << 8);
  }
}

// Observed mode: an acquisition whose slot holder is resolved but not retired may go
// either way; the record seen settles it
void test_observed() {
  for (int dropped = 0; dropped < 2; dropped++) {
    Rig rig;
    Block& b = rig.b;
    b.set_auto_retire(false);
    rig.write(reg::kAcqLength, 1);
    rig.arm();
    rig.queue(plain(32, 0));
    rig.queue(plain(32, 1));
    rig.queue(plain(1, 2));
    rig.acquisitions(65);
    CHECK_EQ(b.fate(1, 64), '?');
    CHECK_EQ(b.apb_read(reg::kCntCaptured).check_mask, 0);
    RecordResult r;
    Record seen{};
    CHECK(b.retire_next(&seen, &r));
    CHECK_EQ(r.record.status, kStatusOk);
    CHECK(b.retire_next(&seen, &r));
    seen.dropped_mask = uint32_t(dropped);
    CHECK(b.retire_next(&seen, &r));
    CHECK_EQ(r.record.status, dropped ? kStatusAllDropped : kStatusOk);
    CHECK_EQ(b.fate(1, 64), dropped ? 'R' : 'C');
    CHECK_EQ(rig.read(reg::kCntDropRing), dropped);
    CHECK_EQ(rig.read(reg::kCntCaptured), 64 + 1 - dropped);
    CHECK(!b.retire_next(&seen, &r));
    CHECK_EQ(b.take_warnings().size(), 1);
  }
}

void test_reduced_build() {
  Rig rig(16);
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 16);
  rig.arm();
  rig.queue(plain(1, 0));
  rig.acquisition(16, [](int, int c) { return int16_t(c); });
  Memory& m = b.memory();
  CHECK_EQ(m.read32(kAcqBase + 64 + 28), (15u << 16) | 14u);
  CHECK_EQ(m.read32(kAcqBase + 64 + 32), 0);
  CHECK(m.known(kAcqBase + 64 + 63));
  CHECK_EQ(b.records().size(), 1);
  // row 4 at column 0: elements 0 and 1, column 15: elements 14 and 15
  CHECK_EQ(image_pixel(b, rig.record(0), 4, 0), 1);
  CHECK_EQ(image_pixel(b, rig.record(0), 4, 15), 29);
  CHECK_EQ(image_pixel(b, rig.record(0), 4, 7), 21);
  CHECK_EQ(m.read32(kImageBase + 32 * 4 + 28) >> 16, 29);
  CHECK(!m.known(kImageBase + 32 * 8));
}

// Half-pitch images: 256 columns in rows of 512 bytes, 32 columns in 64 bytes reduced
void test_half_pitch() {
  Rig rig;
  Block& b = rig.b;
  rig.write(reg::kAcqLength, 16);
  rig.arm();
  EnsembleParams p = plain(1, 0);
  p.pitch = 1;
  rig.queue(p);
  EnsembleParams bad = plain(1, 1);
  bad.pitch = 2;
  rig.queue(bad);
  bad.pitch = 3;
  bad.image_base = kImageBase + 2 * 0x100000;
  rig.queue(bad);
  uint8_t bytes[512];
  encode_descriptor(p, false, 0, bytes);
  CHECK_EQ(bytes[15], 0x40);
  Descriptor parsed = parse_descriptor(bytes, 128);
  CHECK(parsed.valid);
  CHECK_EQ(parsed.params.pitch, 1);

  rig.acquisitions(3, 16);
  CHECK_EQ(b.records().size(), 3);
  const RecordResult& r = rig.record(0);
  CHECK_EQ(r.record.status, kStatusOk);
  CHECK_EQ(r.image_columns, 256);
  CHECK_EQ(r.image.size(), 8 * 256);
  // row 0: the element under an even column, both neighbours of an odd one
  CHECK_EQ(image_pixel(b, r, 0, 4), 100);
  CHECK_EQ(image_pixel(b, r, 0, 5), 200);
  CHECK_EQ(image_pixel(b, r, 0, 255), 100);
  // row 4 at V = 2: D = -2, 0, 2 under column 10, D = -1, 1 at column 11
  CHECK_EQ(image_pixel(b, r, 4, 10), 300);
  CHECK_EQ(image_pixel(b, r, 4, 11), 200);
  Memory& m = b.memory();
  CHECK_EQ(m.read32(kImageBase + 4 * 512 + 20), (200u << 16) | 300u);
  CHECK(m.known(kImageBase + 8 * 512 - 1));
  CHECK(!m.known(kImageBase + 8 * 512));
  CHECK_EQ(rig.record(1).record.status, kStatusInvalid);
  CHECK_EQ(rig.record(2).record.status, kStatusInvalid);
  CHECK(!m.known(kImageBase + 0x100000));

  // An aborted half-pitch image is forgotten whole
  b.inject_image_write_error(3);
  rig.queue(p);
  rig.acquisitions(1, 16);
  CHECK_EQ(rig.record(3).record.status, kStatusImgWriteErr);
  CHECK(!m.known(kImageBase));
  CHECK(!m.known(kImageBase + 8 * 512 - 1));

  Rig small(16);
  small.write(reg::kAcqLength, 16);
  small.arm();
  small.queue(p);
  small.acquisition(16, [](int, int c) { return int16_t(c); });
  CHECK_EQ(small.b.records().size(), 1);
  const RecordResult& s = small.record(0);
  CHECK_EQ(s.image_columns, 32);
  // row 4: column 16 takes elements 7, 8, 9, column 17 elements 8 and 9
  CHECK_EQ(image_pixel(small.b, s, 4, 16), 24);
  CHECK_EQ(image_pixel(small.b, s, 4, 17), 17);
  CHECK_EQ(image_pixel(small.b, s, 0, 31), 15);
  CHECK(small.b.memory().known(kImageBase + 8 * 64 - 1));
  CHECK(!small.b.memory().known(kImageBase + 8 * 64));
}

void test_record_format() {
  Record r{};
  r.ensemble = 0x01020304;
  r.desc_index = 0xBEEF;
  r.epoch = 0x12;
  r.num_angles = 32;
  r.first_seq = 0x5678;
  r.status = 7;
  r.dropped_mask = 0x80000001u;
  r.saturated = 9;
  r.user = 0xCAFEF00D;
  uint8_t bytes[64];
  pack_record(r, bytes);
  Record back = unpack_record(bytes);
  CHECK_EQ(bytes[4], 0xEF);
  CHECK_EQ(bytes[6], 0x12);
  CHECK_EQ(bytes[7], 32);
  CHECK_EQ(bytes[10], 7);
  CHECK_EQ(back.dropped_mask, 0x80000001u);
  CHECK_EQ(back.user, 0xCAFEF00Du);
  CHECK_EQ(back.num_angles, 32);

  // descriptor fields, including T0 sign bits and 24-bit angle codes
  EnsembleParams p = plain(3, 0);
  p.t0 = -5;
  p.sin_code[2] = -(1 << 21);
  uint8_t d[512];
  encode_descriptor(p, true, 77, d);
  Descriptor parsed = parse_descriptor(d, 128);
  CHECK(parsed.valid);
  CHECK_EQ(parsed.params.t0, -5);
  CHECK_EQ(parsed.params.sin_code[2], -(1 << 21));
  CHECK(parsed.irq);
  CHECK_EQ(parsed.user, 77);
  d[10] = 0x10;  // bits 23..21 cleared while bit 20 and bits 31..24 stay set
  CHECK(!parse_descriptor(d, 128).valid);
}

}  // namespace

void run_block_tests() {
  test_registers();
  test_reserved_coefficients();
  test_framing();
  test_capture_settings();
  test_flat_ensemble();
  test_worked_example();
  test_disarm_tail();
  test_disarm_while_arming();
  test_arming_wait();
  test_arming_wait_observed();
  test_arming_wait_cases();
  test_late_descriptors();
  test_ring_drops();
  test_descriptor_checks();
  test_errors();
  test_frame_reset();
  test_acq_free();
  test_observed();
  test_reduced_build();
  test_half_pitch();
  test_record_format();
}
