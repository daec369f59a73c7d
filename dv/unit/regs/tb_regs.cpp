// Register file testbench checker. A cycle model of the register map, written from the
// specification, predicts every output of the design; the block model checks the
// decode and the plain register part of that prediction, and the C register header
// is checked against the block model's constants and record and descriptor packing.

#include <svdpi.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "../../../sw/cbf_regs.h"
#include "../../model/cbf_block.h"

namespace {

constexpr int kMaxErrors = 20;
constexpr int kNumCounters = 18;
constexpr int kPerfCycles = 10;
constexpr int kNumCauses = 6;
// Busy and the idle causes, of which exactly one counts with every counted cycle
constexpr int kCauseCounters[kNumCauses] = {11, 12, 14, 16, 15, 17};
constexpr int kIrqBits = 5;
constexpr int kCntDropRing = 1;
constexpr int kCntDropFifo = 2;
constexpr int kCntDiscarded = 4;
constexpr int kCntIgnored = 5;
constexpr int kCntCaptureSat = 6;
constexpr int kCntOutSat = 7;
// Counters whose increment may exceed one reach the count a cycle after their input
constexpr int kWideCounters[] = {kCntDropRing, kCntDropFifo, kCntDiscarded,
                                 kCntIgnored,  kCntCaptureSat, kCntOutSat};
constexpr uint32_t kCountMask = 0xFFFFu;
// A counter keeps its low 16 bits apart from the rest, with the carry between them
// registered. Reads are counted by their setup cycle's distance from the cycle of the
// add that carries, when no other carry of that counter is as near.
constexpr uint32_t kLowHalf = 0xFFFFu;
constexpr int kCarryFirst = -2;
constexpr int kCarryLast = 3;
constexpr int kCarryPhases = kCarryLast - kCarryFirst + 1;
constexpr int kNumCoefs = CBF_INTERP_SETS * CBF_INTERP_TAPS;
constexpr uint32_t kAcqLengthReset = 2560;
constexpr uint32_t kSlots = CBF_NUM_SLOTS;
// ID of release 1.1 (block 0xCBF0, coefficient map 3) and PARAM's half-pitch flag
constexpr uint32_t kIdValue = 0xCBF00311u;
constexpr uint32_t kParamHalfPitch = 1u << 31;
constexpr uint32_t kParamAngles = 32;

// Header against the block model
static_assert(CBF_REG_ID == cbf::reg::kId, "ID");
static_assert(CBF_REG_PARAM == cbf::reg::kParam, "PARAM");
static_assert(CBF_REG_CTRL == cbf::reg::kCtrl, "CTRL");
static_assert(CBF_REG_STATUS == cbf::reg::kStatus, "STATUS");
static_assert(CBF_REG_IRQ_STATUS == cbf::reg::kIrqStatus, "IRQ_STATUS");
static_assert(CBF_REG_IRQ_ENABLE == cbf::reg::kIrqEnable, "IRQ_ENABLE");
static_assert(CBF_REG_ACQ_LENGTH == cbf::reg::kAcqLength, "ACQ_LENGTH");
static_assert(CBF_REG_ACQ_BASE_LOW == cbf::reg::kAcqBaseLow, "ACQ_BASE_LOW");
static_assert(CBF_REG_ACQ_BASE_HIGH == cbf::reg::kAcqBaseHigh, "ACQ_BASE_HIGH");
static_assert(CBF_REG_DESC_BASE_LOW == cbf::reg::kDescBaseLow, "DESC_BASE_LOW");
static_assert(CBF_REG_DESC_BASE_HIGH == cbf::reg::kDescBaseHigh, "DESC_BASE_HIGH");
static_assert(CBF_REG_DESC_SIZE == cbf::reg::kDescSize, "DESC_SIZE");
static_assert(CBF_REG_DESC_HEAD == cbf::reg::kDescHead, "DESC_HEAD");
static_assert(CBF_REG_DESC_TAIL == cbf::reg::kDescTail, "DESC_TAIL");
static_assert(CBF_REG_CPL_BASE_LOW == cbf::reg::kCplBaseLow, "CPL_BASE_LOW");
static_assert(CBF_REG_CPL_BASE_HIGH == cbf::reg::kCplBaseHigh, "CPL_BASE_HIGH");
static_assert(CBF_REG_CPL_SIZE == cbf::reg::kCplSize, "CPL_SIZE");
static_assert(CBF_REG_CPL_HEAD == cbf::reg::kCplHead, "CPL_HEAD");
static_assert(CBF_REG_CPL_TAIL == cbf::reg::kCplTail, "CPL_TAIL");
static_assert(CBF_REG_CNT_CAPTURED == cbf::reg::kCntCaptured, "CNT_CAPTURED");
static_assert(CBF_REG_CNT_DROP_RING == cbf::reg::kCntDropRing, "CNT_DROP_RING");
static_assert(CBF_REG_CNT_DROP_FIFO == cbf::reg::kCntDropFifo, "CNT_DROP_FIFO");
static_assert(CBF_REG_CNT_WRITE_ERR == cbf::reg::kCntWriteErr, "CNT_WRITE_ERR");
static_assert(CBF_REG_CNT_DISCARDED == cbf::reg::kCntDiscarded, "CNT_DISCARDED");
static_assert(CBF_REG_CNT_IGNORED_FRAMES == cbf::reg::kCntIgnoredFrames, "CNT_IGNORED_FRAMES");
static_assert(CBF_REG_CNT_CAPTURE_SAT == cbf::reg::kCntCaptureSat, "CNT_CAPTURE_SAT");
static_assert(CBF_REG_CNT_OUT_SAT == cbf::reg::kCntOutSat, "CNT_OUT_SAT");
static_assert(CBF_REG_CNT_ENSEMBLES == cbf::reg::kCntEnsembles, "CNT_ENSEMBLES");
static_assert(CBF_REG_CNT_ABORTED == cbf::reg::kCntAborted, "CNT_ABORTED");
static_assert(CBF_REG_PERF_CYCLES == cbf::reg::kPerfCycles, "PERF_CYCLES");
static_assert(CBF_REG_PERF_BUSY == cbf::reg::kPerfBusy, "PERF_BUSY");
static_assert(CBF_REG_PERF_STARVED == cbf::reg::kPerfStarved, "PERF_STARVED");
static_assert(CBF_REG_PERF_ANGLES == cbf::reg::kPerfAngles, "PERF_ANGLES");
static_assert(CBF_REG_PERF_STALL_ROWS == cbf::reg::kPerfStallRows, "PERF_STALL_ROWS");
static_assert(CBF_REG_PERF_STALL_OUT == cbf::reg::kPerfStallOut, "PERF_STALL_OUT");
static_assert(CBF_REG_PERF_STALL_DELAY == cbf::reg::kPerfStallDelay, "PERF_STALL_DELAY");
static_assert(CBF_REG_PERF_IDLE == cbf::reg::kPerfIdle, "PERF_IDLE");
static_assert(CBF_REG_OFFSET(0) == cbf::reg::kOffset, "OFFSET");
static_assert(CBF_REG_MASK(0) == cbf::reg::kMask, "MASK");
static_assert(CBF_REG_EQ_COEF(0) == cbf::reg::kEqCoef, "EQ_COEF");
static_assert(CBF_REG_INTERP_COEF(0, 0) == cbf::reg::kInterpCoef, "INTERP_COEF");
static_assert(CBF_REG_INTERP_COEF(1, 0) == cbf::reg::kInterpCoef + cbf::reg::kInterpCoefStride,
              "INTERP_COEF phase");
static_assert(CBF_INTERP_PHASES == cbf::kNumPhases, "INTERP phases");
static_assert(CBF_INTERP_SETS == cbf::kCoefSets, "INTERP stored phases");
static_assert(CBF_INTERP_TAPS == cbf::kNumTaps, "INTERP taps");
static_assert(CBF_INTERP_TAP_LEAD == cbf::kTapLead, "INTERP tap lead");
static_assert(CBF_CTRL_ENABLE_MASK == cbf::reg::kCtrlEnable, "CTRL.ENABLE");
static_assert(CBF_CTRL_ARM_MASK == cbf::reg::kCtrlArm, "CTRL.ARM");
static_assert(CBF_CTRL_DISARM_MASK == cbf::reg::kCtrlDisarm, "CTRL.DISARM");
static_assert(CBF_CTRL_RESUME_MASK == cbf::reg::kCtrlResume, "CTRL.RESUME");
static_assert(CBF_STATUS_ARMED_MASK == cbf::reg::kStatusArmed, "STATUS.ARMED");
static_assert(CBF_STATUS_ARMING_MASK == cbf::reg::kStatusArming, "STATUS.ARMING");
static_assert(CBF_STATUS_HALTED_MASK == cbf::reg::kStatusHalted, "STATUS.HALTED");
static_assert(CBF_STATUS_BUSY_MASK == cbf::reg::kStatusBusy, "STATUS.BUSY");
static_assert(CBF_IRQ_RECORD_MASK == cbf::reg::kIrqRecord, "IRQ.RECORD");
static_assert(CBF_IRQ_HALT_MASK == cbf::reg::kIrqHalt, "IRQ.HALT");
static_assert(CBF_IRQ_DROP_MASK == cbf::reg::kIrqDrop, "IRQ.DROP");
static_assert(CBF_IRQ_DISCARD_MASK == cbf::reg::kIrqDiscard, "IRQ.DISCARD");
static_assert(CBF_IRQ_ERROR_MASK == cbf::reg::kIrqError, "IRQ.ERROR");
static_assert(CBF_HALT_BAD_COUNT == cbf::kHaltBadCount, "HALT_CAUSE 1");
static_assert(CBF_HALT_READ_ERROR == cbf::kHaltReadError, "HALT_CAUSE 2");
static_assert(CBF_CPL_OK == cbf::kStatusOk, "OK");
static_assert(CBF_CPL_DROPPED == cbf::kStatusDropped, "DROPPED");
static_assert(CBF_CPL_ALL_DROPPED == cbf::kStatusAllDropped, "ALL_DROPPED");
static_assert(CBF_CPL_RF_READ_ERR == cbf::kStatusRfReadErr, "RF_READ_ERR");
static_assert(CBF_CPL_IMG_WRITE_ERR == cbf::kStatusImgWriteErr, "IMG_WRITE_ERR");
static_assert(CBF_CPL_CAP_WRITE_ERR == cbf::kStatusCapWriteErr, "CAP_WRITE_ERR");
static_assert(CBF_CPL_INVALID == cbf::kStatusInvalid, "INVALID");
static_assert(CBF_CPL_EPOCH_END == cbf::kStatusEpochEnd, "EPOCH_END");

// Counters in address order; the first ten are the CNT_ block, then the PERF_ block
const uint32_t kCounterAddr[kNumCounters] = {
    CBF_REG_CNT_CAPTURED,    CBF_REG_CNT_DROP_RING,      CBF_REG_CNT_DROP_FIFO,
    CBF_REG_CNT_WRITE_ERR,   CBF_REG_CNT_DISCARDED,      CBF_REG_CNT_IGNORED_FRAMES,
    CBF_REG_CNT_CAPTURE_SAT, CBF_REG_CNT_OUT_SAT,        CBF_REG_CNT_ENSEMBLES,
    CBF_REG_CNT_ABORTED,     CBF_REG_PERF_CYCLES,        CBF_REG_PERF_BUSY,
    CBF_REG_PERF_STARVED,    CBF_REG_PERF_ANGLES,        CBF_REG_PERF_STALL_ROWS,
    CBF_REG_PERF_STALL_OUT,  CBF_REG_PERF_STALL_DELAY,   CBF_REG_PERF_IDLE};

enum Cover {
  kCovRead,
  kCovWrite,
  kCovUnmappedRead,
  kCovUnmappedWrite,
  kCovPartialWrite,
  kCovReadOnlyWrite,
  kCovBackToBack,
  kCovAfterGap,
  kCovLowAddressBits,
  kCovIncrementRead,
  kCovSetClearSame,
  kCovArmTaken,
  kCovArmIgnored,
  kCovArmDisarm,
  kCovDisarm,
  kCovResume,
  kCovArmHeld,
  kCovHoldRelease,
  kCovArmDropped,
  kCovDisarmWaiting,
  kCovFirstCycleAfterReset,
  kCovResetInTransfer,
  kCovWrap,
  kCovIrqHigh,
  kCovBlockRead,
  kCovBlockEpoch,
  kCovCauseSplit,
  kCovNewCauses,
  kCovReservedRead,
  kCovReservedWrite,
  kCovDiscardIdle,
  kCovDiscardEmpty,
  kCovCountIdle,
  kCovFreeRead,
  kCovFreeMinBelow,
  kCovFreeMinZero,
  kCovFreeFull,
  kCovFreeAccessLow,
  kCovFreeWrite,
  kCovFreeResetLow,
  kCovIdRead,
  kCovParamRead,
  kCount
};

const char* const kCoverName[kCount] = {
    "reads checked",
    "writes committed",
    "unmapped reads",
    "unmapped writes",
    "writes with partial strobes",
    "writes to read-only registers",
    "setup right after an access",
    "setup after idle cycles",
    "accesses with address bits [1:0] set",
    "counter reads in an increment cycle",
    "interrupt clear and set in one cycle",
    "ARM taken",
    "ARM while arming",
    "ARM and DISARM in one write",
    "DISARM pulses",
    "RESUME pulses",
    "ARM taken while both coefficient sets are held",
    "epoch start at the release of a held arming",
    "held arming dropped by a frame reset",
    "DISARM while an arming waits",
    "setup in the first cycle after reset",
    "resets during a transfer",
    "counter wraps",
    "cycles with the interrupt high",
    "reads checked against the block model",
    "epoch numbers checked against the block model",
    "cycle splits read back with the counters stopped",
    "nonzero PERF_STALL_DELAY and PERF_IDLE reads",
    "reads of reserved coefficient words",
    "writes to reserved coefficient words",
    "discard counts with the done strobe low",
    "discards of no slot",
    "frame counts with the valid strobe low",
    "ACQ_FREE reads",
    "ACQ_FREE reads with FREE_MIN below FREE",
    "ACQ_FREE reads with FREE_MIN 0",
    "ACQ_FREE reads with every slot free",
    "FREE_MIN from the access phase of the read before",
    "writes to ACQ_FREE",
    "core resets with FREE_MIN below the slot count",
    "ID reads",
    "PARAM reads",
};

struct Pending {
  bool valid = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool slverr = false;
  long cycle = 0;
};

// What the design shows in one cycle, and what it is given
struct Cycle {
  bool rst_n, psel, penable, pwrite;
  uint32_t paddr, pwdata, pstrb;
  uint32_t prdata;
  bool pready, pslverr, irq;
  bool enable, arm, disarm, resume;
  bool armed, arming, halted, busy;
  uint32_t halt_cause;
  uint32_t irq_set;
  uint32_t desc_head, cpl_head;
  uint32_t inc[kNumCounters];
  uint32_t epoch;
  bool epoch_start;
  uint32_t acq_free;
  uint32_t ring[10];
  uint32_t acq_length;
  bool arm_hold, arm_dropped;
};

struct Checker {
  int nc = 128;
  int mask_words = 4;
  int depths = 8;
  long cycle = 0;
  long errors = 0;
  long cover[kCount] = {};
  std::unique_ptr<cbf::Block> block;

