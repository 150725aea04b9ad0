#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "bench.h"
#include "job.h"

namespace tb {

// buffers never overlap, and most sit above 4 GB so that both halves of every
// pointer register are exercised
struct Layout {
  uint64_t pool_base = 0x10'0000'0000ull;
  uint32_t pool_pages = 1u << 22;
  uint64_t scale_base = 0x0'7000'0000ull;
  uint64_t table_area = 0x3'0000'0000ull;
  uint64_t query_area = 0x4'0000'0000ull;
  uint64_t output_area = 0x5'0000'0000ull;
  uint64_t scratch_area = 0x6'0000'0000ull;
  uint64_t source_area = 0x7'0000'0000ull;
};

struct Sequence {
  uint8_t id = 0;
  uint32_t heads = 1;
  uint64_t table = 0;
  std::vector<uint32_t> entries;
  uint32_t length = 0;   // tokens present in memory
};

class Workload {
 public:
  Workload(Bench &bench, uint32_t heads = 1);

  Layout layout;
  Config config() const;
  uint32_t heads() const { return heads_; }

  // block table and pages for capacity tokens; pages below length get valid scales
  Sequence &sequence(uint8_t id, uint32_t length, uint32_t capacity = 0);
  Sequence &seq(uint8_t id) { return sequences_.at(id); }

  uint64_t query(int n, double magnitude = 1.0);
  uint64_t output();
  uint64_t scratch(uint32_t len, uint32_t part_len, int n);
  uint64_t source(int n, double magnitude = 1.0);

  // a complete descriptor with fresh Q, output, scratch and source buffers
  Descriptor job(uint8_t seq_id, uint8_t head, uint32_t len, int n, bool append,
                 uint32_t part_len = 0);

  uint64_t k_page(const Sequence &sequence, uint8_t head, uint32_t pos) const;
  uint64_t token_addr(const Sequence &sequence, uint8_t head, uint32_t pos, bool value) const;
  uint64_t scale_addr(uint64_t page) const { return layout.scale_base + 4 * page; }

  void set_scale(uint64_t page, uint32_t bits);
  void set_token(const Sequence &sequence, uint8_t head, uint32_t pos, bool value,
                 const uint8_t *codes);
  uint32_t random_scale();

 private:
  Bench &bench_;
  uint32_t heads_;
  uint32_t next_page_ = 64;
  uint64_t next_table_;
  uint64_t next_query_;
  uint64_t next_output_;
  uint64_t next_scratch_;
  uint64_t next_source_;
  uint32_t next_tag_ = 0x7A90000;
  std::map<uint8_t, Sequence> sequences_;
};

}  // namespace tb
