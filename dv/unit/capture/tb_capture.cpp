// Capture testbench checker: frames are framed here independently of the design, each
// acquisition goes through the reference model, and the design's entry stream must
// match it row by row, with drops, lost starts and epoch ends accounted for.

#include <svdpi.h>

#include <cstdint>
#include <cstdio>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

constexpr int kMaxErrors = 10;

struct Acq {
  int epoch = 0;
  int seq = 0;
  std::vector<int16_t> raw;
  int rows = 0;
  bool closed = false;
  bool reset_cut = false;  // not yet delivered at a frame reset
  cbf::Acquisition expected{0, 0, {}};
  enum State { kWait, kLost, kOpen, kDone, kDropped } state = kWait;
  std::vector<std::vector<int16_t>> got;
  bool compared = false;
};

struct Epoch {
  cbf::CaptureSet set{};
  int starts = 0;
  bool ended = false;
  bool abandoned = false;
  std::vector<int> acqs;
};

struct Checker {
  int nc = 0;
  long errors = 0;
  cbf::CaptureSet next_set{};
  bool have_set = false;
  std::vector<Epoch> epochs;
  std::vector<Acq> acqs;

  // Framing as seen at the frame-domain input register
  bool armed_prev = false;
  int cur_epoch = -1;
  int open_acq = -1;

  // Position in the design's entry stream
  size_t dut_epoch = 0;
  size_t dut_next = 0;
  int dut_open = -1;
  bool drops_allowed = false;

  // Counters since the last checkpoint
  uint64_t model_sat = 0;
  uint64_t model_ignored = 0;
  uint64_t dut_sat = 0;
  uint64_t dut_ignored = 0;
  // Saturation is not comparable across a frame reset (rows in the equalizer are
  // lost), ignored frames are, as long as none were pending at the reset
  bool sat_clean = true;
  bool ignored_clean = true;

  // Totals
  long frames = 0;
  long rows_checked = 0;
  long captured = 0;
  long dropped = 0;
  long lost = 0;
  long epochs_checked = 0;
  long entries = 0;
  long mark_entries = 0;
  long checkpoints_compared = 0;
  uint64_t sat_total = 0;
  uint64_t ignored_total = 0;
};

Checker g;

void error(const char* fmt, long a = 0, long b = 0, long c = 0) {
  g.errors++;
  if (g.errors <= kMaxErrors) {
    std::printf("tb_capture ERROR: ");
    std::printf(fmt, a, b, c);
    std::printf("\n");
  }
}

void compare(Acq& a) {
  if (!a.closed || a.compared) return;
  if (a.state != Acq::kDone && a.state != Acq::kDropped) return;
  a.compared = true;
  for (size_t n = 0; n < a.got.size(); n++) {
    if (int(n) >= a.expected.length) {
      error("acquisition %ld/%ld: row %ld past its length", a.epoch, a.seq, long(n));
      return;
    }
    for (int c = 0; c < g.nc; c++) {
      int16_t want = a.expected.samples[n * g.nc + c];
      if (a.got[n][c] != want) {
        error("acquisition %ld/%ld: row %ld", a.epoch, a.seq, long(n));
        error("  channel %ld got %ld want %ld", c, a.got[n][c], want);
        return;
      }
    }
    g.rows_checked++;
  }
  if (a.state == Acq::kDone) g.captured++;
}

void close_open() {
  if (g.open_acq < 0) return;
  Acq& a = g.acqs[g.open_acq];
  Epoch& e = g.epochs[a.epoch];
  uint32_t sat = 0;
  a.expected = cbf::capture(e.set, a.raw, a.rows, g.nc, &sat);
  if (a.expected.length != a.rows) error("model length %ld for %ld rows", a.expected.length, a.rows);
  g.model_sat += sat;
  a.raw.clear();
  a.raw.shrink_to_fit();
  a.closed = true;
  g.open_acq = -1;
  compare(a);
}

void end_epoch() {
  if (g.cur_epoch < 0) return;
  close_open();
  g.epochs[g.cur_epoch].ended = true;
  g.cur_epoch = -1;
}

bool drop_ok(const Acq& a) { return g.drops_allowed || a.reset_cut; }

}  // namespace

