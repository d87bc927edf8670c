#include "checks.h"

#include <cstdio>
#include <vector>

namespace tb {

std::string format(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  va_list copy;
  va_copy(copy, args);
  int length = std::vsnprintf(nullptr, 0, pattern, copy);
  va_end(copy);
  std::vector<char> buffer(length > 0 ? length + 1 : 1);
  std::vsnprintf(buffer.data(), buffer.size(), pattern, args);
  va_end(args);
  return std::string(buffer.data());
}

bool Checks::check(bool ok, const std::string& what) {
  ++count_;
  if (ok) return true;
  ++failed_;
  if (first_failure_.empty()) first_failure_ = what;
  if (failed_ <= print_limit_) {
    std::printf("error: %s\n", what.c_str());
  } else if (failed_ == print_limit_ + 1) {
    std::printf("error: further failures not printed\n");
  }
  return false;
}

bool Checks::equal(uint64_t got, uint64_t want, const std::string& what) {
  return check(got == want,
               format("%s: got 0x%llx, expected 0x%llx", what.c_str(),
                      static_cast<unsigned long long>(got),
                      static_cast<unsigned long long>(want)));
}

void Checks::note_abandon(const std::string& why) { fail("abandoned: " + why); }

}  // namespace tb
