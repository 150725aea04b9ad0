#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

void check_seq_failed(Bench &bench, uint8_t seq, bool want) {
  const uint32_t bits = bench.read(static_cast<uint16_t>(reg::kSeqFailed + 4 * (seq / 32)));
  const bool set = (bits >> (seq % 32)) & 1;
  TB_CHECK(set == want, "SEQ_FAILED flag of sequence %u is %d, expected %d", seq, set ? 1 : 0, want ? 1 : 0);
}

enum class Placement { Early, Late };

// Q read error of an append job, then a younger append and a reader of its sequence
void append_query_error(uint64_t seed, Placement placement) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const int n = std::min(3, Bench::rows() / 8);
  constexpr uint32_t kLength = 40;
  constexpr int kDelay = 3000;
  env.work.sequence(1, kLength, 80);

  const Descriptor failing = env.work.job(1, 0, kLength + n, n, true);
  const uint64_t query_end = failing.query_ptr + uint64_t{kQueryRowBytes} * 8 * n;
  const uint64_t error_line = failing.query_ptr + 64 * bench.rng.range(0, 32 * n - 1);
  ErrorRule rule;
  rule.lo = error_line;
  rule.hi = error_line + 64;
  bench.axi.error_rules.push_back(rule);

  // early: the table line and the source answer late, so the append cannot reserve before the
  // Q error; late: the Q read answers late, after the append has written
  if (placement == Placement::Early) {
    bench.axi.latency_rules.push_back(LatencyRule{failing.table_ptr, failing.table_ptr + 64, kDelay});
    bench.axi.latency_rules.push_back(
        LatencyRule{failing.source_ptr, failing.source_ptr + uint64_t{kSourceTokenBytes} * n, kDelay});
  } else {
    bench.axi.latency_rules.push_back(LatencyRule{failing.query_ptr, query_end, kDelay});
  }

  const uint16_t first = bench.sw.submit(failing);
  const uint16_t second = bench.sw.submit(env.work.job(1, 0, kLength + n + 1, 1, true));
  const uint16_t third = bench.sw.submit(env.work.job(1, 0, kLength + n + 1, 1, false));
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const Job *job = bench.sb.find(first);
  if (!job || !job->done) TB_FATAL("job %u has no record", first);
  const bool committed = job->record.committed();
  TB_INFO("%s Q error: job %u ended %s, committed %d, Q error beat %" PRIu64 ", first append write %" PRIu64
          ", table line returned %" PRIu64,
          placement == Placement::Early ? "early" : "late", first, status_name(job->record.status), committed ? 1 : 0,
          job->times.error, job->times.write, job->times.table_beat);
  TB_CHECK(job->record.status == kReadError, "job %u ended %s, expected READ_ERROR", first,
           status_name(job->record.status));
  TB_CHECK(job->times.error != 0, "job %u ended without its Q error beat", first);
  if (placement == Placement::Early) {
    TB_CHECK(job->times.table_beat == 0 || job->times.error < job->times.table_beat,
             "the Q error beat (%" PRIu64 ") came after the append's table line (%" PRIu64 ")", job->times.error,
             job->times.table_beat);
    TB_CHECK(!committed, "append committed although the Q read failed before its table line returned");
  } else {
    TB_CHECK(job->times.write != 0 && job->times.write < job->times.error,
             "the first append write (%" PRIu64 ") did not come before the Q error beat (%" PRIu64 ")",
             job->times.write, job->times.error);
    TB_CHECK(committed, "append not committed although it wrote before the Q read failed");
  }

  const Job *younger = bench.sb.find(second);
  const Job *reader = bench.sb.find(third);
  const uint8_t want = committed ? kOk : kDependency;
  TB_CHECK(younger && younger->record.status == want, "younger append ended %s, expected %s",
           younger ? status_name(younger->record.status) : "without a record", status_name(want));
  TB_CHECK(reader && reader->record.status == want, "reader ended %s, expected %s",
           reader ? status_name(reader->record.status) : "without a record", status_name(want));
  check_seq_failed(bench, 1, !committed);

  // after a failed append the positions are appended again, and a reader sees the new tokens
  if (!committed) {
    bench.sw.seq_clear(1);
    bench.axi.error_rules.clear();
    bench.axi.latency_rules.clear();
    bench.sw.submit(env.work.job(1, 0, kLength + n, n, true));
    bench.sw.submit(env.work.job(1, 0, kLength + n, n, false));
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
    check_seq_failed(bench, 1, false);
  }
  env.finish();
}

}  // namespace

TB_TEST(append_query_error_early, 0x5EED0522, 8) { append_query_error(seed, Placement::Early); }

TB_TEST(append_query_error_late, 0x5EED0523, 8) { append_query_error(seed, Placement::Late); }

}  // namespace tb
