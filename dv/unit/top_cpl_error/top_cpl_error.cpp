// A completion-record write answered with an error response: the engine halts with
// HALT_CAUSE 2, CPL_HEAD stays and the record is not counted; after RESUME the next
// record goes to the same entry

#include "../../top/harness.h"

namespace top { inline namespace top_cpl_error { void test_main(Harness& h); } }

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 300;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;

  // Ensemble 0 is written normally
  h.queue(fan_params(h.next_image(), 2, 256, -6.0, 12.0), true, 10);
  h.acquire(2, length, 400, wave);
  h.wait_records(1);
  h.quiesce(2000);
  h.check_registers();
  h.write(kIrqStatus, kIrqRecord);

  // Ensemble 1: its image is written, then its record's write response is SLVERR
  uint32_t head = h.read(kCplHead);
  uint64_t entry = s.cpl_base + uint64_t(head) * 64;
  ErrorRule rule;
  rule.write = true;
  rule.low = entry;
  rule.high = entry + 64;
  h.img().add_error(rule);
  h.model().inject_record_write_error(1);
  h.queue(fan_params(h.next_image(), 2, 256, -6.0, 12.0), true, 11);
  h.acquire(2, length, 400, wave);
  h.wait_records(2);
  if (!h.records()[1].write_failed) h.log().error("test: the record of ensemble 1 was not answered with an error");
  uint64_t deadline = h.cycle() + 100000;
  while ((h.read(kStatus, false) & kStatusHalted) == 0) {
    if (h.cycle() > deadline) throw TestAbort{"STATUS.HALTED after a record write error"};
    h.wait_cycles(16);
  }
  h.quiesce(2000);
  h.check_registers();
  h.check_irq();

  // The outcome as the specification states it, independent of the model
  uint32_t status = h.read(kStatus);
  if (((status >> 3) & 7) != cbf::kHaltReadError) h.log().error("STATUS 0x%08x: HALT_CAUSE is not 2", status);
  if (h.read(kCplHead) != head) h.log().error("CPL_HEAD moved past the failed record");
  if (h.read(kCntEnsembles) != 1) h.log().error("CNT_ENSEMBLES counted the failed record");
  uint32_t irq = h.read(kIrqStatus);
  if ((irq & kIrqHalt) == 0 || (irq & kIrqRecord) != 0) {
    h.log().error("IRQ_STATUS 0x%02x: expected HALT set and RECORD clear", irq);
  }
  if (h.img().error_hits() != 1) h.log().error("test: %d error responses given, expected 1", h.img().error_hits());

  // Halted: a new descriptor and its acquisitions wait for RESUME
  h.queue(fan_params(h.next_image(), 2, 256, -6.0, 12.0), false, 12);
  h.acquire(2, length, 400, wave);
  h.wait_frames();
  h.quiesce(4000);
  h.check_registers();
  if (h.records().size() != 2) h.log().error("test: a record was written while halted");
  h.write(kIrqStatus, kIrqHalt);
  h.write(kCtrl, kCtrlEnable | kCtrlResume);
  h.wait_records(3);
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusOk, cbf::kStatusOk});
  if (h.records()[2].record.ensemble != 2) {
    h.log().error("record after RESUME carries ensemble %u, expected 2", h.records()[2].record.ensemble);
  }
  h.quiesce(2000);
  h.check_registers();
  if (h.read(kCplHead) != (head + 1) % s.cpl_size) h.log().error("CPL_HEAD did not advance after RESUME");
}

static const top::TestRegistration registration("top_cpl_error", top::test_main);
