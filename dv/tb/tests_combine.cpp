#include <algorithm>
#include <cstdio>
#include <string>
#include <tuple>

#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kCombineParts = 120;
constexpr uint32_t kCombinePartLen = 16;
constexpr int kCombineTokens = 4;
constexpr uint32_t kBatchPartLen = 4096;
// fewer partitions where only the combine's end matters, for run time
constexpr uint32_t kFaultParts = 24;

// scratch reads and partial writes of one job, and KV beats of every job, seen at the ports
class ScratchWatch : public AxiObserver {
 public:
  ScratchWatch(Bench &bench, const Descriptor &desc, uint32_t parts)
      : bench_(bench),
        lo_(desc.scratch_ptr),
        hi_(desc.scratch_ptr + scratch_bytes(desc.n(), parts)),
        row_bytes_(uint64_t{kScratchRecordBytes} * parts),
        rows_(8 * desc.n()),
        seen_(lines(), 0),
        rows_read_(rows_) {
    bench.axi.add_observer(this);
  }

  // every beat of the scratch area, and the M* beat of each row read once more
  uint64_t lines() const { return (hi_ - lo_) / 64; }
  uint64_t beats_due() const { return lines() + rows_; }

  bool in_scratch(uint64_t addr) const { return addr >= lo_ && addr < hi_; }

  void on_read_address(const ReadBurst &burst) override {
    if (burst.addr >= hi_ || burst.end() <= lo_) return;
    if (first_read == 0) {
      first_read = bench_.cycle();
      kv_beats_at_first = kv_beats;
    }
    bursts++;
    if (burst.id < 8) {
      kv_id_bursts++;
      return;
    }
    most_outstanding = std::max(most_outstanding, ++outstanding_[burst.port]);
    if (bench_.cycle() != issue_cycle_) settle();
    issue_cycle_ = bench_.cycle();
    issued_.push_back(burst);
  }

  void on_read_beat(const ReadBurst &burst, int beat, uint8_t) override {
    if (burst.id < 8) {
      kv_beats++;
      return;
    }
    if (beat == burst.len && burst.addr < hi_ && burst.end() > lo_) outstanding_[burst.port]--;
    const uint64_t addr = burst.beat_addr(beat);
    if (!in_scratch(addr)) return;
    beats++;
    port_beats[burst.port]++;
    last_beat = bench_.cycle();
    kv_beats_at_last = kv_beats;
    uint8_t &count = seen_[(addr - lo_) / 64];
    if (count++ == 0) distinct++;
  }

  void on_write_response(const WriteBurst &burst) override {
    if (burst.addr < hi_ && burst.end() > lo_) last_write_response = bench_.cycle();
  }

  // Bursts of one cycle on several ports are taken in read order, because the order of
  // their callbacks is the order of the ports.
  void settle() {
    std::sort(issued_.begin(), issued_.end(), [&](const ReadBurst &a, const ReadBurst &b) {
      const auto key = [&](const ReadBurst &burst) {
        const uint64_t row = (burst.addr - lo_) / row_bytes_;
        return std::make_tuple(row, header_read(burst) ? 0 : 1, burst.addr);
      };
      return key(a) < key(b);
    });
    for (const ReadBurst &burst : issued_) check_order(burst);
    issued_.clear();
  }

  bool running() const { return first_read != 0 && distinct < lines(); }

  double rate() const {
    return last_beat > first_read ? static_cast<double>(distinct) / static_cast<double>(last_beat - first_read + 1)
                                  : 0.0;
  }

  uint64_t first_read = 0;
  uint64_t last_beat = 0;
  uint64_t last_write_response = 0;
  uint64_t bursts = 0;
  uint64_t kv_id_bursts = 0;
  uint64_t beats = 0;
  uint64_t distinct = 0;
  uint64_t kv_beats = 0;
  uint64_t kv_beats_at_first = 0;
  uint64_t kv_beats_at_last = 0;
  std::array<uint64_t, kReadPorts> port_beats{};
  int most_outstanding = 0;
  uint64_t order_faults = 0;
  std::string first_order_fault;

