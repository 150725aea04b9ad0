#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <functional>
#include <random>
#include <vector>

#include "bza_formats.h"
#include "bza_numerics.h"

namespace bza_model {

// The zero-mean and positive-V data sets of the numerics check. The reference
// model's driver and the testbench build them through the same code, so the
// block and the model see the same jobs.
struct NumericsSet {
  const char *name;
  uint64_t seed;
  bool positive_v;
};

constexpr NumericsSet kNumericsSets[] = {
    {"zero_mean", 0x7a65726f'6d65616e, false},  // "zeromean"
    {"positive", 0x706f7369'74697665, true},    // "positive"
};

constexpr uint32_t kNumericsLen = 1024;
constexpr uint32_t kNumericsAppendLen = 1026;
constexpr uint32_t kNumericsQueryTokens = 4;
constexpr uint32_t kNumericsHeads = 2;
constexpr uint32_t kNumericsBlocks = (kNumericsAppendLen + kPageTokens - 1) / kPageTokens;
constexpr uint32_t kNumericsUnsplitPartLen = 4096;
constexpr uint32_t kNumericsSplitPartLen = 256;

constexpr uint32_t numerics_pool_pages(int jobs) { return jobs * kNumericsBlocks * 2 * kNumericsHeads; }

// job j's buffers sit at base + stride * j
struct NumericsLayout {
  uint64_t table;
  uint64_t query;
  uint64_t out;
  uint64_t scratch;
  uint64_t source;
  uint64_t scale;
  uint64_t pool;

  static constexpr uint64_t kTableStride = 0x200;
  static constexpr uint64_t kQueryStride = 0x2000;
  static constexpr uint64_t kOutStride = 0x4000;
  static constexpr uint64_t kScratchStride = 0x40000;
  static constexpr uint64_t kSourceStride = 0x1000;
};

using NumericsWriteFn = std::function<void(uint64_t addr, const uint8_t *src, size_t len)>;

inline uint16_t numerics_bf16(float value) {
  uint32_t bits = fp32_bits(value);
  bits += 0x7FFF + ((bits >> 16) & 1);
  return static_cast<uint16_t>(bits >> 16);
}

// Half of the jobs (j mod 4 of 2 or 3) append four tokens at positions 1022 to
// 1025, so their last partition holds only appended tokens and they open page 64.
inline bool numerics_appends(int job) { return job % 4 >= 2; }

// Quantizes BF16 values with their page's own amax scale and writes the first
// stored tokens. Returns the scale.
inline uint32_t numerics_page(const NumericsWriteFn &write, uint64_t addr, const std::vector<uint16_t> &bf16,
                              uint32_t stored) {
  float amax = 0;
  for (uint16_t bits : bf16) amax = std::max(amax, std::fabs(static_cast<float>(bf16_value(bits))));
  const float scale = std::max(amax / 448.0f, fp32_value(0x00800000));
  const uint32_t recip = reciprocal(fp32_bits(scale));
  std::vector<uint8_t> codes(bf16.size());
  for (size_t i = 0; i < bf16.size(); i++) {
    bool saturated;
    codes[i] = quantize_e4m3(bf16[i], recip, saturated);
  }
  if (stored > 0) write(addr, codes.data(), size_t{kTokenBytes} * stored);
  return fp32_bits(scale);
}

// Q is standard normal, K normal with a spread drawn per job from 0.5 to 3, V
// normal or its absolute value, and every fourth job has one late key aligned
// with the query of row 0. Pages get shuffled places in the pool.
inline std::vector<std::array<uint8_t, 64>> build_numerics_set(const NumericsWriteFn &write, const NumericsSet &set,
                                                               const NumericsLayout &at, int jobs) {
  std::mt19937_64 rng(set.seed);
  std::normal_distribution<float> normal(0.0f, 1.0f);
  std::uniform_real_distribution<float> uniform(0.0f, 1.0f);

  std::vector<uint32_t> slots(jobs * kNumericsBlocks);
  for (uint32_t i = 0; i < slots.size(); i++) slots[i] = i;
  std::shuffle(slots.begin(), slots.end(), rng);

  std::vector<std::array<uint8_t, 64>> descs(jobs);
  for (int job = 0; job < jobs; job++) {
    const uint32_t head = job % kNumericsHeads;
    const bool append = numerics_appends(job);
    const uint32_t len = append ? kNumericsAppendLen : kNumericsLen;
    const uint32_t first_appended = append ? len - kNumericsQueryTokens : len;
    const float sharpness = 0.5f + 2.5f * uniform(rng);
    const uint64_t table = at.table + NumericsLayout::kTableStride * job;
    const uint64_t query = at.query + NumericsLayout::kQueryStride * job;
    const uint64_t source = at.source + NumericsLayout::kSourceStride * job;

    std::vector<uint16_t> q(kMaxRows * kHeadDim);
    for (auto &bits : q) bits = numerics_bf16(normal(rng));
    write(query, reinterpret_cast<const uint8_t *>(q.data()), 2 * q.size());

    const bool spike = job % 4 == 1;
    const uint32_t spike_position = 768 + static_cast<uint32_t>(uniform(rng) * 250);

    for (uint32_t block = 0; block * kPageTokens < len; block++) {
      const uint32_t entry = 2 * kNumericsHeads * slots[job * kNumericsBlocks + block];
      write(table + 4 * block, reinterpret_cast<const uint8_t *>(&entry), 4);
      const uint32_t start = block * kPageTokens;
      const uint32_t stored = std::min<uint32_t>(kPageTokens, std::max(start, first_appended) - start);

      for (uint32_t h = 0; h < kNumericsHeads; h++) {
        std::vector<uint16_t> keys(kPageTokens * kHeadDim);
        std::vector<uint16_t> values(kPageTokens * kHeadDim);
        for (uint32_t t = 0; t < kPageTokens; t++) {
          for (int d = 0; d < kHeadDim; d++) {
            float key = sharpness * normal(rng);
            if (spike && h == head && start + t == spike_position)
              key = 3.0f * static_cast<float>(bf16_value(q[d]));
            keys[t * kHeadDim + d] = numerics_bf16(key);
            const float value = normal(rng);
            values[t * kHeadDim + d] = numerics_bf16(set.positive_v ? std::fabs(value) : value);
          }
        }
        const uint64_t k_page = entry + 2 * h;
        const uint32_t scales[2] = {numerics_page(write, at.pool + kPageBytes * k_page, keys, stored),
                                    numerics_page(write, at.pool + kPageBytes * (k_page + 1), values, stored)};

        // a page that the append opens gets its scales from the job
        if (stored > 0) write(at.scale + 4 * k_page, reinterpret_cast<const uint8_t *>(scales), 8);
        if (h != head) continue;
        for (uint32_t t = stored; t < kPageTokens && start + t < len; t++) {
          const uint64_t token = source + kSourceTokenBytes * (start + t - first_appended);
          write(token, reinterpret_cast<const uint8_t *>(keys.data() + t * kHeadDim), 2 * kHeadDim);
          write(token + kSourceValueOffset, reinterpret_cast<const uint8_t *>(values.data() + t * kHeadDim),
                2 * kHeadDim);
        }
      }
    }

    auto &desc = descs[job];
    const uint64_t pointers[5] = {table, query, at.out + NumericsLayout::kOutStride * job,
                                  at.scratch + NumericsLayout::kScratchStride * job, append ? source : 0};
    desc[0] = static_cast<uint8_t>(job);
    desc[1] = static_cast<uint8_t>(head);
    desc[2] = kNumericsQueryTokens;
    desc[3] = append ? 1 : 0;
    std::memcpy(desc.data() + 4, &len, 4);
    const uint32_t tag = static_cast<uint32_t>(job);
    std::memcpy(desc.data() + 8, &tag, 4);
    std::memcpy(desc.data() + 16, pointers, sizeof pointers);
  }
  return descs;
}

}  // namespace bza_model
