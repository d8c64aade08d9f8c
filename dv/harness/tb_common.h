// ============================================================================
// tb_common.h : shared testbench constants and failure type
// ============================================================================
#pragma once

#include <cstdint>
#include <stdexcept>
#include <string>

namespace tb {

// ----------------------------------------------------------------------------
// Geometry and rates
// ----------------------------------------------------------------------------
constexpr int NUM_PORTS   = 8;
constexpr int NUM_CLASSES = 8;

// Time is counted in thirds of a picosecond, so a 480 MHz cycle and a byte
// at either port rate are whole numbers.
constexpr uint64_t UNITS_PER_CYCLE   = 6250;
constexpr uint64_t UNITS_PER_BYTE_10 = 2400;
constexpr uint64_t UNITS_PER_BYTE_1  = 24000;

inline bool     fast_port(int port) { return port < 2; }
inline uint64_t byte_units(int port) { return fast_port(port) ? UNITS_PER_BYTE_10 : UNITS_PER_BYTE_1; }

// ----------------------------------------------------------------------------
// Failure
// ----------------------------------------------------------------------------
struct Failure : std::runtime_error {
  explicit Failure(const std::string& reason) : std::runtime_error(reason) {}
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

}  // namespace tb
