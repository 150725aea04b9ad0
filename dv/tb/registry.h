#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace tb {

struct TestInfo {
  std::string name;
  std::function<void(uint64_t seed)> body;
  uint64_t seed;
  int min_rows;
};

std::vector<TestInfo> &registry();

struct Registrar {
  Registrar(const char *name, std::function<void(uint64_t)> body, uint64_t seed, int min_rows = 8) {
    registry().push_back(TestInfo{name, std::move(body), seed, min_rows});
  }
};

}  // namespace tb

#define TB_CONCAT_(a, b) a##b
#define TB_CONCAT(a, b) TB_CONCAT_(a, b)

// a test body with its fixed seed; min_rows is the smallest ROWS build it fits
#define TB_TEST(name, fixed_seed, min_rows)                                               \
  static void name(uint64_t);                                                             \
  static const ::tb::Registrar TB_CONCAT(registrar_, name)(#name, name, fixed_seed, min_rows); \
  static void name(uint64_t seed)

#define TB_VARIANT(name, fixed_seed, min_rows, ...) \
  static const ::tb::Registrar TB_CONCAT(registrar_, name)(#name, __VA_ARGS__, fixed_seed, min_rows)
