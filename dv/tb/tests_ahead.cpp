#include <algorithm>
#include <set>

#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kAheadPartLen = 64;
constexpr int kBlockers = 4;
constexpr uint32_t kBlockerLen = 192;
constexpr uint8_t kBlockerSeq = 200;
constexpr uint8_t kFillerSeq = 100;

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

void add_error(Bench &bench, uint64_t lo, uint64_t len, bool write, uint8_t resp) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = write;
  rule.resp = resp;
  bench.axi.error_rules.push_back(rule);
}

struct Queued {
  Descriptor desc;
  Expect expect;
};

// Four jobs of three partitions each head the queue and take the four fetch slots, so the
// jobs behind them wait with their partitions released and their translation free to run ahead.
std::vector<Queued> blockers(Env &env, uint8_t first_seq = kBlockerSeq) {
  std::vector<Queued> jobs;
  for (int b = 0; b < kBlockers; b++) {
    const auto id = static_cast<uint8_t>(first_seq + b);
    env.work.sequence(id, kBlockerLen);
    jobs.push_back({env.work.job(id, 0, kBlockerLen, 1, false), expect_ok()});
  }
  return jobs;
}

// short decode and append jobs of their own sequences, one to three partitions each
std::vector<Queued> fillers(Env &env, uint8_t first_seq, int sequences) {
  std::vector<Queued> jobs;
  for (int s = 0; s < sequences; s++) {
    const auto id = static_cast<uint8_t>(first_seq + s);
    const auto length = static_cast<uint32_t>(env.bench.rng.range(20, 150));
    env.work.sequence(id, length, length + 16);
    const auto len = static_cast<uint32_t>(env.bench.rng.range(1, length));
    jobs.push_back({env.work.job(id, 0, len, 1, false), expect_ok()});
    jobs.push_back({env.work.job(id, 0, length + 1, 1, true), expect_append_ok()});
  }
  return jobs;
}

// b after every stride-th job of a
std::vector<Queued> interleave(const std::vector<Queued> &a, const std::vector<Queued> &b, size_t stride) {
  std::vector<Queued> out;
  size_t next = 0;
  for (size_t i = 0; i < a.size(); i++) {
    out.push_back(a[i]);
    if ((i + 1) % stride == 0 && next < b.size()) out.push_back(b[next++]);
  }
  while (next < b.size()) out.push_back(b[next++]);
  return out;
}

std::vector<Queued> joined(std::vector<Queued> a, const std::vector<Queued> &b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

std::vector<uint16_t> submit_all(Bench &bench, const std::vector<Queued> &jobs) {
  std::vector<uint16_t> indices;
  for (const Queued &job : jobs) indices.push_back(bench.sw.submit(job.desc, job.expect));
  return indices;
}

uint64_t reads_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) count++;
  return count;
}

enum class Fault { TableEntry, Scale, TableSlverr, ScaleDecerr };

const char *fault_name(Fault kind) {
  switch (kind) {
    case Fault::TableEntry:
      return "invalid block-table entry";
    case Fault::Scale:
      return "invalid V scale";
    case Fault::TableSlverr:
      return "SLVERR on a block-table line";
    default:
      return "DECERR on a scale pair";
  }
}

// One sequence with one fault at block `block`. Two of its jobs need that block, and two stop
// just short of it, one before and one after the faulting jobs in the queue.
struct FaultSetup {
  Fault kind;
  uint8_t seq = 0;
  uint32_t block = 0;
  uint8_t status = kOk;
  uint64_t line = 0;     // the table line or scale pair that answers with an error
  uint64_t address = 0;  // ERR_ADDR of a table or scale fault
  std::vector<Queued> jobs;
  std::vector<uint16_t> faulted;
};

