#pragma once

#include <cstdint>
#include <string>

namespace tb {

// functional cover points, summed over the suite by the test runner
void cover(const std::string& point);
void print_cover();

}  // namespace tb
