#pragma once

#include <string>
#include <vector>

namespace loopsky {

std::vector<std::string> vector_cases();
bool is_vector_case(const std::string& name);
int run_vector_case(const std::string& name, uint64_t seed);

}  // namespace loopsky
