// Ten 8-angle ensembles streamed at 20 kHz PRF, more acquisitions than the ring holds,
// with no drop, the acquisitions waiting at every record and every image bit-exact

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_stream_long { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 2560;
constexpr int kEnsembles = 10;
constexpr int kAngles = 8;
constexpr int kPeriodFull = 3125;  // frames per acquisition at 20 kHz

// The reduced build takes about 24,400 cycles per angle, more than the 24,000 of an
// acquisition at 20 kHz, so there acquisitions come every 3,500 frames (26,880 cycles)
constexpr int kPeriodSmall = 3500;

}  // namespace

void top::test_main(Harness& h) {
  const int period = h.small() ? kPeriodSmall : kPeriodFull;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);

  h.stream_backpressure();
  h.configure(s);
  top::StreamMonitor monitor(h, "top_stream_long", kAngles, kLength);
  monitor.enable();
  h.arm();
  for (int e = 0; e < kEnsembles; e++) {
    h.queue(eight_angle_params(h.image_address(e), kLength), false, 0x6000u + uint32_t(e));
  }
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  h.acquire(kAngles * kEnsembles, kLength, period, wave, false, monitor.on_start(kAngles * kEnsembles));

  // After every record: the backlog and the counters, and FREE_MIN once the ring is still
  uint32_t lowest_min = 64;
  for (int e = 0; e < kEnsembles; e++) {
    h.wait_records(size_t(e + 1));
    uint64_t cycles_done = 0;
    top::Perf now = top::read_perf(h, &cycles_done);
    monitor.at_record(size_t(e), now, cycles_done);
    h.wait_ring_still();
    Harness::AcqFree free = h.read_acq_free();
    if (free.min == 0) h.log().error("ACQ_FREE after record %d: FREE_MIN 0, so a start may have found no slot", e);
    lowest_min = std::min(lowest_min, free.min);
  }

  // No acquisition dropped, and every ensemble whole and compared
  h.quiesce();
  h.check_registers();
  using namespace cbf::reg;
  uint32_t captured = h.read(kCntCaptured);
  uint32_t dropped = h.read(kCntDropRing) + h.read(kCntDropFifo) + h.read(kCntWriteErr);
  if (captured != uint32_t(kAngles * kEnsembles) || dropped != 0) {
    h.log().error("%u acquisitions captured and %u dropped, expected %d and 0", captured, dropped,
                  kAngles * kEnsembles);
  }
  h.expect_statuses(0, std::vector<int>(kEnsembles, cbf::kStatusOk));
  for (const RecordSeen& r : h.records()) {
    if (r.record.dropped_mask != 0 || !r.image_checked) {
      h.log().error("ensemble %u: dropped mask 0x%x, image %s", r.record.ensemble, r.record.dropped_mask,
                    r.image_checked ? "checked" : "not checked");
    }
  }
  monitor.finish(kEnsembles);
  h.notef("top_stream_long: %u acquisitions captured, %u dropped, %zu records, lowest FREE_MIN %u, at most %d "
          "acquisitions waiting at a record, one every %d frames",
          captured, dropped, h.records().size(), lowest_min, monitor.worst_backlog(), period);
}

static const top::TestRegistration registration("top_stream_long", top::test_main);