  // Register state
  uint32_t enable = 0, irq_status = 0, irq_enable = 0, acq_length = kAcqLengthReset;
  uint32_t acq_base_low = 0, acq_base_high = 0, desc_base_low = 0, desc_base_high = 0;
  uint32_t desc_size = 0, desc_tail = 0, cpl_base_low = 0, cpl_base_high = 0;
  uint32_t cpl_size = 0, cpl_tail = 0;
  std::vector<uint32_t> offset, mask;
  uint32_t eq[3] = {1024, 0, 0};
  uint32_t interp[kNumCoefs] = {};
  uint32_t counter[kNumCounters] = {};
  // Carries into the high half and reads of each counter, kept until every carry
  // near a read is known; reads by distance, for event and for wide counters, and
  // reads near the carry from 0x0000_FFFF to 0x0001_0000
  struct Carry {
    long cycle;
    bool first;
  };
  std::vector<Carry> carries[kNumCounters];
  std::vector<long> carry_window_reads[kNumCounters];
  long carry_reads[2][kCarryPhases] = {};
  long first_carry_reads = 0;
  // Increments of the wide counters taken in the previous cycle
  uint32_t wide_inc[kNumCounters] = {};
  // PERF_CYCLES and the causes count one cycle behind CTRL.ENABLE
  uint32_t perf_enable = 0;
  // First cycle from which the cycle counters hold still, or -1 while they run
  long frozen_since = -1;
  // Last read of PERF_CYCLES and of each cause: value and setup cycle
  uint32_t split_value[kNumCounters] = {};
  long split_cycle[kNumCounters] = {};
  uint32_t epoch = 0;
  bool arm_wait = false;
  // The block model has no engine here, so it cannot know when the sets are held; its
  // epoch number is compared only until an arming is held or the model itself waits
  bool block_epoch_valid = true;
  bool arm = false, disarm = false, resume = false, epoch_start = false;
  bool next_arm = false, next_disarm = false, next_resume = false;
  // The ring's free count in every cycle since the access phase of the last read of
  // ACQ_FREE, or since the first cycle after reset
  std::vector<uint32_t> free_since;
  bool free_since_read = false;

