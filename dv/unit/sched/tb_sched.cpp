// Scheduler test bench: descriptor engine, capture, datapath stand-in, RF memory and checks

#include <svdpi.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

enum Obs {
  kObsTicketReady = 0,
  kObsDoneValid,
  kObsDoneTag,
  kObsDoneStatus,
  kObsDoneDropped,
  kObsPrepValid,
  kObsPrepBank,
  kObsPrepTag,
  kObsPrepAngle,
  kObsPrepRole,
  kObsPrepRow,
  kObsPrepImgRow,
  kObsPrepTileBand,
  kObsPrepLength,
  kObsPrepPosOff,
  kObsPrepLast,
  kObsIssue,
  kObsWrValid,
  kObsWrPos,
  kObsWrBeat,
  kObsDpAbortValid,
  kObsDpAbortTag,
  kObsArValid,
  kObsArAddrLow,
  kObsArAddrHigh,
  kObsArLen,
  kObsArAttr,
  kObsRReady,
  kObsPerf,
  kObsAllocGrant,
  kObsAllocDrop,
  kObsAllocSlot,
  kObsRefused,
  kObsDiscardDone,
  kObsDiscardCount,
  kObsFreeCount,
  kObsClaimValid,
  kObsClaimSlot,
  kObsFreeValid,
  kObsFreeSlot,
  kObsArReady,
  kObsRValid,
  kObsResetN,
  kObsTicketValid,
  kObsPrepPitch,
  kObsPrepOdd,
  kObsPrepNeedLow,
  kObsPrepNeedHigh,
  kObsPrepNeedEmpty,
  kNumObs
};

enum Drv {
  kDrvTicketValid = 0,
  kDrvTicketBank,
  kDrvTicketTag,
  kDrvTicketEpoch,
  kDrvTicketSeq0,
  kDrvTicketNum,
  kDrvTicketKind,
  kDrvTicketLimit,
  kDrvDoneReady,
  kDrvAbortValid,
  kDrvAbortTag,
  kDrvCfgLoad,
  kDrvCfgReady,
  kDrvAllocValid,
  kDrvAllocEpoch,
  kDrvAllocSeq,
  kDrvCompleteValid,
  kDrvCompleteSlot,
  kDrvCompleteLength,
  kDrvCompleteStatus,
  kDrvPrepReady,
  kDrvIssueReady,
  kDrvReadDone,
  kDrvBusy,
  kDrvCredit,
  kDrvArReady,
  kDrvRValid,
  kDrvRResp,
  kDrvRLast,
  kDrvRId,
  kDrvReset,
  kDrvHold,
  kNumDrv
};

enum Kind { kRun = 0, kSkip = 1, kCut = 2, kEpoch = 3 };
enum Status {
  kOk = 0,
  kDropped = 1,
  kAllDropped = 2,
  kRfReadErr = 3,
  kImgWriteErr = 4,
  kCapWriteErr = 5,
  kInvalid = 6,
  kEpochEnd = 7
};
enum Fate { kFateOk = 0, kFateFifoDrop = 1, kFateWriteErr = 2 };
enum Role { kRoleFirst = 0, kRoleMiddle = 1, kRoleLast = 2, kRoleOnly = 3 };

const char* const kKindName[4] = {"run", "skip", "cut", "epoch"};

constexpr uint64_t kAcqBase = 0x1234000000ULL;
constexpr int kSlots = 64;
constexpr int kLatency = 144;  // 300 ns at 480 MHz
constexpr int kShortLatency = 12;  // lets landings meet bands still reading
constexpr int kCredits = 4;
constexpr int kAbortReach = 4;  // cycles from an abort to the last read or band it may start
constexpr int kOutLatency = 20;  // issue to the output stage's first beat, at least
constexpr int kCfgLoad = 40;
constexpr int kResetCycles = 8;
constexpr long kWatchdog = 200000;

// Performance event bits as observed: busy, the five idle causes and the angle pulse
constexpr int kPerfBusy = 1 << 0;
constexpr int kPerfStarved = 1 << 1;
constexpr int kPerfStallRows = 1 << 2;
constexpr int kPerfStallOut = 1 << 3;
constexpr int kPerfAngle = 1 << 4;
constexpr int kPerfStallDelay = 1 << 5;
constexpr int kPerfIdle = 1 << 6;
constexpr int kPerfCauses = kPerfBusy | kPerfStarved | kPerfStallRows | kPerfStallOut | kPerfStallDelay | kPerfIdle;
// Cycles a directed condition must hold before its cause is checked, covering the
// intake, issue and register stages between the bench's view and the output
constexpr int kCauseSettle = 16;
constexpr long kCauseMinChecked = 200;
constexpr long kCauseWait = 1500;  // cycles a directed case holds its condition, at least

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

struct Geometry {
  int channels = 0;
  int depths = 0;
  int row_beats = 0;
  int beat_channels = 0;
  int tile_rows = 0;
  int half_tile_rows = 0;
  int buf_depth = 0;
  int pairs() const { return channels / 2; }
  int half() const { return channels / 4; }
  int tile_rows_of(int pitch) const { return pitch ? half_tile_rows : tile_rows; }
  int row_bytes() const { return row_beats * 64; }
  int burst_beats() const { return 4 * row_beats; }
  int build() const { return depths + 7 + half() + 24; }
};

struct Acq {
  int epoch = 0;
  int seq = 0;
  long start = 0;
  int length = 0;
  int fate = kFateOk;
  int duration = 0;
  int id = 0;
  bool started = false;
  bool granted = false;
  bool completed = false;
  int slot = -1;
  int owner = -1;
  bool claimed = false;
  bool freed = false;
};

struct Item {
  int kind = kRun;
  int epoch = 0;
  int seq0 = 0;
  int num = 0;
  int limit = 0;
  cbf::EnsembleParams params{};
  cbf::Derived derived{};
  int bank = -1;
  int tag = 0;
  int engine_abort_after = -1;
  int late_abort = -1;  // image write error this many cycles after the last credit, or none
  int rf_error_burst = -1;
  int abort_band = -1;  // image write error at this half-pitch band of the ensemble
  int abort_half = 0;   // after h = 0 is prepared (0), h = 1 is prepared (1), h = 0 issued (2)
  long ticket_at = 0;  // earliest ticket cycle, relative to the phase until it starts
  std::vector<int> acq;  // per angle, index into the acquisition list or -1
  // progress
  bool sent = false;
  bool accepted = false;
  bool done = false;
  long accept_cycle = -1;
  int expected_status = kOk;
  uint32_t expected_dropped = 0;
  bool runs = false;
  int abort_cause = 0;
  long abort_cycle = -1;
  int bursts = 0;
  int outstanding = 0;
  int first_band = 0;
  int num_bands = 0;
  int issued = 0;
  long first_issue = -1;
  long last_issue = -1;
  int expected_discard = 0;
  std::string note;
};

struct Band {
  int item = 0;
  int angle = 0;
  int acq = 0;
  int role = 0;
  int row = 0;
  int img_row = 0;
  int tile_band = 0;
  int length = 0;
  int pitch = 0;
  int odd = 0;
  int index = 0;  // band of its ensemble, both halves alike
  bool last = false;
  bool output = false;  // its pixels go to the output stage
  bool credit = false;  // takes an output band buffer: the band, or its h = 0
  bool angle_end = false;
  // Row range, expected from the contract and as prepared
  bool need_empty = false;
  int need_low = 0;
  int need_high = 0;
  bool got_empty = false;
  int got_low = 0;
  int got_high = 0;
  int pos_off = -1;
  bool prepped = false;
  bool issued = false;
  bool read_done = false;
  bool credit_back = false;
  bool aborted = false;
  long issue_cycle = -1;
  std::vector<uint8_t> need;
};

struct Burst {
  int item = -1;
  int slot = 0;
  int row = 0;
  int id = 0;
  long ready = 0;
  int beat = 0;
  bool error = false;
};

struct Stats {
  long first_issue = -1;
  long last_issue = -1;
  long busy = 0;
  long starved = 0;
  long stall_rows = 0;
  long stall_delay = 0;
  long stall_out = 0;
  long idle = 0;
  long angles = 0;
  long issued = 0;
};

class Bench {
 public:
  Bench(int seed, const Geometry& g, const std::string& test, int verbose)
      : seed_(seed), g_(g), rng_(mix64(static_cast<uint64_t>(seed) * 7919 + 11)), verbose_(verbose) {
    if (test == "all") {
      phases_ = {"basic", "kinds", "edge", "span",    "flood", "errors", "late",  "reset",     "starved",
                 "rows",  "delay", "out",  "idle",    "drained", "hold", "half", "halfabort", "pitch"};
      if (g_.channels == 128) {
        phases_.push_back("perf");
        phases_.push_back("perfhalf");
      }
    } else {
      phases_ = {test};
      // A reset phase ends in the reset, so a normal phase follows it
      if (test == "reset") phases_.push_back("basic");
    }
    std::printf("scheduler test: seed %d, %d channels x %d depths, phases:", seed_, g_.channels, g_.depths);
    for (const std::string& p : phases_) std::printf(" %s", p.c_str());
    std::printf("\n");
    start_phase();
  }

  int cfg_field(int bank, int field, int index) const;
  int step(const int* obs, const svBitVecVal* wr, int* drv, svBitVecVal* rdata);
  int finish();

 private:
  int rand_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  void error(const char* fmt, ...);

  // Scenarios
  void start_phase();
  void reset_state();
  cbf::EnsembleParams make_params(int num, double max_sin, int rows_max);
  bool legal(const cbf::EnsembleParams& p) const;
  int add_item(int kind, int epoch, int seq0, int num, int limit, const cbf::EnsembleParams& p);
  int add_acq(int epoch, int seq, long start, int length, int fate, int duration);
  void add_ensemble(int epoch, int* seq, long* time, const cbf::EnsembleParams& p, int gap_lo, int gap_hi,
                    double p_drop, int length, const char* note);
  void add_epoch_end(int epoch, int total);
  void build_basic();
  void build_kinds();
  void build_edge();
  void build_span();
  void build_flood();
  void build_errors();
  void build_late();
  void build_reset();
  void build_perf();
  void build_throughput(int k, bool alternate, int pitch);
  void build_half();
  void build_pitch();
  void build_half_abort();
  cbf::EnsembleParams half_params(int k, const std::vector<double>& degrees);
  cbf::EnsembleParams directed_params();
  Acq& add_directed(int* seq, long* time, const cbf::EnsembleParams& p, const char* name);
  int build_cause(int cause);
  int build_hold();
  int build_drained();

  // Cycle behaviour
  void observe(const int* obs, const svBitVecVal* wr);
  void drive(int* drv, svBitVecVal* rdata);
  void on_accept(int i);
  void on_prep(const int* obs);
  void on_issue();
  void on_land(const int* obs, const svBitVecVal* wr);
  void on_ar(const int* obs);
  void on_done(const int* obs);
  void plan_bands(int i);
  void expected_range(Band& b) const;
  void check_band_rows(Band& b);
  void abort_item(int i, int cause, long at);
  int item_of_tag(int tag) const;
  int beat_sample(int id, int row, int beat, int ch) const;
  bool phase_complete() const;
  void report_phase(int free_count);
  void report_boundaries();
  bool bands_pending() const;
  bool acquisitions_complete(int i) const;
  bool cause_condition() const;
  void check_perf(int perf);

