// A failed record write of the older epoch's last ensemble while an arming waits for a set


#include <cstring>

#include "../../top/harness.h"

namespace top { inline namespace top_arm_cpl_error { void test_main(Harness& h); } }

namespace {

using Table = int16_t[cbf::kCoefSets][cbf::kNumTaps];

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 256;
  const int period = 360;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  // Two entries hold one record, so B cannot start before the record of A2 has ended
  // and nothing runs behind the failed record
  s.cpl_size = 2;
  h.backpressure(1);
  h.configure(s);
  Waveform wave;
  Table table;

  // Epoch 1: A and A2, captured with the engine off
  h.arm(false);
  h.queue(angle_params(h.image_address(0), {-9.0, 4.5}, 192, 3), false, 0xA0);
  h.queue(angle_params(h.image_address(1), {12.0, -6.0}, 192, 3), false, 0xA2);
  h.acquire(4, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // Epoch 2: B
  top::perturbed_coefficients(s, h.rng(), 300, table);
  h.write_coefficients(table);
  h.arm(false);
  h.queue(angle_params(h.image_address(2), {7.0, -3.5}, 192, 3), false, 0xB0);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(2000);

  // Epoch 3 waits for epoch 1's set
  top::perturbed_coefficients(s, h.rng(), 500, table);
  h.write_coefficients(table);
  h.arm_begin(false);
  if (!h.model().arming_waits()) h.log().error("test: the model does not expect the third arming to wait");
  h.wait_cycles(1000);
  expect_arming_status(h, kStatusArming, 2, "while the third arming waits", true);

  // A2's record is the second, at entry 1
  const uint32_t failed_entry = 1;
  ErrorRule rule;
  rule.write = true;
  rule.low = s.cpl_base + failed_entry * 64;
  rule.high = rule.low + 64;
  h.img().add_error(rule);
  h.model().inject_record_write_error(1);

  // A2's record answers late, so a start of B before the error response would show.
  // Port traffic from the error response on is counted until RESUME.
  uint64_t record_data = 0;
  uint64_t record_error = 0;
  uint64_t first_read = 0;
  uint64_t halted_reads = 0;
  uint64_t halted_writes = 0;
  bool halted = false;
  const int latency = h.img().knobs().latency;
  h.watch([&](const PortEvent& e) {
    bool record = !e.rf && e.addr >= rule.low && e.addr < rule.high;
    if (record && std::strcmp(e.kind, "aw") == 0) h.img().knobs().latency = 3000;
    if (record && std::strcmp(e.kind, "w") == 0 && record_data == 0) record_data = e.cycle;
    if (record && std::strcmp(e.kind, "b") == 0 && e.burst->error) {
      record_error = e.cycle;
      halted = true;
      h.img().knobs().latency = latency;
    }
    if (e.rf && std::strcmp(e.kind, "ar") == 0 && record_data && first_read == 0) first_read = e.cycle;
    if (halted && e.rf && std::strcmp(e.kind, "ar") == 0) halted_reads++;
    if (halted && !e.rf && std::strcmp(e.kind, "aw") == 0) halted_writes++;
  });
  h.set_enable(true);
  h.wait_records(2);
  uint64_t failed_at = h.records()[1].cycle;

  // The set frees with the failed write, so the arming completes on the halted engine
  h.arm_finish();
  h.note("top_arm_cpl_error: the third arming completed " + std::to_string(h.cycle() - failed_at) +
         " cycles after the failed record's write response");
  uint32_t status = h.read(kStatus);
  if ((status & kStatusHalted) == 0 || ((status >> 3) & 7) != cbf::kHaltReadError ||
      ((status >> 8) & 0xFF) != 3) {
    h.log().error("STATUS 0x%08x after the arming: expected halted with HALT_CAUSE 2 in epoch 3", status);
  }
  if (h.read(kCplHead) != failed_entry) h.log().error("CPL_HEAD moved past the failed record");
  if (h.read(kCntEnsembles) != 1) h.log().error("CNT_ENSEMBLES counted the failed record");
  if ((h.read(kIrqStatus) & kIrqHalt) == 0) h.log().error("IRQ_STATUS.HALT clear after the record write error");

  // Capture runs on while halted; C's angles land in epoch 3 and nothing starts
  h.queue(angle_params(h.image_address(3), {-14.0, 7.0}, 192, 3), false, 0xC0);
  h.acquire(2, length, period, wave);
  h.wait_frames();
  h.quiesce(4000);
  h.check_registers();
  h.check_irq();
  halted = false;
  h.note("top_arm_cpl_error: A2's record data at cycle " + std::to_string(record_data) + ", its error response at " +
         std::to_string(record_error) + ", the next RF read at " + std::to_string(first_read));
  if (first_read != 0 && first_read < record_error) {
    h.log().error("B read RF at %llu, before A2's record write ended at %llu, with no completion entry free",
                  (unsigned long long)first_read, (unsigned long long)record_error);
  }
  if (h.records().size() != 2 || halted_reads || halted_writes) {
    h.log().error("the halted engine started B: %zu records, %llu RF reads and %llu image port writes before RESUME",
                  h.records().size() - 2, (unsigned long long)halted_reads, (unsigned long long)halted_writes);
  }

  // After RESUME, B goes to the failed entry with epoch 2's table and C follows with epoch 3's
  h.write(kIrqStatus, kIrqHalt);
  h.write(kCtrl, kCtrlEnable | kCtrlResume);
  h.wait_records(4);
  h.quiesce(2000);
  expect_record(h, 0, 1, 0);
  expect_record(h, 1, 1, 2, cbf::kStatusOk, true);
  expect_record(h, 2, 2, 0);
  expect_record(h, 3, 3, 0);
  if (h.img().error_hits() != 1) h.log().error("test: %d error responses given, expected 1", h.img().error_hits());
  h.watch(nullptr);
}

static const top::TestRegistration registration("top_arm_cpl_error", top::test_main);
