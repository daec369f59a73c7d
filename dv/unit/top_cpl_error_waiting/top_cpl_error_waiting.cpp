// A record write error while the next descriptor's ticket waits for an acquisition
// still arriving: that descriptor has not started, so it must wait for RESUME

#include <cstring>

#include "../../top/harness.h"

namespace top { inline namespace top_cpl_error_waiting { void test_main(Harness& h); } }

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  // Long acquisitions, so ensemble 0's record is written while ensemble 1's
  // acquisition is still being captured
  const int length = 2000;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.configure(s);
  h.arm();
  Waveform wave;

  h.queue(fan_params(h.next_image(), 1, 256, 6.0, 0.0), false, 0x800);
  h.queue(fan_params(h.next_image(), 1, 256, -6.0, 0.0), false, 0x801);

  // Ensemble 0's record goes to entry 0 and is answered with SLVERR
  ErrorRule rule;
  rule.write = true;
  rule.low = s.cpl_base;
  rule.high = rule.low + 64;
  h.img().add_error(rule);
  h.model().inject_record_write_error(0);

  uint64_t failed_response = 0;
  uint64_t last_capture = 0;
  uint64_t first_read = 0;
  h.watch([&h, &failed_response, &last_capture, &first_read](const PortEvent& e) {
    if (!e.rf && std::strcmp(e.kind, "b") == 0 && e.burst->error && h.in_completion_ring(e.addr)) {
      failed_response = e.cycle;
    }
    int owner = h.model().slot_of(1, 1);
    if (!e.rf || owner < 0) return;
    uint64_t slot = h.slot_address(owner);
    if (e.addr < slot || e.addr >= slot + (1u << 20)) return;
    if (std::strcmp(e.kind, "b") == 0) last_capture = e.cycle;
    if (std::strcmp(e.kind, "ar") == 0 && first_read == 0) first_read = e.cycle;
  });

  h.acquire(2, length, length, wave);
  h.wait_records(1);
  if (!h.records()[0].write_failed) h.log().error("test: the record of ensemble 0 was not answered with an error");
  uint64_t deadline = h.cycle() + 100000;
  while ((h.read(kStatus, false) & kStatusHalted) == 0) {
    if (h.cycle() > deadline) throw TestAbort{"STATUS.HALTED after the record write error"};
    h.wait_cycles(16);
  }
  h.wait_frames();
  h.quiesce(4000);

  // The case only holds when ensemble 1's acquisition was still arriving at the halt
  h.notef("top_cpl_error_waiting: failed record response at cycle %llu, ensemble 1's last capture response at "
          "%llu, its first RF read at %llu",
          (unsigned long long)failed_response, (unsigned long long)last_capture, (unsigned long long)first_read);
  if (failed_response == 0 || last_capture <= failed_response) {
    h.log().error("test: ensemble 1's acquisition was complete before the record write error (cycle %llu, %llu)",
                  (unsigned long long)last_capture, (unsigned long long)failed_response);
  }
  if (first_read != 0) {
    h.log().error("ensemble 1 started while halted: first RF read at cycle %llu, after the failed record's "
                  "response at %llu and before RESUME",
                  (unsigned long long)first_read, (unsigned long long)failed_response);
  }
  if (h.records().size() != 1) h.log().error("%zu records written while halted, expected none", h.records().size() - 1);
  uint32_t status = h.read(kStatus, false);
  if ((status & kStatusHalted) == 0 || ((status >> 3) & 7) != cbf::kHaltReadError) {
    h.log().error("STATUS 0x%08x: expected halted with HALT_CAUSE 2", status);
  }

  // RESUME: ensemble 1 runs and its record goes into the failed entry
  h.write(kIrqStatus, kIrqHalt);
  h.write(kCtrl, kCtrlEnable | kCtrlResume);
  h.wait_records(2);
  h.quiesce(2000);
  h.watch(nullptr);
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusOk});
  if (h.records()[1].record.ensemble != 1 || h.records()[1].write_failed) {
    h.log().error("record after RESUME: ensemble %u%s, expected ensemble 1 written", h.records()[1].record.ensemble,
                  h.records()[1].write_failed ? ", write failed" : "");
  }
  if (h.read(kCplHead) != 1) h.log().error("CPL_HEAD is not 1 after the record written behind the failed one");
  h.check_registers();
}

static const top::TestRegistration registration("top_cpl_error_waiting", top::test_main);
