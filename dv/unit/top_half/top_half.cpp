// Half-pitch grids through the block: deep tiles, 4,096-row acquisitions and the corners

#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_half { void test_main(Harness& h); } }

namespace {

cbf::EnsembleParams half_params(uint64_t image_base, const std::vector<double>& degrees, int first_row, int rows,
                                uint32_t k, uint32_t fnum) {
  cbf::EnsembleParams p = top::angle_params(image_base, degrees, rows, 3);
  p.first_row = first_row;
  p.k = k;
  p.fnum = fnum;
  p.pitch = 1;
  return p;
}

// Busy cycles of the array so far, read with the engine idle
class BusyCheck {
 public:
  explicit BusyCheck(top::Harness& h) : h_(h) { last_ = h.read(cbf::reg::kPerfBusy, false); }

  void add(const cbf::EnsembleParams& p) {
    expected_ += uint64_t(p.num_angles) * top::busy_per_angle(h_, p.row_count, p.pitch);
  }

  void check(const char* label) {
    uint32_t now = h_.read(cbf::reg::kPerfBusy, false);
    uint64_t got = uint32_t(now - last_);
    h_.notef("top_half: %s: PERF_BUSY rose by %llu, expected %llu (busy %u R per half-pitch angle of R rows)", label,
             static_cast<unsigned long long>(got), static_cast<unsigned long long>(expected_),
             top::busy_per_angle(h_, 1, 1));
    if (got != expected_) {
      h_.log().error("%s: PERF_BUSY rose by %llu, expected %llu", label, static_cast<unsigned long long>(got),
                     static_cast<unsigned long long>(expected_));
    }
    last_ = now;
    expected_ = 0;
  }

 private:
  top::Harness& h_;
  uint32_t last_ = 0;
  uint64_t expected_ = 0;
};

}  // namespace