  // Interface state
  bool ready = false;  // the last clock edge was out of reset
  Pending pending;
  bool last_access = false;
  bool last_psel = false;
  bool last_arming = false;
  bool block_ctrl_due = false;
  uint32_t block_ctrl_data = 0;

  void error(const char* fmt, ...) {
    errors++;
    if (errors > kMaxErrors) return;
    va_list args;
    va_start(args, fmt);
    std::printf("tb_regs: cycle %ld: ", cycle);
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
  }

  void reset_state() {
    enable = irq_status = irq_enable = 0;
    acq_length = kAcqLengthReset;
    acq_base_low = acq_base_high = desc_base_low = desc_base_high = 0;
    desc_size = desc_tail = cpl_base_low = cpl_base_high = cpl_size = cpl_tail = 0;
    std::fill(offset.begin(), offset.end(), 0u);
    std::fill(mask.begin(), mask.end(), 0u);
    eq[0] = 1024;
    eq[1] = eq[2] = 0;
    std::fill(std::begin(interp), std::end(interp), 0u);
    std::fill(std::begin(counter), std::end(counter), 0u);
    for (int k = 0; k < kNumCounters; k++) {
      carries[k].clear();
      carry_window_reads[k].clear();
    }
    std::fill(std::begin(wide_inc), std::end(wide_inc), 0u);
    perf_enable = 0;
    frozen_since = -1;
    std::fill(std::begin(split_cycle), std::end(split_cycle), -1L);
    epoch = 0;
    arm_wait = false;
    block_epoch_valid = true;
    arm = disarm = resume = epoch_start = false;
    next_arm = next_disarm = next_resume = false;
    ready = false;
    pending = Pending{};
    block_ctrl_due = false;
    free_since.clear();
    free_since_read = false;
  }

  static bool is_wide(int k) {
    for (int j : kWideCounters) {
      if (j == k) return true;
    }
    return false;
  }

  static bool is_cause(int k) {
    for (int j : kCauseCounters) {
      if (j == k) return true;
    }
    return false;
  }

  // What counter k adds at the coming clock edge
  uint32_t increment(int k, const Cycle& c) const {
    if (k == kPerfCycles) return perf_enable;
    if (is_cause(k)) return perf_enable ? c.inc[k] : 0u;
    if (is_wide(k)) return wide_inc[k];
    return c.inc[k];
  }

  // A read of PERF_CYCLES or a cause; once all seven were read with the counters
  // stopped, the causes must add up to the cycles
  void split_read(int k, uint32_t value, long setup_cycle) {
    split_value[k] = value;
    split_cycle[k] = setup_cycle;
    if ((k == 16 || k == 17) && value != 0) cover[kCovNewCauses]++;
    if (frozen_since < 0 || split_cycle[kPerfCycles] < frozen_since) return;
    uint32_t sum = 0;
    for (int j : kCauseCounters) {
      if (split_cycle[j] < frozen_since) return;
      sum += split_value[j];
    }
    if (sum != split_value[kPerfCycles]) {
      error("busy and idle causes read back as %u in all, PERF_CYCLES as %u", sum, split_value[kPerfCycles]);
    }
    cover[kCovCauseSplit]++;
    std::fill(std::begin(split_cycle), std::end(split_cycle), -1L);
  }