  int seed_;
  Geometry g_;
  std::mt19937_64 rng_;
  int verbose_;
  int errors_ = 0;
  long cycle_ = 0;
  long phase_start_ = 0;
  long last_progress_ = 0;
  std::vector<std::string> phases_;
  size_t phase_ = 0;
  int reset_left_ = 0;
  long out_of_reset_ = 0;
  bool finished_ = false;

  // Scenario content
  std::vector<Item> items_;
  std::vector<Acq> acqs_;
  std::vector<Band> bands_;
  int next_acq_id_ = 1;
  int ensembles_ = 0;
  bool measure_ = false;

  // Engine
  size_t next_item_ = 0;
  long discard_at_ = -1;  // the ring's last discard, a cycle ahead of its ticket's ready
  long discard_item_ = -1;
  int loaded_for_[2] = {-1, -1};
  long cfg_ready_at_[2] = {0, 0};
  bool cfg_load_[2] = {false, false};
  cbf::EnsembleParams bank_params_[2]{};
  cbf::Derived bank_derived_[2]{};
  bool ticket_driven_ = false;
  bool done_ready_driven_ = false;
  int abort_pending_ = -1;
  int late_item_ = -1;
  long late_at_ = -1;
  int done_tag_seen_ = -1;  // tag of the done valid in this cycle
  long reset_at_ = -1;      // phase cycle of a core reset in mid-traffic, or none
  int recovery_item_ = -1;
  bool abort_driven_ = false;
  int abort_tag_driven_ = 0;
  std::deque<int> order_;  // accepted ensembles awaiting done

  // Capture
  size_t next_start_ = 0;
  int alloc_driven_ = -1;
  int alloc_answer_ = -1;  // the start driven a cycle earlier, which the ring answers now
  bool hold_before_ = false;
  std::deque<std::pair<long, int>> completions_;
  int complete_driven_ = -1;
  int slot_acq_[kSlots];

  // Datapath stand-in
  size_t next_prep_ = 0;
  std::deque<std::pair<int, long>> prepared_;  // band, ready cycle
  bool prep_ready_driven_ = false;
  bool issue_ready_driven_ = false;
  bool issue_ready_before_ = false;  // issue ready of the cycle before
  long last_issue_ = -1000000;
  std::deque<std::pair<long, int>> read_dones_;
  std::deque<std::pair<long, int>> credits_;
  long last_credit_time_ = 0;
  int outputs_used_ = 0;
  long prev_issue_ = -1000000;
  std::vector<int> in_flight_;
  std::deque<std::pair<long, int>> abort_checks_;  // cycle, band
  long last_pulse_[8];
  long prep_rise_ = -1;
  bool prev_prep_valid_ = false;
  bool prev_prep_take_ = false;
  long prep_hold_until_ = 0;  // no preparation taken before this cycle
  long build_extra_ = 0;      // added to every table build
  long build_cycles_ = 0;     // table build of the stand-in
  long drain_base_ = 30;      // output buffer drain after the band's last beat, at least
  long issue_hold_until_ = 0;  // no issue ready before this cycle
  double split_prep_ = 0.0;    // chance of holding an h = 1 back until its h = 0's table is built
  long pair_due_ = -1;         // h = 1 that must be the next band issued
  long credit_delay_ = 0;     // added to every output buffer drain
  long hold_until_ = 0;       // tickets held as by a halted engine before this cycle
  bool hold_random_ = false;  // after that, random tickets held until complete and a while on
  bool hold_driven_ = false;
  int hold_item_ = -1;        // the last ticket the random holds have decided on
  bool hold_this_ = false;
  long hold_end_ = -1;
  int held_tickets_ = 0;
  long held_ready_ = 0;  // cycles with a complete ticket held, after the directed hold
  bool busy_prev_ = false;    // busy driven in the last cycle, this cycle and the next
  bool busy_now_ = false;
  bool busy_next_ = false;

  // Directed cause: the event bit expected while the phase's condition holds
  int expect_cause_ = 0;
  long cause_run_ = 0;
  long cause_checked_ = 0;
  bool landed_any_ = false;

  // Buffer contents as landed: acquisition id and row per position and beat
  std::vector<int> content_id_;
  std::vector<int> content_row_;

  // RF memory
  std::deque<Burst> bursts_;
  bool ar_ready_driven_ = false;
  bool r_driven_ = false;
  bool r_last_driven_ = false;
  long ar_rise_ = -1;
  bool prev_ar_valid_ = false;
  bool prev_ar_take_ = false;
  double p_rvalid_ = 0.7;
  double p_arready_ = 0.8;
  int latency_ = kLatency;
  int drain_max_ = 60;
  uint32_t rdata_[16];

  Stats stats_;
};

void Bench::error(const char* fmt, ...) {
  ++errors_;
  if (errors_ > 20) return;
  va_list args;
  va_start(args, fmt);
  std::printf("ERROR cycle %ld [%s]: ", cycle_, phases_[std::min(phase_, phases_.size() - 1)].c_str());
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

// Scenario building

bool Bench::legal(const cbf::EnsembleParams& p) const {
  if (p.row_count < 8 || p.row_count % 8 != 0 || p.first_row + p.row_count > 4096) return false;
  for (int a = 0; a < p.num_angles; ++a) {
    double s = p.sin_code[a] / double(1 << 22);
    double c = p.cos_code[a] / double(1 << 22);
    if (c < 0.5 || c > 1.0 || std::abs(s) > 0.5) return false;
  }
  return cbf::band_span_ok(p, g_.channels);
}

cbf::EnsembleParams Bench::make_params(int num, double max_sin, int rows_max) {
  cbf::EnsembleParams p{};
  for (int tries = 0; tries < 1000; ++tries) {
    p = cbf::EnsembleParams{};
    p.num_angles = num;
    for (int a = 0; a < 32; ++a) {
      double s = (a < num) ? std::uniform_real_distribution<double>(-max_sin, max_sin)(rng_) : 0.1;
      double c = std::sqrt(1.0 - s * s);
      p.sin_code[a] = int32_t(std::lround(s * (1 << 22)));
      p.cos_code[a] = int32_t(std::lround(c * (1 << 22)));
    }
    p.k = uint32_t(rand_int(2 * 4096, 6 * 4096));
    p.fnum = uint32_t(rand_int(14, 32));
    p.t0 = rand_int(-4 * 256, 12 * 256);
    p.row_count = 8 * rand_int(1, std::max(1, rows_max / 8));
    p.first_row = rand_int(0, std::min(600, 4096 - p.row_count));
    for (int j = 0; j < 64; ++j) p.window[j] = uint16_t(chance(0.1) ? 0 : rand_int(1, 1023));
    if (legal(p)) return p;
  }
  error("no legal descriptor found");
  return p;
}

int Bench::add_item(int kind, int epoch, int seq0, int num, int limit, const cbf::EnsembleParams& p) {
  Item it;
  it.kind = kind;
  it.epoch = epoch;
  it.seq0 = seq0;
  it.num = num;
  it.limit = limit;
  it.params = p;
  it.params.num_angles = std::max(num, 1);
  it.derived = cbf::derive(it.params, g_.channels);
  if (kind != kEpoch) {
    it.tag = ensembles_ % 8;
    it.bank = ensembles_ % 2;
    ++ensembles_;
  }
  items_.push_back(it);
  return int(items_.size()) - 1;
}

int Bench::add_acq(int epoch, int seq, long start, int length, int fate, int duration) {
  Acq a;
  a.epoch = epoch;
  a.seq = seq;
  a.start = start;
  a.length = length;
  a.fate = fate;
  a.duration = duration;
  a.id = next_acq_id_++ & 0x1FFF;
  if (a.id == 0) a.id = next_acq_id_++ & 0x1FFF;
  acqs_.push_back(a);
  return int(acqs_.size()) - 1;
}

void Bench::add_ensemble(int epoch, int* seq, long* time, const cbf::EnsembleParams& p, int gap_lo, int gap_hi,
                         double p_drop, int length, const char* note) {
  int i = add_item(kRun, epoch, *seq, p.num_angles, 0, p);
  items_[i].note = note;
  for (int a = 0; a < p.num_angles; ++a) {
    int fate = chance(p_drop) ? kFateFifoDrop : kFateOk;
    int len = length > 0 ? length : rand_int(std::max(1, p.first_row / 2), 4096);
    int k = add_acq(epoch, *seq, *time, len, fate, rand_int(50, 400));
    items_[i].acq.push_back(k);
    ++*seq;
    *time += rand_int(gap_lo, gap_hi);
  }
}

void Bench::add_epoch_end(int epoch, int total) {
  cbf::EnsembleParams p{};
  int i = add_item(kEpoch, epoch, 0, 0, total, p);
  items_[i].note = "epoch end";
}

void Bench::build_basic() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  int seq = 0;
  long time = 20;
  int count = g_.channels == 128 ? 4 : 8;
  for (int e = 0; e < count; ++e) {
    int num = rand_int(1, g_.channels == 128 ? 3 : 6);
    cbf::EnsembleParams p = make_params(num, 0.34, g_.channels == 128 ? 200 : 700);
    add_ensemble(1, &seq, &time, p, 100, 600, 0.12, 0, "basic");
  }
  add_epoch_end(1, seq);
}

void Bench::build_kinds() {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  int rows = g_.channels == 128 ? 96 : 400;
  // Ensemble with dropped angles
  cbf::EnsembleParams p = make_params(4, 0.34, rows);
  add_ensemble(1, &seq, &time, p, 50, 200, 0.0, 0, "dropped angles");
  acqs_[items_.back().acq[1]].fate = kFateFifoDrop;
  acqs_[items_.back().acq[3]].fate = kFateFifoDrop;
  // Invalid descriptor: its acquisitions are taken and freed
  p = make_params(3, 0.34, rows);
  add_ensemble(1, &seq, &time, p, 50, 200, 0.0, 0, "skip");
  items_.back().kind = kSkip;
  // Capture write error
  p = make_params(3, 0.34, rows);
  add_ensemble(1, &seq, &time, p, 50, 200, 0.0, 0, "write error");
  acqs_[items_.back().acq[2]].fate = kFateWriteErr;
  acqs_[items_.back().acq[0]].fate = kFateFifoDrop;
  // Every angle dropped
  p = make_params(2, 0.34, rows);
  add_ensemble(1, &seq, &time, p, 50, 200, 1.0, 0, "all dropped");
  // Normal one, then an ensemble cut by the epoch end after two of its four starts
  p = make_params(2, 0.34, rows);
  add_ensemble(1, &seq, &time, p, 50, 200, 0.0, 0, "normal");
  p = make_params(4, 0.34, rows);
  int cut = add_item(kCut, 1, seq, 4, seq + 2, p);
  items_[cut].note = "cut";
  for (int a = 0; a < 4; ++a) {
    if (a < 2) {
      items_[cut].acq.push_back(add_acq(1, seq, time, 200, a == 1 ? kFateFifoDrop : kFateOk, 100));
      ++seq;
      time += 100;
    } else {
      items_[cut].acq.push_back(-1);
    }
  }
  add_epoch_end(1, seq);
  // Epoch 2: one ensemble, then three starts no ensemble takes
  seq = 0;
  p = make_params(3, 0.34, rows);
  add_ensemble(2, &seq, &time, p, 50, 200, 0.0, 0, "before leftovers");
  for (int k = 0; k < 3; ++k) {
    add_acq(2, seq++, time, 100, k == 1 ? kFateFifoDrop : kFateOk, 100);
    time += 80;
  }
  add_epoch_end(2, seq);
  items_.back().expected_discard = 3;
  // Epoch 3 starts T slots on
  seq = 0;
  p = make_params(3, 0.34, rows);
  add_ensemble(3, &seq, &time, p, 50, 200, 0.0, 0, "after leftovers");
  add_epoch_end(3, seq);
}

