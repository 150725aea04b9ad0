#include <algorithm>
#include <array>

#include "tests.h"

namespace tb {

namespace {

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

void add_write_error(Bench &bench, uint64_t lo, uint64_t len) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = true;
  bench.axi.error_rules.push_back(rule);
}

uint64_t writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

uint64_t reads_after(const Bench &bench, uint64_t lo, uint64_t hi, uint64_t after) {
  uint64_t count = 0;
  for (const auto &read : bench.sb.reads)
    if (read.cycle > after && read.addr < hi && read.end > lo) count++;
  return count;
}

// waits until job table entry 0 holds the job with this descriptor index
void wait_entry_zero(Bench &bench, uint16_t index) {
  bench.wait(
      [&] {
        const uint32_t status = bench.read(reg::kJobStatus);
        return (status >> 31) != 0 && (status & 0xFFFF) == index;
      },
      5000, "the job in job table entry 0");
}

// read bursts by port: beats of each metadata buffer, and the most bursts outstanding
struct PortLoad : AxiObserver {
  enum Kind { kQuery, kScale, kTable, kSource, kOther, kKinds };

  explicit PortLoad(const Env &owner) : env(owner) {}

  Kind kind(uint64_t addr) const {
    const Layout &layout = env.work.layout;
    if (addr >= layout.scale_base && addr < layout.scale_base + 4 * uint64_t{layout.pool_pages}) return kScale;
    if (addr >= layout.table_area && addr < layout.query_area) return kTable;
    if (addr >= layout.query_area && addr < layout.output_area) return kQuery;
    if (addr >= layout.source_area && addr < layout.source_area + 0x1'0000'0000ull) return kSource;
    return kOther;
  }

  void on_read_address(const ReadBurst &burst) override {
    Port &port = ports[burst.port];
    if (burst.id < 8) {
      port.kv++;
      port.kv_peak = std::max(port.kv_peak, port.kv);
      return;
    }
    port.metadata++;
    port.metadata_peak = std::max(port.metadata_peak, port.metadata);
    port.beats[kind(burst.addr)] += static_cast<uint64_t>(burst.len) + 1;
  }

  void on_read_beat(const ReadBurst &burst, int beat, uint8_t) override {
    if (beat != burst.len) return;
    Port &port = ports[burst.port];
    if (burst.id < 8)
      port.kv--;
    else
      port.metadata--;
  }

  struct Port {
    int kv = 0;
    int metadata = 0;
    int kv_peak = 0;
    int metadata_peak = 0;
    std::array<uint64_t, kKinds> beats{};
  };

  const Env &env;
  std::array<Port, kReadPorts> ports;
};

}  // namespace