  // Reads whose nearby carries are all known by the end of this cycle
  void count_carry_reads(int k) {
    std::vector<long>& reads = carry_window_reads[k];
    std::vector<Carry>& near = carries[k];
    size_t kept = 0;
    for (long setup_cycle : reads) {
      if (setup_cycle - kCarryFirst > cycle) {
        reads[kept++] = setup_cycle;
        continue;
      }
      int found = 0;
      const Carry* only = nullptr;
      for (const Carry& carry : near) {
        long distance = setup_cycle - carry.cycle;
        if (distance >= kCarryFirst && distance <= kCarryLast) {
          found++;
          only = &carry;
        }
      }
      if (found != 1) continue;
      carry_reads[is_wide(k) ? 1 : 0][setup_cycle - only->cycle - kCarryFirst]++;
      if (only->first) first_carry_reads++;
    }
    reads.resize(kept);
    near.erase(std::remove_if(near.begin(), near.end(),
                              [this](const Carry& carry) { return carry.cycle < cycle - 16; }),
               near.end());
  }

  static int counter_index(uint32_t a) {
    for (int k = 0; k < kNumCounters; k++) {
      if (kCounterAddr[k] == a) return k;
    }
    return -1;
  }

  bool in_offset(uint32_t a) const { return a >= CBF_REG_OFFSET(0) && a < CBF_REG_OFFSET(nc); }
  bool in_mask(uint32_t a) const { return a >= CBF_REG_MASK(0) && a < CBF_REG_MASK(mask_words); }
  bool in_eq(uint32_t a) const { return a >= CBF_REG_EQ_COEF(0) && a < CBF_REG_EQ_COEF(3); }
  // Every stored phase has 32 bytes of the map; the words past its taps are reserved,
  // read 0 and ignore writes
  bool in_interp(uint32_t a) const {
    return a >= CBF_REG_INTERP_COEF(0, 0) && a < CBF_REG_INTERP_COEF(CBF_INTERP_SETS, 0);
  }
  static uint32_t interp_tap(uint32_t a) { return (a - CBF_REG_INTERP_COEF(0, 0)) % 32u / 4u; }
  static int interp_index(uint32_t a) {
    uint32_t phase = (a - CBF_REG_INTERP_COEF(0, 0)) / 32u;
    return int(phase * CBF_INTERP_TAPS + interp_tap(a));
  }
  bool interp_reserved(uint32_t a) const { return in_interp(a) && interp_tap(a) >= CBF_INTERP_TAPS; }

  // Registers that only hold what software wrote, and so are predicted by the block model
  bool plain(uint32_t a) const {
    switch (a) {
      case CBF_REG_ID:
      case CBF_REG_PARAM:
      case CBF_REG_IRQ_ENABLE:
      case CBF_REG_ACQ_LENGTH:
      case CBF_REG_ACQ_BASE_LOW:
      case CBF_REG_ACQ_BASE_HIGH:
      case CBF_REG_DESC_BASE_LOW:
      case CBF_REG_DESC_BASE_HIGH:
      case CBF_REG_DESC_SIZE:
      case CBF_REG_DESC_TAIL:
      case CBF_REG_CPL_BASE_LOW:
      case CBF_REG_CPL_BASE_HIGH:
      case CBF_REG_CPL_SIZE:
      case CBF_REG_CPL_TAIL:
        return true;
      default:
        return in_offset(a) || in_mask(a) || in_eq(a) || in_interp(a);
    }
  }

  bool mapped(uint32_t a) const {
    switch (a) {
      case CBF_REG_ID:
      case CBF_REG_PARAM:
      case CBF_REG_CTRL:
      case CBF_REG_STATUS:
      case CBF_REG_IRQ_STATUS:
      case CBF_REG_DESC_HEAD:
      case CBF_REG_CPL_HEAD:
      case CBF_REG_ACQ_FREE:
        return true;
      default:
        return plain(a) || counter_index(a) >= 0;
    }
  }

  bool writable(uint32_t a) const {
    if (a == CBF_REG_CTRL || a == CBF_REG_IRQ_STATUS) return true;
    return plain(a) && a != CBF_REG_ID && a != CBF_REG_PARAM;
  }

  uint32_t read(uint32_t a, const Cycle& c) const {
    if (in_offset(a)) return offset[(a - CBF_REG_OFFSET(0)) / 4];
    if (in_mask(a)) return mask[(a - CBF_REG_MASK(0)) / 4];
    if (in_eq(a)) return eq[(a - CBF_REG_EQ_COEF(0)) / 4];
    if (interp_reserved(a)) return 0;
    if (in_interp(a)) return interp[interp_index(a)];
    int k = counter_index(a);
    if (k >= 0) return counter[k];
    switch (a) {
      case CBF_REG_ID:
        return kIdValue;
      case CBF_REG_PARAM:
        return uint32_t(nc) | uint32_t(depths) << 8 | kSlots << 16 | kParamAngles << 24 |
               kParamHalfPitch;
      case CBF_REG_CTRL:
        return enable;
      case CBF_REG_STATUS: {
        // An arming taken in this cycle already shows as arming and not armed, and the
        // epoch moves on as soon as the arming proceeds
        bool taking = arm && !c.arming;
        bool going = (taking || (arm_wait && c.arming)) && !c.arm_hold;
        uint32_t shown = going ? ((epoch + 1) & 0xFFu) : epoch;
        return ((c.armed && !taking) ? CBF_STATUS_ARMED_MASK : 0u) |
               ((c.arming || taking) ? CBF_STATUS_ARMING_MASK : 0u) |
               (c.halted ? CBF_STATUS_HALTED_MASK : 0u) |
               CBF_FIELD_PUT(c.halt_cause, CBF_STATUS_HALT_CAUSE) |
               (c.busy ? CBF_STATUS_BUSY_MASK : 0u) | CBF_FIELD_PUT(shown, CBF_STATUS_EPOCH);
      }
      case CBF_REG_IRQ_STATUS:
        return irq_status;
      case CBF_REG_IRQ_ENABLE:
        return irq_enable;
      case CBF_REG_ACQ_LENGTH:
        return acq_length;
      case CBF_REG_ACQ_BASE_LOW:
        return acq_base_low;
      case CBF_REG_ACQ_BASE_HIGH:
        return acq_base_high;
      case CBF_REG_DESC_BASE_LOW:
        return desc_base_low;
      case CBF_REG_DESC_BASE_HIGH:
        return desc_base_high;
      case CBF_REG_DESC_SIZE:
        return desc_size;
      case CBF_REG_DESC_HEAD:
        return c.desc_head;
      case CBF_REG_DESC_TAIL:
        return desc_tail;
      case CBF_REG_CPL_BASE_LOW:
        return cpl_base_low;
      case CBF_REG_CPL_BASE_HIGH:
        return cpl_base_high;
      case CBF_REG_CPL_SIZE:
        return cpl_size;
      case CBF_REG_CPL_HEAD:
        return c.cpl_head;
      case CBF_REG_CPL_TAIL:
        return cpl_tail;
      case CBF_REG_ACQ_FREE: {
        uint32_t low = *std::min_element(free_since.begin(), free_since.end());
        return CBF_FIELD_PUT(c.acq_free, CBF_ACQ_FREE) | CBF_FIELD_PUT(low, CBF_ACQ_FREE_MIN);
      }
      default:
        return 0;
    }
  }

