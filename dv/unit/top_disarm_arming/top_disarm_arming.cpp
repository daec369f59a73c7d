// CTRL.DISARM while arming ends an empty epoch: starts that arrive as soon as STATUS
// shows the arming over belong to no epoch, and the next descriptor starts the epoch
// after at number 0

#include "../../top/harness.h"

namespace top { inline namespace top_disarm_arming { void test_main(Harness& h); } }

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 200;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;

  h.queue(fan_params(h.image_address(0), 1, 128, 5.0, -10.0), false, 0);
  h.acquire(1, length, 300, wave);
  h.wait_records(1);
  h.wait_frames();
  h.quiesce(2000);

  // ARM ends epoch 1 and DISARM follows while epoch 2 arms
  h.apb().set_gap_max(0);
  h.write(kCtrl, kCtrlEnable | kCtrlArm);
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  uint32_t status = h.read(kStatus);
  if ((status & kStatusArming) == 0) h.log().error("STATUS 0x%08x right after ARM and DISARM: ARMING clear", status);
  for (int tries = 0;; tries++) {
    status = h.read(kStatus, false);
    if ((status & (kStatusArmed | kStatusArming)) == 0) break;
    if (tries > 20000) throw TestAbort{"arming to end after DISARM"};
  }
  h.apb().set_gap_max(3);
  uint64_t disarmed = h.cycle();
  h.model().arm_done();

  // The transmit sequence fires at once; none of these starts may enter epoch 2
  h.acquire(2, length, 300, wave, false, [&h, disarmed](int i) {
    if (i == 0) h.log().info("first start %llu core cycles after STATUS showed the arming over",
                             (unsigned long long)(h.cycle() - disarmed));
  });
  h.wait_frames();
  h.quiesce(2000);
  h.read(kCntCaptured);
  h.read(kCntIgnoredFrames);
  h.check_registers();

  h.queue(fan_params(h.image_address(1), 2, 128, 5.0, -10.0), false, 1);
  h.arm();
  h.acquire(2, length, 300, wave);
  h.wait_records(2);
  expect_record(h, 1, 3, 0);
}

static const top::TestRegistration registration("top_disarm_arming", top::test_main);