void Bench::build_edge() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  int seq = 0;
  long time = 20;
  int span = g_.channels == 128 ? 160 : 600;
  // Time zero 250 rows late: the first bands need no rows at all
  cbf::EnsembleParams p = make_params(2, 0.34, span);
  p.t0 = 250 * 256;
  p.first_row = 0;
  p.row_count = 8 * (span / 8);
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 1200, "t0 +250");
  // Delays past a short acquisition: the last bands need no rows
  p = make_params(2, 0.34, span);
  p.first_row = 1000;
  p.row_count = 8 * (span / 8);
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 1100, "past the acquisition");
  // Acquisition of one row, and rows ending at 4095
  p = make_params(1, 0.34, 64);
  p.first_row = 0;
  p.row_count = 64;
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 1, "one row");
  p = make_params(2, 0.34, span);
  p.row_count = 8 * (span / 8);
  p.first_row = 4096 - p.row_count;
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 4096, "last rows");
  // Negative time zero, delays run ahead of the rows
  p = make_params(2, 0.34, span);
  p.t0 = -300 * 256;
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 0, "t0 -300");
  // A tile boundary with several angles
  p = make_params(3, 0.34, 8);
  p.first_row = 200;
  p.row_count = g_.channels == 128 ? 528 : 1040;
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 0, "two tiles");
  add_epoch_end(1, seq);
}

void Bench::build_span() {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  // The largest K the acceptance rule takes, for a few angle and F-number pairs
  const double sines[3] = {0.5, 0.34, 0.0};
  const int fnums[3] = {16, 8, 32};
  for (int v = 0; v < 3; ++v) {
    cbf::EnsembleParams p = make_params(2, 0.34, g_.channels == 128 ? 96 : 300);
    for (int a = 0; a < 2; ++a) {
      double s = (a == 0 ? 1 : -1) * sines[v];
      p.sin_code[a] = int32_t(std::lround(s * (1 << 22)));
      p.cos_code[a] = int32_t(std::lround(std::sqrt(1 - s * s) * (1 << 22)));
    }
    p.fnum = uint32_t(fnums[v]);
    p.first_row = 2000;
    p.t0 = 0;
    int best = -1;
    for (int k = 65535; k >= 1; k -= (k > 4096 ? 97 : 1)) {
      p.k = uint32_t(k);
      if (legal(p)) {
        best = k;
        break;
      }
    }
    while (best > 0 && best < 65535) {
      p.k = uint32_t(best + 1);
      if (!legal(p)) break;
      ++best;
    }
    p.k = uint32_t(best);
    cbf::Derived d = cbf::derive(p, g_.channels);
    std::printf("span: sin %.2f F %d/16 largest K %d (%.3f), TX_ROWS %d\n", sines[v], fnums[v], best,
                best / 4096.0, cbf::tx_rows(p, d, g_.channels));
    add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 4096, "largest span");
  }
  add_epoch_end(1, seq);
}

void Bench::build_flood() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  p_rvalid_ = 1.0;
  int seq = 0;
  long time = 20;
  // Starts come faster than ensembles finish, so the ring fills and drops whole acquisitions
  for (int e = 0; e < 12; ++e) {
    cbf::EnsembleParams p = make_params(6, 0.34, g_.channels == 128 ? 64 : 200);
    add_ensemble(1, &seq, &time, p, 2, 10, 0.05, 0, "flood");
  }
  add_epoch_end(1, seq);
}

void Bench::build_errors() {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  int rows = g_.channels == 128 ? 160 : 600;
  for (int e = 0; e < 6; ++e) {
    cbf::EnsembleParams p = make_params(e == 0 ? 1 : 3, 0.34, rows);
    p.row_count = std::max(p.row_count, 64);
    add_ensemble(1, &seq, &time, p, 20, 60, 0.0, 0, "errors");
  }
  int base = 1;
  // Read error on the first read of an ensemble, made while the one before drains
  items_[base + 1].rf_error_burst = 0;
  // Image write error part way through an ensemble
  items_[base + 3].engine_abort_after = 5;
  // Read error in the middle of an ensemble
  items_[base + 4].rf_error_burst = 7;
  add_epoch_end(1, seq);
}

// Image write errors that reach the scheduler around the cycle in which a finished
// ensemble's done is handed out. The engine sends no abort once it sees the done
// valid, so the error times run from the last credit to a few cycles past the done.
void Bench::build_late() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  int seq = 0;
  long time = 20;
  for (int e = 0; e < 8; ++e) {
    cbf::EnsembleParams p = make_params(1, 0.34, 16);
    p.row_count = 16;
    p.first_row = rand_int(0, 400);
    add_ensemble(1, &seq, &time, p, 1500, 1500, 0.0, 4096, "late abort");
    items_.back().late_abort = e;
  }
  add_epoch_end(1, seq);
}

// Traffic that a core reset cuts short, with reads outstanding and bands in the
// array. The phase after it must run as from a clean start.
void Bench::build_reset() {
  build_basic();
  latency_ = kLatency;
  reset_at_ = rand_int(1200, 4000);
}

void Bench::build_perf() { build_throughput(4 * 4096, false, 0); }

// The directed phases' single-angle ensemble, whose every band needs rows and
// produces output
cbf::EnsembleParams Bench::directed_params() {
  cbf::EnsembleParams p = make_params(1, 0.34, 64);
  p.first_row = 0;
  p.t0 = 0;
  p.row_count = 64;
  if (!legal(p)) error("directed descriptor rejected");
  return p;
}

// Adds one such ensemble with a short acquisition and returns that acquisition
Acq& Bench::add_directed(int* seq, long* time, const cbf::EnsembleParams& p, const char* name) {
  add_ensemble(1, seq, time, p, 50, 100, 0.0, 4096, name);
  Acq& q = acqs_[items_.back().acq[0]];
  q.duration = 10;
  return q;
}

// One directed ensemble, set up so that the array waits for the given cause
int Bench::build_cause(int cause) {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  Acq& q = add_directed(&seq, &time, directed_params(), "directed cause");
  int i = int(items_.size()) - 1;
  latency_ = kShortLatency;
  if (cause == kPerfStarved) q.duration = int(2 * kCauseWait);
  if (cause == kPerfStallRows) latency_ = int(2 * kCauseWait);
  if (cause == kPerfStallDelay) {
    prep_hold_until_ = kCauseWait;
    build_extra_ = kCauseWait;
  }
  if (cause == kPerfStallOut) credit_delay_ = kCauseWait;
  if (cause == kPerfIdle) items_[i].ticket_at = kCauseWait;
  add_epoch_end(1, seq);
  return cause;
}

// An ensemble runs to its done and the next ticket comes much later, so the array
// counts idle with the intake back at rest after an accept
int Bench::build_drained() {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  cbf::EnsembleParams p = directed_params();
  add_directed(&seq, &time, p, "first");
  add_directed(&seq, &time, p, "after the rest");
  items_.back().ticket_at = 2 * kCauseWait;
  latency_ = kShortLatency;
  add_epoch_end(1, seq);
  return kPerfIdle;
}

// A halted engine's hold: the first ensemble's acquisition is complete and its ticket
// offered, but held, so nothing is accepted and the array counts idle. Most later
// tickets are held from their offer until some cycles after they are complete.
int Bench::build_hold() {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  cbf::EnsembleParams p = directed_params();
  add_directed(&seq, &time, p, "held");
  latency_ = kShortLatency;
  hold_until_ = kCauseWait;
  hold_random_ = true;
  int count = g_.channels == 128 ? 3 : 6;
  for (int e = 0; e < count; ++e) {
    int num = rand_int(1, g_.channels == 128 ? 3 : 6);
    p = make_params(num, 0.34, g_.channels == 128 ? 200 : 700);
    add_ensemble(1, &seq, &time, p, 50, 300, 0.12, 0, "random holds");
  }
  add_epoch_end(1, seq);
  return kPerfIdle;
}

void Bench::build_throughput(int k, bool alternate, int pitch) {
  add_epoch_end(0, 0);
  int seq = 0;
  long time = 20;
  measure_ = true;
  p_rvalid_ = 0.9;
  p_arready_ = 0.9;
  drain_max_ = 40;
  for (int e = 0; e < 2; ++e) {
    cbf::EnsembleParams p = make_params(8, 0.34, 8);
    for (int a = 0; a < 8; ++a) {
      // Alternating order puts a small angle between two large ones
      const int mixed[8] = {0, 4, 7, 3, 1, 5, 6, 2};
      int step = alternate ? mixed[a] : a;
      double deg = -20.0 + 40.0 * step / 7.0;
      double s = std::sin(deg * 3.14159265358979 / 180.0);
      p.sin_code[a] = int32_t(std::lround(s * (1 << 22)));
      p.cos_code[a] = int32_t(std::lround(std::sqrt(1 - s * s) * (1 << 22)));
    }
    p.k = uint32_t(k);
    p.fnum = 16;
    p.t0 = 0;
    p.first_row = 0;
    p.row_count = 2560;
    p.pitch = pitch;
    if (!legal(p)) error("perf descriptor rejected");
    add_ensemble(1, &seq, &time, p, 1, 2, 0.0, 2560, "perf");
    for (int a = 0; a < 8; ++a) acqs_[items_.back().acq[a]].duration = 10;
  }
  add_epoch_end(1, seq);
}

// A half-pitch ensemble over rows 2,048 to 2,559, which are tiles 8 and 9 of a
// 2,560-row half-pitch grid, at the given K (in units) and angles
cbf::EnsembleParams Bench::half_params(int k, const std::vector<double>& degrees) {
  cbf::EnsembleParams p = make_params(int(degrees.size()), 0.34, 8);
  for (size_t a = 0; a < degrees.size(); ++a) {
    double v = std::sin(degrees[a] * 3.14159265358979 / 180.0);
    p.sin_code[a] = int32_t(std::lround(v * (1 << 22)));
    p.cos_code[a] = int32_t(std::lround(std::sqrt(1 - v * v) * (1 << 22)));
  }
  p.k = uint32_t(k * 4096);
  p.fnum = 16;
  p.t0 = 0;
  p.first_row = 2048;
  p.row_count = 512;
  p.pitch = 1;
  if (!legal(p)) error("half-pitch descriptor at K %d rejected", k);
  return p;
}

// Half pitch at +-20 degrees and K = 4 and 8 over tiles 8 and 9. At a negative sine
// the lowest delay of a band lies at the last grid column, half a pitch past the
// element where the wave leaves the probe. Some h = 1 preparations are held until the
// table of their h = 0 is built, which must then wait.
void Bench::build_half() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  split_prep_ = 0.2;
  int seq = 0;
  long time = 20;
  add_ensemble(1, &seq, &time, half_params(4, {-20.0}), 50, 100, 0.0, 4096, "half K 4 -20");
  add_ensemble(1, &seq, &time, half_params(4, {20.0, -20.0}), 50, 100, 0.0, 4096, "half K 4 +-20");
  add_ensemble(1, &seq, &time, half_params(8, {-20.0}), 50, 100, 0.0, 4096, "half K 8 -20");
  add_ensemble(1, &seq, &time, half_params(8, {-20.0, 0.0, 20.0}), 50, 100, 0.0, 4096, "half K 8 three");
  // Acquisitions that end inside the grid, so the last bands clip or need no rows
  add_ensemble(1, &seq, &time, half_params(8, {20.0, -20.0}), 50, 100, 0.0, 2300, "half K 8 short");
  cbf::EnsembleParams p = half_params(4, {-20.0, 20.0});
  p.t0 = -200 * 256;
  add_ensemble(1, &seq, &time, p, 50, 100, 0.0, 0, "half K 4 t0 -200");
  add_epoch_end(1, seq);
}

