// Counter reads over APB while the 32-bit counters count through their low half's wrap

#include "../../top/harness.h"

#include <algorithm>
#include <cinttypes>

namespace top { inline namespace top_counter_reads { void test_main(Harness& h); } }

namespace {

using namespace top;
using namespace cbf::reg;

constexpr int kRows = 4096;
// Five angles, so that PERF_BUSY wraps a band at a time well before the output saturation
// count of the last pixel wraps at the end
constexpr int kAngles = 5;
constexpr uint64_t kWrap = 1ull << 16;

// Cycles from a read's completion back to the first cycle not in its value. The write
// that sets CTRL.ENABLE completes at the end of its access phase (cycle a), the counters
// follow the register one cycle late and count from a + 2, and a read set up in cycle
// s returns what was counted before s. A read completing in cycle c was set up in c - 1,
// so it returns c - a - 3.
constexpr uint64_t kReadLag = 3;

// Frame cycles in which a frame's saturated samples may still be on their way to
// CNT_CAPTURE_SAT (the loss window of a frame-domain reset), and two more for the
// frame and core edges between the source and the read
int capture_window(bool small) { return (small ? 21 : 24) + 2; }

// The array forms 16 pixels per core cycle
constexpr uint32_t kPixelsPerCycle = 16;

const uint32_t kCauses[6] = {kPerfBusy, kPerfStarved, kPerfStallRows, kPerfStallOut, kPerfStallDelay, kPerfIdle};

const char* name_of(uint32_t addr) {
  switch (addr) {
    case kPerfCycles: return "PERF_CYCLES";
    case kPerfBusy: return "PERF_BUSY";
    case kPerfStarved: return "PERF_STARVED";
    case kPerfAngles: return "PERF_ANGLES";
    case kPerfStallRows: return "PERF_STALL_ROWS";
    case kPerfStallOut: return "PERF_STALL_OUT";
    case kPerfStallDelay: return "PERF_STALL_DELAY";
    case kPerfIdle: return "PERF_IDLE";
    case kCntCaptured: return "CNT_CAPTURED";
    case kCntIgnoredFrames: return "CNT_IGNORED_FRAMES";
    case kCntCaptureSat: return "CNT_CAPTURE_SAT";
    case kCntOutSat: return "CNT_OUT_SAT";
    case kCntEnsembles: return "CNT_ENSEMBLES";
    default: return "?";
  }
}

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

struct Sample {
  uint32_t addr = 0;
  uint32_t value = 0;
  uint64_t cycle = 0;   // completion of the read
  uint64_t frames = 0;  // frames made by the source by then
};

class CounterReads {
 public:
  explicit CounterReads(Harness& h) : h_(h), rng_(h.rng().next()) {
    for (uint32_t a = kPerfCycles; a <= kPerfIdle; a += 4) counters_.push_back(a);
    for (uint32_t a : {kCntCaptured, kCntIgnoredFrames, kCntCaptureSat, kCntOutSat, kCntEnsembles}) {
      counters_.push_back(a);
    }
  }

  // Reads

  Sample read(uint32_t addr) {
    Sample s;
    bool done = false;
    ApbTransfer t;
    t.addr = addr;
    t.done = [this, &s, &done, addr](uint32_t data, bool err, bool cut) {
      if (cut || err) h_.log().error("read of %s %s", name_of(addr), cut ? "cut by a reset" : "gave PSLVERR");
      s.addr = addr;
      s.value = data;
      s.cycle = h_.cycle();
      s.frames = h_.frames().frames();
      done = true;
    };
    h_.apb().push(t);
    h_.wait_until("counter read", 20000, [&done] { return done; });
    reads_++;
    check(s);
    return s;
  }

  // Reads set up in the cycle after the one before, so each completes two cycles later
  void back_to_back() {
    h_.apb().set_gap_max(0);
    h_.wait_cycles(4);
  }
  void spaced() { h_.apb().set_gap_max(3); }

