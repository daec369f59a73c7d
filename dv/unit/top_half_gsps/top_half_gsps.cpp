// 2,560-sample acquisitions every 44,940 cycles into 8-angle ensembles on 2,560-row
// half-pitch grids under random backpressure

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_half_gsps { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 2560;
constexpr int kRows = 2560;
constexpr int kEnsembles = 4;  // the first, then three in steady state

// 44,940 core cycles at 479.85 MHz are 5,853.5 frames at 62.5 MHz, so acquisitions come
// every 5,853 frames (44,937 cycles), slightly faster than the figure.
constexpr int kPeriodFull = 5853;

// The reduced build waits for its delay tables and needs about twice its full-pitch 24,400
// cycles per angle here, so there acquisitions come every 7,000 frames (53,760 cycles) and
// only what does not depend on speed is checked.
constexpr int kPeriodSmall = 7000;

constexpr double kMaxCyclesPerAngle = 44940.0;
constexpr double kMinBusy = 0.90;

cbf::EnsembleParams half_pitch_params(uint64_t image_base, int rows) {
  cbf::EnsembleParams p = top::eight_angle_params(image_base, rows);
  p.pitch = 1;
  return p;
}

}  // namespace

void top::test_main(Harness& h) {
  const bool full = !h.small();
  const int period = full ? kPeriodFull : kPeriodSmall;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);

  // The monitor counts an angle's busy cycles from a full-pitch row count, so it is given
  // the 5,120 rows that match a 2,560-row half-pitch angle. It also takes that count as the
  // acquisition length when it allows for the bands of a later ensemble, which can matter
  // only once the block has fallen behind the acquisitions.
  h.stream_backpressure();
  h.configure(s);
  top::StreamMonitor monitor(h, "top_half_gsps", 8, 2 * kRows);
  monitor.enable();
  h.arm();
  for (int e = 0; e < kEnsembles; e++) {
    h.queue(half_pitch_params(h.image_address(e), kRows), false, 0x7100u + uint32_t(e));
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
    h.notef("top_half_gsps: ensemble %d: %.0f cycles per angle after its last acquisition, %.0f in the record, "
            "%.0f since the record before",
            e, per_angle, r.record.cycles / 8.0, spacing);
    worst = std::max(worst, per_angle);
  }

  uint32_t cycles = last.cycles - first.cycles;
  uint32_t busy = last.busy - first.busy;
  double busy_fraction = double(busy) / std::max(1u, cycles);
  h.notef("top_half_gsps: steady state: PERF_BUSY %u of PERF_CYCLES %u (%.1f%%), %u angles, starved %u, "
          "waiting for rows %u, for output %u, for a delay table %u",
          busy, cycles, 100.0 * busy_fraction, last.angles - first.angles, last.starved - first.starved,
          last.stall_rows - first.stall_rows, last.stall_out - first.stall_out,
          last.stall_delay - first.stall_delay);
  if (last.angles - first.angles != uint32_t(8 * (kEnsembles - 1))) {
    h.log().error("PERF_ANGLES moved by %u in steady state, expected %d", last.angles - first.angles,
                  8 * (kEnsembles - 1));
  }
  if (busy > cycles) h.log().error("PERF_BUSY moved by %u, more than PERF_CYCLES (%u)", busy, cycles);
  h.channel_use(h.records().front().channels, h.records().back().channels, "top_half_gsps");

  // The speed figures are those of the full build
  h.notef("top_half_gsps: worst %.0f cycles per angle (at most %.0f), busy %.1f%% (at least %.0f%%), one "
          "acquisition every %d frames%s",
          worst, kMaxCyclesPerAngle, 100.0 * busy_fraction, 100.0 * kMinBusy, period,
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

static const top::TestRegistration registration("top_half_gsps", top::test_main);
