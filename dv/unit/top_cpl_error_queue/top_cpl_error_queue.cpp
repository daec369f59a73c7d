// A record write error with ensembles running and queued behind the failed record


#include <cstring>
#include <map>

#include "../../top/harness.h"

namespace top { inline namespace top_cpl_error_queue { void test_main(Harness& h); } }

namespace {

constexpr int kEnsembles = 6;
constexpr int kAngles = 2;
constexpr uint32_t kFailed = 1;

// Descriptor read, first RF read and image writes of each ensemble, by cycle
struct Activity {
  std::map<int, uint64_t> descriptor;
  std::map<int, uint64_t> first_read;
  std::map<int, uint64_t> first_image;
  std::map<int, uint64_t> last_image;
};

std::string cycles_of(const std::map<int, uint64_t>& m, int ensemble) {
  auto it = m.find(ensemble);
  return it == m.end() ? "none" : std::to_string(it->second);
}

}  // namespace

void top::test_main(Harness& h) {
  using namespace cbf::reg;
  const int length = 300;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  // Four entries: with the failed record's entry taken, at most two ensembles can have
  // started behind it, so ensembles 4 and 5 cannot have started before the error
  s.cpl_size = 4;
  h.backpressure(1);
  h.configure(s);
  h.arm(false);
  Waveform wave;

  for (int i = 0; i < kEnsembles; i++) {
    h.queue(angle_params(h.image_address(i), {-12.0 + 5.0 * i, 10.0 - 3.0 * i}, 256, 3), false, 0x700 + uint32_t(i));
  }
  h.acquire(kEnsembles * kAngles, length, 400, wave);
  h.wait_frames();
  h.quiesce(2000);

  std::map<int, int> slot_owner;
  for (int i = 0; i < kEnsembles; i++) {
    for (int a = 0; a < kAngles; a++) slot_owner[h.model().slot_of(1, uint32_t(i * kAngles + a))] = i;
  }
  Activity seen;
  uint64_t failed_data = 0;
  uint64_t failed_response = 0;
  h.watch([&h, &seen, &slot_owner, &failed_data, &failed_response](const PortEvent& e) {
    if (e.rf && std::strcmp(e.kind, "ar") == 0) {
      int slot = int((e.addr - h.setup().acq_base) >> 20);
      auto owner = slot_owner.find(slot);
      if (owner != slot_owner.end() && !seen.first_read.count(owner->second)) seen.first_read[owner->second] = e.cycle;
    }
    if (!e.rf && std::strcmp(e.kind, "ar") == 0) {
      int desc = int((e.addr - h.setup().desc_base) / 512);
      if (!seen.descriptor.count(desc)) seen.descriptor[desc] = e.cycle;
    }
    if (!e.rf && std::strcmp(e.kind, "aw") == 0) {
      int desc = h.image_owner(e.addr);
      if (desc >= 0 && !seen.first_image.count(desc)) seen.first_image[desc] = e.cycle;
      if (desc >= 0) seen.last_image[desc] = e.cycle;
    }
    if (!e.rf && std::strcmp(e.kind, "w") == 0 && e.burst->error && h.in_completion_ring(e.addr)) failed_data = e.cycle;
    if (!e.rf && std::strcmp(e.kind, "b") == 0 && e.burst->error && h.in_completion_ring(e.addr)) {
      failed_response = e.cycle;
    }
  });

  // Ensemble 1's record, the second, goes to entry 1
  ErrorRule rule;
  rule.write = true;
  rule.low = s.cpl_base + 64 * kFailed;
  rule.high = rule.low + 64;
  h.img().add_error(rule);
  h.model().inject_record_write_error(kFailed);
  h.set_enable(true);
  h.wait_records(kFailed + 1);
  for (int tries = 0; (h.read(kStatus, false) & kStatusHalted) == 0; tries++) {
    if (tries > 5000) throw TestAbort{"STATUS.HALTED after the record write error"};
    h.wait_cycles(16);
  }
  h.quiesce(6000);

  // What the block did while halted
  size_t halted_records = h.records().size() - (kFailed + 1);
  uint32_t status = h.read(kStatus, false);
  uint32_t head = h.read(kCplHead, false);
  uint32_t counted = h.read(kCntEnsembles, false);
  uint32_t desc_head = h.read(kDescHead, false);
  h.note("top_cpl_error_queue: failed record's data at cycle " + std::to_string(failed_data) +
         ", its write response at " + std::to_string(failed_response) +
         ", " + std::to_string(halted_records) + " records written while halted, STATUS.BUSY " +
         std::to_string((status & kStatusBusy) ? 1 : 0) + ", CPL_HEAD " + std::to_string(head) +
         ", DESC_HEAD " + std::to_string(desc_head));
  for (int i = int(kFailed) + 1; i < kEnsembles; i++) {
    h.note("top_cpl_error_queue: ensemble " + std::to_string(i) + " before RESUME: descriptor read " +
           cycles_of(seen.descriptor, i) + ", first RF read " +
           cycles_of(seen.first_read, i) + ", image writes " + cycles_of(seen.first_image, i) + " to " +
           cycles_of(seen.last_image, i));
  }

  // Checked as specified: HALT_CAUSE 2, the failed record does not move CPL_HEAD or count
  if ((status & kStatusHalted) == 0 || ((status >> 3) & 7) != cbf::kHaltReadError) {
    h.log().error("STATUS 0x%08x: expected halted with HALT_CAUSE 2", status);
  }
  if (head != (kFailed + uint32_t(halted_records)) % s.cpl_size) {
    h.log().error("CPL_HEAD %u with %zu records written after the failed one at entry %u", head, halted_records,
                  kFailed);
  }
  if (counted != 1 + halted_records) h.log().error("CNT_ENSEMBLES %u counts the failed record", counted);
  if ((h.read(kIrqStatus, false) & kIrqHalt) == 0) h.log().error("IRQ_STATUS.HALT clear after the record write error");
  for (int i = 4; i < kEnsembles; i++) {
    if (seen.first_read.count(i) || seen.first_image.count(i)) {
      h.log().error("ensemble %d, with no completion entry before the error response, started while halted "
                    "(first RF read at %s)", i, cycles_of(seen.first_read, i).c_str());
    }
  }
  h.check_registers();
  h.check_irq();

  // RESUME: every ensemble behind completes, the first record at the failed entry
  h.write(kIrqStatus, kIrqHalt);
  h.write(kCtrl, kCtrlEnable | kCtrlResume);
  h.wait_records(kEnsembles);
  h.quiesce(2000);
  h.watch(nullptr);
  for (size_t i = 0; i < h.records().size(); i++) {
    const RecordSeen& r = h.records()[i];
    bool failed = i == kFailed;
    if (r.record.ensemble != i || r.record.status != cbf::kStatusOk || r.write_failed != failed || !r.image_checked) {
      h.log().error("record %zu: ensemble %u, status %u%s%s; expected ensemble %zu, OK, image compared%s", i,
                    r.record.ensemble, r.record.status, r.write_failed ? ", write failed" : "",
                    r.image_checked ? "" : ", image not compared", i, failed ? ", write failed" : "");
    }
  }
  if (h.read(kCntEnsembles) != kEnsembles - 1) h.log().error("CNT_ENSEMBLES does not equal the records written");
  if (h.img().error_hits() != 1) h.log().error("test: %d error responses given, expected 1", h.img().error_hits());
}

static const top::TestRegistration registration("top_cpl_error_queue", top::test_main);