FaultSetup fault_setup(Env &env, Fault kind, uint8_t seq_id) {
  Bench &bench = env.bench;
  FaultSetup setup;
  setup.kind = kind;
  setup.seq = seq_id;
  setup.block = kind == Fault::TableSlverr ? 16 : 5;
  const uint32_t edge = kPageTokens * setup.block;
  Sequence &sequence = env.work.sequence(seq_id, edge + 64);
  const uint32_t entry = sequence.entries[setup.block];
  switch (kind) {
    case Fault::TableEntry:
      setup.status = kTableFault;
      setup.address = sequence.table + 4 * setup.block;
      bench.poke32(setup.address, entry | 0x80000000u);
      break;
    case Fault::Scale:
      setup.status = kScaleFault;
      setup.address = env.work.scale_addr(entry) + 4;
      env.work.set_scale(entry + 1, 0xBF800000u);
      break;
    case Fault::TableSlverr:
      setup.status = kReadError;
      setup.line = sequence.table + 4 * setup.block;
      add_error(bench, setup.line, 64, false, kRespSlverr);
      break;
    case Fault::ScaleDecerr:
      setup.status = kReadError;
      setup.line = env.work.scale_addr(entry);
      setup.address = setup.line;
      add_error(bench, setup.line, 8, false, kRespDecerr);
      break;
  }
  setup.jobs.push_back({env.work.job(seq_id, 0, edge, 1, false), expect_ok()});
  setup.jobs.push_back({env.work.job(seq_id, 0, edge + 1, 1, false), expect_status({setup.status})});
  setup.jobs.push_back({env.work.job(seq_id, 0, edge + 40, 1, false), expect_status({setup.status})});
  setup.jobs.push_back({env.work.job(seq_id, 0, edge - 7, 1, false), expect_ok()});
  return setup;
}

// ERR_ADDR of a fault, where a read error names the first address of its failing burst
bool fault_address_matches(const Bench &bench, const FaultSetup &setup, uint64_t addr) {
  if (setup.kind != Fault::TableSlverr) return addr == setup.address;
  for (const auto &beat : bench.sb.read_errors)
    if (beat.beat_addr <= setup.line && setup.line < beat.beat_addr + 64 && addr == beat.burst_addr) return true;
  return false;
}

void check_fault_log(Bench &bench, const std::vector<FaultSetup> &setups) {
  const uint32_t code = bench.read(reg::kErrCode);
  const uint32_t desc = bench.read(reg::kErrDesc);
  const uint64_t addr = bench.read(reg::kErrAddrLo) | (uint64_t{bench.read(reg::kErrAddrHi)} << 32);
  for (const FaultSetup &setup : setups) {
    if (std::find(setup.faulted.begin(), setup.faulted.end(), desc) == setup.faulted.end()) continue;
    TB_INFO("first error: job %u, %s, ERR_ADDR 0x%" PRIx64 " (%s)", desc, status_name(static_cast<uint8_t>(code)),
            addr, fault_name(setup.kind));
    TB_CHECK(code == setup.status, "ERR_CODE %u for job %u, expected %s", code, desc, status_name(setup.status));
    TB_CHECK(fault_address_matches(bench, setup, addr), "ERR_ADDR 0x%" PRIx64 " for job %u does not name its %s",
             addr, desc, fault_name(setup.kind));
    return;
  }
  TB_ERROR("ERR_DESC %u (ERR_CODE %u) names none of the faulting jobs", desc, code);
}

// blockers, then fillers with the faulting sequences' jobs spread among them
void fault_queue(uint64_t seed, std::initializer_list<Fault> kinds) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kAheadPartLen;
  env.start();

  std::vector<FaultSetup> setups;
  uint8_t seq_id = 1;
  for (Fault kind : kinds) setups.push_back(fault_setup(env, kind, seq_id++));
  std::vector<Queued> faulting;
  for (size_t j = 0; j < 4; j++)
    for (const FaultSetup &setup : setups) faulting.push_back(setup.jobs[j]);
  const std::vector<Queued> head = blockers(env);
  const std::vector<Queued> queue = joined(head, interleave(fillers(env, kFillerSeq, 6), faulting, 1));
  const std::vector<uint16_t> indices = submit_all(bench, queue);
  for (FaultSetup &setup : setups)
    for (size_t i = 0; i < queue.size(); i++)
      if (queue[i].desc.seq == setup.seq && queue[i].expect.status.front() != kOk) setup.faulted.push_back(indices[i]);
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  check_fault_log(bench, setups);
  uint32_t failed = 0;
  uint32_t read_errors = 0;
  for (const FaultSetup &setup : setups) {
    failed += static_cast<uint32_t>(setup.faulted.size());
    if (setup.status == kReadError) read_errors += static_cast<uint32_t>(setup.faulted.size());
    // the two jobs that stop short of the block must not read the failing line
    if (setup.line != 0) {
      const uint64_t reads = reads_in(bench, setup.line, setup.line + (setup.kind == Fault::ScaleDecerr ? 8 : 64));
      TB_CHECK(reads <= setup.faulted.size(),
               "%s: the failing line was read %" PRIu64 " times by %zu jobs that need it", fault_name(setup.kind),
               reads, setup.faulted.size());
    }
  }
  check_counter(bench, reg::kJobsFailed, failed, "failed records");
  check_counter(bench, reg::kJobsDone, static_cast<uint32_t>(queue.size()) - failed, "OK records");
  check_counter(bench, reg::kReadErrors, read_errors, "read errors");
  TB_INFO("%zu jobs queued, %u faulted, last record at cycle %" PRIu64, queue.size(), failed,
          bench.sb.last_record_cycle);
  env.finish();
}

}  // namespace

