// DPI glue of the square root test: operands, expected rx8 from the model, error statistics

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "../../model/cbf_model.h"

namespace {

constexpr int kMaxRow = 4095;
constexpr uint64_t kOperandLimit = (uint64_t(1) << 40) - (uint64_t(1) << 20);
constexpr double kBiasLimit = 1.0 / 512;
constexpr double kErrorLimit = 1.0 / 128;

// Scales swept over every row and offset: smallest, 1, 4, 8 and the largest code
const uint32_t kScales[] = {1, 4096, 16384, 32768, 65535};

struct Operand {
  uint64_t x;
  uint32_t expected;
  double exact;  // receive delay in samples, or negative when only X is known
  int group;     // index into kScales, or -1
};

struct Stats {
  double sum = 0;
  double max_abs = 0;
  long count = 0;
  void add(double error) {
    sum += error;
    max_abs = std::max(max_abs, std::fabs(error));
    count++;
  }
  double bias() const { return count ? sum / double(count) : 0; }
};

std::vector<Operand> operands;
size_t next_operand = 0;
std::deque<size_t> in_flight;
long mismatches = 0;
long results = 0;
Stats geometric[sizeof(kScales) / sizeof(kScales[0])];
Stats geometric_all;
Stats against_x;

uint32_t contract_rx8(uint64_t x) { return uint32_t((cbf::isqrt(4 * x) + 1) >> 1); }

void add_raw(uint64_t x) { operands.push_back({x, contract_rx8(x), -1.0, -1}); }

}  // namespace

extern "C" void sqrt_init(int seed) {
  std::mt19937_64 rng(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 1);

  // Every row and |D| for each scale, through the model's own table. |D| counts half
  // pitches, so the odd entries are those of the half-pitch grid's columns between
  // elements.
  for (size_t s = 0; s < sizeof(kScales) / sizeof(kScales[0]); s++) {
    cbf::EnsembleParams p{};
    p.k = kScales[s];
    p.fnum = 16;
    p.pitch = 1;
    cbf::Derived d = cbf::derive(p, 128);
    double k = double(kScales[s]) / 4096.0;
    for (int r = 0; r <= kMaxRow; r++) {
      for (int D = 0; D <= cbf::kMaxOffset; D++) {
        uint64_t x = ((uint64_t(r) * uint64_t(r)) << 14) + d.dsq[D];
        double lateral = double(D) / 2.0 * k;
        double exact = std::sqrt(double(r) * double(r) / 4.0 + lateral * lateral);
        operands.push_back({x, cbf::rx8(d, r, D), exact, int(s)});
      }
    }
  }

  // Small operands, rounding boundaries and the top of the range
  for (uint64_t x = 0; x < 4096; x++) add_raw(x);
  for (int i = 0; i < 20000; i++) {
    uint64_t n = rng() % (uint64_t(1) << 20);
    for (uint64_t x : {n * n, n * n + n, n * n + n + 1, n * n + 2 * n}) {
      if (x <= kOperandLimit) add_raw(x);
    }
  }
  add_raw(kOperandLimit);
  add_raw(kOperandLimit - 1);

  // Uniform over the whole operand range, then uniform in bit length
  for (int i = 0; i < 200000; i++) add_raw(rng() % (kOperandLimit + 1));
  for (int i = 0; i < 100000; i++) {
    int bits = int(rng() % 41);
    uint64_t x = bits == 0 ? 0 : (rng() & ((uint64_t(1) << bits) - 1));
    add_raw(std::min(x, kOperandLimit));
  }

  std::shuffle(operands.begin() + long(operands.size() / 2), operands.end(), rng);
  std::printf("delay_sqrt: %zu operands\n", operands.size());
}

extern "C" int sqrt_next(long long* x) {
  if (next_operand >= operands.size()) return 0;
  in_flight.push_back(next_operand);
  *x = (long long)operands[next_operand].x;
  next_operand++;
  return 1;
}

extern "C" void sqrt_result(int rx) {
  if (in_flight.empty()) {
    if (mismatches++ < 10) std::printf("ERROR: result %d with no operand in flight\n", rx);
    return;
  }
  const Operand& op = operands[in_flight.front()];
  in_flight.pop_front();
  results++;
  if (uint32_t(rx) != op.expected) {
    if (mismatches < 10) {
      std::printf("ERROR: X = %llu: rx8 %u, expected %u\n", (unsigned long long)op.x, unsigned(rx),
                  op.expected);
    }
    mismatches++;
  }
  against_x.add((double(uint32_t(rx)) - std::sqrt(double(op.x))) / 256.0);
  if (op.group >= 0) {
    double error = double(uint32_t(rx)) / 256.0 - op.exact;
    geometric[op.group].add(error);
    geometric_all.add(error);
  }
}

extern "C" int sqrt_finish() {
  int failures = 0;
  if (next_operand != operands.size() || !in_flight.empty() || results != long(operands.size())) {
    std::printf("ERROR: %ld results for %zu operands, %zu still in flight\n", results, operands.size(),
                in_flight.size());
    failures++;
  }
  if (mismatches != 0) {
    std::printf("ERROR: %ld of %ld results differ from the contract\n", mismatches, results);
    failures++;
  }

  // Error of rx8 / 256 against the exact square root, in samples
  auto report = [&](const char* what, const Stats& s) {
    std::printf("delay_sqrt: %-28s n=%8ld bias %+.3e max %.3e (limits %.3e, %.3e)\n", what, s.count,
                s.bias(), s.max_abs, kBiasLimit, kErrorLimit);
    if (std::fabs(s.bias()) > kBiasLimit || s.max_abs > kErrorLimit) {
      std::printf("ERROR: %s outside the accuracy limits\n", what);
      failures++;
    }
  };
  for (size_t s = 0; s < sizeof(kScales) / sizeof(kScales[0]); s++) {
    char label[64];
    std::snprintf(label, sizeof(label), "rows x |D|, k code %u", kScales[s]);
    report(label, geometric[s]);
  }
  report("rows x |D|, all scales", geometric_all);
  report("sqrt(X), every operand", against_x);
  std::printf("delay_sqrt: %ld results, %ld mismatches\n", results, mismatches);
  return failures;
}
