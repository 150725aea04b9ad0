#include <algorithm>
#include <tuple>

#include "tests.h"

namespace tb {

namespace {

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

Expect expect_append_failed(uint8_t status, bool reads_kv = true) {
  Expect expect = expect_status({status}, reads_kv);
  expect.committed = 0;
  return expect;
}

void add_error(Bench &bench, uint64_t lo, uint64_t len, bool write) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = write;
  bench.axi.error_rules.push_back(rule);
}

void add_latency(Bench &bench, uint64_t lo, uint64_t len, int extra) {
  bench.axi.latency_rules.push_back(LatencyRule{lo, lo + len, extra});
}

uint64_t writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

// both lines of one appended position
uint64_t token_writes(const Env &env, const Sequence &sequence, uint32_t pos) {
  uint64_t count = 0;
  for (bool value : {false, true}) {
    const uint64_t line = env.work.token_addr(sequence, 0, pos, value);
    count += writes_in(env.bench, line, line + kTokenBytes);
  }
  return count;
}

// pages of a one-head sequence lie between its first and last entries
std::pair<uint64_t, uint64_t> pool_range(const Env &env, const Sequence &sequence) {
  const uint64_t base = env.work.layout.pool_base;
  return {base + uint64_t{kPageBytes} * sequence.entries.front(),
          base + uint64_t{kPageBytes} * (sequence.entries.back() + 2)};
}

uint64_t first_read_cycle(const Bench &bench, uint64_t lo, uint64_t hi) {
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) return read.cycle;
  return 0;
}

// split and unsplit jobs, appends included, that must end OK
void clean_batch(Env &env, uint8_t first_seq) {
  Bench &bench = env.bench;
  const uint32_t part_len = bench.sw.cfg.part_len;
  for (uint8_t s = first_seq; s < first_seq + 3; s++) {
    const uint32_t len = 2 * part_len + 17 + 40 * (s - first_seq);
    env.work.sequence(s, len, len + 32);
    bench.sw.submit(env.work.job(s, 0, len + 1, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, len + 1, 1, false), expect_ok());
    bench.sw.submit(env.work.job(s, 0, std::min<uint32_t>(part_len, 50), 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
}

uint64_t read_bytes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t bytes = 0;
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) bytes += std::min(read.end, hi) - std::max(read.addr, lo);
  return bytes;
}

struct AddressWatch : AxiObserver {
  void on_write_address(WriteBurst &burst) override { accepted.emplace_back(burst.accept_cycle, burst.addr); }
  void on_write_response(const WriteBurst &burst) override {
    if (burst.resp != kRespOkay) failed.push_back(burst.addr);
  }
  std::vector<std::pair<uint64_t, uint64_t>> accepted;
  std::vector<uint64_t> failed;
};

}  // namespace

