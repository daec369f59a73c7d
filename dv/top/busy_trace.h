// PERF_BUSY read back to back, and from it the cycle in which each band started
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

#include "harness.h"

namespace top {

// A band of `unit` busy cycles runs without a gap, so a read taken while it runs fixes
// the cycle of its start and of its end. Units are counted from busy count `origin`,
// which must fall on a band start: unit k covers counts origin + k unit and on.
class BusyTrace {
 public:
  struct Sample {
    uint64_t cycle;  // in which the read completed
    int64_t busy;    // since origin
  };

  BusyTrace(Harness& h, uint32_t origin, uint32_t unit) : h_(h), origin_(origin), unit_(unit) {}

  // One read of PERF_BUSY
  void sample() {
    uint64_t done = 0;
    uint32_t value = h_.read(cbf::reg::kPerfBusy, false, &done);
    samples_.push_back({done, int64_t(uint32_t(value - origin_))});
  }

  const std::vector<Sample>& samples() const { return samples_; }
  uint32_t unit() const { return unit_; }

  // Cycle in which unit k started, -1 when no read fell inside it
  int64_t start(int64_t k) const {
    int64_t b = k * int64_t(unit_);
    auto it = std::upper_bound(samples_.begin(), samples_.end(), b,
                               [](int64_t value, const Sample& s) { return value < s.busy; });
    if (it == samples_.end() || it->busy >= b + int64_t(unit_)) return -1;
    return int64_t(it->cycle) - (it->busy - b);
  }

  // Cycle in which unit k - 1 ended (the count reached the start of unit k), -1 unknown
  int64_t reached(int64_t k) const {
    int64_t b = k * int64_t(unit_);
    auto it = std::lower_bound(samples_.begin(), samples_.end(), b,
                               [](const Sample& s, int64_t value) { return s.busy < value; });
    if (it == samples_.begin()) return -1;
    --it;
    if (it->busy <= b - int64_t(unit_)) return -1;
    return int64_t(it->cycle) + (b - it->busy);
  }

  // Idle cycles of the array between units k - 1 and k, -1 unknown
  int64_t stall(int64_t k) const {
    int64_t from = reached(k);
    int64_t to = start(k);
    return from < 0 || to < 0 ? -1 : to - from;
  }

  // The latest unit whose start is known, -1 when none
  int64_t last_started() const {
    for (auto it = samples_.rbegin(); it != samples_.rend(); ++it) {
      if (it->busy % int64_t(unit_) == 0) continue;
      int64_t k = it->busy / int64_t(unit_);
      return start(k) >= 0 ? k : -1;
    }
    return -1;
  }

  // The unit running or about to run at `cycle`: the latest whose start is at or before it
  int64_t unit_at(uint64_t cycle) const {
    int64_t found = -1;
    for (int64_t k = 0;; k++) {
      int64_t s = start(k);
      if (s < 0) {
        if (k * int64_t(unit_) > samples_.back().busy) break;
        continue;
      }
      if (uint64_t(s) > cycle) break;
      found = k;
    }
    return found;
  }

 private:
  Harness& h_;
  uint32_t origin_;
  uint32_t unit_;
  std::vector<Sample> samples_;
};

}  // namespace top
