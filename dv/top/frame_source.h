// Transport-layer model on the frame clock: acquisitions at a pulse repetition period
#pragma once

#include <algorithm>
#include <cmath>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "common.h"

namespace top {

// How the samples of an acquisition are made
struct Waveform {
  int amplitude = 2000;   // of the tone, in codes
  int noise = 300;        // uniform noise, plus or minus
  double cycles = 0.25;   // tone frequency in cycles per sample
  int spikes = 0;         // full-scale samples per acquisition and channel, on average per 1,000
  int zero_from = -1;     // rows from here on are 0 on every channel (when not negative)
  // When set, samples come from this table (row * channels + channel) in place of the tone
  std::shared_ptr<const std::vector<int16_t>> table;
};

// One piece of the frame plan
struct Segment {
  enum class Kind { kAcquisition, kIdle, kReset };
  Kind kind = Kind::kIdle;
  int rows = 0;             // acquisition: valid frames from the start frame on
  int frames = 0;           // whole segment; an acquisition is padded to it
  bool fill_valid = false;  // padding and idle frames keep valid high
  bool start_in_fill = false;  // idle frames with valid carry a start (reset: frames during it)
  Waveform wave;
  uint64_t seed = 0;
  std::function<void()> on_begin;  // called when the segment's first frame is made
};

struct Frame {
  bool rst_n = true;
  bool valid = false;
  bool start = false;
};

class FrameSource {
 public:
  FrameSource(int num_channels, uint64_t seed) : num_channels_(num_channels), rng_(seed), data_(size_t(num_channels)) {}

  void append(const Segment& s) { plan_.push_back(s); }
  void clear() { plan_.clear(); offset_ = 0; }
  bool idle() const { return plan_.empty(); }
  bool in_reset() const { return !plan_.empty() && plan_.front().kind == Segment::Kind::kReset; }
  uint64_t frames() const { return frame_count_; }
  uint64_t resets_done() const { return resets_done_; }
  const int16_t* data() const { return data_.data(); }

  // The next frame, and its samples in data()
  Frame next() {
    Frame f;
    frame_count_++;
    while (!plan_.empty() && offset_ >= plan_.front().frames) {
      if (plan_.front().kind == Segment::Kind::kReset) resets_done_++;
      plan_.pop_front();
      offset_ = 0;
    }
    if (plan_.empty()) {
      fill_garbage();
      return f;
    }
    const Segment& s = plan_.front();
    int n = offset_++;
    if (n == 0 && s.on_begin) s.on_begin();
    switch (s.kind) {
      case Segment::Kind::kReset:
        f.rst_n = false;
        f.valid = s.start_in_fill;
        f.start = s.start_in_fill && (n % 3 == 0);
        fill_garbage();
        break;
      case Segment::Kind::kIdle:
        f.valid = s.fill_valid;
        f.start = s.fill_valid && s.start_in_fill && n == 0;
        fill_garbage();
        break;
      case Segment::Kind::kAcquisition:
        if (n < s.rows) {
          f.valid = true;
          f.start = n == 0;
          fill_samples(s, n);
        } else {
          f.valid = s.fill_valid;
          fill_garbage();
        }
        break;
    }
    return f;
  }

  // Sample of the tone-and-noise waveform; deterministic in (seed, row, channel)
  static int16_t sample(const Waveform& w, uint64_t seed, int row, int channel) {
    if (w.zero_from >= 0 && row >= w.zero_from) return 0;
    uint64_t h = hash64(seed * 0x100000001B3ull + uint64_t(row) * 131 + uint64_t(channel));
    double phase = double(hash64(seed ^ uint64_t(channel) * 0x9E37) % 1000) / 1000.0;
    double tone = w.amplitude * std::sin(2.0 * M_PI * (w.cycles * row + phase));
    int noise = w.noise > 0 ? int(h % uint64_t(2 * w.noise + 1)) - w.noise : 0;
    long v = std::lround(tone) + noise;
    if (w.spikes > 0 && int((h >> 32) % 1000) < w.spikes) v = ((h >> 20) & 1) ? 8191 : -8192;
    return int16_t(std::clamp<long>(v, -8192, 8191));
  }

 private:
  void fill_samples(const Segment& s, int row) {
    const std::vector<int16_t>* table = s.wave.table.get();
    for (int c = 0; c < num_channels_; c++) {
      size_t i = size_t(row) * size_t(num_channels_) + size_t(c);
      data_[size_t(c)] = table ? (i < table->size() ? (*table)[i] : 0) : sample(s.wave, s.seed, row, c);
    }
  }

  void fill_garbage() {
    for (int c = 0; c < num_channels_; c++) data_[size_t(c)] = int16_t(int(rng_.below(16384)) - 8192);
  }

  int num_channels_;
  Rng rng_;
  std::vector<int16_t> data_;
  std::deque<Segment> plan_;
  int offset_ = 0;
  uint64_t frame_count_ = 0;
  uint64_t resets_done_ = 0;
};

}  // namespace top
