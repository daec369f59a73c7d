// Descriptor engine and image port testbench: stand-ins, rule checks and model records

#include <svdpi.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "../../model/cbf_block.h"

namespace {

// Word indices of the DUT outputs and inputs, as packed by tb_desc.sv
enum Out : int {
  kAwValid,
  kAwAddrLo,
  kAwAddrHi,
  kAwLen,
  kAwSize,
  kAwBurst,
  kAwId,
  kAwLock,
  kAwCache,
  kAwProt,
  kAwQos,
  kWValid,
  kWStrbLo,
  kWStrbHi,
  kWLast,
  kBReady,
  kArValid,
  kArAddrLo,
  kArAddrHi,
  kArLen,
  kArSize,
  kArBurst,
  kArId,
  kArLock,
  kArCache,
  kArProt,
  kArQos,
  kRReady,
  kImgAwReady,
  kImgWReady,
  kHalted,
  kHaltCause,
  kBusy,
  kDescHead,
  kCplHead,
  kIrqRecord,
  kIrqHalt,
  kIrqError,
  kCntEnsembles,
  kCntAborted,
  kCntOutSat,
  kTicketValid,
  kTicketBank,
  kTicketTag,
  kTicketEpoch,
  kTicketSeq0,
  kTicketNum,
  kTicketKind,
  kTicketLimit,
  kDoneReady,
  kAbortValid,
  kAbortTag,
  kCfgLoad,
  kArmHold,
  kNumOut
};

enum In : int {
  kRstN,
  kEnable,
  kResume,
  kDescBaseLo,
  kDescBaseHi,
  kDescSize,
  kDescTail,
  kCplBaseLo,
  kCplBaseHi,
  kCplSize,
  kCplTail,
  kEpochStart,
  kEpoch,
  kStart,
  kEndValid,
  kEndEpoch,
  kEndTotal,
  kTicketReady,
  kDoneValid,
  kDoneTag,
  kDoneStatus,
  kDoneDropped,
  kCfgReady,
  kSatValid,
  kSatTag,
  kSatCount,
  kImgAwValid,
  kImgAwAddrLo,
  kImgAwAddrHi,
  kImgAwLen,
  kImgAwTag,
  kImgAwFinal,
  kImgWValid,
  kImgWLast,
  kAwReady,
  kWReady,
  kBValid,
  kBId,
  kBResp,
  kArReady,
  kRValid,
  kRId,
  kRResp,
  kRLast,
  kNumIn
};

// Ticket kinds and statuses as the RTL encodes them
enum Kind : int { kRun = 0, kSkip = 1, kCut = 2, kEpochKind = 3 };

constexpr int kBeatBytes = 64;
constexpr int kDescBytes = 512;
constexpr int kRecordBytes = 64;
constexpr int kLatency = 144;  // 300 ns at 480 MHz
constexpr int kJitter = 16;
constexpr int kNumTags = 8;
constexpr int kMaxActive = 4;
constexpr int kMaxErrors = 25;
constexpr int kQuietCycles = 400;
constexpr uint64_t kMaxCycles = 3000000;
// Band span bound of the descriptor check: K <= (496 - TX_ROWS) * FNUM * 32
constexpr int64_t kSpanRoom = 496;
constexpr int kSets = cbf::kCoefSets;
constexpr int kTaps = cbf::kNumTaps;
constexpr int kTableBits = kSets * kTaps * 12;
constexpr int kTableWords = (kTableBits + 31) / 32;
// Cycles the engine may take to free a coefficient set after the model has
constexpr uint64_t kReleaseSlack = 6000;

constexpr uint64_t kDescBase = 0x3A12345000ull;
constexpr uint64_t kCplBase = 0x0567800000ull;
constexpr uint64_t kImageBase = 0x8100000000ull;
constexpr uint64_t kImageStride = 0x40000ull;
constexpr uint64_t kOrphanBase = 0x9000000000ull;

// Bit positions of cfg_bank_t fields, low bit first
struct CfgLayout {
  int coef_set, window, image_base, pitch, out_shift, row_count, first_row, t0, fnum, k, angle, num_angles, total;
};

constexpr CfgLayout kCfg = {0,
                            1,
                            1 + 640,
                            1 + 640 + 40,
                            1 + 640 + 41,
                            1 + 640 + 45,
                            1 + 640 + 58,
                            1 + 640 + 70,
                            1 + 640 + 91,
                            1 + 640 + 99,
                            1 + 640 + 115,
                            1 + 640 + 115 + 1536,
                            1 + 640 + 115 + 1536 + 6};

// Band span of the Descriptor section of the specification, computed here apart from
// the model: TXS = (NUM_DEPTHS - 1) C + (G - 1) |S| with S rounded for the pitch
int64_t spec_tx_rows(const cbf::EnsembleParams& p, int nc, int nd) {
  int columns = p.pitch == 1 ? 2 * nc : nc;
  int shift = p.pitch == 1 ? 12 : 11;
  int64_t worst = 0;
  for (int a = 0; a < p.num_angles && a < 32; a++) {
    int64_t prod = int64_t(p.k & 0xFFFF) * int64_t(p.sin_code[a]);
    int64_t slope = (prod + (int64_t(1) << (shift - 1))) >> shift;
    int64_t txs = int64_t(nd - 1) * int64_t(p.cos_code[a]) + int64_t(columns - 1) * std::llabs(slope);
    worst = std::max(worst, txs);
  }
  return (worst + (int64_t(1) << 23) - 1) >> 23;
}

bool spec_span_ok(const cbf::EnsembleParams& p, int nc, int nd) {
  int64_t rows = spec_tx_rows(p, nc, nd);
  return rows + 16 <= 512 && int64_t(p.k & 0xFFFF) <= (496 - rows) * int64_t(p.fnum & 0xFF) * 32;
}

// Up to 64 bits at any position of a bit vector
uint64_t get_bits(const svBitVecVal* v, int lsb, int width) {
  int word = lsb / 32, shift = lsb % 32;
  unsigned __int128 window = 0;
  for (int i = 0; i < 3 && 32 * i < shift + width; i++) {
    window |= (unsigned __int128)v[word + i] << (32 * i);
  }
  uint64_t r = uint64_t(window >> shift);
  return width == 64 ? r : r & ((uint64_t(1) << width) - 1);
}

void set_bits(svBitVecVal* v, int lsb, int width, uint64_t value) {
  int word = lsb / 32, shift = lsb % 32;
  unsigned __int128 mask = (width == 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1);
  mask <<= shift;
  unsigned __int128 val = (unsigned __int128)value << shift;
  for (int i = 0; i < 3 && 32 * i < shift + width; i++) {
    uint32_t m = uint32_t(mask >> (32 * i));
    v[word + i] = (v[word + i] & ~m) | (uint32_t(val >> (32 * i)) & m);
  }
}

uint32_t le32(const uint8_t* p) {
  return uint32_t(p[0]) | uint32_t(p[1]) << 8 | uint32_t(p[2]) << 16 | uint32_t(p[3]) << 24;
}

// Image data pattern, so W ordering and the write mux are checked beat by beat
uint64_t pattern(uint64_t addr, int lane) {
  uint64_t z = addr * 0x9E3779B97F4A7C15ull + uint64_t(lane) * 0xBF58476D1CE4E5B9ull + 0x94D049BB133111EBull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

using Beat = std::array<uint8_t, kBeatBytes>;

// Descriptor variants the generator can produce
enum Mode {
  kValid,
  kBadRows,
  kBadFirstRow,
  kBadAlign,
  kZeroK,
  kZeroF,
  kBadT0,
  kBadCosLow,
  kBadCosHigh,
  kBadSin,
  kSpanEdgeIn,
  kSpanEdgeOut,
  kSpanRows,
  kUnusedBad,
  kSpanRound,
  kBadPitch,
  kCountZero,
  kCountHigh,
  kNumModes
};

const char* const kModeNames[kNumModes] = {
    "valid",      "rows",          "first row",      "alignment", "K zero", "FNUM zero",
    "T0 sign",    "cos low",       "cos high",       "sin",       "span at bound",
    "span over",  "span rows",     "unused angles",  "span rounding", "pitch code", "count 0", "count 33"};

struct DescSpec {
  Mode mode = kValid;
  int num = 1;
  int rows = 8;
  bool irq = false;
  int pitch = 0;         // PITCH code; kBadPitch picks 2 or 3 unless given one
  int sign = 0;          // sign of the span modes' steepest sine, 0 for either
  bool saturate = false;  // the datapath stand-in reports every pixel saturated
  int first_row = -1;    // random when negative
};

struct Committed {
  uint64_t ordinal;
  uint32_t index;
  std::array<uint8_t, kDescBytes> bytes;
  cbf::Descriptor parsed;
  bool halts;
  int64_t number;
  // Verdict from the bench's own reading of the specification, -1 where the bench
  // leaves it to the model
  int expect_valid = -1;
  Mode mode = kValid;
  bool saturate = false;
};

// An ensemble from its ticket to its record
struct Ens {
  uint32_t number = 0;
  int kind = 0, tag = 0, bank = 0, epoch = 0, seq0 = 0, num = 0, limit = 0;
  uint64_t ticket_edge = 0;
  Committed desc{};
  uint64_t image_base = 0;
  int bursts_planned = 0, bursts_issued = 0, bursts_dropped = 0, bursts_aw = 0, bursts_w = 0, bursts_b = 0;
  int img_error_burst = -1;
  bool rf_error = false;
  int status = 0;
  uint32_t dropped = 0;
  uint32_t sat_total = 0;
  bool saturate = false;
  int columns = 0;
  int64_t first_error_edge = -1;
  bool aborted = false;
  bool abort_seen = false;
  uint64_t done_at = 0;
  bool done_armed = false;
  bool done_accepted = false;
  uint64_t done_edge = 0;
  int coef_set = -1;
  std::vector<uint32_t> bank_words;
};

struct DpBurst {
  uint64_t addr;
  int len;
  int tag;
  bool final;
  uint32_t number;  // ensemble, or UINT32_MAX for the orphan burst
  int beat = 0;
};

struct WBurst {
  uint64_t addr;
  int len;
  int got = 0;
  int kind;  // 1 image, 2 record, 3 orphan
  bool error = false;
  uint64_t record_ordinal = 0;
  Beat record{};
};

struct BResp {
  uint64_t due;
  WBurst burst;
};

struct RBurst {
  uint64_t due;
  uint64_t addr;
  int beat = 0;
  bool error = false;
};

struct CapEvent {
  bool end;
  int epoch;
  uint32_t total;
};

// Coefficient table as driven on i_interp_coef: entry (p, j) at bit 12 (8 p + j)
using Table = std::array<uint32_t, kTableWords>;

struct EpochInfo {
  uint32_t starts = 0;
  bool ended = false;
  uint32_t total = 0;
  bool took_set = false;
  Table coef{};
};

struct Step {
  std::string name;
  std::function<bool()> fn;
  uint64_t timeout;
};

class Bench {
 public:
  Bench(int seed, int nc, int nd, int cfg_bits, int verbose);
  int step(const svBitVecVal* out_bits, const svBitVecVal* wdata, const svBitVecVal* cfg,
           const svBitVecVal* coef_set, svBitVecVal* in_bits, svBitVecVal* rdata, svBitVecVal* img_wdata,
           svBitVecVal* coef);

 private:
  // Reporting
  void error(const char* fmt, ...);
  void note(const char* fmt, ...);

  // Script
  void act(const std::string& name, std::function<void()> f);
  void wait_until(const std::string& name, std::function<bool()> cond, uint64_t timeout = 400000);
  void wait_cycles(int n);
  void wait_quiet();
  void run_script();
  void build_script();
  void phase_first_cycle();
  void phase_back_to_back();
  void phase_invalid();
  void phase_halts();
  void phase_epochs();
  void phase_coef_sets();
  void phase_image_error();
  void phase_record_error();
  void phase_sweep();
  void phase_half_pitch();
  void phase_reset();
  void phase_ring_full();
  void stream(int count);
  void phase_slow();
  void setup_rings(int desc_size, int cpl_size, bool auto_consume);

  // Register file stand-in
  void reg_write(uint32_t addr, uint32_t data);
  void set_enable(bool on);
  void arm();
  void disarm();
  void resume();
  void core_reset(int cycles);
  void new_coefs();
  Table interp_table() const;
  void start_epoch(int* in);
  void drop_arming();

  // Capture stand-in
  void starts(int n);
  void deliver_starts(int n);

  // Descriptors
  Committed make_desc(const DescSpec& spec);
  void push_desc(const DescSpec& spec);
  void commit();
  bool desc_space(int n) const;
  int64_t planned_number(size_t back) const;

  // Checks at quiet points
  void check_state(const std::string& where);
  void expect_records(uint64_t n, const std::string& where);
  bool quiet() const;

  // Per-cycle work
  void observe(const int* out, const svBitVecVal* wdata, const svBitVecVal* cfg, const svBitVecVal* coef_set);
  void check_sets(const svBitVecVal* coef_set);
  Table set_table(const svBitVecVal* coef_set, int set) const;
  void drive(int* in, svBitVecVal* rdata, svBitVecVal* img_wdata, svBitVecVal* coef);
  void check_reset_outputs(const int* out, bool reset_before);
  void on_ticket(const int* out, const svBitVecVal* cfg, const svBitVecVal* coef_set);
  void on_done_taken(const svBitVecVal* cfg, const svBitVecVal* coef_set);
  std::vector<uint32_t> bank_words(const svBitVecVal* cfg, int bank) const;
  void wait_room(int n);
  void on_abort(int tag);
  void on_cfg_load(int mask);
  void dram_aw(const int* out);
  void dram_w(const svBitVecVal* wdata, bool last, uint64_t strb);
  void dram_w_beat(const Beat& beat, bool last);
  void dram_burst_done(WBurst& b);
  void dram_b_taken();
  void dram_ar(const int* out);
  void record_written(const WBurst& b, bool error);
  void sched_issue();
  void sched_done();
  Ens* ens_by_tag(int tag);
  void clear_agents();
  bool chance(int percent) { return int(rng_() % 100) < percent; }
  int range(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }

  std::mt19937_64 rng_;
  int nc_, nd_, verbose_;
  int burst_beats_;
  int row_bytes_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool finished_ = false;

  cbf::Block model_;

  // Script
  std::vector<Step> script_;
  size_t pc_ = 0;
  uint64_t step_start_ = 0;
  uint64_t quiet_since_ = 0;

  // Drive state of the current cycle and pulses for the next
  int cur_[kNumIn]{};
  int prev_rst_n_ = 1;
  int reset_left_ = 0;
  bool first_cycle_ready_ = false;
  bool resume_pulse_ = false;

  // Registers as driven
  bool enable_ = false;
  uint32_t desc_size_ = 0, desc_tail_ = 0, cpl_size_ = 0, cpl_tail_ = 0;
  uint64_t desc_base_ = 0, cpl_base_ = 0;
  int reg_epoch_ = 0;
  int16_t interp_[kSets][kTaps]{};
  bool auto_consume_ = true;
  std::deque<std::pair<uint64_t, uint32_t>> tail_writes_;

  // Capture
  std::deque<CapEvent> cap_q_;
  int cap_gap_ = 0;
  int cap_epoch_ = 0;
  bool cap_open_ = true;
  bool cap_armed_ = false;
  uint32_t cap_starts_ = 0;

  // An ARM waits for a free coefficient set as the register file and capture would
  // make it: the epoch starts in the cycle after one without the hold, a DISARM is held
  // until then, starts asked for meanwhile come after it, and a frame reset can drop it
  bool arm_waiting_ = false;
  bool disarm_held_ = false;
  bool drop_request_ = false;
  int deferred_starts_ = 0;
  bool dut_arm_hold_ = false;
  uint64_t arm_edge_ = 0;
  uint64_t armed_edge_ = 0;
  uint64_t model_free_edge_ = 0;
  bool model_free_seen_ = false;
  uint64_t holds_ = 0, releases_ = 0, drops_ = 0, set_checks_ = 0;
  std::map<int, EpochInfo> epochs_;  // delivered to the DUT
  uint64_t last_end_edge_ = 0;

  // Descriptors
  uint32_t sw_desc_tail_ = 0;
  uint64_t ordinal_ = 0;
  uint64_t serial_ = 0;
  std::deque<Committed> committed_;
  std::vector<uint32_t> read_index_;
  uint64_t reads_ = 0;
  uint64_t next_number_ = 0;
  std::set<uint64_t> desc_errors_;
  std::set<uint64_t> record_errors_;
  std::map<uint64_t, int> img_error_plan_;
  std::set<uint64_t> rf_error_plan_;
  std::set<uint64_t> slow_done_;
  std::set<uint64_t> img_error_addrs_;
  int mode_count_[kNumModes]{};
  int mode_invalid_[kNumModes]{};
  int half_count_ = 0, half_invalid_ = 0;
  uint64_t saturated_records_ = 0;

  // Scheduler and datapath stand-ins
  std::map<uint32_t, Ens> ens_;
  std::deque<uint32_t> order_;
  uint32_t tickets_ = 0;
  int cons_epoch_ = 0;
  uint32_t cons_seq_ = 0;
  uint64_t records_ = 0;
  std::deque<DpBurst> dp_aw_;
  std::deque<DpBurst> dp_w_;
  std::deque<std::pair<int, int>> sat_q_;
  std::map<uint64_t, uint32_t> burst_owner_;
  bool cfg_ready_[2] = {false, false};
  int cfg_wait_[2] = {0, 0};
  bool bank_in_use_[2] = {false, false};
  bool done_driving_ = false;
  int ticket_ready_percent_ = 60;
  std::vector<uint32_t> coef_bits_;
  int64_t acq_pending_ = 0;
  bool orphan_done_ = false;

  // DRAM
  std::unordered_map<uint64_t, Beat> mem_;
  std::deque<WBurst> aw_q_;
  std::deque<std::pair<Beat, bool>> early_w_;
  std::deque<BResp> b_q_;
  uint64_t last_b_due_ = 0;
  std::deque<RBurst> r_q_;
  uint64_t last_r_due_ = 0;
  uint64_t record_writes_ = 0;
  int ready_percent_ = 70;
  int write_latency_ = kLatency;
  uint64_t image_bursts_ = 0;

  // DUT status and event sums
  bool dut_halted_ = false;
  int dut_halt_cause_ = 0;
  bool dut_busy_ = false;
  uint32_t dut_desc_head_ = 0;
  uint32_t dut_cpl_head_ = 0;
  bool dut_ticket_valid_ = false;
  uint32_t irq_bits_ = 0;
  uint32_t cnt_ensembles_ = 0;
  uint32_t cnt_aborted_ = 0;
  uint64_t cnt_out_sat_ = 0;
  uint64_t sat_sent_ = 0;
  uint64_t aborts_ = 0;
  uint64_t max_active_ = 0;
  std::vector<int16_t> zeros_;
};

Bench::Bench(int seed, int nc, int nd, int cfg_bits, int verbose)
    : rng_(uint64_t(seed) * 0x2545F4914F6CDD1Dull + 7),
      nc_(nc),
      nd_(nd),
      verbose_(verbose),
      model_(nc),
      zeros_(size_t(nc), 0) {
  if (cfg_bits != kCfg.total) error("cfg_bank_t is %d bits, the bench expects %d", cfg_bits, kCfg.total);
  row_bytes_ = nc * 2;
  int band_beats = nd * row_bytes_ / kBeatBytes;
  burst_beats_ = std::min(band_beats, 16);
  model_.set_auto_retire(false);
  model_.set_track_ring(false);
  build_script();
}

void Bench::error(const char* fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof(buf), fmt, ap);
  va_end(ap);
  if (errors_ < kMaxErrors) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, buf);
  errors_++;
}