extern "C" {

void cap_init(int num_channels) { g.nc = num_channels; }

void cap_set(int length, int eq0, int eq1, int eq2, const svOpenArrayHandle offset,
             const svOpenArrayHandle mask) {
  cbf::CaptureSet s{};
  s.length = length;
  s.eq[0] = int16_t(eq0);
  s.eq[1] = int16_t(eq1);
  s.eq[2] = int16_t(eq2);
  for (int c = 0; c < g.nc; c++) {
    s.offset[c] = int16_t(*static_cast<int*>(svGetArrElemPtr1(offset, c)));
    s.mask[c] = *static_cast<int*>(svGetArrElemPtr1(mask, c)) != 0;
  }
  g.next_set = s;
  g.have_set = true;
}

void cap_frame(int valid, int start, int armed, const svOpenArrayHandle data) {
  g.frames++;
  if (armed && !g.armed_prev) {
    if (!g.have_set) error("armed without a capture set");
    Epoch e;
    e.set = g.next_set;
    g.epochs.push_back(e);
    g.cur_epoch = int(g.epochs.size()) - 1;
  } else if (!armed && g.armed_prev) {
    end_epoch();
  }
  g.armed_prev = armed != 0;

  bool member = false;
  if (valid && start && armed) {
    close_open();
    Epoch& e = g.epochs[g.cur_epoch];
    Acq a;
    a.epoch = g.cur_epoch;
    a.seq = e.starts++;
    g.acqs.push_back(a);
    g.open_acq = int(g.acqs.size()) - 1;
    e.acqs.push_back(g.open_acq);
    member = true;
  } else if (valid && !start && armed && g.open_acq >= 0) {
    member = true;
  }
  if (member) {
    Acq& a = g.acqs[g.open_acq];
    for (int c = 0; c < g.nc; c++) a.raw.push_back(int16_t(*static_cast<int*>(svGetArrElemPtr1(data, c))));
    a.rows++;
    if (a.rows >= g.epochs[a.epoch].set.length) close_open();
  } else {
    if (valid) g.model_ignored++;
    close_open();
  }
}

void cap_frame_reset() {
  // Whatever of the epoch has not reached the stream yet may come as drops or lost
  // starts, but every start framed before the reset must be counted.
  if (g.cur_epoch >= 0) {
    for (int id : g.epochs[g.cur_epoch].acqs) {
      Acq& a = g.acqs[id];
      if (a.state == Acq::kWait || a.state == Acq::kOpen) a.reset_cut = true;
    }
  }
  end_epoch();
  g.armed_prev = false;
  g.sat_clean = false;
}

// An epoch started at the core side whose ARM a frame reset took before the frame
// domain armed: it ends with no start
void cap_epoch_lost() {
  if (g.cur_epoch >= 0) error("lost epoch while epoch %ld is open", g.cur_epoch);
  Epoch e;
  e.set = g.next_set;
  e.ended = true;
  g.epochs.push_back(e);
}

void cap_core_reset() {
  for (auto& e : g.epochs) e.abandoned = true;
  g.dut_epoch = g.epochs.size();
  g.dut_next = 0;
  g.dut_open = -1;
  g.sat_clean = false;
  g.ignored_clean = false;
}

void cap_drops_allowed(int allowed) { g.drops_allowed = allowed != 0; }

void cap_entry(int drop, int lost, int epoch_end, int row, int first, int last, int index, int seq,
               const svOpenArrayHandle data) {
  g.entries++;
  if (!row) g.mark_entries++;
  if (g.dut_epoch >= g.epochs.size()) {
    error("entry outside any epoch (drop %ld row %ld end %ld)", drop, row, epoch_end);
    return;
  }
  Epoch& e = g.epochs[g.dut_epoch];
  if (size_t(seq) != g.dut_next) error("entry sequence %ld, expected %ld", seq, long(g.dut_next));
  if (!drop && !lost && !row && !epoch_end) error("empty entry");

  if (drop) {
    if (g.dut_open < 0) {
      error("drop mark without an open acquisition");
    } else {
      Acq& a = g.acqs[g.dut_open];
      if (!drop_ok(a)) error("acquisition %ld/%ld dropped without cause", a.epoch, a.seq);
      a.state = Acq::kDropped;
      g.dropped++;
      compare(a);
    }
    g.dut_open = -1;
  }

  for (int i = 0; i < lost; i++) {
    if (g.dut_next >= e.acqs.size()) {
      error("lost start %ld beyond the %ld starts framed", long(g.dut_next), long(e.acqs.size()));
      break;
    }
    Acq& a = g.acqs[e.acqs[g.dut_next++]];
    if (!drop_ok(a)) error("acquisition %ld/%ld lost without cause", a.epoch, a.seq);
    a.state = Acq::kLost;
    g.lost++;
  }

  if (row) {
    if (first) {
      if (g.dut_open >= 0) error("first row while acquisition %ld is open", g.dut_open);
      if (g.dut_next >= e.acqs.size()) {
        error("first row of start %ld beyond the %ld starts framed", long(g.dut_next),
              long(e.acqs.size()));
        g.dut_open = -1;
      } else {
        g.dut_open = e.acqs[g.dut_next++];
        g.acqs[g.dut_open].state = Acq::kOpen;
      }
    }
    if (g.dut_open < 0) {
      error("row %ld outside an acquisition", index);
    } else {
      Acq& a = g.acqs[g.dut_open];
      if (size_t(index) != a.got.size()) error("row index %ld, expected %ld", index, long(a.got.size()));
      std::vector<int16_t> r(g.nc);
      for (int c = 0; c < g.nc; c++) r[c] = int16_t(*static_cast<int*>(svGetArrElemPtr1(data, c)));
      a.got.push_back(r);
      if (a.closed && index >= a.rows) error("row %ld past the %ld rows framed", index, a.rows);
      if (last) {
        if (!a.closed) error("last row %ld before the acquisition ended", index);
        else if (index != a.rows - 1) error("last row %ld of %ld", index, a.rows);
        a.state = Acq::kDone;
        g.dut_open = -1;
        compare(a);
      } else if (a.closed && index == a.rows - 1) {
        error("row %ld closes the acquisition but is not marked last", index);
      }
    }
  }

  if (epoch_end) {
    if (g.dut_open >= 0) error("epoch end with acquisition %ld open", g.dut_open);
    if (!e.ended) error("epoch end before the epoch ended at the frame input");
    if (g.dut_next != size_t(e.starts)) error("epoch ended with T = %ld, framed %ld", long(g.dut_next), e.starts);
    g.epochs_checked++;
    g.dut_epoch++;
    g.dut_next = 0;
    g.dut_open = -1;
  }
}

void cap_count(int sat, int ignored) {
  g.dut_sat += uint32_t(sat);
  g.dut_ignored += uint32_t(ignored);
}

void cap_checkpoint() {
  // At a quiet point every start and drop must have reached the stream, also those
  // held back by a full FIFO with no later row to carry them.
  for (const Acq& a : g.acqs) {
    if (g.epochs[a.epoch].abandoned || !a.closed) continue;
    if (a.state == Acq::kWait || a.state == Acq::kOpen) {
      error("acquisition %ld/%ld not reported by a quiet point", a.epoch, a.seq);
    }
  }
  if (g.sat_clean) {
    if (g.dut_sat != g.model_sat) error("saturation count %ld, model %ld", long(g.dut_sat), long(g.model_sat));
    g.sat_total += g.model_sat;
  }
  if (g.ignored_clean) {
    if (g.dut_ignored != g.model_ignored) {
      error("ignored frames %ld, model %ld", long(g.dut_ignored), long(g.model_ignored));
    }
    g.ignored_total += g.model_ignored;
  }
  if (g.sat_clean && g.ignored_clean) g.checkpoints_compared++;
  g.model_sat = g.model_ignored = g.dut_sat = g.dut_ignored = 0;
  g.sat_clean = g.ignored_clean = true;
}

int cap_drop_events() { return int(g.dropped + g.lost); }

int cap_errors() { return int(g.errors); }

int cap_finish() {
  for (size_t i = 0; i < g.acqs.size(); i++) {
    const Acq& a = g.acqs[i];
    if (g.epochs[a.epoch].abandoned || !a.closed) continue;
    if (a.state == Acq::kWait || a.state == Acq::kOpen) {
      error("acquisition %ld/%ld never completed in the stream", a.epoch, a.seq);
    } else if (a.state != Acq::kLost && !a.compared) {
      error("acquisition %ld/%ld not compared", a.epoch, a.seq);
    }
  }
  for (size_t i = 0; i < g.epochs.size(); i++) {
    if (!g.epochs[i].abandoned && g.epochs[i].ended && i >= g.dut_epoch) {
      error("epoch %ld ended without an end mark", long(i));
    }
  }
  std::printf(
      "tb_capture: %ld frames, %ld epochs (%ld ended in the stream), %ld acquisitions: %ld captured, "
      "%ld dropped, %ld lost\n",
      g.frames, long(g.epochs.size()), g.epochs_checked, long(g.acqs.size()), g.captured, g.dropped,
      g.lost);
  std::printf("tb_capture: %ld entries (%ld without a row), %ld rows checked against the model\n",
              g.entries, g.mark_entries, g.rows_checked);
  std::printf("tb_capture: %ld checkpoints with both counters compared, %llu saturated samples, %llu ignored frames\n",
              g.checkpoints_compared, (unsigned long long)g.sat_total,
              (unsigned long long)g.ignored_total);
  std::printf("tb_capture: %ld errors\n", g.errors);
  return int(g.errors);
}

}  // extern "C"
