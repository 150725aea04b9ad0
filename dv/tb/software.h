#pragma once

#include <cstdint>
#include <set>
#include <vector>

#include "job.h"
#include "scoreboard.h"

namespace tb {

class Bench;

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kDescBaseLo = 0x010;
constexpr uint16_t kDescBaseHi = 0x014;
constexpr uint16_t kDescSize = 0x018;
constexpr uint16_t kDescProd = 0x01C;
constexpr uint16_t kDescCons = 0x020;
constexpr uint16_t kCplBaseLo = 0x030;
constexpr uint16_t kCplBaseHi = 0x034;
constexpr uint16_t kCplSize = 0x038;
constexpr uint16_t kCplProd = 0x03C;
constexpr uint16_t kCplCons = 0x040;
constexpr uint16_t kIrqStatus = 0x050;
constexpr uint16_t kIrqEnable = 0x054;
constexpr uint16_t kIrqCoalCount = 0x058;
constexpr uint16_t kIrqCoalTimer = 0x05C;
constexpr uint16_t kPartLen = 0x060;
constexpr uint16_t kSoftmaxScale = 0x064;
constexpr uint16_t kPoolBaseLo = 0x068;
constexpr uint16_t kPoolBaseHi = 0x06C;
constexpr uint16_t kPoolPages = 0x070;
constexpr uint16_t kScaleBaseLo = 0x074;
constexpr uint16_t kScaleBaseHi = 0x078;
constexpr uint16_t kKvHeads = 0x07C;
constexpr uint16_t kAbort = 0x080;
constexpr uint16_t kSeqClear = 0x084;
constexpr uint16_t kErrCode = 0x100;
constexpr uint16_t kErrDesc = 0x104;
constexpr uint16_t kErrAddrLo = 0x108;
constexpr uint16_t kErrAddrHi = 0x10C;
constexpr uint16_t kErrClear = 0x110;
constexpr uint16_t kCounters = 0x200;
constexpr uint16_t kSeqFailed = 0x300;
constexpr uint16_t kJobStatus = 0x400;

constexpr uint32_t kIdValue = 0x425A4131;
constexpr uint32_t kEnable = 1u << 0;
constexpr uint32_t kRingReset = 1u << 1;
constexpr uint32_t kIdle = 1u << 0;
constexpr uint32_t kIrqCompletion = 1u << 0;
constexpr uint32_t kIrqJobError = 1u << 1;
constexpr uint32_t kIrqRingError = 1u << 2;

enum Counter {
  kJobsDone = 0,
  kJobsFailed = 1,
  kKvTokens = 2,
  kBusyCycles = 3,
  kSaturations = 4,
  kReadErrors = 5,
  kWriteErrors = 6,
  kAborts = 7,
};

inline uint16_t counter(int index) { return static_cast<uint16_t>(kCounters + 4 * index); }
}  // namespace reg

struct Rings {
  uint64_t desc_base = 0x2'1000'0000ull;
  int desc_log2 = 8;
  uint64_t cpl_base = 0x2'2000'0000ull;
  int cpl_log2 = 8;
};

enum class Consume { Poll, Interrupt, Hold };

class Software {
 public:
  explicit Software(Bench &bench);

  Config cfg{};   // shadow of the configuration registers
  Rings rings;
  Consume mode = Consume::Poll;
  int consume_batch = 1;     // records consumed before CPL_CONS is written
  uint32_t poll_interval = 4;
  uint32_t irq_enable = reg::kIrqCompletion | reg::kIrqJobError | reg::kIrqRingError;
  uint32_t coal_count = 1;
  uint32_t coal_timer = 0;

  // ring registers, configuration, interrupt setup, then ENABLE
  void init(bool enable = true);
  void configure(const Config &config);
  void enable(bool on);

  // writes the descriptor into the ring; the doorbell announces it
  uint16_t submit(const Descriptor &desc, const Expect &expect = {});
  void doorbell();
  uint16_t run(const Descriptor &desc, const Expect &expect = {});

  // until every job has its record and every record is consumed
  void wait_done(uint64_t timeout);
  void consume_now();

  void abort(uint16_t index);
  void seq_clear(uint8_t seq);
  void ring_reset();
  void on_block_reset();
  void on_cycle();
  void lost_record(uint16_t index) { lost_.insert(index); }

  uint16_t prod() const { return prod_; }
  uint16_t cons() const { return cons_; }
  std::vector<Record> consumed;
  std::vector<uint64_t> irq_rises;     // cycles in which irq went high
  std::vector<uint32_t> irq_statuses;  // IRQ_STATUS seen by the handler

 private:
  void write_cons();

  Bench &bench_;
  uint16_t prod_ = 0;
  uint16_t cons_ = 0;
  uint16_t cons_written_ = 0;
  uint16_t hw_cons_ = 0;
  int unreported_ = 0;
  bool irq_last_ = false;
  bool running_ = false;   // rings programmed and the completion ring cleared
  uint64_t handler_read_ = 0;
  uint64_t handler_write_ = 0;
  std::set<uint16_t> lost_;
};

}  // namespace tb
