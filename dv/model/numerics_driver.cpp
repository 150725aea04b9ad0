#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
#include <filesystem>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "bza_formats.h"
#include "bza_model.h"
#include "bza_numerics.h"
#include "numerics_case.h"
#include "sparse_memory.h"

using namespace bza_model;

namespace {

constexpr int kJobs = 64;
constexpr uint32_t kLen = 1024;
constexpr uint32_t kQueryTokens = 4;
constexpr uint32_t kHeads = 2;
constexpr uint32_t kBlocks = kLen / kPageTokens;
constexpr uint32_t kPoolPages = kJobs * kBlocks * 2 * kHeads;
constexpr uint32_t kUnsplitPartLen = 4096;
constexpr uint32_t kSplitPartLen = 256;

constexpr uint64_t kTableBase = 0x0100'0000;
constexpr uint64_t kQueryBase = 0x0200'0000;
constexpr uint64_t kOutBase = 0x0300'0000;
constexpr uint64_t kScratchBase = 0x0400'0000;
constexpr uint64_t kScaleBase = 0x0800'0000;
constexpr uint64_t kPoolBase = 0x1000'0000;

constexpr uint64_t kSeedZeroMean = 0x7a65726f'6d65616e;  // "zeromean"
constexpr uint64_t kSeedPositive = 0x706f7369'74697665;  // "positive"

uint16_t to_bf16(float value) {
  uint32_t bits = fp32_bits(value);
  bits += 0x7FFF + ((bits >> 16) & 1);
  return static_cast<uint16_t>(bits >> 16);
}

struct DataSet {
  const char *name;
  uint64_t seed;
  bool positive_v;
};

// one page of K or V: BF16 values quantized with the page's own amax scale
uint32_t fill_page(SparseMemory &memory, uint64_t page, const std::vector<float> &values) {
  std::vector<uint16_t> bf16(values.size());
  float amax = 0;
  for (size_t i = 0; i < values.size(); i++) {
    bf16[i] = to_bf16(values[i]);
    amax = std::max(amax, std::fabs(static_cast<float>(bf16_value(bf16[i]))));
  }
  const float scale = std::max(amax / 448.0f, fp32_value(0x00800000));
  const uint32_t recip = reciprocal(fp32_bits(scale));
  std::vector<uint8_t> codes(values.size());
  for (size_t i = 0; i < values.size(); i++) {
    bool saturated;
    codes[i] = quantize_e4m3(bf16[i], recip, saturated);
  }
  memory.write(kPoolBase + kPageBytes * page, codes.data(), codes.size());
  return fp32_bits(scale);
}

void build_data_set(SparseMemory &memory, const DataSet &set, std::vector<std::array<uint8_t, 64>> &descs) {
  std::mt19937_64 rng(set.seed);
  std::normal_distribution<float> normal(0.0f, 1.0f);
  std::uniform_real_distribution<float> uniform(0.0f, 1.0f);

  // every block gets four pages (K and V of two heads) at a shuffled place in the pool
  std::vector<uint32_t> slots(kJobs * kBlocks);
  for (uint32_t i = 0; i < slots.size(); i++) slots[i] = i;
  std::shuffle(slots.begin(), slots.end(), rng);

  descs.assign(kJobs, {});
  for (int job = 0; job < kJobs; job++) {
    const uint32_t head = job % kHeads;
    const float sharpness = 0.5f + 2.5f * uniform(rng);

    std::vector<uint16_t> query(kMaxRows * kHeadDim);
    for (auto &q : query) q = to_bf16(normal(rng));
    memory.write(kQueryBase + 0x2000 * uint64_t(job), reinterpret_cast<uint8_t *>(query.data()), 2 * query.size());

    // a quarter of the jobs get one late key aligned with row 0
    const bool spike = job % 4 == 1;
    const uint32_t spike_position = 768 + static_cast<uint32_t>(uniform(rng) * 250);

    for (uint32_t block = 0; block < kBlocks; block++) {
      const uint32_t entry = 2 * kHeads * slots[job * kBlocks + block];
      memory.write(kTableBase + 0x100 * uint64_t(job) + 4 * block, reinterpret_cast<const uint8_t *>(&entry), 4);

      for (uint32_t h = 0; h < kHeads; h++) {
        std::vector<float> keys(kPageTokens * kHeadDim);
        std::vector<float> values(kPageTokens * kHeadDim);
        for (uint32_t t = 0; t < kPageTokens; t++) {
          const uint32_t position = block * kPageTokens + t;
          for (int d = 0; d < kHeadDim; d++) {
            float key = sharpness * normal(rng);
            if (spike && h == head && position == spike_position)
              key = 3.0f * static_cast<float>(bf16_value(query[d]));
            keys[t * kHeadDim + d] = key;
            const float value = normal(rng);
            values[t * kHeadDim + d] = set.positive_v ? std::fabs(value) : value;
          }
        }
        const uint64_t k_page = entry + 2 * h;
        const uint32_t scales[2] = {fill_page(memory, k_page, keys), fill_page(memory, k_page + 1, values)};
        memory.write(kScaleBase + 4 * k_page, reinterpret_cast<const uint8_t *>(scales), 8);
      }
    }

    auto &desc = descs[job];
    const uint64_t pointers[5] = {kTableBase + 0x100 * uint64_t(job), kQueryBase + 0x2000 * uint64_t(job),
                                  kOutBase + 0x4000 * uint64_t(job), kScratchBase + 0x40000 * uint64_t(job), 0};
    desc[0] = static_cast<uint8_t>(job);
    desc[1] = static_cast<uint8_t>(head);
    desc[2] = kQueryTokens;
    std::memcpy(desc.data() + 4, &kLen, 4);
    const uint32_t tag = static_cast<uint32_t>(job);
    std::memcpy(desc.data() + 8, &tag, 4);
    std::memcpy(desc.data() + 16, pointers, sizeof pointers);
  }
}

bool run_data_set(SparseMemory &memory, const DataSet &set, const std::vector<std::array<uint8_t, 64>> &descs,
                  uint32_t part_len, const std::filesystem::path &dir) {
  const Config cfg{part_len, 0x3DB504F3, kPoolBase, kPoolPages, kScaleBase, kHeads};
  const ReadFn read = [&memory](uint64_t addr, uint8_t *dst, size_t len) { memory.read(addr, dst, len); };
  const ErrorFn no_error = [](uint64_t, size_t, bool) { return false; };
  SequenceState seqs;

  for (int job = 0; job < kJobs; job++) {
    const JobResult result = run_job(read, no_error, cfg, descs[job].data(), static_cast<uint16_t>(job), seqs);
    if (result.status != kOk) {
      std::printf("%s job %d ended with status 0x%02x\n", set.name, job, result.status);
      return false;
    }
    for (const auto &write : result.writes) memory.write(write.addr, write.data.data(), write.data.size());
    char name[32];
    std::snprintf(name, sizeof name, "case_%02d", job);
    write_numerics_case((dir / name).string(), gather_case(read, cfg, descs[job].data()));
  }
  return true;
}

void write_tables(const std::filesystem::path &dir) {
  std::filesystem::create_directories(dir);
  write_npy(dir / "exp2.npy", "<u4", {64}, exp2_table().data(), 4 * 64);
  write_npy(dir / "recip.npy", "<u8", {256}, recip_table().data(), 8 * 256);
  write_npy(dir / "log.npy", "<u8", {256}, log_table().data(), 8 * 256);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s OUTPUT_DIR\n", argv[0]);
    return 2;
  }
  const std::filesystem::path out(argv[1]);
  const DataSet sets[] = {{"zero_mean", kSeedZeroMean, false}, {"positive", kSeedPositive, true}};

