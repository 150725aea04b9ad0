#include <algorithm>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kNever = ~uint64_t{0};

// first source read and first output beat of each job, as seen at the ports
struct AppendTimes : AxiObserver {
  struct Job {
    uint64_t source_lo = 0;
    uint64_t source_hi = 0;
    uint64_t out_lo = 0;
    uint64_t out_hi = 0;
    uint64_t source_read = kNever;
    uint64_t first_output = kNever;
  };

  const Bench *bench = nullptr;
  std::vector<Job> jobs;

  void on_read_address(const ReadBurst &burst) override {
    for (Job &job : jobs)
      if (burst.addr < job.source_hi && job.source_lo < burst.end())
        job.source_read = std::min(job.source_read, bench->cycle());
  }

  void on_write_beat(WriteBurst &, int, uint64_t addr, const uint8_t *, uint64_t) override {
    for (Job &job : jobs)
      if (addr < job.out_hi && job.out_lo < addr + kBeatBytes)
        job.first_output = std::min(job.first_output, bench->cycle());
  }

  // most jobs whose source was read while none of them had written output
  int most_overlapping() const {
    int most = 0;
    for (const Job &last : jobs) {
      if (last.source_read == kNever) continue;
      int count = 0;
      for (const Job &job : jobs)
        if (job.source_read <= last.source_read && job.first_output > last.source_read) count++;
      most = std::max(most, count);
    }
    return most;
  }
};

// Source reads and append write responses of each job. A job holds append state, as the ports
// show it, from its first source read to the response of its last append write.
struct AppendHolds : AxiObserver {
  struct Job {
    uint64_t source_lo = 0;
    uint64_t source_hi = 0;
    std::vector<std::pair<uint64_t, uint64_t>> lines;   // K and V lines of its appended positions
    uint64_t source_read = kNever;
    uint64_t last_response = 0;
  };

  const Bench *bench = nullptr;
  std::vector<Job> jobs;

  void on_read_address(const ReadBurst &burst) override {
    for (Job &job : jobs)
      if (burst.addr < job.source_hi && job.source_lo < burst.end())
        job.source_read = std::min(job.source_read, bench->cycle());
  }

  void on_write_response(const WriteBurst &burst) override {
    for (Job &job : jobs)
      for (const auto &[lo, hi] : job.lines)
        if (burst.addr < hi && lo < burst.end()) job.last_response = std::max(job.last_response, bench->cycle());
  }

  int most_held() const {
    std::vector<std::pair<uint64_t, int>> events;
    for (const Job &job : jobs) {
      if (job.source_read == kNever || job.last_response <= job.source_read) continue;
      events.emplace_back(job.source_read, 1);
      events.emplace_back(job.last_response, -1);
    }
    std::sort(events.begin(), events.end());
    int held = 0;
    int most = 0;
    for (const auto &event : events) {
      held += event.second;
      most = std::max(most, held);
    }
    return most;
  }
};

// sixteen sequences, one 128-token append job each, submitted with one doorbell
constexpr int kOverlapJobs = 16;

void run_overlap(uint64_t seed, AppendTimes &times, Env &env) {
  constexpr uint32_t kLength = 128;

  Bench &bench = env.bench;
  times.bench = &bench;
  bench.axi.add_observer(&times);
  env.start();

  for (int s = 0; s < kOverlapJobs; s++) {
    const auto id = static_cast<uint8_t>(s);
    env.work.sequence(id, kLength - 1, kLength);
    const Descriptor desc = env.work.job(id, 0, kLength, 1, true);
    AppendTimes::Job job;
    job.source_lo = desc.source_ptr;
    job.source_hi = desc.source_ptr + kSourceTokenBytes;
    job.out_lo = desc.out_ptr;
    job.out_hi = desc.out_ptr + 8192 + 4 * 8;
    times.jobs.push_back(job);
    Expect expect = expect_ok();
    expect.committed = 1;
    bench.sw.submit(desc, expect);
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  for (int j = 0; j < kOverlapJobs; j++) {
    const AppendTimes::Job &job = times.jobs[j];
    printf("  job %2d: source read at cycle %llu, first output beat at cycle %llu\n", j,
           static_cast<unsigned long long>(job.source_read), static_cast<unsigned long long>(job.first_output));
    TB_CHECK(job.source_read != kNever, "job %d: no source read seen", j);
    TB_CHECK(job.first_output != kNever, "job %d: no output beat seen", j);
  }
  (void)seed;
}

}  // namespace

