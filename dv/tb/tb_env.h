#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>

namespace sbk {

// thrown by fail() once a run has stop_after errors, so that no failing run goes on
struct StopRun {};

class Env {
 public:
  uint64_t cycle = 0;
  bool in_reset = false;
  int verbose = 0;
  std::mt19937_64 rng;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    char buf[1024];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    failures++;
    if (failures <= max_printed) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, buf);
    if (failures == max_printed) printf("ERROR further errors not printed\n");
    if (first_error.empty()) first_error = buf;
    if (failures >= stop_after) {
      printf("ERROR stopping after %d errors\n", failures);
      throw StopRun{};
    }
  }

  // an error that ends the run at once, whatever the count
  void fatal(const char* what) {
    stop_after = failures + 1;
    fail("%s", what);
  }

  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (!verbose) return;
    va_list ap;
    va_start(ap, fmt);
    printf("[%llu] ", (unsigned long long)cycle);
    vprintf(fmt, ap);
    printf("\n");
    va_end(ap);
  }

  uint64_t rand_range(uint64_t lo, uint64_t hi) { return lo + rng() % (hi - lo + 1); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && std::uniform_real_distribution<double>(0, 1)(rng) < p); }

  int failures = 0;
  std::string first_error;
  int max_printed = 40;
  int stop_after = 10;
};

inline uint64_t env_rand(Env& env, uint64_t n) { return env.rng() % n; }

}  // namespace sbk
