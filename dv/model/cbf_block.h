// Colonia-BF transaction-level model of the whole block at its ports
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "cbf_model.h"

namespace cbf {

// Register offsets
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kParam = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kAcqLength = 0x018;
constexpr uint32_t kAcqBaseLow = 0x020;
constexpr uint32_t kAcqBaseHigh = 0x024;
constexpr uint32_t kDescBaseLow = 0x028;
constexpr uint32_t kDescBaseHigh = 0x02C;
constexpr uint32_t kDescSize = 0x030;
constexpr uint32_t kDescHead = 0x034;
constexpr uint32_t kDescTail = 0x038;
constexpr uint32_t kCplBaseLow = 0x040;
constexpr uint32_t kCplBaseHigh = 0x044;
constexpr uint32_t kCplSize = 0x048;
constexpr uint32_t kCplHead = 0x04C;
constexpr uint32_t kCplTail = 0x050;
constexpr uint32_t kAcqFree = 0x058;
constexpr uint32_t kCntCaptured = 0x060;
constexpr uint32_t kCntDropRing = 0x064;
constexpr uint32_t kCntDropFifo = 0x068;
constexpr uint32_t kCntWriteErr = 0x06C;
constexpr uint32_t kCntDiscarded = 0x070;
constexpr uint32_t kCntIgnoredFrames = 0x074;
constexpr uint32_t kCntCaptureSat = 0x078;
constexpr uint32_t kCntOutSat = 0x07C;
constexpr uint32_t kCntEnsembles = 0x080;
constexpr uint32_t kCntAborted = 0x084;
constexpr uint32_t kPerfCycles = 0x090;
constexpr uint32_t kPerfBusy = 0x094;
constexpr uint32_t kPerfStarved = 0x098;
constexpr uint32_t kPerfAngles = 0x09C;
constexpr uint32_t kPerfStallRows = 0x0A0;
constexpr uint32_t kPerfStallOut = 0x0A4;
constexpr uint32_t kPerfStallDelay = 0x0A8;
constexpr uint32_t kPerfIdle = 0x0AC;
constexpr uint32_t kOffset = 0x100;
constexpr uint32_t kMask = 0x300;
constexpr uint32_t kEqCoef = 0x310;
constexpr uint32_t kInterpCoef = 0x400;
constexpr uint32_t kInterpCoefStride = 32;
static_assert(4 * kNumTaps <= kInterpCoefStride, "a phase's taps must fit its stride");

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlArm = 1u << 1;
constexpr uint32_t kCtrlDisarm = 1u << 2;
constexpr uint32_t kCtrlResume = 1u << 3;

constexpr uint32_t kStatusArmed = 1u << 0;
constexpr uint32_t kStatusArming = 1u << 1;
constexpr uint32_t kStatusHalted = 1u << 2;
constexpr uint32_t kStatusBusy = 1u << 6;

constexpr uint32_t kIrqRecord = 1u << 0;
constexpr uint32_t kIrqHalt = 1u << 1;
constexpr uint32_t kIrqDrop = 1u << 2;
constexpr uint32_t kIrqDiscard = 1u << 3;
constexpr uint32_t kIrqError = 1u << 4;

constexpr uint32_t kAcqFreeFree = 0x7Fu;
constexpr uint32_t kAcqFreeMin = 0x7Fu << 8;
constexpr int kAcqFreeMinShift = 8;
constexpr uint32_t kAcqFreeReset = 0x4040u;

constexpr uint32_t kIdValue = 0xCBF00311u;
constexpr uint32_t kParamHalfPitch = 1u << 31;
}  // namespace reg

enum Status : uint8_t {
  kStatusOk = 0,
  kStatusDropped = 1,
  kStatusAllDropped = 2,
  kStatusRfReadErr = 3,
  kStatusImgWriteErr = 4,
  kStatusCapWriteErr = 5,
  kStatusInvalid = 6,
  kStatusEpochEnd = 7,
};

enum HaltCause : uint8_t { kHaltNone = 0, kHaltBadCount = 1, kHaltReadError = 2 };

