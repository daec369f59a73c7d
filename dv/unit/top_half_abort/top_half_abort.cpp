// Errors answered at every cycle of a half-pitch band's period, and the 4,096-cycle abort bound

#include "../../top/busy_trace.h"
#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_half_abort { void test_main(Harness& h); } }

namespace {

constexpr uint64_t kBound = 4096;
constexpr int kLength = 360;
constexpr int kPeriod = 380;
constexpr int kRows = 256;      // the aborted ensemble, one half-pitch tile
constexpr int kNextRows = 64;
constexpr int kErrorRow = 224;  // RF row of the failing read
constexpr int kImageRow = 64;   // image row of the failing write
constexpr int kLeadBands = 4;   // bands of the aborted ensemble before its error

// Port times of one case
struct Watch {
  bool rf = true;
  bool held = false;
  uint64_t burst = 0;
  uint64_t error = 0;  // first response beat carrying the error
  int next_index = -1;
  uint64_t next_image = 0;
  std::vector<uint64_t> records;
};

// Start of band b (its half-band h = 0) and the period of the bands before it, when the
// last three bands started at equal spacing
bool steady_band(const top::BusyTrace& trace, int64_t band, int64_t* start, int64_t* period) {
  int64_t s0 = trace.start(2 * band);
  int64_t s1 = trace.start(2 * band - 2);
  int64_t s2 = trace.start(2 * band - 4);
  if (band < 2 || s0 < 0 || s1 < 0 || s2 < 0 || s0 - s1 != s1 - s2) return false;
  *start = s0;
  *period = s0 - s1;
  return true;
}

}  // namespace

