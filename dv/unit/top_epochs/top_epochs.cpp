// Three armings in a row while the first epoch's ensembles still wait, each epoch with
// its own interpolation table, then a waiting arming while the engine runs

#include <cstring>

#include "../../top/harness.h"

namespace top { inline namespace top_epochs { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];

void full_range(top::Rng& rng, Table& table) {
  for (auto& phase : table) {
    for (auto& tap : phase) tap = int16_t(rng.range(-2048, 2047));
  }
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 300;
  const int later_length = 256;
  const int period = 400;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 500;
  Table table;

  // Epoch 1 with the file's table; the engine stays off, so its ensembles wait
  h.arm(false);
  h.queue(angle_params(h.image_address(0), {-10.0, -16.0}, 128, 3), false, 0x100);
  h.queue(angle_params(h.image_address(1), {8.0, 2.0, 14.0}, 128, 3), false, 0x101);
  h.acquire(5, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  if (!h.records().empty()) h.log().error("a record came out with the engine disabled");

  // Epoch 2 takes the second set at once
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  h.queue(angle_params(h.image_address(2), {15.0, 9.0}, 128, 3), false, 0x200);
  h.queue(angle_params(h.image_address(3), {-3.0}, 128, 3), false, 0x201);
  h.acquire(3, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // Epoch 3, with new capture settings and a table over the whole range, finds both
  // sets in use and waits. STATUS keeps epoch 2 until the arming is sent, and a second
  // ARM meanwhile is ignored.
  full_range(h.rng(), table);
  h.write_coefficients(table);
  h.write(kAcqLength, uint32_t(later_length));
  h.write(kEqCoef, 900);
  h.write(kEqCoef + 4, 80);
  h.write(kEqCoef + 8, uint32_t(-20) & 0xFFF);
  h.arm_begin(false);
  uint64_t armed = h.cycle();
  expect_arming_status(h, kStatusArming, 2, "after the third ARM", true);
  h.write(kCtrl, kCtrlArm);
  expect_arming_status(h, kStatusArming, 2, "after an ARM during the wait", true);

  // Starts during the wait are ignored and counted, and write nothing to the ring. They
  // come well after the ARM, because a start before the frame domain has ended epoch 2
  // still belongs to it.
  h.wait_cycles(1000);
  uint32_t ignored = h.read(kCntIgnoredFrames);
  uint32_t captured = h.read(kCntCaptured);
  int capture_writes = 0;
  h.watch([&h, &capture_writes](const PortEvent& e) {
    if (!e.rf || std::strcmp(e.kind, "aw") != 0) return;
    if (capture_writes++ == 0) {
      h.log().error("capture write at 0x%llx (slot %llu) during the wait", (unsigned long long)e.addr,
                    (unsigned long long)((e.addr - h.setup().acq_base) >> 20));
    }
  });
  h.acquire(2, length, period, wave, false, [&h, armed](int i) {
    if (i > 0) return;
    h.log().info("first start during the wait, %llu core cycles after the ARM", (unsigned long long)(h.cycle() - armed));
  });
  h.wait_frames();
  h.quiesce(2000);
  h.watch(nullptr);
  if (capture_writes > 0) h.log().info("%d capture bursts during the wait", capture_writes);
  uint32_t grown = h.read(kCntIgnoredFrames) - ignored;
  if (grown != uint32_t(2 * length)) {
    h.log().error("CNT_IGNORED_FRAMES grew by %u during the wait, expected %d", grown, 2 * length);
  }
  if (h.read(kCntCaptured) != captured) h.log().error("an acquisition was captured during the wait");
  h.wait_cycles(2000);
  expect_arming_status(h, kStatusArming, 2, "after starts during the wait", true);

  // The engine drains epoch 1, whose set then goes to epoch 3. Epoch 3's ensembles are
  // large and the image port slow, so they are still being beamformed at the fifth ARM.
  h.set_enable(true);
  h.wait_records(2);
  h.arm_finish();
  h.backpressure(2);
  h.queue(angle_params(h.image_address(4), {-14.0, -20.0, -8.0, -26.0}, 256, 3), false, 0x300);
  h.queue(angle_params(h.image_address(5), {14.0, 8.0, 20.0, 2.0}, 256, 3), false, 0x301);
  h.acquire(8, later_length, period, wave);
  h.wait_frames();

  // Epoch 4 takes the set that epoch 2 has freed
  top::perturbed_coefficients(s, h.rng(), 600, table);
  h.write_coefficients(table);
  h.arm();
  h.queue(angle_params(h.image_address(6), {4.0}, 128, 3), false, 0x400);
  h.acquire(1, later_length, period, wave);
  h.wait_frames();

  // Epoch 5 waits for epoch 3 with the engine running
  top::perturbed_coefficients(s, h.rng(), 150, table);
  h.write_coefficients(table);
  h.arm_begin(true);
  bool waited = h.model().arming_waits();
  h.read(kStatus);
  h.log().info("fifth arming %s, %zu records out", waited ? "waits for epoch 3" : "did not wait", h.records().size());
  if (!waited) h.note("top_epochs: epoch 3 was drained before the fifth ARM, so that arming did not wait");
  h.wait_records(7);
  h.arm_finish();
  h.queue(angle_params(h.image_address(7), {-12.0, -18.0}, 128, 3), false, 0x500);
  h.acquire(2, later_length, period, wave);
  h.wait_records(8);

  // Every record in its epoch at its first number, beamformed and compared
  const uint32_t epochs[8] = {1, 1, 2, 2, 3, 3, 4, 5};
  const uint32_t first_numbers[8] = {0, 2, 0, 2, 0, 4, 0, 0};
  for (size_t i = 0; i < 8; i++) expect_record(h, i, epochs[i], first_numbers[i]);
}

static const top::TestRegistration registration("top_epochs", top::test_main);
