#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

Expect expect_append(std::initializer_list<uint8_t> statuses, int committed, bool reads_kv = true) {
  Expect expect = expect_status(statuses, reads_kv);
  expect.committed = committed;
  return expect;
}

Expect expect_dependency(bool reads_kv = true) { return expect_append({kDependency}, 0, reads_kv); }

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

void add_latency(Bench &bench, uint64_t lo, uint64_t len, int extra) {
  bench.axi.latency_rules.push_back(LatencyRule{lo, lo + len, extra});
}

uint64_t writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

uint64_t first_read_cycle(const Bench &bench, uint64_t lo, uint64_t hi) {
  for (const auto &read : bench.sb.reads)
    if (read.addr < hi && read.end > lo) return read.cycle;
  return 0;
}

// records of the listed jobs were written in this order
void check_record_order(const Bench &bench, std::initializer_list<uint16_t> indices) {
  const auto &finished = bench.sb.finished();
  int last = -1;
  uint16_t last_index = 0;
  for (uint16_t index : indices) {
    const auto found = std::find_if(finished.begin(), finished.end(), [&](const Job *job) { return job->index == index; });
    if (found == finished.end()) {
      TB_ERROR("job %u has no record", index);
      return;
    }
    const int position = static_cast<int>(found - finished.begin());
    TB_CHECK(position > last, "record of job %u written before the record of older job %u", index, last_index);
    last = position;
    last_index = index;
  }
}

const Job &finished_job(const Bench &bench, uint16_t index) {
  const Job *job = bench.sb.find(index);
  if (!job || !job->done) TB_FATAL("job %u has no record", index);
  return *job;
}

// state field of the job's entry in the job table, -1 when it has none
int job_state(Bench &bench, uint16_t index) {
  for (int slot = 0; slot < 64; slot++) {
    const uint32_t entry = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * slot));
    if ((entry >> 31) && (entry & 0xFFFF) == index) return static_cast<int>((entry >> 24) & 7);
  }
  return -1;
}

struct WriteResponses : AxiObserver {
  struct Entry {
    uint64_t cycle;
    uint64_t addr;
    uint64_t end;
    uint8_t resp;
  };
  explicit WriteResponses(const Bench &owner) : bench(owner) {}
  void on_write_response(const WriteBurst &burst) override {
    log.push_back(Entry{bench.cycle(), burst.addr, burst.end(), burst.resp});
  }
  uint64_t cycle_of(uint64_t lo, uint64_t hi) const {
    for (const auto &entry : log)
      if (entry.addr < hi && entry.end > lo) return entry.cycle;
    return 0;
  }
  const Bench &bench;
  std::vector<Entry> log;
};

// job A appends position 16 and opens the page, job B of the same sequence appends 17
struct PagePair {
  explicit PagePair(Env &env, uint8_t seq_id = 1) : work(env.work) {
    Sequence &sequence = work.sequence(seq_id, 16, 64);
    first = work.job(seq_id, 0, 17, 1, true);
    second = work.job(seq_id, 0, 18, 1, true);
    k_line16 = work.token_addr(sequence, 0, 16, false);
    v_line16 = work.token_addr(sequence, 0, 16, true);
    k_line17 = work.token_addr(sequence, 0, 17, false);
    v_line17 = work.token_addr(sequence, 0, 17, true);
    pair = work.scale_addr(work.k_page(sequence, 0, 16));
  }

  bool reads_line16(const Bench &bench) const {
    return read_bursts_in(bench, k_line16, k_line16 + kTokenBytes) + read_bursts_in(bench, v_line16, v_line16 + kTokenBytes) > 0;
  }
  uint64_t line17_writes(const Bench &bench) const {
    return writes_in(bench, k_line17, k_line17 + kTokenBytes) + writes_in(bench, v_line17, v_line17 + kTokenBytes);
  }

