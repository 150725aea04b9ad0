#include "tests.h"

namespace tb {

namespace {

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

Expect expect_append_failed(uint8_t status) {
  Expect expect = expect_status({status});
  expect.committed = 0;
  return expect;
}

Expect expect_dependency() {
  Expect expect = expect_status({kDependency}, false);
  expect.committed = 0;
  return expect;
}

void check_seq_failed(Bench &bench, uint8_t seq, bool want) {
  const uint32_t bits = bench.read(static_cast<uint16_t>(reg::kSeqFailed + 4 * (seq / 32)));
  const bool set = (bits >> (seq % 32)) & 1;
  TB_CHECK(set == want, "SEQ_FAILED flag of sequence %u is %d, expected %d", seq, set ? 1 : 0, want ? 1 : 0);
}

void add_error(Bench &bench, uint64_t lo, uint64_t len, bool write) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = write;
  bench.axi.error_rules.push_back(rule);
}

void fill_source(Bench &bench, const Descriptor &desc, int token, int part, uint16_t bits) {
  for (int d = 0; d < 128; d++)
    bench.poke16(desc.source_ptr + kSourceTokenBytes * token + 256 * part + 2 * d, bits);
}

// an append that fails, a dependent job, then the flag cleared and the append retried
void failed_append(uint64_t seed, uint8_t status, const std::function<void(Env &, const Descriptor &)> &inject) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  Sequence &sequence = env.work.sequence(1, 40, 80);
  const Descriptor first = env.work.job(1, 0, 41, 1, true);
  inject(env, first);
  bench.sw.submit(first, expect_append_failed(status));
  bench.sw.submit(env.work.job(1, 0, 42, 1, true), expect_dependency());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  check_seq_failed(bench, 1, true);

  // a job submitted while the flag is set fails at once
  bench.sw.run(env.work.job(1, 0, 41, 1, false), expect_dependency());
  bench.sw.wait_done(kJobTimeout);

