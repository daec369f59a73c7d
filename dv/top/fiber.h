// Cooperative test thread for the top-level harness
#pragma once

#include <ucontext.h>

#include <functional>
#include <vector>

namespace top {

// The test body runs on its own stack. It yields back to the simulator whenever it
// waits, and the core-clock callback resumes it once its wait condition holds, so the
// body reads as a sequential script while the transactors run every cycle.
class Fiber {
 public:
  void start(std::function<void()> body, size_t stack_bytes = size_t(32) << 20) {
    body_ = std::move(body);
    stack_.resize(stack_bytes);
    getcontext(&fiber_);
    fiber_.uc_stack.ss_sp = stack_.data();
    fiber_.uc_stack.ss_size = stack_.size();
    fiber_.uc_link = &caller_;
    active() = this;
    makecontext(&fiber_, &Fiber::entry, 0);
    started_ = true;
  }

  void resume() {
    if (!started_ || done_) return;
    swapcontext(&caller_, &fiber_);
  }

  void yield() { swapcontext(&fiber_, &caller_); }
  bool done() const { return done_; }
  bool started() const { return started_; }

 private:
  static Fiber*& active() {
    static Fiber* fiber = nullptr;
    return fiber;
  }

  // Returning from here continues at uc_link, the last resume()
  static void entry() {
    Fiber* f = active();
    f->body_();
    f->done_ = true;
  }

  std::function<void()> body_;
  std::vector<char> stack_;
  ucontext_t caller_{};
  ucontext_t fiber_{};
  bool started_ = false;
  bool done_ = false;
};

}  // namespace top
