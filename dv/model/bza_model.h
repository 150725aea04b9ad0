#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <vector>

namespace bza_model {

// registers copied into a job at validation
struct Config {
  uint32_t part_len;       // PART_LEN
  uint32_t softmax_scale;  // SOFTMAX_SCALE bits
  uint64_t pool_base;
  uint32_t pool_pages;
  uint64_t scale_base;
  uint32_t kv_heads;
};

using ReadFn = std::function<void(uint64_t addr, uint8_t *dst, size_t len)>;
// true: the memory model answers this access with SLVERR or DECERR
using ErrorFn = std::function<bool(uint64_t addr, size_t len, bool is_write)>;

// byte-exact, contiguous bytes
struct Write {
  uint64_t addr;
  std::vector<uint8_t> data;
};

struct JobResult {
  uint8_t status;
  bool append_committed;
  uint32_t saturations;
  std::vector<Write> writes;  // outputs, log-sum-exp, scratch partials, appended K/V bytes, scale pairs
  // The job failed after its append had succeeded. The block may instead have failed the append
  // with the job, before the append reserved its tracker entries, which leaves no append write,
  // no saturation, a clear committed bit and the sequence's append-failed flag set.
  bool append_undecided = false;
};

struct SequenceState {
  std::array<bool, 256> append_failed{};
};

JobResult run_job(const ReadFn &read, const ErrorFn &error, const Config &cfg, const uint8_t desc[64],
                  uint16_t desc_index, SequenceState &seqs);

}  // namespace bza_model
