#include <algorithm>
#include <array>
#include <string>

#include "tests.h"

namespace tb {

namespace {

struct Rate {
  uint64_t cycles = 0;
  uint64_t tokens = 0;
  double value() const { return cycles ? static_cast<double>(tokens) / cycles : 0.0; }
};

Rate measure(Bench &bench) {
  Rate rate;
  rate.cycles = bench.sb.last_record_cycle - bench.sb.first_doorbell_cycle;
  rate.tokens = bench.sb.kv_lines_requested / 4;
  return rate;
}

void report_ports(Bench &bench) {
  printf("  port  bursts   KV beats  meta beats  mean outstanding  max outstanding\n");
  for (int p = 0; p < kReadPorts; p++) {
    const PortStats &stats = bench.axi.stats(p);
    printf("  rd%d  %7llu  %9llu  %10llu  %16.2f  %15d\n", p, static_cast<unsigned long long>(stats.bursts),
           static_cast<unsigned long long>(stats.kv_beats), static_cast<unsigned long long>(stats.meta_beats),
           stats.cycles ? static_cast<double>(stats.outstanding_sum) / stats.cycles : 0.0, stats.outstanding_max);
  }
  printf("  wr   %llu beats\n", static_cast<unsigned long long>(bench.axi.write_beats()));
}

// R-channel cycles of each port, and idle cycles by the fetch monitor's reason
void report_account(const Bench &bench) {
  static const char *const kUses[kRUses] = {"KV beat", "meta beat", "stalled", "held", "idle"};
  static const char *const kStates[kFetchStates + 1] = {"issuing", "no slot", "meta limit", "no block", "scale wait",
                                                        "credit", "no part", "tracker", "no grant",
                                                        "queue full", "no report"};
  PortStats total;
  for (int p = 0; p < kReadPorts; p++) {
    const PortStats &stats = bench.axi.stats(p);
    for (int u = 0; u < kRUses; u++) total.use[u] += stats.use[u];
    for (int s = 0; s <= kFetchStates; s++) total.idle_by_state[s] += stats.idle_by_state[s];
  }
  auto cycles_of = [](const PortStats &stats) {
    uint64_t cycles = 0;
    for (uint64_t count : stats.use) cycles += count;
    return cycles;
  };

  printf("  R channel by cycle, ROWS=%d build\n  port ", Bench::rows());
  for (const char *use : kUses) printf(" %17s", use);
  printf("\n");
  for (int p = 0; p <= kReadPorts; p++) {
    const PortStats &stats = p < kReadPorts ? bench.axi.stats(p) : total;
    const double cycles = static_cast<double>(std::max<uint64_t>(cycles_of(stats), 1));
    if (p < kReadPorts)
      printf("  rd%d  ", p);
    else
      printf("  all  ");
    for (uint64_t count : stats.use)
      printf(" %10llu %5.1f%%", static_cast<unsigned long long>(count), 100.0 * static_cast<double>(count) / cycles);
    printf("\n");
  }

  printf("  idle cycles by fetch state\n  port ");
  for (const char *state : kStates) printf(" %10s", state);
  printf("\n");
  for (int p = 0; p <= kReadPorts; p++) {
    const PortStats &stats = p < kReadPorts ? bench.axi.stats(p) : total;
    if (p < kReadPorts)
      printf("  rd%d  ", p);
    else
      printf("  all  ");
    for (uint64_t count : stats.idle_by_state) printf(" %10llu", static_cast<unsigned long long>(count));
    printf("\n");
  }
  bench.fetch_reports.print_walk();
}

// idle credit cycles split by the credit that the merge head waits for
class CreditSplit {
 public:
  explicit CreditSplit(Bench &bench) : bench_(bench) {
    for (int p = 0; p < kReadPorts; p++) seen_[p] = bench.axi.stats(p).idle_by_state[kStateCredit];
    bench.fetch_reports.clear_query();
    bench.on_cycle = [this] { sample(); };
  }
  ~CreditSplit() { bench_.on_cycle = nullptr; }
  CreditSplit(const CreditSplit &) = delete;
  CreditSplit &operator=(const CreditSplit &) = delete;