  Workload &work;
  Descriptor first;
  Descriptor second;
  uint64_t k_line16 = 0;
  uint64_t v_line16 = 0;
  uint64_t k_line17 = 0;
  uint64_t v_line17 = 0;
  uint64_t pair = 0;
};

enum class Early { Abort, ScaleError, AbortOlderOk };

void younger_completes_early(uint64_t seed, Early mode) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  PagePair pair(env);

  // A's line 16 answers long after B's append could have written line 17
  add_latency(bench, pair.k_line16, kTokenBytes, 3000);
  if (mode != Early::AbortOlderOk) add_error(bench, pair.k_line16, kTokenBytes, true);
  if (mode == Early::ScaleError) add_error(bench, pair.pair, 8, false);

  const bool older_ok = mode == Early::AbortOlderOk;
  const uint16_t first = bench.sw.submit(pair.first, older_ok ? expect_append({kOk}, 1)
                                                              : expect_append({kWriteError}, 0));
  Expect second_expect;
  switch (mode) {
    case Early::Abort:
      second_expect = expect_append({kAborted}, 0);
      break;
    case Early::ScaleError:
      second_expect = expect_append({kReadError}, 0);
      break;
    case Early::AbortOlderOk:
      second_expect = expect_append({kAborted}, 1);
      break;
  }
  const uint16_t second = bench.sw.submit(pair.second, second_expect);
  bench.sw.doorbell();

  if (mode != Early::ScaleError) {
    bench.wait([&] { return pair.line17_writes(bench) > 0; }, 10000, "B's line-17 write");
    bench.sw.abort(second);
  }
  bench.sw.wait_done(kJobTimeout);

  check_record_order(bench, {first, second});
  check_seq_failed(bench, 1, !older_ok);
  env.finish();
}

// B is aborted while held, at a fixed cycle after the doorbell
struct HeldAbortRun {
  uint64_t first_source = 0;
  uint64_t second_source = 0;
};

HeldAbortRun held_abort_run(uint64_t seed, int64_t abort_at) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  PagePair pair(env);
  const uint16_t first = bench.sw.submit(pair.first, expect_append({kOk}, 1));
  const uint16_t second =
      bench.sw.submit(pair.second, abort_at < 0 ? expect_append({kOk}, 1) : expect_status({kAborted}));
  bench.sw.doorbell();
  const uint64_t start = bench.cycle();
  if (abort_at >= 0) {
    bench.tick(static_cast<uint64_t>(abort_at));
    bench.sw.abort(second);
  }
  bench.sw.wait_done(kJobTimeout);

  HeldAbortRun run;
  const uint64_t first_source = first_read_cycle(bench, pair.first.source_ptr, pair.first.source_ptr + kSourceTokenBytes);
  const uint64_t second_source =
      first_read_cycle(bench, pair.second.source_ptr, pair.second.source_ptr + kSourceTokenBytes);
  run.first_source = first_source ? first_source - start : 0;
  run.second_source = second_source ? second_source - start : 0;

  check_record_order(bench, {first, second});
  if (abort_at >= 0) {
    const bool committed = finished_job(bench, second).record.committed();
    check_seq_failed(bench, 1, !committed);
    if (committed)
      TB_CHECK(second_source != 0, "abort at +%" PRId64 ": B committed without reading its source", abort_at);
  }
  env.finish();
  return run;
}

