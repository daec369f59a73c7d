// Top-level harness: transactors, checker and the simulator entry points

#include "harness.h"

#include <svdpi.h>

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <csignal>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

#include <unistd.h>

namespace top {

namespace {

constexpr uint64_t kSlotBytes = 1ull << 20;
constexpr int kNumSlots = 64;
constexpr int kDescBytes = 512;
constexpr int kRecordBytes = 64;

// Clock periods of tb_top_harness.sv in simulator time units
constexpr int64_t kCorePeriod = 2 * 1042;
constexpr int64_t kFramePeriod = 2 * 8000;

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

const char* status_name(unsigned s) {
  static const char* const names[] = {"OK", "DROPPED", "ALL_DROPPED", "RF_READ_ERR", "IMG_WRITE_ERR",
                                      "CAP_WRITE_ERR", "INVALID", "EPOCH_END"};
  return s < 8 ? names[s] : "?";
}

}  // namespace

Harness::Harness(int num_channels, int num_depths, uint64_t seed)
    : num_channels_(num_channels),
      num_depths_(num_depths),
      row_bytes_(num_channels == 16 ? 64 : 256),
      seed_(seed),
      rng_(seed * 0x2545F4914F6CDD1Dull + 1),
      model_(num_channels),
      rf_("rf", dram_, log_, seed * 11 + 3, *this),
      img_("img", dram_, log_, seed * 13 + 5, *this),
      apb_(log_, seed * 17 + 7),
      frames_(num_channels, seed * 19 + 11) {
  log_.set_cycle(&now_);
  model_.set_auto_retire(false);
  Segment reset;
  reset.kind = Segment::Kind::kReset;
  reset.frames = 6;
  frames_.append(reset);
}

// Test body

void Harness::start(std::function<void(Harness&)> body) {
  body_ = std::move(body);
  wake_ = [] { return true; };
  fiber_.start([this] { body_wrapper(); });
}

void Harness::body_wrapper() {
  try {
    // Both resets at start, then an access in the first cycle after the core reset
    wait_cycles(12);
    wait_until("initial frame reset", 100000, [this] { return frames_.resets_done() >= 1; });
    bool done = false;
    uint64_t release = now_;
    uint64_t completed = 0;
    ApbTransfer t;
    t.addr = cbf::reg::kId;
    t.done = [this, &done, &completed](uint32_t data, bool err, bool cut) {
      if (!cut) apb_done_read(cbf::reg::kId, data, err, true);
      completed = now_;
      done = true;
    };
    apb_.push(t);
    rst_next_ = true;
    wait_until("first access after reset", 1000, [&done] { return done; });
    if (completed != release + 2) {
      log_.error("first access after reset completed %llu cycles after the release, expected 2",
                 ull(completed - release));
    }
    apb_.set_gap_max(3);
    body_(*this);
    if (final_checks_) final_checks();
  } catch (const TestAbort& a) {
    log_.error("test stopped: %s", a.why.c_str());
    aborted_ = true;
  }
  summary();
  result_ = log_.errors() == 0 ? 1 : 2;
  finished_ = true;
}

void Harness::wait_cycles(uint64_t n) {
  uint64_t target = now_ + n;
  wake_ = [this, target] { return now_ >= target; };
  deadline_ = UINT64_MAX;
  waiting_for_ = nullptr;
  fiber_.yield();
}

void Harness::wait_until(const char* what, uint64_t timeout, std::function<bool()> condition) {
  if (condition()) return;
  wake_ = std::move(condition);
  deadline_ = now_ + timeout;
  wait_start_ = now_;
  waiting_for_ = what;
  timed_out_ = false;
  fiber_.yield();
  if (timed_out_) throw TestAbort{std::string("waiting for ") + what};
}

uint32_t Harness::read(uint32_t addr, bool check, uint64_t* done_cycle) {
  uint32_t result = 0;
  bool done = false;
  ApbTransfer t;
  t.addr = addr;
  t.done = [this, &result, &done, addr, check, done_cycle](uint32_t data, bool err, bool cut) {
    if (!cut) result = apb_done_read(addr, data, err, check);
    if (done_cycle) *done_cycle = now_;
    done = true;
  };
  apb_.push(t);
  wait_until("APB read", 20000, [&done] { return done; });
  return result;
}

void Harness::write(uint32_t addr, uint32_t data, uint32_t strobe) {
  bool done = false;
  ApbTransfer t;
  t.write = true;
  t.addr = addr;
  t.data = data;
  t.strobe = strobe;
  t.done = [this, &done, addr, data, strobe](uint32_t, bool err, bool cut) {
    if (!cut) apb_done_write(addr, data, strobe, err);
    done = true;
  };
  apb_.push(t);
  wait_until("APB write", 20000, [&done] { return done; });
}

void Harness::post_write(uint32_t addr, uint32_t data) {
  if (hold_posts_) {
    held_posts_.push_back({addr, data});
    return;
  }
  ApbTransfer t;
  t.write = true;
  t.addr = addr;
  t.data = data;
  t.done = [this, addr, data](uint32_t, bool err, bool cut) {
    if (!cut) apb_done_write(addr, data, 0xF, err);
  };
  apb_.push(t);
}

uint32_t Harness::apb_done_read(uint32_t addr, uint32_t data, bool slverr, bool check) {
  if (!model_registers_) return data;
  bool free_read = (addr & 0xFFC) == cbf::reg::kAcqFree;
  if (free_read) {
    read_still_ = ring_still();
    model_.set_ring_still(read_still_);
  }
  cbf::RegisterRead expected = model_.apb_read(addr);
  model_warnings("register read");
  if (!check || unchecked_.count(addr & 0xFFC)) return data;
  if (free_read) check_acq_free(data);
  register_reads_checked_++;
  if (slverr != expected.slverr) {
    log_.error("read 0x%03x: PSLVERR %d, expected %d", addr, int(slverr), int(expected.slverr));
  }
  if ((data ^ expected.data) & expected.check_mask) {
    log_.error("read 0x%03x: 0x%08x, expected 0x%08x (compared bits 0x%08x)", addr, data, expected.data,
               expected.check_mask);
  }
  return data;
}

// FREE and FREE_MIN within the model's ranges, whose bounds are equal while the ring is still
void Harness::check_acq_free(uint32_t data) {
  const cbf::Block::FreeRange& r = model_.last_free_read();
  uint32_t free = data & cbf::reg::kAcqFreeFree;
  uint32_t min = (data & cbf::reg::kAcqFreeMin) >> cbf::reg::kAcqFreeMinShift;
  if (free > 64 || min > free) log_.error("ACQ_FREE 0x%08x: FREE %u, FREE_MIN %u", data, free, min);
  if (free < uint32_t(r.free_low) || free > uint32_t(r.free_high)) {
    log_.error("ACQ_FREE 0x%08x: FREE %u, expected %d to %d", data, free, r.free_low, r.free_high);
  }
  if (min < uint32_t(r.min_low) || min > uint32_t(r.min_high)) {
    log_.error("ACQ_FREE 0x%08x: FREE_MIN %u, expected %d to %d", data, min, r.min_low, r.min_high);
  }
}

void Harness::wait_ring_still(uint64_t timeout) {
  wait_until("the ring still", timeout, [this] { return ring_still(); });
}

Harness::AcqFree Harness::read_acq_free() {
  uint32_t data = read(cbf::reg::kAcqFree);
  return AcqFree{data & cbf::reg::kAcqFreeFree, (data & cbf::reg::kAcqFreeMin) >> cbf::reg::kAcqFreeMinShift,
                 read_still_};
}

void Harness::apb_done_write(uint32_t addr, uint32_t data, uint32_t strobe, bool slverr) {
  if (!model_registers_) return;
  last_ring_event_ = now_;
  bool expected = model_.apb_write(addr, data, uint8_t(strobe));
  model_warnings("register write");
  if (slverr != expected) log_.error("write 0x%03x: PSLVERR %d, expected %d", addr, int(slverr), int(expected));
}

Setup Harness::standard_setup() {
  Setup s;
  if (!load_coefficients(coefficient_file(), &s)) {
    throw TestAbort{"coefficient file '" + coefficient_file() + "' missing or malformed"};
  }
  return s;
}

// 0: always ready; 1: light random stalls; 2: heavy stalls on the address and
// response channels and extra latency
void Harness::backpressure(int level) {
  for (AxiPort* p : {&rf_, &img_}) {
    AxiKnobs& k = p->knobs();
    k = AxiKnobs{};
    if (level <= 0) continue;
    int low = level == 1 ? 70 : 40;
    int data_low = std::max(low, kMinDataPercent);
    k.awready_percent = int(rng_.range(low, 95));
    k.wready_percent = int(rng_.range(data_low, 95));
    k.arready_percent = int(rng_.range(low, 95));
    k.rvalid_percent = int(rng_.range(data_low, 95));
    k.bvalid_percent = int(rng_.range(low, 95));
    k.extra_max = level == 1 ? 16 : 96;
  }
}

void Harness::stream_backpressure() {
  for (AxiPort* p : {&rf_, &img_}) {
    AxiKnobs& k = p->knobs();
    k = AxiKnobs{};
    k.awready_percent = int(rng_.range(80, 95));
    k.wready_percent = int(rng_.range(80, 95));
    k.arready_percent = int(rng_.range(80, 95));
    k.rvalid_percent = int(rng_.range(80, 95));
    k.bvalid_percent = int(rng_.range(80, 95));
    k.extra_max = 16;
  }
}

void Harness::configure(const Setup& s) {
  setup_ = s;
  using namespace cbf::reg;
  write(kAcqBaseLow, uint32_t(s.acq_base));
  write(kAcqBaseHigh, uint32_t(s.acq_base >> 32));
  write(kDescBaseLow, uint32_t(s.desc_base));
  write(kDescBaseHigh, uint32_t(s.desc_base >> 32));
  write(kDescSize, s.desc_size);
  write(kCplBaseLow, uint32_t(s.cpl_base));
  write(kCplBaseHigh, uint32_t(s.cpl_base >> 32));
  write(kCplSize, s.cpl_size);
  write(kAcqLength, s.acq_length);
  write(kIrqEnable, s.irq_enable);
  for (int c = 0; c < num_channels_; c++) {
    int16_t o = c < int(s.offset.size()) ? s.offset[size_t(c)] : 0;
    write(kOffset + 4 * uint32_t(c), uint32_t(o) & 0x3FFF);
  }
  for (int w = 0; w < (num_channels_ + 31) / 32; w++) write(kMask + 4 * uint32_t(w), s.mask[w]);
  for (int j = 0; j < 3; j++) write(kEqCoef + 4 * uint32_t(j), uint32_t(s.eq[j]) & 0xFFF);
  write_coefficients(s.coef);
}

void Harness::write_coefficients(const int16_t coef[cbf::kCoefSets][cbf::kNumTaps]) {
  for (int p = 0; p < cbf::kCoefSets; p++) {
    for (int j = 0; j < cbf::kNumTaps; j++) {
      write(cbf::reg::kInterpCoef + 32 * uint32_t(p) + 4 * uint32_t(j), uint32_t(coef[p][j]) & 0xFFF);
    }
  }
}

void Harness::arm(bool enable) {
  arm_begin(enable);
  arm_finish();
}

void Harness::arm_begin(bool enable) {
  wait_frames();
  write(cbf::reg::kCtrl, (enable ? cbf::reg::kCtrlEnable : 0) | cbf::reg::kCtrlArm);
}

// Arming is complete once STATUS shows ARMED without ARMING in the new epoch. An arming
// that waits for a coefficient set has not yet numbered its epoch.
void Harness::arm_finish() {
  uint32_t epoch = (model_.epoch() + (model_.arming_waits() ? 1 : 0)) & 0xFF;
  const uint32_t bits = cbf::reg::kStatusArmed | cbf::reg::kStatusArming;
  for (int tries = 0;; tries++) {
    uint32_t status = read(cbf::reg::kStatus, false);
    if ((status & bits) == bits) log_.error("STATUS 0x%08x while arming: ARMED and ARMING both set", status);
    if ((status & bits) == cbf::reg::kStatusArmed && ((status >> 8) & 0xFF) == epoch) break;
    if (tries > 2000) throw TestAbort{"STATUS.ARMED after CTRL.ARM"};
    wait_cycles(16);
  }

  // An arming that waited for a coefficient set can finish before the write response of
  // the record that freed the set, and the model learns of that record only then
  if (model_.arming_waits()) {
    if (records_in_flight_ == 0) {
      log_.error("STATUS.ARMED in epoch %u while the older epoch still holds its coefficient set", epoch);
    }
    wait_until("record that frees a coefficient set", 100000, [this] { return !model_.arming_waits(); });
  }
  model_.arm_done();
  read(cbf::reg::kStatus);
}

void Harness::set_enable(bool enable) { write(cbf::reg::kCtrl, enable ? cbf::reg::kCtrlEnable : 0); }

uint16_t Harness::queue(const cbf::EnsembleParams& p, bool irq, uint32_t user) {
  uint8_t bytes[kDescBytes];
  cbf::encode_descriptor(p, irq, user, bytes);
  return queue_raw(bytes);
}

uint16_t Harness::queue_raw(const uint8_t bytes[512]) {
  wait_until("descriptor ring space", 20'000'000,
             [this] { return queued_ < records_.size() + setup_.desc_size - 1; });
  uint64_t addr = setup_.desc_base + uint64_t(desc_tail_) * kDescBytes;
  dram_.write(addr, bytes, kDescBytes);
  model_.memory().write(addr, bytes, kDescBytes);
  cbf::Descriptor d = cbf::parse_descriptor(bytes, num_channels_);
  if (d.valid) {
    ImageRegion r{d.params.image_base, uint64_t(d.params.row_count) * image_row_bytes(d.params), uint16_t(desc_tail_)};
    for (const ImageRegion& o : regions_) {
      if (r.base < o.base + o.bytes && o.base < r.base + r.bytes) {
        log_.error("test: image at 0x%llx overlaps one still in flight", ull(r.base));
      }
    }
    regions_.push_back(r);
  }
  uint16_t index = uint16_t(desc_tail_);
  desc_tail_ = (desc_tail_ + 1) % setup_.desc_size;
  queued_++;
  write(cbf::reg::kDescTail, desc_tail_);
  return index;
}

void Harness::acquire(int count, int rows, int period, const Waveform& wave, bool fill_valid,
                      std::function<void(int)> on_begin) {
  for (int i = 0; i < count; i++) {
    Segment s;
    s.kind = Segment::Kind::kAcquisition;
    s.rows = rows;
    s.frames = std::max(rows, period);
    s.fill_valid = fill_valid;
    s.wave = wave;
    s.seed = rng_.next();
    if (on_begin) s.on_begin = [on_begin, i] { on_begin(i); };
    frames_.append(s);
  }
}

void Harness::idle_frames(int frames, bool valid, bool start) {
  Segment s;
  s.kind = Segment::Kind::kIdle;
  s.frames = frames;
  s.fill_valid = valid;
  s.start_in_fill = start;
  frames_.append(s);
}

void Harness::wait_frames(uint64_t timeout) {
  wait_until("frame plan", timeout, [this] { return frames_.idle(); });
}

void Harness::wait_records(size_t count, uint64_t timeout) {
  wait_until("records", timeout, [this, count] { return records_.size() >= count; });
}

bool Harness::quiet() const { return frames_.idle() && apb_.idle() && rf_.idle() && img_.idle(); }

void Harness::quiesce(uint64_t quiet_cycles, uint64_t timeout) {
  uint64_t since = now_;
  wait_until("quiet ports", timeout, [this, quiet_cycles, &since] {
    if (!quiet()) since = now_;
    return now_ - since >= quiet_cycles;
  });
}

std::vector<uint32_t> Harness::register_list() const {
  std::vector<uint32_t> list;
  for (uint32_t a = 0x000; a <= 0x0B0; a += 4) list.push_back(a);
  list.push_back(0x0FC);
  for (int c = 0; c <= num_channels_ && c < 128; c++) list.push_back(cbf::reg::kOffset + 4 * uint32_t(c));
  list.push_back(0x2FC);
  for (uint32_t a = cbf::reg::kMask; a <= 0x31C; a += 4) list.push_back(a);
  for (uint32_t a = cbf::reg::kInterpCoef; a <= 0x820; a += 4) list.push_back(a);
  list.push_back(0xFFC);
  return list;
}

void Harness::check_registers() {
  for (uint32_t a : register_list()) read(a, true);
  // Unmapped and read-only writes
  write(0x054, 0x12345678);
  write(cbf::reg::kId, 0);
  write(cbf::reg::kCntEnsembles, 7);
  read(cbf::reg::kId);
  read(cbf::reg::kCntEnsembles);
}

void Harness::check_memory() {
  size_t bad = 0;
  uint64_t bytes = 0;
  // Slots are compared over their rows when their ensemble retires; rows past the length
  // may hold padding of the last write burst
  uint64_t ring_end = setup_.acq_base + kNumSlots * kSlotBytes;
  for (const auto& [addr, n] : model_.memory().known_ranges()) {
    if (addr >= setup_.acq_base && addr < ring_end) continue;
    std::vector<uint8_t> actual(n);
    dram_.read(addr, actual.data(), n);
    std::vector<uint8_t> expected(n);
    model_.memory().read(addr, expected.data(), n);
    for (uint64_t i = 0; i < n; i++) {
      bytes++;
      bool written = dram_.known(addr + i);
      if (written && actual[i] == expected[i]) continue;
      if (bad++ < 8) {
        log_.error("memory 0x%llx: 0x%02x%s, expected 0x%02x", ull(addr + i), actual[i],
                   written ? "" : " (never written)", expected[i]);
      }
    }
  }
  if (bad) log_.error("memory: %zu of %llu predicted bytes differ", bad, ull(bytes));
}

void Harness::check_irq() {
  if (!model_.irq_known()) return;
  if (irq_level_ != model_.irq()) log_.error("o_irq %d, expected %d", int(irq_level_), int(model_.irq()));
}

void Harness::notef(const char* format, ...) {
  char line[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(line, sizeof(line), format, args);
  va_end(args);
  notes_.push_back(line);
}

ChannelCounts Harness::channel_counts() const {
  ChannelCounts c;
  c.cycle = now_;
  for (int k = 0; k < kNumChannels; k++) {
    c.rf[k] = rf_.transfers(Channel(k));
    c.img[k] = img_.transfers(Channel(k));
  }
  return c;
}

void Harness::channel_use(const ChannelCounts& from, const ChannelCounts& to, const std::string& label, bool check) {
  static const char* const names[kNumChannels] = {"AW", "W", "B", "AR", "R"};
  if (to.cycle <= from.cycle) {
    log_.error("test: channel use over an empty window (cycles %llu to %llu)", ull(from.cycle), ull(to.cycle));
    return;
  }
  double cycles = double(to.cycle - from.cycle);
  std::string line = label + ": channel use over " + std::to_string(to.cycle - from.cycle) + " cycles:";
  for (int port = 0; port < 2; port++) {
    const uint64_t* a = port == 0 ? from.rf : from.img;
    const uint64_t* b = port == 0 ? to.rf : to.img;
    line += port == 0 ? " rf" : ", img";
    for (int k = 0; k < kNumChannels; k++) {
      double use = double(b[k] - a[k]) / cycles;
      char field[32];
      std::snprintf(field, sizeof(field), " %s %.1f%%", names[k], 100.0 * use);
      line += field;
      if (check && use > kMaxChannelUse) {
        log_.error("%s: %s %s channel used in %.1f%% of %.0f cycles, above %.0f%%", label.c_str(),
                   port == 0 ? "rf" : "img", names[k], 100.0 * use, cycles, 100.0 * kMaxChannelUse);
      }
    }
  }
  line += check ? " (limit " + std::to_string(int(100.0 * kMaxChannelUse + 0.5)) + "%)" : " (not checked)";
  note(line);
}

uint64_t Harness::acquisitions_written(const cbf::Record& r) const {
  uint64_t last = 0;
  for (uint32_t a = 0; a < r.num_angles; a++) {
    uint32_t seq = uint32_t(r.first_seq) + a;
    if (model_.fate(r.epoch, seq) != 'C') continue;
    auto it = slot_written_.find(model_.slot_of(r.epoch, seq));
    if (it != slot_written_.end()) last = std::max(last, it->second);
  }
  return last;
}

void Harness::expect_statuses(size_t first, const std::vector<int>& statuses) {
  for (size_t i = 0; i < statuses.size(); i++) {
    if (first + i >= records_.size()) {
      log_.error("test: record %zu missing", first + i);
      continue;
    }
    unsigned got = records_[first + i].record.status;
    if (int(got) != statuses[i]) {
      log_.error("test: record %zu has status %s, the test meant %s", first + i, status_name(got),
                 status_name(unsigned(statuses[i])));
    }
  }
}

void Harness::core_reset(int cycles, bool start_after) {
  apb_.clear_queue();
  apb_.set_probe_in_reset(true);
  rst_next_ = false;
  model_.core_reset();
  model_warnings("core reset");
  last_ring_event_ = now_ + uint64_t(cycles);
  desc_tail_ = cpl_tail_ = 0;
  queued_ = records_.size();
  regions_.clear();
  image_writes_.clear();
  image_bursts_.clear();
  slot_writes_.clear();
  acq_rows_.clear();
  track_in_acq_ = false;
  track_epoch_ = 0;
  track_seq_ = 0;
  record_beats_.clear();
  record_beat_cycles_.clear();
  slot_written_.clear();
  records_in_flight_ = 0;
  hold_posts_ = false;
  held_posts_.clear();
  // The fiber resumes at now_ + cycles and releases the reset for the edge after
  release_edge_ = now_ + uint64_t(cycles) + 1;
  start_on_release_ = start_after;
  wait_cycles(uint64_t(cycles));
  apb_.set_probe_in_reset(false);

  // The access goes out with the release, so its setup phase is the first cycle out of reset
  bool done = false;
  uint64_t release = now_;
  uint64_t completed = 0;
  ApbTransfer t;
  t.addr = cbf::reg::kId;
  t.done = [this, &done, &completed](uint32_t data, bool err, bool cut) {
    if (!cut) apb_done_read(cbf::reg::kId, data, err, true);
    completed = now_;
    done = true;
  };
  apb_.push(t);
  rst_next_ = true;
  wait_until("first access after core reset", 1000, [&done] { return done; });
  if (completed != release + 2) {
    log_.error("first access after core reset completed %llu cycles after the release, expected 2",
               ull(completed - release));
  }
  read(cbf::reg::kStatus);
  read(cbf::reg::kAcqLength);
}

void Harness::frame_reset(int frames) {
  // The access after the reset goes out on the core edge that first samples the release.
  // A release too close to a core edge to tell which one samples it gets one more reset frame.
  int length = frames;
  uint64_t release_frame = frame_edges_ + uint64_t(length) + 1;
  uint64_t release_core = 0;
  bool known = first_core_edge_after(release_frame, &release_core);
  if (!known) {
    length++;
    release_frame++;
    known = first_core_edge_after(release_frame, &release_core);
    log_.info("frame reset stretched to %d frames, the release after %d is too close to a core edge", length,
              frames);
  }
  if (!known) {
    log_.error("harness: frame clock phase unknown at the frame reset (%lld to %lld after core cycle %llu)",
               static_cast<long long>(phase_low_), static_cast<long long>(phase_high_), ull(frame_edge_core_));
  }

  frames_.clear();
  Segment reset;
  reset.kind = Segment::Kind::kReset;
  reset.frames = length;
  reset.start_in_fill = true;  // frames arriving during the reset are ignored
  frames_.append(reset);
  // A start in the frame that the domain refuses as it leaves reset, and another in the
  // first frame it takes, while disarmed
  idle_frames(1, true, true);
  idle_frames(3, true, true);

  // Record hand-backs wait, so the APB port is free when the reset ends
  hold_posts_ = true;
  apb_.set_gap_max(0);
  wait_until("frame reset", 100000, [this, release_core] { return now_ + 1 >= release_core; });
  if (!apb_.idle()) log_.error("test: APB busy at the end of the frame reset");

  // Setup phase on the first core edge that sees the reset released
  uint64_t release = now_;
  uint64_t completed = 0;
  bool done = false;
  ApbTransfer t;
  t.addr = cbf::reg::kStatus;
  t.done = [this, &done, &completed](uint32_t data, bool err, bool cut) {
    if (!cut) apb_done_read(cbf::reg::kStatus, data, err, true);
    completed = now_;
    done = true;
  };
  apb_.push(t);
  wait_until("first access after frame reset", 1000, [&done] { return done; });
  apb_.set_gap_max(3);
  hold_posts_ = false;
  for (const auto& [addr, data] : held_posts_) post_write(addr, data);
  held_posts_.clear();
  if (completed != release + 2) {
    log_.error("first access after frame reset completed %llu cycles after it was driven, expected 2",
               ull(completed - release));
  }

  // The release edge falls after core edge `release`, or on it when the two clocks tie
  if (released_frame_ != release_frame) {
    log_.error("harness: frame reset released by frame edge %llu, expected %llu", ull(released_frame_),
               ull(release_frame));
  } else if (released_core_ + 1 < release || released_core_ > release) {
    log_.error("harness: frame reset released after core cycle %llu, the access was timed for %llu",
               ull(released_core_), ull(release));
  }
}

// First core edge that samples what frame edge number `frame_edge` drives, when the
// phase between the clocks is known to within one core cycle
bool Harness::first_core_edge_after(uint64_t frame_edge, uint64_t* core_edge) const {
  if (frame_edges_ == 0 || frame_edge < frame_edges_) return false;
  int64_t ahead = kFramePeriod * int64_t(frame_edge - frame_edges_);
  // A frame edge that ties with a core edge is sampled by the next one
  uint64_t first = frame_edge_core_ + uint64_t((phase_low_ + ahead) / kCorePeriod) + 1;
  uint64_t last = frame_edge_core_ + uint64_t((phase_high_ + ahead) / kCorePeriod) + 1;
  *core_edge = first;
  return first == last;
}

// Simulator side

uint64_t Harness::progress() const {
  return std::max({rf_.last_activity(), img_.last_activity(), apb_.last_activity(), last_frame_cycle_});
}

int Harness::core_cycle(const uint32_t* apb_out, const AxiOut& rf, const AxiOut& img) {
  now_++;
  bool in_reset = !rst_level_;
  int reset_edge = 0;
  if (in_reset) {
    reset_edge = reset_edges_++;
  } else {
    reset_edges_ = 0;
  }
  irq_level_ = apb_out[3] != 0;
  if (in_reset && reset_edge >= 1 && irq_level_ && !irq_reset_reported_) {
    irq_reset_reported_ = true;
    log_.error("o_irq high during core reset");
  }

  rf_.cycle(now_, in_reset, reset_edge, rf);
  img_.cycle(now_, in_reset, reset_edge, img);
  apb_.sample(now_, in_reset, reset_edge, apb_out[0], apb_out[1] != 0, apb_out[2] != 0);

  if (!finished_ && fiber_.started() && !fiber_.done()) {
    bool run = false;
    if (wake_ && wake_()) {
      run = true;
    } else if (now_ >= deadline_) {
      log_.error("timeout after %llu cycles waiting for %s", ull(now_ - wait_start_), waiting_for_);
      timed_out_ = true;
      run = true;
    } else if (waiting_for_ && now_ - progress() > watchdog_) {
      log_.error("watchdog: no transfer on any port for %llu cycles while waiting for %s", ull(watchdog_),
                 waiting_for_);
      timed_out_ = true;
      run = true;
    }
    if (run) {
      wake_ = nullptr;
      fiber_.resume();
    }
  }

  apb_.drive(!rst_next_);
  rst_level_ = rst_next_;
  if (finished_) return result_;
  return 0;
}

Frame Harness::frame_cycle() {
  // This edge lies after core edge now_ and no later than the next one. A tie can go either
  // way, so both ends are kept. Should the clocks ever disagree with the periods, the phase
  // starts over, and the checks in frame_reset() catch a wrong estimate.
  int64_t low = 0;
  int64_t high = kCorePeriod;
  if (frame_edges_ > 0) {
    int64_t moved = kFramePeriod - kCorePeriod * int64_t(now_ - frame_edge_core_);
    if (phase_low_ + moved <= high && phase_high_ + moved >= low) {
      low = std::max(low, phase_low_ + moved);
      high = std::min(high, phase_high_ + moved);
    }
  }
  frame_edges_++;
  frame_edge_core_ = now_;
  phase_low_ = low;
  phase_high_ = high;

  Frame f = frames_.next();
  // A frame edge lies between core edges now_ and now_ + 1, and the next one 7.7 core
  // cycles later, so that next edge is the first after the release edge
  if (start_on_release_ && f.rst_n && now_ + 7 >= release_edge_) {
    start_on_release_ = false;
    start_frame_cycle_ = now_;
    f.valid = true;
    f.start = true;
  }
  if (!f.rst_n) {
    if (!frame_rst_driven_) {
      model_.frame_reset();
      model_warnings("frame reset");
      track_in_acq_ = false;
    }
    frame_rst_driven_ = true;
    last_ring_event_ = now_;
    return f;
  }
  if (frame_rst_driven_) {
    // The frame domain takes its reset one frame cycle after the pin, so it refuses
    // the frame of the first edge that samples the release too
    frame_rst_driven_ = false;
    released_frame_ = frame_edges_;
    released_core_ = now_;
    return f;
  }
  model_.frame(f.valid, f.start, frames_.data());
  model_warnings("frame");
  if (f.valid && f.start) last_ring_event_ = now_;
  track_frame(f.valid, f.start);
  if (f.valid) last_frame_cycle_ = now_;
  return f;
}

void Harness::track_frame(bool valid, bool start) {
  uint32_t epoch = model_.epoch();
  if (epoch != track_epoch_) {
    track_epoch_ = epoch;
    track_seq_ = 0;
    track_in_acq_ = false;
  }
  if (!model_.armed() || !valid) {
    track_in_acq_ = false;
    return;
  }
  int length = model_.capture_length(epoch);
  if (length == 0) log_.error("harness: epoch %u armed without capture settings in the model", epoch);
  if (start) {
    track_key_ = {epoch, track_seq_++};
    acq_rows_[track_key_] = 1;
    track_in_acq_ = true;
  } else if (track_in_acq_) {
    acq_rows_[track_key_]++;
  }
  if (track_in_acq_ && acq_rows_[track_key_] >= length) track_in_acq_ = false;
}

// Memory-side checks

bool Harness::in_cpl_ring(uint64_t addr) const {
  return setup_.cpl_size > 0 && addr >= setup_.cpl_base &&
         addr < setup_.cpl_base + uint64_t(setup_.cpl_size) * kRecordBytes;
}

const Harness::ImageRegion* Harness::region_of(uint64_t addr) const {
  for (const ImageRegion& r : regions_) {
    if (addr >= r.base && addr < r.base + r.bytes) return &r;
  }
  return nullptr;
}

void Harness::notify(const char* kind, AxiPort& port, const Burst& b, uint64_t addr) {
  if (observer_) observer_(PortEvent{kind, &port == &rf_, &b, addr, now_});
}

void Harness::aw_accepted(AxiPort& port, const Burst& b) {
  notify("aw", port, b, b.addr);
  if (&port == &img_ && in_cpl_ring(b.addr)) model_.set_records_in_flight(++records_in_flight_);
  if (!address_checks_) return;
  if (&port == &img_) {
    if (const ImageRegion* r = region_of(b.addr)) image_bursts_[r->desc_index]++;
    return;
  }
  uint64_t end = setup_.acq_base + kNumSlots * kSlotBytes;
  if (b.addr < setup_.acq_base || b.addr >= end) {
    log_.error("rf: capture write at 0x%llx outside the acquisition ring", ull(b.addr));
    return;
  }
  int slot = int((b.addr - setup_.acq_base) / kSlotBytes);
  uint64_t offset = (b.addr - setup_.acq_base) % kSlotBytes;
  if (offset + uint64_t(b.beats) * kBeatBytes > 4096ull * uint64_t(row_bytes_)) {
    log_.error("rf: capture write at 0x%llx past row 4095 of slot %d", ull(b.addr), slot);
  }
  slot_writes_[slot]++;
}

void Harness::w_written(AxiPort& port, const Burst& b, uint64_t addr, const uint8_t* bytes) {
  notify("w", port, b, addr);
  if (&port != &img_ || !address_checks_) return;
  if (in_cpl_ring(addr)) {
    record_beats_[addr].assign(bytes, bytes + kRecordBytes);
    record_beat_cycles_[addr] = now_;
    // A record never goes out before the last image write response of its ensemble
    uint16_t index = uint16_t(bytes[4] | bytes[5] << 8);
    auto it = image_bursts_.find(index);
    if (it != image_bursts_.end() && it->second > 0) {
      log_.error("img: record of descriptor %u written with %d of its image bursts awaiting a response", index,
                 it->second);
    }
    return;
  }
  if (region_of(addr)) {
    if (++image_writes_[addr] == 2) log_.error("img: image beat at 0x%llx written twice", ull(addr));
    return;
  }
  log_.error("img: write at 0x%llx outside every queued image and the completion ring", ull(addr));
}

void Harness::b_done(AxiPort& port, const Burst& b) {
  notify("b", port, b, b.addr);
  if (&port == &rf_) {
    if (b.addr >= setup_.acq_base) {
      int slot = int((b.addr - setup_.acq_base) / kSlotBytes);
      auto it = slot_writes_.find(slot);
      if (it != slot_writes_.end() && it->second > 0) it->second--;
      slot_written_[slot] = now_;
    }
    return;
  }
  if (in_cpl_ring(b.addr) && records_in_flight_ > 0) model_.set_records_in_flight(--records_in_flight_);
  if (in_cpl_ring(b.addr)) last_ring_event_ = now_;
  if (!address_checks_) return;
  if (!in_cpl_ring(b.addr)) {
    if (const ImageRegion* r = region_of(b.addr)) {
      auto it = image_bursts_.find(r->desc_index);
      if (it != image_bursts_.end() && it->second > 0) it->second--;
    }
    return;
  }
  if (b.beats != 1) log_.error("img: record write of %d beats at 0x%llx", b.beats, ull(b.addr));
  auto beat = record_beats_.find(b.addr);
  if (beat == record_beats_.end()) {
    log_.error("img: record write response at 0x%llx without its data beat", ull(b.addr));
    return;
  }
  std::vector<uint8_t> bytes = beat->second;
  record_beats_.erase(beat);
  if (b.error) {
    log_.info("record write at 0x%llx answered with an error", ull(b.addr));
    on_record(b.addr, bytes.data(), true);
    return;
  }
  uint8_t stored[kRecordBytes];
  dram_.read(b.addr, stored, kRecordBytes);
  on_record(b.addr, stored, false);
}

void Harness::r_beat(AxiPort& port, const Burst& b) {
  notify("r", port, b, b.addr + uint64_t(b.done) * kBeatBytes);
}

void Harness::ar_accepted(AxiPort& port, const Burst& b) {
  notify("ar", port, b, b.addr);
  if (!address_checks_) return;
  if (&port == &img_) {
    uint64_t end = setup_.desc_base + uint64_t(setup_.desc_size) * kDescBytes;
    if (b.addr < setup_.desc_base || b.addr + uint64_t(b.beats) * kBeatBytes > end) {
      log_.error("img: read at 0x%llx outside the descriptor ring", ull(b.addr));
    }
    return;
  }
  uint64_t end = setup_.acq_base + kNumSlots * kSlotBytes;
  if (b.addr < setup_.acq_base || b.addr >= end) {
    log_.error("rf: read at 0x%llx outside the acquisition ring", ull(b.addr));
    return;
  }
  int slot = int((b.addr - setup_.acq_base) / kSlotBytes);
  auto it = slot_writes_.find(slot);
  if (it != slot_writes_.end() && it->second > 0) {
    log_.error("rf: read at 0x%llx of slot %d with %d capture writes awaiting their response", ull(b.addr),
               slot, it->second);
  }
}

void Harness::on_record(uint64_t addr, const uint8_t* bytes, bool failed) {
  cbf::Record seen = cbf::unpack_record(bytes);
  cbf::RecordResult res;
  bool ok = model_.retire_next(&seen, &res);
  model_warnings("record");
  if (!ok) {
    log_.error("record at 0x%llx (ensemble %u, desc %u, epoch %u, seq %u, angles %u, status %s, dropped 0x%x) "
               "while the model has no ensemble due",
               ull(addr), seen.ensemble, seen.desc_index, seen.epoch, seen.first_seq, seen.num_angles,
               status_name(seen.status), seen.dropped_mask);
    return;
  }
  const cbf::Record& e = res.record;
  log_.info("record %u%s: desc %u epoch %u seq %u angles %u status %s dropped 0x%x saturated %u cycles %u%s%s",
            seen.ensemble, failed ? " (write failed)" : "", seen.desc_index, seen.epoch, seen.first_seq, seen.num_angles,
            status_name(seen.status), seen.dropped_mask, seen.saturated, seen.cycles,
            res.note.empty() ? "" : ", model: ", res.note.c_str());
  if (addr != res.address) log_.error("record written at 0x%llx, expected 0x%llx", ull(addr), ull(res.address));
  if (failed && res.written) {
    log_.error("record of ensemble %u got an error response the model did not expect", e.ensemble);
  }
  if (!failed && !res.written) {
    log_.error("record of ensemble %u written, the model expected its write to fail", e.ensemble);
  }
  auto field = [this, &e](const char* name, uint64_t got, uint64_t want) {
    if (got != want) {
      log_.error("record of ensemble %u: %s %llu, expected %llu", e.ensemble, name, ull(got), ull(want));
    }
  };
  field("ensemble", seen.ensemble, e.ensemble);
  field("descriptor index", seen.desc_index, e.desc_index);
  field("epoch", seen.epoch, e.epoch);
  field("NUM_ANGLES", seen.num_angles, e.num_angles);
  field("first sequence number", seen.first_seq, e.first_seq);
  field("status", seen.status, e.status);
  field("dropped mask", seen.dropped_mask, e.dropped_mask);
  if (res.saturated_known) field("saturated", seen.saturated, e.saturated);
  field("USER", seen.user, e.user);
  uint32_t w1 = uint32_t(bytes[4]) | uint32_t(bytes[5]) << 8 | uint32_t(bytes[6]) << 16 | uint32_t(bytes[7]) << 24;
  uint32_t w2 = uint32_t(bytes[8]) | uint32_t(bytes[9]) << 8 | uint32_t(bytes[10]) << 16 | uint32_t(bytes[11]) << 24;
  if ((w1 & 0xC0000000u) || (w2 & 0xFFF00000u)) log_.error("record of ensemble %u: reserved bits set", e.ensemble);
  for (int i = 28; i < kRecordBytes; i++) {
    if (bytes[i] != 0) {
      log_.error("record of ensemble %u: byte %d is 0x%02x, words 7 to 15 must be 0", e.ensemble, i, bytes[i]);
      break;
    }
  }
  check_image(res, e.status);
  check_slots(e);
  RecordSeen r;
  r.record = seen;
  r.cycle = now_;
  r.channels = channel_counts();
  auto beat_cycle = record_beat_cycles_.find(addr);
  if (beat_cycle != record_beat_cycles_.end()) r.data_cycle = beat_cycle->second;
  r.image_checked = res.image_written;
  r.write_failed = failed;
  records_.push_back(r);
  if (failed) return;

  // Software reads the record and hands the entry back
  uint32_t index = uint32_t((addr - setup_.cpl_base) / kRecordBytes);
  cpl_tail_ = (index + 1) % setup_.cpl_size;
  post_write(cbf::reg::kCplTail, cpl_tail_);
}

void Harness::check_image(const cbf::RecordResult& res, uint8_t status) {
  if (status == cbf::kStatusInvalid) return;
  const int columns = res.image_columns;
  uint64_t bytes = uint64_t(res.image_rows) * uint64_t(columns) * 2;
  int want = (status == cbf::kStatusOk || status == cbf::kStatusDropped) ? 1 : 0;
  bool partial = status == cbf::kStatusRfReadErr || status == cbf::kStatusImgWriteErr;
  size_t bad_counts = 0;
  for (uint64_t a = res.image_base; a < res.image_base + bytes; a += kBeatBytes) {
    auto it = image_writes_.find(a);
    int n = it == image_writes_.end() ? 0 : it->second;
    if (it != image_writes_.end()) image_writes_.erase(it);
    if (partial ? n > 1 : n != want) {
      if (bad_counts++ < 4) {
        log_.error("image of ensemble %u: beat at 0x%llx written %d times, expected %d%s", res.record.ensemble,
                   ull(a), n, want, partial ? " at most" : "");
      }
    }
  }
  if (bad_counts > 4) log_.error("image of ensemble %u: %zu beats with a wrong write count", res.record.ensemble, bad_counts);
  for (auto it = regions_.begin(); it != regions_.end(); ++it) {
    if (it->base == res.image_base) {
      image_bursts_.erase(it->desc_index);
      regions_.erase(it);
      break;
    }
  }

  if (!res.image_written) return;
  size_t bad = 0;
  std::vector<uint8_t> actual(bytes);
  dram_.read(res.image_base, actual.data(), bytes);
  for (int i = 0; i < res.image_rows; i++) {
    for (int c = 0; c < columns; c++) {
      size_t k = size_t(i) * size_t(columns) + size_t(c);
      int16_t got = int16_t(uint16_t(actual[2 * k] | actual[2 * k + 1] << 8));
      int16_t want_pixel = res.image[k];
      bool written = dram_.known(res.image_base + 2 * k);
      if (written && got == want_pixel) continue;
      if (bad++ < 8) {
        log_.error("ensemble %u pixel row %d column %d: %d%s, expected %d", res.record.ensemble, i, c, got,
                   written ? "" : " (never written)", want_pixel);
      }
    }
  }
  pixels_checked_ += uint64_t(res.image_rows) * uint64_t(columns);
  if (bad) log_.error("ensemble %u: %zu of %d pixels differ", res.record.ensemble, bad, res.image_rows * columns);
}

void Harness::check_slots(const cbf::Record& r) {
  for (uint32_t a = 0; a < r.num_angles; a++) {
    uint32_t seq = uint32_t(r.first_seq) + a;
    if (model_.fate(r.epoch, seq) != 'C') continue;
    int slot = model_.slot_of(r.epoch, seq);
    auto it = acq_rows_.find({r.epoch, seq});
    if (it == acq_rows_.end()) {
      log_.error("harness: no row count for acquisition %u/%u", r.epoch, seq);
      continue;
    }
    uint64_t base = slot_address(slot);
    uint64_t n = uint64_t(it->second) * uint64_t(row_bytes_);
    std::vector<uint8_t> actual(n);
    dram_.read(base, actual.data(), n);
    uint64_t first = 0;
    size_t bad = model_.memory().compare(base, actual.data(), n, &first);
    for (int row = 0; row < it->second && bad == 0; row++) {
      if (!dram_.known(base + uint64_t(row) * uint64_t(row_bytes_))) {
        bad = 1;
        first = base + uint64_t(row) * uint64_t(row_bytes_);
      }
    }
    slot_bytes_checked_ += n;
    if (bad) {
      uint64_t offset = first - base;
      log_.error("acquisition %u/%u in slot %d: %zu bytes differ, first at row %llu channel %llu", r.epoch, seq,
                 slot, bad, ull(offset / uint64_t(row_bytes_)), ull((offset % uint64_t(row_bytes_)) / 2));
    }
  }
}

void Harness::model_warnings(const char* where) {
  for (const std::string& w : model_.take_warnings()) log_.error("model at %s: %s", where, w.c_str());
}

void Harness::final_checks() {
  quiesce();
  check_registers();
  check_irq();
  check_memory();
  cbf::RecordResult res;
  while (model_.retire_next(nullptr, &res)) {
    log_.error("no record from the block for ensemble %u (expected status %s)", res.record.ensemble,
               status_name(res.record.status));
  }
  model_.take_warnings();
}

void Harness::summary() {
  for (const std::string& n : notes_) std::printf("%s\n", n.c_str());
  std::printf(
      "%s: %s (%s, seed %llu): %zu records, %llu pixels, %llu slot bytes, %llu register reads checked, "
      "%llu cycles, %llu errors\n",
      test_name().c_str(), log_.errors() == 0 ? "PASS" : "FAIL", small() ? "small" : "full", ull(seed_),
      records_.size(), ull(pixels_checked_), ull(slot_bytes_checked_), ull(register_reads_checked_), ull(now_),
      ull(log_.errors()));
  std::fflush(stdout);
}

// Checks and descriptor helpers

void expect_arming_status(Harness& h, uint32_t bits, uint32_t epoch, const char* when, bool check) {
  using namespace cbf::reg;
  uint32_t status = h.read(kStatus, check);
  if ((status & (kStatusArmed | kStatusArming)) != bits || ((status >> 8) & 0xFF) != (epoch & 0xFF)) {
    h.log().error("STATUS 0x%08x %s: expected ARMED/ARMING 0x%x in epoch %u", status, when, bits, epoch);
  }
}

void expect_record(Harness& h, size_t index, uint32_t epoch, uint32_t first_seq, int status, bool write_failed) {
  if (index >= h.records().size()) {
    h.log().error("test: record %zu missing", index);
    return;
  }
  const RecordSeen& seen = h.records()[index];
  const cbf::Record& r = seen.record;
  bool image = status == cbf::kStatusOk;
  if (r.epoch != (epoch & 0xFF) || r.first_seq != first_seq || r.status != status ||
      seen.write_failed != write_failed || seen.image_checked != image) {
    h.log().error("record %zu: epoch %u, first number %u, status %u%s%s; expected epoch %u, number %u, status %d%s%s",
                  index, r.epoch, r.first_seq, r.status, seen.write_failed ? ", write failed" : "",
                  seen.image_checked ? ", image compared" : "", epoch & 0xFF, first_seq, status,
                  write_failed ? ", write failed" : "", image ? ", image compared" : "");
  }
}

void perturbed_coefficients(const Setup& s, Rng& rng, int spread, int16_t (&table)[cbf::kCoefSets][cbf::kNumTaps]) {
  for (int p = 0; p < cbf::kCoefSets; p++) {
    for (int j = 0; j < cbf::kNumTaps; j++) {
      int64_t v = s.coef[p][j] + rng.range(-spread, spread);
      table[p][j] = int16_t(std::clamp<int64_t>(v, -2048, 2047));
    }
  }
}

Perf read_perf(Harness& h, uint64_t* cycles_done) {
  using namespace cbf::reg;
  return Perf{h.read(kPerfCycles, false, cycles_done), h.read(kPerfBusy, false), h.read(kPerfStarved, false),
              h.read(kPerfAngles, false), h.read(kPerfStallRows, false), h.read(kPerfStallOut, false),
              h.read(kPerfStallDelay, false), h.read(kPerfIdle, false)};
}

cbf::EnsembleParams default_params(int num_angles, uint64_t image_base) {
  cbf::EnsembleParams p{};
  p.num_angles = num_angles;
  for (int a = 0; a < 32; a++) {
    p.sin_code[a] = 0;
    p.cos_code[a] = 1 << 22;
  }
  p.k = 6144;     // 1.5
  p.fnum = 24;    // 1.5
  p.t0 = 0;
  p.first_row = 0;
  p.row_count = 64;
  p.out_shift = 2;
  p.image_base = image_base;
  hann_window(p);
  return p;
}

cbf::EnsembleParams angle_params(uint64_t image_base, const std::vector<double>& degrees, int rows, int out_shift) {
  cbf::EnsembleParams p = default_params(int(degrees.size()), image_base);
  for (size_t a = 0; a < degrees.size(); a++) set_angle(p, int(a), degrees[a]);
  p.row_count = rows;
  p.out_shift = out_shift;
  return p;
}

cbf::EnsembleParams fan_params(uint64_t image_base, int num_angles, int rows, double first_degrees,
                               double step_degrees, int out_shift) {
  std::vector<double> degrees;
  for (int a = 0; a < num_angles; a++) degrees.push_back(first_degrees + step_degrees * a);
  return angle_params(image_base, degrees, rows, out_shift);
}

cbf::EnsembleParams eight_angle_params(uint64_t image_base, int rows) {
  // Alternating large and small angles shortens the stalls at angle changes
  static const double angles[8] = {-20.0, 20.0, -5.0, 5.0, -15.0, 15.0, -10.0, 10.0};
  cbf::EnsembleParams p = default_params(8, image_base);
  for (int a = 0; a < 8; a++) set_angle(p, a, angles[a]);
  p.k = 4 << 12;  // 4.0
  p.fnum = 16;    // 1.0
  p.row_count = rows;
  p.out_shift = 4;
  return p;
}

void set_angle(cbf::EnsembleParams& p, int angle, double degrees) {
  double r = degrees * M_PI / 180.0;
  p.sin_code[angle] = int32_t(std::lround(std::sin(r) * double(1 << 22)));
  p.cos_code[angle] = int32_t(std::lround(std::cos(r) * double(1 << 22)));
}

void hann_window(cbf::EnsembleParams& p) {
  for (int j = 0; j < 64; j++) {
    double s = std::sin(M_PI * (j + 0.5) / 64.0);
    p.window[j] = uint16_t(std::lround(1023.0 * s * s));
  }
}

// One comment line, the stored phases H[0] to H[32] of six taps each, then c0 c1 c2
bool load_coefficients(const std::string& path, Setup* s) {
  std::ifstream in(path);
  if (!in) return false;
  std::vector<std::vector<int>> rows;
  std::string line;
  while (std::getline(in, line)) {
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    std::vector<int> v;
    int x;
    while (fields >> x) v.push_back(x);
    if (!fields.eof()) return false;
    if (!v.empty()) rows.push_back(v);
  }
  if (rows.size() != size_t(cbf::kCoefSets) + 1) return false;
  for (int p = 0; p < cbf::kCoefSets; p++) {
    if (rows[size_t(p)].size() != size_t(cbf::kNumTaps)) return false;
    for (int j = 0; j < cbf::kNumTaps; j++) {
      int v = rows[size_t(p)][size_t(j)];
      if (v < -2048 || v > 2047) return false;
      s->coef[p][j] = int16_t(v);
    }
  }
  const std::vector<int>& eq = rows.back();
  if (eq.size() != 3) return false;
  for (int j = 0; j < 3; j++) {
    if (eq[size_t(j)] < -2048 || eq[size_t(j)] > 2047) return false;
    s->eq[j] = int16_t(eq[size_t(j)]);
  }
  return true;
}

}  // namespace top

// Simulator entry points

namespace {

std::unique_ptr<top::Harness> harness;
std::string coefficient_path;
std::string selected_test;

std::map<std::string, top::TestBody>& registry() {
  static std::map<std::string, top::TestBody> tests;
  return tests;
}

// DPI gives C no access to plusargs, and the gate-level run builds this file without
// Verilator's headers, so +test=NAME is read from the process's own arguments.
std::string test_plusarg() {
  std::ifstream in("/proc/self/cmdline");
  std::string arg;
  while (std::getline(in, arg, '\0')) {
    if (arg.rfind("+test=", 0) == 0) return arg.substr(6);
  }
  return "";
}

void unpack_port(const int* ctl, const svBitVecVal* wdata, const svBitVecVal* wstrb, top::AxiOut* o) {
  o->awvalid = ctl[0] != 0;
  o->awaddr = uint64_t(uint32_t(ctl[1])) | uint64_t(uint32_t(ctl[2])) << 32;
  o->awid = uint32_t(ctl[3]);
  o->awlen = uint32_t(ctl[4]);
  o->awsize = uint32_t(ctl[5]);
  o->awburst = uint32_t(ctl[6]);
  o->awlock = uint32_t(ctl[7]);
  o->awcache = uint32_t(ctl[8]);
  o->awprot = uint32_t(ctl[9]);
  o->awqos = uint32_t(ctl[10]);
  o->wvalid = ctl[11] != 0;
  o->wlast = ctl[12] != 0;
  o->bready = ctl[13] != 0;
  o->arvalid = ctl[14] != 0;
  o->araddr = uint64_t(uint32_t(ctl[15])) | uint64_t(uint32_t(ctl[16])) << 32;
  o->arid = uint32_t(ctl[17]);
  o->arlen = uint32_t(ctl[18]);
  o->arsize = uint32_t(ctl[19]);
  o->arburst = uint32_t(ctl[20]);
  o->arlock = uint32_t(ctl[21]);
  o->arcache = uint32_t(ctl[22]);
  o->arprot = uint32_t(ctl[23]);
  o->arqos = uint32_t(ctl[24]);
  o->rready = ctl[25] != 0;
  for (int i = 0; i < top::kBeatWords; i++) o->wdata[i] = wdata[i];
  o->wstrb = uint64_t(wstrb[0]) | uint64_t(wstrb[1]) << 32;
}

void pack_port(const top::AxiIn& d, int* ctl, svBitVecVal* rdata) {
  ctl[0] = d.awready;
  ctl[1] = d.wready;
  ctl[2] = d.bvalid;
  ctl[3] = int(d.bresp);
  ctl[4] = d.arready;
  ctl[5] = d.rvalid;
  ctl[6] = int(d.rresp);
  ctl[7] = d.rlast;
  for (int i = 0; i < top::kBeatWords; i++) rdata[i] = d.rdata[i];
}

}  // namespace

namespace top {
const std::string& coefficient_file() { return coefficient_path; }
const std::string& test_name() { return selected_test; }
TestRegistration::TestRegistration(const char* name, TestBody body) { registry()[name] = body; }
}  // namespace top

// The test runner's wall-clock limit ends a run with SIGTERM; say where it stood
static void report_wall_limit(int signal_number) {
  char line[96];
  unsigned long long cycle = harness ? harness->cycle() : 0;
  int length = std::snprintf(line, sizeof line, "tb_top: stopped by signal %d at cycle %llu\n", signal_number, cycle);
  if (length > 0) {
    [[maybe_unused]] ssize_t written = write(STDERR_FILENO, line, size_t(length));
  }
  _exit(128 + signal_number);
}

extern "C" void top_init(int num_channels, int num_depths, int seed, const char* coef_path) {
  coefficient_path = coef_path ? coef_path : "";
  std::signal(SIGTERM, report_wall_limit);

  // Test named by +test, or the only one linked in
  const auto& tests = registry();
  selected_test = test_plusarg();
  if (selected_test.empty() && tests.size() == 1) selected_test = tests.begin()->first;
  auto test = tests.find(selected_test);
  if (test == tests.end()) {
    std::string names;
    for (const auto& entry : tests) names += " " + entry.first;
    std::fprintf(stderr, "tb_top: no test \"%s\"; give +test=NAME, one of:%s\n", selected_test.c_str(),
                 names.c_str());
    std::exit(1);
  }

  harness = std::make_unique<top::Harness>(num_channels, num_depths, uint64_t(seed));
  harness->start(test->second);
}

extern "C" int top_core(const int* apb_out, const int* rf_ctl, const svBitVecVal* rf_wdata,
                        const svBitVecVal* rf_wstrb, const int* img_ctl, const svBitVecVal* img_wdata,
                        const svBitVecVal* img_wstrb, int* ctl, int* rf_in, svBitVecVal* rf_rdata, int* img_in,
                        svBitVecVal* img_rdata) {
  top::AxiOut rf, img;
  unpack_port(rf_ctl, rf_wdata, rf_wstrb, &rf);
  unpack_port(img_ctl, img_wdata, img_wstrb, &img);
  uint32_t apb[4];
  for (int i = 0; i < 4; i++) apb[i] = uint32_t(apb_out[i]);
  int result = harness->core_cycle(apb, rf, img);
  const top::ApbPins& p = harness->apb_pins();
  ctl[0] = harness->core_reset_driven() ? 0 : 1;
  ctl[1] = p.psel;
  ctl[2] = p.penable;
  ctl[3] = p.pwrite;
  ctl[4] = int(p.paddr);
  ctl[5] = int(p.pwdata);
  ctl[6] = int(p.pstrb);
  ctl[7] = int(p.pprot);
  pack_port(harness->rf_drive(), rf_in, rf_rdata);
  pack_port(harness->img_drive(), img_in, img_rdata);
  return result;
}

extern "C" void top_frame(int* ctl, svBitVecVal* data) {
  top::Frame f = harness->frame_cycle();
  ctl[0] = f.rst_n;
  ctl[1] = f.valid;
  ctl[2] = f.start;
  int nc = harness->num_channels();
  int words = (nc * 14 + 31) / 32;
  for (int i = 0; i < words; i++) data[i] = 0;
  const int16_t* d = harness->frame_data();
  for (int c = 0; c < nc; c++) {
    uint32_t v = uint32_t(uint16_t(d[c])) & 0x3FFF;
    int bit = 14 * c;
    data[bit / 32] |= v << (bit % 32);
    if (bit % 32 > 18) data[bit / 32 + 1] |= v >> (32 - bit % 32);
  }
}
