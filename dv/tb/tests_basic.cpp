#include <cmath>

#include "tests.h"

namespace tb {

void check_first_error(Bench &bench, uint8_t status, uint16_t index, uint64_t lo, uint64_t hi) {
  const uint32_t code = bench.read(reg::kErrCode);
  const uint32_t desc = bench.read(reg::kErrDesc);
  const uint64_t addr = bench.read(reg::kErrAddrLo) | (uint64_t{bench.read(reg::kErrAddrHi)} << 32);
  TB_CHECK(code == status, "ERR_CODE %u, expected %u (%s)", code, status, status_name(status));
  TB_CHECK(desc == index, "ERR_DESC %u, expected %u", desc, index);
  if (lo <= hi)
    TB_CHECK(addr >= lo && addr <= hi, "ERR_ADDR 0x%" PRIx64 ", expected within [0x%" PRIx64 ", 0x%" PRIx64 "]",
             addr, lo, hi);
}

void check_counter(Bench &bench, int counter, uint32_t want, const char *name) {
  const uint32_t got = bench.read(reg::counter(counter));
  TB_CHECK(got == want, "counter %s is %u, expected %u", name, got, want);
}

uint64_t read_bursts_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) count++;
  return count;
}

void heavy_backpressure(Bench &bench) {
  AxiConfig &config = bench.axi.config;
  config.r_stall = 0.3;
  config.ar_stall = 0.3;
  config.aw_stall = 0.3;
  config.w_stall = 0.3;
  config.b_stall = 0.3;
  config.interleave = 0.8;
  bench.regs.ready_stall = 0.3;
  bench.regs.data_skew_max = 3;
}

namespace {

struct RegisterValue {
  uint16_t addr;
  uint32_t value;
  const char *name;
};

void check_reset_values(Bench &bench) {
  const RegisterValue values[] = {
      {reg::kId, reg::kIdValue, "ID"},
      {reg::kCtrl, 0, "CTRL"},
      {reg::kStatus, 1, "STATUS"},
      {reg::kDescBaseLo, 0, "DESC_BASE_LO"},
      {reg::kDescBaseHi, 0, "DESC_BASE_HI"},
      {reg::kDescSize, 1, "DESC_SIZE"},
      {reg::kDescProd, 0, "DESC_PROD"},
      {reg::kDescCons, 0, "DESC_CONS"},
      {reg::kCplBaseLo, 0, "CPL_BASE_LO"},
      {reg::kCplBaseHi, 0, "CPL_BASE_HI"},
      {reg::kCplSize, 1, "CPL_SIZE"},
      {reg::kCplProd, 0, "CPL_PROD"},
      {reg::kCplCons, 0, "CPL_CONS"},
      {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},
      {reg::kIrqCoalCount, 1, "IRQ_COAL_COUNT"},
      {reg::kIrqCoalTimer, 0, "IRQ_COAL_TIMER"},
      {reg::kPartLen, 4096, "PART_LEN"},
      {reg::kSoftmaxScale, kDefaultSoftmaxScale, "SOFTMAX_SCALE"},
      {reg::kPoolBaseLo, 0, "POOL_BASE_LO"},
      {reg::kPoolBaseHi, 0, "POOL_BASE_HI"},
      {reg::kPoolPages, 0, "POOL_PAGES"},
      {reg::kScaleBaseLo, 0, "SCALE_BASE_LO"},
      {reg::kScaleBaseHi, 0, "SCALE_BASE_HI"},
      {reg::kKvHeads, 1, "KV_HEADS"},
      {reg::kAbort, 0, "ABORT"},
      {reg::kSeqClear, 0, "SEQ_CLEAR"},
      {reg::kErrCode, 0, "ERR_CODE"},
      {reg::kErrDesc, 0, "ERR_DESC"},
      {reg::kErrAddrLo, 0, "ERR_ADDR_LO"},
      {reg::kErrAddrHi, 0, "ERR_ADDR_HI"},
      {reg::kErrClear, 0, "ERR_CLEAR"},
  };
  for (const auto &entry : values) {
    const uint32_t got = bench.read(entry.addr);
    TB_CHECK(got == entry.value, "%s reads 0x%08x after reset, expected 0x%08x", entry.name, got, entry.value);
  }
  for (int i = 0; i < 8; i++) {
    const uint32_t counter = bench.read(reg::counter(i));
    TB_CHECK(counter == 0, "counter %d reads %u after reset", i, counter);
    const uint32_t failed = bench.read(static_cast<uint16_t>(reg::kSeqFailed + 4 * i));
    TB_CHECK(failed == 0, "SEQ_FAILED%d reads 0x%08x after reset", i, failed);
  }
  for (int i = 0; i < 64; i++) {
    const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
    TB_CHECK(entry == 0, "JOB_STATUS%d reads 0x%08x after reset", i, entry);
  }
  for (uint16_t addr : {0x00C, 0x024, 0x02C, 0x044, 0x04C, 0x088, 0x0FC, 0x114, 0x1FC, 0x220, 0x2FC, 0x320,
                        0x3FC, 0x500, 0x800, 0xFFC}) {
    const uint32_t got = bench.read(addr);
    TB_CHECK(got == 0, "unlisted address 0x%03x reads 0x%08x", addr, got);
  }
  TB_CHECK(!bench.irq(), "irq high after reset");
}

}  // namespace