  // PERF_CYCLES, the six causes, PERF_CYCLES again, each set up right after the one before
  void sweep() {
    back_to_back();
    Sample first = read(kPerfCycles);
    uint64_t sum = 0;
    uint64_t from = 0, to = 0;
    for (int i = 0; i < 6; i++) {
      Sample s = read(kCauses[i]);
      sum += s.value;
      if (i == 0) from = s.cycle;
      to = s.cycle;
    }
    Sample last = read(kPerfCycles);
    spaced();
    sweeps_++;

    // The causes split every counted cycle, so at any one cycle they add up to PERF_CYCLES
    uint32_t total = uint32_t(sum);
    if (stopped_for(first.cycle) && stopped_for(last.cycle)) {
      if (total != last.value) {
        h_.log().error("causes add up to %u while stopped, PERF_CYCLES %u", total, last.value);
      }
      return;
    }
    // Both relative to the first read of PERF_CYCLES, so that a wrap between is harmless
    uint64_t ahead = uint32_t(total - first.value);
    uint64_t low = from - first.cycle;
    uint64_t high = to - first.cycle;
    if (enabled_ && settled(first.cycle) && (ahead < low || ahead > high)) {
      h_.log().error("causes read in cycles %llu to %llu add up to 0x%08x, PERF_CYCLES ran from 0x%08x to 0x%08x then",
                     ull(from), ull(to), total, uint32_t(first.value + low), uint32_t(first.value + high));
    }
  }

  // Enable spans. Every cycle of a span is counted once, so a span from the write that
  // sets CTRL.ENABLE to the one that clears it adds exactly the cycles between the two.
  void enable(bool on) {
    h_.write(kCtrl, on ? kCtrlEnable : 0);
    uint64_t now = h_.cycle();
    if (on && !enabled_) {
      span_start_ = now;
    } else if (!on && enabled_) {
      base_ += now - span_start_;
      span_end_ = now;
    }
    enabled_ = on;
  }

  // CTRL.ENABLE cleared at completion cycle `target`, as near as the port allows, with
  // reads right after it while the last cycles of the span come in
  void disable_at(uint64_t target) {
    back_to_back();
    if (target > h_.cycle() + 2) h_.wait_cycles(target - h_.cycle() - 2);
    enable(false);
    for (int i = 0; i < 3; i++) read(kPerfCycles);
    spaced();
  }

  // CTRL.ENABLE set, with reads right after it while the count starts
  void enable_now() {
    back_to_back();
    enable(true);
    for (int i = 0; i < 3; i++) read(kPerfCycles);
    spaced();
  }

  // Reads that see the span counting, and reads of final counts. A read set up two or
  // more cycles after the access phase of the write that clears CTRL.ENABLE returns final
  // counts, and it completes three or more cycles after that write.
  bool settled(uint64_t cycle) const { return cycle >= span_start_ + kReadLag; }
  bool stopped_for(uint64_t cycle) const { return !enabled_ && cycle >= span_end_ + 3; }

  // PERF_CYCLES expected at a read completing in `cycle` of the current span
  uint64_t expected_cycles(uint64_t cycle) const { return base_ + (cycle - span_start_) - kReadLag; }

  // Next cycle in which PERF_CYCLES, or a counter that keeps pace with it, reaches a
  // multiple of 2^16
  uint64_t next_wrap(int64_t offset) const {
    uint64_t value = expected_cycles(h_.cycle()) + uint64_t(offset);
    return h_.cycle() + (kWrap - value % kWrap);
  }

  // Six reads of one counter two cycles apart over its wrap at `wrap`, starting five or
  // six cycles ahead of it in turn, so that both parities are covered
  void straddle(uint32_t addr, uint64_t wrap) {
    uint64_t first = 5 + straddles_[addr]++ % 2;
    back_to_back();
    if (wrap > h_.cycle() + first + 2) h_.wait_cycles(wrap - first - h_.cycle() - 2);
    for (int i = 0; i < 6; i++) read(addr);
    spaced();
  }