 private:
  // what has been issued of a row: its M* beat, and its records up to an address
  struct RowRead {
    bool header = false;
    uint64_t next = 0;
  };

  uint64_t header_addr(uint64_t row) const { return lo_ + row_bytes_ * (row + 1) - kScratchRecordBytes; }

  bool header_read(const ReadBurst &burst) const {
    const uint64_t row = (burst.addr - lo_) / row_bytes_;
    return row < rows_ && !rows_read_[row].header && burst.len == 0 && burst.addr == header_addr(row);
  }

  void order_fault(const ReadBurst &burst, const char *what) {
    if (order_faults++ == 0) {
      char text[160];
      std::snprintf(text, sizeof text, "rd%d burst [0x%" PRIx64 ", 0x%" PRIx64 ") in cycle %llu: %s", burst.port,
                    burst.addr, burst.end(), static_cast<unsigned long long>(issue_cycle_), what);
      first_order_fault = text;
    }
  }

  // rows in order, each its M* beat and then its 17P beats in address order
  void check_order(const ReadBurst &burst) {
    const uint64_t row = (burst.addr - lo_) / row_bytes_;
    const uint64_t row_lo = lo_ + row_bytes_ * row;
    if (burst.addr < lo_ || burst.end() > hi_) return order_fault(burst, "outside the scratch area");
    if (burst.len + 1 > 32) return order_fault(burst, "longer than 32 beats");
    if (burst.addr / 4096 != (burst.end() - 1) / 4096) return order_fault(burst, "crosses a 4 KB boundary");
    if (burst.end() > row_lo + row_bytes_) return order_fault(burst, "spans two rows");
    if (row != current_row_ && !(row == current_row_ + 1 && rows_read_[current_row_].next == row_lo))
      return order_fault(burst, "not the next read of the current row or the start of the next row");
    current_row_ = row;

    RowRead &read = rows_read_[row];
    if (header_read(burst)) {
      read.header = true;
      read.next = row_lo;
    } else if (!read.header) {
      order_fault(burst, "reads records of a row before its M* beat");
    } else if (burst.addr != read.next) {
      order_fault(burst, "does not continue the records of its row in address order");
    } else {
      read.next = burst.end();
    }
  }

  Bench &bench_;
  uint64_t lo_;
  uint64_t hi_;
  uint64_t row_bytes_;
  uint32_t rows_;
  std::vector<uint8_t> seen_;
  std::vector<RowRead> rows_read_;
  std::array<int, kReadPorts> outstanding_{};
  uint64_t issue_cycle_ = 0;
  std::vector<ReadBurst> issued_;
  uint64_t current_row_ = 0;
};

void report_scratch(const ScratchWatch &watch) {
  TB_INFO("combine read %llu of %llu scratch lines (%llu beats, %llu bursts) from cycle %llu to %llu: "
          "%.3f beats per cycle",
          static_cast<unsigned long long>(watch.distinct), static_cast<unsigned long long>(watch.lines()),
          static_cast<unsigned long long>(watch.beats), static_cast<unsigned long long>(watch.bursts),
          static_cast<unsigned long long>(watch.first_read), static_cast<unsigned long long>(watch.last_beat),
          watch.rate());
  for (int p = 0; p < kReadPorts; p++)
    TB_INFO("  rd%d: %llu scratch beats", p, static_cast<unsigned long long>(watch.port_beats[p]));
}

// the same configuration for the job, with another partition length
void set_part_len(Bench &bench, uint32_t part_len) {
  Config cfg = bench.sw.cfg;
  cfg.part_len = part_len;
  bench.sw.configure(cfg);
}

// A job's first memory access follows its validation, so once the job has read its Q block
// the configuration registers may change without affecting it.
void wait_validated(Bench &bench, const Descriptor &desc) {
  bench.wait([&] { return read_bursts_in(bench, desc.query_ptr, desc.query_ptr + 8192) > 0; }, 20000,
             "the first Q read of the combining job");
}

