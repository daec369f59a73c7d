// Minimal check macros for the model self-test
#pragma once

#include <cstdint>
#include <cstdio>

namespace selftest {

inline int failures = 0;
inline int checks = 0;

template <typename A, typename B>
void check_equal(const A& got, const B& want, const char* what, const char* file, int line) {
  checks++;
  if (static_cast<long long>(got) != static_cast<long long>(want)) {
    failures++;
    std::printf("FAIL %s:%d %s: got %lld, want %lld\n", file, line, what,
                static_cast<long long>(got), static_cast<long long>(want));
  }
}

}  // namespace selftest

#define CHECK_EQ(got, want) selftest::check_equal((got), (want), #got, __FILE__, __LINE__)
#define CHECK(cond) selftest::check_equal(bool(cond), true, #cond, __FILE__, __LINE__)