  // A full-strobe write to a writable register; returns the interrupt bits it clears
  uint32_t write(uint32_t a, uint32_t d) {
    if (in_offset(a)) {
      offset[(a - CBF_REG_OFFSET(0)) / 4] = d & CBF_OFFSET_MASK;
      return 0;
    }
    if (in_mask(a)) {
      uint32_t bits = nc < 32 ? (1u << nc) - 1u : 0xFFFFFFFFu;
      mask[(a - CBF_REG_MASK(0)) / 4] = d & bits;
      return 0;
    }
    if (in_eq(a)) {
      eq[(a - CBF_REG_EQ_COEF(0)) / 4] = d & CBF_COEF_MASK;
      return 0;
    }
    if (interp_reserved(a)) {
      cover[kCovReservedWrite]++;
      return 0;
    }
    if (in_interp(a)) {
      interp[interp_index(a)] = d & CBF_COEF_MASK;
      return 0;
    }
    switch (a) {
      case CBF_REG_CTRL:
        enable = d & CBF_CTRL_ENABLE_MASK;
        next_arm = (d & CBF_CTRL_ARM_MASK) != 0;
        next_disarm = (d & CBF_CTRL_DISARM_MASK) != 0 && !next_arm;
        next_resume = (d & CBF_CTRL_RESUME_MASK) != 0;
        if (next_arm && (d & CBF_CTRL_DISARM_MASK)) cover[kCovArmDisarm]++;
        return 0;
      case CBF_REG_IRQ_STATUS:
        return d & CBF_IRQ_ALL_MASK;
      case CBF_REG_IRQ_ENABLE:
        irq_enable = d & CBF_IRQ_ALL_MASK;
        return 0;
      case CBF_REG_ACQ_LENGTH:
        acq_length = d & CBF_ACQ_LENGTH_MASK;
        return 0;
      case CBF_REG_ACQ_BASE_LOW:
        acq_base_low = d & CBF_ACQ_BASE_LOW_MASK;
        return 0;
      case CBF_REG_ACQ_BASE_HIGH:
        acq_base_high = d & CBF_BASE_HIGH_MASK;
        return 0;
      case CBF_REG_DESC_BASE_LOW:
        desc_base_low = d & CBF_RING_BASE_LOW_MASK;
        return 0;
      case CBF_REG_DESC_BASE_HIGH:
        desc_base_high = d & CBF_BASE_HIGH_MASK;
        return 0;
      case CBF_REG_DESC_SIZE:
        desc_size = d & CBF_RING_INDEX_MASK;
        return 0;
      case CBF_REG_DESC_TAIL:
        desc_tail = d & CBF_RING_INDEX_MASK;
        return 0;
      case CBF_REG_CPL_BASE_LOW:
        cpl_base_low = d & CBF_RING_BASE_LOW_MASK;
        return 0;
      case CBF_REG_CPL_BASE_HIGH:
        cpl_base_high = d & CBF_BASE_HIGH_MASK;
        return 0;
      case CBF_REG_CPL_SIZE:
        cpl_size = d & CBF_RING_INDEX_MASK;
        return 0;
      case CBF_REG_CPL_TAIL:
        cpl_tail = d & CBF_RING_INDEX_MASK;
        return 0;
      default:
        error("model write to 0x%03x has no register", a);
        return 0;
    }
  }

  void expect(const char* what, uint32_t got, uint32_t want) {
    if (got != want) error("%s is 0x%08x, expected 0x%08x", what, got, want);
  }

  void check_outputs(const Cycle& c, const svOpenArrayHandle offset_out,
                     const svOpenArrayHandle mask_out, const svOpenArrayHandle eq_out,
                     const svOpenArrayHandle interp_out) {
    expect("o_irq", c.irq, (irq_status & irq_enable) != 0);
    expect("o_enable", c.enable, enable);
    expect("o_arm", c.arm, arm);
    expect("o_disarm", c.disarm, disarm);
    expect("o_resume", c.resume, resume);
    expect("o_epoch", c.epoch, epoch);
    expect("o_epoch_start", c.epoch_start, epoch_start);
    expect("o_acq_base low word", c.ring[0], acq_base_low);
    expect("o_acq_base high byte", c.ring[1], acq_base_high);
    expect("o_desc_base low word", c.ring[2], desc_base_low);
    expect("o_desc_base high byte", c.ring[3], desc_base_high);
    expect("o_desc_size", c.ring[4], desc_size);
    expect("o_desc_tail", c.ring[5], desc_tail);
    expect("o_cpl_base low word", c.ring[6], cpl_base_low);
    expect("o_cpl_base high byte", c.ring[7], cpl_base_high);
    expect("o_cpl_size", c.ring[8], cpl_size);
    expect("o_cpl_tail", c.ring[9], cpl_tail);
    expect("o_acq_length", c.acq_length, acq_length);
    char name[48];
    for (int k = 0; k < nc; k++) {
      std::snprintf(name, sizeof name, "o_offset[%d]", k);
      expect(name, uint32_t(*static_cast<int*>(svGetArrElemPtr1(offset_out, k))), offset[k]);
    }
    for (int w = 0; w < mask_words; w++) {
      std::snprintf(name, sizeof name, "o_mask word %d", w);
      expect(name, uint32_t(*static_cast<int*>(svGetArrElemPtr1(mask_out, w))), mask[w]);
    }
    for (int k = 0; k < 3; k++) {
      std::snprintf(name, sizeof name, "o_eq_coef[%d]", k);
      expect(name, uint32_t(*static_cast<int*>(svGetArrElemPtr1(eq_out, k))), eq[k]);
    }
    for (int k = 0; k < kNumCoefs; k++) {
      std::snprintf(name, sizeof name, "o_interp_coef[%d][%d]", k / int(CBF_INTERP_TAPS),
                    k % int(CBF_INTERP_TAPS));
      expect(name, uint32_t(*static_cast<int*>(svGetArrElemPtr1(interp_out, k))), interp[k]);
    }
    if (c.irq) cover[kCovIrqHigh]++;
  }

