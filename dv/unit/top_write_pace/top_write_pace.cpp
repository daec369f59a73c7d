// Capture at the full frame rate with write responses just inside and well past the latency it keeps pace with

#include <algorithm>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <string>
#include <vector>

#include "../../top/harness.h"

namespace top { inline namespace top_write_pace { void test_main(Harness& h); } }

namespace {

constexpr int kMaxUnanswered = 16;
constexpr int kRows = 4096;
constexpr int kBurstRows = 4;
constexpr double kCyclesPerFrame = 480.0 / 62.5;

// Write response latency after a burst's last W beat. Capture must keep pace at the
// first range and fall behind at the second.
constexpr uint64_t kPaceMin = 445;
constexpr uint64_t kPaceSpread = 15;
constexpr uint64_t kSlowMin = 540;
constexpr uint64_t kSlowMax = 560;

// Acquisitions in frame order: two back to back at kPace, one at kSlow, one at the
// memory model's own latency
constexpr int kAcquisitions = 4;
constexpr int kSlowAcquisition = 2;

// Frames between the acquisitions after the first two. Every write of the acquisition
// before has been answered well within it, so a latency change reaches only the bursts
// of the next, and the first record and its counter reads come before the slow one starts.
constexpr int kGapFrames = 512;

struct Acquisition {
  uint64_t first_frame = 0;  // frame count at its start frame
  int bursts = 0;
  int last_row = -1;      // last row written
  int most_unanswered = 0;
  int at_limit = 0;       // bursts issued with kMaxUnanswered unanswered
  int most_behind = 0;    // rows sent on the frame input and not yet written
  uint64_t shortest = UINT64_MAX;
  uint64_t longest = 0;
};

struct WriteWatch {
  std::vector<Acquisition> acquisitions;
  std::deque<int> open;       // acquisition of each burst awaiting B, in issue order
  std::deque<uint64_t> ends;  // cycle of each one's last beat
  int started = 0;
  int unknown = 0;
};

// +pace_min=N moves the first range to N to N + 15 cycles, so that the bound can be
// searched at full size without rebuilding the testbench
uint64_t pace_min() {
  std::ifstream in("/proc/self/cmdline");
  std::string arg;
  while (std::getline(in, arg, '\0')) {
    if (arg.rfind("+pace_min=", 0) == 0) return std::stoull(arg.substr(10));
  }
  return kPaceMin;
}

void set_latency(top::AxiKnobs& knobs, uint64_t low, uint64_t high) {
  knobs = top::AxiKnobs{};
  knobs.write_latency = int(low) - 1;
  knobs.extra_max = int(high - low);
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int row_bytes = h.small() ? 64 : 256;
  const uint64_t pace_low = pace_min();
  const uint64_t pace_high = pace_low + kPaceSpread;
  if (pace_low != kPaceMin) {
    h.notef("top_write_pace: responses of the back-to-back pair moved to %llu to %llu cycles by +pace_min",
            static_cast<unsigned long long>(pace_low), static_cast<unsigned long long>(pace_high));
  }
  Setup s = h.standard_setup();
  s.acq_length = kRows;
  s.desc_size = 4;
  s.cpl_size = 4;

  // AW and W always ready. B is handshaken one cycle after it is due, so each latency
  // is set one below the shortest wait. The spread also delays RF reads, which nothing
  // here depends on.
  AxiKnobs& knobs = h.rf().knobs();
  set_latency(knobs, pace_low, pace_high);
  h.configure(s);
  h.arm();
  const uint32_t epoch = h.model().epoch();

  // Held by the observer too, which stays installed if a wait stops the body
  auto shared = std::make_shared<WriteWatch>();
  shared->acquisitions.resize(kAcquisitions);
  auto acquisition_of = [&h, epoch, shared](uint64_t addr) {
    int slot = int((addr - h.setup().acq_base) >> 20);
    for (int seq = kAcquisitions; seq-- > 0;) {
      if (h.model().slot_of(epoch, uint32_t(seq)) == slot) return seq;
    }
    shared->unknown++;
    return -1;
  };
  h.watch([&h, shared, acquisition_of, row_bytes](const PortEvent& e) {
    WriteWatch& watch = *shared;
    if (!e.rf) return;
    if (std::strcmp(e.kind, "aw") == 0) {
      int seq = acquisition_of(e.addr);
      watch.open.push_back(seq);
      int open = int(watch.open.size());
      if (open > kMaxUnanswered) {
        h.log().error("rf: %d capture bursts unanswered, at most %d allowed", open, kMaxUnanswered);
      }
      if (seq < 0) return;
      Acquisition& a = watch.acquisitions[size_t(seq)];
      a.bursts++;
      a.most_unanswered = std::max(a.most_unanswered, open);
      if (open == kMaxUnanswered) a.at_limit++;
    } else if (std::strcmp(e.kind, "w") == 0) {
      if (e.burst->done != e.burst->beats - 1) return;
      watch.ends.push_back(e.cycle);
      int seq = acquisition_of(e.burst->addr);
      if (seq < 0) return;
      Acquisition& a = watch.acquisitions[size_t(seq)];
      int row = int(((e.addr - h.setup().acq_base) & 0xFFFFF) / uint64_t(row_bytes));
      a.last_row = std::max(a.last_row, row);
      int sent = int(std::min<uint64_t>(h.frames().frames() - a.first_frame + 1, kRows));
      a.most_behind = std::max(a.most_behind, sent - (row + 1));
    } else if (std::strcmp(e.kind, "b") == 0) {
      if (watch.open.empty() || watch.ends.empty()) {
        h.log().error("test: capture write response at 0x%llx with no burst awaiting it",
                      static_cast<unsigned long long>(e.addr));
        return;
      }
      int seq = watch.open.front();
      uint64_t wait = e.cycle - watch.ends.front();
      watch.open.pop_front();
      watch.ends.pop_front();
      if (seq < 0) return;
      Acquisition& a = watch.acquisitions[size_t(seq)];
      a.shortest = std::min(a.shortest, wait);
      a.longest = std::max(a.longest, wait);
    }
  });

  // Starts, and each acquisition's write latency from its first frame on
  auto on_begin = [&h, shared, &knobs](int) {
    int seq = shared->started++;
    Acquisition& a = shared->acquisitions[size_t(seq)];
    a.first_frame = h.frames().frames();
    if (seq == kSlowAcquisition) set_latency(knobs, kSlowMin, kSlowMax);
    if (seq == kSlowAcquisition + 1) knobs = AxiKnobs{};
  };

  // Two ensembles of two angles. The slow acquisition leads the second, whose other angle
  // comes after the drop. The block ends an acquisition at its drop and the model only at
  // its last frame, so a record of the slow acquisition alone would come before the model
  // could retire it.
  cbf::EnsembleParams p = angle_params(h.image_address(0), {-8.0, 12.0}, 8);
  p.t0 = -2 * 256;
  h.queue(p, false, 0x5200u);
  h.model().inject_fifo_drop(epoch, kSlowAcquisition);
  p = angle_params(h.image_address(1), {-4.0, 4.0}, 8);
  p.t0 = -2 * 256;
  h.queue(p, false, 0x5201u);

  // Every frame of an acquisition valid
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  h.acquire(2, kRows, kRows, wave, false, on_begin);
  h.idle_frames(kGapFrames);
  h.acquire(1, kRows, kRows, wave, false, on_begin);
  h.idle_frames(kGapFrames);
  h.acquire(1, kRows, kRows, wave, false, on_begin);

  // Keeping pace: the first record and the counters before the slow acquisition starts
  h.wait_records(1);
  uint32_t captured = h.read(kCntCaptured);
  uint32_t ring = h.read(kCntDropRing);
  uint32_t fifo = h.read(kCntDropFifo);
  uint32_t failed = h.read(kCntWriteErr);
  uint32_t irq = h.read(kIrqStatus);
  if (shared->started > kSlowAcquisition) {
    h.log().error("test: the first record came after acquisition %d had started", kSlowAcquisition);
  }
  expect_record(h, 0, epoch, 0);
  if (captured != 2 || ring != 0 || fifo != 0 || failed != 0 || (irq & kIrqDrop)) {
    h.log().error("after the first record: captured %u, ring drops %u, FIFO drops %u, write errors %u, "
                  "IRQ_STATUS 0x%x; expected 2 captured and no drop",
                  captured, ring, fifo, failed, irq);
  }

  // Not keeping pace, then the recovery
  h.wait_records(2);
  h.quiesce();
  h.expect_statuses(1, {cbf::kStatusDropped});
  const RecordSeen& second = h.records()[1];
  if (second.record.first_seq != kSlowAcquisition || second.record.dropped_mask != 0x1 || !second.image_checked) {
    h.log().error("record 1: first number %u, dropped mask 0x%x, image %s; expected %d, 0x1 and an image",
                  second.record.first_seq, second.record.dropped_mask,
                  second.image_checked ? "compared" : "not compared", kSlowAcquisition);
  }
  captured = h.read(kCntCaptured);
  ring = h.read(kCntDropRing);
  fifo = h.read(kCntDropFifo);
  failed = h.read(kCntWriteErr);
  irq = h.read(kIrqStatus);
  if (captured != 3 || ring != 0 || fifo != 1 || failed != 0 || !(irq & kIrqDrop)) {
    h.log().error("at the end: captured %u, ring drops %u, FIFO drops %u, write errors %u, IRQ_STATUS 0x%x; "
                  "expected 3 captured, one FIFO drop and IRQ_STATUS.DROP",
                  captured, ring, fifo, failed, irq);
  }

  // What the RF port saw of each acquisition
  const WriteWatch& watch = *shared;
  const int full_bursts = kRows / kBurstRows;
  for (int seq = 0; seq < kAcquisitions; seq++) {
    const Acquisition& a = watch.acquisitions[size_t(seq)];
    h.notef("top_write_pace: acquisition %d: %d capture bursts up to row %d, responses %llu to %llu cycles "
            "after the last beat, at most %d unanswered (%d bursts issued at %d), at most %d rows "
            "(%.0f cycles) behind the frame input",
            seq, a.bursts, a.last_row, static_cast<unsigned long long>(a.shortest),
            static_cast<unsigned long long>(a.longest), a.most_unanswered, a.at_limit, kMaxUnanswered,
            a.most_behind, a.most_behind * kCyclesPerFrame);
  }
  if (watch.unknown) h.log().error("test: %d capture events on no acquisition's slot", watch.unknown);

  // The stimulus must do what it was written for
  const uint64_t own = uint64_t(AxiKnobs{}.latency) + 1;
  const uint64_t meant[kAcquisitions][2] = {
      {pace_low, pace_high}, {pace_low, pace_high}, {kSlowMin, kSlowMax}, {own, own}};
  for (int seq = 0; seq < kAcquisitions; seq++) {
    const Acquisition& a = watch.acquisitions[size_t(seq)];
    if (a.shortest < meant[seq][0] || a.longest > meant[seq][1]) {
      h.log().error("test: acquisition %d: responses %llu to %llu cycles after the last beat, meant %llu to %llu",
                    seq, static_cast<unsigned long long>(a.shortest), static_cast<unsigned long long>(a.longest),
                    static_cast<unsigned long long>(meant[seq][0]), static_cast<unsigned long long>(meant[seq][1]));
    }
    if (seq != kSlowAcquisition && a.bursts != full_bursts) {
      h.log().error("test: acquisition %d: %d capture bursts, expected %d", seq, a.bursts, full_bursts);
    }
  }
  int pair_at_limit = watch.acquisitions[0].at_limit + watch.acquisitions[1].at_limit;
  if (pair_at_limit == 0) {
    h.log().error("test: the back-to-back pair never had %d capture bursts unanswered (at most %d)",
                  kMaxUnanswered,
                  std::max(watch.acquisitions[0].most_unanswered, watch.acquisitions[1].most_unanswered));
  }

  // The slow acquisition stops writing where the FIFO overflowed
  const Acquisition& slow = watch.acquisitions[kSlowAcquisition];
  if (slow.bursts >= full_bursts) {
    h.log().error("acquisition %d: %d capture bursts at %llu to %llu cycles, so capture kept pace", kSlowAcquisition,
                  slow.bursts, static_cast<unsigned long long>(kSlowMin), static_cast<unsigned long long>(kSlowMax));
  }
  if (slow.most_unanswered != kMaxUnanswered) {
    h.log().error("test: acquisition %d: at most %d capture bursts unanswered, expected %d", kSlowAcquisition,
                  slow.most_unanswered, kMaxUnanswered);
  }
  if (h.model().fate(epoch, kSlowAcquisition) != 'F') {
    h.log().error("test: model fate of acquisition %d is %c, expected F", kSlowAcquisition,
                  h.model().fate(epoch, kSlowAcquisition));
  }
}

static const top::TestRegistration registration("top_write_pace", top::test_main);
