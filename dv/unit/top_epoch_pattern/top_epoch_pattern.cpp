// Four 8-angle descriptors across three armings, re-armed after 12 and then 8 starts

#include "../../top/harness.h"

namespace top { inline namespace top_epoch_pattern { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];

// Eight angles about first_degrees, alternating sides and spreading out
std::vector<double> alternating(double first_degrees) {
  std::vector<double> degrees;
  for (int a = 0; a < 8; a++) degrees.push_back(first_degrees + (a % 2 ? 1.0 : -1.0) * 2.0 * a);
  return degrees;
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
  h.queue(angle_params(h.image_address(0), alternating(-8.0), 128, 4), false, 0xA);
  h.queue(angle_params(h.image_address(1), alternating(6.0), 128, 4), false, 0xB);
  h.queue(angle_params(h.image_address(2), alternating(-3.0), 128, 4), false, 0xC);
  h.queue(angle_params(h.image_address(3), alternating(9.0), 128, 4), false, 0xD);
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
  h.queue(angle_params(h.image_address(4), alternating(7.0), 1024, 4), false, 0xE);
  h.queue(angle_params(h.image_address(5), alternating(-5.0), 128, 4), false, 0xF);
  h.queue(angle_params(h.image_address(6), alternating(4.0), 512, 4), false, 0x10);
  h.queue(angle_params(h.image_address(7), alternating(-9.0), 512, 4), false, 0x11);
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
