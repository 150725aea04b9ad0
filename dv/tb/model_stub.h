#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <vector>

// stand-in with the reference model's interface while dv/model has no model;
// it predicts nothing, so every check that needs it reports itself as not run
namespace bza_model {

struct Config {
  uint32_t part_len;
  uint32_t softmax_scale;
  uint64_t pool_base;
  uint32_t pool_pages;
  uint64_t scale_base;
  uint32_t kv_heads;
};

using ReadFn = std::function<void(uint64_t addr, uint8_t *dst, size_t len)>;
using ErrorFn = std::function<bool(uint64_t addr, size_t len, bool is_write)>;

struct Write {
  uint64_t addr;
  std::vector<uint8_t> data;
};

struct JobResult {
  uint8_t status;
  bool append_committed;
  uint32_t saturations;
  std::vector<Write> writes;
};

struct SequenceState {
  std::array<bool, 256> append_failed{};
};

inline JobResult run_job(const ReadFn &, const ErrorFn &, const Config &, const uint8_t *, uint16_t,
                         SequenceState &) {
  return JobResult{0, false, 0, {}};
}

}  // namespace bza_model
