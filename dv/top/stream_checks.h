// Checks shared by the streamed tests: the backlog at each record and the exact counters
#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace top {

// Pixels the array forms per core cycle, and so the busy cycles of one angle of an image
constexpr int kPixelsPerCycleFull = 16;
constexpr int kPixelsPerCycleReduced = 4;

inline uint32_t busy_per_angle(const Harness& h, int rows, int pitch = 0) {
  int pixels = h.small() ? kPixelsPerCycleReduced : kPixelsPerCycleFull;
  int columns = pitch == 1 ? 2 * h.num_channels() : h.num_channels();
  return uint32_t(rows * columns / pixels);
}

class StreamMonitor {
 public:
  // A record can land just before or just after a start
  static constexpr int kBacklogJitter = 1;

  // A read completing in cycle c was set up in c - 1 and returns the cycles counted before
  // that. Counting starts two cycles after the access phase of the write that sets
  // CTRL.ENABLE, so the read returns c - a - 3, with a the cycle that write completed.
  static constexpr uint64_t kReadLag = 3;

  StreamMonitor(Harness& h, const char* label, int angles, int rows)
      : h_(h), label_(label), angles_(angles), rows_(rows), per_angle_(busy_per_angle(h, rows)) {}

  const Perf& start() const { return start_; }
  int worst_backlog() const { return worst_; }

  // Counters before the run, then CTRL.ENABLE. Arming keeps ENABLE set.
  void enable() {
    start_ = read_perf(h_);
    h_.set_enable(true);
    enabled_at_ = h_.cycle();
  }

  // For Harness::acquire of `count` acquisitions: every start frame as the frame source
  // makes it
  std::function<void(int)> on_start(int count) {
    planned_ = count;
    return [this](int) {
      start_cycles_.push_back(h_.cycle());
      start_frames_.push_back(h_.frames().frames());
    };
  }

  // Once record `index` has arrived, with the counters read after it and the cycle in
  // which their PERF_CYCLES read completed
  void at_record(size_t index, const Perf& now, uint64_t cycles_done) {
    check_backlog(index);
    check_cycles(index, now, cycles_done);
    check_busy(index, now);
  }

  // CTRL.ENABLE cleared, and the final counts against the whole run
  Perf finish(int ensembles) {
    h_.set_enable(false);
    uint64_t disabled_at = h_.cycle();
    h_.wait_cycles(4);
    Perf end = read_perf(h_);

    uint64_t enabled = disabled_at - enabled_at_;
    uint32_t cycles = end.cycles - start_.cycles;
    if (cycles != uint32_t(enabled)) {
      h_.log().error("%s: PERF_CYCLES moved by %u over the run, the block was enabled for %llu cycles", label_,
                     cycles, ull(enabled));
    }

    uint32_t busy = end.busy - start_.busy;
    uint32_t expected = uint32_t(angles_ * ensembles) * per_angle_;
    if (busy != expected) {
      h_.log().error("%s: PERF_BUSY moved by %u over the run, expected %u for %d angles of %u cycles", label_, busy,
                     expected, angles_ * ensembles, per_angle_);
    }
    if (end.angles - start_.angles != uint32_t(angles_ * ensembles)) {
      h_.log().error("%s: PERF_ANGLES moved by %u over the run, expected %d", label_, end.angles - start_.angles,
                     angles_ * ensembles);
    }
    h_.notef("%s: over the run PERF_CYCLES %u against %llu enabled cycles, PERF_BUSY %u against %u; "
             "acquisitions waiting at each record: %s (at most %d above the first)",
             label_, cycles, ull(enabled), busy, expected, backlog_text_.c_str(), kBacklogJitter);
    return end;
  }

 private:
  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  // Starts made by the record's data beat, less the acquisitions of the records so far.
  // Past the last start every acquisition period counts as a start, as if the stream went
  // on, so that a record late after the end of the stream is caught as well.
  void check_backlog(size_t index) {
    const RecordSeen& r = h_.records()[index];
    if (r.data_cycle == 0) {
      h_.log().error("%s: record %zu has no data beat", label_, index);
      return;
    }
    int started = 0;
    while (size_t(started) < start_cycles_.size() && start_cycles_[size_t(started)] <= r.data_cycle) started++;
    int beyond = 0;
    if (started == planned_ && started >= 2) {
      double period = double(start_cycles_.back() - start_cycles_.front()) / double(started - 1);
      beyond = int(double(r.data_cycle - start_cycles_.back()) / period);
      started += beyond;
    }
    int waiting = started - angles_ * int(index + 1);
    if (!backlog_text_.empty()) backlog_text_ += " ";
    backlog_text_ += std::to_string(waiting);
    h_.log().info("%s: %d acquisitions waiting at record %zu, %d of them periods after the last start", label_,
                  waiting, index, beyond);
    if (index == 0) {
      first_ = waiting;
      worst_ = waiting;
      return;
    }
    worst_ = std::max(worst_, waiting);
    if (waiting > first_ + kBacklogJitter) {
      h_.log().error("%s: %d acquisitions waiting at record %zu (%d of them periods after the last start) against "
                     "%d at the first record, so the block falls behind the acquisitions",
                     label_, waiting, index, beyond, first_);
    }
  }

  void check_cycles(size_t index, const Perf& now, uint64_t cycles_done) {
    uint64_t expected = cycles_done - enabled_at_ - kReadLag;
    uint32_t cycles = now.cycles - start_.cycles;
    if (cycles != uint32_t(expected)) {
      h_.log().error("%s: PERF_CYCLES moved by %u at record %zu, the testbench counted %llu enabled cycles", label_,
                     cycles, index, ull(expected));
    }
  }

  // Every band of the records so far has left the array. A later ensemble can add its
  // bands only once the last row of its last acquisition has been sent.
  void check_busy(size_t index, const Perf& now) {
    uint64_t sent = h_.frames().frames();
    int later = 0;
    for (size_t last = size_t(angles_) * (index + 2) - 1; last < start_frames_.size(); last += size_t(angles_)) {
      if (sent >= start_frames_[last] + uint64_t(rows_) - 1) later++;
    }
    uint32_t busy = now.busy - start_.busy;
    uint32_t low = uint32_t(angles_) * uint32_t(index + 1) * per_angle_;
    uint32_t high = low + uint32_t(angles_ * later) * per_angle_;
    if (busy < low || busy > high) {
      h_.log().error("%s: PERF_BUSY moved by %u at record %zu, expected %u to %u (%d ensembles of %d angles of %u "
                     "cycles, %d more ensembles whose rows were all sent)",
                     label_, busy, index, low, high, int(index + 1), angles_, per_angle_, later);
    }
  }

  Harness& h_;
  const char* label_;
  int angles_;
  int rows_;
  uint32_t per_angle_;
  Perf start_{};
  uint64_t enabled_at_ = 0;
  std::vector<uint64_t> start_cycles_;
  std::vector<uint64_t> start_frames_;
  int planned_ = 0;
  int first_ = 0;
  int worst_ = 0;
  std::string backlog_text_;
};

}  // namespace top
