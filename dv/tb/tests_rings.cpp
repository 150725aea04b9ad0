#include <set>

#include "tests.h"

namespace tb {

namespace {

int jobs_in_state(Bench &bench, uint32_t state) {
  int count = 0;
  for (int i = 0; i < 64; i++) {
    const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
    if ((entry >> 31) && ((entry >> 24) & 7) == state) count++;
  }
  return count;
}

void submit_batch(Env &env, uint8_t seq_id, int count, uint32_t max_len) {
  for (int i = 0; i < count; i++) {
    const uint32_t len = static_cast<uint32_t>(env.bench.rng.range(1, max_len));
    env.bench.sw.submit(env.work.job(seq_id, 0, len, 1, false), expect_ok());
  }
  env.bench.sw.doorbell();
}

}  // namespace

TB_TEST(ring_wrap, 0x5EED0301, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.rings.desc_log2 = 2;
  bench.sw.rings.cpl_log2 = 3;
  bench.sw.consume_batch = 3;
  env.start();
  env.work.sequence(1, 64);
  env.work.sequence(2, 64);
  const int total = 40;
  for (int i = 0; i < total; i++) {
    const uint32_t len = static_cast<uint32_t>(bench.rng.range(1, 64));
    bench.sw.submit(env.work.job(static_cast<uint8_t>(1 + i % 2), 0, len, 1, false), expect_ok());
    if (i % 2 == 1 || i == total - 1) bench.sw.doorbell();
  }
  bench.sw.wait_done(kJobTimeout);

  TB_CHECK(bench.sw.consumed.size() == total, "software consumed %zu records of %d", bench.sw.consumed.size(),
           total);
  std::set<uint16_t> seen;
  for (const auto &record : bench.sw.consumed) seen.insert(record.index);
  TB_CHECK(seen.size() == total, "%zu distinct descriptor indices in %d records", seen.size(), total);
  TB_CHECK(bench.read(reg::kCplProd) == total, "CPL_PROD reads %u", bench.read(reg::kCplProd));
  TB_CHECK(bench.read(reg::kDescCons) == total, "DESC_CONS reads %u", bench.read(reg::kDescCons));
  TB_CHECK(bench.read(reg::kDescProd) == total, "DESC_PROD reads %u", bench.read(reg::kDescProd));
  env.finish();
}

TB_TEST(completion_ring_full, 0x5EED0302, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.rings.cpl_log2 = 1;
  bench.sw.mode = Consume::Hold;
  env.start();
  env.work.sequence(1, 48);
  submit_batch(env, 1, 6, 48);

  bench.wait([&] { return bench.sb.records >= 2; }, kJobTimeout, "two records");
  bench.wait([&] { return jobs_in_state(bench, 4) == 4; }, kJobTimeout, "four jobs done and waiting");
  bench.tick(2000);
  TB_CHECK(bench.sb.records == 2, "%llu records written into a ring of 2 that software does not consume",
           static_cast<unsigned long long>(bench.sb.records));
  TB_CHECK(bench.read(reg::kCplProd) == 2, "CPL_PROD reads %u with the ring full", bench.read(reg::kCplProd));
  TB_CHECK((bench.read(reg::kStatus) & reg::kIdle) == 0, "STATUS.IDLE set while jobs wait for ring space");

  bench.sw.mode = Consume::Poll;
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.sw.consumed.size() == 6, "software consumed %zu records of 6", bench.sw.consumed.size());
  env.finish();
}

TB_TEST(job_table_full, 0x5EED0303, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.rings.desc_log2 = 7;
  bench.sw.rings.cpl_log2 = 1;
  bench.sw.mode = Consume::Hold;
  bench.sb.keep_read_log = false;
  env.start();
  env.work.sequence(1, 16);
  submit_batch(env, 1, 80, 16);

  bench.wait([&] { return bench.sb.records >= 2; }, kJobTimeout, "two records");
  bench.tick(6000);
  const uint32_t fetched = bench.read(reg::kDescCons);
  TB_CHECK(fetched <= 66, "DESC_CONS %u: more descriptors fetched than 64 table entries and 2 freed ones", fetched);
  TB_CHECK(fetched >= 2, "DESC_CONS %u", fetched);

  bench.sw.mode = Consume::Poll;
  bench.sw.wait_done(4 * kJobTimeout);
  TB_CHECK(bench.sw.consumed.size() == 80, "software consumed %zu records of 80", bench.sw.consumed.size());
  env.finish();
}

