// APB4 manager with random gaps, and the interrupt monitor
#pragma once

#include <deque>
#include <functional>

#include "common.h"

namespace top {

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
};

struct ApbTransfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
  // rdata, pslverr, and whether a reset cut the transfer short
  std::function<void(uint32_t, bool, bool)> done;
};

class ApbDriver {
 public:
  ApbDriver(Log& log, uint64_t seed) : log_(log), rng_(seed) {}

  void set_gap_max(int cycles) { gap_max_ = cycles; }
  // Drive setup and access phases while the block is in reset, to check PREADY stays low
  void set_probe_in_reset(bool on) { probe_in_reset_ = on; }
  void push(ApbTransfer t) { queue_.push_back(std::move(t)); }
  void push_front(ApbTransfer t) { queue_.push_front(std::move(t)); }
  void clear_queue() { queue_.clear(); }
  bool idle() const { return queue_.empty() && state_ == State::kIdle; }
  const ApbPins& pins() const { return pins_; }
  uint64_t transfers() const { return transfers_; }
  uint64_t last_activity() const { return last_activity_; }

  // Completion at a core-clock edge, with the block's outputs as sampled there
  void sample(uint64_t now, bool in_reset, int reset_edge, uint32_t prdata, bool pready, bool pslverr) {
    if (in_reset) {
      if (reset_edge >= 1 && pready && !pready_reported_) {
        pready_reported_ = true;
        log_.error("apb: PREADY high during reset");
      }
      if (state_ != State::kIdle) {
        ApbTransfer t = std::move(current_);
        state_ = State::kIdle;
        if (t.done) t.done(0, false, true);
      }
      return;
    }
    if (state_ == State::kSetup) {
      state_ = State::kAccess;
      waits_ = 0;
      return;
    }
    if (state_ != State::kAccess) return;
    if (!pready) {
      if (waits_ == 0) log_.error("apb: wait state on the access to 0x%03x", current_.addr);
      if (++waits_ > 64) {
        log_.error("apb: no PREADY for 64 cycles at 0x%03x, transfer dropped", current_.addr);
        ApbTransfer t = std::move(current_);
        state_ = State::kIdle;
        if (t.done) t.done(0, true, true);
      }
      return;
    }
    last_activity_ = now;
    transfers_++;
    ApbTransfer t = std::move(current_);
    state_ = State::kIdle;
    gap_ = gap_max_ > 0 ? int(rng_.below(uint32_t(gap_max_) + 1)) : 0;
    if (t.done) t.done(prdata, pslverr, false);
  }

  // Pins for the next cycle; reset_next is the core reset the block will see
  void drive(bool reset_next) {
    if (reset_next) {
      pins_ = ApbPins{};
      if (probe_in_reset_) {
        probe_phase_ = !probe_phase_;
        pins_.psel = true;
        pins_.penable = probe_phase_;
        pins_.pwrite = true;
        pins_.paddr = 0x014;
        pins_.pwdata = 0x1F;
        pins_.pstrb = 0xF;
      }
      return;
    }
    switch (state_) {
      case State::kSetup:
        break;
      case State::kAccess:
        pins_.penable = true;
        break;
      case State::kIdle:
        pins_.psel = false;
        pins_.penable = false;
        if (gap_ > 0) {
          gap_--;
        } else if (!queue_.empty()) {
          current_ = std::move(queue_.front());
          queue_.pop_front();
          state_ = State::kSetup;
          pins_.psel = true;
          pins_.penable = false;
          pins_.pwrite = current_.write;
          pins_.paddr = current_.addr & 0xFFF;
          pins_.pwdata = current_.write ? current_.data : uint32_t(rng_.next());
          pins_.pstrb = current_.write ? current_.strobe : 0;
          pins_.pprot = uint32_t(rng_.below(8));
        }
        break;
    }
  }

 private:
  enum class State { kIdle, kSetup, kAccess };

  Log& log_;
  Rng rng_;
  std::deque<ApbTransfer> queue_;
  ApbTransfer current_;
  State state_ = State::kIdle;
  ApbPins pins_;
  int gap_ = 0;
  int gap_max_ = 0;
  int waits_ = 0;
  bool probe_in_reset_ = false;
  bool probe_phase_ = false;
  bool pready_reported_ = false;
  uint64_t transfers_ = 0;
  uint64_t last_activity_ = 0;
};

}  // namespace top
