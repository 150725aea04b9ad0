#pragma once

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <cstring>
#include <memory>
#include <unordered_map>

#include "rng.h"

namespace tb {

// sparse byte memory; bytes never written read as a fixed pseudo-random pattern
// of the seed, so large KV pools cost nothing until something is stored there
class Memory {
 public:
  explicit Memory(uint64_t pattern_seed) : seed_(pattern_seed) {}

  Memory(const Memory &other) : seed_(other.seed_) {
    for (const auto &[number, page] : other.pages_) {
      auto copy = std::make_unique<uint8_t[]>(kPageBytes);
      std::memcpy(copy.get(), page.get(), kPageBytes);
      pages_.emplace(number, std::move(copy));
    }
  }

  uint8_t read8(uint64_t addr) const {
    const auto found = pages_.find(addr >> kPageShift);
    if (found != pages_.end()) return found->second[addr & kPageMask];
    return pattern(addr);
  }

  void read(uint64_t addr, uint8_t *dst, size_t len) const {
    while (len > 0) {
      const size_t offset = addr & kPageMask;
      const size_t chunk = std::min<size_t>(len, kPageBytes - offset);
      const auto found = pages_.find(addr >> kPageShift);
      if (found != pages_.end()) {
        std::memcpy(dst, found->second.get() + offset, chunk);
      } else {
        for (size_t i = 0; i < chunk; i++) dst[i] = pattern(addr + i);
      }
      addr += chunk;
      dst += chunk;
      len -= chunk;
    }
  }

  void write(uint64_t addr, const uint8_t *src, size_t len) {
    while (len > 0) {
      const size_t offset = addr & kPageMask;
      const size_t chunk = std::min<size_t>(len, kPageBytes - offset);
      std::memcpy(page(addr) + offset, src, chunk);
      addr += chunk;
      src += chunk;
      len -= chunk;
    }
  }

  // one 64-byte beat with its byte strobes
  void write_beat(uint64_t addr, const uint8_t *src, uint64_t strobe) {
    for (int i = 0; i < 64; i++)
      if ((strobe >> i) & 1) page(addr + i)[(addr + i) & kPageMask] = src[i];
  }

  void fill(uint64_t addr, size_t len, uint8_t value) {
    while (len > 0) {
      const size_t offset = addr & kPageMask;
      const size_t chunk = std::min<size_t>(len, kPageBytes - offset);
      std::memset(page(addr) + offset, value, chunk);
      addr += chunk;
      len -= chunk;
    }
  }

  uint16_t read16(uint64_t addr) const { return static_cast<uint16_t>(read_le(addr, 2)); }
  uint32_t read32(uint64_t addr) const { return static_cast<uint32_t>(read_le(addr, 4)); }
  uint64_t read64(uint64_t addr) const { return read_le(addr, 8); }
  void write16(uint64_t addr, uint16_t value) { write_le(addr, value, 2); }
  void write32(uint64_t addr, uint32_t value) { write_le(addr, value, 4); }
  void write64(uint64_t addr, uint64_t value) { write_le(addr, value, 8); }

 private:
  static constexpr unsigned kPageShift = 12;
  static constexpr size_t kPageBytes = size_t{1} << kPageShift;
  static constexpr uint64_t kPageMask = kPageBytes - 1;

  uint8_t pattern(uint64_t addr) const {
    return static_cast<uint8_t>(splitmix64(seed_ ^ (addr >> 3)) >> (8 * (addr & 7)));
  }

  uint8_t *page(uint64_t addr) {
    auto &slot = pages_[addr >> kPageShift];
    if (!slot) {
      slot = std::make_unique<uint8_t[]>(kPageBytes);
      const uint64_t base = addr & ~kPageMask;
      for (size_t i = 0; i < kPageBytes; i += 8) {
        const uint64_t word = splitmix64(seed_ ^ ((base + i) >> 3));
        std::memcpy(slot.get() + i, &word, 8);
      }
    }
    return slot.get();
  }

  uint64_t read_le(uint64_t addr, int bytes) const {
    uint64_t value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | read8(addr + i);
    return value;
  }

  void write_le(uint64_t addr, uint64_t value, int bytes) {
    uint8_t buffer[8];
    for (int i = 0; i < bytes; i++) buffer[i] = static_cast<uint8_t>(value >> (8 * i));
    write(addr, buffer, bytes);
  }

  uint64_t seed_;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

}  // namespace tb