// partitions of 32 rows, with a partition length of the job's own
struct CombineJob {
  Descriptor desc;
  uint32_t parts;
  uint32_t part_len;
};

CombineJob combine_job(Env &env, uint8_t seq_id, uint32_t parts = kCombineParts,
                       uint32_t part_len = kCombinePartLen) {
  const uint32_t len = parts * part_len;
  env.work.sequence(seq_id, len);
  return CombineJob{env.work.job(seq_id, 0, len, kCombineTokens, false, part_len), parts, part_len};
}

uint16_t start_combine(Env &env, const CombineJob &job, const Expect &expect) {
  Bench &bench = env.bench;
  const uint32_t part_len = bench.sw.cfg.part_len;
  set_part_len(bench, job.part_len);
  const uint16_t index = bench.sw.run(job.desc, expect);
  wait_validated(bench, job.desc);
  set_part_len(bench, part_len);
  return index;
}

// a split job and a single-partition job after the fault, both with checked outputs
void clean_jobs(Env &env, uint8_t seq_id) {
  Bench &bench = env.bench;
  start_combine(env, combine_job(env, seq_id, 8), expect_ok());
  env.work.sequence(static_cast<uint8_t>(seq_id + 1), 300);
  bench.sw.run(env.work.job(static_cast<uint8_t>(seq_id + 1), 0, 300, kCombineTokens, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
}

struct BatchRun {
  uint64_t tokens = 0;
  uint64_t cycles = 0;
  uint64_t combine_first = 0;
  uint64_t combine_last = 0;
  double combine_rate = 0.0;
  double kv_rate_in_combine = 0.0;
  int records_in_combine = 0;
  int pending_at_combine = 0;
  uint64_t longest_gap = 0;
  double rate() const { return cycles ? static_cast<double>(tokens) / static_cast<double>(cycles) : 0.0; }
};

enum class Combine { None, Before, AtStart };

// A 64-sequence decode batch (n = 1, append on) under the memory model, alone, submitted right after
// the combining job, or submitted when that job's combine starts. The batch is drawn before the
// combining job, so every run sees the same batch.
BatchRun decode_batch(uint64_t seed, uint32_t len_lo, uint32_t len_hi, uint32_t combine_part_len, Combine when) {
  const bool with_combine = when != Combine::None;
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = with_combine;
  bench.sw.cfg.part_len = kBatchPartLen;
  env.start();

  Rng rng(seed ^ 0xC0B);
  std::vector<Descriptor> batch;
  for (int s = 0; s < 64; s++) {
    const auto len = static_cast<uint32_t>(rng.range(len_lo, len_hi));
    env.work.sequence(static_cast<uint8_t>(s), len - 1, len);
    batch.push_back(env.work.job(static_cast<uint8_t>(s), 0, len, 1, true));
  }
  const CombineJob combine = combine_job(env, 100, kCombineParts, combine_part_len);
  ScratchWatch watch(bench, combine.desc, combine.parts);

  std::vector<uint64_t> batch_records;
  uint16_t combine_index = 0xFFFF;
  bench.sb.on_job_done = [&](const Job &job) {
    if (!with_combine || job.index != combine_index) batch_records.push_back(job.record_cycle);
  };

  bench.axi.clear_stats();
  if (with_combine) {
    combine_index = start_combine(env, combine, expect_ok());
    bench.sb.keep_read_log = false;
    bench.sb.reads.clear();
  }
  if (when == Combine::AtStart)
    bench.wait([&] { return watch.first_read != 0; }, 2'000'000, "the first scratch read of the combine");
  for (const Descriptor &desc : batch) {
    Expect expect = expect_ok();
    expect.committed = 1;
    bench.sw.submit(desc, expect);
  }
  bench.sw.doorbell();
  bench.sw.wait_done(40'000'000);

  BatchRun run;
  run.tokens = bench.sb.kv_lines_requested / 4;
  run.cycles = bench.sb.last_record_cycle - bench.sb.first_doorbell_cycle;
  const uint32_t counted = bench.read(reg::counter(reg::kKvTokens));
  TB_CHECK(counted == run.tokens, "KV token counter %u, %llu tokens read", counted,
           static_cast<unsigned long long>(run.tokens));
  if (with_combine) {
    report_scratch(watch);
    run.combine_first = watch.first_read;
    run.combine_last = watch.last_beat;
    run.combine_rate = watch.rate();
    if (watch.last_beat > watch.first_read)
      run.kv_rate_in_combine = static_cast<double>(watch.kv_beats_at_last - watch.kv_beats_at_first) / 4.0 /
                               static_cast<double>(watch.last_beat - watch.first_read);
    std::sort(batch_records.begin(), batch_records.end());
    const uint64_t batch_end = batch_records.empty() ? 0 : batch_records.back();
    uint64_t previous = watch.first_read;
    for (uint64_t cycle : batch_records) {
      if (cycle < watch.first_read) continue;
      if (cycle > watch.last_beat) break;
      run.records_in_combine++;
      run.longest_gap = std::max(run.longest_gap, cycle - previous);
      previous = cycle;
    }
    run.pending_at_combine = static_cast<int>(
        std::count_if(batch_records.begin(), batch_records.end(), [&](uint64_t c) { return c > watch.first_read; }));
    if (batch_end > watch.last_beat) run.longest_gap = std::max(run.longest_gap, watch.last_beat - previous);
  }
  env.finish();
  return run;
}

void report_batch(const char *what, const BatchRun &run) {
  TB_INFO("%s, ROWS=%d build: %.3f tokens per cycle (%llu tokens in %llu cycles)", what, Bench::rows(), run.rate(),
          static_cast<unsigned long long>(run.tokens), static_cast<unsigned long long>(run.cycles));
}

// While the combine runs and batch jobs are left, batch records keep arriving. The bound is the
// 20,000-cycle window of the descriptor-ring watchdog's report, and a stop of the batch exceeds it.
constexpr uint64_t kRecordGapLimit = 20000;

void check_batch_goes_on(const BatchRun &run) {
  TB_INFO("combine from cycle %llu to %llu at %.3f beats per cycle, KV read meanwhile at %.3f tokens per cycle: "
          "%d batch jobs left at its start, %d batch records during it, longest stretch without a batch record "
          "%llu cycles",
          static_cast<unsigned long long>(run.combine_first), static_cast<unsigned long long>(run.combine_last),
          run.combine_rate, run.kv_rate_in_combine, run.pending_at_combine, run.records_in_combine,
          static_cast<unsigned long long>(run.longest_gap));
  TB_CHECK(run.pending_at_combine > 0, "the batch ended before the combine started, so the test proves nothing");
  TB_CHECK(run.longest_gap <= kRecordGapLimit,
           "no batch job completed for %llu cycles while the combine ran (limit %llu)",
           static_cast<unsigned long long>(run.longest_gap), static_cast<unsigned long long>(kRecordGapLimit));
}

void beside_decode(uint64_t seed, uint32_t len_lo, uint32_t len_hi, uint32_t combine_part_len) {
  const BatchRun alone = decode_batch(seed, len_lo, len_hi, combine_part_len, Combine::None);
  const BatchRun beside = decode_batch(seed, len_lo, len_hi, combine_part_len, Combine::Before);
  report_batch("decode batch alone", alone);
  report_batch("decode batch with the 120-partition combine", beside);
  check_batch_goes_on(beside);
  const double ratio = alone.rate() > 0.0 ? beside.rate() / alone.rate() : 0.0;
  TB_INFO("read rate with the combine is %.1f%% of the rate without it", 100.0 * ratio);
  TB_CHECK(ratio >= 0.90, "read rate %.3f with the combine, %.3f without it: more than 10%% lower", beside.rate(),
           alone.rate());
}

// the last beat of the last row's last record
uint64_t last_scratch_line(const Descriptor &desc, uint32_t parts) {
  return desc.scratch_ptr + scratch_bytes(desc.n(), parts) - 64;
}

void read_rate(uint64_t seed, ReturnPolicy policy) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.policy = policy;
  env.start();
  const CombineJob job = combine_job(env, 1);
  ScratchWatch watch(bench, job.desc, job.parts);
  start_combine(env, job, expect_ok());
  bench.sw.wait_done(2'000'000);

  report_scratch(watch);
  watch.settle();
  TB_CHECK(watch.distinct == watch.lines(), "the combine read %llu of %llu scratch lines",
           static_cast<unsigned long long>(watch.distinct), static_cast<unsigned long long>(watch.lines()));
  TB_CHECK(watch.beats == watch.beats_due(), "the combine read %llu scratch beats, %llu with one M* beat per row",
           static_cast<unsigned long long>(watch.beats), static_cast<unsigned long long>(watch.beats_due()));
  TB_CHECK(watch.order_faults == 0, "%llu scratch bursts out of the combine's read order, first %s",
           static_cast<unsigned long long>(watch.order_faults), watch.first_order_fault.c_str());
  TB_CHECK(watch.most_outstanding <= 3, "the combine had %d scratch bursts outstanding on one port, at most 3 allowed",
           watch.most_outstanding);
  TB_CHECK(watch.kv_id_bursts == 0, "%llu scratch bursts carry KV IDs",
           static_cast<unsigned long long>(watch.kv_id_bursts));
  TB_CHECK(watch.last_write_response < watch.first_read,
           "first scratch read in cycle %llu, before the last partial write response in cycle %llu",
           static_cast<unsigned long long>(watch.first_read),
           static_cast<unsigned long long>(watch.last_write_response));
  TB_INFO("return policy %s", policy_name(bench.axi.policy()));
  TB_CHECK(watch.rate() >= 1.5, "combine of %u partitions of %d rows reads %.3f beats per cycle, at least 1.5 required",
           kCombineParts, 8 * kCombineTokens, watch.rate());
  env.finish();
}

}  // namespace