  // Setup phase: the response is fixed by the state of this cycle
  void setup(const Cycle& c) {
    uint32_t a = c.paddr & 0xFFCu;
    pending.valid = true;
    pending.write = c.pwrite;
    pending.addr = a;
    pending.slverr = !mapped(a);
    pending.data = pending.slverr ? 0u : read(a, c);
    pending.cycle = cycle;
    if (last_access) cover[kCovBackToBack]++;
    else cover[kCovAfterGap]++;
    if ((c.paddr & 3u) != 0 && !pending.slverr) cover[kCovLowAddressBits]++;
    if (!ready) cover[kCovFirstCycleAfterReset]++;
    int k = counter_index(a);
    if (!c.pwrite && k >= 0 && increment(k, c) != 0) cover[kCovIncrementRead]++;
    if (!c.pwrite && k >= 0) carry_window_reads[k].push_back(cycle);
    if (!c.pwrite && a == CBF_REG_ID) cover[kCovIdRead]++;
    if (!c.pwrite && a == CBF_REG_PARAM) cover[kCovParamRead]++;
    if (!c.pwrite && a == CBF_REG_ACQ_FREE) {
      uint32_t shown = CBF_FIELD_GET(pending.data, CBF_ACQ_FREE);
      uint32_t low = CBF_FIELD_GET(pending.data, CBF_ACQ_FREE_MIN);
      if (low < shown) cover[kCovFreeMinBelow]++;
      if (low == 0) cover[kCovFreeMinZero]++;
      if (shown == kSlots) cover[kCovFreeFull]++;
      // The count of the last read's access phase alone is the lowest
      if (free_since_read && free_since.size() >= 2 && free_since[0] == low &&
          *std::min_element(free_since.begin() + 1, free_since.end()) > low) {
        cover[kCovFreeAccessLow]++;
      }
    }
    if (c.pwrite && a == CBF_REG_ACQ_FREE) cover[kCovFreeWrite]++;

    // Block model: decode of every address, values of the plain registers, epoch number
    cbf::RegisterRead b = block->apb_read(c.paddr);
    if (b.slverr != pending.slverr) {
      error("block model and register model disagree on the decode of 0x%03x", c.paddr);
    }
    if (!c.pwrite && plain(a) && (b.data & b.check_mask) != (pending.data & b.check_mask)) {
      error("block model reads 0x%08x at 0x%03x, register model 0x%08x", b.data, a, pending.data);
    }
    if (!c.pwrite && plain(a)) cover[kCovBlockRead]++;
    if (!c.pwrite && a == CBF_REG_STATUS && block_epoch_valid) {
      uint32_t block_epoch = CBF_FIELD_GET(b.data, CBF_STATUS_EPOCH);
      if (block_epoch != (epoch & 0xFFu)) {
        error("block model epoch %u, register model %u", block_epoch, epoch & 0xFFu);
      }
      cover[kCovBlockEpoch]++;
    }
  }

  // Access phase: the response of the transfer set up in the last cycle
  void access(const Cycle& c) {
    if (!pending.valid) {
      error("access phase without a setup phase seen out of reset");
      return;
    }
    if (c.paddr != (pending.addr | (c.paddr & 3u)) || c.pwrite != pending.write) {
      error("testbench changed the transfer between setup and access");
    }
    expect("PSLVERR", c.pslverr, pending.slverr);
    if (!pending.write) {
      char name[40];
      std::snprintf(name, sizeof name, "PRDATA of 0x%03x", pending.addr);
      expect(name, c.prdata, pending.data);
      cover[pending.slverr ? kCovUnmappedRead : kCovRead]++;
      int k = counter_index(pending.addr);
      if (k == kPerfCycles || is_cause(k)) split_read(k, c.prdata, pending.cycle);
      if (interp_reserved(pending.addr)) cover[kCovReservedRead]++;
      // A read of ACQ_FREE restarts the low-water mark from this cycle
      if (pending.addr == CBF_REG_ACQ_FREE && !pending.slverr) {
        free_since.clear();
        free_since_read = true;
        cover[kCovFreeRead]++;
      }
    }
  }

  void cycle_step(const Cycle& c, const svOpenArrayHandle offset_out,
                  const svOpenArrayHandle mask_out, const svOpenArrayHandle eq_out,
                  const svOpenArrayHandle interp_out) {
    cycle++;
    if (!c.rst_n) {
      if (c.pready) error("PREADY high in reset");
      // The first reset cycle still shows the state from before the reset
      if (!ready) check_outputs(c, offset_out, mask_out, eq_out, interp_out);
      if (ready && last_psel) cover[kCovResetInTransfer]++;
      if (ready && !free_since.empty() &&
          *std::min_element(free_since.begin(), free_since.end()) < kSlots) {
        cover[kCovFreeResetLow]++;
      }
      if (ready) block->core_reset();
      reset_state();
      last_access = false;
      last_psel = c.psel;
      last_arming = false;
      return;
    }

    // Outputs of this cycle
    expect("PREADY", c.pready, ready);
    check_outputs(c, offset_out, mask_out, eq_out, interp_out);
    bool is_setup = c.psel && !c.penable;
    bool is_access = c.psel && c.penable && c.pready;
    if (c.psel && c.penable && !c.pready) error("wait state in an access phase");
    if (is_access) access(c);
    if (c.acq_free > kSlots) error("ring stand-in drove %u free slots", c.acq_free);
    free_since.push_back(c.acq_free);

    // The capture stand-in finished or dropped an arming: tell the block model
    if (last_arming && !c.arming) {
      if (c.arm_dropped) {
        block->frame_reset();
        cover[kCovArmDropped]++;
      } else if (!block->arming_waits()) {
        block->arm_done();
      }
    }
    last_arming = c.arming;

    Pending done = pending;
    pending = Pending{};
    if (is_setup) setup(c);

    // CTRL reaches the block model in the cycle of the pulse, after this cycle's reads
    if (block_ctrl_due) {
      block->apb_write(CBF_REG_CTRL, block_ctrl_data);
      block_ctrl_due = false;
    }

    // Clock edge
    uint32_t clear = 0;
    uint32_t enable_now = enable;
    next_arm = next_disarm = next_resume = false;
    // An accepted ARM, or one still waiting while capture keeps it, starts its epoch
    // in the first cycle without the hold
    bool arm_taken = arm && !c.arming;
    bool arm_due = arm_taken || (arm_wait && c.arming);
    if (arm_due && !c.arm_hold) epoch = (epoch + 1) & 0xFFu;
    if (arm_due && c.arm_hold) block_epoch_valid = false;
    if (block->arming_waits()) block_epoch_valid = false;
    if (arm_taken) {
      cover[kCovArmTaken]++;
      if (c.arm_hold) cover[kCovArmHeld]++;
    } else if (arm) {
      cover[kCovArmIgnored]++;
    }
    if (arm_wait && c.arming && !c.arm_hold) cover[kCovHoldRelease]++;
    if (disarm) cover[kCovDisarm]++;
    if (disarm && arm_wait && c.arming) cover[kCovDisarmWaiting]++;
    if (resume) cover[kCovResume]++;
    if (is_access && done.valid && done.write) {
      bool full = (c.pstrb & 0xFu) == 0xFu;
      bool block_slverr;
      if (done.addr == CBF_REG_CTRL && full) {
        block_slverr = false;
        block_ctrl_due = true;
        block_ctrl_data = c.pwdata & ~CBF_CTRL_ENABLE_MASK;
      } else if (done.addr == CBF_REG_IRQ_STATUS) {
        block_slverr = false;
      } else {
        block_slverr = block->apb_write(c.paddr, c.pwdata, uint8_t(c.pstrb));
      }
      if (block_slverr != done.slverr) {
        error("block model PSLVERR differs for a write to 0x%03x", done.addr);
      }
      if (done.slverr) {
        cover[kCovUnmappedWrite]++;
      } else if (!writable(done.addr)) {
        cover[kCovReadOnlyWrite]++;
      } else if (!full) {
        cover[kCovPartialWrite]++;
      } else {
        clear = write(done.addr, c.pwdata);
        cover[kCovWrite]++;
      }
    }
    if (clear & c.irq_set) cover[kCovSetClearSame]++;
    irq_status = (irq_status & ~clear) | (c.irq_set & CBF_IRQ_ALL_MASK);
    int causes = 0;
    for (int k : kCauseCounters) causes += c.inc[k] != 0 ? 1 : 0;
    if (causes != 1) error("testbench drove %d busy and idle causes in one cycle", causes);
    for (int k = 0; k < kNumCounters; k++) {
      uint32_t added = increment(k, c);
      uint32_t next = counter[k] + added;
      if (next < counter[k]) cover[kCovWrap]++;
      if ((counter[k] & kLowHalf) + (added & kLowHalf) > kLowHalf) {
        carries[k].push_back(Carry{cycle, counter[k] == kLowHalf && next == kLowHalf + 1});
      }
      counter[k] = next;
      count_carry_reads(k);
    }
    for (int k : kWideCounters) wide_inc[k] = c.inc[k];
    perf_enable = enable_now;
    if (perf_enable) {
      frozen_since = -1;
    } else if (frozen_since < 0) {
      frozen_since = cycle + 1;
    }
    arm = next_arm;
    disarm = next_disarm;
    resume = next_resume;
    epoch_start = arm_due && !c.arm_hold;
    arm_wait = arm_due && c.arm_hold;
    ready = true;
    last_access = is_access;
    last_psel = c.psel;
  }