void Bench::note(const char* fmt, ...) {
  if (!verbose_) return;
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof(buf), fmt, ap);
  va_end(ap);
  printf("%8llu %s\n", (unsigned long long)cycle_, buf);
}

// Script

void Bench::act(const std::string& name, std::function<void()> f) {
  script_.push_back({name, [f]() {
                       f();
                       return true;
                     },
                     0});
}

void Bench::wait_until(const std::string& name, std::function<bool()> cond, uint64_t timeout) {
  script_.push_back({name, cond, timeout});
}

void Bench::wait_cycles(int n) {
  auto until = std::make_shared<uint64_t>(0);
  act("", [this, until, n]() { *until = cycle_ + uint64_t(n); });
  wait_until("cycles", [this, until]() { return cycle_ >= *until; });
}

// Room in the acquisition ring for n more starts
void Bench::wait_room(int n) {
  wait_until("acquisition room", [this, n]() { return acq_pending_ + n <= 60; });
}

void Bench::wait_quiet() {
  act("", [this]() { quiet_since_ = cycle_; });
  wait_until("quiet", [this]() {
    if (!quiet()) quiet_since_ = cycle_;
    return cycle_ - quiet_since_ >= kQuietCycles;
  });
}

void Bench::run_script() {
  while (pc_ < script_.size()) {
    Step& s = script_[pc_];
    if (s.fn()) {
      pc_++;
      step_start_ = cycle_;
      continue;
    }
    if (s.timeout && cycle_ - step_start_ > s.timeout) {
      error("timeout waiting for %s (step %zu)", s.name.c_str(), pc_);
      finished_ = true;
    }
    return;
  }
  finished_ = true;
}

bool Bench::quiet() const {
  return cap_q_.empty() && order_.empty() && dp_aw_.empty() && dp_w_.empty() && sat_q_.empty() && aw_q_.empty() &&
         b_q_.empty() && r_q_.empty() && early_w_.empty() && !dut_ticket_valid_ && !dut_busy_ &&
         tail_writes_.empty() && reset_left_ == 0;
}

// Register file stand-in, mirrored into the model

void Bench::reg_write(uint32_t addr, uint32_t data) {
  model_.apb_write(addr, data);
  switch (addr) {
    case cbf::reg::kDescBaseLow:
      desc_base_ = (desc_base_ & ~0xFFFFFFFFull) | (data & 0xFFFFF000u);
      break;
    case cbf::reg::kDescBaseHigh:
      desc_base_ = (desc_base_ & 0xFFFFFFFFull) | uint64_t(data & 0xFF) << 32;
      break;
    case cbf::reg::kDescSize:
      desc_size_ = data & 0xFFFF;
      break;
    case cbf::reg::kDescTail:
      desc_tail_ = data & 0xFFFF;
      break;
    case cbf::reg::kCplBaseLow:
      cpl_base_ = (cpl_base_ & ~0xFFFFFFFFull) | (data & 0xFFFFF000u);
      break;
    case cbf::reg::kCplBaseHigh:
      cpl_base_ = (cpl_base_ & 0xFFFFFFFFull) | uint64_t(data & 0xFF) << 32;
      break;
    case cbf::reg::kCplSize:
      cpl_size_ = data & 0xFFFF;
      break;
    case cbf::reg::kCplTail:
      cpl_tail_ = data & 0xFFFF;
      break;
    default:
      if (addr >= cbf::reg::kInterpCoef && addr < cbf::reg::kInterpCoef + 4u * kSets * kTaps) {
        uint32_t i = (addr - cbf::reg::kInterpCoef) / 4;
        interp_[i / kTaps][i % kTaps] = int16_t(cbf::sign_extend(data & 0xFFF, 12));
        coef_bits_.clear();
      }
      break;
  }
}

void Bench::set_enable(bool on) {
  enable_ = on;
  reg_write(cbf::reg::kCtrl, on ? cbf::reg::kCtrlEnable : 0);
}

void Bench::new_coefs() {
  for (int p = 0; p < kSets; p++) {
    for (int j = 0; j < kTaps; j++) {
      reg_write(cbf::reg::kInterpCoef + cbf::reg::kInterpCoefStride * uint32_t(p) + uint32_t(4 * j),
                uint32_t(range(0, 4095)));
    }
  }
}

Table Bench::interp_table() const {
  Table t{};
  for (int p = 0; p < kSets; p++) {
    for (int j = 0; j < kTaps; j++) {
      set_bits(t.data(), 12 * (kTaps * p + j), 12, uint64_t(uint16_t(interp_[p][j])) & 0xFFF);
    }
  }
  return t;
}

// ARM while armed ends the epoch, and the first arming after reset ends epoch 0. The new
// epoch starts once the engine no longer holds both coefficient sets.
void Bench::arm() {
  new_coefs();
  reg_write(cbf::reg::kCtrl, (enable_ ? cbf::reg::kCtrlEnable : 0) | cbf::reg::kCtrlArm);
  if (arm_waiting_ || cycle_ <= armed_edge_) {
    error("bench: ARM while arming");
    return;
  }
  if (cap_open_) cap_q_.push_back({true, cap_epoch_, cap_starts_});
  cap_open_ = false;
  cap_armed_ = false;
  cap_starts_ = 0;
  arm_waiting_ = true;
  disarm_held_ = false;
  drop_request_ = false;
  deferred_starts_ = 0;
  arm_edge_ = cycle_;
  model_free_seen_ = false;
  note("arm%s", model_.arming_waits() ? ", waits for a coefficient set" : "");
}

// Epoch start in the coming cycle: the epoch number moves on, and the coefficients on
// i_interp_coef now are the epoch's
void Bench::start_epoch(int* in) {
  reg_epoch_ = (reg_epoch_ + 1) & 0xFF;
  cap_epoch_ = reg_epoch_;
  in[kEpochStart] = 1;
  in[kEpoch] = reg_epoch_;
  arm_waiting_ = false;
  // The set crosses to the frame domain before capture shows the arming complete
  armed_edge_ = cycle_ + 12;
  EpochInfo& ep = epochs_[cap_epoch_];
  ep.coef = interp_table();
  ep.took_set = true;
  if (model_.arming_waits()) {
    error("epoch %d started while the model still holds both coefficient sets", cap_epoch_);
  }
  if (cycle_ > arm_edge_ + 4) releases_++;
  model_.arm_done();
  cap_open_ = true;
  cap_armed_ = true;
  note("epoch %d starts", cap_epoch_);
  if (disarm_held_) {
    // The held DISARM ends the new epoch before any start
    cap_q_.push_back({true, cap_epoch_, 0});
    cap_open_ = false;
    cap_armed_ = false;
    disarm_held_ = false;
    if (deferred_starts_) error("bench: starts asked for behind a held DISARM");
    deferred_starts_ = 0;
    return;
  }
  deliver_starts(deferred_starts_);
  deferred_starts_ = 0;
}

