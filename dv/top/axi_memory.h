// DRAM model behind one AXI4 manager port of the block
#pragma once

#include <algorithm>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "cbf_block.h"
#include "common.h"

namespace top {

constexpr int kBeatBytes = 64;
constexpr int kBeatWords = kBeatBytes / 4;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kRespDecerr = 3;
constexpr int kMaxBurstBeats = 16;
// The block may use up to 70% of each data channel, so random stalls never let the
// memory serve R or W beats on fewer cycles than that. A slower memory would starve
// the array whatever the scheduler does, and the throughput figures would measure it.
constexpr int kMinDataPercent = 70;

// What the block drives on one port, as sampled at a core-clock edge
struct AxiOut {
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint32_t awid = 0, awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0, awqos = 0;
  bool wvalid = false;
  bool wlast = false;
  uint32_t wdata[kBeatWords]{};
  uint64_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint64_t araddr = 0;
  uint32_t arid = 0, arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0, arqos = 0;
  bool rready = false;
};

// What the memory drives back
struct AxiIn {
  bool awready = false;
  bool wready = false;
  bool arready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool rvalid = false;
  uint32_t rresp = 0;
  bool rlast = false;
  uint32_t rdata[kBeatWords]{};
};

struct Burst {
  uint64_t addr = 0;
  int beats = 0;
  bool write = false;
  bool error = false;
  uint32_t resp = kRespOkay;
  uint64_t number = 0;    // order on its channel since reset
  uint64_t accepted = 0;  // cycle of the address handshake
  uint64_t due = 0;       // earliest cycle of the first response
  int done = 0;           // beats transferred
};

// Bursts overlapping [low, high) (any burst when high is 0) on one direction get an
// error response, after `skip` matching bursts have passed
struct ErrorRule {
  bool write = false;
  uint64_t low = 0;
  uint64_t high = 0;
  int skip = 0;
  int count = 1;
  uint32_t resp = kRespSlverr;
  int hits = 0;
};

// Channels of one port, in the order of the handshake counts
enum Channel { kChannelAw, kChannelW, kChannelB, kChannelAr, kChannelR, kNumChannels };

struct AxiKnobs {
  int awready_percent = 100;
  int wready_percent = 100;
  int arready_percent = 100;
  int rvalid_percent = 100;
  int bvalid_percent = 100;
  int latency = 144;    // 300 ns at 480 MHz
  int write_latency = -1;  // of B after the last W beat when not negative, else latency
  int extra_max = 0;    // extra random latency per burst
};

class AxiPort {
 public:
  class Hooks {
   public:
    virtual ~Hooks() = default;
    virtual void aw_accepted(AxiPort&, const Burst&) {}
    virtual void w_written(AxiPort&, const Burst&, uint64_t, const uint8_t*) {}
    virtual void b_done(AxiPort&, const Burst&) {}
    virtual void ar_accepted(AxiPort&, const Burst&) {}
    virtual void r_done(AxiPort&, const Burst&) {}
    virtual void r_beat(AxiPort&, const Burst&) {}
  };

  AxiPort(std::string name, cbf::Memory& memory, Log& log, uint64_t seed, Hooks& hooks)
      : name_(std::move(name)), memory_(memory), log_(log), rng_(seed), hooks_(hooks) {}

  const std::string& name() const { return name_; }
  AxiKnobs& knobs() { return knobs_; }
  const AxiIn& drive() const { return drive_; }
  uint64_t last_activity() const { return last_activity_; }

  void add_error(const ErrorRule& rule) { rules_.push_back(rule); }
  void clear_errors() { rules_.clear(); }
  int error_hits() const {
    int n = 0;
    for (const ErrorRule& r : rules_) n += r.hits;
    return n;
  }
  // Holds AWREADY and WREADY low until the given cycle
  void stall_writes(uint64_t until) { write_stall_until_ = until; }
  void stall_reads(uint64_t until) { read_stall_until_ = until; }
  // Holds the responses (R beats or B) of burst number `first` and every later burst of
  // that direction until the given cycle; earlier bursts are answered as usual
  void hold_responses(bool write, uint64_t first, uint64_t until) {
    Hold& h = write ? b_hold_ : r_hold_;
    h.first = first;
    h.until = until;
  }
  // Burst `number` is next to be answered and its response is due
  bool response_due(bool write, uint64_t number) const {
    const std::deque<Burst>& q = write ? b_queue_ : r_queue_;
    return !q.empty() && q.front().number == number && q.front().due <= now_;
  }