TB_TEST(reg_reset_values, 0x5EED0101, 8) {
  Env env(seed);
  env.bench.reset();
  check_reset_values(env.bench);
  env.finish();
}

TB_TEST(reg_readback, 0x5EED0102, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.reset();

  auto expect_reg = [&](uint16_t addr, uint32_t want, const char *what) {
    const uint32_t got = bench.read(addr);
    TB_CHECK(got == want, "%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
  };

  // read-write fields and their ignored bits
  bench.write(reg::kDescBaseLo, 0x12345678);
  expect_reg(reg::kDescBaseLo, 0x12345640, "DESC_BASE_LO bits 5:0");
  bench.write(reg::kDescBaseHi, 0x9ABCDEF0);
  expect_reg(reg::kDescBaseHi, 0x9ABCDEF0, "DESC_BASE_HI");
  bench.write(reg::kCplBaseLo, 0x00ABCD40);
  expect_reg(reg::kCplBaseLo, 0x00ABCD40, "CPL_BASE_LO");
  bench.write(reg::kCplBaseHi, 0x13);
  expect_reg(reg::kCplBaseHi, 0x13, "CPL_BASE_HI");
  bench.write(reg::kPoolBaseLo, 0x12345FFF);
  expect_reg(reg::kPoolBaseLo, 0x12345800, "POOL_BASE_LO bits 10:0");
  bench.write(reg::kPoolBaseHi, 0x7);
  expect_reg(reg::kPoolBaseHi, 0x7, "POOL_BASE_HI");
  bench.write(reg::kPoolPages, 0x00123456);
  expect_reg(reg::kPoolPages, 0x00123456, "POOL_PAGES");
  bench.write(reg::kScaleBaseLo, 0x8000FFC0);
  expect_reg(reg::kScaleBaseLo, 0x8000FFC0, "SCALE_BASE_LO");
  bench.write(reg::kScaleBaseHi, 0x2);
  expect_reg(reg::kScaleBaseHi, 0x2, "SCALE_BASE_HI");
  bench.write(reg::kIrqEnable, 0x7);
  expect_reg(reg::kIrqEnable, 0x7, "IRQ_ENABLE");
  bench.write(reg::kIrqEnable, 0);
  bench.write(reg::kIrqCoalCount, 0xBEEF);
  expect_reg(reg::kIrqCoalCount, 0xBEEF, "IRQ_COAL_COUNT");
  bench.write(reg::kIrqCoalTimer, 0xABCDEF);
  expect_reg(reg::kIrqCoalTimer, 0xABCDEF, "IRQ_COAL_TIMER");

  // ring sizes accept 1 to 15
  bench.write(reg::kDescSize, 5);
  expect_reg(reg::kDescSize, 5, "DESC_SIZE 5");
  bench.write(reg::kDescSize, 0);
  expect_reg(reg::kDescSize, 5, "DESC_SIZE 0 ignored");
  bench.write(reg::kDescSize, 16);
  expect_reg(reg::kDescSize, 5, "DESC_SIZE 16 ignored");
  bench.write(reg::kDescSize, 15);
  expect_reg(reg::kDescSize, 15, "DESC_SIZE 15");
  bench.write(reg::kCplSize, 15);
  expect_reg(reg::kCplSize, 15, "CPL_SIZE 15");
  bench.write(reg::kCplSize, 0);
  expect_reg(reg::kCplSize, 15, "CPL_SIZE 0 ignored");

  // partition length: multiples of 16 from 16 to 131072
  bench.write(reg::kPartLen, 16);
  expect_reg(reg::kPartLen, 16, "PART_LEN 16");
  bench.write(reg::kPartLen, 131072);
  expect_reg(reg::kPartLen, 131072, "PART_LEN 131072");
  for (uint32_t bad : {0u, 8u, 17u, 131088u, 0x80000000u}) {
    bench.write(reg::kPartLen, bad);
    expect_reg(reg::kPartLen, 131072, "invalid PART_LEN ignored");
  }

  // KV head count 1 to 255
  bench.write(reg::kKvHeads, 3);
  expect_reg(reg::kKvHeads, 3, "KV_HEADS 3");
  bench.write(reg::kKvHeads, 0);
  expect_reg(reg::kKvHeads, 3, "KV_HEADS 0 ignored");
  bench.write(reg::kKvHeads, 255);
  expect_reg(reg::kKvHeads, 255, "KV_HEADS 255");

  // byte strobes
  bench.write(reg::kSoftmaxScale, 0x3F800000);
  expect_reg(reg::kSoftmaxScale, 0x3F800000, "SOFTMAX_SCALE");
  bench.write(reg::kSoftmaxScale, 0xAABBCCDD, 0x5);
  expect_reg(reg::kSoftmaxScale, 0x3FBB00DD, "SOFTMAX_SCALE with strobes 0101");
  bench.write(reg::kPoolPages, 0xFFFFFFFF, 0x2);
  expect_reg(reg::kPoolPages, 0x0012FF56, "POOL_PAGES with strobes 0010");

  // read-only and write-only registers
  bench.write(reg::kId, 0);
  expect_reg(reg::kId, reg::kIdValue, "ID is read-only");
  bench.write(reg::kStatus, 0);
  expect_reg(reg::kStatus, 1, "STATUS is read-only");
  bench.write(reg::kCplProd, 9);
  expect_reg(reg::kCplProd, 0, "CPL_PROD is read-only");
  bench.write(reg::kDescCons, 9);
  expect_reg(reg::kDescCons, 0, "DESC_CONS is read-only");
  bench.write(reg::kSeqClear, 3);
  expect_reg(reg::kSeqClear, 0, "SEQ_CLEAR reads zero");
  bench.write(reg::kErrClear, 1);
  expect_reg(reg::kErrClear, 0, "ERR_CLEAR reads zero");
  bench.write(0x0FC, 0xFFFFFFFF);
  expect_reg(0x0FC, 0, "unlisted address ignores writes");

  // ring registers are frozen while ENABLE is set
  bench.write(reg::kCtrl, reg::kEnable);
  expect_reg(reg::kCtrl, reg::kEnable, "CTRL.ENABLE");
  bench.write(reg::kDescBaseLo, 0x40000);
  expect_reg(reg::kDescBaseLo, 0x12345640, "DESC_BASE_LO frozen while enabled");
  bench.write(reg::kDescSize, 3);
  expect_reg(reg::kDescSize, 15, "DESC_SIZE frozen while enabled");
  bench.write(reg::kCplBaseLo, 0x40000);
  expect_reg(reg::kCplBaseLo, 0x00ABCD40, "CPL_BASE_LO frozen while enabled");
  bench.write(reg::kCplSize, 3);
  expect_reg(reg::kCplSize, 15, "CPL_SIZE frozen while enabled");
  bench.write(reg::kCtrl, reg::kRingReset);
  expect_reg(reg::kCtrl, 0, "CTRL.RING_RESET reads zero");
  env.finish();
}

TB_TEST(reset_first_cycle_access, 0x5EED0103, 8) {
  Env env(seed);
  Bench &bench = env.bench;

  // a read presented with the first high rst_n
  bench.set_reset(true);
  bench.tick(12);
  uint64_t id = bench.regs.enqueue_read(reg::kId);
  bench.set_reset(false);
  const uint64_t release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the read in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == release, "read presented in cycle %llu, reset released for %llu",
           static_cast<unsigned long long>(bench.regs.op(id).first_cycle),
           static_cast<unsigned long long>(release));
  TB_CHECK(bench.regs.op(id).result == reg::kIdValue, "ID reads 0x%08x in the first cycle after reset",
           bench.regs.op(id).result);

  // a write presented with the first high rst_n, after traffic
  env.bench.sw.cfg = env.work.config();
  env.bench.sw.init();
  env.work.sequence(1, 40);
  env.bench.sw.run(env.work.job(1, 0, 40, 1, false), expect_ok());
  env.bench.tick(300);
  bench.set_reset(true);
  bench.tick(12);
  id = bench.regs.enqueue_write(reg::kPartLen, 512);
  bench.set_reset(false);
  const uint64_t second_release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the write in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == second_release,
           "write presented in cycle %llu, reset released for %llu",
           static_cast<unsigned long long>(bench.regs.op(id).first_cycle),
           static_cast<unsigned long long>(second_release));
  const uint32_t part_len = bench.read(reg::kPartLen);
  TB_CHECK(part_len == 512, "PART_LEN written in the first cycle after reset reads %u", part_len);
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS not reset");
  TB_CHECK(bench.read(reg::kStatus) == 1, "STATUS not idle after reset");
  env.finish();
}

}  // namespace tb