// A frame reset while the arming waits: no epoch starts, and capture stays disarmed
void Bench::drop_arming() {
  arm_waiting_ = false;
  drop_request_ = false;
  disarm_held_ = false;
  if (deferred_starts_) error("bench: starts asked for behind a dropped arming");
  deferred_starts_ = 0;
  model_.frame_reset();
  cap_open_ = false;
  cap_armed_ = false;
  drops_++;
  note("arming dropped");
}

void Bench::disarm() {
  reg_write(cbf::reg::kCtrl, (enable_ ? cbf::reg::kCtrlEnable : 0) | cbf::reg::kCtrlDisarm);
  if (arm_waiting_) {
    disarm_held_ = true;
  } else if (cap_armed_) {
    cap_q_.push_back({true, cap_epoch_, cap_starts_});
    cap_open_ = false;
    cap_armed_ = false;
  }
}

void Bench::resume() {
  reg_write(cbf::reg::kCtrl, (enable_ ? cbf::reg::kCtrlEnable : 0) | cbf::reg::kCtrlResume);
  resume_pulse_ = true;
}

void Bench::starts(int n) {
  if (arm_waiting_) {
    deferred_starts_ += n;
    return;
  }
  if (!cap_armed_) {
    error("bench: starts while disarmed");
    return;
  }
  deliver_starts(n);
}

void Bench::deliver_starts(int n) {
  for (int i = 0; i < n; i++) {
    model_.frame(true, true, zeros_.data());
    cap_q_.push_back({false, cap_epoch_, 0});
    cap_starts_++;
  }
  acq_pending_ += n;
  if (acq_pending_ > 60) error("bench: %lld acquisitions held, the ring has 64 slots", (long long)acq_pending_);
}

void Bench::clear_agents() {
  cap_q_.clear();
  cap_gap_ = 0;
  cap_epoch_ = 0;
  cap_open_ = true;
  cap_armed_ = false;
  cap_starts_ = 0;
  arm_waiting_ = disarm_held_ = drop_request_ = false;
  deferred_starts_ = 0;
  dut_arm_hold_ = false;
  model_free_seen_ = false;
  armed_edge_ = 0;
  epochs_.clear();
  reg_epoch_ = 0;
  enable_ = false;
  desc_size_ = desc_tail_ = cpl_size_ = cpl_tail_ = 0;
  desc_base_ = cpl_base_ = 0;
  std::memset(interp_, 0, sizeof(interp_));
  coef_bits_.clear();
  acq_pending_ = 0;
  tail_writes_.clear();
  sw_desc_tail_ = 0;
  ordinal_ = 0;
  committed_.clear();
  read_index_.clear();
  reads_ = 0;
  next_number_ = 0;
  desc_errors_.clear();
  record_errors_.clear();
  img_error_plan_.clear();
  rf_error_plan_.clear();
  slow_done_.clear();
  img_error_addrs_.clear();
  ens_.clear();
  order_.clear();
  tickets_ = 0;
  cons_epoch_ = 0;
  cons_seq_ = 0;
  records_ = 0;
  dp_aw_.clear();
  dp_w_.clear();
  sat_q_.clear();
  burst_owner_.clear();
  for (int b = 0; b < 2; b++) {
    cfg_ready_[b] = false;
    cfg_wait_[b] = 0;
    bank_in_use_[b] = false;
  }
  done_driving_ = false;
  aw_q_.clear();
  early_w_.clear();
  b_q_.clear();
  r_q_.clear();
  last_b_due_ = last_r_due_ = 0;
  record_writes_ = 0;
  irq_bits_ = 0;
  cnt_ensembles_ = cnt_aborted_ = 0;
  cnt_out_sat_ = sat_sent_ = 0;
}

// Core reset of the DUT, the memory, every stand-in and the model together
void Bench::core_reset(int cycles) {
  reset_left_ = cycles;
  clear_agents();
  model_.core_reset();
  model_.set_auto_retire(false);
  model_.set_track_ring(false);
  note("core reset");
}

void Bench::setup_rings(int desc_size, int cpl_size, bool auto_consume) {
  reg_write(cbf::reg::kDescBaseLow, uint32_t(kDescBase));
  reg_write(cbf::reg::kDescBaseHigh, uint32_t(kDescBase >> 32));
  reg_write(cbf::reg::kDescSize, uint32_t(desc_size));
  reg_write(cbf::reg::kCplBaseLow, uint32_t(kCplBase));
  reg_write(cbf::reg::kCplBaseHigh, uint32_t(kCplBase >> 32));
  reg_write(cbf::reg::kCplSize, uint32_t(cpl_size));
  reg_write(cbf::reg::kAcqLength, 1);
  auto_consume_ = auto_consume;
}

// Descriptors

Committed Bench::make_desc(const DescSpec& spec) {
  cbf::EnsembleParams p{};
  int num = spec.num;
  p.num_angles = num;
  p.k = uint32_t(range(0x800, 0x3000));
  p.fnum = uint32_t(range(0x10, 0x30));
  p.out_shift = range(0, 15);
  p.t0 = range(-400000, 400000);
  p.row_count = spec.rows;
  p.first_row = spec.first_row >= 0 ? spec.first_row : range(0, 4096 - spec.rows);
  p.pitch = spec.mode == kBadPitch && spec.pitch < 2 ? range(2, 3) : spec.pitch;
  p.image_base = kImageBase + (serial_ % 256) * kImageStride;
  serial_++;
  for (int a = 0; a < 32; a++) {
    double s = (double(range(-1000, 1000)) / 1000.0) * 0.45;
    p.sin_code[a] = int32_t(std::lround(s * (1 << 22)));
    p.cos_code[a] = int32_t(std::lround(std::sqrt(1.0 - s * s) * (1 << 22)));
    if (a >= num && spec.mode == kUnusedBad) {
      p.sin_code[a] = range(-(1 << 23), (1 << 23) - 1);
      p.cos_code[a] = range(-(1 << 23), (1 << 20));
    }
  }
  for (int j = 0; j < 64; j++) p.window[j] = uint16_t(range(0, 1023));
  int pick = range(0, std::max(0, num - 1));
  bool bad_t0 = false;
  switch (spec.mode) {
    case kBadRows: {
      int choice = range(0, 2);
      p.row_count = choice == 0 ? 0 : choice == 1 ? spec.rows + range(1, 7) : 4096 + 8 * range(1, 100);
      p.first_row = 0;
      break;
    }
    case kBadFirstRow:
      p.first_row = 4096 - spec.rows + range(1, spec.rows - 1);
      break;
    case kBadAlign:
      p.image_base += uint64_t(range(1, 4095));
      break;
    case kZeroK:
      p.k = 0;
      break;
    case kZeroF:
      p.fnum = 0;
      break;
    case kBadT0:
      bad_t0 = true;
      break;
    case kBadCosLow:
      p.cos_code[pick] = (1 << 21) - range(1, 1000);
      break;
    case kBadCosHigh:
      p.cos_code[pick] = (1 << 22) + range(1, 1000);
      break;
    case kBadSin:
      p.sin_code[pick] = (range(0, 1) ? 1 : -1) * ((1 << 21) + range(1, 1000));
      break;
    case kSpanEdgeIn:
    case kSpanEdgeOut: {
      // Largest K that passes the band-span bound, found by bisection over the bench's
      // own formula. Up to FNUM 4 every build has that bound below K = 65535.
      int sign = spec.sign ? spec.sign : (range(0, 1) ? 1 : -1);
      p.fnum = uint32_t(range(1, 4));
      p.sin_code[pick] = sign * range((1 << 21) - 4096, 1 << 21);
      int lo = 1, hi = 65535;
      p.k = uint32_t(lo);
      if (!spec_span_ok(p, nc_, nd_)) {
        error("bench: K = 1 fails the band span");
        break;
      }
      p.k = uint32_t(hi);
      if (spec_span_ok(p, nc_, nd_)) {
        error("bench: K = 65535 passes the band span");
        break;
      }
      while (hi - lo > 1) {
        int mid = (lo + hi) / 2;
        p.k = uint32_t(mid);
        if (spec_span_ok(p, nc_, nd_)) {
          lo = mid;
        } else {
          hi = mid;
        }
      }
      p.k = uint32_t(spec.mode == kSpanEdgeIn ? lo : hi);
      break;
    }
    case kSpanRows:
      p.k = uint32_t(range(0xF000, 0xFFFF));
      p.fnum = uint32_t(range(0x80, 0xFF));
      p.sin_code[pick] = (1 << 21);
      break;
    case kSpanRound: {
      // One angle whose TXS sits just above or just below a whole row, so that S off by
      // one changes TX_ROWS, and an FNUM that puts K between the bounds of the two counts
      bool half = p.pitch == 1;
      int shift = half ? 12 : 11;
      int64_t d1 = nd_ - 1, c1 = (half ? 2 * nc_ : nc_) - 1, row = int64_t(1) << 23;
      bool found = false;
      for (int tries = 0; tries < 200000 && !found; tries++) {
        int64_t k = range(0x400, 0xFFFF);
        int64_t sign = spec.sign ? spec.sign : (chance(50) ? 1 : -1);
        int64_t sn = range(1 << 16, 1 << 21) * sign;
        int64_t a_exact = c1 * std::llabs((k * sn + (int64_t(1) << (shift - 1))) >> shift);
        bool above = chance(50);
        int64_t m = ((d1 << 21) + a_exact + c1 + row - 1) / row * row;
        int64_t c = above ? (m - a_exact + c1) / d1 : (m - a_exact) / d1;
        int64_t txs = d1 * c + a_exact;
        if (above ? !(txs > m && txs <= m + c1) : !(txs > m - c1 && txs <= m)) continue;
        if (c < (1 << 21) || c > (1 << 22)) continue;
        int64_t rows = (txs + row - 1) / row;
        int64_t rows_hi = above ? rows : rows + 1, rows_lo = rows_hi - 1;
        if (rows_hi > kSpanRoom) continue;
        int64_t f = (k + 32 * (kSpanRoom - rows_lo) - 1) / (32 * (kSpanRoom - rows_lo));
        if (f < 1 || f > 255 || (kSpanRoom - rows_hi) * f * 32 >= k) continue;
        p.k = uint32_t(k);
        p.fnum = uint32_t(f);
        p.sin_code[0] = int32_t(sn);
        p.cos_code[0] = int32_t(c);
        for (int a = 1; a < num; a++) {
          p.sin_code[a] = 0;
          p.cos_code[a] = 1 << 21;
        }
        found = true;
      }
      if (!found) error("bench: no descriptor found whose span depends on S to one unit");
      break;
    }
    case kCountZero:
      p.num_angles = 0;
      break;
    case kCountHigh:
      p.num_angles = range(33, 63);
      break;
    default:
      break;
  }
  Committed c{};
  cbf::encode_descriptor(p, spec.irq, uint32_t(rng_()), c.bytes.data());
  if (bad_t0) {
    uint32_t w = le32(c.bytes.data() + 8);
    w ^= uint32_t(1) << range(21, 31);
    for (int i = 0; i < 4; i++) c.bytes[size_t(8 + i)] = uint8_t(w >> (8 * i));
  }
  // Reserved bits, the reserved words and the unused last beat carry noise
  c.bytes[3] |= uint8_t(range(0, 3) << 6);
  c.bytes[7] |= uint8_t(range(0, 15) << 4);
  c.bytes[13] |= uint8_t(range(0, 15) << 4);
  c.bytes[15] |= uint8_t(range(0, 1) << 5);
  for (int i = 21; i < 24; i++) c.bytes[size_t(i)] = uint8_t(rng_());
  c.bytes[24] |= uint8_t(range(0, 127) << 1);
  for (int i = 25; i < 28; i++) c.bytes[size_t(i)] = uint8_t(rng_());
  for (int i = 32; i < 64; i++) c.bytes[size_t(i)] = uint8_t(rng_());
  for (int j = 0; j < 64; j++) c.bytes[size_t(321 + 2 * j)] |= uint8_t(range(0, 63) << 2);
  for (int i = 448; i < kDescBytes; i++) c.bytes[size_t(i)] = uint8_t(rng_());
  c.parsed = cbf::parse_descriptor(c.bytes.data(), nc_);
  c.mode = spec.mode;
  c.saturate = spec.saturate;
  mode_count_[spec.mode]++;
  if (!c.parsed.valid) mode_invalid_[spec.mode]++;
  if (p.pitch == 1) {
    half_count_++;
    if (!c.parsed.valid) half_invalid_++;
  }

  // Every field but the one a mode breaks is in range, so the span modes and the valid
  // ones are decided by the band span alone
  switch (spec.mode) {
    case kValid:
    case kUnusedBad:
    case kSpanEdgeIn:
    case kSpanEdgeOut:
    case kSpanRows:
    case kSpanRound:
      c.expect_valid = spec_span_ok(p, nc_, nd_) ? 1 : 0;
      break;
    case kCountZero:
    case kCountHigh:
      break;
    default:
      c.expect_valid = 0;
      break;
  }
  bool want_valid = spec.mode == kValid || spec.mode == kUnusedBad || spec.mode == kSpanEdgeIn;
  if (want_valid && c.expect_valid != 1) error("bench: %s descriptor fails the band span", kModeNames[spec.mode]);
  if (spec.mode == kSpanEdgeOut && c.expect_valid != 0) error("bench: span over descriptor passes the band span");
  if (c.expect_valid >= 0 && c.parsed.valid != (c.expect_valid == 1)) {
    error("bench: %s descriptor %s by the model (%s), the specification's checks %s it", kModeNames[spec.mode],
          c.parsed.valid ? "accepted" : "rejected", c.parsed.reason.c_str(), c.expect_valid ? "accept" : "reject");
  }
  return c;
}

