// ============================================================================
// tb_main.cpp : top-level test runner
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

using namespace tb;

static const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+' && !std::strncmp(argv[i] + 1, name, length) && argv[i][1 + length] == '=')
      return argv[i] + 2 + length;
  return nullptr;
}

int main(int argc, char** argv) {
  Options options;
  if (const char* value = plusarg(argc, argv, "test")) options.test = value;
  if (const char* value = plusarg(argc, argv, "seed")) options.seed = std::strtoull(value, nullptr, 0);
  if (const char* value = plusarg(argc, argv, "max_cycles")) options.max_cycles = std::strtoull(value, nullptr, 0);
  if (const char* value = plusarg(argc, argv, "out")) options.out_dir = value;
  if (const char* value = plusarg(argc, argv, "cases")) options.cases_dir = value;
  if (const char* value = plusarg(argc, argv, "variant")) options.variant = value;
  if (plusarg(argc, argv, "nopcap")) options.pcap = false;
  if (plusarg(argc, argv, "trace")) options.trace = true;
  if (plusarg(argc, argv, "store_and_forward")) options.store_only = true;
  if (plusarg(argc, argv, "tx_unpaced")) options.tx_unpaced = true;
  if (const char* value = plusarg(argc, argv, "length")) options.length = std::strtoull(value, nullptr, 0);

  const TestInfo* selected = nullptr;
  for (const TestInfo& info : test_list())
    if (options.test == info.name) selected = &info;
  if (!selected) {
    std::printf("tests:");
    for (const TestInfo& info : test_list()) std::printf(" %s", info.name);
    std::printf("\nTEST FAILED: unknown test '%s'\n", options.test.c_str());
    return 2;
  }
  if (!options.max_cycles) options.max_cycles = selected->max_cycles;

  std::printf("test %s, build %s, seed %llu, watchdog %llu cycles\n", selected->name, options.variant.c_str(),
              (unsigned long long)options.seed, (unsigned long long)options.max_cycles);
  std::fflush(stdout);

  int status = 0;
  try {
    Env env(options, argc, argv);
    try {
      selected->run(env);
    } catch (const Failure& failure) {
      std::printf("cycle %llu\nTEST FAILED: %s\n", (unsigned long long)env.cycle, failure.what());
      status = 1;
    }
  } catch (const Failure& failure) {
    std::printf("TEST FAILED: %s\n", failure.what());
    status = 1;
  }
  if (!status) std::printf("TEST PASSED\n");
  std::fflush(stdout);
  return status;
}
