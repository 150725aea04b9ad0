#pragma once

#include <cstddef>
#include <cstdint>
#include <cstring>

namespace bza_model {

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

constexpr int kHeadDim = 128;
constexpr int kGroupHeads = 8;
constexpr int kMaxQueryTokens = 4;
constexpr int kMaxRows = kGroupHeads * kMaxQueryTokens;
constexpr uint32_t kMaxContext = 131072;

constexpr int kPageTokens = 16;
constexpr int kTokenBytes = 128;
constexpr uint64_t kPageBytes = 2048;
constexpr int kTableLineEntries = 16;
constexpr uint64_t kTableLineBytes = 64;

constexpr uint64_t kQueryRowBytes = 256;
constexpr uint64_t kOutRowBytes = 256;
constexpr uint64_t kLseOffset = 8192;
constexpr uint64_t kSourceTokenBytes = 512;
constexpr uint64_t kSourceValueOffset = 256;
constexpr size_t kBeatBytes = 64;
constexpr uint64_t kScratchRecordBytes = 1088;
constexpr uint64_t kScratchSumOffset = 8;
constexpr uint64_t kScratchOverallMaxOffset = 16;
constexpr uint64_t kScratchAccOffset = 64;

// descriptor fields
struct Descriptor {
  uint8_t seq;
  uint8_t kv_head;
  uint8_t qtok;
  bool append;
  uint32_t len;
  uint32_t tag;
  uint64_t table_ptr;
  uint64_t query_ptr;
  uint64_t out_ptr;
  uint64_t scratch_ptr;
  uint64_t source_ptr;
};

inline uint32_t load32(const uint8_t *bytes) {
  uint32_t value;
  std::memcpy(&value, bytes, 4);
  return value;
}

inline uint64_t load64(const uint8_t *bytes) {
  uint64_t value;
  std::memcpy(&value, bytes, 8);
  return value;
}

inline Descriptor parse_descriptor(const uint8_t *desc) {
  Descriptor d;
  d.seq = desc[0];
  d.kv_head = desc[1];
  d.qtok = desc[2] & 0x0F;
  d.append = (desc[3] & 1) != 0;
  d.len = load32(desc + 4);
  d.tag = load32(desc + 8);
  d.table_ptr = load64(desc + 16);
  d.query_ptr = load64(desc + 24);
  d.out_ptr = load64(desc + 32);
  d.scratch_ptr = load64(desc + 40);
  d.source_ptr = load64(desc + 48);
  return d;
}

inline uint32_t partition_count(uint32_t len, uint32_t part_len) { return (len + part_len - 1) / part_len; }

// scratch records by row, the P records of a row contiguous
inline uint64_t scratch_record(uint32_t parts, uint32_t part, int row) {
  return kScratchRecordBytes * (uint64_t{parts} * static_cast<uint64_t>(row) + part);
}
inline uint64_t scratch_bytes(int rows, uint32_t parts) {
  return kScratchRecordBytes * static_cast<uint64_t>(rows) * parts;
}

// positive normal FP32
inline bool scale_valid(uint32_t bits) {
  const uint32_t exponent = (bits >> 23) & 0xFF;
  return (bits >> 31) == 0 && exponent != 0 && exponent != 0xFF;
}

}  // namespace bza_model
