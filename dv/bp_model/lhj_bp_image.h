// Sparse memory image for the engine's model

#ifndef LHJ_BP_IMAGE_H
#define LHJ_BP_IMAGE_H

#include <cstdint>
#include <map>
#include <memory>
#include <unordered_map>
#include <utility>
#include <vector>

#include "lhj_bp_model.h"

namespace lhj_bp {

// Bytes never written read as zero.
class Image {
 public:
  static constexpr uint64_t kBlockBytes = 4096;

  void write(uint64_t addr, const uint8_t* data, size_t size) {
    for (size_t i = 0; i < size; ++i) block(addr + i)[(addr + i) % kBlockBytes] = data[i];
  }

  void write(uint64_t addr, const Bytes& data) { write(addr, data.data(), data.size()); }

  void write_le(uint64_t addr, uint64_t value, unsigned width) {
    for (unsigned i = 0; i < width; ++i) block(addr + i)[(addr + i) % kBlockBytes] = uint8_t(value >> (8 * i));
  }

  uint8_t read(uint64_t addr) const {
    auto found = blocks_.find(addr / kBlockBytes);
    return found == blocks_.end() ? 0 : (*found->second)[addr % kBlockBytes];
  }

  Bytes read(uint64_t addr, size_t size) const {
    Bytes data(size);
    for (size_t i = 0; i < size; ++i) data[i] = read(addr + i);
    return data;
  }

  ReadByte reader() const {
    return [this](uint64_t addr) { return read(addr); };
  }

  // Return the written blocks in address order
  std::map<uint64_t, const Bytes*> blocks() const {
    std::map<uint64_t, const Bytes*> ordered;
    for (const auto& entry : blocks_) ordered[entry.first * kBlockBytes] = entry.second.get();
    return ordered;
  }

 private:
  Bytes& block(uint64_t addr) {
    auto& slot = blocks_[addr / kBlockBytes];
    if (!slot) slot = std::make_unique<Bytes>(kBlockBytes, 0);
    return *slot;
  }

  std::unordered_map<uint64_t, std::unique_ptr<Bytes>> blocks_;
};

}  // namespace lhj_bp

#endif
