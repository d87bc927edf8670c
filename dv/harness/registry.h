#pragma once

#include <map>
#include <string>

#include "bench.h"

namespace tb {

using TestFunction = void (*)(Bench& bench);

std::map<std::string, TestFunction>& registry();

struct Registration {
  Registration(const char* name, TestFunction function) { registry()[name] = function; }
};

}  // namespace tb

#define TB_TEST(name)                                                   \
  static void test_##name(tb::Bench& bench);                            \
  static tb::Registration registration_##name(#name, test_##name);     \
  static void test_##name(tb::Bench& bench)
