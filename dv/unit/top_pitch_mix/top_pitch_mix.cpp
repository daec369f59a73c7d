// Full- and half-pitch ensembles in turn while capture runs, and the idle cycles at each boundary

#include "../../top/busy_trace.h"
#include "../../top/harness.h"
#include "../../top/stream_checks.h"

namespace top { inline namespace top_pitch_mix { void test_main(Harness& h); } }

namespace {

constexpr int kLength = 448;
constexpr int kPeriod = 464;  // frames per acquisition
constexpr int kRows = 256;
// Every kind of boundary comes early in the run
constexpr char kPitches[] = "FFHHFFHFHF";
// Angles of the last ensemble, captured while the others run and longer than they take
constexpr int kTrailing = 32;
constexpr double kCoreCyclesPerFrame = 16000.0 / 2084.0;  // clock periods of the testbench

std::string spread(std::vector<int64_t> v) {
  if (v.empty()) return "none";
  std::sort(v.begin(), v.end());
  return std::to_string(v.front()) + " to " + std::to_string(v.back()) + ", median " + std::to_string(v[v.size() / 2]) +
         " over " + std::to_string(v.size());
}

}  // namespace

void top::test_main(Harness& h) {
  const int ensembles = int(sizeof(kPitches)) - 1;
  const uint32_t unit = uint32_t(h.num_channels() / 2);  // a full-pitch band or a half-band
  Setup s = h.standard_setup();
  s.acq_length = kLength;
  // Ports always ready at a fixed latency, so that only the boundaries move the figures
  h.backpressure(0);
  h.configure(s);
  h.arm(false);

  std::vector<uint64_t> busy;  // per ensemble
  uint64_t total = 0;
  for (int e = 0; e < ensembles; e++) {
    cbf::EnsembleParams p = angle_params(h.next_image(), {-12.0, 12.0}, kRows, 3);
    p.k = 4 << 12;
    p.fnum = 16;
    p.pitch = kPitches[e] == 'H' ? 1 : 0;
    h.queue(p, false, 0x3100u + uint32_t(e));
    busy.push_back(2ull * busy_per_angle(h, kRows, p.pitch));
    total += busy.back();
  }
  {
    std::vector<double> degrees;
    for (int a = 0; a < kTrailing; a++) degrees.push_back(a % 2 ? 6.0 : -6.0);
    h.queue(angle_params(h.next_image(), degrees, 64, 3), false, 0x31FFu);
  }

  // The array runs faster than capture, so the measured ensembles are captured ahead with
  // the engine off and cannot wait for an acquisition. The last ensemble is captured
  // while they run.
  Waveform wave;
  wave.amplitude = 2500;
  wave.noise = 500;
  h.acquire(2 * ensembles, kLength, kPeriod, wave);
  h.wait_frames();
  h.wait_cycles(2000);

  std::vector<uint64_t> start_cycles;
  Perf before = read_perf(h);
  BusyTrace trace(h, before.busy, unit);
  h.set_enable(true);
  h.acquire(kTrailing, kLength, kPeriod, wave, false, [&](int) { start_cycles.push_back(h.cycle()); });
  h.apb().set_gap_max(0);
  const uint64_t limit = h.cycle() + 4'000'000;
  while (trace.samples().empty() || trace.samples().back().busy < int64_t(total)) {
    trace.sample();
    if (h.cycle() > limit) throw TestAbort{"the array through the mixed ensembles"};
  }
  h.apb().set_gap_max(3);
  h.wait_records(size_t(ensembles + 1));
  h.quiesce();
  Perf after = read_perf(h);
  std::vector<int> ok(size_t(ensembles + 1), cbf::kStatusOk);
  h.expect_statuses(0, ok);
  h.check_registers();

  const uint64_t trailing_busy = uint64_t(kTrailing) * busy_per_angle(h, 64, 0);
  if (uint32_t(after.busy - before.busy) != total + trailing_busy) {
    h.log().error("PERF_BUSY rose by %u, expected %llu", after.busy - before.busy,
                  static_cast<unsigned long long>(total + trailing_busy));
  }

  // Idle cycles before every band of the run: at the ensemble boundaries, at the angle
  // change inside each ensemble, and elsewhere for the steady state of each pitch
  const uint64_t capture_end = start_cycles.empty() ? 0 : start_cycles.back() + uint64_t(kLength * kCoreCyclesPerFrame);
  std::map<std::string, std::vector<int64_t>> by_kind;
  std::map<char, std::vector<int64_t>> steady, angle_change;
  std::string line = "top_pitch_mix: idle cycles at each boundary:";
  int64_t k = 0;
  for (int e = 0; e < ensembles; e++) {
    int64_t units = int64_t(busy[size_t(e)] / unit);
    for (int64_t i = 1; i < units; i++) {
      int64_t stall = trace.stall(k + i);
      if (stall < 0) {
        h.log().error("ensemble %d: no busy read inside unit %lld", e, static_cast<long long>(i));
        continue;
      }
      (i == units / 2 ? angle_change : steady)[kPitches[e]].push_back(stall);
    }
    k += units;
    if (e + 1 == ensembles) break;
    std::string kind = std::string(1, kPitches[e]) + kPitches[e + 1];
    int64_t stall = trace.stall(k);
    int64_t at = trace.reached(k);
    if (stall < 0) {
      h.log().error("boundary %d (%s): no busy read inside the bands around it", e, kind.c_str());
      continue;
    }
    if (uint64_t(at) >= capture_end) h.log().error("boundary %d (%s) after capture ended", e, kind.c_str());
    by_kind[kind].push_back(stall);
    line += " " + kind + " " + std::to_string(stall);
  }
  h.note(line);
  for (char pitch : {'F', 'H'}) {
    h.notef("top_pitch_mix: %s pitch, idle cycles between bands: %s; at the angle change: %s",
            pitch == 'F' ? "full" : "half", spread(steady[pitch]).c_str(), spread(angle_change[pitch]).c_str());
  }

  // The bound: no boundary next to a half-pitch ensemble idles longer than the longest
  // boundary between two full-pitch ensembles of the same run
  if (by_kind["FF"].empty()) {
    h.log().error("no full-to-full boundary measured");
    return;
  }
  int64_t bound = *std::max_element(by_kind["FF"].begin(), by_kind["FF"].end());
  for (const char* kind : {"FH", "HF", "HH"}) {
    const std::vector<int64_t>& stalls = by_kind[kind];
    if (stalls.empty()) {
      h.log().error("no %s boundary measured", kind);
      continue;
    }
    int64_t worst = *std::max_element(stalls.begin(), stalls.end());
    h.notef("top_pitch_mix: %s boundaries: %s idle cycles, bound %lld (longest full-to-full)", kind,
            spread(stalls).c_str(), static_cast<long long>(bound));
    if (worst > bound) {
      h.log().error("%s boundary idled %lld cycles, longer than the %lld of the longest full-to-full boundary", kind,
                    static_cast<long long>(worst), static_cast<long long>(bound));
    }
  }
  h.notef("top_pitch_mix: %d ensembles and one of %d angles captured meanwhile, %u busy of %u cycles enabled; "
          "stalls: rows %u, delay %u, out %u, starved %u, idle %u",
          ensembles, kTrailing, after.busy - before.busy, after.cycles - before.cycles,
          after.stall_rows - before.stall_rows, after.stall_delay - before.stall_delay,
          after.stall_out - before.stall_out, after.starved - before.starved, after.idle - before.idle);
}

static const top::TestRegistration registration("top_pitch_mix", top::test_main);