// Sparse byte memory; every byte is known (checked) or unknown (not checked)
class Memory {
 public:
  void write(uint64_t addr, const uint8_t* data, size_t n);
  void read(uint64_t addr, uint8_t* data, size_t n) const;  // unknown bytes read 0
  void forget(uint64_t addr, size_t n);
  bool known(uint64_t addr) const;
  uint32_t read32(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  // Known bytes of [addr, addr + n) that differ from actual; first difference in *first
  size_t compare(uint64_t addr, const uint8_t* actual, size_t n, uint64_t* first = nullptr) const;
  // Every known byte range, for a whole-memory compare
  std::vector<std::pair<uint64_t, uint64_t>> known_ranges() const;
  void clear();

 private:
  static constexpr uint64_t kPage = 4096;
  struct Page {
    uint8_t data[kPage];
    uint8_t known[kPage];
  };
  std::map<uint64_t, std::unique_ptr<Page>> pages_;
  Page* page(uint64_t addr, bool create);
  const Page* page(uint64_t addr) const;
};

struct Descriptor {
  uint32_t words[128];
  int num_angles;  // NUM_ANGLES field, 0 to 63
  bool count_ok;
  bool valid;  // every check of the INVALID row passed
  std::string reason;
  EnsembleParams params;  // coefficients not filled
  bool irq;
  uint32_t user;
};

Descriptor parse_descriptor(const uint8_t bytes[512], int num_channels);
void encode_descriptor(const EnsembleParams& p, bool irq, uint32_t user, uint8_t bytes[512]);

struct Record {
  uint32_t ensemble;
  uint16_t desc_index;
  uint8_t epoch;
  uint8_t num_angles;
  uint16_t first_seq;
  uint8_t status;
  uint32_t dropped_mask;
  uint32_t saturated;
  uint32_t cycles;
  uint32_t user;
};

void pack_record(const Record& r, uint8_t bytes[64]);
Record unpack_record(const uint8_t bytes[64]);

// One expected completion record, with what can and cannot be checked
struct RecordResult {
  Record record;
  uint64_t address;        // where it is written
  bool written;            // false after a record write error
  bool saturated_known;    // false for RF_READ_ERR and IMG_WRITE_ERR
  bool image_written;      // image fully predicted in memory
  uint64_t image_base;
  int image_rows;
  int image_columns;           // grid columns of a row
  std::vector<int16_t> image;  // empty when no image is predicted
  std::string note;            // why a field is unpredictable, or a model warning
};

// Register read as predicted: compare only the bits of check_mask
struct RegisterRead {
  uint32_t data;
  uint32_t check_mask;
  bool slverr;
};

// Events are applied in call order, and the frame and APB sides are taken as one timeline.
// Predicted registers, memory and records are those the block shows once it has done all it
// can with the events so far; what depends on timing comes with a zero check mask, an
// unknown memory byte, or a note. Send no start frame between CTRL.ARM and STATUS.ARMED,
// except while the arming waits for a coefficient set, where frames are ignored once the
// frame domain has ended the previous epoch (a few frame cycles after the ARM). A frame
// reset during a wait is taken to cancel the arming.
class Block {
 public:
  explicit Block(int num_channels = 128);

  // Resets, as events; each one is the whole reset pulse
  void core_reset();
  void frame_reset();

  // APB accesses; the write returns PSLVERR
  RegisterRead apb_read(uint32_t addr);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF);
  bool irq() const;
  bool irq_known() const;

  // One frame-clock cycle of the transport layer; data holds NUM_CHANNELS 14-bit samples
  void frame(bool valid, bool start, const int16_t* data);

  // The frame domain has the capture set (arming completes at the latest on the next start).
  // A DISARM written while arming ends the new epoch here, with no start in it.
  void arm_done();
  bool arming() const { return capture_state_ == CaptureState::kArming; }
  // The arming waits for a coefficient set to be freed; STATUS still shows the old epoch
  bool arming_waits() const { return arming_waits_; }
  // Records the block has sent but the model has not retired; while any is in flight, the
  // end of an arming wait cannot be told from STATUS
  void set_records_in_flight(int count) { records_in_flight_ = count; }

  // Descriptor memory in, images, records and acquisition slots out
  Memory& memory() { return memory_; }
  void set_track_ring(bool on) { track_ring_ = on; }

  // Error injection; ensembles by record word 0, acquisitions by epoch and sequence number,
  // descriptor reads by their order since core reset (0 = first descriptor read)
  void inject_rf_read_error(uint32_t ensemble);
  void inject_image_write_error(uint32_t ensemble);
  void inject_record_write_error(uint32_t ensemble);
  void inject_capture_write_error(uint32_t epoch, uint32_t seq);
  void inject_fifo_drop(uint32_t epoch, uint32_t seq);
  void inject_descriptor_read_error(uint64_t ordinal);

