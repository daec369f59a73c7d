// Four 8-angle descriptors across three armings, re-armed after 12 and then 8 starts


#include <cstring>

#include "../../top/harness.h"

namespace top { inline namespace top_epoch_pattern { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];

cbf::EnsembleParams pattern_params(const top::Harness& h, int image, double first_degrees, int rows = 128) {
  cbf::EnsembleParams p = top::default_params(8, h.image_address(image));
  for (int a = 0; a < 8; a++) top::set_angle(p, a, first_degrees + (a % 2 ? 1.0 : -1.0) * 2.0 * a);
  p.row_count = rows;
  p.out_shift = 4;
  return p;
}

// Every tap of the file's table moved by up to spread codes, so each epoch's pixels
// show which table beamformed them
void expect_record(top::Harness& h, size_t index, uint32_t epoch, uint32_t first_seq, int status) {
  if (index >= h.records().size()) {
    h.log().error("test: record %zu missing", index);
    return;
  }
  const top::RecordSeen& r = h.records()[index];
  bool image = status == cbf::kStatusOk;
  if (r.record.epoch != epoch || r.record.first_seq != first_seq || r.record.status != status ||
      r.image_checked != image || r.write_failed) {
    h.log().error("record %zu: epoch %u, first number %u, status %u%s; expected epoch %u, number %u, status %d%s",
                  index, r.record.epoch, r.record.first_seq, r.record.status,
                  r.image_checked ? ", image compared" : "", epoch, first_seq, status,
                  image ? ", image compared" : "");
  }
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 200;
  const int period = 300;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 400;
  Table table;

  // Engine held off: A and B wait in epoch 1 and C in epoch 2 when the third ARM comes,
  // so that arming waits. B is cut at T = 12 and D starts epoch 3.
  h.arm(false);
  h.queue(pattern_params(h, 0, -8.0), false, 0xA);
  h.queue(pattern_params(h, 1, 6.0), false, 0xB);
  h.queue(pattern_params(h, 2, -3.0), false, 0xC);
  h.queue(pattern_params(h, 3, 9.0), false, 0xD);
  h.acquire(12, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // Epoch 2 takes the second set at once
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  top::expect_arming_status(h, kStatusArmed, 2, "after the second ARM");
  h.acquire(8, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);
  if (!h.records().empty()) h.log().error("a record came out with the engine disabled");

  // Third arming waits for epoch 1's set
  top::perturbed_coefficients(s, h.rng(), 500, table);
  h.write_coefficients(table);
  h.arm_begin(false);
  if (!h.model().arming_waits()) h.log().error("test: the model does not expect the third arming to wait");
  h.wait_cycles(2000);
  top::expect_arming_status(h, kStatusArming, 2, "while the third arming waits");
  h.check_registers();

  // The set frees once A and B have ended, and D then starts epoch 3
  h.set_enable(true);
  h.wait_records(2);
  h.arm_finish();
  top::expect_arming_status(h, kStatusArmed, 3, "after the third arming");
  h.acquire(8, length, period, wave);
  h.wait_records(4);
  h.quiesce(2000);
  h.check_registers();
  expect_record(h, 0, 1, 0, cbf::kStatusOk);
  expect_record(h, 1, 1, 8, cbf::kStatusEpochEnd);
  expect_record(h, 2, 2, 0, cbf::kStatusOk);
  expect_record(h, 3, 3, 0, cbf::kStatusOk);

  // Same pattern with the engine running and longer acquisitions. E runs as its angles
  // land, and its image is long enough that it is still being beamformed at the third ARM.
  const int later_length = 600;
  const int later_period = 640;
  h.backpressure(2);
  top::perturbed_coefficients(s, h.rng(), 200, table);
  h.write_coefficients(table);
  h.write(kAcqLength, uint32_t(later_length));
  h.arm();
  h.queue(pattern_params(h, 4, 7.0, 1024), false, 0xE);
  h.queue(pattern_params(h, 5, -5.0), false, 0xF);
  h.queue(pattern_params(h, 6, 4.0, 512), false, 0x10);
  h.queue(pattern_params(h, 7, -9.0, 512), false, 0x11);
  h.acquire(12, later_length, later_period, wave);
  h.wait_frames();

  // Second and third armings
  top::perturbed_coefficients(s, h.rng(), 400, table);
  h.write_coefficients(table);
  h.arm_begin(true);
  bool waited_second = h.model().arming_waits();
  h.wait_until("second coefficient set free", 1'000'000, [&h] { return !h.model().arming_waits(); });
  h.arm_finish();
  h.acquire(8, later_length, later_period, wave);
  h.wait_frames();

  top::perturbed_coefficients(s, h.rng(), 600, table);
  h.write_coefficients(table);
  h.arm_begin(true);
  bool waited_third = h.model().arming_waits();
  h.wait_until("third coefficient set free", 1'000'000, [&h] { return !h.model().arming_waits(); });
  h.arm_finish();
  h.note(std::string("top_epoch_pattern: with the engine running, the second arming ") +
         (waited_second ? "waited" : "did not wait") + " and the third " + (waited_third ? "waited" : "did not wait"));
  h.acquire(8, later_length, later_period, wave);
  h.wait_records(8);
  h.quiesce(2000);
  expect_record(h, 4, 4, 0, cbf::kStatusOk);
  expect_record(h, 5, 4, 8, cbf::kStatusEpochEnd);
  expect_record(h, 6, 5, 0, cbf::kStatusOk);
  expect_record(h, 7, 6, 0, cbf::kStatusOk);
  if (h.read(kCntDiscarded) != 0) h.log().error("CNT_DISCARDED counted slots that every epoch's ensembles took");
}

static const top::TestRegistration registration("top_epoch_pattern", top::test_main);
