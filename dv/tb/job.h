#pragma once

#include <cstdint>
#include <vector>

#include "model_api.h"

namespace tb {

using Config = bza_model::Config;

constexpr uint32_t kPageTokens = 16;
constexpr uint32_t kPageBytes = 2048;
constexpr uint32_t kTokenBytes = 128;
constexpr uint32_t kQueryRowBytes = 256;
constexpr uint32_t kLseOffset = 8192;
constexpr uint32_t kSourceTokenBytes = 512;
constexpr uint32_t kScratchRecordBytes = 1088;
constexpr uint32_t kScratchRecordBeats = kScratchRecordBytes / 64;
constexpr uint32_t kMaxContext = 131072;
constexpr uint32_t kDefaultSoftmaxScale = 0x3DB504F3;

enum Status : uint8_t {
  kOk = 0x00,
  kDescInvalid = 0x01,
  kTableFault = 0x02,
  kScaleFault = 0x03,
  kReadError = 0x04,
  kWriteError = 0x05,
  kQueryInvalid = 0x06,
  kSourceInvalid = 0x07,
  kDependency = 0x08,
  kAborted = 0x09,
};

const char *status_name(uint8_t status);

struct Descriptor {
  uint8_t seq = 0;
  uint8_t kv_head = 0;
  uint8_t qtok = 1;
  uint8_t flags = 0;
  uint32_t len = 1;
  uint32_t tag = 0;
  uint32_t reserved0 = 0;
  uint64_t table_ptr = 0;
  uint64_t query_ptr = 0;
  uint64_t out_ptr = 0;
  uint64_t scratch_ptr = 0;
  uint64_t source_ptr = 0;
  uint64_t reserved1 = 0;

  int n() const { return qtok & 0xF; }
  bool append() const { return (flags & 1) != 0; }
  void encode(uint8_t *bytes) const;
};

struct Record {
  uint16_t index = 0;
  uint8_t status = 0;
  uint8_t flags = 0;
  uint32_t tag = 0;
  uint32_t saturations = 0;
  uint32_t zero = 0;

  bool committed() const { return (flags & 1) != 0; }
  bool phase() const { return (flags >> 7) != 0; }
  static Record decode(const uint8_t *bytes);
};

inline uint32_t partition_count(uint32_t len, uint32_t part_len) {
  return (len + part_len - 1) / part_len;
}

// scratch records by row: partition p of row r at scratch_ptr + 1088 (P r + p)
inline uint64_t scratch_bytes(int n, uint32_t parts) { return uint64_t{kScratchRecordBytes} * 8 * n * parts; }
inline uint64_t scratch_record(const Descriptor &desc, uint32_t parts, uint32_t part, uint32_t row) {
  return desc.scratch_ptr + uint64_t{kScratchRecordBytes} * (uint64_t{parts} * row + part);
}
inline uint32_t scratch_partition(const Descriptor &desc, uint32_t parts, uint64_t addr) {
  return static_cast<uint32_t>((addr - desc.scratch_ptr) / kScratchRecordBytes % parts);
}

inline uint64_t page_addr(const Config &cfg, uint64_t page) { return cfg.pool_base + kPageBytes * page; }

inline bool table_entry_valid(uint32_t entry, const Config &cfg) {
  return (entry >> 31) == 0 && (entry & 1) == 0 &&
         static_cast<uint64_t>(entry) + 2 * cfg.kv_heads - 1 < cfg.pool_pages;
}

// descriptor checks of the specification, with the configuration copied at validation
bool descriptor_valid(const Descriptor &desc, const Config &cfg);

}  // namespace tb
