#include "job.h"

#include "fp.h"

namespace tb {

namespace {

void put(uint8_t *bytes, uint64_t value, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t get(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

}  // namespace

const char *status_name(uint8_t status) {
  static const char *const names[] = {"OK",          "DESC_INVALID",  "TABLE_FAULT",
                                      "SCALE_FAULT", "READ_ERROR",    "WRITE_ERROR",
                                      "QUERY_INVALID", "SOURCE_INVALID", "DEPENDENCY",
                                      "ABORTED"};
  return status < 10 ? names[status] : "UNKNOWN";
}

void Descriptor::encode(uint8_t *bytes) const {
  bytes[0] = seq;
  bytes[1] = kv_head;
  bytes[2] = qtok;
  bytes[3] = flags;
  put(bytes + 4, len, 4);
  put(bytes + 8, tag, 4);
  put(bytes + 12, reserved0, 4);
  put(bytes + 16, table_ptr, 8);
  put(bytes + 24, query_ptr, 8);
  put(bytes + 32, out_ptr, 8);
  put(bytes + 40, scratch_ptr, 8);
  put(bytes + 48, source_ptr, 8);
  put(bytes + 56, reserved1, 8);
}

Record Record::decode(const uint8_t *bytes) {
  Record record;
  record.index = static_cast<uint16_t>(get(bytes, 2));
  record.status = bytes[2];
  record.flags = bytes[3];
  record.tag = static_cast<uint32_t>(get(bytes + 4, 4));
  record.saturations = static_cast<uint32_t>(get(bytes + 8, 4));
  record.zero = static_cast<uint32_t>(get(bytes + 12, 4));
  return record;
}

bool descriptor_valid(const Descriptor &desc, const Config &cfg) {
  const int n = desc.n();
  if (n == 0 || n > 4) return false;
  if (desc.len < static_cast<uint32_t>(n) || desc.len > kMaxContext) return false;
  if (desc.kv_head >= cfg.kv_heads) return false;
  if (desc.table_ptr % 64 || desc.query_ptr % 64 || desc.out_ptr % 64) return false;
  if (partition_count(desc.len, cfg.part_len) > 1 && desc.scratch_ptr % 64) return false;
  if (desc.append() && desc.source_ptr % 64) return false;
  return f32_positive_normal(cfg.softmax_scale);
}

}  // namespace tb