bool Bench::desc_space(int n) const {
  if (desc_size_ == 0) return false;
  uint32_t used = (sw_desc_tail_ + desc_size_ - dut_desc_head_) % desc_size_;
  return used + uint32_t(n) < desc_size_;
}

void Bench::push_desc(const DescSpec& spec) {
  Committed c = make_desc(spec);
  c.ordinal = ordinal_++;
  c.index = sw_desc_tail_;
  c.halts = !c.parsed.count_ok || desc_errors_.count(c.ordinal) != 0;
  c.number = c.halts ? -1 : int64_t(next_number_++);
  uint64_t addr = kDescBase + uint64_t(c.index) * kDescBytes;
  for (const RBurst& r : r_q_) {
    if (r.addr == addr) error("descriptor entry %u rewritten while the engine reads it", c.index);
  }
  model_.memory().write(addr, c.bytes.data(), kDescBytes);
  for (int b = 0; b < kDescBytes / kBeatBytes; b++) {
    Beat beat;
    std::memcpy(beat.data(), c.bytes.data() + b * kBeatBytes, kBeatBytes);
    mem_[addr + uint64_t(b) * kBeatBytes] = beat;
  }
  read_index_.push_back(c.index);
  committed_.push_back(c);
  sw_desc_tail_ = (sw_desc_tail_ + 1) % desc_size_;
  note("descriptor %llu at %u: %s, %d angles, %s", (unsigned long long)c.ordinal, c.index, kModeNames[spec.mode],
       c.parsed.num_angles, c.parsed.valid ? "valid" : c.parsed.reason.c_str());
}

// Ensemble number of the descriptor pushed `back` places before the last one
int64_t Bench::planned_number(size_t back) const {
  if (committed_.size() <= back) return -1;
  return committed_[committed_.size() - 1 - back].number;
}

// A tail write waits until every epoch end is with the DUT, so the DUT records the same
// tail at the end as the model did
void Bench::commit() {
  reg_write(cbf::reg::kDescTail, sw_desc_tail_);
}

// Quiet-point checks against the model

void Bench::check_state(const std::string& where) {
  auto warnings = model_.take_warnings();
  for (auto& w : warnings) error("%s: model warning: %s", where.c_str(), w.c_str());
  cbf::RegisterRead st = model_.apb_read(cbf::reg::kStatus);
  bool halted = (st.data & cbf::reg::kStatusHalted) != 0;
  int cause = int((st.data >> 3) & 7);
  if (halted != dut_halted_) error("%s: HALTED %d, model %d", where.c_str(), dut_halted_, halted);
  if (cause != dut_halt_cause_) error("%s: HALT_CAUSE %d, model %d", where.c_str(), dut_halt_cause_, cause);
  cbf::RegisterRead head = model_.apb_read(cbf::reg::kCplHead);
  if (head.data != dut_cpl_head_) error("%s: CPL_HEAD %u, model %u", where.c_str(), dut_cpl_head_, head.data);
  cbf::RegisterRead dh = model_.apb_read(cbf::reg::kDescHead);
  if ((dh.data & dh.check_mask) != (dut_desc_head_ & dh.check_mask)) {
    error("%s: DESC_HEAD %u, model %u", where.c_str(), dut_desc_head_, dh.data);
  }
  cbf::RegisterRead irq = model_.apb_read(cbf::reg::kIrqStatus);
  uint32_t mine = cbf::reg::kIrqRecord | cbf::reg::kIrqHalt | cbf::reg::kIrqError;
  uint32_t mask = irq.check_mask & mine;
  if ((irq.data & mask) != (irq_bits_ & mask)) {
    error("%s: IRQ_STATUS bits %x, model %x", where.c_str(), irq_bits_ & mask, irq.data & mask);
  }
  model_.apb_write(cbf::reg::kIrqStatus, mine);
  irq_bits_ = 0;
  cbf::RegisterRead ens = model_.apb_read(cbf::reg::kCntEnsembles);
  if (ens.data != cnt_ensembles_) error("%s: CNT_ENSEMBLES %u, model %u", where.c_str(), cnt_ensembles_, ens.data);
  cbf::RegisterRead ab = model_.apb_read(cbf::reg::kCntAborted);
  if (ab.data != cnt_aborted_) error("%s: CNT_ABORTED %u, model %u", where.c_str(), cnt_aborted_, ab.data);
  if (cnt_out_sat_ != sat_sent_) {
    error("%s: CNT_OUT_SAT increments %llu, saturated pixels reported %llu", where.c_str(),
          (unsigned long long)cnt_out_sat_, (unsigned long long)sat_sent_);
  }
  note("%s: state checked, %llu records", where.c_str(), (unsigned long long)records_);
}

void Bench::expect_records(uint64_t n, const std::string& where) {
  if (records_ != n) {
    error("%s: %llu records written since reset, expected %llu", where.c_str(), (unsigned long long)records_,
          (unsigned long long)n);
  }
}

// Per-cycle observation of the transfers at this edge

// The upstream readies are flops, so they fall at the first edge of a reset and are
// checked from the second reset cycle on
void Bench::check_reset_outputs(const int* out, bool reset_before) {
  if (out[kAwValid] || out[kWValid] || out[kArValid] || out[kBReady] || out[kRReady]) {
    error("AXI valid or ready while in reset");
  }
  if (reset_before && (out[kImgAwReady] || out[kImgWReady])) {
    error("upstream ready after the first cycle of a reset");
  }
}

void Bench::observe(const int* out, const svBitVecVal* wdata, const svBitVecVal* cfg,
                    const svBitVecVal* coef_set) {
  // DRAM write channels
  if (out[kAwValid] && cur_[kAwReady]) dram_aw(out);
  if (out[kWValid] && cur_[kWReady]) {
    uint64_t strb = uint64_t(uint32_t(out[kWStrbLo])) | uint64_t(uint32_t(out[kWStrbHi])) << 32;
    dram_w(wdata, out[kWLast] != 0, strb);
  }
  if (cur_[kBValid] && out[kBReady]) dram_b_taken();
  if (out[kArValid] && cur_[kArReady]) dram_ar(out);
  if (cur_[kRValid] && out[kRReady]) {
    RBurst& r = r_q_.front();
    r.beat++;
    if (r.beat == 8) r_q_.pop_front();
  }

  // Datapath requests
  if (cur_[kImgAwValid] && out[kImgAwReady]) {
    DpBurst b = dp_aw_.front();
    dp_aw_.pop_front();
    dp_w_.push_back(b);
    if (b.number != UINT32_MAX) {
      Ens& e = ens_[b.number];
      e.bursts_aw++;
      burst_owner_[b.addr] = b.number;
    }
  }
  if (cur_[kImgWValid] && out[kImgWReady]) {
    DpBurst& b = dp_w_.front();
    if (b.number != UINT32_MAX && ens_[b.number].saturate) {
      // Every pixel of the beat, in reports of at most one output cycle's count
      for (int left = kBeatBytes / 2; left > 0; left -= 2 * nd_) sat_q_.push_back({b.tag, std::min(left, 2 * nd_)});
    } else if (b.number != UINT32_MAX && chance(40)) {
      sat_q_.push_back({b.tag, range(1, 2 * nd_)});
    }
    b.beat++;
    if (b.beat > b.len) {
      if (b.number != UINT32_MAX) ens_[b.number].bursts_w++;
      dp_w_.pop_front();
    }
  }
  if (cur_[kSatValid]) {
    sat_sent_ += uint64_t(cur_[kSatCount]);
    Ens* e = ens_by_tag(cur_[kSatTag]);
    if (e) e->sat_total += uint32_t(cur_[kSatCount]);
  }

  // Control handshakes; an abort is taken before a done of the same edge
  if (out[kAbortValid]) on_abort(out[kAbortTag]);
  if (cur_[kDoneValid] && out[kDoneReady]) on_done_taken(cfg, coef_set);
  if (out[kTicketValid] && cur_[kTicketReady]) on_ticket(out, cfg, coef_set);
  check_sets(coef_set);
  if (out[kCfgLoad]) on_cfg_load(out[kCfgLoad]);

  // Register file inputs
  if (out[kIrqRecord]) irq_bits_ |= cbf::reg::kIrqRecord;
  if (out[kIrqHalt]) irq_bits_ |= cbf::reg::kIrqHalt;
  if (out[kIrqError]) irq_bits_ |= cbf::reg::kIrqError;
  if (out[kCntEnsembles]) cnt_ensembles_++;
  if (out[kCntAborted]) cnt_aborted_++;
  cnt_out_sat_ += uint64_t(uint32_t(out[kCntOutSat]));
  dut_halted_ = out[kHalted] != 0;
  dut_halt_cause_ = out[kHaltCause];
  dut_busy_ = out[kBusy] != 0;
  dut_desc_head_ = uint32_t(out[kDescHead]);
  dut_cpl_head_ = uint32_t(out[kCplHead]);
  dut_ticket_valid_ = out[kTicketValid] != 0;
  dut_arm_hold_ = out[kArmHold] != 0;
}

// The two sets are packed back to back, so the second need not start on a word
Table Bench::set_table(const svBitVecVal* coef_set, int set) const {
  Table t{};
  for (int w = 0; w < kTableWords; w++) {
    int width = std::min(32, kTableBits - 32 * w);
    t[size_t(w)] = uint32_t(get_bits(coef_set, set * kTableBits + 32 * w, width));
  }
  return t;
}

// Every running ensemble's coefficient set still holds its epoch's coefficients, until
// the ensemble's record is written
void Bench::check_sets(const svBitVecVal* coef_set) {
  for (auto& [number, e] : ens_) {
    if (e.kind != kRun || e.coef_set < 0) continue;
    if (set_table(coef_set, e.coef_set) != epochs_[e.epoch].coef) {
      error("coefficient set %d changed while ensemble %u of epoch %d uses it", e.coef_set, number, e.epoch);
      e.coef_set = -1;
    }
  }
}

Ens* Bench::ens_by_tag(int tag) {
  for (auto& [n, e] : ens_) {
    if (n >= records_ && e.tag == tag) return &e;
  }
  return nullptr;
}