  // Timing. In auto mode an ensemble retires (frees its slots, writes its record) as soon as
  // its acquisitions have ended. In observed mode it retires only at retire_next(), called
  // when the block's record is seen; the observed dropped mask settles acquisitions whose
  // fate the model could not predict.
  void set_auto_retire(bool on);
  void allow_fifo_drops(bool on) { fifo_drops_possible_ = on; }
  // Returns false when the model has no record that could be written yet
  bool retire_next(const Record* observed, RecordResult* out);

  // Results
  const std::vector<RecordResult>& records() const { return records_; }
  size_t pending_ensembles() const;
  std::vector<std::string> take_warnings();

  // State for tests
  uint32_t epoch() const { return epoch_count_; }
  bool armed() const { return capture_state_ == CaptureState::kArmed; }
  int num_channels() const { return num_channels_; }
  // Capture length of an epoch that has taken its set, else 0
  int capture_length(uint32_t epoch) const;
  // Epochs whose coefficient set is in use
  int sets_in_use() const;
  // Fate of an acquisition: 'C' captured, 'R' ring drop, 'F' FIFO drop, 'A' aborted by a
  // frame reset, 'W' write error, '?' not yet known, '-' no such acquisition
  char fate(uint32_t epoch, uint32_t seq) const;
  int slot_of(uint32_t epoch, uint32_t seq) const;

  // ACQ_FREE. The block takes a slot when the start reaches the core, after the model does,
  // and frees an ensemble's slots before its record, so ahead of the model, which learns of
  // them from the record. A read therefore predicts ranges, exact only once the ring has
  // been still: no start, epoch end or record for some cycles, which the harness judges
  // before each read. A read restarts FREE_MIN.
  struct FreeRange {
    int free_low, free_high;  // FREE
    int min_low, min_high;    // FREE_MIN
  };
  void set_ring_still(bool still) { ring_still_ = still; }
  const FreeRange& last_free_read() const { return last_free_read_; }
  // Slots free by the model's count, and how many more the block may have free
  int free_slots() const;
  int free_slack() const;

 private:
  enum class CaptureState { kDisarmed, kArming, kArmed };
  enum FateBit : uint8_t {
    kCaptured = 1,
    kDropRing = 2,
    kDropFifo = 4,
    kFrameAbort = 8,
    kWriteErr = 16,
  };

  struct Epoch {
    uint32_t number = 0;
    CaptureSet set{};
    int16_t coef[kCoefSets][kNumTaps]{};
    bool took_set = false;       // settings and coefficients taken at arming
    bool set_freed = false;
    std::vector<uint64_t> acqs;  // by sequence number
    bool ended = false;
    uint32_t starts = 0;         // T once ended
    uint64_t tail_ordinal = 0;   // descriptor order of the tail recorded at the end
  };

  struct AcqInfo {
    uint32_t epoch = 0;
    uint32_t seq = 0;
    int slot = 0;
    uint64_t id = 0;
    int64_t displaced = -1;  // holder of the slot before this one
    uint8_t possible = 0;    // FateBit set; one bit once settled
    bool counted = false;  // counters updated for the settled fate
    bool ended = false;
    bool resolved_owner = false;  // taken by a resolved ensemble or a discard
    bool freed = false;
    std::vector<int16_t> raw;  // raw rows while in progress
    Acquisition samples;
    uint32_t capture_sat = 0;
  };

  struct Ensemble {
    bool discard = false;
    uint64_t ordinal = 0;
    uint32_t number = 0;
    uint16_t desc_index = 0;
    Descriptor desc{};
    uint32_t epoch = 0;
    uint32_t first_seq = 0;
    bool resolved = false;
    bool epoch_end = false;
    std::vector<uint64_t> acqs;  // taken acquisitions (those that exist)
  };

  // Events
  void write_register(uint32_t addr, uint32_t data);
  void arm();
  void end_epoch(bool frame_reset);
  void start_acquisition();
  void end_acquisition(bool aborted);
  void complete_arming();
  void send_arming();
  bool free_sets();
  bool set_done(const Epoch& e) const;

  // Engine
  void advance();
  bool apply_descriptor();
  bool resolve_step();
  bool retire_front(const Record* observed, RecordResult* out);
  void retire_discard(const Ensemble& e);
  bool completion_space() const;

