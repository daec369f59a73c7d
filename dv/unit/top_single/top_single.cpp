// Single-angle ensembles back to back, each with its own descriptor

#include "../../top/harness.h"

namespace top { inline namespace top_single { void test_main(Harness& h); } }

void top::test_main(Harness& h) {
  Setup s = h.standard_setup();
  const int nc = h.num_channels();
  s.acq_length = 1200;
  s.offset.resize(size_t(nc));
  for (int c = 0; c < nc; c++) s.offset[size_t(c)] = int16_t(h.rng().range(-60, 60));
  h.backpressure(1);
  h.configure(s);
  h.arm();

  // Each descriptor changes angle, sound-speed scale, F-number, time zero, grid, shift and window
  struct Shape {
    double degrees;
    uint32_t k, fnum;
    double t0;
    int first_row, row_count, out_shift;
    bool flat_window;
  };
  const Shape shapes[] = {
      {0.0, 6144, 24, 0.0, 0, 64, 2, false},      {12.0, 8192, 16, 3.5, 100, 128, 3, false},
      {-18.0, 4915, 32, -2.25, 0, 520, 1, true},  {20.0, 4096, 28, 0.0, 600, 8, 2, false},
      {-5.0, 12288, 20, 1.0, 300, 256, 4, false}, {0.0, 6144, 24, 0.0, 1000, 64, 0, true},
  };
  const int count = int(sizeof(shapes) / sizeof(shapes[0]));
  for (int i = 0; i < count; i++) {
    const Shape& e = shapes[i];
    cbf::EnsembleParams p = default_params(1, h.image_address(i));
    set_angle(p, 0, e.degrees);
    p.k = e.k;
    p.fnum = e.fnum;
    p.t0 = int32_t(std::lround(e.t0 * 256));
    p.first_row = e.first_row;
    p.row_count = e.row_count;
    p.out_shift = e.out_shift;
    if (e.flat_window) {
      for (auto& w : p.window) w = 1023;
    }
    h.queue(p, i % 2 == 0, 0xA0000000u + uint32_t(i));
  }

  // 20 kHz PRF is 3,125 frames; the full build uses a shorter period to stay quick
  int period = h.small() ? 3125 : 1250;
  Waveform wave;
  wave.amplitude = 3000;
  wave.noise = 800;
  wave.spikes = 2;
  h.acquire(count, int(s.acq_length), period, wave);
  h.wait_records(size_t(count));

  // Interrupt: RECORD was asked for by every second descriptor
  h.quiesce();
  h.check_irq();
  h.read(cbf::reg::kIrqStatus);
  h.write(cbf::reg::kIrqStatus, cbf::reg::kIrqRecord);
  h.wait_cycles(4);
  h.check_irq();
  h.read(cbf::reg::kIrqStatus);
}

static const top::TestRegistration registration("top_single", top::test_main);