TB_TEST(combine_read_rate, 0x5EED0C01, 32) { read_rate(seed, ReturnPolicy::kInterleaved); }

TB_TEST(combine_read_rate_whole, 0x5EED0C07, 32) { read_rate(seed, ReturnPolicy::kWholeBurst); }

// a batch of short contexts from the start of the combine on: no batch job waits for it
TB_TEST(combine_beside_decode_short, 0x5EED0C02, 32) {
  const BatchRun run = decode_batch(seed, 256, 1024, kCombinePartLen, Combine::AtStart);
  report_batch("decode batch of 256 to 1024 tokens with the 120-partition combine", run);
  check_batch_goes_on(run);
}

// The batch of the long-combine target with contexts cut to 1K to 8K tokens for run time. The
// combining job has a context of 30,720 tokens, so that its partials are written no faster than
// its partitions are computed, and its own KV reads count in the rate as any job's.
TB_TEST(combine_beside_decode, 0x5EED0C03, 32) { beside_decode(seed, 1024, 8192, 256); }

TB_TEST(combine_error_last_row, 0x5EED0C04, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const CombineJob job = combine_job(env, 1, kFaultParts);
  const uint64_t line = last_scratch_line(job.desc, job.parts);
  ErrorRule rule;
  rule.lo = line;
  rule.hi = line + 64;
  rule.resp = kRespSlverr;
  bench.axi.error_rules.push_back(rule);
  ScratchWatch watch(bench, job.desc, job.parts);
  const uint16_t index = start_combine(env, job, expect_status({kReadError}));
  bench.sw.wait_done(2'000'000);

  report_scratch(watch);
  uint64_t burst_lo = 1;
  uint64_t burst_hi = 0;
  for (const auto &beat : bench.sb.read_errors)
    if (beat.beat_addr == line) {
      burst_lo = beat.burst_addr;
      burst_hi = beat.burst_end - 1;
    }
  TB_CHECK(burst_lo <= burst_hi, "the last line of the last scratch row 0x%" PRIx64 " was not answered with SLVERR",
           line);
  check_first_error(bench, kReadError, index, burst_lo, burst_lo);
  check_counter(bench, reg::kReadErrors, 1, "read errors");
  clean_jobs(env, 2);
  check_counter(bench, reg::kJobsDone, 2, "jobs done");
  env.finish();
}

