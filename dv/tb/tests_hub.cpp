#include <algorithm>
#include <array>
#include <functional>
#include <set>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kBoundary = 4096;

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

void add_error(Bench &bench, uint64_t lo, uint64_t len, uint8_t resp = kRespSlverr) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.resp = resp;
  bench.axi.error_rules.push_back(rule);
}

uint64_t writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

// copies a buffer of the descriptor to addr, so that the test chooses where it lies
uint64_t move_buffer(Bench &bench, uint64_t from, uint64_t to, size_t len) {
  std::vector<uint8_t> bytes(len);
  bench.mem.read(from, bytes.data(), len);
  bench.poke(to, bytes.data(), len);
  return to;
}

// the burst that carried the error beat at addr, from the read log
uint64_t error_burst_start(const Bench &bench, uint64_t addr) {
  for (const auto &beat : bench.sb.read_errors)
    if (addr >= beat.beat_addr && addr < beat.beat_addr + 64) return beat.burst_addr;
  return 0;
}

uint64_t read_error_addr(Bench &bench) {
  return bench.read(reg::kErrAddrLo) | (uint64_t{bench.read(reg::kErrAddrHi)} << 32);
}

// metadata reads told apart by the buffer that they read
enum MetaKind {
  kDescriptorRead,
  kTableRead,
  kScaleRead,
  kQueryRead,
  kSourceRead,
  kScratchRead,
  kOtherRead,
  kMetaKinds
};

const char *const kMetaNames[kMetaKinds] = {"descriptor", "block-table", "scale-pair", "Q",
                                            "source",     "scratch",     "other"};

MetaKind meta_kind(const Env &env, uint64_t addr) {
  const Layout &layout = env.work.layout;
  const Rings &rings = env.bench.sw.rings;
  const uint64_t ring_end = rings.desc_base + (uint64_t{64} << rings.desc_log2);
  if (addr >= rings.desc_base && addr < ring_end) return kDescriptorRead;
  if (addr >= layout.scale_base && addr < layout.scale_base + 4 * uint64_t{layout.pool_pages}) return kScaleRead;
  if (addr >= layout.table_area && addr < layout.query_area) return kTableRead;
  if (addr >= layout.query_area && addr < layout.output_area) return kQueryRead;
  if (addr >= layout.scratch_area && addr < layout.source_area) return kScratchRead;
  if (addr >= layout.source_area && addr < layout.source_area + 0x1'0000'0000ull) return kSourceRead;
  return kOtherRead;
}

// cycles of every metadata burst, by port and by kind
struct MetaLog : AxiObserver {
  explicit MetaLog(Env &owner) : env(owner) { owner.bench.axi.add_observer(this); }
  void on_read_address(const ReadBurst &burst) override {
    if (burst.id < 8) return;
    const MetaKind kind = meta_kind(env, burst.addr);
    const uint64_t now = env.bench.cycle();
    by_kind[kind].push_back(now);
    if (kind != kScratchRead) hub_by_port[burst.port].push_back(now);
  }
  Env &env;
  std::array<std::vector<uint64_t>, kMetaKinds> by_kind;
  std::array<std::vector<uint64_t>, kReadPorts> hub_by_port;
};

// longest stretch of [from, to] without an entry of cycles
uint64_t longest_gap(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) {
  uint64_t previous = from;
  uint64_t gap = 0;
  for (uint64_t cycle : cycles) {
    if (cycle < from) continue;
    if (cycle > to) break;
    gap = std::max(gap, cycle - previous);
    previous = cycle;
  }
  return std::max(gap, to - previous);
}

uint64_t count_in(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) {
  return static_cast<uint64_t>(std::count_if(cycles.begin(), cycles.end(),
                                             [&](uint64_t cycle) { return cycle >= from && cycle <= to; }));
}