  // The ID and PARAM values of the header and the block model against the
  // specification. They are checked at the end, because any error stops the run and
  // the design's own reads should be checked first.
  void check_constants() {
    expect("header ID value", CBF_ID_VALUE, kIdValue);
    expect("block model ID value", cbf::reg::kIdValue, kIdValue);
    expect("header PARAM fields, all ones",
           CBF_FIELD_PUT(0xFFu, CBF_PARAM_CHANNELS) | CBF_FIELD_PUT(0xFFu, CBF_PARAM_DEPTHS) |
               CBF_FIELD_PUT(0xFFu, CBF_PARAM_SLOTS) | CBF_FIELD_PUT(0xFFu, CBF_PARAM_ANGLES),
           0x7FFFFFFFu);
    expect("block model PARAM half-pitch flag", cbf::reg::kParamHalfPitch, kParamHalfPitch);
  }

  // The header's descriptor and record fields against the block model's packing
  void check_header() {
    cbf::Record r{};
    r.ensemble = 0x89ABCDEFu;
    r.desc_index = 0xBEEF;
    r.epoch = 0xA5;
    r.num_angles = 0x2B;
    r.first_seq = 0x1234;
    r.status = cbf::kStatusEpochEnd;
    r.dropped_mask = 0x80000001u;
    r.saturated = 0x00C0FFEEu;
    r.cycles = 0x13572468u;
    r.user = 0xFEEDF00Du;
    uint8_t rec[CBF_RECORD_BYTES];
    pack_record(r, rec);
    auto word = [](const uint8_t* bytes, uint32_t offset) {
      return uint32_t(bytes[offset]) | uint32_t(bytes[offset + 1]) << 8 |
             uint32_t(bytes[offset + 2]) << 16 | uint32_t(bytes[offset + 3]) << 24;
    };
    expect("record ensemble", word(rec, CBF_RECORD_WORD_ENSEMBLE), r.ensemble);
    expect("record descriptor index",
           CBF_FIELD_GET(word(rec, CBF_RECORD_WORD_INDEX), CBF_RECORD_DESC_INDEX), r.desc_index);
    expect("record epoch", CBF_FIELD_GET(word(rec, CBF_RECORD_WORD_INDEX), CBF_RECORD_EPOCH),
           r.epoch);
    expect("record angles",
           CBF_FIELD_GET(word(rec, CBF_RECORD_WORD_INDEX), CBF_RECORD_NUM_ANGLES), r.num_angles);
    expect("record first sequence",
           CBF_FIELD_GET(word(rec, CBF_RECORD_WORD_STATUS), CBF_RECORD_FIRST_SEQ), r.first_seq);
    expect("record status", CBF_FIELD_GET(word(rec, CBF_RECORD_WORD_STATUS), CBF_RECORD_STATUS),
           r.status);
    expect("record dropped", word(rec, CBF_RECORD_WORD_DROPPED), r.dropped_mask);
    expect("record saturated", word(rec, CBF_RECORD_WORD_SATURATED), r.saturated);
    expect("record cycles", word(rec, CBF_RECORD_WORD_CYCLES), r.cycles);
    expect("record user", word(rec, CBF_RECORD_WORD_USER), r.user);

    cbf::EnsembleParams p{};
    p.num_angles = 29;
    p.k = 0xA987;
    p.fnum = 0x5C;
    p.out_shift = 13;
    p.t0 = -0x0F1234;
    p.first_row = 0xABC;
    p.row_count = 0x1238;
    p.image_base = 0xC3DEADB000ull;
    for (int a = 0; a < 32; a++) {
      p.sin_code[a] = (a % 2 ? -1 : 1) * (0x10000 + 977 * a);
      p.cos_code[a] = 0x300000 - 1013 * a;
    }
    for (int j = 0; j < 64; j++) p.window[j] = uint16_t((j * 37 + 5) & 0x3FF);
    uint8_t desc[CBF_DESC_BYTES];
    cbf::encode_descriptor(p, true, 0x0BADCAFEu, desc);
    expect("descriptor angles",
           CBF_FIELD_GET(word(desc, CBF_DESC_WORD_ANGLES), CBF_DESC_NUM_ANGLES), 29);
    expect("descriptor K", CBF_FIELD_GET(word(desc, CBF_DESC_WORD_SCALE), CBF_DESC_K), p.k);
    expect("descriptor FNUM", CBF_FIELD_GET(word(desc, CBF_DESC_WORD_SCALE), CBF_DESC_FNUM),
           p.fnum);
    expect("descriptor OUT_SHIFT",
           CBF_FIELD_GET(word(desc, CBF_DESC_WORD_SCALE), CBF_DESC_OUT_SHIFT), 13);
    expect("descriptor T0", CBF_FIELD_GET(word(desc, CBF_DESC_WORD_T0), CBF_DESC_T0),
           uint32_t(p.t0) & 0x1FFFFFu);
    expect("descriptor FIRST_ROW",
           CBF_FIELD_GET(word(desc, CBF_DESC_WORD_ROWS), CBF_DESC_FIRST_ROW), 0xABC);
    expect("descriptor ROW_COUNT",
           CBF_FIELD_GET(word(desc, CBF_DESC_WORD_ROWS), CBF_DESC_ROW_COUNT), 0x1238);
    expect("descriptor IMAGE_BASE low", word(desc, CBF_DESC_WORD_IMAGE_BASE_LOW), 0xDEADB000u);
    expect("descriptor IMAGE_BASE high", word(desc, CBF_DESC_WORD_IMAGE_BASE_HIGH), 0xC3u);
    expect("descriptor IRQ", word(desc, CBF_DESC_WORD_FLAGS) & CBF_DESC_IRQ_MASK, 1);
    expect("descriptor USER", word(desc, CBF_DESC_WORD_USER), 0x0BADCAFEu);
    for (int a = 0; a < 32; a++) {
      expect("descriptor sine", CBF_FIELD_GET(word(desc, CBF_DESC_WORD_SIN(a)), CBF_DESC_TRIG),
             uint32_t(p.sin_code[a]) & 0xFFFFFFu);
      expect("descriptor cosine", CBF_FIELD_GET(word(desc, CBF_DESC_WORD_COS(a)), CBF_DESC_TRIG),
             uint32_t(p.cos_code[a]) & 0xFFFFFFu);
    }
    for (int j = 0; j < 64; j++) {
      uint32_t half = uint32_t(desc[CBF_DESC_HALF_WINDOW(j)]) |
                      uint32_t(desc[CBF_DESC_HALF_WINDOW(j) + 1]) << 8;
      expect("descriptor window", CBF_FIELD_GET(half, CBF_DESC_WINDOW), p.window[j]);
    }
    cbf::Descriptor parsed = cbf::parse_descriptor(desc, nc);
    expect("descriptor parse T0", uint32_t(parsed.params.t0), uint32_t(p.t0));
  }
};

Checker g;

}  // namespace