TB_TEST(combine_abort_middle, 0x5EED0C05, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const CombineJob job = combine_job(env, 1, kFaultParts);
  ScratchWatch watch(bench, job.desc, job.parts);
  const uint16_t index = start_combine(env, job, expect_status({kAborted}));

  // another sequence's job runs through the abort
  bench.wait([&] { return watch.first_read != 0; }, 1'000'000, "the first scratch read of the combine");
  env.work.sequence(2, 2000);
  bench.sw.run(env.work.job(2, 0, 2000, 1, false), expect_ok());
  bench.wait([&] { return watch.distinct >= watch.lines() / 2; }, 1'000'000, "half of the scratch lines read");
  TB_CHECK(watch.running(), "the combine ended before the abort");
  const uint64_t read_at_abort = watch.distinct;
  bench.sw.abort(index);
  bench.sw.wait_done(2'000'000);

  report_scratch(watch);
  TB_INFO("abort after %llu of %llu scratch lines", static_cast<unsigned long long>(read_at_abort),
          static_cast<unsigned long long>(watch.lines()));
  check_counter(bench, reg::kAborts, 1, "aborts");
  check_first_error(bench, kAborted, index, 0, 0);
  clean_jobs(env, 3);
  check_counter(bench, reg::kJobsDone, 3, "jobs done");
  env.finish();
}

