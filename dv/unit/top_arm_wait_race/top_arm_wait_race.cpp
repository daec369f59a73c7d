// A frame-domain reset swept across the end of an arming wait, with the engine running

#include <algorithm>
#include <cinttypes>
#include <cstring>
#include <deque>
#include <memory>
#include <utility>

#include "../../top/harness.h"

namespace top { inline namespace top_arm_wait_race { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];
using namespace cbf::reg;

constexpr int kLength = 64;
constexpr int kPeriod = 96;
constexpr int kSlots = 64;

// Reset times around the end of the wait, in core cycles from the expected write
// response of the record that frees the older set, each moved by a few random cycles.
// The steps of one cycle cover the write response itself, where the reset meets the
// end of the wait.
constexpr int64_t kOffsets[] = {-2500, -400, -160, -96, -64, -48, -40, -32, -24, -16, -8, 0,
                                4,     8,    12,   16,  24,  32,  40,  48,  64,  96,  160, 400};
constexpr int64_t kFineFirst = -4;
constexpr int64_t kFineLast = 18;
constexpr int kShortLatency = 4;

// A reset released this long before the record that ends the wait leaves the core side
// ample time to take its last row, so that arming must be canceled
constexpr int64_t kSureCancel = 1000;

// Six reset frames of 7.68 core cycles
constexpr int kResetFrames = 6;
constexpr int64_t kResetCycles = 47;

// A frame reset may lose the ignored frames of this many frame cycles before the one
// that samples it
constexpr int kLossFrames = 7;
constexpr size_t kCountsKept = 16;

enum class Outcome { kCanceled, kArmedAfter, kEnded, kOther };

const char* outcome_name(Outcome o) {
  switch (o) {
    case Outcome::kCanceled: return "canceled";
    case Outcome::kArmedAfter: return "armed after the reset";
    case Outcome::kEnded: return "started and ended by the reset";
    default: return "unexpected";
  }
}

// STATUS as the block showed it before the reset
enum class Seen { kWaiting, kSent, kArmed };

const char* seen_name(Seen s) {
  switch (s) {
    case Seen::kWaiting: return "waiting";
    case Seen::kSent: return "sent";
    default: return "armed";
  }
}

struct Trial {
  int64_t offset = 0;
  bool settle_first = false;  // reset only once STATUS shows the new epoch armed
  bool valid_fill = false;    // valid frames without a start through the race
};

struct Tally {
  int count[3][4]{};  // by what STATUS showed before the reset, then by outcome
  uint32_t ignored_lost = 0;  // valid frames the block has not counted so far
  uint32_t ignored_allowed = 0;  // of which frame resets since the last check may take
  uint32_t most_lost = 0;  // most valid frames lost at one frame reset
};

// Frame number and the model's ignored count before that frame
using CountLog = std::deque<std::pair<uint64_t, uint32_t>>;

// Race frames, one segment each, so that the model's ignored count is noted as every
// frame is made
void race_frames(top::Harness& h, int frames, bool valid, const std::shared_ptr<CountLog>& log) {
  for (int i = 0; i < frames; i++) {
    top::Segment s;
    s.kind = top::Segment::Kind::kIdle;
    s.frames = 1;
    s.fill_valid = valid;
    s.on_begin = [&h, log] {
      log->emplace_back(h.frames().frames(), h.model().apb_read(kCntIgnoredFrames).data);
      if (log->size() > kCountsKept) log->pop_front();
    };
    h.frames().append(s);
  }
}

// Ignored frames the model counted in the last kLossFrames frames made, up to and
// including the current one
uint32_t recent_ignored(top::Harness& h, const CountLog& log) {
  uint64_t first = h.frames().frames() - uint64_t(kLossFrames - 1);
  for (const auto& [frame, count] : log) {
    if (frame == first) return h.model().apb_read(kCntIgnoredFrames).data - count;
  }
  h.log().error("test: no ignored count noted for frame %llu before the frame reset",
                static_cast<unsigned long long>(first));
  return 0;
}

uint32_t status_epoch(uint32_t status) { return (status >> 8) & 0xFF; }

uint32_t read_status(top::Harness& h) {
  uint32_t status = h.read(kStatus, false);
  if ((status & (kStatusArmed | kStatusArming)) == (kStatusArmed | kStatusArming)) {
    h.log().error("STATUS 0x%08x: ARMED and ARMING both set", status);
  }
  return status;
}

// Block-only CTRL write, for bringing the block to the model's state after an outcome
// the model cannot predict
void block_write(top::Harness& h, uint32_t data) {
  bool done = false;
  top::ApbTransfer t;
  t.write = true;
  t.addr = kCtrl;
  t.data = data;
  t.done = [&done](uint32_t, bool, bool) { done = true; };
  h.apb().push(t);
  h.wait_until("block-only CTRL write", 20000, [&done] { return done; });
}

uint32_t wait_status(top::Harness& h, const char* what, std::function<bool(uint32_t)> condition) {
  for (int tries = 0;; tries++) {
    uint32_t status = read_status(h);
    if (condition(status)) return status;
    if (tries > 4000) throw top::TestAbort{what};
    h.wait_cycles(8);
  }
}

// Stops the port watch however the trial ends, because the watch holds the trial's own
// lists
struct WatchGuard {
  top::Harness& h;
  ~WatchGuard() { h.watch(nullptr); }
};

// CNT_IGNORED_FRAMES is checked here rather than by the harness, so that frames the
// block fails to count are reported once, in the trial that loses them. A frame reset
// may take the frames of its last kLossFrames frame cycles, and no more.
void check_ignored(top::Harness& h, Tally& tally, const char* when) {
  uint32_t got = h.read(kCntIgnoredFrames, false);
  uint32_t want = h.model().apb_read(kCntIgnoredFrames).data - tally.ignored_lost;
  int32_t lost = int32_t(want - got);
  if (lost < 0) {
    h.log().error("CNT_IGNORED_FRAMES %u %s, expected %u: %d valid frames counted twice", got, when, want, -lost);
  } else if (uint32_t(lost) > tally.ignored_allowed) {
    h.log().error("CNT_IGNORED_FRAMES %u %s, expected %u: %d valid frames not counted, more than the %u of the "
                  "last %d frame cycles before the frame reset",
                  got, when, want, lost, tally.ignored_allowed, kLossFrames);
  }
  if (tally.ignored_allowed > 0) tally.most_lost = std::max(tally.most_lost, uint32_t(std::max(lost, 0)));
  tally.ignored_lost += want - got;
  tally.ignored_allowed = 0;
}

// One race: epochs A and B hold both sets, the third ARM waits for A's set, the engine
// is enabled, and the frame reset lands near the record that frees the set. Returns the
// cycles from ENABLE to that record's write response.
int64_t run_trial(top::Harness& h, const top::Setup& s, const Trial& trial, int64_t expected, Tally& tally) {
  Table table;
  size_t first_record = h.records().size();

  // Epochs A and B with the engine off
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  const uint32_t epoch_a = h.model().epoch();
  h.queue(top::fan_params(h.next_image(), 2, 64, -9.0, 9.0, 3), false, 0xA000u + uint32_t(first_record));
  h.acquire(2, kLength, kPeriod);
  h.wait_frames();
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  const uint32_t epoch_b = epoch_a + 1;
  h.queue(top::fan_params(h.next_image(), 1, 64, 6.0, 9.0, 3), false, 0xB000u + uint32_t(first_record));
  h.acquire(1, kLength, kPeriod);
  h.wait_frames();
  h.quiesce(1000);

  // The third ARM waits for A's set with the engine still off
  top::perturbed_coefficients(s, h.rng(), 500, table);
  h.write_coefficients(table);
  h.arm_begin(false);
  if (!h.model().arming_waits()) h.log().error("test: the model does not expect the arming to wait");
  // Counts are noted from here, so that a reset right after ENABLE finds its window
  auto counts = std::make_shared<CountLog>();
  race_frames(h, 100, false, counts);
  h.wait_cycles(600);
  top::expect_arming_status(h, kStatusArming, epoch_b, "while the arming waits with the engine off");

  // Completion-ring writes from here on
  std::vector<uint64_t> record_w, record_b;
  WatchGuard guard{h};
  h.watch([&h, &record_w, &record_b](const top::PortEvent& e) {
    if (e.rf || !h.in_completion_ring(e.addr)) return;
    if (std::strcmp(e.kind, "w") == 0) record_w.push_back(e.cycle);
    if (std::strcmp(e.kind, "b") == 0) record_b.push_back(e.cycle);
  });

  // Valid frames without a start belong to no acquisition whatever the arming does, so
  // they are ignored and counted all through the race
  h.frames().clear();
  race_frames(h, 1000, trial.valid_fill, counts);
  h.set_enable(true);
  const uint64_t enabled = h.cycle();

  // STATUS polled up to the reset, which starts on the frame edge after the call
  uint32_t before = 0;
  if (trial.settle_first) {
    before = wait_status(h, "STATUS.ARMED in the new epoch", [epoch_b](uint32_t st) {
      return (st & kStatusArmed) && status_epoch(st) == ((epoch_b + 1) & 0xFF);
    });
    h.wait_until("record that frees a coefficient set", 100000, [&h] { return !h.model().arming_waits(); });
    h.model().arm_done();
  } else {
    const uint64_t target = enabled + uint64_t(std::max<int64_t>(0, expected + trial.offset - 20));
    do {
      before = read_status(h);
    } while (h.cycle() + 6 < target);
  }
  const uint64_t edge_count = h.frames().frames();
  h.wait_until("frame edge", 100, [&h, edge_count] { return h.frames().frames() != edge_count; });
  // The frame edge after the next one is the first to sample the reset, and the frame
  // domain takes it one frame edge later, between 22.1 and 23.1 core cycles from here
  const uint64_t reset_at = h.cycle() + 23;
  tally.ignored_allowed += recent_ignored(h, *counts);
  h.frame_reset(kResetFrames);
  h.wait_frames();

  // What the block made of it
  uint32_t after = wait_status(h, "STATUS.ARMING to clear after the frame reset",
                               [](uint32_t st) { return (st & kStatusArming) == 0; });
  h.wait_records(first_record + 2);
  h.quiesce(1000);
  h.watch(nullptr);
  uint32_t settled = read_status(h);
  if ((settled & (kStatusArmed | kStatusArming)) != (after & (kStatusArmed | kStatusArming)) ||
      status_epoch(settled) != status_epoch(after)) {
    h.log().error("STATUS 0x%08x once ARMING cleared, 0x%08x after the records", after, settled);
  }
  top::expect_record(h, first_record, epoch_a, 0);
  top::expect_record(h, first_record + 1, epoch_b, 0);

  Outcome outcome = Outcome::kOther;
  if ((after & kStatusArmed) == 0 && status_epoch(after) == (epoch_b & 0xFF)) outcome = Outcome::kCanceled;
  if ((after & kStatusArmed) && status_epoch(after) == ((epoch_b + 1) & 0xFF)) outcome = Outcome::kArmedAfter;
  if ((after & kStatusArmed) == 0 && status_epoch(after) == ((epoch_b + 1) & 0xFF)) outcome = Outcome::kEnded;

  Seen seen = Seen::kWaiting;
  if (status_epoch(before) == ((epoch_b + 1) & 0xFF)) seen = (before & kStatusArmed) ? Seen::kArmed : Seen::kSent;
  if (trial.settle_first) seen = Seen::kArmed;
  if (!trial.settle_first && status_epoch(before) != (epoch_b & 0xFF) && seen == Seen::kWaiting) {
    h.log().error("STATUS 0x%08x before the reset: epoch neither %u nor %u", before, epoch_b, epoch_b + 1);
  }

  // The older set cannot be free before its last record is written, so a reset that
  // the frame domain took before that record's data beat came while the arming waited
  int64_t measured = record_b.empty() ? -1 : int64_t(record_b.front() - enabled);
  int64_t from_b = record_b.empty() ? 0 : int64_t(reset_at) - int64_t(record_b.front());
  bool in_wait = !record_w.empty() && reset_at + 1 < record_w.front();
  bool released_early = !record_w.empty() && reset_at + kResetCycles + kSureCancel < record_w.front();
  h.notef("top_arm_wait_race: reset %+" PRId64 " cycles from the record's write response%s, STATUS %s before, %s",
          from_b, in_wait ? " (before its data)" : "", seen_name(seen), outcome_name(outcome));
  tally.count[int(seen)][int(outcome)]++;

  // What the specification allows
  if (outcome == Outcome::kOther) {
    h.log().error("STATUS 0x%08x after the frame reset: expected epoch %u disarmed, or epoch %u", after, epoch_b,
                  epoch_b + 1);
  }
  if (released_early && outcome != Outcome::kCanceled) {
    h.log().error("reset released %" PRId64 " cycles before the record that ends the wait: arming %s, expected "
                  "canceled", int64_t(record_w.front() - reset_at) - kResetCycles, outcome_name(outcome));
  }
  if (in_wait && outcome == Outcome::kEnded) {
    h.log().error("reset %" PRId64 " cycles before the data of the record that ends the wait: the new epoch "
                  "started and ended, expected the arming canceled or armed after the reset",
                  int64_t(record_w.front() - reset_at));
  }
  if (seen != Seen::kWaiting && outcome == Outcome::kCanceled) {
    h.log().error("STATUS showed epoch %u before the reset and epoch %u after it", epoch_b + 1, epoch_b);
  }
  if (seen == Seen::kArmed && outcome != Outcome::kEnded) {
    h.log().error("reset while armed in epoch %u: arming %s, expected the epoch ended", epoch_b + 1,
                  outcome_name(outcome));
  }

  // Bring the model to the block's outcome. The model takes any reset before the record
  // as a cancel, and any later one as the end of the new epoch.
  const bool model_canceled = h.model().epoch() == epoch_b;
  bool armed = false;
  if (outcome == Outcome::kArmedAfter && model_canceled) {
    h.model().apb_write(kCtrl, kCtrlEnable | kCtrlArm);
    if (h.model().arming_waits()) h.log().error("test: the model still waits for a set after both records");
    h.model().arm_done();
    armed = true;
  } else if (outcome == Outcome::kArmedAfter) {
    block_write(h, kCtrlEnable | kCtrlDisarm);
  } else if (outcome == Outcome::kEnded && model_canceled) {
    h.model().apb_write(kCtrl, kCtrlEnable | kCtrlArm);
    h.model().arm_done();
    h.model().apb_write(kCtrl, kCtrlEnable | kCtrlDisarm);
  } else if (outcome == Outcome::kCanceled && !model_canceled) {
    block_write(h, kCtrlEnable | kCtrlArm);
    wait_status(h, "STATUS.ARMED after a block-only ARM", [epoch_b](uint32_t st) {
      return (st & kStatusArmed) && status_epoch(st) == ((epoch_b + 1) & 0xFF);
    });
    block_write(h, kCtrlEnable | kCtrlDisarm);
  }
  if (outcome == Outcome::kOther) throw top::TestAbort{"a state the model can follow"};
  const uint32_t current = h.model().epoch();
  const uint32_t epoch_c = armed ? current : current + 1;
  uint32_t now = wait_status(h, "STATUS to settle", [](uint32_t st) { return (st & kStatusArming) == 0; });
  if (status_epoch(now) != (current & 0xFF) || bool(now & kStatusArmed) != armed) {
    h.log().error("STATUS 0x%08x after the model was brought along: expected epoch %u %s", now, current,
                  armed ? "armed" : "disarmed");
  }
  h.check_registers();
  check_ignored(h, tally, "after the frame reset");

  // The block takes acquisitions and an ensemble afterwards; a new epoch takes the
  // registers as they are
  if (!armed) {
    top::perturbed_coefficients(s, h.rng(), 400, table);
    h.write_coefficients(table);
    h.arm(true);
  }
  h.queue(top::fan_params(h.next_image(), 2, 64, -4.0, 9.0, 3), false, 0xC000u + uint32_t(first_record));
  h.acquire(2, kLength, kPeriod);
  h.wait_records(first_record + 3);
  top::expect_record(h, first_record + 2, epoch_c, 0);

  // Close the epoch so the next trial starts with both sets free
  h.write(kCtrl, kCtrlEnable | kCtrlDisarm);
  h.quiesce(1000);
  h.set_enable(false);
  h.check_registers();
  check_ignored(h, tally, "at the end of the trial");
  return measured;
}

}  // namespace

