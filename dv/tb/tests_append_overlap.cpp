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
  TB_CHECK(most >= kWanted, "only %d append jobs had their source read before the first of them wrote output",
           most);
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

}  // namespace tb