  // A counter that must keep pace with PERF_CYCLES from now on (0 for none). Without
  // `offset` the distance between the two is taken from the first read.
  void keep_pace(uint32_t addr) {
    pace_addr_ = addr;
    pace_known_ = false;
  }
  void keep_pace(uint32_t addr, int64_t offset) {
    pace_addr_ = addr;
    pace_known_ = true;
    pace_offset_ = offset;
  }

  // Expected CNT_CAPTURE_SAT: `per_frame` saturated samples in each of `rows` frames from
  // frame number `first_frame` on, on top of `base`
  void expect_capture(uint32_t base, uint64_t first_frame, uint64_t rows, uint32_t per_frame) {
    capture_base_ = base;
    capture_first_ = first_frame;
    capture_rows_ = rows;
    capture_per_frame_ = per_frame;
  }

  // Reads at random phases, and back to back over every wrap they find coming
  void observe(const char* what, uint64_t timeout, const std::function<bool()>& done) {
    uint64_t start = h_.cycle();
    while (!done()) {
      if (h_.cycle() - start > timeout) throw TestAbort{std::string("observing ") + what};
      check_records();
      if (enabled_ && settled(h_.cycle())) {
        // A counter in pace with PERF_CYCLES may wrap in the same cycle, so the two take
        // turns when they do
        uint64_t wrap = next_wrap(0);
        uint64_t pace_wrap = next_wrap(pace_offset_);
        bool due = wrap - h_.cycle() < 400;
        bool pace_due = pace_known_ && pace_wrap - h_.cycle() < 400;
        if (due && pace_due && straddles_[pace_addr_] < straddles_[kPerfCycles]) due = false;
        if (due) {
          straddle(kPerfCycles, wrap);
          continue;
        }
        if (pace_due) {
          straddle(pace_addr_, pace_wrap);
          continue;
        }
      }
      int action = int(rng_.below(100));
      if (action < 8) {
        sweep();
        continue;
      }
      h_.wait_cycles(rng_.below(120));
      uint32_t addr = counters_[rng_.below(uint32_t(counters_.size()))];
      Sample s = read(addr);
      if (addr != kPerfCycles && addr != pace_addr_ && s.value % kWrap >= kWrap - hunt_margin(addr)) {
        hunt(addr, s.value);
      }
    }
  }

  // Back-to-back reads of one counter, one or two cycles apart, until its low half
  // wraps or it stops moving
  void hunt(uint32_t addr, uint32_t from) {
    if (held_[addr] == from) return;
    h_.apb().set_gap_max(1);
    uint32_t value = from;
    // Pixels leave the array only with the last angle of a tile, so CNT_OUT_SAT can
    // stand still for a few thousand cycles between tiles
    const int patience = addr == kCntOutSat ? 8000 : 400;
    int still = 0;
    for (int i = 0; i < 40000 && still < patience; i++) {
      Sample s = read(addr);
      if (s.value / kWrap != from / kWrap) break;
      still = s.value == value ? still + 1 : 0;
      value = s.value;
    }
    if (still >= patience) held_[addr] = value;
    spaced();
    hunts_++;
  }

  // After a core reset every counter starts from 0 again
  void core_reset() {
    last_.clear();
    enabled_ = false;
    base_ = 0;
    span_end_ = 0;
    capture_base_ = 0;
    capture_rows_ = 0;
    pace_addr_ = 0;
    pace_known_ = false;
    record_seen_ = h_.records().size();
    desc_read_.clear();
    first_read_.clear();
    last_image_.clear();
    for (uint32_t addr : counters_) {
      Sample s = read(addr);
      if (s.value != 0) h_.log().error("%s reads %u after the core reset", name_of(addr), s.value);
    }
  }