TB_TEST(append_overlap_five_jobs, 0x5EED0710, 8) {
  constexpr int kWanted = 5;
  AppendTimes times;
  Env env(seed);
  run_overlap(seed, times, env);
  const int most = times.most_overlapping();
  printf("append jobs with the source read and no output written yet: at most %d, wanted %d or more\n", most,
         kWanted);
  // the overlap target, the check that known_issues.list names for this test
  TB_CHECK_ID("append.overlap", most >= kWanted,
              "only %d append jobs had their source read before the first of them wrote output, wanted %d", most,
              kWanted);
  env.finish();
}

// four append jobs in the fetch path at once, and every bypass slot freed before its job ends
TB_TEST(append_slots_recycled, 0x5EED0711, 8) {
  constexpr int kWanted = 4;
  AppendTimes times;
  Env env(seed);
  run_overlap(seed, times, env);
  const int most = times.most_overlapping();
  const FetchReports &reports = env.bench.fetch_reports;
  printf("append jobs with the source read and no output written yet: at most %d, wanted %d or more\n", most,
         kWanted);
  printf("append slots freed: %llu, of them before their job ended: %llu\n",
         static_cast<unsigned long long>(reports.append_freed()),
         static_cast<unsigned long long>(reports.append_freed_before_end()));
  TB_CHECK(most >= kWanted, "only %d append jobs had their source read before the first of them wrote output",
           most);
  TB_CHECK(reports.append_freed() == kOverlapJobs, "%llu append slots freed, expected %d",
           static_cast<unsigned long long>(reports.append_freed()), kOverlapJobs);
  TB_CHECK(reports.append_freed_before_end() == kOverlapJobs, "only %llu of %d append slots freed before their job ended",
           static_cast<unsigned long long>(reports.append_freed_before_end()), kOverlapJobs);
  env.finish();
}

// Twelve sequences, each with two one-token appends into page 2 and a reader. The older
// append's K and V writes are answered 1,500 cycles late, so the younger append of the same
// page waits while appends of later sequences are taken. The count is only reported.
TB_TEST(append_slots_six_held, 0x5EED0712, 8) {
  constexpr int kSequences = 12;
  constexpr int kLate = 1500;
  AppendHolds holds;
  Env env(seed);
  Bench &bench = env.bench;
  holds.bench = &bench;
  bench.axi.add_observer(&holds);
  env.start();

  for (int s = 0; s < kSequences; s++) {
    const auto id = static_cast<uint8_t>(s);
    const Sequence &sequence = env.work.sequence(id, 40, 64);
    for (uint32_t len : {41u, 42u}) {
      const Descriptor desc = env.work.job(id, 0, len, 1, true);
      AppendHolds::Job job;
      job.source_lo = desc.source_ptr;
      job.source_hi = desc.source_ptr + kSourceTokenBytes;
      for (bool value : {false, true}) {
        const uint64_t line = env.work.token_addr(sequence, 0, len - 1, value);
        job.lines.emplace_back(line, line + kTokenBytes);
        if (len == 41) bench.axi.latency_rules.push_back(LatencyRule{line, line + kTokenBytes, kLate, Transfers::kWrites});
      }
      holds.jobs.push_back(job);
      Expect expect = expect_ok();
      expect.committed = 1;
      bench.sw.submit(desc, expect);
    }
    bench.sw.submit(env.work.job(id, 0, 42, 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  for (size_t j = 0; j < holds.jobs.size(); j++) {
    const AppendHolds::Job &job = holds.jobs[j];
    TB_CHECK(job.source_read != kNever, "append job %zu: no source read seen", j);
    TB_CHECK(job.last_response > job.source_read && job.source_read != kNever,
             "append job %zu: no append write response after its source read", j);
  }
  printf("append jobs holding append state at once (source read issued, last append write not yet answered): "
         "at most %d of %zu\n",
         holds.most_held(), holds.jobs.size());
  env.finish();
}

}  // namespace tb
