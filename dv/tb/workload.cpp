#include "workload.h"

#include <cmath>

#include "fp.h"

namespace tb {

Workload::Workload(Bench &bench, uint32_t heads) : bench_(bench), heads_(heads) {
  next_table_ = layout.table_area;
  next_query_ = layout.query_area;
  next_output_ = layout.output_area;
  next_scratch_ = layout.scratch_area;
  next_source_ = layout.source_area;
}

Config Workload::config() const {
  Config cfg{};
  cfg.part_len = 4096;
  cfg.softmax_scale = kDefaultSoftmaxScale;
  cfg.pool_base = layout.pool_base;
  cfg.pool_pages = layout.pool_pages;
  cfg.scale_base = layout.scale_base;
  cfg.kv_heads = heads_;
  return cfg;
}

uint32_t Workload::random_scale() {
  const int exponent = static_cast<int>(bench_.rng.range(127 - 9, 127 - 6));
  const uint32_t fraction = bench_.rng.next32() & 0x7FFFFF;
  return (static_cast<uint32_t>(exponent) << 23) | fraction;
}

void Workload::set_scale(uint64_t page, uint32_t bits) { bench_.poke32(scale_addr(page), bits); }

Sequence &Workload::sequence(uint8_t id, uint32_t length, uint32_t capacity) {
  Sequence &sequence = sequences_[id];
  sequence = Sequence{};
  sequence.id = id;
  sequence.heads = heads_;
  sequence.length = length;
  if (capacity < length) capacity = length;
  const uint32_t blocks = (capacity + kPageTokens - 1) / kPageTokens;
  sequence.table = next_table_;
  next_table_ += (uint64_t{4} * blocks + 64 + 4095) & ~uint64_t{4095};
  sequence.entries.resize(blocks);
  for (uint32_t b = 0; b < blocks; b++) {
    next_page_ += 2 * heads_ * static_cast<uint32_t>(bench_.rng.range(0, 2));
    const uint32_t entry = next_page_;
    next_page_ += 2 * heads_;
    if (next_page_ >= layout.pool_pages) TB_FATAL("testbench: KV pool exhausted");
    sequence.entries[b] = entry;
    bench_.poke32(sequence.table + 4 * b, entry);
    if (b * kPageTokens < length)
      for (uint32_t page = entry; page < entry + 2 * heads_; page++) set_scale(page, random_scale());
  }
  return sequence;
}

uint64_t Workload::query(int n, double magnitude) {
  const uint64_t addr = next_query_;
  next_query_ += 0x2000 + 64 * bench_.rng.range(0, 3);
  for (int r = 0; r < 8 * n; r++)
    for (int d = 0; d < 128; d++)
      bench_.poke16(addr + kQueryRowBytes * r + 2 * d, bf16_from_double(magnitude * bench_.rng.normal()));
  return addr;
}

uint64_t Workload::output() {
  const uint64_t addr = next_output_;
  next_output_ += 0x4000 + 64 * bench_.rng.range(0, 3);
  return addr;
}

uint64_t Workload::scratch(uint32_t len, uint32_t part_len, int n) {
  const uint64_t addr = next_scratch_;
  next_scratch_ += (scratch_bytes(n, partition_count(len, part_len)) + 0xFFFF) & ~uint64_t{0xFFFF};
  return addr;
}

uint64_t Workload::source(int n, double magnitude) {
  const uint64_t addr = next_source_;
  next_source_ += 0x1000;
  for (int t = 0; t < n; t++)
    for (int d = 0; d < 256; d++)
      bench_.poke16(addr + kSourceTokenBytes * t + 2 * d, bf16_from_double(magnitude * bench_.rng.normal()));
  return addr;
}

Descriptor Workload::job(uint8_t seq_id, uint8_t head, uint32_t len, int n, bool append,
                         uint32_t part_len) {
  const Sequence &sequence = sequences_.at(seq_id);
  Descriptor desc;
  desc.seq = seq_id;
  desc.kv_head = head;
  desc.qtok = static_cast<uint8_t>(n);
  desc.flags = append ? 1 : 0;
  desc.len = len;
  desc.tag = next_tag_++;
  desc.table_ptr = sequence.table;
  desc.query_ptr = query(n);
  desc.out_ptr = output();
  desc.scratch_ptr = scratch(len, part_len ? part_len : bench_.sw.cfg.part_len, n);
  desc.source_ptr = append ? source(n) : 0;
  return desc;
}

uint64_t Workload::k_page(const Sequence &sequence, uint8_t head, uint32_t pos) const {
  return sequence.entries.at(pos / kPageTokens) + 2 * head;
}

uint64_t Workload::token_addr(const Sequence &sequence, uint8_t head, uint32_t pos, bool value) const {
  return layout.pool_base + uint64_t{kPageBytes} * (k_page(sequence, head, pos) + (value ? 1 : 0)) +
         kTokenBytes * (pos % kPageTokens);
}

void Workload::set_token(const Sequence &sequence, uint8_t head, uint32_t pos, bool value,
                         const uint8_t *codes) {
  bench_.poke(token_addr(sequence, head, pos, value), codes, kTokenBytes);
}

}  // namespace tb