// an append to a page opened earlier, whose scale pair fails, then a dependent job
void other_page_scale_fails(uint64_t seed, uint8_t status, bool nan) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, 20, 64);
  const uint64_t k_page = env.work.k_page(sequence, 0, 20);
  const uint64_t pair = env.work.scale_addr(k_page);
  if (nan)
    env.work.set_scale(k_page, 0x7FC00000);
  else
    add_error(bench, pair, 8, false);

  const uint16_t first = bench.sw.submit(env.work.job(1, 0, 21, 1, true), expect_append({status}, 0));

  // the dependent job stays within page 0 and its Q answers late, so neither its own
  // read of the bad pair nor an early finish can end it before the append fails
  const Descriptor dependent = env.work.job(1, 0, 16, 1, false);
  add_latency(bench, dependent.query_ptr, kQueryRowBytes * 8, 1000);
  const uint16_t second = bench.sw.submit(dependent, expect_dependency());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const uint64_t k_line = env.work.token_addr(sequence, 0, 20, false);
  const uint64_t v_line = env.work.token_addr(sequence, 0, 20, true);
  TB_CHECK(writes_in(bench, k_line, k_line + kTokenBytes) + writes_in(bench, v_line, v_line + kTokenBytes) == 0,
           "the failed append wrote position 20");
  TB_CHECK(writes_in(bench, pair, pair + 8) == 0, "the failed append wrote the scale pair of a page it did not open");
  check_seq_failed(bench, 1, true);
  check_record_order(bench, {first, second});
  env.finish();
}

// A's source holds a NaN; B has reserved and waits on A's page
void older_nan_younger_reserved(uint64_t seed, int source_delay) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  PagePair pair(env);
  bench.poke16(pair.first.source_ptr + 2 * 9, 0x7FC0);
  if (source_delay > 0) add_latency(bench, pair.first.source_ptr, kSourceTokenBytes, source_delay);

  const uint16_t first = bench.sw.submit(pair.first, expect_append({kSourceInvalid}, 0));
  const uint16_t second = bench.sw.submit(pair.second, expect_dependency());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // A never writes line 16 or the pair, so any read of them came after its failure
  TB_CHECK(!pair.reads_line16(bench), "line 16 was read although A's append failed");
  TB_CHECK(read_bursts_in(bench, pair.pair, pair.pair + 8) == 0, "the scale pair was read although A's append failed");
  TB_CHECK(pair.line17_writes(bench) == 0, "B wrote line 17 after A's append failed");
  TB_CHECK(writes_in(bench, pair.pair, pair.pair + 8) == 0, "the scale pair was written");
  if (source_delay == 0) {
    const uint64_t out = pair.second.out_ptr;
    TB_CHECK(writes_in(bench, out, out + kQueryRowBytes * 8) + writes_in(bench, out + kLseOffset, out + kLseOffset + 32) == 0,
             "B wrote its output");
  }
  check_seq_failed(bench, 1, true);
  check_record_order(bench, {first, second});
  env.finish();
}

}  // namespace

TB_TEST(order_dependency_after_commit, 0x5EED0601, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  WriteResponses responses(bench);
  bench.axi.add_observer(&responses);
  env.start();
  PagePair pair(env);
  add_latency(bench, pair.k_line16, kTokenBytes, 3000);
  add_error(bench, pair.k_line16, kTokenBytes, true);

  const uint16_t first = bench.sw.submit(pair.first, expect_append({kWriteError}, 0));
  const uint16_t second = bench.sw.submit(pair.second, expect_dependency());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  check_record_order(bench, {first, second});
  check_seq_failed(bench, 1, true);
  const uint64_t line16 = responses.cycle_of(pair.k_line16, pair.k_line16 + kTokenBytes);
  const uint64_t line17 = responses.cycle_of(pair.k_line17, pair.k_line17 + kTokenBytes);
  TB_CHECK(line16 != 0, "A's line-16 write was never answered");
  TB_INFO("A's line-16 response at %" PRIu64 ", B's line-17 response at %" PRIu64, line16, line17);
  env.finish();
}

TB_TEST(order_younger_early_abort, 0x5EED0602, 8) { younger_completes_early(seed, Early::Abort); }

TB_TEST(order_younger_early_scale_slverr, 0x5EED0603, 8) { younger_completes_early(seed, Early::ScaleError); }

TB_TEST(order_younger_early_older_ok, 0x5EED0604, 8) { younger_completes_early(seed, Early::AbortOlderOk); }

