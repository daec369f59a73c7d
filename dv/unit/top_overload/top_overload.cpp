// Acquisitions back to back at 8 GSPS until the ring overflows, then a 20 kHz stream that
// recovers, with ACQ_FREE read throughout, and a check that the drained ring has every
// slot free

#include "../../top/harness.h"

namespace top { inline namespace top_overload { void test_main(Harness& h); } }

namespace {

// Short acquisitions against a deep grid keep the array about five times slower than
// capture, so the ring fills within a few hundred thousand cycles at either size.
constexpr int kRows = 64;
constexpr int kGridRows = 256;
constexpr int kBurstEnsembles = 20;

// Angle counts of the burst. Ensembles that do not line up with the slots they free
// leave some of their angles dropped and some captured.
constexpr int kBurstAngles[4] = {8, 6, 7, 5};

// The first ensemble at 20 kHz can still lose angles to slots that the backlog holds,
// because the burst leaves the ring full and the slot pointer meets the newest of them.
// The two after it must lose none. They have two angles each to shorten the full-size run.
constexpr int kSlowAngles[3] = {8, 2, 2};
constexpr int kSlowPeriod = 3125;  // frames, 20 kHz
constexpr int kSlots = 64;

// ACQ_FREE is read this often while the ring fills; an acquisition start is seen by the
// core well within it
constexpr uint64_t kPollCycles = 1500;

int bits(uint32_t mask) { return __builtin_popcount(mask); }

// One read of ACQ_FREE, then CNT_DROP_RING, and the acquisition starts driven before them
struct Poll {
  top::Harness::AcqFree value;
  uint32_t ring_drops;
  size_t starts;
};

// FREE and FREE_MIN of a read at a still ring, against the expected values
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
  s.acq_length = uint32_t(kRows);
  s.desc_size = 32;
  h.stream_backpressure();
  h.configure(s);
  h.arm();
  const uint32_t epoch = h.model().epoch();
  h.wait_ring_still();
  expect_free(h, h.read_acq_free(), kSlots, kSlots, "before the burst");
  const uint32_t drop_ring_before = h.read(kCntDropRing);

  // Capture bursts seen for each acquisition, from its start to the next start on its slot
  std::vector<int> bursts;
  auto on_start = [&bursts](int) { bursts.push_back(0); };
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

  // Every frame valid, each acquisition starting right after the one before
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 600;
  int ensembles = 0;
  int acquisitions = 0;
  for (int e = 0; e < kBurstEnsembles; e++) {
    cbf::EnsembleParams p = eight_angle_params(h.image_address(ensembles++ % 24), kGridRows);
    p.num_angles = kBurstAngles[e % 4];
    h.queue(p, false, 0x8000u + uint32_t(e));
    acquisitions += p.num_angles;
  }
  h.acquire(acquisitions, kRows, kRows, wave, true, on_start);

  // Then one acquisition per 20 kHz period, the first a period after the burst
  int slow = 0;
  for (int e = 0; e < 3; e++) {
    cbf::EnsembleParams p = eight_angle_params(h.image_address(ensembles++ % 24), kGridRows);
    p.num_angles = kSlowAngles[e];
    h.queue(p, false, 0x8100u + uint32_t(e));
    slow += p.num_angles;
  }
  h.idle_frames(kSlowPeriod - kRows);
  h.acquire(slow, kRows, kSlowPeriod, wave, false, on_start);
  acquisitions += slow;

  // ACQ_FREE read at intervals until the last record. Slots are freed ahead of the model,
  // which learns of them from the records, and taken after it, so FREE never reads below
  // the model's count.
  std::vector<Poll> polls;
  const uint64_t give_up = h.cycle() + 40'000'000;
  while (h.records().size() < size_t(ensembles)) {
    const uint64_t next = h.cycle() + kPollCycles;
    h.wait_until("records or the next ACQ_FREE read", give_up - std::min(give_up, h.cycle()) + 1,
                 [&h, next, ensembles] { return h.records().size() >= size_t(ensembles) || h.cycle() >= next; });
    Poll p{h.read_acq_free(), 0, bursts.size()};
    p.ring_drops = h.read(kCntDropRing, false);
    int counted = h.model().free_slots();
    if (int(p.value.free) < counted) {
      h.log().error("ACQ_FREE FREE %u after %zu starts, below the %d slots free by the model", p.value.free,
                    p.starts, counted);
    }
    polls.push_back(p);
  }
  h.quiesce();