void top::test_main(Harness& h) {
  const int nc = h.num_channels();
  Setup s = h.standard_setup();
  s.acq_length = 2560;
  s.offset.resize(size_t(nc));
  for (int c = 0; c < nc; c++) s.offset[size_t(c)] = int16_t(h.rng().range(-300, 300));
  h.backpressure(1);
  h.configure(s);
  h.arm();
  BusyCheck busy(h);
  Waveform wave;
  wave.amplitude = 3000;
  wave.noise = 700;
  wave.spikes = 2;
  size_t queued = 0;
  int acquisitions = 0;
  std::vector<std::string> labels;
  auto add = [&](const cbf::EnsembleParams& p, const std::string& label) {
    if (!cbf::band_span_ok(p, nc)) h.log().error("test: %s would be rejected by the band span check", label.c_str());
    h.queue(p, false, 0x4A000000u + uint32_t(queued));
    busy.add(p);
    labels.push_back(label);
    queued++;
    acquisitions += p.num_angles;
  };
  auto records_note = [&](size_t first) {
    for (size_t i = first; i < h.records().size() && i < labels.size(); i++) {
      const cbf::Record& r = h.records()[i].record;
      h.notef("top_half: %s: status %u, %u cycles in the record, %u pixels saturated", labels[i].c_str(), r.status,
              r.cycles, r.saturated);
    }
  };

  // Epoch 1: tiles 8 and 9 of a 2,560-row grid, one angle per ensemble, k = 4 and 8
  for (uint32_t k : {4u, 8u}) {
    for (double degrees : {0.0, 20.0, -20.0}) {
      cbf::EnsembleParams p = half_params(h.next_image(), {degrees}, 2048, 512, k << 12, 16);
      char label[64];
      std::snprintf(label, sizeof label, "rows 2048-2559 at %+.0f degrees, k = %u", degrees, k);
      add(p, label);
    }
  }
  h.acquire(acquisitions, 2560, 2600, wave);
  h.wait_records(queued);
  h.expect_statuses(0, std::vector<int>(queued, cbf::kStatusOk));
  h.quiesce();
  h.check_registers();
  busy.check("tiles 8 and 9");
  records_note(0);

  // Epoch 2: 4,096-row acquisitions, the whole grid at +-20 degrees
  size_t first = queued;
  h.write(cbf::reg::kAcqLength, 0);
  h.arm();
  acquisitions = 0;
  add(half_params(h.next_image(), {20.0, -20.0}, 0, 4096, 4 << 12, 16), "rows 0-4095 at +-20 degrees, k = 4");
  h.acquire(acquisitions, 4096, 4150, wave);
  h.wait_records(queued);
  h.expect_statuses(first, {cbf::kStatusOk});
  h.quiesce();
  h.check_registers();
  busy.check("4,096 rows");
  records_note(first);

  // Epoch 3: masked elements at both edges and a neighbouring pair inside, so that the
  // half-pitch column between 5 and 6 loses both of its row-0 elements
  first = queued;
  h.write(cbf::reg::kAcqLength, 300);
  h.write(cbf::reg::kMask, (1u << 0) | (1u << 5) | (1u << 6) | (1u << (nc - 1 < 31 ? nc - 1 : 31)));
  h.arm();
  acquisitions = 0;
  {
    // F = 8 and k = 1.5: THR[D] = 24 D, so rows 0 to 47 have V = 1 at half pitch, one
    // element under even columns and two around odd ones; the full-pitch twin has V = 0
    cbf::EnsembleParams p = half_params(h.next_image(), {0.0}, 0, 64, 6144, 128);
    cbf::Derived d = cbf::derive(p, nc);
    if (cbf::aperture_count(d, 0) != 0 || cbf::half_width(d, 47) != 1 || cbf::half_width(d, 48) != 2) {
      h.log().error("test: row-0 case has W %d at row 0 and V %d, %d at rows 47, 48", cbf::aperture_count(d, 0),
                    cbf::half_width(d, 47), cbf::half_width(d, 48));
    }
    add(p, "row 0 with one- and two-element apertures");
    p.pitch = 0;
    p.image_base = h.next_image();
    add(p, "row 0 at full pitch");
  }
  {
    cbf::EnsembleParams p = half_params(h.next_image(), {0.0}, 0, 320, 6144, 24);
    p.t0 = 250 << 8;  // rows below about 250 read before time zero
    add(p, "delays before time zero");
  }
  {
    cbf::EnsembleParams p = half_params(h.next_image(), {7.0}, 0, 160, 6144, 24);
    p.t0 = -(200 << 8);  // rows above about 100 read past the 300-row acquisition
    add(p, "delays past the acquisition");
  }
  {
    cbf::EnsembleParams p = half_params(h.next_image(), {20.0, -20.0}, 0, 256, 6144, 24);
    p.first_row = 16;
    add(p, "masked elements at +-20 degrees");
  }
  h.acquire(acquisitions, 300, 400, wave);
  h.wait_records(queued);
  h.expect_statuses(first, std::vector<int>(queued - first, cbf::kStatusOk));
  h.quiesce();
  h.check_registers();
  busy.check("corners");
  records_note(first);

  // Epoch 4: every pixel of a 4,096-row half-pitch image saturates, which takes the
  // record's count to 4,096 x 256 (x 32 in the reduced build). Full-scale samples through
  // taps of nearly 2 each and no output shift put every column sum far past 16 bits.
  first = queued;
  h.write(cbf::reg::kAcqLength, 0);
  h.write(cbf::reg::kMask, 0);
  h.write(cbf::reg::kEqCoef, 1024);
  h.write(cbf::reg::kEqCoef + 4, 0);
  h.write(cbf::reg::kEqCoef + 8, 0);
  for (int c = 0; c < nc; c++) h.write(cbf::reg::kOffset + 4 * uint32_t(c), 0);
  int16_t strong[cbf::kCoefSets][cbf::kNumTaps];
  for (auto& phase : strong) {
    for (auto& tap : phase) tap = 2047;
  }
  h.write_coefficients(strong);
  h.arm();
  acquisitions = 0;
  {
    cbf::EnsembleParams p = half_params(h.next_image(), {0.0}, 0, 4096, 4096, 16);
    p.out_shift = 0;
    add(p, "every pixel saturated");
    Waveform full_scale;
    full_scale.table = std::make_shared<const std::vector<int16_t>>(size_t(4096) * size_t(nc), int16_t(8191));
    h.acquire(acquisitions, 4096, 4150, full_scale);
  }
  h.wait_records(queued);
  h.expect_statuses(first, {cbf::kStatusOk});
  h.quiesce();
  h.check_registers();
  busy.check("saturation");
  records_note(first);
  const uint32_t pixels = 4096u * uint32_t(2 * nc);
  if (h.records().size() > first && h.records()[first].record.saturated != pixels) {
    h.log().error("test: %u of %u pixels saturated, the case meant all of them", h.records()[first].record.saturated,
                  pixels);
  }
}

static const top::TestRegistration registration("top_half", top::test_main);