TB_TEST(combine_reset_middle, 0x5EED0C06, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const CombineJob job = combine_job(env, 1, kFaultParts);
  ScratchWatch watch(bench, job.desc, job.parts);
  start_combine(env, job, expect_ok());
  bench.wait(
      [&] {
        int outstanding = 0;
        for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
        return watch.distinct >= watch.lines() / 2 && outstanding > 0;
      },
      1'000'000, "half of the scratch lines read, with reads in flight");
  TB_INFO("reset after %llu of %llu scratch lines", static_cast<unsigned long long>(watch.distinct),
          static_cast<unsigned long long>(watch.lines()));

  bench.set_reset(true);
  bench.tick(10);
  const uint64_t id = bench.regs.enqueue_read(reg::kStatus);
  bench.set_reset(false);
  const uint64_t release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the read in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == release, "read presented in cycle %llu, reset released for %llu",
           static_cast<unsigned long long>(bench.regs.op(id).first_cycle), static_cast<unsigned long long>(release));
  TB_CHECK(bench.regs.op(id).result == reg::kIdle, "STATUS reads 0x%08x in the first cycle after reset",
           bench.regs.op(id).result);
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS not reset");
  TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE not reset");
  TB_CHECK(bench.read(reg::kPartLen) == 4096, "PART_LEN reads %u after reset", bench.read(reg::kPartLen));
  static const char *const kCounterNames[] = {"jobs done",    "jobs failed",  "KV tokens",    "busy cycles",
                                              "saturations",  "read errors",  "write errors", "aborts"};
  for (int counter = reg::kJobsDone; counter <= reg::kAborts; counter++)
    check_counter(bench, counter, 0, kCounterNames[counter]);
  for (int entry = 0; entry < 64; entry++) {
    const uint32_t status = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * entry));
    TB_CHECK((status >> 31) == 0, "job table entry %d in use after reset (0x%08x)", entry, status);
  }

  bench.tick(500);
  TB_CHECK(bench.axi.idle(), "the block issued a transfer after reset without a job");
  bench.sw.init();
  clean_jobs(env, 2);
  check_counter(bench, reg::kJobsDone, 2, "jobs done");
  env.finish();
}

}  // namespace tb