  // Records: the block's cycle count against the cycles the ports show
  void watch_ports() {
    h_.watch([this](const PortEvent& e) {
      if (!e.rf && std::strcmp(e.kind, "r") == 0 && !h_.in_completion_ring(e.addr)) {
        uint64_t index = (e.addr - h_.setup().desc_base) / 512;
        desc_read_[index] = e.cycle;
      }
      if (e.rf && std::strcmp(e.kind, "ar") == 0 && e.addr >= h_.setup().acq_base) {
        int slot = int((e.addr - h_.setup().acq_base) >> 20);
        if (!first_read_.count(slot)) first_read_[slot] = e.cycle;
      }
      if (!e.rf && std::strcmp(e.kind, "b") == 0 && !h_.in_completion_ring(e.addr)) {
        int owner = h_.image_owner(e.addr);
        if (owner >= 0) last_image_[owner] = e.cycle;
      }
    });
  }

  void check_records() {
    while (record_seen_ < h_.records().size()) {
      const RecordSeen& r = h_.records()[record_seen_++];
      check_record(r);
    }
  }

  uint64_t reads() const { return reads_; }
  uint64_t close_wraps(uint32_t addr) const {
    auto it = close_wraps_.find(addr);
    return it == close_wraps_.end() ? 0 : it->second;
  }
  uint32_t last(uint32_t addr) const {
    auto it = last_.find(addr);
    return it == last_.end() ? 0 : it->second.value;
  }
  uint64_t sweeps() const { return sweeps_; }
  uint64_t straddles() const {
    uint64_t n = 0;
    for (const auto& [addr, count] : straddles_) n += count;
    return n;
  }
  uint64_t hunts() const { return hunts_; }
  uint64_t records_checked() const { return records_checked_; }

 private:
  uint32_t hunt_margin(uint32_t addr) const {
    if (addr == kCntCaptureSat) return 12000;
    if (addr == kCntOutSat) return 4000;
    return 3000;
  }

  // Most a counter can gain between two reads
  uint64_t most_gain(uint32_t addr, const Sample& from, const Sample& to) const {
    uint64_t cycles = to.cycle - from.cycle;
    uint64_t frames = to.frames - from.frames;
    int channels = h_.num_channels();
    switch (addr) {
      case kCntCaptureSat: return uint64_t(channels) * (frames + uint64_t(capture_window(h_.small())));
      case kCntIgnoredFrames: return frames + 9;
      case kCntOutSat: return kPixelsPerCycle * cycles;
      default: return cycles;
    }
  }

  void check(const Sample& s) {
    // Never back and never ahead of what the counter could have counted since the last read
    auto it = last_.find(s.addr);
    if (it != last_.end()) {
      const Sample& p = it->second;
      uint32_t gain = s.value - p.value;
      if (gain >= 0x8000'0000u) {
        h_.log().error("%s went back from 0x%08x (cycle %llu) to 0x%08x (cycle %llu)", name_of(s.addr), p.value,
                       ull(p.cycle), s.value, ull(s.cycle));
      } else if (gain > most_gain(s.addr, p, s)) {
        h_.log().error("%s went from 0x%08x (cycle %llu) to 0x%08x (cycle %llu), more than %llu", name_of(s.addr),
                       p.value, ull(p.cycle), s.value, ull(s.cycle), ull(most_gain(s.addr, p, s)));
      }
      if (p.value / kWrap != s.value / kWrap && s.cycle - p.cycle <= 4) close_wraps_[s.addr]++;
    }
    last_[s.addr] = s;

    if (s.addr == kPerfCycles) check_cycles(s);
    if (s.addr == pace_addr_ && pace_addr_ != 0) check_pace(s);
    if (s.addr == kCntCaptureSat) check_capture(s);
  }

