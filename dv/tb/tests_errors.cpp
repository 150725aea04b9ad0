#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

// address range of the burst whose beat hit the error at addr
bool error_burst(const Bench &bench, uint64_t addr, uint64_t *lo, uint64_t *hi) {
  for (const auto &beat : bench.sb.read_errors)
    if (addr >= beat.beat_addr && addr < beat.beat_addr + 64) {
      *lo = beat.burst_addr;
      *hi = beat.burst_end - 1;
      return true;
    }
  return false;
}

void add_error(Bench &bench, uint64_t lo, uint64_t len, bool write, uint8_t resp = kRespSlverr) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = write;
  rule.resp = resp;
  bench.axi.error_rules.push_back(rule);
}

void clean_job(Env &env, uint8_t seq_id, uint32_t len) {
  env.work.sequence(seq_id, len);
  env.bench.sw.run(env.work.job(seq_id, 0, len, 1, false), expect_ok());
  env.bench.sw.wait_done(kJobTimeout);
}

}  // namespace

TB_TEST(desc_invalid_fields, 0x5EED0401, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 256;
  env.start();
  env.work.sequence(1, 300);
  Sequence &isolated = env.work.sequence(9, 300);

  struct Case {
    const char *what;
    bool valid;
    std::function<void(Descriptor &)> edit;
  };
  const Case cases[] = {
      {"qtok 0", false, [](Descriptor &d) { d.qtok = 0; }},
      {"qtok 5", false, [](Descriptor &d) { d.qtok = 5; }},
      {"len below qtok", false, [](Descriptor &d) { d.qtok = 4; d.len = 3; }},
      {"len 0", false, [](Descriptor &d) { d.len = 0; }},
      {"len 131073", false, [](Descriptor &d) { d.len = 131073; }},
      {"kv_head at KV_HEADS", false, [](Descriptor &d) { d.kv_head = 1; }},
      {"table_ptr unaligned", false, [](Descriptor &d) { d.table_ptr += 4; }},
      {"query_ptr unaligned", false, [](Descriptor &d) { d.query_ptr += 2; }},
      {"out_ptr unaligned", false, [](Descriptor &d) { d.out_ptr += 32; }},
      {"scratch_ptr unaligned with two partitions", false, [](Descriptor &d) { d.len = 300; d.scratch_ptr += 8; }},
      {"source_ptr unaligned with append", false, [](Descriptor &d) { d.flags = 1; d.source_ptr = 0x7F000010; }},
  };
  std::vector<uint16_t> invalid;
  std::vector<Descriptor> invalid_descs;
  for (const auto &entry : cases) {
    Descriptor desc = env.work.job(9, 0, 200, 1, false);
    entry.edit(desc);
    invalid.push_back(bench.sw.submit(desc, expect_status({kDescInvalid}, false)));
    invalid_descs.push_back(desc);
  }

  // fields that look wrong but are legal
  Descriptor upper_bits = env.work.job(1, 0, 100, 1, false);
  upper_bits.qtok = 0x11;
  upper_bits.flags = 0xFE;
  upper_bits.reserved0 = 0xFFFFFFFF;
  upper_bits.reserved1 = 0xFFFFFFFFFFFFFFFFull;
  bench.sw.submit(upper_bits, expect_ok());
  Descriptor scratch_single = env.work.job(1, 0, 200, 1, false);
  scratch_single.scratch_ptr += 8;
  bench.sw.submit(scratch_single, expect_ok());
  Descriptor source_unused = env.work.job(1, 0, 150, 1, false);
  source_unused.source_ptr = 0x7F000010;
  bench.sw.submit(source_unused, expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  check_first_error(bench, kDescInvalid, invalid.front(), 0, 0);
  check_counter(bench, reg::kJobsFailed, static_cast<uint32_t>(invalid.size()), "failed records");
  check_counter(bench, reg::kJobsDone, 3, "OK records");

  // an invalid descriptor makes no memory access of its own
  TB_CHECK(read_bursts_in(bench, isolated.table, isolated.table + 4096) == 0, "invalid jobs read their block table");
  for (const auto &desc : invalid_descs) {
    const uint64_t query = desc.query_ptr & ~uint64_t{63};
    TB_CHECK(read_bursts_in(bench, query, query + 8192) == 0, "an invalid job read its Q block at 0x%" PRIx64,
             desc.query_ptr);
  }
  env.finish();
}

TB_TEST(desc_invalid_softmax_scale, 0x5EED0402, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 50);
  for (uint32_t bad : {0x00000000u, 0x80000000u, 0xBF800000u, 0x00400000u, 0x7F800000u, 0x7FC00000u, 0xFF800000u}) {
    bench.sw.enable(false);
    bench.wait([&] { return (bench.read(reg::kStatus) & reg::kIdle) != 0; }, 20000, "STATUS.IDLE");
    Config config = bench.sw.cfg;
    config.softmax_scale = bad;
    bench.sw.configure(config);
    bench.sw.enable(true);
    bench.sw.run(env.work.job(1, 0, 50, 1, false), expect_status({kDescInvalid}, false));
    bench.sw.wait_done(kJobTimeout);
  }
  bench.sw.enable(false);
  bench.wait([&] { return (bench.read(reg::kStatus) & reg::kIdle) != 0; }, 20000, "STATUS.IDLE");
  Config config = bench.sw.cfg;
  config.softmax_scale = 0x00800000;
  bench.sw.configure(config);
  bench.sw.enable(true);
  bench.sw.run(env.work.job(1, 0, 50, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(table_faults, 0x5EED0403, 8) {
  Env env(seed, 2);
  Bench &bench = env.bench;
  env.start();
  const uint32_t pool_pages = env.work.layout.pool_pages;

  Sequence &invalid_bit = env.work.sequence(1, 100);
  bench.poke32(invalid_bit.table + 4 * 2, invalid_bit.entries[2] | 0x80000000u);
  const uint16_t first = bench.sw.run(env.work.job(1, 1, 100, 1, false), expect_status({kTableFault}));
  bench.sw.wait_done(kJobTimeout);
  const uint64_t entry_addr = invalid_bit.table + 8;
  check_first_error(bench, kTableFault, first, entry_addr & ~uint64_t{63}, entry_addr);
  bench.write(reg::kErrClear, 1);

  Sequence &odd = env.work.sequence(2, 100);
  bench.poke32(odd.table + 4 * 3, odd.entries[3] + 1);
  Sequence &beyond = env.work.sequence(3, 100);
  bench.poke32(beyond.table + 4 * 1, pool_pages - 2);
  Sequence &far = env.work.sequence(4, 100);
  bench.poke32(far.table + 4 * 0, 0xFFFFFFFE);
  bench.sw.submit(env.work.job(2, 0, 100, 1, false), expect_status({kTableFault}));
  bench.sw.submit(env.work.job(3, 0, 100, 1, false), expect_status({kTableFault}));
  bench.sw.submit(env.work.job(4, 1, 100, 1, false), expect_status({kTableFault}));

  // bad entries the job does not need, and the last legal entry of the pool
  Sequence &unused = env.work.sequence(5, 100, 200);
  bench.poke32(unused.table + 4 * 9, 0x80000001u);
  bench.sw.submit(env.work.job(5, 0, 100, 1, false), expect_ok());
  Sequence &edge = env.work.sequence(6, 40);
  bench.poke32(edge.table + 4 * 2, pool_pages - 4);
  for (uint32_t page = pool_pages - 4; page < pool_pages; page++) env.work.set_scale(page, env.work.random_scale());
  bench.sw.submit(env.work.job(6, 1, 40, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kErrCode) == kTableFault, "ERR_CODE %u after table faults", bench.read(reg::kErrCode));

  clean_job(env, 20, 64);
  env.finish();
}

TB_TEST(bad_scales, 0x5EED0404, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  const uint32_t bad_values[] = {0x00000000u, 0x80000000u, 0xBF800000u, 0x00400000u, 0x7F800000u, 0x7FC00000u};
  uint8_t id = 1;
  uint64_t first_pair = 0;
  uint16_t first = 0;
  for (uint32_t bad : bad_values) {
    Sequence &sequence = env.work.sequence(id, 60);
    const uint64_t k_page = sequence.entries[1];
    const bool value_side = id % 2 == 0;
    env.work.set_scale(k_page + (value_side ? 1 : 0), bad);
    const uint16_t index = bench.sw.run(env.work.job(id, 0, 60, 1, false), expect_status({kScaleFault}));
    if (id == 1) {
      bench.sw.wait_done(kJobTimeout);
      first = index;
      first_pair = env.work.scale_addr(k_page);
      check_first_error(bench, kScaleFault, first, first_pair, first_pair + 7);
    }
    id++;
  }
  bench.sw.wait_done(kJobTimeout);
  clean_job(env, 20, 64);
  env.finish();
}

TB_TEST(query_invalid, 0x5EED0405, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  struct Case {
    int row;
    int dim;
    uint16_t bits;
    uint8_t status;
  };
  const Case cases[] = {
      {3, 7, 0x7F80, kQueryInvalid},
      {0, 0, 0x7FC1, kQueryInvalid},
      {7, 127, 0xFF80, kQueryInvalid},
      {2, 64, 0x0001, kOk},
      {5, 65, 0x8003, kOk},
      {8, 3, 0x7FC0, kOk},
  };
  uint8_t id = 1;
  for (const auto &entry : cases) {
    env.work.sequence(id, 50);
    Descriptor desc = env.work.job(id, 0, 50, 1, false);
    bench.poke16(desc.query_ptr + kQueryRowBytes * entry.row + 2 * entry.dim, entry.bits);
    bench.sw.submit(desc, expect_status({entry.status}));
    id++;
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(read_error_kv, 0x5EED0406, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  Sequence &first = env.work.sequence(1, 300);
  const uint64_t k_line = env.work.token_addr(first, 0, 150, false);
  add_error(bench, k_line, 64, false, kRespSlverr);
  const uint16_t index = bench.sw.run(env.work.job(1, 0, 300, 1, false), expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);
  uint64_t lo = 1;
  uint64_t hi = 0;
  TB_CHECK(error_burst(bench, k_line, &lo, &hi), "no beat of 0x%" PRIx64 " was answered with SLVERR", k_line);
  check_first_error(bench, kReadError, index, lo, hi);
  check_counter(bench, reg::kReadErrors, 1, "read errors");
  clean_job(env, 2, 120);

  // DECERR on every beat of the burst that carries the last V line
  Sequence &second = env.work.sequence(3, 77);
  ErrorRule whole;
  whole.lo = env.work.token_addr(second, 0, 76, true) + 64;
  whole.hi = whole.lo + 64;
  whole.resp = kRespDecerr;
  whole.whole_burst = true;
  bench.axi.error_rules.push_back(whole);
  bench.sw.run(env.work.job(3, 0, 77, 1, false), expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kReadErrors, 2, "read errors");
  clean_job(env, 4, 200);
  env.finish();
}

TB_TEST(read_error_metadata, 0x5EED0407, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  Sequence &table = env.work.sequence(1, 100);
  add_error(bench, (table.table + 4 * 3) & ~uint64_t{63}, 64, false);
  bench.sw.submit(env.work.job(1, 0, 100, 1, false), expect_status({kReadError}));

  Sequence &scales = env.work.sequence(2, 100);
  add_error(bench, env.work.scale_addr(scales.entries[2]), 8, false, kRespDecerr);
  bench.sw.submit(env.work.job(2, 0, 100, 1, false), expect_status({kReadError}));

  env.work.sequence(3, 100);
  Descriptor query = env.work.job(3, 0, 100, 1, false);
  add_error(bench, query.query_ptr + 5 * kQueryRowBytes + 64, 64, false);
  bench.sw.submit(query, expect_status({kReadError}));
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kErrCode) == kReadError, "ERR_CODE %u", bench.read(reg::kErrCode));
  check_counter(bench, reg::kReadErrors, 3, "read errors");
  clean_job(env, 4, 100);
  env.finish();
}

TB_TEST(error_last_beat_after_siblings, 0x5EED0408, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 256;
  bench.sb.keep_write_log = true;
  env.start();

  const uint32_t len = 4 * 256;
  Sequence &sequence = env.work.sequence(1, len);
  const uint64_t v_page = env.work.layout.pool_base + uint64_t{kPageBytes} * (sequence.entries.back() + 1);
  const uint64_t last_line = v_page + kPageBytes - 64;
  add_error(bench, last_line, 64, false);
  bench.axi.latency_rules.push_back(LatencyRule{v_page, v_page + kPageBytes, 4000});
  const Descriptor desc = env.work.job(1, 0, len, 1, false);
  bench.sw.run(desc, expect_status({kReadError}));
  bench.sw.wait_done(kJobTimeout);

  // the sibling partitions wrote their partials before the error arrived
  uint64_t error_cycle = 0;
  for (const auto &beat : bench.sb.read_errors)
    if (beat.beat_addr == last_line) error_cycle = beat.cycle;
  TB_CHECK(error_cycle != 0, "the last beat of the final V page was not answered with SLVERR");
  const uint64_t scratch_end = desc.scratch_ptr + scratch_bytes(desc.n(), 4);
  for (uint32_t part = 0; part < 3; part++) {
    bool written = false;
    for (const auto &write : bench.sb.writes)
      if (write.addr >= desc.scratch_ptr && write.addr < scratch_end &&
          scratch_partition(desc, 4, write.addr) == part && write.cycle < error_cycle)
        written = true;
    TB_CHECK(written, "partition %u wrote no partial before the error beat", part);
  }

  clean_job(env, 2, 200);
  env.finish();
}

TB_TEST(write_error_output, 0x5EED0409, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 64);
  const Descriptor desc = env.work.job(1, 0, 64, 1, false);
  add_error(bench, desc.out_ptr + 3 * kQueryRowBytes, 64, true);
  const uint16_t index = bench.sw.run(desc, expect_status({kWriteError}));
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kWriteError, index, desc.out_ptr, desc.out_ptr + kLseOffset + 32);
  check_counter(bench, reg::kWriteErrors, 1, "write errors");
  check_counter(bench, reg::kJobsFailed, 1, "failed records");

  env.work.sequence(2, 64);
  const Descriptor lse = env.work.job(2, 0, 64, 1, false);
  add_error(bench, lse.out_ptr + kLseOffset, 32, true, kRespDecerr);
  bench.sw.run(lse, expect_status({kWriteError}));
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kWriteErrors, 2, "write errors");
  clean_job(env, 3, 64);
  env.finish();
}

