// A frame-domain reset cancels an arming that waits for a coefficient set

#include "../../top/harness.h"

namespace top { inline namespace top_arm_wait_reset { void test_main(Harness& h); } }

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
  h.queue(fan_params(h.image_address(0), 2, 128, 8.0, -7.0, 3), false, 0x10);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  h.queue(fan_params(h.image_address(1), 1, 128, -11.0, -7.0, 3), false, 0x20);
  h.acquire(1, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // The third arming waits, and the engine stays off, so it still waits when the core
  // side has taken the last row from before the reset
  top::perturbed_coefficients(s, h.rng(), 500, table);
  h.write_coefficients(table);
  h.arm_begin(false);
  if (!h.model().arming_waits()) h.log().error("test: the model does not expect the third arming to wait");
  h.wait_cycles(1500);
  top::expect_arming_status(h, kStatusArming, 2, "while the third arming waits");
  h.frame_reset(6);
  h.wait_frames();

  uint64_t reset_done = h.cycle();
  uint32_t status = 0;
  for (int tries = 0;; tries++) {
    status = h.read(kStatus, false);
    if ((status & kStatusArming) == 0) break;
    if (tries > 2000) throw TestAbort{"STATUS.ARMING to clear after the frame reset"};
    h.wait_cycles(16);
  }
  h.note("top_arm_wait_reset: STATUS.ARMING cleared " + std::to_string(h.cycle() - reset_done) +
         " cycles after the first access following the frame reset");
  top::expect_arming_status(h, 0, 2, "after the frame reset");
  h.quiesce(2000);
  h.check_registers();

  // Starts now belong to no epoch
  uint32_t ignored = h.read(kCntIgnoredFrames);
  uint32_t captured = h.read(kCntCaptured);
  uint64_t capture_writes = h.rf().write_bursts();
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  if (h.read(kCntIgnoredFrames) - ignored != uint32_t(2 * length)) {
    h.log().error("CNT_IGNORED_FRAMES grew by %u after the canceled arming, expected %d",
                  h.read(kCntIgnoredFrames, false) - ignored, 2 * length);
  }
  if (h.read(kCntCaptured) != captured || h.rf().write_bursts() != capture_writes) {
    h.log().error("an acquisition was captured after the canceled arming");
  }

  // Both sets free as the engine drains epochs 1 and 2, and the canceled arming stays canceled
  h.set_enable(true);
  h.wait_records(2);
  h.quiesce(4000);
  top::expect_arming_status(h, 0, 2, "once both sets were free");
  h.check_registers();
  expect_record(h, 0, 1, 0);
  expect_record(h, 1, 2, 0);

  // Software arms again and the epoch takes the table written before the canceled ARM
  h.arm();
  top::expect_arming_status(h, kStatusArmed, 3, "after arming again");
  h.queue(fan_params(h.image_address(2), 2, 128, -5.0, -7.0, 3), false, 0x30);
  h.acquire(2, length, period, wave);
  h.wait_records(3);
  expect_record(h, 2, 3, 0);
}

static const top::TestRegistration registration("top_arm_wait_reset", top::test_main);
