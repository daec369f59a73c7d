// 7.0 GSPS streamed through 8-angle ensembles under random backpressure

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_gsps { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 2560;
constexpr int kEnsembles = 4;  // the first, then three in steady state

// 128 channels of 2,560 samples at 7.0 GSPS take 46.8 us, which is 22,470 core cycles at
// 480 MHz and 2,926 frames.
constexpr int kPeriodFull = 2926;

// The reduced build needs about 24,400 cycles per angle, so there acquisitions come every
// 3,500 frames (26,880 cycles) and only what does not depend on speed is checked.
constexpr int kPeriodSmall = 3500;

constexpr double kMaxCyclesPerAngle = 22470.0;
constexpr double kMinBusy = 0.90;

}  // namespace

void top::test_main(Harness& h) {
  const bool full = !h.small();
  const int period = full ? kPeriodFull : kPeriodSmall;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);

  h.stream_backpressure();
  h.configure(s);
  top::StreamMonitor monitor(h, "top_gsps", 8, kLength);
  monitor.enable();
  h.arm();
  for (int e = 0; e < kEnsembles; e++) {
    h.queue(eight_angle_params(h.image_address(e), kLength), false, 0x7000u + uint32_t(e));
  }
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  h.acquire(8 * kEnsembles, kLength, period, wave, false, monitor.on_start(8 * kEnsembles));

  // Steady state runs from the first record to the last, and the backlog and the
  // counters are checked at every record
  top::Perf first{};
  top::Perf last{};
  for (int e = 0; e < kEnsembles; e++) {
    h.wait_records(size_t(e + 1));
    uint64_t cycles_done = 0;
    top::Perf now = top::read_perf(h, &cycles_done);
    monitor.at_record(size_t(e), now, cycles_done);
    if (e == 0) first = now;
    last = now;
  }

  // Per ensemble: from its last capture response to its record's data beat, and from the
  // record before
  double worst = 0;
  for (int e = 0; e < kEnsembles; e++) {
    const RecordSeen& r = h.records()[size_t(e)];
    uint64_t ready = h.acquisitions_written(r.record);
    if (ready == 0 || r.data_cycle <= ready) {
      h.log().error("test: record %d has no data beat after its acquisitions were written", e);
      continue;
    }
    double per_angle = double(r.data_cycle - ready) / 8.0;
    double spacing = e > 0 ? double(r.data_cycle - h.records()[size_t(e - 1)].data_cycle) / 8.0 : 0.0;
    h.notef("top_gsps: ensemble %d: %.0f cycles per angle after its last acquisition, %.0f in the record, "
            "%.0f since the record before",
            e, per_angle, r.record.cycles / 8.0, spacing);
    worst = std::max(worst, per_angle);
  }

  uint32_t cycles = last.cycles - first.cycles;
  uint32_t busy = last.busy - first.busy;
  double busy_fraction = double(busy) / std::max(1u, cycles);
  h.notef("top_gsps: steady state: PERF_BUSY %u of PERF_CYCLES %u (%.1f%%), %u angles, starved %u, "
          "waiting for rows %u, for output %u",
          busy, cycles, 100.0 * busy_fraction, last.angles - first.angles, last.starved - first.starved,
          last.stall_rows - first.stall_rows, last.stall_out - first.stall_out);
  if (last.angles - first.angles != uint32_t(8 * (kEnsembles - 1))) {
    h.log().error("PERF_ANGLES moved by %u in steady state, expected %d", last.angles - first.angles,
                  8 * (kEnsembles - 1));
  }
  if (busy > cycles) h.log().error("PERF_BUSY moved by %u, more than PERF_CYCLES (%u)", busy, cycles);
  h.channel_use(h.records().front().channels, h.records().back().channels, "top_gsps");

  // The speed figures are those of the full build
  h.notef("top_gsps: worst %.0f cycles per angle (at most %.0f), busy %.1f%% (at least %.0f%%)%s", worst,
          kMaxCyclesPerAngle, 100.0 * busy_fraction, 100.0 * kMinBusy,
          full ? "" : "; not asserted at the reduced size");
  if (full) {
    if (worst > kMaxCyclesPerAngle) {
      h.log().error("%.0f cycles per angle over an ensemble, above %.0f", worst, kMaxCyclesPerAngle);
    }
    if (busy_fraction < kMinBusy) {
      h.log().error("array busy %.1f%% of the steady state, below %.0f%%", 100.0 * busy_fraction, 100.0 * kMinBusy);
    }
  }

  // No acquisition dropped, every ensemble whole
  h.quiesce();
  using namespace cbf::reg;
  uint32_t captured = h.read(kCntCaptured);
  uint32_t dropped = h.read(kCntDropRing) + h.read(kCntDropFifo) + h.read(kCntWriteErr);
  if (captured != uint32_t(8 * kEnsembles) || dropped != 0) {
    h.log().error("%u acquisitions captured and %u dropped, expected %d and 0", captured, dropped, 8 * kEnsembles);
  }
  h.expect_statuses(0, std::vector<int>(kEnsembles, cbf::kStatusOk));
  for (const RecordSeen& r : h.records()) {
    if (r.record.dropped_mask != 0 || !r.image_checked) {
      h.log().error("ensemble %u: dropped mask 0x%x, image %s", r.record.ensemble, r.record.dropped_mask,
                    r.image_checked ? "checked" : "not checked");
    }
  }
  monitor.finish(kEnsembles);
}

static const top::TestRegistration registration("top_gsps", top::test_main);