TB_TEST(ahead_fault_table_entry, 0x5EED0D01, 8) { fault_queue(seed, {Fault::TableEntry}); }

TB_TEST(ahead_fault_scale, 0x5EED0D02, 8) { fault_queue(seed, {Fault::Scale}); }

TB_TEST(ahead_fault_table_slverr, 0x5EED0D03, 8) { fault_queue(seed, {Fault::TableSlverr}); }

TB_TEST(ahead_fault_scale_decerr, 0x5EED0D04, 8) { fault_queue(seed, {Fault::ScaleDecerr}); }

TB_TEST(ahead_fault_mixed, 0x5EED0D05, 8) {
  fault_queue(seed, {Fault::TableEntry, Fault::Scale, Fault::TableSlverr, Fault::ScaleDecerr});
}

namespace {

// a job's first Q read and last write response, told apart by its own Q, output and scratch buffers
struct JobSpan : AxiObserver {
  JobSpan(const Bench &owner, const Descriptor &desc)
      : bench(owner),
        query(desc.query_ptr),
        out(desc.out_ptr),
        scratch(desc.scratch_ptr),
        scratch_end(desc.scratch_ptr + scratch_bytes(desc.n(), partition_count(desc.len, kAheadPartLen))) {}

  void on_read_address(const ReadBurst &burst) override {
    if (first_access == 0 && burst.addr < query + 8 * kQueryRowBytes && burst.end() > query)
      first_access = bench.cycle();
  }

  void on_write_response(const WriteBurst &burst) override {
    const bool output = burst.addr < out + kLseOffset + 4 * 8 && burst.end() > out;
    const bool partial = burst.addr < scratch_end && burst.end() > scratch;
    if (output || partial) last_response = bench.cycle();
  }

  const Bench &bench;
  uint64_t query;
  uint64_t out;
  uint64_t scratch;
  uint64_t scratch_end;
  uint64_t first_access = 0;
  uint64_t last_response = 0;
};

struct AbortTimes {
  uint64_t first_access = 0;
  uint64_t record = 0;
};

struct AbortRun {
  AbortTimes target;
  int aborted = 0;
};

// job table entries in use, by descriptor index
std::set<uint16_t> jobs_in_table(Bench &bench) {
  std::set<uint16_t> indices;
  for (int entry = 0; entry < 64; entry++) {
    const uint32_t status = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * entry));
    if (status >> 31) indices.insert(static_cast<uint16_t>(status & 0xFFFF));
  }
  return indices;
}