  std::filesystem::remove_all(out);
  write_tables(out / "tables");

  // the four runs share no memory, so each gets a thread
  struct Run {
    const DataSet *set;
    uint32_t part_len;
    const char *folder;
    SparseMemory memory;
    std::vector<std::array<uint8_t, 64>> descs;
    bool ok = false;
    std::string failure;
  };
  std::vector<Run> runs;
  for (const DataSet &set : sets) {
    runs.push_back(Run{&set, kUnsplitPartLen, "unsplit", {}, {}, false, {}});
    runs.push_back(Run{&set, kSplitPartLen, "split", {}, {}, false, {}});
  }
  std::vector<std::thread> threads;
  for (Run &run : runs) {
    threads.emplace_back([&run, &out] {
      try {
        build_data_set(run.memory, *run.set, run.descs);
        run.ok = run_data_set(run.memory, *run.set, run.descs, run.part_len, out / run.set->name / run.folder);
      } catch (const std::exception &failure) {
        run.failure = failure.what();
      }
    });
  }
  for (auto &thread : threads) thread.join();

  bool ok = true;
  for (const Run &run : runs) {
    if (!run.failure.empty()) std::fprintf(stderr, "numerics driver: %s\n", run.failure.c_str());
    ok &= run.ok;
    std::printf("%s, PART_LEN %u: %d jobs of %u tokens with n = %u, %s\n", run.set->name, run.part_len, kJobs, kLen,
                kQueryTokens, run.ok ? "written" : "failed");
  }
  return ok ? 0 : 1;
}