TB_TEST(doorbell_ring_error, 0x5EED0304, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.rings.desc_log2 = 2;
  bench.sw.irq_enable = reg::kIrqRingError;
  env.start(false);

  bench.write(reg::kDescProd, 5);
  bench.tick(4);
  TB_CHECK(bench.read(reg::kDescProd) == 0, "DESC_PROD took a doorbell 5 entries ahead in a ring of 4");
  TB_CHECK(bench.read(reg::kIrqStatus) == reg::kIrqRingError, "IRQ_STATUS 0x%x after the overrun",
           bench.read(reg::kIrqStatus));
  TB_CHECK(bench.irq(), "irq low with RING_ERROR enabled and set");
  bench.write(reg::kIrqStatus, reg::kIrqRingError);
  bench.tick(4);
  TB_CHECK(!bench.irq(), "irq high after RING_ERROR was cleared");

  env.work.sequence(1, 30);
  for (int i = 0; i < 4; i++) bench.sw.submit(env.work.job(1, 0, 30 - i, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.enable(true);
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK((bench.read(reg::kIrqStatus) & reg::kIrqRingError) == 0, "RING_ERROR set by a full but legal ring");
  env.finish();
}

TB_TEST(ring_reset, 0x5EED0305, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 40);
  submit_batch(env, 1, 3, 40);
  bench.sw.wait_done(kJobTimeout);

  bench.write(reg::kCtrl, reg::kEnable | reg::kRingReset);
  TB_CHECK(bench.read(reg::kDescProd) == 3, "RING_RESET took effect while ENABLE was set");

  bench.sw.ring_reset();
  for (uint16_t addr : {reg::kDescProd, reg::kDescCons, reg::kCplProd, reg::kCplCons}) {
    const uint32_t value = bench.read(addr);
    TB_CHECK(value == 0, "register 0x%03x reads %u after RING_RESET", addr, value);
  }
  bench.sw.enable(true);
  submit_batch(env, 1, 3, 40);
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kCplProd) == 3, "CPL_PROD reads %u", bench.read(reg::kCplProd));
  env.finish();
}

