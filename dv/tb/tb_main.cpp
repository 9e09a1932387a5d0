#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

using namespace sbk;

namespace sbk {

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> tests;
  return tests;
}

AxiBurst line_burst(uint64_t line) {
  AxiBurst b;
  b.addr = line << 6;
  b.len = 3;
  b.size = 4;
  b.burst = kIncr;
  return b;
}

void expect(Harness& h, bool cond, const char* what) {
  if (!cond) h.env.fail("%s", what);
}

}  // namespace sbk

static const char* plusarg(int argc, char** argv, const char* name) {
  const size_t n = strlen(name);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, n) && argv[i][n + 1] == '=') return argv[i] + n + 2;
  return nullptr;
}

int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  const char* name = plusarg(argc, argv, "test");
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* verbose = plusarg(argc, argv, "verbose");
  if (!name || !test_registry().count(name)) {
    printf("usage: %s +test=NAME [+seed=N] [+verilator+rand+reset+2]\ntests:", argv[0]);
    for (auto& kv : test_registry()) printf(" %s", kv.first.c_str());
    printf("\n");
    return 2;
  }
  const uint64_t seed = seed_arg ? strtoull(seed_arg, nullptr, 0) : 1;
  Harness h(argc, argv, seed);
  if (verbose) h.env.verbose = atoi(verbose);
  if (const char* m = plusarg(argc, argv, "max_errors")) h.env.max_printed = atoi(m);
  if (const char* m = plusarg(argc, argv, "stop_after")) h.env.stop_after = std::max(1, atoi(m));
  if (const char* m = plusarg(argc, argv, "cycle_limit")) h.cycle_limit = strtoull(m, nullptr, 0);
  if (const char* c = plusarg(argc, argv, "coverage")) h.coverage_file = c;
  if (const char* m = plusarg(argc, argv, "progress")) h.progress_interval = strtoull(m, nullptr, 0);
  h.check_first_reset_cycle = strstr(name, "reset") != nullptr;
  printf("test %s, seed %" PRIu64 ", build: %s\n", name, seed, h.build.name().c_str());
  try {
    if (h.reset(8)) test_registry()[name](h);
    if (!h.failed() && h.busy()) h.env.fail("test ended with transactions outstanding");
  } catch (const StopRun&) {
  }
  printf("%s\n", h.status_line().c_str());
  if (h.failed()) {
    printf("TEST %s FAILED (%d errors; first: %s)\n", name, h.env.failures, h.env.first_error.c_str());
    return 1;
  }
  printf("TEST %s PASSED\n", name);
  return 0;
}
