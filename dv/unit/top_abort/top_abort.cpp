// Abort bound at the ports: after an RF read error or an image write error, the aborted
// ensemble's record and the next ensemble's first band within 4,096 core cycles of the
// later of the error response and the end of the ensemble ahead

#include "../../top/harness.h"

namespace top { inline namespace top_abort { void test_main(Harness& h); } }

namespace {

constexpr uint64_t kBound = 4096;

// K = 4 and F-number 1, unlike the harness default
cbf::EnsembleParams params(top::Harness& h, int angles, int rows) {
  const double degrees[4] = {-4.0, 9.0, -14.0, 19.0};
  cbf::EnsembleParams p = top::angle_params(h.next_image(), std::vector<double>(degrees, degrees + angles), rows);
  p.k = 4 << 12;
  p.fnum = 16;
  return p;
}

// Port times of one abort case
struct Times {
  uint64_t error = 0;          // first response beat carrying the error
  std::vector<uint64_t> records;  // record data beats, in order
  std::map<int, uint64_t> first_image;  // descriptor index -> first image AW
};

}  // namespace

void top::test_main(Harness& h) {
  const int length = 640;
  const int rows = 512;
  const uint64_t slot_bytes = 1ull << 20;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;

  Times t;
  h.watch([&h, &t](const PortEvent& e) {
    bool error_beat = (std::strcmp(e.kind, "r") == 0 || std::strcmp(e.kind, "b") == 0) && e.burst->error;
    if (error_beat && t.error == 0) t.error = e.cycle;
    if (e.rf) return;
    if (std::strcmp(e.kind, "w") == 0 && h.in_completion_ring(e.addr)) t.records.push_back(e.cycle);
    if (std::strcmp(e.kind, "aw") == 0) {
      int owner = h.image_owner(e.addr);
      if (owner >= 0 && !t.first_image.count(owner)) t.first_image[owner] = e.cycle;
    }
  });

  // Each case: the ensembles are captured with the engine off, then it is enabled, so
  // the next ensemble's acquisitions are ready when the abort ends. The next ensemble
  // has one angle, so its first band goes straight to the output and its first image
  // write follows that band closely.
  auto measure = [&](const char* name, size_t record_ahead, size_t record_aborted, int next_index) {
    uint64_t ahead = record_ahead < t.records.size() ? t.records[record_ahead] : 0;
    uint64_t from = std::max(t.error, ahead);
    if (t.error == 0 || record_aborted >= t.records.size() || !t.first_image.count(next_index)) {
      h.log().error("%s: error response, record or next image write not seen", name);
      return;
    }
    int64_t record = int64_t(t.records[record_aborted]) - int64_t(from);
    int64_t next = int64_t(t.first_image[next_index]) - int64_t(from);
    h.note(std::string("top_abort: ") + name + ": record " + std::to_string(record) +
           " and next ensemble's first image write " + std::to_string(next) + " cycles after " +
           (ahead > t.error ? "the end of the ensemble ahead" : "the error response") + " (bound 4096)");
    if (record < 0) h.log().error("%s: aborted record before the ensemble ahead ended", name);
    if (record > int64_t(kBound)) h.log().error("%s: aborted record %lld cycles after the reference", name, (long long)record);
    // The first image write follows the first band, so it bounds the band from above
    if (next > int64_t(kBound)) {
      h.log().error("%s: next ensemble's first image write %lld cycles after the reference", name, (long long)next);
    }
  };

  // Case 1: RF read error on the first read of ensemble 1, which is prefetched while
  // ensemble 0 runs; ensemble 2 is ready behind it
  h.set_enable(false);
  h.queue(params(h, 4, rows), false, 0);
  {
    uint64_t slot = h.slot_address(4);
    ErrorRule r;
    r.write = false;
    r.low = slot;
    r.high = slot + slot_bytes;
    h.rf().add_error(r);
    h.model().inject_rf_read_error(1);
  }
  h.queue(params(h, 4, rows), false, 1);
  int next = h.queue(params(h, 1, rows), false, 2);
  h.acquire(9, length, length + 60, wave);
  h.wait_frames();
  h.quiesce(2000);
  h.set_enable(true);
  h.wait_records(3);
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusRfReadErr, cbf::kStatusOk});
  measure("RF read error", 0, 1, next);
  h.quiesce(2000);
  h.check_registers();

  // Case 2: image write error on the first image burst of ensemble 3, nothing ahead of it
  t = Times{};
  h.set_enable(false);
  {
    cbf::EnsembleParams p = params(h, 4, rows);
    ErrorRule r;
    r.write = true;
    r.low = p.image_base;
    r.high = p.image_base + 64;
    h.img().add_error(r);
    h.model().inject_image_write_error(3);
    h.queue(p, false, 3);
  }
  next = h.queue(params(h, 1, rows), false, 4);
  h.acquire(5, length, length + 60, wave);
  h.wait_frames();
  h.quiesce(2000);
  h.set_enable(true);
  h.wait_records(5);
  h.expect_statuses(3, {cbf::kStatusImgWriteErr, cbf::kStatusOk});
  measure("image write error", SIZE_MAX, 0, next);
  h.quiesce(2000);
  h.check_registers();

  // Case 3: image write error on the last image burst of ensemble 6, behind ensemble 5;
  // ensemble 7 is ready behind it and may have started before the error
  t = Times{};
  h.set_enable(false);
  h.queue(params(h, 4, rows), false, 5);
  {
    cbf::EnsembleParams p = params(h, 4, rows);
    uint64_t end = p.image_base + uint64_t(p.row_count) * uint64_t(h.num_channels()) * 2;
    ErrorRule r;
    r.write = true;
    r.low = end - 64;
    r.high = end;
    h.img().add_error(r);
    h.model().inject_image_write_error(6);
    h.queue(p, false, 6);
  }
  next = h.queue(params(h, 1, rows), false, 7);
  h.acquire(9, length, length + 60, wave);
  h.wait_frames();
  h.quiesce(2000);
  h.set_enable(true);
  h.wait_records(8);
  h.expect_statuses(5, {cbf::kStatusOk, cbf::kStatusImgWriteErr, cbf::kStatusOk});
  measure("image write error on the last burst", 0, 1, next);
  if (h.rf().error_hits() != 1 || h.img().error_hits() != 2) {
    h.log().error("errors injected: rf %d, img %d, expected 1 and 2", h.rf().error_hits(), h.img().error_hits());
  }
  h.watch(nullptr);
}

static const top::TestRegistration registration("top_abort", top::test_main);