// Image write errors with h = 0 alone prepared, with both halves prepared, and between
// the issues of the two halves. The ensemble after each must still start in time.
void Bench::build_half_abort() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  int seq = 0;
  long time = 20;
  for (int e = 0; e < 6; ++e) {
    cbf::EnsembleParams p = half_params(e % 2 ? 8 : 4, {e % 2 ? 20.0 : -20.0, e % 2 ? -20.0 : 20.0});
    add_ensemble(1, &seq, &time, p, 20, 60, 0.0, 4096, "half abort");
    if (e % 2 == 0) {
      items_.back().abort_band = rand_int(2, 20);
      items_.back().abort_half = e / 2;
    }
  }
  add_epoch_end(1, seq);
}

// Full- and half-pitch ensembles back to back. A change of pitch may stall the array no
// longer than a boundary between ensembles of one pitch.
void Bench::build_pitch() {
  add_epoch_end(0, 0);
  latency_ = kShortLatency;
  p_rvalid_ = 1.0;
  p_arready_ = 1.0;
  // Tables and band buffers keep pace with the array, so that only the scheduler can
  // stall it at a boundary
  build_cycles_ = 2;
  drain_base_ = 0;
  drain_max_ = 2;
  int seq = 0;
  long time = 20;
  const int pitches[9] = {0, 0, 1, 1, 0, 1, 0, 0, 1};
  int rows = g_.channels == 128 ? 128 : 512;
  for (int e = 0; e < 9; ++e) {
    cbf::EnsembleParams p = make_params(rand_int(1, 3), 0.34, rows);
    p.row_count = rows;
    p.first_row = rand_int(0, 1500);
    p.pitch = pitches[e];
    if (!legal(p)) p = half_params(4, {20.0, -20.0});
    add_ensemble(1, &seq, &time, p, 2, 10, 0.0, 4096, pitches[e] ? "half" : "full");
  }
  add_epoch_end(1, seq);
}

// Array stall at each ensemble boundary of the phase: cycles from the end of one
// ensemble's last band to the next ensemble's first issue
void Bench::report_boundaries() {
  long same = -1;
  long change = -1;
  int previous = -1;
  for (size_t i = 0; i < items_.size(); ++i) {
    const Item& it = items_[i];
    if (it.kind != kRun || it.first_issue < 0) continue;
    if (previous >= 0) {
      const Item& before = items_[size_t(previous)];
      long stall = it.first_issue - (before.last_issue + g_.pairs());
      bool changed = before.params.pitch != it.params.pitch;
      std::printf("boundary %d to %zu, pitch %d to %d: array stalled %ld cycles\n", previous, i,
                  before.params.pitch, it.params.pitch, stall);
      long& worst = changed ? change : same;
      worst = std::max(worst, stall);
    }
    previous = int(i);
  }
  if (same < 0 || change < 0) {
    error("pitch phase without boundaries of both kinds");
  } else if (change > std::max(same, 0L)) {
    error("a pitch change stalled the array %ld cycles, a boundary of one pitch at most %ld", change, same);
  }
}

void Bench::reset_state() {
  items_.clear();
  acqs_.clear();
  bands_.clear();
  ensembles_ = 0;
  measure_ = false;
  next_item_ = 0;
  discard_at_ = -1;
  discard_item_ = -1;
  loaded_for_[0] = loaded_for_[1] = -1;
  cfg_ready_at_[0] = cfg_ready_at_[1] = 0;
  cfg_load_[0] = cfg_load_[1] = false;
  ticket_driven_ = false;
  done_ready_driven_ = false;
  abort_pending_ = -1;
  late_item_ = -1;
  late_at_ = -1;
  done_tag_seen_ = -1;
  reset_at_ = -1;
  recovery_item_ = -1;
  abort_driven_ = false;
  order_.clear();
  next_start_ = 0;
  alloc_driven_ = -1;
  alloc_answer_ = -1;
  hold_before_ = false;
  completions_.clear();
  complete_driven_ = -1;
  for (int s = 0; s < kSlots; ++s) slot_acq_[s] = -1;
  next_prep_ = 0;
  prepared_.clear();
  prep_ready_driven_ = false;
  issue_ready_driven_ = false;
  issue_ready_before_ = false;
  last_issue_ = -1000000;
  read_dones_.clear();
  credits_.clear();
  last_credit_time_ = 0;
  outputs_used_ = 0;
  prev_issue_ = -1000000;
  in_flight_.clear();
  abort_checks_.clear();
  for (long& p : last_pulse_) p = -1000000;
  prep_rise_ = -1;
  prev_prep_valid_ = false;
  prev_prep_take_ = false;
  content_id_.assign(size_t(g_.buf_depth) * g_.row_beats, -1);
  content_row_.assign(size_t(g_.buf_depth) * g_.row_beats, -1);
  bursts_.clear();
  ar_ready_driven_ = false;
  r_driven_ = false;
  r_last_driven_ = false;
  ar_rise_ = -1;
  prev_ar_valid_ = false;
  prev_ar_take_ = false;
  p_rvalid_ = 0.7;
  p_arready_ = 0.8;
  latency_ = kLatency;
  drain_max_ = 60;
  stats_ = Stats{};
  prep_hold_until_ = 0;
  build_extra_ = 0;
  build_cycles_ = g_.build();
  drain_base_ = 30;
  issue_hold_until_ = 0;
  split_prep_ = 0.0;
  pair_due_ = -1;
  credit_delay_ = 0;
  hold_until_ = 0;
  hold_random_ = false;
  hold_driven_ = false;
  hold_item_ = -1;
  hold_this_ = false;
  hold_end_ = -1;
  held_tickets_ = 0;
  held_ready_ = 0;
  busy_prev_ = busy_now_ = busy_next_ = false;
  expect_cause_ = 0;
  cause_run_ = 0;
  cause_checked_ = 0;
  landed_any_ = false;
}

void Bench::start_phase() {
  reset_state();
  const std::string& name = phases_[phase_];
  if (name == "basic") {
    build_basic();
  } else if (name == "kinds") {
    build_kinds();
  } else if (name == "edge") {
    build_edge();
  } else if (name == "span") {
    build_span();
  } else if (name == "flood") {
    build_flood();
  } else if (name == "errors") {
    build_errors();
  } else if (name == "late") {
    build_late();
  } else if (name == "reset") {
    build_reset();
  } else if (name == "starved") {
    expect_cause_ = build_cause(kPerfStarved);
  } else if (name == "rows") {
    expect_cause_ = build_cause(kPerfStallRows);
  } else if (name == "delay") {
    expect_cause_ = build_cause(kPerfStallDelay);
  } else if (name == "out") {
    expect_cause_ = build_cause(kPerfStallOut);
  } else if (name == "idle") {
    expect_cause_ = build_cause(kPerfIdle);
  } else if (name == "drained") {
    expect_cause_ = build_drained();
  } else if (name == "hold") {
    expect_cause_ = build_hold();
  } else if (name == "perf") {
    build_perf();
  } else if (name == "perfhalf") {
    build_throughput(4 * 4096, false, 1);
  } else if (name == "half") {
    build_half();
  } else if (name == "halfabort") {
    build_half_abort();
  } else if (name == "pitch") {
    build_pitch();
  } else if (name == "perf9") {
    // Above the stall-free range: angle and tile changes wait for rows
    build_throughput(36454, false, 0);
  } else if (name == "perf9alt") {
    build_throughput(36454, true, 0);
  } else {
    error("unknown test %s", name.c_str());
  }
  // Acquisition start times and holds are relative to the phase
  for (Acq& a : acqs_) a.start += cycle_ + kResetCycles;
  for (Item& it : items_) it.ticket_at += cycle_ + kResetCycles;
  prep_hold_until_ += cycle_ + kResetCycles;
  if (hold_until_ > 0) hold_until_ += cycle_ + kResetCycles;
  std::stable_sort(acqs_.begin(), acqs_.end(), [](const Acq& x, const Acq& y) { return x.start < y.start; });
  // Rebuild item acquisition indices by epoch and sequence number
  for (Item& it : items_) {
    for (size_t a = 0; a < it.acq.size(); ++a) {
      if (it.acq[a] < 0) continue;
      int seq = it.seq0 + int(a);
      it.acq[a] = -1;
      for (size_t k = 0; k < acqs_.size(); ++k) {
        if (acqs_[k].epoch == it.epoch && acqs_[k].seq == seq) it.acq[a] = int(k);
      }
    }
  }
  reset_left_ = kResetCycles;
  phase_start_ = cycle_;
  last_progress_ = cycle_;
  std::printf("phase %s: %zu tickets, %zu acquisitions\n", name.c_str(), items_.size(), acqs_.size());
  for (size_t i = 0; i < items_.size() && verbose_; ++i) {
    const Item& it = items_[i];
    std::printf("  ticket %zu %s epoch %d seq0 %d num %d limit %d rows %d+%d k %u f %u t0 %d %s\n", i,
                kKindName[it.kind], it.epoch, it.seq0, it.num, it.limit, it.params.first_row,
                it.params.row_count, it.params.k, it.params.fnum, it.params.t0, it.note.c_str());
  }
}

int Bench::cfg_field(int bank, int field, int index) const {
  const cbf::EnsembleParams& p = bank_params_[bank & 1];
  const cbf::Derived& d = bank_derived_[bank & 1];
  switch (field) {
    case 0:
      return p.num_angles;
    case 1:
      return p.sin_code[index];
    case 2:
      return p.cos_code[index];
    case 3:
      return int(p.k);
    case 4:
      return int(p.fnum);
    case 5:
      return p.t0;
    case 6:
      return p.first_row;
    case 7:
      return p.row_count;
    case 8:
      return int(d.thr[index]);
    case 9:
      return int(uint32_t(d.dsq[index]));
    case 10:
      return int(uint32_t(d.dsq[index] >> 32));
    case 11:
      return int(d.S[index]);
    case 12:
      return p.pitch;
    default:
      return 0;
  }
}

int Bench::item_of_tag(int tag) const {
  for (int i : order_) {
    if (items_[i].tag == tag) return i;
  }
  return -1;
}

int Bench::beat_sample(int id, int row, int beat, int ch) const {
  if (ch == 0) return row;
  if (ch == 1) return id;
  if (ch == 2) return beat;
  return int(mix64((uint64_t(id) << 32) ^ (uint64_t(row) << 8) ^ (uint64_t(beat) << 20) ^ uint64_t(ch)) & 0x1FFF);
}

