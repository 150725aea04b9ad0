#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

void single_job(uint64_t seed, uint32_t len, int n, uint32_t part_len = 4096) {
  Env env(seed);
  env.bench.sw.cfg.part_len = part_len;
  env.start();
  env.work.sequence(1, len);
  env.bench.sw.run(env.work.job(1, 0, len, n, false), expect_ok());
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

struct MixParams {
  int jobs = 24;
  int sequences = 6;
  uint32_t max_len = 600;
  uint32_t heads = 2;
  uint32_t part_len = 4096;
  bool heavy = false;
  bool append = false;
};

void random_mix(uint64_t seed, const MixParams &params) {
  Env env(seed, params.append ? 1 : params.heads);
  Bench &bench = env.bench;
  Rng rng(seed ^ 0x313);
  if (params.heavy) heavy_backpressure(bench);
  bench.sw.cfg.part_len = params.part_len;
  bench.sw.consume_batch = static_cast<int>(rng.range(1, 4));
  env.start();

  const int max_n = std::min(4, Bench::rows() / 8);
  for (int s = 0; s < params.sequences; s++) {
    const uint32_t len = static_cast<uint32_t>(rng.range(1, params.max_len));
    env.work.sequence(static_cast<uint8_t>(10 + s), len, len + (params.append ? 4 * params.jobs : 0));
  }
  for (int j = 0; j < params.jobs; j++) {
    const auto seq_id = static_cast<uint8_t>(10 + rng.range(0, params.sequences - 1));
    Sequence &sequence = env.work.seq(seq_id);
    const int n = static_cast<int>(rng.range(1, max_n));
    const auto head = static_cast<uint8_t>(rng.range(0, env.work.heads() - 1));
    uint32_t len;
    Expect expect;
    if (params.append) {
      len = sequence.length + n;
      sequence.length = len;
    } else {
      len = static_cast<uint32_t>(rng.range(std::min<uint32_t>(n, sequence.length), sequence.length));
      if (len < static_cast<uint32_t>(n)) len = n;
      expect = expect_ok();
    }
    bench.sw.submit(env.work.job(seq_id, head, len, n, params.append), expect);
    if (rng.chance(0.4) || j == params.jobs - 1) bench.sw.doorbell();
    if (rng.chance(0.2)) bench.tick(rng.range(1, 400));
  }
  bench.sw.wait_done(4 * kJobTimeout);
  env.finish();
}

}  // namespace

TB_TEST(decode_one_token, 0x5EED0201, 8) { single_job(seed, 1, 1); }

TB_TEST(decode_mid_page, 0x5EED0202, 8) { single_job(seed, 37, 1); }

