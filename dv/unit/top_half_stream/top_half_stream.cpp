// Capture at 20 kHz PRF through back-to-back 8-angle ensembles on 1,280-row half-pitch
// grids under random backpressure: no drop, images bit-exact, cycles per angle and busy
// fraction per ensemble, the ring's free slots after each record, and the counters exactly

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

#include <verilated.h>

namespace top { inline namespace top_half_stream { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 2560;
constexpr int kRows = 1280;    // the deepest half-pitch grid that keeps pace at 20 kHz
constexpr int kPeriod = 3125;  // frames per acquisition at 20 kHz
constexpr double kMaxCyclesPerAngle = 22470.0;
constexpr double kMinBusy = 0.90;
constexpr double kCoreHz = 479.85e6;  // the testbench's core clock

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char line[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(line, sizeof(line), format, args);
  va_end(args);
  return line;
}

cbf::EnsembleParams half_pitch_params(uint64_t image_base, int rows) {
  cbf::EnsembleParams p = top::eight_angle_params(image_base, rows);
  p.pitch = 1;
  return p;
}

}  // namespace

void top::test_main(Harness& h) {
  // The full size runs two ensembles to keep the run short, unless +ensembles=N asks for more
  const bool full = !h.small();
  int ensembles = full ? 2 : 3;
  const char* arg = Verilated::commandArgsPlusMatch("ensembles=");
  if (arg && std::strlen(arg) > 11) ensembles = std::max(2, std::min(7, std::atoi(arg + 11)));
  const uint64_t slot_bytes = 1ull << 20;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);

  // Random stalls on every channel of both ports, never below what capture needs
  for (AxiPort* port : {&h.rf(), &h.img()}) {
    AxiKnobs& k = port->knobs();
    k.awready_percent = int(h.rng().range(80, 95));
    k.wready_percent = int(h.rng().range(80, 95));
    k.arready_percent = int(h.rng().range(80, 95));
    k.rvalid_percent = int(h.rng().range(80, 95));
    k.bvalid_percent = int(h.rng().range(80, 95));
    k.extra_max = 16;
  }

  // Port times: the last capture response of each slot and each record's data beat
  std::map<int, uint64_t> slot_written;
  std::vector<uint64_t> record_beat;
  h.watch([&](const PortEvent& e) {
    if (e.rf && std::strcmp(e.kind, "b") == 0 && e.burst->addr >= h.setup().acq_base) {
      slot_written[int((e.burst->addr - h.setup().acq_base) / slot_bytes)] = e.cycle;
    }
    if (!e.rf && std::strcmp(e.kind, "w") == 0 && h.in_completion_ring(e.addr)) record_beat.push_back(e.cycle);
  });

  // The monitor takes the acquisition length. A 1,280-row half-pitch angle has the busy
  // cycles of a 2,560-row full-pitch one, which is what it expects per angle.
  h.configure(s);
  top::StreamMonitor monitor(h, "top_half_stream", 8, kLength);
  monitor.enable();
  h.arm();
  h.wait_ring_still();
  top::Harness::AcqFree free = h.read_acq_free();
  if (free.free != 64 || free.min != 64) {
    h.log().error("ACQ_FREE before the first start: FREE %u, FREE_MIN %u, expected 64 and 64", free.free, free.min);
  }
  uint32_t lowest_min = free.min;
  int free_reads = 0;
  int ranged_reads = 0;
  for (int e = 0; e < ensembles; e++) {
    h.queue(half_pitch_params(h.image_address(e), kRows), false, 0x5100u + uint32_t(e));
  }
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  h.acquire(8 * ensembles, kLength, kPeriod, wave, false, monitor.on_start(8 * ensembles));

