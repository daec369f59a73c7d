// CTRL.DISARM while an arming waits for a coefficient set

#include "../../top/harness.h"

namespace top { inline namespace top_arm_wait_disarm { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 240;
  const int period = 320;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  Waveform wave;
  Table table;

  // Epochs 1 and 2 hold both sets with the engine off
  h.arm(false);
  h.queue(fan_params(h.image_address(0), 2, 128, -10.0, 6.0, 3), false, 0x10);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  h.queue(fan_params(h.image_address(1), 1, 128, 13.0, 6.0, 3), false, 0x20);
  h.acquire(1, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // The third arming waits; the DISARM is held and frames during the wait are ignored
  top::perturbed_coefficients(s, h.rng(), 500, table);
  h.write_coefficients(table);
  h.arm_begin(false);
  if (!h.model().arming_waits()) h.log().error("test: the model does not expect the third arming to wait");
  h.wait_cycles(1000);
  h.write(kCtrl, kCtrlDisarm);
  top::expect_arming_status(h, kStatusArming, 2, "after a DISARM during the wait");
  uint32_t captured = h.read(kCntCaptured);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  top::expect_arming_status(h, kStatusArming, 2, "after starts during the wait");
  h.check_registers();

  // The engine drains epoch 1, epoch 3 is sent and ended. ARMED never shows without
  // ARMING, and the epoch number moves to 3 before ARMING clears.
  h.set_enable(true);
  uint64_t enabled = h.cycle();
  uint32_t status = 0;
  uint32_t seen_epoch3 = 0;
  for (int tries = 0;; tries++) {
    status = h.read(kStatus, false);
    uint32_t epoch = (status >> 8) & 0xFF;
    if ((status & (kStatusArmed | kStatusArming)) == kStatusArmed) {
      h.log().error("STATUS 0x%08x: ARMED without ARMING after a DISARM during the wait", status);
    }
    if (epoch == 3 && (status & kStatusArming) && seen_epoch3 == 0) seen_epoch3 = uint32_t(h.cycle() - enabled);
    if ((status & kStatusArming) == 0) break;
    if (tries > 20000) throw TestAbort{"the held DISARM to take effect"};
    h.wait_cycles(8);
  }
  h.note("top_arm_wait_disarm: ARMING cleared " + std::to_string(h.cycle() - enabled) +
         " cycles after ENABLE" + (seen_epoch3 ? ", epoch 3 shown with ARMING set from cycle " +
         std::to_string(seen_epoch3) : ", epoch 3 never seen with ARMING set"));
  if (((status >> 8) & 0xFF) != 3 || (status & kStatusArmed)) {
    h.log().error("STATUS 0x%08x once ARMING cleared: expected disarmed in epoch 3", status);
  }
  h.wait_until("record that frees a coefficient set", 100000, [&h] { return !h.model().arming_waits(); });
  h.model().arm_done();
  h.wait_records(2);
  h.quiesce(2000);
  h.check_registers();
  expect_record(h, 0, 1, 0);
  expect_record(h, 1, 2, 0);

  // Epoch 3 is empty: starts after it are ignored and capture nothing
  uint32_t ignored = h.read(kCntIgnoredFrames);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  if (h.read(kCntIgnoredFrames) - ignored != uint32_t(2 * length)) {
    h.log().error("CNT_IGNORED_FRAMES grew by %u after the empty epoch, expected %d",
                  h.read(kCntIgnoredFrames, false) - ignored, 2 * length);
  }
  if (h.read(kCntCaptured) != captured) h.log().error("an acquisition was captured in or after the empty epoch");

  // The next descriptor starts epoch 4 at number 0 with the table written now
  top::perturbed_coefficients(s, h.rng(), 200, table);
  h.write_coefficients(table);
  h.queue(fan_params(h.image_address(2), 2, 128, -4.0, 6.0, 3), false, 0x40);
  h.arm();
  h.acquire(2, length, period, wave);
  h.wait_records(3);
  expect_record(h, 2, 4, 0);
}

static const top::TestRegistration registration("top_arm_wait_disarm", top::test_main);