// Expected bands of an accepted ensemble, in loop order over its surviving angles
void Bench::plan_bands(int i) {
  Item& it = items_[i];
  std::vector<int> survivors;
  for (int a = 0; a < it.num; ++a) {
    int k = it.acq[a];
    if (k >= 0 && acqs_[k].granted && acqs_[k].fate == kFateOk) survivors.push_back(a);
  }
  it.first_band = int(bands_.size());
  const cbf::EnsembleParams& p = it.params;
  int tile_rows = g_.tile_rows_of(p.pitch);
  int halves = p.pitch ? 2 : 1;
  int tiles = (p.row_count + tile_rows - 1) / tile_rows;
  int index = 0;
  for (int t = 0; t < tiles; ++t) {
    int rows = std::min(tile_rows, p.row_count - t * tile_rows);
    int nb = rows / g_.depths;
    for (size_t s = 0; s < survivors.size(); ++s) {
      int role = survivors.size() == 1 ? kRoleOnly
                 : s == 0              ? kRoleFirst
                 : s + 1 == survivors.size() ? kRoleLast
                                             : kRoleMiddle;
      for (int b = 0; b < nb; ++b) {
        for (int h = 0; h < halves; ++h) {
          Band band;
          band.item = i;
          band.angle = survivors[s];
          band.acq = it.acq[survivors[s]];
          band.role = role;
          band.img_row = t * tile_rows + b * g_.depths;
          band.row = p.first_row + band.img_row;
          band.tile_band = b;
          band.length = acqs_[band.acq].length;
          band.pitch = p.pitch;
          band.odd = h;
          band.index = index;
          band.last = t + 1 == tiles && s + 1 == survivors.size() && b + 1 == nb;
          band.output = role == kRoleLast || role == kRoleOnly;
          band.credit = band.output && h == 0;
          band.angle_end = t + 1 == tiles && b + 1 == nb && h + 1 == halves;
          expected_range(band);
          bands_.push_back(band);
        }
        ++index;
      }
    }
  }
  it.num_bands = int(bands_.size()) - it.first_band;
}

void Bench::on_accept(int i) {
  Item& it = items_[i];
  it.accepted = true;
  it.accept_cycle = cycle_;
  last_progress_ = cycle_;
  if (verbose_) std::printf("cycle %ld: ticket %d (%s, tag %d) accepted\n", cycle_, i, kKindName[it.kind], it.tag);
  if (it.kind == kEpoch) {
    // The ring made the discard two cycles ahead of the ready and reported it in between
    if (discard_at_ != cycle_ - 1) error("epoch ticket %d accepted without its discard one cycle before", i);
    return;
  }
  order_.push_back(i);

  // Every acquisition of the ensemble must be resolved, and the ready ones claimed
  int count = it.num;
  if (it.kind == kCut) count = std::min(it.num, it.limit - it.seq0);
  bool write_error = false;
  int survivors = 0;
  it.expected_dropped = 0;
  for (int a = 0; a < count; ++a) {
    int k = it.acq[a];
    if (k < 0) {
      error("ticket %d angle %d has no acquisition", i, a);
      continue;
    }
    Acq& q = acqs_[k];
    if (!q.started) error("ticket %d accepted before acquisition %d started", i, a);
    if (q.granted && !q.completed) error("ticket %d accepted before acquisition %d completed", i, a);
    if (q.granted && !q.claimed) error("ticket %d accepted without claiming angle %d", i, a);
    if (q.granted) q.owner = i;
    if (!q.granted || q.fate == kFateFifoDrop) {
      it.expected_dropped |= 1u << a;
    } else if (q.fate == kFateWriteErr) {
      write_error = true;
    } else {
      ++survivors;
    }
  }
  if (it.kind == kSkip) {
    it.expected_status = kInvalid;
  } else if (it.kind == kCut) {
    it.expected_status = kEpochEnd;
  } else if (write_error) {
    it.expected_status = kCapWriteErr;
  } else if (survivors == 0) {
    it.expected_status = kAllDropped;
  } else {
    it.expected_status = it.expected_dropped ? kDropped : kOk;
    it.runs = true;
    plan_bands(i);
  }
  if (verbose_) {
    std::printf("  expected status %d dropped %08x bands %d\n", it.expected_status, it.expected_dropped,
                it.num_bands);
  }
}

void Bench::abort_item(int i, int cause, long at) {
  Item& it = items_[i];
  if (it.abort_cause != 0) return;
  it.abort_cause = cause;
  it.abort_cycle = at;
  // When the aborted ensemble is the one issuing bands, time the next ensemble's first band
  bool oldest = true;
  for (int j : order_) {
    if (j == i) break;
    const Item& e = items_[j];
    for (int b = e.first_band; b < e.first_band + e.num_bands; ++b) {
      if (!bands_[b].issued) oldest = false;
    }
  }
  if (oldest && it.num_bands > 0 && it.late_abort < 0) recovery_item_ = i;
  std::printf("cycle %ld: ensemble %d (tag %d) aborted, %s\n", at, i, it.tag,
              cause == kRfReadErr ? "read error" : "image write error");
}

// Rows a band needs, from the contract's roundings: the lowest tap at its first row, the
// grid end with the lower transmit delay and D = 0, the highest at its last row, the
// other end and D = V, clipped to the acquisition
void Bench::expected_range(Band& b) const {
  const Item& it = items_[b.item];
  const cbf::Derived& d = it.derived;
  int first = b.row;
  int last = b.row + g_.depths - 1;
  int end = d.columns - 1;
  int64_t tx_low = std::min(cbf::tx_q23(d, b.angle, 0, first), cbf::tx_q23(d, b.angle, end, first));
  int64_t tx_high = std::max(cbf::tx_q23(d, b.angle, 0, last), cbf::tx_q23(d, b.angle, end, last));
  int64_t n_low = cbf::asr(cbf::t64(cbf::base8(cbf::tx8(tx_low), it.params.t0), cbf::rx8(d, first, 0)), 6);
  int64_t n_high = cbf::asr(
      cbf::t64(cbf::base8(cbf::tx8(tx_high), it.params.t0), cbf::rx8(d, last, cbf::half_width(d, last))), 6);
  int64_t low = n_low - cbf::kTapLead;
  int64_t high = n_high + cbf::kNumTaps - 1 - cbf::kTapLead;
  b.need_empty = low > b.length - 1 || high < 0;
  b.need_low = int(std::clamp<int64_t>(low, 0, b.length - 1));
  b.need_high = int(std::clamp<int64_t>(high, 0, b.length - 1));
}

// Rows of every in-aperture tap of the band (its own half at half pitch), against the
// landed buffer contents and the row range it was prepared with
void Bench::check_band_rows(Band& b) {
  const Item& it = items_[b.item];
  const cbf::EnsembleParams& p = it.params;
  const cbf::Derived& d = it.derived;
  const Acq& q = acqs_[b.acq];
  const int widest = 2 * d.half;
  b.need.assign(size_t(g_.buf_depth) * g_.row_beats, 0);
  int bad = 0;
  int outside = 0;
  for (int j = 0; j < g_.depths; ++j) {
    int r = b.row + j;
    uint32_t rx[cbf::kMaxOffset + 1];
    uint32_t w[2 * cbf::kMaxOffset + 1];
    for (int D = 0; D <= widest; ++D) rx[D] = cbf::rx8(d, r, D);
    for (int D = -widest; D <= widest; ++D) w[D + widest] = cbf::weight(p, d, D, r);
    for (int col = b.odd; col < d.columns; col += d.pitch ? 2 : 1) {
      int32_t base = cbf::base8(cbf::tx8(cbf::tx_q23(d, b.angle, col, r)), p.t0);
      int centre = d.pitch ? col / 2 : col;
      for (int e = std::max(0, centre - d.half - 1); e <= std::min(g_.channels - 1, centre + d.half + 1); ++e) {
        if (!cbf::in_columns(d, e, col)) continue;
        int D = cbf::offset(d, e, col);
        if (w[D + widest] == 0) continue;
        int64_t n = cbf::asr(cbf::t64(base, rx[std::abs(D)]), 6);
        for (int k = 0; k < cbf::kNumTaps; ++k) {
          int64_t row = n - cbf::kTapLead + k;
          if (row < 0 || row >= q.length) continue;
          if ((b.got_empty || row < b.got_low || row > b.got_high) && outside++ < 3) {
            error("band row %d angle %d h %d: column %d element %d reads row %ld outside its range %d..%d%s",
                  b.row, b.angle, b.odd, col, e, long(row), b.got_low, b.got_high, b.got_empty ? " (empty)" : "");
          }
          int pos = int((row + b.pos_off) & (g_.buf_depth - 1));
          int beat = e / g_.beat_channels;
          size_t at = size_t(pos) * g_.row_beats + beat;
          if (b.need[at]) continue;
          b.need[at] = 1;
          if (content_id_[at] != q.id || content_row_[at] != int(row)) {
            if (bad++ < 3) {
              error("band row %d angle %d h %d: tap row %ld channel %d at position %d holds %d/%d, not %d/%ld",
                    b.row, b.angle, b.odd, long(row), e, pos, content_id_[at], content_row_[at], q.id, long(row));
            }
          }
        }
      }
    }
  }
}

// Observation

void Bench::on_prep(const int* obs) {
  int tag = obs[kObsPrepTag];
  // Bands of an aborted ensemble may stop at any point, but never between the halves of
  // a half-pitch band
  while (next_prep_ < bands_.size() && items_[bands_[next_prep_].item].tag != tag) {
    int i = bands_[next_prep_].item;
    if (bands_[next_prep_].odd && bands_[next_prep_ - 1].prepped) {
      error("h = 1 of band row %d angle %d of ensemble %d not prepared behind its h = 0", bands_[next_prep_].row,
            bands_[next_prep_].angle, i);
    }
    if (items_[i].abort_cause == 0) {
      error("band of tag %d prepared while band %zu of ensemble %d (tag %d) is due", tag,
            next_prep_ - items_[i].first_band, i, items_[i].tag);
      return;
    }
    next_prep_ = size_t(items_[i].first_band + items_[i].num_bands);
  }
  if (next_prep_ >= bands_.size()) {
    error("unexpected band of tag %d prepared", tag);
    return;
  }
  Band& b = bands_[next_prep_];
  const Item& it = items_[b.item];
  if (obs[kObsPrepBank] != it.bank || obs[kObsPrepAngle] != b.angle || obs[kObsPrepRole] != b.role ||
      obs[kObsPrepRow] != b.row || obs[kObsPrepImgRow] != b.img_row || obs[kObsPrepTileBand] != b.tile_band ||
      obs[kObsPrepLength] != b.length || obs[kObsPrepLast] != int(b.last)) {
    error("band %zu of ensemble %d: got bank %d angle %d role %d row %d img %d tile band %d length %d last %d, "
          "expected bank %d angle %d role %d row %d img %d tile band %d length %d last %d",
          next_prep_ - it.first_band, b.item, obs[kObsPrepBank], obs[kObsPrepAngle], obs[kObsPrepRole],
          obs[kObsPrepRow], obs[kObsPrepImgRow], obs[kObsPrepTileBand], obs[kObsPrepLength], obs[kObsPrepLast],
          it.bank, b.angle, b.role, b.row, b.img_row, b.tile_band, b.length, int(b.last));
  }
  if (obs[kObsPrepPitch] != b.pitch || obs[kObsPrepOdd] != b.odd) {
    error("band %zu of ensemble %d: pitch %d h %d, expected pitch %d h %d", next_prep_ - it.first_band, b.item,
          obs[kObsPrepPitch], obs[kObsPrepOdd], b.pitch, b.odd);
  }
  b.got_empty = obs[kObsPrepNeedEmpty] != 0;
  b.got_low = obs[kObsPrepNeedLow];
  b.got_high = obs[kObsPrepNeedHigh];
  if (b.got_empty != b.need_empty || (!b.need_empty && (b.got_low != b.need_low || b.got_high != b.need_high))) {
    error("band row %d angle %d pitch %d h %d of ensemble %d: rows %d..%d%s, expected %d..%d%s", b.row, b.angle,
          b.pitch, b.odd, b.item, b.got_low, b.got_high, b.got_empty ? " empty" : "", b.need_low, b.need_high,
          b.need_empty ? " empty" : "");
  }
  // The h = 1 of a prepared h = 0 is prepared even after an abort
  bool second = b.odd && bands_[next_prep_ - 1].prepped;
  if (it.abort_cause != 0 && prep_rise_ > it.abort_cycle + kAbortReach && !second) {
    error("band of aborted ensemble %d offered %ld cycles after its abort", b.item, prep_rise_ - it.abort_cycle);
  }
  if (b.odd && !second) error("h = 1 of band row %d angle %d prepared without its h = 0", b.row, b.angle);
  if (b.pitch && !b.odd && it.abort_band == b.index && it.abort_half == 0 && it.abort_cause == 0) {
    // Abort with only h = 0 prepared: h = 1 is held back until the abort has arrived
    abort_pending_ = b.item;
    prep_hold_until_ = cycle_ + 40;
  }
  if (b.pitch && !b.odd && chance(split_prep_)) {
    prep_hold_until_ = std::max(prep_hold_until_, cycle_ + build_cycles_ + 20);
  }
  if (b.odd && it.abort_band == b.index && it.abort_half == 1 && it.abort_cause == 0) {
    // Abort with both halves prepared and neither issued
    abort_pending_ = b.item;
    issue_hold_until_ = cycle_ + 40;
  }
  b.pos_off = obs[kObsPrepPosOff];
  b.prepped = true;
  prepared_.push_back({int(next_prep_), cycle_ + build_cycles_ + build_extra_});
  ++next_prep_;
  last_progress_ = cycle_;
}

