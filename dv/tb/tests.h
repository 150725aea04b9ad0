#pragma once

#include <cinttypes>
#include <vector>

#include "bench.h"
#include "fp.h"
#include "registry.h"
#include "workload.h"

namespace tb {

constexpr uint64_t kJobTimeout = 400000;

// a bench, its test data and the driver configured for them
struct Env {
  explicit Env(uint64_t seed, uint32_t heads = 1) : bench(seed), work(bench, heads) {
    bench.sw.cfg = work.config();
  }

  void start(bool enable = true) {
    bench.reset();
    bench.sw.init(enable);
  }

  void finish() { bench.finish(); }

  Bench bench;
  Workload work;
};

inline Expect expect_status(std::initializer_list<uint8_t> statuses, bool reads_kv = true) {
  Expect expect;
  expect.status = statuses;
  expect.reads_kv = reads_kv;
  return expect;
}

inline Expect expect_ok() { return expect_status({kOk}); }

// the first-error log names this job and status, and an address in [lo, hi] when given
void check_first_error(Bench &bench, uint8_t status, uint16_t index, uint64_t lo = 1, uint64_t hi = 0);
void check_counter(Bench &bench, int counter, uint32_t want, const char *name);
uint64_t read_bursts_in(const Bench &bench, uint64_t lo, uint64_t hi);
void heavy_backpressure(Bench &bench);
// reset in mid-traffic, a STATUS read in the first cycle after it, and the state after reset
void reset_and_check(Bench &bench);

}  // namespace tb
