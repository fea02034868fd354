#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "log.h"
#include "testbench.h"

namespace kb {

struct TestContext {
  TestOptions options;
  Log log;

  // value of +name=value, or fallback
  std::string plusarg(const std::string& name, const std::string& fallback = "") const;
  uint64_t plusarg_number(const std::string& name, uint64_t fallback) const;
};

using TestBody = void (*)(TestContext&);

struct TestCase {
  std::string name;
  std::string groups;
  TestBody body;
};

std::vector<TestCase>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, const char* groups, TestBody body) {
    test_registry().push_back({name, groups, body});
  }
};

}  // namespace kb

// groups: a space-separated list out of ci, long, perf
#define KB_TEST(name, groups)                                                 \
  static void test_##name(kb::TestContext& context);                          \
  static kb::TestRegistrar registrar_##name(#name, groups, &test_##name);     \
  static void test_##name(kb::TestContext& context)
