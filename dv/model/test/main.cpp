// Self-test of the reference model

#include <cstdio>

#include "check.h"

void run_numeric_tests();
void run_block_tests();

int main() {
  run_numeric_tests();
  run_block_tests();
  std::printf("%d checks, %d failed\n", selftest::checks, selftest::failures);
  return selftest::failures == 0 ? 0 : 1;
}