// Ticket rules: tags in order, at most four open, a free completion entry, sequence
// numbers in descriptor order within the epoch, starts seen, and the bank contents
void Bench::on_ticket(const int* out, const svBitVecVal* cfg, const svBitVecVal* coef_set) {
  int kind = out[kTicketKind];
  int epoch = out[kTicketEpoch];
  uint32_t seq0 = uint32_t(out[kTicketSeq0]);
  int num = out[kTicketNum];
  uint32_t limit = uint32_t(out[kTicketLimit]);
  int tag = out[kTicketTag];
  int bank = out[kTicketBank];
  note("ticket kind %d tag %d bank %d epoch %d seq0 %u num %d limit %u", kind, tag, bank, epoch, seq0, num, limit);

  if (epoch != cons_epoch_) error("ticket of epoch %d while epoch %d is open", epoch, cons_epoch_);
  if (seq0 != cons_seq_) error("ticket seq0 %u, expected %u", seq0, cons_seq_);
  EpochInfo& ep = epochs_[epoch];
  if (kind == kEpochKind) {
    if (!ep.ended) error("ENS_EPOCH for epoch %d that has not ended", epoch);
    if (limit != ep.total) error("ENS_EPOCH limit %u, epoch %d ended with T = %u", limit, epoch, ep.total);
    if (seq0 > ep.total) error("ENS_EPOCH with sequence %u above T = %u", seq0, ep.total);
    cons_epoch_ = (cons_epoch_ + 1) & 0xFF;
    cons_seq_ = 0;
    acq_pending_ -= int64_t(limit) - int64_t(std::min(seq0, limit));
    return;
  }

  // The descriptor this ticket serves: the next one that does not halt
  while (!committed_.empty() && committed_.front().halts) committed_.pop_front();
  if (committed_.empty()) {
    error("ticket with no descriptor committed");
    return;
  }
  Committed c = committed_.front();
  committed_.pop_front();
  if (uint32_t(c.number) != tickets_) error("ticket for ensemble %lld, expected %u", (long long)c.number, tickets_);
  if (num != c.parsed.num_angles) error("ticket num_angles %d, descriptor %d", num, c.parsed.num_angles);
  if (tag != int(tickets_ % kNumTags)) error("ticket tag %d, expected %u", tag, tickets_ % kNumTags);

  uint64_t open = tickets_ - records_;
  max_active_ = std::max<uint64_t>(max_active_, open + 1);
  if (open >= uint64_t(kMaxActive)) error("ticket with %llu ensembles already open", (unsigned long long)open);
  if (cpl_size_ >= 2) {
    uint32_t used = (dut_cpl_head_ + cpl_size_ - cpl_tail_) % cpl_size_ + uint32_t(open);
    if (used >= cpl_size_ - 1) error("ticket with %u completion entries in use of %u", used, cpl_size_);
  }

  uint32_t have = ep.ended ? ep.total : ep.starts;
  switch (kind) {
    case kRun:
    case kSkip:
      if (seq0 + uint32_t(num) > have) error("ticket needs starts up to %u, %u seen", seq0 + num, have);
      if ((kind == kRun) != c.parsed.valid) error("ticket kind %d for a descriptor valid %d", kind, c.parsed.valid);
      if (c.expect_valid >= 0 && (kind == kRun) != (c.expect_valid == 1)) {
        error("ticket kind %d for a %s descriptor that the specification's checks %s", kind,
              kModeNames[c.mode], c.expect_valid ? "accept" : "reject");
      }
      cons_seq_ += uint32_t(num);
      break;
    case kCut:
      if (!ep.ended) error("ENS_CUT in epoch %d that has not ended", epoch);
      if (limit != ep.total || !(seq0 < limit && limit < seq0 + uint32_t(num))) {
        error("ENS_CUT seq0 %u num %d limit %u, epoch ended with T = %u", seq0, num, limit, ep.total);
      }
      cons_seq_ = limit;
      break;
    default:
      error("ticket of unknown kind %d", kind);
      break;
  }

  Ens e;
  e.number = tickets_++;
  e.kind = kind;
  e.tag = tag;
  e.bank = bank;
  e.epoch = epoch;
  e.seq0 = int(seq0);
  e.num = num;
  e.limit = int(limit);
  e.ticket_edge = cycle_;
  e.desc = c;
  const cbf::EnsembleParams& p = c.parsed.params;
  e.image_base = p.image_base;
  e.saturate = c.saturate;
  e.columns = p.pitch == 1 ? 2 * nc_ : nc_;

  // Dropped angles and the status the scheduler reports, from the model's fates
  int taken = kind == kCut ? int(limit - seq0) : num;
  bool write_error = false;
  for (int a = 0; a < taken; a++) {
    char f = model_.fate(uint32_t(epoch), seq0 + uint32_t(a));
    if (f == 'R' || f == 'F' || f == 'A') e.dropped |= 1u << a;
    if (f == 'W') write_error = true;
    if (f == '?' || f == '-') error("acquisition %d/%u has fate %c in the model", epoch, seq0 + a, f);
  }
  uint32_t all = num >= 32 ? 0xFFFFFFFFu : (1u << num) - 1;
  if (kind == kSkip) {
    e.status = cbf::kStatusInvalid;
  } else if (kind == kCut) {
    e.status = cbf::kStatusEpochEnd;
  } else if (write_error) {
    e.status = cbf::kStatusCapWriteErr;
  } else if (e.dropped == all) {
    e.status = cbf::kStatusAllDropped;
  } else {
    int total = p.row_count * e.columns * 2 / (burst_beats_ * kBeatBytes);
    e.bursts_planned = total;
    e.rf_error = rf_error_plan_.count(e.number) != 0;
    if (e.rf_error) e.bursts_planned = total / 2;
    auto it = img_error_plan_.find(e.number);
    if (it != img_error_plan_.end()) e.img_error_burst = it->second < 0 ? total - 1 : it->second;
    e.status = e.rf_error ? cbf::kStatusRfReadErr : e.dropped ? cbf::kStatusDropped : cbf::kStatusOk;
  }

  if (kind == kRun) {
    if (bank < 0 || bank > 1 || !cfg_ready_[bank]) error("RUN ticket on bank %d that is not ready", bank);
    if (bank_in_use_[bank & 1]) error("RUN ticket on bank %d that another ensemble holds", bank);
    bank_in_use_[bank & 1] = true;
    // Bank contents against the descriptor words and the epoch's coefficients
    int base = (bank & 1) * kCfg.total;
    auto field = [&](int lsb, int width) { return get_bits(cfg, base + lsb, width); };
    const uint32_t* w = c.parsed.words;
    bool ok = field(kCfg.num_angles, 6) == (w[0] & 0x3F) && field(kCfg.k, 16) == (w[1] & 0xFFFF) &&
              field(kCfg.fnum, 8) == ((w[1] >> 16) & 0xFF) && field(kCfg.out_shift, 4) == ((w[1] >> 24) & 0xF) &&
              field(kCfg.t0, 21) == (w[2] & 0x1FFFFF) && field(kCfg.first_row, 12) == (w[3] & 0xFFF) &&
              field(kCfg.row_count, 13) == ((w[3] >> 16) & 0x1FFF) && field(kCfg.pitch, 1) == (w[3] >> 30) &&
              field(kCfg.image_base, 40) == (uint64_t(w[4]) | uint64_t(w[5] & 0xFF) << 32);
    if (!ok) error("bank %d header fields differ from descriptor %u", bank, c.index);
    for (int a = 0; a < 32; a++) {
      if (field(kCfg.angle + 48 * a, 24) != (w[17 + 2 * a] & 0xFFFFFF) ||
          field(kCfg.angle + 48 * a + 24, 24) != (w[16 + 2 * a] & 0xFFFFFF)) {
        error("bank %d angle %d differs from descriptor %u", bank, a, c.index);
        break;
      }
    }
    for (int j = 0; j < 64; j++) {
      uint32_t win = uint32_t(c.bytes[size_t(320 + 2 * j)] | c.bytes[size_t(321 + 2 * j)] << 8) & 0x3FF;
      if (field(kCfg.window + 10 * j, 10) != win) {
        error("bank %d window %d differs from descriptor %u", bank, j, c.index);
        break;
      }
    }
    // The bank names a coefficient set that holds the coefficients taken at its epoch's
    // arming
    int set = int(field(kCfg.coef_set, 1));
    if (!ep.took_set) {
      error("RUN ticket in epoch %d, which never started", epoch);
    } else if (set_table(coef_set, set) != ep.coef) {
      error("bank %d names coefficient set %d, which does not hold the coefficients of epoch %d", bank, set,
            epoch);
    } else {
      e.coef_set = set;
      set_checks_++;
    }
    e.bank_words = bank_words(cfg, bank & 1);
  }
  uint32_t number = e.number;
  ens_[number] = e;
  order_.push_back(number);
}

void Bench::on_cfg_load(int mask) {
  for (int b = 0; b < 2; b++) {
    if (!((mask >> b) & 1)) continue;
    if (bank_in_use_[b]) error("bank %d loaded while an ensemble uses it", b);
    cfg_ready_[b] = false;
    cfg_wait_[b] = range(2, 30);
  }
}

void Bench::on_abort(int tag) {
  aborts_++;
  Ens* e = ens_by_tag(tag);
  if (!e) {
    error("abort of tag %d with no open ensemble", tag);
    return;
  }
  note("abort tag %d ensemble %u", tag, e->number);
  if (e->abort_seen) error("second abort of ensemble %u", e->number);
  if (e->first_error_edge < 0 || uint64_t(e->first_error_edge) + 2 != cycle_) {
    error("abort of ensemble %u at edge %llu, its first image error response at %lld", e->number,
          (unsigned long long)cycle_, (long long)e->first_error_edge);
  }
  if (e->done_accepted) error("abort of ensemble %u after its done", e->number);
  e->abort_seen = true;
  e->aborted = true;
  // Bursts not yet offered are dropped; the one on the request lines completes
  for (size_t i = dp_aw_.size(); i-- > 1;) {
    if (dp_aw_[i].number == e->number) {
      dp_aw_.erase(dp_aw_.begin() + long(i));
      e->bursts_dropped++;
    }
  }
}

std::vector<uint32_t> Bench::bank_words(const svBitVecVal* cfg, int bank) const {
  std::vector<uint32_t> w(size_t(kCfg.total + 31) / 32);
  for (size_t i = 0; i < w.size(); i++) {
    int width = std::min(32, kCfg.total - int(i) * 32);
    w[i] = uint32_t(get_bits(cfg, bank * kCfg.total + int(i) * 32, width));
  }
  return w;
}

void Bench::on_done_taken(const svBitVecVal* cfg, const svBitVecVal* coef_set) {
  done_driving_ = false;
  uint32_t number = order_.front();
  order_.pop_front();
  Ens& e = ens_[number];
  e.done_accepted = true;
  e.done_edge = cycle_;
  if (e.first_error_edge >= 0 && cycle_ >= uint64_t(e.first_error_edge) + 2 && !e.abort_seen) {
    error("ensemble %u had an image write error at edge %lld and no abort before its done", number,
          (long long)e.first_error_edge);
  }
  if (e.kind == kRun) {
    int b = e.bank & 1;
    if (bank_words(cfg, b) != e.bank_words) error("bank %d changed while ensemble %u used it", b, number);
    if (e.coef_set >= 0 && set_table(coef_set, e.coef_set) != epochs_[e.epoch].coef) {
      error("coefficient set %d of ensemble %u changed before its done", e.coef_set, number);
    }
    bank_in_use_[b] = false;
  }
}

// Scheduler and datapath stand-ins: bursts in ensemble order, done in ticket order

void Bench::sched_issue() {
  for (uint32_t number : order_) {
    Ens& e = ens_[number];
    if (e.kind != kRun || e.aborted || e.bursts_issued >= e.bursts_planned) continue;
    while (dp_aw_.size() < 2 && dp_w_.size() + dp_aw_.size() < 6 && e.bursts_issued < e.bursts_planned) {
      DpBurst b;
      b.addr = e.image_base + uint64_t(e.bursts_issued) * uint64_t(burst_beats_ * kBeatBytes);
      b.len = burst_beats_ - 1;
      b.tag = e.tag;
      b.final = e.bursts_issued == e.bursts_planned - 1 && !e.rf_error;
      b.number = number;
      if (e.bursts_issued == e.img_error_burst) img_error_addrs_.insert(b.addr);
      dp_aw_.push_back(b);
      e.bursts_issued++;
    }
    return;
  }
}

void Bench::sched_done() {
  if (done_driving_ || order_.empty()) return;
  Ens& e = ens_[order_.front()];
  bool issued = e.aborted || e.bursts_issued >= e.bursts_planned;
  if (!issued || e.bursts_w != e.bursts_issued - e.bursts_dropped) return;
  for (auto& s : sat_q_) {
    if (s.first == e.tag) return;
  }
  if (!e.done_armed) {
    e.done_armed = true;
    e.done_at = cycle_ + uint64_t(slow_done_.count(e.number) ? 600 : range(2, 40));
  }
  if (cycle_ < e.done_at) return;
  if (e.aborted && (e.status == cbf::kStatusOk || e.status == cbf::kStatusDropped)) {
    e.status = cbf::kStatusImgWriteErr;
  }
  done_driving_ = true;
}

// DRAM

void Bench::dram_aw(const int* out) {
  uint64_t addr = uint64_t(uint32_t(out[kAwAddrLo])) | uint64_t(uint32_t(out[kAwAddrHi])) << 32;
  int len = out[kAwLen];
  if (out[kAwSize] != 6 || out[kAwBurst] != 1 || out[kAwId] != 0 || out[kAwLock] != 0 || out[kAwCache] != 3 ||
      out[kAwProt] != 0 || out[kAwQos] != 0) {
    error("AW attributes size %d burst %d id %d lock %d cache %d prot %d qos %d", out[kAwSize], out[kAwBurst],
          out[kAwId], out[kAwLock], out[kAwCache], out[kAwProt], out[kAwQos]);
  }
  if ((addr % 4096) + uint64_t(len + 1) * kBeatBytes > 4096 || len >= 16) {
    error("write burst at %llx of %d beats crosses 4 KiB", (unsigned long long)addr, len + 1);
  }
  WBurst b;
  b.addr = addr;
  b.len = len;
  if (cpl_size_ && addr >= kCplBase && addr < kCplBase + uint64_t(cpl_size_) * kRecordBytes) {
    b.kind = 2;
    if (len != 0) error("record burst of %d beats", len + 1);
    b.record_ordinal = record_writes_++;
    b.error = record_errors_.count(b.record_ordinal) != 0;
    // Order: a record follows its ensemble's done and last image response
    auto it = ens_.find(uint32_t(records_));
    if (it == ens_.end()) {
      error("record write with no ensemble open");
    } else {
      Ens& e = it->second;
      if (!e.done_accepted) error("record of ensemble %u before its done", e.number);
      if (e.bursts_b != e.bursts_aw) {
        error("record of ensemble %u with %d of %d image responses back", e.number, e.bursts_b, e.bursts_aw);
      }
    }
  } else if (addr >= kOrphanBase) {
    b.kind = 3;
  } else if (addr >= kImageBase && addr < kOrphanBase) {
    b.kind = 1;
    b.error = img_error_addrs_.count(addr) != 0;
    if (!burst_owner_.count(addr)) error("image burst at %llx that the datapath did not send", (unsigned long long)addr);
  } else {
    error("write burst at %llx outside every region", (unsigned long long)addr);
    b.kind = 1;
  }
  aw_q_.push_back(b);
  while (!early_w_.empty() && !aw_q_.empty()) {
    auto w = early_w_.front();
    early_w_.pop_front();
    dram_w_beat(w.first, w.second);
  }
}

