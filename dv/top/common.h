// Shared pieces of the top-level harness: random numbers and error reporting
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace top {

// Small deterministic generator (splitmix64), one stream per purpose
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed) {}
  void seed(uint64_t s) { state_ = s; }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  // Uniform in [0, n)
  uint32_t below(uint32_t n) { return n == 0 ? 0 : uint32_t(next() % n); }
  // Uniform in [lo, hi]
  int64_t range(int64_t lo, int64_t hi) { return lo + int64_t(next() % uint64_t(hi - lo + 1)); }
  // True with probability percent / 100
  bool percent(int percent) { return int(next() % 100) < percent; }

 private:
  uint64_t state_;
};

inline uint64_t hash64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xFF51AFD7ED558CCDull;
  x ^= x >> 33;
  x *= 0xC4CEB9FE1A85EC53ull;
  x ^= x >> 33;
  return x;
}

// Error and message log; every error is counted, the first few are printed
class Log {
 public:
  void set_cycle(const uint64_t* cycle) { cycle_ = cycle; }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    errors_++;
    if (errors_ > kMaxPrinted) return;
    va_list args;
    va_start(args, format);
    print("ERROR", format, args);
    va_end(args);
    if (errors_ == kMaxPrinted) std::printf("[top] further errors are counted, not printed\n");
  }

  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    print("info", format, args);
    va_end(args);
  }

  uint64_t errors() const { return errors_; }

 private:
  static constexpr uint64_t kMaxPrinted = 40;

  void print(const char* kind, const char* format, va_list args) {
    char text[1024];
    std::vsnprintf(text, sizeof(text), format, args);
    std::printf("[top %s @%llu] %s\n", kind, static_cast<unsigned long long>(cycle_ ? *cycle_ : 0), text);
    std::fflush(stdout);
  }

  const uint64_t* cycle_ = nullptr;
  uint64_t errors_ = 0;
};

}  // namespace top