  bool idle() const {
    return aw_pending_.empty() && w_early_.empty() && b_queue_.empty() && r_queue_.empty() &&
           !drive_.bvalid && !drive_.rvalid;
  }
  size_t reads_outstanding() const { return r_queue_.size(); }
  size_t max_reads_outstanding() const { return max_reads_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_beats() const { return write_beats_; }
  uint64_t read_beats() const { return read_beats_; }
  // Handshakes on each channel since the start of the run
  uint64_t transfers(Channel c) const { return transfers_[c]; }

  // One core-clock edge. in_reset says the block saw i_rst_n low at this edge and
  // reset_edge counts the reset edges before it.
  void cycle(uint64_t now, bool in_reset, int reset_edge, const AxiOut& out) {
    now_ = now;
    if (in_reset) {
      // A synchronous reset takes one edge to reach the outputs
      if (reset_edge >= 1) check_quiet(out);
      flush();
      drive_ = AxiIn{};
      have_prev_ = false;
      first_after_reset_ = true;
      return;
    }

    const AxiIn seen = drive_;
    if (have_prev_) check_stable(out);
    transfers_[kChannelAw] += out.awvalid && seen.awready;
    transfers_[kChannelW] += out.wvalid && seen.wready;
    transfers_[kChannelB] += seen.bvalid && out.bready;
    transfers_[kChannelAr] += out.arvalid && seen.arready;
    transfers_[kChannelR] += seen.rvalid && out.rready;

    if (out.awvalid && seen.awready) accept_aw(out);
    if (out.wvalid && seen.wready) accept_w(out);
    if (seen.bvalid) {
      if (out.bready) {
        finish_b();
      } else {
        log_.error("%s: BREADY low while BVALID is presented", name_.c_str());
      }
    }
    if (out.arvalid && seen.arready) accept_ar(out);
    if (seen.rvalid) {
      if (out.rready) {
        finish_r();
      } else {
        log_.error("%s: RREADY low while RVALID is presented", name_.c_str());
      }
    }
    if (!first_after_reset_ && (!out.rready || !out.bready) && !ready_low_reported_) {
      ready_low_reported_ = true;
      log_.error("%s: RREADY or BREADY low out of reset (rready %d, bready %d)", name_.c_str(),
                 int(out.rready), int(out.bready));
    }
    first_after_reset_ = false;
    match_writes();

    prev_ = out;
    prev_seen_ = seen;
    have_prev_ = true;
    next_drive(seen, out);
  }

 private:
  struct Beat {
    uint32_t data[kBeatWords];
    uint64_t strb;
    bool last;
  };

  struct Hold {
    uint64_t first = 0;
    uint64_t until = 0;
    bool holds(const Burst& b, uint64_t now) const { return now < until && b.number >= first; }
  };

  void flush() {
    aw_pending_.clear();
    w_early_.clear();
    b_queue_.clear();
    r_queue_.clear();
    aw_count_ = ar_count_ = 0;
    r_hold_ = b_hold_ = Hold{};
  }

  void check_quiet(const AxiOut& o) {
    if (o.awvalid || o.wvalid || o.arvalid || o.rready || o.bready) {
      if (!quiet_reported_) {
        log_.error("%s: VALID or READY high during reset (aw %d w %d ar %d rready %d bready %d)",
                   name_.c_str(), int(o.awvalid), int(o.wvalid), int(o.arvalid), int(o.rready),
                   int(o.bready));
      }
      quiet_reported_ = true;
    }
  }

  void check_stable(const AxiOut& o) {
    if (prev_.awvalid && !prev_seen_.awready) {
      if (!o.awvalid || o.awaddr != prev_.awaddr || o.awlen != prev_.awlen || o.awsize != prev_.awsize ||
          o.awburst != prev_.awburst || o.awid != prev_.awid) {
        log_.error("%s: AWVALID or AW payload changed before AWREADY", name_.c_str());
      }
    }
    if (prev_.wvalid && !prev_seen_.wready) {
      if (!o.wvalid || o.wlast != prev_.wlast || o.wstrb != prev_.wstrb ||
          std::memcmp(o.wdata, prev_.wdata, sizeof(o.wdata)) != 0) {
        log_.error("%s: WVALID or W payload changed before WREADY", name_.c_str());
      }
    }
    if (prev_.arvalid && !prev_seen_.arready) {
      if (!o.arvalid || o.araddr != prev_.araddr || o.arlen != prev_.arlen || o.arsize != prev_.arsize ||
          o.arburst != prev_.arburst || o.arid != prev_.arid) {
        log_.error("%s: ARVALID or AR payload changed before ARREADY", name_.c_str());
      }
    }
  }

  // Fixed request fields of the specification and the AXI burst rules
  void check_request(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                     uint32_t id, uint32_t lock, uint32_t cache, uint32_t prot, uint32_t qos) {
    int beats = int(len) + 1;
    if (beats > kMaxBurstBeats) log_.error("%s %s: burst of %d beats at 0x%llx", name_.c_str(), channel, beats, ull(addr));
    if (size != 6) log_.error("%s %s: SIZE %u at 0x%llx", name_.c_str(), channel, size, ull(addr));
    if (burst != 1) log_.error("%s %s: BURST %u at 0x%llx", name_.c_str(), channel, burst, ull(addr));
    if (id != 0) log_.error("%s %s: ID %u at 0x%llx", name_.c_str(), channel, id, ull(addr));
    if (lock != 0 || cache != 3 || prot != 0 || qos != 0) {
      log_.error("%s %s: LOCK %u CACHE %u PROT %u QOS %u at 0x%llx", name_.c_str(), channel, lock, cache,
                 prot, qos, ull(addr));
    }
    if (addr % kBeatBytes != 0) log_.error("%s %s: address 0x%llx not aligned to 64 bytes", name_.c_str(), channel, ull(addr));
    if ((addr & 0xFFF) + uint64_t(beats) * kBeatBytes > 4096) {
      log_.error("%s %s: burst at 0x%llx of %d beats crosses 4 KiB", name_.c_str(), channel, ull(addr), beats);
    }
    if (addr >> 40) log_.error("%s %s: address 0x%llx above 40 bits", name_.c_str(), channel, ull(addr));
  }

  void apply_rules(Burst& b) {
    for (ErrorRule& r : rules_) {
      if (r.write != b.write || r.count <= 0) continue;
      bool overlap = r.high == 0 || (b.addr < r.high && b.addr + uint64_t(b.beats) * kBeatBytes > r.low);
      if (!overlap) continue;
      if (r.skip > 0) {
        r.skip--;
        continue;
      }
      r.count--;
      r.hits++;
      b.error = true;
      b.resp = r.resp;
      log_.info("%s: %s burst at 0x%llx answered with %s", name_.c_str(), b.write ? "write" : "read",
                ull(b.addr), r.resp == kRespSlverr ? "SLVERR" : "DECERR");
      return;
    }
  }

  uint64_t latency(bool write = false) {
    int base = write && knobs_.write_latency >= 0 ? knobs_.write_latency : knobs_.latency;
    return uint64_t(base) + (knobs_.extra_max > 0 ? rng_.below(uint32_t(knobs_.extra_max) + 1) : 0);
  }

  void accept_aw(const AxiOut& o) {
    last_activity_ = now_;
    check_request("AW", o.awaddr, o.awlen, o.awsize, o.awburst, o.awid, o.awlock, o.awcache, o.awprot, o.awqos);
    Burst b;
    b.addr = o.awaddr;
    b.beats = int(o.awlen) + 1;
    b.write = true;
    b.number = aw_count_++;
    b.accepted = now_;
    apply_rules(b);
    write_bursts_++;
    hooks_.aw_accepted(*this, b);
    aw_pending_.push_back(b);
  }

  void accept_w(const AxiOut& o) {
    last_activity_ = now_;
    Beat beat;
    std::memcpy(beat.data, o.wdata, sizeof(beat.data));
    beat.strb = o.wstrb;
    beat.last = o.wlast;
    if (o.wstrb != ~uint64_t(0)) log_.error("%s W: strobes 0x%016llx are not full", name_.c_str(), ull(o.wstrb));
    w_early_.push_back(beat);
  }

  // W beats may run ahead of their AW; they are written once the address is known
  void match_writes() {
    while (!aw_pending_.empty() && !w_early_.empty()) {
      Burst& b = aw_pending_.front();
      Beat beat = w_early_.front();
      w_early_.pop_front();
      uint64_t addr = b.addr + uint64_t(b.done) * kBeatBytes;
      bool last = b.done == b.beats - 1;
      if (beat.last != last) {
        log_.error("%s W: WLAST %d on beat %d of a %d-beat burst at 0x%llx", name_.c_str(), int(beat.last),
                   b.done, b.beats, ull(b.addr));
      }
      uint8_t bytes[kBeatBytes];
      for (int i = 0; i < kBeatWords; i++) {
        for (int j = 0; j < 4; j++) bytes[4 * i + j] = uint8_t(beat.data[i] >> (8 * j));
      }
      if (!b.error) memory_.write(addr, bytes, kBeatBytes);
      write_beats_++;
      hooks_.w_written(*this, b, addr, bytes);
      b.done++;
      if (b.done == b.beats) {
        b.due = now_ + latency(true);
        b_queue_.push_back(b);
        aw_pending_.pop_front();
      }
    }
  }

  void finish_b() {
    last_activity_ = now_;
    Burst b = b_queue_.front();
    b_queue_.pop_front();
    hooks_.b_done(*this, b);
  }

  void accept_ar(const AxiOut& o) {
    last_activity_ = now_;
    check_request("AR", o.araddr, o.arlen, o.arsize, o.arburst, o.arid, o.arlock, o.arcache, o.arprot, o.arqos);
    Burst b;
    b.addr = o.araddr;
    b.beats = int(o.arlen) + 1;
    b.number = ar_count_++;
    b.accepted = now_;
    b.due = now_ + latency();
    apply_rules(b);
    read_bursts_++;
    hooks_.ar_accepted(*this, b);
    r_queue_.push_back(b);
    max_reads_ = std::max(max_reads_, r_queue_.size());
  }

  void finish_r() {
    last_activity_ = now_;
    Burst& b = r_queue_.front();
    hooks_.r_beat(*this, b);
    b.done++;
    read_beats_++;
    if (b.done == b.beats) {
      Burst done = b;
      r_queue_.pop_front();
      hooks_.r_done(*this, done);
    }
  }

  void next_drive(const AxiIn& seen, const AxiOut& o) {
    drive_.awready = now_ >= write_stall_until_ && rng_.percent(knobs_.awready_percent);
    drive_.wready = now_ >= write_stall_until_ && rng_.percent(knobs_.wready_percent);
    drive_.arready = now_ >= read_stall_until_ && rng_.percent(knobs_.arready_percent);

    if (!(seen.bvalid && !o.bready)) {
      drive_.bvalid = false;
      drive_.bresp = kRespOkay;
      if (!b_queue_.empty() && b_queue_.front().due <= now_ && !b_hold_.holds(b_queue_.front(), now_) &&
          rng_.percent(knobs_.bvalid_percent)) {
        drive_.bvalid = true;
        drive_.bresp = b_queue_.front().error ? b_queue_.front().resp : kRespOkay;
      }
    }

    if (!(seen.rvalid && !o.rready)) {
      drive_.rvalid = false;
      drive_.rresp = kRespOkay;
      drive_.rlast = false;
      if (!r_queue_.empty() && r_queue_.front().due <= now_ && !r_hold_.holds(r_queue_.front(), now_) &&
          rng_.percent(knobs_.rvalid_percent)) {
        const Burst& b = r_queue_.front();
        uint64_t addr = b.addr + uint64_t(b.done) * kBeatBytes;
        uint8_t bytes[kBeatBytes];
        memory_.read(addr, bytes, kBeatBytes);
        // Unwritten memory reads as an address hash, never as zero
        for (int i = 0; i < kBeatBytes; i++) {
          if (b.error || !memory_.known(addr + i)) bytes[i] = uint8_t(hash64(addr + i) >> 17);
        }
        for (int i = 0; i < kBeatWords; i++) {
          drive_.rdata[i] = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 |
                            uint32_t(bytes[4 * i + 2]) << 16 | uint32_t(bytes[4 * i + 3]) << 24;
        }
        drive_.rvalid = true;
        drive_.rresp = b.error ? b.resp : kRespOkay;
        drive_.rlast = b.done == b.beats - 1;
      }
    }
  }

  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  std::string name_;
  cbf::Memory& memory_;
  Log& log_;
  Rng rng_;
  Hooks& hooks_;
  AxiKnobs knobs_;
  std::vector<ErrorRule> rules_;

  uint64_t now_ = 0;
  AxiIn drive_;
  AxiOut prev_;
  AxiIn prev_seen_;
  bool have_prev_ = false;
  bool first_after_reset_ = true;
  bool ready_low_reported_ = false;
  bool quiet_reported_ = false;
  uint64_t write_stall_until_ = 0;
  uint64_t read_stall_until_ = 0;
  Hold r_hold_, b_hold_;
  uint64_t last_activity_ = 0;

  std::deque<Burst> aw_pending_;
  std::deque<Beat> w_early_;
  std::deque<Burst> b_queue_;
  std::deque<Burst> r_queue_;
  uint64_t aw_count_ = 0, ar_count_ = 0;
  uint64_t write_bursts_ = 0, read_bursts_ = 0, write_beats_ = 0, read_beats_ = 0;
  size_t max_reads_ = 0;
  uint64_t transfers_[kNumChannels]{};
};

}  // namespace top