TB_TEST(order_abort_held_younger, 0x5EED0605, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  // long jobs of other sequences take the fetch path, so A, B and C wait queued
  for (uint8_t s = 10; s < 18; s++) {
    env.work.sequence(s, 1200);
    bench.sw.submit(env.work.job(s, 0, 1200, 1, false), expect_ok());
  }
  env.work.sequence(1, 40, 80);
  const uint16_t first = bench.sw.submit(env.work.job(1, 0, 41, 1, true), expect_append({kOk}, 1));
  const uint16_t second = bench.sw.submit(env.work.job(1, 0, 42, 1, true), expect_append({kAborted}, 0));
  const uint16_t third = bench.sw.submit(env.work.job(1, 0, 43, 1, true), expect_dependency(false));
  bench.sw.doorbell();

  bench.wait([&] { return job_state(bench, second) >= 0; }, 20000, "B in the job table");
  const int first_state = job_state(bench, first);
  const int second_state = job_state(bench, second);
  TB_CHECK(first_state == 1 && second_state == 1, "A in state %d and B in state %d when B is aborted, both must be queued",
           first_state, second_state);
  bench.sw.abort(second);
  bench.sw.wait_done(4 * kJobTimeout);

  check_record_order(bench, {first, second, third});
  check_seq_failed(bench, 1, true);
  env.finish();
}

TB_TEST(order_reservation_report_after_abort, 0x5EED0606, 8) {
  const HeldAbortRun calibration = held_abort_run(seed, -1);
  if (calibration.first_source == 0 || calibration.second_source == 0)
    TB_FATAL("no source read of A or B in the run without an abort, so the window around A's reservation is unknown");

  // A's source read follows its reservation, B's follows its release
  const int64_t lo = std::max<int64_t>(0, static_cast<int64_t>(calibration.first_source) - 16);
  const int64_t hi = std::min<int64_t>(static_cast<int64_t>(calibration.second_source), lo + 24);
  TB_INFO("aborting B at +%" PRId64 " to +%" PRId64 " cycles after the doorbell", lo, hi);
  for (int64_t at = lo; at <= hi; at++) held_abort_run(seed, at);
}

