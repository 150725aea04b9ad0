#include <algorithm>
#include <set>
#include <string>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kNever = 0;

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

int outstanding_reads(const Bench &bench) {
  int outstanding = 0;
  for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
  return outstanding;
}

// KV reads of one split job's pages, its partial writes, scratch reads and output writes, with
// the cycles of the first and last of each
class SplitWatch : public AxiObserver {
 public:
  SplitWatch(Bench &bench, Env &env, const Descriptor &desc, uint32_t part_len)
      : bench_(bench),
        desc_(desc),
        rows_(8 * desc.n()),
        parts_(partition_count(desc.len, part_len)),
        lines_(uint64_t{parts_} * rows_ * (kScratchRecordBeats)) {
    const Sequence &sequence = env.work.seq(desc.seq);
    for (uint32_t pos = 0; pos < desc.len; pos += kPageTokens) {
      const uint64_t k_page = env.work.token_addr(sequence, desc.kv_head, pos, false) & ~uint64_t{kPageBytes - 1};
      pages_.insert(k_page);
      pages_.insert(k_page + kPageBytes);
    }
    bench.axi.add_observer(this);
  }

  bool in_scratch(uint64_t addr) const {
    return addr >= desc_.scratch_ptr && addr < desc_.scratch_ptr + scratch_bytes(desc_.n(), parts_);
  }

  bool in_output(uint64_t addr) const {
    return (addr >= desc_.out_ptr && addr < desc_.out_ptr + kQueryRowBytes * rows_) ||
           (addr >= desc_.out_ptr + kLseOffset && addr < desc_.out_ptr + kLseOffset + 4 * rows_);
  }

  void on_read_address(const ReadBurst &burst) override {
    const uint64_t now = bench_.cycle();
    if (burst.id < 8 && pages_.count(burst.addr & ~uint64_t{kPageBytes - 1}) && kv_first == kNever) kv_first = now;
    if (burst.id >= 8 && in_scratch(burst.addr)) {
      if (scratch_first == kNever) scratch_first = now;
      scratch_last_issue = now;
      scratch_issues.emplace_back(now, burst.port);
    }
  }

  void on_read_beat(const ReadBurst &burst, int beat, uint8_t) override {
    const uint64_t addr = burst.beat_addr(beat);
    if (burst.id < 8 && pages_.count(addr & ~uint64_t{kPageBytes - 1})) kv_last = bench_.cycle();
    if (burst.id >= 8 && in_scratch(addr)) {
      scratch_last = bench_.cycle();
      if (scratch_seen_.insert(addr).second) scratch_lines++;
    }
  }

  void on_write_address(WriteBurst &burst) override {
    if (in_scratch(burst.addr)) partial_bursts_.insert(burst.serial);
  }

  void on_write_beat(WriteBurst &burst, int, uint64_t addr, const uint8_t *, uint64_t strobe) override {
    if (strobe == 0) return;
    if (partial_bursts_.count(burst.serial)) partial_seen_.insert(addr);
    if (in_output(addr) && output_first == kNever) output_first = bench_.cycle();
  }

  void on_write_response(const WriteBurst &burst) override {
    const uint64_t now = bench_.cycle();
    if (partial_bursts_.erase(burst.serial)) {
      partial_last_response = now;
      if (burst.resp == kRespSlverr || burst.resp == kRespDecerr) {
        if (partial_error == kNever) partial_error_addr = burst.addr;
        partial_error = now;
      }
      if (partial_bursts_.empty() && partial_seen_.size() == lines_) partials_done = now;
    }
    if (in_output(burst.addr)) {
      output_last_response = now;
      if (partial_error != kNever && now > partial_error) outputs_after_error++;
    }
  }

  uint64_t lines() const { return lines_; }
  bool partials_sent() const { return partial_seen_.size() == lines_; }
  bool reading_done() const { return scratch_lines == lines_; }

  uint64_t kv_first = kNever;
  uint64_t kv_last = kNever;
  uint64_t partial_last_response = kNever;
  uint64_t partials_done = kNever;
  uint64_t partial_error = kNever;
  uint64_t partial_error_addr = 0;
  uint64_t scratch_first = kNever;
  uint64_t scratch_last_issue = kNever;
  std::vector<std::pair<uint64_t, int>> scratch_issues;   // cycle and port of every scratch read
  uint64_t scratch_last = kNever;
  uint64_t scratch_lines = 0;
  uint64_t output_first = kNever;
  uint64_t output_last_response = kNever;
  uint64_t outputs_after_error = 0;

