// ============================================================================
// tb_tests.h : top-level test registry
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestInfo {
  const char* name;
  uint64_t    max_cycles;
  void (*run)(Env& env);
};

const std::vector<TestInfo>& test_list();

}  // namespace tb
