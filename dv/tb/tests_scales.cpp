#include <algorithm>
#include <cstring>
#include <vector>

#include "tests.h"

namespace tb {

// valid K and V page scales from the smallest to the largest normal FP32 value, alone and
// in pairs, on the second page of jobs of 48 tokens, checked against the model byte for byte
TB_TEST(scale_extremes, 0x5EED0D04, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  struct Scales {
    uint32_t k;
    uint32_t v;
  };
  std::vector<Scales> cases;
  for (uint32_t bits : {0x00800000u, 0x0C800000u, 0x1F7FFFFFu, 0x5F000000u, 0x72800001u, 0x7F7FFFFFu}) {
    cases.push_back({bits, 0});
    cases.push_back({0, bits});
  }
  for (uint32_t v : {0x035B35F1u, 0x00800000u, 0x0A000000u})
    for (uint32_t k : {0x471F32ECu, 0x4F000000u, 0x3F800000u}) cases.push_back({k, v});
  for (int j = 0; j < 36; j++) {
    const auto random_bits = [&] {
      return (static_cast<uint32_t>(bench.rng.range(1, 254)) << 23) | (bench.rng.next32() & 0x7FFFFF);
    };
    cases.push_back({j % 3 != 1 ? random_bits() : 0, j % 3 != 0 ? random_bits() : 0});
  }

  // Scores saturate at 2^15 under a large K scale, which float64 attention does not
  // model, so the outputs are compared with the model's bytes here instead.
  std::vector<uint16_t> indices;
  uint8_t id = 1;
  for (const Scales &scales : cases) {
    Sequence &sequence = env.work.sequence(id, 48);
    if (scales.k) env.work.set_scale(sequence.entries[1], scales.k);
    if (scales.v) env.work.set_scale(sequence.entries[1] + 1, scales.v);
    Expect expect = expect_ok();
    expect.compare = false;
    indices.push_back(bench.sw.submit(env.work.job(id, 0, 48, 1, false), expect));
    id++;
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  int failed = 0;
  for (size_t c = 0; c < cases.size(); c++) {
    const Job *job = bench.sb.find(indices[c]);
    if (!job || !job->done || !job->model_ran) {
      TB_ERROR("job %u ended without a model result to compare", indices[c]);
      continue;
    }
    if (job->record.status != kOk) continue;
    const uint64_t lse = job->desc.out_ptr + kLseOffset;
    int differ = 0;
    for (const auto &write : job->model.writes) {
      std::vector<uint8_t> seen(write.data.size());
      bench.mem.read(write.addr, seen.data(), seen.size());
      const size_t size = write.addr >= lse ? 4 : 2;
      for (size_t i = 0; i + size <= seen.size(); i += size) {
        if (std::equal(seen.begin() + i, seen.begin() + i + size, write.data.begin() + i)) continue;
        uint32_t block = 0;
        uint32_t model = 0;
        std::memcpy(&block, &seen[i], size);
        std::memcpy(&model, &write.data[i], size);
        const uint64_t addr = write.addr + i;
        if (differ++ >= 8) continue;
        if (addr >= lse)
          TB_INFO("job %u log-sum-exp of row %llu: block 0x%08x, model 0x%08x", indices[c],
                  static_cast<unsigned long long>((addr - lse) / 4), block, model);
        else
          TB_INFO("job %u row %llu dim %llu: block 0x%04x, model 0x%04x", indices[c],
                  static_cast<unsigned long long>((addr - job->desc.out_ptr) / kQueryRowBytes),
                  static_cast<unsigned long long>((addr - job->desc.out_ptr) % kQueryRowBytes / 2), block, model);
      }
    }
    if (differ == 0) continue;
    failed++;
    TB_ERROR("job %u, K scale 0x%08x, V scale 0x%08x: %d output or log-sum-exp values differ from the model",
             indices[c], cases[c].k, cases[c].v, differ);
  }
  TB_INFO("%d of %zu jobs differ from the model", failed, cases.size());
  env.finish();
}

// every row's maximum jumps at token 1 by about 1045 times the row's Q value, and
// lanes 0 and 1 have V zero from then on, so they keep only token 0's term. Their
// partition values fall from 2^-522 to 2^-32383, across the bottom of the FP64 range.
TB_TEST(scale_stale_lane_underflow, 0x5EED0D08, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 16;
  env.start();

  const double row_q[8] = {0.5, 0.9375, 0.96875, 1.0, 1.0625, 7.0, 31.0, 1.0};
  const auto job_of = [&](uint8_t id, uint32_t len) {
    Sequence &sequence = env.work.sequence(id, len);
    for (uint32_t entry : sequence.entries) {
      env.work.set_scale(entry, 0x3F800000);
      env.work.set_scale(entry + 1, 0x3F800000);
    }
    uint8_t key[kTokenBytes];
    uint8_t value[kTokenBytes];
    for (uint32_t pos = 0; pos < len; pos++) {
      std::fill(key, key + kTokenBytes, pos == 0 ? 0x00 : 0x68);
      std::fill(value, value + kTokenBytes, 0x38);
      value[0] = pos == 0 ? 0x38 : 0x00;
      value[1] = pos == 0 ? 0xB8 : 0x00;
      env.work.set_token(sequence, 0, pos, false, key);
      env.work.set_token(sequence, 0, pos, true, value);
    }
    Descriptor desc = env.work.job(id, 0, len, 1, false);
    for (int r = 0; r < 8; r++)
      for (int d = 0; d < 128; d++)
        bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2 * d, bf16_from_double(row_q[r]));
    return desc;
  };

  // two tokens in one partition, and 18 tokens in two partitions of 16
  const Descriptor whole = job_of(1, 2);
  const Descriptor split = job_of(2, 18);
  const uint16_t whole_index = bench.sw.submit(whole, expect_ok());
  const uint16_t split_index = bench.sw.submit(split, expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  for (const uint16_t index : {whole_index, split_index}) {
    const Job *job = bench.sb.find(index);
    if (!job || !job->done || job->record.status != kOk) continue;
    for (int r = 0; r < 8; r++)
      for (int d = 0; d < 2; d++) {
        const uint16_t bits = bench.mem.read16(job->desc.out_ptr + kQueryRowBytes * r + 2 * d);
        TB_CHECK((bits & 0x7FFF) == 0, "job %u row %d dim %d: 0x%04x, a zero was expected", index, r, d, bits);
      }
  }
  env.finish();
}

}  // namespace tb