void Bench::dram_w(const svBitVecVal* wdata, bool last, uint64_t strb) {
  if (strb != ~0ull) error("write strobes %llx", (unsigned long long)strb);
  Beat beat;
  for (int i = 0; i < kBeatBytes; i++) beat[size_t(i)] = uint8_t(get_bits(wdata, 8 * i, 8));
  if (aw_q_.empty()) {
    early_w_.push_back({beat, last});
    return;
  }
  dram_w_beat(beat, last);
}

void Bench::dram_w_beat(const Beat& beat, bool last) {
  WBurst& b = aw_q_.front();
  uint64_t addr = b.addr + uint64_t(b.got) * kBeatBytes;
  if (b.kind == 1 || b.kind == 3) {
    for (int lane = 0; lane < 8; lane++) {
      uint64_t v = 0;
      for (int i = 0; i < 8; i++) v |= uint64_t(beat[size_t(8 * lane + i)]) << (8 * i);
      if (v != pattern(addr, lane)) {
        error("image beat at %llx lane %d: %016llx, sent %016llx", (unsigned long long)addr, lane,
              (unsigned long long)v, (unsigned long long)pattern(addr, lane));
        break;
      }
    }
  } else {
    b.record = beat;
  }
  mem_[addr] = beat;
  b.got++;
  bool end = b.got == b.len + 1;
  if (last != end) error("WLAST %d on beat %d of a %d-beat burst", last, b.got, b.len + 1);
  if (end) {
    WBurst done = b;
    aw_q_.pop_front();
    dram_burst_done(done);
  }
}

void Bench::dram_burst_done(WBurst& b) {
  uint64_t due = std::max(cycle_ + uint64_t(write_latency_) + uint64_t(range(0, kJitter)), last_b_due_ + 1);
  last_b_due_ = due;
  b_q_.push_back({due, b});
}

void Bench::dram_b_taken() {
  BResp r = b_q_.front();
  b_q_.pop_front();
  WBurst& b = r.burst;
  if (b.kind == 2) {
    record_written(b, b.error);
  } else if (b.kind == 1) {
    auto it = burst_owner_.find(b.addr);
    if (it != burst_owner_.end()) {
      Ens& e = ens_[it->second];
      e.bursts_b++;
      if (b.error && e.first_error_edge < 0) e.first_error_edge = int64_t(cycle_);
      burst_owner_.erase(it);
    }
    image_bursts_++;
  } else {
    orphan_done_ = true;
  }
}

void Bench::dram_ar(const int* out) {
  uint64_t addr = uint64_t(uint32_t(out[kArAddrLo])) | uint64_t(uint32_t(out[kArAddrHi])) << 32;
  if (out[kArLen] != 7 || out[kArSize] != 6 || out[kArBurst] != 1 || out[kArId] != 0 || out[kArLock] != 0 ||
      out[kArCache] != 3 || out[kArProt] != 0 || out[kArQos] != 0) {
    error("AR attributes len %d size %d burst %d id %d lock %d cache %d prot %d qos %d", out[kArLen], out[kArSize],
          out[kArBurst], out[kArId], out[kArLock], out[kArCache], out[kArProt], out[kArQos]);
  }
  if (reads_ >= read_index_.size()) {
    error("descriptor read at %llx beyond the committed descriptors", (unsigned long long)addr);
  } else if (addr != kDescBase + uint64_t(read_index_[reads_]) * kDescBytes) {
    error("descriptor read at %llx, expected index %u", (unsigned long long)addr, read_index_[reads_]);
  }
  RBurst r;
  r.due = std::max(cycle_ + kLatency + uint64_t(range(0, kJitter)), last_r_due_ + 1);
  last_r_due_ = r.due;
  r.addr = addr;
  r.error = desc_errors_.count(reads_) != 0;
  reads_++;
  r_q_.push_back(r);
}

// A record's write response: compare it with the model's next record
void Bench::record_written(const WBurst& b, bool error_resp) {
  cbf::Record obs = cbf::unpack_record(b.record.data());
  uint32_t number = uint32_t(records_);
  auto it = ens_.find(number);
  if (it == ens_.end()) {
    error("record %u with no ensemble", number);
    return;
  }
  Ens& e = it->second;
  cbf::RecordResult res{};
  if (!model_.retire_next(&obs, &res)) {
    error("record of ensemble %u that the model does not have", number);
  } else {
    const cbf::Record& x = res.record;
    if (obs.ensemble != x.ensemble || obs.desc_index != x.desc_index || obs.epoch != x.epoch ||
        obs.num_angles != x.num_angles || obs.first_seq != x.first_seq || obs.status != x.status ||
        obs.dropped_mask != x.dropped_mask || obs.user != x.user) {
      error("record %u: ens %u idx %u epoch %u n %u seq %u status %u drop %x user %x; model ens %u idx %u epoch %u n "
            "%u seq %u status %u drop %x user %x",
            number, obs.ensemble, obs.desc_index, obs.epoch, obs.num_angles, obs.first_seq, obs.status,
            obs.dropped_mask, obs.user, x.ensemble, x.desc_index, x.epoch, x.num_angles, x.first_seq, x.status,
            x.dropped_mask, x.user);
    }
    if (b.addr != res.address) {
      error("record %u written at %llx, model %llx", number, (unsigned long long)b.addr,
            (unsigned long long)res.address);
    }
    if (res.written == error_resp) error("record %u write error %d, model written %d", number, error_resp, res.written);
  }
  if (obs.saturated != e.sat_total) error("record %u saturated %u, reported %u", number, obs.saturated, e.sat_total);
  if (e.saturate && e.kind == kRun) {
    uint32_t pixels = uint32_t(e.desc.parsed.params.row_count) * uint32_t(e.columns);
    if (obs.saturated != pixels) {
      error("record %u saturated %u, every one of its %u pixels was", number, obs.saturated, pixels);
    }
    saturated_records_++;
  }
  uint64_t span = e.done_edge > e.ticket_edge ? e.done_edge - e.ticket_edge : 0;
  if (obs.cycles < span || obs.cycles > cycle_ - e.ticket_edge) {
    error("record %u cycles %u, ticket to done %llu, ticket to response %llu", number, obs.cycles,
          (unsigned long long)span, (unsigned long long)(cycle_ - e.ticket_edge));
  }
  for (int i = 28; i < kRecordBytes; i++) {
    if (b.record[size_t(i)]) {
      error("record %u byte %d is %02x, not 0", number, i, b.record[size_t(i)]);
      break;
    }
  }
  note("record %u status %u at %llx%s", number, obs.status, (unsigned long long)b.addr, error_resp ? " (error)" : "");
  records_++;
  acq_pending_ -= e.kind == kCut ? e.limit - e.seq0 : e.num;
  ens_.erase(it);
  if (!error_resp && auto_consume_ && cpl_size_) {
    uint32_t index = uint32_t((b.addr - kCplBase) / kRecordBytes);
    tail_writes_.push_back({cycle_ + uint64_t(range(5, 150)), (index + 1) % cpl_size_});
  }
}

// Next-cycle drive

void Bench::drive(int* in, svBitVecVal* rdata, svBitVecVal* img_wdata, svBitVecVal* coef) {
  std::memset(in, 0, sizeof(int) * kNumIn);
  bool in_reset = reset_left_ > 0;
  if (in_reset) reset_left_--;
  in[kRstN] = in_reset ? 0 : 1;

  // Registers
  while (!tail_writes_.empty() && tail_writes_.front().first <= cycle_) {
    reg_write(cbf::reg::kCplTail, tail_writes_.front().second);
    tail_writes_.pop_front();
  }
  in[kEnable] = enable_;
  // Pulses wait for the end of a reset, as the register file's would
  in[kResume] = resume_pulse_ && !in_reset;
  if (!in_reset) resume_pulse_ = false;
  in[kDescBaseLo] = int(uint32_t(desc_base_));
  in[kDescBaseHi] = int(desc_base_ >> 32);
  in[kDescSize] = int(desc_size_);
  in[kDescTail] = int(desc_tail_);
  in[kCplBaseLo] = int(uint32_t(cpl_base_));
  in[kCplBaseHi] = int(cpl_base_ >> 32);
  in[kCplSize] = int(cpl_size_);
  in[kCplTail] = int(cpl_tail_);
  in[kEpoch] = reg_epoch_;
  if (coef_bits_.empty()) {
    Table t = interp_table();
    coef_bits_.assign(t.begin(), t.end());
  }
  std::memcpy(coef, coef_bits_.data(), coef_bits_.size() * sizeof(uint32_t));

  // A waiting arming starts its epoch after a cycle without the hold; the model must not
  // wait longer than the engine, nor the engine much longer than the model
  if (!in_reset && arm_waiting_) {
    if (dut_arm_hold_) holds_++;
    if (drop_request_ && dut_arm_hold_) {
      drop_arming();
    } else if (!dut_arm_hold_) {
      start_epoch(in);
    } else if (!model_.arming_waits()) {
      if (!model_free_seen_) {
        model_free_seen_ = true;
        model_free_edge_ = cycle_;
      } else if (cycle_ == model_free_edge_ + kReleaseSlack) {
        error("coefficient set still held %llu cycles after the model freed one", (unsigned long long)kReleaseSlack);
      }
    }
  }
  std::memset(img_wdata, 0, kBeatBytes);
  std::memset(rdata, 0, kBeatBytes);

  if (in_reset) {
    std::memcpy(cur_, in, sizeof(cur_));
    return;
  }
  bool first = first_cycle_ready_;
  first_cycle_ready_ = false;

  // Capture writer: starts and epoch ends, in order
  if (!cap_q_.empty()) {
    if (cap_gap_ > 0) {
      cap_gap_--;
    } else {
      CapEvent ev = cap_q_.front();
      cap_q_.pop_front();
      EpochInfo& ep = epochs_[ev.epoch];
      if (ev.end) {
        in[kEndValid] = 1;
        in[kEndEpoch] = ev.epoch & 0xFF;
        in[kEndTotal] = int(ev.total);
        ep.ended = true;
        ep.total = ev.total;
        last_end_edge_ = cycle_;
        // The first start of the next epoch may come with the end
        if (!cap_q_.empty() && !cap_q_.front().end && chance(50)) {
          in[kStart] = 1;
          epochs_[cap_q_.front().epoch].starts++;
          cap_q_.pop_front();
        }
      } else {
        in[kStart] = 1;
        ep.starts++;
      }
      cap_gap_ = range(0, 3);
      if (!cap_q_.empty() && cap_q_.front().end) cap_gap_ += 12;
    }
  }

  // Scheduler
  in[kTicketReady] = chance(ticket_ready_percent_);
  sched_issue();
  sched_done();
  if (done_driving_) {
    Ens& e = ens_[order_.front()];
    in[kDoneValid] = 1;
    in[kDoneTag] = e.tag;
    in[kDoneStatus] = e.status;
    in[kDoneDropped] = int(e.dropped);
  }
  for (int b = 0; b < 2; b++) {
    if (cfg_wait_[b] > 0 && --cfg_wait_[b] == 0) cfg_ready_[b] = true;
  }
  in[kCfgReady] = (cfg_ready_[0] ? 1 : 0) | (cfg_ready_[1] ? 2 : 0);
  if (!sat_q_.empty() && chance(50)) {
    in[kSatValid] = 1;
    in[kSatTag] = sat_q_.front().first;
    in[kSatCount] = sat_q_.front().second;
    sat_q_.pop_front();
  }

  // Datapath requests
  if (!dp_aw_.empty()) {
    const DpBurst& b = dp_aw_.front();
    in[kImgAwValid] = 1;
    in[kImgAwAddrLo] = int(uint32_t(b.addr));
    in[kImgAwAddrHi] = int(b.addr >> 32);
    in[kImgAwLen] = b.len;
    in[kImgAwTag] = b.tag;
    in[kImgAwFinal] = b.final;
  }
  if (!dp_w_.empty() && (chance(75) || first)) {
    const DpBurst& b = dp_w_.front();
    uint64_t addr = b.addr + uint64_t(b.beat) * kBeatBytes;
    in[kImgWValid] = 1;
    in[kImgWLast] = b.beat == b.len;
    for (int lane = 0; lane < 8; lane++) set_bits(img_wdata, 64 * lane, 64, pattern(addr, lane));
  }

  // DRAM
  in[kAwReady] = first || chance(ready_percent_);
  in[kWReady] = first || chance(ready_percent_);
  in[kArReady] = first || chance(ready_percent_);
  if (!b_q_.empty() && b_q_.front().due <= cycle_) {
    in[kBValid] = 1;
    in[kBResp] = b_q_.front().burst.error ? 2 : 0;
  }
  if (!r_q_.empty() && r_q_.front().due <= cycle_ && chance(80)) {
    const RBurst& r = r_q_.front();
    auto it = mem_.find(r.addr + uint64_t(r.beat) * kBeatBytes);
    if (it == mem_.end()) error("descriptor beat read from unwritten memory");
    for (int i = 0; i < kBeatBytes; i++) set_bits(rdata, 8 * i, 8, it == mem_.end() ? 0 : it->second[size_t(i)]);
    in[kRValid] = 1;
    in[kRResp] = (r.error && r.beat == 3) ? 2 : 0;
    in[kRLast] = r.beat == 7;
  }
  std::memcpy(cur_, in, sizeof(cur_));
}