  // Dropped angles in the masks, each one an acquisition with no capture write
  int masked = 0;
  int partial = 0;
  for (int e = 0; e < ensembles; e++) {
    const cbf::Record& r = h.records()[size_t(e)].record;
    masked += bits(r.dropped_mask);
    if (r.dropped_mask != 0 && bits(r.dropped_mask) < int(r.num_angles)) partial++;
    if (e > kBurstEnsembles && r.dropped_mask != 0) {
      h.log().error("ensemble %d at 20 kHz: dropped mask 0x%02x", e, r.dropped_mask);
    }
    for (uint32_t a = 0; a < r.num_angles; a++) {
      uint32_t seq = r.first_seq + a;
      bool dropped = (r.dropped_mask >> a) & 1;
      int written = seq < bursts.size() ? bursts[seq] : 0;
      if (dropped != (written == 0)) {
        h.log().error("ensemble %d angle %u (acquisition %u): %s, with %d capture bursts", e, a, seq,
                      dropped ? "marked dropped" : "not marked dropped", written);
      }
    }
    bool whole = r.status == cbf::kStatusOk || r.status == cbf::kStatusDropped;
    uint32_t every = (1u << r.num_angles) - 1;
    if (r.dropped_mask != every && (!whole || !h.records()[size_t(e)].image_checked)) {
      h.log().error("ensemble %d: status %u, image %s", e, r.status,
                    h.records()[size_t(e)].image_checked ? "checked" : "not checked");
    }
  }
  uint32_t drop_ring = h.read(kCntDropRing);
  uint32_t drop_fifo = h.read(kCntDropFifo);
  uint32_t captured = h.read(kCntCaptured);
  h.notef("top_overload: %d acquisitions, %u captured, %u dropped for want of a slot, %u in capture; "
          "%d angles masked, %d ensembles partly dropped",
          acquisitions, captured, drop_ring, drop_fifo, masked, partial);
  if (drop_ring + drop_fifo == 0) h.log().error("test: the burst dropped no acquisition");
  if (partial == 0) h.log().error("test: no ensemble with some angles dropped and some captured");
  if (uint32_t(masked) != drop_ring + drop_fifo) {
    h.log().error("%d angles masked in the records, %u counted as dropped", masked, drop_ring + drop_fifo);
  }
  if (captured + drop_ring + drop_fifo != uint32_t(acquisitions)) {
    h.log().error("%u captured and %u dropped of %d acquisitions", captured, drop_ring + drop_fifo, acquisitions);
  }
  if (h.read(kStatus) & kStatusBusy) h.log().error("STATUS.BUSY set with every record written");