void Bench::on_issue() {
  if (!issue_ready_before_) error("band issued without issue ready in the cycle before");
  if (cycle_ == last_issue_ + 1) error("band issued in the cycle after the one before");
  if (prepared_.empty()) {
    error("band issued with none prepared");
    return;
  }
  int k = prepared_.front().first;
  prepared_.pop_front();
  Band& b = bands_[k];
  Item& it = items_[b.item];
  // The halves of a band issue as a unit: h = 0 with its h = 1 prepared, then h = 1
  if (pair_due_ >= 0 && k != pair_due_) {
    error("band row %d angle %d h %d issued between h = 0 and h = 1 of band row %d", b.row, b.angle, b.odd,
          bands_[pair_due_].row);
  }
  if (b.odd && pair_due_ != k) error("h = 1 of band row %d angle %d issued without its h = 0", b.row, b.angle);
  pair_due_ = -1;
  if (b.pitch && !b.odd) {
    if (prepared_.empty() || prepared_.front().first != k + 1) {
      error("h = 0 of band row %d angle %d issued before its h = 1 was prepared", b.row, b.angle);
    }
    pair_due_ = k + 1;
    if (it.abort_band == b.index && it.abort_half == 2 && it.abort_cause == 0) {
      // Abort between the halves' issues
      abort_pending_ = b.item;
      issue_hold_until_ = cycle_ + 40;
    }
  }
  b.issued = true;
  b.issue_cycle = cycle_;
  ++it.issued;
  if (!b.aborted && it.abort_cause == 0) {
    if (it.first_issue < 0) it.first_issue = cycle_;
    it.last_issue = cycle_;
  }
  b.aborted = it.abort_cause != 0;
  if (!b.aborted) {
    check_band_rows(b);
    in_flight_.push_back(k);
  } else {
    abort_checks_.push_back({cycle_ + kOutLatency, k});
  }
  prev_issue_ = last_issue_;
  last_issue_ = cycle_;
  read_dones_.push_back({cycle_ + g_.pairs() + 4, k});
  if (b.credit) {
    if (outputs_used_ == kCredits) error("output band issued with every band buffer in use");
    ++outputs_used_;
    long run = (b.pitch ? 2 : 1) * g_.pairs();
    long t = std::max(last_credit_time_ + 1, cycle_ + run + drain_base_ + rand_int(0, drain_max_) + credit_delay_);
    last_credit_time_ = t;
    credits_.push_back({t, k});
  }
  if (recovery_item_ >= 0 && b.item > recovery_item_) {
    long delay = cycle_ - items_[recovery_item_].abort_cycle;
    std::printf("abort of ensemble %d: next ensemble's first band %ld cycles after the error\n", recovery_item_,
                delay);
    if (delay > 4096) error("next ensemble started %ld cycles after an abort, more than 4096", delay);
    recovery_item_ = -1;
  }
  if (stats_.first_issue < 0) stats_.first_issue = cycle_;
  stats_.last_issue = cycle_;
  ++stats_.issued;
  if (it.engine_abort_after >= 0 && it.issued == it.engine_abort_after && it.abort_cause == 0) {
    abort_pending_ = b.item;
  }
  last_progress_ = cycle_;
}

void Bench::on_land(const int* obs, const svBitVecVal* wr) {
  int pos = obs[kObsWrPos];
  int beat = obs[kObsWrBeat];
  auto sample = [&](int ch) {
    uint32_t word = wr[ch / 2];
    int v = int((word >> (16 * (ch % 2))) & 0xFFFF);
    return v >= 0x8000 ? v - 0x10000 : v;
  };
  int row = sample(0);
  int id = sample(1);
  int data_beat = sample(2);
  if (data_beat != beat) error("landed beat %d written as beat %d", data_beat, beat);
  for (int ch = 3; ch < g_.beat_channels; ++ch) {
    if (sample(ch) != beat_sample(id, row, beat, ch)) {
      error("landed data of row %d corrupted at channel %d", row, ch);
      break;
    }
  }
  size_t at = size_t(pos) * g_.row_beats + beat;
  for (int k : in_flight_) {
    if (bands_[k].need[at]) {
      error("position %d beat %d written while band row %d (ensemble %d) still reads it", pos, beat, bands_[k].row,
            bands_[k].item);
    }
  }
  content_id_[at] = id;
  content_row_[at] = row;
  landed_any_ = true;
}

void Bench::on_ar(const int* obs) {
  uint64_t addr = uint64_t(uint32_t(obs[kObsArAddrLow])) | (uint64_t(uint32_t(obs[kObsArAddrHigh])) << 32);
  int attr = obs[kObsArAttr];
  if ((attr & 7) != 6 || ((attr >> 3) & 3) != 1 || ((attr >> 5) & 15) != 0 || ((attr >> 9) & 1) != 0 ||
      ((attr >> 10) & 15) != 3 || ((attr >> 14) & 7) != 0 || ((attr >> 17) & 15) != 0) {
    error("read attributes %05x", attr);
  }
  if (obs[kObsArLen] != g_.burst_beats() - 1) error("read length %d", obs[kObsArLen] + 1);
  if (addr < kAcqBase || addr >= kAcqBase + uint64_t(kSlots) * (1u << 20)) {
    error("read at %010llx outside the ring", (unsigned long long)addr);
    return;
  }
  int slot = int((addr - kAcqBase) >> 20);
  uint32_t offset = uint32_t(addr - kAcqBase) & 0xFFFFF;
  int row = int(offset / g_.row_bytes());
  if (offset % (g_.row_bytes() * 4) != 0) error("read at %010llx not aligned to four rows", (unsigned long long)addr);
  Burst burst;
  burst.slot = slot;
  burst.row = row;
  burst.ready = cycle_ + latency_;
  int k = slot_acq_[slot];
  if (k < 0 || !acqs_[k].claimed || acqs_[k].freed) {
    error("read of slot %d row %d, which the scheduler does not hold", slot, row);
    burst.id = 0;
  } else {
    const Acq& q = acqs_[k];
    burst.id = q.id;
    burst.item = q.owner;
    if (row >= q.length) error("read of row %d past the acquisition's %d rows", row, q.length);
    Item& it = items_[q.owner];
    if (it.abort_cause != 0 && ar_rise_ > it.abort_cycle + kAbortReach) {
      error("read of aborted ensemble %d issued %ld cycles after the abort", q.owner, ar_rise_ - it.abort_cycle);
    }
    burst.error = it.rf_error_burst == it.bursts;
    ++it.bursts;
    ++it.outstanding;
  }
  bursts_.push_back(burst);
  last_progress_ = cycle_;
}

void Bench::on_done(const int* obs) {
  if (order_.empty()) {
    error("done with no ensemble outstanding");
    return;
  }
  int i = order_.front();
  order_.pop_front();
  Item& it = items_[i];
  int tag = obs[kObsDoneTag];
  int status = obs[kObsDoneStatus];
  uint32_t dropped = uint32_t(obs[kObsDoneDropped]);
  int expected = it.abort_cause != 0 ? it.abort_cause : it.expected_status;
  if (tag != it.tag) error("done for tag %d, expected ensemble %d with tag %d", tag, i, it.tag);
  if (status != expected) error("ensemble %d done with status %d, expected %d", i, status, expected);
  if (dropped != it.expected_dropped) {
    error("ensemble %d dropped mask %08x, expected %08x", i, dropped, it.expected_dropped);
  }
  if (it.outstanding != 0) error("ensemble %d done with %d reads outstanding", i, it.outstanding);
  for (int a = 0; a < it.num; ++a) {
    int k = it.acq[a];
    if (k >= 0 && acqs_[k].owner == i && !acqs_[k].freed) error("ensemble %d done before slot of angle %d freed", i, a);
  }
  for (int b = it.first_band; b < it.first_band + it.num_bands; ++b) {
    const Band& band = bands_[b];
    if (it.abort_cause == 0 && !band.issued) error("ensemble %d done without band %d", i, b - it.first_band);
    if (band.issued && (!band.read_done || (band.credit && !band.credit_back))) {
      error("ensemble %d done before band %d left the array", i, b - it.first_band);
    }
    if (band.odd && (band.prepped != bands_[b - 1].prepped || band.issued != bands_[b - 1].issued)) {
      error("ensemble %d done with h = 0 of band row %d %s and h = 1 %s", i, band.row,
            bands_[b - 1].issued ? "issued" : bands_[b - 1].prepped ? "prepared" : "dropped",
            band.issued ? "issued" : band.prepped ? "prepared" : "dropped");
    }
  }
  if (it.abort_cause != 0) {
    std::printf("aborted ensemble %d reported done %ld cycles after the error\n", i, cycle_ - it.abort_cycle);
  }
  it.done = true;
  last_progress_ = cycle_;
  if (verbose_) std::printf("cycle %ld: ensemble %d done, status %d\n", cycle_, i, status);
}