  void check_cycles(const Sample& s) {
    if (stopped_for(s.cycle)) {
      if (s.value != uint32_t(base_)) {
        h_.log().error("PERF_CYCLES 0x%08x while stopped, expected 0x%08x after %llu enabled cycles", s.value,
                       uint32_t(base_), ull(base_));
      }
      return;
    }
    if (!enabled_) {
      // Reads set up before the count stops see the last cycles of the span come in
      uint64_t missing = span_end_ + 3 - s.cycle;
      if (s.value != uint32_t(base_ - missing)) {
        h_.log().error("PERF_CYCLES 0x%08x in cycle %llu, %llu after CTRL.ENABLE was cleared, expected 0x%08x",
                       s.value, ull(s.cycle), ull(s.cycle - span_end_), uint32_t(base_ - missing));
      }
      return;
    }
    uint64_t expected = settled(s.cycle) ? expected_cycles(s.cycle) : base_;
    if (s.value != uint32_t(expected)) {
      h_.log().error("PERF_CYCLES 0x%08x in cycle %llu, expected 0x%08x (%llu cycles into the span)", s.value,
                     ull(s.cycle), uint32_t(expected), ull(s.cycle - span_start_));
    }
  }

  void check_pace(const Sample& s) {
    if (!enabled_ || !settled(s.cycle)) return;
    int64_t offset = int64_t(int32_t(s.value - uint32_t(expected_cycles(s.cycle))));
    if (!pace_known_) {
      pace_known_ = true;
      pace_offset_ = offset;
      return;
    }
    if (offset != pace_offset_) {
      h_.log().error("%s 0x%08x in cycle %llu, expected 0x%08x in pace with PERF_CYCLES", name_of(s.addr), s.value,
                     ull(s.cycle), uint32_t(expected_cycles(s.cycle) + uint64_t(pace_offset_)));
    }
  }

  void check_capture(const Sample& s) {
    auto rows_by = [this](int64_t frame) {
      int64_t rows = frame - int64_t(capture_first_) + 1;
      return uint64_t(std::clamp<int64_t>(rows, 0, int64_t(capture_rows_)));
    };
    uint64_t counted = uint32_t(s.value - capture_base_);
    uint64_t high = capture_per_frame_ * rows_by(int64_t(s.frames));
    uint64_t low = capture_per_frame_ * rows_by(int64_t(s.frames) - capture_window(h_.small()));
    if (counted < low || counted > high) {
      h_.log().error("CNT_CAPTURE_SAT 0x%08x at frame %llu, expected 0x%08x to 0x%08x", s.value, ull(s.frames),
                     uint32_t(capture_base_ + low), uint32_t(capture_base_ + high));
    }
  }

  void check_record(const RecordSeen& r) {
    uint16_t index = r.record.desc_index;
    auto desc = desc_read_.find(index);
    auto image = last_image_.find(index);
    uint64_t first = UINT64_MAX;
    for (uint32_t a = 0; a < r.record.num_angles; a++) {
      int slot = h_.model().slot_of(r.record.epoch, uint32_t(r.record.first_seq) + a);
      auto it = first_read_.find(slot);
      if (it != first_read_.end()) first = std::min(first, it->second);
      first_read_.erase(slot);
    }
    if (desc == desc_read_.end() || image == last_image_.end() || first == UINT64_MAX || r.data_cycle == 0) {
      h_.log().error("test: record %u without its descriptor read, RF reads, image writes or data beat",
                     r.record.ensemble);
      return;
    }

    // The ensemble starts after its descriptor is read and before its first RF read, and
    // its record follows its last image write response and precedes its data beat
    uint64_t most = r.data_cycle - desc->second;
    uint64_t least = image->second - first;
    records_checked_++;
    h_.log().info("record %u: %u cycles, the ports allow %llu to %llu", r.record.ensemble, r.record.cycles, ull(least),
                  ull(most));
    if (r.record.cycles < least || r.record.cycles > most) {
      h_.log().error("record %u: %u cycles (0x%08x), the ports allow %llu to %llu", r.record.ensemble,
                     r.record.cycles, r.record.cycles, ull(least), ull(most));
    }
    desc_read_.erase(desc);
    last_image_.erase(image);
  }

  Harness& h_;
  Rng rng_;
  std::vector<uint32_t> counters_;
  std::map<uint32_t, Sample> last_;
  std::map<uint32_t, uint64_t> close_wraps_;