  // Helpers
  Epoch& epoch_info(uint32_t number);
  const Epoch* find_epoch(uint32_t number) const;
  AcqInfo* acq_of(uint32_t epoch, uint32_t seq);
  const AcqInfo* acq_of(uint32_t epoch, uint32_t seq) const;
  void settle(AcqInfo& a, uint8_t fate);
  void change_fate(AcqInfo& a, uint8_t fate);
  void count_fate(AcqInfo& a);
  void uncount_fate(AcqInfo& a);
  void free_acquisition(uint64_t id);
  void write_slot(const AcqInfo& a);
  void forget_slot(const AcqInfo& a, int rows);
  uint64_t acq_base() const;
  uint64_t desc_base() const;
  uint64_t cpl_base() const;
  size_t image_row_bytes(const EnsembleParams& p) const;
  int acq_length_setting() const;
  uint32_t read_value(uint32_t addr, uint32_t* check_mask, bool* mapped) const;
  bool writable(uint32_t addr) const;
  bool mapped(uint32_t addr) const;
  void warn(const std::string& text);
  bool has_unsettled() const;
  void note_take();
  FreeRange read_free();

  int num_channels_;
  int row_bytes_;
  Memory memory_;
  bool track_ring_ = true;
  bool auto_retire_ = true;
  bool fifo_drops_possible_ = false;

  // Registers
  uint32_t ctrl_enable_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t acq_length_ = 2560;
  uint32_t acq_base_low_ = 0, acq_base_high_ = 0;
  uint32_t desc_base_low_ = 0, desc_base_high_ = 0;
  uint32_t desc_size_ = 0, desc_head_ = 0, desc_tail_ = 0;
  uint32_t cpl_base_low_ = 0, cpl_base_high_ = 0;
  uint32_t cpl_size_ = 0, cpl_head_ = 0, cpl_tail_ = 0;
  uint32_t offset_[128]{};
  uint32_t mask_[4]{};
  uint32_t eq_[3]{};
  uint32_t interp_[kCoefSets][kNumTaps]{};
  uint32_t cnt_captured_ = 0, cnt_drop_ring_ = 0, cnt_drop_fifo_ = 0, cnt_write_err_ = 0;
  uint32_t cnt_discarded_ = 0, cnt_ignored_ = 0, cnt_capture_sat_ = 0, cnt_out_sat_ = 0;
  uint32_t cnt_ensembles_ = 0, cnt_aborted_ = 0, perf_angles_ = 0;
  bool capture_sat_known_ = true, out_sat_known_ = true, perf_angles_known_ = true;
  bool discarded_known_ = true;

  // Frame domain
  CaptureState capture_state_ = CaptureState::kDisarmed;
  bool disarm_pending_ = false;
  bool arming_waits_ = false;
  int records_in_flight_ = 0;
  uint32_t epoch_count_ = 0;
  bool in_acq_ = false;
  uint64_t current_acq_ = 0;
  int current_rows_ = 0;
  int current_limit_ = 0;
  int next_slot_ = 0;
  int64_t slot_occupant_[64];

  // Bounds of FREE_MIN since the last read of ACQ_FREE
  bool ring_still_ = true;
  int free_min_low_ = 64;
  int free_min_high_ = 64;
  FreeRange last_free_read_{64, 64, 64, 64};

  // Engine
  bool halted_ = false;
  uint8_t halt_cause_ = kHaltNone;
  uint64_t consumed_ = 0;  // descriptors read since reset
  uint32_t ensemble_count_ = 0;
  uint32_t cursor_epoch_ = 1;
  uint32_t cursor_seq_ = 0;
  std::deque<Ensemble> waiting_;   // applied, numbers not yet fixed
  std::deque<Ensemble> resolved_;  // numbers fixed, record not yet written

  std::map<uint32_t, Epoch> epochs_;
  std::map<uint64_t, AcqInfo> acqs_;
  uint32_t unsettled_ = 0;
  uint64_t next_acq_id_ = 0;

  std::set<uint32_t> rf_errors_, img_errors_, record_errors_;
  std::set<std::pair<uint32_t, uint32_t>> cap_errors_, fifo_drops_;
  std::set<uint64_t> desc_errors_;

  std::vector<RecordResult> records_;
  std::vector<std::string> warnings_;
};

}  // namespace cbf