// The targets are a job of three partitions with a younger job of its sequence behind it, and
// an unsplit job. abort_at < 0 runs the queue without an abort.
AbortRun abort_queue_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kAheadPartLen;
  env.start();

  env.work.sequence(1, 200);
  env.work.sequence(2, 60);
  const Descriptor split = env.work.job(1, 0, 150, 1, false);
  const Descriptor single = env.work.job(2, 0, 40, 1, false);
  const Expect target = abort_at < 0 ? expect_ok() : expect_status({kAborted, kOk});
  const std::vector<Queued> targets = {{split, target},
                                       {env.work.job(1, 0, 180, 1, false), expect_ok()},
                                       {single, target}};
  const std::vector<Queued> head = blockers(env);
  const std::vector<Queued> queue = joined(head, interleave(fillers(env, kFillerSeq, 4), targets, 3));
  JobSpan split_span(bench, split);
  JobSpan single_span(bench, single);
  bench.axi.add_observer(&split_span);
  bench.axi.add_observer(&single_span);
  const std::vector<uint16_t> indices = submit_all(bench, queue);
  uint16_t target_index[2] = {0, 0};
  for (size_t i = 0; i < queue.size(); i++) {
    if (queue[i].desc.query_ptr == split.query_ptr) target_index[0] = indices[i];
    if (queue[i].desc.query_ptr == single.query_ptr) target_index[1] = indices[i];
  }
  bench.sw.doorbell();
  const uint64_t start = bench.cycle();

  // A target found in the job table before its abort is written has no committed record yet
  // unless its last write has been answered, so from then on the abort must take effect.
  bool in_table[2] = {false, false};
  uint64_t accepted[2] = {0, 0};
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    const std::set<uint16_t> table = jobs_in_table(bench);
    uint64_t ids[2];
    for (int t = 0; t < 2; t++) {
      in_table[t] = table.count(target_index[t]) != 0;
      ids[t] = bench.regs.enqueue_write(reg::kAbort, target_index[t]);
    }
    bench.wait([&] { return bench.regs.done(ids[1]); }, bench.register_timeout, "the ABORT writes");
    for (int t = 0; t < 2; t++) accepted[t] = bench.regs.op(ids[t]).accept_cycle;
  }
  bench.sw.wait_done(kJobTimeout);

  AbortRun run;
  const JobSpan *spans[2] = {&split_span, &single_span};
  int queued = 0;
  for (int t = 0; t < 2; t++) {
    const Job *job = bench.sb.find(target_index[t]);
    if (!job || !job->done) TB_FATAL("abort at +%" PRId64 ": target job %u has no record", abort_at, target_index[t]);
    const bool aborted = job->record.status == kAborted;
    run.aborted += aborted ? 1 : 0;
    queued += in_table[t] && (spans[t]->first_access == 0 || spans[t]->first_access > accepted[t]);
    if (abort_at < 0 || aborted) continue;
    TB_CHECK(!in_table[t] || accepted[t] >= spans[t]->last_response,
             "abort at +%" PRId64 ": job %u ended OK though it was in the job table and its abort was accepted in "
             "cycle %" PRIu64 ", before its last write response in %" PRIu64,
             abort_at, job->index, accepted[t], spans[t]->last_response);
  }
  if (abort_at >= 0)
    TB_INFO("abort at +%" PRId64 ": %d of 2 targets aborted, %d of them in the job table with no Q read yet", abort_at,
            run.aborted, queued);
  check_counter(bench, reg::kAborts, static_cast<uint32_t>(run.aborted), "aborts");
  run.target.first_access = split_span.first_access > start ? split_span.first_access - start : 0;
  run.target.record = bench.sb.find(target_index[0])->record_cycle - start;
  env.finish();
  return run;
}

}  // namespace

// aborts of two queued jobs, from the descriptor fetch to after the record of the split one
TB_TEST(ahead_abort_sweep, 0x5EED0D06, 8) {
  const AbortRun calibration = abort_queue_run(seed, -1);
  const AbortTimes &times = calibration.target;
  if (times.first_access == 0) TB_FATAL("the split target made no access in the run without an abort");
  TB_INFO("split target: first Q read at +%" PRIu64 ", record at +%" PRIu64, times.first_access, times.record);

  std::vector<int64_t> points;
  const auto first = static_cast<int64_t>(times.first_access);
  const auto record = static_cast<int64_t>(times.record);
  for (int step = 0; step < 4; step++) points.push_back(first * step / 4);
  for (int64_t at : {first - 20, first + 20, (first + record) / 2, record - 30, record + 20}) points.push_back(at);

  int aborted = 0;
  for (int64_t at : points) aborted += abort_queue_run(seed, std::max<int64_t>(0, at)).aborted;
  TB_CHECK(aborted > 0 && aborted < 2 * static_cast<int>(points.size()),
           "the sweep did not reach both outcomes (%d of %zu targets aborted)", aborted, 2 * points.size());
}

