// Simulation time at which the test runner's wall-clock limit stopped a unit test

#include <verilated.h>

#include <csignal>
#include <cstdio>
#include <unistd.h>

namespace {

void report_wall_limit(int signal_number) {
  char line[96];
  VerilatedContext* context = Verilated::threadContextp();
  unsigned long long time = context ? context->time() : 0;
  int precision = context ? context->timeprecision() : 0;
  int length = std::snprintf(line, sizeof line, "stopped by signal %d at simulation time %llue%d s\n", signal_number,
                             time, precision);
  if (length > 0) {
    [[maybe_unused]] ssize_t written = write(STDERR_FILENO, line, size_t(length));
  }
  _exit(128 + signal_number);
}

const bool installed = std::signal(SIGTERM, report_wall_limit) != SIG_ERR;

}  // namespace
