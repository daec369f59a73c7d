// Colonia-BF transaction-level model of the whole block at its ports

#include "cbf_block.h"

#include <algorithm>
#include <cstring>

namespace cbf {

namespace {

constexpr uint64_t kSlotBytes = 1ull << 20;
constexpr int kNumSlots = 64;
constexpr int kDescBytes = 512;
constexpr int kRecordBytes = 64;

uint32_t le32(const uint8_t* p) {
  return uint32_t(p[0]) | uint32_t(p[1]) << 8 | uint32_t(p[2]) << 16 | uint32_t(p[3]) << 24;
}

void put32(uint8_t* p, uint32_t v) {
  for (int i = 0; i < 4; i++) p[i] = uint8_t(v >> (8 * i));
}

bool single_bit(uint8_t v) { return v != 0 && (v & (v - 1)) == 0; }

uint8_t lowest_bit(uint8_t v) { return uint8_t(v & (~v + 1)); }

}  // namespace

// Memory

Memory::Page* Memory::page(uint64_t addr, bool create) {
  uint64_t key = addr / kPage;
  auto it = pages_.find(key);
  if (it != pages_.end()) return it->second.get();
  if (!create) return nullptr;
  auto p = std::make_unique<Page>();
  std::memset(p->data, 0, sizeof(p->data));
  std::memset(p->known, 0, sizeof(p->known));
  Page* raw = p.get();
  pages_.emplace(key, std::move(p));
  return raw;
}

const Memory::Page* Memory::page(uint64_t addr) const {
  auto it = pages_.find(addr / kPage);
  return it == pages_.end() ? nullptr : it->second.get();
}

void Memory::write(uint64_t addr, const uint8_t* data, size_t n) {
  for (size_t i = 0; i < n; i++) {
    Page* p = page(addr + i, true);
    p->data[(addr + i) % kPage] = data[i];
    p->known[(addr + i) % kPage] = 1;
  }
}

void Memory::read(uint64_t addr, uint8_t* data, size_t n) const {
  for (size_t i = 0; i < n; i++) {
    const Page* p = page(addr + i);
    uint64_t o = (addr + i) % kPage;
    data[i] = (p && p->known[o]) ? p->data[o] : 0;
  }
}

void Memory::forget(uint64_t addr, size_t n) {
  for (size_t i = 0; i < n; i++) {
    Page* p = page(addr + i, false);
    if (p) p->known[(addr + i) % kPage] = 0;
  }
}

bool Memory::known(uint64_t addr) const {
  const Page* p = page(addr);
  return p && p->known[addr % kPage];
}

uint32_t Memory::read32(uint64_t addr) const {
  uint8_t b[4];
  read(addr, b, 4);
  return le32(b);
}

void Memory::write32(uint64_t addr, uint32_t value) {
  uint8_t b[4];
  put32(b, value);
  write(addr, b, 4);
}

size_t Memory::compare(uint64_t addr, const uint8_t* actual, size_t n, uint64_t* first) const {
  size_t bad = 0;
  for (size_t i = 0; i < n; i++) {
    const Page* p = page(addr + i);
    uint64_t o = (addr + i) % kPage;
    if (!p || !p->known[o] || p->data[o] == actual[i]) continue;
    if (bad == 0 && first) *first = addr + i;
    bad++;
  }
  return bad;
}

std::vector<std::pair<uint64_t, uint64_t>> Memory::known_ranges() const {
  std::vector<std::pair<uint64_t, uint64_t>> ranges;
  for (const auto& [key, p] : pages_) {
    for (uint64_t o = 0; o < kPage; o++) {
      if (!p->known[o]) continue;
      uint64_t a = key * kPage + o;
      if (!ranges.empty() && ranges.back().first + ranges.back().second == a) {
        ranges.back().second++;
      } else {
        ranges.push_back({a, 1});
      }
    }
  }
  return ranges;
}

void Memory::clear() { pages_.clear(); }

// Descriptor and record formats

Descriptor parse_descriptor(const uint8_t bytes[512], int num_channels) {
  Descriptor d{};
  for (int i = 0; i < 128; i++) d.words[i] = le32(bytes + 4 * i);
  const uint32_t* w = d.words;
  EnsembleParams& p = d.params;

  d.num_angles = int(w[0] & 0x3F);
  d.count_ok = d.num_angles >= 1 && d.num_angles <= kMaxAngles;
  p.num_angles = d.num_angles;
  p.k = w[1] & 0xFFFF;
  p.fnum = (w[1] >> 16) & 0xFF;
  p.out_shift = int((w[1] >> 24) & 0xF);
  p.t0 = int32_t(sign_extend(w[2], 21));
  p.first_row = int(w[3] & 0xFFF);
  p.row_count = int((w[3] >> 16) & 0x1FFF);
  p.pitch = int(w[3] >> 30);
  p.image_base = uint64_t(w[4]) | uint64_t(w[5] & 0xFF) << 32;
  d.irq = (w[6] & 1) != 0;
  d.user = w[7];
  for (int a = 0; a < kMaxAngles; a++) {
    p.sin_code[a] = int32_t(sign_extend(w[16 + 2 * a], 24));
    p.cos_code[a] = int32_t(sign_extend(w[17 + 2 * a], 24));
  }
  for (int j = 0; j < kWindowTaps; j++) {
    p.window[j] = uint16_t((bytes[320 + 2 * j] | bytes[321 + 2 * j] << 8) & 0x3FF);
  }

  d.valid = d.count_ok;
  auto reject = [&](const char* why) {
    if (d.valid) d.reason = why;
    d.valid = false;
  };
  if (!d.count_ok) {
    d.reason = "NUM_ANGLES out of range";
    return d;
  }
  if (p.row_count % 8 != 0 || p.row_count < 8 || p.row_count > kMaxSamples) reject("ROW_COUNT");
  if (p.first_row + p.row_count > kMaxSamples) reject("FIRST_ROW + ROW_COUNT");
  if (p.pitch > 1) reject("PITCH");
  if ((p.image_base & 0xFFF) != 0) reject("IMAGE_BASE alignment");
  if (p.k == 0) reject("K zero");
  if (p.fnum == 0) reject("FNUM zero");
  if (int32_t(w[2]) != p.t0) reject("T0 sign bits");
  for (int a = 0; a < d.num_angles; a++) {
    if (p.cos_code[a] < (1 << 21)) reject("cosine below 0.5");
    if (p.cos_code[a] > (1 << 22)) reject("cosine above 1");
    if (p.sin_code[a] > (1 << 21) || p.sin_code[a] < -(1 << 21)) reject("sine above 0.5");
  }
  if (d.valid && !band_span_ok(p, num_channels)) reject("band span");
  return d;
}

void encode_descriptor(const EnsembleParams& p, bool irq, uint32_t user, uint8_t bytes[512]) {
  std::memset(bytes, 0, kDescBytes);
  put32(bytes + 0, uint32_t(p.num_angles) & 0x3F);
  put32(bytes + 4, (p.k & 0xFFFF) | (p.fnum & 0xFF) << 16 | (uint32_t(p.out_shift) & 0xF) << 24);
  put32(bytes + 8, uint32_t(p.t0));
  put32(bytes + 12, (uint32_t(p.first_row) & 0xFFF) | (uint32_t(p.row_count) & 0x1FFF) << 16 |
                        (uint32_t(p.pitch) & 0x3) << 30);
  put32(bytes + 16, uint32_t(p.image_base));
  put32(bytes + 20, uint32_t(p.image_base >> 32) & 0xFF);
  put32(bytes + 24, irq ? 1 : 0);
  put32(bytes + 28, user);
  for (int a = 0; a < kMaxAngles; a++) {
    put32(bytes + 64 + 8 * a, uint32_t(p.sin_code[a]));
    put32(bytes + 68 + 8 * a, uint32_t(p.cos_code[a]));
  }
  for (int j = 0; j < kWindowTaps; j++) {
    bytes[320 + 2 * j] = uint8_t(p.window[j]);
    bytes[321 + 2 * j] = uint8_t(p.window[j] >> 8);
  }
}

void pack_record(const Record& r, uint8_t bytes[64]) {
  std::memset(bytes, 0, kRecordBytes);
  put32(bytes + 0, r.ensemble);
  put32(bytes + 4, uint32_t(r.desc_index) | uint32_t(r.epoch) << 16 | uint32_t(r.num_angles & 0x3F) << 24);
  put32(bytes + 8, uint32_t(r.first_seq) | uint32_t(r.status & 0xF) << 16);
  put32(bytes + 12, r.dropped_mask);
  put32(bytes + 16, r.saturated);
  put32(bytes + 20, r.cycles);
  put32(bytes + 24, r.user);
}

Record unpack_record(const uint8_t bytes[64]) {
  Record r{};
  r.ensemble = le32(bytes);
  uint32_t w1 = le32(bytes + 4);
  r.desc_index = uint16_t(w1);
  r.epoch = uint8_t(w1 >> 16);
  r.num_angles = uint8_t((w1 >> 24) & 0x3F);
  uint32_t w2 = le32(bytes + 8);
  r.first_seq = uint16_t(w2);
  r.status = uint8_t((w2 >> 16) & 0xF);
  r.dropped_mask = le32(bytes + 12);
  r.saturated = le32(bytes + 16);
  r.cycles = le32(bytes + 20);
  r.user = le32(bytes + 24);
  return r;
}

// Block: construction, resets and registers

size_t Block::image_row_bytes(const EnsembleParams& p) const {
  return size_t(p.pitch == 1 ? 2 * num_channels_ : num_channels_) * 2;
}

Block::Block(int num_channels)
    : num_channels_(num_channels), row_bytes_(num_channels == 16 ? 64 : 256) {
  core_reset();
}

void Block::core_reset() {
  // Whatever was in flight may be partly written, so it is no longer checked
  for (const auto& [id, a] : acqs_) {
    if (!a.freed && a.possible != kDropRing) forget_slot(a, kMaxSamples);
  }
  uint32_t pending = 0;
  for (const auto* queue : {&resolved_, &waiting_}) {
    for (const Ensemble& e : *queue) {
      if (e.discard) continue;
      const EnsembleParams& p = e.desc.params;
      if (e.desc.valid) memory_.forget(p.image_base, size_t(p.row_count) * image_row_bytes(p));
      if (cpl_size_ > 0) memory_.forget(cpl_base() + ((cpl_head_ + pending) % cpl_size_) * kRecordBytes, kRecordBytes);
      pending++;
    }
  }

  ctrl_enable_ = irq_status_ = irq_enable_ = 0;
  acq_length_ = 2560;
  acq_base_low_ = acq_base_high_ = desc_base_low_ = desc_base_high_ = 0;
  desc_size_ = desc_head_ = desc_tail_ = 0;
  cpl_base_low_ = cpl_base_high_ = cpl_size_ = cpl_head_ = cpl_tail_ = 0;
  std::fill(std::begin(offset_), std::end(offset_), 0u);
  std::fill(std::begin(mask_), std::end(mask_), 0u);
  eq_[0] = 1024;
  eq_[1] = eq_[2] = 0;
  for (auto& phase : interp_) std::fill(std::begin(phase), std::end(phase), 0u);
  cnt_captured_ = cnt_drop_ring_ = cnt_drop_fifo_ = cnt_write_err_ = 0;
  cnt_discarded_ = cnt_ignored_ = cnt_capture_sat_ = cnt_out_sat_ = 0;
  cnt_ensembles_ = cnt_aborted_ = perf_angles_ = 0;
  capture_sat_known_ = out_sat_known_ = perf_angles_known_ = discarded_known_ = true;

  capture_state_ = CaptureState::kDisarmed;
  disarm_pending_ = false;
  arming_waits_ = false;
  records_in_flight_ = 0;
  epoch_count_ = 0;
  in_acq_ = false;
  current_rows_ = current_limit_ = 0;
  next_slot_ = 0;
  std::fill(std::begin(slot_occupant_), std::end(slot_occupant_), int64_t(-1));
  free_min_low_ = free_min_high_ = kNumSlots;
  last_free_read_ = FreeRange{kNumSlots, kNumSlots, kNumSlots, kNumSlots};

  halted_ = false;
  halt_cause_ = kHaltNone;
  consumed_ = 0;
  ensemble_count_ = 0;
  cursor_epoch_ = 1;
  cursor_seq_ = 0;
  waiting_.clear();
  resolved_.clear();
  epochs_.clear();
  acqs_.clear();
  unsettled_ = 0;

  rf_errors_.clear();
  img_errors_.clear();
  record_errors_.clear();
  cap_errors_.clear();
  fifo_drops_.clear();
  desc_errors_.clear();
}

void Block::frame_reset() {
  if (arming_waits_) {
    // Taken as if the reset's last row reached the core before the wait ended
    arming_waits_ = false;
    disarm_pending_ = false;
    capture_state_ = CaptureState::kDisarmed;
  } else if (capture_state_ != CaptureState::kDisarmed) {
    end_epoch(true);
  } else if (in_acq_) {
    end_acquisition(true);
  }
  advance();
}

bool Block::mapped(uint32_t a) const {
  int mask_words = (num_channels_ + 31) / 32;
  if (a <= reg::kDescTail) return a != 0x01C && a != 0x03C;
  if (a >= reg::kCplBaseLow && a <= reg::kCplTail) return true;
  if (a == reg::kAcqFree) return true;
  if (a >= reg::kCntCaptured && a <= reg::kCntAborted) return true;
  if (a >= reg::kPerfCycles && a <= reg::kPerfIdle) return true;
  if (a >= reg::kOffset && a < reg::kOffset + 4u * num_channels_) return true;
  if (a >= reg::kMask && a < reg::kMask + 4u * mask_words) return true;
  if (a >= reg::kEqCoef && a <= reg::kEqCoef + 8) return true;
  return a >= reg::kInterpCoef && a < reg::kInterpCoef + kCoefSets * reg::kInterpCoefStride;
}

bool Block::writable(uint32_t a) const {
  switch (a) {
    case reg::kId:
    case reg::kParam:
    case reg::kStatus:
    case reg::kDescHead:
    case reg::kCplHead:
    case reg::kAcqFree:
      return false;
    default:
      break;
  }
  if (a >= reg::kCntCaptured && a <= reg::kPerfIdle) return false;
  return true;
}

bool Block::apb_write(uint32_t addr, uint32_t data, uint8_t strobe) {
  uint32_t a = addr & 0xFFC;
  if (!mapped(a)) return true;
  if ((strobe & 0xF) != 0xF || !writable(a)) return false;
  write_register(a, data);
  advance();
  return false;
}

void Block::write_register(uint32_t a, uint32_t data) {
  if (a >= reg::kOffset && a < reg::kOffset + 4u * num_channels_) {
    offset_[(a - reg::kOffset) / 4] = data & 0x3FFF;
    return;
  }
  if (a >= reg::kMask && a < reg::kEqCoef) {
    mask_[(a - reg::kMask) / 4] = num_channels_ < 32 ? data & ((1u << num_channels_) - 1) : data;
    return;
  }
  if (a >= reg::kEqCoef && a <= reg::kEqCoef + 8) {
    eq_[(a - reg::kEqCoef) / 4] = data & 0xFFF;
    return;
  }
  if (a >= reg::kInterpCoef) {
    uint32_t phase = (a - reg::kInterpCoef) / reg::kInterpCoefStride;
    uint32_t tap = (a - reg::kInterpCoef) % reg::kInterpCoefStride / 4;
    if (tap < kNumTaps) interp_[phase][tap] = data & 0xFFF;
    return;
  }
  switch (a) {
    case reg::kCtrl:
      ctrl_enable_ = data & reg::kCtrlEnable;
      if (data & reg::kCtrlArm) {
        arm();
      } else if ((data & reg::kCtrlDisarm) && capture_state_ == CaptureState::kArming) {
        // Held until the frame domain has the set, so the epoch ends empty
        disarm_pending_ = true;
      } else if ((data & reg::kCtrlDisarm) && capture_state_ == CaptureState::kArmed) {
        end_epoch(false);
      }
      if (data & reg::kCtrlResume) {
        halted_ = false;
        halt_cause_ = kHaltNone;
      }
      break;
    case reg::kIrqStatus:
      irq_status_ &= ~data;
      break;
    case reg::kIrqEnable:
      irq_enable_ = data & 0x1F;
      break;
    case reg::kAcqLength:
      acq_length_ = data & 0x1FFF;
      break;
    case reg::kAcqBaseLow:
      acq_base_low_ = data & 0xFFF00000u;
      break;
    case reg::kAcqBaseHigh:
      acq_base_high_ = data & 0xFF;
      break;
    case reg::kDescBaseLow:
      desc_base_low_ = data & 0xFFFFF000u;
      break;
    case reg::kDescBaseHigh:
      desc_base_high_ = data & 0xFF;
      break;
    case reg::kDescSize:
      desc_size_ = data & 0xFFFF;
      break;
    case reg::kDescTail:
      desc_tail_ = data & 0xFFFF;
      break;
    case reg::kCplBaseLow:
      cpl_base_low_ = data & 0xFFFFF000u;
      break;
    case reg::kCplBaseHigh:
      cpl_base_high_ = data & 0xFF;
      break;
    case reg::kCplSize:
      cpl_size_ = data & 0xFFFF;
      break;
    case reg::kCplTail:
      cpl_tail_ = data & 0xFFFF;
      break;
    default:
      break;
  }
}

uint32_t Block::read_value(uint32_t a, uint32_t* check, bool* is_mapped) const {
  *check = 0xFFFFFFFFu;
  *is_mapped = mapped(a);
  if (!*is_mapped) return 0;
  if (a >= reg::kOffset && a < reg::kOffset + 4u * num_channels_) return offset_[(a - reg::kOffset) / 4];
  if (a >= reg::kMask && a < reg::kEqCoef) return mask_[(a - reg::kMask) / 4];
  if (a >= reg::kEqCoef && a <= reg::kEqCoef + 8) return eq_[(a - reg::kEqCoef) / 4];
  if (a >= reg::kInterpCoef) {
    uint32_t phase = (a - reg::kInterpCoef) / reg::kInterpCoefStride;
    uint32_t tap = (a - reg::kInterpCoef) % reg::kInterpCoefStride / 4;
    return tap < kNumTaps ? interp_[phase][tap] : 0;
  }
  bool settled = unsettled_ == 0;
  switch (a) {
    case reg::kId:
      return reg::kIdValue;
    case reg::kParam:
      return uint32_t(num_channels_) | uint32_t(num_channels_ == 16 ? 2 : 8) << 8 |
             uint32_t(kNumSlots) << 16 | uint32_t(kMaxAngles) << 24 | reg::kParamHalfPitch;
    case reg::kCtrl:
      return ctrl_enable_;
    case reg::kStatus: {
      uint32_t v = 0;
      if (capture_state_ == CaptureState::kArmed) v |= reg::kStatusArmed;
      if (capture_state_ == CaptureState::kArming) {
        v |= reg::kStatusArming;
        if (!arming_waits_ || records_in_flight_ > 0) *check &= ~(reg::kStatusArmed | reg::kStatusArming);
      }
      if (halted_) v |= reg::kStatusHalted;
      v |= uint32_t(halt_cause_) << 3;
      *check &= ~reg::kStatusBusy;
      v |= (epoch_count_ & 0xFF) << 8;
      return v;
    }
    case reg::kIrqStatus:
      if (!settled) *check &= ~reg::kIrqDrop;
      if (!discarded_known_) *check &= ~reg::kIrqDiscard;
      return irq_status_;
    case reg::kIrqEnable:
      return irq_enable_;
    case reg::kAcqLength:
      return acq_length_;
    case reg::kAcqBaseLow:
      return acq_base_low_;
    case reg::kAcqBaseHigh:
      return acq_base_high_;
    case reg::kDescBaseLow:
      return desc_base_low_;
    case reg::kDescBaseHigh:
      return desc_base_high_;
    case reg::kDescSize:
      return desc_size_;
    case reg::kDescHead:
      // The block may read descriptors ahead of the ones it can start
      if (!waiting_.empty() || !resolved_.empty()) *check = 0;
      return desc_head_;
    case reg::kDescTail:
      return desc_tail_;
    case reg::kCplBaseLow:
      return cpl_base_low_;
    case reg::kCplBaseHigh:
      return cpl_base_high_;
    case reg::kCplSize:
      return cpl_size_;
    case reg::kCplHead:
      return cpl_head_;
    case reg::kCplTail:
      return cpl_tail_;
    case reg::kAcqFree: {
      // Reads go through apb_read(), which restarts FREE_MIN
      const FreeRange& f = last_free_read_;
      *check = ~(reg::kAcqFreeFree | reg::kAcqFreeMin);
      if (f.free_low == f.free_high) *check |= reg::kAcqFreeFree;
      if (f.min_low == f.min_high) *check |= reg::kAcqFreeMin;
      return uint32_t(f.free_low) | uint32_t(f.min_low) << reg::kAcqFreeMinShift;
    }
    case reg::kCntCaptured:
      if (!settled) *check = 0;
      return cnt_captured_;
    case reg::kCntDropRing:
      if (!settled) *check = 0;
      return cnt_drop_ring_;
    case reg::kCntDropFifo:
      if (!settled) *check = 0;
      return cnt_drop_fifo_;
    case reg::kCntWriteErr:
      return cnt_write_err_;
    case reg::kCntDiscarded:
      if (!discarded_known_) *check = 0;
      return cnt_discarded_;
    case reg::kCntIgnoredFrames:
      return cnt_ignored_;
    case reg::kCntCaptureSat:
      if (!capture_sat_known_) *check = 0;
      return cnt_capture_sat_;
    case reg::kCntOutSat:
      if (!out_sat_known_) *check = 0;
      return cnt_out_sat_;
    case reg::kCntEnsembles:
      return cnt_ensembles_;
    case reg::kCntAborted:
      return cnt_aborted_;
    case reg::kPerfAngles:
      if (!perf_angles_known_) *check = 0;
      return perf_angles_;
    default:
      // Cycle counts depend on timing
      *check = 0;
      return 0;
  }
}

RegisterRead Block::apb_read(uint32_t addr) {
  RegisterRead r{};
  bool is_mapped = false;
  if ((addr & 0xFFC) == reg::kAcqFree) last_free_read_ = read_free();
  r.data = read_value(addr & 0xFFC, &r.check_mask, &is_mapped);
  r.slverr = !is_mapped;
  return r;
}

int Block::free_slots() const {
  int n = 0;
  for (int64_t holder : slot_occupant_) n += holder < 0 ? 1 : 0;
  return n;
}

// Held slots the block may already have freed: those of ensembles and discards that have
// not retired in the model, and those of starts that may have been ring drops
int Block::free_slack() const {
  int n = 0;
  for (int64_t holder : slot_occupant_) {
    if (holder < 0) continue;
    const AcqInfo& a = acqs_.at(uint64_t(holder));
    bool maybe_dropped = (a.possible & kDropRing) != 0 && a.possible != kDropRing;
    n += (maybe_dropped || a.resolved_owner) ? 1 : 0;
  }
  return n;
}

// A start took a slot. The block reaches this count too once the start has crossed, less
// any slots it has already freed that the model still counts as held.
void Block::note_take() {
  int free = free_slots();
  free_min_low_ = std::min(free_min_low_, free);
  free_min_high_ = std::min(free_min_high_, free + free_slack());
}

// FREE_MIN covers the cycles up to the read and restarts from FREE in the cycle after. A
// read while the ring moves predicts nothing, since a start may not have reached the core
// yet, and leaves FREE_MIN open until the next read.
Block::FreeRange Block::read_free() {
  FreeRange f{0, kNumSlots, 0, kNumSlots};
  if (ring_still_) {
    int free = free_slots();
    f.free_low = free;
    f.free_high = free + free_slack();
    f.min_low = std::min(free_min_low_, f.free_low);
    f.min_high = std::min(free_min_high_, f.free_high);
  }
  free_min_low_ = f.free_low;
  free_min_high_ = f.free_high;
  return f;
}

bool Block::irq() const { return (irq_status_ & irq_enable_) != 0; }

bool Block::irq_known() const {
  uint32_t check = 0;
  bool is_mapped = false;
  read_value(reg::kIrqStatus, &check, &is_mapped);
  uint32_t known_on = irq_status_ & irq_enable_ & check;
  uint32_t unknown = irq_enable_ & ~check;
  return known_on != 0 || unknown == 0;
}

uint64_t Block::acq_base() const { return uint64_t(acq_base_high_) << 32 | acq_base_low_; }
uint64_t Block::desc_base() const { return uint64_t(desc_base_high_) << 32 | desc_base_low_; }
uint64_t Block::cpl_base() const { return uint64_t(cpl_base_high_) << 32 | cpl_base_low_; }

int Block::acq_length_setting() const {
  if (acq_length_ == 0 || acq_length_ > uint32_t(kMaxSamples)) return kMaxSamples;
  return int(acq_length_);
}

// Arming and epochs

void Block::arm() {
  if (capture_state_ == CaptureState::kArming) return;
  if (capture_state_ == CaptureState::kArmed) end_epoch(false);
  capture_state_ = CaptureState::kArming;
  if (sets_in_use() >= 2) {
    arming_waits_ = true;
  } else {
    send_arming();
  }
}

// The new epoch starts, with the settings in the registers now
void Block::send_arming() {
  epoch_count_++;
  Epoch& e = epoch_info(epoch_count_);
  for (int c = 0; c < num_channels_; c++) {
    e.set.offset[c] = int16_t(sign_extend(offset_[c], 14));
    e.set.mask[c] = ((mask_[c / 32] >> (c % 32)) & 1) != 0;
  }
  for (int j = 0; j < 3; j++) e.set.eq[j] = int16_t(sign_extend(eq_[j], 12));
  e.set.length = acq_length_setting();
  for (int p = 0; p < kCoefSets; p++) {
    for (int j = 0; j < kNumTaps; j++) e.coef[p][j] = int16_t(sign_extend(interp_[p][j], 12));
  }
  e.took_set = true;
}

int Block::sets_in_use() const {
  int n = 0;
  for (const auto& [number, e] : epochs_) n += (e.took_set && !e.set_freed) ? 1 : 0;
  return n;
}

int Block::capture_length(uint32_t epoch) const {
  const Epoch* e = find_epoch(epoch);
  return e && e->took_set ? e->set.length : 0;
}

// The engine has moved on to a later epoch, and every ensemble served from this one has
// written its record or failed to
bool Block::set_done(const Epoch& e) const {
  if (!e.ended || cursor_epoch_ <= e.number) return false;
  for (const Ensemble& r : resolved_) {
    if (r.epoch == e.number && !r.discard) return false;
  }
  return true;
}

bool Block::free_sets() {
  bool progress = false;
  for (auto& [number, e] : epochs_) {
    if (e.took_set && !e.set_freed && set_done(e)) {
      e.set_freed = true;
      progress = true;
    }
  }
  if (arming_waits_ && sets_in_use() < 2) {
    arming_waits_ = false;
    send_arming();
    progress = true;
  }
  return progress;
}

void Block::arm_done() {
  if (arming_waits_) {
    warn("arming reported done while it waits for a coefficient set");
    return;
  }
  complete_arming();
}

void Block::complete_arming() {
  if (capture_state_ != CaptureState::kArming || arming_waits_) return;
  capture_state_ = CaptureState::kArmed;
  if (disarm_pending_) {
    disarm_pending_ = false;
    end_epoch(false);
    advance();
  }
}

void Block::end_epoch(bool frame_reset) {
  if (in_acq_) end_acquisition(frame_reset);
  Epoch& e = epoch_info(epoch_count_);
  e.ended = true;
  e.starts = uint32_t(e.acqs.size());
  uint64_t remaining = 0;
  if (desc_size_ > 0 && desc_head_ < desc_size_ && desc_tail_ < desc_size_) {
    remaining = (desc_tail_ + desc_size_ - desc_head_) % desc_size_;
  }
  e.tail_ordinal = consumed_ + remaining;
  capture_state_ = CaptureState::kDisarmed;
  disarm_pending_ = false;
  arming_waits_ = false;
}

Block::Epoch& Block::epoch_info(uint32_t number) {
  Epoch& e = epochs_[number];
  e.number = number;
  return e;
}

const Block::Epoch* Block::find_epoch(uint32_t number) const {
  auto it = epochs_.find(number);
  return it == epochs_.end() ? nullptr : &it->second;
}

// Frames and acquisitions

void Block::frame(bool valid, bool start, const int16_t* data) {
  if (!valid) {
    if (in_acq_) {
      end_acquisition(false);
      advance();
    }
    return;
  }
  if (start && capture_state_ == CaptureState::kArming && !arming_waits_) complete_arming();
  bool ended = false;
  if (start && capture_state_ == CaptureState::kArmed) {
    if (in_acq_) {
      end_acquisition(false);
      ended = true;
    }
    start_acquisition();
  } else if (!in_acq_) {
    cnt_ignored_++;
    return;
  }
  AcqInfo& a = acqs_[current_acq_];
  a.raw.insert(a.raw.end(), data, data + num_channels_);
  current_rows_++;
  if (current_rows_ >= current_limit_) {
    end_acquisition(false);
    ended = true;
  }
  if (ended) advance();
}

void Block::start_acquisition() {
  Epoch& e = epoch_info(epoch_count_);
  uint64_t id = next_acq_id_++;
  AcqInfo& a = acqs_[id];
  a.id = id;
  a.epoch = epoch_count_;
  a.seq = uint32_t(e.acqs.size());
  e.acqs.push_back(id);
  a.slot = next_slot_;
  next_slot_ = (next_slot_ + 1) % kNumSlots;

  // Slot check: a holder whose ensemble has not been resolved surely still holds it
  int64_t holder = slot_occupant_[a.slot];
  a.displaced = holder;
  uint8_t possible = kCaptured;
  if (holder >= 0) {
    const AcqInfo& h = acqs_.at(uint64_t(holder));
    bool surely_holds = (h.possible & kDropRing) == 0;
    bool surely_busy = !h.resolved_owner || auto_retire_;
    possible = (surely_holds && surely_busy) ? uint8_t(kDropRing) : uint8_t(kDropRing | kCaptured);
  }
  if ((possible & kCaptured) && fifo_drops_possible_) possible |= kDropFifo;
  auto key = std::make_pair(a.epoch, a.seq);
  if ((possible & kCaptured) && fifo_drops_.count(key)) possible = uint8_t((possible & ~kCaptured) | kDropFifo);
  if ((possible & kCaptured) && cap_errors_.count(key)) possible = uint8_t((possible & ~kCaptured) | kWriteErr);
  a.possible = possible;
  if (!single_bit(possible)) unsettled_++;
  if (possible != kDropRing) {
    slot_occupant_[a.slot] = int64_t(id);
    note_take();
  }

  current_acq_ = id;
  current_rows_ = 0;
  current_limit_ = e.set.length;
  in_acq_ = true;
}

void Block::end_acquisition(bool aborted) {
  in_acq_ = false;
  AcqInfo& a = acqs_[current_acq_];
  a.ended = true;
  int rows = current_rows_;
  if (aborted) {
    bool was_single = single_bit(a.possible);
    a.possible = uint8_t((a.possible & kDropRing) | kFrameAbort);
    if (was_single && !single_bit(a.possible)) unsettled_++;
    if (!was_single && single_bit(a.possible)) unsettled_--;
  }

  const Epoch& e = epochs_.at(a.epoch);
  uint32_t sat = 0;
  a.samples = capture(e.set, a.raw, rows, num_channels_, &sat);
  a.raw.clear();
  a.raw.shrink_to_fit();
  if ((a.possible & ~(kCaptured | kWriteErr)) == 0) {
    cnt_capture_sat_ += sat;
  } else {
    capture_sat_known_ = false;
  }

  if (single_bit(a.possible)) count_fate(a);
  if (a.possible == kCaptured) {
    write_slot(a);
  } else if (a.possible != kDropRing) {
    forget_slot(a, rows);
  }
}

void Block::count_fate(AcqInfo& a) {
  if (a.counted) return;
  a.counted = true;
  switch (a.possible) {
    case kCaptured:
      cnt_captured_++;
      break;
    case kDropRing:
      cnt_drop_ring_++;
      irq_status_ |= reg::kIrqDrop;
      break;
    case kDropFifo:
      cnt_drop_fifo_++;
      irq_status_ |= reg::kIrqDrop;
      break;
    case kFrameAbort:
      cnt_drop_fifo_++;
      irq_status_ |= reg::kIrqDrop;
      break;
    case kWriteErr:
      cnt_write_err_++;
      break;
    default:
      break;
  }
}

void Block::settle(AcqInfo& a, uint8_t fate) {
  if (single_bit(a.possible)) return;
  unsettled_--;
  a.possible = fate;
  if (fate == kDropRing && slot_occupant_[a.slot] == int64_t(a.id)) {
    bool back = a.displaced >= 0 && !acqs_.at(uint64_t(a.displaced)).freed;
    slot_occupant_[a.slot] = back ? a.displaced : -1;
  }
  if (a.ended) {
    count_fate(a);
    if (fate == kCaptured) write_slot(a);
  }
}

// A fate learned late (an injected error or drop) replaces the predicted one
void Block::change_fate(AcqInfo& a, uint8_t fate) {
  if (a.freed) {
    warn("fate of acquisition " + std::to_string(a.epoch) + "/" + std::to_string(a.seq) +
         " changed after its ensemble retired");
    return;
  }
  if (!single_bit(a.possible)) {
    settle(a, fate);
  } else {
    uncount_fate(a);
    a.possible = fate;
    if (a.ended) count_fate(a);
  }
  if (a.ended && fate != kCaptured) {
    forget_slot(a, a.samples.length);
    if (fate != kWriteErr) capture_sat_known_ = false;
  }
}

void Block::uncount_fate(AcqInfo& a) {
  if (!a.counted) return;
  a.counted = false;
  switch (a.possible) {
    case kCaptured:
      cnt_captured_--;
      break;
    case kDropRing:
      cnt_drop_ring_--;
      break;
    case kDropFifo:
    case kFrameAbort:
      cnt_drop_fifo_--;
      break;
    case kWriteErr:
      cnt_write_err_--;
      break;
    default:
      break;
  }
}

void Block::write_slot(const AcqInfo& a) {
  if (!track_ring_) return;
  uint64_t base = acq_base() + uint64_t(a.slot) * kSlotBytes;
  std::vector<uint8_t> row(size_t(row_bytes_), 0);
  for (int n = 0; n < a.samples.length; n++) {
    for (int c = 0; c < num_channels_; c++) {
      uint16_t v = uint16_t(a.samples.samples[size_t(n) * num_channels_ + c]);
      row[2 * c] = uint8_t(v);
      row[2 * c + 1] = uint8_t(v >> 8);
    }
    memory_.write(base + uint64_t(n) * row_bytes_, row.data(), row.size());
  }
}

void Block::forget_slot(const AcqInfo& a, int rows) {
  if (!track_ring_) return;
  memory_.forget(acq_base() + uint64_t(a.slot) * kSlotBytes, size_t(rows) * row_bytes_);
}

void Block::free_acquisition(uint64_t id) {
  AcqInfo& a = acqs_.at(id);
  a.freed = true;
  if (slot_occupant_[a.slot] == int64_t(id)) slot_occupant_[a.slot] = -1;
  a.samples.samples.clear();
  a.samples.samples.shrink_to_fit();
}

Block::AcqInfo* Block::acq_of(uint32_t epoch, uint32_t seq) {
  auto it = epochs_.find(epoch);
  if (it == epochs_.end() || seq >= it->second.acqs.size()) return nullptr;
  return &acqs_.at(it->second.acqs[seq]);
}

const Block::AcqInfo* Block::acq_of(uint32_t epoch, uint32_t seq) const {
  auto it = epochs_.find(epoch);
  if (it == epochs_.end() || seq >= it->second.acqs.size()) return nullptr;
  return &acqs_.at(it->second.acqs[seq]);
}

char Block::fate(uint32_t epoch, uint32_t seq) const {
  const AcqInfo* a = acq_of(epoch, seq);
  if (!a) return '-';
  switch (a->possible) {
    case kCaptured:
      return 'C';
    case kDropRing:
      return 'R';
    case kDropFifo:
      return 'F';
    case kFrameAbort:
      return 'A';
    case kWriteErr:
      return 'W';
    default:
      return '?';
  }
}

int Block::slot_of(uint32_t epoch, uint32_t seq) const {
  const AcqInfo* a = acq_of(epoch, seq);
  return a ? a->slot : -1;
}

// Error injection

void Block::inject_rf_read_error(uint32_t ensemble) { rf_errors_.insert(ensemble); }
void Block::inject_image_write_error(uint32_t ensemble) { img_errors_.insert(ensemble); }
void Block::inject_record_write_error(uint32_t ensemble) { record_errors_.insert(ensemble); }
void Block::inject_descriptor_read_error(uint64_t ordinal) { desc_errors_.insert(ordinal); }

void Block::inject_capture_write_error(uint32_t epoch, uint32_t seq) {
  cap_errors_.insert({epoch, seq});
  AcqInfo* a = acq_of(epoch, seq);
  if (a && (a->possible & kCaptured)) change_fate(*a, kWriteErr);
}

void Block::inject_fifo_drop(uint32_t epoch, uint32_t seq) {
  fifo_drops_.insert({epoch, seq});
  AcqInfo* a = acq_of(epoch, seq);
  if (a && (a->possible & kCaptured)) change_fate(*a, kDropFifo);
}

// Descriptor engine

void Block::set_auto_retire(bool on) {
  auto_retire_ = on;
  advance();
}

void Block::advance() {
  for (;;) {
    bool progress = false;
    while (apply_descriptor()) progress = true;
    while (resolve_step()) progress = true;
    if (free_sets()) progress = true;
    while (!resolved_.empty()) {
      if (resolved_.front().discard) {
        retire_discard(resolved_.front());
        resolved_.pop_front();
        progress = true;
        continue;
      }
      if (!auto_retire_ || !completion_space()) break;
      retire_front(nullptr, nullptr);
      progress = true;
    }
    if (!progress) break;
  }
}

bool Block::apply_descriptor() {
  if (!(ctrl_enable_ & reg::kCtrlEnable) || halted_) return false;
  if (desc_size_ == 0 || desc_head_ >= desc_size_ || desc_tail_ >= desc_size_) return false;
  if (desc_head_ == desc_tail_) return false;
  uint64_t ordinal = consumed_++;
  uint16_t index = uint16_t(desc_head_);
  desc_head_ = (desc_head_ + 1) % desc_size_;

  if (desc_errors_.count(ordinal)) {
    halted_ = true;
    halt_cause_ = kHaltReadError;
    irq_status_ |= reg::kIrqHalt;
    return true;
  }
  uint64_t addr = desc_base() + uint64_t(index) * kDescBytes;
  uint8_t bytes[kDescBytes];
  for (int i = 0; i < kDescBytes; i++) {
    if (!memory_.known(addr + i)) {
      warn("descriptor " + std::to_string(index) + " read from unwritten memory");
      break;
    }
  }
  memory_.read(addr, bytes, kDescBytes);
  Descriptor d = parse_descriptor(bytes, num_channels_);
  if (!d.count_ok) {
    halted_ = true;
    halt_cause_ = kHaltBadCount;
    irq_status_ |= reg::kIrqHalt;
    return true;
  }
  Ensemble e;
  e.ordinal = ordinal;
  e.number = ensemble_count_++;
  e.desc_index = index;
  e.desc = d;
  waiting_.push_back(std::move(e));
  return true;
}

bool Block::resolve_step() {
  const Epoch* ce = find_epoch(cursor_epoch_);
  if (ce && ce->ended) {
    uint64_t next_ordinal = waiting_.empty() ? consumed_ : waiting_.front().ordinal;
    if (cursor_seq_ >= ce->starts) {
      cursor_epoch_++;
      cursor_seq_ = 0;
      return true;
    }
    if (next_ordinal >= ce->tail_ordinal) {
      Ensemble d;
      d.discard = true;
      d.epoch = cursor_epoch_;
      d.first_seq = cursor_seq_;
      for (uint32_t s = cursor_seq_; s < ce->starts; s++) {
        uint64_t id = ce->acqs[s];
        acqs_.at(id).resolved_owner = true;
        d.acqs.push_back(id);
      }
      resolved_.push_back(std::move(d));
      cursor_epoch_++;
      cursor_seq_ = 0;
      return true;
    }
  }
  if (waiting_.empty() || !ce) return false;

  Ensemble& w = waiting_.front();
  uint32_t count = uint32_t(w.desc.num_angles);
  bool cut = ce->ended && cursor_seq_ + count > ce->starts;
  if (!cut) {
    if (cursor_seq_ + count > ce->acqs.size()) return false;
    for (uint32_t s = cursor_seq_; s < cursor_seq_ + count; s++) {
      if (!acqs_.at(ce->acqs[s]).ended) return false;
    }
  }
  w.epoch = cursor_epoch_;
  w.first_seq = cursor_seq_;
  w.epoch_end = cut;
  uint32_t last = cut ? ce->starts : cursor_seq_ + count;
  for (uint32_t s = cursor_seq_; s < last; s++) {
    uint64_t id = ce->acqs[s];
    acqs_.at(id).resolved_owner = true;
    w.acqs.push_back(id);
  }
  w.resolved = true;
  resolved_.push_back(std::move(w));
  waiting_.pop_front();
  if (cut) {
    cursor_epoch_++;
    cursor_seq_ = 0;
  } else {
    cursor_seq_ += count;
  }
  return true;
}

bool Block::completion_space() const {
  if (cpl_size_ < 2 || cpl_head_ >= cpl_size_ || cpl_tail_ >= cpl_size_) return false;
  uint32_t used = (cpl_head_ + cpl_size_ - cpl_tail_) % cpl_size_;
  return used < cpl_size_ - 1;
}

void Block::retire_discard(const Ensemble& e) {
  uint32_t count = 0;
  for (uint64_t id : e.acqs) {
    AcqInfo& a = acqs_.at(id);
    if (a.possible != kDropRing) {
      if (a.possible & kDropRing) discarded_known_ = false;
      else count++;
    }
    free_acquisition(id);
  }
  cnt_discarded_ += count;
  if (count > 0) irq_status_ |= reg::kIrqDiscard;
}

bool Block::retire_next(const Record* observed, RecordResult* out) {
  while (!resolved_.empty() && resolved_.front().discard) {
    retire_discard(resolved_.front());
    resolved_.pop_front();
  }
  if (resolved_.empty()) {
    warn("a record was seen with no ensemble ready in the model");
    return false;
  }
  if (!completion_space()) warn("a record was seen while the completion ring was full");
  bool ok = retire_front(observed, out);
  advance();
  return ok;
}

bool Block::retire_front(const Record* observed, RecordResult* out) {
  Ensemble e = std::move(resolved_.front());
  resolved_.pop_front();
  const EnsembleParams& dp = e.desc.params;
  uint32_t count = uint32_t(e.desc.num_angles);
  RecordResult res{};

  // Settle what the model could not predict
  for (uint64_t id : e.acqs) {
    AcqInfo& a = acqs_.at(id);
    if (single_bit(a.possible)) continue;
    uint8_t drop_bits = a.possible & (kDropRing | kDropFifo | kFrameAbort);
    uint8_t live_bits = a.possible & (kCaptured | kWriteErr);
    uint8_t pick = 0;
    if (observed) {
      bool dropped = (observed->dropped_mask >> (a.seq - e.first_seq)) & 1;
      pick = lowest_bit(dropped ? drop_bits : live_bits);
      if (dropped && single_bit(drop_bits) == false && drop_bits != 0) {
        res.note += "drop kind of angle " + std::to_string(a.seq - e.first_seq) + " assumed; ";
      }
    }
    if (pick == 0) {
      pick = live_bits ? lowest_bit(live_bits) : lowest_bit(a.possible);
      res.note += "fate of angle " + std::to_string(a.seq - e.first_seq) + " assumed; ";
    }
    settle(a, pick);
  }

  // Status
  uint32_t dropped = 0;
  bool write_error = false;
  std::vector<const Acquisition*> live(count, nullptr);
  for (uint64_t id : e.acqs) {
    const AcqInfo& a = acqs_.at(id);
    uint32_t angle = a.seq - e.first_seq;
    if (a.possible & (kDropRing | kDropFifo | kFrameAbort)) dropped |= 1u << angle;
    if (a.possible == kWriteErr) write_error = true;
    if (a.possible == kCaptured) live[angle] = &a.samples;
  }
  uint32_t all = count >= 32 ? 0xFFFFFFFFu : (1u << count) - 1;
  uint8_t status;
  if (!e.desc.valid) {
    status = kStatusInvalid;
  } else if (e.epoch_end) {
    status = kStatusEpochEnd;
  } else if (write_error) {
    status = kStatusCapWriteErr;
  } else if (dropped == all) {
    status = kStatusAllDropped;
  } else if (rf_errors_.count(e.number)) {
    status = kStatusRfReadErr;
  } else if (img_errors_.count(e.number)) {
    status = kStatusImgWriteErr;
  } else {
    status = dropped ? kStatusDropped : kStatusOk;
  }

  // Image
  uint32_t saturated = 0;
  res.image_base = dp.image_base;
  res.image_rows = dp.row_count;
  res.image_columns = dp.pitch == 1 ? 2 * num_channels_ : num_channels_;
  res.saturated_known = true;
  if (status == kStatusOk || status == kStatusDropped) {
    EnsembleParams p = dp;
    std::memcpy(p.coef, epochs_.at(e.epoch).coef, sizeof(p.coef));
    res.image = beamform(p, live, num_channels_, &saturated);
    std::vector<uint8_t> bytes(res.image.size() * 2);
    for (size_t i = 0; i < res.image.size(); i++) {
      bytes[2 * i] = uint8_t(uint16_t(res.image[i]));
      bytes[2 * i + 1] = uint8_t(uint16_t(res.image[i]) >> 8);
    }
    memory_.write(dp.image_base, bytes.data(), bytes.size());
    res.image_written = true;
    cnt_out_sat_ += saturated;
    for (uint32_t a = 0; a < count; a++) perf_angles_ += live[a] ? 1 : 0;
  } else if (status == kStatusRfReadErr || status == kStatusImgWriteErr) {
    memory_.forget(dp.image_base, size_t(dp.row_count) * image_row_bytes(dp));
    res.saturated_known = false;
    out_sat_known_ = false;
    perf_angles_known_ = false;
    res.note += "aborted image and saturation count not predicted; ";
  }

  // Record
  Record& r = res.record;
  r.ensemble = e.number;
  r.desc_index = e.desc_index;
  r.epoch = uint8_t(e.epoch);
  r.num_angles = uint8_t(count);
  r.first_seq = uint16_t(e.first_seq);
  r.status = status;
  r.dropped_mask = dropped;
  r.saturated = saturated;
  r.cycles = 0;
  r.user = e.desc.user;
  res.address = cpl_base() + uint64_t(cpl_size_ ? cpl_head_ % cpl_size_ : 0) * kRecordBytes;

  if (record_errors_.count(e.number)) {
    res.written = false;
    memory_.forget(res.address, kRecordBytes);
    halted_ = true;
    halt_cause_ = kHaltReadError;
    irq_status_ |= reg::kIrqHalt;
    res.note += "record write error; ";
  } else {
    uint8_t bytes[kRecordBytes];
    pack_record(r, bytes);
    memory_.write(res.address, bytes, kRecordBytes);
    memory_.forget(res.address + 20, 4);
    if (!res.saturated_known) memory_.forget(res.address + 16, 4);
    res.written = true;
    cpl_head_ = cpl_size_ ? (cpl_head_ + 1) % cpl_size_ : 0;
    cnt_ensembles_++;
    if (status >= kStatusRfReadErr) {
      cnt_aborted_++;
      irq_status_ |= reg::kIrqError;
    }
    if (e.desc.irq) irq_status_ |= reg::kIrqRecord;
  }

  for (uint64_t id : e.acqs) free_acquisition(id);
  if (out) *out = res;
  records_.push_back(std::move(res));
  return true;
}

size_t Block::pending_ensembles() const {
  size_t n = waiting_.size();
  for (const Ensemble& e : resolved_) n += e.discard ? 0 : 1;
  return n;
}

void Block::warn(const std::string& text) { warnings_.push_back(text); }

std::vector<std::string> Block::take_warnings() {
  std::vector<std::string> w;
  w.swap(warnings_);
  return w;
}

}  // namespace cbf