 private:
  Bench &bench_;
  Descriptor desc_;
  uint32_t rows_;
  uint32_t parts_;
  uint64_t lines_;
  std::set<uint64_t> pages_;
  std::set<uint64_t> partial_bursts_;
  std::set<uint64_t> partial_seen_;
  std::set<uint64_t> scratch_seen_;
};

// the combine of a job reads its partials only after all of them are answered
void check_reads_after_partials(const SplitWatch &watch, const char *what) {
  if (watch.scratch_first == kNever) return;
  TB_CHECK(watch.scratch_first > watch.partial_last_response,
           "%s: first scratch read in cycle %" PRIu64 ", before the last partial write response in cycle %" PRIu64,
           what, watch.scratch_first, watch.partial_last_response);
}

// Longest stretch in [from, to] without a record of the listed jobs. The stretch that ends at
// `to` counts only while such jobs are still pending.
uint64_t longest_gap(std::vector<uint64_t> records, uint64_t from, uint64_t to, bool pending_at_end, int *inside) {
  std::sort(records.begin(), records.end());
  uint64_t previous = from;
  uint64_t gap = 0;
  *inside = 0;
  for (uint64_t cycle : records) {
    if (cycle < from) continue;
    if (cycle > to) {
      pending_at_end = true;
      break;
    }
    (*inside)++;
    gap = std::max(gap, cycle - previous);
    previous = cycle;
  }
  if (pending_at_end) gap = std::max(gap, to - previous);
  return gap;
}

}  // namespace

