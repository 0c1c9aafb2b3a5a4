#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <vector>

class SparseMem {
 public:
  static constexpr uint32_t kPageBits = 12;
  static constexpr uint32_t kPageSize = 1u << kPageBits;

  // Bytes never written read as a fixed hash of their address, so a stray read
  // returns the same garbage in the design's memory and in the model's.
  static uint8_t background(uint32_t addr) {
    uint32_t x = addr * 0x9E3779B1u;
    x ^= x >> 15;
    x *= 0x85EBCA77u;
    x ^= x >> 13;
    return static_cast<uint8_t>(x);
  }

  SparseMem() = default;
  SparseMem(const SparseMem& other) { *this = other; }
  SparseMem& operator=(const SparseMem& other) {
    if (this == &other) return *this;
    pages_.clear();
    for (const auto& kv : other.pages_) pages_[kv.first] = std::make_unique<Page>(*kv.second);
    return *this;
  }

  uint8_t read8(uint32_t addr) const {
    auto it = pages_.find(addr >> kPageBits);
    if (it == pages_.end()) return background(addr);
    return (*it->second)[addr & (kPageSize - 1)];
  }

  void write8(uint32_t addr, uint8_t value) { page(addr)[addr & (kPageSize - 1)] = value; }

  uint16_t read16(uint32_t addr) const {
    return static_cast<uint16_t>(read8(addr) | (read8(addr + 1) << 8));
  }

  uint32_t read32(uint32_t addr) const {
    return static_cast<uint32_t>(read16(addr)) | (static_cast<uint32_t>(read16(addr + 2)) << 16);
  }

  void write16(uint32_t addr, uint16_t value) {
    write8(addr, static_cast<uint8_t>(value));
    write8(addr + 1, static_cast<uint8_t>(value >> 8));
  }

  void write32(uint32_t addr, uint32_t value) {
    write16(addr, static_cast<uint16_t>(value));
    write16(addr + 2, static_cast<uint16_t>(value >> 16));
  }

  std::vector<uint32_t> page_numbers() const {
    std::vector<uint32_t> numbers;
    for (const auto& kv : pages_) numbers.push_back(kv.first);
    return numbers;
  }

  bool has_page(uint32_t number) const { return pages_.count(number) != 0; }

 private:
  using Page = std::array<uint8_t, kPageSize>;

  Page& page(uint32_t addr) {
    uint32_t number = addr >> kPageBits;
    auto it = pages_.find(number);
    if (it != pages_.end()) return *it->second;
    auto fresh = std::make_unique<Page>();
    for (uint32_t i = 0; i < kPageSize; i++) (*fresh)[i] = background((number << kPageBits) + i);
    Page& ref = *fresh;
    pages_[number] = std::move(fresh);
    return ref;
  }

  std::map<uint32_t, std::unique_ptr<Page>> pages_;
};
