// Ensembles of 8 and 7 angles on 2,560-row half-pitch grids, with 2,560-sample
// acquisitions at 20 kHz PRF, which the block cannot keep up with: the ring fills, whole
// acquisitions are dropped and counted, the records flag them and every image written is
// bit-exact

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_half_overload { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 2560;
constexpr int kRows = 2560;
constexpr int kPeriod = 3125;  // frames, 20 kHz
constexpr int kSlots = 64;

// An angle takes at least 40,960 cycles against 24,000 between acquisitions, so the ring
// first drops within 17 ensembles. At the reduced size the array alone would keep pace
// (20,480 busy cycles per angle), but that build waits for its delay tables and needs
// about 48,700 cycles per angle, so it falls behind as well. Several ensembles then lose
// every angle, and the stream runs on until capture resumes into the slots freed
// meanwhile. Ensembles alternate 8 and 7 angles, so that they do not line up with the 64
// slots and some lose only part of their angles whatever the array's speed.
constexpr int kEnsembles = 28;
int angles_of(int ensemble) { return ensemble % 2 == 0 ? 8 : 7; }

// ACQ_FREE is read this often until the last record
constexpr uint64_t kPollCycles = 1500;

int bits(uint32_t mask) { return __builtin_popcount(mask); }

cbf::EnsembleParams half_pitch_params(uint64_t image_base, int rows) {
  cbf::EnsembleParams p = top::eight_angle_params(image_base, rows);
  p.pitch = 1;
  return p;
}

// One read of ACQ_FREE, then CNT_DROP_RING, and the acquisition starts driven before them
struct Poll {
  top::Harness::AcqFree value;
  uint32_t ring_drops;
  size_t starts;
};

void expect_free(top::Harness& h, const top::Harness::AcqFree& f, uint32_t free, uint32_t min, const char* when) {
  if (!f.still) h.log().error("test: ACQ_FREE %s read while the ring moved", when);
  if (f.free != free || f.min != min) {
    h.log().error("ACQ_FREE %s: FREE %u, FREE_MIN %u, expected %u and %u", when, f.free, f.min, free, min);
  }
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);
  s.desc_size = 32;
  h.stream_backpressure();
  h.configure(s);

  // The counters are read before CTRL.ENABLE is set, so that the busy and idle causes
  // split the cycles exactly
  h.arm(false);
  const top::Perf start = read_perf(h);
  h.set_enable(true);
  const uint32_t epoch = h.model().epoch();
  h.wait_ring_still();
  expect_free(h, h.read_acq_free(), kSlots, kSlots, "before the first start");

  // Capture bursts seen for each acquisition, from its start to the next start on its slot
  std::vector<int> bursts;
  std::vector<uint64_t> start_cycles;
  auto on_start = [&h, &bursts, &start_cycles](int) {
    bursts.push_back(0);
    start_cycles.push_back(h.cycle());
  };
  h.watch([&h, &bursts, epoch](const PortEvent& e) {
    if (!e.rf || std::strcmp(e.kind, "aw") != 0) return;
    int slot = int((e.addr - h.setup().acq_base) >> 20);
    for (size_t seq = bursts.size(); seq-- > 0;) {
      if (h.model().slot_of(epoch, uint32_t(seq)) == slot) {
        bursts[seq]++;
        return;
      }
    }
    h.log().error("test: capture write at 0x%llx before any acquisition on its slot",
                  static_cast<unsigned long long>(e.addr));
  });

  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  int acquisitions = 0;
  for (int e = 0; e < kEnsembles; e++) {
    cbf::EnsembleParams p = half_pitch_params(h.image_address(e), kRows);
    p.num_angles = angles_of(e);
    h.queue(p, false, 0x8400u + uint32_t(e));
    acquisitions += p.num_angles;
  }
  h.acquire(acquisitions, kLength, kPeriod, wave, false, on_start);

  // ACQ_FREE read at intervals until the last record. Slots are freed ahead of the model,
  // which learns of them from the records, and taken after it, so FREE never reads below
  // the model's count.
  std::vector<Poll> polls;
  uint32_t lowest_free = kSlots;
  const uint64_t give_up = h.cycle() + 40'000'000;
  while (h.records().size() < size_t(kEnsembles)) {
    const uint64_t next = h.cycle() + kPollCycles;
    h.wait_until("records or the next ACQ_FREE read", give_up - std::min(give_up, h.cycle()) + 1,
                 [&h, next] { return h.records().size() >= size_t(kEnsembles) || h.cycle() >= next; });
    Poll p{h.read_acq_free(), 0, bursts.size()};
    p.ring_drops = h.read(kCntDropRing, false);
    int counted = h.model().free_slots();
    if (int(p.value.free) < counted) {
      h.log().error("ACQ_FREE FREE %u after %zu starts, below the %d slots free by the model", p.value.free,
                    p.starts, counted);
    }
    lowest_free = std::min(lowest_free, p.value.free);
    polls.push_back(p);
  }
  h.quiesce();

  // Records: each dropped angle an acquisition with no capture write, the status and the
  // image following the mask
  int masked = 0;
  int partial = 0;
  int whole_dropped = 0;
  int beamformed = 0;
  int first_flagged = -1;
  int first_lost = -1;
  int resumed = 0;
  for (int e = 0; e < kEnsembles; e++) {
    const RecordSeen& seen = h.records()[size_t(e)];
    const cbf::Record& r = seen.record;
    const uint32_t every = (1u << r.num_angles) - 1;
    masked += bits(r.dropped_mask);
    beamformed += int(r.num_angles) - bits(r.dropped_mask);
    if (r.dropped_mask != 0 && first_flagged < 0) first_flagged = e;
    if (r.dropped_mask != 0 && r.dropped_mask != every) partial++;
    if (r.dropped_mask == every) whole_dropped++;
    if (r.dropped_mask == every && first_lost < 0) first_lost = e;
    if (first_lost >= 0 && r.dropped_mask != every) resumed += int(r.num_angles) - bits(r.dropped_mask);
    for (uint32_t a = 0; a < r.num_angles; a++) {
      uint32_t seq = r.first_seq + a;
      bool dropped = (r.dropped_mask >> a) & 1;
      int written = seq < bursts.size() ? bursts[seq] : 0;
      if (dropped != (written == 0)) {
        h.log().error("ensemble %d angle %u (acquisition %u): %s, with %d capture bursts", e, a, seq,
                      dropped ? "marked dropped" : "not marked dropped", written);
      }
    }
    int status = r.dropped_mask == 0 ? cbf::kStatusOk
                 : r.dropped_mask == every ? cbf::kStatusAllDropped
                                           : cbf::kStatusDropped;
    if (r.status != status) h.log().error("ensemble %d: status %u with dropped mask 0x%02x", e, r.status, r.dropped_mask);
    if (seen.image_checked != (status != cbf::kStatusAllDropped)) {
      h.log().error("ensemble %d: dropped mask 0x%02x, image %s", e, r.dropped_mask,
                    seen.image_checked ? "compared" : "not compared");
    }
  }

  // Counters against the masks: every drop a ring drop, since capture itself keeps up
  uint32_t drop_ring = h.read(kCntDropRing);
  uint32_t drop_fifo = h.read(kCntDropFifo);
  uint32_t write_errors = h.read(kCntWriteErr);
  uint32_t captured = h.read(kCntCaptured);
  if (drop_ring == 0) h.log().error("no acquisition dropped at 20 kHz onto 2,560-row half-pitch grids");
  if (drop_fifo != 0 || write_errors != 0) {
    h.log().error("%u acquisitions dropped in capture and %u with write errors, expected none", drop_fifo,
                  write_errors);
  }
  if (uint32_t(masked) != drop_ring + drop_fifo) {
    h.log().error("%d angles masked in the records, %u counted as dropped", masked, drop_ring + drop_fifo);
  }
  if (captured + drop_ring + drop_fifo != uint32_t(acquisitions)) {
    h.log().error("%u captured and %u dropped of %d acquisitions", captured, drop_ring + drop_fifo, acquisitions);
  }
  if (partial == 0) h.log().error("test: no ensemble with some angles dropped and some captured");
  if (first_lost < 0) h.log().error("test: no ensemble lost every angle");
  if (first_lost >= 0 && resumed == 0) {
    h.log().error("no acquisition captured after ensemble %d lost every angle", first_lost);
  }
  if (h.read(kStatus) & kStatusBusy) h.log().error("STATUS.BUSY set with every record written");

  // The first ring drop found every slot in use, since until then slots are taken and
  // freed in ring order. It falls between the CNT_DROP_RING reads of the last poll that saw
  // no drop and the first that saw one, so FREE_MIN is 0 in the reads around it.
  uint32_t first_drop = UINT32_MAX;
  for (uint32_t seq = 0; seq < uint32_t(acquisitions) && first_drop == UINT32_MAX; seq++) {
    if (h.model().fate(epoch, seq) == 'R') first_drop = seq;
  }
  size_t counted = polls.size();
  for (size_t i = 0; i < polls.size() && counted == polls.size(); i++) {
    if (polls[i].ring_drops > 0) counted = i;
  }
  if (counted == polls.size()) {
    h.log().error("test: no ring drop counted while ACQ_FREE was read");
  } else {
    uint32_t min = kSlots;
    for (size_t j = counted > 0 ? counted - 1 : 0; j < polls.size() && j <= counted + 1; j++) {
      min = std::min(min, polls[j].value.min);
    }
    if (min != 0) {
      h.log().error("ACQ_FREE: FREE_MIN %u in the reads around the first ring drop (first counted by read %zu of "
                    "%zu, after %zu starts), expected 0",
                    min, counted, polls.size(), polls[counted].starts);
    }
  }

  // Drained: every slot free, and FREE_MIN restarts from FREE at each read
  h.wait_ring_still();
  top::Harness::AcqFree drained = h.read_acq_free();
  if (drained.free != kSlots) h.log().error("ACQ_FREE: FREE %u once drained, expected %d", drained.free, kSlots);
  expect_free(h, h.read_acq_free(), kSlots, kSlots, "read twice once drained");

  // Busy cycles come from the angles beamformed only
  const uint32_t per_angle = busy_per_angle(h, kRows, 1);
  h.set_enable(false);
  h.wait_cycles(4);
  const top::Perf end = read_perf(h);
  const uint32_t busy = end.busy - start.busy;
  if (end.angles - start.angles != uint32_t(beamformed)) {
    h.log().error("PERF_ANGLES moved by %u, the records hold %d angles not dropped", end.angles - start.angles,
                  beamformed);
  }
  if (busy != uint32_t(beamformed) * per_angle) {
    h.log().error("PERF_BUSY moved by %u, expected %u for %d angles of %u cycles", busy,
                  uint32_t(beamformed) * per_angle, beamformed, per_angle);
  }
  uint32_t split = busy + (end.starved - start.starved) + (end.stall_rows - start.stall_rows) +
                   (end.stall_delay - start.stall_delay) + (end.stall_out - start.stall_out) + (end.idle - start.idle);
  if (split != end.cycles - start.cycles) {
    h.log().error("busy and idle causes moved by %u, PERF_CYCLES by %u", split, end.cycles - start.cycles);
  }

  // Figures: the drops, and the pace of the array against the acquisitions
  double period = start_cycles.size() > 1 ? double(start_cycles.back() - start_cycles.front()) /
                                                double(start_cycles.size() - 1)
                                          : 0.0;
  uint32_t working = (end.cycles - start.cycles) - (end.starved - start.starved) - (end.idle - start.idle);
  h.notef("top_half_overload: %d acquisitions one every %.0f cycles, %u captured, %u dropped for want of a slot "
          "(first at acquisition %d, flagged first in record %d); %d records with some angles dropped, %d with all "
          "(first %d), %d angles captured after it",
          acquisitions, period, captured, drop_ring, first_drop == UINT32_MAX ? -1 : int(first_drop), first_flagged,
          partial, whole_dropped, first_lost, resumed);
  h.notef("top_half_overload: %d angles beamformed, %.0f cycles per angle while not starved or idle, busy %.1f%% of "
          "them; %zu ACQ_FREE reads, lowest FREE %u",
          beamformed, double(working) / std::max(1, beamformed), 100.0 * busy / std::max(1u, working), polls.size(),
          lowest_free);
}

static const top::TestRegistration registration("top_half_overload", top::test_main);