  // The first ring drop found every slot in use, since slots are taken in ring order and
  // freed in the same order until a drop leaves one behind. It falls between the
  // CNT_DROP_RING reads of the last poll that saw no drop and the first that saw one,
  // so FREE_MIN is 0 in the reads around it. The poll before is included for the cycles
  // the drop may take to reach the counter.
  uint32_t first_drop = UINT32_MAX;
  for (uint32_t seq = 0; seq < uint32_t(acquisitions) && first_drop == UINT32_MAX; seq++) {
    if (h.model().fate(epoch, seq) == 'R') first_drop = seq;
  }
  size_t zero_reads = 0;
  size_t counted = polls.size();
  uint32_t lowest = kSlots;
  for (size_t i = 0; i < polls.size(); i++) {
    zero_reads += polls[i].value.free == 0 ? 1 : 0;
    lowest = std::min(lowest, polls[i].value.min);
    if (counted == polls.size() && polls[i].ring_drops > drop_ring_before) counted = i;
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
  h.notef("top_overload: %zu ACQ_FREE reads while the ring filled, %zu with FREE = 0, lowest FREE_MIN %u; "
          "first ring drop at acquisition %d, first counted by read %zu",
          polls.size(), zero_reads, lowest, first_drop == UINT32_MAX ? -1 : int(first_drop), counted);

  // Drained: every slot free, and FREE_MIN restarts from FREE at each read
  h.wait_ring_still();
  top::Harness::AcqFree drained = h.read_acq_free();
  if (drained.free != kSlots) h.log().error("ACQ_FREE: FREE %u once drained, expected %d", drained.free, kSlots);
  expect_free(h, h.read_acq_free(), kSlots, kSlots, "read twice once drained");

  // The drained ring takes exactly 64 acquisitions with the engine off, so no slot leaked
  h.set_enable(false);
  const uint32_t first = uint32_t(acquisitions);
  for (int e = 0; e < kSlots / 8; e++) {
    h.queue(eight_angle_params(h.image_address(ensembles++ % 24), 16), false, 0x8200u + uint32_t(e));
  }
  cbf::EnsembleParams last = eight_angle_params(h.image_address(ensembles++ % 24), 16);
  last.num_angles = 1;
  h.queue(last, false, 0x82FF);
  h.acquire(kSlots + 1, 8, 8, wave, true, on_start);

  // With the engine off nothing is freed, so FREE never rises while the ring fills, and
  // FREE_MIN, which covers the cycles since the read before, equals it at every read
  std::vector<uint32_t> falling;
  while (!h.frames().idle()) {
    top::Harness::AcqFree f = h.read_acq_free();
    if (f.min != f.free) {
      h.log().error("ACQ_FREE while the ring fills with the engine off: FREE %u, FREE_MIN %u, expected equal",
                    f.free, f.min);
    }
    if (!falling.empty() && f.free > falling.back()) {
      h.log().error("ACQ_FREE: FREE rose from %u to %u with the engine off", falling.back(), f.free);
    }
    if (falling.empty() || f.free != falling.back()) falling.push_back(f.free);
  }
  h.wait_frames();
  h.quiesce(2000);
  h.wait_ring_still();
  expect_free(h, h.read_acq_free(), 0, 0, "with the ring full");
  expect_free(h, h.read_acq_free(), 0, 0, "read twice with the ring full");
  h.notef("top_overload: FREE took %zu values while 65 acquisitions filled the drained ring", falling.size());
  if (falling.size() < size_t(kSlots / 2)) {
    h.log().error("ACQ_FREE: FREE took only %zu values while the ring filled, expected at least %d", falling.size(),
                  kSlots / 2);
  }
  uint32_t ring_drops = h.read(kCntDropRing) - drop_ring;
  if (ring_drops != 1) {
    h.log().error("%u of %d acquisitions into the drained ring dropped, expected 1", ring_drops, kSlots + 1);
  }
  for (uint32_t seq = first; seq <= first + kSlots; seq++) {
    char want = seq < first + kSlots ? 'C' : 'R';
    if (h.model().fate(epoch, seq) != want) {
      h.log().error("test: model fate of acquisition %u is %c, expected %c", seq, h.model().fate(epoch, seq),
                    want);
    }
  }
  h.set_enable(true);
  h.wait_records(size_t(ensembles));
  std::vector<int> statuses(kSlots / 8, cbf::kStatusOk);
  statuses.push_back(cbf::kStatusAllDropped);
  h.expect_statuses(size_t(ensembles) - statuses.size(), statuses);

  // FREE_MIN keeps the full ring's 0 from the restart until the next read
  h.quiesce();
  h.wait_ring_still();
  expect_free(h, h.read_acq_free(), kSlots, 0, "once the full ring drained");
  expect_free(h, h.read_acq_free(), kSlots, kSlots, "read twice once the full ring drained");
}

static const top::TestRegistration registration("top_overload", top::test_main);