void top::test_main(Harness& h) {
  const uint32_t unit = uint32_t(h.num_channels() / 2);  // busy cycles of a half-band
  const int phases = h.small() ? 40 : 16;
  Setup s = h.standard_setup();
  s.acq_length = uint32_t(kLength);
  // Ports always ready at a fixed latency, so that a held response goes out in the cycle
  // the test picks
  h.backpressure(0);
  h.configure(s);
  h.arm();
  Waveform wave;
  wave.amplitude = 3000;
  wave.noise = 500;

  Watch w;
  h.watch([&h, &w](const PortEvent& e) {
    bool response = std::strcmp(e.kind, w.rf ? "r" : "b") == 0;
    if (e.rf == w.rf && response && e.burst->error && w.error == 0) w.error = e.cycle;
    bool request = std::strcmp(e.kind, w.rf ? "ar" : "aw") == 0;
    if (e.rf == w.rf && request && e.burst->error && !w.held) {
      w.held = true;
      w.burst = e.burst->number;
      (w.rf ? h.rf() : h.img()).hold_responses(!w.rf, w.burst, UINT64_MAX);
    }
    if (e.rf) return;
    if (std::strcmp(e.kind, "w") == 0 && h.in_completion_ring(e.addr)) w.records.push_back(e.cycle);
    if (std::strcmp(e.kind, "aw") == 0 && h.image_owner(e.addr) == w.next_index && w.next_image == 0) {
      w.next_image = e.cycle;
    }
  });

  uint32_t ensemble = 0;
  uint32_t seq = 0;
  std::map<std::string, std::set<int64_t>> covered;
  std::map<std::string, std::set<int64_t>> halves;
  std::map<std::string, int64_t> periods;
  for (int c = 0; c < 2 * phases; c++) {
    const bool rf = c % 2 == 0;
    const int target = c / 2;  // in 1/phases of the band period
    const char* name = rf ? "RF read error" : "image write error";
    w = Watch{};
    w.rf = rf;
    h.set_enable(false);

    cbf::EnsembleParams aborted = angle_params(h.next_image(), {c % 4 < 2 ? 10.0 : -10.0}, kRows, 3);
    aborted.k = 4 << 12;
    aborted.fnum = 16;
    aborted.pitch = 1;
    ErrorRule rule;
    rule.write = !rf;
    if (rf) {
      uint64_t slot = h.slot_address(int(seq % 64));
      rule.low = slot + uint64_t(kErrorRow) * (h.small() ? 64u : 256u);
      h.model().inject_rf_read_error(ensemble);
    } else {
      rule.low = aborted.image_base + uint64_t(kImageRow) * h.image_row_bytes(aborted);
      h.model().inject_image_write_error(ensemble);
    }
    rule.high = rule.low + 1;
    (rf ? h.rf() : h.img()).add_error(rule);
    h.queue(aborted, false, 0xAB000000u + uint32_t(c));
    cbf::EnsembleParams next = angle_params(h.next_image(), {0.0}, kNextRows, 3);
    next.pitch = c % 4 == 1 || c % 4 == 2 ? 0 : 1;
    w.next_index = h.queue(next, false, 0xAC000000u + uint32_t(c));
    ensemble += 2;
    seq += 2;
    size_t records = h.records().size();
    h.acquire(2, kLength, kPeriod, wave);
    h.wait_frames();
    h.quiesce(2000);

    // Busy count read back to back; once the failing response is due and the bands run
    // at a steady period, the response is held to the chosen cycle of a band's period
    BusyTrace trace(h, h.read(cbf::reg::kPerfBusy, false), unit);
    h.set_enable(true);
    h.apb().set_gap_max(0);
    bool released = false;
    int64_t planned = 0;
    uint64_t due = 0;
    const uint64_t limit = h.cycle() + 2'000'000;
    AxiPort& port = rf ? h.rf() : h.img();
    while (h.records().size() < records + 2) {
      trace.sample();
      if (h.cycle() > limit) throw TestAbort{std::string("records of the ") + name + " case"};
      if (released || !w.held || !port.response_due(!rf, w.burst)) continue;
      if (due == 0) due = h.cycle();
      int64_t last = trace.last_started();
      int64_t start = 0, period = 0;
      if (last < 2 * kLeadBands || !steady_band(trace, last / 2, &start, &period)) {
        // Should the array wait on the held responses, they go out now and the phase
        // is only measured
        if (h.cycle() > due + 1000) {
          h.log().info("%s case %d: no steady bands while the response was held", name, c);
          port.hold_responses(!rf, w.burst, 0);
          released = true;
          planned = int64_t(h.cycle()) + 1;
        }
        continue;
      }
      // The beat goes out in the cycle after the hold ends
      int64_t at = start + target * period / phases;
      while (at < int64_t(h.cycle()) + 3) at += period;
      port.hold_responses(!rf, w.burst, uint64_t(at - 1));
      released = true;
      planned = at;
    }
    h.apb().set_gap_max(3);
    h.quiesce(2000);
    h.expect_statuses(records, {rf ? cbf::kStatusRfReadErr : cbf::kStatusImgWriteErr, cbf::kStatusOk});
    port.hold_responses(!rf, 0, 0);

    if (!released || w.error == 0 || w.records.size() < 2 || w.next_image == 0) {
      h.log().error("%s case %d: response not held, or error, record or next image write not seen", name, c);
      continue;
    }

    // Where the error met the bands: the half-band started last and the cycle within the
    // band's period, counted from the start of its half-band h = 0
    int64_t now_unit = trace.unit_at(w.error);
    int64_t band = now_unit < 0 ? -1 : now_unit / 2;
    int64_t start = 0, period = 0;
    bool known = band >= 0 && steady_band(trace, band, &start, &period);
    int64_t phase = known ? int64_t(w.error) - start : -1;
    if (known) {
      covered[name].insert(phase);
      halves[name].insert(now_unit % 2);
      periods[name] = period;
    }
    int64_t record = int64_t(w.records[0]) - int64_t(w.error);
    int64_t first_write = int64_t(w.next_image) - int64_t(w.error);
    h.notef("top_half_abort: %s in half-band %lld of band %lld, cycle %lld of its %lld-cycle period (aimed at %lld, "
            "beat %lld cycles off); record %lld and next %s ensemble's first image write %lld cycles after it (bound 4096)",
            name, static_cast<long long>(now_unit < 0 ? -1 : now_unit % 2), static_cast<long long>(band),
            static_cast<long long>(phase), static_cast<long long>(period),
            static_cast<long long>(target * period / phases),
            static_cast<long long>(int64_t(w.error) - planned), static_cast<long long>(record),
            next.pitch ? "half-pitch" : "full-pitch", static_cast<long long>(first_write));
    if (!known) h.log().error("%s case %d: the bands around the error response were not steady", name, c);
    if (band >= int64_t(kRows / h.num_depths())) h.log().error("%s case %d: error after the aborted bands", name, c);
    if (record < 0 || record > int64_t(kBound)) {
      h.log().error("%s case %d: aborted record %lld cycles after the error response", name, c,
                    static_cast<long long>(record));
    }
    if (first_write > int64_t(kBound)) {
      h.log().error("%s case %d: next ensemble's first image write %lld cycles after the error response", name, c,
                    static_cast<long long>(first_write));
    }
  }

  // Both half-bands, and so the preparation of each, met by each kind of error
  for (const char* name : {"RF read error", "image write error"}) {
    h.notef("top_half_abort: %s: %zu distinct cycles of the %lld-cycle band period met, in %zu half-bands", name,
            covered[name].size(), static_cast<long long>(periods[name]), halves[name].size());
    if (halves[name].size() != 2) h.log().error("%s: the errors did not meet both half-bands", name);
  }
  if (h.rf().error_hits() != phases || h.img().error_hits() != phases) {
    h.log().error("errors injected: rf %d, img %d, expected %d each", h.rf().error_hits(), h.img().error_hits(), phases);
  }
  h.watch(nullptr);
}

static const top::TestRegistration registration("top_half_abort", top::test_main);
