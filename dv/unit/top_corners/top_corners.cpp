// Corner cases of the numeric contract and of framing, over four epochs

#include "../../top/harness.h"

namespace top { inline namespace top_corners { void test_main(Harness& h); } }

void top::test_main(Harness& h) {
  const int nc = h.num_channels();
  Setup s = h.standard_setup();
  s.acq_length = 300;
  s.offset.resize(size_t(nc));
  for (int c = 0; c < nc; c++) s.offset[size_t(c)] = int16_t(h.rng().range(-2000, 2000));
  // Masked channels at both edges and one inside
  s.mask[0] = (1u << 0) | (1u << 5) | (1u << (nc - 1 < 31 ? nc - 1 : 31));
  h.backpressure(1);
  h.configure(s);
  h.arm();
  Waveform wave;
  wave.amplitude = 4000;
  wave.noise = 1500;
  wave.spikes = 5;
  int queued = 0;
  int acquisitions = 0;
  auto add = [&](const cbf::EnsembleParams& p, uint32_t user) {
    h.queue(p, false, user);
    queued++;
    acquisitions += p.num_angles;
  };

  // Epoch A: delays before time zero and past the acquisition, masked elements with
  // offsets, a one-band tile, a first-row offset, a one-element aperture, a tile plus
  // one band, the largest accepted band span and one just over it, +-20 degrees
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.t0 = 250 << 8;  // rows below about 250 read before time zero
    p.row_count = 320;
    add(p, 1);
  }
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.t0 = -(200 << 8);  // rows above about 100 read past the 300-row acquisition
    p.row_count = 160;
    set_angle(p, 0, 7.0);
    add(p, 2);
  }
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.row_count = 8;  // one band at the full size, row 0 included
    add(p, 3);
  }
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.first_row = 37;
    p.row_count = 40;
    set_angle(p, 0, 10.0);
    add(p, 4);
  }
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.fnum = 128;  // F = 8: one element up to row 48
    p.row_count = 64;
    add(p, 5);
  }
  {
    cbf::EnsembleParams p = default_params(1, h.next_image());
    p.row_count = 520;  // a full tile and one band
    set_angle(p, 0, -3.0);
    add(p, 6);
  }
  {
    // Largest accepted band span: F = 1/16 and K at the bound, then one code over it
    cbf::EnsembleParams p = default_params(1, h.next_image());
    set_angle(p, 0, 20.0);
    p.fnum = 1;
    // TX_ROWS grows with K through S, so the bound is found by search
    p.k = 1;
    while (p.k < 0xFFFF) {
      p.k++;
      if (!cbf::band_span_ok(p, nc)) break;
    }
    p.k--;
    p.row_count = 64;
    p.first_row = 200;
    if (!cbf::band_span_ok(p, nc)) h.log().error("test: K %u should be accepted", p.k);
    add(p, 7);
    p.k++;
    p.image_base = h.next_image();
    if (cbf::band_span_ok(p, nc)) h.log().error("test: K %u should be rejected", p.k);
    add(p, 8);
  }
  {
    cbf::EnsembleParams p = default_params(2, h.next_image());
    set_angle(p, 0, 20.0);
    set_angle(p, 1, -20.0);
    p.row_count = 256;
    add(p, 9);
  }
  h.acquire(acquisitions, 300, 400, wave);
  h.wait_records(size_t(queued));
  h.expect_statuses(0, {0, 0, 0, 0, 0, 0, 0, cbf::kStatusInvalid, 0});
  h.quiesce();
  h.check_registers();

  // Epoch B: valid held high, 600-row acquisitions every 700 frames, new masks at the arming
  h.write(cbf::reg::kAcqLength, 600);
  h.write(cbf::reg::kMask, 1u << 2);
  h.arm();
  acquisitions = 0;
  {
    cbf::EnsembleParams p = default_params(3, h.next_image());
    set_angle(p, 0, -12.0);
    set_angle(p, 1, 0.0);
    set_angle(p, 2, 12.0);
    p.row_count = 512;
    add(p, 10);
  }
  h.acquire(acquisitions, 600, 700, wave, true);
  h.idle_frames(50, true);
  h.wait_records(size_t(queued));
  h.quiesce();
  h.check_registers();

  // Epoch C: each start closes the acquisition before its 2,000-row length. STATUS is
  // read back to back after the ARM write, and the first descriptor of the epoch goes
  // out before the arming completes: epoch B's sets are used up, so whichever epoch
  // the engine gives it, its first number is T and it starts epoch C at 0.
  h.write(cbf::reg::kAcqLength, 2000);
  h.write(cbf::reg::kMask, 0);
  h.apb().set_gap_max(0);
  h.arm_begin();
  h.read(cbf::reg::kStatus);
  h.apb().set_gap_max(3);
  acquisitions = 0;
  {
    cbf::EnsembleParams p = default_params(2, h.next_image());
    set_angle(p, 0, 4.0);
    set_angle(p, 1, -4.0);
    p.row_count = 600;
    add(p, 11);
  }
  h.arm_finish();
  h.acquire(acquisitions + 1, 650, 650, wave, true);
  h.wait_records(size_t(queued));
  h.quiesce();

  // Epoch D: 4,096-sample acquisitions at +-20 degrees; re-arming also ends epoch C with
  // its leftover acquisition, which is discarded
  h.write(cbf::reg::kAcqLength, 0);  // taken as 4,096
  h.arm();
  h.check_registers();
  acquisitions = 0;
  {
    cbf::EnsembleParams p = default_params(2, h.next_image());
    set_angle(p, 0, 20.0);
    set_angle(p, 1, -20.0);
    p.row_count = 4096;
    p.out_shift = 3;
    add(p, 12);
  }
  h.acquire(acquisitions, 4096, 4200, wave);
  h.wait_records(size_t(queued));
}

static const top::TestRegistration registration("top_corners", top::test_main);