// The append that opens block 3 follows a job that read the sequence's first table line,
// and software has moved block 3 to another page in between.
TB_TEST(table_rewrite_before_append, 0x5EED1101, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, 48, 64);
  bench.sw.run(env.work.job(1, 0, 48, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t done = bench.cycle();

  const uint32_t old_entry = sequence.entries[3];
  const uint32_t new_entry = env.work.sequence(9, 16).entries[0];
  sequence.entries[3] = new_entry;
  bench.poke32(sequence.table + 4 * 3, new_entry);
  bench.sw.submit(env.work.job(1, 0, 49, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, 49, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  const uint64_t old_page = page_addr(bench.sw.cfg, old_entry);
  const uint64_t new_page = page_addr(bench.sw.cfg, new_entry);
  const uint64_t old_pair = env.work.scale_addr(old_entry);
  const uint64_t new_pair = env.work.scale_addr(new_entry);
  TB_CHECK(writes_in(bench, old_page, old_page + 2 * kPageBytes) == 0, "the append wrote the page that block 3 left");
  TB_CHECK(writes_in(bench, old_pair, old_pair + 8) == 0, "the append wrote the scale pair of the page that block 3 left");
  TB_CHECK(writes_in(bench, new_page, new_page + kTokenBytes) > 0 &&
               writes_in(bench, new_page + kPageBytes, new_page + kPageBytes + kTokenBytes) > 0,
           "the appended token was not written to the new page of block 3");
  TB_CHECK(writes_in(bench, new_pair, new_pair + 8) > 0, "the scale pair of the new page was not written");
  TB_CHECK(reads_after(bench, old_page, old_page + 2 * kPageBytes, done) == 0,
           "the page that block 3 left was read after the table was rewritten");
  env.finish();
}

// 64 back-to-back append jobs of 128 tokens under the memory model
TB_TEST(metadata_spread_over_ports, 0x5EED1102, 8) {
  constexpr int kJobs = 64;
  constexpr double kMostShare = 0.40;
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = false;
  PortLoad load(env);
  bench.axi.add_observer(&load);
  env.start();
  for (int s = 0; s < kJobs; s++) {
    env.work.sequence(static_cast<uint8_t>(s), 127, 128);
    bench.sw.submit(env.work.job(static_cast<uint8_t>(s), 0, 128, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(4 * kJobTimeout);

  static const char *const kNames[] = {"Q", "scale-pair", "block-table", "source"};
  for (int kind = PortLoad::kQuery; kind <= PortLoad::kSource; kind++) {
    uint64_t total = 0;
    uint64_t most = 0;
    for (const auto &port : load.ports) {
      total += port.beats[kind];
      most = std::max(most, port.beats[kind]);
    }
    TB_INFO("%s beats by port: %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64, kNames[kind], load.ports[0].beats[kind],
            load.ports[1].beats[kind], load.ports[2].beats[kind], load.ports[3].beats[kind]);
    for (int p = 0; p < kReadPorts; p++)
      TB_CHECK(load.ports[p].beats[kind] > 0, "rd%d carried no %s read", p, kNames[kind]);
    TB_CHECK(static_cast<double>(most) <= kMostShare * static_cast<double>(total),
             "one port carried %" PRIu64 " of %" PRIu64 " %s beats", most, total, kNames[kind]);
  }

  int kv_peak = 0;
  int metadata_peak = 0;
  for (int p = 0; p < kReadPorts; p++) {
    const PortLoad::Port &port = load.ports[p];
    TB_INFO("rd%d: at most %d KV and %d metadata bursts outstanding", p, port.kv_peak, port.metadata_peak);
    TB_CHECK(port.metadata_peak <= 4, "rd%d had %d metadata bursts outstanding", p, port.metadata_peak);
    kv_peak = std::max(kv_peak, port.kv_peak);
    metadata_peak = std::max(metadata_peak, port.metadata_peak);
  }
  TB_CHECK(kv_peak > 4, "no port had more than 4 KV bursts outstanding");
  TB_CHECK(metadata_peak > 2, "no port had more than 2 metadata bursts outstanding");
  env.finish();
}

// Each job runs alone, so every one takes job table entry 0. The write-back unit marks a job
// failed at its first write error, and a stale mark would cancel the combine of the next split
// job of that entry or hide its own error.
TB_TEST(failed_job_number_reused, 0x5EED1103, 8) {
  constexpr uint32_t kPartLen = 32;
  constexpr uint32_t kParts = 3;
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kPartLen;
  env.start();

  // scratch write error
  env.work.sequence(1, kPartLen * kParts);
  const Descriptor first = env.work.job(1, 0, kPartLen * kParts, 1, false);
  const uint64_t record = scratch_record(first, kParts, 1, 0);
  add_write_error(bench, record, 64);
  const uint16_t first_index = bench.sw.run(first, expect_status({kWriteError}));
  wait_entry_zero(bench, first_index);
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kWriteError, first_index, record, record + 63);
  bench.write(reg::kErrClear, 1);

  // output write error on the same entry
  env.work.sequence(2, kPartLen * kParts);
  const Descriptor second = env.work.job(2, 0, kPartLen * kParts, 1, false);
  add_write_error(bench, second.out_ptr, 64);
  const uint16_t second_index = bench.sw.run(second, expect_status({kWriteError}));
  wait_entry_zero(bench, second_index);
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kWriteError, second_index, second.out_ptr, second.out_ptr + 63);
  bench.write(reg::kErrClear, 1);

  // a clean split job on the same entry combines and ends OK
  env.work.sequence(3, kPartLen * kParts + 5);
  const uint16_t third_index = bench.sw.run(env.work.job(3, 0, kPartLen * kParts + 5, 1, false), expect_ok());
  wait_entry_zero(bench, third_index);
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kWriteErrors, 2, "write errors");
  check_counter(bench, reg::kJobsDone, 1, "jobs done");
  env.finish();
}

// A split job whose row maxima lie near 2^15 is followed by a split n = 4 job whose final
// partition holds one position, so rows 0 to 23 are empty there.
TB_TEST(stale_maximum_next_split, 0x5EED1104, 32) {
  constexpr uint32_t kPartLen = 256;
  constexpr double kQuery = 4.0;
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = kPartLen;
  env.start();

  // With K = 448 at scale 1 against Q = 4 in every dimension, a score is
  // 128 x 4 x 448 / sqrt(128) x log2(e), about 29,250.
  Sequence &high = env.work.sequence(1, 2 * kPartLen);
  Descriptor hot = env.work.job(1, 0, 2 * kPartLen, 4, false);
  uint8_t codes[kTokenBytes];
  for (int d = 0; d < 128; d++) {
    const bool negative = bench.rng.chance(0.5);
    codes[d] = negative ? 0xFE : 0x7E;
    for (int r = 0; r < 32; r++)
      bench.poke16(hot.query_ptr + kQueryRowBytes * r + 2 * d, bf16_from_double(negative ? -kQuery : kQuery));
  }
  for (uint32_t pos : {100u, 300u}) {
    env.work.set_scale(env.work.k_page(high, 0, pos), 0x3F800000);
    env.work.set_token(high, 0, pos, false, codes);
  }
  const uint16_t hot_index = bench.sw.submit(hot, expect_ok());

  env.work.sequence(2, kPartLen + 1);
  bench.sw.submit(env.work.job(2, 0, kPartLen + 1, 4, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // the log-sum-exp is in natural log, so 20,000 is a maximum above 28,800 in log2 units
  const Job *job = bench.sb.find(hot_index);
  if (job && job->done && job->record.status == kOk) {
    for (int r = 0; r < 32; r++) {
      const double lse = f32_value(bench.mem.read32(hot.out_ptr + kLseOffset + 4 * r));
      TB_CHECK(lse > 20000.0, "setup: row %d of the first job has log-sum-exp %.1f", r, lse);
    }
  }
  env.finish();
}

}  // namespace tb