  // Counters are read as each record arrives. At the full size the next ensemble is
  // still waiting for its last acquisition then, so the differences split by ensemble.
  const uint32_t epoch = h.model().epoch();
  top::Perf last = top::read_perf(h);
  double worst_angle = 0, worst_busy = 1, busy_sum = 0, window_sum = 0;
  for (int e = 0; e < ensembles; e++) {
    h.wait_records(size_t(e + 1));
    uint64_t cycles_done = 0;
    top::Perf now = top::read_perf(h, &cycles_done);
    monitor.at_record(size_t(e), now, cycles_done);
    const RecordSeen& r = h.records()[size_t(e)];
    uint64_t ready = 0;
    for (uint32_t a = 0; a < 8; a++) {
      int slot = h.model().slot_of(epoch, uint32_t(8 * e) + a);
      auto it = slot_written.find(slot);
      if (slot < 0 || it == slot_written.end()) {
        h.log().error("test: no capture response seen for angle %u of ensemble %d", a, e);
        continue;
      }
      ready = std::max(ready, it->second);
    }
    if (record_beat.size() <= size_t(e) || record_beat[size_t(e)] <= ready) {
      h.log().error("test: record %d has no data beat after its acquisitions were written", e);
      last = now;
      continue;
    }

    // From the ports: the last capture response of the ensemble to its record's data beat
    double window = double(record_beat[size_t(e)] - ready);
    double per_angle = window / 8.0;
    uint32_t busy = now.busy - last.busy;
    uint32_t active = (now.cycles - last.cycles) - (now.starved - last.starved);
    double fraction = busy / window;
    h.note(text("top_half_stream: ensemble %d: %.0f cycles per angle from the ports (record %.0f), busy %.1f%% of "
                "its %.0f cycles (%.1f%% of the cycles not starved), %.2f GSPS",
                e, per_angle, r.record.cycles / 8.0, 100.0 * fraction, window,
                100.0 * busy / std::max(1u, active), 128.0 * kLength * kCoreHz / per_angle / 1e9));
    h.log().info("ensemble %d: PERF cycles %u busy %u starved %u angles %u waiting for rows %u for a delay table %u "
                 "for output %u idle %u",
                 e, now.cycles - last.cycles, busy, now.starved - last.starved, now.angles - last.angles,
                 now.stall_rows - last.stall_rows, now.stall_delay - last.stall_delay,
                 now.stall_out - last.stall_out, now.idle - last.idle);
    if (now.angles - last.angles != 8) h.log().error("PERF_ANGLES moved by %u over ensemble %d", now.angles - last.angles, e);
    if (busy > active) h.log().error("PERF_BUSY moved by %u, more than the %u cycles not starved", busy, active);
    worst_angle = std::max(worst_angle, per_angle);
    worst_busy = std::min(worst_busy, fraction);
    busy_sum += busy;
    window_sum += window;
    last = now;

    // Once the ring is still, this ensemble's slots are free again and the starts since
    // hold theirs. FREE_MIN covers the ensemble since the read before and must never reach
    // 0 at this rate.
    h.wait_ring_still();
    free = h.read_acq_free();
    free_reads++;
    uint32_t starts = 0;
    while (h.model().fate(epoch, starts) != '-') starts++;
    uint32_t held = starts - 8u * uint32_t(e + 1);
    // With a later ensemble already due, its slots may be freed before the model knows,
    // and the harness checks FREE against the model's range instead
    if (h.model().free_slack() != 0) {
      ranged_reads++;
    } else if (free.free != 64 - held) {
      h.log().error("ACQ_FREE after record %d: FREE %u with %u acquisitions not yet beamformed, expected %u", e,
                    free.free, held, 64 - held);
    }
    if (free.min == 0) h.log().error("ACQ_FREE after record %d: FREE_MIN 0 at 20 kHz", e);
    lowest_min = std::min(lowest_min, free.min);
    h.log().info("ACQ_FREE after record %d: FREE %u, FREE_MIN %u, %u acquisitions held", e, free.free, free.min,
                 held);
  }
  h.note(text("top_half_stream: lowest FREE_MIN %u over %d ensembles (%d reads of ACQ_FREE, one after each record, "
              "%d of them checked against a range)",
              lowest_min, ensembles, free_reads, ranged_reads));

  // Channel use from the first record to the last, with capture and beamforming overlapped
  h.channel_use(h.records().front().channels, h.records().back().channels, "top_half_stream");

  // No acquisition dropped, and every ensemble whole
  h.quiesce();
  h.check_registers();
  using namespace cbf::reg;
  uint32_t captured = h.read(kCntCaptured);
  uint32_t dropped = h.read(kCntDropRing) + h.read(kCntDropFifo) + h.read(kCntWriteErr);
  h.note(text("top_half_stream: %u acquisitions captured, %u dropped or failed, %zu records", captured, dropped,
              h.records().size()));
  if (captured != uint32_t(8 * ensembles) || dropped != 0) {
    h.log().error("%u acquisitions captured and %u dropped, expected %d and 0", captured, dropped, 8 * ensembles);
  }
  h.expect_statuses(0, std::vector<int>(size_t(ensembles), cbf::kStatusOk));
  for (const RecordSeen& r : h.records()) {
    if (r.record.dropped_mask != 0 || !r.image_checked) {
      h.log().error("ensemble %u: dropped mask 0x%x, image %s", r.record.ensemble, r.record.dropped_mask,
                    r.image_checked ? "checked" : "not checked");
    }
  }

  // The figures are those of the full build; the reduced build is slower by design
  h.note(text("top_half_stream: worst %.0f cycles per angle (at most %.0f), busy at least %.1f%%, %.1f%% over all "
              "ensembles (at least %.0f%%)%s",
              worst_angle, kMaxCyclesPerAngle, 100.0 * worst_busy, 100.0 * busy_sum / std::max(1.0, window_sum),
              100.0 * kMinBusy, full ? "" : "; not asserted at the reduced size"));
  if (full) {
    if (worst_angle > kMaxCyclesPerAngle) {
      h.log().error("%.0f cycles per angle over an ensemble, above %.0f", worst_angle, kMaxCyclesPerAngle);
    }
    if (worst_busy < kMinBusy) h.log().error("array busy %.1f%% of an ensemble, below 90%%", 100.0 * worst_busy);
  }

  // Busy and the five idle causes split the cycles. The reads are sequential, so the
  // first is taken before CTRL.ENABLE is set and the last after it is cleared again.
  top::Perf end = monitor.finish(ensembles);
  const top::Perf& start = monitor.start();
  uint32_t split = (end.busy - start.busy) + (end.starved - start.starved) + (end.stall_rows - start.stall_rows) +
                   (end.stall_delay - start.stall_delay) + (end.stall_out - start.stall_out) + (end.idle - start.idle);
  h.log().info("whole run: PERF cycles %u busy %u starved %u waiting for rows %u for a delay table %u for output %u "
               "idle %u",
               end.cycles - start.cycles, end.busy - start.busy, end.starved - start.starved,
               end.stall_rows - start.stall_rows, end.stall_delay - start.stall_delay, end.stall_out - start.stall_out,
               end.idle - start.idle);
  if (split != end.cycles - start.cycles) {
    h.log().error("busy and idle causes moved by %u, PERF_CYCLES by %u", split, end.cycles - start.cycles);
  }
}

static const top::TestRegistration registration("top_half_stream", top::test_main);