void reset_and_check(Bench &bench) {
  bench.set_reset(true);
  bench.tick(10);
  const uint64_t id = bench.regs.enqueue_read(reg::kStatus);
  bench.set_reset(false);
  const uint64_t release = bench.cycle() + 1;
  bench.wait([&] { return bench.regs.done(id); }, 200, "the read in the first cycle after reset");
  TB_CHECK(bench.regs.op(id).first_cycle == release, "read presented in cycle %" PRIu64 ", reset released for %" PRIu64,
           bench.regs.op(id).first_cycle, release);
  TB_CHECK(bench.regs.op(id).result == reg::kIdle, "STATUS reads 0x%08x in the first cycle after reset",
           bench.regs.op(id).result);
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS not reset");
  TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE not reset");
  check_counter(bench, reg::kJobsDone, 0, "jobs done");
  check_counter(bench, reg::kKvTokens, 0, "KV tokens");
  for (int entry = 0; entry < 64; entry++) {
    const uint32_t status = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * entry));
    TB_CHECK((status >> 31) == 0, "job table entry %d in use after reset (0x%08x)", entry, status);
  }
  bench.tick(500);
  TB_CHECK(bench.axi.idle(), "the block issued a transfer after reset without a job");
}

namespace {

int outstanding_reads(const Bench &bench) {
  int outstanding = 0;
  for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
  return outstanding;
}

}  // namespace

// resets while the queue waits behind full fetch slots, early and half way, then a fresh queue
TB_TEST(ahead_reset_middle, 0x5EED0D07, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kAheadPartLen;
  env.start();

  uint8_t next_seq = 1;
  auto queue = [&] {
    const std::vector<Queued> head = blockers(env, next_seq);
    std::vector<Queued> jobs = joined(head, fillers(env, static_cast<uint8_t>(next_seq + kBlockers), 8));
    next_seq = static_cast<uint8_t>(next_seq + kBlockers + 8);
    return jobs;
  };

  for (int point = 0; point < 2; point++) {
    const std::vector<Queued> jobs = queue();
    submit_all(bench, jobs);
    bench.sw.doorbell();
    const size_t records = bench.sb.records;
    if (point == 0)
      bench.wait([&] { return bench.read(reg::kDescCons) == bench.sw.prod() && outstanding_reads(bench) > 0; },
                 kJobTimeout, "every descriptor fetched, with reads in flight");
    else
      bench.wait([&] { return bench.sb.records >= records + jobs.size() / 2 && outstanding_reads(bench) > 0; },
                 kJobTimeout, "half of the queue completed, with reads in flight");
    TB_INFO("reset %d after %zu of %zu records, %zu jobs pending", point, bench.sb.records - records, jobs.size(),
            bench.sb.pending());
    TB_CHECK(bench.sb.pending() > static_cast<size_t>(kBlockers), "only %zu jobs pending at reset %d",
             bench.sb.pending(), point);
    reset_and_check(bench);
    bench.sw.init();
  }

  submit_all(bench, queue());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

// A sequence whose tail page p is still empty. A appends position 16p, opening the page and
// writing its scale pair. B1 reads that position, B2 appends 16p + 1 with the scale of the
// page, which it did not open, and B3 reads both.
struct TailChain {
  std::vector<Queued> older;
  std::vector<Queued> younger;
  uint64_t pair = 0;
};

TailChain tail_chain(Env &env, uint8_t seq_id, uint8_t head, uint32_t page) {
  Bench &bench = env.bench;
  const uint32_t edge = kPageTokens * page;
  Sequence &sequence = env.work.sequence(seq_id, edge, edge + 32);
  TailChain chain;
  chain.pair = env.work.scale_addr(env.work.k_page(sequence, head, edge));
  // a stale read of the pair would fault the reader
  bench.poke32(chain.pair, 0x7FC00000u);
  bench.poke32(chain.pair + 4, 0x00000000u);
  chain.older.push_back({env.work.job(seq_id, head, edge + 1, 1, true), expect_append_ok()});
  chain.younger.push_back({env.work.job(seq_id, head, edge + 1, 1, false), expect_ok()});
  chain.younger.push_back({env.work.job(seq_id, head, edge + 2, 1, true), expect_append_ok()});
  chain.younger.push_back({env.work.job(seq_id, head, edge + 2, 1, false), expect_ok()});
  return chain;
}

}  // namespace