void Bench::observe(const int* obs, const svBitVecVal* wr) {
  // Nothing is offered in the first cycle out of reset
  if (cycle_ == out_of_reset_) {
    const int quiet[] = {kObsTicketReady,  kObsDoneValid, kObsPrepValid,  kObsIssue,    kObsWrValid,
                         kObsDpAbortValid, kObsArValid,   kObsClaimValid, kObsFreeValid};
    for (int k : quiet) {
      if (obs[k]) error("output %d active in the first cycle out of reset", k);
    }
  }

  // Ring events. A start is answered in the cycle after it was driven.
  if (alloc_answer_ >= 0) {
    Acq& q = acqs_[alloc_answer_];
    q.started = true;
    if (obs[kObsAllocGrant] && !obs[kObsAllocDrop]) {
      q.granted = true;
      q.slot = obs[kObsAllocSlot];
      slot_acq_[q.slot] = alloc_answer_;
      completions_.push_back({cycle_ + q.duration, alloc_answer_});
    } else if (!obs[kObsAllocDrop] || obs[kObsAllocGrant]) {
      error("acquisition start neither granted nor dropped");
    }
  } else if (obs[kObsAllocGrant] || obs[kObsAllocDrop]) {
    error("ring answer without an acquisition start");
  }
  alloc_answer_ = alloc_driven_;
  alloc_driven_ = -1;
  if (complete_driven_ >= 0) {
    acqs_[complete_driven_].completed = true;
    complete_driven_ = -1;
  }
  if (obs[kObsRefused]) error("the ring refused a request");
  if (obs[kObsClaimValid]) {
    int k = slot_acq_[obs[kObsClaimSlot]];
    if (k < 0 || !acqs_[k].completed || acqs_[k].claimed) {
      error("claim of slot %d, which holds no ready acquisition", obs[kObsClaimSlot]);
    } else {
      acqs_[k].claimed = true;
    }
  }
  if (obs[kObsFreeValid]) {
    int k = slot_acq_[obs[kObsFreeSlot]];
    if (k < 0 || !acqs_[k].claimed || acqs_[k].freed) {
      error("free of slot %d, which the scheduler does not hold", obs[kObsFreeSlot]);
    } else {
      acqs_[k].freed = true;
    }
  }
  if (obs[kObsDiscardDone]) {
    if (!ticket_driven_ || next_item_ >= items_.size() || items_[next_item_].kind != kEpoch) {
      error("discard outside an epoch ticket");
    } else if (discard_item_ == long(next_item_)) {
      error("second discard for epoch ticket %zu", next_item_);
    } else {
      const Item& it = items_[next_item_];
      discard_at_ = cycle_;
      discard_item_ = long(next_item_);
      int expected = 0;
      for (Acq& q : acqs_) {
        if (q.epoch == it.epoch && q.granted && q.completed && !q.claimed && !q.freed && slot_acq_[q.slot] >= 0 &&
            &acqs_[slot_acq_[q.slot]] == &q) {
          ++expected;
          q.freed = true;
        }
      }
      if (obs[kObsDiscardCount] != expected) {
        error("epoch %d discarded %d slots, expected %d", it.epoch, obs[kObsDiscardCount], expected);
      }
      if (it.expected_discard > 0 && expected == 0) error("epoch %d had no leftovers to discard", it.epoch);
    }
  }

  // Tickets and dones. An epoch ticket is no ensemble and may pass a hold.
  // The ready follows the decision by a cycle, so it is judged by the hold of that cycle
  if (hold_before_ && obs[kObsTicketReady] && next_item_ < items_.size() && items_[next_item_].kind != kEpoch) {
    error("%s ticket of item %zu accepted while held", kKindName[items_[next_item_].kind], next_item_);
  }
  hold_before_ = hold_driven_;
  if (hold_driven_ && ticket_driven_ && cycle_ >= hold_until_ && items_[next_item_].kind == kRun &&
      acquisitions_complete(int(next_item_))) {
    ++held_ready_;
  }
  if (ticket_driven_ && obs[kObsTicketReady]) {
    on_accept(int(next_item_));
    ++next_item_;
  } else if (obs[kObsTicketReady]) {
    error("ticket ready without a ticket");
  }
  done_tag_seen_ = obs[kObsDoneValid] ? obs[kObsDoneTag] : -1;
  if (obs[kObsDoneValid] && done_ready_driven_) on_done(obs);
  // An abort that meets its tag's done already valid comes too late to count
  if (abort_driven_ && done_tag_seen_ != abort_tag_driven_) {
    int i = item_of_tag(abort_tag_driven_);
    if (i >= 0) abort_item(i, kImgWriteErr, cycle_);
  }

  // Datapath stand-in
  bool prep_valid = obs[kObsPrepValid] != 0;
  if (prep_valid && (!prev_prep_valid_ || prev_prep_take_)) prep_rise_ = cycle_;
  bool prep_take = prep_valid && prep_ready_driven_;
  if (prep_take) on_prep(obs);
  prev_prep_valid_ = prep_valid;
  prev_prep_take_ = prep_take;
  if (obs[kObsIssue]) on_issue();
  while (!read_dones_.empty() && read_dones_.front().first < cycle_) read_dones_.pop_front();
  if (obs[kObsDpAbortValid]) {
    int tag = obs[kObsDpAbortTag] & 7;
    last_pulse_[tag] = cycle_;
    int i = item_of_tag(tag);
    if (i < 0 || items_[i].abort_cause == 0) error("datapath abort of tag %d, which is not aborted", tag);
  }
  while (!abort_checks_.empty() && abort_checks_.front().first <= cycle_) {
    // The output stage drops a band of a tag marked by an abort since the ensemble's start
    const Band& b = bands_[abort_checks_.front().second];
    int tag = items_[b.item].tag;
    if (b.output && last_pulse_[tag] < items_[b.item].abort_cycle) {
      error("band of aborted tag %d reaches the output stage with no abort sent", tag);
    }
    abort_checks_.pop_front();
  }

  // Landing
  if (obs[kObsWrValid]) on_land(obs, wr);

  // RF memory
  bool ar_valid = obs[kObsArValid] != 0;
  if (ar_valid && (!prev_ar_valid_ || prev_ar_take_)) ar_rise_ = cycle_;
  bool ar_take = ar_valid && ar_ready_driven_;
  if (ar_take) on_ar(obs);
  prev_ar_valid_ = ar_valid;
  prev_ar_take_ = ar_take;
  if (cycle_ > out_of_reset_ + 1 && !obs[kObsRReady]) error("RREADY low out of reset");
  if (r_driven_ && obs[kObsRReady]) {
    Burst& b = bursts_.front();
    if (b.error && b.item >= 0) abort_item(b.item, kRfReadErr, cycle_);
    ++b.beat;
    if (b.beat == g_.burst_beats()) {
      if (b.item >= 0) --items_[b.item].outstanding;
      bursts_.pop_front();
    }
    r_driven_ = false;
    last_progress_ = cycle_;
  }

  // Performance events
  int perf = obs[kObsPerf];
  if (perf & kPerfBusy) ++stats_.busy;
  if (perf & kPerfStarved) ++stats_.starved;
  if (perf & kPerfStallRows) ++stats_.stall_rows;
  if (perf & kPerfStallDelay) ++stats_.stall_delay;
  if (perf & kPerfStallOut) ++stats_.stall_out;
  if (perf & kPerfIdle) ++stats_.idle;
  if (perf & kPerfAngle) ++stats_.angles;
  check_perf(perf);
}

bool Bench::bands_pending() const {
  for (const Band& b : bands_) {
    if (!b.issued && items_[b.item].abort_cause == 0) return true;
  }
  return false;
}

bool Bench::acquisitions_complete(int i) const {
  for (int k : items_[i].acq) {
    if (k >= 0 && !acqs_[k].completed) return false;
  }
  return true;
}

// The bench's view of the directed phase's wait, with the array empty
bool Bench::cause_condition() const {
  if (busy_prev_ || busy_now_) return false;
  bool credit = outputs_used_ < kCredits;
  switch (expect_cause_) {
    case kPerfStarved:
      return ticket_driven_ && next_item_ < items_.size() && items_[next_item_].kind == kRun &&
             !acquisitions_complete(int(next_item_)) && !bands_pending();
    case kPerfStallRows:
      return !prepared_.empty() && prepared_.front().second <= cycle_ && credit && !landed_any_;
    case kPerfStallDelay:
      return !order_.empty() && credit &&
             (prepared_.empty() ? bands_pending() : prepared_.front().second > cycle_);
    case kPerfStallOut:
      return !prepared_.empty() && bands_[size_t(prepared_.front().first)].credit && !credit;
    case kPerfIdle:
      if (hold_until_ > 0) {
        return hold_driven_ && cycle_ + 1 < hold_until_ && next_item_ < items_.size() &&
               items_[next_item_].kind == kRun && ticket_driven_ && acquisitions_complete(int(next_item_)) &&
               order_.empty() && !bands_pending();
      }
      return next_item_ < items_.size() && items_[next_item_].kind == kRun && cycle_ + 1 < items_[next_item_].ticket_at &&
             order_.empty();
    default:
      return false;
  }
}

// Every cycle: busy follows the array, exactly one of busy and the idle causes is
// asserted, and in a directed phase the cause is the one its condition sets up
void Bench::check_perf(int perf) {
  if (cycle_ <= out_of_reset_ + 1) return;
  int causes = perf & kPerfCauses;
  if ((causes & (causes - 1)) != 0 || causes == 0) error("busy and idle causes %02x, not exactly one", causes);
  if (((perf & kPerfBusy) != 0) != busy_prev_) {
    error("busy event %d for a cycle the array was %s", perf & kPerfBusy, busy_prev_ ? "busy" : "empty");
  }
  cause_run_ = cause_condition() ? cause_run_ + 1 : 0;
  if (cause_run_ >= kCauseSettle) {
    ++cause_checked_;
    if (causes != expect_cause_) {
      error("performance causes %02x while the directed case expects only %02x", causes, expect_cause_);
    }
  }
}

// Drive for the next cycle

