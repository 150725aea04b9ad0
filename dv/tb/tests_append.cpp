#include <algorithm>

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

// reads_kv: the job may have been released, and may have read, before the append failed
Expect expect_dependency(bool reads_kv = false) {
  Expect expect = expect_status({kDependency}, reads_kv);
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
  bench.sw.submit(env.work.job(1, 0, 42, 1, true), expect_dependency(true));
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

TB_TEST(seq_failed_high_sequences, 0x5EED0512, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const uint8_t sequences[] = {37, 255};
  for (uint8_t seq : sequences) {
    env.work.sequence(seq, 40, 80);
    const Descriptor desc = env.work.job(seq, 0, 41, 1, true);
    fill_source(bench, desc, 0, 1, 0x7FC0);
    bench.sw.submit(desc, expect_append_failed(kSourceInvalid));
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  auto expect_flags = [&](uint32_t word1, uint32_t word7, const char *what) {
    for (int i = 0; i < 8; i++) {
      const uint32_t want = i == 1 ? word1 : i == 7 ? word7 : 0;
      const uint32_t got = bench.read(static_cast<uint16_t>(reg::kSeqFailed + 4 * i));
      TB_CHECK(got == want, "SEQ_FAILED%d reads 0x%08x %s, expected 0x%08x", i, got, what, want);
    }
  };
  expect_flags(1u << 5, 1u << 31, "after sequences 37 and 255 failed");

  bench.sw.seq_clear(255);
  expect_flags(1u << 5, 0, "after SEQ_CLEAR of 255");
  bench.sw.run(env.work.job(37, 0, 40, 1, false), expect_dependency());
  bench.sw.wait_done(kJobTimeout);
  bench.sw.seq_clear(37);
  expect_flags(0, 0, "after SEQ_CLEAR of 37");

  for (uint8_t seq : sequences) {
    env.work.seq(seq).length = 40;
    bench.sw.submit(env.work.job(seq, 0, 41, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(counters_append, 0x5EED0513, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 40, 80);
  env.work.sequence(2, 100, 140);

  // large source values in a page whose scale is already in the table saturate
  const Descriptor loud = env.work.job(1, 0, 41, 1, true);
  for (int d = 0; d < 10; d++) {
    bench.poke16(loud.source_ptr + 2 * d, 0x4700);
    bench.poke16(loud.source_ptr + 256 + 2 * d, 0xC700);
  }
  bench.sw.submit(loud, expect_append_ok());
  bench.sw.submit(env.work.job(2, 0, 101, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(2, 0, 102, 1, true), expect_append_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // appended positions come by bypass, so each job reads L - n tokens from memory
  check_counter(bench, reg::kKvTokens, 40 + 100 + 101, "KV tokens");
  uint32_t saturations = 0;
  for (const auto &record : bench.sw.consumed) saturations += record.saturations;
  TB_CHECK(saturations > 0, "no record reports a saturation");
  check_counter(bench, reg::kSaturations, saturations, "saturations");
  check_counter(bench, reg::kJobsDone, 3, "OK records");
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

namespace {

void add_latency(Bench &bench, uint64_t lo, uint64_t len, int extra) {
  bench.axi.latency_rules.push_back(LatencyRule{lo, lo + len, extra});
}

uint64_t append_writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

// appended positions L - n to L - 1 on both sides of a partition boundary
void straddle(uint64_t seed, uint32_t part_len, uint32_t below) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = part_len;
  env.start();
  const uint32_t first = 2 * part_len - below;
  env.work.sequence(1, first, first + 16);
  bench.sw.submit(env.work.job(1, 0, first + 4, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, first + 4, 4, false), expect_ok());
  bench.sw.submit(env.work.job(1, 0, first + 6, 2, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, first + 6, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

struct RaceRun {
  uint64_t source_read = 0;   // cycles from the doorbell to A's first source read
  bool committed = false;
};

// A appends position 40 and D depends on it; A is aborted at a fixed cycle after the doorbell
RaceRun abort_race_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, 40, 80);
  const Descriptor append = env.work.job(1, 0, 41, 1, true);
  Expect first = expect_status({kAborted, kOk});
  Expect dependent = expect_status({kOk, kDependency});
  if (abort_at < 0) {
    first = expect_append_ok();
    dependent = expect_append_ok();
  }
  const uint16_t index = bench.sw.submit(append, first);
  const uint16_t later = bench.sw.submit(env.work.job(1, 0, 42, 1, true), dependent);
  bench.sw.doorbell();
  const uint64_t start = bench.cycle();
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);

  RaceRun run;
  for (const auto &read : bench.sb.reads) {
    if (read.addr < append.source_ptr + kSourceTokenBytes && read.end > append.source_ptr) {
      run.source_read = read.cycle - start;
      break;
    }
  }
  const Job *job = bench.sb.find(index);
  const Job *next = bench.sb.find(later);
  if (!job || !job->done || !next || !next->done) TB_FATAL("abort at +%" PRId64 ": a job has no record", abort_at);
  run.committed = job->record.committed();

  // one outcome or the other, never a mix
  const uint64_t k_line = env.work.token_addr(sequence, 0, 40, false);
  const uint64_t v_line = env.work.token_addr(sequence, 0, 40, true);
  const uint64_t written = append_writes_in(bench, k_line, k_line + kTokenBytes) +
                           append_writes_in(bench, v_line, v_line + kTokenBytes);
  const uint32_t flags = bench.read(reg::kSeqFailed);
  if (run.committed) {
    TB_CHECK(written > 0, "abort at +%" PRId64 ": A committed without writing position 40", abort_at);
    TB_CHECK((flags & 2) == 0, "abort at +%" PRId64 ": A committed and sequence 1 is marked failed", abort_at);
    TB_CHECK(next->record.status == kOk && next->record.committed(),
             "abort at +%" PRId64 ": A committed, D ended %s with committed %d", abort_at,
             status_name(next->record.status), next->record.committed() ? 1 : 0);
  } else {
    TB_CHECK(job->record.status == kAborted, "abort at +%" PRId64 ": A ended %s without its append", abort_at,
             status_name(job->record.status));
    TB_CHECK(written == 0, "abort at +%" PRId64 ": A's append failed after writing position 40", abort_at);
    TB_CHECK((flags & 2) != 0, "abort at +%" PRId64 ": A's append failed and sequence 1 is not marked", abort_at);
    TB_CHECK(next->record.status == kDependency && !next->record.committed(),
             "abort at +%" PRId64 ": A's append failed, D ended %s", abort_at, status_name(next->record.status));
  }
  env.finish();
  return run;
}

}  // namespace

TB_TEST(append_draft_rewrite_same_line, 0x5EED050C, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, 46, 80);

  // A and B both write positions 46 to 49, and 48 opens page 3; A's writes answer late
  const Descriptor older = env.work.job(1, 0, 50, 4, true);
  const Descriptor younger = env.work.job(1, 0, 50, 4, true);
  for (uint32_t pos = 46; pos < 50; pos++) add_latency(bench, env.work.token_addr(sequence, 0, pos, false), 128, 1500);
  add_latency(bench, env.work.scale_addr(env.work.k_page(sequence, 0, 48)), 8, 1500);
  bench.sw.submit(older, expect_append_ok());
  bench.sw.submit(younger, expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 50, 4, false), expect_ok());
  bench.sw.submit(env.work.job(1, 0, 50, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // the younger token is the one in memory
  const uint64_t k_line = env.work.token_addr(sequence, 0, 48, false);
  uint8_t stored[kTokenBytes];
  uint8_t expected[kTokenBytes];
  bench.mem.read(k_line, stored, kTokenBytes);
  bench.ref.read(k_line, expected, kTokenBytes);
  TB_CHECK(std::equal(stored, stored + kTokenBytes, expected), "position 48 does not hold the younger append's K");
  TB_CHECK(append_writes_in(bench, k_line, k_line + kTokenBytes) >= 4, "position 48 was written %" PRIu64 " times",
           append_writes_in(bench, k_line, k_line + kTokenBytes));
  env.finish();
}

TB_TEST(append_straddle_partition_16, 0x5EED050D, 32) { straddle(seed, 16, 1); }

TB_TEST(append_straddle_partition_32, 0x5EED050E, 32) { straddle(seed, 32, 2); }

TB_TEST(append_open_page_draft4_cross, 0x5EED050F, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 167;
  bench.axi.config.latency_max = 167;
  env.start();
  env.work.sequence(1, 15, 48);

  // positions 15 to 18: the last token of page 0, then page 1 opened by 16; the
  // next append reads the opened scale pair back from memory
  bench.sw.submit(env.work.job(1, 0, 19, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 23, 4, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 23, 4, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(append_abort_races_reservation, 0x5EED0510, 8) {
  const RaceRun calibration = abort_race_run(seed, -1);
  if (calibration.source_read == 0) TB_FATAL("no source read in the run without an abort");

  // the source read follows the reservation, so the window brackets it
  const int64_t lo = std::max<int64_t>(0, static_cast<int64_t>(calibration.source_read) - 24);
  const int64_t hi = static_cast<int64_t>(calibration.source_read) + 4;
  int committed = 0;
  int runs = 0;
  for (int64_t at = lo; at <= hi; at += 2, runs++) committed += abort_race_run(seed, at).committed ? 1 : 0;
  TB_INFO("abort from +%" PRId64 " to +%" PRId64 ": %d of %d appends committed", lo, hi, committed, runs);
}

TB_TEST(reset_mid_traffic_appends, 0x5EED0511, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();

  // a failed append marks sequence 5 before the reset
  env.work.sequence(5, 40, 64);
  const Descriptor invalid = env.work.job(5, 0, 41, 1, true);
  bench.poke16(invalid.source_ptr + 2 * 7, 0x7FC0);
  bench.sw.run(invalid, expect_append_failed(kSourceInvalid));
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK((bench.read(reg::kSeqFailed) & (1u << 5)) != 0, "sequence 5 not marked failed before the reset");

  // appends whose writes answer late, with readers behind them
  std::vector<uint64_t> lines;
  for (uint8_t s = 1; s <= 4; s++) {
    Sequence &sequence = env.work.sequence(s, 200 + 30 * s, 400);
    const uint32_t len = sequence.length + s;
    for (uint32_t pos = sequence.length; pos < len; pos++) {
      const uint64_t line = env.work.token_addr(sequence, 0, pos, false);
      add_latency(bench, line, kTokenBytes, 600);
      lines.push_back(line);
    }
    bench.sw.submit(env.work.job(s, 0, len, s, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, len, 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.wait(
      [&] {
        for (uint64_t line : lines)
          if (append_writes_in(bench, line, line + kTokenBytes) > 0) return bench.axi.writes_in_flight() > 0;
        return false;
      },
      kJobTimeout, "an append write in flight");

  bench.set_reset(true);
  bench.tick(10);
  const uint64_t id = bench.regs.enqueue_read(reg::kStatus);
  bench.set_reset(false);
  const uint64_t release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the read in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == release, "read presented in cycle %llu, reset released for %llu",
           static_cast<unsigned long long>(bench.regs.op(id).first_cycle), static_cast<unsigned long long>(release));
  TB_CHECK(bench.regs.op(id).result == 1, "STATUS reads 0x%08x in the first cycle after reset", bench.regs.op(id).result);
  TB_CHECK(bench.read(reg::kSeqFailed) == 0, "SEQ_FAILED0 reads 0x%08x after reset", bench.read(reg::kSeqFailed));
  TB_CHECK(bench.read(reg::counter(reg::kSaturations)) == 0, "saturation counter not reset");
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");

  // fresh pages for the jobs after the reset, since the interrupted writes left
  // their lines in an unknown state; sequence 5 appends again without SEQ_CLEAR
  bench.sw.init();
  for (uint8_t s : {1, 5}) {
    env.work.sequence(s, 60, 96);
    bench.sw.submit(env.work.job(s, 0, 64, 4, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 65, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 65, 2, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

// The failing append ends at position 48, the first of page 3, with n = 2 on the ROWS=32
// harness and 1 on ROWS=8. The entry of page 3 has the invalid bit (sequence 1) or lies past
// the pool (sequence 2). The younger jobs use pages 0 to 2 only, so that they cannot fault on
// their own table entries before the mark.
TB_TEST(append_table_fault_appended_position, 0x5EED0514, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const int n = std::min(2, Bench::rows() / 8);
  const uint32_t length = 49 - n;
  const uint32_t bad_entries[] = {0x80000000u, env.work.layout.pool_pages};
  for (uint8_t s = 1; s <= 2; s++) {
    Sequence &sequence = env.work.sequence(s, length, 80);
    bench.poke32(sequence.table + 4 * 3, bad_entries[s - 1]);
    bench.sw.submit(env.work.job(s, 0, 49, n, true), expect_append_failed(kTableFault));
    bench.sw.submit(env.work.job(s, 0, 48, 1, true), expect_dependency(true));
    bench.sw.submit(env.work.job(s, 0, 48, 1, false), expect_dependency(true));
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // page 2 holds the failing append's first position (n = 2) and the younger rewrite's
  for (uint8_t s = 1; s <= 2; s++) {
    const Sequence &sequence = env.work.seq(s);
    uint64_t written = 0;
    for (uint32_t pos = 32; pos < 48; pos++)
      for (bool value : {false, true}) {
        const uint64_t line = env.work.token_addr(sequence, 0, pos, value);
        written += append_writes_in(bench, line, line + kTokenBytes);
      }
    const uint64_t pair = env.work.scale_addr(env.work.k_page(sequence, 0, 47));
    written += append_writes_in(bench, pair, pair + 8);
    TB_CHECK(written == 0, "sequence %u: %" PRIu64 " writes to page 2 by appends that failed", s, written);
    check_seq_failed(bench, s, true);
  }

  // held while the flag is set, then retried with the entries repaired
  bench.sw.run(env.work.job(1, 0, 47, 1, false), expect_dependency());
  bench.sw.wait_done(kJobTimeout);
  for (uint8_t s = 1; s <= 2; s++) {
    Sequence &sequence = env.work.seq(s);
    bench.sw.seq_clear(s);
    bench.poke32(sequence.table + 4 * 3, sequence.entries[3]);
    sequence.length = length;
    bench.sw.submit(env.work.job(s, 0, 49, n, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 50, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 50, n, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

}  // namespace tb
