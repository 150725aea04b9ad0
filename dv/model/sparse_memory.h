#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <unordered_map>
#include <vector>

namespace bza_model {

// byte-addressed memory for the model's own tools, zero where never written
class SparseMemory {
 public:
  void read(uint64_t addr, uint8_t *dst, size_t len) {
    while (len > 0) {
      const size_t offset = addr % kChunk;
      const size_t count = std::min<size_t>(len, kChunk - offset);
      std::memcpy(dst, chunk(addr).data() + offset, count);
      addr += count;
      dst += count;
      len -= count;
    }
  }

  void write(uint64_t addr, const uint8_t *src, size_t len) {
    while (len > 0) {
      const size_t offset = addr % kChunk;
      const size_t count = std::min<size_t>(len, kChunk - offset);
      std::memcpy(chunk(addr).data() + offset, src, count);
      addr += count;
      src += count;
      len -= count;
    }
  }

  template <typename T>
  void put(uint64_t addr, const T &value) {
    write(addr, reinterpret_cast<const uint8_t *>(&value), sizeof value);
  }

  template <typename T>
  T get(uint64_t addr) {
    T value;
    read(addr, reinterpret_cast<uint8_t *>(&value), sizeof value);
    return value;
  }

 private:
  static constexpr uint64_t kChunk = 4096;

  std::vector<uint8_t> &chunk(uint64_t addr) {
    auto &bytes = chunks_[addr / kChunk];
    if (bytes.empty()) bytes.assign(kChunk, 0);
    return bytes;
  }

  std::unordered_map<uint64_t, std::vector<uint8_t>> chunks_;
};

}  // namespace bza_model
