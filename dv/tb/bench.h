#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "axi_mem.h"
#include "axil.h"
#include "fetch_account.h"
#include "memory.h"
#include "report.h"
#include "rng.h"
#include "scoreboard.h"
#include "software.h"

#ifndef BZA_ROWS
#define BZA_ROWS 32
#endif

class VerilatedContext;
class VerilatedFstC;
class Vbza_top;

namespace tb {

struct BenchOptions {
  bool trace = false;
  std::string trace_path = "build/tb/wave.fst";
  std::string numerics_dir = "build/tb/numerics";
  int argc = 0;
  const char **argv = nullptr;
  std::string test_name = "test";
};

extern BenchOptions bench_options;

class Bench {
 public:
  explicit Bench(uint64_t seed);
  ~Bench();
  Bench(const Bench &) = delete;
  Bench &operator=(const Bench &) = delete;

  static constexpr int rows() { return BZA_ROWS; }

  // A coverage build writes one data file per test. A test that never builds a model,
  // such as a check of the memory model alone, writes an empty one.
  static int built() { return built_; }
  static void write_empty_coverage();
  uint64_t cycle() const { return cycle_; }
  bool in_reset() const { return !rst_n_; }
  bool irq() const { return irq_; }

  void tick(uint64_t count = 1);
  void set_reset(bool asserted);
  // reset held for the given cycles, then released
  void reset(int cycles = 16);

  // runs until pred holds; a timeout stops the test
  void wait(const std::function<bool()> &pred, uint64_t timeout, const char *what);

  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  uint64_t register_timeout = 2000;

  // test data goes to the block's memory and the model's alike
  void poke(uint64_t addr, const void *data, size_t len);
  void poke32(uint64_t addr, uint32_t value);
  void poke16(uint64_t addr, uint16_t value);
  void fill(uint64_t addr, size_t len, uint8_t value);

  // end of test: scoreboard checks and a quiet memory system
  void finish();

  Rng rng;
  Memory mem;
  Memory ref;
  AxiMemory axi;
  AxilDriver regs;
  Scoreboard sb;
  Software sw;
  FetchReports fetch_reports;
  std::function<void()> on_cycle;

 private:
  void edge();

  std::unique_ptr<VerilatedContext> context_;
  static int built_;
  std::unique_ptr<Vbza_top> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedFstC> trace_;
#endif
  std::array<ReadPortIn, kReadPorts> read_in_{};
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool irq_ = false;
  bool reset_seen_ = false;
  bool reset_output_reported_ = false;
  int assert_errors_ = 0;
};

}  // namespace tb
