// Error responses, invalid descriptors and dropped acquisitions

#include "../../top/harness.h"

namespace top { inline namespace top_errors { void test_main(Harness& h); } }

namespace {

cbf::EnsembleParams params(top::Harness& h, int angles, int rows = 64) {
  return top::fan_params(h.next_image(), angles, rows, -10.0, 20.0 / std::max(1, angles - 1));
}

}  // namespace

void top::test_main(Harness& h) {
  const uint64_t slot_bytes = 1ull << 20;
  const int length = 200;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(length);
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;
  uint32_t ensemble = 0;  // record word 0 of the next descriptor
  uint32_t seq = 0;       // next sequence number of the epoch
  uint32_t epoch = 1;
  size_t records = 0;

  // Epoch 1, streamed; every neighbour of a failed ensemble is bit-exact
  // Ensemble 0: good, 4 angles
  h.queue(params(h, 4, 256), false, 100);
  ensemble++;
  seq += 4;

  // Ensemble 1: RF read error on the first read of its angle 0 slot
  {
    cbf::EnsembleParams p = params(h, 4, 256);
    uint64_t slot = h.slot_address(int(seq % 64));  // epoch 1 starts at slot 0 after reset
    ErrorRule r;
    r.write = false;
    r.low = slot;
    r.high = slot + slot_bytes;
    h.rf().add_error(r);
    h.model().inject_rf_read_error(ensemble);
    h.queue(p, false, 101);
    ensemble++;
    seq += 4;
  }

  // Ensemble 2: image write error on its last image burst; ensemble 3 follows it
  {
    cbf::EnsembleParams p = params(h, 4, 256);
    uint64_t end = p.image_base + uint64_t(p.row_count) * uint64_t(h.num_channels()) * 2;
    ErrorRule r;
    r.write = true;
    r.low = end - 64;
    r.high = end;
    h.img().add_error(r);
    h.model().inject_image_write_error(ensemble);
    h.queue(p, false, 102);
    ensemble++;
    seq += 4;
  }
  h.queue(params(h, 4, 256), false, 103);
  ensemble++;
  seq += 4;

  // Ensembles 4 to 6: good, invalid (ROW_COUNT not a multiple of 8), good
  h.queue(params(h, 2), false, 104);
  {
    cbf::EnsembleParams p = params(h, 2);
    p.row_count = 12;
    h.queue(p, false, 105);
  }
  h.queue(params(h, 2), false, 106);
  ensemble += 3;
  seq += 6;

  // Ensemble 7: a write error response on the capture of its angle 1
  {
    uint64_t slot = h.slot_address(int(seq + 1) % 64);
    ErrorRule r;
    r.write = true;
    r.low = slot;
    r.high = slot + slot_bytes;
    r.skip = 3;
    h.rf().add_error(r);
    h.model().inject_capture_write_error(epoch, seq + 1);
    h.queue(params(h, 2), false, 107);
    ensemble++;
    seq += 2;
  }

  // Ensemble 8: its angle 0 overflows the capture FIFO under a write stall
  const uint32_t fifo_seq = seq;
  h.model().inject_fifo_drop(epoch, fifo_seq);
  h.queue(params(h, 2), false, 108);
  ensemble++;
  seq += 2;

  // Ensemble 9: good, after the overload
  h.queue(params(h, 2), false, 109);
  ensemble++;
  seq += 2;

  h.acquire(int(seq), length, 300, wave, false, [&h, fifo_seq](int index) {
    // No write for the 200 rows of this acquisition (1,540 cycles), far more than the
    // FIFO's 32 rows, and room to drain before the next start 2,300 cycles later
    if (uint32_t(index) == fifo_seq) h.rf().stall_writes(h.cycle() + 1800);
  });
  records += 10;
  h.wait_records(records);
  h.expect_statuses(0, {cbf::kStatusOk, cbf::kStatusRfReadErr, cbf::kStatusImgWriteErr, cbf::kStatusOk,
                        cbf::kStatusOk, cbf::kStatusInvalid, cbf::kStatusOk, cbf::kStatusCapWriteErr,
                        cbf::kStatusDropped, cbf::kStatusOk});
  h.quiesce();
  h.check_registers();
  if (h.rf().error_hits() != 2 || h.img().error_hits() != 1) {
    h.log().error("errors injected: rf %d, img %d, expected 2 and 1", h.rf().error_hits(), h.img().error_hits());
  }

  // Epoch 2: the engine is off while 67 acquisitions arrive
  h.set_enable(false);
  h.write(cbf::reg::kAcqLength, 40);
  h.arm(false);
  epoch++;
  h.acquire(67, 40, 60, wave);
  h.wait_frames();
  h.quiesce(2000);
  h.check_registers();
  for (uint32_t q : {63u, 64u, 65u, 66u}) {
    char want = q < 64 ? 'C' : 'R';
    if (h.model().fate(epoch, q) != want) {
      h.log().error("test: model fate of %u/%u is %c, expected %c", epoch, q, h.model().fate(epoch, q), want);
    }
  }
  for (int e = 0; e < 7; e++) h.queue(params(h, 8, 16), false, 200 + uint32_t(e));
  h.queue(params(h, 6, 16), false, 207);
  h.queue(params(h, 4, 16), false, 208);  // angles 2 and 3 dropped
  h.queue(params(h, 1, 16), false, 209);  // every angle dropped
  h.set_enable(true);
  records += 10;
  h.wait_records(records);
  h.expect_statuses(records - 10, {0, 0, 0, 0, 0, 0, 0, 0, cbf::kStatusDropped, cbf::kStatusAllDropped});
  h.quiesce();
  h.check_registers();

  // Epoch 3: the second descriptor read fails
  h.write(cbf::reg::kAcqLength, uint32_t(length));
  h.arm();
  {
    uint64_t ordinal = 20;  // descriptors read since reset before this one
    cbf::EnsembleParams bad = params(h, 2);
    uint16_t index = h.queue(params(h, 2), false, 300);
    (void)index;
    uint64_t entry = s.desc_base + uint64_t((index + 1) % s.desc_size) * 512;
    ErrorRule r;
    r.write = false;
    r.low = entry;
    r.high = entry + 512;
    h.img().add_error(r);
    h.model().inject_descriptor_read_error(ordinal + 1);
    h.queue(bad, false, 301);
    h.queue(params(h, 2), false, 302);
    h.acquire(4, length, 300, wave);
    h.wait_records(records + 1);
    uint64_t deadline = h.cycle() + 200000;
    while ((h.read(cbf::reg::kStatus, false) & cbf::reg::kStatusHalted) == 0) {
      if (h.cycle() > deadline) throw TestAbort{"STATUS.HALTED after a descriptor read error"};
      h.wait_cycles(64);
    }
    h.read(cbf::reg::kStatus);
    h.read(cbf::reg::kIrqStatus);
    h.read(cbf::reg::kDescHead, false);
    h.write(cbf::reg::kCtrl, cbf::reg::kCtrlEnable | cbf::reg::kCtrlResume);
    records += 2;
    h.wait_records(records);
    h.expect_statuses(records - 2, {cbf::kStatusOk, cbf::kStatusOk});
  }
}

static const top::TestRegistration registration("top_errors", top::test_main);