extern "C" {

void regs_init(int num_channels, int num_depths) {
  g.nc = num_channels;
  g.depths = num_depths;
  g.mask_words = (num_channels + 31) / 32;
  g.offset.assign(num_channels, 0u);
  g.mask.assign(g.mask_words, 0u);
  g.block = std::make_unique<cbf::Block>(num_channels);
  g.reset_state();
  g.check_header();
}

void regs_cycle(int rst_n, int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb,
                int prdata, int pready, int pslverr, int irq, int controls, int status_in,
                int irq_set, int desc_head, int cpl_head, const svOpenArrayHandle inc, int epoch,
                int epoch_start, const svOpenArrayHandle ring, int acq_length,
                const svOpenArrayHandle offset_out, const svOpenArrayHandle mask_out,
                const svOpenArrayHandle eq_out, const svOpenArrayHandle interp_out, int arm_hold,
                int arm_dropped, int discard_done, int discard_count, int count_valid,
                int count_ignored, int count_sat, int acq_free) {
  Cycle c{};
  c.rst_n = rst_n != 0;
  c.psel = psel != 0;
  c.penable = penable != 0;
  c.pwrite = pwrite != 0;
  c.paddr = uint32_t(paddr) & 0xFFFu;
  c.pwdata = uint32_t(pwdata);
  c.pstrb = uint32_t(pstrb) & 0xFu;
  c.prdata = uint32_t(prdata);
  c.pready = pready != 0;
  c.pslverr = pslverr != 0;
  c.irq = irq != 0;
  c.enable = controls & 1;
  c.arm = (controls >> 1) & 1;
  c.disarm = (controls >> 2) & 1;
  c.resume = (controls >> 3) & 1;
  c.armed = status_in & 1;
  c.arming = (status_in >> 1) & 1;
  c.halted = (status_in >> 2) & 1;
  c.halt_cause = uint32_t(status_in >> 3) & 7u;
  c.busy = (status_in >> 6) & 1;
  c.irq_set = uint32_t(irq_set) & ((1u << kIrqBits) - 1u);
  c.desc_head = uint32_t(desc_head) & 0xFFFFu;
  c.cpl_head = uint32_t(cpl_head) & 0xFFFFu;
  for (int k = 0; k < kNumCounters; k++) {
    c.inc[k] = uint32_t(*static_cast<int*>(svGetArrElemPtr1(inc, k)));
  }

  // The discard report and the frame counts add only with their strobe, and a
  // discard raises its interrupt only when it freed a slot
  const uint32_t discarded = uint32_t(discard_count) & kCountMask;
  const uint32_t ignored = uint32_t(count_ignored) & kCountMask;
  const uint32_t saturated = uint32_t(count_sat) & kCountMask;
  c.inc[kCntDiscarded] = discard_done ? discarded : 0u;
  c.inc[kCntIgnored] = count_valid ? ignored : 0u;
  c.inc[kCntCaptureSat] = count_valid ? saturated : 0u;
  c.irq_set &= ~uint32_t(CBF_IRQ_DISCARD_MASK);
  if (discard_done && discarded != 0) c.irq_set |= CBF_IRQ_DISCARD_MASK;
  if (c.rst_n) {
    if (!discard_done && discarded != 0) g.cover[kCovDiscardIdle]++;
    if (discard_done && discarded == 0) g.cover[kCovDiscardEmpty]++;
    if (!count_valid && (ignored != 0 || saturated != 0)) g.cover[kCovCountIdle]++;
  }
  c.epoch = uint32_t(epoch);
  c.epoch_start = epoch_start != 0;
  c.acq_free = uint32_t(acq_free);
  for (int k = 0; k < 10; k++) c.ring[k] = uint32_t(*static_cast<int*>(svGetArrElemPtr1(ring, k)));
  c.acq_length = uint32_t(acq_length);
  c.arm_hold = arm_hold != 0;
  c.arm_dropped = arm_dropped != 0;
  g.cycle_step(c, offset_out, mask_out, eq_out, interp_out);
}

int regs_errors() { return int(g.errors); }

int regs_finish() {
  std::printf("tb_regs: %ld cycles, coverage:\n", g.cycle);
  g.check_constants();
  for (int k = 0; k < kCount; k++) {
    std::printf("  %-48s %ld\n", kCoverName[k], g.cover[k]);
    if (g.cover[k] == 0) g.error("nothing covered for: %s", kCoverName[k]);
  }
  const char* const kinds[2] = {"event", "wide"};
  for (int kind = 0; kind < 2; kind++) {
    for (int p = 0; p < kCarryPhases; p++) {
      char name[64];
      std::snprintf(name, sizeof name, "%s counter reads %+d cycles from a carry", kinds[kind],
                    p + kCarryFirst);
      std::printf("  %-48s %ld\n", name, g.carry_reads[kind][p]);
      if (g.carry_reads[kind][p] == 0) g.error("nothing covered for: %s", name);
    }
  }
  std::printf("  %-48s %ld\n", "reads near the carry to 0x0001_0000", g.first_carry_reads);
  if (g.first_carry_reads == 0) g.error("nothing covered for: reads near the carry to 0x0001_0000");
  for (const std::string& w : g.block->take_warnings()) {
    std::printf("  block model: %s\n", w.c_str());
  }
  return int(g.errors);
}

}  // extern "C"