TB_TEST(hazard_first_token_appends_max_write_latency, 0x5EED0B01, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 167;
  bench.axi.config.latency_max = 167;
  env.start();

  // every job is the first token of its sequence, so its only position comes by bypass
  for (uint8_t s = 1; s <= 8; s++) {
    env.work.sequence(s, 0, 64);
    bench.sw.submit(env.work.job(s, 0, 1, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  for (uint32_t len = 2; len <= 4; len++)
    for (uint8_t s = 1; s <= 8; s++) bench.sw.submit(env.work.job(s, 0, len, 1, true), expect_append_ok());
  for (uint8_t s = 1; s <= 8; s++) bench.sw.submit(env.work.job(s, 0, 4, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(hazard_first_token_nan_source, 0x5EED0B02, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 64;
  env.start();
  env.work.sequence(1, 0, 32);
  const Descriptor invalid = env.work.job(1, 0, 1, 1, true);
  bench.poke16(invalid.source_ptr + 256 + 2 * 17, 0x7FC0);
  bench.sw.submit(invalid, expect_append_failed(kSourceInvalid));
  bench.sw.submit(env.work.job(1, 0, 2, 1, true), expect_append_failed(kDependency));
  for (uint8_t s = 2; s <= 6; s++) {
    env.work.sequence(s, s == 2 ? 0 : 20 * s, 128);
    const uint32_t len = s == 2 ? 1 : 20 * s + 1;
    bench.sw.submit(env.work.job(s, 0, len, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, len + 1, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK((bench.read(reg::kSeqFailed) & 2) != 0, "sequence 1 not marked failed after a NaN source");

  bench.sw.seq_clear(1);
  bench.sw.submit(env.work.job(1, 0, 1, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 2, 1, true), expect_append_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  clean_batch(env, 10);
  env.finish();
}

namespace {

// sequence 1 has no tokens yet; A appends position 0, B of sequence 1 follows it and
// appends of sequences 2 to 4 run alongside; A is aborted at a fixed cycle after the doorbell
struct FirstTokenRun {
  uint64_t source_read = 0;
  bool committed = false;
};

FirstTokenRun first_token_abort_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  bench.sw.cfg.part_len = 64;
  bench.axi.config.latency_min = 100;
  bench.axi.config.latency_max = 100;
  bench.axi.config.r_stall = 0.0;
  env.start();
  const Sequence &sequence = env.work.sequence(1, 0, 32);
  const Descriptor append = env.work.job(1, 0, 1, 1, true);
  Expect first = expect_status({kAborted, kOk});
  Expect younger = expect_status({kOk, kDependency});
  if (abort_at < 0) {
    first = expect_append_ok();
    younger = expect_append_ok();
  }
  const uint16_t index = bench.sw.submit(append, first);
  const uint16_t later = bench.sw.submit(env.work.job(1, 0, 2, 1, true), younger);
  for (uint8_t s = 2; s <= 4; s++) {
    env.work.sequence(s, 0, 32);
    bench.sw.submit(env.work.job(s, 0, 1, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 2, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  const uint64_t start = bench.cycle();
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);

  FirstTokenRun run;
  const uint64_t read = first_read_cycle(bench, append.source_ptr, append.source_ptr + kSourceTokenBytes);
  run.source_read = read > start ? read - start : 0;
  const Job *job = bench.sb.find(index);
  const Job *next = bench.sb.find(later);
  if (!job || !job->done || !next || !next->done) TB_FATAL("abort at +%" PRId64 ": a job has no record", abort_at);
  run.committed = job->record.committed();

  const uint64_t written = token_writes(env, sequence, 0);
  const bool marked = (bench.read(reg::kSeqFailed) & 2) != 0;
  if (run.committed) {
    TB_CHECK(written > 0, "abort at +%" PRId64 ": A committed without writing position 0", abort_at);
    TB_CHECK(!marked, "abort at +%" PRId64 ": A committed and sequence 1 is marked failed", abort_at);
    TB_CHECK(next->record.status == kOk && next->record.committed(),
             "abort at +%" PRId64 ": A committed, B ended %s with committed %d", abort_at,
             status_name(next->record.status), next->record.committed() ? 1 : 0);
  } else {
    TB_CHECK(job->record.status == kAborted, "abort at +%" PRId64 ": A ended %s without its append", abort_at,
             status_name(job->record.status));
    TB_CHECK(written == 0, "abort at +%" PRId64 ": A's append failed after writing position 0", abort_at);
    TB_CHECK(marked, "abort at +%" PRId64 ": A's append failed and sequence 1 is not marked", abort_at);
    TB_CHECK(next->record.status == kDependency && !next->record.committed(),
             "abort at +%" PRId64 ": A's append failed, B ended %s", abort_at, status_name(next->record.status));
    bench.sw.seq_clear(1);
  }
  clean_batch(env, 10);
  env.finish();
  return run;
}

}  // namespace

// aborts around the reservation, which comes just before the source read, and around
// the cycle in which the token is taken, one latency after the source read
TB_TEST(hazard_first_token_abort_sweep, 0x5EED0B03, 8) {
  const FirstTokenRun calibration = first_token_abort_run(seed, -1);
  if (calibration.source_read == 0) TB_FATAL("no source read in the run without an abort");
  const int64_t read = static_cast<int64_t>(calibration.source_read);
  std::vector<int64_t> cycles;
  for (int64_t offset : {-24, -12, -6, -3, -1, 0, 2}) cycles.push_back(read + offset);
  for (int64_t offset : {-6, -2, 0, 1, 2, 3, 4, 6, 10, 20, 40}) cycles.push_back(read + 100 + offset);
  int committed = 0;
  for (int64_t at : cycles) committed += first_token_abort_run(seed, std::max<int64_t>(0, at)).committed ? 1 : 0;
  TB_INFO("source read at +%" PRId64 ": %d of %zu aborted appends committed", read, committed, cycles.size());
  TB_CHECK(committed > 0 && committed < static_cast<int>(cycles.size()),
           "the sweep did not reach both sides of the reservation");
}

TB_TEST(hazard_split_last_beat_error, 0x5EED0B04, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 256;
  bench.sb.keep_write_log = true;
  env.start();

  // the final V page of partition 2 answers long after partitions 0 and 1 have drained
  const uint32_t len = 3 * 256;
  Sequence &sequence = env.work.sequence(1, len);
  const uint64_t v_page = env.work.layout.pool_base + uint64_t{kPageBytes} * (sequence.entries.back() + 1);
  const uint64_t last_line = v_page + kPageBytes - 64;
  add_error(bench, last_line, 64, false);
  add_latency(bench, v_page, kPageBytes, 4000);
  const Descriptor desc = env.work.job(1, 0, len, 1, false);
  bench.sw.run(desc, expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);

  uint64_t error_cycle = 0;
  for (const auto &beat : bench.sb.read_errors)
    if (beat.beat_addr == last_line) error_cycle = beat.cycle;
  TB_CHECK(error_cycle != 0, "the last beat of the final V page was not answered with SLVERR");
  const uint64_t scratch_end = desc.scratch_ptr + scratch_bytes(desc.n(), 3);
  for (uint32_t part = 0; part < 2; part++) {
    const bool written = std::any_of(bench.sb.writes.begin(), bench.sb.writes.end(), [&](const Scoreboard::WriteLog &write) {
      return write.addr >= desc.scratch_ptr && write.addr < scratch_end && scratch_partition(desc, 3, write.addr) == part &&
             write.cycle < error_cycle;
    });
    TB_CHECK(written, "partition %u wrote no partial before the error beat", part);
  }

  bench.axi.error_rules.clear();
  bench.axi.latency_rules.clear();
  env.work.sequence(2, 700);
  env.work.sequence(3, 200);
  bench.sw.submit(env.work.job(2, 0, 700, 1, false), expect_ok());
  bench.sw.submit(env.work.job(3, 0, 200, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(hazard_abort_long_split_issue, 0x5EED0B05, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 16;
  env.start();

  // each job of 125 partitions is aborted once a third of its KV bytes have been requested
  const uint32_t len = 2000;
  for (uint8_t s = 1; s <= 4; s++) {
    const Sequence &sequence = env.work.sequence(s, len);
    const auto [lo, hi] = pool_range(env, sequence);
    const uint16_t index = bench.sw.run(env.work.job(s, 0, len, 1, false), expect_status({kAborted}));
    bench.wait([&, lo = lo, hi = hi] { return read_bytes_in(bench, lo, hi) >= uint64_t{len} * 2 * kTokenBytes / 3; },
               kJobTimeout, "partition issue of the long job");
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kAborts, 4, "aborts");

  // mixed batch with 64-token partitions
  bench.sw.enable(false);
  bench.wait([&] { return (bench.read(reg::kStatus) & reg::kIdle) != 0; }, 20000, "STATUS.IDLE");
  Config config = bench.sw.cfg;
  config.part_len = 64;
  bench.sw.configure(config);
  bench.sw.enable(true);
  for (uint8_t s = 10; s < 16; s++) {
    const uint32_t seq_len = 20 + 45 * (s - 10);
    env.work.sequence(s, seq_len, seq_len + 16);
    bench.sw.submit(env.work.job(s, 0, seq_len, 1, false), expect_ok());
    bench.sw.submit(env.work.job(s, 0, seq_len + 1, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, std::min<uint32_t>(seq_len + 1, 64), 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

// jobs of 120 partitions and 32 rows combine while split and unsplit jobs of other sequences run
void long_combines(uint64_t seed, int count) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 16;
  env.start();
  for (uint8_t s = 1; s <= count; s++) {
    env.work.sequence(s, 120 * 16, 120 * 16 + 16);
    bench.sw.submit(env.work.job(s, 0, 120 * 16, 4, false), expect_ok());
    bench.sw.submit(env.work.job(s, 0, 100, 1, false), expect_ok());
    bench.sw.submit(env.work.job(s, 0, 9, 2, false), expect_ok());
  }
  for (uint8_t s = 10; s < 16; s++) {
    const uint32_t len = 30 + 40 * (s - 10);
    env.work.sequence(s, len, len + 16);
    bench.sw.submit(env.work.job(s, 0, len, 2, false), expect_ok());
    bench.sw.submit(env.work.job(s, 0, len + 1, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(s, 0, 5 + s, 4, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(2 * kJobTimeout);
  env.finish();
}

}  // namespace

TB_TEST(hazard_long_combine_one, 0x5EED0B06, 32) { long_combines(seed, 1); }

TB_TEST(hazard_long_combine_two, 0x5EED0B07, 32) { long_combines(seed, 2); }

TB_TEST(hazard_marked_append_write_withdrawn, 0x5EED0B08, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  bench.sw.cfg.part_len = 64;
  AddressWatch watch;
  bench.axi.add_observer(&watch);
  env.start();

  // A appends the last position of page 2 and its K write fails late; B opens page 3,
  // so no tracker range of A holds B's writes, and they wait at the write arbiter
  // behind A's output write, which is held on AW by the stall
  const Sequence &sequence = env.work.sequence(1, 47, 80);
  const Descriptor older = env.work.job(1, 0, 48, 1, true);
  const Descriptor younger = env.work.job(1, 0, 49, 1, true);
  const uint64_t older_k = env.work.token_addr(sequence, 0, 47, false);
  const uint64_t older_v = env.work.token_addr(sequence, 0, 47, true);
  const uint64_t pair = env.work.scale_addr(env.work.k_page(sequence, 0, 48));
  add_error(bench, older_k, kTokenBytes, true);
  add_latency(bench, older_k, kTokenBytes, 3000);
  add_latency(bench, younger.source_ptr, kSourceTokenBytes, 1000);
  bench.sw.submit(older, expect_append_failed(kWriteError));
  const uint16_t marked = bench.sw.submit(younger, expect_append_failed(kDependency));
  bench.sw.doorbell();

  auto accepted_in = [&](uint64_t lo, uint64_t hi) {
    return std::count_if(watch.accepted.begin(), watch.accepted.end(),
                         [&](const auto &entry) { return entry.second >= lo && entry.second < hi; });
  };
  bench.wait([&] { return accepted_in(older_k, older_k + kTokenBytes) > 0 && accepted_in(older_v, older_v + kTokenBytes) > 0; },
             kJobTimeout, "A's append writes");
  bench.axi.config.aw_stall = 1.0;
  const size_t before_stall = watch.accepted.size();

  bench.wait([&] { return !watch.failed.empty(); }, kJobTimeout, "A's failing write response");
  TB_CHECK(watch.failed.front() == older_k, "write error at 0x%" PRIx64 ", expected A's K line", watch.failed.front());
  const uint64_t younger_read = first_read_cycle(bench, younger.source_ptr, younger.source_ptr + kSourceTokenBytes);
  TB_CHECK(younger_read != 0 && younger_read + 1500 < bench.cycle(),
           "B's source read at cycle %" PRIu64 " is not well ahead of A's write response at %" PRIu64, younger_read,
           bench.cycle());
  const uint64_t release = bench.cycle();
  bench.tick(300);
  TB_CHECK(watch.accepted.size() == before_stall, "a write address was accepted while AW was stalled");
  bench.axi.config.aw_stall = 0.0;
  bench.sw.wait_done(kJobTimeout);
  const uint64_t held = watch.accepted.size() > before_stall ? watch.accepted[before_stall].second : 0;
  TB_INFO("B's source read at %" PRIu64 ", A's write error by %" PRIu64 ", held address 0x%" PRIx64
          " (A's output at 0x%" PRIx64 ")", younger_read, release, held, older.out_ptr);

  TB_CHECK(token_writes(env, sequence, 48) == 0, "B was marked with its writes unsent, yet wrote position 48 %" PRIu64 " times",
           token_writes(env, sequence, 48));
  TB_CHECK(writes_in(bench, pair, pair + 8) == 0, "B was marked with its writes unsent, yet wrote the scale pair of page 3");
  TB_CHECK((bench.read(reg::kSeqFailed) & 2) != 0, "sequence 1 not marked failed after A's write error");

  bench.sw.seq_clear(1);
  bench.axi.error_rules.clear();
  bench.axi.latency_rules.clear();
  bench.sw.submit(env.work.job(1, 0, 48, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 49, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 49, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  clean_batch(env, 10);
  env.finish();
}

namespace {

struct FailedWrites : AxiObserver {
  explicit FailedWrites(Bench &owner) : bench(owner) { owner.axi.add_observer(this); }
  void on_write_response(const WriteBurst &burst) override {
    if (burst.resp == kRespSlverr || burst.resp == kRespDecerr)
      failed.emplace_back(bench.cycle(), burst.addr);
    else
      okay.emplace_back(bench.cycle(), burst.addr, burst.end());
  }
  void on_read_address(const ReadBurst &burst) override {
    reads.push_back(Read{burst.valid_cycle, burst.port, burst.addr, burst.end()});
  }
  // OKAY response of the last write burst overlapping [lo, hi) before cycle, 0: none
  uint64_t okay_before(uint64_t lo, uint64_t hi, uint64_t cycle) const {
    uint64_t last = 0;
    for (const auto &[when, first, end] : okay)
      if (first < hi && end > lo && when < cycle) last = when;
    return last;
  }
  struct Read {
    uint64_t rise;
    int port;
    uint64_t addr;
    uint64_t end;
  };
  Bench &bench;
  std::vector<std::pair<uint64_t, uint64_t>> failed;
  std::vector<std::tuple<uint64_t, uint64_t, uint64_t>> okay;
  std::vector<Read> reads;
};

enum class TailFailure { kPairWrite, kSource, kOlderWrite };

// A opens page 1 of a fresh sequence and fails after its reservation, or an older append O
// fails while A holds the pair. B appends the next positions into page 1, so its tail scale-pair
// read waits on A's pair, and C reads B's positions. B and C are marked at most 16 cycles after
// the failing response or beat. A read of the pair by them must rise after A's pair write was
// answered OKAY and within those 16 cycles, so a pair that A never wrote is never read.
void marked_tail_round(Env &env, const FailedWrites &watch, uint8_t seq_id, TailFailure failure) {
  constexpr int kLate = 3000;
  Bench &bench = env.bench;
  const int n = std::min(2, Bench::rows() / 8);
  const bool older_fails = failure == TailFailure::kOlderWrite;
  Sequence &sequence = env.work.sequence(seq_id, older_fails ? 16 - n : 16, 64);
  const uint64_t pair = env.work.scale_addr(env.work.k_page(sequence, 0, 16));

  if (older_fails) {
    const Descriptor first = env.work.job(seq_id, 0, 16, n, true);
    const uint64_t line = env.work.token_addr(sequence, 0, 15, false);
    add_error(bench, line, kTokenBytes, true);
    add_latency(bench, line, kTokenBytes, kLate);
    bench.sw.submit(first, expect_append_failed(kWriteError));
  }
  const Descriptor older = env.work.job(seq_id, 0, 16 + n, n, true);
  const Descriptor younger = env.work.job(seq_id, 0, 16 + 2 * n, n, true);
  const Descriptor reader = env.work.job(seq_id, 0, 16 + 2 * n, 1, false);
  if (failure == TailFailure::kPairWrite) {
    add_error(bench, pair, 8, true);
    add_latency(bench, pair, 8, kLate);
  } else if (failure == TailFailure::kSource) {
    add_error(bench, older.source_ptr, 64, false);
    add_latency(bench, older.source_ptr, kSourceTokenBytes * n, kLate);
  }
  uint8_t older_status = kWriteError;
  if (older_fails) older_status = kDependency;
  if (failure == TailFailure::kSource) older_status = kReadError;
  bench.sw.submit(older, expect_append_failed(older_status));
  bench.sw.submit(younger, expect_append_failed(kDependency));
  bench.sw.submit(reader, expect_status({kDependency}));
  const size_t errors_before = bench.sb.read_errors.size();
  const size_t failed_before = watch.failed.size();
  bench.sw.doorbell();

  uint64_t failed_cycle = 0;
  if (failure == TailFailure::kSource) {
    bench.wait([&] { return bench.sb.read_errors.size() > errors_before; }, kJobTimeout, "A's failing source beat");
    failed_cycle = bench.sb.read_errors[errors_before].cycle;
  } else {
    bench.wait([&] { return watch.failed.size() > failed_before; }, kJobTimeout, "the failing append write response");
    failed_cycle = watch.failed[failed_before].first;
  }
  const uint64_t younger_query = first_read_cycle(bench, younger.query_ptr, younger.query_ptr + kQueryRowBytes);
  TB_CHECK(younger_query != 0, "setup: B had issued no Q read when the append failed in cycle %" PRIu64,
           failed_cycle);
  TB_CHECK(first_read_cycle(bench, pair, pair + 8) == 0,
           "setup: the pair was read before the append failed in cycle %" PRIu64, failed_cycle);
  bench.sw.wait_done(kJobTimeout);

  uint64_t pair_reads = 0;
  int bad_reads = 0;
  for (const auto &read : watch.reads) {
    if (read.addr >= pair + 8 || read.end <= pair) continue;
    pair_reads++;
    const uint64_t written = watch.okay_before(pair, pair + 8, read.rise);
    const bool late = read.rise > failed_cycle + 16;
    TB_INFO("sequence %u: pair read on rd%d from cycle %" PRIu64 ", A's pair write answered OKAY in cycle %" PRIu64,
            seq_id, read.port, read.rise, written);
    if ((written == 0 || late) && ++bad_reads <= 4)
      TB_ERROR("sequence %u: tail scale pair of page 1 read on rd%d from cycle %" PRIu64 ", %" PRId64
               " cycles after the failing handshake, %s",
               seq_id, read.port, read.rise, static_cast<int64_t>(read.rise - failed_cycle),
               written == 0 ? "before A's pair write was answered OKAY" : "after the bound of the mark");
  }
  TB_INFO("sequence %u: B's Q read in cycle %" PRIu64 ", append failed in cycle %" PRIu64 ", %" PRIu64
          " reads of the pair",
          seq_id, younger_query, failed_cycle, pair_reads);
  TB_CHECK((bench.read(reg::kSeqFailed) & (1u << seq_id)) != 0, "sequence %u not marked failed", seq_id);

  bench.sw.seq_clear(seq_id);
  bench.axi.error_rules.clear();
  bench.axi.latency_rules.clear();
  if (older_fails) bench.sw.submit(env.work.job(seq_id, 0, 16, n, true), expect_append_ok());
  bench.sw.submit(env.work.job(seq_id, 0, 16 + n, n, true), expect_append_ok());
  bench.sw.submit(env.work.job(seq_id, 0, 16 + 2 * n, n, true), expect_append_ok());
  bench.sw.submit(env.work.job(seq_id, 0, 16 + 2 * n, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
}

}  // namespace

// the failing write is A's scale pair, A's source read, or the K line of an older append
TB_TEST(hazard_marked_tail_scale_read, 0x5EED0B09, 8) {
  Env env(seed);
  FailedWrites watch(env.bench);
  env.start();
  marked_tail_round(env, watch, 1, TailFailure::kPairWrite);
  marked_tail_round(env, watch, 2, TailFailure::kSource);
  marked_tail_round(env, watch, 3, TailFailure::kOlderWrite);
  clean_batch(env, 10);
  env.finish();
}

}  // namespace tb
