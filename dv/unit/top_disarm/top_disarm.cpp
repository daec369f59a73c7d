// CTRL.DISARM written while arming, in the middle of an acquisition and between
// acquisitions with descriptors queued; records, images and counters against the model

#include "../../top/harness.h"

namespace top { inline namespace top_disarm { void test_main(Harness& h); } }

namespace {

cbf::EnsembleParams params(top::Harness& h, int angles) {
  return top::fan_params(h.next_image(), angles, 256, 12.0, -8.0);
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 400;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;
  size_t records = 0;

  // Epoch 1: one ensemble before the cases
  h.queue(params(h, 2), false, 0);
  h.acquire(2, length, 500, wave);
  h.wait_records(++records);
  h.quiesce(2000);
  h.check_registers();

  // (b) DISARM 250 rows into the second acquisition of ensemble 1 (numbers 2 and 3). The
  // acquisition is kept up to the last frame the frame side saw, which the crossing
  // delays by a few frames, so its rows from 150 on are zero and the image does not
  // depend on where it ends. Ensemble 2 has no number below T = 4 and moves to epoch 2.
  h.queue(params(h, 2), false, 1);
  h.queue(params(h, 2), false, 2);
  const uint32_t epoch = h.model().epoch();
  Waveform tail = wave;
  tail.zero_from = 150;
  h.acquire(1, length, 500, wave);
  h.acquire(1, length, 500, tail);
  h.wait_until("second acquisition under way", 1'000'000, [&h, epoch] { return h.model().fate(epoch, 3) != '-'; });
  h.wait_cycles(250 * 8);
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  h.wait_frames();
  h.wait_records(++records);
  expect_record(h, records - 1, 1, 2, cbf::kStatusOk);
  h.quiesce(2000);

  // The frames after the DISARM are ignored, fewer of them in the block than in the model
  uint32_t ignored = h.read(kCntIgnoredFrames, false);
  uint32_t modelled = h.model().apb_read(kCntIgnoredFrames).data;
  int32_t lag = int32_t(modelled - ignored);
  h.log().info("DISARM in mid-acquisition: %d more frames kept by the block than by the model", lag);
  if (lag < 0 || lag > 8) {
    h.log().error("CNT_IGNORED_FRAMES %u against %u in the model: the DISARM took %d frames to take effect",
                  ignored, modelled, lag);
  }
  h.uncheck_register(kCntIgnoredFrames);
  auto check_ignored = [&h, lag] {
    uint32_t got = h.read(kCntIgnoredFrames, false);
    uint32_t want = h.model().apb_read(kCntIgnoredFrames).data - uint32_t(lag);
    if (got != want) h.log().error("CNT_IGNORED_FRAMES %u, expected %u", got, want);
  };
  h.check_registers();
  check_ignored();
  h.arm();
  h.acquire(2, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 2, 0, cbf::kStatusOk);
  h.quiesce(2000);
  h.check_registers();

  // (c) DISARM between acquisitions: ensemble 3 runs, ensemble 4 (numbers 4 to 6) is cut
  // at T = 5 with EPOCH_END, and ensemble 5, queued behind it, starts epoch 3 at 0
  h.queue(params(h, 2), false, 3);
  h.queue(params(h, 3), false, 4);
  h.queue(params(h, 2), false, 5);
  h.acquire(3, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 2, 2, cbf::kStatusOk);
  h.wait_frames();
  h.quiesce(2000);
  h.check_registers();
  if (h.records().size() != records) h.log().error("test: ensemble 4 ended before the DISARM");
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  h.wait_records(++records);
  expect_record(h, records - 1, 2, 4, cbf::kStatusEpochEnd);
  h.quiesce(2000);
  h.check_registers();
  check_ignored();
  h.arm();
  h.acquire(2, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 3, 0, cbf::kStatusOk);
  h.quiesce(2000);

  // (c) again with acquisitions no descriptor takes: numbers 3 and 4 are discarded
  h.queue(params(h, 1), false, 6);
  h.acquire(3, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 3, 2, cbf::kStatusOk);
  h.wait_frames();
  h.quiesce(2000);
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  h.quiesce(2000);
  h.check_registers();
  check_ignored();
  if (h.read(kCntDiscarded, false) != 2) h.log().error("test: CNT_DISCARDED is not 2 after the DISARM");

  // (a) Epoch 4 holds one acquisition. Then ARM, DISARM and ARM back to back: the ARM
  // ends epoch 4 at T = 1, the DISARM waits for the arming and ends epoch 5 empty, and
  // the second ARM is ignored. A descriptor queued meanwhile starts epoch 6 at number 0
  // whichever epoch the engine gives it. Starts follow only well after STATUS shows the
  // arming over.
  h.arm();
  h.queue(params(h, 1), false, 7);
  h.acquire(1, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 4, 0, cbf::kStatusOk);
  h.wait_frames();
  h.quiesce(2000);
  h.apb().set_gap_max(0);
  h.write(kCtrl, kCtrlEnable | kCtrlArm);
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  h.write(kCtrl, kCtrlEnable | kCtrlArm);
  uint32_t status = h.read(kStatus);
  h.apb().set_gap_max(3);
  if ((status & kStatusArming) == 0) {
    h.log().error("STATUS 0x%08x right after ARM, DISARM, ARM: ARMING already clear", status);
  }
  h.queue(params(h, 2), false, 8);
  bool armed_seen = false;
  for (int tries = 0;; tries++) {
    status = h.read(kStatus, false);
    if (status & kStatusArmed) armed_seen = true;
    if ((status & (kStatusArmed | kStatusArming)) == 0) break;
    if (tries > 2000) throw TestAbort{"arming to end after DISARM"};
    h.wait_cycles(8);
  }
  uint64_t disarmed = h.cycle();
  if (armed_seen) h.log().info("STATUS showed ARMED between the arming and the DISARM taking effect");
  if (((status >> 8) & 0xFF) != 5) h.log().error("STATUS epoch %u after the ignored ARM, expected 5", (status >> 8) & 0xFF);
  h.model().arm_done();
  h.read(kStatus);

  // Starts while disarmed are ignored, then epoch 6 serves the descriptor
  h.idle_frames(64);
  h.acquire(2, length, 500, wave, false, [&h, disarmed](int i) {
    if (i == 0) h.log().info("first start %llu core cycles after STATUS showed the arming over",
                             (unsigned long long)(h.cycle() - disarmed));
  });
  h.wait_frames();
  h.quiesce(2000);
  h.check_registers();
  check_ignored();
  if (h.records().size() != records) h.log().error("test: a record arrived while disarmed");
  h.arm();
  h.acquire(2, length, 500, wave);
  h.wait_records(++records);
  expect_record(h, records - 1, 6, 0, cbf::kStatusOk);
  h.quiesce(2000);
  h.check_registers();
  check_ignored();
  h.expect_statuses(0, {0, 0, 0, 0, cbf::kStatusEpochEnd, 0, 0, 0, 0});
}

static const top::TestRegistration registration("top_disarm", top::test_main);