TB_TEST(record_write_error, 0x5EED040A, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.irq_enable = reg::kIrqRingError;
  bench.sw.coal_count = 1000;
  env.start();
  env.work.sequence(1, 40);
  bench.sw.run(env.work.job(1, 0, 40, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);

  add_error(bench, bench.sw.rings.cpl_base + 16, 16, true);
  bench.sw.run(env.work.job(1, 0, 33, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  bench.tick(20);
  TB_CHECK(bench.sb.lost_records == 1, "%llu records lost", static_cast<unsigned long long>(bench.sb.lost_records));
  TB_CHECK(bench.read(reg::kCplProd) == 2, "CPL_PROD %u after a failed record write", bench.read(reg::kCplProd));
  TB_CHECK(bench.read(reg::kIrqStatus) & reg::kIrqRingError, "RING_ERROR not set by a failed record write");
  TB_CHECK(bench.irq(), "irq low with RING_ERROR set and enabled");
  bench.write(reg::kIrqStatus, reg::kIrqRingError);

  bench.sw.run(env.work.job(1, 0, 21, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kCplProd) == 3, "CPL_PROD %u", bench.read(reg::kCplProd));
  env.finish();
}

namespace {

// alone: each descriptor is announced after the previous one is fetched, so the broken
// one has a burst of its own
void desc_read_error_run(uint64_t seed, bool alone) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 3000);
  env.work.sequence(2, 60);
  auto announce = [&] {
    if (!alone) return;
    bench.sw.doorbell();
    bench.wait([&] { return bench.read(reg::kDescCons) == bench.sw.prod(); }, 20000, "the descriptor fetch");
  };

  // the broken slot holds a descriptor of sequence 1, behind a long job of that sequence
  const uint16_t older = bench.sw.submit(env.work.job(1, 0, 3000, 1, false), expect_ok());
  announce();
  Expect unread = expect_status({kReadError}, false);
  unread.unread = true;
  const uint16_t index = bench.sw.submit(env.work.job(1, 0, 60, 1, false), unread);
  const uint64_t slot = bench.sw.rings.desc_base + 64 * (index & ((1u << bench.sw.rings.desc_log2) - 1));
  add_error(bench, slot, 64, false);
  announce();
  bench.sw.submit(env.work.job(2, 0, 60, 1, false), expect_ok());
  bench.sw.doorbell();

  bench.wait(
      [&] {
        const Job *job = bench.sb.find(index);
        return job && job->done;
      },
      kJobTimeout, "the record of the unreadable descriptor");
  const Job *first = bench.sb.find(older);
  TB_CHECK(first && !first->done, "the record of the unreadable descriptor waited for sequence 1");
  bench.sw.wait_done(kJobTimeout);

  const uint64_t lowest = alone ? slot : std::max(bench.sw.rings.desc_base, slot & ~uint64_t{4095});
  check_first_error(bench, kReadError, index, lowest, slot);
  check_counter(bench, reg::kReadErrors, 1, "read errors");
  check_counter(bench, reg::kJobsFailed, 1, "failed records");
  check_counter(bench, reg::kJobsDone, 2, "OK records");

  bench.axi.error_rules.clear();
  clean_job(env, 3, 100);
  env.finish();
}

}  // namespace

TB_TEST(desc_read_error, 0x5EED040F, 8) { desc_read_error_run(seed, false); }

TB_TEST(desc_read_error_alone, 0x5EED0411, 8) { desc_read_error_run(seed, true); }

TB_TEST(error_log_first_and_clear, 0x5EED0410, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 64);

  Descriptor bad = env.work.job(1, 0, 64, 1, false);
  bad.qtok = 0;
  const uint16_t first = bench.sw.run(bad, expect_status({kDescInvalid}, false));
  bench.sw.wait_done(kJobTimeout);
  bad.len = 0;
  bad.qtok = 1;
  bench.sw.run(bad, expect_status({kDescInvalid}, false));
  bench.sw.wait_done(kJobTimeout);

  // a later failure of another kind leaves the log alone
  const Descriptor write_fail = env.work.job(1, 0, 64, 1, false);
  add_error(bench, write_fail.out_ptr, 64, true);
  bench.sw.run(write_fail, expect_status({kWriteError}));
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kDescInvalid, first, 0, 0);

  bench.write(reg::kErrClear, 0);
  check_first_error(bench, 0, 0, 0, 0);
  bench.sw.run(env.work.job(1, 0, 64, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, 0, 0, 0, 0);

  // the cleared log takes the next failure with its address
  const Descriptor next = env.work.job(1, 0, 64, 1, false);
  const uint64_t lse_line = next.out_ptr + kLseOffset;
  add_error(bench, lse_line, 32, true, kRespDecerr);
  const uint16_t logged = bench.sw.run(next, expect_status({kWriteError}));
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kWriteError, logged, lse_line, lse_line);
  check_counter(bench, reg::kWriteErrors, 2, "write errors");
  check_counter(bench, reg::kJobsFailed, 4, "failed records");
  env.finish();
}

