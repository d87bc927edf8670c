#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <ctime>
#include <string>

#include "bench.h"
#include "cover.h"
#include "registry.h"
#include "verilated.h"

namespace tb {

std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

}  // namespace tb

namespace {

std::string plusarg(int argc, char** argv, const char* name) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) {
      return argv[i] + prefix.size();
    }
  }
  return "";
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = plusarg(argc, argv, "test");
  std::string seed_text = plusarg(argc, argv, "seed");
  uint64_t seed = seed_text.empty() ? 1 : std::strtoull(seed_text.c_str(), nullptr, 0);

  if (name.empty() || name == "list") {
    for (const auto& test : tb::registry()) std::printf("%s\n", test.first.c_str());
    return name.empty() ? 2 : 0;
  }
  auto found = tb::registry().find(name);
  if (found == tb::registry().end()) {
    std::printf("error: no test named %s\n%s: 0 checks, 1 failed\n", name.c_str(), name.c_str());
    return 2;
  }

  tb::Bench bench(seed, argc, argv);
  std::printf("test %s seed %llu\n", name.c_str(), (unsigned long long)seed);
  try {
    found->second(bench);
  } catch (const tb::Abandon& reason) {
    bench.checks.note_abandon(reason.what());
  } catch (const std::exception& reason) {
    bench.checks.note_abandon(std::string("exception: ") + reason.what());
  }
  bool ok = bench.checks.failed() == 0 && bench.checks.count() > 0;
  if (bench.checks.count() == 0) std::printf("error: the test made no checks\n");
  tb::print_cover();
  std::printf("cycles %llu\n", (unsigned long long)bench.cycle());
  std::printf("processor time %.1f s\n", double(std::clock()) / CLOCKS_PER_SEC);
  std::printf("%s: %llu checks, %llu failed\n", name.c_str(),
              (unsigned long long)bench.checks.count(),
              (unsigned long long)(bench.checks.failed() + (bench.checks.count() == 0)));
  return ok ? 0 : 1;
}