Descriptor filler_job(Env &env, Rng &rng, uint8_t seq_id, int n, uint32_t shortest, uint32_t longest) {
  const auto len = static_cast<uint32_t>(rng.range(shortest, longest));
  env.work.sequence(seq_id, len);
  return env.work.job(seq_id, 0, len, n, false);
}

}  // namespace

// Job A appends position 16 and opens its page, and job B of the same sequence (n = 4) reads
// that line, so B's compute waits until A's line-16 writes are answered. The answers come
// 2,500 cycles late, while the jobs queued behind keep the job table full, so the descriptor
// reader and the query loader hold answers that they cannot take yet. A second pair follows
// right behind B and reserves its own line during that wait.
TB_TEST(hub_reservation_wait_full_table, 0x5EED1001, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 167;
  bench.axi.config.latency_max = 167;
  bench.sb.keep_write_log = true;
  env.start();
  Rng rng(seed ^ 0x16);
  const int n = Bench::rows() / 8;

  struct Pair {
    uint8_t seq;
    Descriptor older;
    Descriptor younger;
    uint64_t k_line = 0;
    uint64_t v_line = 0;
  };
  auto make_pair = [&](uint8_t seq_id) {
    Sequence &sequence = env.work.sequence(seq_id, 16, 64);
    Pair pair;
    pair.seq = seq_id;
    pair.older = env.work.job(seq_id, 0, 17, 1, true);
    pair.younger = env.work.job(seq_id, 0, 17, n, false);
    pair.k_line = env.work.token_addr(sequence, 0, 16, false);
    pair.v_line = env.work.token_addr(sequence, 0, 16, true);
    for (uint64_t line : {pair.k_line, pair.v_line})
      bench.axi.latency_rules.push_back(LatencyRule{line, line + kTokenBytes, 2500, Transfers::kWrites});
    return pair;
  };
  const Pair first = make_pair(5);
  const Pair second = make_pair(6);

  // the Q of n = 4 jobs right behind B is what the loader reads ahead, and the short jobs of
  // n = 1 behind them only fill the job table
  uint8_t next_seq = 20;
  for (int j = 0; j < 4; j++) bench.sw.submit(filler_job(env, rng, next_seq++, n, 32, 64), expect_ok());
  bench.sw.submit(first.older, expect_append_ok());
  bench.sw.submit(first.younger, expect_ok());
  bench.sw.submit(second.older, expect_append_ok());
  bench.sw.submit(second.younger, expect_ok());
  std::vector<Descriptor> behind = {second.older, second.younger};
  for (int j = 0; j < 70; j++) {
    behind.push_back(j < 4 ? filler_job(env, rng, next_seq++, n, 32, 64) : filler_job(env, rng, next_seq++, 1, 16, 48));
    bench.sw.submit(behind.back(), expect_ok());
  }
  bench.sw.doorbell();

  // setup check: B waits on A with the job table full and Q of younger jobs read ahead
  bench.wait([&] { return writes_in(bench, first.k_line, first.k_line + kTokenBytes) > 0; }, kJobTimeout,
             "A's line-16 write");
  bench.tick(1500);
  const uint32_t cons = bench.read(reg::kDescCons);
  const auto waiting = static_cast<uint16_t>(bench.sw.prod() - cons);
  uint64_t ahead = 0;
  for (const auto &desc : behind)
    ahead += read_bursts_in(bench, desc.query_ptr, desc.query_ptr + uint64_t{kQueryRowBytes} * 8 * desc.n());
  const bool line_read = read_bursts_in(bench, first.k_line, first.k_line + kTokenBytes) +
                             read_bursts_in(bench, first.v_line, first.v_line + kTokenBytes) >
                         0;
  TB_INFO("1,500 cycles into the wait: %u descriptors not fetched, %" PRIu64 " Q bursts of younger jobs issued, "
          "line 16 %s",
          waiting, ahead, line_read ? "read" : "not read");
  TB_CHECK(waiting > 0, "setup: the job table was not full while B waited on A");
  TB_CHECK(ahead >= 4, "setup: only %" PRIu64 " Q bursts of younger jobs were issued while B waited on A", ahead);
  TB_CHECK(!line_read, "line 16 was read before A's writes were answered");

  bench.sw.wait_done(4 * kJobTimeout);
  env.finish();
}

