#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "loop_engine.h"

namespace loopsky {

std::vector<std::string> vector_cases();
bool is_vector_case(const std::string& name);
int run_vector_case(const std::string& name, Engine& engine, uint64_t seed);

}  // namespace loopsky
