// Every ensemble of a streamed run with its own angles, F-number, K, grid and output
// shift, while capture runs on

#include "../../top/harness.h"

namespace top { inline namespace top_reconfig { void test_main(Harness& h); } }

namespace {

// Acquisitions back to back, so that ensembles queue up and the array takes one
// ensemble's bands right after the last of the one before
constexpr int kLength = 1024;

// A draw that differs from `before` in every field the test changes
cbf::EnsembleParams draw(top::Harness& h, const cbf::EnsembleParams& before, int image) {
  top::Rng& rng = h.rng();
  cbf::EnsembleParams p = top::default_params(1, h.image_address(image));
  do {
    p.num_angles = int(rng.range(1, 6));
    for (int a = 0; a < p.num_angles; a++) top::set_angle(p, a, double(rng.range(-200, 200)) / 10.0);
  } while (p.num_angles == before.num_angles && p.sin_code[0] == before.sin_code[0]);
  do p.k = uint32_t(rng.range(4096, 16384)); while (p.k == before.k);
  do p.fnum = uint32_t(rng.range(12, 40)); while (p.fnum == before.fnum);
  do p.out_shift = int(rng.range(0, 8)); while (p.out_shift == before.out_shift);
  do {
    p.first_row = int(rng.range(0, 511));
    p.row_count = int(8 * rng.range(8, 64));
  } while (p.first_row == before.first_row || p.row_count == before.row_count);
  return p;
}

}  // namespace

void top::test_main(Harness& h) {
  const int ensembles = h.small() ? 8 : 6;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);
  h.stream_backpressure();
  h.configure(s);
  h.arm();

  cbf::EnsembleParams p = default_params(1, h.image_address(0));
  int acquisitions = 0;
  for (int e = 0; e < ensembles; e++) {
    p = draw(h, p, e);
    h.log().info("ensemble %d: %d angles, K %u, F %u, rows %d from %d, shift %d", e, p.num_angles, p.k, p.fnum,
                 p.row_count, p.first_row, p.out_shift);
    h.queue(p, e % 2 == 1, 0x9000u + uint32_t(e));
    acquisitions += p.num_angles;
  }
  Waveform wave;
  wave.amplitude = 3000;
  wave.noise = 800;
  wave.spikes = 2;
  h.acquire(acquisitions, kLength, kLength, wave, true);
  h.wait_records(size_t(ensembles));
  h.quiesce();

  h.expect_statuses(0, std::vector<int>(size_t(ensembles), cbf::kStatusOk));
  for (const RecordSeen& r : h.records()) {
    if (!r.image_checked) h.log().error("ensemble %u: image not checked", r.record.ensemble);
  }
  h.read(cbf::reg::kCntOutSat);
  h.read(cbf::reg::kCntCaptured);
}

static const top::TestRegistration registration("top_reconfig", top::test_main);