  void print() const {
    uint64_t total = 0;
    for (uint64_t count : idle_) total += count;
    const double cycles = static_cast<double>(std::max<uint64_t>(total, 1));
    printf("  idle credit cycles: query %llu (%.1f%%), drain %llu (%.1f%%), unsplit %llu\n",
           static_cast<unsigned long long>(idle_[FetchReports::kCreditQuery]),
           100.0 * static_cast<double>(idle_[FetchReports::kCreditQuery]) / cycles,
           static_cast<unsigned long long>(idle_[FetchReports::kCreditDrain]),
           100.0 * static_cast<double>(idle_[FetchReports::kCreditDrain]) / cycles,
           static_cast<unsigned long long>(idle_[FetchReports::kCreditNone]));
    bench_.fetch_reports.print_query();
  }

 private:
  // state 5 of the fetch account
  static constexpr int kStateCredit = 5;

  void sample() {
    const int kind = bench_.fetch_reports.taken_credit();
    for (int p = 0; p < kReadPorts; p++) {
      const uint64_t now = bench_.axi.stats(p).idle_by_state[kStateCredit];
      idle_[kind] += now - seen_[p];
      seen_[p] = now;
    }
  }

  Bench &bench_;
  std::array<uint64_t, kReadPorts> seen_{};
  std::array<uint64_t, FetchReports::kCredits> idle_{};
};

void report_rate(Bench &bench, const char *workload, int n, double target) {
  const Rate rate = measure(bench);
  const uint32_t counted = bench.read(reg::counter(reg::kKvTokens));
  printf("%s, n = %d, %s returns, ROWS=%d build: %.3f tokens per cycle, target %.2f (%llu tokens in %llu "
         "cycles, KV token counter %u)\n",
         workload, n, policy_name(bench.axi.policy()), Bench::rows(), rate.value(), target,
         static_cast<unsigned long long>(rate.tokens),
         static_cast<unsigned long long>(rate.cycles), counted);
  report_ports(bench);
  report_account(bench);
  TB_CHECK(counted == rate.tokens, "KV token counter %u, %llu tokens read", counted,
           static_cast<unsigned long long>(rate.tokens));
  // the rate target, the check that known_issues.list names for the perf tests that miss it
  TB_CHECK_ID("perf.read_rate", rate.value() >= target, "%s at %.3f tokens per cycle, target %.2f", workload,
              rate.value(), target);
}

void decode_batch(uint64_t seed, int n, ReturnPolicy policy) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.policy = policy;
  bench.sb.keep_read_log = false;
  env.start();
  Rng rng(seed ^ 0xDEC);
  for (int s = 0; s < 64; s++) {
    const auto len = static_cast<uint32_t>(rng.range(1024, 32768));
    env.work.sequence(static_cast<uint8_t>(s), len - n, len);
    Expect expect = expect_ok();
    expect.committed = 1;
    bench.sw.submit(env.work.job(static_cast<uint8_t>(s), 0, len, n, true), expect);
  }
  bench.axi.clear_stats();
  CreditSplit credit(bench);
  bench.sw.doorbell();
  bench.sw.wait_done(40'000'000);
  report_rate(bench, "decode batch of 64 sequences", n, 0.90);
  credit.print();
  env.finish();
}

void short_jobs(uint64_t seed, int n, ReturnPolicy policy, int jobs = 256) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.policy = policy;
  bench.sb.keep_read_log = false;
  env.start();
  for (int s = 0; s < jobs; s++) {
    env.work.sequence(static_cast<uint8_t>(s), 128 - n, 128);
    Expect expect = expect_ok();
    expect.committed = 1;
    bench.sw.submit(env.work.job(static_cast<uint8_t>(s), 0, 128, n, true), expect);
  }
  bench.axi.clear_stats();
  CreditSplit credit(bench);
  bench.sw.doorbell();
  bench.sw.wait_done(4'000'000);
  const std::string workload = std::to_string(jobs) + " back-to-back 128-token jobs";
  report_rate(bench, workload.c_str(), n, 0.75);
  credit.print();
  env.finish();
}