TB_TEST(order_kv_priority_metadata, 0x5EED0607, 32) {
  struct PortMonitor : AxiObserver {
    struct Issue {
      uint64_t cycle;
      bool kv;
      int metadata;
      int total;
    };
    explicit PortMonitor(const Bench &owner) : bench(owner) {}
    void on_read_address(const ReadBurst &burst) override {
      Port &port = ports[burst.port];
      port.issues.push_back(Issue{bench.cycle(), burst.id < 8, port.metadata, port.total});
      port.total++;
      if (burst.id >= 8) port.metadata++;
    }
    void on_read_beat(const ReadBurst &burst, int beat, uint8_t) override {
      if (beat != burst.len) return;
      Port &port = ports[burst.port];
      port.total--;
      if (burst.id >= 8) port.metadata--;
    }
    struct Port {
      std::vector<Issue> issues;
      int metadata = 0;
      int total = 0;
    };
    const Bench &bench;
    std::array<Port, kReadPorts> ports;
  };

  Env env(seed);
  Bench &bench = env.bench;
  PortMonitor monitor(bench);
  bench.axi.add_observer(&monitor);
  bench.axi.config.latency_min = 50;
  bench.axi.config.latency_max = 50;
  bench.axi.config.r_stall = 0.0;
  bench.sw.cfg.part_len = 256;
  env.start();

  env.work.sequence(1, 2048);
  for (uint8_t s = 3; s < 11; s++) env.work.sequence(s, 16);
  auto descriptor_read = [&](uint16_t index, uint64_t after) -> std::pair<int, uint64_t> {
    const uint64_t slot = bench.sw.rings.desc_base + 64 * (index & ((1u << bench.sw.rings.desc_log2) - 1));
    for (const auto &read : bench.sb.reads)
      if (read.cycle >= after && read.addr <= slot && read.end > slot) return {read.port, read.cycle};
    return {-1, 0};
  };

  // doorbell to descriptor read on an idle block
  const uint64_t idle_bell = bench.cycle();
  const uint16_t probe = bench.sw.run(env.work.job(3, 0, 16, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t idle_latency = descriptor_read(probe, idle_bell).second - idle_bell;

  // a long split job keeps every port busy with KV and walker reads while single
  // descriptors are announced one at a time
  bench.sw.run(env.work.job(1, 0, 2048, 1, false), expect_ok());
  bench.tick(400);
  int checked = 0;
  for (uint8_t s = 4; s < 11; s++) {
    bench.tick(300);
    const uint64_t bell = bench.cycle();
    const uint16_t index = bench.sw.run(env.work.job(s, 0, 16, 1, false), expect_ok());
    bench.wait([&] { return descriptor_read(index, bell).first >= 0; }, 20000, "descriptor read");
    const auto [port, cycle] = descriptor_read(index, bell);

    // the read is queued by bell + idle_latency; count KV issues on its port after that
    // in cycles where the metadata queue had a free slot
    int passed = 0;
    for (const auto &issue : monitor.ports[port].issues)
      if (issue.kv && issue.cycle > bell + idle_latency && issue.cycle < cycle && issue.metadata < 4 && issue.total < 8)
        passed++;
    TB_CHECK(passed <= 1, "descriptor %u on rd%d passed by %d KV bursts (queued by cycle %" PRIu64 ", issued at %" PRIu64 ")",
             index, port, passed, bell + idle_latency, cycle);
    checked++;
  }
  bench.sw.wait_done(4 * kJobTimeout);
  TB_INFO("%d descriptor reads checked, idle doorbell-to-read latency %" PRIu64 " cycles", checked, idle_latency);
  env.finish();
}

TB_TEST(order_flag_before_release, 0x5EED0608, 8) { older_nan_younger_reserved(seed, 1500); }

TB_TEST(append_reserved_dependent_nan, 0x5EED0609, 8) { older_nan_younger_reserved(seed, 0); }

TB_TEST(order_range_write_in_flight, 0x5EED060A, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  WriteResponses responses(bench);
  bench.axi.add_observer(&responses);
  env.start();
  PagePair pair(env);
  add_error(bench, pair.pair, 8, true);
  add_latency(bench, pair.k_line16, kTokenBytes, 2000);
  add_latency(bench, pair.v_line16, kTokenBytes, 2000);

  const uint16_t first = bench.sw.submit(pair.first, expect_append({kWriteError}, 0));
  const uint16_t second = bench.sw.submit(pair.second, expect_dependency());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const uint64_t answered = std::max(responses.cycle_of(pair.k_line16, pair.k_line16 + kTokenBytes),
                                     responses.cycle_of(pair.v_line16, pair.v_line16 + kTokenBytes));
  uint64_t read = 0;
  for (uint64_t line : {pair.k_line16, pair.v_line16}) {
    const uint64_t cycle = first_read_cycle(bench, line, line + kTokenBytes);
    if (cycle != 0 && (read == 0 || cycle < read)) read = cycle;
  }
  TB_CHECK(read == 0 || (answered != 0 && read > answered),
           "line 16 read at %" PRIu64 " while A's write to it was in flight (answered at %" PRIu64 ")", read, answered);
  TB_CHECK(pair.line17_writes(bench) == 0, "B wrote line 17 after A's append failed");
  check_record_order(bench, {first, second});
  check_seq_failed(bench, 1, true);
  env.finish();
}

TB_TEST(order_abort_keeps_reserved_append, 0x5EED060B, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  PagePair pair(env);
  add_latency(bench, pair.first.source_ptr, kSourceTokenBytes, 1500);

  const uint16_t first = bench.sw.submit(pair.first, expect_append({kAborted}, 1));
  const uint16_t second = bench.sw.submit(pair.second, expect_append({kOk}, 1));
  bench.sw.doorbell();

  // the source read is sent only after the append has reserved
  const uint64_t source = pair.first.source_ptr;
  bench.wait([&] { return read_bursts_in(bench, source, source + kSourceTokenBytes) > 0; }, 10000,
             "A's source read");
  bench.sw.abort(first);
  bench.sw.wait_done(kJobTimeout);

  TB_CHECK(writes_in(bench, pair.k_line16, pair.k_line16 + kTokenBytes) > 0, "A's line 16 was not written");
  TB_CHECK(writes_in(bench, pair.pair, pair.pair + 8) > 0, "A's scale pair was not written");
  check_record_order(bench, {first, second});
  check_seq_failed(bench, 1, false);
  env.finish();
}

TB_TEST(order_page_shared_other_sequence, 0x5EED060C, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  // A appends position 17 into a page opened earlier, so the scale pair never changes
  Sequence &owner = env.work.sequence(1, 17, 64);
  Sequence &reader = env.work.sequence(2, 32);
  reader.entries[1] = owner.entries[1];
  bench.poke32(reader.table + 4, owner.entries[1]);
  const uint64_t k_line = env.work.token_addr(owner, 0, 17, false);
  const uint64_t v_line = env.work.token_addr(owner, 0, 17, true);
  uint8_t old_k[kTokenBytes];
  uint8_t old_v[kTokenBytes];
  bench.mem.read(k_line, old_k, kTokenBytes);
  bench.mem.read(v_line, old_v, kTokenBytes);
  bench.sb.shared_reads.emplace_back(k_line, k_line + kTokenBytes);
  bench.sb.shared_reads.emplace_back(v_line, v_line + kTokenBytes);

  const Descriptor append = env.work.job(1, 0, 18, 1, true);
  add_latency(bench, append.source_ptr, kSourceTokenBytes, 1000);
  bench.sw.submit(append, expect_append({kOk}, 1));
  Expect any_content = expect_ok();
  any_content.compare = false;
  const Descriptor shared = env.work.job(2, 0, 18, 1, false);
  const uint16_t index = bench.sw.submit(shared, any_content);
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // outputs against the model with the new line 17, then with the old one
  auto matches = [&](bool old_content) {
    const bza_model::ReadFn read = [&](uint64_t addr, uint8_t *dst, size_t len) {
      bench.ref.read(addr, dst, len);
      if (!old_content) return;
      for (size_t i = 0; i < len; i++) {
        if (addr + i >= k_line && addr + i < k_line + kTokenBytes) dst[i] = old_k[addr + i - k_line];
        if (addr + i >= v_line && addr + i < v_line + kTokenBytes) dst[i] = old_v[addr + i - v_line];
      }
    };
    const bza_model::ErrorFn no_error = [](uint64_t, size_t, bool) { return false; };
    uint8_t bytes[64];
    shared.encode(bytes);
    bza_model::SequenceState states{};
    const bza_model::JobResult result = bza_model::run_job(read, no_error, bench.sw.cfg, bytes, index, states);
    std::vector<uint8_t> seen;
    for (const auto &write : result.writes) {
      seen.resize(write.data.size());
      bench.mem.read(write.addr, seen.data(), seen.size());
      if (seen != write.data) return false;
    }
    return result.status == kOk;
  };
  const bool new_match = matches(false);
  const bool old_match = matches(true);
  TB_CHECK(new_match || old_match, "the shared page's reader matches neither the old nor the new line 17");
  TB_INFO("reader saw the %s line 17", new_match ? "new" : "old");
  env.finish();
}

TB_TEST(append_other_page_scale_slverr_dependent, 0x5EED060D, 8) { other_page_scale_fails(seed, kReadError, false); }

TB_TEST(append_other_page_scale_nan_dependent, 0x5EED060E, 8) { other_page_scale_fails(seed, kScaleFault, true); }

TB_TEST(table_rewrite_between_jobs, 0x5EED060F, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  Sequence &sequence = env.work.sequence(1, 48);
  bench.sw.run(env.work.job(1, 0, 40, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t done = bench.cycle();

  // block 2 moves to a fresh page with its own scales and tokens
  const uint32_t old_entry = sequence.entries[2];
  const uint32_t new_entry = env.work.sequence(9, 16).entries[0];
  sequence.entries[2] = new_entry;
  bench.poke32(sequence.table + 4 * 2, new_entry);
  bench.sw.run(env.work.job(1, 0, 48, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);

  const uint64_t old_page = page_addr(bench.sw.cfg, old_entry);
  const uint64_t new_page = page_addr(bench.sw.cfg, new_entry);
  uint64_t stale = 0;
  for (const auto &read : bench.sb.reads)
    if (read.cycle > done && read.addr < old_page + 2 * kPageBytes && read.end > old_page) stale++;
  TB_CHECK(stale == 0, "%" PRIu64 " reads of the replaced page after the table was rewritten", stale);
  TB_CHECK(read_bursts_in(bench, new_page, new_page + 2 * kPageBytes) > 0, "the new page was never read");
  env.finish();
}

TB_TEST(completion_order_one_sequence, 0x5EED0610, 8) {
  // the long job's Q read answers late, so a block that overlaps jobs ends the short one first
  auto run_pair = [&](bool one_sequence, uint64_t *long_cycle, uint64_t *short_cycle) {
    Env env(seed);
    Bench &bench = env.bench;
    bench.sw.cfg.part_len = 256;
    env.start();
    env.work.sequence(1, 1024);
    env.work.sequence(2, 20);
    const Descriptor long_desc = env.work.job(1, 0, 1024, 1, false);
    add_latency(bench, long_desc.query_ptr, kQueryRowBytes * 8, 3000);
    const uint16_t long_job = bench.sw.submit(long_desc, expect_ok());
    const uint16_t short_job = bench.sw.submit(env.work.job(one_sequence ? 1 : 2, 0, 20, 1, false), expect_ok());
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
    *long_cycle = finished_job(bench, long_job).record_cycle;
    *short_cycle = finished_job(bench, short_job).record_cycle;
    if (one_sequence) check_record_order(bench, {long_job, short_job});
    env.finish();
  };

  uint64_t long_cycle = 0;
  uint64_t short_cycle = 0;
  run_pair(false, &long_cycle, &short_cycle);
  TB_INFO("on two sequences the short job's record came %s the long job's (%" PRIu64 " against %" PRIu64 ")",
          short_cycle < long_cycle ? "before" : "after", short_cycle, long_cycle);
  run_pair(true, &long_cycle, &short_cycle);
}

TB_TEST(completion_order_invalid_descriptor, 0x5EED0611, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 600);

  // the invalid descriptor ends at validation, long before the older job of its sequence
  const Descriptor long_desc = env.work.job(1, 0, 600, 1, false);
  add_latency(bench, long_desc.query_ptr, kQueryRowBytes * 8, 2000);
  const uint16_t long_job = bench.sw.submit(long_desc, expect_ok());
  Descriptor bad = env.work.job(1, 0, 10, 1, false);
  bad.len = 0;
  const uint16_t bad_job = bench.sw.submit(bad, expect_status({kDescInvalid}, false));
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  check_record_order(bench, {long_job, bad_job});
  env.finish();
}

TB_TEST(completion_order_aborted_queued, 0x5EED0612, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 600);

  // the younger job is aborted while it waits behind the older one
  const Descriptor long_desc = env.work.job(1, 0, 600, 1, false);
  add_latency(bench, long_desc.query_ptr, kQueryRowBytes * 8, 2000);
  const uint16_t long_job = bench.sw.submit(long_desc, expect_ok());
  const uint16_t aborted = bench.sw.submit(env.work.job(1, 0, 40, 1, false), expect_status({kAborted}, false));
  bench.sw.doorbell();
  bench.wait([&] { return job_state(bench, aborted) >= 0; }, 20000, "the younger job in the job table");
  bench.sw.abort(aborted);
  bench.sw.wait_done(kJobTimeout);
  check_record_order(bench, {long_job, aborted});
  env.finish();
}

}  // namespace tb