void top::test_main(Harness& h) {
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);
  h.backpressure(0);
  h.configure(s);

  // STATUS is timed by the race and checked here, against the outcome
  h.uncheck_register(kStatus);
  h.uncheck_register(kCntIgnoredFrames);

  // Two passes: the memory's usual write latency, then a short one on the image port, which
  // brings the record's data beat close to its write response. In each pass the first
  // trial measures when the record that frees the set is written.
  Tally tally;
  for (int latency : {h.img().knobs().latency, kShortLatency}) {
    h.img().knobs().latency = latency;
    Trial first;
    first.settle_first = true;
    int64_t expected = run_trial(h, s, first, 0, tally);
    if (expected <= 0) throw TestAbort{"the record that ends the wait"};
    h.notef("top_arm_wait_race: image port latency %d, the record that ends the wait is written %" PRId64
            " cycles after ENABLE", latency, expected);

    std::vector<int64_t> offsets(std::begin(kOffsets), std::end(kOffsets));
    for (int64_t offset = kFineFirst; offset <= kFineLast; offset++) offsets.push_back(offset);
    for (size_t i = 0; i < offsets.size(); i++) {
      Trial t;
      t.offset = offsets[i] + h.rng().range(-3, 3);
      t.valid_fill = i % 2 == 1;
      run_trial(h, s, t, expected, tally);
    }
  }

  std::string line = "top_arm_wait_race: outcomes by STATUS before the reset:";
  for (int seen = 0; seen < 3; seen++) {
    line += std::string(" ") + seen_name(Seen(seen)) + " [";
    for (int o = 0; o < 3; o++) line += (o ? " " : "") + std::to_string(tally.count[seen][o]);
    line += "]";
  }
  h.note(line + " (canceled, armed after, ended)");
  h.notef("top_arm_wait_race: at most %u valid frames lost at one frame reset", tally.most_lost);
  if (tally.count[int(Seen::kWaiting)][int(Outcome::kCanceled)] == 0) {
    h.log().error("test: no reset canceled the arming, the sweep missed the wait");
  }
  if (tally.count[int(Seen::kArmed)][int(Outcome::kEnded)] + tally.count[int(Seen::kSent)][int(Outcome::kEnded)] +
          tally.count[int(Seen::kSent)][int(Outcome::kArmedAfter)] + tally.count[int(Seen::kWaiting)][int(Outcome::kArmedAfter)] ==
      0) {
    h.log().error("test: no reset came after the end of the wait");
  }

  // No slot leaked: the drained ring takes exactly 64 acquisitions with the engine off
  h.arm(false);
  const uint32_t epoch = h.model().epoch();
  const uint32_t drop_ring = h.read(kCntDropRing);
  size_t records = h.records().size();
  for (int e = 0; e < kSlots / 8; e++) {
    cbf::EnsembleParams p = eight_angle_params(h.next_image(), 16);
    h.queue(p, false, 0xD000u + uint32_t(e));
  }
  cbf::EnsembleParams last = eight_angle_params(h.next_image(), 16);
  last.num_angles = 1;
  h.queue(last, false, 0xD0FF);
  h.acquire(kSlots + 1, 8, 8, Waveform{}, true);
  h.wait_frames();
  h.quiesce(2000);
  uint32_t ring_drops = h.read(kCntDropRing) - drop_ring;
  if (ring_drops != 1) {
    h.log().error("%u of %d acquisitions into the drained ring dropped, expected 1", ring_drops, kSlots + 1);
  }
  for (uint32_t seq = 0; seq <= kSlots; seq++) {
    char want = seq < kSlots ? 'C' : 'R';
    if (h.model().fate(epoch, seq) != want) {
      h.log().error("test: model fate of acquisition %u is %c, expected %c", seq, h.model().fate(epoch, seq), want);
    }
  }
  h.set_enable(true);
  h.wait_records(records + kSlots / 8 + 1);
  std::vector<int> statuses(kSlots / 8, cbf::kStatusOk);
  statuses.push_back(cbf::kStatusAllDropped);
  h.expect_statuses(records, statuses);
  h.quiesce(2000);
  check_ignored(h, tally, "at the end");
}

static const top::TestRegistration registration("top_arm_wait_race", top::test_main);
