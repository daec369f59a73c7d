// 8-angle compounding onto the half-pitch grid under random backpressure, with throughput figures

#include "../../top/harness.h"

namespace top { inline namespace top_half_compound { void test_main(Harness& h); } }

namespace {

// Twice the full-pitch figures, because a half-pitch band takes two passes of the array
constexpr double kMaxCyclesPerAngle = 44940.0;
constexpr double kMinBusy = 0.90;

std::string format(const char* f, double a, double b = 0, double c = 0, double d = 0) {
  char text[256];
  std::snprintf(text, sizeof(text), f, a, b, c, d);
  return text;
}

cbf::EnsembleParams half_pitch_params(uint64_t image_base, int rows) {
  cbf::EnsembleParams p = top::eight_angle_params(image_base, rows);
  p.pitch = 1;
  return p;
}

}  // namespace

void top::test_main(Harness& h) {
  const int length = 2560;
  const int rows = 2560;
  // Band cycles per angle: two half-bands of NUM_PAIRS cycles per band of NUM_DEPTHS rows
  const int ideal = rows / h.num_depths() * h.num_channels();
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(2);
  h.configure(s);
  h.arm();

  // The streaming part runs at 20 kHz PRF, which the reduced build cannot keep up with on
  // this grid, but its 24 acquisitions fit in the ring. The second part captures ensembles
  // ahead with the engine off and then lets it run, so its figures measure the beamformer.
  const int streamed = h.small() ? 3 : 0;
  const int ahead = h.small() ? 2 : 1;
  const int angles = 8 * ahead;

  // Image writes of each descriptor; only the last angle of a tile produces them
  std::vector<int> image_bursts(size_t(s.desc_size), 0);
  h.watch([&h, &image_bursts](const PortEvent& e) {
    if (e.rf || std::strcmp(e.kind, "aw") != 0) return;
    int owner = h.image_owner(e.addr);
    if (owner >= 0) image_bursts[size_t(owner)]++;
  });

  // Streaming at 20 kHz PRF
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  std::vector<uint16_t> streamed_index;
  for (int e = 0; e < streamed; e++) {
    streamed_index.push_back(h.queue(half_pitch_params(h.image_address(e), rows), false, uint32_t(e)));
  }
  h.acquire(8 * streamed, length, 3125, wave);

  // At the reduced size a half-pitch band is two beats, which random WREADY stalls rarely
  // hold long enough to fill the output stage. WREADY is therefore held low for a while once
  // the last angle of each streamed ensemble starts writing, so later bands of that angle
  // wait in the output stage.
  const uint64_t hold = 400;
  for (uint16_t index : streamed_index) {
    h.wait_until("image writes of the last angle", 8'000'000,
                 [&image_bursts, index] { return image_bursts[index] > 0; });
    AxiKnobs& knobs = h.img().knobs();
    int wready = knobs.wready_percent;
    knobs.wready_percent = 0;
    h.wait_cycles(hold);
    knobs.wready_percent = wready;
  }
  h.wait_records(size_t(streamed));
  h.quiesce();
  h.check_registers();
  top::Perf stream = top::read_perf(h);
  if (stream.angles != uint32_t(8 * streamed) || stream.busy != uint32_t(8 * streamed * ideal)) {
    h.log().error("streaming: PERF_ANGLES %u and PERF_BUSY %u, expected %d and %d", stream.angles, stream.busy,
                  8 * streamed, 8 * streamed * ideal);
  }

  // Beamformer-bound: ensembles captured ahead, then the engine is enabled
  h.set_enable(false);
  for (int e = streamed; e < streamed + ahead; e++) {
    h.queue(half_pitch_params(h.image_address(e), rows), false, uint32_t(e));
  }
  h.acquire(angles, length, length + 40, wave);
  h.wait_frames();
  h.quiesce(2000);
  top::Perf before = top::read_perf(h);
  ChannelCounts channels_before = h.channel_counts();
  uint64_t start = h.cycle();
  h.set_enable(true);
  h.wait_records(size_t(streamed + ahead));
  uint64_t elapsed = h.cycle() - start;
  top::Perf after = top::read_perf(h);

  // Figures
  const auto& rec = h.records();
  for (size_t i = 0; i < rec.size(); i++) {
    h.note(format("top_half_compound: ensemble %.0f: %.0f cycles, %.0f cycles per angle (ideal %.0f)", double(i),
                  double(rec[i].record.cycles), double(rec[i].record.cycles) / 8.0, double(ideal)));
  }
  double busy = double(after.busy - before.busy);
  if (streamed > 0) {
    h.note(format("top_half_compound: streaming at 20 kHz: PERF_BUSY %.0f of PERF_CYCLES %.0f (%.1f%%), %.0f angles",
                  double(stream.busy), double(stream.cycles), 100.0 * stream.busy / std::max(1u, stream.cycles),
                  double(stream.angles)));
  }
  h.note(format("top_half_compound: captured ahead: %.0f cycles for %.0f angles, %.0f per angle, busy %.1f%%",
                double(elapsed), double(angles), double(elapsed) / angles, 100.0 * busy / double(elapsed)));
  h.note(format("top_half_compound: captured ahead: starved %.0f, waiting for rows %.0f, waiting for output %.0f",
                double(after.starved - before.starved), double(after.stall_rows - before.stall_rows),
                double(after.stall_out - before.stall_out)));
  h.note(format("top_half_compound: captured ahead: waiting for a delay table %.0f, idle %.0f",
                double(after.stall_delay - before.stall_delay), double(after.idle - before.idle)));
  h.note(format("top_half_compound: RF port: %.0f read bursts, at most %.0f outstanding; image port: %.0f write "
                "bursts",
                double(h.rf().read_bursts()), double(h.rf().max_reads_outstanding()), double(h.img().write_bursts())));
  h.channel_use(channels_before, h.records().back().channels, "top_half_compound: captured ahead", false);
  if (after.angles - before.angles != uint32_t(angles)) {
    h.log().error("PERF_ANGLES moved by %u over %d angles", after.angles - before.angles, angles);
  }
  if (busy > double(elapsed)) h.log().error("PERF_BUSY moved by more than the elapsed cycles");

  // Throughput targets, at full size only: the reduced build's bands wait for their
  // delay tables, so there the figures are printed but not asserted
  if (!h.small()) {
    double per_angle = double(elapsed) / angles;
    if (per_angle > kMaxCyclesPerAngle) {
      h.log().error("%.0f cycles per angle captured ahead, above %.0f", per_angle, kMaxCyclesPerAngle);
    }
    if (busy < kMinBusy * double(elapsed)) {
      h.log().error("array busy %.1f%% captured ahead, below %.0f%%", 100.0 * busy / double(elapsed),
                    100.0 * kMinBusy);
    }
  }

  // Every half-pitch angle adds exactly 16 R busy cycles (8 R at the reduced size), and the
  // last record comes after the last band, so nothing else can be in the array
  if (after.busy - before.busy != uint32_t(angles * ideal)) {
    h.log().error("PERF_BUSY moved by %u, expected the %d band cycles of %d angles", after.busy - before.busy,
                  angles * ideal, angles);
  }

  // Busy and the five idle causes split the cycles. The reads are sequential, so both
  // are taken with CTRL.ENABLE clear and the counters stopped.
  h.set_enable(false);
  h.wait_cycles(4);
  top::Perf end = top::read_perf(h);
  uint32_t split = (end.busy - before.busy) + (end.starved - before.starved) + (end.stall_rows - before.stall_rows) +
                   (end.stall_delay - before.stall_delay) + (end.stall_out - before.stall_out) +
                   (end.idle - before.idle);
  if (split != end.cycles - before.cycles) {
    h.log().error("busy and idle causes moved by %u, PERF_CYCLES by %u", split, end.cycles - before.cycles);
  }
}

static const top::TestRegistration registration("top_half_compound", top::test_main);