void Bench::drive(int* drv, svBitVecVal* rdata) {
  for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
  for (int k = 0; k < 16; ++k) rdata[k] = 0;
  long next = cycle_ + 1;

  // Read-done, busy and credits of issued bands
  for (auto& rd : read_dones_) {
    if (rd.first == next) {
      drv[kDrvReadDone] = 1;
      Band& b = bands_[rd.second];
      b.read_done = true;
      in_flight_.erase(std::remove(in_flight_.begin(), in_flight_.end(), rd.second), in_flight_.end());
    }
  }
  // A band is in the array from two cycles after its issue for one cycle per column pair
  drv[kDrvBusy] = (next - last_issue_ >= 2 && next - last_issue_ <= g_.pairs() + 1) ||
                  (next - prev_issue_ >= 2 && next - prev_issue_ <= g_.pairs() + 1);
  busy_next_ = drv[kDrvBusy] != 0;
  if (!credits_.empty() && credits_.front().first <= next) {
    drv[kDrvCredit] = 1;
    const Band& returned = bands_[credits_.front().second];
    if (returned.last && items_[returned.item].late_abort >= 0) {
      late_item_ = returned.item;
      late_at_ = next + items_[returned.item].late_abort;
    }
    bands_[credits_.front().second].credit_back = true;
    --outputs_used_;
    credits_.pop_front();
  }

  // Preparation and issue
  prep_ready_driven_ = prepared_.size() < 2 && chance(0.9) && next >= prep_hold_until_;
  drv[kDrvPrepReady] = prep_ready_driven_;
  // The ready allows an issue in the cycle after it, like the delay generator's, so it
  // rises on the penultimate beat of a running band
  issue_ready_before_ = issue_ready_driven_;
  issue_ready_driven_ = !prepared_.empty() && prepared_.front().second <= next &&
                        next + 1 >= last_issue_ + g_.pairs() && next >= issue_hold_until_;
  drv[kDrvIssueReady] = issue_ready_driven_;

  // Configuration banks: load the bank of the next two ensembles once its last user is done
  for (int b = 0; b < 2; ++b) {
    drv[kDrvCfgLoad] |= cfg_load_[b] ? (1 << b) : 0;
    cfg_load_[b] = false;
  }
  int looked = 0;
  for (size_t i = next_item_; i < items_.size() && looked < 2; ++i) {
    Item& it = items_[i];
    if (it.kind == kEpoch) continue;
    ++looked;
    int b = it.bank;
    if (loaded_for_[b] == int(i)) continue;
    if (loaded_for_[b] >= 0 && !items_[loaded_for_[b]].done) continue;
    bool earlier = false;
    for (size_t j = next_item_; j < i; ++j) {
      if (items_[j].kind != kEpoch && items_[j].bank == b) earlier = true;
    }
    if (earlier) continue;
    loaded_for_[b] = int(i);
    bank_params_[b] = it.params;
    bank_derived_[b] = it.derived;
    cfg_load_[b] = true;
    cfg_ready_at_[b] = next + kCfgLoad;
  }
  for (int b = 0; b < 2; ++b) {
    if (loaded_for_[b] >= 0 && next >= cfg_ready_at_[b] && !cfg_load_[b]) drv[kDrvCfgReady] |= 1 << b;
  }

  // Ticket
  ticket_driven_ = false;
  if (next_item_ < items_.size()) {
    const Item& it = items_[next_item_];
    // Epoch ends and cuts come once the epoch's starts have all been seen
    bool ok = true;
    if (it.kind == kEpoch || it.kind == kCut) {
      for (const Acq& q : acqs_) {
        if (q.epoch == it.epoch && !q.started) ok = false;
      }
    }
    if (it.kind != kEpoch) {
      ok = ok && loaded_for_[it.bank] == int(next_item_) && order_.size() < 4 && (drv[kDrvCfgReady] >> it.bank & 1);
    }
    ok = ok && next >= it.ticket_at;
    if (ok) {
      ticket_driven_ = true;
      drv[kDrvTicketValid] = 1;
      drv[kDrvTicketBank] = std::max(it.bank, 0);
      drv[kDrvTicketTag] = it.tag;
      drv[kDrvTicketEpoch] = it.epoch;
      drv[kDrvTicketSeq0] = it.seq0;
      drv[kDrvTicketNum] = it.num;
      drv[kDrvTicketKind] = it.kind;
      drv[kDrvTicketLimit] = it.limit;
    }
  }

  // Hold: one long directed hold, then random tickets held from their first offered
  // cycle through their lookup and 20 to 100 cycles past their last acquisition
  if (next < hold_until_) {
    hold_driven_ = true;
  } else if (hold_random_) {
    if (ticket_driven_ && next_item_ < items_.size() && int(next_item_) != hold_item_ &&
        items_[next_item_].kind == kRun) {
      hold_item_ = int(next_item_);
      hold_this_ = chance(0.8);
      hold_end_ = -1;
      if (hold_this_) ++held_tickets_;
    }
    bool current = ticket_driven_ && int(next_item_) == hold_item_ && hold_this_;
    if (current && hold_end_ < 0 && acquisitions_complete(hold_item_)) hold_end_ = next + rand_int(20, 100);
    hold_driven_ = current && (hold_end_ < 0 || next < hold_end_);
  } else {
    hold_driven_ = false;
  }
  drv[kDrvHold] = hold_driven_;

  done_ready_driven_ = chance(0.8);
  drv[kDrvDoneReady] = done_ready_driven_;
  abort_driven_ = false;
  // As the engine, no abort once the done is valid or taken
  if (late_item_ >= 0 && next == late_at_) {
    const Item& it = items_[late_item_];
    if (!it.done && done_tag_seen_ != it.tag && it.abort_cause == 0) abort_pending_ = late_item_;
    late_item_ = -1;
  }
  if (abort_pending_ >= 0) {
    abort_driven_ = true;
    abort_tag_driven_ = items_[abort_pending_].tag;
    drv[kDrvAbortValid] = 1;
    drv[kDrvAbortTag] = abort_tag_driven_;
    abort_pending_ = -1;
  }

  // Capture: one start and one completion per cycle
  if (next_start_ < acqs_.size() && acqs_[next_start_].start <= next) {
    alloc_driven_ = int(next_start_);
    drv[kDrvAllocValid] = 1;
    drv[kDrvAllocEpoch] = acqs_[next_start_].epoch;
    drv[kDrvAllocSeq] = acqs_[next_start_].seq;
    ++next_start_;
  }
  if (!completions_.empty()) {
    auto it = std::min_element(completions_.begin(), completions_.end());
    if (it->first <= next) {
      const Acq& q = acqs_[it->second];
      complete_driven_ = it->second;
      drv[kDrvCompleteValid] = 1;
      drv[kDrvCompleteSlot] = q.slot;
      drv[kDrvCompleteLength] = q.length;
      drv[kDrvCompleteStatus] = q.fate;
      completions_.erase(it);
    }
  }

  // RF memory
  ar_ready_driven_ = chance(p_arready_);
  drv[kDrvArReady] = ar_ready_driven_;
  if (!bursts_.empty() && bursts_.front().ready <= next && chance(p_rvalid_)) {
    const Burst& b = bursts_.front();
    int row = b.row + b.beat / g_.row_beats;
    int beat = b.beat % g_.row_beats;
    for (int ch = 0; ch < g_.beat_channels; ++ch) {
      uint32_t v = uint32_t(beat_sample(b.id, row, beat, ch)) & 0xFFFF;
      rdata[ch / 2] |= v << (16 * (ch % 2));
    }
    drv[kDrvRValid] = 1;
    drv[kDrvRResp] = b.error ? 2 : 0;
    drv[kDrvRLast] = b.beat == g_.burst_beats() - 1;
    r_driven_ = true;
  }
}

bool Bench::phase_complete() const {
  if (next_item_ < items_.size() || !order_.empty()) return false;
  if (!bursts_.empty() || !credits_.empty() || !read_dones_.empty()) return false;
  return true;
}

void Bench::report_phase(int free_count) {
  long span = stats_.last_issue + g_.pairs() - stats_.first_issue;
  for (const Acq& q : acqs_) {
    if (q.granted && q.claimed && !q.freed) error("acquisition %d:%d still held at the end", q.epoch, q.seq);
  }
  if (free_count != kSlots) error("%d of %d ring slots free at the end", free_count, kSlots);
  std::printf("phase %s done at cycle %ld: %ld bands issued from cycle %ld, %ld angles, busy %ld, starved %ld, "
              "stalled on rows %ld, on a delay table %ld, on output %ld, idle %ld\n",
              phases_[phase_].c_str(), cycle_ - phase_start_, stats_.issued, stats_.first_issue - phase_start_,
              stats_.angles, stats_.busy, stats_.starved, stats_.stall_rows, stats_.stall_delay, stats_.stall_out,
              stats_.idle);
  if (hold_random_) {
    std::printf("random holds: %d tickets held, %ld cycles with a complete ticket held\n", held_tickets_,
                held_ready_);
    if (held_tickets_ == 0 || held_ready_ < 20L * held_tickets_) {
      error("random holds kept %d tickets for %ld cycles once complete, expected at least 20 each", held_tickets_,
            held_ready_);
    }
  }
  if (expect_cause_ != 0) {
    std::printf("directed cause %02x checked in %ld cycles\n", expect_cause_, cause_checked_);
    if (cause_checked_ < kCauseMinChecked) {
      error("directed cause %02x checked in only %ld cycles, fewer than %ld", expect_cause_, cause_checked_,
            kCauseMinChecked);
    }
  }
  if (phases_[phase_] == "pitch") report_boundaries();
  if (measure_ && stats_.angles > 0) {
    std::printf("perf: %ld cycles from first issue to last band end, %.1f cycles per angle, array busy %.1f%%\n",
                span, double(span) / double(stats_.angles), 100.0 * double(stats_.busy) / double(span));
    if ((phases_[phase_] == "perf" || phases_[phase_] == "perfhalf") && double(stats_.busy) < 0.9 * double(span)) {
      error("array busy below 90%% of steady-state cycles");
    }
  }
}

int Bench::step(const int* obs, const svBitVecVal* wr, int* drv, svBitVecVal* rdata) {
  ++cycle_;
  busy_prev_ = busy_now_;
  busy_now_ = busy_next_;
  busy_next_ = false;
  if (reset_left_ > 0) {
    --reset_left_;
    for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
    for (int k = 0; k < 16; ++k) rdata[k] = 0;
    drv[kDrvReset] = 1;
    return 0;
  }
  if (!obs[kObsResetN]) {
    for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
    for (int k = 0; k < 16; ++k) rdata[k] = 0;
    out_of_reset_ = cycle_ + 1;
    return 0;
  }
  observe(obs, wr);
  // Core reset in mid-traffic, at the first cycle from the drawn one in which RF bursts,
  // bands or ensembles are in progress. The phase is dropped, and only its being busy
  // is checked.
  const bool reset_idle = bursts_.empty() && in_flight_.empty() && order_.empty();
  const long reset_late = reset_at_ + 20000;
  if (reset_at_ >= 0 && cycle_ - phase_start_ >= reset_at_ && (!reset_idle || cycle_ - phase_start_ >= reset_late)) {
    int held = 0;
    for (const Acq& q : acqs_) held += q.claimed && !q.freed;
    std::printf("phase %s: core reset at cycle %ld with %zu RF bursts outstanding, %zu bands in the array, "
                "%zu ensembles awaiting done, %d slots held\n",
                phases_[phase_].c_str(), cycle_ - phase_start_, bursts_.size(), in_flight_.size(), order_.size(),
                held);
    if (bursts_.empty() && in_flight_.empty() && order_.empty()) error("core reset with nothing in progress");
    ++phase_;
    start_phase();
    for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
    for (int k = 0; k < 16; ++k) rdata[k] = 0;
    drv[kDrvReset] = 1;
    return 0;
  }
  if (phase_complete()) {
    report_phase(obs[kObsFreeCount]);
    ++phase_;
    if (phase_ >= phases_.size() || errors_ > 20) {
      finished_ = true;
      for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
      return 1;
    }
    start_phase();
    for (int k = 0; k < kNumDrv; ++k) drv[k] = 0;
    for (int k = 0; k < 16; ++k) rdata[k] = 0;
    drv[kDrvReset] = 1;
    return 0;
  }
  if (cycle_ - last_progress_ > kWatchdog) {
    error("no progress for %ld cycles: ticket %zu of %zu, %zu ensembles awaiting done, band %zu of %zu prepared",
          kWatchdog, next_item_, items_.size(), order_.size(), next_prep_, bands_.size());
    finished_ = true;
    return 1;
  }
  drive(drv, rdata);
  return 0;
}

int Bench::finish() {
  if (!finished_) error("finished early");
  std::printf("%s: %d error%s\n", errors_ ? "FAIL" : "PASS", errors_, errors_ == 1 ? "" : "s");
  return errors_ ? 1 : 0;
}

Bench* bench = nullptr;

}  // namespace

extern "C" int sc_init(int seed, int channels, int depths, int row_beats, int beat_channels, int tile_rows,
                       int half_tile_rows, int buf_depth, const char* test, int verbose) {
  Geometry g;
  g.channels = channels;
  g.depths = depths;
  g.row_beats = row_beats;
  g.beat_channels = beat_channels;
  g.tile_rows = tile_rows;
  g.half_tile_rows = half_tile_rows;
  g.buf_depth = buf_depth;
  bench = new Bench(seed, g, test, verbose);
  return 0;
}

extern "C" int sc_cfg(int bank, int field, int index) { return bench->cfg_field(bank, field, index); }

extern "C" int sc_step(const svBitVecVal* obs_bits, const svBitVecVal* wr_bits, svBitVecVal* drv_bits,
                       svBitVecVal* rdata_bits) {
  int obs[kNumObs];
  int drv[kNumDrv];
  for (int k = 0; k < kNumObs; ++k) obs[k] = static_cast<int>(obs_bits[k]);
  int finished = bench->step(obs, wr_bits, drv, rdata_bits);
  for (int k = 0; k < kNumDrv; ++k) drv_bits[k] = static_cast<svBitVecVal>(drv[k]);
  return finished;
}

extern "C" int sc_finish() { return bench->finish(); }