// a partial write of one partition fails, in the middle of the job and then on its last partition
TB_TEST(combine_sibling_write_error, 0x5EED0E01, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 32;
  env.start();

  struct Case {
    uint8_t seq;
    uint32_t parts;
    uint32_t failing;
    uint8_t resp;
  };
  const Case cases[] = {{1, 6, 2, kRespSlverr}, {5, 4, 3, kRespDecerr}};
  std::vector<std::unique_ptr<SplitWatch>> watches;
  for (const Case &test : cases) {
    const uint32_t len = 32 * test.parts;
    env.work.sequence(test.seq, len + 60);
    const Descriptor failing = env.work.job(test.seq, 0, len, 1, false);
    const uint64_t line = scratch_record(failing, test.parts, test.failing, 3);
    ErrorRule rule;
    rule.lo = line;
    rule.hi = line + 64;
    rule.write = true;
    rule.resp = test.resp;
    bench.axi.error_rules.push_back(rule);
    // the failing response comes after every sibling partial is answered
    bench.axi.latency_rules.push_back(LatencyRule{line, line + 64, 1500, Transfers::kWrites});
    watches.push_back(std::make_unique<SplitWatch>(bench, env, failing, 32));
    const SplitWatch &watch = *watches.back();

    const uint16_t index = bench.sw.submit(failing, expect_status({kWriteError}));
    bench.sw.submit(env.work.job(test.seq, 0, len + 60, 1, false), expect_ok());
    env.work.sequence(static_cast<uint8_t>(test.seq + 1), 150);
    env.work.sequence(static_cast<uint8_t>(test.seq + 2), 20, 40);
    bench.sw.submit(env.work.job(static_cast<uint8_t>(test.seq + 1), 0, 150, 1, false), expect_ok());
    bench.sw.submit(env.work.job(static_cast<uint8_t>(test.seq + 2), 0, 21, 1, true), expect_append_ok());
    bench.sw.submit(env.work.job(static_cast<uint8_t>(test.seq + 2), 0, 22, 1, true), expect_append_ok());
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);

    TB_CHECK(watch.partial_error != kNever, "no partial write of job %u was answered with an error", index);
    check_first_error(bench, kWriteError, index, watch.partial_error_addr, watch.partial_error_addr);
    check_reads_after_partials(watch, "failing job");
    // the specification leaves the outputs of a failed job undefined, so these are only counted
    TB_INFO("job %u: partial error answered in cycle %" PRIu64 ", %" PRIu64 " output write bursts answered after it, "
            "%s",
            index, watch.partial_error, watch.outputs_after_error,
            watch.scratch_first == kNever ? "no scratch read" : "scratch read back");
    bench.write(reg::kErrClear, 1);
    bench.axi.latency_rules.clear();
  }
  check_counter(bench, reg::kWriteErrors, 2, "write errors");
  check_counter(bench, reg::kJobsFailed, 2, "failed records");

  // later split and unsplit jobs, with the error rules still in place on the old scratch
  env.work.sequence(20, 200, 220);
  bench.sw.submit(env.work.job(20, 0, 201, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(20, 0, 120, 1, false), expect_ok());
  env.work.sequence(21, 30);
  bench.sw.submit(env.work.job(21, 0, 30, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

constexpr uint32_t kQueuedPartLen = 32;

// X combines 12 partitions, and S and Y, submitted right behind it, become ready to combine while
// X's combine runs. A younger job of S's sequence, on the other KV head so that its KV reads are
// told apart from S's, and an unsplit job follow.
struct QueuedCombines {
  Descriptor first;
  Descriptor subject;
  Descriptor next;
  Descriptor younger;
  Descriptor single;
};

QueuedCombines queued_combines(Env &env) {
  QueuedCombines jobs;
  env.work.sequence(1, 12 * kQueuedPartLen);
  env.work.sequence(2, 200);
  env.work.sequence(3, 4 * kQueuedPartLen);
  env.work.sequence(4, 30);
  jobs.first = env.work.job(1, 0, 12 * kQueuedPartLen, 1, false);
  jobs.subject = env.work.job(2, 0, 6 * kQueuedPartLen, 1, false);
  jobs.next = env.work.job(3, 0, 4 * kQueuedPartLen, 1, false);
  jobs.younger = env.work.job(2, 1, 100, 1, false);
  jobs.single = env.work.job(4, 0, 30, 1, false);
  return jobs;
}

// Events of a split job's life at the ports, in cycles after the doorbell. A combine may write
// output rows while it still reads later ones, so merging is taken to start at the last scratch beat.
struct Mark {
  const char *name;
  uint64_t cycle;
};

std::vector<Mark> life_of(const SplitWatch &watch, uint64_t doorbell) {
  const Mark events[] = {{"issue", watch.kv_first},         {"drain", watch.kv_last + 1},
                         {"waiting", watch.partials_done + 1}, {"reading", watch.scratch_first},
                         {"writing", watch.output_first},    {"merging", watch.scratch_last + 1},
                         {"end", watch.output_last_response}};
  std::vector<Mark> life;
  for (const Mark &event : events)
    if (event.cycle > doorbell + 1) life.push_back({event.name, event.cycle - doorbell});
  std::stable_sort(life.begin(), life.end(), [](const Mark &a, const Mark &b) { return a.cycle < b.cycle; });
  return life;
}

// An abort accepted after the job's first KV read and before its last write response comes
// ahead of the record's commit, so it must end the job ABORTED.
void check_abort_outcome(const Job &job, uint64_t accepted, const SplitWatch &watch, const char *what) {
  if (job.record.status == kAborted) return;
  const uint64_t last = std::max(watch.output_last_response, watch.partial_last_response);
  const bool before_commit = watch.kv_first != kNever && accepted >= watch.kv_first && accepted < last;
  TB_CHECK(!before_commit,
           "%s: job %u ended %s, its abort accepted in cycle %" PRIu64
           ", before its last write response in cycle %" PRIu64,
           what, job.index, status_name(job.record.status), accepted, last);
}

struct QueuedRun {
  std::vector<Mark> life;
  uint8_t status = kOk;
};

// S is aborted abort_at cycles after the doorbell, or not at all when abort_at is negative
QueuedRun queued_run(uint64_t seed, int64_t abort_at) {
  Env env(seed, 2);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kQueuedPartLen;
  env.start();
  const QueuedCombines jobs = queued_combines(env);
  SplitWatch watch(bench, env, jobs.subject, kQueuedPartLen);
  bench.sw.submit(jobs.first, expect_ok());
  const uint16_t index = bench.sw.submit(jobs.subject, abort_at < 0 ? expect_ok() : expect_status({kAborted, kOk}));
  bench.sw.submit(jobs.next, expect_ok());
  bench.sw.submit(jobs.younger, expect_ok());
  bench.sw.submit(jobs.single, expect_ok());
  bench.sw.doorbell();
  const uint64_t doorbell = bench.cycle();

  uint64_t accepted = 0;
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    const uint64_t id = bench.regs.enqueue_write(reg::kAbort, index);
    bench.wait([&] { return bench.regs.done(id); }, bench.register_timeout, "the ABORT write");
    accepted = bench.regs.op(id).accept_cycle;
  }
  bench.sw.wait_done(2 * kJobTimeout);

  QueuedRun run;
  run.life = life_of(watch, doorbell);
  const Job *job = bench.sb.find(index);
  if (!job || !job->done) TB_FATAL("the subject job has no record");
  run.status = job->record.status;
  if (abort_at >= 0) {
    char what[48];
    snprintf(what, sizeof what, "abort at +%" PRId64, abort_at);
    check_abort_outcome(*job, accepted, watch, what);
  }
  check_reads_after_partials(watch, "subject job");
  check_counter(bench, reg::kAborts, run.status == kAborted ? 1 : 0, "aborts");
  env.finish();
  return run;
}

}  // namespace

TB_TEST(combine_abort_queued, 0x5EED0E02, 8) {
  // S is aborted once it is ready to combine while X's combine reads, or at X's half way point
  {
    Env env(seed, 2);
    Bench &bench = env.bench;
    bench.sw.cfg.part_len = kQueuedPartLen;
    env.start();
    const QueuedCombines jobs = queued_combines(env);
    SplitWatch first(bench, env, jobs.first, kQueuedPartLen);
    SplitWatch subject(bench, env, jobs.subject, kQueuedPartLen);
    SplitWatch next(bench, env, jobs.next, kQueuedPartLen);
    bench.sw.submit(jobs.first, expect_ok());
    const uint16_t index = bench.sw.submit(jobs.subject, expect_status({kAborted, kOk}));
    bench.sw.submit(jobs.next, expect_ok());
    bench.sw.submit(jobs.younger, expect_ok());
    bench.sw.submit(jobs.single, expect_ok());
    bench.sw.doorbell();
    bench.wait([&] { return first.scratch_first != kNever; }, kJobTimeout, "the first combine");
    bench.wait([&] { return subject.partials_done != kNever || first.scratch_lines >= first.lines() / 2; },
               kJobTimeout, "the subject ready to combine");
    const bool waiting = subject.partials_done != kNever && subject.scratch_first == kNever;
    TB_INFO("abort in cycle %" PRIu64 ": first job read %" PRIu64 " of %" PRIu64
            " scratch lines, subject %s, next job's partials %s",
            bench.cycle(), first.scratch_lines, first.lines(),
            waiting ? "waiting to combine" : subject.partials_done == kNever ? "not ready" : "combining",
            next.partials_done != kNever ? "answered" : "not yet answered");
    TB_CHECK(!first.reading_done(), "the first combine ended before the abort");
    const uint64_t id = bench.regs.enqueue_write(reg::kAbort, index);
    bench.wait([&] { return bench.regs.done(id); }, bench.register_timeout, "the ABORT write");
    bench.sw.wait_done(2 * kJobTimeout);
    check_abort_outcome(*bench.sb.find(index), bench.regs.op(id).accept_cycle, subject, "abort while waiting");
    check_counter(bench, reg::kAborts, 1, "aborts");
    check_first_error(bench, kAborted, index, 0, 0);
    check_reads_after_partials(next, "next job");
    env.finish();
  }

  // the same queue, with S aborted in every stretch of its life measured without an abort
  const QueuedRun calibration = queued_run(seed, -1);
  const std::vector<Mark> &life = calibration.life;
  std::vector<std::pair<const char *, int64_t>> points;
  for (size_t m = 0; m + 1 < life.size(); m++) {
    const auto begin = static_cast<int64_t>(life[m].cycle);
    const auto end = static_cast<int64_t>(life[m + 1].cycle);
    TB_INFO("subject %s: +%" PRId64 " to +%" PRId64, life[m].name, begin, end);
    const bool edge = life[m].name == std::string("waiting") || life[m].name == std::string("merging");
    if (edge) points.emplace_back(life[m].name, begin);
    if (end > begin) points.emplace_back(life[m].name, (begin + end) / 2);
  }
  int aborted = 0;
  for (const auto &[name, at] : points) {
    // the ABORT write needs a few cycles to arrive, so it is started that much earlier
    const QueuedRun run = queued_run(seed, std::max<int64_t>(0, at - 4));
    aborted += run.status == kAborted ? 1 : 0;
    TB_INFO("abort in %s at +%" PRId64 ": %s", name, at, status_name(run.status));
  }
  TB_CHECK(aborted > 0, "no abort of the sweep took effect");
}

namespace {

// Scratch reads answer this much later than the memory model, so that combines take longer than
// the split jobs need to become ready and the ready jobs pile up.
constexpr int kScratchDelay = 1000;

// An unsplit job of at most 32 tokens waits for six dependent memory round trips of at most 167
// cycles (descriptor, Q and table, scale pair, KV, output write response, record write response)
// and for at most four partitions of 32 tokens ahead of it in the fetch path. That is about 1,300
// cycles, and the limit leaves the rest for the split jobs' partial and output writes on the one
// write port.
constexpr uint64_t kUnsplitGapLimit = 3000;

}  // namespace

TB_TEST(combine_queue_full, 0x5EED0E03, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 32;
  env.start();

  // 24 jobs of two or three partitions on sequences 1 to 8, each beside an unsplit append job of
  // sequences 20 to 27
  std::vector<std::unique_ptr<SplitWatch>> watches;
  std::vector<Descriptor> split;
  std::vector<Descriptor> unsplit;
  for (uint8_t s = 1; s <= 8; s++) env.work.sequence(s, 96);
  for (uint8_t s = 20; s < 28; s++) env.work.sequence(s, static_cast<uint32_t>(bench.rng.range(4, 20)), 32);
  for (int j = 0; j < 24; j++) {
    const auto seq_id = static_cast<uint8_t>(1 + j % 8);
    split.push_back(env.work.job(seq_id, 0, static_cast<uint32_t>(bench.rng.range(33, 96)), 1, false));
    Sequence &stream = env.work.seq(static_cast<uint8_t>(20 + j % 8));
    stream.length++;
    unsplit.push_back(env.work.job(stream.id, 0, stream.length, 1, true));
  }
  std::set<uint16_t> unsplit_index;
  for (int j = 0; j < 24; j++) {
    const uint64_t parts = partition_count(split[j].len, 32);
    const uint64_t scratch_end = split[j].scratch_ptr + scratch_bytes(split[j].n(), static_cast<uint32_t>(parts));
    bench.axi.latency_rules.push_back(LatencyRule{split[j].scratch_ptr, scratch_end, kScratchDelay, Transfers::kReads});
    watches.push_back(std::make_unique<SplitWatch>(bench, env, split[j], 32));
    bench.sw.submit(split[j], expect_ok());
    unsplit_index.insert(bench.sw.submit(unsplit[j], expect_append_ok()));
  }
  std::vector<uint64_t> unsplit_records;
  bench.sb.on_job_done = [&](const Job &job) {
    if (unsplit_index.count(job.index)) unsplit_records.push_back(job.record_cycle);
  };

  // most split jobs that had every partial answered and had not started their combine
  int most_waiting = 0;
  bench.on_cycle = [&] {
    int waiting = 0;
    for (const auto &watch : watches) waiting += watch->partials_done != kNever && watch->scratch_first == kNever;
    most_waiting = std::max(most_waiting, waiting);
  };
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  bench.on_cycle = nullptr;

  uint64_t first_read = ~uint64_t{0};
  uint64_t last_read = 0;
  for (const auto &watch : watches) {
    check_reads_after_partials(*watch, "split job");
    if (watch->scratch_first != kNever) first_read = std::min(first_read, watch->scratch_first);
    last_read = std::max(last_read, watch->scratch_last);
  }
  int inside = 0;
  const uint64_t last_unsplit = *std::max_element(unsplit_records.begin(), unsplit_records.end());
  const uint64_t gap = longest_gap(unsplit_records, first_read, std::min(last_read, last_unsplit), false, &inside);
  TB_INFO("combines from cycle %" PRIu64 " to %" PRIu64 ", at most %d split jobs waiting to combine, %d unsplit "
          "records among them, longest stretch without one %" PRIu64 " cycles",
          first_read, last_read, most_waiting, inside, gap);
  TB_CHECK(inside > 0, "no unsplit job completed while the combines ran, so the test proves nothing");
  TB_CHECK(gap <= kUnsplitGapLimit,
           "no unsplit job completed for %" PRIu64 " cycles while split jobs combined (limit %" PRIu64 ")", gap,
           kUnsplitGapLimit);
  env.finish();
}

namespace {

constexpr uint32_t kResetParts = 32;
constexpr uint32_t kResetPartLen = 16;

}  // namespace

// resets at its first scratch read, at a quarter, half and three quarters of its lines, at the last
// line and at its first output write
TB_TEST(combine_reset_sweep, 0x5EED0E04, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kResetPartLen;
  env.start();

  std::vector<std::unique_ptr<SplitWatch>> watches;
  uint8_t seq_id = 1;
  const double fractions[] = {0.0, 0.25, 0.5, 0.75, 1.0, -1.0};
  for (double fraction : fractions) {
    const uint32_t len = kResetParts * kResetPartLen;
    env.work.sequence(seq_id, len);
    const Descriptor combining = env.work.job(seq_id, 0, len, 1, false);
    watches.push_back(std::make_unique<SplitWatch>(bench, env, combining, kResetPartLen));
    const SplitWatch *watch = watches.back().get();
    bench.sw.submit(combining, expect_ok());
    bench.sw.submit(env.work.job(seq_id, 0, 40, 1, false), expect_ok());
    env.work.sequence(static_cast<uint8_t>(seq_id + 1), 200);
    bench.sw.submit(env.work.job(static_cast<uint8_t>(seq_id + 1), 0, 200, 1, false), expect_ok());
    bench.sw.doorbell();
    seq_id = static_cast<uint8_t>(seq_id + 2);

    if (fraction < 0.0) {
      bench.wait([&] { return watch->output_first != kNever; }, 4 * kJobTimeout, "the first output write");
    } else {
      const auto lines = std::max<uint64_t>(1, static_cast<uint64_t>(fraction * static_cast<double>(watch->lines())));
      bench.wait([&] { return watch->scratch_lines >= lines; }, 4 * kJobTimeout,
                 "the scratch lines of the reset point");
    }
    TB_INFO("reset with %" PRIu64 " of %" PRIu64 " scratch lines read, %d reads in flight, %s", watch->scratch_lines,
            watch->lines(), outstanding_reads(bench),
            watch->output_first != kNever ? "outputs being written" : "no output written");
    reset_and_check(bench);
    bench.sw.init();
  }

  // a fresh batch: split with an append, unsplit, and a second combine
  env.work.sequence(60, 100, 120);
  bench.sw.submit(env.work.job(60, 0, 101, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(60, 0, 101, 1, false), expect_ok());
  env.work.sequence(61, 12 * kResetPartLen);
  bench.sw.submit(env.work.job(61, 0, 12 * kResetPartLen, 1, false), expect_ok());
  env.work.sequence(62, 9);
  bench.sw.submit(env.work.job(62, 0, 9, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

constexpr uint32_t kSaturatedParts = 240;
constexpr uint32_t kSaturatedPartLen = 16;
constexpr int kStreamSequences = 32;
constexpr int kStreamDepth = 16;

// The stream keeps the fetch path full of decode partitions of at most 1,024 tokens, so a record is
// due at least once per four such partitions (16,384 KV beats). The bus rules leave KV at least four
// of the eight bursts of each port, 4 x 32 beats against at most 4 x 17 combine beats, so with the
// 10% R stalls KV gets at least 0.9 x 128 / 196 x 4 = 2.35 beats per cycle and four partitions take
// at most 7,000 cycles. The rest covers the table, scale, KV, output and record round trips of up to
// 167 cycles each and the write-back of the last partition.
constexpr uint64_t kDecodeGapLimit = 10000;

}  // namespace

// A combine of 240 partitions of 8 rows, half the scratch beats of 120 partitions of 32 rows, beside
// a stream of decode jobs that keeps 16 of them pending from the combining job's validation on.
TB_TEST(combine_beside_decode_saturated_short, 0x5EED0E05, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = false;
  env.start();

  Rng rng(seed ^ 0xDEC);
  for (int s = 0; s < kStreamSequences; s++) {
    const auto length = static_cast<uint32_t>(rng.range(256, 1023));
    env.work.sequence(static_cast<uint8_t>(s), length, length + 64);
  }
  const uint32_t len = kSaturatedParts * kSaturatedPartLen;
  env.work.sequence(100, len);
  const Descriptor combining = env.work.job(100, 0, len, 1, false, kSaturatedPartLen);
  SplitWatch watch(bench, env, combining, kSaturatedPartLen);

  // PART_LEN applies to the combining job alone, so it is restored once the job has been validated
  const Config decode_config = bench.sw.cfg;
  Config split_config = decode_config;
  split_config.part_len = kSaturatedPartLen;
  bench.sw.configure(split_config);
  bench.sw.run(combining, expect_ok());
  bench.wait([&] { return watch.kv_first != kNever; }, 20000, "the first KV read of the combining job");
  bench.sw.configure(decode_config);

  std::set<uint16_t> stream;
  std::vector<uint64_t> records;
  int submitted = 0;
  int completed = 0;
  bench.sb.on_job_done = [&](const Job &job) {
    if (!stream.count(job.index)) return;
    completed++;
    records.push_back(job.record_cycle);
  };
  int next = 0;
  auto top_up = [&] {
    while (submitted - completed < kStreamDepth) {
      Sequence &sequence = env.work.seq(static_cast<uint8_t>(next));
      next = (next + 1) % kStreamSequences;
      sequence.length++;
      stream.insert(bench.sw.submit(env.work.job(sequence.id, 0, sequence.length, 1, true), expect_append_ok()));
      submitted++;
    }
    bench.sw.doorbell();
  };
  while (!watch.reading_done()) {
    top_up();
    bench.wait([&] { return submitted - completed < kStreamDepth || watch.reading_done(); }, 4 * kJobTimeout,
               "a decode record or the end of the combine's reads");
  }
  const uint32_t tokens_at_end = bench.read(reg::counter(reg::kKvTokens));
  bench.sw.wait_done(4 * kJobTimeout);

  int inside = 0;
  const uint64_t gap = longest_gap(records, watch.scratch_first, watch.scratch_last, true, &inside);
  const uint64_t span = watch.scratch_last - watch.scratch_first + 1;
  TB_INFO("combine read %" PRIu64 " scratch lines from cycle %" PRIu64 " to %" PRIu64 " (%.3f beats per cycle); "
          "%d decode jobs submitted, %d records during the combine, longest stretch without one %" PRIu64 " cycles; "
          "%u KV tokens read by the end of the combine",
          watch.scratch_lines, watch.scratch_first, watch.scratch_last,
          static_cast<double>(watch.scratch_lines) / static_cast<double>(span), submitted, inside, gap, tokens_at_end);
  TB_CHECK(gap <= kDecodeGapLimit,
           "no decode job completed for %" PRIu64 " cycles while the combine ran (limit %" PRIu64 ")", gap,
           kDecodeGapLimit);
  env.finish();
}

namespace {

// A combine is long above 120 records, so four partitions of 32 rows (128 records) are the fewest
// that make one. The specification bounds the short job's wait at 3,000 cycles for long jobs of 120
// partitions, whose turns are longer than those of these jobs.
constexpr uint32_t kQueuePartLen = 32;
constexpr uint32_t kLongParts = 4;
constexpr int kLongJobs = 4;
constexpr uint32_t kShortParts = 2;
constexpr uint64_t kShortWaitLimit = 3000;
constexpr int kHeld = 1000000;

}  // namespace

// Four long split jobs of n = 4 and unsplit jobs of five other sequences, then a short split job
// once those have ended. A combine reads faster than the next job's partials are written, so the
// long jobs' scratch reads are held until the short job has every partial answered, and answered
// at the memory model's latency from that cycle on. The short job thus becomes ready with the four
// long jobs combining or waiting and no other job in the block. Its first scratch read must follow
// its last partial write response within the specification's bound, and the long combines must
// read one at a time.
TB_TEST(combine_long_four_short, 0x5EED0E06, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kQueuePartLen;
  env.start();

  std::vector<std::unique_ptr<SplitWatch>> long_watches;
  std::vector<std::pair<uint64_t, uint64_t>> long_scratch;
  std::vector<uint16_t> long_index;
  for (uint8_t s = 1; s <= kLongJobs; s++) {
    env.work.sequence(s, kLongParts * kQueuePartLen);
    const Descriptor desc = env.work.job(s, 0, kLongParts * kQueuePartLen, 4, false);
    long_scratch.emplace_back(desc.scratch_ptr, desc.scratch_ptr + scratch_bytes(4, kLongParts));
    bench.axi.latency_rules.push_back(
        LatencyRule{long_scratch.back().first, long_scratch.back().second, kHeld, Transfers::kReads});
    long_watches.push_back(std::make_unique<SplitWatch>(bench, env, desc, kQueuePartLen));
    long_index.push_back(bench.sw.submit(desc, expect_ok()));
  }
  std::vector<uint16_t> other_index;
  for (uint8_t s = 6; s <= 10; s++) {
    Sequence &sequence = env.work.sequence(s, static_cast<uint32_t>(bench.rng.range(8, 28)), 32);
    const int n = static_cast<int>(bench.rng.range(1, 4));
    sequence.length += n;
    other_index.push_back(bench.sw.submit(env.work.job(s, 0, sequence.length, n, true), expect_append_ok()));
    other_index.push_back(bench.sw.submit(env.work.job(s, 0, sequence.length, 1, false), expect_ok()));
  }
  bench.sw.doorbell();
  bench.wait(
      [&] {
        for (const auto &watch : long_watches)
          if (watch->partials_done == kNever) return false;
        for (uint16_t index : other_index) {
          const Job *job = bench.sb.find(index);
          if (!job || !job->done) return false;
        }
        return true;
      },
      kJobTimeout, "every partial of the long jobs answered and the other jobs ended");

  env.work.sequence(5, kShortParts * kQueuePartLen);
  const Descriptor short_desc = env.work.job(5, 0, kShortParts * kQueuePartLen, 1, false);
  SplitWatch short_watch(bench, env, short_desc, kQueuePartLen);
  const uint16_t short_index = bench.sw.submit(short_desc, expect_ok());
  bench.sw.doorbell();
  bench.wait([&] { return short_watch.partials_done != kNever; }, kJobTimeout, "the short job's last partial answered");
  const uint64_t release = bench.cycle();
  bench.axi.latency_rules.clear();
  for (const auto &[lo, hi] : long_scratch) bench.axi.release_reads(lo, hi);
  bench.sw.wait_done(kJobTimeout);

  const uint64_t ready = short_watch.partials_done;
  TB_CHECK(ready != kNever && short_watch.scratch_first != kNever, "the short job never combined");
  int queued = 0;
  for (int j = 0; j < kLongJobs; j++) {
    const SplitWatch &watch = *long_watches[j];
    check_reads_after_partials(watch, "long job");
    const Job *job = bench.sb.find(long_index[j]);
    const uint64_t record = job ? job->record_cycle : kNever;
    if (watch.partials_done <= ready && record > ready) queued++;
    TB_INFO("long job %u: partials answered in cycle %" PRIu64 ", scratch reads issued from %" PRIu64 " to %" PRIu64
            ", record in cycle %" PRIu64,
            long_index[j], watch.partials_done, watch.scratch_first, watch.scratch_last_issue, record);
  }
  check_reads_after_partials(short_watch, "short job");

  TB_CHECK(queued == kLongJobs,
           "setup: %d of the %d long jobs were combining or waiting when the short job became ready in cycle %" PRIu64,
           queued, kLongJobs, ready);

  // Long combines read one at a time. On each port at most one burst of an older long combine,
  // queued before the younger one's first, may follow the younger one's first address.
  std::vector<const SplitWatch *> order;
  for (const auto &watch : long_watches) order.push_back(watch.get());
  std::sort(order.begin(), order.end(),
            [](const SplitWatch *a, const SplitWatch *b) { return a->scratch_first < b->scratch_first; });
  for (size_t j = 1; j < order.size(); j++) {
    for (int p = 0; p < kReadPorts; p++) {
      uint64_t first = kNever;
      for (const auto &[cycle, port] : order[j]->scratch_issues) {
        if (port != p) continue;
        first = cycle;
        break;
      }
      if (first == kNever) continue;
      int later = 0;
      uint64_t last = 0;
      for (const auto &[cycle, port] : order[j - 1]->scratch_issues) {
        if (port != p || cycle <= first) continue;
        later++;
        last = cycle;
      }
      TB_CHECK(later <= 1,
               "rd%d: %d scratch reads of a long combine came after the first one, in cycle %" PRIu64 ", of the long "
               "combine that started after it, the last in cycle %" PRIu64,
               p, later, first, last);
    }
  }

  const Job *short_job = bench.sb.find(short_index);
  const uint64_t wait = short_watch.scratch_first - ready;
  TB_INFO("long scratch reads released in cycle %" PRIu64 "; short job %u: partials answered in cycle %" PRIu64
          ", first scratch read %" PRIu64 " cycles later (limit %" PRIu64 "), record in cycle %" PRIu64,
          release, short_index, ready, wait, kShortWaitLimit, short_job ? short_job->record_cycle : kNever);
  TB_CHECK(wait <= kShortWaitLimit,
           "the short job's first scratch read came %" PRIu64 " cycles after its last partial write response (limit "
           "%" PRIu64 ")",
           wait, kShortWaitLimit);
  env.finish();
}

}  // namespace tb
