#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

void add_latency(Bench &bench, uint64_t lo, uint64_t len, int extra) {
  bench.axi.latency_rules.push_back(LatencyRule{lo, lo + len, extra});
}

uint64_t first_read_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) return read.cycle;
  return 0;
}

uint64_t last_read_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t last = 0;
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) last = std::max(last, read.cycle);
  return last;
}

// scale pairs of every page of a one-head sequence
std::pair<uint64_t, uint64_t> scale_range(const Env &env, const Sequence &sequence) {
  const auto [low, high] = std::minmax_element(sequence.entries.begin(), sequence.entries.end());
  return {env.work.scale_addr(*low), env.work.scale_addr(*high + 2)};
}

std::pair<uint64_t, uint64_t> pool_range(const Env &env, const Sequence &sequence) {
  const auto [low, high] = std::minmax_element(sequence.entries.begin(), sequence.entries.end());
  const uint64_t base = env.work.layout.pool_base;
  return {base + uint64_t{kPageBytes} * *low, base + uint64_t{kPageBytes} * (*high + 2)};
}

struct PairRun {
  uint64_t first_kv = 0;      // cycles after the doorbell
  uint64_t last_scale = 0;
  bool aborted = false;
  bool pairs_owed = false;    // KV reads issued and scale reads unanswered at the abort
};

// A 128-token job of sequence 1 whose scale reads take 167 cycles against 50 for its KV
// reads, aborted at a given cycle, then a job of sequence 2 whose pages carry their own scales.
PairRun kill_pair_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 50;
  bench.axi.config.latency_max = 50;
  bench.axi.config.r_stall = 0.0;
  env.start();
  const Sequence &killed = env.work.sequence(1, 128);
  const Sequence &clean = env.work.sequence(2, 128);
  const auto [scale_lo, scale_hi] = scale_range(env, killed);
  const auto [pool_lo, pool_hi] = pool_range(env, killed);
  add_latency(bench, scale_lo, scale_hi - scale_lo, 117);
  const uint16_t index =
      bench.sw.submit(env.work.job(1, 0, 128, 1, false), abort_at < 0 ? expect_ok() : expect_status({kAborted, kOk}));
  bench.sw.submit(env.work.job(2, 0, 128, 1, false), expect_ok());
  bench.sw.doorbell();
  const uint64_t start = bench.cycle();
  PairRun run;
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    const uint64_t kv = first_read_in(bench, pool_lo, pool_hi);
    const uint64_t scale = last_read_in(bench, scale_lo, scale_hi);
    run.pairs_owed = kv != 0 && scale != 0 && bench.cycle() < scale + 167;
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);
  const uint64_t kv = first_read_in(bench, pool_lo, pool_hi);
  const uint64_t scale = last_read_in(bench, scale_lo, scale_hi);
  run.first_kv = kv > start ? kv - start : 0;
  run.last_scale = scale > start ? scale - start : 0;
  const Job *job = bench.sb.find(index);
  if (!job || !job->done) TB_FATAL("abort at +%" PRId64 ": the first job has no record", abort_at);
  run.aborted = job->record.status == kAborted;
  env.finish();
  return run;
}

struct LineRun {
  bool aborted = false;
  bool before_line = false;   // the abort came before the job's first table read
};

// Three split jobs of other sequences fill the walker slots and the grant queue while every
// table read takes 167 cycles. The job under test, split too, is aborted a given number of
// cycles after the walker takes its first partition.
LineRun early_abort_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 128;
  bench.axi.config.latency_min = 50;
  bench.axi.config.latency_max = 50;
  bench.axi.config.r_stall = 0.0;
  env.start();
  for (uint8_t s = 1; s <= 3; s++) env.work.sequence(s, 384);
  const Sequence &target = env.work.sequence(4, 384);
  env.work.sequence(5, 128);
  add_latency(bench, env.work.layout.table_area, 0x1'0000'0000ull, 117);
  for (uint8_t s = 1; s <= 3; s++) bench.sw.submit(env.work.job(s, 0, 384, 1, false), expect_ok());
  const uint16_t index =
      bench.sw.submit(env.work.job(4, 0, 384, 1, false), abort_at < 0 ? expect_ok() : expect_status({kAborted, kOk}));
  bench.sw.submit(env.work.job(5, 0, 128, 1, false), expect_ok());
  bench.sw.doorbell();
  uint64_t abort_cycle = 0;
  if (abort_at >= 0) {
    bench.wait([&] { return bench.fetch_reports.released(target.table) != 0; }, kJobTimeout,
               "release of the job under test");
    bench.tick(static_cast<uint64_t>(abort_at));
    abort_cycle = bench.cycle();
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);
  LineRun run;
  const Job *job = bench.sb.find(index);
  if (!job || !job->done) TB_FATAL("abort at +%" PRId64 ": the job under test has no record", abort_at);
  run.aborted = job->record.status == kAborted;
  const uint64_t line = first_read_in(bench, target.table, target.table + 4 * target.entries.size());
  run.before_line = run.aborted && (line == 0 || line > abort_cycle);
  env.finish();
  return run;
}

}  // namespace

// aborts from before the first KV read to after the last scale pair of the job returns
TB_TEST(walk_kill_pair_window, 0x5EED0C01, 8) {
  const PairRun calibration = kill_pair_run(seed, -1);
  if (calibration.first_kv == 0 || calibration.last_scale == 0) TB_FATAL("no KV or scale read in the run without an abort");
  int aborted = 0;
  int owed = 0;
  int runs = 0;
  const int64_t from = static_cast<int64_t>(calibration.first_kv) - 8;
  const int64_t to = static_cast<int64_t>(calibration.last_scale) + 170;
  for (int64_t at = std::max<int64_t>(0, from); at <= to; at += 6) {
    const PairRun run = kill_pair_run(seed, at);
    aborted += run.aborted ? 1 : 0;
    owed += run.aborted && run.pairs_owed ? 1 : 0;
    runs++;
  }
  TB_INFO("first KV read at +%" PRIu64 ", last scale read at +%" PRIu64 ": %d of %d runs aborted, %d with pairs owed",
          calibration.first_kv, calibration.last_scale, aborted, runs, owed);
  TB_CHECK(owed >= 10, "only %d aborts came while taken records owed their scale pairs", owed);
}

// aborts in the cycles after the release of a split job whose table reads wait
TB_TEST(walk_abort_before_first_line, 0x5EED0C02, 8) {
  int aborted = 0;
  int early = 0;
  int runs = 0;
  for (int64_t at : {0, 1, 2, 3, 4, 5, 6, 7, 10, 20, 40, 80}) {
    const LineRun run = early_abort_run(seed, at);
    aborted += run.aborted ? 1 : 0;
    early += run.before_line ? 1 : 0;
    runs++;
  }
  TB_INFO("%d of %d runs aborted, %d before the job's first table read", aborted, runs, early);
  TB_CHECK(early >= 3, "only %d aborts came before the job's first table read", early);
}

}  // namespace tb