// the same job with the row maximum fixed at position 0 or moving up mid-page
uint64_t maximum_run(uint64_t seed, bool moving) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const uint32_t len = 2048;
  Sequence &sequence = env.work.sequence(1, len);
  for (uint32_t entry : sequence.entries) env.work.set_scale(entry, 0x3C800000);
  Descriptor desc = env.work.job(1, 0, len, 1, false);
  bool negative[128];
  for (int d = 0; d < 128; d++) {
    negative[d] = bench.rng.chance(0.5);
    for (int r = 0; r < 8; r++)
      bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2 * d, negative[d] ? 0xBF80 : 0x3F80);
  }
  auto strong_token = [&](uint32_t pos, double magnitude) {
    uint8_t codes[kTokenBytes];
    for (int d = 0; d < 128; d++) codes[d] = e4m3_from_double(negative[d] ? -magnitude : magnitude);
    env.work.set_token(sequence, 0, pos, false, codes);
  };
  strong_token(0, moving ? 40.0 : 448.0);
  int step = 0;
  for (uint32_t pos = 64 + 8; pos < len; pos += 64, step++)
    strong_token(pos, moving ? 48.0 + 8.0 * step : 32.0);
  bench.axi.clear_stats();
  bench.sw.run(desc, expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t cycles = bench.sb.last_record_cycle - bench.sb.first_doorbell_cycle;
  printf("maximum %s mid-page:\n", moving ? "moving" : "fixed");
  report_ports(bench);
  report_account(bench);
  env.finish();
  return cycles;
}

}  // namespace

TB_TEST(perf_decode_batch_n1, 0x5EED0601, 8) { decode_batch(seed, 1, ReturnPolicy::kInterleaved); }
TB_TEST(perf_decode_batch_n4, 0x5EED0602, 32) { decode_batch(seed, 4, ReturnPolicy::kInterleaved); }
TB_TEST(perf_short_jobs_n1, 0x5EED0603, 8) { short_jobs(seed, 1, ReturnPolicy::kInterleaved); }
TB_TEST(perf_short_jobs_n4, 0x5EED0604, 32) { short_jobs(seed, 4, ReturnPolicy::kInterleaved); }
TB_TEST(perf_short_jobs_n4_64, 0x5EED0604, 32) { short_jobs(seed, 4, ReturnPolicy::kInterleaved, 64); }

// the same workloads and seeds with whole bursts on the R channel
TB_TEST(perf_decode_batch_n1_whole, 0x5EED0601, 8) { decode_batch(seed, 1, ReturnPolicy::kWholeBurst); }
TB_TEST(perf_decode_batch_n4_whole, 0x5EED0602, 32) { decode_batch(seed, 4, ReturnPolicy::kWholeBurst); }
TB_TEST(perf_short_jobs_n1_whole, 0x5EED0603, 8) { short_jobs(seed, 1, ReturnPolicy::kWholeBurst); }
TB_TEST(perf_short_jobs_n4_whole, 0x5EED0604, 32) { short_jobs(seed, 4, ReturnPolicy::kWholeBurst); }

TB_TEST(perf_moving_max, 0x5EED0605, 8) {
  const uint64_t flat = maximum_run(seed, false);
  const uint64_t moving = maximum_run(seed, true);
  printf("moving maximum, ROWS=%d build: %llu cycles with the maximum fixed, %llu with it moving mid-page\n",
         Bench::rows(), static_cast<unsigned long long>(flat), static_cast<unsigned long long>(moving));
  TB_CHECK(flat == moving, "a maximum moving mid-page changes the job from %llu to %llu cycles",
           static_cast<unsigned long long>(flat), static_cast<unsigned long long>(moving));
}

}  // namespace tb
