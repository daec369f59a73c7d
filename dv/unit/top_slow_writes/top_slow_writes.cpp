// Capture write responses past 1 us, so that one acquisition alone holds the RF port's 16 unanswered bursts

#include <algorithm>
#include <cstring>
#include <deque>
#include <memory>

#include "../../top/harness.h"

namespace top { inline namespace top_slow_writes { void test_main(Harness& h); } }

namespace {

// The capture writer leaves at most 16 bursts unanswered (Colonia-BF architecture,
// Capture writer). A four-row burst leaves every 30.72 core cycles at the full frame
// rate at either size, so about 16 to 17 would be outstanding at these response times.
constexpr int kMaxUnanswered = 16;
constexpr uint64_t kResponseMin = 495;
constexpr uint64_t kResponseMax = 510;

struct WriteWatch {
  std::deque<int> slots;      // of the bursts awaiting B, in issue order
  std::deque<uint64_t> ends;  // cycle of each one's last beat
  int bursts = 0;
  int most = 0;
  int full_in_one_slot = 0;   // times the port reached the limit within one acquisition
  uint64_t shortest = UINT64_MAX;
  uint64_t longest = 0;
};

}  // namespace

void top::test_main(Harness& h) {
  const int rows = h.small() ? 160 : 100;
  Setup s = h.standard_setup();
  s.acq_length = 4096;
  s.desc_size = 4;
  s.cpl_size = 4;

  // AW and W always ready. The handshake comes one cycle after the response is due, so the
  // latency is set one below the shortest wait. The spread also delays RF reads by up to
  // 15 cycles, which nothing here depends on.
  AxiKnobs& knobs = h.rf().knobs();
  knobs = AxiKnobs{};
  knobs.write_latency = int(kResponseMin) - 1;
  knobs.extra_max = int(kResponseMax - kResponseMin);
  h.configure(s);

  // Held by the observer too, which stays installed if a wait stops the body
  auto shared = std::make_shared<WriteWatch>();
  h.watch([&h, shared](const PortEvent& e) {
    WriteWatch& watch = *shared;
    if (!e.rf) return;
    if (std::strcmp(e.kind, "aw") == 0) {
      watch.bursts++;
      watch.slots.push_back(int((e.addr - h.setup().acq_base) >> 20));
      int open = int(watch.slots.size());
      watch.most = std::max(watch.most, open);
      if (open > kMaxUnanswered) {
        h.log().error("rf: %d capture bursts unanswered, at most %d allowed", open, kMaxUnanswered);
      }
      if (open == kMaxUnanswered && watch.slots.front() == watch.slots.back()) {
        if (watch.full_in_one_slot++ == 0) {
          h.log().info("rf: %d capture bursts of slot %d unanswered", open, watch.slots.front());
        }
      }
    } else if (std::strcmp(e.kind, "w") == 0) {
      if (e.burst->done == e.burst->beats - 1) watch.ends.push_back(e.cycle);
    } else if (std::strcmp(e.kind, "b") == 0) {
      if (watch.slots.empty() || watch.ends.empty()) {
        h.log().error("test: capture write response at 0x%llx with no burst awaiting it",
                      static_cast<unsigned long long>(e.addr));
        return;
      }
      uint64_t wait = e.cycle - watch.ends.front();
      watch.shortest = std::min(watch.shortest, wait);
      watch.longest = std::max(watch.longest, wait);
      watch.slots.pop_front();
      watch.ends.pop_front();
    }
  });

  h.arm();
  cbf::EnsembleParams p = angle_params(h.image_address(0), {-8.0, 12.0}, 8);
  p.t0 = -2 * 256;
  h.queue(p, false, 0x5100u);

  // Two acquisitions back to back with every frame valid
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  h.acquire(2, rows, rows, wave);
  h.wait_records(1);
  h.quiesce();

  expect_record(h, 0, 1, 0);
  using namespace cbf::reg;
  uint32_t captured = h.read(kCntCaptured);
  uint32_t ring = h.read(kCntDropRing);
  uint32_t fifo = h.read(kCntDropFifo);
  uint32_t failed = h.read(kCntWriteErr);
  uint32_t irq = h.read(kIrqStatus);
  if (captured != 2 || ring != 0 || fifo != 0 || failed != 0 || (irq & kIrqDrop)) {
    h.log().error("captured %u, ring drops %u, FIFO drops %u, write errors %u, IRQ_STATUS 0x%x; expected 2 "
                  "captured and no drop",
                  captured, ring, fifo, failed, irq);
  }

  // The stimulus must reach the limit it was written for
  const WriteWatch& watch = *shared;
  const int expected_bursts = 2 * rows / 4;
  h.notef("top_slow_writes: %d capture bursts, at most %d unanswered, %d times %d within one acquisition, "
          "responses %llu to %llu cycles after the last beat",
          watch.bursts, watch.most, watch.full_in_one_slot, kMaxUnanswered,
          static_cast<unsigned long long>(watch.shortest), static_cast<unsigned long long>(watch.longest));
  if (watch.bursts != expected_bursts) {
    h.log().error("test: %d capture bursts, expected %d", watch.bursts, expected_bursts);
  }
  if (watch.full_in_one_slot == 0) {
    h.log().error("test: one acquisition never had %d capture bursts unanswered (at most %d)", kMaxUnanswered,
                  watch.most);
  }
  if (watch.shortest < kResponseMin || watch.longest > kResponseMax) {
    h.log().error("test: capture responses %llu to %llu cycles after the last beat, meant %llu to %llu",
                  static_cast<unsigned long long>(watch.shortest), static_cast<unsigned long long>(watch.longest),
                  static_cast<unsigned long long>(kResponseMin), static_cast<unsigned long long>(kResponseMax));
  }
}

static const top::TestRegistration registration("top_slow_writes", top::test_main);