TB_TEST(abort_reads_in_flight, 0x5EED040B, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 3000);
  const uint16_t index = bench.sw.run(env.work.job(1, 0, 3000, 1, false), expect_status({kAborted}));
  bench.wait(
      [&] {
        int outstanding = 0;
        for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
        return bench.sb.kv_lines_requested >= 256 && outstanding >= 4;
      },
      kJobTimeout, "KV reads in flight");
  bench.sw.abort(index);
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kAborts, 1, "aborts");
  check_first_error(bench, kAborted, index, 0, 0);
  TB_INFO("aborted job requested %llu of its %d KV lines", static_cast<unsigned long long>(bench.sb.kv_lines_requested),
          4 * 3000);
  clean_job(env, 2, 300);
  env.finish();
}

TB_TEST(abort_no_effect, 0x5EED040C, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 80);
  const uint16_t done = bench.sw.run(env.work.job(1, 0, 80, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  bench.sw.abort(done);
  bench.sw.abort(0x4321);
  bench.tick(50);
  check_counter(bench, reg::kAborts, 0, "aborts");
  TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE %u after aborts without effect", bench.read(reg::kErrCode));
  bench.sw.run(env.work.job(1, 0, 80, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(random_errors, 0x5EED040D, 8) {
  Env env(seed, 2);
  Bench &bench = env.bench;
  Rng rng(seed ^ 0xE44);
  env.start();
  std::vector<Descriptor> jobs;
  for (uint8_t s = 1; s <= 8; s++) {
    Sequence &sequence = env.work.sequence(s, static_cast<uint32_t>(rng.range(20, 400)));
    for (int j = 0; j < 2; j++)
      jobs.push_back(env.work.job(s, static_cast<uint8_t>(j), static_cast<uint32_t>(rng.range(1, sequence.length)), 1,
                                  false));
  }
  for (int e = 0; e < 8; e++) {
    const Descriptor &victim = jobs[rng.range(0, jobs.size() - 1)];
    const Sequence &sequence = env.work.seq(victim.seq);
    const uint8_t resp = rng.chance(0.5) ? kRespSlverr : kRespDecerr;
    switch (rng.range(0, 4)) {
      case 0:
        add_error(bench, env.work.token_addr(sequence, victim.kv_head, rng.range(0, victim.len - 1), rng.chance(0.5)),
                  64, false, resp);
        break;
      case 1:
        add_error(bench, victim.table_ptr, 64, false, resp);
        break;
      case 2:
        add_error(bench, env.work.scale_addr(sequence.entries[rng.range(0, (victim.len - 1) / 16)] + 2 * victim.kv_head),
                  8, false, resp);
        break;
      case 3:
        add_error(bench, victim.query_ptr + 64 * rng.range(0, 31), 64, false, resp);
        break;
      default:
        add_error(bench, victim.out_ptr + 64 * rng.range(0, 31), 64, true, resp);
        break;
    }
  }
  for (const auto &desc : jobs) {
    bench.sw.submit(desc);
    if (rng.chance(0.5)) bench.sw.doorbell();
  }
  bench.sw.doorbell();
  bench.sw.wait_done(4 * kJobTimeout);
  env.finish();
}

}  // namespace tb