  bool enabled_ = false;
  uint64_t span_start_ = 0;
  uint64_t span_end_ = 0;
  uint64_t base_ = 0;  // cycles counted in earlier spans

  uint32_t pace_addr_ = 0;
  bool pace_known_ = false;
  int64_t pace_offset_ = 0;

  uint32_t capture_base_ = 0;
  uint64_t capture_first_ = 0;
  uint64_t capture_rows_ = 0;
  uint32_t capture_per_frame_ = 0;

  std::map<uint64_t, uint64_t> desc_read_;  // descriptor index -> its last read beat
  std::map<int, uint64_t> first_read_;      // slot -> first RF read since its last record
  std::map<int, uint64_t> last_image_;      // descriptor index -> last image write response
  size_t record_seen_ = 0;

  std::map<uint32_t, uint64_t> straddles_;
  std::map<uint32_t, uint32_t> held_;  // value at which a hunted counter stopped moving
  uint64_t reads_ = 0, sweeps_ = 0, hunts_ = 0, records_checked_ = 0;
};

}  // namespace

void top::test_main(Harness& h) {
  const int channels = h.num_channels();
  CounterReads counters(h);

  // Full-scale samples through an equalizer gain above one saturate every sample in
  // capture, and compounded over five angles every pixel at an output shift of 0
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kRows);
  s.eq[0] = 1100;
  s.eq[1] = 0;
  s.eq[2] = 0;
  auto full_scale = std::make_shared<std::vector<int16_t>>(size_t(kRows) * size_t(channels), int16_t(8191));
  Waveform saturating;
  saturating.table = full_scale;

  h.stream_backpressure();
  h.configure(s);
  counters.watch_ports();
  h.arm(false);
  for (int i = 0; i < 2; i++) counters.sweep();

  // Idle: with no descriptor every enabled cycle is idle, so PERF_IDLE keeps pace with
  // PERF_CYCLES. Capture runs meanwhile and CNT_CAPTURE_SAT gains a row's samples a frame.
  uint32_t capture_base = counters.read(kCntCaptureSat).value;
  uint64_t first_frame = 0;
  const int64_t idle_offset = int64_t(int32_t(counters.last(kPerfIdle) - counters.last(kPerfCycles)));
  counters.enable_now();
  counters.keep_pace(kPerfIdle, idle_offset);
  h.acquire(kAngles, kRows, kRows, saturating, false, [&h, &first_frame](int i) {
    if (i == 0) first_frame = h.frames().frames();
  });
  h.wait_until("first start frame", 100000, [&first_frame] { return first_frame != 0; });
  counters.expect_capture(capture_base, first_frame, uint64_t(kAngles) * kRows, uint32_t(channels));

  // CTRL.ENABLE cleared at and around the wraps of PERF_CYCLES, the counts held while
  // stopped, and counting resumed
  for (int offset : {-1, 2}) {
    counters.observe("PERF_CYCLES short of its wrap", 200000, [&counters, &h] {
      return counters.next_wrap(0) - h.cycle() < 600 &&
             counters.next_wrap(0) - h.cycle() > 300;
    });
    counters.disable_at(counters.next_wrap(0) + uint64_t(int64_t(offset)));
    uint64_t stop = h.cycle();
    counters.observe("stopped counters", 100000, [&h, stop] { return h.cycle() > stop + 1500; });
    for (int i = 0; i < 3; i++) counters.sweep();
    counters.enable_now();
    counters.keep_pace(kPerfIdle, idle_offset);
  }
  counters.observe("capture", 400000, [&h] { return h.frames().idle(); });
  counters.observe("capture counts", 20000, [&counters, capture_base, channels] {
    return counters.last(kCntCaptureSat) == capture_base + uint32_t(channels * kAngles * kRows);
  });

  // Writes to the counters are ignored
  for (uint32_t addr : {kPerfCycles, kPerfIdle, kCntCaptureSat}) {
    h.write(addr, 0);
    h.write(addr, 0xFFFF'FFFFu);
  }
  counters.sweep();
  counters.read(kCntCaptureSat);

  // Beamforming the acquisitions captured ahead: busy and stall cycles, output saturation
  // and a record of more than 2^16 cycles
  counters.keep_pace(0);
  cbf::EnsembleParams p = default_params(kAngles, h.image_address(0));
  p.row_count = kRows;
  p.out_shift = 0;
  h.queue(p, false, 0xC0117u);
  counters.observe("record of the long ensemble", 2'000'000, [&h] { return h.records().size() >= 1; });
  counters.check_records();

  // Starved: a descriptor waits for acquisitions that have not begun
  cbf::EnsembleParams short_one = default_params(2, h.image_address(1));
  short_one.row_count = 512;
  h.queue(short_one, false, 0xC0118u);
  h.wait_cycles(3000);
  counters.keep_pace(kPerfStarved);
  uint32_t starved_from = counters.read(kPerfStarved).value;
  counters.observe("PERF_STARVED past its wrap", 300000, [&counters, starved_from] {
    uint32_t v = counters.last(kPerfStarved);
    return v / kWrap != starved_from / kWrap && v % kWrap > 2000;
  });
  counters.keep_pace(0);
  h.acquire(2, 512, 600);
  counters.observe("record of the starved ensemble", 1'000'000, [&h] { return h.records().size() >= 2; });
  counters.check_records();
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusOk});
  if (h.records()[0].record.saturated < kWrap) {
    h.log().error("test: %u pixels of the long ensemble saturated, fewer than the 2^16 meant to carry",
                  h.records()[0].record.saturated);
  }

  // Stopped: the causes add up to PERF_CYCLES exactly
  h.quiesce();
  counters.disable_at(h.cycle());
  h.wait_cycles(16);
  for (int i = 0; i < 3; i++) counters.sweep();

  // A core reset in the cycle PERF_CYCLES wraps, then counting from 0 again
  counters.enable(true);
  counters.observe("PERF_CYCLES short of its wrap", 200000, [&counters, &h] {
    return counters.next_wrap(0) - h.cycle() < 600 && counters.next_wrap(0) - h.cycle() > 300;
  });
  uint64_t wrap = counters.next_wrap(0) + h.rng().below(4);
  h.wait_cycles(wrap - h.cycle() - 2);
  h.core_reset();
  counters.core_reset();
  counters.enable_now();
  counters.keep_pace(kPerfIdle, 0);
  counters.observe("PERF_CYCLES past its first wrap after the core reset", 200000,
                   [&counters] { return counters.last(kPerfCycles) > kWrap + 3000; });
  counters.disable_at(h.cycle());
  h.wait_cycles(16);
  counters.sweep();

  // The test must have read every counter across its wrap
  for (uint32_t addr : {kPerfCycles, kPerfIdle, kPerfStarved, kPerfBusy, kCntCaptureSat, kCntOutSat}) {
    h.notef("top_counter_reads: %s wrapped between two reads at most 4 cycles apart %llu times", name_of(addr),
            ull(counters.close_wraps(addr)));
  }
  for (uint32_t addr : {kPerfCycles, kPerfIdle, kPerfStarved, kPerfBusy, kCntCaptureSat, kCntOutSat}) {
    if (counters.close_wraps(addr) == 0) {
      h.log().error("test: %s never read back to back across its wrap", name_of(addr));
    }
  }
  if (counters.records_checked() != 2) {
    h.log().error("test: %llu record cycle counts checked, expected 2", ull(counters.records_checked()));
  }
  h.notef("top_counter_reads: %llu counter reads, %llu sweeps of the causes, %llu straddled wraps, "
          "%llu hunts",
          ull(counters.reads()), ull(counters.sweeps()), ull(counters.straddles()), ull(counters.hunts()));
}

static const top::TestRegistration registration("top_counter_reads", top::test_main);