TB_TEST(decode_page_edges, 0x5EED0203, 8) {
  Env env(seed);
  env.start();
  const uint32_t lengths[] = {15, 16, 17, 31, 32, 33, 64};
  uint8_t id = 1;
  for (uint32_t len : lengths) {
    env.work.sequence(id, len);
    env.bench.sw.submit(env.work.job(id, 0, len, 1, false), expect_ok());
    id++;
  }
  env.bench.sw.doorbell();
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(draft_four_causal, 0x5EED0204, 32) {
  Env env(seed);
  env.start();
  for (uint32_t len : {4u, 5u, 50u, 64u}) {
    env.work.sequence(static_cast<uint8_t>(len), len);
    env.bench.sw.submit(env.work.job(static_cast<uint8_t>(len), 0, len, 4, false), expect_ok());
  }
  env.bench.sw.doorbell();
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(kv_heads_two, 0x5EED0205, 8) {
  Env env(seed, 2);
  env.start();
  env.work.sequence(3, 90);
  env.bench.sw.submit(env.work.job(3, 0, 90, 1, false), expect_ok());
  env.bench.sw.submit(env.work.job(3, 1, 90, 1, false), expect_ok());
  env.bench.sw.submit(env.work.job(3, 1, 47, 1, false), expect_ok());
  env.bench.sw.doorbell();
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

namespace {

// one token scores far above the rest, near the end of a long context
void high_score_run(uint64_t seed, uint32_t len, uint32_t part_len) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = part_len;
  env.start();
  const uint32_t hot = len - 10;
  Sequence &sequence = env.work.sequence(1, len);
  for (uint32_t entry : sequence.entries) env.work.set_scale(entry, 0x3C800000);

  Descriptor desc = env.work.job(1, 0, len, 1, false);
  uint8_t codes[kTokenBytes];
  for (int d = 0; d < 128; d++) {
    const bool negative = bench.rng.chance(0.5);
    codes[d] = negative ? 0xFE : 0x7E;
    for (int r = 0; r < 8; r++) {
      const double magnitude = 1.0 + r / 8.0;
      bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2 * d, bf16_from_double(negative ? -magnitude : magnitude));
    }
  }
  env.work.set_token(sequence, 0, hot, false, codes);
  const uint16_t index = bench.sw.run(desc, expect_ok());
  bench.sw.wait_done(kJobTimeout);

  // the output follows the hot token's V row
  const Job *job = bench.sb.find(index);
  if (job && job->done && job->record.status == kOk) {
    const uint64_t v_page = env.work.k_page(sequence, 0, hot) + 1;
    const double v_scale = f32_value(bench.mem.read32(env.work.scale_addr(v_page)));
    const uint64_t v_addr = env.work.token_addr(sequence, 0, hot, true);
    int far = 0;
    for (int d = 0; d < 128; d++) {
      const double want = e4m3_value(bench.mem.read8(v_addr + d)) * v_scale;
      const double got = bf16_value(bench.mem.read16(desc.out_ptr + 2 * d));
      if (std::fabs(got - want) > 2 * bf16_ulp(want) + 1e-30) far++;
    }
    TB_CHECK(far == 0, "%d output elements of row 0 differ from the hot token's V", far);
  }
  env.finish();
}

}  // namespace

TB_TEST(late_high_score, 0x5EED0206, 8) { high_score_run(seed, 4000, 4096); }

TB_TEST(late_high_score_split, 0x5EED0207, 8) { high_score_run(seed, 12000, 4096); }

TB_TEST(empty_final_partition, 0x5EED0208, 32) {
  Env env(seed);
  env.bench.sw.cfg.part_len = 256;
  env.start();
  const uint32_t len = 3 * 256 + 1;
  env.work.sequence(1, len);
  env.bench.sw.run(env.work.job(1, 0, len, 4, false), expect_ok());
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(split_partitions, 0x5EED0209, 8) {
  Env env(seed);
  env.bench.sw.cfg.part_len = 64;
  env.start();
  const int n = std::min(2, Bench::rows() / 8);
  for (uint32_t len : {65u, 128u, 300u}) {
    env.work.sequence(static_cast<uint8_t>(len & 0xFF), len);
    env.bench.sw.submit(env.work.job(static_cast<uint8_t>(len & 0xFF), 0, len, n, false), expect_ok());
  }
  env.bench.sw.doorbell();
  env.bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_TEST(config_copy, 0x5EED020A, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 900);
  bench.sw.submit(env.work.job(1, 0, 120, 1, false), expect_ok());
  bench.sw.submit(env.work.job(1, 0, 77, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // a clean boundary: disable, wait for idle, then change the configuration
  bench.sw.enable(false);
  bench.wait([&] { return (bench.read(reg::kStatus) & reg::kIdle) != 0; }, 20000, "STATUS.IDLE");
  Config changed = bench.sw.cfg;
  changed.softmax_scale = 0x3E000000;
  changed.part_len = 1024;
  bench.sw.configure(changed);
  bench.sw.enable(true);
  bench.sw.submit(env.work.job(1, 0, 120, 1, false), expect_ok());
  bench.sw.submit(env.work.job(1, 0, 900, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

TB_VARIANT(random_mix_light, 0x5EED0210, 8, [](uint64_t seed) { random_mix(seed, MixParams{}); });

TB_VARIANT(random_mix_backpressure, 0x5EED0211, 8, [](uint64_t seed) {
  MixParams params;
  params.heavy = true;
  params.jobs = 20;
  random_mix(seed, params);
});

TB_VARIANT(random_mix_short, 0x5EED0212, 8, [](uint64_t seed) {
  MixParams params;
  params.jobs = 40;
  params.sequences = 10;
  params.max_len = 40;
  random_mix(seed, params);
});

TB_VARIANT(random_mix_split, 0x5EED0213, 8, [](uint64_t seed) {
  MixParams params;
  params.part_len = 128;
  params.jobs = 16;
  random_mix(seed, params);
});

TB_VARIANT(random_mix_append, 0x5EED0214, 8, [](uint64_t seed) {
  MixParams params;
  params.append = true;
  params.jobs = 24;
  params.sequences = 4;
  random_mix(seed, params);
});

}  // namespace tb