TB_TEST(ahead_tail_scale_written, 0x5EED0D08, 8) {
  Env env(seed, 2);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kAheadPartLen;
  bench.axi.config.latency_min = 167;
  bench.axi.config.latency_max = 167;
  bench.axi.config.b_stall = 0.3;
  bench.sb.keep_write_log = true;
  env.start();

  // tail pages in the first, second and sixth block, the last one in a job's second partition
  const TailChain chains[] = {tail_chain(env, 1, 0, 1), tail_chain(env, 2, 1, 2), tail_chain(env, 3, 0, 5)};
  std::vector<Queued> older;
  std::vector<Queued> younger;
  for (const TailChain &chain : chains) {
    older.insert(older.end(), chain.older.begin(), chain.older.end());
    younger.insert(younger.end(), chain.younger.begin(), chain.younger.end());
    // the pair's write response comes long after the younger jobs have been released
    bench.axi.latency_rules.push_back(LatencyRule{chain.pair, chain.pair + 8, 1500, Transfers::kWrites});
  }
  const std::vector<Queued> head = joined(blockers(env), older);
  const std::vector<Queued> queue = joined(joined(head, fillers(env, kFillerSeq, 4)), younger);
  submit_all(bench, queue);
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  for (const TailChain &chain : chains) {
    uint64_t written = 0;
    for (const auto &write : bench.sb.writes)
      if (write.addr == (chain.pair & ~uint64_t{63}) && ((write.strobe >> (chain.pair % 64)) & 0xFF) == 0xFF) written++;
    TB_CHECK(written == 1, "the scale pair at 0x%" PRIx64 " was written %" PRIu64 " times, once expected", chain.pair,
             written);
  }
  env.finish();
}

TB_TEST(ahead_shared_prefix, 0x5EED0D09, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kAheadPartLen;
  env.start();

  // four blocks of sequence 1 are the prefix of sequences 2 to 5, which have tails of their own
  constexpr uint32_t kPrefixBlocks = 4;
  constexpr uint32_t kOwnerLength = 90;
  Sequence &owner = env.work.sequence(1, kOwnerLength, kOwnerLength + 32);
  std::vector<uint8_t> readers;
  for (uint8_t s = 2; s <= 5; s++) {
    const uint32_t length = kPrefixBlocks * kPageTokens + 20 * s;
    Sequence &reader = env.work.sequence(s, length);
    for (uint32_t b = 0; b < kPrefixBlocks; b++) {
      reader.entries[b] = owner.entries[b];
      bench.poke32(reader.table + 4 * b, owner.entries[b]);
    }
    readers.push_back(s);
  }

  // sequence 1 appends into its own tail page and opens the next one at position 96
  std::vector<Queued> appends;
  for (uint32_t len = kOwnerLength + 1; len <= kOwnerLength + 8; len++)
    appends.push_back({env.work.job(1, 0, len, 1, true), expect_append_ok()});
  std::vector<Queued> reads;
  for (int round = 0; round < 3; round++)
    for (uint8_t s : readers) {
      const uint32_t length = env.work.seq(s).length;
      const uint32_t lens[] = {kPrefixBlocks * kPageTokens, length, static_cast<uint32_t>(bench.rng.range(1, length))};
      reads.push_back({env.work.job(s, 0, lens[round], 1, false), expect_ok()});
    }
  const std::vector<Queued> head = blockers(env);
  std::vector<Queued> queue = joined(head, interleave(reads, appends, 2));
  queue.push_back({env.work.job(1, 0, kOwnerLength + 8, 1, false), expect_ok()});
  submit_all(bench, queue);
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const uint64_t prefix = page_addr(bench.sw.cfg, owner.entries[0]);
  TB_INFO("%zu jobs, %" PRIu64 " bursts read the first prefix page", queue.size(),
          reads_in(bench, prefix, prefix + kPageBytes));
  env.finish();
}

}  // namespace tb
