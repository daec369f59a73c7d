// Each reset alone in mid-traffic, an access and a frame start in the first cycle after
// each, then re-arming and a bit-exact ensemble. A core reset frees every slot of the
// ring and a frame-domain reset frees none.

#include "../../top/harness.h"

namespace top { inline namespace top_reset { void test_main(Harness& h); } }

namespace {

cbf::EnsembleParams params(top::Harness& h, int angles, int rows) {
  return top::fan_params(h.next_image(), angles, rows, 15.0, -10.0);
}

void expect_free(top::Harness& h, uint32_t free, uint32_t min, const char* when) {
  top::Harness::AcqFree f = h.read_acq_free();
  if (f.free != free || f.min != min) {
    h.log().error("ACQ_FREE %s: FREE %u, FREE_MIN %u, expected %u and %u", when, f.free, f.min, free, min);
  }
}

// Right after a core reset, whatever the ring held
void expect_reset_free(top::Harness& h, const char* when) {
  uint32_t value = h.read(cbf::reg::kAcqFree);
  if (value != cbf::reg::kAcqFreeReset) {
    h.log().error("ACQ_FREE 0x%08x %s, expected 0x%08x", value, when, cbf::reg::kAcqFreeReset);
  }
}

}  // namespace

void top::test_main(Harness& h) {
  const int length = 600;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(2);
  h.configure(s);
  h.arm();
  Waveform wave;
  size_t records = 0;

  // Frame reset alone, in the middle of angle 2 of ensemble 1; an APB access goes out in
  // the first core cycle after it and a frame with a start in the first frame cycle
  h.queue(params(h, 4, 256), false, 1);
  h.queue(params(h, 4, 256), false, 2);  // ends with EPOCH_END
  h.acquire(7, length, 700, wave);
  h.wait_until("acquisition 6 under way", 4'000'000, [&h] { return h.model().fate(h.model().epoch(), 6) != '-'; });
  h.wait_cycles(200 * 8);
  h.frame_reset(6);
  h.wait_frames();
  if (h.model().armed()) h.log().error("test: model still armed after the frame reset");
  records += 2;
  h.wait_records(records);
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusEpochEnd});
  h.quiesce(2000);
  h.check_registers();
  h.arm();
  h.queue(params(h, 4, 256), false, 3);
  h.acquire(4, length, 700, wave);
  records += 1;
  h.wait_records(records);
  h.quiesce();
  h.check_registers();

  // Core reset in mid-traffic: ensemble 4 reads RF and writes its image while the
  // acquisitions of ensemble 5 are captured
  h.queue(params(h, 4, 512), false, 4);
  h.queue(params(h, 4, 512), false, 5);
  h.queue(params(h, 4, 512), false, 6);
  h.acquire(12, length, 700, wave);
  h.wait_until("RF reads and capture in flight", 4'000'000, [&h, records] {
    return h.rf().reads_outstanding() >= 2 && h.records().size() == records + 1 && !h.frames().idle();
  });
  h.log().info("core reset with %zu RF reads outstanding", h.rf().reads_outstanding());
  // Valid frames keep arriving through the reset; how many the frame side reports as
  // ignored around it depends on the crossing
  h.uncheck_register(cbf::reg::kCntIgnoredFrames);
  h.core_reset(8);
  expect_reset_free(h, "after a core reset with slots in use");
  records = h.records().size();
  h.configure(s);
  h.wait_frames();
  h.quiesce(2000);
  h.check_registers();
  h.arm();
  h.queue(params(h, 4, 512), false, 7);
  h.acquire(4, length, 700, wave);
  records += 1;
  h.wait_records(records);
  h.quiesce(2000);

  // Core reset alone with the frame side idle. A frame with a start arrives in the first
  // frame cycle after the reset ends and is not captured; the block then arms at once.
  uint64_t writes = h.rf().write_bursts();
  h.core_reset(6, true);
  expect_reset_free(h, "after a core reset with the frame side idle");
  records = h.records().size();
  h.idle_frames(8);
  h.wait_frames();
  if (h.start_frame_cycle() == 0) h.log().error("test: no start frame after the core reset");
  h.log().info("start frame driven at core cycle %llu", (unsigned long long)h.start_frame_cycle());
  h.configure(s);
  h.quiesce(2000);
  if (h.rf().write_bursts() != writes) h.log().error("capture wrote after a start seen while disarmed");
  h.check_registers();
  h.arm();
  h.queue(params(h, 4, 512), false, 8);
  h.acquire(4, length, 700, wave);
  records += 1;
  h.wait_records(records);

  // Frame reset alone with the engine off, in the middle of the third acquisition of a
  // queued 4-angle ensemble. The aborted acquisition keeps its slot like the two before
  // it, and the ensemble frees all three when it ends with EPOCH_END.
  h.quiesce(2000);
  h.set_enable(false);
  h.wait_ring_still();
  top::Harness::AcqFree empty = h.read_acq_free();
  if (empty.free != 64) h.log().error("ACQ_FREE: FREE %u with every ensemble ended, expected 64", empty.free);
  expect_free(h, 64, 64, "read twice with the ring empty");
  const uint32_t epoch = h.model().epoch();
  uint32_t third = 2;
  while (h.model().fate(epoch, third - 2) != '-') third++;
  h.queue(params(h, 4, 256), false, 9);
  h.acquire(3, length, 700, wave);
  h.wait_until("third acquisition under way", 4'000'000,
               [&h, epoch, third] { return h.model().fate(epoch, third) != '-'; });
  h.wait_cycles(200 * 8);
  h.wait_ring_still();
  expect_free(h, 61, 61, "with three acquisitions held, before the frame reset");
  h.frame_reset(6);
  h.wait_frames();
  h.quiesce(2000);
  h.wait_ring_still();
  expect_free(h, 61, 61, "after the frame reset");
  h.set_enable(true);
  records += 1;
  h.wait_records(records);
  h.expect_statuses(records - 1, {cbf::kStatusEpochEnd});
  h.quiesce(2000);
  h.wait_ring_still();
  expect_free(h, 64, 61, "once the ensemble ended");
}

static const top::TestRegistration registration("top_reset", top::test_main);
