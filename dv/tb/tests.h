#pragma once

#include <functional>
#include <map>
#include <string>

#include "harness.h"

namespace sbk {

using TestFn = std::function<void(Harness&)>;
std::map<std::string, TestFn>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFn fn) { test_registry()[name] = fn; }
};

#define SBK_TEST_CAT2(a, b) a##b
#define SBK_TEST_CAT(a, b) SBK_TEST_CAT2(a, b)
#define SBK_TEST(name, fn) static ::sbk::TestRegistration SBK_TEST_CAT(sbk_test_, __LINE__)(name, fn)

AxiBurst line_burst(uint64_t line);
void expect(Harness& h, bool cond, const char* what);

}  // namespace sbk