TB_TEST(reset_mid_traffic, 0x5EED0306, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  for (uint8_t s = 1; s <= 4; s++) env.work.sequence(s, 600);
  for (int i = 0; i < 8; i++) {
    const uint32_t len = static_cast<uint32_t>(bench.rng.range(200, 600));
    bench.sw.submit(env.work.job(static_cast<uint8_t>(1 + i % 4), 0, len, 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.wait(
      [&] {
        int outstanding = 0;
        for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
        return bench.sb.records >= 2 && outstanding > 0;
      },
      kJobTimeout, "two records with reads in flight");

  bench.set_reset(true);
  bench.tick(10);
  const uint64_t id = bench.regs.enqueue_read(reg::kId);
  bench.set_reset(false);
  const uint64_t release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the read in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == release, "read presented in cycle %llu, reset released for %llu",
           static_cast<unsigned long long>(bench.regs.op(id).first_cycle),
           static_cast<unsigned long long>(release));
  TB_CHECK(bench.regs.op(id).result == reg::kIdValue, "ID reads 0x%08x after reset", bench.regs.op(id).result);
  TB_CHECK(bench.read(reg::kStatus) == 1, "STATUS not idle after reset");
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS not reset");
  TB_CHECK(jobs_in_state(bench, 1) + jobs_in_state(bench, 2) == 0, "job table not empty after reset");
  TB_CHECK(bench.read(reg::counter(reg::kJobsDone)) == 0, "counters not reset");

  bench.sw.init();
  env.work.sequence(20, 150);
  env.work.sequence(21, 70);
  bench.sw.submit(env.work.job(20, 0, 150, 1, false), expect_ok());
  bench.sw.submit(env.work.job(21, 0, 70, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

bool rise_near(const std::vector<uint64_t> &rises, uint64_t from, uint64_t to) {
  for (uint64_t rise : rises)
    if (rise >= from && rise <= to) return true;
  return false;
}

}  // namespace

TB_TEST(irq_coalesce_count, 0x5EED0307, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.coal_count = 4;
  bench.sw.irq_enable = reg::kIrqCompletion;
  env.start();
  env.work.sequence(1, 32);
  std::vector<uint64_t> records;
  bench.sb.on_job_done = [&](const Job &job) { records.push_back(job.record_cycle); };
  auto run_jobs = [&](int count) {
    submit_batch(env, 1, count, 32);
    bench.sw.wait_done(kJobTimeout);
    bench.tick(40);
  };

  run_jobs(3);
  bench.tick(300);
  TB_CHECK(bench.sw.irq_rises.empty() && !bench.irq(), "completion interrupt after 3 of 4 records");

  run_jobs(1);
  TB_CHECK(bench.sw.irq_rises.size() == 1, "%zu interrupts after 4 records", bench.sw.irq_rises.size());
  TB_CHECK(rise_near(bench.sw.irq_rises, records[3], records[3] + 16),
           "interrupt not within 16 cycles after the 4th record's write response");
  TB_CHECK(bench.read(reg::kIrqStatus) == reg::kIrqCompletion, "IRQ_STATUS 0x%x", bench.read(reg::kIrqStatus));
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  bench.tick(4);
  TB_CHECK(!bench.irq(), "irq high after COMPLETION was cleared");

  run_jobs(5);
  TB_CHECK(bench.sw.irq_rises.size() == 2, "%zu interrupts after 9 records", bench.sw.irq_rises.size());
  TB_CHECK(rise_near(bench.sw.irq_rises, records[7], records[7] + 16),
           "interrupt not within 16 cycles after the 8th record's write response");
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  run_jobs(3);
  TB_CHECK(bench.sw.irq_rises.size() == 3, "%zu interrupts after 12 records", bench.sw.irq_rises.size());
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);

  // a count of 0 acts as 1
  bench.write(reg::kIrqCoalCount, 0);
  run_jobs(1);
  TB_CHECK(bench.sw.irq_rises.size() == 4, "IRQ_COAL_COUNT 0 did not interrupt on one record");
  TB_CHECK(rise_near(bench.sw.irq_rises, records[12], records[12] + 16),
           "interrupt not within 16 cycles after the record with IRQ_COAL_COUNT 0");
  env.finish();
}

TB_TEST(irq_coalesce_timer, 0x5EED0308, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.coal_count = 1000;
  bench.sw.coal_timer = 600;
  bench.sw.irq_enable = reg::kIrqCompletion;
  env.start();
  env.work.sequence(1, 32);
  std::vector<uint64_t> records;
  bench.sb.on_job_done = [&](const Job &job) { records.push_back(job.record_cycle); };

  submit_batch(env, 1, 2, 32);
  bench.sw.wait_done(kJobTimeout);
  bench.wait([&] { return bench.cycle() > records[0] + 700; }, 2000, "the coalescing timer");
  TB_CHECK(bench.sw.irq_rises.size() == 1, "%zu interrupts from the timer", bench.sw.irq_rises.size());
  TB_CHECK(rise_near(bench.sw.irq_rises, records[0] + 596, records[0] + 616),
           "timer interrupt not 600 cycles after the first record");
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);

  submit_batch(env, 1, 1, 32);
  bench.sw.wait_done(kJobTimeout);
  bench.wait([&] { return bench.cycle() > records[2] + 700; }, 2000, "the coalescing timer");
  TB_CHECK(bench.sw.irq_rises.size() == 2, "%zu interrupts after the second timer period", bench.sw.irq_rises.size());
  TB_CHECK(rise_near(bench.sw.irq_rises, records[2] + 596, records[2] + 616),
           "second timer interrupt not 600 cycles after its record");
  env.finish();
}

TB_TEST(irq_job_error, 0x5EED0309, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.coal_count = 1000;
  bench.sw.irq_enable = reg::kIrqJobError;
  env.start();
  env.work.sequence(1, 32);
  std::vector<uint64_t> records;
  bench.sb.on_job_done = [&](const Job &job) { records.push_back(job.record_cycle); };

  bench.sw.run(env.work.job(1, 0, 32, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  bench.tick(100);
  TB_CHECK(!bench.irq(), "irq high after an OK record with only JOB_ERROR enabled");

  Descriptor bad = env.work.job(1, 0, 32, 1, false);
  bad.qtok = 0;
  bench.sw.run(bad, expect_status({kDescInvalid}, false));
  bench.sw.wait_done(kJobTimeout);
  bench.tick(20);
  TB_CHECK(rise_near(bench.sw.irq_rises, records[1], records[1] + 16),
           "JOB_ERROR interrupt not within 16 cycles after the failed job's record");
  TB_CHECK(bench.read(reg::kIrqStatus) & reg::kIrqJobError, "IRQ_STATUS.JOB_ERROR not set");
  env.finish();
}

TB_TEST(irq_driven_consumer, 0x5EED030A, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.mode = Consume::Interrupt;
  bench.sw.coal_count = 3;
  bench.sw.coal_timer = 400;
  env.start();
  env.work.sequence(1, 64);
  env.work.sequence(2, 64);
  for (int round = 0; round < 4; round++) {
    submit_batch(env, static_cast<uint8_t>(1 + round % 2), 5, 64);
    bench.tick(bench.rng.range(0, 800));
  }
  bench.wait([&] { return bench.sb.all_done() && bench.sw.cons() == bench.sb.cpl_prod(); }, kJobTimeout,
             "the interrupt handler to consume every record");
  TB_CHECK(!bench.sw.irq_statuses.empty(), "no interrupt handled");
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(irq_enable_level, 0x5EED030C, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.irq_enable = 0;
  env.start();
  env.work.sequence(1, 32);

  auto expect_irq = [&](bool high, uint32_t status, const char *what) {
    bench.tick(4);
    TB_CHECK(bench.irq() == high, "irq %s %s", high ? "low" : "high", what);
    const uint32_t got = bench.read(reg::kIrqStatus);
    TB_CHECK(got == status, "IRQ_STATUS 0x%x %s, expected 0x%x", got, what, status);
  };

  Descriptor bad = env.work.job(1, 0, 32, 1, false);
  bad.qtok = 0;
  bench.sw.run(bad, expect_status({kDescInvalid}, false));
  bench.sw.wait_done(kJobTimeout);
  const uint32_t both = reg::kIrqCompletion | reg::kIrqJobError;
  expect_irq(false, both, "with every enable clear");

  // enables gate a status that is already set
  bench.write(reg::kIrqEnable, reg::kIrqJobError);
  expect_irq(true, both, "after JOB_ERROR was enabled");
  bench.write(reg::kIrqStatus, 0);
  expect_irq(true, both, "after a write of 0 to IRQ_STATUS");
  bench.write(reg::kIrqStatus, reg::kIrqRingError);
  expect_irq(true, both, "after RING_ERROR, which is clear, was written");
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  expect_irq(true, reg::kIrqJobError, "after COMPLETION alone was cleared");
  bench.write(reg::kIrqEnable, reg::kIrqCompletion | reg::kIrqRingError);
  expect_irq(false, reg::kIrqJobError, "with JOB_ERROR disabled");
  bench.write(reg::kIrqEnable, reg::kIrqCompletion | reg::kIrqJobError | reg::kIrqRingError);
  expect_irq(true, reg::kIrqJobError, "with JOB_ERROR enabled again");
  bench.write(reg::kIrqStatus, reg::kIrqJobError);
  expect_irq(false, 0, "after JOB_ERROR was cleared");

  // an OK record sets COMPLETION only
  bench.sw.run(env.work.job(1, 0, 32, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  expect_irq(true, reg::kIrqCompletion, "after an OK record");
  bench.write(reg::kIrqStatus, 0x7);
  expect_irq(false, 0, "after every bit was cleared");
  env.finish();
}

TB_TEST(ring_reset_while_busy, 0x5EED030D, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 3000);
  bench.sw.run(env.work.job(1, 0, 3000, 1, false), expect_ok());
  bench.wait([&] { return bench.read(reg::kDescCons) == 1 && (bench.read(reg::kStatus) & reg::kIdle) == 0; },
             20000, "the job to be fetched");

  // ENABLE clear but the block not idle
  bench.sw.enable(false);
  TB_CHECK((bench.read(reg::kStatus) & reg::kIdle) == 0, "STATUS.IDLE set with a 3000-token job running");
  bench.write(reg::kCtrl, reg::kRingReset);
  TB_CHECK(bench.read(reg::kDescProd) == 1, "DESC_PROD reads %u after RING_RESET while busy",
           bench.read(reg::kDescProd));
  TB_CHECK(bench.read(reg::kDescCons) == 1, "DESC_CONS reads %u after RING_RESET while busy",
           bench.read(reg::kDescCons));

  bench.sw.enable(true);
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kCplProd) == 1, "CPL_PROD reads %u", bench.read(reg::kCplProd));
  bench.sw.run(env.work.job(1, 0, 100, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kCplProd) == 2, "CPL_PROD reads %u", bench.read(reg::kCplProd));
  env.finish();
}

TB_TEST(counters_and_status, 0x5EED030B, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const uint64_t start = bench.cycle();
  env.work.sequence(1, 300);
  uint32_t tokens = 0;
  std::set<uint16_t> submitted;
  for (uint32_t len : {300u, 200u, 100u, 57u, 1u}) {
    submitted.insert(bench.sw.submit(env.work.job(1, 0, len, 1, false), expect_ok()));
    tokens += len;
  }
  Descriptor bad = env.work.job(1, 0, 10, 1, false);
  bad.len = 0;
  const uint16_t bad_index = bench.sw.submit(bad, expect_status({kDescInvalid}, false));
  submitted.insert(bad_index);
  bench.sw.doorbell();

  // the job table shows only submitted descriptors, in legal states
  for (int pass = 0; pass < 3; pass++) {
    for (int i = 0; i < 64; i++) {
      const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
      if (!(entry >> 31)) continue;
      const uint32_t state = (entry >> 24) & 7;
      TB_CHECK(state >= 1 && state <= 4, "JOB_STATUS%d in use with state %u", i, state);
      TB_CHECK(submitted.count(entry & 0xFFFF), "JOB_STATUS%d names descriptor %u, never submitted", i,
               entry & 0xFFFF);
    }
  }
  bench.sw.wait_done(kJobTimeout);
  bench.tick(20);

  check_counter(bench, reg::kJobsDone, 5, "OK records");
  check_counter(bench, reg::kJobsFailed, 1, "failed records");
  check_counter(bench, reg::kKvTokens, tokens, "KV tokens");
  check_counter(bench, reg::kSaturations, 0, "saturations");
  check_counter(bench, reg::kReadErrors, 0, "read errors");
  check_counter(bench, reg::kWriteErrors, 0, "write errors");
  check_counter(bench, reg::kAborts, 0, "aborts");
  const uint32_t busy = bench.read(reg::counter(reg::kBusyCycles));
  TB_CHECK(busy > 0 && busy <= bench.cycle() - start, "busy cycle counter %u over %llu cycles", busy,
           static_cast<unsigned long long>(bench.cycle() - start));
  const uint32_t busy_again = bench.read(reg::counter(reg::kBusyCycles));
  TB_CHECK(busy_again == busy, "busy cycle counter moves while idle (%u, then %u)", busy, busy_again);
  for (int i = 0; i < 64; i++) {
    const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
    TB_CHECK(!(entry >> 31), "JOB_STATUS%d still in use (0x%08x) after every record", i, entry);
  }

  check_first_error(bench, kDescInvalid, bad_index, 0, 0);
  bench.write(reg::kErrClear, 1);
  check_first_error(bench, 0, 0, 0, 0);
  env.finish();
}

}  // namespace tb