// A long split job combines while a stream of decode jobs keeps the job table full, so the
// descriptor reader and the query loader hold answers they cannot take yet, and the combine
// takes metadata bursts on every port. Every port must keep carrying reads of the other
// metadata requesters, and none of them may go long without a read.
TB_TEST(hub_slow_readers_beside_combine, 0x5EED1002, 8) {
  // A decode job of the stream reads at most 320 tokens, about 400 cycles of compute, and every
  // job needs a descriptor, a block-table line, scale pairs, Q and a source read. With 72 jobs
  // pending each kind of read is due at least once per record, and records are bounded by the
  // combine test's 10,000 cycles. A port takes a quarter of the pieces, so a port that carries
  // no hub burst for 2,000 cycles, about three jobs, has been passed over.
  constexpr uint32_t kParts = 64;
  constexpr uint32_t kPartLen = 16;
  constexpr int kSequences = 40;
  constexpr int kDepth = 72;
  constexpr uint64_t kPortGapLimit = 2000;
  constexpr uint64_t kKindGapLimit = 10000;

  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = false;
  MetaLog log(env);
  env.start();

  Rng rng(seed ^ 0x5A);
  for (int s = 0; s < kSequences; s++) {
    const auto length = static_cast<uint32_t>(rng.range(32, 256));
    env.work.sequence(static_cast<uint8_t>(s), length, length + 64);
  }
  const uint32_t len = kParts * kPartLen;
  env.work.sequence(100, len);
  const Descriptor combining = env.work.job(100, 0, len, 1, false, kPartLen);
  const uint64_t scratch_end = combining.scratch_ptr + scratch_bytes(1, kParts);
  const uint64_t first_page = env.work.token_addr(env.work.seq(100), 0, 0, false);
  uint64_t kv_first = 0;
  uint64_t scratch_first = 0;
  uint64_t scratch_last = 0;
  std::set<uint64_t> scratch_seen;
  struct ScratchWatch : AxiObserver {
    std::function<void(const ReadBurst &)> address;
    std::function<void(const ReadBurst &, int)> beat;
    void on_read_address(const ReadBurst &burst) override { address(burst); }
    void on_read_beat(const ReadBurst &burst, int index, uint8_t) override { beat(burst, index); }
  } watch;
  watch.address = [&](const ReadBurst &burst) {
    if (burst.id < 8 && burst.addr < first_page + kPageBytes && burst.end() > first_page && kv_first == 0)
      kv_first = bench.cycle();
  };
  watch.beat = [&](const ReadBurst &burst, int index) {
    const uint64_t addr = burst.beat_addr(index);
    if (burst.id < 8 || addr < combining.scratch_ptr || addr >= scratch_end) return;
    if (scratch_first == 0) scratch_first = bench.cycle();
    scratch_last = bench.cycle();
    scratch_seen.insert(addr);
  };
  bench.axi.add_observer(&watch);

  // PART_LEN applies to the combining job alone
  const Config decode_config = bench.sw.cfg;
  Config split_config = decode_config;
  split_config.part_len = kPartLen;
  bench.sw.configure(split_config);
  bench.sw.run(combining, expect_ok());
  bench.wait([&] { return kv_first != 0; }, 20000, "the first KV read of the split job");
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
    while (submitted - completed < kDepth) {
      Sequence &sequence = env.work.seq(static_cast<uint8_t>(next));
      next = (next + 1) % kSequences;
      sequence.length++;
      stream.insert(bench.sw.submit(env.work.job(sequence.id, 0, sequence.length, 1, true), expect_append_ok()));
      submitted++;
    }
    bench.sw.doorbell();
  };
  const uint64_t lines = uint64_t{kParts} * 8 * kScratchRecordBeats;
  auto reading_done = [&] { return scratch_seen.size() >= lines; };
  int waiting = -1;
  while (!reading_done()) {
    top_up();
    bench.wait([&] { return submitted - completed < kDepth || reading_done(); }, 4 * kJobTimeout,
               "a decode record or the end of the combine's reads");
    if (waiting < 0 && scratch_seen.size() >= lines / 2)
      waiting = static_cast<uint16_t>(bench.sw.prod() - bench.read(reg::kDescCons));
  }
  TB_CHECK(waiting > 0, "setup: the job table was not full half way through the combine");
  bench.sw.wait_done(4 * kJobTimeout);

  TB_CHECK(scratch_first != 0, "the split job read no scratch");
  const uint64_t from = scratch_first;
  const uint64_t to = scratch_last;
  TB_INFO("combine read %zu scratch lines from cycle %" PRIu64 " to %" PRIu64 ", %d decode jobs submitted, "
          "%d descriptors not fetched half way through",
          scratch_seen.size(), from, to, submitted, waiting);
  for (int p = 0; p < kReadPorts; p++) {
    const uint64_t gap = longest_gap(log.hub_by_port[p], from, to);
    TB_INFO("rd%d: %" PRIu64 " metadata bursts other than scratch during the combine, longest stretch without one "
            "%" PRIu64 " cycles",
            p, count_in(log.hub_by_port[p], from, to), gap);
    TB_CHECK(gap <= kPortGapLimit, "rd%d carried no metadata burst other than scratch for %" PRIu64
             " cycles during the combine (limit %" PRIu64 ")", p, gap, kPortGapLimit);
  }
  for (int kind : {kDescriptorRead, kTableRead, kScaleRead, kQueryRead, kSourceRead}) {
    const uint64_t gap = longest_gap(log.by_kind[kind], from, to);
    TB_INFO("%s reads during the combine: %" PRIu64 ", longest stretch without one %" PRIu64 " cycles",
            kMetaNames[kind], count_in(log.by_kind[kind], from, to), gap);
    TB_CHECK(gap <= kKindGapLimit, "no %s read for %" PRIu64 " cycles during the combine (limit %" PRIu64 ")",
             kMetaNames[kind], gap, kKindGapLimit);
  }
  TB_CHECK(log.by_kind[kOtherRead].empty(), "%zu metadata bursts outside every buffer of the test",
           log.by_kind[kOtherRead].size());
  const uint64_t record_gap = longest_gap(records, from, to);
  TB_INFO("longest stretch without a decode record during the combine: %" PRIu64 " cycles", record_gap);
  TB_CHECK(record_gap <= kKindGapLimit, "no decode record for %" PRIu64 " cycles during the combine", record_gap);
  env.finish();
}