  bench.sw.seq_clear(1);
  check_seq_failed(bench, 1, false);
  bench.axi.error_rules.clear();
  sequence.length = 40;
  bench.sw.submit(env.work.job(1, 0, 41, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 42, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 42, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

}  // namespace

TB_TEST(append_decode, 0x5EED0501, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 30, 64);
  for (uint32_t len = 31; len <= 34; len++) bench.sw.submit(env.work.job(1, 0, len, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 34, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(append_source_slverr_dependent, 0x5EED0502, 8) {
  failed_append(seed, kReadError, [](Env &env, const Descriptor &desc) {
    add_error(env.bench, desc.source_ptr + 256, 64, false);
  });
}

TB_TEST(append_write_slverr_dependent, 0x5EED0503, 8) {
  failed_append(seed, kWriteError, [](Env &env, const Descriptor &desc) {
    add_error(env.bench, env.work.token_addr(env.work.seq(desc.seq), 0, desc.len - 1, false), 64, true);
  });
}

TB_TEST(append_nan_source, 0x5EED0504, 8) {
  failed_append(seed, kSourceInvalid, [](Env &env, const Descriptor &desc) {
    env.bench.poke16(desc.source_ptr + 2 * 5, 0x7FC0);
  });
}

TB_TEST(append_inf_source, 0x5EED0505, 8) {
  failed_append(seed, kSourceInvalid, [](Env &env, const Descriptor &desc) {
    env.bench.poke16(desc.source_ptr + 256 + 2 * 100, 0xFF80);
  });
}

TB_TEST(append_abort_before_reservation_dependent, 0x5EED0506, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  // long jobs of other sequences hold the fetch path so the append waits queued
  for (uint8_t s = 10; s < 18; s++) {
    env.work.sequence(s, 3000);
    bench.sw.submit(env.work.job(s, 0, 3000, 1, false), expect_ok());
  }
  Sequence &sequence = env.work.sequence(1, 40, 80);
  const uint16_t first = bench.sw.submit(env.work.job(1, 0, 41, 1, true), expect_append_failed(kAborted));
  bench.sw.submit(env.work.job(1, 0, 42, 1, true), expect_dependency());
  bench.sw.doorbell();

  int slot = -1;
  bench.wait(
      [&] {
        for (int i = 0; i < 64 && slot < 0; i++) {
          const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
          if ((entry >> 31) && (entry & 0xFFFF) == first) slot = i;
        }
        return slot >= 0;
      },
      kJobTimeout, "the append job in the job table");
  const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * slot));
  TB_CHECK(((entry >> 24) & 7) == 1, "append job in state %u when aborted, the test needs it queued",
           (entry >> 24) & 7);
  bench.sw.abort(first);
  bench.sw.wait_done(4 * kJobTimeout);
  check_seq_failed(bench, 1, true);

  bench.sw.seq_clear(1);
  sequence.length = 40;
  bench.sw.submit(env.work.job(1, 0, 41, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 41, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(append_abort_after_reservation_dependent, 0x5EED0507, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, 2000, 2100);

  Expect aborted = expect_status({kAborted});
  aborted.committed = 1;
  const Descriptor first = env.work.job(1, 0, 2001, 1, true);
  const uint16_t index = bench.sw.submit(first, aborted);
  bench.sw.submit(env.work.job(1, 0, 2002, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 2002, 1, false), expect_ok());
  bench.sw.doorbell();

  // the append's own writes show that its tracker entries are reserved
  const uint64_t line = env.work.token_addr(sequence, 0, 2000, false);
  bench.wait(
      [&] {
        for (const auto &write : bench.sb.writes)
          if (write.addr == line || write.addr == line + 64) return true;
        return false;
      },
      kJobTimeout, "the append's first write");
  bench.sw.abort(index);
  bench.sw.wait_done(kJobTimeout);
  check_seq_failed(bench, 1, false);
  env.finish();
}

TB_TEST(append_zero_first_token, 0x5EED0508, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 32, 64);
  const Descriptor zero = env.work.job(1, 0, 33, 1, true);
  fill_source(bench, zero, 0, 0, 0x0000);
  fill_source(bench, zero, 0, 1, 0x8000);
  Expect none = expect_append_ok();
  none.saturations = 0;
  bench.sw.submit(zero, none);

  // the next token of the page meets the floored scale and saturates
  const Descriptor next = env.work.job(1, 0, 34, 1, true);
  Expect saturated = expect_append_ok();
  saturated.saturations = 256;
  bench.sw.submit(next, saturated);
  bench.sw.submit(env.work.job(1, 0, 34, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const uint64_t k_page = env.work.k_page(env.work.seq(1), 0, 32);
  for (uint64_t page : {k_page, k_page + 1}) {
    const uint32_t scale = bench.mem.read32(env.work.scale_addr(page));
    TB_CHECK(scale == 0x00800000, "page %" PRIu64 " opened by a zero token has scale 0x%08x, expected 2^-126", page,
             scale);
  }
  env.finish();
}

TB_TEST(append_tiny_first_token, 0x5EED0509, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 48, 80);
  const Descriptor tiny = env.work.job(1, 0, 49, 1, true);
  for (int d = 0; d < 256; d++) {
    const uint16_t bits = static_cast<uint16_t>((d % 3 == 0 ? 0x0001 : d % 3 == 1 ? 0x0040 : 0x0080) |
                                                (d % 2 ? 0x8000 : 0));
    bench.poke16(tiny.source_ptr + 2 * d, bits);
  }
  bench.sw.submit(tiny, expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 50, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 50, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  const uint64_t k_page = env.work.k_page(env.work.seq(1), 0, 48);
  TB_CHECK(bench.mem.read32(env.work.scale_addr(k_page)) == 0x00800000, "tiny token's K scale 0x%08x",
           bench.mem.read32(env.work.scale_addr(k_page)));
  env.finish();
}

TB_TEST(append_same_seq_h2_draft4_max_latency, 0x5EED050A, 32) {
  Env env(seed, 2);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 167;
  bench.axi.config.latency_max = 167;
  env.start();
  env.work.sequence(1, 64, 96);

  // both heads open the page at 64; their scale pairs share one line
  bench.sw.submit(env.work.job(1, 0, 68, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 1, 68, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 68, 1, false), expect_ok());
  bench.sw.submit(env.work.job(1, 1, 72, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 1, 72, 2, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(append_four_concurrent_cross_page, 0x5EED050B, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  for (uint8_t s = 1; s <= 4; s++) env.work.sequence(s, 62, 96);
  for (uint8_t s = 1; s <= 4; s++) bench.sw.submit(env.work.job(s, 0, 66, 4, true), expect_append_ok());
  for (uint8_t s = 1; s <= 4; s++) bench.sw.submit(env.work.job(s, 0, 66, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

}  // namespace tb