int Bench::step(const svBitVecVal* out_bits, const svBitVecVal* wdata, const svBitVecVal* cfg,
                const svBitVecVal* coef_set, svBitVecVal* in_bits, svBitVecVal* rdata, svBitVecVal* img_wdata,
                svBitVecVal* coef) {
  int out[kNumOut];
  for (int i = 0; i < kNumOut; i++) out[i] = int(out_bits[i]);
  if (cur_[kRstN] == 0) {
    if (cycle_ > 1) check_reset_outputs(out, prev_rst_n_ == 0);
  } else {
    observe(out, wdata, cfg, coef_set);
  }
  prev_rst_n_ = cur_[kRstN];
  cycle_++;
  run_script();
  if (cycle_ > kMaxCycles) {
    error("simulation limit of %llu cycles reached", (unsigned long long)kMaxCycles);
    finished_ = true;
  }
  if (finished_ || errors_ >= kMaxErrors) {
    printf("desc: %llu cycles, %llu image bursts, %llu aborts, at most %llu ensembles open\n",
           (unsigned long long)cycle_, (unsigned long long)image_bursts_, (unsigned long long)aborts_,
           (unsigned long long)max_active_);
    printf("desc: %llu banks checked against their coefficient set, %llu cycles an arming was held, %llu held "
           "armings released, %llu dropped\n",
           (unsigned long long)set_checks_, (unsigned long long)holds_, (unsigned long long)releases_,
           (unsigned long long)drops_);
    printf("desc: descriptors by kind (rejected of generated):");
    for (int m = 0; m < kNumModes; m++) {
      if (mode_count_[m]) printf(" %s %d/%d;", kModeNames[m], mode_invalid_[m], mode_count_[m]);
    }
    printf("\n");
    printf("desc: %d/%d half-pitch descriptors rejected, %llu records of fully saturated images\n", half_invalid_,
           half_count_, (unsigned long long)saturated_records_);
    if (pc_ < script_.size()) error("script stopped at step %zu (%s)", pc_, script_[pc_].name.c_str());
    printf("desc: %d errors\n", errors_);
    return errors_ ? 2 : 1;
  }
  int in[kNumIn];
  drive(in, rdata, img_wdata, coef);
  for (int i = 0; i < kNumIn; i++) in_bits[i] = svBitVecVal(in[i]);
  return 0;
}

// Test phases

void Bench::build_script() {
  phase_first_cycle();
  phase_back_to_back();
  phase_invalid();
  phase_halts();
  phase_epochs();
  phase_coef_sets();
  phase_image_error();
  phase_record_error();
  phase_sweep();
  phase_half_pitch();
  phase_slow();
  phase_reset();
  phase_ring_full();
}

// Out of reset with the engine enabled, a descriptor waiting and an image burst on the
// request lines in the first cycle
void Bench::phase_first_cycle() {
  act("reset", [this]() {
    core_reset(8);
    setup_rings(16, 16, true);
    set_enable(true);
    arm();
    starts(3);
    push_desc({kValid, 3, 16, true});
    commit();
    DpBurst b{kOrphanBase, burst_beats_ - 1, 7, true, UINT32_MAX, 0};
    dp_aw_.push_back(b);
    first_cycle_ready_ = true;
    orphan_done_ = false;
  });
  wait_quiet();
  act("first cycle", [this]() {
    if (!orphan_done_) error("the image burst offered in the first cycle after reset did not complete");
    expect_records(1, "first cycle");
    check_state("first cycle");
  });
}

// Valid descriptors back to back, with dropped, all-dropped, capture-error and RF-error
// ensembles and interrupts on some records
void Bench::phase_back_to_back() {
  act("back to back", [this]() {
    for (int i = 0; i < 14; i++) {
      int num = range(1, 4);
      push_desc({kValid, num, 8 * range(1, 8), chance(30), range(0, 1)});
      int64_t n = planned_number(0);
      uint32_t s0 = cap_starts_;
      if (i == 3) model_.inject_fifo_drop(uint32_t(cap_epoch_), s0);
      if (i == 5) {
        for (int a = 0; a < num; a++) model_.inject_fifo_drop(uint32_t(cap_epoch_), s0 + uint32_t(a));
      }
      if (i == 7) model_.inject_capture_write_error(uint32_t(cap_epoch_), s0 + uint32_t(num - 1));
      if (i == 9) {
        rf_error_plan_.insert(uint64_t(n));
        model_.inject_rf_read_error(uint32_t(n));
      }
      starts(num);
    }
    commit();
  });
  wait_quiet();
  act("back to back", [this]() {
    expect_records(15, "back to back");
    check_state("back to back");
  });
}

// Invalid descriptors of every kind between valid ones; records stay in order
void Bench::phase_invalid() {
  const Mode bad[] = {kBadRows,    kBadFirstRow, kBadAlign,   kZeroK,    kZeroF,       kBadT0,
                      kBadCosLow,  kBadCosHigh,  kBadSin,     kBadPitch, kSpanEdgeOut, kUnusedBad,
                      kSpanEdgeIn, kSpanRound,   kSpanRound};
  for (Mode m : bad) {
    wait_room(12);
    wait_until("descriptor space", [this]() { return desc_space(3); });
    act("invalid", [this, m]() {
      int n1 = range(1, 3), n2 = range(1, 6), n3 = range(1, 3);
      push_desc({kValid, n1, 8, false});
      push_desc({m, n2, 16, true, range(0, 1)});
      push_desc({kValid, n3, 8, false, 1});
      starts(n1 + n2 + n3);
      commit();
    });
  }
  wait_quiet();
  uint64_t expected = 15 + 3 * std::size(bad);
  act("invalid", [this, expected]() {
    expect_records(expected, "invalid");
    check_state("invalid");
  });
}

// Bad counts and a descriptor read error halt the engine; RESUME moves past them
void Bench::phase_halts() {
  auto base = std::make_shared<uint64_t>(0);
  act("bad count", [this, base]() {
    *base = records_;
    push_desc({kValid, 2, 8, false});
    push_desc({kCountZero, 2, 8, false});
    push_desc({kValid, 3, 8, false});
    starts(5);
    commit();
  });
  wait_quiet();
  act("halted on count 0", [this, base]() {
    expect_records(*base + 1, "halted on count 0");
    if (!dut_halted_ || dut_halt_cause_ != 1) error("not halted with cause 1 after a count of 0");
    check_state("halted on count 0");
    resume();
  });
  wait_quiet();
  act("count 33", [this, base]() {
    expect_records(*base + 2, "resumed");
    check_state("resumed");
    push_desc({kCountHigh, 2, 8, false});
    push_desc({kValid, 2, 8, false});
    starts(2);
    commit();
  });
  wait_quiet();
  act("halted on count 33", [this, base]() {
    if (!dut_halted_ || dut_halt_cause_ != 1) error("not halted with cause 1 after a count above 32");
    check_state("halted on count 33");
    resume();
  });
  wait_quiet();
  act("read error", [this, base]() {
    expect_records(*base + 3, "resumed");
    desc_errors_.insert(ordinal_ + 1);
    model_.inject_descriptor_read_error(ordinal_ + 1);
    push_desc({kValid, 1, 8, false});
    push_desc({kValid, 2, 8, false});
    push_desc({kValid, 1, 8, false});
    starts(2);
    commit();
  });
  wait_quiet();
  act("halted on read error", [this, base]() {
    expect_records(*base + 4, "halted on read error");
    if (!dut_halted_ || dut_halt_cause_ != 2) error("not halted with cause 2 after a descriptor read error");
    check_state("halted on read error");
    resume();
  });
  wait_quiet();
  act("halts", [this, base]() {
    expect_records(*base + 5, "halts");
    check_state("halts");
  });
}

// The epoch rules, starting with the worked example of the specification
void Bench::phase_epochs() {
  auto base = std::make_shared<uint64_t>(0);
  auto wait_end = [this]() {
    wait_until("epoch end delivered", [this]() {
    for (const CapEvent& ev : cap_q_) {
      if (ev.end) return false;
    }
    return !arm_waiting_ && cycle_ > armed_edge_ && cycle_ > last_end_edge_ + 8;
  });
  };
  // Fresh epoch, all earlier starts used
  act("epochs", [this, base]() {
    *base = records_;
    arm();
  });
  wait_end();
  // A takes 0 to 7, B is cut at T = 12, C takes 0 to 7 of the next epoch
  act("worked example", [this]() {
    push_desc({kValid, 8, 8, false});
    starts(12);
    commit();
  });
  wait_quiet();
  act("worked example", [this]() {
    push_desc({kValid, 8, 8, false});
    push_desc({kValid, 8, 8, true});
    commit();
  });
  wait_cycles(600);
  act("re-arm", [this]() {
    arm();
    starts(8);
  });
  wait_end();
  wait_quiet();
  act("worked example", [this, base]() {
    expect_records(*base + 3, "worked example");
    check_state("worked example");
  });

  // D uses all 8 starts; E's first number is T, so it starts the next epoch
  act("first number T", [this]() {
    push_desc({kValid, 8, 8, false});
    push_desc({kValid, 4, 8, false});
    starts(8);
    commit();
  });
  wait_cycles(800);
  act("re-arm", [this]() {
    arm();
    starts(4);
  });
  wait_end();
  wait_quiet();

  // F and G leave two starts, which are discarded at the end
  act("leftovers", [this]() {
    push_desc({kValid, 4, 8, false});
    push_desc({kValid, 4, 8, false});
    starts(10);
    commit();
  });
  wait_cycles(800);
  act("re-arm", [this]() { arm(); });
  wait_end();

  // H is before the tail at the end, I after it: I starts the next epoch although
  // starts remain
  act("tail rule", [this]() {
    push_desc({kValid, 4, 8, false});
    starts(12);
    commit();
  });
  wait_cycles(600);
  act("re-arm", [this]() { arm(); });
  wait_end();
  act("I", [this]() {
    push_desc({kValid, 4, 8, false});
    commit();
    starts(4);
  });
  wait_quiet();

  // An invalid descriptor in a partial set is cut and keeps INVALID; then DISARM ends an
  // epoch and an immediate re-arm leaves an empty one
  act("invalid cut", [this]() {
    push_desc({kBadCosLow, 8, 8, false});
    starts(4);
    commit();
  });
  wait_cycles(600);
  act("disarm", [this]() { disarm(); });
  wait_end();
  act("empty epoch", [this]() { arm(); });
  wait_end();
  act("empty epoch", [this]() { arm(); });
  wait_end();
  act("after empty", [this]() {
    push_desc({kValid, 3, 8, false});
    starts(3);
    commit();
  });
  wait_quiet();

  // A second cut of a descriptor that already holds a bank
  act("second cut", [this]() {
    push_desc({kValid, 6, 8, false});
    starts(2);
    commit();
  });
  wait_cycles(600);
  act("re-arm", [this]() {
    arm();
    starts(1);
  });
  wait_end();
  act("after cut", [this]() {
    push_desc({kValid, 2, 8, false});
    push_desc({kValid, 2, 8, false});
    starts(3);
    commit();
  });
  wait_quiet();
  act("epochs", [this, base]() {
    expect_records(*base + 14, "epochs");
    check_state("epochs");
    if (cons_epoch_ != cap_epoch_) error("epoch %d open in the engine, capture in epoch %d", cons_epoch_, cap_epoch_);
  });
}