// SLVERR and DECERR on single-beat scale-pair reads, with a memory latency of 1 to 4 cycles
// so that the response space of an answered pair is taken again at once, in many short jobs
// of their own sequences. Some other jobs have an invalid scale.
TB_TEST(hub_scale_pair_errors_reused, 0x5EED1003, 8) {
  constexpr int kJobs = 48;
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 1;
  bench.axi.config.latency_max = 4;
  bench.axi.config.r_stall = 0.0;
  env.start();
  Rng rng(seed ^ 0x5CA);

  int read_errors = 0;
  int scale_faults = 0;
  for (int round = 0; round < 2; round++) {
    std::vector<uint16_t> faulted;
    for (int j = 0; j < kJobs; j++) {
      const auto seq_id = static_cast<uint8_t>(1 + j + kJobs * round);
      const auto blocks = static_cast<uint32_t>(rng.range(2, 8));
      const auto len = static_cast<uint32_t>(16 * (blocks - 1) + rng.range(1, 16));
      Sequence &sequence = env.work.sequence(seq_id, len);
      const auto block = static_cast<uint32_t>(rng.range(0, blocks - 1));
      const uint64_t pair = env.work.scale_addr(sequence.entries[block]);
      Expect expect = expect_ok();
      if (j % 3 == 0) {
        add_error(bench, pair, 8, j % 2 ? kRespDecerr : kRespSlverr);
        expect = expect_status({kReadError});
        read_errors++;
      } else if (j % 7 == 1) {
        env.work.set_scale(sequence.entries[block] + 1, 0x7FC00000);
        expect = expect_status({kScaleFault});
        scale_faults++;
      }
      bench.sw.submit(env.work.job(seq_id, 0, len, 1, false), expect);
    }
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
  }

  const uint32_t code = bench.read(reg::kErrCode);
  TB_CHECK(code == kReadError || code == kScaleFault, "ERR_CODE %u after scale-pair errors and faults", code);
  check_counter(bench, reg::kReadErrors, static_cast<uint32_t>(read_errors), "read errors");
  check_counter(bench, reg::kJobsFailed, static_cast<uint32_t>(read_errors + scale_faults), "failed records");
  check_counter(bench, reg::kJobsDone, static_cast<uint32_t>(2 * kJobs - read_errors - scale_faults), "OK records");

  // clean jobs with the error rules still in place on other pairs
  for (uint8_t s = 200; s < 210; s++) {
    env.work.sequence(s, static_cast<uint32_t>(rng.range(20, 120)));
    bench.sw.submit(env.work.job(s, 0, env.work.seq(s).length, 1, false), expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

enum class AbortPoint { FirstQuery, AllQuery };

// job J of n = 4 and three partitions has its Q answered 800 cycles late, with SLVERR on the
// last beat of its last Q row, and is aborted while those reads are in flight. Jobs of other
// sequences submitted at once behind the abort must be exact, and only J may fail.
void abort_query_error_run(uint64_t seed, AbortPoint point) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 128;
  env.start();
  const int n = Bench::rows() / 8;
  const uint64_t q_bytes = uint64_t{kQueryRowBytes} * 8 * n;

  env.work.sequence(1, 300);
  const Descriptor target = env.work.job(1, 0, 300, n, false);
  bench.axi.latency_rules.push_back(LatencyRule{target.query_ptr, target.query_ptr + q_bytes, 800, Transfers::kReads});
  add_error(bench, target.query_ptr + q_bytes - 64, 64);
  const uint16_t index = bench.sw.run(target, expect_status({kAborted}));

  const uint64_t wanted = point == AbortPoint::FirstQuery ? 1 : 4;
  bench.wait([&] { return read_bursts_in(bench, target.query_ptr, target.query_ptr + q_bytes) >= wanted; },
             20000, "J's Q reads");
  bench.tick(4);
  bench.sw.abort(index);
  TB_CHECK(bench.sb.read_errors.empty(), "the SLVERR beat of J's Q arrived before the abort");

  env.work.sequence(2, 200);
  env.work.sequence(3, 90);
  bench.sw.submit(env.work.job(2, 0, 200, n, false), expect_ok());
  bench.sw.submit(env.work.job(3, 0, 90, 1, false), expect_ok());
  bench.sw.submit(env.work.job(2, 0, 150, n, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  TB_CHECK(!bench.sb.read_errors.empty(), "J's SLVERR beat was never returned");
  check_first_error(bench, kAborted, index, 0, 0);
  check_counter(bench, reg::kAborts, 1, "aborts");
  check_counter(bench, reg::kReadErrors, 0, "read errors");
  check_counter(bench, reg::kJobsFailed, 1, "failed records");
  TB_INFO("J's Q: %" PRIu64 " bursts issued", read_bursts_in(bench, target.query_ptr, target.query_ptr + q_bytes));

  // and once more after every late answer is in
  env.work.sequence(4, 64);
  bench.sw.run(env.work.job(4, 0, 64, n, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

}  // namespace

TB_TEST(hub_abort_query_error_next_sequence, 0x5EED1004, 32) {
  abort_query_error_run(seed, AbortPoint::FirstQuery);
  abort_query_error_run(seed + 1, AbortPoint::AllQuery);
}

// Q blocks and an append source that cross a 4 KB boundary, and descriptors on both sides of
// one, each with an error after the boundary. ERR_ADDR names the first address of the failing
// burst, which cannot start below the boundary, or the failing descriptor's own address.
TB_TEST(hub_split_4k_error_address, 0x5EED1005, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.rings.desc_log2 = 3;
  bench.sw.rings.desc_base = 0x2'1000'0000ull + kBoundary - 3 * 64;
  env.start();
  const uint64_t q_bytes = uint64_t{kQueryRowBytes} * 8;
  const uint64_t place = env.work.layout.query_area + 0x0100'0000;
  const uint64_t source_place = env.work.layout.source_area + 0x0100'0000;

  // Q of one job, with rows from `before` bytes below the boundary
  auto query_across = [&](uint8_t seq_id, uint32_t len, uint64_t boundary, uint64_t before) {
    env.work.sequence(seq_id, len);
    Descriptor desc = env.work.job(seq_id, 0, len, 1, false);
    desc.query_ptr = move_buffer(bench, desc.query_ptr, boundary - before, q_bytes);
    return desc;
  };
  auto check_logged = [&](uint16_t index, uint64_t want, const char *what) {
    const uint32_t code = bench.read(reg::kErrCode);
    const uint32_t desc = bench.read(reg::kErrDesc);
    const uint64_t addr = read_error_addr(bench);
    TB_CHECK(code == kReadError && desc == index && addr == want,
             "%s: ERR_CODE %u, ERR_DESC %u, ERR_ADDR 0x%" PRIx64 ", expected READ_ERROR, %u, 0x%" PRIx64, what, code,
             desc, addr, index, want);
    bench.write(reg::kErrClear, 1);
  };

  // clean Q across the boundary, 2 and 30 beats before it
  bench.sw.submit(query_across(1, 100, place + 1 * kBoundary, 128), expect_ok());
  bench.sw.submit(query_across(2, 40, place + 3 * kBoundary, 30 * 64), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // SLVERR on the first beat after the boundary
  const uint64_t q_boundary = place + 5 * kBoundary;
  const Descriptor first_beat = query_across(3, 100, q_boundary, 128);
  add_error(bench, q_boundary, 64);
  const uint16_t first_index = bench.sw.run(first_beat, expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);
  check_logged(first_index, q_boundary, "Q error on the first beat after 4 KB");

  // SLVERR on the last Q beat, 2 beats after the boundary, and on a later beat of a long piece
  const uint64_t late_boundary = place + 7 * kBoundary;
  const Descriptor last_beat = query_across(4, 60, late_boundary, q_bytes - 128);
  add_error(bench, late_boundary + 64, 64);
  const uint16_t last_index = bench.sw.run(last_beat, expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);
  const uint64_t burst = error_burst_start(bench, late_boundary + 64);
  TB_CHECK(burst >= late_boundary, "the failing Q burst starts at 0x%" PRIx64 ", below the boundary 0x%" PRIx64, burst,
           late_boundary);
  check_logged(last_index, burst, "Q error two beats after 4 KB");

  const uint64_t mid_boundary = place + 9 * kBoundary;
  const Descriptor mid_beat = query_across(5, 70, mid_boundary, 128);
  add_error(bench, mid_boundary + 20 * 64, 64);
  const uint16_t mid_index = bench.sw.run(mid_beat, expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);
  const uint64_t mid_burst = error_burst_start(bench, mid_boundary + 20 * 64);
  TB_CHECK(mid_burst >= mid_boundary, "the failing Q burst starts at 0x%" PRIx64 ", below the boundary 0x%" PRIx64,
           mid_burst, mid_boundary);
  check_logged(mid_index, mid_burst, "Q error in the second piece");

  // an append source across the boundary, SLVERR on its first beat after it
  env.work.sequence(6, 40, 64);
  Descriptor append = env.work.job(6, 0, 41, 1, true);
  const uint64_t source_boundary = source_place + kBoundary;
  append.source_ptr = move_buffer(bench, append.source_ptr, source_boundary - 128, kSourceTokenBytes);
  add_error(bench, source_boundary, 64);
  Expect failed_append = expect_status({kReadError});
  failed_append.committed = 0;
  const uint16_t append_index = bench.sw.run(append, failed_append);
  bench.sw.wait_done(kJobTimeout);
  check_logged(append_index, source_boundary, "source error on the first beat after 4 KB");

  // the ring of 8 descriptors has slots 0 to 2 below the boundary and 3 to 7 above, and every
  // pass is announced by one doorbell so that a descriptor burst could cross it
  const uint64_t ring_boundary = 0x2'1000'0000ull + kBoundary;
  for (int failing_slot : {3, 5}) {
    while (bench.sw.prod() % 8 != 0) {
      const auto seq_id = static_cast<uint8_t>(30 + bench.sw.prod() % 8);
      env.work.sequence(seq_id, 20);
      bench.sw.run(env.work.job(seq_id, 0, 20, 1, false), expect_ok());
      bench.sw.wait_done(kJobTimeout);
    }
    const uint64_t slot_addr = ring_boundary + 64 * (failing_slot - 3);
    add_error(bench, slot_addr, 64);
    uint16_t failing_index = 0;
    for (int slot = 0; slot < 8; slot++) {
      const auto seq_id = static_cast<uint8_t>(40 + slot);
      env.work.sequence(seq_id, 24 + 8 * slot);
      const Descriptor desc = env.work.job(seq_id, 0, 24 + 8 * slot, 1, false);
      if (slot == failing_slot) {
        Expect unread = expect_status({kReadError}, false);
        unread.unread = true;
        failing_index = bench.sw.submit(desc, unread);
      } else {
        bench.sw.submit(desc, expect_ok());
      }
    }
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
    bench.axi.error_rules.pop_back();
    check_logged(failing_index, slot_addr,
                 failing_slot == 3 ? "descriptor at the boundary" : "descriptor after the boundary");
  }

  check_counter(bench, reg::kReadErrors, 6, "read errors");
  env.work.sequence(50, 100);
  bench.sw.run(env.work.job(50, 0, 100, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

// A job of 120 partitions of 8 rows combines while software keeps 24 append jobs of n = 4 pending,
// each with 8 KB of Q, 2 KB of source, table lines and scale pairs, so that the other metadata
// reads of every port back up beside the combine's. The combine's scratch beats must keep coming.
TB_TEST(hub_saturated_beside_long_combine, 0x5EED1006, 32) {
  // A waiting scratch burst is served after at most one other metadata burst of its port (round
  // robin), answered within 167 cycles, and shares the R channel with at most 7 other bursts of 32
  // beats (249 cycles at the 10% stall). The limit is about twice that sum.
  constexpr uint32_t kParts = 120;
  constexpr uint32_t kPartLen = 16;
  constexpr int kSequences = 32;
  constexpr int kDepth = 24;
  constexpr int kQueryTokens = 4;
  constexpr uint64_t kScratchGapLimit = 1000;

  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = false;
  MetaLog log(env);
  env.start();

  Rng rng(seed ^ 0x5A7);
  for (int s = 0; s < kSequences; s++) {
    const auto length = static_cast<uint32_t>(rng.range(32, 96));
    env.work.sequence(static_cast<uint8_t>(s), length, length + 256);
  }
  const uint32_t len = kParts * kPartLen;
  env.work.sequence(100, len);
  const Descriptor combining = env.work.job(100, 0, len, 1, false, kPartLen);
  const uint64_t scratch_end = combining.scratch_ptr + scratch_bytes(1, kParts);
  const uint64_t first_page = env.work.token_addr(env.work.seq(100), 0, 0, false);
  uint64_t kv_first = 0;
  std::vector<uint64_t> scratch_beats;
  std::set<uint64_t> scratch_seen;
  struct ScratchWatch : AxiObserver {
    std::function<void(const ReadBurst &)> address;
    std::function<void(const ReadBurst &, int)> beat;
    void on_read_address(const ReadBurst &burst) override { address(burst); }
    void on_read_beat(const ReadBurst &burst, int index, uint8_t) override { beat(burst, index); }
  } watch;
  watch.address = [&](const ReadBurst &burst) {
    if (burst.id < 8 && burst.addr < first_page + kPageBytes && burst.end() > first_page && kv_first == 0)
      kv_first = bench.cycle();
  };
  watch.beat = [&](const ReadBurst &burst, int index) {
    const uint64_t addr = burst.beat_addr(index);
    if (burst.id < 8 || addr < combining.scratch_ptr || addr >= scratch_end) return;
    scratch_beats.push_back(bench.cycle());
    scratch_seen.insert(addr);
  };
  bench.axi.add_observer(&watch);

  // PART_LEN applies to the combining job alone
  const Config decode_config = bench.sw.cfg;
  Config split_config = decode_config;
  split_config.part_len = kPartLen;
  bench.sw.configure(split_config);
  bench.sw.run(combining, expect_ok());
  bench.wait([&] { return kv_first != 0; }, 20000, "the first KV read of the split job");
  bench.sw.configure(decode_config);

  std::set<uint16_t> stream;
  int submitted = 0;
  int completed = 0;
  bench.sb.on_job_done = [&](const Job &job) {
    if (stream.count(job.index)) completed++;
  };
  int next = 0;
  auto top_up = [&] {
    while (submitted - completed < kDepth) {
      Sequence &sequence = env.work.seq(static_cast<uint8_t>(next));
      next = (next + 1) % kSequences;
      sequence.length += kQueryTokens;
      stream.insert(bench.sw.submit(env.work.job(sequence.id, 0, sequence.length, kQueryTokens, true),
                                    expect_append_ok()));
      submitted++;
    }
    bench.sw.doorbell();
  };
  const uint64_t lines = uint64_t{kParts} * 8 * kScratchRecordBeats;
  auto reading_done = [&] { return scratch_seen.size() >= lines; };
  while (!reading_done()) {
    top_up();
    bench.wait([&] { return submitted - completed < kDepth || reading_done(); }, 4 * kJobTimeout,
               "an append record or the end of the combine's reads");
  }
  bench.sw.wait_done(4 * kJobTimeout);

  TB_CHECK(!scratch_beats.empty(), "the split job read no scratch");
  const uint64_t from = scratch_beats.front();
  const uint64_t to = scratch_beats.back();
  const uint64_t gap = longest_gap(scratch_beats, from, to);
  TB_INFO("combine read %zu scratch lines from cycle %" PRIu64 " to %" PRIu64 " (%.3f beats per cycle), %d append "
          "jobs of n = %d submitted, longest stretch without a scratch beat %" PRIu64 " cycles (limit %" PRIu64 ")",
          scratch_seen.size(), from, to, static_cast<double>(scratch_beats.size()) / static_cast<double>(to - from + 1),
          submitted, kQueryTokens, gap, kScratchGapLimit);
  for (int kind : {kDescriptorRead, kTableRead, kScaleRead, kQueryRead, kSourceRead})
    TB_INFO("%s bursts during the combine: %" PRIu64, kMetaNames[kind], count_in(log.by_kind[kind], from, to));
  TB_CHECK(count_in(log.by_kind[kQueryRead], from, to) > 0, "setup: no Q read during the combine");
  TB_CHECK(gap <= kScratchGapLimit, "no scratch beat for %" PRIu64 " cycles during the combine (limit %" PRIu64 ")",
           gap, kScratchGapLimit);
  env.finish();
}

}  // namespace tb
