// Acquisitions back to back at 8 GSPS until the ring overflows, then a 20 kHz stream that
// recovers, and a check that the drained ring has every slot free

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

int bits(uint32_t mask) { return __builtin_popcount(mask); }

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
  h.wait_records(size_t(ensembles), 40'000'000);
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
  h.wait_frames();
  h.quiesce(2000);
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
}

static const top::TestRegistration registration("top_overload", top::test_main);