// Coefficient sets. A third arming while the oldest epoch's last ensemble has no record
// waits, and starts its epoch with the coefficients in the registers at the release. A
// DISARM during the wait ends the new epoch empty, a frame reset during the wait drops
// the arming, and a core reset clears it.
void Bench::phase_coef_sets() {
  auto base = std::make_shared<uint64_t>(0);
  auto held = std::make_shared<int64_t>(0);
  auto wait_end = [this]() {
    wait_until("epoch end delivered", [this]() {
      for (const CapEvent& ev : cap_q_) {
        if (ev.end) return false;
      }
      return !arm_waiting_ && cycle_ > armed_edge_ && cycle_ > last_end_edge_ + 8;
    });
  };
  // The current epoch gets one ensemble whose record comes late, and the next epoch one
  // more, so both sets stay in use
  auto two_epochs = [this, held, wait_end](const std::string& name) {
    act(name, [this, held]() {
      write_latency_ = 2500;
      push_desc({kValid, 4, 8, false});
      *held = planned_number(0);
      slow_done_.insert(uint64_t(*held));
      starts(4);
      commit();
    });
    wait_until("slow ensemble ticketed", [this, held]() { return int64_t(tickets_) > *held; });
    act(name, [this]() {
      arm();
      if (model_.arming_waits()) error("second arming held by the model");
    });
    wait_end();
    act(name, [this]() {
      push_desc({kValid, 2, 8, false});
      starts(2);
      commit();
    });
  };
  auto third_arming = [this, held](const std::string& name) {
    act(name, [this, held]() {
      arm();
      if (!model_.arming_waits()) error("model does not hold the third arming");
      if (records_ > uint64_t(*held)) error("bench: the slow ensemble already has its record");
    });
    wait_cycles(300);
    act(name, [this, held]() {
      if (!arm_waiting_) error("third arming started while ensemble %lld had no record", (long long)*held);
    });
  };
  auto released = [this, held](const std::string& name) {
    wait_until("release", [this]() { return !arm_waiting_; }, 30000);
    act(name, [this, held]() {
      if (records_ <= uint64_t(*held)) {
        error("held arming started before the record of ensemble %lld", (long long)*held);
      }
      write_latency_ = kLatency;
    });
  };

  // Released by the record of the slow ensemble; new coefficients written during the
  // wait are the ones taken
  act("sets", [this, base]() {
    *base = records_;
    arm();
  });
  wait_end();
  two_epochs("held arming");
  third_arming("held arming");
  act("held arming", [this]() {
    new_coefs();
    starts(3);
  });
  released("held arming");
  wait_end();
  act("after release", [this]() {
    push_desc({kValid, 3, 8, false});
    commit();
  });
  wait_quiet();
  act("held arming", [this, base]() {
    expect_records(*base + 3, "held arming");
    check_state("held arming");
  });

  // DISARM during the wait
  two_epochs("disarm while held");
  third_arming("disarm while held");
  act("disarm while held", [this]() { disarm(); });
  released("disarm while held");
  wait_end();
  act("after disarm", [this]() { arm(); });
  wait_end();
  act("after disarm", [this]() {
    push_desc({kValid, 2, 8, false});
    starts(2);
    commit();
  });
  wait_quiet();
  act("disarm while held", [this, base]() {
    expect_records(*base + 6, "disarm while held");
    check_state("disarm while held");
  });

  // Frame reset during the wait; the next arming waits for the same record
  two_epochs("frame reset while held");
  third_arming("frame reset while held");
  act("frame reset while held", [this]() { drop_request_ = true; });
  wait_until("arming dropped", [this]() { return !arm_waiting_; });
  act("frame reset while held", [this, held]() {
    if (records_ > uint64_t(*held)) error("bench: the slow ensemble's record came before the drop");
    arm();
  });
  released("frame reset while held");
  wait_end();
  act("after frame reset", [this]() {
    push_desc({kValid, 3, 8, false});
    starts(3);
    commit();
  });
  wait_quiet();
  act("frame reset while held", [this, base]() {
    expect_records(*base + 9, "frame reset while held");
    check_state("frame reset while held");
    if (cons_epoch_ != cap_epoch_) error("epoch %d open in the engine, capture in epoch %d", cons_epoch_, cap_epoch_);
  });

  // Core reset during the wait, then a clean run
  two_epochs("core reset while held");
  third_arming("core reset while held");
  act("core reset while held", [this]() {
    write_latency_ = kLatency;
    core_reset(6);
    setup_rings(16, 16, true);
    set_enable(true);
    arm();
  });
  wait_end();
  act("after core reset", [this]() {
    for (int i = 0; i < 4; i++) push_desc({kValid, 2, 8, false});
    starts(8);
    commit();
  });
  wait_quiet();
  act("core reset while held", [this]() {
    expect_records(4, "core reset while held");
    check_state("core reset while held");
  });
}

// An image write error on the last burst of e while e+1 runs, once after e's done and
// once before it, and one in the middle of an ensemble that is still issuing
void Bench::phase_image_error() {
  auto base = std::make_shared<uint64_t>(0);
  auto aborts = std::make_shared<uint64_t>(0);
  act("image error", [this, base, aborts]() {
    *base = records_;
    *aborts = aborts_;
    for (int i = 0; i < 8; i++) {
      push_desc({kValid, 1, i == 5 ? 256 : 64, false});
      int64_t n = planned_number(0);
      if (i == 1 || i == 3 || i == 5) {
        img_error_plan_[uint64_t(n)] = i == 5 ? 1 : -1;
        model_.inject_image_write_error(uint32_t(n));
      }
      if (i == 3) slow_done_.insert(uint64_t(n));
      starts(1);
    }
    commit();
  });
  wait_quiet();
  act("image error", [this, base, aborts]() {
    expect_records(*base + 8, "image error");
    if (aborts_ - *aborts != 2) error("%llu aborts for two errors before done", (unsigned long long)(aborts_ - *aborts));
    check_state("image error");
  });
}

// A record write error halts with cause 2 and leaves CPL_HEAD; the next record takes
// the same entry
void Bench::phase_record_error() {
  auto base = std::make_shared<uint64_t>(0);
  act("record error", [this, base]() {
    *base = records_;
    record_errors_.insert(record_writes_ + 2);
    model_.inject_record_write_error(uint32_t(next_number_ + 2));
    for (int i = 0; i < 6; i++) push_desc({kValid, 2, 8, true});
    starts(12);
    commit();
  });
  wait_quiet();
  act("halted on record error", [this, base]() {
    if (!dut_halted_ || dut_halt_cause_ != 2) error("not halted with cause 2 after a record write error");
    if (records_ < *base + 3) error("only %llu records after the record error", (unsigned long long)(records_ - *base));
    check_state("halted on record error");
    resume();
  });
  wait_quiet();
  act("record error", [this, base]() {
    expect_records(*base + 6, "record error");
    check_state("record error");
    // A failed record of an ensemble with an error status raises neither RECORD nor ERROR
    record_errors_.insert(record_writes_ + 1);
    model_.inject_record_write_error(uint32_t(next_number_ + 1));
    push_desc({kValid, 1, 8, false});
    push_desc({kZeroK, 2, 8, true});
    push_desc({kValid, 1, 8, false});
    starts(4);
    commit();
  });
  wait_quiet();
  act("halted on an invalid record", [this, base]() {
    if (!dut_halted_ || dut_halt_cause_ != 2) error("not halted with cause 2 after a record write error");
    check_state("halted on an invalid record");
    resume();
  });
  wait_quiet();
  act("record errors", [this, base]() {
    expect_records(*base + 9, "record errors");
    check_state("record errors");
  });
}

// Random descriptors around every check, the band span at and just past its bound
void Bench::phase_sweep() {
  auto base = std::make_shared<uint64_t>(0);
  act("sweep", [this, base]() { *base = records_; });
  for (int round = 0; round < 6; round++) {
    wait_room(30);
    wait_until("descriptor space", [this]() { return desc_space(10); });
    act("sweep", [this]() {
      for (int i = 0; i < 10; i++) {
        Mode m = Mode(range(0, kCountZero - 1));
        if (chance(30)) m = chance(50) ? kSpanEdgeIn : kSpanEdgeOut;
        if (chance(15)) m = kSpanRound;
        int num = range(1, 3);
        push_desc({m, num, 8 * range(1, 4), chance(20), range(0, 1)});
        starts(num);
      }
      commit();
    });
  }
  wait_quiet();
  act("sweep", [this, base]() {
    expect_records(*base + 60, "sweep");
    check_state("sweep");
  });
}

// Half-pitch grids: accepted with the pitch in the bank, next to full-pitch ones; PITCH
// codes 2 and 3 rejected; the band span just inside and just outside its bound at both
// signs of the sine, with S rounded for the pitch; and a record counting every pixel of
// a 4,096-row half-pitch image as saturated
void Bench::phase_half_pitch() {
  auto base = std::make_shared<uint64_t>(0);
  act("half pitch", [this, base]() {
    *base = records_;
    for (int i = 0; i < 8; i++) {
      int num = range(1, 4);
      push_desc({kValid, num, 8 * range(1, 4), chance(30), i % 3 == 2 ? 0 : 1});
      starts(num);
    }
    commit();
  });
  wait_quiet();
  for (int code = 2; code <= 3; code++) {
    act("pitch code", [this, code]() {
      int n1 = range(1, 3), n2 = range(1, 3), n3 = range(1, 3);
      push_desc({kValid, n1, 8, false, 1});
      push_desc({kBadPitch, n2, 16, true, code});
      push_desc({kValid, n3, 8, false, 1});
      starts(n1 + n2 + n3);
      commit();
    });
    wait_quiet();
  }
  for (int round = 0; round < 4; round++) {
    for (int sign = -1; sign <= 1; sign += 2) {
      wait_room(20);
      wait_until("descriptor space", [this]() { return desc_space(6); });
      act("half-pitch span", [this, sign]() {
        for (Mode m : {kSpanEdgeIn, kSpanEdgeOut, kSpanRound}) {
          int num = range(1, 3);
          push_desc({m, num, 16, false, 1, sign});
          starts(num);
        }
        int num = range(1, 3);
        push_desc({kSpanRound, num, 16, false, 0, sign});
        starts(num);
        commit();
      });
    }
  }
  wait_quiet();
  act("saturated image", [this]() {
    push_desc({kValid, 1, 4096, true, 1, 0, true, 0});
    starts(1);
    commit();
  });
  wait_quiet();
  act("half pitch", [this, base]() {
    expect_records(*base + 14 + 32 + 1, "half pitch");
    if (saturated_records_ == 0) error("no record of a fully saturated image");
    check_state("half pitch");
  });
}

// A core reset with bursts, reads and tickets in flight, then a clean run
void Bench::phase_reset() {
  act("traffic", [this]() {
    for (int i = 0; i < 8; i++) {
      push_desc({kValid, 2, 64, false});
      starts(2);
    }
    commit();
  });
  wait_until("traffic in flight", [this]() { return !aw_q_.empty() || !b_q_.empty(); });
  wait_cycles(range(0, 300));
  act("reset", [this]() {
    note("reset with %zu writes, %zu write responses, %zu reads and %zu ensembles in flight", aw_q_.size(),
         b_q_.size(), r_q_.size(), order_.size());
    if (aw_q_.empty() && b_q_.empty() && r_q_.empty() && order_.empty()) {
      error("bench: nothing in flight at the core reset");
    }
    core_reset(6);
    setup_rings(4, 8, true);
    set_enable(true);
    arm();
  });
  wait_cycles(20);
  stream(16);
}

// Slow write responses hold records back, so the engine reaches four open ensembles
void Bench::phase_slow() {
  auto base = std::make_shared<uint64_t>(0);
  act("slow responses", [this, base]() {
    *base = records_;
    max_active_ = 0;
    write_latency_ = 3000;
    for (int i = 0; i < 10; i++) {
      push_desc({i % 2 ? kValid : kBadAlign, 1, 8, false});
      starts(1);
    }
    commit();
  });
  wait_quiet();
  act("slow responses", [this, base]() {
    write_latency_ = kLatency;
    expect_records(*base + 10, "slow responses");
    if (max_active_ != uint64_t(kMaxActive)) {
      error("at most %llu ensembles were open with slow responses", (unsigned long long)max_active_);
    }
    check_state("slow responses");
  });
}

// Descriptors refilled as soon as DESC_HEAD frees an entry
void Bench::stream(int count) {
  auto base = std::make_shared<uint64_t>(0);
  act("stream", [this, base]() { *base = records_; });
  for (int i = 0; i < count; i++) {
    wait_until("descriptor space", [this]() { return desc_space(1); });
    act("stream", [this]() {
      int num = range(1, 2);
      push_desc({chance(25) ? kBadSin : kValid, num, 8, false, range(0, 1)});
      starts(num);
      commit();
    });
  }
  wait_quiet();
  act("stream", [this, base, count]() {
    expect_records(*base + uint64_t(count), "stream");
    check_state("stream");
  });
}

// A completion ring of four entries that software does not read: three records, then the
// engine waits for CPL_TAIL
void Bench::phase_ring_full() {
  act("ring full", [this]() {
    core_reset(5);
    setup_rings(16, 4, false);
    set_enable(true);
    arm();
    for (int i = 0; i < 7; i++) push_desc({kValid, 1, 8, false});
    starts(7);
    commit();
  });
  wait_quiet();
  act("ring full", [this]() {
    expect_records(3, "ring full");
    if (tickets_ != 3) error("%u tickets with a full completion ring", tickets_);
    check_state("ring full");
    reg_write(cbf::reg::kCplTail, 1);
  });
  wait_quiet();
  act("one entry read", [this]() {
    expect_records(4, "one entry read");
    reg_write(cbf::reg::kCplTail, 3);
  });
  wait_quiet();
  act("three read", [this]() {
    expect_records(6, "three read");
    reg_write(cbf::reg::kCplTail, 2);
  });
  wait_quiet();
  act("ring drained", [this]() {
    expect_records(7, "ring drained");
    check_state("ring drained");
  });
}

std::unique_ptr<Bench> g_bench;

}  // namespace

extern "C" void desc_init(int seed, int channels, int depths, int cfg_bits, int verbose) {
  g_bench = std::make_unique<Bench>(seed, channels, depths, cfg_bits, verbose);
}

extern "C" int desc_step(const svBitVecVal* out_bits, const svBitVecVal* wdata, const svBitVecVal* cfg,
                         const svBitVecVal* coef_set, svBitVecVal* in_bits, svBitVecVal* rdata,
                         svBitVecVal* img_wdata, svBitVecVal* coef) {
  return g_bench->step(out_bits, wdata, cfg, coef_set, in_bits, rdata, img_wdata, coef);
}
